# =============================================================================
# test_model_timing.py : input framing, due cycles and output FIFO
# =============================================================================

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import decoder, timing  # noqa: E402
from pzmodel.config import L_LINK, BlockConfig, LinkBuild  # noqa: E402

SMALL = BlockConfig()
LARGE = BlockConfig(row_code=2, col_code=2)


def trace(pieces, length=None):
    """valid and sob traces from (cycle, beats, sob at first beat) pieces."""
    end = max(cycle + beats for cycle, beats, _ in pieces)
    valid = np.zeros(length or end, dtype=bool)
    sob = np.zeros_like(valid)
    for cycle, beats, marker in pieces:
        valid[cycle:cycle + beats] = True
        sob[cycle] |= marker
    return valid, sob


def test_latency_constant():
    assert L_LINK == 2 + 10 + 8 * 32 + 8 * 520 + 194 == 4622


def test_build_sizes():
    full, reduced, smallest = LinkBuild(128), LinkBuild(64), LinkBuild(32)
    assert (full.b_max, full.t_max, full.l_eng, full.l_tp, full.l_comb, full.l_link) == (
        4, 512, 32, 520, 10, 4622)
    assert (reduced.b_max, reduced.t_max, reduced.l_eng, reduced.l_tp, reduced.l_comb) == (
        2, 128, 30, 136, 8)
    assert reduced.l_link == 2 + 8 + 8 * 30 + 8 * 136 + 96 == 1434
    assert smallest.l_link == 2 + 7 + 8 * 29 + 8 * 40 + 41 == 602
    assert full.codes == (0, 1, 2, 4, 5, 6) and reduced.codes == (0, 1, 4, 5)
    assert smallest.codes == (0, 4) and full.codes_t1 == (0, 1, 2) and full.codes_t2 == (4, 5, 6)
    assert BlockConfig(n_max=64).latency == BlockConfig(n_max=64).total == 1434
    assert BlockConfig(n_max=64, const_delay=True, total=2000).latency == 2000
    with pytest.raises(ValueError):
        LinkBuild(96)


def test_frame_sizes():
    assert SMALL.block_time == 32 and SMALL.frame_beats == 22      # 26*26 = 676 bits
    assert LARGE.block_time == 512 and LARGE.frame_beats == 450
    short = BlockConfig(row_code=1, col_code=2, row_short=56, col_short=119)
    assert short.frame_beats == 1 and short.block_time == 32


def test_back_to_back_blocks_leave_at_their_latency():
    configs = [SMALL, LARGE, SMALL, BlockConfig(row_code=1, col_code=2, row_short=20)]
    starts, cycle = [], 10
    for cfg in configs:
        starts.append(cycle)
        cycle += cfg.block_time
    valid, sob = trace([(start, cfg.block_time, True) for start, cfg in zip(starts, configs)])
    tags = np.arange(len(valid)) * 3
    framing = timing.frame_input(valid, sob, tags, list(configs))
    assert framing.aborts == 0 and framing.discards == 0
    assert [block.start for block in framing.complete] == starts
    assert [block.seq for block in framing.blocks] == [0, 1, 2, 3]
    assert [block.tag for block in framing.blocks] == [3 * start for start in starts]
    output = timing.release(framing.blocks)
    assert output.overruns == 0
    for frame, start, cfg in zip(output.frames, starts, configs):
        assert frame.first == start + L_LINK
        assert frame.cycles == list(range(start + L_LINK, start + L_LINK + cfg.frame_beats))


def test_gap_aborts_and_next_block_is_clean():
    # Block 0 loses tvalid at beat 7, a beat outside any block follows,
    # then a good block starts in the cycle right after.
    valid, sob = trace([(0, 7, True), (8, 1, False), (9, 32, True)])
    framing = timing.frame_input(valid, sob, configs=SMALL)
    assert framing.aborts == 1 and framing.discards == 1
    assert [block.complete for block in framing.blocks] == [False, True]
    assert framing.blocks[1].seq == 1
    assert framing.blocks[0].end == 7
    output = timing.release(framing.blocks)
    assert len(output.frames) == 1 and output.frames[0].first == 9 + L_LINK


def test_start_inside_a_block_aborts_it():
    valid, sob = trace([(0, 44, True)])
    sob[12] = True
    framing = timing.frame_input(valid, sob, configs=SMALL)
    assert framing.aborts == 1
    assert [(block.start, block.complete) for block in framing.blocks] == [(0, False), (12, True)]
    assert [block.seq for block in framing.blocks] == [0, 1]


def test_start_marker_on_the_last_beat_aborts_the_block():
    valid, sob = trace([(0, 33, True)])
    sob[31] = True
    framing = timing.frame_input(valid, sob, configs=SMALL)
    assert framing.aborts == 1
    assert [(block.start, block.complete) for block in framing.blocks] == [(0, False), (31, False)]


def test_start_marker_after_the_last_beat_starts_a_new_block():
    valid, sob = trace([(0, 33, True)])
    sob[32] = True
    framing = timing.frame_input(valid, sob, configs=SMALL)
    assert framing.aborts == 0
    assert [(block.start, block.complete) for block in framing.blocks] == [(0, True), (32, False)]


def test_start_every_beat_gives_only_aborts():
    valid, sob = trace([(0, 300, True)])
    sob[:300] = True
    framing = timing.frame_input(valid, sob, configs=SMALL)
    assert len(framing.complete) == 0
    assert framing.aborts == 299           # the last block is still open
    assert framing.blocks[-1].seq == 299 % 256


def test_constant_delay():
    cfg = SMALL.with_(const_delay=True, total=L_LINK + 1000)
    valid, sob = trace([(5, 32, True)])
    framing = timing.frame_input(valid, sob, configs=cfg)
    assert timing.release(framing.blocks).frames[0].first == 5 + L_LINK + 1000


# -----------------------------------------------------------------------------
# Output FIFO
# -----------------------------------------------------------------------------

def stalled(due, first, count, length=20000):
    ready = np.ones(length, dtype=bool)
    ready[due + first:due + first + count] = False
    return ready


def test_stall_of_63_cycles_is_absorbed():
    valid, sob = trace([(0, 512, True)])
    framing = timing.frame_input(valid, sob, configs=LARGE)
    output = timing.release(framing.blocks, stalled(L_LINK, 10, 63))
    frame = output.frames[0]
    assert output.overruns == 0 and frame.kept == 450 and not frame.cut
    assert frame.cycles[10] == L_LINK + 10 + 63
    assert frame.cycles[-1] == L_LINK + 449 + 63


@pytest.mark.parametrize("first", [0, 10, 449 - 64])
def test_stall_of_64_cycles_cuts_the_frame(first):
    valid, sob = trace([(0, 512, True)])
    framing = timing.frame_input(valid, sob, configs=LARGE)
    output = timing.release(framing.blocks, stalled(L_LINK, first, 64))
    frame = output.frames[0]
    assert output.overruns == 1 and frame.cut
    assert frame.kept == first + 64
    last = output.transfers[-1]
    assert last[2] == first + 63 and last[3] and last[4]
    assert sum(1 for transfer in output.transfers if transfer[3]) == 1

    beats = [decoder.FrameBeat(data=i, last=i == 449, user=7 if i == 0 else 0) for i in range(450)]
    port = timing.port_beats(frame, beats)
    assert len(port) == first + 64
    assert [cycle for cycle, *_ in port] == frame.cycles
    assert port[-1][2] and port[-1][3] >> 96 == 1
    assert not any(entry[2] for entry in port[:-1])


def test_cut_on_the_first_beat_drops_the_block_only():
    # Block 0 (22 beats) fills the FIFO with its beats and those of block 1
    # while the sink stalls, so block 2's first beat meets a full FIFO.
    starts = [0, 32, 64]
    valid, sob = trace([(start, 32, True) for start in starts])
    framing = timing.frame_input(valid, sob, configs=SMALL)
    ready = np.ones(L_LINK + 400, dtype=bool)
    ready[L_LINK:L_LINK + 200] = False
    output = timing.release(framing.blocks, ready)
    kept = [frame.kept for frame in output.frames]
    assert kept == [22, 22, 20]
    assert output.frames[2].cut and not output.frames[0].cut and not output.frames[1].cut
    # Beats 0..19 of block 2 arrive at cycles 64..83 after due; at 84 the
    # FIFO holds 22 + 22 + 20 = 64 beats, so beat 20 cuts the frame.
    untouched = [t for t in output.transfers if t[1] < 2]
    assert sum(t[3] for t in untouched) == 2 and not any(t[4] for t in untouched)


def test_cut_at_first_beat_drops_whole_frame():
    starts = [0, 32, 64, 96]
    valid, sob = trace([(start, 32, True) for start in starts])
    framing = timing.frame_input(valid, sob, configs=SMALL)
    ready = np.ones(L_LINK + 600, dtype=bool)
    ready[L_LINK:L_LINK + 300] = False
    output = timing.release(framing.blocks, ready)
    # Blocks 0 to 2 hold 22 + 22 + 20 beats when block 2 is cut at beat 20.
    # Block 3's first beat arrives at due + 0 = L_LINK + 96 with the FIFO full.
    assert [frame.kept for frame in output.frames] == [22, 22, 20, 0]
    assert output.frames[3].dropped and output.overruns == 2
    assert output.frames[2].cycles and output.transfers[-1][4]


def test_overlapping_due_cycles_are_refused():
    long_total = SMALL.with_(const_delay=True, total=L_LINK + 500)
    valid, sob = trace([(0, 32, True), (32, 32, True)])
    framing = timing.frame_input(valid, sob, configs=[long_total, SMALL])
    with pytest.raises(ValueError):
        timing.release(framing.blocks)
