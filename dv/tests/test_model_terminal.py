# =============================================================================
# test_model_terminal.py : terminal decode, pass schedule and input slots
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, decoder, grid, terminal, timing  # noqa: E402
from pzmodel.config import code_k  # noqa: E402
from pzmodel.terminal import (TERM_L_ENG, TERM_L_TP, TERM_OUT_LAT, TERM_P_MAX,  # noqa: E402
                              TERM_T_MAX, TERM_TP_DEPTH, PassTimes, TermConfig, Terminal)

SMALL = TermConfig()
LARGEST = TermConfig(row_code=3, col_code=3, iterations=8)
SMALLEST = TermConfig(iterations=1)


def shapes():
    """Every block time 32*Br*Bc with Br and Bc from 1 to 8."""
    return sorted({32 * br * bc for br in range(1, 9) for bc in range(1, 9)})


# -----------------------------------------------------------------------------
# Build constants and latency
# -----------------------------------------------------------------------------

def test_build_constants():
    assert (TERM_T_MAX, TERM_L_ENG, TERM_L_TP) == (2048, 36, 2056)
    assert terminal.interleave(32) == 3
    assert all(terminal.interleave(t) == 2 for t in shapes() if t > 32)


def test_turnaround_and_transpose_capacity():
    for t in shapes():
        k = terminal.interleave(t)
        assert k * t - TERM_L_ENG >= t + 8
        # last read of a pass's data after its first write, against two words a bank slot
        assert k * t - TERM_L_ENG + t < 2 * TERM_TP_DEPTH
    assert (2 * 2048 - 36 + 2048) / 2 == 3054 < TERM_TP_DEPTH


def test_natural_latency_hand_worked():
    assert SMALLEST.natural == 2 + 14 + 96 + 36 + 2056 + TERM_OUT_LAT
    assert LARGEST.natural == 2 + 14 + 15 * 2 * 2048 + 36 + 2056 + TERM_OUT_LAT
    assert LARGEST.natural - SMALLEST.natural == 61344 < TERM_P_MAX
    assert TermConfig(row_code=2, col_code=2).natural == 9276 + TERM_OUT_LAT
    assert TermConfig().natural == 2780 + TERM_OUT_LAT == 3180
    # (128,120) rows over (64,57) columns at three iterations: T = 256, K = 2
    cfg = TermConfig(row_code=2, col_code=1, iterations=3)
    assert (cfg.block_time, cfg.interleave) == (256, 2)
    assert cfg.natural == 2 + 14 + 5 * 512 + 36 + 2056 + TERM_OUT_LAT
    # shortening changes T: (256,247) rows at s2 = 246 take one beat
    short = TermConfig(row_code=3, col_code=3, row_short=246, col_short=code_k(3) - 1)
    assert (short.br, short.bc, short.block_time, short.interleave) == (1, 1, 32, 3)


def test_pass_times():
    cfg = TermConfig(row_code=3, col_code=1, iterations=2)
    times = PassTimes(100, cfg)
    t, k = cfg.block_time, cfg.interleave
    assert (t, k) == (512, 2)
    assert [times.engine(p) for p in range(4)] == [116 + p * 1024 for p in range(4)]
    assert times.write(0) == 152 and times.read(1) == 116 + 1024 - 12
    assert times.final == 116 + 3 * 1024 + 36
    assert times.natural_due == 100 + cfg.natural


# -----------------------------------------------------------------------------
# Decode
# -----------------------------------------------------------------------------

def random_hi(rng):
    return tuple((int(rng.integers(0, 32)), int(rng.integers(0, 64)), int(rng.integers(0, 64)))
                 for _ in range(16))


def received(cfg, name, ebn0):
    rng = channel.generator(name)
    _, _, y = channel.random_blocks(cfg, 1, ebn0, rng)
    return grid.fill_empty(channel.quantize(y[0]), cfg, rng)


def test_four_iterations_match_the_link_decode():
    rng = channel.generator("terminal/link")
    cfg = TermConfig(row_code=1, col_code=2, row_short=9, col_short=40, patterns=8, rule=1,
                     hi=random_hi(rng), cfg_index=7)
    r = received(cfg, "terminal/link/r", 3.0)
    mine = terminal.decode_block(r, cfg, tag=0x1234)
    link = decoder.decode_block(r, cfg, tag=0x1234)
    assert (mine.decisions == link.decisions).all()
    assert [beat.data for beat in mine.beats] == [beat.data for beat in link.beats]
    assert mine.beats[0].user == link.beats[0].user


def test_pass_p_takes_parameter_set_p():
    rng = channel.generator("terminal/sets")
    hi = random_hi(rng)
    cfg = TermConfig(row_code=1, col_code=1, iterations=3, hi=hi)
    r = received(cfg, "terminal/sets/r", 2.5)
    base = terminal.decode_grids(r[None], cfg)
    later = list(hi)
    later[6] = (31, 0, 0)
    unused = terminal.decode_grids(r[None], cfg.with_(hi=tuple(later)))
    assert all((a == b).all() for a, b in zip(base, unused))
    changed = list(hi)
    changed[5] = (31, 63, 0)
    used = terminal.decode_grids(r[None], cfg.with_(hi=tuple(changed)))
    assert not (base[0] == used[0]).all()


def test_one_iteration_is_a_row_and_a_column_pass():
    cfg = TermConfig(row_code=0, col_code=1, row_short=3, iterations=1)
    r = received(cfg, "terminal/one", 3.5)
    w, d = terminal.decode_grids(r[None], cfg)
    formatted = grid.format_input(r[None], cfg)
    w1, _ = decoder.half_iteration(formatted, None, cfg, 1)
    w2, d2 = decoder.half_iteration(formatted, w1, cfg, 2)
    assert (w == w2).all() and (d == d2).all()


def test_largest_code_noiseless_round_trip():
    cfg = TermConfig(row_code=3, col_code=3, iterations=1, cfg_index=3)
    rng = np.random.default_rng(5)
    info = rng.integers(0, 2, (1, cfg.k1, cfg.k2), dtype=np.uint8)
    arrays = code.product_encode(info, cfg)
    r = np.where(grid.code_to_grid(arrays, cfg)[0] == 1, -15, 15)
    result = terminal.decode_block(r, cfg)
    assert result.passed and result.corrected == 0
    assert (result.info == info[0]).all() and len(result.beats) == -(-247 * 247 // 32)


# -----------------------------------------------------------------------------
# Slots and input ready
# -----------------------------------------------------------------------------

def configure(term, cfg):
    fields = {name: getattr(cfg, name) for name in ("row_code", "col_code", "row_short",
                                                     "col_short", "patterns", "rule", "hi",
                                                     "iterations", "const_delay", "total")}
    term.registers.active = fields
    return term


def ready_string(term, first, last):
    return "".join(str(term.ready_trace[cycle]) for cycle in range(first, last))


@pytest.mark.parametrize("iterations", [1, 2, 8])
def test_groups_of_k_blocks_at_32x32(iterations):
    cfg = SMALL.with_(iterations=iterations)
    term = configure(Terminal(), cfg)
    period = 2 * iterations * 3 * 32
    starts = terminal.steady_source(term, [32] * 7, 10, 10 + 2 * period + 200)
    assert starts == [10, 42, 74, 10 + period, 42 + period, 74 + period, 10 + 2 * period]
    # ready stays high through the three blocks and low until the group's slots end
    assert ready_string(term, 10, 10 + period) == "1" * 96 + "0" * (period - 96)


@pytest.mark.parametrize("rows, cols, iterations", [(3, 3, 1), (3, 3, 2), (0, 2, 4), (1, 0, 8),
                                                     (2, 3, 5)])
def test_throughput_is_32_over_2i(rows, cols, iterations):
    cfg = TermConfig(row_code=rows, col_code=cols, iterations=iterations)
    t, k = cfg.block_time, cfg.interleave
    term = configure(Terminal(), cfg)
    blocks = 2 * k + 1
    period = 2 * iterations * k * t
    starts = terminal.steady_source(term, [t] * blocks, 4, 4 + 2 * period + 1)
    assert len(starts) == blocks
    values = 32 * t * (blocks - 1)
    assert values / (starts[-1] - starts[0]) == pytest.approx(32 / (2 * iterations))
    assert starts[k] - starts[0] == period
    output = term.release()
    for frame in output.frames:
        assert frame.first == frame.block.start + cfg.natural
        assert frame.cycles == list(range(frame.first, frame.first + cfg.frame_beats))


def test_grid_re_anchors_when_idle():
    cfg = SMALL.with_(iterations=1)
    term = configure(Terminal(), cfg)
    # the grid frees on the input's timeline, L_COMB before the last engine beat
    end = PassTimes(5, cfg).engine_end - terminal.TERM_L_COMB
    length = end + 40
    for cycle in range(length):
        if cycle == 5:
            assert term.step(cycle, 1, 1, 1, tag=1)
        elif 5 < cycle < 37:
            assert term.step(cycle, 1, 1, 0)
        else:
            term.step(cycle, 1, 0, 0)
    # while the block holds the grid, ready rises only on free slot starts
    assert ready_string(term, 37, end + 1) == "".join(
        "1" if (c - 5) % 32 == 0 and (c - 5) // 32 not in (3,) else "0"
        for c in range(37, end + 1))
    assert ready_string(term, end + 1, length) == "1" * (length - end - 1)
    # a block started off the old grid
    start = end + 7
    term2 = configure(Terminal(), cfg)
    for cycle in range(start + 40):
        if cycle == 5 or cycle == start:
            assert term2.step(cycle, 1, 1, 1)
        else:
            term2.step(cycle, 1, int(5 < cycle < 37 or start < cycle < start + 32), 0)
    assert [block.start for block in term2.complete] == [5, start]
    assert term2.anchor == start


def test_gap_aborts_and_frees_later_slots():
    cfg = SMALL.with_(iterations=1)
    term = configure(Terminal(), cfg)
    # A at 0, B at 32 aborted by a gap at beat 10, the held C waits for slot 2
    plan = {0: (1, 1)}
    plan.update({c: (1, 0) for c in range(1, 32)})
    plan[32] = (1, 1)
    plan.update({c: (1, 0) for c in range(33, 42)})
    plan[42] = (0, 0)
    plan.update({c: (1, 1) for c in range(43, 65)})
    plan.update({c: (1, 0) for c in range(65, 96)})
    for cycle in range(200):
        valid, sob = plan.get(cycle, (0, 0))
        term.step(cycle, 1, valid, sob, tag=cycle)
    assert term.ready_trace[0] == 1 and term.ready_trace[32] == 1
    assert ready_string(term, 43, 64) == "0" * 21 and term.ready_trace[64] == 1
    assert term.aborts == 1 and term.last_aborted.start == 32
    assert [block.start for block in term.complete] == [0, 64]
    # slot 1's later pass (slot 4) is free again, slot 5 is C's
    assert 4 not in term.occupied and 5 in term.occupied and 3 in term.occupied


def test_start_inside_a_block_is_held_and_aborts():
    cfg = SMALL.with_(iterations=1)
    term = configure(Terminal(), cfg)
    ready = []
    second = None
    for cycle in range(80):
        if cycle < 20:
            valid, sob = 1, int(cycle == 0)
        elif second is None:
            valid, sob = 1, 1
        else:
            valid, sob = int(cycle < second + 32), 0
        ready.append(term.step(cycle, 1, valid, sob, tag=cycle))
        if cycle >= 20 and second is None and ready[-1]:
            second = cycle
    # marker at beat 20: not taken, block aborted; nothing else holds the grid
    assert ready[20] == 0 and ready[21] == 1
    assert term.aborts == 1 and [block.start for block in term.complete] == [21]


def test_marker_storm_alternates_accept_and_abort():
    term = configure(Terminal(), SMALL.with_(iterations=2))
    ready = [term.step(cycle, 1, 1, 1, tag=cycle) for cycle in range(300)]
    assert ready[:6] == [1, 0, 1, 0, 1, 0]
    assert term.aborts == 150 and not term.complete


def test_beat_at_a_slot_start_is_discarded_and_slot_unused():
    cfg = SMALL.with_(iterations=1)
    term = configure(Terminal(), cfg)
    for cycle in range(260):
        if cycle == 0:
            valid, sob = 1, 1
        elif cycle < 32:
            valid, sob = 1, 0
        elif cycle == 32:
            valid, sob = 1, 0
        elif cycle >= 33:
            valid, sob = 1, int(term.current is None)
        term.step(cycle, 1, valid, sob, tag=cycle)
    assert term.discards == 1
    # slot 1 stays unused, the held block takes slot 2 at cycle 64
    assert [block.start for block in term.blocks][:2] == [0, 64]


def test_commit_waits_for_drain_and_latency_holds():
    cfg = SMALL.with_(iterations=2)
    new = TermConfig(row_code=1, col_code=0, iterations=1)
    term = configure(Terminal(), cfg)
    starts = []
    remaining = 0
    writes = {20 + 2 * index: pair for index, pair in enumerate(terminal.config_writes(new,
                                                                                        False))}
    commit = 20 + 2 * len(writes)
    writes[commit] = (terminal.CTRL, 1)
    length = 6000
    for cycle in range(length):
        if remaining:
            term.step(cycle, 1, 1, 0)
            remaining -= 1
        elif term.step(cycle, 1, 1, 1, tag=cycle):
            starts.append(cycle)
            remaining = term.current.cfg.block_time - 1
        if cycle in writes:
            term.write(cycle, *writes[cycle])
    blocks = term.complete
    old = [block for block in blocks if block.cfg.iterations == 2]
    # starts before the commit's access cycle keep the old configuration
    assert all(block.start <= commit for block in old)
    assert blocks[len(old)].cfg.iterations == 1 and blocks[len(old)].cfg.cfg_index == 1
    output = term.release()
    drain = max(frame.cycles[-1] for frame in output.frames if frame.block in old)
    assert blocks[len(old)].start == drain + 1
    for frame in output.frames:
        assert frame.first == frame.block.start + frame.block.cfg.natural
    # no slot start offered while the commit waits
    assert not any(term.ready_trace[c] for c in range(old[-1].end + 1, drain + 1))


def test_commit_in_the_cycle_of_a_start_goes_to_the_next_block():
    cfg = SMALL.with_(iterations=1)
    term = configure(Terminal(), cfg)
    term.registers.shadow[terminal.DECODE] = terminal.decode_word(cfg.with_(iterations=3))
    for cycle in range(40):
        term.step(cycle, 1, int(cycle >= 4), int(cycle == 4))
        if cycle == 4:
            term.write(cycle, terminal.CTRL, 1)
    assert term.blocks[0].cfg.iterations == 1
    assert term.registers.pending["iterations"] == 3


@pytest.mark.parametrize("field, value", [("iterations", 0), ("iterations", 9)])
def test_invalid_iterations_are_refused(field, value):
    registers = terminal.Registers()
    registers.write(terminal.DECODE, terminal.decode_word(SMALL) & ~0xF00 | value << 8)
    registers.write(terminal.CTRL, 1)
    assert registers.pending is None and registers.refused == 1


def test_total_range_follows_the_shadow_configuration():
    registers = terminal.Registers()
    for cfg, total, valid in [(LARGEST, LARGEST.natural, True),
                              (SMALLEST, LARGEST.natural, True),
                              (SMALLEST, SMALLEST.natural + TERM_P_MAX + 1, False),
                              (LARGEST, LARGEST.natural - 1, False)]:
        registers.reset()
        for addr, value in terminal.config_writes(cfg.with_(const_delay=True, total=total)):
            registers.write(addr, value)
        registers.write(terminal.CTRL, 1)
        assert (registers.pending is not None) == valid


def test_constant_delay_holds_one_total():
    total = LARGEST.natural
    for cfg in (LARGEST, SMALLEST, TermConfig(row_code=2, col_code=0, iterations=5)):
        held = cfg.with_(const_delay=True, total=total)
        assert held.total_in_range and held.latency == total


def test_overrun_follows_the_link_rule():
    cfg = TermConfig(row_code=1, col_code=1, iterations=1)
    due = 7 + cfg.natural
    sink = {cycle: 0 for cycle in range(due + 10, due + 74)}
    term = configure(Terminal(sink), cfg)
    terminal.steady_source(term, [cfg.block_time], 7, 200)
    output = term.release()
    frame = output.frames[0]
    assert output.overruns == 1 and frame.cut and frame.kept == 74
    assert output.transfers[-1][4]
    assert timing.FIFO_DEPTH == 64


def test_reset_clears_blocks_and_ready_waits_a_cycle():
    term = configure(Terminal(), SMALL.with_(iterations=1))
    ready = []
    for cycle in range(60):
        rst_n = int(not 20 <= cycle < 23)
        ready.append(term.step(cycle, rst_n, int(cycle >= 1), int(cycle in (1, 24)), tag=cycle))
    assert ready[20:24] == [0, 0, 0, 0] and ready[24] == 1
    assert [block.start for block in term.blocks] == [24]
    assert term.registers.config().iterations == 4


# -----------------------------------------------------------------------------
# Terminal top at N_MAX = 64
# -----------------------------------------------------------------------------

N64 = terminal.TermBuild(64)


def shapes_n64():
    return sorted({32 * br * bc for br in (1, 2) for bc in (1, 2)})


def test_n64_build_constants():
    assert (N64.b_max, N64.t_max, N64.l_comb, N64.l_eng, N64.l_tp) == (2, 128, 8, 30, 136)
    assert (N64.tp_rd_lat, N64.out_lat, N64.p_max, N64.codes) == (6, 96, 65536, (0, 1, 4, 5))
    assert [N64.interleave(t) for t in shapes_n64()] == [3, 2, 2]
    for t in shapes_n64():
        assert N64.interleave(t) * t - N64.l_eng >= t + 8


def test_n64_natural_latency_hand_worked():
    assert TermConfig(n_max=64, iterations=1).natural == 2 + 8 + 96 + 30 + 136 + 96 == 368
    assert TermConfig(n_max=64).natural == 2 + 8 + 7 * 96 + 30 + 136 + 96 == 944
    largest = TermConfig(n_max=64, row_code=1, col_code=1, iterations=8)
    assert largest.natural == 2 + 8 + 15 * 256 + 30 + 136 + 96 == 4112
    # (64,57) rows over (32,26) columns: T = 64, K = 2
    mixed = TermConfig(n_max=64, row_code=1, iterations=2)
    assert (mixed.block_time, mixed.interleave) == (64, 2)
    assert mixed.natural == 2 + 8 + 3 * 128 + 30 + 136 + 96


def test_n64_pass_times():
    cfg = TermConfig(n_max=64, row_code=1, col_code=1, iterations=2)
    times = PassTimes(100, cfg)
    assert [times.engine(p) for p in range(4)] == [110 + p * 256 for p in range(4)]
    assert times.write(0) == 140 and times.read(1) == 110 + 256 - 6
    assert times.final == 110 + 3 * 256 + 30
    assert times.natural_due == 100 + cfg.natural


def test_n64_codes_above_n_max_are_refused():
    with pytest.raises(ValueError):
        TermConfig(n_max=64, row_code=2)
    registers = terminal.Registers(64)
    for row, col in ((2, 0), (0, 3), (1, 1)):
        registers.reset()
        registers.write(terminal.CODE, row | col << 16)
        registers.write(terminal.CTRL, 1)
        assert (registers.pending is not None) == (row <= 1 and col <= 1)
    assert registers.config().n_max == 64


@pytest.mark.parametrize("rows, cols, iterations", [(0, 0, 1), (1, 1, 2), (1, 0, 8)])
def test_n64_throughput_and_latency(rows, cols, iterations):
    cfg = TermConfig(n_max=64, row_code=rows, col_code=cols, iterations=iterations)
    t, k = cfg.block_time, cfg.interleave
    term = configure(Terminal(n_max=64), cfg)
    blocks = k + 1
    period = 2 * iterations * k * t
    starts = terminal.steady_source(term, [t] * blocks, 4, 4 + period + 1)
    assert len(starts) == blocks and starts[k] - starts[0] == period
    for frame in term.release().frames:
        assert frame.first == frame.block.start + cfg.natural


def test_code_fields_of_either_t():
    registers = terminal.Registers()
    registers.write(terminal.CODE, 7 | 238 << 8 | 4 << 16 | 20 << 24)
    fields = registers.fields()
    assert (fields["row_code"], fields["row_short"], fields["col_code"], fields["col_short"]) == (
        7, 238, 4, 20)
    assert registers.check(fields)
    assert not registers.check(dict(fields, row_short=239))
    assert not registers.check(dict(fields, col_short=21))
    reduced = terminal.Registers(64)
    assert reduced.check(dict(fields, row_code=5, row_short=50))
    assert not reduced.check(dict(fields, row_code=6, row_short=0))
    assert not reduced.check(dict(fields, row_code=7, row_short=0))
