# =============================================================================
# test_model_engine.py : half-iteration model against its scalar form
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import code, engine  # noqa: E402
from pzmodel.config import (RULE_COMPETITOR, RULE_SIMPLIFIED, LineContext, beats,  # noqa: E402
                            code_k)


def context(code_index, short, **fields):
    return LineContext(code=code_index, short=short, beats=beats(code_index, short), **fields)


def noisy_lines(rng, ctx, count, scale=6.0, error_rate=0.05):
    """R near a codeword with a few strong errors, W random or zero."""
    k = code_k(ctx.code)
    words = code.encode(rng.integers(0, 2, (count, k - ctx.short)), ctx.code, ctx.short)
    window = words[:, ctx.offset:]
    noise = rng.normal(0.0, 1.0, window.shape) * scale * 0.6
    flips = rng.random(window.shape) < error_rate
    soft = (1 - 2 * (window ^ flips)) * scale + noise
    r = np.clip(np.round(soft), -16, 15).astype(np.int64)
    w = rng.integers(-31, 32, window.shape) if rng.random() < 0.5 else np.zeros_like(r)
    return r, w


# -----------------------------------------------------------------------------
# Vectorised against scalar
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("rule", [RULE_COMPETITOR, RULE_SIMPLIFIED])
@pytest.mark.parametrize("patterns", [4, 8, 16])
def test_vectorised_matches_scalar(rule, patterns):
    rng = np.random.default_rng(1000 + 10 * rule + patterns)
    seen = dict(no_codeword=0, zero_syndrome=0, folded=0, tie=0, saturated=0)
    for trial in range(24):
        code_index = trial % 4
        k = code_k(code_index)
        short = [0, k - 1, int(rng.integers(0, k)), 31 + trial % 3][trial // 4 % 4] % k
        ctx = context(code_index, short, patterns=patterns, rule=rule,
                      alpha=int(rng.integers(0, 32)), beta=int(rng.integers(0, 64)),
                      gamma=int(rng.integers(0, 64)))
        r, w = noisy_lines(rng, ctx, 12, scale=float(rng.choice([2.0, 6.0, 15.0])))
        out_w, out_d, detail = engine.decode_lines(r, w, ctx, detail=True)
        for line in range(len(r)):
            scalar_w, scalar_d = engine.decode_line_scalar(r[line], w[line], ctx)
            assert out_w[line].tolist() == scalar_w, f"W differs, trial {trial} line {line}"
            assert out_d[line].tolist() == scalar_d, f"D differs, trial {trial} line {line}"
        seen["no_codeword"] += int((detail.decision < 0).sum())
        seen["zero_syndrome"] += int(((detail.s == 0) & (detail.q == 0)).sum())
        seen["folded"] += int((detail.cand_lrp_flip != engine.PATTERN_BITS[None]).any(axis=2)
                              [detail.cand_valid].sum())
        seen["tie"] += int((np.diff(detail.lrp_mag, axis=1) == 0).sum())
        seen["saturated"] += int((np.abs(out_w) == 31).sum())
    # The random lines must reach every case that the comparison is meant to cover.
    for case, count in seen.items():
        assert count > 0, f"no line exercised {case}"


def test_mixed_contexts_group_back_in_order():
    rng = np.random.default_rng(7)
    contexts, rs, ws = [], [], []
    for index in range(40):
        code_index = index % 4
        ctx = context(code_index, index % 9, patterns=[4, 8, 16][index % 3], rule=index % 2,
                      alpha=index % 32, beta=20, gamma=30, seq=index, void=index % 7 == 0)
        r, w = noisy_lines(rng, ctx, 1)
        contexts.append(ctx)
        rs.append(r[0])
        ws.append(w[0])
    out_w, out_d = engine.decode_lines(rs, ws, contexts)
    for ctx, r, w, line_w, line_d in zip(contexts, rs, ws, out_w, out_d):
        scalar_w, scalar_d = engine.decode_line_scalar(r, w, ctx)
        assert line_w.tolist() == scalar_w
        assert line_d.tolist() == scalar_d
    beats_out = engine.response_beats(contexts, rs, ws)
    assert len(beats_out) == sum(ctx.beats for ctx in contexts)
    assert beats_out[0]["sol"] and beats_out[-1]["eol"]


# -----------------------------------------------------------------------------
# Directed lines
# -----------------------------------------------------------------------------

def test_full_confidence_codeword_competitor():
    """All-zero line at R = +15: weights follow from the code alone.

    Single flips are corrected back to y, pairs and the quadruple are
    rejected, and each triple gains one correction outside the LRPs, so the
    three LRPs and that position differ from Cd with metric 4*15 = 60.
    """
    for code_index in range(4):
        tab = code.tables(code_index)
        ctx = context(code_index, 0, patterns=16, rule=RULE_COMPETITOR, beta=20, gamma=40)
        r = np.full((1, ctx.width), 15)
        out_w, out_d = engine.decode_lines(r, np.zeros_like(r), ctx)
        expected = np.full(ctx.width, 20 - 15)
        lrps = [0, 1, 2, 3]
        expected[lrps] = 31
        for triple in ([0, 1, 2], [0, 1, 3], [0, 2, 3], [1, 2, 3]):
            syndrome = int(np.bitwise_xor.reduce(tab.h[triple]))
            expected[tab.n - 2 - int(tab.log[syndrome])] = 31
        assert out_w[0].tolist() == expected.tolist()
        assert not out_d.any()


def test_full_confidence_codeword_simplified_uses_gamma():
    ctx = context(1, 0, patterns=16, rule=RULE_SIMPLIFIED, beta=20, gamma=40)
    r = np.full((1, ctx.width), 15)
    out_w, out_d = engine.decode_lines(r, np.zeros_like(r), ctx)
    assert out_w[0].tolist() == [25] * ctx.width
    assert not out_d.any()


def test_ties_go_to_the_lowest_position():
    ctx = context(2, 5, patterns=16, rule=RULE_COMPETITOR, beta=10)
    r = np.full((1, ctx.width), 7)
    r[0, [40, 41, 90, 20, 100]] = 3
    _, _, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True)
    assert detail.lrp_pos[0].tolist() == [20, 40, 41, 90]
    r = np.full((1, ctx.width), 7)
    _, _, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True)
    assert detail.lrp_pos[0].tolist() == [5, 6, 7, 8]


def test_no_codeword_gives_beta_everywhere():
    rng = np.random.default_rng(11)
    found = 0
    for rule in (RULE_COMPETITOR, RULE_SIMPLIFIED):
        ctx = context(0, 20, patterns=4, rule=rule, alpha=0, beta=9, gamma=50)
        r = rng.integers(-15, 16, (400, ctx.width))
        r[:, :20] = 15
        out_w, out_d, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True)
        none = detail.decision < 0
        found += int(none.sum())
        y = (r[none] < 0) & (np.arange(ctx.width) >= 20)
        expected = np.clip(np.where(y, -9, 9) - r[none], -31, 31)
        expected[:, :20] = 31
        assert (out_w[none] == expected).all()
        assert (out_d[none] == y).all()
    assert found > 0


def test_decision_is_a_codeword_and_shortened_positions_hold():
    rng = np.random.default_rng(12)
    for code_index in range(4):
        short = code_k(code_index) - 1
        ctx = context(code_index, short, patterns=16, rule=RULE_COMPETITOR, alpha=16, beta=30)
        r, w = noisy_lines(rng, ctx, 50, scale=4.0, error_rate=0.1)
        r[:, : short - ctx.offset] = rng.integers(-16, 16, (50, short - ctx.offset))
        out_w, out_d, detail = engine.decode_lines(r, w, ctx, detail=True)
        grid_short = short - ctx.offset
        assert (out_w[:, :grid_short] == 31).all()
        assert not out_d[:, :grid_short].any()
        found = detail.decision >= 0
        words = np.zeros((len(r), ctx.n), dtype=np.uint8)
        words[:, ctx.offset:] = out_d
        assert code.is_codeword(words[found], code_index).all()


def test_saturation_of_r_prime_and_w():
    ctx = context(0, 0, patterns=16, rule=RULE_COMPETITOR, alpha=31, beta=63)
    r = np.where(np.arange(32) % 2 == 0, 15, -16)[None, :]
    w = np.where(np.arange(32) % 2 == 0, 31, -31)[None, :]
    rp = engine.soft_input(r, w, ctx.alpha)
    assert rp[0, 0] == 63 and rp[0, 1] == -63
    out_w, _ = engine.decode_lines(r, w, ctx)
    assert np.abs(out_w).max() == 31
    scalar_w, _ = engine.decode_line_scalar(r[0], w[0], ctx)
    assert out_w[0].tolist() == scalar_w


def test_soft_input_rounds_half_up():
    # alpha*W = 8 and -8 are exact halves: (8+8)>>4 = 1 and (-8+8)>>4 = 0.
    assert engine.soft_input([0, 0, 0], [1, -1, -3], 8).tolist() == [1, 0, -1]


def test_void_line():
    ctx = context(1, 3, void=True)
    r = np.zeros((2, ctx.width), dtype=np.int64)
    out_w, out_d = engine.decode_lines(r, r, ctx)
    assert (out_w == 31).all() and not out_d.any()
    assert engine.decode_line_scalar(r[0], r[0], ctx) == ([31] * ctx.width, [0] * ctx.width)


def test_patterns_beyond_p_are_invalid():
    rng = np.random.default_rng(13)
    for patterns in (4, 8):
        ctx = context(1, 0, patterns=patterns, beta=5)
        r, w = noisy_lines(rng, ctx, 30)
        _, _, detail = engine.decode_lines(r, w, ctx, detail=True)
        assert not detail.cand_valid[:, patterns:].any()
        assert detail.cand_valid[:, :patterns].any()


# -----------------------------------------------------------------------------
# Bypass lines
# -----------------------------------------------------------------------------

def test_bypass_line_passes_decisions():
    """W = 0, D = d and soft 0, with +31, 0 and +63 below the shortening."""
    rng = np.random.default_rng(23)
    for code_index in range(8):
        k = code_k(code_index)
        for short in (0, 7, k - 1):
            ctx = context(code_index, short, bypass=True, alpha=int(rng.integers(0, 32)),
                          beta=int(rng.integers(0, 64)), gamma=int(rng.integers(0, 64)))
            r, w = noisy_lines(rng, ctx, 5)
            d = rng.integers(0, 2, r.shape)
            out_w, out_d, soft = engine.decode_lines(r, w, ctx, soft=True, d=d)
            cut = max(short - ctx.offset, 0)
            for line in range(len(r)):
                assert out_w[line].tolist() == [31] * cut + [0] * (ctx.width - cut)
                assert out_d[line].tolist() == [0] * cut + d[line, cut:].tolist()
                assert soft[line].tolist() == [63] * cut + [0] * (ctx.width - cut)
                scalar = engine.decode_line_scalar(r[line], w[line], ctx, soft=True, d=d[line])
                assert scalar[0] == out_w[line].tolist()
                assert scalar[1] == out_d[line].tolist()
                assert scalar[2] == soft[line].tolist()


def test_bypass_void_line_keeps_void_values():
    ctx = context(2, 9, bypass=True, void=True)
    r = np.full((1, ctx.width), -7)
    out_w, out_d, soft = engine.decode_lines(r, r, ctx, soft=True, d=np.ones_like(r))
    assert out_w[0].tolist() == [31] * ctx.width
    assert not out_d.any()
    assert soft[0].tolist() == [63] * ctx.width


def test_bypass_needs_decisions():
    ctx = context(0, 0, bypass=True)
    r = np.zeros((1, ctx.width), dtype=np.int64)
    with pytest.raises(ValueError):
        engine.decode_lines(r, r, ctx)


def test_bypass_lines_leave_decoded_lines_alone():
    """Decoded lines mixed with bypass lines of the same context fields give
    the outputs they give alone."""
    rng = np.random.default_rng(29)
    contexts, rs, ws, ds = [], [], [], []
    for index in range(48):
        ctx = context(index % 8, index % 5, patterns=[4, 8, 16][index % 3], rule=index % 2,
                      alpha=9, beta=20, gamma=30, seq=index, void=index % 11 == 0,
                      bypass=index % 3 == 1)
        r, w = noisy_lines(rng, ctx, 1)
        contexts.append(ctx)
        rs.append(r[0])
        ws.append(w[0])
        ds.append(rng.integers(0, 2, ctx.width) if ctx.bypass else None)
    out_w, out_d, soft = engine.decode_lines(rs, ws, contexts, soft=True, d=ds)
    for ctx, r, w, d, line_w, line_d, line_soft in zip(contexts, rs, ws, ds, out_w, out_d, soft):
        alone = engine.decode_line_scalar(r, w, ctx, soft=True, d=d)
        assert line_w.tolist() == alone[0]
        assert line_d.tolist() == alone[1]
        assert line_soft.tolist() == alone[2]
        if not ctx.bypass:
            plain = engine.decode_lines(r[None], w[None], ctx, soft=True)
            assert line_w.tolist() == plain[0][0].tolist()
            assert line_soft.tolist() == plain[2][0].tolist()
    beats_out = engine.response_beats(contexts, rs, ws, d=ds)
    assert len(beats_out) == sum(ctx.beats for ctx in contexts)
