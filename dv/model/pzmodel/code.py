# =============================================================================
# code.py : field tables, eBCH and product encoders
# =============================================================================
"""Component codes of the Penzance-TPC specification, section 2.

``tables(code)`` gives the field tables and H columns of one code,
``encode(info, code, short)`` the systematic eBCH codeword(s) of length n,
``hard_decode(word, code, short)`` the component hard decoder (single-error
plus parity for t = 1, the case table of ``locate_t2`` for t = 2) and
``product_encode(info, cfg)`` the n1 x n2 code array of a block. Bits are
NumPy uint8 arrays with position 0 first.
"""

from dataclasses import dataclass, replace
from functools import lru_cache

import numpy as np

from .config import code_k, code_m, code_n, code_t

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

    t: int = 1

    # t = 2 codes only
    generator: int = None           # g(x) = m1(x)*m3(x), bit i for x^i
    h3: np.ndarray = None           # H3 column, a^(3(n-2-j)), 0 at n-1
    inv_cube: np.ndarray = None     # S^-3, 0 at S = 0
    root: np.ndarray = None         # z with bit 0 clear and z^2 + z = c
    trace_one: np.ndarray = None    # no root exists for c
    parity_rows: np.ndarray = None  # (k, 2m) BCH parity of each information position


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
    if code_t(code) == 1:
        return CodeTables(code, m, n, k, poly, exp, log, h)
    return _tables_t2(CodeTables(code, m, n, k, poly, exp, log, h, t=2))


def multiply(a, b, tab):
    """Field product of element arrays through the log tables."""
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    product = tab.exp[(tab.log[a] + tab.log[b]) % (tab.n - 1)]
    return np.where((a == 0) | (b == 0), 0, product)


def _poly_mod(value, divisor):
    """Remainder of two GF(2) polynomials held as integers."""
    degree = divisor.bit_length() - 1
    while value.bit_length() - 1 >= degree:
        value ^= divisor << (value.bit_length() - 1 - degree)
    return value


def _minimal_poly(power, tab):
    """Minimal polynomial of a^power over GF(2), as an integer."""
    order = tab.n - 1
    conjugates = sorted({power * (1 << i) % order for i in range(tab.m)})
    coefficients = [1]  # over GF(2^m), constant term first
    for e in conjugates:
        root = int(tab.exp[e])
        shifted = [0] + coefficients
        scaled = [int(multiply(root, c, tab)) for c in coefficients] + [0]
        coefficients = [x ^ y for x, y in zip(shifted, scaled)]
    if any(c not in (0, 1) for c in coefficients):
        raise AssertionError(f"minimal polynomial of a^{power} is not binary")
    return sum(c << i for i, c in enumerate(coefficients))


def _carryless(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        b >>= 1
    return product


def _tables_t2(tab):
    m, n, k = tab.m, tab.n, tab.k
    order = n - 1

    # Generator and systematic parity of each information position
    generator = _carryless(_minimal_poly(1, tab), _minimal_poly(3, tab))
    if generator.bit_length() - 1 != 2 * m:
        raise AssertionError(f"g(x) of m = {m} has degree {generator.bit_length() - 1}")
    parity_rows = np.zeros((k, 2 * m), dtype=np.uint8)
    for j in range(k):
        remainder = _poly_mod(1 << (n - 2 - j), generator)
        parity_rows[j] = [(remainder >> (2 * m - 1 - i)) & 1 for i in range(2 * m)]

    # Syndrome and locator tables
    h3 = np.zeros(n, dtype=np.int64)
    h3[: n - 1] = tab.exp[3 * (n - 2 - np.arange(n - 1)) % order]
    inv_cube = np.zeros(n, dtype=np.int64)
    inv_cube[1:] = tab.exp[-3 * tab.log[1:] % order]
    root = np.zeros(n, dtype=np.int64)
    trace_one = np.ones(n, dtype=bool)
    for z in range(0, n, 2):
        c = int(multiply(z, z, tab)) ^ z
        root[c] = z
        trace_one[c] = False
    for array in (h3, inv_cube, root, trace_one, parity_rows):
        array.setflags(write=False)
    return replace(tab, generator=generator, h3=h3, inv_cube=inv_cube, root=root,
                   trace_one=trace_one, parity_rows=parity_rows)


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


def syndrome3(words, code):
    """S3 of hard words of a t = 2 code, along the last axis."""
    t = tables(code)
    words = np.asarray(words, dtype=np.uint8)
    return np.bitwise_xor.reduce(np.where(words != 0, t.h3, 0), axis=-1)


def is_codeword(words, code):
    s, q = syndrome(words, code)
    valid = (s == 0) & (q == 0)
    if code_t(code) == 2:
        valid &= syndrome3(words, code) == 0
    return valid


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
    if t.t == 2:
        parity = words[..., : t.k].astype(np.int64) @ t.parity_rows.astype(np.int64)
        words[..., t.k:t.n - 1] = parity & 1
        words[..., t.n - 1] = np.bitwise_xor.reduce(words[..., : t.n - 1], axis=-1)
        return words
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


def locate_t2(s1, s3, q, code):
    """Case table of a t = 2 line over arrays of (S1, S3, Q).

    Returns (valid, first, second): the code positions to flip, -1 where a
    slot is unused. The first slot holds n-1 alone, the single error X = S1,
    or X1 = S1*root(c). The second holds n-1 after X = S1, or X2 = X1 + S1.
    Shortening is not applied here.
    """
    t = tables(code)
    s1 = np.asarray(s1, dtype=np.int64)
    s3 = np.asarray(s3, dtype=np.int64)
    odd = np.asarray(q, dtype=np.int64) == 1
    no_error = (s1 == 0) & (s3 == 0)
    c = multiply(s3, t.inv_cube[s1], t) ^ 1
    single = (s1 != 0) & (c == 0)
    pair = (s1 != 0) & (c != 0) & ~t.trace_one[c] & ~odd
    x1 = np.where(pair, multiply(s1, t.root[c], t), s1)
    x2 = x1 ^ s1
    first = np.where(no_error & odd, t.n - 1, np.where(single | pair, t.n - 2 - t.log[x1], -1))
    second = np.where(single & ~odd, t.n - 1, np.where(pair, t.n - 2 - t.log[x2], -1))
    return no_error | single | pair, first, second


def correction_t2(s1, s3, q, code, short=0):
    """Outcome of the t = 2 case table for one line.

    Returns (valid, positions), with the positions to flip in slot order.
    A position below ``short`` rejects the word.
    """
    valid, first, second = (int(value) for value in locate_t2(s1, s3, q, code))
    positions = tuple(p for p in (first, second) if p >= 0)
    if not valid or any(p < short for p in positions):
        return False, ()
    return True, positions


def hard_decode(word, code, short=0):
    """Decoded word, or None when the word is rejected."""
    word = np.array(word, dtype=np.uint8)
    if code_t(code) == 2:
        s, q = syndrome(word, code)
        valid, positions = correction_t2(int(s), int(syndrome3(word, code)), int(q), code, short)
        if not valid:
            return None
        word[list(positions)] ^= 1
        return word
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
