#!/usr/bin/env python3
# =============================================================================
# gen_term.py : terminal top stimulus and expected frames from the model
# =============================================================================
"""Writes one case of the terminal top testbench as three files.

``<case>.stim`` holds one line per clock cycle, in hexadecimal:

    rst_n tvalid tuser tdata tready apb_op paddr pwdata rdata mask irq
    s_ready window marks

The first eleven fields are those of the link top's case files, except that
``apb_op`` carries in its bits above bit 3 the wait states that the access
must take. ``s_ready`` is the expected ``s_axis_tready`` of the cycle. ``window`` is 0 or the
measuring window that a start-of-block accepted in the cycle belongs to.
``marks`` holds what the model knows of the cycle for the cover points: bit 0
a block in a bypass pass, bits 1 and 2 the setup of a COMMIT refused for
ET_MIN = 0 and for ET_MIN above 8, bit 3 the abort of a block at its first
engine output beat after a block aborted with an odd count of pass-0 output
beats, and bit 4 a start-of-block that applies a commit leaving constant
delay.

``<case>.exp`` holds one line per expected m_axis transfer:

    cycle tdata tlast tuser info

with ``info`` the model's facts of the beat's block (``beat_info``).

``<case>.win`` holds one line per measuring window:

    window iterations latency throughput

with latency the first-beat delay of every frame started in the window, and
throughput 1 when the window's starts are to be measured against 32/(2I).

``--n-max`` gives the size of the terminal top, whose latency constants and
codes then follow its own N_MAX, and picks ``cases/term_n<N_MAX>.json``
below 256.

The source holds every beat until it is accepted, as AXI4-Stream requires, so
the model steps cycle by cycle and register accesses are placed as the case
goes along.
"""

import argparse
import json
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, comb, decoder, grid, terminal  # noqa: E402
from pzmodel.config import LANES, code_k, code_t  # noqa: E402
from pzmodel.config import ID_TERM  # noqa: E402
from gen_link import check_margins, check_t2_lines, comb_values, t2_line_cases  # noqa: E402
from pzmodel.terminal import (TERM_N_MAX, TERM_NB, TERM_OUT_LAT, TERM_P_MAX,  # noqa: E402
                              TermBuild, TermConfig)

ROOT = Path(__file__).resolve().parents[2]

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

ID, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x000, 0x004, 0x008, 0x00C, 0x010
CODE, DECODE, TOTAL, HI = 0x014, 0x018, 0x01C, 0x040
BLOCKS, ABORTS, OVERRUNS, DISCARDS, FAILS = 0x080, 0x084, 0x088, 0x08C, 0x090
ABORT_TAG_LO, ABORT_TAG_HI, LATENCY, ACTIVE_TOTAL = 0x0A0, 0x0A4, 0x0B0, 0x0B4
COMB_HELD, COMB_RELEASE, COMB_MISSES, NOT_KEPT = 0x0C0, 0x0C4, 0x0C8, 0x0CC
ET_BLOCKS, ET_BYPASSES = terminal.ET_BLOCKS, terminal.ET_BYPASSES

COMMIT = 1
IRQ_ABORT, IRQ_OVERRUN, IRQ_CFG_ERROR, IRQ_DISCARD, IRQ_FAIL, IRQ_APPLIED = (
    1, 2, 4, 8, 16, 32)
IRQ_COMB_MISS, IRQ_NOT_KEPT = 512, 1024
IRQ_ALL = 0x63F
TAG_MASK = (1 << 64) - 1
REQUEST_SHIFT = comb.REQUEST_SHIFT
OPEN_RESET = 5

# A COMMIT completes no earlier than this many cycles after the last write
# that changed a field of the natural latency or the total.
COMMIT_SETTLE = 8

# LATENCY and ACTIVE_TOTAL may show the value before a commit for this many
# cycles after the start that applies it.
TOTAL_SETTLE = 5
RESET_TOTAL = terminal.RESET_TOTAL
CHECKED = {CODE: 0xFF07FF07, DECODE: 0x10F00, TOTAL: 0xFFFFF}


def package_out_lat():
    """TERM_OUT_LAT of the RTL package, which the model must share."""
    text = (ROOT / "rtl" / "pz_pkg.sv").read_text()
    match = re.search(r"localparam\s+int\s+TERM_OUT_LAT\s*=\s*([0-9_]+)", text)
    return int(match.group(1).replace("_", "")) if match else None


# -----------------------------------------------------------------------------
# Cycle bench
# -----------------------------------------------------------------------------

class Bench:
    """Source, sink and register accesses around the model, cycle by cycle.

    ``offer`` holds a start-of-block beat until the model accepts it and
    queues the block's further beats. Register accesses and sink stalls may
    be placed at any cycle the model has not stepped yet.
    """

    def __init__(self, rng, n_max=TERM_N_MAX):
        self.rng = rng
        self.n_max = n_max
        self.sink = {}
        self.term = terminal.Terminal(self.sink, n_max)
        self.cycle = 0
        self.rst = {}
        self.lines = {}           # cycle -> (valid, tuser, tdata)
        self.apb = {}             # setup cycle -> [op | waits << 4, addr, wdata, rdata, mask]
        self.reads = {}           # setup cycle -> expectation callable
        self.writes = {}          # completion cycle -> (addr, value)
        self.irq = {}
        self.window = 0
        self.windows = {}         # window -> (iterations, latency, measure)
        self.window_of = {}
        self.queue = []
        self.grids = {}           # tag -> R grid
        self.commits = []
        self.apb_end = -1
        self.shadow = {}
        self.checked_write = -COMMIT_SETTLE
        self.arrays = {}          # tag -> code array sent, for a retransmission
        self.comb_reads = {}      # setup cycle -> register the combining model fills in
        self.marks = {}           # cycle -> bits 1 and 2 of the marks field
        self.reaches = []         # what the case must reach, by the names of REACHES

    # Stepping
    def advance(self, hold=None):
        """Steps one cycle; returns True when ``hold`` was accepted."""
        cycle = self.cycle
        check = self.reads.pop(cycle, None)
        if check is not None:
            value = check(self.term)
            self.apb[cycle][3] = value & self.apb[cycle][4]
        rst_n = self.rst.get(cycle, 1)
        if hold is not None:
            beat = hold
        elif self.queue:
            beat = self.queue.pop(0)
        else:
            beat = None
        if beat is None:
            ready = self.term.step(cycle, rst_n, 0, 0)
        else:
            ready = self.term.step(cycle, rst_n, 1, beat[0] & 1, tag=beat[0] >> 1 & TAG_MASK,
                                   request=beat[0] >> REQUEST_SHIFT)
            self.lines[cycle] = beat
        self.window_of[cycle] = self.window
        write = self.writes.get(cycle)
        if write is not None:
            self.term.write(cycle, *write)
        self.cycle += 1
        return hold is not None and bool(ready)

    def run_to(self, cycle):
        while self.cycle < cycle:
            self.advance()

    def idle(self, count):
        self.run_to(self.cycle + count)

    def wait_idle(self):
        """Steps until no block is at the input or in the decoder."""
        self.drain_queue()
        while self.term.current is not None or self.term.flight:
            self.advance()
        self.advance()

    def drain_queue(self):
        while self.queue:
            self.advance()

    # Stream
    def new_tag(self):
        return int(self.rng.integers(0, 1 << 63)) << 1 | int(self.rng.integers(0, 2))

    def offer(self, cfg, ebn0_db=6.0, sent=None, gap=True, tag=None, limit=200000, request=0,
              arrays=None, r=None):
        """Holds a block's start-of-block beat until accepted, then queues its beats.

        ``sent`` below T stops the block after that many beats, with a gap
        (``gap``) or with the next offer's marker right behind it. ``arrays``
        sends a code array again over new noise, and ``r`` gives the R grid.
        """
        if r is None:
            if arrays is None:
                _, arrays, y = channel.random_blocks(cfg, 1, ebn0_db, self.rng)
            else:
                y = channel.awgn(channel.modulate(grid.code_to_grid(arrays, cfg)), ebn0_db,
                                 cfg.rate, self.rng)
                y[:, grid.empty_mask(cfg)] = 1.0
            r = grid.fill_empty(channel.quantize(y[0]), cfg, self.rng)
        beats = grid.input_beats(r, cfg)
        tag = self.new_tag() if tag is None else tag
        sent = len(beats) if sent is None else sent
        words = [grid.pack_lanes(beats[q]) for q in range(sent)]
        self.drain_queue()
        first = (request << REQUEST_SHIFT | tag << 1 | 1, words[0])
        waited = 0
        while not self.advance(hold=first):
            waited += 1
            if waited > limit:
                raise SystemExit(f"block offered at cycle {self.cycle - waited} never accepted")
        start = self.cycle - 1
        block = self.term.blocks[-1]
        if block.start != start:
            raise SystemExit(f"model started no block at cycle {start}")
        self.check_config(block.cfg, cfg, start)
        self.grids[tag] = r
        self.arrays[tag] = arrays
        self.queue = [(self.new_tag() << 1, word) for word in words[1:]]
        if sent < len(beats) and gap:
            self.queue.append(None)
        return block

    def bare(self, sob=False):
        """One beat held until accepted, with no block behind it."""
        self.drain_queue()
        beat = (self.new_tag() << 1 | int(sob), int(self.rng.integers(0, 1 << 62)) << 98)
        while not self.advance(hold=beat):
            pass
        return self.cycle - 1

    @staticmethod
    def check_config(seen, intended, start):
        fields = ("row_code", "col_code", "row_short", "col_short", "patterns", "rule",
                  "comb_rule", "hi", "iterations", "const_delay", "et_enable", "et_min")
        for name in fields:
            if getattr(seen, name) != getattr(intended, name):
                raise SystemExit(f"block at cycle {start} runs with {name} = "
                                 f"{getattr(seen, name)}, planned {getattr(intended, name)}")
        if intended.const_delay and seen.total != intended.total:
            raise SystemExit(f"block at cycle {start} runs with total {seen.total}")

    # Windows
    def open_window(self, cfg, measure=True, latency=True):
        """Starts from here belong to a new window; ``latency`` checks their frames' delay."""
        self.window = len(self.windows) + 1
        self.windows[self.window] = (cfg.iterations, cfg.latency if latency else 0, int(measure))

    def close_window(self):
        self.window = 0

    # Registers
    def place(self, cycle):
        if cycle < self.cycle:
            raise SystemExit(f"register access at cycle {cycle}, already stepped to {self.cycle}")
        return max(cycle, self.apb_end + 1)

    def apb_write(self, addr, value, cycle=None):
        """A write from its setup cycle; a COMMIT waits for the latency fields to settle."""
        cycle = self.place(self.cycle if cycle is None else cycle)
        done = cycle + 1
        if addr == CTRL and value & COMMIT:
            done = max(done, self.checked_write + COMMIT_SETTLE)
            self.commits.append(done)
        if addr in CHECKED:
            old = self.shadow.get(addr, RESET_TOTAL if addr == TOTAL else
                                  terminal.RESET_DECODE if addr == DECODE else 0)
            if (old ^ value) & CHECKED[addr]:
                self.checked_write = done
            self.shadow[addr] = value
        self.apb[cycle] = [1 | (done - cycle - 1) << 4, addr, value, 0, 0]
        self.writes[done] = (addr, value)
        self.apb_end = done
        return done + 1

    def apb_read(self, addr, expect, mask=0xFFFFFFFF, cycle=None):
        """A read; ``expect`` is a value or a callable of the model at the setup cycle."""
        cycle = self.place(self.cycle if cycle is None else cycle)
        self.apb[cycle] = [2, addr, 0, 0 if callable(expect) else expect & mask, mask]
        if callable(expect):
            self.reads[cycle] = expect
        self.apb_end = cycle + 1
        return cycle + 2

    def comb_read(self, addr, cycle=None):
        """A read of COMB_HELD, COMB_MISSES or NOT_KEPT whose value the model gives."""
        cycle = self.place(self.cycle if cycle is None else cycle)
        self.comb_reads[cycle] = addr
        return self.apb_read(addr, 0, cycle=cycle)

    def writes_from(self, cycle, pairs):
        for addr, value in pairs:
            cycle = self.apb_write(addr, value, cycle)
        return cycle

    def commit(self, cfg, cycle=None, total=True):
        cycle = self.cycle if cycle is None else cycle
        return self.writes_from(cycle, terminal.config_writes(cfg, total) + [(CTRL, COMMIT)])

    # Sink and reset
    def stall(self, first, last):
        if first < self.cycle:
            raise SystemExit(f"stall from cycle {first}, already stepped to {self.cycle}")
        for cycle in range(first, last + 1):
            self.sink[cycle] = 0

    def reset(self, count):
        """Reset from the current cycle; its last cycle counts as a latency-field write."""
        if self.apb_end >= self.cycle:
            raise SystemExit("a register access would be cut by the reset")
        for offset in range(count):
            self.rst[self.cycle + offset] = 0
        self.queue = []
        self.shadow = {}
        self.checked_write = self.cycle + count - 1
        self.idle(count)

    def expect_irq(self, cycle, high):
        self.irq[cycle] = 2 if high else 1


# -----------------------------------------------------------------------------
# Expected frames and registers
# -----------------------------------------------------------------------------

class Result:
    pass


def status_of(term):
    return int(term.registers.pending is not None) | term.registers.index << 8


def segments_of(bench):
    """First cycle of each segment of the model and the cycle its reset cuts it."""
    runs = sorted(cycle for cycle in bench.rst if cycle - 1 not in bench.rst)
    firsts = [None] + runs
    ends = runs + [float("inf")]
    return list(zip(bench.term.segments, firsts, ends))


def solve(bench):
    term = bench.term
    result = Result()
    length = max([0] + list(bench.sink)) + 1
    ready = [bench.sink.get(cycle, 1) for cycle in range(length)]

    # A reset frees every buffer and empties the output, so each segment
    # is a combining session of its own and its frames stop at the reset.
    result.transfers = []
    result.comb_values = {}
    result.sessions = []
    result.bypass = []
    decoded = {}
    result.first_out = set()
    for blocks, first, end in segments_of(bench):
        first_out = first_out_aborts(blocks)
        result.first_out.update(first_out)
        followers = {start for start in first_out.values() if start is not None}
        grids = [bench.grids[block.tag] if block.complete else None for block in blocks]
        releases = [(cycle, value & ((1 << TERM_NB) - 1))
                    for cycle, (addr, value) in bench.writes.items()
                    if addr == COMB_RELEASE and (first is None or first <= cycle < end)]
        session = comb.run_terminal(blocks, grids, releases, ready, nb=TERM_NB)
        if session.races:
            raise SystemExit(f"buffer takes race a final check: {session.races}")
        result.sessions.append(session)
        decoded = {entry.block.start: entry.result for entry in session.entries
                   if entry.frame is not None}
        output = session.output
        paired = back_to_back(blocks, decoded)
        for block in blocks:
            if block.start in decoded:
                span = block.times.bypass_span(decoded[block.start].iterations)
                if span is not None and span[0] <= end:
                    result.bypass.append((span[0], min(span[1], end)))
        for cycle, index, beat, last, truncated in output.transfers:
            if cycle >= end:
                continue
            frame = output.frames[index]
            word = decoded[frame.block.start].beats[beat]
            user = word.user | int(truncated) << decoder.TRUNCATED_BIT
            info = beat_info(frame.block, decoded[frame.block.start], frame.block.start in paired,
                             frame.block.start in followers)
            result.transfers.append((cycle, word.data, int(last), user, info))
        if first is not None:
            result.comb_values.update(comb_reads(bench, session, first, end))
            reads = [(setup + 1, addr) for setup, addr in bench.comb_reads.items()
                     if first <= setup + 1 < end]
            check_margins(session, releases, reads)
    fails = 0
    for frame in output.frames:
        if not decoded[frame.block.start].passed and frame.kept > 0:
            fails += 1
    registers = term.registers
    result.counters = {BLOCKS: len(term.complete), ABORTS: term.aborts,
                       OVERRUNS: output.overruns, DISCARDS: term.discards, FAILS: fails}
    result.counters.update(et_counts(bench, term.complete, decoded))
    result.abort_tag = term.last_aborted.tag if term.last_aborted else None
    result.irq_status = ((IRQ_ABORT if term.aborts else 0)
                         | (IRQ_OVERRUN if output.overruns else 0)
                         | (IRQ_CFG_ERROR if registers.refused else 0)
                         | (IRQ_DISCARD if term.discards else 0)
                         | (IRQ_FAIL if fails else 0)
                         | (IRQ_APPLIED if registers.applied else 0)
                         | (IRQ_COMB_MISS if session.misses else 0)
                         | (IRQ_NOT_KEPT if session.not_kept else 0))
    result.status = status_of(term)
    result.frames = output.frames
    result.decoded = decoded
    result.output = output
    result.session = session
    return result


# Cycles that a write clearing ET_BLOCKS or ET_BYPASSES keeps from their
# counting events, whose cycles the specification gives only to within this
ET_CLEAR_MARGIN = 16


def et_counts(bench, blocks, decoded):
    """ET_BLOCKS and ET_BYPASSES after the last write to each."""
    counts = {}
    for addr, kind in ((ET_BLOCKS, 0), (ET_BYPASSES, 1)):
        clears = [cycle for cycle, (written, _) in bench.writes.items() if written == addr]
        events = [cycle for block in blocks
                  for cycle in block.times.et_events(decoded[block.start].iterations)[kind]]
        for clear in clears:
            near = [cycle for cycle in events if abs(cycle - clear) < ET_CLEAR_MARGIN]
            if near:
                raise SystemExit(f"the write of {addr:#x} at {clear} is near a count at {near[0]}")
        last = max(clears, default=-1)
        counts[addr] = sum(1 for cycle in events if cycle > last)
    return counts


def beat_info(block, decoded, paired, after_first_out=False):
    """Model facts of a frame's block, as ``pz_et_cover`` and ``pz_term_cover``
    take them.

    Bits 3:0 I, 7:4 the first iteration whose stopping check passed (0 for
    none), 8 et_enable, 15:12 ET_MIN, 16 a t = 2 code, 17 both codes at
    maximum shortening, 18 back to back with a block of the other kind,
    19 the first block after an abort of bit 3 of the marks, 31:24 T/32.
    """
    cfg = block.cfg
    first = decoded.checks[0] if decoded.checks else 0
    t2 = code_t(cfg.row_code) == 2 or code_t(cfg.col_code) == 2
    max_short = cfg.s1 == cfg.k1 - 1 and cfg.s2 == cfg.k2 - 1
    return (cfg.iterations | first << 4 | int(cfg.et_enable) << 8 | cfg.et_min << 12
            | int(t2) << 16 | int(max_short) << 17 | int(paired) << 18
            | int(after_first_out) << 19 | (cfg.block_time // LANES) << 24)


def first_out_beats(cfg):
    """Beats after which an abort reaches the engine with the block's first
    output beat, L_FMT + L_ENG."""
    return terminal.TERM_L_FMT + cfg.build.l_eng


def written_beats(block):
    """Pass-0 output beats of an aborted block, counting the one in the engine's
    output register when the abort arrives."""
    return max(0, len(block.beats) - first_out_beats(block.cfg) + 1)


def first_out_aborts(blocks):
    """Aborts at a block's first engine output beat that follow a block aborted
    with an odd count of written beats, as {abort cycle: next start or None}."""
    found = {}
    for index in range(1, len(blocks)):
        previous, block = blocks[index - 1], blocks[index]
        if not (previous.aborted and block.aborted):
            continue
        if len(block.beats) != first_out_beats(block.cfg) or written_beats(previous) % 2 != 1:
            continue
        following = blocks[index + 1].start if index + 1 < len(blocks) else None
        found[block.end] = following
    return found


def back_to_back(blocks, decoded):
    """Starts of complete blocks one block time from a block of the other kind,
    terminated beside full, on one configuration."""
    complete = sorted((block for block in blocks if block.start in decoded),
                      key=lambda block: block.start)
    paired = set()
    for a, b in zip(complete, complete[1:]):
        if a.cfg != b.cfg or b.start - a.start != a.cfg.block_time:
            continue
        full_a = decoded[a.start].iterations == a.cfg.iterations
        full_b = decoded[b.start].iterations == b.cfg.iterations
        if full_a != full_b:
            paired.update((a.start, b.start))
    return paired


def comb_reads(bench, session, first, end):
    """COMB_HELD and the counters at each read of one segment."""
    clears = [(cycle, addr) for cycle, (addr, _) in bench.writes.items()
              if first <= cycle < end]
    return comb_values(session, bench.comb_reads, clears, first, end)


def closing(bench, cycle):
    """Counters, tag, identity and interrupt state after the last frame."""
    bench.run_to(cycle)
    result = solve(bench)
    last = max((t[0] for t in result.transfers), default=0)
    bench.run_to(max(cycle, last + 8))
    for addr, value in result.counters.items():
        bench.apb_read(addr, value)
    if result.abort_tag is not None:
        bench.apb_read(ABORT_TAG_LO, result.abort_tag & 0xFFFFFFFF)
        bench.apb_read(ABORT_TAG_HI, result.abort_tag >> 32)
    active = bench.term.registers.config()
    bench.apb_read(LATENCY, active.natural, 0xFFFFF)
    bench.apb_read(ACTIVE_TOTAL, active.latency, 0xFFFFF)
    bench.apb_read(ID, ID_TERM)
    for addr in (COMB_HELD, COMB_MISSES, NOT_KEPT):
        bench.comb_read(addr)
    bench.apb_read(STATUS, result.status, 0xFF01)
    end = bench.apb_read(IRQ_STATUS, result.irq_status, IRQ_ALL)
    bench.expect_irq(end + 1, result.irq_status & bench.irq_enable != 0)
    end = bench.apb_write(IRQ_STATUS, IRQ_ALL, end + 2)
    end = bench.apb_read(IRQ_STATUS, 0, IRQ_ALL, end + 1)
    bench.expect_irq(end + 1, False)
    bench.run_to(end + 8)
    again = solve(bench)
    if again.transfers != result.transfers:
        raise SystemExit("closing reads changed the expected frames")
    for cycle in bench.comb_reads:
        bench.apb[cycle][3] = again.comb_values[cycle]
        bench.apb[cycle][4] = 0xFFFFFFFF
    return again


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def opening(bench):
    bench.reset(OPEN_RESET)
    bench.irq_enable = IRQ_ALL
    end = bench.apb_write(IRQ_ENABLE, IRQ_ALL)
    bench.run_to(end + 4)


def random_hi(rng, alpha=(2, 12), beta=(8, 40), gamma=(16, 48)):
    return tuple((int(rng.integers(alpha[0], alpha[1] + 1)), int(rng.integers(beta[0], beta[1] + 1)),
                  int(rng.integers(gamma[0], gamma[1] + 1))) for _ in range(16))


def make_config(entry, iterations, rng, n_max=TERM_N_MAX):
    row, col = entry["codes"]
    shorts = entry.get("short", [0, 0])
    short = [code_k(code) - 1 if value == "max" else value for code, value in zip((row, col),
                                                                                   shorts)]
    return TermConfig(row_code=row, col_code=col, row_short=short[0], col_short=short[1],
                      patterns=int(rng.choice([4, 8, 16])), rule=int(rng.integers(0, 2)),
                      hi=random_hi(rng), iterations=iterations, n_max=n_max)


def snr_ebn0(cfg, snr_db):
    """Eb/N0 that gives one symbol SNR whatever the rate."""
    return snr_db - 10.0 * np.log10(cfg.rate)


def run_group(bench, cfg, blocks, snr_db, measure=True):
    """Commit ``cfg`` and send ``blocks`` blocks back to back from an always-valid source.

    The commit waits for the drain, so a status read behind it shows it pending.
    """
    end = bench.commit(cfg)
    end = bench.apb_read(STATUS, status_of, 0x1, end)
    bench.run_to(end)
    bench.open_window(cfg, measure)
    started = [bench.offer(cfg, snr_ebn0(cfg, snr_db)) for _ in range(blocks)]
    bench.drain_queue()
    bench.close_window()
    return started


def reset_reads(bench):
    """TOTAL, LATENCY and ACTIVE_TOTAL of the reset configuration at the top's size."""
    reset = TermConfig(n_max=bench.n_max)
    end = bench.apb_read(TOTAL, RESET_TOTAL, 0xFFFFF)
    end = bench.apb_read(LATENCY, reset.natural, 0xFFFFF, end)
    end = bench.apb_read(ACTIVE_TOTAL, reset.natural, 0xFFFFF, end)
    bench.run_to(end)


def case_b2b(bench, spec, rng):
    """Back-to-back blocks over every code at one iteration count."""
    opening(bench)
    if spec.get("reset_reads"):
        reset_reads(bench)
    iterations = spec["iterations"]
    for entry in spec["configs"]:
        cfg = make_config(entry, iterations, rng, bench.n_max)
        blocks = entry.get("blocks", 2 * cfg.interleave + 1)
        run_group(bench, cfg, blocks, spec["snr_db"], measure=blocks > cfg.interleave)
        bench.report.append((cfg, blocks))
    return bench.cycle


def case_changes(bench, spec, rng):
    """Code, shortening, parameters and iterations change between blocks."""
    opening(bench)
    for entry in spec["configs"]:
        cfg = make_config(entry, entry["iterations"], rng, bench.n_max)
        run_group(bench, cfg, entry.get("blocks", 2), spec["snr_db"], measure=False)
        bench.report.append((cfg, entry.get("blocks", 2)))
    return bench.cycle


def natural_of(cfg):
    return cfg.with_(const_delay=False, total=cfg.natural)


def case_const_delay(bench, spec, rng):
    """One programmed total over the largest and smallest natural latencies."""
    opening(bench)
    configs = [make_config(entry, entry["iterations"], rng, bench.n_max)
               for entry in spec["configs"]]
    total = max(cfg.natural for cfg in configs) + spec["total_above_largest"]
    held = [cfg.with_(const_delay=True, total=total) for cfg in configs]
    if not all(cfg.total_in_range for cfg in held):
        raise SystemExit("the shared total is outside a configuration's range")

    # refused totals leave the active configuration alone
    smallest = min(held, key=lambda cfg: cfg.natural)
    largest = max(held, key=lambda cfg: cfg.natural)
    end = bench.commit(smallest.with_(total=smallest.natural + TERM_P_MAX + 1))
    end = bench.commit(largest.with_(total=largest.natural - 1), end)

    # codes above the top's N_MAX, with constant delay off so that only the code refuses
    if spec.get("refused_codes"):
        end = bench.apb_write(DECODE, terminal.decode_word(natural_of(smallest)), end)
        for row, col in spec["refused_codes"]:
            end = bench.apb_write(CODE, row | col << 16, end)
            end = bench.apb_write(CTRL, COMMIT, end)
    bench.apb_read(STATUS, status_of, 0x1, end)
    bench.run_to(end + 8)
    bench.apb_read(IRQ_STATUS, IRQ_CFG_ERROR, IRQ_CFG_ERROR)
    bench.run_to(bench.cycle + 6)

    # natural latency first, then every configuration at the one total
    natural = held[0].with_(const_delay=False)
    run_group(bench, natural, 2, spec["snr_db"], measure=False)
    bench.report.append((natural, 2))
    for cfg, entry in zip(held, spec["configs"]):
        run_group(bench, cfg, entry["blocks"], spec["snr_db"], measure=False)
        bench.report.append((cfg, entry["blocks"]))
    bench.const_total = total
    return bench.cycle


def case_abort(bench, spec, rng):
    """Aborts at the first, a middle and the last beat, each followed by a good block."""
    opening(bench)
    for entry in spec["configs"]:
        cfg = make_config(entry, entry["iterations"], rng, bench.n_max)
        bench.run_to(bench.commit(cfg))
        bench.open_window(cfg, measure=False)
        t = cfg.block_time
        for behind in (False, True):
            for sent in (1, t // 2 + 3, t - 1):
                for gap in (True, False):
                    if behind:
                        # a good block in flight keeps the slot grid anchored
                        bench.offer(cfg, spec["ebn0_db"])
                    else:
                        bench.wait_idle()
                    bench.offer(cfg, spec["ebn0_db"], sent=sent, gap=gap)
                    bench.offer(cfg, spec["ebn0_db"])
                    bench.drain_queue()
                    bench.plan.append((cfg, sent, gap, behind))
        bench.close_window()
    # a beat outside a block at a free slot start, then a good block
    bench.idle(20)
    bench.bare()
    bench.bare()
    bench.offer(cfg, spec["ebn0_db"])
    bench.drain_queue()
    return bench.cycle


def spec_config(entry, n_max):
    """A configuration with every field but the codes and I at its reset value."""
    return TermConfig(row_code=entry["codes"][0], col_code=entry["codes"][1],
                      iterations=entry["iterations"], n_max=n_max)


def abort_pair(bench, cfg, ebn0_db, first_sent, second_after, second_sent, by):
    """Block X aborted by a gap after ``first_sent`` beats, block Y started
    ``second_after`` cycles after X and aborted after ``second_sent`` beats by a
    gap or a start-of-block, then blocks Z and W whole.

    The decoder is idle before X, so that no other block writes the transpose
    memory between the two aborts.
    """
    bench.wait_idle()
    first = bench.offer(cfg, ebn0_db, sent=first_sent)
    bench.drain_queue()
    bench.run_to(first.start + second_after)
    second = bench.offer(cfg, ebn0_db, sent=second_sent, gap=by == "gap")
    third = bench.offer(cfg, ebn0_db)
    fourth = bench.offer(cfg, ebn0_db)
    bench.drain_queue()
    planned = [first.start + second_after, second.start + second_sent + 1,
               third.start + cfg.block_time]
    for block, start in zip((second, third, fourth), planned):
        if block.start != start:
            raise SystemExit(f"block at {block.start} of the abort pair at {first.start} "
                             f"was planned at {start}")
    bench.plan.append((first, second, third))


def case_abort_first_out(bench, spec, rng):
    """An abort that reaches the engine with the block's first output beat,
    after a block aborted past its first writes, swept over both counts."""
    opening(bench)
    cfg = spec_config(spec["config"], bench.n_max)
    if first_out_beats(cfg) != spec["first_out_beats"]:
        raise SystemExit(f"the model gives L_FMT + L_ENG = {first_out_beats(cfg)}, the case "
                         f"{spec['first_out_beats']}")
    bench.run_to(bench.commit(cfg))
    bench.open_window(cfg, measure=False)
    ebn0 = spec["ebn0_db"]
    report = spec["report"]
    abort_pair(bench, cfg, ebn0, report["first_sent"], report["second_after"],
               report["second_sent"], report["by"])
    for first_sent in spec["first_sent"]:
        for offset in spec["second_offsets"]:
            for by in ("gap", "start"):
                abort_pair(bench, cfg, ebn0, first_sent, report["second_after"],
                           spec["first_out_beats"] + offset, by)
    bench.close_window()
    bench.report.append((cfg, 4 * len(bench.plan)))
    return bench.cycle


def check_abort_first_out(bench, result):
    """Each pair's aborts are the planned ones, and the reported sequence and
    the sweep reach the condition for both counts of written beats."""
    aborted = {block.start for block in bench.term.blocks if block.aborted}
    complete = {block.start for block in bench.term.complete}
    written = set()
    for first, second, third in bench.plan:
        if first.start not in aborted or second.start not in aborted:
            raise SystemExit(f"the abort pair at {first.start} does not abort both blocks")
        if third.start not in complete:
            raise SystemExit(f"block at {third.start} after the pair does not complete")
        if len(second.beats) == first_out_beats(second.cfg):
            written.add(written_beats(first) % 2)
    if written != {0, 1}:
        raise SystemExit("the sweep does not abort the first block with both an odd and an "
                         "even count of written beats")
    if len(result.first_out) < 2:
        raise SystemExit("the case reaches the abort at the first output beat fewer than twice")
    check_frames(bench, result)


def case_total_read(bench, spec, rng):
    """ACTIVE_TOTAL read just after a start that applies a commit leaving
    constant delay, and later.

    A read set up within 5 cycles of that start returns the total before the
    commit, and a later one the value in force after it (Penzance-TPC
    interface, sections 4.1 and 4.7).
    """
    opening(bench)
    held = spec_config(spec["before"], bench.n_max).with_(const_delay=True,
                                                         total=spec["before"]["total"])
    natural = spec_config(spec["after"], bench.n_max)
    if not held.total_in_range:
        raise SystemExit("the total before the commit is out of range")
    ebn0 = spec["ebn0_db"]
    for offsets in spec["reads"]:
        bench.run_to(bench.commit(held))
        bench.offer(held, ebn0)
        end = bench.commit(natural, total=False)
        bench.run_to(end)
        before = bench.term.registers.config()
        block = bench.offer(natural, ebn0)
        after = block.cfg
        if before.latency == after.latency or not before.const_delay or after.const_delay:
            raise SystemExit(f"the start at {block.start} does not leave constant delay")
        bench.marks[block.start] = bench.marks.get(block.start, 0) | 16
        for offset in offsets:
            cycle = block.start + offset
            total = before.latency if offset <= TOTAL_SETTLE else after.latency
            bench.apb_read(ACTIVE_TOTAL, total, 0xFFFFF, cycle)
            bench.plan.append((block.start, offset))
        bench.drain_queue()
        bench.report.append((held, 1))
        bench.report.append((natural, 1))
    return bench.cycle


def case_sob_storm(bench, spec, rng):
    """A start-of-block on every offered beat, alone and behind a block in flight."""
    opening(bench)
    cfg = make_config(spec["config"], spec["iterations"], rng, bench.n_max)
    bench.run_to(bench.commit(cfg))
    bench.open_window(cfg, measure=False)
    bench.offer(cfg, spec["ebn0_db"])
    for _ in range(spec["storm_blocks"]):
        bench.offer(cfg, spec["ebn0_db"], sent=1, gap=False)
    bench.wait_idle()
    start = bench.cycle
    while bench.cycle < start + spec["storm_cycles"]:
        bench.offer(cfg, spec["ebn0_db"], sent=1, gap=False)
    for _ in range(spec["good_blocks"]):
        bench.offer(cfg, spec["ebn0_db"])
    bench.drain_queue()
    bench.close_window()
    return bench.cycle


def case_backpressure(bench, spec, rng):
    """Random sink ready, an absorbed 63-cycle stall and cuts at chosen beats."""
    opening(bench)
    cfg = make_config(spec["config"], spec["iterations"], rng, bench.n_max)
    bench.run_to(bench.commit(cfg))
    bench.open_window(cfg, measure=False, latency=False)
    beats = cfg.frame_beats
    blocks = [bench.offer(cfg, spec["ebn0_db"]) for _ in range(spec["random_blocks"])]
    bench.drain_queue()
    for cycle in range(blocks[0].due, blocks[-1].due + beats + 100):
        if rng.random() > spec["ready_chance"]:
            bench.sink[cycle] = 0
    plans = [("absorbed", None)] + [("cut", where) for where in spec["cut_beats"]]
    for kind, where in plans:
        group = [bench.offer(cfg, spec["ebn0_db"]) for _ in range(3)]
        bench.drain_queue()
        target = group[2]
        if kind == "absorbed":
            first = target.due + beats // 2 - 63
            bench.stall(first, first + 62)
            bench.plan.append((target.start, None))
        else:
            beat = {"first": 0, "middle": beats // 2, "last": beats - 1}[where]
            first = find_cut(bench, target, beat)
            bench.plan.append((target.start, beat))
    bench.close_window()
    return bench.cycle


def find_cut(bench, target, beat):
    """Places a sink stall up to the release of ``beat`` that cuts ``target`` exactly there.

    A cut at a middle beat needs 64 stalled cycles. A cut at the first beat
    needs the FIFO filled by the frame ahead, so the stall starts inside it.
    """
    term = bench.term
    release = target.due + beat
    for first in range(release - 63, max(bench.cycle, release - 2 * TERM_P_MAX) - 1, -1):
        trial = dict(bench.sink)
        for cycle in range(first, release + 1):
            trial[cycle] = 0
        saved = term.sink
        term.sink = trial
        output = term.release()
        term.sink = saved
        term._drain = (None, None)
        frames = {frame.block.start: frame for frame in output.frames}
        frame = frames[target.start]
        planned = {start for start, _ in bench.plan}
        others = [f for f in output.frames
                  if f.cut and f.block.start != target.start and f.block.start not in planned]
        if frame.cut and frame.kept == beat and not others:
            bench.stall(first, release)
            return first
        if others:
            break
    raise SystemExit(f"no sink stall cuts block {target.start} at beat {beat}")


def case_reset(bench, spec, rng):
    """Reset in mid-traffic, then a register access and a beat at once."""
    opening(bench)
    cfg = make_config(spec["config"], spec["iterations"], rng, bench.n_max)
    bench.run_to(bench.commit(cfg))
    for _ in range(spec["blocks_before"]):
        bench.offer(cfg, spec["ebn0_db"])
    bench.offer(cfg, spec["ebn0_db"], sent=spec["reset_at_beat"])
    bench.queue = bench.queue[:-1] if bench.queue and bench.queue[-1] is None else bench.queue
    bench.drain_queue()
    if bench.term.current is None:
        raise SystemExit("the reset must fall inside a block")
    bench.reset(spec["reset_cycles"])
    # first cycle out of reset is not ready; the held beat goes in the next
    # one, with a COMMIT of the reset configuration that takes 5 wait states
    after = bench.cycle + 1
    end = bench.apb_write(CTRL, COMMIT, after)
    if end - after - 2 != 5:
        raise SystemExit(f"the COMMIT after reset takes {end - after - 2} wait states")
    end = bench.apb_read(STATUS, 1, 0xFF01, end)
    bench.apb_write(IRQ_ENABLE, IRQ_ALL, end)
    bench.open_window(TermConfig(n_max=bench.n_max), measure=False)
    block = bench.offer(TermConfig(n_max=bench.n_max), spec["ebn0_db"])
    if block.start != after:
        raise SystemExit(f"first block after reset starts at {block.start}, planned {after}")
    for _ in range(spec["blocks_after"] - 1):
        bench.offer(TermConfig(n_max=bench.n_max), spec["ebn0_db"])
    bench.drain_queue()
    bench.close_window()
    return bench.cycle


def case_commit_race(bench, spec, rng):
    """Commits in, just before and just after the cycle of a block start."""
    opening(bench)
    configs = [make_config(entry, entry["iterations"], rng, bench.n_max)
               for entry in spec["configs"]]
    a, b, c, d = configs
    if b.interleave < 3:
        raise SystemExit("the second configuration needs K = 3 to leave a free slot")

    # drained decoder: a commit in the start's own cycle leaves that block on
    # the old configuration, and the next block waits for the drain
    bench.run_to(bench.commit(a))
    bench.offer(a, spec["ebn0_db"])
    bench.drain_queue()
    bench.run_to(bench.term.output_end() + 20)
    start = bench.cycle + 60
    end = bench.writes_from(bench.cycle, terminal.config_writes(b))
    if end > start - 2:
        raise SystemExit("register writes do not fit before the race")
    bench.apb_write(CTRL, COMMIT, start - 1)
    bench.run_to(start)
    if bench.offer(a, spec["ebn0_db"]).start != start:
        raise SystemExit("the racing block did not start with its commit")
    previous = bench.offer(b, spec["ebn0_db"])

    # anchored grid: the commit lands in the cycle before a free slot start,
    # so the held block waits for the drain and takes the new configuration
    end = bench.writes_from(bench.cycle, terminal.config_writes(c))
    slot = previous.start + 2 * b.block_time
    if end > slot - 2:
        raise SystemExit("register writes do not fit inside the group")
    bench.apb_write(CTRL, COMMIT, slot - 2)
    if bench.offer(b, spec["ebn0_db"]).start != previous.start + b.block_time:
        raise SystemExit("the second block of the group missed its slot")
    if bench.offer(c, spec["ebn0_db"]).start == slot:
        raise SystemExit("the block at the slot start did not wait for the drain")

    # a second valid commit replaces the first while it waits, a refused one
    # leaves it, and a shadow write after it is not seen
    bench.offer(c, spec["ebn0_db"])
    cycle = bench.commit(a)
    cycle = bench.commit(d, cycle)
    cycle = bench.writes_from(cycle, [(DECODE, terminal.decode_word(d) & ~0xF00 | 9 << 8),
                                      (CTRL, COMMIT), (CODE, terminal.code_word(a))])
    if bench.apb[bench.commits[-1] - 7][0] >> 4 != 6:
        raise SystemExit("a COMMIT right after a DECODE write must take 6 wait states")
    bench.apb_read(STATUS, status_of, 0x1, cycle)
    bench.offer(d, spec["ebn0_db"])
    bench.offer(d, spec["ebn0_db"])
    bench.drain_queue()
    return bench.cycle


def case_drain_cut(bench, spec, rng):
    """A cut frame in the output while a commit waits for the drain."""
    opening(bench)
    for entry in spec["rounds"]:
        cut = make_config(entry["cut"], entry["cut"]["iterations"], rng, bench.n_max)
        after = make_config(entry["next"], entry["next"]["iterations"], rng, bench.n_max)
        bench.run_to(bench.commit(cut))
        bench.open_window(cut, measure=False, latency=False)
        group = [bench.offer(cut, spec["ebn0_db"]) for _ in range(2)]
        bench.drain_queue()
        target = group[1]
        find_cut(bench, target, entry["beat"])

        # the commit lands while both blocks are in flight
        end = bench.commit(after)
        bench.apb_read(STATUS, status_of, 0x1, end)
        release_end = target.due + cut.frame_beats - 1
        bench.apb_read(STATUS, status_of, 0xFF01, release_end - 3)
        bench.close_window()
        bench.open_window(after, measure=False)
        block = bench.offer(after, spec["ebn0_db"])
        bench.apb_read(STATUS, status_of, 0xFF01, block.start + 4)
        bench.offer(after, spec["ebn0_db"])
        bench.drain_queue()
        bench.close_window()
        bench.plan.append((target.start, entry["beat"]))
        bench.drains.append((target.start, entry["beat"], release_end, block.start))
        bench.report.append((cut, 2))
        bench.report.append((after, 2))
    return bench.cycle


def case_parity(bench, spec, rng):
    """Blocks accepted on even and on odd cycles, each alone in the decoder."""
    opening(bench)
    for entry in spec["configs"]:
        cfg = make_config(entry, entry["iterations"], rng, bench.n_max)
        bench.run_to(bench.commit(cfg))
        bench.open_window(cfg, measure=False)
        for parity in (0, 1):
            bench.wait_idle()
            while bench.term.waiting(bench.cycle):
                bench.advance()
            bench.run_to(bench.cycle + (bench.cycle % 2 != parity))
            block = bench.offer(cfg, spec["ebn0_db"])
            if block.start % 2 != parity:
                raise SystemExit(f"block at {block.start} is not on the planned parity")
        bench.drain_queue()
        bench.close_window()
        bench.report.append((cfg, 2))
    return bench.cycle


# Double-error-correcting codes
def case_t2_codes(bench, spec, rng):
    """Groups of blocks over every t = 2 code, each committed after the drain:
    mixed t, changes between t = 1 and t = 2, the most shortening, low SNR and
    saturating parameters. Every line of a t = 2 code is followed through the
    passes, and the case fails unless rows and columns reach every line case
    that it requires."""
    opening(bench)
    counts = {}
    for group in spec["groups"]:
        cfg = make_config(group, group["iterations"], rng, bench.n_max)
        cfg = cfg.with_(patterns=group.get("patterns", cfg.patterns),
                        rule=group.get("rule", cfg.rule))
        if "hi" in group:
            cfg = cfg.with_(hi=tuple(tuple(values) for values in group["hi"]))
        blocks = group.get("blocks", 2)
        started = run_group(bench, cfg, blocks, group["snr_db"], measure=False)
        for block in started:
            t2_line_cases(bench.grids[block.tag], cfg, counts, cfg.passes)
        bench.report.append((cfg, blocks))
    check_t2_lines(counts, spec["required"])
    return bench.cycle


def check_t2_codes(bench, result):
    configs = [cfg for cfg, _ in bench.report]
    t2 = TermBuild(bench.n_max).codes[len(TermBuild(bench.n_max).codes) // 2:]
    if not set(t2) <= {cfg.row_code for cfg in configs} & {cfg.col_code for cfg in configs}:
        raise SystemExit("a t = 2 code of the build is missing as row or column code")
    kinds = [(code_t(cfg.row_code), code_t(cfg.col_code)) for cfg in configs]
    if (1, 2) not in kinds or (2, 1) not in kinds:
        raise SystemExit("mixed t in one block is missing in one direction")
    moves = set(zip(kinds, kinds[1:]))
    if ((1, 1), (2, 2)) not in moves or ((2, 2), (1, 1)) not in moves:
        raise SystemExit("no change between t = 1 and t = 2 blocks in both directions")
    for code_index in t2:
        shorts = {cfg.s2 for cfg in configs if cfg.row_code == code_index}
        shorts |= {cfg.s1 for cfg in configs if cfg.col_code == code_index}
        if code_k(code_index) - 1 not in shorts or 0 not in shorts:
            raise SystemExit(f"code {code_index} never runs unshortened and at its most shortening")
    check_frames(bench, result)


def case_t2_errors(bench, spec, rng):
    """Aborts of t = 2 blocks, each followed directly by a good block, then
    frames of a t = 2 code cut by the sink."""
    opening(bench)
    cfg = make_config(spec["abort_config"], spec["abort_config"]["iterations"], rng, bench.n_max)
    bench.run_to(bench.commit(cfg))
    bench.open_window(cfg, measure=False)
    for where, gap in spec["aborts"]:
        sent = {"first": 1, "middle": cfg.block_time // 2 + 3, "last": cfg.block_time - 1}[where]
        # a good block in flight keeps the slot grid anchored
        bench.offer(cfg, spec["ebn0_db"])
        bench.offer(cfg, spec["ebn0_db"], sent=sent, gap=gap)
        bench.offer(cfg, spec["ebn0_db"])
        bench.drain_queue()
        bench.aborts_planned += 1
    bench.close_window()
    bench.report.append((cfg, 3 * len(spec["aborts"])))

    cut = make_config(spec["overrun_config"], spec["overrun_config"]["iterations"], rng,
                      bench.n_max)
    bench.run_to(bench.commit(cut))
    bench.open_window(cut, measure=False, latency=False)
    group = [bench.offer(cut, spec["ebn0_db"]) for _ in range(spec["overrun_blocks"])]
    bench.drain_queue()
    beats = cut.frame_beats
    for index, where in spec["cuts"]:
        beat = {"first": 0, "middle": beats // 2, "last": beats - 1}[where]
        find_cut(bench, group[index], beat)
        bench.plan.append((group[index].start, beat))
    bench.close_window()
    bench.report.append((cut, len(group)))
    return bench.cycle


def check_t2_errors(bench, result):
    aborted = [block for block in bench.term.blocks if block.aborted]
    if len(aborted) != bench.aborts_planned:
        raise SystemExit(f"{len(aborted)} aborts for {bench.aborts_planned} planned")
    cuts = {(frame.block.start, frame.kept) for frame in result.frames if frame.cut}
    if cuts != set(bench.plan):
        raise SystemExit(f"cuts {sorted(cuts)} are not the planned {sorted(bench.plan)}")
    for frame in result.frames:
        if not frame.cut and frame.first != frame.block.start + frame.block.cfg.latency:
            raise SystemExit(f"block at {frame.block.start} leaves at {frame.first}")


# Soft combining
COMBINED, MISSED, REFUSED = comb.OUTCOME_COMBINED, comb.OUTCOME_MISSED, comb.OUTCOME_REFUSED
SETTLE = 200    # cycles after a kept block's frame starts before its retransmission


def comb_request(keep=0, combine=0, index=0):
    return comb.Request(bool(keep), bool(combine), index).bits


KEEP = comb_request(keep=1)


def comb_config(spec, rule=0, n_max=TERM_N_MAX):
    return TermConfig(row_code=spec["codes"][0], col_code=spec["codes"][1],
                      iterations=spec["iterations"], comb_rule=rule, n_max=n_max)


def failing(bench, cfg, ebn0_db, request=KEEP, tries=200):
    """Offers a block whose own R fails the final check, drawn again until it does."""
    for _ in range(tries):
        _, arrays, y = channel.random_blocks(cfg, 1, ebn0_db, bench.rng)
        r = grid.fill_empty(channel.quantize(y[0]), cfg, bench.rng)
        if not terminal.decode_block(r, cfg).passed:
            return bench.offer(cfg, ebn0_db, request=request, arrays=arrays, r=r)
    raise SystemExit(f"no block of {tries} at {ebn0_db} dB fails")


def resend(bench, cfg, ebn0_db, block, index, keep=0, sent=None, gap=True):
    return bench.offer(cfg, ebn0_db, arrays=bench.arrays[block.tag], sent=sent, gap=gap,
                       request=comb_request(keep=keep, combine=1, index=index))


def past_frames(bench, blocks):
    bench.run_to(max(block.due for block in blocks) + SETTLE)


def expect(bench, block, **fields):
    bench.comb_plan.append((block.start, fields))


def held_read(bench, value):
    bench.comb_values_planned[bench.place(bench.cycle)] = value
    end = bench.comb_read(COMB_HELD)
    bench.run_to(end)


def counter_read(bench, addr, value):
    bench.comb_values_planned[bench.place(bench.cycle)] = value
    end = bench.comb_read(addr)
    bench.run_to(end)


def case_comb_rules(bench, spec, rng):
    """Failed blocks kept, then combined long after under the sum and the mean rule."""
    opening(bench)
    sums = comb_config(spec["config"], 0, bench.n_max)
    means = comb_config(spec["config"], 1, bench.n_max)
    bench.run_to(bench.commit(sums))
    low, again = spec["ebn0_db"], spec["resend_ebn0_db"]
    kept = [failing(bench, sums, low) for _ in range(TERM_NB)]
    for index, block in enumerate(kept):
        expect(bench, block, kept=True, index=index)
    bench.drain_queue()
    past_frames(bench, kept)
    held_read(bench, 0xF)
    bench.idle(spec["wait"])
    for index, block in enumerate(kept[:2]):
        expect(bench, resend(bench, sums, again, block, index), outcome=COMBINED, read=index)
    bench.wait_idle()
    bench.run_to(bench.commit(means))
    for index, block in enumerate(kept[2:], 2):
        expect(bench, resend(bench, means, again, block, index), outcome=COMBINED, read=index)
    bench.drain_queue()
    bench.idle(40)
    held_read(bench, 0)
    bench.combined_passes = spec["combined_passes"]
    return bench.cycle


def case_comb_exhaust(bench, spec, rng):
    """NB + 1 failures kept, then a release and the lowest buffer taken again."""
    opening(bench)
    cfg = comb_config(spec["config"], 0, bench.n_max)
    bench.run_to(bench.commit(cfg))
    low = spec["ebn0_db"]
    kept = [failing(bench, cfg, low) for _ in range(TERM_NB + 1)]
    for index, block in enumerate(kept):
        expect(bench, block, kept=index < TERM_NB,
               index=index if index < TERM_NB else None)
    bench.drain_queue()
    past_frames(bench, kept)
    held_read(bench, 0xF)
    counter_read(bench, NOT_KEPT, 1)
    bench.run_to(bench.apb_write(NOT_KEPT, 0) + 8)
    counter_read(bench, NOT_KEPT, 0)
    bench.idle(8)
    bench.run_to(bench.apb_write(COMB_RELEASE, 0xA) + 8)
    held_read(bench, 0x5)
    block = failing(bench, cfg, low)
    expect(bench, block, kept=True, index=1)
    bench.drain_queue()
    past_frames(bench, [block])
    held_read(bench, 0x7)
    bench.idle(8)
    bench.run_to(bench.apb_write(COMB_RELEASE, 0xFF) + 8)
    held_read(bench, 0)
    return bench.cycle


def case_comb_refused(bench, spec, rng):
    """Indices without a buffer refused, a miss on a free one, and a refused abort."""
    opening(bench)
    cfg = comb_config(spec["config"], 0, bench.n_max)
    bench.run_to(bench.commit(cfg))
    again = spec["ebn0_db"]
    for index in range(TERM_NB, 8):
        block = bench.offer(cfg, again, request=comb_request(keep=index % 2, combine=1,
                                                              index=index))
        expect(bench, block, outcome=REFUSED)
    block = bench.offer(cfg, again, request=comb_request(combine=1, index=2))
    expect(bench, block, outcome=MISSED)
    block = bench.offer(cfg, again, sent=cfg.block_time // 2,
                        request=comb_request(combine=1, index=6))
    expect(bench, block, outcome=REFUSED)
    bench.offer(cfg, again)
    bench.drain_queue()
    bench.idle(40)
    counter_read(bench, COMB_MISSES, TERM_NB + 1)
    bench.run_to(bench.apb_write(COMB_MISSES, 0) + 8)
    counter_read(bench, COMB_MISSES, 0)
    return bench.cycle


def case_comb_abort(bench, spec, rng):
    """A retransmission aborted and sent again, and a release during a read."""
    opening(bench)
    cfg = comb_config(spec["config"], 0, bench.n_max)
    bench.run_to(bench.commit(cfg))
    low, again = spec["ebn0_db"], spec["resend_ebn0_db"]
    kept = [failing(bench, cfg, low) for _ in range(2)]
    for index, block in enumerate(kept):
        expect(bench, block, kept=True, index=index)
    bench.drain_queue()
    past_frames(bench, kept)

    # aborted by a gap, the buffer stays HELD and the block is sent again
    block = resend(bench, cfg, again, kept[0], 0, sent=spec["abort_after"])
    expect(bench, block, outcome=COMBINED, read=0)
    bench.drain_queue()
    bench.idle(20)
    held_read(bench, 0x3)
    expect(bench, resend(bench, cfg, again, kept[0], 0), outcome=COMBINED, read=0)
    bench.drain_queue()
    bench.wait_idle()

    # released in mid-read, then the read aborts, so the buffer is freed
    block = resend(bench, cfg, again, kept[1], 1, sent=spec["abort_after"])
    expect(bench, block, outcome=COMBINED, read=1)
    bench.apb_write(COMB_RELEASE, 0x2, block.start + 4)
    bench.drain_queue()
    bench.idle(20)
    held_read(bench, 0)
    expect(bench, resend(bench, cfg, again, kept[1], 1), outcome=MISSED)
    bench.drain_queue()
    bench.combined_passes = spec["combined_passes"]
    return bench.cycle


def case_comb_reset(bench, spec, rng):
    """Reset with buffers held, and a request in the first block after it."""
    opening(bench)
    cfg = comb_config(spec["config"], 0, bench.n_max)
    bench.run_to(bench.commit(cfg))
    low = spec["ebn0_db"]
    kept = [failing(bench, cfg, low) for _ in range(2)]
    for index, block in enumerate(kept):
        expect(bench, block, kept=True, index=index)
    bench.drain_queue()
    past_frames(bench, kept)
    held_read(bench, 0x3)
    bench.idle(20)
    bench.reset(spec["reset_cycles"])
    after = bench.cycle + 1
    bench.comb_values_planned[after] = 0
    end = bench.comb_read(COMB_HELD, after)
    bench.apb_write(IRQ_ENABLE, IRQ_ALL, end)
    block = resend(bench, TermConfig(n_max=bench.n_max), spec["ebn0_db"], kept[0], 0)
    expect(bench, block, outcome=MISSED)
    bench.drain_queue()
    bench.idle(40)
    counter_read(bench, COMB_MISSES, 1)
    return bench.cycle


def check_comb(bench, result):
    entries = {entry.block.start: entry for session in result.sessions
               for entry in session.entries}
    for start, fields in bench.comb_plan:
        entry = entries.get(start)
        if entry is None:
            raise SystemExit(f"block at {start} is not in the model's sessions")
        seen = dict(outcome=entry.outcome, read=entry.read_index, kept=entry.kept,
                    index=entry.index if entry.taken else None, passed=entry.passed)
        for key, value in fields.items():
            if seen[key] != value:
                raise SystemExit(f"block at {start}: {key} is {seen[key]} in the model, "
                                 f"planned {value}")
    for cycle, value in bench.comb_values_planned.items():
        if result.comb_values.get(cycle) != value:
            raise SystemExit(f"read at {cycle} gives {result.comb_values.get(cycle)} in the "
                             f"model, planned {value}")
    passes = sum(1 for entry in entries.values() if entry.outcome == COMBINED and entry.passed)
    if passes < bench.combined_passes:
        raise SystemExit(f"only {passes} combined blocks pass, planned {bench.combined_passes}")


CASES = {"b2b": case_b2b, "parity": case_parity, "changes": case_changes, "const_delay": case_const_delay,
         "abort": case_abort, "sob_storm": case_sob_storm, "backpressure": case_backpressure,
         "reset": case_reset, "commit_race": case_commit_race, "drain_cut": case_drain_cut,
         "comb_rules": case_comb_rules, "comb_exhaust": case_comb_exhaust,
         "comb_refused": case_comb_refused, "comb_abort": case_comb_abort,
         "comb_reset": case_comb_reset, "t2_codes": case_t2_codes, "t2_errors": case_t2_errors,
         "abort_first_out": case_abort_first_out, "total_read": case_total_read}


# -----------------------------------------------------------------------------
# Early termination
# -----------------------------------------------------------------------------

DRAWS = 2000    # blocks drawn for one target before a case gives up


def et_config(entry, rng, n_max):
    """Configuration of an early termination group, with random parameters."""
    cfg = make_config(entry, entry["iterations"], rng, n_max)
    changes = dict(et_enable=bool(entry.get("et", True)), et_min=entry.get("et_min", 1))
    for name in ("patterns", "rule"):
        if name in entry:
            changes[name] = entry[name]
    return cfg.with_(**changes)


def first_check(result):
    return result.checks[0] if result.checks else 0


def converging(bench, cfg, target, snr_db, tries=DRAWS):
    """An R grid whose first passing stopping check is at iteration ``target``
    (0 for none before I), drawn again until it is.

    A target written as a string ending in "d" (such as "1d") also needs the
    block's decisions to differ from those of the same block decoded with
    termination off, so that a top that ran every iteration gives other data.
    """
    differs = isinstance(target, str) and target.endswith("d")
    iteration = int(str(target).rstrip("d"))
    for _ in range(tries):
        _, arrays, y = channel.random_blocks(cfg, 1, snr_ebn0(cfg, snr_db), bench.rng)
        r = grid.fill_empty(channel.quantize(y[0]), cfg, bench.rng)
        result = terminal.decode_block(r, cfg)
        if first_check(result) != iteration:
            continue
        if differs:
            full = terminal.decode_block(r, cfg.with_(et_enable=False))
            if result.iterations == cfg.iterations or (full.decisions == result.decisions).all():
                continue
        return r, arrays, result
    raise SystemExit(f"no block of {tries} at {snr_db} dB first passes its check at "
                     f"iteration {target}")


def target_snr(entry, target):
    table = entry["snr_db"]
    if not isinstance(table, dict):
        return table
    return table.get(str(target).rstrip("d"), table["any"])


def et_group(bench, entry, rng, measure=None, request=0, latency=True):
    """Commit one configuration and send blocks that converge where the entry says,
    back to back from an always-valid source.

    The input rate is measured by default when the blocks fill the K slots of
    a round and start the next one, (blocks - 1) a multiple of K, since the
    rate over the starts is 32/(2I) only then. ``latency`` checks the delay of
    every frame of the group.
    """
    cfg = et_config(entry, rng, bench.n_max)
    grids = [converging(bench, cfg, target, target_snr(entry, target))[:2]
             for target in entry["blocks"]]
    end = bench.commit(cfg)
    end = bench.apb_read(STATUS, status_of, 0x1, end)
    bench.run_to(end)
    if measure is None:
        measure = len(grids) > cfg.interleave and (len(grids) - 1) % cfg.interleave == 0
    bench.open_window(cfg, measure, latency)
    started = [bench.offer(cfg, r=r, arrays=arrays, request=request) for r, arrays in grids]
    bench.drain_queue()
    bench.close_window()
    bench.report.append((cfg, len(started)))
    return cfg, started


DECODE_FIELDS = 0x0F110F33


def case_et(bench, spec, rng):
    """Groups of blocks that terminate where the model says, back to back.

    With ``clear_between``, ET_BLOCKS and ET_BYPASSES are written and read as
    zero once a group has drained. Each group's DECODE is read back.
    """
    opening(bench)
    for index, entry in enumerate(spec["groups"]):
        if index and spec.get("clear_between"):
            bench.wait_idle()
            bench.run_to(bench.term.output_end() + 20)
            end = bench.apb_write(ET_BLOCKS, 0)
            end = bench.apb_write(ET_BYPASSES, int(rng.integers(1, 1 << 32)), end)
            end = bench.apb_read(ET_BLOCKS, 0, cycle=end + 1)
            bench.run_to(bench.apb_read(ET_BYPASSES, 0, cycle=end))
        cfg, _ = et_group(bench, entry, rng)
        bench.apb_read(DECODE, terminal.decode_word(cfg), DECODE_FIELDS)
    return bench.cycle


def case_et_overrun(bench, spec, rng):
    """A terminated block cut by a sink stall, with later blocks in their slots."""
    opening(bench)
    cfg, group = et_group(bench, spec["group"], rng, measure=False, latency=False)
    beat = cfg.frame_beats // 2
    target = group[spec["cut"]]
    find_cut(bench, target, beat)
    bench.plan.append((target.start, beat))
    return bench.cycle


def case_et_reset(bench, spec, rng):
    """Reset while a block is in bypass, then a terminated block after it."""
    opening(bench)
    cfg, group = et_group(bench, spec["group"], rng, measure=False, latency=False)
    target = group[spec["reset_in"]]
    result = terminal.decode_block(bench.grids[target.tag], target.cfg)
    span = target.times.bypass_span(result.iterations)
    if span is None:
        raise SystemExit("the block chosen for the reset does not terminate")
    bench.run_to((span[0] + span[1]) // 2)
    bench.reset(spec["reset_cycles"])
    end = bench.apb_write(IRQ_ENABLE, IRQ_ALL, bench.cycle + 1)
    bench.run_to(end)
    et_group(bench, spec["after"], rng, measure=False)
    return bench.cycle


def refused_commit(bench, cfg, et_min, bit):
    """A COMMIT of ``cfg`` with termination on and ET_MIN out of range.

    Only CFG_ERROR is enabled around it, so that irq rises with the refusal
    whatever else IRQ_STATUS holds, and only that bit is cleared before it.
    """
    end = bench.apb_write(IRQ_ENABLE, IRQ_CFG_ERROR)
    end = bench.apb_write(IRQ_STATUS, IRQ_CFG_ERROR, end)
    end = bench.apb_read(IRQ_STATUS, 0, IRQ_CFG_ERROR, end)
    bench.expect_irq(end + 1, False)
    decode = terminal.decode_word(cfg) & ~(0xF << terminal.ET_MIN_SHIFT)
    end = bench.apb_write(DECODE, decode | 1 << terminal.ET_ENABLE_BIT
                          | et_min << terminal.ET_MIN_SHIFT, end + 2)
    setup = bench.place(end)
    end = bench.apb_write(CTRL, COMMIT, setup)
    bench.marks[setup] = bench.marks.get(setup, 0) | bit
    refused = bench.term.registers.refused
    end = bench.apb_read(STATUS, status_of, 0xFF01, end + 2)
    bench.run_to(end)
    if bench.term.registers.refused != refused + 1:
        raise SystemExit(f"the model did not refuse a COMMIT with ET_MIN = {et_min}")
    end = bench.apb_read(IRQ_STATUS, IRQ_CFG_ERROR, IRQ_CFG_ERROR)
    bench.expect_irq(end + 1, True)
    end = bench.apb_write(IRQ_ENABLE, IRQ_ALL, end + 2)
    bench.run_to(end + 4)


def case_et_refused(bench, spec, rng):
    """COMMITs with termination on and ET_MIN 0 or 9 refused, the blocks after
    them on the configuration before."""
    opening(bench)
    cfg, _ = et_group(bench, spec["group"], rng, measure=False)
    bench.wait_idle()
    bench.run_to(bench.term.output_end() + 20)
    refused_commit(bench, cfg, 0, 2)
    refused_commit(bench, cfg, 9, 4)
    bench.run_to(bench.writes_from(bench.cycle, [(DECODE, terminal.decode_word(cfg))]) + 2)
    bench.open_window(cfg, measure=False)
    for target in spec["group"]["blocks"]:
        r, arrays, _ = converging(bench, cfg, target, target_snr(spec["group"], target))
        bench.offer(cfg, r=r, arrays=arrays)
    bench.drain_queue()
    bench.close_window()
    if spec.get("edge"):
        et_group(bench, spec["edge"], rng, measure=False)
    return bench.cycle


def case_et_comb(bench, spec, rng):
    """A failed block kept, then its retransmission combined and terminated, and a
    terminated block that asked to be kept."""
    opening(bench)
    entry = spec["group"]
    cfg = et_config(entry, rng, bench.n_max).with_(comb_rule=spec.get("comb_rule", 0))
    bench.run_to(bench.commit(cfg))
    kept = failing(bench, cfg, snr_ebn0(cfg, spec["fail_snr_db"]))
    expect(bench, kept, kept=True, index=0)
    bench.drain_queue()
    past_frames(bench, [kept])
    held_read(bench, 0x1)

    # the retransmission is drawn until the combined R terminates
    stored = grid.format_input(bench.grids[kept.tag], cfg)
    for _ in range(DRAWS):
        y = channel.awgn(channel.modulate(grid.code_to_grid(bench.arrays[kept.tag], cfg)),
                         snr_ebn0(cfg, spec["resend_snr_db"]), cfg.rate, bench.rng)
        y[:, grid.empty_mask(cfg)] = 1.0
        r = grid.fill_empty(channel.quantize(y[0]), cfg, bench.rng)
        combined = comb.combine(stored, grid.format_input(r, cfg), cfg.comb_rule)
        if terminal.decode_block(combined, cfg).iterations < cfg.iterations:
            break
    else:
        raise SystemExit("no retransmission terminates once combined")
    block = bench.offer(cfg, r=r, arrays=bench.arrays[kept.tag],
                        request=comb_request(combine=1, index=0))
    expect(bench, block, outcome=COMBINED, read=0, passed=True)
    r, arrays, _ = converging(bench, cfg, 1, target_snr(entry, 1))
    last = bench.offer(cfg, r=r, arrays=arrays, request=KEEP)
    expect(bench, last, kept=False, passed=True)
    bench.drain_queue()
    past_frames(bench, [block, last])
    held_read(bench, 0)
    return bench.cycle


CASES.update({"et": case_et, "et_overrun": case_et_overrun, "et_reset": case_et_reset,
              "et_refused": case_et_refused, "et_comb": case_et_comb})


# Each name is a condition of pz_et_cover on a frame's first beat, with the
# model's result of the frame's block.
def _terminated(cfg, result):
    return result.iterations < cfg.iterations


REACHES = {
    "after_first": lambda cfg, result, frame, paired: (
        cfg.iterations >= 2 and result.iterations == 1),
    "after_last_chance": lambda cfg, result, frame, paired: (
        cfg.iterations >= 3 and result.iterations == cfg.iterations - 1),
    "never": lambda cfg, result, frame, paired: (
        cfg.et_enable and cfg.iterations >= 2 and not result.checks
        and result.iterations == cfg.iterations),
    "min_held": lambda cfg, result, frame, paired: (
        cfg.et_enable and result.checks and result.checks[0] < cfg.et_min < cfg.iterations
        and result.iterations == cfg.et_min),
    "off": lambda cfg, result, frame, paired: (
        not cfg.et_enable and result.checks and result.iterations == cfg.iterations),
    "b2b_i2": lambda cfg, result, frame, paired: (
        paired and _terminated(cfg, result) and cfg.iterations == 2),
    "b2b_i3": lambda cfg, result, frame, paired: (
        paired and _terminated(cfg, result) and cfg.iterations == 3),
    "b2b_i8": lambda cfg, result, frame, paired: (
        paired and _terminated(cfg, result) and cfg.iterations == 8),
    "b2b_t32": lambda cfg, result, frame, paired: (
        paired and _terminated(cfg, result) and cfg.block_time == 32),
    "b2b_t2048": lambda cfg, result, frame, paired: (
        paired and _terminated(cfg, result) and cfg.block_time == 2048),
    "t2": lambda cfg, result, frame, paired: (
        _terminated(cfg, result) and 2 in (code_t(cfg.row_code), code_t(cfg.col_code))),
    "overrun": lambda cfg, result, frame, paired: (
        _terminated(cfg, result) and frame.cut and frame.kept > 0),
    "combined": lambda cfg, result, frame, paired: (
        _terminated(cfg, result) and result.status >> comb.OUTCOME_SHIFT & 3 == COMBINED),
    "max_shortening": lambda cfg, result, frame, paired: (
        _terminated(cfg, result) and cfg.s1 == cfg.k1 - 1 and cfg.s2 == cfg.k2 - 1),
}


def check_et(bench, spec, result):
    """Fails unless the case reaches every condition that it is named for."""
    frames = [frame for frame in result.frames if frame.kept > 0]
    for name in spec["reaches"]:
        if name == "change":
            reached = False
            for before, after in zip(frames, frames[1:]):
                first = result.decoded[before.block.start]
                if (first.iterations < before.block.cfg.iterations
                        and before.block.cfg.cfg_index != after.block.cfg.cfg_index):
                    reached = True
        elif name == "reset_in_bypass":
            resets = [cycle for cycle in bench.rst if cycle - 1 not in bench.rst]
            reached = any(first <= cycle <= last for cycle in resets
                          for first, last in result.bypass)
        elif name in ("refused_min_zero", "refused_min_high"):
            bit = 2 if name == "refused_min_zero" else 4
            reached = any(value & bit for value in bench.marks.values())
        else:
            test = REACHES[name]
            paired = set()
            for blocks in bench.term.segments:
                paired |= back_to_back(blocks, {start: value for start, value
                                                in result.decoded.items()})
            reached = any(test(frame.block.cfg, result.decoded[frame.block.start], frame,
                               frame.block.start in paired) for frame in frames)
        if not reached:
            raise SystemExit(f"the case does not reach {name}")


# -----------------------------------------------------------------------------
# Checks of the plan against the model
# -----------------------------------------------------------------------------

def check_frames(bench, result):
    for frame in result.frames:
        if frame.cut:
            continue
        cfg = frame.block.cfg
        if frame.first != frame.block.start + cfg.latency:
            raise SystemExit(f"block at {frame.block.start} leaves at {frame.first}")


def check_drain_cut(bench, result):
    """Each cut frame leaves the FIFO before its release end, which then sets the drain."""
    frames = {frame.block.start: frame for frame in result.frames}
    cuts = {start for start, frame in frames.items() if frame.cut}
    if cuts != {start for start, _ in bench.plan}:
        raise SystemExit(f"cuts {sorted(cuts)} are not the planned ones")
    for start, beat, release_end, next_start in bench.drains:
        frame = frames[start]
        if frame.kept != beat:
            raise SystemExit(f"block {start} is cut at beat {frame.kept}, planned {beat}")
        last = max([cycle for cycle, *_ in result.output.transfers if cycle < next_start],
                   default=-1)
        if last >= release_end - 1:
            raise SystemExit(f"the FIFO is not empty before the release end of block {start}")
        if next_start != release_end + 1:
            raise SystemExit(f"the block after the drain starts at {next_start}, "
                             f"the release end of block {start} is {release_end}")
        following = frames[next_start]
        if following.cut or following.first != next_start + following.block.cfg.latency:
            raise SystemExit(f"block {next_start} does not leave at its latency")


def check_case(kind, bench, result, spec=None):
    if spec is not None and spec.get("reaches"):
        check_et(bench, spec, result)
    if kind == "et_overrun":
        cuts = {(frame.block.start, frame.kept) for frame in result.frames if frame.cut}
        if cuts != set(bench.plan):
            raise SystemExit(f"cuts {sorted(cuts)} are not the planned {sorted(bench.plan)}")
    if kind in ("et_overrun", "et_reset"):
        for frame in result.frames:
            if not frame.cut and frame.first != frame.block.start + frame.block.cfg.latency:
                raise SystemExit(f"block at {frame.block.start} leaves at {frame.first}")
        return
    if kind == "abort_first_out":
        check_abort_first_out(bench, result)
        return
    if kind == "drain_cut":
        check_drain_cut(bench, result)
    elif kind == "t2_errors":
        check_t2_errors(bench, result)
    elif kind == "t2_codes":
        check_t2_codes(bench, result)
    elif kind != "backpressure":
        check_frames(bench, result)
    if kind == "abort":
        aborted = [block for block in bench.term.blocks if block.aborted]
        if len(aborted) != len(bench.plan):
            raise SystemExit(f"{len(aborted)} aborts for {len(bench.plan)} planned")
    if kind == "backpressure":
        cuts = {(frame.block.start, frame.kept) for frame in result.frames if frame.cut}
        for start, beat in bench.plan:
            if beat is not None and (start, beat) not in cuts:
                raise SystemExit(f"planned cut of block {start} at beat {beat} not met")
        if len(cuts) != len([plan for plan in bench.plan if plan[1] is not None]):
            raise SystemExit("cuts other than the planned ones")
    if kind == "const_delay":
        for frame in result.frames:
            cfg = frame.block.cfg
            if cfg.const_delay and frame.first != frame.block.start + bench.const_total:
                raise SystemExit("a constant-delay frame misses the total")
    if kind == "sob_storm" and bench.term.aborts < 100:
        raise SystemExit("the storm aborted too few blocks")
    if kind.startswith("comb_") or kind == "et_comb":
        check_comb(bench, result)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write(bench, result, folder, name):
    folder.mkdir(parents=True, exist_ok=True)
    rng = bench.rng
    term = bench.term
    bypass = set()
    for first, last in result.bypass:
        bypass.update(range(first, min(last, bench.cycle - 1) + 1))
    with open(folder / f"{name}.stim", "w") as out:
        for cycle in range(bench.cycle):
            beat = bench.lines.get(cycle)
            if beat is not None:
                valid, user, data = 1, beat[0], beat[1]
                if not user & 1:
                    # the request bits of a beat that starts no block must be ignored
                    user |= int(rng.integers(0, 32)) << REQUEST_SHIFT
            else:
                valid = 0
                user = int(rng.integers(0, 1 << 63)) << 7 | int(rng.integers(0, 1 << 7))
                data = int(rng.integers(0, 1 << 62)) << 98 | int(rng.integers(0, 1 << 62))
            op, addr, wdata, rdata, mask = bench.apb.get(cycle, (0, 0, 0, 0, 0))
            marks = (int(cycle in bypass) | bench.marks.get(cycle, 0)
                     | int(cycle in result.first_out) << 3)
            fields = [f"{bench.rst.get(cycle, 1):x}", f"{valid:x}", f"{user:018x}",
                      f"{data:040x}", f"{bench.sink.get(cycle, 1):x}", f"{op:x}",
                      f"{addr:03x}", f"{wdata:08x}", f"{rdata:08x}", f"{mask:08x}",
                      f"{bench.irq.get(cycle, 0):x}", f"{term.ready_trace[cycle]:x}",
                      f"{bench.window_of.get(cycle, 0):x}",
                      f"{marks:x}"]
            out.write(" ".join(fields) + "\n")
    with open(folder / f"{name}.exp", "w") as out:
        for cycle, data, last, user, info in result.transfers:
            out.write(f"{cycle:x} {data:08x} {last:x} {user:026x} {info:08x}\n")
    with open(folder / f"{name}.win", "w") as out:
        for window, (iterations, latency, measure) in sorted(bench.windows.items()):
            out.write(f"{window:x} {iterations:x} {latency:x} {measure:x}\n")


def build(name, spec, n_max=TERM_N_MAX):
    rng = channel.generator(spec["seed"])
    bench = Bench(rng, n_max)
    bench.report = []
    bench.plan = []
    bench.drains = []
    bench.aborts_planned = 0
    bench.comb_plan = []
    bench.comb_values_planned = {}
    bench.combined_passes = 0
    CASES[spec["kind"]](bench, spec, rng)
    result = closing(bench, bench.cycle + 8)
    check_case(spec["kind"], bench, result, spec)
    return bench, result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n-max", type=int, default=TERM_N_MAX, help="N_MAX of the terminal top")
    parser.add_argument("--cases", help="case file, cases/term.json or cases/term_n<N_MAX>.json")
    parser.add_argument("--out", required=True, help="folder of the case files")
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    args = parser.parse_args()

    size = TermBuild(args.n_max)
    suffix = "" if size.n_max == TERM_N_MAX else f"_n{size.n_max}"
    cases = args.cases or str(Path(__file__).parent / "cases" / f"term{suffix}.json")
    if size.n_max == TERM_N_MAX:
        in_package = package_out_lat()
        if in_package != TERM_OUT_LAT:
            raise SystemExit(f"the model's TERM_OUT_LAT is {TERM_OUT_LAT}, the RTL package "
                             f"gives {in_package}")
    specs = json.loads(Path(cases).read_text())
    for name in args.names or list(specs):
        bench, result = build(name, specs[name], size.n_max)
        write(bench, result, Path(args.out), name)
        passed = sum(int(r.passed) for r in result.decoded.values())
        print(f"{args.out}/{name}: {bench.cycle} cycles, {len(result.decoded)} complete blocks "
              f"({passed} pass), {len(result.transfers)} output beats, counters "
              + ", ".join(f"{hex(a)}={v}" for a, v in result.counters.items()))
        for cfg, blocks in bench.report:
            print(f"  ({cfg.n2},{cfg.k2})/s2={cfg.s2} x ({cfg.n1},{cfg.k1})/s1={cfg.s1} "
                  f"I={cfg.iterations} T={cfg.block_time} K={cfg.interleave} blocks={blocks} "
                  f"L_TERM={cfg.natural} latency={cfg.latency} "
                  f"rate={LANES / cfg.passes:g} values/cycle")


if __name__ == "__main__":
    main()
