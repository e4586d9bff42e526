# =============================================================================
# test_model_galois.py : component code checked against galois BCH
# =============================================================================
"""The galois BCH class defaults to other field polynomials for m = 6 and 7,
so every code is built on the specification's polynomial explicitly. Fields
run in galois's pure-Python mode, which avoids minutes of JIT compilation."""

import sys
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import code  # noqa: E402
from pzmodel.config import code_k, code_m, code_n  # noqa: E402

galois.GF2.compile("python-calculate")


@lru_cache(maxsize=None)
def reference(code_index):
    m = code_m(code_index)
    field = galois.GF(2**m, irreducible_poly=code.FIELD_POLY[m], compile="python-calculate")
    return galois.BCH(code_n(code_index) - 1, d=3, extension_field=field)


def shortenings(code_index):
    k = code_k(code_index)
    return sorted({0, 1, 31, k // 2, k - 1} & set(range(k)))


@pytest.mark.parametrize("code_index", [0, 1, 2, 3])
def test_generator_is_the_field_polynomial(code_index):
    bch = reference(code_index)
    t = code.tables(code_index)
    assert bch.k == t.k
    assert int(bch.generator_poly) == t.poly


@pytest.mark.parametrize("code_index", [0, 1, 2, 3])
def test_encoder_parities(code_index):
    bch = reference(code_index)
    n = code_n(code_index)
    rng = np.random.default_rng(200 + code_index)
    for short in shortenings(code_index):
        info = rng.integers(0, 2, (8, code_k(code_index) - short))
        ours = code.encode(info, code_index, short)
        theirs = np.asarray(bch.encode(info))
        assert not ours[:, :short].any()
        assert (ours[:, short:n - 1] == theirs).all()
        assert (ours[:, n - 1] == theirs.sum(axis=1) % 2).all()


@pytest.mark.parametrize("code_index", [0, 1, 2, 3])
def test_hard_decoder(code_index):
    """Words with 0 to 3 errors, judged by galois and the overall parity.

    galois corrects the BCH part (or reports -1 when the error would fall in
    the shortening). The extended decoder then accepts a correction only with
    odd overall parity, and corrects the parity bit when the BCH part is
    clean and the parity is odd.
    """
    bch = reference(code_index)
    n = code_n(code_index)
    rng = np.random.default_rng(300 + code_index)
    outcomes = set()
    for short in shortenings(code_index):
        for errors in range(4):
            info = rng.integers(0, 2, (6, code_k(code_index) - short))
            words = code.encode(info, code_index, short)
            for word in words:
                received = word.copy()
                received[rng.choice(np.arange(short, n), errors, replace=False)] ^= 1
                decoded, found = bch.decode(received[short:n - 1], errors=True)
                parity = int(received.sum() % 2)
                if found < 0 or (found == 1 and parity == 0):
                    expected = None
                else:
                    expected = received.copy()
                    expected[short:n - 1] = np.asarray(bch.encode(np.asarray(decoded)))
                    if found == 0 and parity == 1:
                        expected[n - 1] ^= 1
                ours = code.hard_decode(received, code_index, short)
                if expected is None:
                    assert ours is None
                    outcomes.add("rejected")
                else:
                    assert ours is not None and (ours == expected).all()
                    outcomes.add("decoded")
    assert outcomes == {"rejected", "decoded"}
