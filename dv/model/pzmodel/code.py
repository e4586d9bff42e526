# =============================================================================
# code.py : field tables, eBCH and product encoders
# =============================================================================
"""Component codes of the Penzance-TPC specification, section 2.

``tables(code)`` gives the field tables and H columns of one code,
``encode(info, code, short)`` the systematic eBCH codeword(s) of length n,
``hard_decode(word, code, short)`` the single-error plus parity decoder and
``product_encode(info, cfg)`` the n1 x n2 code array of a block. Bits are
NumPy uint8 arrays with position 0 first.
"""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .config import code_k, code_m, code_n

# -----------------------------------------------------------------------------
# Fields
# -----------------------------------------------------------------------------

# primitive polynomials with the x^m term
FIELD_POLY = {5: 0x25, 6: 0x5B, 7: 0x83, 8: 0x11D}


@dataclass(frozen=True)
class CodeTables:
    code: int
    m: int
    n: int
    k: int
    poly: int
    exp: np.ndarray   # exp[i] = a^i, i = 0 .. 2^m - 2
    log: np.ndarray   # log[exp[i]] = i, log[0] unused
    h: np.ndarray     # H column of every position 0 .. n-1


@lru_cache(maxsize=None)
def tables(code):
    m, n, k = code_m(code), code_n(code), code_k(code)
    poly = FIELD_POLY[m]
    exp = np.zeros(n - 1, dtype=np.int64)
    value = 1
    for i in range(n - 1):
        exp[i] = value
        value <<= 1
        if value & (1 << m):
            value ^= poly
    if value != 1:
        raise AssertionError(f"polynomial {poly:#x} is not primitive")
    log = np.zeros(n, dtype=np.int64)
    log[exp] = np.arange(n - 1)
    h = np.zeros(n, dtype=np.int64)
    h[: n - 1] = exp[n - 2 - np.arange(n - 1)]
    for array in (exp, log, h):
        array.setflags(write=False)
    return CodeTables(code, m, n, k, poly, exp, log, h)


# -----------------------------------------------------------------------------
# Syndromes
# -----------------------------------------------------------------------------

def syndrome(words, code):
    """(S, Q) of hard words of length n along the last axis."""
    t = tables(code)
    words = np.asarray(words, dtype=np.uint8)
    s = np.bitwise_xor.reduce(np.where(words != 0, t.h, 0), axis=-1)
    q = np.bitwise_xor.reduce(words.astype(np.int64), axis=-1)
    return s, q


def is_codeword(words, code):
    s, q = syndrome(words, code)
    return (s == 0) & (q == 0)


# -----------------------------------------------------------------------------
# Component encoder
# -----------------------------------------------------------------------------

def encode(info, code, short=0):
    """Codewords of length n from k - short information bits each.

    Positions 0 to short-1 are zero, short to k-1 hold ``info``, k to n-2 the
    BCH parity and n-1 the overall parity.
    """
    t = tables(code)
    info = np.asarray(info, dtype=np.uint8)
    if info.shape[-1] != t.k - short:
        raise ValueError(f"expected {t.k - short} information bits, got {info.shape[-1]}")
    words = np.zeros(info.shape[:-1] + (t.n,), dtype=np.uint8)
    words[..., short:t.k] = info
    s_info = np.bitwise_xor.reduce(np.where(words[..., : t.k] != 0, t.h[: t.k], 0), axis=-1)

    # Parity position k+i has H column a^(m-1-i), a single bit of the syndrome
    for i in range(t.m):
        words[..., t.k + i] = (s_info >> (t.m - 1 - i)) & 1
    words[..., t.n - 1] = np.bitwise_xor.reduce(words[..., : t.n - 1], axis=-1)
    return words


# -----------------------------------------------------------------------------
# Component hard decoder
# -----------------------------------------------------------------------------

def correction(s, q, code, short=0):
    """Outcome of single-error correction with the extended parity check.

    Returns (valid, position): position is the corrected code position, or
    -1 for a codeword needing no correction. Corrections below ``short`` are
    rejected.
    """
    t = tables(code)
    if s == 0 and q == 0:
        return True, -1
    if s == 0:
        position = t.n - 1
    elif q == 1:
        position = t.n - 2 - int(t.log[s])
    else:
        return False, -1
    if position < short:
        return False, -1
    return True, position


def hard_decode(word, code, short=0):
    """Decoded word, or None when the word is rejected."""
    word = np.array(word, dtype=np.uint8)
    s, q = syndrome(word, code)
    valid, position = correction(int(s), int(q), code, short)
    if not valid:
        return None
    if position >= 0:
        word[position] ^= 1
    return word


# -----------------------------------------------------------------------------
# Product code
# -----------------------------------------------------------------------------

def product_encode(info, cfg):
    """n1 x n2 code array from the (k1-s1) x (k2-s2) information bits.

    Leading axes of ``info`` are kept, so a stack of blocks encodes at once.
    """
    info = np.asarray(info, dtype=np.uint8)
    shape = (cfg.k1 - cfg.s1, cfg.k2 - cfg.s2)
    if info.shape[-2:] != shape:
        raise ValueError(f"information must be {shape}, got {info.shape[-2:]}")
    lead = info.shape[:-2]
    array = np.zeros(lead + (cfg.n1, cfg.n2), dtype=np.uint8)
    array[..., cfg.s1:cfg.k1, :] = encode(info, cfg.row_code, cfg.s2)
    columns = np.swapaxes(array[..., : cfg.k1, :], -1, -2)[..., cfg.s1:]
    array[...] = np.swapaxes(encode(columns, cfg.col_code, cfg.s1), -1, -2)
    return array


def product_check(array, cfg):
    """True when every row and every column of the n1 x n2 array is a codeword."""
    rows = is_codeword(array, cfg.row_code).all(axis=-1)
    columns = is_codeword(np.swapaxes(array, -1, -2), cfg.col_code).all(axis=-1)
    return rows & columns


def info_bits(array, cfg):
    """Information bits (rows s1 to k1-1, positions s2 to k2-1) of code arrays."""
    return np.asarray(array)[..., cfg.s1:cfg.k1, cfg.s2:cfg.k2]
