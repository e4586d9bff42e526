# =============================================================================
# test_model_et.py : early termination of the terminal model
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, decoder, grid, terminal  # noqa: E402
from pzmodel.config import W_MAX, code_k  # noqa: E402
from pzmodel.terminal import PassTimes, Registers, TermConfig  # noqa: E402


def noiseless(cfg, seed=3):
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, (1, cfg.k1, cfg.k2), dtype=np.uint8)
    arrays = code.product_encode(info, cfg)
    return np.where(grid.code_to_grid(arrays, cfg)[0] == 1, -15, 15), info[0]


def received(cfg, name, snr_db):
    rng = channel.generator(name)
    ebn0 = snr_db - 10.0 * np.log10(cfg.rate)
    _, _, y = channel.random_blocks(cfg, 1, ebn0, rng)
    return grid.fill_empty(channel.quantize(y[0]), cfg, rng)


def iterations_field(beat):
    return beat.user >> decoder.ITERATIONS_SHIFT & 0xF


# -----------------------------------------------------------------------------
# Stopping rule
# -----------------------------------------------------------------------------

def test_off_runs_every_iteration():
    cfg = TermConfig(row_code=1, col_code=1, iterations=5)
    r, info = noiseless(cfg)
    result = terminal.decode_block(r, cfg)
    assert result.iterations == 5 and result.checks == (1, 2, 3, 4)
    assert iterations_field(result.beats[0]) == 5
    assert all(beat.user == 0 for beat in result.beats[1:])
    assert (result.info == info).all()


@pytest.mark.parametrize("iterations", [2, 3, 8])
def test_clean_block_stops_after_iteration_one(iterations):
    cfg = TermConfig(row_code=0, col_code=1, iterations=iterations, et_enable=True)
    r, info = noiseless(cfg)
    result = terminal.decode_block(r, cfg)
    assert result.iterations == 1 and result.checks == (1,)
    assert result.passed and (result.info == info).all()
    assert iterations_field(result.beats[0]) == 1
    assert terminal.bypass_passes(result, cfg) == 2 * (iterations - 1)


def test_one_iteration_never_terminates():
    cfg = TermConfig(iterations=1, et_enable=True)
    r, _ = noiseless(cfg)
    result = terminal.decode_block(r, cfg)
    assert result.iterations == 1 and result.checks == ()
    assert terminal.bypass_passes(result, cfg) == 0


def test_minimum_holds_the_block():
    cfg = TermConfig(iterations=5, et_enable=True, et_min=3)
    r, _ = noiseless(cfg)
    result = terminal.decode_block(r, cfg)
    assert result.iterations == 3 and result.checks == (1, 2, 3)
    assert terminal.decode_block(r, cfg.with_(et_min=5)).iterations == 5
    assert terminal.decode_block(r, cfg.with_(et_min=8)).iterations == 5


def test_output_is_the_terminating_pass():
    """A block that stops after iteration i gives the decisions that the first i
    iterations of the full decode give, with the status word of that decode."""
    found = 0
    for seed in range(40):
        cfg = TermConfig(row_code=1, col_code=1, iterations=6, et_enable=True, cfg_index=5)
        r = received(cfg, f"et/stop/{seed}", 2.0)
        result = terminal.decode_block(r, cfg)
        full = terminal.decode_block(r, cfg.with_(et_enable=False))
        if result.iterations == cfg.iterations:
            assert result.checks == () and (result.decisions == full.decisions).all()
            continue
        found += 1
        i = result.iterations
        assert result.checks == (i,) and full.checks[0] == i
        short = terminal.decode_block(r, cfg.with_(et_enable=False, iterations=i))
        assert (result.decisions == short.decisions).all()
        assert result.status == short.status and result.passed
        assert [beat.data for beat in result.beats] == [beat.data for beat in short.beats]
        assert iterations_field(result.beats[0]) == i
    assert found >= 5


def test_stack_matches_single_blocks():
    cfg = TermConfig(row_code=0, col_code=0, iterations=4, et_enable=True, et_min=2)
    grids = [received(cfg, f"et/stack/{seed}", snr)
             for seed, snr in enumerate([-1.0, 2.0, 3.0, -0.5, 4.0, 1.5])]
    run = terminal.run_passes(np.stack(grids), cfg)
    kinds = set()
    for index, r in enumerate(grids):
        single = terminal.decode_block(r, cfg)
        assert (run.d[index] == single.decisions).all()
        assert run.iterations[index] == single.iterations
        assert tuple(run.checks[index]) == single.checks
        assert run.bypassed[index] == list(range(2 * single.iterations, cfg.passes))
        kinds.add(single.iterations < cfg.iterations)
    assert kinds == {True, False}


# -----------------------------------------------------------------------------
# Bypass pass
# -----------------------------------------------------------------------------

def test_bypass_pass_keeps_d_and_clears_w():
    cfg = TermConfig(row_code=1, col_code=0, row_short=40, col_short=code_k(0) - 1)
    rng = np.random.default_rng(9)
    d = rng.integers(0, 2, (2,) + grid.shape(cfg), dtype=np.uint8)
    w, out = terminal.bypass_pass(d, cfg)
    empty = grid.empty_mask(cfg)
    assert (w[:, empty] == W_MAX).all() and (w[:, ~empty] == 0).all()
    assert (out[:, empty] == 0).all() and (out[:, ~empty] == d[:, ~empty]).all()


def test_bypass_span():
    cfg = TermConfig(iterations=3, et_enable=True)
    times = PassTimes(100, cfg)
    assert times.bypass_span(3) is None
    first, last = times.bypass_span(1)
    assert first == times.engine(2) == 100 + 2 + 14 + 2 * 96
    assert last == times.engine_end == times.engine(5) + 36 + 31


# -----------------------------------------------------------------------------
# Registers and frames
# -----------------------------------------------------------------------------

def test_reset_decode_fields():
    fields = Registers().fields()
    assert fields["et_enable"] is False and fields["et_min"] == 1
    assert terminal.RESET_DECODE == 0x01000402


@pytest.mark.parametrize("enable, minimum, accepted", [
    (1, 0, False), (1, 9, False), (1, 15, False), (1, 1, True), (1, 8, True),
    (0, 0, True), (0, 9, True)])
def test_commit_refuses_minimum_out_of_range(enable, minimum, accepted):
    registers = Registers(64)
    cfg = TermConfig(iterations=3, n_max=64, et_enable=bool(enable), et_min=minimum)
    registers.write(terminal.DECODE, terminal.decode_word(cfg))
    registers.write(terminal.CTRL, terminal.CTRL_COMMIT)
    assert (registers.pending is not None) == accepted
    assert registers.refused == int(not accepted)
    if accepted:
        registers.apply()
        active = registers.config()
        assert (active.et_enable, active.et_min) == (bool(enable), minimum)


def test_decode_word_places_the_fields():
    cfg = TermConfig(iterations=6, et_enable=True, et_min=4)
    word = terminal.decode_word(cfg)
    assert word >> 20 & 1 == 1 and word >> 24 & 0xF == 4 and word >> 8 & 0xF == 6


def test_link_frames_report_four_iterations():
    from pzmodel.config import BlockConfig
    cfg = BlockConfig(row_code=0, col_code=0)
    r, _ = noiseless(cfg)
    result = decoder.decode_block(r, cfg, tag=0x55)
    assert result.iterations == 4 and iterations_field(result.beats[0]) == 4


def test_counting_events():
    cfg = TermConfig(row_code=1, col_code=1, iterations=4, et_enable=True)
    times = PassTimes(0, cfg)
    assert times.et_events(4) == ([], [])
    blocks, bypasses = times.et_events(2)
    assert blocks == [times.engine(3) + 36 + 128 - 1 + terminal.CHK_LAT + 1]
    assert bypasses == [times.engine(4), times.engine(5), times.engine(6), times.engine(7)]
    # the result reaches the sequencer before the next pass's framing does
    assert blocks[0] < bypasses[0] - 1
