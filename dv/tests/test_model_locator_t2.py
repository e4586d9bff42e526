# =============================================================================
# test_model_locator_t2.py : t = 2 case table against brute force
# =============================================================================
"""The expected outcome of every (S1, S3, Q) is found by listing the
syndromes of every error of weight two or less, with galois arithmetic on
the specification's field. The model's case table must locate exactly that
error and reject every syndrome that no such error gives."""

import sys
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import code  # noqa: E402
from pzmodel.config import CODES_T2, code_k, code_m, code_n  # noqa: E402


@lru_cache(maxsize=None)
def field(m):
    return galois.GF(2**m, irreducible_poly=code.FIELD_POLY[m], compile="python-calculate")


@lru_cache(maxsize=None)
def columns(code_index):
    """H1 and H3 columns of every position, n-1 last with zero columns."""
    m, n = code_m(code_index), code_n(code_index)
    gf = field(m)
    exponent = np.arange(n - 1)[::-1]
    h1 = np.zeros(n, dtype=np.int64)
    h3 = np.zeros(n, dtype=np.int64)
    h1[: n - 1] = np.asarray(gf(2) ** exponent)
    h3[: n - 1] = np.asarray(gf(2) ** (3 * exponent))
    return h1, h3


@lru_cache(maxsize=None)
def brute_force(code_index):
    """Map of (S1, S3, Q) to the error of weight 0, 1 or 2 that gives it."""
    n = code_n(code_index)
    h1, h3 = columns(code_index)
    errors = {(0, 0, 0): ()}
    for i in range(n):
        errors[(int(h1[i]), int(h3[i]), 1)] = (i,)
    first, second = np.triu_indices(n, 1)
    keys = zip((h1[first] ^ h1[second]).tolist(), (h3[first] ^ h3[second]).tolist())
    for key, i, j in zip(keys, first.tolist(), second.tolist()):
        key = key + (0,)
        if key in errors:
            raise AssertionError(f"two errors of weight two or less share syndrome {key}")
        errors[key] = (i, j)
    return errors


def every_syndrome(n):
    s1, s3, q = np.meshgrid(np.arange(n), np.arange(n), np.arange(2), indexing="ij")
    return s1.reshape(-1), s3.reshape(-1), q.reshape(-1)


@lru_cache(maxsize=None)
def field_tables(m):
    """Antilog, log and trace of every element, taken from galois once, since
    its pure-Python arithmetic is too slow for 2^(2m+1) syndromes."""
    gf = field(m)
    order = (1 << m) - 1
    antilog = np.asarray(gf(2) ** np.arange(order)).astype(np.int64)
    log = np.zeros(order + 1, dtype=np.int64)
    log[antilog] = np.arange(order)
    trace = np.asarray(gf(np.arange(order + 1)).field_trace()).astype(bool)
    return antilog, log, trace


def divide(a, b, m):
    """a/b for b != 0, by the galois tables."""
    antilog, log, _ = field_tables(m)
    quotient = antilog[(log[a] - log[b]) % ((1 << m) - 1)]
    return np.where(a == 0, 0, quotient)


def syndrome_classes(code_index, s1, s3, q):
    """Case of every syndrome by galois arithmetic: the class names of the
    specification's case table."""
    m = code_m(code_index)
    nonzero = s1 != 0
    ratio = np.zeros(len(s1), dtype=np.int64)
    cube = field_tables(m)[0][3 * field_tables(m)[1][s1[nonzero]] % ((1 << m) - 1)]
    ratio[nonzero] = divide(s3[nonzero], cube, m) ^ 1
    trace = field_tables(m)[2][ratio]
    classes = np.full(len(s1), "", dtype=object)
    classes[~nonzero & (s3 == 0) & (q == 0)] = "clean"
    classes[~nonzero & (s3 == 0) & (q == 1)] = "parity"
    classes[~nonzero & (s3 != 0)] = "s1_zero"
    single = nonzero & (ratio == 0)
    classes[single & (q == 1)] = "single_odd"
    classes[single & (q == 0)] = "single_even"
    pair = nonzero & (ratio != 0)
    classes[pair & trace] = "trace_one"
    classes[pair & ~trace & (q == 0)] = "pair"
    classes[pair & ~trace & (q == 1)] = "pair_odd"
    return classes


@pytest.mark.parametrize("code_index", CODES_T2)
def test_every_syndrome(code_index):
    n = code_n(code_index)
    errors = brute_force(code_index)
    s1, s3, q = every_syndrome(n)
    valid, first, second = code.locate_t2(s1, s3, q, code_index)
    for a, b, c, ok, x, y in zip(s1.tolist(), s3.tolist(), q.tolist(), valid.tolist(),
                                 first.tolist(), second.tolist()):
        expected = errors.get((a, b, c))
        located = tuple(sorted(p for p in (x, y) if p >= 0))
        if expected is None:
            assert not ok, f"S1={a} S3={b} Q={c} located {located}, expected rejection"
        else:
            assert ok and located == expected, f"S1={a} S3={b} Q={c}: {located} != {expected}"

    # Every row of the case table is reached, and its rejections are the table's
    classes = syndrome_classes(code_index, s1, s3, q)
    names = ("clean", "parity", "single_odd", "single_even", "pair", "pair_odd", "trace_one",
             "s1_zero")
    assert set(classes) == set(names)
    rejected = np.isin(classes, ("trace_one", "s1_zero", "pair_odd"))
    assert (valid == ~rejected).all()


@pytest.mark.parametrize("code_index", CODES_T2)
def test_slot_order(code_index):
    """First slot: n-1 alone, X = S1, or X1 = S1*z with z of bit 0 clear."""
    m, n = code_m(code_index), code_n(code_index)
    h1, _ = columns(code_index)
    s1, s3, q = every_syndrome(n)
    valid, first, second = code.locate_t2(s1, s3, q, code_index)
    unused = ~valid | (first < 0)
    assert (second[unused] < 0).all()
    alone = ~unused & (second < 0)
    assert (np.where(s1 == 0, first == n - 1, h1[first] == s1)[alone]).all()
    with_parity = ~unused & (second == n - 1)
    assert (h1[first] == s1)[with_parity].all() and (q[with_parity] == 0).all()
    pair = ~unused & (second >= 0) & (second < n - 1)
    assert pair.any()
    assert (divide(h1[first[pair]], s1[pair], m) & 1 == 0).all()


@pytest.mark.parametrize("code_index", CODES_T2[:2])
def test_shortened_positions_reject(code_index):
    n, k = code_n(code_index), code_k(code_index)
    errors = brute_force(code_index)
    s1, s3, q = every_syndrome(n)
    seen = 0
    for short in (1, 9, k - 1):
        for a, b, c in zip(s1.tolist(), s3.tolist(), q.tolist()):
            expected = errors.get((a, b, c))
            valid, positions = code.correction_t2(a, b, c, code_index, short)
            if expected is None or min(expected, default=n) < short:
                assert not valid and positions == ()
                seen += expected is not None
            else:
                assert valid and tuple(sorted(positions)) == expected
    assert seen > 0


@pytest.mark.parametrize("code_index", CODES_T2)
def test_three_errors_rejected(code_index):
    n, k = code_n(code_index), code_k(code_index)
    rng = np.random.default_rng(700 + code_index)
    words = code.encode(rng.integers(0, 2, (40, k)), code_index)
    for index, word in enumerate(words):
        positions = rng.choice(n - 1, 3, replace=False)
        if index % 2:
            positions[0] = n - 1
        word[positions] ^= 1
        assert code.hard_decode(word, code_index) is None
