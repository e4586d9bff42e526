# =============================================================================
# floatmodel.py : floating-point Chase-Pyndiah decoder
# =============================================================================
"""Floating-point Chase-Pyndiah decoder with the structure of the engine.

Each half-iteration forms R' = R + alpha*W on unquantized channel values,
runs the same Chase search (four LRPs, P patterns, algebraic decoding with
the extended parity), and gives W = F*(1 - 2*Cd) - R' with F = Mc - Md or
beta, unsaturated. R is the received value at unit symbol amplitude, so beta
is in the same units. With ``normalize`` set, W is scaled to unit mean
magnitude over the transmitted positions of each block before it is
weighted, in every half-iteration. The default schedule serves the
single-error-correcting codes without normalization and was tuned for the
lowest BER at 2.75 and 3.0 dB on the (64,57) product code. ``SCHEDULE_T2``
serves the double-error-correcting codes with normalization.
``decode_blocks(y_grids, cfg, schedule)`` returns the final decision grids.
"""

from dataclasses import dataclass

import numpy as np

from . import grid
from .config import HALF_ITERATIONS, RULE_COMPETITOR
from .engine import CHUNK, chase

FULL_CONFIDENCE = 1.0e3


@dataclass(frozen=True)
class Schedule:
    alpha: tuple = (0.0, 0.25, 0.5, 0.5, 0.5, 0.5, 0.5, 0.5)
    beta: tuple = (0.85, 1.25, 1.5, 1.5, 1.5, 1.5, 1.5, 1.5)
    gamma: tuple = (2.5, 2.5, 2.5, 2.5, 2.5, 2.5, 2.5, 2.5)
    normalize: bool = False


def ramp(alpha_first, alpha_last, beta_first, beta_last):
    """Normalized schedule, alpha linear over HI1 to HI7 after HI0, beta over all."""
    alpha = np.linspace(alpha_first, alpha_last, HALF_ITERATIONS - 1)
    beta = np.linspace(beta_first, beta_last, HALF_ITERATIONS)
    return Schedule(alpha=(0.0,) + tuple(round(float(a), 6) for a in alpha),
                    beta=tuple(round(float(b), 6) for b in beta), normalize=True)


# Corners of the schedule sweep's choice for (64,51)^2 (Penzance-TPC
# specification, section 17.6)
SCHEDULE_T2 = ramp(0.15, 0.25, 0.7, 2.0)


def normalized(w, empty):
    """W over mean |W| of the transmitted positions of each block, (N, rows, cols)."""
    sent = ~empty
    scale = np.abs(w[:, sent]).mean(axis=1)
    out = w.copy()
    out[:, sent] = w[:, sent] / np.maximum(scale, 1e-12)[:, None]
    return out


def half_iteration(r_lines, w_lines, code, short, offset, patterns, rule, alpha, beta, gamma):
    rp = r_lines + alpha * w_lines
    out_w = np.empty_like(rp)
    out_d = np.empty(rp.shape, dtype=np.uint8)
    for start in range(0, len(rp), CHUNK):
        part = slice(start, start + CHUNK)
        cd, f, _ = chase(rp[part], code, offset, short, patterns, rule, beta, gamma, None)
        out_w[part] = np.where(cd, -f, f) - rp[part]
        out_d[part] = cd
    return out_w, out_d


def decode_blocks(y_grids, cfg, schedule=Schedule(), patterns=None, rule=RULE_COMPETITOR,
                  trace=None):
    """Final decision grids of a stack of received grids, (N, rows, cols).

    A list passed as ``trace`` receives the W grids that are weighted by
    alpha in each half-iteration, after normalization.
    """
    patterns = cfg.patterns if patterns is None else patterns
    y = np.array(y_grids, dtype=np.float64)
    empty = grid.empty_mask(cfg)
    y[:, empty] = FULL_CONFIDENCE
    w = np.zeros_like(y)
    for stage in range(1, HALF_ITERATIONS + 1):
        if grid.stage_is_row(stage):
            code, short, offset, void = cfg.row_code, cfg.s2, grid.col_offset(cfg), grid.void_rows(cfg)
        else:
            code, short, offset, void = cfg.col_code, cfg.s1, grid.row_offset(cfg), grid.void_cols(cfg)
        if schedule.normalize and stage > 1:
            w = normalized(w, empty)
        if trace is not None:
            trace.append(w.copy())
        r_lines = grid.to_lines(y, stage)
        w_lines = grid.to_lines(w, stage)
        blocks, count, width = r_lines.shape
        live = np.nonzero(~void)[0]
        lines_w, lines_d = half_iteration(
            r_lines[:, live].reshape(-1, width), w_lines[:, live].reshape(-1, width), code, short,
            offset, patterns, rule, schedule.alpha[stage - 1], schedule.beta[stage - 1],
            schedule.gamma[stage - 1])
        new_w = np.full(r_lines.shape, FULL_CONFIDENCE)
        new_d = np.zeros(r_lines.shape, dtype=np.uint8)
        new_w[:, live] = lines_w.reshape(blocks, len(live), width)
        new_d[:, live] = lines_d.reshape(blocks, len(live), width)
        w = grid.from_lines(new_w, stage)
        d = grid.from_lines(new_d, stage)
        w[:, empty] = FULL_CONFIDENCE
    return d
