# =============================================================================
# terminal.py : terminal build decode, pass schedule and input slots
# =============================================================================
"""Terminal build of the Penzance-TPC specification, section 13.

One engine runs the 2I passes of every block. Pass p decodes rows when p is
even and columns when it is odd, with half-iteration parameter set p, so the
link model's half-iteration serves here unchanged.

``TermConfig`` adds the iteration count to ``BlockConfig`` and gives the
block time T, the interleave K and the natural latency L_TERM, which holds
the store read lead L_COMB of soft combining like every engine start.
``n_max`` is the size of the terminal top that runs the block (256 by
default), and ``TermBuild(n_max)`` holds the latency constants of that size.
``decode_block(r, cfg, tag)`` returns the link model's ``BlockResult`` after
2I passes, with the iterations the block ran and the iterations whose
stopping check passed (section 18). A block whose configuration has
``et_enable`` set terminates after the first iteration i < I, i >= ET_MIN,
whose column pass passes the check of section 8.1, and its later passes are
bypass passes (``bypass_pass``). ``PassTimes(start, cfg)`` gives the cycles
of every pass of a block accepted at ``start``.

``Terminal`` is the input side cycle by cycle: ``step`` takes what the
source presents in a cycle (with the start beat's combining request,
``s_axis_tuser[69:65]``) and gives ``s_axis_tready``, starting, framing
and aborting blocks on the slot grid, and ``write`` applies a register write
at the end of its access cycle. Output frames come from ``release``, which
runs the link model's release buffer and 64-beat FIFO on the due cycles.
"""

from dataclasses import dataclass, field

import numpy as np

from . import code, decoder, grid, timing
from .config import (COMB_EXTRA, ENG_PIPE, HI_RESET, LANES, OUT_LATENCY, PATTERN_FIELD, W_MAX,
                     BlockConfig, LinkBuild, code_k, held_codes)

# -----------------------------------------------------------------------------
# Build constants
# -----------------------------------------------------------------------------

TERM_N_MAX     = 256
TERM_B_MAX     = TERM_N_MAX // LANES
TERM_T_MAX     = LANES * TERM_B_MAX * TERM_B_MAX
TERM_L_FMT     = 2
TERM_L_COMB    = TERM_B_MAX + COMB_EXTRA
TERM_L_ENG     = TERM_B_MAX + ENG_PIPE
TERM_L_TP      = TERM_T_MAX + 8
TERM_TP_RD_LAT = 12
TERM_TP_DEPTH  = 3072
TERM_OUT_LAT   = OUT_LATENCY[TERM_N_MAX]
TERM_P_MAX     = 65536
TERM_HI        = 16
ITERATIONS_MAX = 8
BUILD_TERM     = 2
TERM_NB        = 4

# stopping check depth from a pass's last engine output beat to its result
CHK_LAT = 3

# the pass transpose's write-to-read turnaround beyond one block time
TURNAROUND = TERM_L_ENG + 8

HI_TERM_RESET = HI_RESET + (HI_RESET[-1],) * (TERM_HI - len(HI_RESET))

# L_OUT_T of each size; the output stage is the link build's unit, so the
# leads depend on N_MAX alone
TERM_OUT_LATENCY = OUT_LATENCY


@dataclass(frozen=True)
class TermBuild:
    """Sizes and latency constants of a terminal top built at ``n_max``."""

    n_max: int = TERM_N_MAX

    def __post_init__(self):
        if TERM_OUT_LATENCY.get(self.n_max) is None:
            raise ValueError(f"no terminal build size is given for N_MAX = {self.n_max}")

    @property
    def b_max(self):
        return self.n_max // LANES

    @property
    def t_max(self):
        return LANES * self.b_max * self.b_max

    @property
    def l_comb(self):
        return self.b_max + COMB_EXTRA

    @property
    def l_eng(self):
        return self.b_max + ENG_PIPE

    @property
    def l_tp(self):
        return self.t_max + 8

    @property
    def tp_rd_lat(self):
        return self.b_max + 4

    @property
    def out_lat(self):
        return TERM_OUT_LATENCY[self.n_max]

    @property
    def p_max(self):
        return TERM_P_MAX

    def interleave(self, block_time):
        """K, the smallest count with (K - 1)*T >= L_ENG + 8."""
        return 1 + -(-(self.l_eng + 8) // block_time)

    @property
    def codes(self):
        """Code indices of either t up to N_MAX."""
        return held_codes(self.n_max)


TERM = TermBuild()


def interleave(block_time, build=TERM):
    return build.interleave(block_time)


def natural_latency(cfg):
    """L_TERM = L_FMT + L_COMB + (2I - 1)*K*T + L_ENG + L_TP + L_OUT_T."""
    build = cfg.build
    slot = cfg.interleave * cfg.block_time
    return (TERM_L_FMT + build.l_comb + (2 * cfg.iterations - 1) * slot + build.l_eng
            + build.l_tp + build.out_lat)


@dataclass(frozen=True)
class TermConfig(BlockConfig):
    hi:         tuple = field(default=HI_TERM_RESET)
    n_max:      int = TERM_N_MAX
    iterations: int = 4
    et_enable:  bool = False
    et_min:     int = 1

    def __post_init__(self):
        super().__post_init__()
        if not 0 <= self.et_min <= 15:
            raise ValueError(f"ET_MIN is a four-bit field, not {self.et_min}")
        if len(self.hi) != TERM_HI:
            raise ValueError(f"{TERM_HI} half-iteration parameter sets are needed")
        if not 1 <= self.iterations <= ITERATIONS_MAX:
            raise ValueError(f"iterations must be 1 to {ITERATIONS_MAX}, not {self.iterations}")
        if self.row_code not in self.build.codes or self.col_code not in self.build.codes:
            raise ValueError(f"codes {self.row_code} and {self.col_code} must be at most "
                             f"N_MAX = {self.n_max}")

    @property
    def build(self):
        return TermBuild(self.n_max)

    @property
    def passes(self):
        return 2 * self.iterations

    @property
    def interleave(self):
        return self.build.interleave(self.block_time)

    @property
    def natural(self):
        return natural_latency(self)

    @property
    def latency(self):
        return self.total if self.const_delay else self.natural

    @property
    def total_in_range(self):
        return self.natural <= self.total <= self.natural + self.build.p_max

    @property
    def throughput(self):
        """Soft values per cycle in steady state, 32/(2I)."""
        return LANES / self.passes


# -----------------------------------------------------------------------------
# Decode
# -----------------------------------------------------------------------------

def bypass_pass(d_grids, cfg):
    """W and D grids leaving a bypass pass.

    D is the previous pass's D and W is zero, except on empty lanes (shortened
    lanes and void lines), where W stays +31 and D 0.
    """
    empty = grid.empty_mask(cfg)
    w = np.zeros(np.shape(d_grids), dtype=np.int64)
    w[..., empty] = W_MAX
    d = np.array(d_grids, dtype=np.uint8)
    d[..., empty] = 0
    return w, d


@dataclass
class PassRun:
    """Outcome of the 2I passes of a stack of blocks."""

    w: np.ndarray
    d: np.ndarray
    iterations: np.ndarray    # iterations run, per block
    checks: list              # per block, iterations i < I whose check passed
    bypassed: list            # per block, indices of its bypass passes


def run_passes(r_grids, cfg):
    """Every pass of a stack of R grids, with the stopping rule of section 18.2.

    A bypass pass leaves R as it is, so R stays the formatted input.
    """
    r = grid.format_input(r_grids, cfg)
    count = r.shape[0]
    iterations = np.full(count, cfg.iterations, dtype=np.int64)
    terminated = np.zeros(count, dtype=bool)
    checks = [[] for _ in range(count)]
    bypassed = [[] for _ in range(count)]
    w = d = None
    for index in range(cfg.passes):
        if terminated.all():
            w, d = bypass_pass(d, cfg)
        else:
            w_next, d_next = decoder.half_iteration(r, w, cfg, index + 1)
            if terminated.any():
                w_skip, d_skip = bypass_pass(d, cfg)
                w_next[terminated] = w_skip[terminated]
                d_next[terminated] = d_skip[terminated]
            w, d = w_next, d_next
        for block in np.nonzero(terminated)[0]:
            bypassed[block].append(index)
        iteration = (index + 1) // 2
        if index % 2 == 0 or iteration >= cfg.iterations:
            continue

        # the check sees only the column passes that were decoded
        for block in np.nonzero(~terminated)[0]:
            if not decoder.final_check(d[block], cfg):
                continue
            checks[block].append(iteration)
            if cfg.et_enable and iteration >= cfg.et_min:
                terminated[block] = True
                iterations[block] = iteration
    return PassRun(w=w, d=d, iterations=iterations, checks=checks, bypassed=bypassed)


def decode_grids(r_grids, cfg):
    """W and D grids after the last pass, for a stack of R grids."""
    run = run_passes(r_grids, cfg)
    return run.w, run.d


def decode_block(r_grid, cfg, tag=0):
    run = run_passes(np.asarray(r_grid)[None], cfg)
    d = run.d[0]
    passed = decoder.final_check(d, cfg)
    corrected = decoder.corrected_bits(d, r_grid, cfg)
    status = decoder.status_word(passed, corrected, cfg.cfg_index)
    info = code.info_bits(grid.grid_to_code(d, cfg), cfg)
    iterations = int(run.iterations[0])
    return decoder.BlockResult(decisions=d, passed=passed, corrected=corrected, status=status,
                               info=info, beats=decoder.frame(info, status, tag,
                                                              iterations=iterations),
                               iterations=iterations, checks=tuple(run.checks[0]))


def bypass_passes(result, cfg):
    """Bypass passes of a decoded block, 2(I - i) when it ran i < I iterations."""
    return 2 * (cfg.iterations - result.iterations)


# -----------------------------------------------------------------------------
# Pass schedule of one block
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class PassTimes:
    start: int
    cfg: TermConfig

    @property
    def build(self):
        return self.cfg.build

    def engine(self, index):
        """First engine input cycle of pass ``index``, S_p."""
        return (self.start + TERM_L_FMT + self.build.l_comb
                + index * self.cfg.interleave * self.cfg.block_time)

    def write(self, index):
        """Transpose write start of pass ``index`` (every pass but the last)."""
        return self.engine(index) + self.build.l_eng

    def read(self, index):
        """Transpose read start of pass ``index`` (every pass but the first)."""
        return self.engine(index) - self.build.tp_rd_lat

    @property
    def final(self):
        """First engine output beat of the last pass."""
        return self.engine(self.cfg.passes - 1) + self.build.l_eng

    @property
    def out_read(self):
        return self.final + self.build.l_tp

    @property
    def natural_due(self):
        return self.out_read + self.build.out_lat

    @property
    def engine_end(self):
        """Last engine output beat of the block."""
        return self.final + self.cfg.block_time - 1

    def et_events(self, iterations):
        """Cycles in which ET_BLOCKS and ET_BYPASSES count for a block that ran
        ``iterations``: the passing result, CHK_LAT + 1 cycles after the
        terminating pass's last output beat, and the first beat of each bypass
        pass entering the engine."""
        if iterations >= self.cfg.iterations:
            return [], []
        result = (self.engine(2 * iterations - 1) + self.build.l_eng + self.cfg.block_time - 1
                  + CHK_LAT + 1)
        return [result], [self.engine(index) for index in range(2 * iterations, self.cfg.passes)]

    def bypass_span(self, iterations):
        """First and last cycle in which a block that ran ``iterations`` < I is in
        bypass, from the first beat of pass 2i entering the engine to the last
        engine output beat."""
        if iterations >= self.cfg.iterations:
            return None
        return self.engine(2 * iterations), self.engine_end


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

CTRL, CODE, DECODE, TOTAL, HI = 0x004, 0x014, 0x018, 0x01C, 0x040
COMB_HELD, COMB_RELEASE, COMB_MISSES, NOT_KEPT = 0x0C0, 0x0C4, 0x0C8, 0x0CC
ET_BLOCKS, ET_BYPASSES = 0x0D0, 0x0D4
CTRL_COMMIT = 1
ET_ENABLE_BIT = 20
ET_MIN_SHIFT = 24
RESET_DECODE = PATTERN_FIELD[16] | 4 << 8 | 1 << ET_MIN_SHIFT

# TOTAL resets to the link build's L_LINK at N_MAX = 128 in both builds
RESET_TOTAL = LinkBuild().l_link


def code_word(cfg):
    return cfg.row_code | cfg.s2 << 8 | cfg.col_code << 16 | cfg.s1 << 24


def decode_word(cfg):
    return (PATTERN_FIELD[cfg.patterns] | cfg.rule << 4 | cfg.comb_rule << 5
            | cfg.iterations << 8 | int(cfg.const_delay) << 16
            | int(cfg.et_enable) << ET_ENABLE_BIT | (cfg.et_min & 0xF) << ET_MIN_SHIFT)


def hi_word(alpha, beta, gamma):
    return alpha | beta << 8 | gamma << 16


def config_writes(cfg, total=True):
    """Register writes that set the shadow copy to ``cfg``."""
    pairs = [(CODE, code_word(cfg)), (DECODE, decode_word(cfg))]
    if total:
        pairs.append((TOTAL, cfg.total))
    pairs += [(HI + 4 * index, hi_word(*values)) for index, values in enumerate(cfg.hi)]
    return pairs


class Registers:
    """Shadow, pending and active configuration of a terminal top of ``n_max``."""

    def __init__(self, n_max=TERM_N_MAX):
        self.build = TermBuild(n_max)
        self.reset()

    def reset(self):
        self.shadow = {CODE: 0, DECODE: RESET_DECODE, TOTAL: RESET_TOTAL}
        for index, values in enumerate(HI_TERM_RESET):
            self.shadow[HI + 4 * index] = hi_word(*values)
        self.pending = None
        self.index = 0
        self.applied = 0
        self.refused = 0
        self.active = self.fields()

    def fields(self):
        code_value, decode = self.shadow[CODE], self.shadow[DECODE]
        hi = []
        for index in range(TERM_HI):
            word = self.shadow[HI + 4 * index]
            hi.append((word & 0x1F, word >> 8 & 0x3F, word >> 16 & 0x3F))
        patterns = {value: key for key, value in PATTERN_FIELD.items()}.get(decode & 3)
        return dict(row_code=code_value & 7, row_short=code_value >> 8 & 0xFF,
                    col_code=code_value >> 16 & 7, col_short=code_value >> 24 & 0xFF,
                    patterns=patterns, rule=decode >> 4 & 1, comb_rule=decode >> 5 & 1,
                    iterations=decode >> 8 & 0xF,
                    const_delay=bool(decode >> 16 & 1), total=self.shadow[TOTAL] & 0xFFFFF,
                    et_enable=bool(decode >> ET_ENABLE_BIT & 1),
                    et_min=decode >> ET_MIN_SHIFT & 0xF, hi=tuple(hi))

    def check(self, fields):
        if fields["patterns"] is None or not 1 <= fields["iterations"] <= ITERATIONS_MAX:
            return False
        if fields["et_enable"] and not 1 <= fields["et_min"] <= ITERATIONS_MAX:
            return False
        if fields["row_code"] not in self.build.codes or fields["col_code"] not in self.build.codes:
            return False
        if (fields["row_short"] > code_k(fields["row_code"]) - 1
                or fields["col_short"] > code_k(fields["col_code"]) - 1):
            return False
        return (not fields["const_delay"]
                or TermConfig(n_max=self.build.n_max, **fields).total_in_range)

    def write(self, addr, value):
        """A write at the end of its access cycle."""
        if addr == CTRL and value & CTRL_COMMIT:
            fields = self.fields()
            if self.check(fields):
                self.pending = fields
            else:
                self.refused += 1
        elif addr in self.shadow:
            self.shadow[addr] = value

    def config(self):
        return TermConfig(cfg_index=self.index, n_max=self.build.n_max, **self.active)

    def apply(self):
        self.active = self.pending
        self.pending = None
        self.index = (self.index + 1) % 256
        self.applied += 1


# -----------------------------------------------------------------------------
# Input side
# -----------------------------------------------------------------------------

@dataclass
class TermBlock(timing.Block):
    slot: int = 0             # pass-0 slot on the grid
    aborted: bool = False

    @property
    def times(self):
        return PassTimes(self.start, self.cfg)


@dataclass
class Event:
    cycle: int
    kind: str                 # start, complete, abort, discard
    block: object = None


class Terminal:
    """``s_axis`` side of the terminal build, one cycle at a time.

    ``sink`` maps a cycle to ``m_axis_tready`` (missing cycles are ready).
    It is read only up to the cycle being stepped, to find whether the
    output stage has drained for a waiting commit. ``n_max`` is the size of
    the terminal top. A new instance is out of reset.
    """

    def __init__(self, sink=None, n_max=TERM_N_MAX):
        self.sink = {} if sink is None else sink
        self.build = TermBuild(n_max)
        self.registers = Registers(n_max)
        self.segments = []
        self.events = []
        self.ready_trace = {}
        self.cycle = -1
        self.in_reset = False
        self.reset_state()
        self.rst_q = True

    def reset_state(self):
        self.registers.reset()
        self.blocks = []
        self.segments.append(self.blocks)
        self.current = None
        self.beats = 0
        self.anchor = None
        self.occupied = set()
        self.flight = []
        self.seq = 0
        self.discards = 0
        self.aborts = 0
        self.last_aborted = None
        self.rst_q = False
        self._drain = (None, None)

    # Grid
    def idle(self):
        return self.current is None and not self.flight

    def slot_free(self, slot, cfg):
        step = cfg.interleave
        return all(slot + index * step not in self.occupied for index in range(cfg.passes))

    def slot_start(self, cycle):
        """Pass-0 slot starting in ``cycle`` and free, or None."""
        if self.anchor is None:
            return None
        cfg = self.flight[0].cfg
        offset = cycle - self.anchor
        if offset % cfg.block_time:
            return None
        slot = offset // cfg.block_time
        return slot if self.slot_free(slot, cfg) else None

    def output_end(self):
        """Last cycle in which the output stage holds a block of this segment."""
        complete = [block for block in self.blocks if block.complete]
        if not complete:
            return -1
        key = (len(complete), len(self.sink))
        if self._drain[0] != key:
            horizon = complete[-1].due + complete[-1].cfg.frame_beats + 64 * len(complete) + 1
            ready = [self.sink.get(cycle, 1) for cycle in range(horizon)]
            output = timing.release(complete, ready)
            end = max(frame.block.due + frame.beats - 1 for frame in output.frames)
            end = max([end] + [cycle for cycle, *_ in output.transfers])
            self._drain = (key, end)
        return self._drain[1]

    def drained(self, cycle):
        return self.idle() and self.output_end() < cycle

    def waiting(self, cycle):
        """A valid commit waits for the drain."""
        return self.registers.pending is not None and not self.drained(cycle)

    # One cycle
    def step(self, cycle, rst_n, valid, sob, tag=0, request=0):
        """Returns ``s_axis_tready`` of ``cycle`` and applies the transfer."""
        if cycle != self.cycle + 1:
            raise ValueError(f"cycle {cycle} stepped after {self.cycle}")
        self.cycle = cycle
        if not rst_n:
            if not self.in_reset:
                self.reset_state()
            self.in_reset = True
            self.rst_q = False
            self.ready_trace[cycle] = 0
            return 0
        self.in_reset = False
        out_of_reset = self.rst_q
        self.rst_q = True
        if not out_of_reset:
            self.ready_trace[cycle] = 0
            return 0

        # A block frees the grid L_COMB cycles before its last engine output
        # beat, because the idle rule is kept on the s_axis timeline and a
        # block accepted then reaches the engine L_COMB cycles later.
        self.flight = [block for block in self.flight
                       if block.times.engine_end - self.build.l_comb >= cycle]
        if self.idle():
            self.anchor = None
            self.occupied.clear()

        if self.current is not None:
            ready = int(not (valid and sob))
            if not valid or sob:
                self.abort(cycle)
            else:
                self.beats += 1
                self.current.beats.append(cycle)
                if self.beats == self.current.cfg.block_time:
                    self.current.complete = True
                    self.current.end = cycle
                    self.events.append(Event(cycle, "complete", self.current))
                    self.current = None
            self.ready_trace[cycle] = ready
            return ready

        if self.waiting(cycle):
            ready = 0
        elif self.idle():
            ready = 1
        else:
            ready = int(self.slot_start(cycle) is not None)
        if ready and valid:
            if sob:
                self.start(cycle, tag, request)
            else:
                self.discards += 1
                self.events.append(Event(cycle, "discard"))
        self.ready_trace[cycle] = ready
        return ready

    def start(self, cycle, tag, request=0):
        if self.registers.pending is not None:
            self.registers.apply()
        cfg = self.registers.config()
        if self.idle():
            self.anchor = cycle
        slot = (cycle - self.anchor) // cfg.block_time
        block = TermBlock(seq=self.seq, start=cycle, cfg=cfg, tag=tag, beats=[cycle], slot=slot,
                          request=request)
        self.seq = (self.seq + 1) % timing.SEQ_MODULO
        for index in range(cfg.passes):
            self.occupied.add(slot + index * cfg.interleave)
        self.blocks.append(block)
        self.flight.append(block)
        self.current = block
        self.beats = 1
        self.events.append(Event(cycle, "start", block))

    def abort(self, cycle):
        block = self.current
        block.aborted = True
        block.end = cycle
        for index in range(block.cfg.passes):
            self.occupied.discard(block.slot + index * block.cfg.interleave)
        self.flight.remove(block)
        self.current = None
        self.aborts += 1
        self.last_aborted = block
        self.events.append(Event(cycle, "abort", block))

    def write(self, cycle, addr, value):
        """A register write whose access phase is ``cycle`` (after ``step``)."""
        if cycle != self.cycle:
            raise ValueError(f"write at cycle {cycle} while stepping cycle {self.cycle}")
        if self.rst_q:
            self.registers.write(addr, value)

    # Results
    @property
    def complete(self):
        return [block for block in self.blocks if block.complete]

    def release(self, horizon=None):
        """Frames of the complete blocks since the last reset."""
        complete = self.complete
        length = max([0] + list(self.sink)) + 1
        ready = [self.sink.get(cycle, 1) for cycle in range(length)]
        return timing.release(complete, ready, horizon)


def steady_source(terminal, block_times, first, length):
    """Drives ``terminal`` with an always-valid source of back-to-back blocks.

    Every block's start-of-block is held until accepted and its T beats
    follow. Returns the start cycles. Used by the unit tests.
    """
    starts = []
    cycle = 0
    pending = list(block_times)
    remaining = 0
    while cycle < length:
        if cycle < first:
            terminal.step(cycle, 1, 0, 0)
        elif remaining:
            terminal.step(cycle, 1, 1, 0)
            remaining -= 1
        elif pending:
            if terminal.step(cycle, 1, 1, 1, tag=len(starts)):
                starts.append(cycle)
                remaining = pending.pop(0) - 1
        else:
            terminal.step(cycle, 1, 0, 0)
        cycle += 1
    return starts
