# =============================================================================
# test_model_engine_t2.py : t = 2 half-iteration against a brute-force search
# =============================================================================
"""The reference below decodes each test word by looking its syndrome up in
a list of every error of weight two or less, built with galois arithmetic,
and then applies the decision and reliability steps as the specification
words them. It shares no code with the model beyond the line context."""

import sys
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import code, decoder, engine, floatmodel, grid  # noqa: E402
from pzmodel.config import (HI_TUNED, RULE_COMPETITOR, RULE_SIMPLIFIED,  # noqa: E402
                            BlockConfig, LineContext, beats, code_k, code_m, code_n,
                            code_t)

F_MAX, W_MAX, RP_MAX, SOFT_MAX = 63, 31, 63, 63


# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------

@lru_cache(maxsize=None)
def columns(code_index):
    m, n = code_m(code_index), code_n(code_index)
    gf = galois.GF(2**m, irreducible_poly=code.FIELD_POLY[m], compile="python-calculate")
    exponent = np.arange(n - 1)[::-1]
    h1 = [int(v) for v in np.asarray(gf(2) ** exponent)] + [0]
    h3 = [int(v) for v in np.asarray(gf(2) ** (3 * exponent))] + [0]
    return h1, h3


@lru_cache(maxsize=None)
def error_list(code_index):
    n = code_n(code_index)
    h1, h3 = columns(code_index)
    errors = {(0, 0, 0): ()}
    for i in range(n):
        errors[(h1[i], h3[i], 1)] = (i,)
        for j in range(i + 1, n):
            errors[(h1[i] ^ h1[j], h3[i] ^ h3[j], 0)] = (i, j)
    return errors


def syndrome(bits, code_index, offset):
    h1, h3 = columns(code_index)
    s1 = s3 = 0
    for g, bit in enumerate(bits):
        if bit:
            s1 ^= h1[offset + g]
            s3 ^= h3[offset + g]
    return s1, s3, sum(bits) & 1


def reference_line(r, w, ctx, seen):
    """(W, D, soft) of one line, and counts of the pattern outcomes in ``seen``."""
    width, offset = ctx.width, ctx.offset
    shortened = [offset + g < ctx.short for g in range(width)]
    rp = [min(RP_MAX, max(-RP_MAX, max(int(r[g]), -15) + ((ctx.alpha * int(w[g]) + 8) >> 4)))
          for g in range(width)]
    y = [0 if shortened[g] else int(rp[g] < 0) for g in range(width)]
    mag = [abs(v) for v in rp]
    lrp = [g for _, g in sorted((mag[g], g) for g in range(width) if not shortened[g])[:4]]

    candidates, entries = [], set(lrp)
    for t in range(ctx.patterns):
        word = list(y)
        for i in range(4):
            if t >> i & 1:
                word[lrp[i]] ^= 1
        found = error_list(ctx.code).get(syndrome(word, ctx.code, offset))
        if found is None:
            seen["rejected"] += 1
            continue
        if any(p < ctx.short for p in found):
            seen["shortened"] += 1
            continue
        for p in found:
            word[p - offset] ^= 1
            entries.add(p - offset)
        differs = frozenset(g for g in range(width) if word[g] != y[g])
        flipped = {lrp[i] for i in range(4) if t >> i & 1}
        seen["unflipped"] += bool(flipped - differs)
        seen["two"] += len(found) == 2
        candidates.append((sum(mag[g] for g in differs), t, differs))

    measured = set()
    if not candidates:
        seen["no_codeword"] += 1
        decision, f = frozenset(), [ctx.beta] * width
    else:
        md, _, decision = min(candidates)
        if ctx.rule == RULE_COMPETITOR:
            f = []
            for g in range(width):
                rivals = [mc for mc, _, d in candidates if (g in d) != (g in decision)]
                f.append(min(min(rivals) - md, F_MAX) if rivals else ctx.beta)
                if rivals:
                    measured.add(g)
        elif syndrome(y, ctx.code, offset) == (0, 0, 0):
            seen["gamma"] += 1
            f = [ctx.gamma] * width
        else:
            rivals = [c for c in candidates if c[2] != decision]
            f = [ctx.beta] * width
            if rivals:
                mc, _, competitor = min(rivals)
                measured = set(competitor ^ decision)
                for g in measured:
                    f[g] = min(mc - md, F_MAX)

    # Gaps are measured only at the line's reliability entries
    assert measured <= entries and len(entries) <= 4 + 2 * ctx.patterns

    out_w, out_d, out_soft = [], [], []
    for g in range(width):
        if shortened[g]:
            out_w.append(W_MAX)
            out_d.append(0)
            out_soft.append(SOFT_MAX)
            continue
        d = y[g] ^ (g in decision)
        signed = f[g] * (1 - 2 * d)
        out_w.append(max(-W_MAX, min(W_MAX, signed - rp[g])))
        out_d.append(d)
        out_soft.append(signed if g in measured else max(-SOFT_MAX, min(SOFT_MAX, rp[g] + signed)))
    return out_w, out_d, out_soft


# -----------------------------------------------------------------------------
# Random lines
# -----------------------------------------------------------------------------

def context(code_index, short, **fields):
    return LineContext(code=code_index, short=short, beats=beats(code_index, short), **fields)


def noisy_lines(rng, ctx, count, scale, error_rate):
    k = code_k(ctx.code)
    words = code.encode(rng.integers(0, 2, (count, k - ctx.short)), ctx.code, ctx.short)
    window = words[:, ctx.offset:]
    noise = rng.normal(0.0, 1.0, window.shape) * scale * 0.6
    flips = rng.random(window.shape) < error_rate
    r = np.clip(np.round((1 - 2 * (window ^ flips)) * scale + noise), -16, 15).astype(np.int64)
    w = rng.integers(-31, 32, window.shape) if rng.random() < 0.5 else np.zeros_like(r)
    return r, w


@pytest.mark.parametrize("rule", [RULE_COMPETITOR, RULE_SIMPLIFIED])
def test_lines_match_the_reference(rule):
    rng = np.random.default_rng(2000 + rule)
    seen = dict(rejected=0, shortened=0, unflipped=0, two=0, no_codeword=0, gamma=0)
    for trial in range(36):
        code_index = (4, 5, 4, 5, 6, 7)[trial % 6]
        k = code_k(code_index)
        short = [0, k - 1, int(rng.integers(0, k)), 3][trial // 6 % 4]
        ctx = context(code_index, short, patterns=(4, 8, 16)[trial % 3], rule=rule,
                      alpha=int(rng.integers(0, 32)), beta=int(rng.integers(0, 64)),
                      gamma=int(rng.integers(0, 64)))
        lines = {6: 4, 7: 2}.get(code_index, 10)
        r, w = noisy_lines(rng, ctx, lines, scale=float(rng.choice([3.0, 6.0, 15.0])),
                           error_rate=float(rng.choice([0.0, 0.03, 0.08])))
        out_w, out_d, out_soft = engine.decode_lines(r, w, ctx, soft=True)
        for line in range(lines):
            expected = reference_line(r[line], w[line], ctx, seen)
            assert out_w[line].tolist() == expected[0], f"W, trial {trial} line {line}"
            assert out_d[line].tolist() == expected[1], f"D, trial {trial} line {line}"
            assert out_soft[line].tolist() == expected[2], f"soft, trial {trial} line {line}"
            scalar = engine.decode_line_scalar(r[line], w[line], ctx, soft=True)
            assert list(scalar[:3]) == list(expected)
    for case, count in seen.items():
        if case != ("gamma" if rule == RULE_COMPETITOR else ""):
            assert count > 0, f"no line exercised {case}"


# -----------------------------------------------------------------------------
# Directed lines
# -----------------------------------------------------------------------------

def test_located_position_on_a_flipped_lrp_unflips_it():
    """All-zero (32,21) line with one strong error at 5 and LRPs 1 to 4.

    A pattern that flips one LRP leaves two errors, which the pair case
    locates at 5 and at that LRP, so the LRP flip is undone and the candidate
    is the codeword again with metric |R'_5| = 9. Two flipped LRPs leave
    three errors and are rejected.
    """
    ctx = context(4, 0, patterns=16, rule=RULE_COMPETITOR, beta=20)
    r = np.full((1, 32), 12)
    r[0, 1:5] = [1, 2, 3, 4]
    r[0, 5] = -9
    out_w, out_d, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True)
    assert detail.lrp_pos[0].tolist() == [1, 2, 3, 4]
    for pattern in (0, 1, 2, 4, 8):
        assert detail.cand_valid[0, pattern]
        assert detail.cand_metric[0, pattern] == 9
        assert not detail.cand_lrp_flip[0, pattern].any()
        assert detail.cand_extra_pos[0, pattern][detail.cand_extra[0, pattern]].tolist() == [5]
    for pattern in (3, 5, 6, 9, 10, 12):
        assert not detail.cand_valid[0, pattern]
    assert not out_d.any()


def test_single_error_with_even_parity_flips_n_minus_1():
    ctx = context(5, 0, patterns=4, rule=RULE_COMPETITOR, beta=20)
    r = np.full((1, 64), 14)
    r[0, [7, 63]] = -13
    r[0, 20:24] = [1, 2, 3, 4]
    out_w, out_d, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True)
    assert detail.decision[0] == 0 and detail.cand_metric[0, 0] == 26
    assert sorted(detail.cand_extra_pos[0, 0].tolist()) == [7, 63]
    assert not out_d.any()


def test_zero_syndrome_simplified_uses_gamma():
    ctx = context(6, 0, patterns=16, rule=RULE_SIMPLIFIED, beta=20, gamma=40)
    r = np.full((1, 128), 15)
    out_w, out_d = engine.decode_lines(r, np.zeros_like(r), ctx)
    assert out_w[0].tolist() == [25] * 128 and not out_d.any()


def test_long_line_stacks_split_and_join():
    """More lines than the search takes at once give the same W, D and detail."""
    rng = np.random.default_rng(22)
    ctx = context(4, 5, patterns=16, rule=RULE_SIMPLIFIED, alpha=8, beta=18, gamma=30)
    r, w = noisy_lines(rng, ctx, engine.T2_CHUNK * 2 + 50, scale=5.0, error_rate=0.05)
    whole = engine.decode_lines(r, w, ctx, detail=True, soft=True)
    for start in range(0, len(r), 700):
        part = slice(start, start + 700)
        piece = engine.decode_lines(r[part], w[part], ctx, detail=True, soft=True)
        for expected, seen in zip(piece[:3], whole[:3]):
            assert (seen[part] == expected).all()
        assert (whole[3].cand_metric[part] == piece[3].cand_metric).all()
        assert (whole[3].s3[part] == piece[3].s3).all()


def test_integer_and_float_search_agree():
    """The floating-point model runs the same search on real-valued R'."""
    rng = np.random.default_rng(21)
    for code_index in (4, 5):
        rp = rng.integers(-40, 41, (200, code_n(code_index)))
        for rule in (RULE_COMPETITOR, RULE_SIMPLIFIED):
            cd, f, _ = engine.chase(rp, code_index, 0, 0, 16, rule, 7, 9, None)
            cd_float, f_float, _ = engine.chase(rp.astype(float), code_index, 0, 0, 16, rule,
                                                7.0, 9.0, None)
            assert (cd == cd_float).all() and (f == f_float).all()


# -----------------------------------------------------------------------------
# Blocks of mixed t
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("row_code, col_code", [(0, 5), (6, 1), (4, 4)])
def test_mixed_block_corrects_known_errors(row_code, col_code):
    """Two hard errors in one row and one in another are corrected whatever
    the two codes, since every column then holds at most one error."""
    cfg = BlockConfig(row_code=row_code, col_code=col_code, row_short=2, col_short=1,
                      hi=HI_TUNED)
    rng = np.random.default_rng(30 + row_code)
    info = rng.integers(0, 2, (2, cfg.k1 - cfg.s1, cfg.k2 - cfg.s2), dtype=np.uint8)
    arrays = code.product_encode(info, cfg)
    for array in arrays:
        assert code.product_check(array, cfg)
        for lines, line_code in ((array, row_code), (array.T, col_code)):
            for line in lines:
                s1, s3, q = syndrome(line, line_code, 0)
                assert s1 == 0 and q == 0 and (s3 == 0 or code_t(line_code) == 1)
    received = 1 - 2 * grid.code_to_grid(arrays, cfg).astype(np.int64)
    r = 12 * received
    rows, cols = grid.shape(cfg)
    r[:, rows - 3, [cols - 9, cols - 4]] *= -1
    r[:, rows - 7, cols - 2] *= -1
    decisions = decoder.decode_blocks(r, cfg)
    assert (decisions == grid.code_to_grid(arrays, cfg)).all()
    assert all(decoder.final_check(d, cfg) for d in decisions)
    y = r.astype(float) / 12
    floating = floatmodel.decode_blocks(y, cfg, schedule=floatmodel.SCHEDULE_T2)
    assert (floating == grid.code_to_grid(arrays, cfg)).all()
