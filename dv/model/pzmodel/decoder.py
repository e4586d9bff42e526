# =============================================================================
# decoder.py : link-build decode and output stage
# =============================================================================
"""Four iterations of the link build and its output stage.

``decode_block(r_grid, cfg, tag)`` takes the R grid of one block as the
source sends it (empty lanes may hold anything) and returns a
``BlockResult``: the final decisions, pass flag, corrected-bit count, status
word, E8's soft values and the frame beats (``tdata``, ``tlast``, ``tuser``,
``tsoft``) of the Penzance-TPC interface, section 2.2. The first beat's
``tuser`` carries the iterations run in bits 100 to 97, which the link build
gives as 4. With ``stages=True`` it also keeps the W and D grids that leave
every engine.

``decode_blocks(r_grids, cfg)`` decodes a stack of blocks of one
configuration at once and returns the final decision grids, and with
``soft=True`` E8's soft grids as well.
"""

from dataclasses import dataclass, field

import numpy as np

from . import code, engine, grid
from .config import HALF_ITERATIONS, LANES, LINK_ITER, W_MAX
from .engine import SOFT_MAX

CORRECTED_SHIFT = 1
CORRECTED_BITS = 17
CFG_INDEX_SHIFT = 24
TAG_SHIFT = 32
TRUNCATED_BIT = 96
ITERATIONS_SHIFT = 97
ITERATIONS_BITS = 4
SOFT_BITS = 7


@dataclass
class FrameBeat:
    data: int
    last: bool
    user: int
    soft: int = 0


@dataclass
class BlockResult:
    decisions: np.ndarray          # final D on the grid
    passed: bool
    corrected: int
    status: int
    info: np.ndarray               # decoded information bits
    beats: list                    # FrameBeat of the frame
    soft: np.ndarray = None        # E8 soft value of each information bit
    stages: list = field(default_factory=list)  # (W grid, D grid) of E1 to E8
    iterations: int = LINK_ITER    # iterations run, tuser[100:97]
    checks: tuple = ()             # iterations i < I whose stopping check passed


# -----------------------------------------------------------------------------
# Half-iterations
# -----------------------------------------------------------------------------

def half_iteration(r_grids, w_grids, cfg, stage, soft=False):
    """W and D grids leaving engine E``stage`` for a stack of blocks, and the
    soft grids with ``soft``."""
    r_lines = grid.to_lines(r_grids, stage)
    w_lines = np.zeros_like(r_lines) if w_grids is None else grid.to_lines(w_grids, stage)
    blocks, count, width = r_lines.shape
    contexts = grid.stage_contexts(cfg, stage)
    void = np.array([context.void for context in contexts])
    out_w = np.full(r_lines.shape, W_MAX, dtype=np.int64)
    out_d = np.zeros(r_lines.shape, dtype=np.uint8)
    out_soft = np.full(r_lines.shape, SOFT_MAX, dtype=np.int64)
    live = np.nonzero(~void)[0]
    if len(live):
        context = contexts[live[0]]
        lines_w, lines_d, lines_soft = engine.decode_lines(
            r_lines[:, live].reshape(-1, width), w_lines[:, live].reshape(-1, width), context,
            soft=True)
        out_w[:, live] = lines_w.reshape(blocks, len(live), width)
        out_d[:, live] = lines_d.reshape(blocks, len(live), width)
        out_soft[:, live] = lines_soft.reshape(blocks, len(live), width)
    grids = (grid.from_lines(out_w, stage), grid.from_lines(out_d, stage))
    return grids + (grid.from_lines(out_soft, stage),) if soft else grids


def decode_blocks(r_grids, cfg, stages=False, soft=False):
    """Final decision grids of a stack of R grids, (N, rows, cols).

    Returns D, then E8's soft grids with ``soft``, then [(W, D) per engine]
    with ``stages``.
    """
    r = grid.format_input(r_grids, cfg)
    w = None
    kept = []
    for stage in range(1, HALF_ITERATIONS + 1):
        w, d, *values = half_iteration(r, w, cfg, stage, soft=stage == HALF_ITERATIONS)
        if stages:
            kept.append((w, d))
    if not soft and not stages:
        return d
    return (d,) + tuple(values if soft else ()) + ((kept,) if stages else ())


def last_stage(r_grid, cfg):
    """E8 of one block: decision, soft value and source of F (SOURCE_* of the
    engine) on the grid."""
    r = grid.format_input(r_grid, cfg)
    _, kept = decode_blocks(np.asarray(r_grid)[None], cfg, stages=True)
    stage = HALF_ITERATIONS
    r_lines = grid.to_lines(r, stage)
    w_lines = grid.to_lines(kept[stage - 2][0][0], stage)
    out_w, out_d, out_soft, details = engine.decode_lines(
        list(r_lines), list(w_lines), grid.stage_contexts(cfg, stage), detail=True, soft=True)
    source = np.full(r_lines.shape, engine.SOURCE_SHORT, dtype=np.int64)
    for line, detail in enumerate(details):
        if detail is not None:
            source[line] = detail.source
    return (grid.from_lines(np.array(out_d), stage), grid.from_lines(np.array(out_soft), stage),
            grid.from_lines(source, stage))


# -----------------------------------------------------------------------------
# Output stage
# -----------------------------------------------------------------------------

def final_check(d_grid, cfg):
    """Pass flag of the final decisions, shortened positions as zero."""
    return bool(code.product_check(grid.grid_to_code(d_grid, cfg), cfg))


def corrected_bits(d_grid, r_grid, cfg):
    """Unshortened grid positions whose decision differs from the sign of R."""
    r = grid.format_input(r_grid, cfg)
    differs = (np.asarray(d_grid) != 0) != (r < 0)
    return int(np.count_nonzero(differs & ~grid.empty_mask(cfg)))


def status_word(passed, corrected, cfg_index):
    return (int(passed) | (corrected & ((1 << CORRECTED_BITS) - 1)) << CORRECTED_SHIFT
            | (cfg_index & 0xFF) << CFG_INDEX_SHIFT)


def pack_frame(info_bits):
    """32-bit beats of information bits in row-major order, bit 0 first."""
    bits = np.asarray(info_bits, dtype=np.uint8).reshape(-1)
    padded = np.zeros(-(-len(bits) // LANES) * LANES, dtype=np.uint64)
    padded[: len(bits)] = bits
    weights = np.uint64(1) << np.arange(LANES, dtype=np.uint64)
    return [int(value) for value in (padded.reshape(-1, LANES) * weights).sum(axis=1)]


def pack_soft(soft_values):
    """224-bit soft sidebands of a frame's beats, zero past the last bit."""
    values = np.asarray(soft_values, dtype=np.int64).reshape(-1)
    padded = np.zeros(-(-len(values) // LANES) * LANES, dtype=np.int64)
    padded[: len(values)] = values
    fields = padded & ((1 << SOFT_BITS) - 1)
    return [sum(field << (SOFT_BITS * lane) for lane, field in enumerate(beat))
            for beat in fields.reshape(-1, LANES).tolist()]


def first_user(status, tag, iterations=LINK_ITER):
    """``tuser`` of a frame's first beat."""
    return (status | (tag & ((1 << 64) - 1)) << TAG_SHIFT
            | (iterations & ((1 << ITERATIONS_BITS) - 1)) << ITERATIONS_SHIFT)


def frame(info_bits, status, tag, soft_values=None, iterations=LINK_ITER):
    words = pack_frame(info_bits)
    soft_words = [0] * len(words) if soft_values is None else pack_soft(soft_values)
    beats = []
    for index, (data, soft) in enumerate(zip(words, soft_words)):
        user = first_user(status, tag, iterations) if index == 0 else 0
        beats.append(FrameBeat(data=data, last=index == len(words) - 1, user=user, soft=soft))
    return beats


def decode_block(r_grid, cfg, tag=0, stages=False):
    d, soft, kept = decode_blocks(np.asarray(r_grid)[None], cfg, stages=True, soft=True)
    d, soft = d[0], soft[0]
    passed = final_check(d, cfg)
    corrected = corrected_bits(d, r_grid, cfg)
    status = status_word(passed, corrected, cfg.cfg_index)
    info = code.info_bits(grid.grid_to_code(d, cfg), cfg)
    info_soft = code.info_bits(grid.grid_to_code(soft, cfg, fill=SOFT_MAX), cfg)
    return BlockResult(decisions=d, passed=passed, corrected=corrected, status=status, info=info,
                       beats=frame(info, status, tag, info_soft), soft=info_soft,
                       stages=[(w[0], dd[0]) for w, dd in kept] if stages else [])
