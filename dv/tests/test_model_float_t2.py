# =============================================================================
# test_model_float_t2.py : floating-point t = 2 model against fixed
# =============================================================================
"""The floating-point model is fed the R' that each fixed-point engine formed
on noisy (64,51)^2 blocks at 2.5 and 3.5 dB, in units of the quantizer step, so that every sum
is exact and ties fall as in the fixed-point model. Its candidates, metrics,
decision and extrinsic values must then equal the fixed-point ones wherever
the fixed-point model does not saturate F or W.

The normalization of W is checked on its own and inside ``decode_blocks``,
where the W weighted in each half-iteration must be the previous
half-iteration's W over its mean magnitude on the transmitted positions."""

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, decoder, engine, floatmodel, grid  # noqa: E402
from pzmodel.config import (F_MAX, HALF_ITERATIONS, HI_TUNED, RULE_COMPETITOR,  # noqa: E402
                            RULE_SIMPLIFIED, W_MAX, BlockConfig, code_index)

CANDIDATE_FIELDS = ("lrp_pos", "cand_valid", "cand_lrp_flip", "cand_extra", "cand_extra_pos",
                    "cand_metric", "decision", "source")


def stage_lines(cfg, ebn0, blocks, seed):
    """R', context and fixed-point detail of every live line of every engine."""
    rng = channel.generator(seed)
    _, _, y = channel.random_blocks(cfg, blocks, ebn0, rng)
    r = grid.format_input(channel.quantize(y), cfg)
    _, kept = decoder.decode_blocks(r, cfg, stages=True)
    for stage in range(1, HALF_ITERATIONS + 1):
        contexts = grid.stage_contexts(cfg, stage)
        live = [line for line, context in enumerate(contexts) if not context.void]
        context = contexts[live[0]]
        w = np.zeros_like(r) if stage == 1 else kept[stage - 2][0]
        r_lines = grid.to_lines(r, stage)[:, live].reshape(-1, context.width)
        w_lines = grid.to_lines(w, stage)[:, live].reshape(-1, context.width)
        out_w, out_d, detail = engine.decode_lines(r_lines, w_lines, context, detail=True)
        yield stage, context, detail.rp, out_w, out_d, detail


@pytest.mark.parametrize("rule", [RULE_COMPETITOR, RULE_SIMPLIFIED])
@pytest.mark.parametrize("short", [0, 7])
def test_float_half_iteration_matches_fixed_on_the_same_input(rule, short):
    cfg = BlockConfig(row_code=code_index(6, 2), col_code=code_index(6, 2), row_short=short,
                      col_short=short, rule=rule, hi=HI_TUNED)
    seen_saturated = False
    lines = [line for ebn0 in (2.5, 3.5)
             for line in stage_lines(cfg, ebn0, 4, f"test/float-t2/{rule}/{short}/{ebn0}")]
    for stage, context, rp, out_w, out_d, fixed in lines:
        unshortened = np.arange(context.width) + context.offset >= context.short
        rp_float = rp.astype(np.float64)

        # Search and decision
        cd, f, floating = engine.chase(rp_float, context.code, context.offset, context.short,
                                       context.patterns, rule, float(context.beta),
                                       float(context.gamma), None)
        for name in CANDIDATE_FIELDS:
            assert (getattr(floating, name) == getattr(fixed, name)).all(), f"{name}, E{stage}"
        assert (cd == out_d).all(), f"decision, E{stage}"

        # Reliability, saturated only in the fixed-point model
        assert (np.minimum(f, F_MAX) == fixed.f).all(), f"F, E{stage}"
        seen_saturated |= bool((f > F_MAX).any())

        # Extrinsic values of the floating-point half-iteration
        float_w, float_d = floatmodel.half_iteration(
            rp_float, np.zeros_like(rp_float), context.code, context.short, context.offset,
            context.patterns, rule, 0.0, float(context.beta), float(context.gamma))
        assert (float_d == out_d).all(), f"D, E{stage}"
        excess = np.where(cd, -1, 1) * (f - np.minimum(f, F_MAX))
        capped = np.clip(float_w - excess, -W_MAX, W_MAX)
        assert (capped[:, unshortened] == out_w[:, unshortened]).all(), f"W, E{stage}"
    if rule == RULE_COMPETITOR:
        assert seen_saturated, "no line reached the saturation of F"



# -----------------------------------------------------------------------------
# Normalization of W
# -----------------------------------------------------------------------------

def test_normalized_w_has_unit_mean_magnitude_per_block():
    cfg = BlockConfig(row_code=code_index(6, 2), col_code=code_index(6, 2), row_short=9,
                      col_short=5)
    empty = grid.empty_mask(cfg)
    assert empty.any() and not empty.all()
    rng = np.random.default_rng(7)
    w = rng.normal(size=(3,) + empty.shape) * np.array([0.2, 1.0, 7.5])[:, None, None]
    w[:, empty] = floatmodel.FULL_CONFIDENCE
    out = floatmodel.normalized(w, empty)

    sent = ~empty
    assert np.allclose(np.abs(out[:, sent]).mean(axis=1), 1.0)
    assert (out[:, empty] == floatmodel.FULL_CONFIDENCE).all()
    ratio = out[:, sent] / w[:, sent]
    assert np.allclose(ratio, ratio[:, :1])
    assert (ratio > 0).all()
    assert np.allclose(ratio[:, 0] * np.abs(w[:, sent]).mean(axis=1), 1.0)


def test_decoder_weights_the_normalized_w_of_the_previous_half_iteration():
    cfg = BlockConfig(row_code=code_index(6, 2), col_code=code_index(6, 2), row_short=7,
                      col_short=3, hi=HI_TUNED)
    schedule = floatmodel.SCHEDULE_T2
    assert schedule.normalize
    _, _, y = channel.random_blocks(cfg, 3, 2.5, channel.generator("test/float-t2/normalize"))
    trace = []
    floatmodel.decode_blocks(y, cfg, schedule, trace=trace)
    assert len(trace) == HALF_ITERATIONS

    empty = grid.empty_mask(cfg)
    sent = ~empty
    y_full = np.array(y)
    y_full[:, empty] = floatmodel.FULL_CONFIDENCE
    assert (trace[0] == 0).all()
    for stage in range(1, HALF_ITERATIONS):
        contexts = grid.stage_contexts(cfg, stage)
        live = [line for line, context in enumerate(contexts) if not context.void]
        context = contexts[live[0]]
        r_lines = grid.to_lines(y_full, stage)[:, live]
        w_lines = grid.to_lines(trace[stage - 1], stage)[:, live]
        raw_lines, _ = floatmodel.half_iteration(
            r_lines.reshape(-1, context.width), w_lines.reshape(-1, context.width),
            context.code, context.short, context.offset, cfg.patterns, cfg.rule,
            schedule.alpha[stage - 1], schedule.beta[stage - 1], schedule.gamma[stage - 1])
        raw = np.zeros(grid.to_lines(y_full, stage).shape)
        raw[:, live] = raw_lines.reshape(r_lines.shape)
        raw = grid.from_lines(raw, stage)

        weighted = trace[stage]
        scale = np.abs(raw[:, sent]).mean(axis=1)
        assert (scale > 0).all()
        assert np.allclose(np.abs(weighted[:, sent]).mean(axis=1), 1.0), f"E{stage + 1}"
        assert np.allclose(weighted[:, sent] * scale[:, None], raw[:, sent]), f"E{stage + 1}"
