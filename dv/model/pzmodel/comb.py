# =============================================================================
# comb.py : soft-combining buffers, outcomes and rules
# =============================================================================
"""Soft combining of the Penzance-TPC specification, section 16, for both
builds.

Values and fields:

* ``combine(r_b, r_in, rule)`` gives R_c value by value under ``COMB_SUM``
  or ``COMB_MEAN``, on formatter values (-15..15, empty lanes +15).
* ``Request.from_bits(value)`` reads ``s_axis_tuser[69:65]`` given as a
  5-bit value (keep in bit 0, combine in bit 1, index in bits 4:2), and
  ``Request(keep, combine, index).bits`` builds it.
* ``status_fields(outcome, kept, index)`` gives status word bits 23:18.

``Store(nb)`` is the buffer state of ``pz_comb``. Each method is one event
and acts at the end of its cycle, so the caller runs the reads of a cycle
(``decide``, ``free_index``) before its changes.

``run_link(blocks, grids, ...)`` and ``run_terminal(blocks, grids, ...)``
run a whole trace. ``blocks`` are the blocks of ``timing.frame_input`` or
``terminal.Terminal.blocks`` of one reset segment (a reset frees every
buffer, so each segment is a run of its own), with their ``request``.
``grids`` holds the R grid each block sent, in the same order (None for an
aborted block). ``releases`` holds (cycle, mask) of COMB_RELEASE writes,
the cycle being that of the write's access phase and the mask the written
bits with strobes applied. ``ready`` is the ``m_axis_tready`` trace. The
result is a ``Session``:

* ``entries``: one ``Entry`` per block, with the outcome, the buffer read,
  the R decoded with (``r_used``), the buffer taken, the pass flag, the
  status word (``status``) and the frame beats (``result.beats``, status
  fields included), and the cycles of its events;
* ``output``: the ``timing.Output`` of the release buffer and FIFO;
* ``misses``: (cycle, seq) of every COMB_MISSES count and IRQ_STATUS[9];
* ``not_kept``: (cycle, seq) of every NOT_KEPT count and IRQ_STATUS[10],
  at the last cycle of the check window;
* ``held_at(cycle)``: COMB_HELD at the end of ``cycle``, which a read with
  its setup phase in the next cycle returns;
* ``races``: takes whose choice depends on where a final check falls in
  its window. A test must leave this list empty.

The final check of a block completes in one of the CHECK_LAG cycles after
its last beat of the last half-iteration. The model applies it in the last
of them and reports a race where the first would give another result.
"""

from collections import defaultdict
from dataclasses import dataclass, field

import numpy as np

from . import decoder, grid, terminal, timing
from .config import COMB_MEAN, COMB_SUM, LINK_NB, R_MAX, LinkBuild

# -----------------------------------------------------------------------------
# Fields
# -----------------------------------------------------------------------------

REQUEST_SHIFT = 65
REQUEST_BITS  = 5
INDEX_BITS    = 3

OUTCOME_NONE     = 0
OUTCOME_COMBINED = 1
OUTCOME_MISSED   = 2
OUTCOME_REFUSED  = 3

OUTCOME_SHIFT    = 18
KEPT_BIT         = 20
KEPT_INDEX_SHIFT = 21

FREE    = "FREE"
FILLING = "FILLING"
HELD    = "HELD"

CHECK_LAG = 8

IRQ_COMB_MISSED = 9
IRQ_NOT_KEPT    = 10

COMB_HELD, COMB_RELEASE, COMB_MISSES, NOT_KEPT = 0x0C0, 0x0C4, 0x0C8, 0x0CC
DECODE_COMB_RULE_BIT = 5


@dataclass(frozen=True)
class Request:
    keep:    bool = False
    combine: bool = False
    index:   int = 0

    @classmethod
    def from_bits(cls, value):
        value = int(value)
        return cls(keep=bool(value & 1), combine=bool(value >> 1 & 1),
                   index=value >> 2 & ((1 << INDEX_BITS) - 1))

    @classmethod
    def from_tuser(cls, tuser):
        return cls.from_bits(int(tuser) >> REQUEST_SHIFT)

    @property
    def bits(self):
        return int(self.keep) | int(self.combine) << 1 | self.index << 2

    @property
    def tuser(self):
        """The request in its place in ``s_axis_tuser``."""
        return self.bits << REQUEST_SHIFT


def status_fields(outcome, kept, index):
    return (outcome << OUTCOME_SHIFT | int(kept) << KEPT_BIT
            | (index if kept else 0) << KEPT_INDEX_SHIFT)


def header(cfg):
    """Buffer header of a block: row code, column code, s2 and s1."""
    return (cfg.row_code, cfg.col_code, cfg.s2, cfg.s1)


# -----------------------------------------------------------------------------
# Combining rules
# -----------------------------------------------------------------------------

def combine(r_b, r_in, rule):
    """R_c of two formatter values or grids."""
    r_b = np.asarray(r_b, dtype=np.int64)
    r_in = np.asarray(r_in, dtype=np.int64)
    if min(r_b.min(initial=0), r_in.min(initial=0)) < -R_MAX or max(
            r_b.max(initial=0), r_in.max(initial=0)) > R_MAX:
        raise ValueError("combined values must lie in -15..15")
    total = r_b + r_in
    if rule == COMB_SUM:
        return np.clip(total, -R_MAX, R_MAX)
    if rule == COMB_MEAN:
        return np.sign(total) * ((np.abs(total) + 1) // 2)
    raise ValueError(f"combining rule must be 0 or 1, not {rule}")


# -----------------------------------------------------------------------------
# Buffer state
# -----------------------------------------------------------------------------

class Store:
    """NB buffers of ``pz_comb``, their headers and stored R."""

    def __init__(self, nb=LINK_NB):
        self.nb = nb
        self.reset()

    def reset(self):
        self.state = [FREE] * self.nb
        self.header = [None] * self.nb
        self.data = [None] * self.nb
        self.readers = [0] * self.nb
        self.release_pending = [False] * self.nb

    @property
    def held(self):
        return sum(1 << index for index, state in enumerate(self.state) if state == HELD)

    # Reads
    def decide(self, request, cfg):
        """Outcome of a start beat and the buffer to read, or None."""
        if not request.combine:
            return OUTCOME_NONE, None
        if request.index >= self.nb:
            return OUTCOME_REFUSED, None
        index = request.index
        if self.state[index] == HELD and self.header[index] == header(cfg):
            return OUTCOME_COMBINED, index
        return OUTCOME_MISSED, None

    def free_index(self):
        """FREE buffer of lowest index, or None."""
        return next((index for index, state in enumerate(self.state) if state == FREE), None)

    # Changes
    def begin_read(self, index):
        self.readers[index] += 1

    def end_read(self, index, completed):
        """End of a combining read: FREE when the block completed, HELD kept
        on an abort unless a release waits for the read."""
        self.readers[index] -= 1
        if completed:
            self.state[index] = FREE
            self.release_pending[index] = False

    def settle(self):
        """Releases that waited for a read which has now ended."""
        for index in range(self.nb):
            if self.release_pending[index] and not self.readers[index]:
                if self.state[index] == HELD:
                    self.state[index] = FREE
                self.release_pending[index] = False

    def fill(self, index, values):
        if self.state[index] != FREE:
            raise AssertionError(f"buffer {index} taken while {self.state[index]}")
        self.state[index] = FILLING
        self.header[index] = None
        self.data[index] = np.array(values, dtype=np.int64)

    def check(self, index, passed, cfg):
        if passed:
            self.state[index] = FREE
        else:
            self.header[index] = header(cfg)

    def report(self, index, dropped):
        """A kept block's frame starts in the release buffer."""
        if self.state[index] != FILLING or self.header[index] is None:
            raise AssertionError(f"frame of buffer {index} starts while it is {self.state[index]}")
        self.state[index] = FREE if dropped else HELD

    def release(self, mask):
        for index in range(self.nb):
            if not mask >> index & 1 or self.state[index] != HELD:
                continue
            if self.readers[index]:
                self.release_pending[index] = True
            else:
                self.state[index] = FREE


# -----------------------------------------------------------------------------
# Whole traces
# -----------------------------------------------------------------------------

@dataclass
class Entry:
    block: object
    request: Request
    r_in: np.ndarray = None
    outcome: int = OUTCOME_NONE
    read_index: int = None        # buffer combined with
    r_used: np.ndarray = None     # R the block is decoded with
    take: int = None              # first beat of the last half-iteration
    last: int = None              # last beat of the last half-iteration
    taken: bool = False
    index: int = None             # buffer taken
    passed: bool = None
    result: object = None         # BlockResult, status fields included
    status: int = None
    frame: object = None          # timing.Frame

    @property
    def seq(self):
        return self.block.seq

    @property
    def complete(self):
        return self.block.complete

    @property
    def kept(self):
        return bool(self.taken and self.passed is False)

    @property
    def check(self):
        """Cycle in which the model applies the final check."""
        return None if self.last is None else self.last + CHECK_LAG

    @property
    def frame_start(self):
        """Cycle in which the frame starts in the release buffer, due - 1."""
        return self.block.due - 1 if self.block.complete else None

    @property
    def check_window(self):
        """First and last cycle in which the final check can complete."""
        return (self.last + 1, self.last + CHECK_LAG) if self.last is not None else None


@dataclass
class Session:
    entries: list
    output: object
    misses: list = field(default_factory=list)
    not_kept: list = field(default_factory=list)
    held_history: list = field(default_factory=list)   # (cycle, mask) after each change
    races: list = field(default_factory=list)          # (cycle, taker seq, checked seq)
    store: object = None

    def held_at(self, cycle):
        mask = 0
        for when, value in self.held_history:
            if when > cycle:
                break
            mask = value
        return mask

    def entry(self, seq):
        return next(entry for entry in self.entries if entry.seq == seq)


def link_times(block):
    build = LinkBuild(block.cfg.n_max)
    take = block.start + build.last_stage_start
    return take, take + block.cfg.block_time - 1


def terminal_times(block):
    times = block.times
    return times.final, times.engine_end


def link_decode(r_used, cfg, tag):
    return decoder.decode_block(r_used, cfg, tag)


def terminal_decode(r_used, cfg, tag):
    return terminal.decode_block(r_used, cfg, tag)


def run_link(blocks, grids, releases=(), ready=None, nb=LINK_NB):
    output = timing.release(blocks, ready)
    return _run(blocks, grids, releases, output, nb, link_times, link_decode, soft=True)


def run_terminal(blocks, grids, releases=(), ready=None, nb=terminal.TERM_NB):
    output = timing.release(blocks, ready)
    return _run(blocks, grids, releases, output, nb, terminal_times, terminal_decode, soft=False)


def _run(blocks, grids, releases, output, nb, times, decode, soft):
    store = Store(nb)
    frames = {id(frame.block): frame for frame in output.frames}
    entries = []
    reads = defaultdict(list)
    changes = defaultdict(list)

    # events of every block
    for block, sent in zip(blocks, grids):
        entry = Entry(block=block, request=Request.from_bits(getattr(block, "request", 0)))
        entries.append(entry)
        if sent is not None:
            entry.r_in = grid.format_input(sent, block.cfg)
        reads[block.start].append(("start", entry))
        if block.end >= 0:
            changes[block.end].append(("end", entry))
        if block.complete:
            if sent is None:
                raise ValueError(f"block {block.seq} completed without its R grid")
            entry.take, entry.last = times(block)
            entry.frame = frames[id(block)]
            reads[entry.take].append(("take", entry))
            changes[entry.check].append(("check", entry))
            changes[entry.frame_start].append(("frame", entry))
    for cycle, mask in releases:
        changes[cycle].append(("release", mask))

    session = Session(entries=entries, output=output, store=store)
    for cycle in sorted(set(reads) | set(changes)):
        before = store.held

        # reads at the state of the previous cycle's end
        for kind, entry in reads.get(cycle, []):
            if kind == "start":
                _start(store, entry)
            else:
                _take(store, entry, cycle, session, decode, soft)

        # changes, releases first so that a read ending in this cycle is
        # still in progress for them
        order = {"release": 0, "end": 1, "check": 2, "frame": 3}
        for kind, item in sorted(changes.get(cycle, []), key=lambda pair: order[pair[0]]):
            if kind == "release":
                store.release(item)
            elif kind == "end":
                _end(store, item, cycle, session)
            elif kind == "check":
                _check(store, item, cycle, session)
            else:
                if item.kept:
                    store.report(item.index, item.frame.dropped)
        store.settle()

        if store.held != before:
            session.held_history.append((cycle, store.held))
    return session


def _start(store, entry):
    entry.outcome, entry.read_index = store.decide(entry.request, entry.block.cfg)
    entry.r_used = entry.r_in
    if entry.outcome == OUTCOME_COMBINED:
        store.begin_read(entry.read_index)
        if entry.r_in is not None:
            entry.r_used = combine(store.data[entry.read_index], entry.r_in,
                                   entry.block.cfg.comb_rule)


def _take(store, entry, cycle, session, decode, soft):
    block = entry.block
    entry.result = decode(entry.r_used, block.cfg, block.tag)
    entry.passed = entry.result.passed
    if entry.request.keep:
        index = store.free_index()

        # a passing block's check may or may not have freed its buffer by now
        for other in session.entries:
            if (other.taken and other.passed and other.last + 2 <= cycle <= other.last + CHECK_LAG
                    and (index is None or other.index < index)):
                session.races.append((cycle, block.seq, other.seq))
        if index is not None:
            entry.taken, entry.index = True, index
            store.fill(index, entry.r_used)
    kept = entry.kept
    entry.status = entry.result.status | status_fields(entry.outcome, kept, entry.index or 0)
    entry.result.status = entry.status
    soft_values = entry.result.soft if soft else None
    entry.result.beats = decoder.frame(entry.result.info, entry.status, block.tag, soft_values,
                                       entry.result.iterations)


def _end(store, entry, cycle, session):
    block = entry.block
    if entry.outcome == OUTCOME_COMBINED:
        store.end_read(entry.read_index, completed=block.complete)
    if block.complete and entry.outcome in (OUTCOME_MISSED, OUTCOME_REFUSED):
        session.misses.append((cycle, block.seq))


def _check(store, entry, cycle, session):
    if entry.taken:
        store.check(entry.index, entry.passed, entry.block.cfg)
    elif entry.request.keep and not entry.passed:
        session.not_kept.append((cycle, entry.seq))
