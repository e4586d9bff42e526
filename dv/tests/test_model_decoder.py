# =============================================================================
# test_model_decoder.py : grid, link decode and output stage of the model
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, decoder, engine, grid  # noqa: E402
from pzmodel.config import HI_TUNED, BlockConfig, code_k  # noqa: E402

CONFIGS = {
    "32x32": BlockConfig(hi=HI_TUNED),
    "64x64": BlockConfig(row_code=1, col_code=1, hi=HI_TUNED),
    "128x128": BlockConfig(row_code=2, col_code=2, hi=HI_TUNED),
    "rows64_cols128_short": BlockConfig(row_code=1, col_code=2, row_short=33, col_short=40,
                                        hi=HI_TUNED),
    "max_short": BlockConfig(row_code=2, col_code=1, row_short=code_k(2) - 1,
                             col_short=code_k(1) - 1, hi=HI_TUNED),
    "across_32": BlockConfig(row_code=2, col_code=0, row_short=95, col_short=3, hi=HI_TUNED),
    "256x256": BlockConfig(row_code=3, col_code=3, hi=HI_TUNED),
}


def noiseless(cfg, rng, blocks=1):
    info = rng.integers(0, 2, (blocks, cfg.k1 - cfg.s1, cfg.k2 - cfg.s2), dtype=np.uint8)
    arrays = code.product_encode(info, cfg)
    r = np.where(grid.code_to_grid(arrays, cfg) == 1, -15, 15)
    return info, arrays, r


# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------

def test_grid_mapping_and_beat_order():
    cfg = CONFIGS["rows64_cols128_short"]
    assert (cfg.br, cfg.bc, cfg.block_time) == (1, 3, 96)
    rows, cols = grid.shape(cfg)
    array = np.arange(cfg.n1 * cfg.n2).reshape(cfg.n1, cfg.n2)
    g = grid.code_to_grid(array, cfg)
    assert g[0, 0] == array[cfg.n1 - rows, cfg.n2 - cols]
    beats = grid.input_beats(g, cfg)
    for q in (0, 5, cfg.block_time - 1):
        row, beat = divmod(q, cfg.br)
        assert beats[q].tolist() == g[row, 32 * beat:32 * beat + 32].tolist()
    assert (grid.beats_to_grid(beats, cfg) == g).all()
    empty = grid.empty_mask(cfg)
    code_rows = np.arange(rows) + cfg.n1 - rows
    code_cols = np.arange(cols) + cfg.n2 - cols
    assert (empty == ((code_rows < 40)[:, None] | (code_cols < 33)[None, :])).all()


def test_lane_packing_round_trip():
    lanes = np.array([(-16 + 7 * i) % 32 - 16 for i in range(32)])
    value = grid.pack_lanes(lanes)
    assert value < 1 << 160
    assert (value >> 5) & 31 == lanes[1] & 31
    assert grid.unpack_lanes(value).tolist() == lanes.tolist()


def test_format_input_fills_empty_lanes():
    cfg = CONFIGS["across_32"]
    rng = np.random.default_rng(3)
    r = grid.fill_empty(np.full(grid.shape(cfg), -16), cfg, rng)
    formatted = grid.format_input(r, cfg)
    empty = grid.empty_mask(cfg)
    assert (formatted[empty] == 15).all()
    assert (formatted[~empty] == -15).all()


# -----------------------------------------------------------------------------
# Link decode
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("rule", [0, 1])
@pytest.mark.parametrize("patterns", [4, 8, 16])
@pytest.mark.parametrize("name", list(CONFIGS))
def test_noiseless_block_round_trip(name, patterns, rule):
    cfg = CONFIGS[name].with_(cfg_index=0x5A, patterns=patterns, rule=rule)
    rng = np.random.default_rng(len(name))
    info, _, r = noiseless(cfg, rng)
    r = grid.fill_empty(r[0], cfg, rng)
    tag = 0x0123_4567_89AB_CDEF
    result = decoder.decode_block(r, cfg, tag=tag)
    assert result.passed and result.corrected == 0
    assert (result.info == info[0]).all()
    assert result.status == 1 | 0x5A << 24

    # Frame: bit 0 of each beat first, row-major, padded, status and tag first
    beats = result.beats
    assert len(beats) == -(-info[0].size // 32)
    bits = [(beat.data >> i) & 1 for beat in beats for i in range(32)]
    assert bits[: info[0].size] == info[0].reshape(-1).tolist()
    assert not any(bits[info[0].size:])
    assert [beat.last for beat in beats] == [False] * (len(beats) - 1) + [True]
    assert beats[0].user == result.status | tag << 32 | 4 << 97
    assert all(beat.user == 0 for beat in beats[1:])


def test_empty_lanes_are_ignored():
    cfg = CONFIGS["max_short"]
    rng = channel.generator("test/empty-lanes")
    _, _, y = channel.random_blocks(cfg, 1, 3.0, rng)
    r = channel.quantize(y[0])
    clean = decoder.decode_block(r, cfg, stages=True)
    for attempt in range(3):
        junk = decoder.decode_block(grid.fill_empty(r, cfg, rng), cfg, stages=True)
        assert (junk.decisions == clean.decisions).all()
        for (w_junk, d_junk), (w_clean, d_clean) in zip(junk.stages, clean.stages):
            assert (w_junk == w_clean).all() and (d_junk == d_clean).all()
    empty = grid.empty_mask(cfg)
    for w, d in clean.stages:
        assert (w[empty] == 31).all() and not d[empty].any()


def test_stages_match_the_engine_line_by_line():
    """Each engine sees the previous W transposed, with its own parameters."""
    cfg = CONFIGS["rows64_cols128_short"].with_(
        rule=1, patterns=8, hi=((0, 5, 20), (6, 9, 22), (8, 12, 24), (10, 15, 26),
                                (12, 18, 28), (14, 21, 30), (16, 24, 32), (16, 27, 34)))
    rng = channel.generator("test/stages")
    _, _, y = channel.random_blocks(cfg, 1, 2.5, rng)
    r = grid.format_input(channel.quantize(y[0]), cfg)
    result = decoder.decode_block(r, cfg, stages=True)
    w_previous = None
    for stage, (w_out, d_out) in enumerate(result.stages, start=1):
        feed = grid.stage_input(r, w_previous, cfg, stage, seq=9)
        width = feed.contexts[0].width
        lines_w = grid.to_lines(w_out, stage)
        lines_d = grid.to_lines(d_out, stage)
        for line in range(0, len(feed.contexts), 7):
            ctx = feed.contexts[line]
            assert (ctx.alpha, ctx.beta, ctx.gamma) == cfg.hi[stage - 1]
            r_line = feed.r[feed.line == line].reshape(width)
            w_line = feed.w[feed.line == line].reshape(width)
            scalar_w, scalar_d = engine.decode_line_scalar(r_line, w_line, ctx)
            assert lines_w[line].tolist() == scalar_w
            assert lines_d[line].tolist() == scalar_d
        w_previous = w_out


def test_stack_matches_single_blocks():
    cfg = CONFIGS["64x64"]
    rng = channel.generator("test/stack")
    _, _, y = channel.random_blocks(cfg, 4, 2.75, rng)
    r = channel.quantize(y)
    stacked = decoder.decode_blocks(r, cfg)
    for block in range(4):
        assert (decoder.decode_block(r[block], cfg).decisions == stacked[block]).all()


def test_pass_flag_and_corrected_count():
    cfg = CONFIGS["64x64"]
    rng = np.random.default_rng(21)
    info, arrays, r = noiseless(cfg, rng)
    r = r[0].copy()
    spots = [(3, 5), (10, 40), (30, 30), (50, 2), (63, 63)]
    for row, col in spots:
        r[row, col] = -r[row, col] // 3
    result = decoder.decode_block(r, cfg)
    assert result.passed and result.corrected == len(spots)
    assert (result.info == info[0]).all()

    # A block far below threshold fails, and the flag agrees with the array check
    _, _, y = channel.random_blocks(cfg, 3, 0.5, channel.generator("test/fail"))
    for block in channel.quantize(y):
        result = decoder.decode_block(block, cfg)
        assert result.passed == bool(code.product_check(grid.grid_to_code(result.decisions, cfg), cfg))
        assert result.status & 1 == int(result.passed)
        assert result.corrected == int(((result.decisions == 1) != (block < 0)).sum())
    assert not result.passed
