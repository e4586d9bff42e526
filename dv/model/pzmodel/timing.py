# =============================================================================
# timing.py : input framing, due cycles and output FIFO
# =============================================================================
"""Cycle timing of the link build at its ports.

``frame_input(valid, sob, tags, configs, requests=...)`` frames an
``s_axis`` trace (one entry per cycle from cycle 0) into blocks, following
the Penzance-TPC interface, section 2.1. ``configs`` is one ``BlockConfig``
for every block, or a list taken in order, one per accepted start-of-block.
Each ``Block`` records its sequence number, first cycle t0, configuration,
tag, combining request (``s_axis_tuser[69:65]`` as a 5-bit value), and
whether it completed or was aborted (and in which cycle).

``release(blocks, ready)`` runs the release buffer and the 64-entry output
FIFO against an ``m_axis_tready`` trace and gives, for every complete block,
the cycle of each transferred beat and whether the frame was cut or dropped.
Beat i of a block is released at ``due + i`` with ``due = t0 + L_LINK`` of
the block's build size (or ``t0 + L_TOTAL`` in constant-delay mode), and is
cut when the FIFO already holds 64 beats at the start of that cycle, which
is the specification's rule of a release that finds 64 beats held and none
leaving one cycle earlier. ``port_beats(frame, beats)`` joins a frame's
timing with the decoder's frame beats.
"""

from dataclasses import dataclass, field

from .config import FIFO_DEPTH, L_LINK, LANES

SEQ_MODULO = 256
TRUNCATED_BIT = 96


@dataclass
class Block:
    seq: int
    start: int
    cfg: object
    tag: int
    complete: bool = False
    end: int = -1             # cycle of the last beat, or of the abort
    beats: list = field(default_factory=list)   # cycles of the accepted beats
    request: int = 0          # s_axis_tuser[69:65] of the start beat

    @property
    def due(self):
        return self.start + self.cfg.latency


@dataclass
class Framing:
    blocks: list
    discards: int
    aborts: int

    @property
    def complete(self):
        return [block for block in self.blocks if block.complete]


def frame_input(valid, sob, tags=None, configs=None, first_seq=0, requests=None):
    """Blocks of an input trace.

    ``valid`` and ``sob`` hold ``s_axis_tvalid`` and ``s_axis_tuser[0]`` per
    cycle. ``tags`` and ``requests`` hold the tag and the combining request
    per cycle (read on start beats).
    """
    from .config import BlockConfig

    configs = BlockConfig() if configs is None else configs
    fixed = not isinstance(configs, (list, tuple))
    queue = iter([] if fixed else configs)
    blocks, discards, aborts = [], 0, 0
    current = None
    seq = first_seq
    for cycle, (v, s) in enumerate(zip(valid, sob)):
        if current is not None and not v:
            current.end = cycle
            aborts += 1
            current = None
            continue
        if not v:
            continue
        if s:
            if current is not None:
                current.end = cycle
                aborts += 1
            cfg = configs if fixed else next(queue)
            tag = 0 if tags is None else int(tags[cycle])
            request = 0 if requests is None else int(requests[cycle])
            current = Block(seq=seq, start=cycle, cfg=cfg, tag=tag, beats=[cycle],
                            request=request)
            seq = (seq + 1) % SEQ_MODULO
            blocks.append(current)
            continue
        if current is None:
            discards += 1
            continue
        current.beats.append(cycle)
        if len(current.beats) == current.cfg.block_time:
            current.complete = True
            current.end = cycle
            current = None
    return Framing(blocks=blocks, discards=discards, aborts=aborts)


@dataclass
class Frame:
    block: Block
    beats: int                # beats of the full frame
    kept: int                 # beats that entered the FIFO
    cut: bool                 # cut by an overrun (kept may be 0)
    cycles: list = field(default_factory=list)  # transfer cycle of each kept beat

    @property
    def dropped(self):
        return self.cut and self.kept == 0

    @property
    def first(self):
        return self.cycles[0] if self.cycles else None


@dataclass
class Output:
    frames: list
    overruns: int
    transfers: list           # (cycle, frame index, beat index, last, truncated)


def release(blocks, ready=None, horizon=None):
    """Release buffer and output FIFO for the complete blocks.

    ``ready`` is the ``m_axis_tready`` trace per cycle (missing cycles read
    as ready). A block due before the previous block's last beat is released
    is refused, because the specification keeps frames in input order and
    apart.
    """
    blocks = sorted((block for block in blocks if block.complete), key=lambda block: block.start)
    frames = [Frame(block=block, beats=block.cfg.frame_beats, kept=0, cut=False)
              for block in blocks]
    for earlier, later in zip(frames, frames[1:]):
        if later.block.due < earlier.block.due + earlier.beats:
            raise ValueError(f"block {later.block.seq} is due before block {earlier.block.seq} ends")
    if not frames:
        return Output(frames=[], overruns=0, transfers=[])
    if horizon is None:
        horizon = frames[-1].block.due + frames[-1].beats + len(frames) * FIFO_DEPTH + (
            0 if ready is None else len(ready))

    def is_ready(cycle):
        return ready is None or cycle >= len(ready) or bool(ready[cycle])

    arrivals = {}
    for index, entry in enumerate(frames):
        for beat in range(entry.beats):
            arrivals[entry.block.due + beat] = (index, beat)
    fifo = []                 # [frame index, beat index, truncated]
    transfers = []
    overruns = 0
    cycle = frames[0].block.due
    while (arrivals or fifo) and cycle < horizon:
        arrival = arrivals.pop(cycle, None)
        if arrival is not None:
            index, beat = arrival
            entry = frames[index]
            if entry.cut:
                pass
            elif len(fifo) >= FIFO_DEPTH:
                entry.cut = True
                overruns += 1
                if beat > 0:
                    if fifo[-1][0] != index or fifo[-1][1] != beat - 1:
                        raise AssertionError("the cut block's previous beat is not the FIFO tail")
                    fifo[-1][2] = True
            else:
                fifo.append([index, beat, False])
                entry.kept += 1
        if fifo and is_ready(cycle):
            index, beat, truncated = fifo.pop(0)
            entry = frames[index]
            last = truncated or beat == entry.beats - 1
            entry.cycles.append(cycle)
            transfers.append((cycle, index, beat, last, truncated))
        cycle += 1
    return Output(frames=frames, overruns=overruns, transfers=transfers)


def port_beats(frame, beats):
    """Expected ``m_axis`` transfers of one frame.

    ``beats`` are the decoder's ``FrameBeat`` list for the block. Returns
    (cycle, tdata, tlast, tuser) for every beat that leaves, with tlast and
    the truncated bit on the last kept beat of a cut frame.
    """
    out = []
    for index, cycle in enumerate(frame.cycles):
        beat = beats[index]
        last, user = beat.last, beat.user
        if frame.cut and index == frame.kept - 1:
            last, user = True, user | 1 << TRUNCATED_BIT
        out.append((cycle, beat.data, last, user))
    return out


def due_cycle(start, cfg):
    return start + cfg.latency


def natural_latency(cfg=None):
    """L_LINK of the block's build size, the same for every configuration."""
    return L_LINK if cfg is None else cfg.natural


def block_beats(cfg):
    """Input beats of a block, T = 32*Br*Bc."""
    return LANES * cfg.br * cfg.bc
