# =============================================================================
# test_model_soft.py : soft output of the half-iteration
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, decoder, engine, grid  # noqa: E402
from pzmodel.config import (RULE_COMPETITOR, RULE_SIMPLIFIED, BlockConfig,  # noqa: E402
                            LineContext, beats, code_k)
from pzmodel.engine import (SOURCE_BETA, SOURCE_GAMMA, SOURCE_GAP, SOURCE_NONE,  # noqa: E402
                            SOURCE_SHORT)


def context(code_index, short, **fields):
    return LineContext(code=code_index, short=short, beats=beats(code_index, short), **fields)


def noisy_lines(rng, ctx, count, scale=6.0, error_rate=0.05):
    k = code_k(ctx.code)
    words = code.encode(rng.integers(0, 2, (count, k - ctx.short)), ctx.code, ctx.short)
    window = words[:, ctx.offset:]
    noise = rng.normal(0.0, 1.0, window.shape) * scale * 0.6
    flips = rng.random(window.shape) < error_rate
    values = (1 - 2 * (window ^ flips)) * scale + noise
    r = np.clip(np.round(values), -16, 15).astype(np.int64)
    w = rng.integers(-31, 32, window.shape) if rng.random() < 0.5 else np.zeros_like(r)
    return r, w


def expected_soft(detail, d):
    """Step 11 written out from R', F, D and the source of F."""
    signed = np.where(d == 1, -detail.f, detail.f)
    value = np.where(detail.source == SOURCE_GAP, signed, np.clip(detail.rp + signed, -63, 63))
    return np.where(detail.source == SOURCE_SHORT, 63, value)


# -----------------------------------------------------------------------------
# Definition over random lines
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("rule", [RULE_COMPETITOR, RULE_SIMPLIFIED])
@pytest.mark.parametrize("patterns", [4, 8, 16])
def test_soft_matches_scalar_and_definition(rule, patterns):
    rng = np.random.default_rng(2000 + 10 * rule + patterns)
    seen = {source: 0 for source in (SOURCE_GAP, SOURCE_BETA, SOURCE_NONE, SOURCE_SHORT)}
    if rule == RULE_SIMPLIFIED:
        seen[SOURCE_GAMMA] = 0
    for trial in range(24):
        code_index = trial % 4
        k = code_k(code_index)
        short = [0, k - 1, int(rng.integers(0, k)), 31 + trial % 3][trial // 4 % 4] % k
        ctx = context(code_index, short, patterns=patterns, rule=rule,
                      alpha=int(rng.integers(0, 32)), beta=int(rng.integers(0, 64)),
                      gamma=int(rng.integers(0, 64)))
        r, w = noisy_lines(rng, ctx, 12, scale=float(rng.choice([2.0, 6.0, 15.0])))
        out_w, out_d, soft, detail = engine.decode_lines(r, w, ctx, detail=True, soft=True)
        assert (soft == expected_soft(detail, out_d)).all()
        assert np.abs(soft).max() <= 63
        for line in range(len(r)):
            scalar = engine.decode_line_scalar(r[line], w[line], ctx, soft=True)
            assert scalar[0] == out_w[line].tolist() and scalar[1] == out_d[line].tolist()
            assert scalar[2] == soft[line].tolist(), f"soft differs, trial {trial} line {line}"
            assert scalar[3] == detail.source[line].tolist(), f"source differs, trial {trial}"
        for source in seen:
            seen[source] += int((detail.source == source).sum())
    for source, count in seen.items():
        assert count > 0, f"no position took F from source {source}"


def test_gap_positions_ignore_r_prime():
    rng = np.random.default_rng(21)
    ctx = context(1, 0, patterns=16, rule=RULE_COMPETITOR, alpha=10, beta=25)
    r, w = noisy_lines(rng, ctx, 200, scale=5.0, error_rate=0.08)
    _, out_d, soft, detail = engine.decode_lines(r, w, ctx, detail=True, soft=True)
    gap = detail.source == SOURCE_GAP
    assert gap.any()
    assert (soft[gap] == np.where(out_d[gap] == 1, -detail.f[gap], detail.f[gap])).all()
    constant = detail.source == SOURCE_BETA
    assert (soft[constant] == np.clip(detail.rp[constant]
                                      + np.where(out_d[constant] == 1, -25, 25), -63, 63)).all()


# -----------------------------------------------------------------------------
# Directed lines
# -----------------------------------------------------------------------------

def test_full_confidence_codeword_competitor_gap_and_beta():
    """All R = +15: the LRPs and the four triple corrections have a
    competitor at metric 60, every other position takes beta."""
    for code_index in range(4):
        tab = code.tables(code_index)
        ctx = context(code_index, 0, patterns=16, rule=RULE_COMPETITOR, beta=20, gamma=40)
        r = np.full((1, ctx.width), 15)
        _, out_d, soft, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True,
                                                     soft=True)
        expected = np.full(ctx.width, 15 + 20)
        measured = [0, 1, 2, 3]
        for triple in ([0, 1, 2], [0, 1, 3], [0, 2, 3], [1, 2, 3]):
            syndrome = int(np.bitwise_xor.reduce(tab.h[triple]))
            measured.append(tab.n - 2 - int(tab.log[syndrome]))
        expected[measured] = 60
        assert soft[0].tolist() == expected.tolist()
        assert sorted(np.nonzero(detail.source[0] == SOURCE_GAP)[0].tolist()) == sorted(measured)
        assert not out_d.any()


def test_zero_syndrome_simplified_uses_gamma():
    ctx = context(1, 0, patterns=16, rule=RULE_SIMPLIFIED, beta=20, gamma=40)
    r = np.full((1, ctx.width), 15)
    _, _, soft, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True, soft=True)
    assert soft[0].tolist() == [55] * ctx.width
    assert (detail.source == SOURCE_GAMMA).all()


def test_no_codeword_gives_r_prime_plus_beta():
    rng = np.random.default_rng(11)
    found = 0
    for rule in (RULE_COMPETITOR, RULE_SIMPLIFIED):
        ctx = context(0, 20, patterns=4, rule=rule, alpha=0, beta=9, gamma=50)
        r = rng.integers(-15, 16, (400, ctx.width))
        r[:, :20] = 15
        _, out_d, soft, detail = engine.decode_lines(r, np.zeros_like(r), ctx, detail=True,
                                                     soft=True)
        none = detail.decision < 0
        found += int(none.sum())
        expected = np.clip(r[none] + np.where(out_d[none] == 1, -9, 9), -63, 63)
        expected[:, :20] = 63
        assert (soft[none] == expected).all()
        assert (detail.source[none][:, 20:] == SOURCE_NONE).all()
    assert found > 0


def test_saturation_at_both_ends():
    """A codeword at full confidence with R' = +-63 and gamma 40 saturates."""
    rng = np.random.default_rng(5)
    ctx = context(0, 0, patterns=16, rule=RULE_SIMPLIFIED, alpha=31, beta=10, gamma=40)
    word = code.encode(rng.integers(0, 2, (1, code_k(0))), 0, 0)[0]
    assert word.any() and not word.all()
    r = np.where(word == 1, -15, 15)[None, :]
    w = np.where(word == 1, -31, 31)[None, :]
    _, out_d, soft = engine.decode_lines(r, w, ctx, soft=True)
    assert (out_d[0] == word).all()
    assert soft[0].tolist() == np.where(word == 1, -63, 63).tolist()


def test_soft_is_never_minus_64():
    ctx = context(0, 0, patterns=16, rule=RULE_COMPETITOR, alpha=31, beta=63)
    r = np.full((1, 32), -16)
    w = np.full((1, 32), -31)
    _, _, soft = engine.decode_lines(r, w, ctx, soft=True)
    assert soft.min() == -63


def test_shortened_positions_and_void_lines_give_plus_63():
    rng = np.random.default_rng(14)
    for code_index in range(4):
        short = code_k(code_index) - 1
        ctx = context(code_index, short, patterns=16, rule=RULE_COMPETITOR, alpha=16, beta=30)
        r, w = noisy_lines(rng, ctx, 20, scale=4.0, error_rate=0.1)
        grid_short = short - ctx.offset
        r[:, :grid_short] = -16
        _, _, soft = engine.decode_lines(r, w, ctx, soft=True)
        assert (soft[:, :grid_short] == 63).all()
    ctx = context(1, 3, void=True)
    r = np.full((2, ctx.width), -9)
    _, _, soft = engine.decode_lines(r, r, ctx, soft=True)
    assert (soft == 63).all()
    assert engine.decode_line_scalar(r[0], r[0], ctx, soft=True)[2] == [63] * ctx.width


def test_sign_can_differ_from_the_decision():
    """Under the simplified rule a bit that Cd and Cc both flip takes beta,
    so a weak R' against a small beta keeps its own sign."""
    rng = np.random.default_rng(31)
    ctx = context(1, 0, patterns=16, rule=RULE_SIMPLIFIED, alpha=8, beta=2, gamma=30)
    r, w = noisy_lines(rng, ctx, 400, scale=4.0, error_rate=0.1)
    _, out_d, soft, detail = engine.decode_lines(r, w, ctx, detail=True, soft=True)
    differs = np.where(out_d == 1, soft > 0, soft < 0)
    assert differs.any()
    assert (detail.source[differs] != SOURCE_GAP).all()
    assert ((detail.rp[differs] < 0) != (out_d[differs] == 1)).all()


# -----------------------------------------------------------------------------
# Block output
# -----------------------------------------------------------------------------

def test_frame_soft_fields_follow_the_information_bits():
    cfg = BlockConfig(row_short=5, col_short=9, rule=RULE_COMPETITOR)
    rng = channel.generator("soft/frame")
    _, _, y = channel.random_blocks(cfg, 1, 3.0, rng)
    r = grid.fill_empty(channel.quantize(y[0]), cfg, rng)
    result = decoder.decode_block(r, cfg)
    bits = result.info.reshape(-1)
    values = result.soft.reshape(-1)
    assert len(values) == len(bits) and np.abs(values).max() <= 63
    for index, beat in enumerate(result.beats):
        for lane in range(32):
            position = 32 * index + lane
            field = beat.soft >> (7 * lane) & 0x7F
            if position < len(values):
                assert field == values[position] & 0x7F
                assert beat.data >> lane & 1 == bits[position]
            else:
                assert field == 0
    d, soft = decoder.decode_blocks(r[None], cfg, soft=True)
    assert (d[0] == result.decisions).all()
    assert (code.info_bits(grid.grid_to_code(soft[0], cfg), cfg) == result.soft).all()


def test_last_stage_matches_the_block_decode():
    cfg = BlockConfig(row_code=1, col_code=0, row_short=20, col_short=3, rule=RULE_SIMPLIFIED)
    rng = channel.generator("soft/last stage")
    _, _, y = channel.random_blocks(cfg, 1, 2.0, rng)
    r = grid.fill_empty(channel.quantize(y[0]), cfg, rng)
    result = decoder.decode_block(r, cfg)
    d, soft, source = decoder.last_stage(r, cfg)
    assert (d == result.decisions).all()
    assert (code.info_bits(grid.grid_to_code(soft, cfg), cfg) == result.soft).all()
    assert (source[grid.empty_mask(cfg)] == SOURCE_SHORT).all()
    assert (source[grid.info_mask(cfg)] != SOURCE_SHORT).all()
