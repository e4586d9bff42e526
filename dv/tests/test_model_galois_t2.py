# =============================================================================
# test_model_galois_t2.py : t = 2 component codes against galois BCH
# =============================================================================
"""Every field is built on the specification's polynomial and runs in
galois's pure-Python mode, as in the t = 1 checks."""

import sys
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import code, engine  # noqa: E402
from pzmodel.config import CODES_T2, LineContext, beats, code_k, code_m, code_n  # noqa: E402

galois.GF2.compile("python-calculate")


@lru_cache(maxsize=None)
def reference(code_index):
    m = code_m(code_index)
    field = galois.GF(2**m, irreducible_poly=code.FIELD_POLY[m], compile="python-calculate")
    return galois.BCH(code_n(code_index) - 1, d=5, extension_field=field)


def shortenings(code_index):
    k = code_k(code_index)
    return sorted({0, 1, 31, k // 2, k - 1} & set(range(k)))


@pytest.mark.parametrize("code_index", CODES_T2)
def test_generator_polynomial(code_index):
    bch = reference(code_index)
    t = code.tables(code_index)
    assert bch.k == t.k == code_n(code_index) - 1 - 2 * code_m(code_index)
    assert int(bch.generator_poly) == t.generator


@pytest.mark.parametrize("code_index", CODES_T2)
def test_encoder_parities(code_index):
    bch = reference(code_index)
    n = code_n(code_index)
    rng = np.random.default_rng(400 + code_index)
    for short in shortenings(code_index):
        info = rng.integers(0, 2, (8, code_k(code_index) - short))
        ours = code.encode(info, code_index, short)
        theirs = np.asarray(bch.encode(info))
        assert not ours[:, :short].any()
        assert (ours[:, short:n - 1] == theirs).all()
        assert (ours[:, n - 1] == theirs.sum(axis=1) % 2).all()


def galois_decode(bch, received, short):
    """Pattern 0 by galois and the parity rule, for a stack of words.

    galois corrects e errors in positions short to n-2, or fails. Position
    n-1 is then flipped when the received parity plus e is odd, and a word
    is rejected when that makes more than two corrections. Rejected words
    come back as None.
    """
    received = np.atleast_2d(received)
    n = received.shape[1]
    decoded, found = bch.decode(received[:, short:n - 1], errors=True)
    results = []
    for word, message, count in zip(received, np.atleast_2d(decoded), np.atleast_1d(found)):
        count = int(count)
        if count < 0:
            results.append(None)
            continue
        expected = word.copy()
        expected[short:n - 1] = np.asarray(bch.encode(np.asarray(message)))
        if (int(word.sum()) + count) % 2:
            if count + 1 > 2:
                results.append(None)
                continue
            expected[n - 1] ^= 1
        results.append(expected)
    return results


@pytest.mark.parametrize("code_index", CODES_T2)
def test_hard_decoder(code_index):
    """Words with 0 to 4 errors anywhere outside the shortening, n-1 included."""
    bch = reference(code_index)
    n = code_n(code_index)
    rng = np.random.default_rng(500 + code_index)
    outcomes = set()
    for short in shortenings(code_index):
        words = code.encode(rng.integers(0, 2, (15, code_k(code_index) - short)), code_index,
                            short)
        errors = np.arange(len(words)) % 5
        received = words.copy()
        for word, count in zip(received, errors):
            word[rng.choice(np.arange(short, n), count, replace=False)] ^= 1
        expected = galois_decode(bch, received, short)
        for word, count, sent, theirs in zip(received, errors, words, expected):
            ours = code.hard_decode(word, code_index, short)
            if theirs is None:
                assert ours is None
                outcomes.add("rejected")
            else:
                assert ours is not None and (ours == theirs).all()
                outcomes.add("decoded" if count <= 2 else "miscorrected")
                if count <= 2:
                    assert (ours == sent).all()
    assert {"rejected", "decoded"} <= outcomes


@pytest.mark.parametrize("code_index", CODES_T2)
def test_hard_decoder_parity_cases(code_index):
    """One error beside n-1, n-1 alone, and two errors with odd parity."""
    bch = reference(code_index)
    n = code_n(code_index)
    rng = np.random.default_rng(600 + code_index)
    word = code.encode(rng.integers(0, 2, code_k(code_index)), code_index)
    for flips, decodes in (([n - 1], True), ([3, n - 1], True), ([n - 2, n - 1], True),
                           ([0, 5, n - 1], False), ([7], True), ([1, 2], True)):
        received = word.copy()
        received[flips] ^= 1
        expected = galois_decode(bch, received, 0)[0]
        ours = code.hard_decode(received, code_index)
        assert (expected is not None) == decodes
        if decodes:
            assert (ours == word).all() and (expected == word).all()
        else:
            assert ours is None


@pytest.mark.parametrize("code_index", CODES_T2[:3])
def test_engine_pattern_zero(code_index):
    """Pattern 0 of the engine on a full-confidence line is the hard decoder."""
    bch = reference(code_index)
    n = code_n(code_index)
    rng = np.random.default_rng(800 + code_index)
    for short in shortenings(code_index)[::2]:
        words = code.encode(rng.integers(0, 2, (12, code_k(code_index) - short)), code_index,
                            short)
        for word, count in zip(words, np.arange(len(words)) % 4):
            word[rng.choice(np.arange(short, n), count, replace=False)] ^= 1
        expected = galois_decode(bch, words, short)
        ctx = LineContext(code=code_index, short=short, beats=beats(code_index, short),
                          patterns=4)
        window = words[:, ctx.offset:].astype(np.int64)
        _, _, detail = engine.decode_lines(15 * (1 - 2 * window), np.zeros_like(window), ctx,
                                           detail=True)
        for line, theirs in enumerate(expected):
            assert detail.cand_valid[line, 0] == (theirs is not None)
            if theirs is None:
                continue
            flips = list(detail.cand_extra_pos[line, 0][detail.cand_extra[line, 0]])
            flips += list(detail.lrp_pos[line][detail.cand_lrp_flip[line, 0]])
            corrected = window[line].copy()
            corrected[flips] ^= 1
            assert (corrected == theirs[ctx.offset:]).all()
