# =============================================================================
# test_model_comb.py : soft-combining model
# =============================================================================

import sys
from decimal import ROUND_HALF_UP, Decimal
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, comb, decoder, grid, terminal, timing  # noqa: E402
from pzmodel.config import (COMB_MEAN, COMB_SUM, ID_LINK, ID_TERM, L_LINK,  # noqa: E402
                            BlockConfig, LinkBuild)
from pzmodel.comb import (FILLING, FREE, HELD, OUTCOME_COMBINED, OUTCOME_MISSED,  # noqa: E402
                          OUTCOME_NONE, OUTCOME_REFUSED, Request, Store)
from pzmodel.terminal import TermConfig, Terminal  # noqa: E402

SMALL = BlockConfig()
T = SMALL.block_time
KEEP = Request(keep=True)


def combine_to(index, keep=False):
    return Request(keep=keep, combine=True, index=index)


def strong(cfg=SMALL):
    """All-zero codeword at full confidence, which passes."""
    return np.full(grid.shape(cfg), 15, dtype=np.int64)


def noise(seed, cfg=SMALL):
    """Values with no structure, which fail the final check."""
    return np.random.default_rng(seed).integers(-16, 16, size=grid.shape(cfg))


def link_run(items, releases=(), ready=None, cfg=SMALL):
    """Runs (start, request, R grid, beats sent) items through the link model.

    A block sent with fewer than T beats is aborted by a gap.
    """
    end = max(start + beats for start, _, _, beats in items) + 2
    valid = np.zeros(end, dtype=bool)
    sob = np.zeros(end, dtype=bool)
    requests = np.zeros(end, dtype=np.int64)
    for start, request, _, beats in items:
        valid[start:start + beats] = True
        sob[start] = True
        requests[start] = request.bits
    framing = timing.frame_input(valid, sob, configs=cfg, requests=requests)
    assert [block.start for block in framing.blocks] == [item[0] for item in items]
    sent = [item[2] for item in items]
    return comb.run_link(framing.blocks, sent, releases, ready)


# -----------------------------------------------------------------------------
# Rules and fields
# -----------------------------------------------------------------------------

def test_sum_rule_on_every_pair():
    values = np.arange(-15, 16)
    stored, received = np.meshgrid(values, values, indexing="ij")
    got = comb.combine(stored, received, COMB_SUM)
    for a in values.tolist():
        for b in values.tolist():
            assert got[a + 15, b + 15] == max(-15, min(15, a + b))


def test_mean_rule_on_every_pair():
    values = np.arange(-15, 16)
    stored, received = np.meshgrid(values, values, indexing="ij")
    got = comb.combine(stored, received, COMB_MEAN)
    for a in values.tolist():
        for b in values.tolist():
            half = (Decimal(a) + Decimal(b)) / 2
            assert got[a + 15, b + 15] == int(half.quantize(Decimal(1), rounding=ROUND_HALF_UP))
    assert comb.combine(1, 2, COMB_MEAN) == 2 and comb.combine(-1, -2, COMB_MEAN) == -2
    assert comb.combine(0, 1, COMB_MEAN) == 1 and comb.combine(0, -1, COMB_MEAN) == -1
    assert comb.combine(-15, 14, COMB_MEAN) == -1


def test_saturation_and_range():
    assert comb.combine(15, 15, COMB_SUM) == 15 and comb.combine(-15, -15, COMB_SUM) == -15
    assert comb.combine(-15, 15, COMB_SUM) == 0 and comb.combine(9, 8, COMB_SUM) == 15
    assert comb.combine(15, 15, COMB_MEAN) == 15 and comb.combine(-15, -15, COMB_MEAN) == -15
    with pytest.raises(ValueError):
        comb.combine(-16, 0, COMB_SUM)
    with pytest.raises(ValueError):
        comb.combine(0, 0, 2)


def test_request_and_status_fields():
    request = Request(keep=True, combine=True, index=5)
    assert request.bits == 0b10111
    assert request.tuser == 1 << 65 | 1 << 66 | 5 << 67
    assert Request.from_bits(request.bits) == request
    assert Request.from_bits(0) == Request()
    assert Request.from_tuser(request.tuser | 0xABCD << 1 | 1) == request
    assert comb.status_fields(OUTCOME_MISSED, False, 3) == 2 << 18
    assert comb.status_fields(OUTCOME_COMBINED, True, 7) == 1 << 18 | 1 << 20 | 7 << 21
    assert comb.status_fields(OUTCOME_REFUSED, True, 0) == 3 << 18 | 1 << 20


def test_timing_and_reset_values():
    assert LinkBuild(128).l_comb == 10 and L_LINK == 4622
    assert (LinkBuild(64).l_link, LinkBuild(32).l_link) == (1434, 602)
    assert terminal.TERM_L_COMB == 14
    assert terminal.RESET_TOTAL == 4622
    assert TermConfig().natural == 3180
    assert (ID_LINK, ID_TERM) == (0x00010004, 0x00020004)
    # P_MAX range of the terminal commit check follows the new natural latency
    cfg = TermConfig(const_delay=True, total=3180 + terminal.TERM_P_MAX)
    assert cfg.total_in_range and not cfg.with_(total=3179).total_in_range
    assert not cfg.with_(total=3181 + terminal.TERM_P_MAX).total_in_range
    # the first last-half-iteration beat of a link block
    assert LinkBuild(128).last_stage_start == 2 + 10 + 7 * (32 + 520) + 32
    registers = terminal.Registers()
    registers.write(terminal.DECODE, terminal.RESET_DECODE | 1 << 5)
    assert registers.fields()["comb_rule"] == COMB_MEAN


def test_shortened_lanes_stay_full_confidence():
    cfg = BlockConfig(row_code=1, col_code=1, row_short=30, col_short=20)
    empty = grid.empty_mask(cfg)
    rng = np.random.default_rng(5)
    stored = grid.format_input(grid.fill_empty(rng.integers(-16, 16, grid.shape(cfg)), cfg, rng),
                               cfg)
    received = grid.format_input(grid.fill_empty(rng.integers(-16, 16, grid.shape(cfg)), cfg, rng),
                                 cfg)
    assert np.all(stored[empty] == 15) and np.all(received[empty] == 15)
    for rule in (COMB_SUM, COMB_MEAN):
        assert np.all(comb.combine(stored, received, rule)[empty] == 15)


# -----------------------------------------------------------------------------
# Buffer states
# -----------------------------------------------------------------------------

def held_store(cfg=SMALL, nb=8, index=0):
    store = Store(nb)
    store.fill(index, strong(cfg))
    store.check(index, False, cfg)
    store.report(index, dropped=False)
    return store


def test_outcomes_table():
    store = held_store()
    assert store.state[0] == HELD and store.held == 1
    assert store.decide(Request(), SMALL) == (OUTCOME_NONE, None)
    assert store.decide(Request(keep=True, index=0), SMALL) == (OUTCOME_NONE, None)
    assert store.decide(combine_to(0), SMALL) == (OUTCOME_COMBINED, 0)
    assert store.decide(combine_to(1), SMALL) == (OUTCOME_MISSED, None)          # FREE
    for other in (SMALL.with_(row_code=1), SMALL.with_(col_code=1), SMALL.with_(row_short=3),
                  SMALL.with_(col_short=3)):
        assert store.decide(combine_to(0), other) == (OUTCOME_MISSED, None)
    store.fill(2, strong())
    assert store.decide(combine_to(2), SMALL) == (OUTCOME_MISSED, None)          # FILLING
    store.check(2, False, SMALL)
    assert store.decide(combine_to(2), SMALL) == (OUTCOME_MISSED, None)          # still FILLING
    assert store.decide(combine_to(7), SMALL) == (OUTCOME_MISSED, None)
    small = held_store(nb=4, index=1)
    for index in range(4, 8):
        assert small.decide(combine_to(index), SMALL) == (OUTCOME_REFUSED, None)
    assert small.decide(combine_to(1), SMALL) == (OUTCOME_COMBINED, 1)


def test_release_rules():
    store = held_store()
    store.fill(1, strong())
    store.release(0b110)                     # FILLING and FREE: no effect
    assert store.state[:3] == [HELD, FILLING, FREE]
    store.begin_read(0)
    store.release(0b1)
    store.settle()
    assert store.state[0] == HELD            # deferred to the end of the read
    store.end_read(0, completed=False)
    store.settle()
    assert store.state[0] == FREE
    store = held_store()
    store.release(0b1)
    assert store.state[0] == FREE and store.free_index() == 0


# -----------------------------------------------------------------------------
# Link traces
# -----------------------------------------------------------------------------

def test_keep_then_combine():
    first, second = noise(1), noise(2)
    retry = 10 + L_LINK + 40
    session = link_run([(10, KEEP, first, T), (retry, combine_to(0), second, T)])
    kept, combined = session.entries
    assert kept.taken and kept.index == 0 and not kept.passed and kept.kept
    assert kept.take == 10 + LinkBuild().last_stage_start and kept.last == kept.take + T - 1
    assert kept.status >> 18 & 0x3F == 0b000100
    assert kept.result.beats[0].user & 0xFFFFFFFF == kept.status
    assert session.held_at(10 + L_LINK - 2) == 0 and session.held_at(10 + L_LINK - 1) == 1
    assert combined.outcome == OUTCOME_COMBINED and combined.read_index == 0
    expected = comb.combine(grid.format_input(first, SMALL), grid.format_input(second, SMALL),
                            COMB_SUM)
    assert np.array_equal(combined.r_used, expected)
    assert np.array_equal(combined.result.decisions,
                          decoder.decode_block(expected, SMALL).decisions)
    assert combined.status >> 18 & 0x3F == OUTCOME_COMBINED
    assert session.held_at(retry + T - 2) == 1 and session.held_at(retry + T - 1) == 0
    assert session.misses == [] and session.not_kept == [] and session.races == []


def test_mean_rule_follows_the_configuration():
    cfg = SMALL.with_(comb_rule=COMB_MEAN)
    first, second = noise(3), noise(4)
    session = link_run([(0, KEEP, first, T), (L_LINK + 5, combine_to(0), second, T)], cfg=cfg)
    expected = comb.combine(grid.format_input(first, cfg), grid.format_input(second, cfg),
                            COMB_MEAN)
    assert np.array_equal(session.entries[1].r_used, expected)


def test_frame_start_decides_held_to_the_cycle():
    due = 10 + L_LINK
    early = link_run([(10, KEEP, noise(1), T), (due - 1, combine_to(0), noise(2), T)])
    assert early.entries[1].outcome == OUTCOME_MISSED
    assert early.misses == [(due - 1 + T - 1, 1)]
    on_time = link_run([(10, KEEP, noise(1), T), (due, combine_to(0), noise(2), T)])
    assert on_time.entries[1].outcome == OUTCOME_COMBINED and on_time.misses == []


def test_passing_block_frees_its_buffer():
    session = link_run([(0, KEEP, strong(), T), (L_LINK + 10, combine_to(0), noise(2), T)])
    block, retry = session.entries
    assert block.taken and block.passed and not block.kept
    assert block.status >> 18 & 0x3F == 0
    assert retry.outcome == OUTCOME_MISSED and session.held_history == []


def test_completion_frees_and_abort_keeps_held():
    due = 10 + L_LINK
    session = link_run([(10, KEEP, noise(1), T), (due + 10, combine_to(0), noise(2), 20),
                        (due + 40, combine_to(0), noise(3), T),
                        (due + 40 + T, combine_to(0), noise(4), T)])
    _, aborted, resent, late = session.entries
    assert aborted.outcome == OUTCOME_COMBINED and not aborted.block.complete
    assert resent.outcome == OUTCOME_COMBINED
    assert late.outcome == OUTCOME_MISSED
    assert session.misses == [(due + 40 + 2 * T - 1, 3)]
    assert session.held_at(due + 40 + T - 2) == 1 and session.held_at(due + 40 + T - 1) == 0


def test_aborted_miss_is_not_counted_and_never_kept():
    session = link_run([(0, Request(keep=True, combine=True, index=3), noise(1), 12),
                        (40, KEEP, noise(2), 30)])
    assert session.entries[0].outcome == OUTCOME_MISSED
    assert session.misses == [] and session.not_kept == []
    assert all(not entry.taken for entry in session.entries)


def test_release_during_read_is_deferred():
    due = 10 + L_LINK
    start = due + 20
    completed = link_run([(10, KEEP, noise(1), T), (start, combine_to(0), noise(2), T)],
                         releases=[(start + 5, 0b1)])
    assert completed.held_at(start + T - 2) == 1 and completed.held_at(start + T - 1) == 0
    aborted = link_run([(10, KEEP, noise(1), T), (start, combine_to(0), noise(2), 20)],
                       releases=[(start + 5, 0b1)])
    assert aborted.held_at(start + 19) == 1 and aborted.held_at(start + 20) == 0
    idle = link_run([(10, KEEP, noise(1), T)], releases=[(due + 5, 0b1)])
    assert idle.held_at(due + 4) == 1 and idle.held_at(due + 5) == 0


def test_release_in_the_cycle_of_a_combining_start():
    start = 10 + L_LINK + 20
    session = link_run([(10, KEEP, noise(1), T), (start, combine_to(0), noise(2), 10),
                        (start + 30, combine_to(0), noise(3), T)],
                       releases=[(start, 0b1)])
    assert session.entries[1].outcome == OUTCOME_COMBINED
    assert session.held_at(start + 9) == 1 and session.held_at(start + 10) == 0
    assert session.entries[2].outcome == OUTCOME_MISSED


def test_start_inside_a_combining_block():
    start = 10 + L_LINK + 20
    session = link_run([(10, KEEP, noise(1), T), (start, combine_to(0), noise(2), 10),
                        (start + 10, combine_to(0), noise(3), T)],
                       releases=[(start + 3, 0b1)])
    _, cut, next_block = session.entries
    assert not cut.block.complete and next_block.outcome == OUTCOME_COMBINED
    # the release waits for the read of the block that took over the buffer
    assert session.held_at(start + 10 + T - 2) == 1
    assert session.held_at(start + 10 + T - 1) == 0


def test_combined_block_that_fails_again_takes_a_new_buffer():
    start = 10 + L_LINK + 20
    session = link_run([(10, KEEP, noise(1), T), (start, combine_to(0, keep=True), noise(2), T)])
    retry = session.entries[1]
    assert retry.outcome == OUTCOME_COMBINED and not retry.passed
    assert retry.taken and retry.index == 0 and retry.kept
    assert retry.status >> 18 & 0x3F == 0b000101
    assert session.held_at(start + L_LINK - 1) == 1


def test_buffer_exhaustion_link():
    items = [(10 + T * index, KEEP, noise(index), T) for index in range(10)]
    session = link_run(items)
    assert [entry.index for entry in session.entries] == list(range(8)) + [None, None]
    last = session.entries[-1]
    assert session.not_kept == [(session.entries[8].last + 8, 8), (last.last + 8, 9)]
    assert last.status >> 18 & 0x3F == 0
    assert session.held_at(10 + T * 9 + L_LINK) == 0xFF
    assert session.races == []


def test_shortened_lanes_through_a_combined_block():
    cfg = BlockConfig(row_code=0, col_code=0, row_short=10, col_short=12, n_max=64)
    rng = np.random.default_rng(8)
    first = grid.fill_empty(rng.integers(-16, 16, grid.shape(cfg)), cfg, rng)
    second = grid.fill_empty(rng.integers(-16, 16, grid.shape(cfg)), cfg, rng)
    latency = LinkBuild(64).l_link
    session = link_run([(0, KEEP, first, T), (latency + 3, combine_to(0, keep=True), second, T)],
                       cfg=cfg)
    kept, retry = session.entries
    assert kept.kept
    assert kept.take == LinkBuild(64).last_stage_start == 2 + 8 + 7 * (30 + 136) + 30
    empty = grid.empty_mask(cfg)
    assert retry.outcome == OUTCOME_COMBINED
    for rule_values in (kept.r_used, retry.r_used, session.store.data[retry.index]):
        assert np.all(rule_values[empty] == 15)
    assert not np.any(retry.result.decisions[empty])


def test_dropped_frame_frees_and_cut_frame_holds():
    items = [(10 + T * index, KEEP, noise(index), T) for index in range(4)]
    session = link_run(items, ready=np.zeros(20000, dtype=bool))
    frames = [entry.frame for entry in session.entries]
    assert [frame.kept for frame in frames] == [22, 22, 20, 0]
    assert frames[2].cut and not frames[2].dropped and frames[3].dropped
    assert session.held_at(10 + 3 * T + L_LINK) == 0b0111


def test_release_of_a_filling_buffer_has_no_effect():
    session = link_run([(10, KEEP, noise(1), T)], releases=[(10 + 4000, 0b1)])
    assert session.held_at(10 + L_LINK) == 1


def test_take_inside_a_check_window_is_reported():
    gap = 3
    session = link_run([(10, KEEP, strong(), T), (10 + T + gap, KEEP, noise(1), T)])
    assert session.races == [(session.entries[1].take, 1, 0)]
    clear = link_run([(10, KEEP, strong(), T), (10 + T + 8, KEEP, noise(1), T)])
    assert clear.races == [] and clear.entries[1].index == 0
    next_cycle = link_run([(10, KEEP, strong(), T), (10 + T, KEEP, noise(1), T)])
    assert next_cycle.races == [] and next_cycle.entries[1].index == 1


# -----------------------------------------------------------------------------
# Terminal traces
# -----------------------------------------------------------------------------

def terminal_run(items, releases=(), horizon=None):
    """Runs (earliest start, request, R grid) items through the terminal
    input, each start-of-block held until it is accepted."""
    device = Terminal()
    cycle = 0
    pending = list(items)
    remaining = 0
    grids = []
    horizon = horizon or items[-1][0] + 40000
    while cycle < horizon and (pending or remaining):
        if remaining:
            device.step(cycle, 1, 1, 0)
            remaining -= 1
        elif pending and cycle >= pending[0][0]:
            earliest, request, values = pending[0]
            if device.step(cycle, 1, 1, 1, tag=len(grids), request=request.bits):
                grids.append(values)
                pending.pop(0)
                remaining = device.blocks[-1].cfg.block_time - 1
        else:
            device.step(cycle, 1, 0, 0)
        cycle += 1
    return comb.run_terminal(device.blocks, grids, releases), device


def test_terminal_exhaustion_refusal_and_combining():
    cfg = TermConfig()
    items = [(0, KEEP, noise(index)) for index in range(5)]
    items.append((cfg.natural + 400, combine_to(5), noise(9)))
    items.append((cfg.natural + 600, combine_to(2), noise(10)))
    session, device = terminal_run(items)
    entries = session.entries
    assert [entry.index for entry in entries[:5]] == [0, 1, 2, 3, None]
    assert session.not_kept == [(entries[4].last + 8, 4)]
    assert entries[0].take == entries[0].block.start + 2 + 14 + 7 * cfg.interleave * 32 + 36
    assert entries[5].outcome == OUTCOME_REFUSED
    assert session.misses == [(entries[5].block.end, 5)]
    assert entries[6].outcome == OUTCOME_COMBINED and entries[6].read_index == 2
    assert session.held_at(entries[6].block.end - 1) == 0b0111
    assert session.held_at(entries[6].block.end) == 0b0011
    assert session.held_at(entries[3].block.start + cfg.natural - 1) == 0b1011
    expected = comb.combine(grid.format_input(noise(2), cfg), grid.format_input(noise(10), cfg),
                            COMB_SUM)
    assert np.array_equal(entries[6].r_used, expected)
    assert entries[6].result.beats[0].soft == 0


# -----------------------------------------------------------------------------
# Gain of combining
# -----------------------------------------------------------------------------

def test_two_transmissions_beat_one():
    cfg = BlockConfig(row_code=1, col_code=1)
    rng = channel.generator("comb/64x64/2.25dB")
    blocks = 12
    info, arrays, _ = channel.random_blocks(cfg, blocks, 2.25, rng)
    symbols = channel.modulate(grid.code_to_grid(arrays, cfg))
    sigma = channel.noise_sigma(2.25, cfg.rate)
    first = channel.quantize(symbols + sigma * rng.standard_normal(symbols.shape))
    second = channel.quantize(symbols + sigma * rng.standard_normal(symbols.shape))
    first[:, grid.empty_mask(cfg)] = 15
    second[:, grid.empty_mask(cfg)] = 15
    errors = {}
    for name, values in (("one", first),
                         ("sum", comb.combine(first, second, COMB_SUM)),
                         ("mean", comb.combine(first, second, COMB_MEAN))):
        decisions = decoder.decode_blocks(values, cfg)
        decoded = code.info_bits(grid.grid_to_code(decisions, cfg), cfg)
        errors[name] = int(np.count_nonzero(decoded != info))
    assert errors["one"] >= 100
    assert errors["sum"] < errors["one"] / 4 and errors["mean"] < errors["one"] / 4
