#!/usr/bin/env python3
# =============================================================================
# gen_link.py : link top stimulus and expected frames from the model
# =============================================================================
"""Writes one case of the link top testbench as two files.

``<case>.stim`` holds one line per clock cycle, in hexadecimal:

    rst_n tvalid tuser tdata tready apb_op paddr pwdata rdata mask irq
    code_tready loop tdata1

``apb_op`` is 0 (none), 1 (write) or 2 (read) and starts the setup phase of
an APB access in that cycle, whose access phase follows in the next cycle.
A read checks ``prdata & mask`` against ``rdata``. ``irq`` is 0 (not
checked), 1 (low expected) or 2 (high expected). ``code_tready`` drives
``m_axis_code_tready``. On a ``loop`` line the testbench builds each lane of
``s_axis_tdata`` from the next encoder beat kept for loopback: the lane of
``tdata`` where the encoder bit is 0 and of ``tdata1`` where it is 1.

``<case>.enc`` holds the encoder source, one information beat a line:

    not_before sob data accept

The beat is presented from cycle ``not_before`` once the one before it is
accepted. ``accept`` is the cycle in which it must be accepted, or ffffffff
when that is not planned.

``<case>.encexp`` holds one line per expected ``m_axis_code`` beat:

    data tuser tlast loop next setting parity

``loop`` keeps the beat for loopback, ``next`` asks for it in the cycle
after the beat before it and ``setting`` is the ENC_CODE word of its block.
``parity`` marks the column parity beats of a block whose successor's
information is already waiting, so the testbench checks that the encoder
takes at most three of its words while these beats leave.

``<case>.exp`` holds one line per expected m_axis transfer:

    cycle tdata tlast tuser tsoft

where cycle counts stimulus lines from 0 and tsoft holds the soft value of
tdata bit i in bits 7i+6 to 7i. Blocks are QPSK/AWGN blocks drawn
and decoded by the reference model, and release times come from its output
FIFO model.
"""

import argparse
import json
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, decoder, encoder, engine, grid, timing  # noqa: E402
from pzmodel.config import (HI_RESET, L_FMT, P_MAX, PATTERN_FIELD, R_MAX,  # noqa: E402
                            BlockConfig, code_k)
from pzmodel.config import HALF_ITERATIONS, ID_LINK, LINK, LINK_NB, LinkBuild, code_t  # noqa: E402
from pzmodel import comb as comb_model  # noqa: E402

# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

ID, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x000, 0x004, 0x008, 0x00C, 0x010
CODE, DECODE, TOTAL, ENC_CODE, HI = 0x014, 0x018, 0x01C, 0x020, 0x040
BLOCKS, ABORTS, OVERRUNS, DISCARDS, FAILS = 0x080, 0x084, 0x088, 0x08C, 0x090
ENC_BLOCKS, ENC_DISCARDS = 0x094, 0x098
ABORT_TAG_LO, ABORT_TAG_HI, LATENCY, ACTIVE_TOTAL = 0x0A0, 0x0A4, 0x0B0, 0x0B4
COMB_HELD, COMB_RELEASE, COMB_MISSES, NOT_KEPT = 0x0C0, 0x0C4, 0x0C8, 0x0CC

COMMIT = 1
ENC_COMMIT = 2
IRQ_ABORT, IRQ_OVERRUN, IRQ_CFG_ERROR, IRQ_DISCARD, IRQ_FAIL, IRQ_APPLIED = (
    1, 2, 4, 8, 16, 32)
IRQ_ENC_DONE, IRQ_ENC_ERROR, IRQ_ENC_DISCARD = 64, 128, 256
IRQ_COMB_MISS, IRQ_NOT_KEPT = 512, 1024
IRQ_ALL = 0x7FF
STATUS_ENC_ERROR = 8
ID_VALUE = ID_LINK

RESET_DECODE = PATTERN_FIELD[16] | 4 << 8


def code_word(cfg):
    return cfg.row_code | cfg.s2 << 8 | cfg.col_code << 16 | cfg.s1 << 24


def decode_word(cfg):
    return (PATTERN_FIELD[cfg.patterns] | cfg.rule << 4 | cfg.comb_rule << 5 | 4 << 8
            | int(cfg.const_delay) << 16)


def hi_word(alpha, beta, gamma):
    return alpha | beta << 8 | gamma << 16


class Registers:
    """Shadow, pending and active configuration of the register block.

    A pending commit that lowers the total in force by d cycles, or leaves
    constant-delay mode, applies only at a start-of-block that follows at
    least d cycles with no in-block beat (Penzance-TPC specification,
    section 9.3).
    """

    def __init__(self, build=LINK):
        self.build = build
        self.reset()

    def reset(self):
        self.shadow = {CODE: 0, DECODE: RESET_DECODE, TOTAL: self.build.l_link}
        for index, values in enumerate(HI_RESET):
            self.shadow[HI + 4 * index] = hi_word(*values)
        self.pending = None
        self.index = 0
        self.active = self.config()
        self.applied = 0
        self.refused = 0
        self.last_busy = None
        self.enc_shadow = 0
        self.enc_pending = None
        self.enc_active = 0

    def config(self):
        code, decode = self.shadow[CODE], self.shadow[DECODE]
        hi = []
        for index in range(8):
            word = self.shadow[HI + 4 * index]
            hi.append((word & 0x1F, word >> 8 & 0x3F, word >> 16 & 0x3F))
        patterns = {value: key for key, value in PATTERN_FIELD.items()}.get(decode & 3)
        return dict(row_code=code & 7, row_short=code >> 8 & 0xFF, col_code=code >> 16 & 7,
                    col_short=code >> 24 & 0xFF, patterns=patterns, rule=decode >> 4 & 1,
                    comb_rule=decode >> 5 & 1, hi=tuple(hi), const_delay=bool(decode >> 16 & 1),
                    total=self.shadow[TOTAL] & 0xFFFFF)

    def write(self, addr, value):
        if addr == CTRL and value & ENC_COMMIT:
            codes = (self.enc_shadow & 7, self.enc_shadow >> 16 & 7)
            if encoder.word_valid(self.enc_shadow) and set(codes) <= set(self.build.codes):
                self.enc_pending = self.enc_shadow
            else:
                self.refused += 1
        if addr == ENC_CODE:
            self.enc_shadow = value
        if addr == CTRL and value & COMMIT:
            fields = self.config()
            natural = self.build.l_link
            in_range = natural <= fields["total"] <= natural + P_MAX
            codes = self.build.codes
            valid = (fields["row_code"] in codes and fields["col_code"] in codes
                     and fields["patterns"] is not None
                     and (in_range or not fields["const_delay"])
                     and fields["row_short"] <= code_k(fields["row_code"]) - 1
                     and fields["col_short"] <= code_k(fields["col_code"]) - 1)
            if valid:
                self.pending = fields
            else:
                self.refused += 1
        elif addr in self.shadow:
            self.shadow[addr] = value

    def in_force(self, fields):
        return fields["total"] if fields["const_delay"] else self.build.l_link

    def busy(self, cycle):
        """An accepted beat inside a block."""
        self.last_busy = cycle

    def may_apply(self, cycle):
        lowered = self.in_force(self.active) - self.in_force(self.pending)
        idle = cycle if self.last_busy is None else cycle - self.last_busy - 1
        return lowered <= 0 or idle >= lowered

    def status(self):
        return (int(self.pending is not None) | int(self.enc_pending is not None) << 1
                | int(self.active["const_delay"]) << 2 | self.index << 8)

    def active_total(self):
        return self.in_force(self.active)

    def start(self, cycle):
        """Configuration of a block accepted in ``cycle``."""
        if self.pending is not None and self.may_apply(cycle):
            self.active = self.pending
            self.pending = None
            self.index = (self.index + 1) % 256
            self.applied += 1
        return BlockConfig(cfg_index=self.index, n_max=self.build.n_max, **self.active)

    def enc_start(self):
        """Setting of an encoder block accepted in this cycle, before its writes."""
        if self.enc_pending is not None:
            self.enc_active = self.enc_pending
            self.enc_pending = None
        return encoder.word_setting(self.enc_active)


# -----------------------------------------------------------------------------
# Cycle trace
# -----------------------------------------------------------------------------

class Trace:
    """Per-cycle stimulus with the blocks and register accesses it carries."""

    def __init__(self, rng, build=LINK):
        self.rng = rng
        self.build = build
        self.length = 0
        self.rst = {}
        self.valid = {}
        self.sob = {}
        self.tag = {}
        self.data = {}
        self.ready = {}
        self.apb = {}
        self.irq = {}
        self.starts = {}     # block start cycle -> (intended config, R grid, tag)
        self.reset_at = []   # first cycle of each reset
        self.writes = []     # (access cycle, address, value)
        self.checks = {}     # cycle -> test of the register model, None when met
        self.enc_items = []  # encoder source beats
        self.enc_plan = []   # intended setting, loopback and pacing of each encoder block
        self.code_stalls = set()
        self.loop = {}       # cycle -> R lanes for bit 1 of a loopback beat
        self.loops = {}      # loopback block start -> (encoder block, R for bit 0, R for bit 1)
        self.request = {}    # start cycle -> s_axis_tuser[69:65]
        self.arrays = {}     # start cycle -> code array sent, for a retransmission
        self.comb_reads = {}  # access cycle -> register filled in by the combining model

    def grow(self, cycle):
        self.length = max(self.length, cycle + 1)

    # Stream
    def block(self, start, cfg, ebn0_db, sent=None, tag=None, request=0, arrays=None, r=None):
        """Beats of one block from ``start``; ``sent`` below T stops it early.

        ``arrays`` sends a code array again over new noise, and ``r`` gives
        the R grid itself.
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
        tag = int(self.rng.integers(0, 1 << 63)) << 1 | int(self.rng.integers(0, 2)) \
            if tag is None else tag
        sent = len(beats) if sent is None else sent
        for q in range(sent):
            self.beat(start + q, grid.pack_lanes(beats[q]), sob=q == 0, tag=tag)
        self.starts[start] = (cfg, r, tag)
        self.request[start] = request
        self.arrays[start] = arrays
        return start + sent

    def failing_block(self, start, cfg, ebn0_db, request=0, tries=200):
        """A block whose own R fails the final check, drawn again until it does.

        Returns the start of the beat after it and the code array sent.
        """
        for _ in range(tries):
            _, arrays, y = channel.random_blocks(cfg, 1, ebn0_db, self.rng)
            r = grid.fill_empty(channel.quantize(y[0]), cfg, self.rng)
            if not decoder.decode_block(r, cfg).passed:
                return self.block(start, cfg, ebn0_db, request=request, arrays=arrays, r=r), arrays
        raise SystemExit(f"no block of {tries} at {ebn0_db} dB fails for the block at {start}")

    def beat(self, cycle, data, sob=False, tag=0):
        if self.valid.get(cycle):
            raise ValueError(f"two beats in cycle {cycle}")
        self.valid[cycle] = 1
        self.sob[cycle] = int(sob)
        self.tag[cycle] = tag if sob else int(self.rng.integers(0, 1 << 63))
        self.data[cycle] = data
        self.grow(cycle)

    def bare_sob(self, cycle, tag):
        """A start-of-block beat whose block is cut before it completes."""
        self.beat(cycle, int(self.rng.integers(0, 1 << 62)) << 98, sob=True, tag=tag)
        self.starts[cycle] = (None, None, tag)
        self.request[cycle] = 0

    # Encoder stream
    def enc_block(self, not_before, setting, accept=None, window=64, loop=False, sent=None,
                  steady=False, joined=False, kept=None, parity_window=False):
        """One encoder block from ``not_before``.

        ``accept`` plans the cycle in which its start is accepted. Without it
        the start falls somewhere in the ``window`` cycles from ``not_before``,
        where no encoder commit may land. ``kept`` is the number of grid beats
        that leave before a reset cuts the block. ``parity_window`` marks the
        block's column parity beats, during which the next block's information,
        already waiting, may enter only the encoder's three-word buffer.
        """
        info = self.rng.integers(0, 2, setting.info_bits, dtype=np.uint8)
        words = encoder.pack_words(info)
        spare = len(words) * grid.LANES - setting.info_bits
        if spare:
            words[-1] |= int(self.rng.integers(0, 1 << spare)) << (grid.LANES - spare)
        sent = len(words) if sent is None else sent
        for index in range(sent):
            self.enc_items.append(dict(not_before=not_before, sob=index == 0, data=words[index],
                                       accept=accept if index == 0 else None, window=window))
        self.enc_plan.append(dict(setting=setting, loop=loop, steady=steady, joined=joined,
                                  info=info, truncated=sent < len(words), kept=kept,
                                  parity_window=parity_window))
        self.grow(not_before)
        return len(self.enc_plan) - 1

    def enc_stray(self, not_before, accept=None):
        self.enc_items.append(dict(not_before=not_before, sob=False,
                                   data=int(self.rng.integers(0, 1 << 32)), accept=accept,
                                   window=0))
        self.grow(not_before)

    def loop_block(self, start, cfg, enc_index, ebn0_db=None, tag=None):
        """Decoder block built by the testbench from encoder block ``enc_index``.

        R is the quantized channel value of each encoder bit: 12 for bit 0 and
        -12 for bit 1 (the channel's scale), plus a noise value drawn here and
        saturated to 15, so the model knows R once it knows the encoder's bits.
        """
        rows, cols = grid.shape(cfg)
        if ebn0_db is None:
            noise = np.zeros((rows, cols), dtype=np.int64)
        else:
            sigma = channel.noise_sigma(ebn0_db, cfg.rate)
            noise = np.floor(channel.QUANT_SCALE * sigma * self.rng.standard_normal((rows, cols))
                             + 0.5).astype(np.int64)
        scale = int(channel.QUANT_SCALE)
        zero = np.clip(scale + noise, -R_MAX, R_MAX)
        one = np.clip(-scale + noise, -R_MAX, R_MAX)
        tag = int(self.rng.integers(0, 1 << 63)) << 1 | int(self.rng.integers(0, 2)) \
            if tag is None else tag
        zero_beats, one_beats = grid.input_beats(zero, cfg), grid.input_beats(one, cfg)
        for q in range(cfg.block_time):
            self.beat(start + q, grid.pack_lanes(zero_beats[q]), sob=q == 0, tag=tag)
            self.loop[start + q] = grid.pack_lanes(one_beats[q])
        self.starts[start] = (cfg, None, tag)
        self.request[start] = 0
        self.loops[start] = (enc_index, zero, one)
        return start + cfg.block_time

    def code_stall(self, first, last):
        self.code_stalls.update(range(first, last + 1))
        self.grow(last)

    # Registers
    def free(self, cycle):
        return all(c not in self.apb for c in (cycle - 1, cycle, cycle + 1))

    def apb_write(self, cycle, addr, value):
        if not self.free(cycle):
            raise ValueError(f"APB accesses overlap at cycle {cycle}")
        self.apb[cycle] = (1, addr, value, 0, 0)
        self.writes.append((cycle + 1, addr, value))
        self.grow(cycle + 1)
        return cycle + 2

    def apb_read(self, cycle, addr, expect, mask=0xFFFFFFFF):
        if not self.free(cycle):
            raise ValueError(f"APB accesses overlap at cycle {cycle}")
        self.apb[cycle] = (2, addr, 0, expect & mask, mask)
        self.grow(cycle + 1)
        return cycle + 2

    def config_read(self, cycle, addr, expect, mask):
        """A read of STATUS or ACTIVE_TOTAL that the register model must also give."""
        def check(registers):
            seen = registers.status() if addr == STATUS else registers.active_total()
            if seen & mask != expect & mask:
                return f"register model gives {seen & mask:#x} at {addr:#x}, plan {expect:#x}"
            return None
        self.checks[cycle] = check
        return self.apb_read(cycle, addr, expect, mask)

    def comb_read(self, cycle, addr):
        """A read of COMB_HELD, COMB_MISSES or NOT_KEPT whose value the model gives."""
        self.comb_reads[cycle] = addr
        return self.apb_read(cycle, addr, 0)

    def release(self, cycle, mask):
        return self.apb_write(cycle, COMB_RELEASE, mask)

    def writes_from(self, cycle, pairs):
        for addr, value in pairs:
            cycle = self.apb_write(cycle, addr, value)
        return cycle

    def config_writes(self, cfg):
        pairs = [(CODE, code_word(cfg)), (DECODE, decode_word(cfg))]
        pairs += [(HI + 4 * index, hi_word(*values)) for index, values in enumerate(cfg.hi)]
        return pairs

    # Sink and reset
    def stall(self, first, last):
        for cycle in range(first, last + 1):
            self.ready[cycle] = 0
        self.grow(last)

    def reset(self, cycle, count):
        for offset in range(count):
            self.rst[cycle + offset] = 0
        self.reset_at.append(cycle)
        self.grow(cycle + count)

    def expect_irq(self, cycle, high):
        self.irq[cycle] = 2 if high else 1
        self.grow(cycle)


# -----------------------------------------------------------------------------
# Model run
# -----------------------------------------------------------------------------

class Result:
    def __init__(self):
        self.transfers = []
        self.counters = {}
        self.irq_status = 0
        self.index = 0


def solve(trace):
    """Configurations, framing, decoding and release of a trace."""
    registers = Registers(trace.build)
    writes = {}
    for cycle, addr, value in sorted(trace.writes):
        writes.setdefault(cycle, []).append((addr, value))
    resets = set(trace.reset_at)
    commits = {cycle for cycle, addr, value in trace.writes if addr == CTRL}
    for cycle in trace.checks:
        near = range(cycle - 3, cycle + 3)
        if any(c in trace.starts or c in commits for c in near):
            raise SystemExit(f"configuration read at cycle {cycle} is too close to a change")
    enc_at = {}
    enc_commits = [cycle for cycle, addr, value in trace.writes
                   if addr == CTRL and value & ENC_COMMIT]
    for index, item in enumerate(trace.enc_items):
        if not item["sob"]:
            continue
        if item["accept"] is None:
            if any(0 <= c - item["not_before"] <= item["window"] for c in enc_commits):
                raise SystemExit(f"encoder block at {item['not_before']} has no planned start "
                                 "but meets an encoder commit")
            enc_at.setdefault(item["not_before"], []).append(index)
        else:
            enc_at.setdefault(item["accept"], []).append(index)
    enc_settings = {}
    configs = {}
    remaining = 0
    for cycle in range(trace.length):
        if cycle in resets:
            registers.reset()
            remaining = 0
        for index in enc_at.get(cycle, []):
            enc_settings[index] = registers.enc_start()
        if trace.valid.get(cycle) and trace.rst.get(cycle, 1):
            if cycle in trace.starts:
                configs[cycle] = registers.start(cycle)
                remaining = configs[cycle].block_time - 1
                registers.busy(cycle)
            elif remaining:
                remaining -= 1
                registers.busy(cycle)
        else:
            remaining = 0
        for addr, value in writes.get(cycle, []):
            registers.write(addr, value)
        check = trace.checks.get(cycle)
        if check is not None and check(registers) is not None:
            raise SystemExit(f"cycle {cycle}: {check(registers)}")

    # every intended configuration must be the one the registers give
    for cycle, (intended, _, _) in trace.starts.items():
        if intended is not None and replace(intended, cfg_index=0) != replace(configs[cycle],
                                                                                cfg_index=0):
            raise SystemExit(f"block at cycle {cycle} would run with {configs[cycle]}")

    result = Result()
    solve_encoder(trace, enc_settings, result)

    # segments between resets
    bounds = [0] + [cycle for cycle in sorted(trace.reset_at)] + [trace.length]
    ready = [trace.ready.get(cycle, 1) for cycle in range(trace.length + 20000)]
    segment_blocks = []
    for first, end in zip(bounds, bounds[1:]):
        cycles = range(first, end)
        valid = [trace.valid.get(c, 0) if trace.rst.get(c, 1) else 0 for c in cycles]
        sob = [trace.sob.get(c, 0) for c in cycles]
        tags = [trace.tag.get(c, 0) for c in cycles]
        requests = [trace.request.get(c, 0) for c in cycles]
        starts = sorted(c for c in trace.starts if first <= c < end)
        framing = timing.frame_input(valid, sob, tags, [configs[c] for c in starts],
                                     requests=requests)
        for block in framing.blocks:
            block.start += first
            block.beats = [c + first for c in block.beats]
            block.end += first
        if [block.start for block in framing.blocks] != starts:
            raise SystemExit("framing does not follow the intended block starts")
        segment_blocks.append((first, end, framing))

    # A reset empties the output and frees every buffer, so the frames and
    # buffers of a segment end at its reset.
    decoded = {}
    sessions = []
    comb_values = {}
    ends = [end for _, end, _ in segment_blocks[:-1]] + [float("inf")]
    for (first, _, framing), end in zip(segment_blocks, ends):
        session, values = solve_comb(trace, framing, first, end, ready)
        sessions.append(session)
        comb_values.update(values)
        output = session.output
        for entry in session.entries:
            if entry.frame is not None:
                decoded[entry.block.start] = entry.result
        for cycle, index, beat, last, truncated in output.transfers:
            if cycle >= end:
                continue
            frame = output.frames[index]
            word = decoded[frame.block.start].beats[beat]
            user = word.user | int(truncated) << decoder.TRUNCATED_BIT
            result.transfers.append((cycle, word.data, int(last), user, word.soft))
    fails = 0
    for frame in output.frames:
        result_block = decoded[frame.block.start]
        if not result_block.passed and frame.kept > 0:
            fails += 1

    aborted = [block for block in framing.blocks if not block.complete]
    result.counters = {BLOCKS: len(framing.complete), ABORTS: framing.aborts,
                       OVERRUNS: output.overruns, DISCARDS: framing.discards, FAILS: fails,
                       ENC_BLOCKS: result.enc_done, ENC_DISCARDS: result.enc_discards}
    result.abort_tag = aborted[-1].tag if aborted else None
    result.irq_status = ((IRQ_ABORT if framing.aborts else 0)
                         | (IRQ_OVERRUN if output.overruns else 0)
                         | (IRQ_CFG_ERROR if registers.refused else 0)
                         | (IRQ_DISCARD if framing.discards else 0)
                         | (IRQ_FAIL if fails else 0)
                         | (IRQ_APPLIED if registers.applied else 0)
                         | (IRQ_ENC_DONE if result.counters[ENC_BLOCKS] else 0)
                         | (IRQ_ENC_ERROR if result.enc_errors else 0)
                         | (IRQ_ENC_DISCARD if result.enc_discards else 0)
                         | (IRQ_COMB_MISS if session.misses else 0)
                         | (IRQ_NOT_KEPT if session.not_kept else 0))
    result.index = registers.index
    result.status = registers.status() | (STATUS_ENC_ERROR if result.enc_errors else 0)
    result.active_total = registers.active_total()
    last_reset = max(trace.reset_at, default=0)
    enables = [value for cycle, addr, value in sorted(trace.writes)
               if addr == IRQ_ENABLE and cycle > last_reset]
    result.irq_enable = enables[-1] if enables else 0
    result.decoded = decoded
    result.frames = output.frames
    result.sessions = sessions
    result.comb_values = comb_values
    return result


# -----------------------------------------------------------------------------
# Soft combining
# -----------------------------------------------------------------------------

# A register read, release or combining start is kept this many cycles from
# any change whose cycle the model does not fix exactly.
MARGIN = 12


def comb_request(keep=0, combine=0, index=0):
    return comb_model.Request(bool(keep), bool(combine), index).bits


def solve_comb(trace, framing, first, end, ready):
    """Combining session of one reset segment, with its register reads."""
    blocks = [block for block in framing.blocks if not block.complete or block.due < end]
    grids = [trace.starts[block.start][1] if block.complete else None for block in blocks]
    releases = [(cycle, value & ((1 << LINK_NB) - 1)) for cycle, addr, value in trace.writes
                if addr == COMB_RELEASE and first <= cycle < end]
    session = comb_model.run_link(blocks, grids, releases, ready, nb=LINK_NB)
    if session.races:
        raise SystemExit(f"buffer takes race a final check: {session.races}")

    clears = [(cycle, addr) for cycle, addr, _ in trace.writes if first <= cycle < end]
    values = comb_values(session, trace.comb_reads, clears, first, end)
    reads = [(setup + 1, addr) for setup, addr in trace.comb_reads.items()
             if first <= setup + 1 < end]
    check_margins(session, releases, reads)
    return session, values


def comb_values(session, reads, clears, first, end):
    """COMB_HELD and the counters at each read whose access falls in one segment.

    A counter counts from the segment's start or from the last write to it,
    since any write clears it, and a read returns the count before its
    access cycle.
    """
    values = {}
    events = {COMB_MISSES: session.misses, NOT_KEPT: session.not_kept}
    for setup, addr in sorted(reads.items()):
        access = setup + 1
        if not first <= access < end:
            continue
        if addr == COMB_HELD:
            values[setup] = session.held_at(setup - 1)
            continue
        since = max([first] + [cycle for cycle, written in clears
                               if written == addr and cycle < access])
        values[setup] = sum(1 for cycle, _ in events[addr] if since <= cycle < access)
    return values


def check_margins(session, releases, reads):
    """Keeps a case clear of the cycles that the model does not fix exactly.

    A final check lands anywhere in its window, so a take, combining start,
    release or register read (``reads`` holds its access cycle and address)
    must not meet a change it depends on there.
    """
    loose = []      # (first cycle, last cycle, what changes)
    touchy = []     # (cycle, kind, what it reads)
    exact = []
    for entry in session.entries:
        block = entry.block
        if entry.request.combine:
            touchy.append((block.start, "combining start", {"held"}))
        if entry.outcome in (comb_model.OUTCOME_COMBINED, comb_model.OUTCOME_MISSED,
                             comb_model.OUTCOME_REFUSED) and block.end >= 0:
            exact.append(block.end)
        if not block.complete:
            continue
        low, high = entry.check_window
        if entry.taken:
            touchy.append((entry.take, "take", {"free"}))
            loose.append((entry.take, entry.take, {"free"}))
            if entry.passed:
                loose.append((low, high, {"free"}))
            else:
                loose.append((block.due - 2, block.due, {"free", "held"}))
        elif entry.request.keep:
            touchy.append((entry.take, "take", {"free"}))
            if not entry.passed:
                loose.append((low, high, {"count"}))
    for cycle, _ in releases:
        touchy.append((cycle, "release", {"held"}))
        exact.append(cycle)
    for access, addr in reads:
        touchy.append((access, f"read of {addr:#x}", {"held"} if addr == COMB_HELD else {"count"}))
    for cycle, kind, reads_what in touchy:
        for low, high, changes in loose:
            if reads_what & changes and low - MARGIN <= cycle <= high + MARGIN \
                    and not (kind == "take" and low == high == cycle):
                raise SystemExit(f"{kind} at cycle {cycle} is too close to a change in cycles "
                                 f"{low} to {high}")
        if kind.startswith("read") and any(abs(cycle - other) <= 3 for other in exact):
            raise SystemExit(f"{kind} at cycle {cycle} meets a combining change")


def solve_encoder(trace, settings, result):
    """Encoder beats, and the R grids of the loopback blocks built from them."""
    model = encoder.Encoder()
    resets = sorted(cycle for cycle in trace.reset_at if cycle > 0)
    errors = discards = 0
    for index, item in enumerate(trace.enc_items):
        while resets and item["not_before"] >= resets[0]:
            model.reset()
            errors, discards = model.errors, model.discards
            resets.pop(0)
        model.beat(item["data"], item["sob"], settings.get(index))
    if len(model.blocks) != len(trace.enc_plan):
        raise SystemExit("encoder blocks do not follow the plan")

    # Only the events after the last reset reach the counters, and a block
    # cut by a reset leaves only the beats before it.
    result.enc_errors = model.errors - errors
    result.enc_discards = model.discards - discards
    result.enc_done = 0
    result.enc_beats = []
    for block, plan in zip(model.blocks, trace.enc_plan):
        if encoder.setting_word(block.cfg) != encoder.setting_word(plan["setting"]):
            raise SystemExit(f"encoder block would run with {block.cfg}, plan {plan['setting']}")
        if block.truncated != plan["truncated"] or not block.closed:
            raise SystemExit("encoder block framing does not follow the plan")
        beats = block.beats if plan["kept"] is None else block.beats[:plan["kept"]]
        result.enc_done += block.epoch == model.epoch and plan["kept"] is None
        parity = parity_window_beats(block.cfg) & plan["parity_window"]
        for index, beat in enumerate(beats):
            follow = plan["steady"] and index > 0 or plan["joined"] and index == 0
            result.enc_beats.append((beat.data, int(beat.first), int(beat.last), int(plan["loop"]),
                                     int(follow), encoder.setting_word(block.cfg),
                                     int(parity[index])))
    looped = [index for index, plan in enumerate(trace.enc_plan) if plan["loop"]]
    if [trace.loops[start][0] for start in sorted(trace.loops)] != looped:
        raise SystemExit("loopback blocks do not take the encoder blocks in order")
    for start, (index, zero, one) in trace.loops.items():
        cfg, _, tag = trace.starts[start]
        block = model.blocks[index]
        if not trace.enc_plan[index]["loop"] or encoder.setting_word(cfg) != \
                encoder.setting_word(block.cfg):
            raise SystemExit(f"loopback block at {start} does not match encoder block {index}")
        trace.starts[start] = (cfg, np.where(block.grid == 1, one, zero), tag)
    result.enc_model = model


def closing_reads(trace, result, cycle):
    """Counters, tags, identity and interrupt state after the last frame."""
    cycle = max(cycle, max((t[0] for t in result.transfers), default=0) + 8)
    for addr, value in result.counters.items():
        cycle = trace.apb_read(cycle, addr, value)
    if result.abort_tag is not None:
        cycle = trace.apb_read(cycle, ABORT_TAG_LO, result.abort_tag & 0xFFFFFFFF)
        cycle = trace.apb_read(cycle, ABORT_TAG_HI, result.abort_tag >> 32)
    cycle = trace.apb_read(cycle, LATENCY, trace.build.l_link, 0xFFFFF)
    cycle = trace.apb_read(cycle, ACTIVE_TOTAL, result.active_total, 0xFFFFF)
    cycle = trace.apb_read(cycle, ID, ID_VALUE)
    for addr in (COMB_HELD, COMB_MISSES, NOT_KEPT):
        cycle = trace.comb_read(cycle, addr)
    cycle = trace.apb_read(cycle, STATUS, result.status, 0xFF0F)
    cycle = trace.apb_read(cycle, IRQ_STATUS, result.irq_status, IRQ_ALL)
    trace.expect_irq(cycle + 2, result.irq_status & result.irq_enable != 0)
    cycle = trace.apb_write(cycle + 4, IRQ_STATUS, IRQ_ALL)
    cycle = trace.apb_read(cycle + 2, IRQ_STATUS, 0, IRQ_ALL)
    trace.expect_irq(cycle + 2, False)
    return cycle + 8


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

START = 6          # first cycle after the opening reset in which a beat is accepted
ENC_SETTLE = 150   # cycles after an encoder block's last grid beat is due that it has left
L_ENC = 8          # start accepted by an idle encoder to its first grid beat

OPEN_RESET = 5


def reset_config(trace):
    """Reset configuration of the trace's build size."""
    return BlockConfig(n_max=trace.build.n_max)


def random_hi(rng, alpha=(0, 31), beta=(0, 63), gamma=(0, 63)):
    return tuple((int(rng.integers(alpha[0], alpha[1] + 1)), int(rng.integers(beta[0], beta[1] + 1)),
                  int(rng.integers(gamma[0], gamma[1] + 1))) for _ in range(8))


def opening(trace):
    trace.reset(0, OPEN_RESET)
    return trace.apb_write(START, IRQ_ENABLE, IRQ_ALL)


def case_b2b(trace, spec, rng):
    """Back-to-back (32,26)^2 blocks, each with its own committed parameters."""
    small = reset_config(trace)
    cycle = opening(trace)
    first = cycle + 60
    blocks = spec["blocks"]
    for index in range(blocks):
        cfg = small.with_(patterns=int(rng.choice([4, 8, 16])), rule=int(rng.integers(0, 2)),
                          hi=random_hi(rng))
        start = first + 32 * index
        setup = start - 30 if index else start - 50
        setup = trace.writes_from(setup, trace.config_writes(cfg) + [(CTRL, COMMIT)])
        if setup > start:
            raise SystemExit("register writes do not fit in one block time")
        ebn0 = (spec["failing_ebn0_db"] if index == spec["failing_block"]
                else spec["ebn0_db"][index % len(spec["ebn0_db"])])
        trace.block(start, cfg, ebn0)
    return first + 32 * blocks


def pushes_of(trace, cfg_frame_beats, starts):
    return sorted(start + trace.build.l_link + beat for start in starts
                  for beat in range(cfg_frame_beats))


def case_backpressure(trace, spec, rng):
    """Random sink ready, an absorbed 64-beat stall, and cuts at chosen beats."""
    cycle = opening(trace)
    start = cycle + 20
    small = reset_config(trace)
    beats = small.frame_beats

    # random ready
    starts = [start + 32 * index for index in range(spec["random_blocks"])]
    for block_start in starts:
        trace.block(block_start, small, spec["ebn0_db"])
    pushes = pushes_of(trace, beats, starts)
    for c in range(pushes[0], pushes[-1] + 200):
        if rng.random() > spec["ready_chance"]:
            trace.stall(c, c)
    start = starts[-1] + 32 + 600
    plans = [("absorbed", None)] + [("cut", where) for where in spec["cut_beats"]]
    intended = []
    for kind, where in plans:
        starts = [start + 32 * index for index in range(5)]
        for block_start in starts:
            trace.block(block_start, small, spec["ebn0_db"])
        pushes = pushes_of(trace, beats, starts)
        if kind == "absorbed":
            # 64 beats held, the last of them a frame's last beat, then one pop
            last = 3 * beats - 1
            trace.stall(pushes[last - 63], pushes[last])
            intended.append(None)
        else:
            beat = {"first": 0, "middle": beats // 2, "last": beats - 1}[where]
            target = 3 * beats + beat
            trace.stall(pushes[target - 64], pushes[target])
            intended.append((starts[3], beat))
        start = starts[-1] + 32 + 600
    trace.backpressure_plan = intended
    return start


def check_backpressure(trace, result):
    cuts = {(frame.block.start, frame.kept) for frame in result.frames if frame.cut}
    for plan in trace.backpressure_plan:
        if plan is not None and plan not in cuts:
            raise SystemExit(f"overrun plan {plan} not met by the model: {sorted(cuts)}")
    if len(cuts) < len([plan for plan in trace.backpressure_plan if plan]):
        raise SystemExit("fewer cuts than planned")


def case_abort(trace, spec, rng):
    """Aborts at every beat position, each followed directly by a good block."""
    small = reset_config(trace)
    large = small.with_(row_code=2, col_code=2)
    cycle = opening(trace)
    cycle = trace.block(cycle + 40, small, spec["ebn0_db"])
    positions = range(1, small.block_time) if spec["small_positions"] == "all" else \
        spec["small_positions"]
    for mode in ("gap", "sob"):
        for position in positions:
            stop = trace.block(cycle, small, spec["ebn0_db"], sent=position)
            cycle = trace.block(stop + (mode == "gap"), small, spec["ebn0_db"])
        for position in spec["large_positions"]:
            # large block X, then a small block directly; the second commit
            # lands between X's start and the small block's start
            setup = trace.writes_from(cycle - 30, [(CODE, code_word(large)), (CTRL, COMMIT),
                                                   (CODE, code_word(small))])
            if setup > cycle - 1:
                raise SystemExit("abort case writes do not fit")
            trace.apb_write(cycle - 1, CTRL, COMMIT)
            stop = trace.block(cycle, large, spec["ebn0_db"], sent=position)
            cycle = trace.block(stop + (mode == "gap"), small, spec["ebn0_db"])

    # beats outside a block after a complete one
    cycle = trace.block(cycle + 40, small, spec["ebn0_db"])
    trace.beat(cycle, int(rng.integers(0, 1 << 62)))
    trace.beat(cycle + 3, int(rng.integers(0, 1 << 62)))
    trace.beat(cycle + 4, int(rng.integers(0, 1 << 62)))
    cycle = trace.block(cycle + 5, small, spec["ebn0_db"])
    trace.expect_irq(cycle + 10, True)
    return cycle


def case_abort_first_out(trace, spec, rng):
    """A block aborted around its first E1 output beat, after a block cut in
    mid-output, each pair followed by two good blocks.

    E1's output beat q of a block leaves at t0 + L_FMT + L_COMB + L_ENG + q
    and the abort reaches E1 L_COMB cycles after the formatter signals it, so
    a block cut after n beats has written n - (L_FMT + L_ENG) + 1 beats into
    T1. A block cut after exactly L_FMT + L_ENG beats meets E1's abort with
    its first output beat.
    """
    cfg = reset_config(trace).with_(row_code=spec["row_code"], col_code=spec["col_code"])
    first_out = L_FMT + trace.build.l_eng
    if first_out != spec["first_out"]:
        raise SystemExit(f"the model's L_FMT + L_ENG at N_MAX = {trace.build.n_max} is "
                         f"{first_out}, the case is built for {spec['first_out']}")
    ebn0 = spec["ebn0_db"]
    cycle = opening(trace)
    cycle = trace.writes_from(cycle, [(CODE, code_word(cfg)), (CTRL, COMMIT)]) + 20
    trace.abort_plan = []

    def first_beats(lines):
        return first_out - 1 + lines * cfg.br

    def group(start, beats, second_start, offset, mode):
        stop = trace.block(start, cfg, ebn0, sent=beats)
        if second_start < stop + (mode == "gap"):
            raise SystemExit(f"second block at {second_start} meets the first at {stop}")
        stop = trace.block(second_start, cfg, ebn0, sent=first_out + offset)
        trace.abort_plan.append((start, beats))
        trace.abort_plan.append((second_start, first_out + offset))
        cycle = trace.block(stop + (mode == "gap"), cfg, ebn0)
        return trace.block(cycle, cfg, ebn0)

    # opening group, second block cut at its first E1 output beat
    lead = spec["opening"]
    if (lead["first_beats"] - first_out + 1) % 2 == 0:
        raise SystemExit("the opening group's first block must leave an odd number of lines")
    cycle = group(cycle, lead["first_beats"], cycle + lead["second_start"], 0, "gap")

    # Sweep of the second block's cut. Under "sob" the second block's
    # start-of-block also cuts the first.
    for lines in spec["first_lines"]:
        for mode in ("gap", "sob"):
            for offset in spec["offsets"]:
                beats = first_beats(lines)
                second = cycle + lead["second_start"] if mode == "gap" else cycle + beats
                cycle = group(cycle, beats, second, offset, mode)
    trace.expect_irq(cycle + 10, True)
    return cycle


def check_abort_first_out(trace, result):
    aborts = {entry.block.start: len(entry.block.beats) for session in result.sessions
              for entry in session.entries if not entry.block.complete}
    planned = dict(trace.abort_plan)
    if aborts != planned:
        raise SystemExit(f"model aborts {sorted(aborts.items())}, plan {sorted(planned.items())}")
    if result.counters[ABORTS] != len(planned):
        raise SystemExit(f"model counts {result.counters[ABORTS]} aborts, plan {len(planned)}")


def case_sob_storm(trace, spec, rng):
    """A start-of-block on every beat, then good blocks with their own tags."""
    small = reset_config(trace)
    cycle = opening(trace)
    cycle += 20
    for offset in range(spec["storm_cycles"]):
        trace.bare_sob(cycle + offset, int(rng.integers(0, 1 << 63)))
    cycle += spec["storm_cycles"]
    for _ in range(spec["good_blocks"]):
        cycle = trace.block(cycle, small, spec["ebn0_db"])
    return cycle


def case_commit_race(trace, spec, rng):
    """Commits around and on the cycle of a start-of-block."""
    small = reset_config(trace)
    cycle = opening(trace)
    first = cycle + 60
    starts = [first + 32 * index for index in range(spec["blocks"])]
    configs = [small.with_(patterns=int(rng.choice([4, 8, 16])), rule=int(rng.integers(0, 2)),
                           hi=random_hi(rng)) for _ in starts]
    running = [small] + [None] * (len(starts) - 1)

    # block 1: commit two cycles before its start
    trace.writes_from(starts[0] - 40, trace.config_writes(configs[1]))
    trace.apb_write(starts[1] - 3, CTRL, COMMIT)
    running[1] = configs[1]

    # block 2 keeps block 1's setting: its commit meets its start, so block 3 gets it
    trace.writes_from(starts[1] + 2, trace.config_writes(configs[3]))
    trace.apb_write(starts[2] - 1, CTRL, COMMIT)
    running[2] = configs[1]
    running[3] = configs[3]
    trace.apb_read(starts[2] + 8, STATUS, 1, 1)

    # block 4: a second valid commit replaces the first, a refused one changes
    # nothing, and a shadow write after the commit is not seen
    cycle = trace.writes_from(starts[3] + 1, [(DECODE, decode_word(configs[0])), (CTRL, COMMIT),
                                              (DECODE, decode_word(configs[4])),
                                              (HI, hi_word(*configs[4].hi[0])), (CTRL, COMMIT),
                                              (CODE, 3 | 3 << 16), (CTRL, COMMIT),
                                              (HI + 4, hi_word(*configs[5].hi[1]))])
    if cycle > starts[4] - 1:
        raise SystemExit("commit race writes do not fit")
    running[4] = configs[3].with_(patterns=configs[4].patterns, rule=configs[4].rule,
                                  hi=(configs[4].hi[0],) + configs[3].hi[1:])
    for index in range(5, len(starts)):
        running[index] = running[4]
    for start, cfg in zip(starts, running):
        trace.block(start, cfg, spec["ebn0_db"])
    trace.apb_read(starts[-1] + 40, STATUS, 0, 1)
    return starts[-1] + 32


def case_reset(trace, spec, rng):
    """Reset in mid-traffic, then a register access and a beat at once."""
    small = reset_config(trace)
    cycle = opening(trace)
    first = cycle + 60
    cfg = small.with_(patterns=4, rule=1, hi=random_hi(rng))
    trace.writes_from(first - 40, trace.config_writes(cfg) + [(CTRL, COMMIT)])
    starts = [first + 32 * index for index in range(spec["blocks_before"])]
    for start in starts[:-1]:
        trace.block(start, cfg, spec["ebn0_db"])
    trace.block(starts[-1], cfg, spec["ebn0_db"], sent=12)

    # reset during the last block; the first cycle after it is not yet ready
    at = starts[-1] + 12
    trace.reset(at, spec["reset_cycles"])
    after = at + spec["reset_cycles"] + 1
    trace.apb_read(after, STATUS, 0, 0xFF07)
    cycle = after
    for _ in range(spec["blocks_after"]):
        cycle = trace.block(cycle, small, spec["ebn0_db"])
    return cycle


def case_reset_traffic(trace, spec, rng):
    """Reset under decoder, output and encoder traffic, then every port at once."""
    small = reset_config(trace)
    cycle = opening(trace)
    first = cycle + 60
    ebn0 = spec["ebn0_db"]
    cfg = small.with_(patterns=4, rule=1, hi=random_hi(rng))
    setting = enc_setting(spec["enc_setting"])
    if not prompt_start(setting):
        raise SystemExit("the encoder setting must let an idle encoder start at once")
    trace.writes_from(first - 50, trace.config_writes(cfg) + [
        (CTRL, COMMIT), (ENC_CODE, encoder.setting_word(setting)), (CTRL, ENC_COMMIT)])

    # early blocks, whose frames leave as the reset falls
    for index in range(spec["early_blocks"]):
        trace.block(first + 32 * index, cfg, ebn0)
    at = first + 32 * spec["cut_frame"] + trace.build.l_link + spec["cut_frame_beats"]

    # late blocks back to back up to the reset, the last one cut by it
    late = at - spec["cut_block_beats"] - 32 * (spec["late_blocks"] - 1)
    for index in range(spec["late_blocks"] - 1):
        trace.block(late + 32 * index, cfg, ebn0)
    trace.block(at - spec["cut_block_beats"], cfg, ebn0, sent=spec["cut_block_beats"])

    # encoder: one whole block, then one whose grid and input the reset cuts
    trace.enc_block(first + 100, setting, accept=first + 100, steady=True)
    start = at - L_ENC - spec["cut_grid_beats"]
    if start - first - 100 < setting.block_time + ENC_SETTLE:
        raise SystemExit("the cut encoder block does not find the encoder idle")
    trace.enc_block(start, setting, accept=start, steady=True, kept=spec["cut_grid_beats"])

    # the rows issued and three buffered words must not hold all of its input
    rows = spec["cut_grid_beats"] // setting.br + 1 + grid.row_offset(setting) - setting.s1
    if rows * (setting.k2 - setting.s2) + 3 * grid.LANES >= setting.info_bits:
        raise SystemExit("the reset must fall inside the encoder block's input")
    trace.reset(at, spec["reset_cycles"])

    # first cycle after reset: an access, a decoder block and an encoder block
    after = at + spec["reset_cycles"] + 1
    reset_setting = encoder.setting(0, 0, 0, 0)
    trace.apb_write(after, IRQ_ENABLE, IRQ_ALL)
    trace.apb_read(after + 2, STATUS, 0, 0xFF0F)
    trace.apb_read(after + 4, ENC_CODE, 0)
    trace.apb_read(after + 6, CODE, 0)
    trace.apb_read(after + 8, HI, hi_word(*small.hi[0]))
    trace.enc_block(after, reset_setting, accept=after, steady=True)
    trace.enc_block(after, reset_setting, window=2 * reset_setting.block_time + ENC_SETTLE,
                    steady=True, joined=True)
    cycle = after
    for _ in range(spec["blocks_after"]):
        cycle = trace.block(cycle, small, ebn0)
    trace.reset_plan = dict(at=at, after=after, early=spec["early_blocks"])
    return max(cycle, after + 2 * reset_setting.block_time + ENC_SETTLE)


def check_reset_traffic(trace, result):
    at, after = trace.reset_plan["at"], trace.reset_plan["after"]
    before = [t for t in result.transfers if t[0] < at]
    if not before or before[-1][0] != at - 1 or before[-1][2]:
        raise SystemExit("the reset does not fall inside a frame that is leaving")
    if any(at <= t[0] < after + trace.build.l_link for t in result.transfers):
        raise SystemExit("a frame leaves between the reset and the first block after it")
    kept = [plan for plan in trace.enc_plan if plan["kept"] is not None]
    if len(kept) != 1 or not 0 < kept[0]["kept"] < kept[0]["setting"].block_time:
        raise SystemExit("the reset does not cut an encoder block inside its grid")
    if result.counters[ENC_BLOCKS] != 2 or result.counters[BLOCKS] < 1:
        raise SystemExit("the blocks after the reset are not all counted")


def euler_order(nodes):
    """Closed walk over every ordered pair of distinct nodes, once each."""
    unused = {node: [other for other in nodes if other != node] for node in nodes}
    stack, walk = [nodes[0]], []
    while stack:
        if unused[stack[-1]]:
            stack.append(unused[stack[-1]].pop(0))
        else:
            walk.append(stack.pop())
    return walk[::-1]


def snr_ebn0(cfg, snr_db):
    """Eb/N0 that gives one symbol SNR whatever the rate."""
    return snr_db - 10.0 * np.log10(cfg.rate)


def case_mixed(trace, spec, rng):
    """Back-to-back blocks that change code, shortening and parameters each time."""
    cycle = opening(trace)
    first = cycle + 60
    codes = trace.build.codes_t1
    pairs = [(row, col) for row in codes for col in codes]
    order = euler_order(pairs)

    # A top with one code pair walks it again until the block count is met
    blocks = spec.get("blocks", len(order))
    order = [order[index % len(order)] for index in range(max(blocks, len(order)))]
    shortening = {int(code): values for code, values in spec["shortening"].items()}
    turn = {code: 0 for code in shortening}

    def next_short(code):
        value = shortening[code][turn[code] % len(shortening[code])]
        turn[code] += 1
        return value

    configs = []
    patterns, rule = 16, int(rng.integers(0, 2))
    for row, col in order:
        while True:
            s2, s1 = next_short(row), next_short(col)
            if not configs or (s2, s1) != (configs[-1].s2, configs[-1].s1):
                break
        patterns = int(rng.choice([value for value in (4, 8, 16) if value != patterns]))
        rule = 1 - rule
        configs.append(BlockConfig(row_code=row, col_code=col, row_short=s2, col_short=s1,
                                   patterns=patterns, rule=rule, hi=random_hi(rng, **spec["hi"]),
                                   n_max=trace.build.n_max))

    start = first
    snrs = spec["snr_db"]
    for index, cfg in enumerate(configs):
        setup = trace.writes_from(start - 30, trace.config_writes(cfg) + [(CTRL, COMMIT)])
        if setup > start:
            raise SystemExit("register writes do not fit in one block time")
        start = trace.block(start, cfg, snr_ebn0(cfg, snrs[index % len(snrs)]))
    trace.mixed_configs = configs
    return start


def check_mixed(trace, result):
    configs = trace.mixed_configs
    codes = trace.build.codes_t1
    shapes = {(cfg.row_code, cfg.col_code) for cfg in configs}
    moves = {((a.row_code, a.col_code), (b.row_code, b.col_code))
             for a, b in zip(configs, configs[1:])}
    changes = {(a, b) for a in shapes for b in shapes if a != b}
    if len(shapes) != len(codes) ** 2 or not changes <= moves:
        raise SystemExit("the mixed case misses a code pair or a change between two of them")
    for a, b in zip(configs, configs[1:]):
        if ((a.row_code, a.col_code, a.s2, a.s1, a.patterns, a.rule)
                == (b.row_code, b.col_code, b.s2, b.s1, b.patterns, b.rule)):
            raise SystemExit("two blocks in a row share a configuration")
    for code in codes:
        shorts = {cfg.s2 for cfg in configs if cfg.row_code == code}
        shorts |= {cfg.s1 for cfg in configs if cfg.col_code == code}
        if code_k(code) - 1 not in shorts:
            raise SystemExit(f"code {code} never runs at maximum shortening")
    largest = codes[-1]
    crossings = {cfg.br for cfg in configs if cfg.row_code == largest and cfg.s2 > 0}
    if not set(range(1, trace.build.b_max)) <= crossings:
        raise SystemExit("rows of the largest code do not cross every 32 boundary under shortening")
    for frame in result.frames:
        if frame.first != frame.block.start + trace.build.l_link or frame.cut:
            raise SystemExit(f"frame of block {frame.block.seq} is not released at t0 + L_LINK")
        if frame.cycles != list(range(frame.first, frame.first + frame.beats)):
            raise SystemExit(f"frame of block {frame.block.seq} has a gap")
    corrected = sum(1 for block in result.decoded.values() if block.corrected > 0)
    if corrected < len(configs) * 3 // 4:
        raise SystemExit(f"only {corrected} of {len(configs)} blocks have corrections")


# Constant delay
def apb_ops(trace, cycle, ops):
    """Register accesses one after another from ``cycle``."""
    for op in ops:
        if op[0] == "gap":
            cycle += op[1]
        elif op[0] == "write":
            cycle = trace.apb_write(cycle, op[1], op[2])
        elif op[0] == "read":
            cycle = trace.apb_read(cycle, *op[1:])
        else:
            cycle = trace.config_read(cycle, *op[1:])
    return cycle


def case_const_delay(trace, spec, rng):
    """Enter, raise, lower and leave constant-delay mode under traffic."""
    cycle = opening(trace)
    cycle += 60
    ebn0 = spec["ebn0_db"]
    offsets = spec["totals"]
    lower = offsets["raised"] - offsets["lowered"]
    blocks = []

    def status(pending, const):
        return ("config", STATUS, int(pending) | int(const) << 2, 0x7)

    def in_force(total):
        return ("config", ACTIVE_TOTAL, total, 0xFFFFF)

    def commit(cfg, code=False):
        writes = [("write", CODE, code_word(cfg))] if code else []
        return writes + [("write", DECODE, decode_word(cfg)), ("write", TOTAL, cfg.total),
                         ("write", CTRL, COMMIT)]

    def send(cfg, ops=(), gap=0):
        """One block after ``gap`` idle cycles, with register accesses inside it."""
        nonlocal cycle
        start = cycle + gap
        if ops and apb_ops(trace, start + 2, ops) > start + cfg.block_time - 2:
            raise SystemExit("register accesses do not fit inside the block")
        cycle = trace.block(start, cfg, ebn0)
        blocks.append((start, cfg))

    natural = reset_config(trace)
    base = natural.natural
    enter = natural.with_(const_delay=True, total=base + offsets["entered"])
    raised = enter.with_(total=base + offsets["raised"])
    lowered = enter.with_(total=base + offsets["lowered"])
    replaced = enter.with_(total=base + offsets["replaced"])
    between = enter.with_(total=base + offsets["between"])
    wrong_high = enter.with_(total=base + P_MAX + 1)
    wrong_low = enter.with_(total=base - 1)

    # enter at the lowest total, after a look at TOTAL's reset value
    send(natural, [("read", TOTAL, base, 0xFFFFF)] if spec.get("read_reset_total") else ())
    send(natural, commit(enter) + [("gap", 4), status(1, 0), in_force(base)])
    send(enter, [("gap", 8), status(0, 1), in_force(enter.total)])
    send(enter)

    # raise to the highest total, changing code on every block
    shapes = [raised.with_(**shape) for shape in spec["raised_shapes"]]
    previous = enter
    for cfg in shapes:
        send(previous, commit(cfg, code=True))
        previous = cfg
    send(previous, commit(raised, code=True))
    send(raised, [("gap", 8), status(0, 1), in_force(raised.total)])

    # refused totals, seen only through the configuration-error interrupt
    send(raised, [("write", IRQ_ENABLE, IRQ_CFG_ERROR), ("gap", 2),
                  ("read", IRQ_STATUS, 0, IRQ_CFG_ERROR)])
    trace.expect_irq(cycle - 4, False)
    send(raised, commit(wrong_high) + [("gap", 4), ("read", IRQ_STATUS, IRQ_CFG_ERROR,
                                                    IRQ_CFG_ERROR)])
    trace.expect_irq(cycle - 4, True)
    send(raised, commit(wrong_low) + [("gap", 4), status(0, 1), in_force(raised.total)])

    # codes longer than the build's N_MAX, refused
    for word in spec.get("refused_codes", []):
        send(raised, [("write", CODE, word), ("write", CTRL, COMMIT), ("gap", 4), status(0, 1),
                      ("write", CODE, code_word(raised))])
    send(raised, [("write", IRQ_ENABLE, IRQ_ALL)])

    # lower by d: pending through back-to-back blocks, a refused commit and
    # a gap of d - 1, applied after a gap of d
    send(raised, commit(lowered))
    send(raised, [("gap", 8), status(1, 1), in_force(raised.total)])
    send(raised, commit(wrong_high) + [("gap", 4), status(1, 1)])
    for _ in range(spec["pending_blocks"]):
        send(raised)
    send(raised, [("gap", 8), status(1, 1), in_force(raised.total)], gap=lower - 1)
    send(raised)
    send(lowered, [("gap", 8), status(0, 1), in_force(lowered.total)], gap=lower)
    send(lowered)

    # a raise replaces a pending lower and applies at once
    send(lowered, commit(between))
    send(lowered, commit(replaced) + [("gap", 4), status(1, 1)])
    send(replaced, [("gap", 8), status(0, 1), in_force(replaced.total)])
    send(replaced)

    # leave constant-delay mode: d is the whole pad
    send(replaced, commit(natural))
    for _ in range(spec["pending_blocks"]):
        send(replaced)
    send(replaced, [("gap", 8), status(1, 1)])
    send(natural, [("gap", 8), status(0, 0), in_force(base)], gap=replaced.total - base)
    for _ in range(3):
        send(natural)
    trace.const_plan = blocks
    return cycle


def check_const_delay(trace, result):
    plan = dict(trace.const_plan)
    if len(result.frames) != len(plan):
        raise SystemExit("a planned block gave no frame")
    for frame in result.frames:
        cfg = plan[frame.block.start]
        if frame.first != frame.block.start + cfg.latency or frame.cut:
            raise SystemExit(f"block {frame.block.seq} is not released at its planned total")
    for earlier, later in zip(result.frames, result.frames[1:]):
        if later.first <= earlier.cycles[-1]:
            raise SystemExit(f"frames of blocks {earlier.block.seq} and {later.block.seq} meet")


# Encoder
def enc_setting(values):
    return encoder.setting(*values)


def decoder_config(setting):
    return BlockConfig(row_code=setting.row_code, row_short=setting.s2,
                       col_code=setting.col_code, col_short=setting.s1)


def prompt_start(setting):
    """An idle encoder takes the start at once when grid row 0 holds information."""
    return grid.row_offset(setting) >= setting.s1


def case_enc_loop(trace, spec, rng):
    """Encoder grids looped into the decoder, noise-free and over AWGN."""
    cycle = opening(trace) + 40
    for values, snr in spec["blocks"]:
        setting = enc_setting(values)
        cfg = decoder_config(setting)
        setup = trace.writes_from(cycle, trace.config_writes(cfg) + [
            (CTRL, COMMIT), (ENC_CODE, encoder.setting_word(setting)), (CTRL, ENC_COMMIT)])
        start = setup + 4
        index = trace.enc_block(start, setting, accept=start if prompt_start(setting) else None,
                                loop=True, steady=True)
        ebn0 = None if snr is None else snr_ebn0(cfg, snr)
        cycle = trace.loop_block(start + setting.block_time + ENC_SETTLE, cfg, index, ebn0)
    trace.loop_plan = spec["blocks"]
    return cycle


def check_enc_loop(trace, result):
    decoded = [result.decoded.get(start) for start in sorted(trace.loops)]
    if any(block is None for block in decoded):
        raise SystemExit("a loopback block gave no frame")
    for block, start, (_, snr) in zip(decoded, sorted(trace.loops), trace.loop_plan):
        info = result.enc_model.blocks[trace.loops[start][0]].info
        if snr is None and (block.corrected or not block.passed
                            or not (block.info.reshape(-1) == info).all()):
            raise SystemExit(f"noise-free loopback block at {start} is not decoded clean")
    if not any(block.corrected for block in decoded):
        raise SystemExit("no loopback block needed a correction")


def case_enc_dr14(trace, spec, rng):
    """Encoder setting changes while decoder blocks pass back to back."""
    small = reset_config(trace)
    cycle = opening(trace)
    first = cycle + 60
    settings = [enc_setting(values) for values in spec["settings"]]
    plain = small
    changed = small.with_(patterns=8, rule=1)
    ebn0 = spec["ebn0_db"]
    event = {}

    def slot(at):
        """First decoder block start at or after ``at``."""
        return first + 32 * max(0, -(-(at - first) // 32))

    def status(at, value):
        trace.config_read(at, STATUS, value, 0x3)

    def settle(at, setting):
        return at + setting.block_time + ENC_SETTLE

    # block A with the reset setting, then a commit held over decoder starts
    reset_setting = encoder.setting(0, 0, 0, 0)
    at = first + 5
    trace.enc_block(at, reset_setting, accept=at)
    at = settle(at, reset_setting)
    trace.writes_from(at, [(ENC_CODE, encoder.setting_word(settings[0])), (CTRL, ENC_COMMIT)])
    status(slot(at + 100) + 12, 2)
    at = slot(at + 200) + 7
    trace.enc_block(at, settings[0], accept=at)
    status(at + 14, 0)
    current = settings[0]

    # an encoder commit that meets the block start keeps the old setting
    at = settle(at, current)
    trace.apb_write(at - 10, ENC_CODE, encoder.setting_word(settings[1]))
    trace.apb_write(at - 1, CTRL, ENC_COMMIT)
    trace.enc_block(at, current, accept=at)
    at = settle(at, current)
    trace.enc_block(at, settings[1], accept=at)
    current = settings[1]

    # refused encoder commits change nothing
    at = settle(at, current)
    for word in spec["refused"]:
        at = trace.writes_from(at, [(ENC_CODE, word), (CTRL, ENC_COMMIT)])
    status(slot(at) + 12, 0)
    at = slot(at) + 20
    trace.enc_block(at, current, accept=at)

    # three blocks back to back, the encoder sink always ready
    at = settle(at, current)
    run = settings[2]
    trace.writes_from(at, [(ENC_CODE, encoder.setting_word(run)), (CTRL, ENC_COMMIT)])
    at += 12
    window = 3 * run.block_time + ENC_SETTLE
    trace.enc_block(at, run, accept=at if prompt_start(run) else None, steady=True)
    trace.enc_block(at, run, window=window, steady=True, joined=True)
    trace.enc_block(at, run, window=window, steady=True, joined=True)
    at += window

    # a stray beat, a block cut by a start-of-block, then sink stalls
    cut = settings[3]
    trace.writes_from(at, [(ENC_CODE, encoder.setting_word(cut)), (CTRL, ENC_COMMIT)])
    at += 12
    trace.enc_stray(at, accept=at)
    at += 4
    trace.enc_block(at, cut, accept=at if prompt_start(cut) else None, sent=spec["cut_after"])
    trace.enc_block(at, cut, window=2 * cut.block_time + ENC_SETTLE)
    at += 2 * cut.block_time + ENC_SETTLE
    stalled = trace.enc_block(at, cut, window=0, accept=at if prompt_start(cut) else None)
    for c in range(at, at + 4 * cut.block_time):
        if rng.random() < spec["stall_chance"]:
            trace.code_stall(c, c)
    at += 4 * cut.block_time + ENC_SETTLE
    event["stalled"] = stalled

    # a decoder commit pending across an encoder start
    at = slot(at)
    trace.writes_from(at + 4, [(DECODE, decode_word(changed)), (CTRL, COMMIT)])
    trace.enc_block(at + 12, cut, accept=at + 12 if prompt_start(cut) else None)
    status(at + 20, 1)
    changed_from = at + 32
    at = settle(at + 12, cut)

    # decoder blocks back to back over all of it
    start = first
    while start < at + 64:
        trace.block(start, changed if start >= changed_from else plain, ebn0)
        start += 32
    trace.dr14_changed = changed_from
    return start


def check_enc_dr14(trace, result):
    for frame in result.frames:
        if frame.first != frame.block.start + trace.build.l_link or frame.cut:
            raise SystemExit(f"frame of block {frame.block.seq} is not released at t0 + L_LINK")
    starts = sorted(trace.starts)
    if any(b - a != 32 for a, b in zip(starts, starts[1:])):
        raise SystemExit("decoder blocks are not back to back")
    model = result.enc_model
    if model.errors != 1 or model.discards != 1 or len(model.blocks) < 9:
        raise SystemExit("the encoder part of the case lost an event")


def case_saturation(trace, spec, rng):
    """Clean (32,26)^2 blocks under the simplified rule, with parameters that
    saturate R' and W on every position of every line in E2."""
    small = reset_config(trace)
    cycle = opening(trace)
    first = cycle + 60
    cfg = small.with_(rule=1, hi=tuple(tuple(hi) for hi in spec["hi"]))
    if trace.writes_from(first - 50, trace.config_writes(cfg) + [(CTRL, COMMIT)]) > first:
        raise SystemExit("register writes do not fit before the first block")
    for index in range(spec["blocks"]):
        trace.block(first + 32 * index, cfg, spec["ebn0_db"])
    return first + 32 * spec["blocks"]


def case_enc_gaps(trace, spec, rng):
    """Encoder blocks of the reset setting whose information stops for some
    cycles inside the block, then one decoder block."""
    small = reset_config(trace)
    cycle = opening(trace) + 40
    setting = enc_setting([0, 0, 0, 0])
    after = spec["pause_after"]
    for pause in spec["pauses"]:
        first = len(trace.enc_items)
        trace.enc_block(cycle, setting, accept=cycle)
        for item in trace.enc_items[first + after:]:
            item["not_before"] = cycle + after + pause
        cycle += setting.block_time + pause + ENC_SETTLE
    trace.block(cycle, small, spec["ebn0_db"])
    return cycle + 32


# Soft output
def case_soft(trace, spec, rng):
    """Back-to-back blocks whose settings drive E8's soft values to every kind,
    to both saturation limits and to frames of one information bit."""
    cycle = opening(trace)
    start = cycle + 60
    for group in spec["groups"]:
        fields = {key: value for key, value in group.items() if key not in ("snr_db", "blocks",
                                                                         "last_hi")}
        cfg = BlockConfig(**fields)
        if "last_hi" in group:
            cfg = cfg.with_(hi=cfg.hi[:7] + (tuple(group["last_hi"]),))
        for _ in range(group["blocks"]):
            setup = trace.writes_from(start - 30, trace.config_writes(cfg) + [(CTRL, COMMIT)])
            if setup > start:
                raise SystemExit("register writes do not fit in one block time")
            start = trace.block(start, cfg, snr_ebn0(cfg, group["snr_db"]))
    return start


def check_soft(trace, result):
    """Every soft kind of E8 must reach m_axis on an information bit."""
    seen = dict(gap=0, beta=0, gamma=0, no_codeword=0, sign_differs=0, plus_63=0, minus_63=0,
                single_bit=0)
    kinds = {engine.SOURCE_GAP: "gap", engine.SOURCE_BETA: "beta",
             engine.SOURCE_GAMMA: "gamma", engine.SOURCE_NONE: "no_codeword"}
    for frame in result.frames:
        if frame.cut or frame.kept == 0:
            continue
        _, r, _ = trace.starts[frame.block.start]
        cfg = frame.block.cfg
        d, soft, source = decoder.last_stage(r, cfg)
        info = grid.info_mask(cfg)
        for value, name in kinds.items():
            seen[name] += int(np.count_nonzero((source == value) & info))
        seen["sign_differs"] += int(np.count_nonzero(np.where(d == 1, soft > 0, soft < 0) & info))
        seen["plus_63"] += int(np.count_nonzero((soft == 63) & info))
        seen["minus_63"] += int(np.count_nonzero((soft == -63) & info))
        seen["single_bit"] += int(info.sum() == 1)
    missing = [name for name, count in seen.items() if count == 0]
    if missing:
        raise SystemExit(f"soft case misses {', '.join(missing)}: {seen}")
    print("soft kinds on m_axis: " + ", ".join(f"{name} {count}" for name, count in seen.items()))


# Soft combining
COMBINED = comb_model.OUTCOME_COMBINED
MISSED = comb_model.OUTCOME_MISSED
NONE = comb_model.OUTCOME_NONE
KEEP = comb_request(keep=1)
SETTLE = 300    # cycles after a kept block's frame starts before its retransmission


class CombPlan:
    """Outcomes, buffers and register values that a combining case is built for.

    The model gives every expected value, and the plan only checks that the
    case reaches what it is meant to reach.
    """

    def __init__(self, trace):
        self.trace = trace
        self.blocks = {}     # start -> expected fields
        self.reads = {}      # read setup cycle -> expected value
        self.combined_passes = 0

    def expect(self, start, **fields):
        self.blocks[start] = fields

    def read(self, cycle, addr, value):
        self.reads[cycle] = value
        return self.trace.comb_read(cycle, addr)


def comb_entries(result):
    return {entry.block.start: entry for session in result.sessions for entry in session.entries}


def check_comb(trace, result):
    plan = trace.comb_plan
    entries = comb_entries(result)
    for start, fields in plan.blocks.items():
        entry = entries.get(start)
        if entry is None:
            raise SystemExit(f"block at {start} is not in the model's session")
        seen = dict(outcome=entry.outcome, read=entry.read_index, kept=entry.kept,
                    index=entry.index if entry.taken else None, passed=entry.passed)
        for key, value in fields.items():
            if seen[key] != value:
                raise SystemExit(f"block at {start}: {key} is {seen[key]} in the model, "
                                 f"planned {value}")
    for cycle, value in plan.reads.items():
        if result.comb_values.get(cycle) != value:
            raise SystemExit(f"read at {cycle} gives {result.comb_values.get(cycle)} in the "
                             f"model, planned {value}")
    passes = sum(1 for entry in entries.values()
                 if entry.outcome == COMBINED and entry.passed)
    if passes < plan.combined_passes:
        raise SystemExit(f"only {passes} combined blocks pass, planned {plan.combined_passes}")
    outcomes = {}
    for entry in entries.values():
        outcomes[entry.outcome] = outcomes.get(entry.outcome, 0) + 1
    print(f"combining outcomes {outcomes}, {passes} combined blocks pass")


def frame_start(trace, start):
    return start + trace.build.l_link


def after_frames(trace, starts, gap=SETTLE):
    return max(frame_start(trace, start) for start in starts) + gap


def commit_before(trace, start, cfg, full=False):
    """Configuration of the block at ``start``, committed in the block time before it."""
    pairs = trace.config_writes(cfg) if full else [(CODE, code_word(cfg)),
                                                   (DECODE, decode_word(cfg))]
    setup = start - (2 * len(pairs) + 6)
    if trace.writes_from(setup, pairs + [(CTRL, COMMIT)]) > start:
        raise SystemExit("register writes do not fit before the block")


def resend(trace, start, cfg, ebn0_db, arrays, index, keep=0, sent=None):
    return trace.block(start, cfg, ebn0_db, sent=sent, arrays=arrays,
                       request=comb_request(keep=keep, combine=1, index=index))


def failing_resend(trace, start, cfg, ebn0_db, arrays, r_stored, index, keep=1, tries=50):
    """A retransmission whose combination with ``r_stored`` still fails."""
    for _ in range(tries):
        y = channel.awgn(channel.modulate(grid.code_to_grid(arrays, cfg)), ebn0_db, cfg.rate,
                         trace.rng)
        y[:, grid.empty_mask(cfg)] = 1.0
        r = grid.fill_empty(channel.quantize(y[0]), cfg, trace.rng)
        used = comb_model.combine(r_stored, grid.format_input(r, cfg), cfg.comb_rule)
        if not decoder.decode_block(used, cfg).passed:
            return trace.block(start, cfg, ebn0_db, arrays=arrays, r=r,
                               request=comb_request(keep=keep, combine=1, index=index)), r
    raise SystemExit(f"no retransmission of {tries} at {ebn0_db} dB fails again at {start}")


def stored(trace, start):
    cfg, r, _ = trace.starts[start]
    return grid.format_input(r, cfg)


def case_comb_rules(trace, spec, rng):
    """Failed blocks kept, then combined long after under the sum and the mean rule."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low, again = spec["ebn0_db"], spec["resend_ebn0_db"]
    sums, means = small, small.with_(comb_rule=1)
    first = cycle + 60
    kept = []
    for index in range(4):
        start = first + 32 * index
        _, arrays = trace.failing_block(start, sums, low, request=KEEP)
        kept.append((start, arrays))
        plan.expect(start, outcome=NONE, kept=True, index=index)

    # a passing block between them asks to be kept and takes nothing
    start = first + 32 * 4
    trace.block(start, sums, spec["good_ebn0_db"], request=KEEP)
    plan.expect(start, kept=False, index=4, passed=True)

    cycle = after_frames(trace, [start for start, _ in kept])
    plan.read(cycle, COMB_HELD, 0xF)
    cycle += spec["wait"]
    for index, (start, arrays) in enumerate(kept):
        cfg = sums if index < 2 else means
        if index == 2:
            commit_before(trace, cycle, means)
        resend(trace, cycle, cfg, again, arrays, index)
        plan.expect(cycle, outcome=COMBINED, read=index, kept=False)
        cycle += 32
    cycle += 64
    plan.read(cycle, COMB_HELD, 0)
    plan.combined_passes = spec["combined_passes"]
    return cycle + 40


def case_comb_exhaust(trace, spec, rng):
    """NB + 1 failures kept, releases, and a release of a filling buffer."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low = spec["ebn0_db"]
    first = cycle + 60
    starts = [first + spec["spacing"] * index for index in range(LINK_NB + 1)]
    for index, start in enumerate(starts):
        trace.failing_block(start, small, low, request=KEEP)
        plan.expect(start, kept=index < LINK_NB, index=index if index < LINK_NB else None)
    cycle = after_frames(trace, starts)
    plan.read(cycle, COMB_HELD, 0xFF)
    plan.read(cycle + 4, NOT_KEPT, 1)
    plan.read(cycle + 8, NOT_KEPT, 1)
    trace.apb_write(cycle + 12, NOT_KEPT, 0)
    plan.read(cycle + 16, NOT_KEPT, 0)

    # two released, the lowest of them taken again
    trace.release(cycle + 24, 0x05)
    plan.read(cycle + 30, COMB_HELD, 0xFA)
    start = cycle + 60
    trace.failing_block(start, small, low, request=KEEP)
    plan.expect(start, kept=True, index=0)

    # a release while the buffer fills does nothing
    trace.release(start + trace.build.last_stage_start + spec["fill_release"], 0x01)
    cycle = after_frames(trace, [start])
    plan.read(cycle, COMB_HELD, 0xFB)
    trace.release(cycle + 20, 0xFF)
    plan.read(cycle + 24, COMB_HELD, 0)
    return cycle + 60


def case_comb_miss(trace, spec, rng):
    """A miss for each cause, a miss that aborts, and a hit after them all."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low, again = spec["ebn0_db"], spec["resend_ebn0_db"]
    first = cycle + 60

    # buffer FREE
    trace.block(first, small, again, request=comb_request(combine=1, index=5))
    plan.expect(first, outcome=MISSED)
    plan.read(first + 60, COMB_MISSES, 1)
    trace.apb_write(first + 64, COMB_MISSES, 0)
    plan.read(first + 70, COMB_MISSES, 0)

    # buffer FILLING: the retransmission comes before the frame is reported
    start = first + 200
    _, arrays = trace.failing_block(start, small, low, request=KEEP)
    plan.expect(start, kept=True, index=0)
    early = start + trace.build.last_stage_start + spec["fill_resend"]
    resend(trace, early, small, again, arrays, 0)
    plan.expect(early, outcome=MISSED)

    # buffer HELD with another header: other shortening, then another code
    cycle = after_frames(trace, [start])
    shortened = small.with_(row_short=3)
    other = small.with_(row_code=1)
    for cfg in (shortened, other):
        commit_before(trace, cycle, cfg)
        trace.block(cycle, cfg, again, request=comb_request(combine=1, index=0))
        plan.expect(cycle, outcome=MISSED)
        cycle += cfg.block_time + 40

    # a miss that aborts is not counted
    commit_before(trace, cycle, small)
    stop = trace.block(cycle, small, again, sent=10, request=comb_request(combine=1, index=6))
    plan.expect(cycle, outcome=MISSED)
    cycle = stop + 40

    # the buffer is untouched by the misses
    resend(trace, cycle, small, again, arrays, 0)
    plan.expect(cycle, outcome=COMBINED, read=0)
    plan.read(cycle + 80, COMB_MISSES, 3)
    plan.read(cycle + 84, COMB_HELD, 0)
    return cycle + 120


def case_comb_abort(trace, spec, rng):
    """Retransmissions cut by a gap and by a start-of-block, each sent again."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low, again = spec["ebn0_db"], spec["resend_ebn0_db"]
    first = cycle + 60
    arrays = []
    for index in range(2):
        _, sent = trace.failing_block(first + 32 * index, small, low, request=KEEP)
        arrays.append(sent)
        plan.expect(first + 32 * index, kept=True, index=index)
    cycle = after_frames(trace, [first, first + 32])

    # cut by a gap; the buffer stays HELD
    stop = resend(trace, cycle, small, again, arrays[0], 0, sent=spec["gap_after"])
    plan.expect(cycle, outcome=COMBINED, read=0)
    plan.read(stop + 20, COMB_HELD, 0x3)
    cycle = stop + 40
    resend(trace, cycle, small, again, arrays[0], 0)
    plan.expect(cycle, outcome=COMBINED, read=0)
    cycle += 32 + 40

    # cut by the start of its own second copy, which still finds the buffer HELD
    cut = resend(trace, cycle, small, again, arrays[1], 1, sent=spec["sob_after"])
    plan.expect(cycle, outcome=COMBINED, read=1)
    resend(trace, cut, small, again, arrays[1], 1)
    plan.expect(cut, outcome=COMBINED, read=1)
    cycle = cut + 32 + 40
    plan.read(cycle, COMB_HELD, 0)
    plan.combined_passes = spec["combined_passes"]
    return cycle + 40


def case_comb_release(trace, spec, rng):
    """Releases during combining reads, in the start cycle of one, and while idle."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low, again = spec["ebn0_db"], spec["resend_ebn0_db"]
    first = cycle + 60
    arrays = []
    for index in range(4):
        _, sent = trace.failing_block(first + 32 * index, small, low, request=KEEP)
        arrays.append(sent)
        plan.expect(first + 32 * index, kept=True, index=index)
    cycle = after_frames(trace, [first + 96])
    plan.read(cycle, COMB_HELD, 0xF)

    # released in mid-read, then the read aborts: the buffer is freed at the abort
    cycle += 40
    stop = resend(trace, cycle, small, again, arrays[0], 0, sent=spec["abort_after"])
    plan.expect(cycle, outcome=COMBINED, read=0)
    trace.release(cycle + 4, 0x01)
    plan.read(cycle + 10, COMB_HELD, 0xF)
    plan.read(stop + 10, COMB_HELD, 0xE)
    cycle = stop + 40
    resend(trace, cycle, small, again, arrays[0], 0)
    plan.expect(cycle, outcome=MISSED)
    cycle += 32 + 40

    # a release whose access meets the start of a read waits for that read
    stop = resend(trace, cycle, small, again, arrays[3], 3, sent=spec["abort_after"])
    plan.expect(cycle, outcome=COMBINED, read=3)
    trace.release(cycle - 1, 0x08)
    plan.read(cycle + 10, COMB_HELD, 0xE)
    plan.read(stop + 10, COMB_HELD, 0x6)
    cycle = stop + 40

    # released in mid-read of a block that completes
    resend(trace, cycle, small, again, arrays[1], 1)
    plan.expect(cycle, outcome=COMBINED, read=1)
    trace.release(cycle + 8, 0x02)
    cycle += 32 + 40
    plan.read(cycle, COMB_HELD, 0x4)

    # released while idle
    trace.release(cycle + 10, 0x04)
    plan.read(cycle + 16, COMB_HELD, 0)
    cycle += 40
    resend(trace, cycle, small, again, arrays[2], 2)
    plan.expect(cycle, outcome=MISSED)
    cycle += 32 + 40
    plan.read(cycle, COMB_MISSES, 2)
    return cycle + 40


def case_comb_overrun(trace, spec, rng):
    """A kept block's frame dropped at overrun frees its buffer; a cut one is reported."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low, good = spec["ebn0_db"], spec["good_ebn0_db"]
    beats = small.frame_beats
    start = cycle + 60
    cuts = []
    for where in ("first", "middle"):
        starts = [start + 32 * index for index in range(5)]
        for index, block_start in enumerate(starts):
            if index == 3:
                trace.failing_block(block_start, small, low, request=KEEP)
            else:
                trace.block(block_start, small, good)
        pushes = pushes_of(trace, beats, starts)
        beat = {"first": 0, "middle": beats // 2}[where]
        target = 3 * beats + beat
        trace.stall(pushes[target - 64], pushes[target])
        cuts.append(starts[3])
        start = starts[-1] + 32 + 800
    plan.expect(cuts[0], kept=True, index=0)
    plan.expect(cuts[1], kept=True, index=0)
    cycle = after_frames(trace, cuts)
    plan.read(cycle, COMB_HELD, 0x1)
    trace.overrun_plan = cuts
    return cycle + 40


def check_comb_overrun(trace, result):
    check_comb(trace, result)
    frames = {frame.block.start: frame for frame in result.frames}
    first, second = trace.overrun_plan
    if not frames[first].dropped or not frames[second].cut or frames[second].dropped:
        raise SystemExit("the overruns do not drop the first kept frame and cut the second")


def case_comb_reset(trace, spec, rng):
    """Reset with buffers held and a combining read in progress."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low, again = spec["ebn0_db"], spec["resend_ebn0_db"]
    first = cycle + 60
    arrays = []
    for index in range(2):
        _, sent = trace.failing_block(first + 32 * index, small, low, request=KEEP)
        arrays.append(sent)
        plan.expect(first + 32 * index, kept=True, index=index)
    cycle = after_frames(trace, [first + 32])
    plan.read(cycle, COMB_HELD, 0x3)

    # reset in the middle of a combining read
    cycle += 40
    resend(trace, cycle, small, again, arrays[0], 0, sent=spec["reset_after"])
    at = cycle + spec["reset_after"]
    trace.reset(at, spec["reset_cycles"])
    after = at + spec["reset_cycles"] + 1
    plan.read(after, COMB_HELD, 0)
    trace.apb_write(after + 2, IRQ_ENABLE, IRQ_ALL)
    start = after + 4
    resend(trace, start, small, again, arrays[1], 1)
    plan.expect(start, outcome=MISSED)
    plan.read(start + 80, COMB_MISSES, 1)
    return start + 120


def case_comb_again(trace, spec, rng):
    """Combined blocks that fail again and are kept, in the buffer they free and in another."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    low, worse, again = spec["ebn0_db"], spec["worse_ebn0_db"], spec["resend_ebn0_db"]
    first = cycle + 60
    starts = [first + 32 * index for index in range(3)]
    arrays = []
    for index, start in enumerate(starts):
        _, sent = trace.failing_block(start, small, low, request=KEEP)
        arrays.append(sent)
        plan.expect(start, kept=True, index=index)
    cycle = after_frames(trace, starts)

    # buffer 1 is again the lowest FREE one when its retransmission takes a buffer
    first_copy = cycle
    failing_resend(trace, first_copy, small, worse, arrays[1], stored(trace, starts[1]), 1)
    plan.expect(first_copy, outcome=COMBINED, read=1, kept=True, index=1)

    # buffer 0 is released between the two takes, so block 2 moves from 2 to 0
    second_copy = first_copy + spec["spacing"]
    trace.release(first_copy + trace.build.last_stage_start + spec["spacing"] // 2, 0x01)
    failing_resend(trace, second_copy, small, worse, arrays[2], stored(trace, starts[2]), 2)
    plan.expect(second_copy, outcome=COMBINED, read=2, kept=True, index=0)
    twice = comb_model.combine(stored(trace, starts[2]), stored(trace, second_copy),
                               small.comb_rule)
    cycle = after_frames(trace, [second_copy])
    plan.read(cycle, COMB_HELD, 0x3)

    # a third copy combines with what the second one was decoded with
    cycle += 40
    resend(trace, cycle, small, again, arrays[2], 0)
    plan.expect(cycle, outcome=COMBINED, read=0)
    trace.again_plan = (cycle, twice)
    return cycle + 32 + 80


def check_comb_again(trace, result):
    small = reset_config(trace)
    check_comb(trace, result)
    start, twice = trace.again_plan
    entry = comb_entries(result)[start]
    wanted = comb_model.combine(twice, stored(trace, start), small.comb_rule)
    if not np.array_equal(entry.r_used, wanted):
        raise SystemExit("the third copy is not combined with the second combination")


def case_comb_saturation(trace, spec, rng):
    """A retransmission whose sum with the kept R saturates on every lane."""
    small = reset_config(trace)
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    first = cycle + 60
    trace.failing_block(first, small, spec["ebn0_db"], request=KEEP)
    kept = stored(trace, first)
    plan.expect(first, kept=True, index=0)

    # every lane of the retransmission is full scale with the sign of the kept
    # value, a zero taking +15, and -16 stands for -15 on some lanes
    sign = np.where(kept < 0, -1, 1)
    r = np.where(sign > 0, R_MAX, -R_MAX)
    r = np.where((sign < 0) & (rng.random(r.shape) < 0.5), -R_MAX - 1, r)
    r = grid.fill_empty(r, small, rng)
    total = np.abs(kept + grid.format_input(r, small))
    if np.any(total < R_MAX) or np.any((total == R_MAX) & (kept != 0)):
        raise SystemExit("a lane of the saturation case does not reach the limit")
    cycle = after_frames(trace, [first])
    trace.block(cycle, small, None, r=r, request=comb_request(combine=1, index=0))
    plan.expect(cycle, outcome=COMBINED, read=0)
    trace.saturation_plan = (cycle, kept)
    return cycle + 32 + 80


def check_comb_saturation(trace, result):
    check_comb(trace, result)
    start, kept = trace.saturation_plan
    entry = comb_entries(result)[start]
    if not np.all(np.abs(entry.r_used) == R_MAX):
        raise SystemExit("the combined R is not at full scale on every lane")


def case_comb_shortening(trace, spec, rng):
    """Kept and combined blocks at maximum shortening of every code, under both rules."""
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    first = cycle + 60
    configs = []
    for entry in spec["shapes"]:
        cfg = BlockConfig(**{key: value for key, value in entry.items() if key != "snr_db"})
        configs.append((cfg, entry["snr_db"]))
    kept = []
    start = first
    for index, (cfg, snr) in enumerate(configs):
        commit_before(trace, start, cfg)
        _, arrays = trace.failing_block(start, cfg, snr_ebn0(cfg, snr), request=KEEP)
        kept.append((start, cfg, arrays))
        plan.expect(start, kept=True, index=index)
        start += cfg.block_time + 40
    cycle = after_frames(trace, [start for start, _, _ in kept])
    for index, (_, cfg, arrays) in enumerate(kept):
        cfg = cfg.with_(comb_rule=index % 2)
        commit_before(trace, cycle, cfg)
        resend(trace, cycle, cfg, snr_ebn0(cfg, spec["resend_snr_db"]), arrays, index)
        plan.expect(cycle, outcome=COMBINED, read=index)
        cycle += cfg.block_time + 40
    plan.read(cycle, COMB_HELD, 0)
    return cycle + 80


def case_comb_mixed(trace, spec, rng):
    """Back-to-back blocks of mixed codes and combining requests, ready never low."""
    cycle = opening(trace)
    plan = trace.comb_plan = CombPlan(trace)
    shapes = [BlockConfig(**shape) for shape in spec["shapes"]]
    low, good, again = spec["snr_db"], spec["good_snr_db"], spec["resend_snr_db"]

    # first pass: every other block fails and is kept, in buffer order
    start = cycle + 60
    kept = []
    for index, cfg in enumerate(shapes):
        cfg = cfg.with_(comb_rule=index % 2)
        commit_before(trace, start, cfg)
        if index % 2 == 0:
            _, arrays = trace.failing_block(start, cfg, snr_ebn0(cfg, low), request=KEEP)
            plan.expect(start, kept=True, index=len(kept))
            kept.append((cfg, arrays))
            start += cfg.block_time
        else:
            start = trace.block(start, cfg, snr_ebn0(cfg, good),
                                request=comb_request(combine=1, index=7))
            plan.expect(start - cfg.block_time, outcome=MISSED)
    last = start

    # second pass, back to back: hits, a miss on a header, plain blocks and
    # a combined block that asks to be kept
    start = second = after_frames(trace, [last - 1])
    order = list(range(len(kept)))
    rng.shuffle(order)
    for turn, index in enumerate(order):
        cfg, arrays = kept[index]
        cfg = cfg.with_(comb_rule=turn % 2)
        commit_before(trace, start, cfg)
        start = resend(trace, start, cfg, snr_ebn0(cfg, again), arrays, index, keep=1)
        plan.expect(start - cfg.block_time, outcome=COMBINED, read=index)
        plain = shapes[(turn + 1) % len(shapes)].with_(comb_rule=turn % 2)
        commit_before(trace, start, plain)
        others = [other for other in range(len(kept))
                  if not header_matches(plain, kept[other][0])]
        wrong = others[turn % len(others)]
        start = trace.block(start, plain, snr_ebn0(plain, good),
                            request=comb_request(combine=1, index=wrong))
        plan.expect(start - plain.block_time, outcome=MISSED)
    plan.combined_passes = spec["combined_passes"]
    trace.mixed_second = second
    return start + 80


def check_comb_mixed(trace, result):
    check_comb(trace, result)
    starts = sorted(start for start in trace.starts if start >= trace.mixed_second)
    for start, following in zip(starts, starts[1:]):
        if following != start + trace.starts[start][0].block_time:
            raise SystemExit(f"blocks at {start} and {following} are not back to back")
    shapes = {(cfg.row_code, cfg.col_code, cfg.comb_rule)
              for cfg, _, _ in (trace.starts[start] for start in starts)}
    if len({shape[:2] for shape in shapes}) < 5 or len({shape[2] for shape in shapes}) < 2:
        raise SystemExit("the second pass does not mix codes and rules")


# -----------------------------------------------------------------------------
# Double-error-correcting lines
# -----------------------------------------------------------------------------

# Line cases that a t = 2 case must reach in the engines, with what each means
T2_LINE_CASES = {
    "on_flipped_lrp":  "a correction of a valid pattern lands on an LRP that it flips",
    "shortened":       "a located position lies below s, so the pattern is rejected",
    "s1_zero_s3":      "a pattern with S1 = 0 and S3 != 0, rejected",
    "trace_one":       "a pattern whose c has trace 1, rejected",
    "single_even":     "a valid pattern with one located error and even parity (X, then n-1)",
    "pair":            "a valid pattern with two located errors",
    "pair_odd":        "two located errors with odd parity, rejected",
    "same_codeword":   "two valid patterns with the same flip set",
    "tied_lrp":        "the fourth and fifth smallest reliabilities are equal",
    "no_codeword":     "no pattern yields a codeword",
    "saturated":       "R' at 63 and W at 31 in magnitude on every unshortened position",
}


def pattern_flips(detail, pattern):
    return {int(detail.lrp_pos[i]) for i in range(4) if pattern >> i & 1}


def classify_t2_line(ctx, detail, rp, w_out, counts, axis):
    """Adds the cases of ``T2_LINE_CASES`` that one decoded t = 2 line reaches."""
    tab = code.tables(ctx.code)
    seen = set()
    sets = []
    for pattern in range(ctx.patterns):
        flips = pattern_flips(detail, pattern)
        s1, s3 = int(detail.s), int(detail.s3)
        for g in flips:
            s1 ^= int(tab.h[ctx.offset + g])
            s3 ^= int(tab.h3[ctx.offset + g])
        parity = (int(detail.q) + len(flips)) & 1
        if s1 == 0 and s3 != 0:
            seen.add("s1_zero_s3")
        if s1 != 0:
            c = int(code.multiply(s3, tab.inv_cube[s1], tab)) ^ 1
            if c != 0 and tab.trace_one[c]:
                seen.add("trace_one")
            if c != 0 and not tab.trace_one[c] and parity:
                seen.add("pair_odd")
        located, first, second = (int(v) for v in code.locate_t2(s1, s3, parity, ctx.code))
        positions = [value for value in (first, second) if value >= 0]
        if located and any(value < ctx.short for value in positions):
            seen.add("shortened")
        if not detail.cand_valid[pattern]:
            continue
        grid_positions = {value - ctx.offset for value in positions}
        if grid_positions & flips:
            seen.add("on_flipped_lrp")
        if s1 != 0 and len(positions) == 2:
            seen.add("single_even" if second == tab.n - 1 else "pair")
        sets.append(frozenset(flips ^ grid_positions))
    if len(set(sets)) < len(sets):
        seen.add("same_codeword")
    if not sets:
        seen.add("no_codeword")
    live = np.arange(ctx.width) + ctx.offset >= ctx.short
    mags = np.sort(np.abs(rp[live]))
    if len(mags) > 4 and mags[3] == mags[4]:
        seen.add("tied_lrp")
    if np.all(np.abs(rp[live]) == engine.SOFT_MAX) and np.all(np.abs(w_out[live]) == 31):
        seen.add("saturated")
    for name in seen:
        counts[(name, axis)] = counts.get((name, axis), 0) + 1


def t2_line_cases(r_grid, cfg, counts, half_iterations):
    """Runs one block through its half-iterations and counts the t = 2 line cases."""
    r = grid.format_input(np.asarray(r_grid)[None], cfg)
    w = None
    for stage in range(1, half_iterations + 1):
        contexts = grid.stage_contexts(cfg, stage)
        r_lines = grid.to_lines(r, stage)[0]
        w_lines = np.zeros_like(r_lines) if w is None else grid.to_lines(w, stage)[0]
        out_w, _, details = engine.decode_lines(list(r_lines), list(w_lines), contexts,
                                                detail=True)
        axis = "row" if grid.stage_is_row(stage) else "column"
        for ctx, detail, line_w in zip(contexts, details, out_w):
            if detail is not None and code_t(ctx.code) == 2:
                classify_t2_line(ctx, detail, detail.rp, line_w, counts, axis)
        w, _ = decoder.half_iteration(r, w, cfg, stage)


def check_t2_lines(counts, required):
    """Every required case must be reached on the axes named, else the case is too weak."""
    missing = []
    for name, axes in required.items():
        for axis in axes:
            if counts.get((name, axis), 0) == 0:
                missing.append(f"{name} ({axis})")
    report = ", ".join(f"{name}/{axis} {count}" for (name, axis), count in sorted(counts.items()))
    print(f"t = 2 line cases: {report}")
    if missing:
        raise SystemExit("t = 2 line cases not reached: " + ", ".join(missing))


def t2_config(trace, entry, rng, hi_range=None):
    """Configuration of one entry [row, col, s2, s1] of a t = 2 case, "max" for k - 1."""
    row, col, s2, s1 = entry
    s2 = code_k(row) - 1 if s2 == "max" else s2
    s1 = code_k(col) - 1 if s1 == "max" else s1
    hi = random_hi(rng, **hi_range) if hi_range else HI_RESET
    return BlockConfig(row_code=row, col_code=col, row_short=s2, col_short=s1,
                       patterns=int(rng.choice([4, 8, 16])), rule=int(rng.integers(0, 2)), hi=hi,
                       n_max=trace.build.n_max)


def send_t2_blocks(trace, spec, rng, start):
    """Back-to-back blocks over every t = 2 code of the build, mixed t in a block,
    changes between t = 1 and t = 2 codes and the most shortening, then low-SNR
    and saturating t = 2 blocks, one commit before each block. Every line of a
    t = 2 code is followed through the half-iterations, and the case fails
    unless rows and columns reach every line case that it requires."""
    snrs = spec["snr_db"]
    plan = [(t2_config(trace, entry, rng, spec["hi"]), snrs[index % len(snrs)])
            for index, entry in enumerate(spec["blocks"])]
    for group in spec["groups"]:
        for _ in range(group["blocks"]):
            cfg = t2_config(trace, group["codes"], rng)
            cfg = cfg.with_(patterns=group.get("patterns", cfg.patterns),
                            rule=group.get("rule", cfg.rule))
            if "hi" in group:
                cfg = cfg.with_(hi=tuple(tuple(values) for values in group["hi"]))
            plan.append((cfg, group["snr_db"]))
    counts = {}
    trace.t2_run = []
    for cfg, snr in plan:
        setup = trace.writes_from(start - 30, trace.config_writes(cfg) + [(CTRL, COMMIT)])
        if setup > start:
            raise SystemExit("register writes do not fit in one block time")
        trace.t2_run.append((start, cfg))
        start = trace.block(start, cfg, snr_ebn0(cfg, snr))
        t2_line_cases(trace.starts[trace.t2_run[-1][0]][1], cfg, counts, HALF_ITERATIONS)
    check_t2_lines(counts, spec["required"])
    return start


def send_t2_errors(trace, spec, rng, start):
    """Aborts of t = 2 blocks, each followed directly by a good block of another
    code whose code is written and committed while the cut block runs, then
    frames of one t = 2 configuration back to back, one of them cut."""
    ebn0 = spec["ebn0_db"]
    trace.t2_aborts = 0
    for entry, good, sent, mode in spec["aborts"]:
        cut = t2_config(trace, entry, rng)
        follow = t2_config(trace, good, rng)
        setup = trace.writes_from(start - 30, trace.config_writes(cut) + [(CTRL, COMMIT)])
        if setup > start:
            raise SystemExit("register writes do not fit in one block time")
        at = start + sent + (mode == "gap")
        setup = trace.writes_from(start + 2, [(CODE, code_word(follow)),
                                              (DECODE, decode_word(follow))])
        if setup > at - 2:
            raise SystemExit("abort case writes do not fit")
        trace.apb_write(at - 2, CTRL, COMMIT)
        trace.block(start, cut, ebn0, sent=sent)
        start = trace.block(at, follow, ebn0) + 40
        trace.t2_aborts += 1

    over = t2_config(trace, spec["overrun"]["codes"], rng)
    setup = trace.writes_from(start - 30, trace.config_writes(over) + [(CTRL, COMMIT)])
    if setup > start:
        raise SystemExit("register writes do not fit in one block time")
    starts = [start + over.block_time * index for index in range(spec["overrun"]["blocks"])]
    for block_start in starts:
        trace.block(block_start, over, ebn0)
    pushes = pushes_of(trace, over.frame_beats, starts)
    target = spec["overrun"]["target_beat"]
    trace.stall(pushes[target - 64], pushes[target])
    trace.t2_cut = (starts[target // over.frame_beats], target % over.frame_beats)
    return starts[-1] + over.block_time + 40


def send_t2_runs(trace, spec, cycle):
    """Back-to-back encoder blocks with the sink ready and the source always
    valid, so the second block's input waits through the first one's column
    parity rows. Their register writes take the first free APB cycles."""
    for values in spec["runs"]:
        run = enc_setting(values)
        while not (trace.free(cycle) and trace.free(cycle + 2)):
            cycle += 1
        cycle = trace.writes_from(cycle, [(ENC_CODE, encoder.setting_word(run)),
                                          (CTRL, ENC_COMMIT)]) + 12
        window = 2 * run.block_time + ENC_SETTLE
        trace.enc_block(cycle, run, accept=cycle if prompt_start(run) else None, steady=True,
                        parity_window=True)
        trace.enc_block(cycle, run, window=window, steady=True, joined=True)
        cycle += window
    return cycle


def send_t2_loops(trace, spec, cycle):
    """Encoder blocks of t = 2 and mixed settings, each looped into the decoder."""
    trace.loop_clean = {}
    for values, snr in spec["loops"]:
        setting = enc_setting(values)
        cfg = decoder_config(setting)
        setup = trace.writes_from(cycle, trace.config_writes(cfg) + [
            (CTRL, COMMIT), (ENC_CODE, encoder.setting_word(setting)), (CTRL, ENC_COMMIT)])
        at = setup + 4
        index = trace.enc_block(at, setting, accept=at if prompt_start(setting) else None,
                                loop=True, steady=True)
        loop_start = at + setting.block_time + ENC_SETTLE
        trace.loop_clean[loop_start] = snr is None
        cycle = trace.loop_block(loop_start, cfg, index, None if snr is None else snr_ebn0(cfg, snr))
    return cycle


def case_t2(trace, spec, rng):
    """The double-error-correcting codes at the link top in one run, so that the
    cases share one natural latency: back-to-back blocks of every t = 2 code,
    aborts and an overrun of t = 2 blocks, and the encoder at t = 2 settings,
    whose back-to-back blocks run alongside the decoder blocks."""
    opening_end = opening(trace)
    start = send_t2_blocks(trace, spec, rng, opening_end + 60)
    start = send_t2_errors(trace, spec, rng, start + 40)
    cycle = max(start, send_t2_runs(trace, spec, opening_end))
    return send_t2_loops(trace, spec, cycle)


def parity_window_beats(setting):
    """Grid beats of a block that fall in its column parity rows."""
    rows = np.arange(setting.block_time) // setting.br + grid.row_offset(setting)
    return rows >= setting.k1


def check_t2(trace, result):
    configs = [cfg for _, cfg in trace.t2_run]
    t2 = trace.build.codes_t2
    rows = {cfg.row_code for cfg in configs}
    cols = {cfg.col_code for cfg in configs}
    if not set(t2) <= rows or not set(t2) <= cols:
        raise SystemExit("a t = 2 code of the build is missing as row or column code")
    kinds = [(code_t(cfg.row_code), code_t(cfg.col_code)) for cfg in configs]
    if (1, 2) not in kinds or (2, 1) not in kinds:
        raise SystemExit("mixed t in one block is missing in one direction")
    moves = set(zip(kinds, kinds[1:]))
    if ((1, 1), (2, 2)) not in moves or ((2, 2), (1, 1)) not in moves:
        raise SystemExit("no change between a t = 1 block and a t = 2 block in both directions")
    for code_index in t2:
        shorts = {cfg.s2 for cfg in configs if cfg.row_code == code_index}
        shorts |= {cfg.s1 for cfg in configs if cfg.col_code == code_index}
        if code_k(code_index) - 1 not in shorts:
            raise SystemExit(f"code {code_index} never runs at its most shortening")
    for (a, cfg), (b, _) in zip(trace.t2_run, trace.t2_run[1:]):
        if b - a != cfg.block_time:
            raise SystemExit(f"blocks at {a} and {b} are not back to back")
    run = {start for start, _ in trace.t2_run}
    for frame in result.frames:
        if frame.block.start not in run and frame.block.start not in trace.loops:
            continue
        if frame.cut or frame.first != frame.block.start + trace.build.l_link:
            raise SystemExit(f"frame of block {frame.block.seq} is not released at t0 + L_LINK")
        if frame.cycles != list(range(frame.first, frame.first + frame.beats)):
            raise SystemExit(f"frame of block {frame.block.seq} has a gap")
    corrected = sum(1 for start in run if result.decoded[start].corrected > 0)
    if corrected < len(run) // 2:
        raise SystemExit(f"only {corrected} of {len(run)} blocks have corrections")

    cuts = {(frame.block.start, frame.kept) for frame in result.frames if frame.cut}
    if cuts != {trace.t2_cut}:
        raise SystemExit(f"overrun {trace.t2_cut} not met by the model: {sorted(cuts)}")
    if result.counters[ABORTS] != trace.t2_aborts:
        raise SystemExit("the planned aborts are not all counted")
    if not any(beat[6] for beat in result.enc_beats):
        raise SystemExit("no column parity row is checked for a held input")
    for start in sorted(trace.loops):
        block = result.decoded.get(start)
        if block is None:
            raise SystemExit(f"loopback block at {start} gave no frame")
        info = result.enc_model.blocks[trace.loops[start][0]].info
        if trace.loop_clean[start] and (block.corrected or not block.passed
                                        or not (block.info.reshape(-1) == info).all()):
            raise SystemExit(f"noise-free loopback block at {start} is not decoded clean")


def header_matches(a, b):
    return comb_model.header(a) == comb_model.header(b)


CASES = {"b2b": case_b2b, "backpressure": case_backpressure, "abort": case_abort,
         "sob_storm": case_sob_storm, "commit_race": case_commit_race, "reset": case_reset,
         "mixed": case_mixed, "const_delay": case_const_delay, "enc_loop": case_enc_loop,
         "enc_dr14": case_enc_dr14, "reset_traffic": case_reset_traffic,
         "saturation": case_saturation, "enc_gaps": case_enc_gaps,
         "abort_first_out": case_abort_first_out}
CHECKS = {"backpressure": check_backpressure, "mixed": check_mixed,
          "const_delay": check_const_delay, "enc_loop": check_enc_loop,
          "enc_dr14": check_enc_dr14, "reset_traffic": check_reset_traffic,
          "abort_first_out": check_abort_first_out}
CASES["soft"] = case_soft
CHECKS["soft"] = check_soft
CASES["t2"] = case_t2
CHECKS["t2"] = check_t2
CASES.update({"comb_rules": case_comb_rules, "comb_exhaust": case_comb_exhaust,
              "comb_miss": case_comb_miss, "comb_abort": case_comb_abort,
              "comb_release": case_comb_release, "comb_overrun": case_comb_overrun,
              "comb_reset": case_comb_reset, "comb_again": case_comb_again,
              "comb_saturation": case_comb_saturation, "comb_shortening": case_comb_shortening,
              "comb_mixed": case_comb_mixed})
CHECKS.update({kind: check_comb for kind in CASES if kind.startswith("comb_")})
CHECKS.update({"comb_overrun": check_comb_overrun, "comb_again": check_comb_again,
               "comb_mixed": check_comb_mixed,
               "comb_saturation": check_comb_saturation})


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write(trace, result, folder, name):
    folder.mkdir(parents=True, exist_ok=True)
    rng = trace.rng
    with open(folder / f"{name}.stim", "w") as out:
        for cycle in range(trace.length):
            valid = trace.valid.get(cycle, 0)
            if valid:
                # the request bits of a beat that starts no block must be ignored
                request = trace.request.get(cycle, 0) if trace.sob[cycle] else \
                    int(rng.integers(0, 32))
                user = request << 65 | trace.tag[cycle] << 1 | trace.sob[cycle]
                data = trace.data[cycle]
            else:
                user = int(rng.integers(0, 1 << 63)) << 7 | int(rng.integers(0, 1 << 7))
                data = int(rng.integers(0, 1 << 62)) << 98 | int(rng.integers(0, 1 << 62))
            op, addr, wdata, rdata, mask = trace.apb.get(cycle, (0, 0, 0, 0, 0))
            fields = [f"{trace.rst.get(cycle, 1):x}", f"{valid:x}", f"{user:018x}",
                      f"{data:040x}", f"{trace.ready.get(cycle, 1):x}", f"{op:x}",
                      f"{addr:03x}", f"{wdata:08x}", f"{rdata:08x}", f"{mask:08x}",
                      f"{trace.irq.get(cycle, 0):x}", f"{int(cycle not in trace.code_stalls):x}",
                      f"{int(cycle in trace.loop):x}", f"{trace.loop.get(cycle, 0):040x}"]
            out.write(" ".join(fields) + "\n")
    with open(folder / f"{name}.exp", "w") as out:
        for cycle, data, last, user, soft in result.transfers:
            out.write(f"{cycle:x} {data:08x} {last:x} {user:026x} {soft:056x}\n")
    with open(folder / f"{name}.enc", "w") as out:
        for item in trace.enc_items:
            accept = 0xFFFFFFFF if item["accept"] is None else item["accept"]
            out.write(f"{item['not_before']:x} {int(item['sob']):x} {item['data']:08x} "
                      f"{accept:08x}\n")
    with open(folder / f"{name}.encexp", "w") as out:
        for data, first, last, loop, follow, word, parity in result.enc_beats:
            out.write(f"{data:08x} {first:x} {last:x} {loop:x} {follow:x} {word:08x} {parity:x}\n")


def build(name, spec, size=LINK):
    rng = channel.generator(spec["seed"])
    trace = Trace(rng, size)
    kind = spec.get("case", name)
    end = CASES[kind](trace, spec, rng)
    trace.grow(end)
    stated = spec.get("natural_latency")
    if stated is not None and trace.build.l_link != stated:
        raise SystemExit(f"the model's L_LINK at N_MAX = {trace.build.n_max} is "
                         f"{trace.build.l_link}, the specification states {stated}")
    result = solve(trace)
    if kind in CHECKS:
        CHECKS[kind](trace, result)
    last_due = max((block.due for block in [f.block for f in result.frames]), default=0)
    final = closing_reads(trace, result, max(end, last_due + 70))
    trace.grow(final)
    # the closing reads must not move any frame, so solve once more and compare
    again = solve(trace)
    if again.transfers != result.transfers:
        raise SystemExit("closing reads changed the expected frames")
    for cycle, addr in trace.comb_reads.items():
        trace.apb[cycle] = (2, addr, 0, again.comb_values[cycle], 0xFFFFFFFF)
    return trace, again


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n-max", type=int, default=LINK.n_max, help="N_MAX of the link top")
    parser.add_argument("--cases", help="case file, cases/link.json or cases/link_n<N_MAX>.json")
    parser.add_argument("--out", required=True, help="folder of the case files")
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    args = parser.parse_args()

    size = LinkBuild(args.n_max)
    suffix = "" if size == LINK else f"_n{size.n_max}"
    cases = args.cases or str(Path(__file__).parent / "cases" / f"link{suffix}.json")
    specs = json.loads(Path(cases).read_text())
    for name in args.names or list(specs):
        trace, result = build(name, specs[name], size)
        write(trace, result, Path(args.out), name)
        passed = sum(int(r.passed) for r in result.decoded.values())
        print(f"{args.out}/{name}: {trace.length} cycles, {len(result.decoded)} complete blocks "
              f"({passed} pass), {len(result.transfers)} output beats, counters "
              + ", ".join(f"{hex(a)}={v}" for a, v in result.counters.items()))


if __name__ == "__main__":
    main()
