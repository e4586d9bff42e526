# =============================================================================
# grid.py : block grid, input beats and stage line streams
# =============================================================================
"""Block grid of the Penzance-TPC specification, section 3.

A grid is an array of 32*Bc rows by 32*Br positions holding the last rows
and positions of the n1 x n2 code array. Beat q of the input holds grid row
q // Br, positions 32*(q % Br) to 32*(q % Br) + 31.

Typical use for stimulus: ``R = code_to_grid(values, cfg)``,
``R = fill_empty(R, cfg, rng)`` (junk in the empty lanes),
``beats = input_beats(R, cfg)`` and ``pack_lanes(beats[q])`` for the
160-bit ``s_axis_tdata`` of beat q. ``stage_input(R, W, cfg, k, seq)`` gives
the beats that enter engine Ek, with their line contexts.
"""

from dataclasses import dataclass

import numpy as np

from .config import LANES, R_MAX, W_MAX, LineContext

# -----------------------------------------------------------------------------
# Shape
# -----------------------------------------------------------------------------


def shape(cfg):
    return LANES * cfg.bc, LANES * cfg.br


def row_offset(cfg):
    """Code row of grid row 0."""
    return cfg.n1 - LANES * cfg.bc


def col_offset(cfg):
    """Code position of grid position 0."""
    return cfg.n2 - LANES * cfg.br


def void_rows(cfg):
    """Grid rows that lie in the column code's shortening."""
    return np.arange(shape(cfg)[0]) + row_offset(cfg) < cfg.s1


def void_cols(cfg):
    """Grid positions that lie in the row code's shortening."""
    return np.arange(shape(cfg)[1]) + col_offset(cfg) < cfg.s2


def empty_mask(cfg):
    """True on the empty lanes of the grid (shortened rows or positions)."""
    return void_rows(cfg)[:, None] | void_cols(cfg)[None, :]


def info_mask(cfg):
    """True on grid positions that carry information bits."""
    rows = np.arange(shape(cfg)[0]) + row_offset(cfg)
    cols = np.arange(shape(cfg)[1]) + col_offset(cfg)
    return (((rows >= cfg.s1) & (rows < cfg.k1))[:, None]
            & ((cols >= cfg.s2) & (cols < cfg.k2))[None, :])


# -----------------------------------------------------------------------------
# Code array and grid
# -----------------------------------------------------------------------------

def code_to_grid(array, cfg):
    return np.asarray(array)[..., row_offset(cfg):, col_offset(cfg):]


def grid_to_code(grid, cfg, fill=0):
    grid = np.asarray(grid)
    array = np.full(grid.shape[:-2] + (cfg.n1, cfg.n2), fill, dtype=grid.dtype)
    array[..., row_offset(cfg):, col_offset(cfg):] = grid
    return array


def fill_empty(grid, cfg, rng, low=-16, high=15):
    """Copy of an R grid with random values in the empty lanes."""
    grid = np.array(grid, dtype=np.int64)
    mask = np.broadcast_to(empty_mask(cfg), grid.shape)
    grid[mask] = rng.integers(low, high + 1, size=int(mask.sum()))
    return grid


def format_input(grid, cfg):
    """R as the input formatter gives it to E1.

    -16 reads as -15 and empty lanes hold +15 whatever they carried.
    """
    grid = np.array(grid, dtype=np.int64)
    if grid.min(initial=0) < -16 or grid.max(initial=0) > 15:
        raise ValueError("R values must fit five bits")
    grid = np.maximum(grid, -R_MAX)
    grid[..., empty_mask(cfg)] = R_MAX
    return grid


# -----------------------------------------------------------------------------
# Input beats
# -----------------------------------------------------------------------------

def input_beats(grid, cfg):
    """(..., T, 32) lane values in input beat order."""
    grid = np.asarray(grid)
    return grid.reshape(grid.shape[:-2] + (cfg.block_time, LANES))


def beats_to_grid(beats, cfg):
    beats = np.asarray(beats)
    return beats.reshape(beats.shape[:-2] + shape(cfg))


def pack_lanes(lanes, width=5):
    """Integer of 32 two's complement lanes, lane i in bits width*i upward."""
    value = 0
    mask = (1 << width) - 1
    for i, lane in enumerate(np.asarray(lanes).tolist()):
        value |= (int(lane) & mask) << (width * i)
    return value


def unpack_lanes(value, width=5, lanes=LANES):
    mask = (1 << width) - 1
    sign = 1 << (width - 1)
    out = []
    for i in range(lanes):
        field = (value >> (width * i)) & mask
        out.append(field - (1 << width) if field & sign else field)
    return np.array(out, dtype=np.int64)


def pack_bits(bits):
    """Integer of 32 decision bits, lane i in bit i."""
    return int(sum(int(b) << i for i, b in enumerate(np.asarray(bits).tolist())))


# -----------------------------------------------------------------------------
# Stage lines
# -----------------------------------------------------------------------------

def stage_is_row(stage):
    """Engines E1, E3, E5 and E7 decode rows, the others columns."""
    return stage % 2 == 1


def to_lines(grid, stage):
    """Lines of the stage's axis, (..., lines, 32*B)."""
    grid = np.asarray(grid)
    return grid if stage_is_row(stage) else np.swapaxes(grid, -1, -2)


def from_lines(lines, stage):
    return to_lines(lines, stage)


def stage_contexts(cfg, stage, seq=0):
    """LineContext of every line that enters engine E``stage`` (1 to 8)."""
    alpha, beta, gamma = cfg.hi[stage - 1]
    if stage_is_row(stage):
        code, short, width, void = cfg.row_code, cfg.s2, cfg.br, void_rows(cfg)
    else:
        code, short, width, void = cfg.col_code, cfg.s1, cfg.bc, void_cols(cfg)
    contexts = {}
    for flag in (False, True):
        contexts[flag] = LineContext(code=code, short=short, beats=width, void=flag,
                                     patterns=cfg.patterns, rule=cfg.rule, alpha=alpha,
                                     beta=beta, gamma=gamma, seq=seq)
    return [contexts[bool(flag)] for flag in void]


@dataclass
class StageBeats:
    """Beats that enter (or leave) one engine for one block, in order."""

    r: np.ndarray        # (T, 32)
    w: np.ndarray        # (T, 32)
    sol: np.ndarray      # (T,) bool
    eol: np.ndarray      # (T,) bool
    beat: np.ndarray     # (T,) beat index in the line
    line: np.ndarray     # (T,) line index
    contexts: list       # LineContext of every line


def stage_input(r_grid, w_grid, cfg, stage, seq=0):
    """Engine E``stage`` input beats of one block.

    ``w_grid`` is the previous engine's W on the grid, or None for E1.
    """
    r_lines = to_lines(r_grid, stage)
    w_lines = np.zeros_like(r_lines) if w_grid is None else to_lines(w_grid, stage)
    count, width = r_lines.shape
    b = width // LANES
    index = np.arange(count * b)
    return StageBeats(r=r_lines.reshape(-1, LANES), w=w_lines.reshape(-1, LANES),
                      sol=index % b == 0, eol=index % b == b - 1, beat=index % b,
                      line=index // b, contexts=stage_contexts(cfg, stage, seq))
