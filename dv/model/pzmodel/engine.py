# =============================================================================
# engine.py : fixed-point half-iteration over lines
# =============================================================================
"""Half-iteration engine, bit-exact to the Penzance-TPC specification,
section 4.

``decode_lines(r, w, ctx)`` decodes lines that share one ``LineContext``:
``r`` and ``w`` are int arrays of shape (L, 32*B) on the line's grid window
(position g is code position n - 32*B + g) and the result holds W and D of
the same shape. With ``ctx`` a list of L contexts, ``r`` and ``w`` are lists
of 1-D arrays and lists come back. ``soft=True`` adds the soft value of every
position (step 11). ``detail=True`` adds the intermediate values that the
engine units produce (syndrome, LRP set, the 16 ``cand_t``, decision, F and
the source of F), as ``LineDetail``.

A bypass line (``ctx.bypass``, Penzance-TPC specification, section 18.4)
is not decoded. It takes the input decisions ``d`` of the previous pass, of the
same shape as ``r``, and gives W = 0, D = d and soft value 0, except that
shortened positions and void lines give W = +31, D = 0 and +63. Its detail
is None.

``response_beats(contexts, r, w)`` gives the expected ``eng_rsp_t`` beats
of a line stream for engine testbenches. ``decode_line_scalar`` is a plain
per-line implementation that the tests compare with the vectorised one.
"""

from collections import defaultdict
from dataclasses import dataclass

import numpy as np

from . import code as codes
from .config import (F_MAX, LANES, LRPS, PATTERNS, R_MAX, RP_MAX, RULE_COMPETITOR, W_MAX,
                     LineContext)

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

PATTERN_BITS = ((np.arange(PATTERNS)[:, None] >> np.arange(LRPS)) & 1).astype(bool)
PATTERN_ODD = PATTERN_BITS.sum(axis=1) & 1
INT_NONE = 1 << 20
CHUNK = 8192
T2_CHUNK = 1024
SOFT_MAX = 63

# Source of F at a position
SOURCE_GAP   = 0
SOURCE_BETA  = 1
SOURCE_GAMMA = 2
SOURCE_NONE  = 3
SOURCE_SHORT = 4


@dataclass
class LineDetail:
    """Intermediate values of lines that share a context (arrays over L).

    Fields of invalid candidates are zero here and do not matter. On a t = 2
    line ``cand_extra`` and ``cand_extra_pos`` hold the two correction slots
    of each pattern, (L, 16, 2), and ``s3`` is set.
    """

    rp: np.ndarray              # (L, G) R'
    y: np.ndarray               # (L, G) hard decision of R'
    s: np.ndarray               # (L,) line syndrome
    q: np.ndarray               # (L,) line parity
    lrp_pos: np.ndarray         # (L, 4) grid positions, LRP0 first
    lrp_mag: np.ndarray         # (L, 4)
    cand_valid: np.ndarray      # (L, 16)
    cand_lrp_flip: np.ndarray   # (L, 16, 4) after folding
    cand_extra: np.ndarray      # (L, 16)
    cand_extra_pos: np.ndarray  # (L, 16) grid position
    cand_metric: np.ndarray     # (L, 16)
    decision: np.ndarray        # (L,) pattern index of Cd, -1 when none is valid
    f: np.ndarray               # (L, G) reliability
    source: np.ndarray          # (L, G) SOURCE_* of F
    s3: np.ndarray = None       # (L,) line S3, t = 2 only


# -----------------------------------------------------------------------------
# Soft input
# -----------------------------------------------------------------------------

def soft_input(r, w, alpha):
    """R' = sat63(R + ((alpha*W + 8) >>> 4)), with R = -16 read as -15."""
    r = np.maximum(np.asarray(r, dtype=np.int64), -R_MAX)
    aw = (alpha * np.asarray(w, dtype=np.int64) + 8) >> 4
    return np.clip(r + aw, -RP_MAX, RP_MAX)


# -----------------------------------------------------------------------------
# Chase search and reliability, shared with the floating-point model
# -----------------------------------------------------------------------------

def chase(rp, code, offset, short, patterns, rule, beta, gamma, f_max):
    """Decision Cd, reliability F and the unit values of lines of R'.

    ``rp`` is (L, G) with grid position g at code position offset + g.
    Integer R' gives the bit-exact engine with F saturated at ``f_max``.
    Float R' with ``f_max`` None gives the floating-point model.
    """
    tab = codes.tables(code)
    if tab.t == 2:
        return _chase_t2(rp, tab, offset, short, patterns, rule, beta, gamma, f_max)
    lines, width = rp.shape
    row = np.arange(lines)
    grid_short = max(short - offset, 0)
    is_float = np.issubdtype(rp.dtype, np.floating)
    none = np.inf if is_float else INT_NONE

    # Hard decision and reliability
    if not is_float:
        rp = rp.astype(np.int32)
    y = rp < 0
    y[:, :grid_short] = False
    mag = np.abs(rp)
    h = tab.h[offset + np.arange(width)].astype(np.int32)
    s = np.bitwise_xor.reduce(np.where(y, h, 0), axis=1)
    q = np.count_nonzero(y, axis=1) & 1

    # Least reliable positions, ties to the lowest position
    if is_float:
        key = mag.copy()
        key[:, :grid_short] = np.inf
    else:
        key = mag * width + np.arange(width, dtype=np.int32)
        key[:, :grid_short] = INT_NONE
    lrp = np.empty((lines, LRPS), dtype=np.int64)
    for i in range(LRPS):
        lrp[:, i] = np.argmin(key, axis=1)
        key[row, lrp[:, i]] = none
    lrp_mag = np.take_along_axis(mag, lrp, axis=1)
    lrp_h = h[lrp]

    # Pattern syndromes
    s_t = np.repeat(s[:, None], PATTERNS, axis=1)
    for i in range(LRPS):
        s_t ^= np.where(PATTERN_BITS[None, :, i], lrp_h[:, None, i], 0)
    q_t = q[:, None] ^ PATTERN_ODD[None, :]

    # Single-error correction with the extended parity
    corrects = (s_t != 0) | (q_t == 1)
    even_reject = (s_t != 0) & (q_t == 0)
    position = np.where(s_t == 0, tab.n - 1, tab.n - 2 - tab.log[s_t])
    corr_grid = position - offset
    valid = ((np.arange(PATTERNS) < patterns)[None, :] & ~even_reject
             & ~(corrects & (corr_grid < grid_short)))

    # Candidates as flip sets against y
    lrp_flip = np.empty((lines, PATTERNS, LRPS), dtype=bool)
    on_lrp = np.zeros((lines, PATTERNS), dtype=bool)
    removes = np.zeros((lines, PATTERNS), dtype=bool)
    for i in range(LRPS):
        match = corrects & (corr_grid == lrp[:, i:i + 1])
        lrp_flip[:, :, i] = (PATTERN_BITS[None, :, i] ^ match) & valid
        on_lrp |= match
        removes |= match & PATTERN_BITS[None, :, i]
    extra = corrects & ~on_lrp & valid
    extra_pos = np.where(extra, corr_grid, 0)
    corr_mag = mag[row[:, None], np.where(corrects & valid, corr_grid, 0)]
    metric = lrp_mag @ PATTERN_BITS.T.astype(lrp_mag.dtype)
    metric = metric + np.where(corrects, np.where(removes, -corr_mag, corr_mag), 0)
    metric = np.where(valid, metric, 0)

    # Decision
    ranked = np.where(valid, metric, none)
    decision = np.argmin(ranked, axis=1)
    found = valid.any(axis=1)
    md = metric[row, decision]
    flip_d = lrp_flip[row, decision] & found[:, None]
    extra_d = extra[row, decision] & found
    pos_d = extra_pos[row, decision]
    cd = y.copy()
    for i in range(LRPS):
        cd[row, lrp[:, i]] ^= flip_d[:, i]
    cd[row, pos_d] ^= extra_d

    def reliability(mc, lines=row):
        gap = mc - md[lines]
        return gap if f_max is None else np.minimum(gap, f_max)

    f = np.full(rp.shape, beta, dtype=rp.dtype)
    source = np.full(rp.shape, SOURCE_BETA, dtype=np.int8)
    if rule == RULE_COMPETITOR:
        # LRPs
        for i in range(LRPS):
            differs = valid & (lrp_flip[:, :, i] != flip_d[:, None, i])
            mc = np.where(differs, metric, none).min(axis=1)
            f[row, lrp[:, i]] = np.where(mc < none, reliability(mc), beta)
            source[row, lrp[:, i]] = np.where(mc < none, SOURCE_GAP, SOURCE_BETA)

        # Other positions, flipped only by corrections outside the LRPs
        position_key = np.where(extra, extra_pos, width)
        order = np.lexsort((metric, position_key), axis=1)
        position_key = np.take_along_axis(position_key, order, axis=1)
        first = np.ones(order.shape, dtype=bool)
        first[:, 1:] = position_key[:, 1:] != position_key[:, :-1]
        first &= position_key < width
        lines_o, slots_o = np.nonzero(first)
        positions = position_key[lines_o, slots_o]
        mc = np.take_along_axis(metric, order, axis=1)[lines_o, slots_o]
        f[lines_o, positions] = reliability(mc, lines_o)
        source[lines_o, positions] = SOURCE_GAP

        # Correction of Cd
        differs = valid & ~(extra & (extra_pos == pos_d[:, None]))
        mc = np.where(differs, metric, none).min(axis=1)
        keep = extra_d
        f[row[keep], pos_d[keep]] = np.where(mc < none, reliability(mc), beta)[keep]
        source[row[keep], pos_d[keep]] = np.where(mc < none, SOURCE_GAP, SOURCE_BETA)[keep]
    else:
        same_set = (extra == extra_d[:, None]) & (~extra | (extra_pos == pos_d[:, None]))
        for i in range(LRPS):
            same_set &= lrp_flip[:, :, i] == flip_d[:, None, i]
        rivals = valid & ~same_set
        ranked = np.where(rivals, metric, none)
        competitor = np.argmin(ranked, axis=1)
        has = rivals.any(axis=1)
        value = reliability(ranked[row, competitor])
        flip_c = lrp_flip[row, competitor]
        extra_c = extra[row, competitor]
        pos_c = extra_pos[row, competitor]
        for i in range(LRPS):
            differs = has & (flip_c[:, i] != flip_d[:, i])
            f[row, lrp[:, i]] = np.where(differs, value, beta)
            source[row, lrp[:, i]] = np.where(differs, SOURCE_GAP, SOURCE_BETA)
        keep = has & extra_c & ~(extra_d & (pos_c == pos_d))
        f[row[keep], pos_c[keep]] = value[keep]
        source[row[keep], pos_c[keep]] = SOURCE_GAP
        keep = has & extra_d & ~(extra_c & (pos_c == pos_d))
        f[row[keep], pos_d[keep]] = value[keep]
        source[row[keep], pos_d[keep]] = SOURCE_GAP
        zero = (s == 0) & (q == 0)
        f[zero] = gamma
        source[zero] = SOURCE_GAMMA
    source[~found] = SOURCE_NONE
    source[:, :grid_short] = SOURCE_SHORT

    detail = LineDetail(rp=rp, y=y, s=s, q=q, lrp_pos=lrp, lrp_mag=lrp_mag, cand_valid=valid,
                        cand_lrp_flip=lrp_flip, cand_extra=extra, cand_extra_pos=extra_pos,
                        cand_metric=metric, decision=np.where(found, decision, -1), f=f,
                        source=source)
    return cd, f, detail


def _chase_t2(rp, tab, offset, short, patterns, rule, beta, gamma, f_max):
    """``chase`` of double-error-correcting lines.

    Candidates are held as masks over the grid window, (L, 16, G), so the
    lines are taken T2_CHUNK at a time to bound the memory.
    """
    parts = [_chase_t2_part(rp[start:start + T2_CHUNK], tab, offset, short, patterns, rule,
                            beta, gamma, f_max)
             for start in range(0, len(rp), T2_CHUNK)]
    if len(parts) == 1:
        return parts[0]
    details = [detail for _, _, detail in parts]
    joined = LineDetail(**{name: np.concatenate([getattr(d, name) for d in details])
                           for name in LineDetail.__dataclass_fields__})
    return (np.concatenate([cd for cd, _, _ in parts]),
            np.concatenate([f for _, f, _ in parts]), joined)


def _chase_t2_part(rp, tab, offset, short, patterns, rule, beta, gamma, f_max):
    lines, width = rp.shape
    row = np.arange(lines)
    grid_short = max(short - offset, 0)
    is_float = np.issubdtype(rp.dtype, np.floating)
    none = np.inf if is_float else INT_NONE

    # Hard decision and reliability
    if not is_float:
        rp = rp.astype(np.int32)
    y = rp < 0
    y[:, :grid_short] = False
    mag = np.abs(rp)
    position = offset + np.arange(width)
    s = np.bitwise_xor.reduce(np.where(y, tab.h[position], 0), axis=1)
    s3 = np.bitwise_xor.reduce(np.where(y, tab.h3[position], 0), axis=1)
    q = np.count_nonzero(y, axis=1) & 1

    # Least reliable positions, ties to the lowest position
    if is_float:
        key = mag.copy()
        key[:, :grid_short] = np.inf
    else:
        key = mag * width + np.arange(width, dtype=np.int32)
        key[:, :grid_short] = INT_NONE
    lrp = np.empty((lines, LRPS), dtype=np.int64)
    for i in range(LRPS):
        lrp[:, i] = np.argmin(key, axis=1)
        key[row, lrp[:, i]] = none
    lrp_mag = np.take_along_axis(mag, lrp, axis=1)

    # Pattern syndromes
    s_t = np.repeat(s[:, None], PATTERNS, axis=1)
    s3_t = np.repeat(s3[:, None], PATTERNS, axis=1)
    for i in range(LRPS):
        flipped = PATTERN_BITS[None, :, i]
        s_t ^= np.where(flipped, tab.h[offset + lrp[:, i]][:, None], 0)
        s3_t ^= np.where(flipped, tab.h3[offset + lrp[:, i]][:, None], 0)
    q_t = q[:, None] ^ PATTERN_ODD[None, :]

    # Case table, then the shortening and pattern count
    located, first, second = codes.locate_t2(s_t, s3_t, q_t, tab.code)
    slots = np.stack([first, second], axis=2) - offset
    used = np.stack([first, second], axis=2) >= 0
    valid = (located & (np.arange(PATTERNS) < patterns)[None, :]
             & ~(used & (slots < grid_short)).any(axis=2))
    used &= valid[:, :, None]
    slots = np.where(used, slots, 0)

    # Candidates as flip masks against y
    mask = np.zeros((lines, PATTERNS, width), dtype=bool)
    lines_p = row[:, None]
    patterns_p = np.arange(PATTERNS)[None, :]
    for i in range(LRPS):
        mask[lines_p, patterns_p, lrp[:, i:i + 1]] ^= PATTERN_BITS[None, :, i]
    for slot in range(2):
        mask[lines_p, patterns_p, slots[:, :, slot]] ^= used[:, :, slot]
    mask &= valid[:, :, None]
    metric = np.einsum("lpg,lg->lp", mask.astype(mag.dtype), mag)
    on_lrp = np.zeros(used.shape, dtype=bool)
    for i in range(LRPS):
        on_lrp |= slots == lrp[:, None, None, i]
    lrp_flip = np.stack([mask[row, :, lrp[:, i]] for i in range(LRPS)], axis=2)

    # Decision
    ranked = np.where(valid, metric, none)
    decision = np.argmin(ranked, axis=1)
    found = valid.any(axis=1)
    md = metric[row, decision]
    mask_d = mask[row, decision] & found[:, None]
    cd = y ^ mask_d
    differs = (mask != mask_d[:, None, :]) & valid[:, :, None]

    def reliability(mc):
        gap = mc - md[:, None]
        return gap if f_max is None else np.minimum(gap, f_max)

    if rule == RULE_COMPETITOR:
        mc = np.where(differs, metric[:, :, None], none).min(axis=1)
        measured = mc < none
        f = np.where(measured, reliability(np.where(measured, mc, 0)), beta).astype(rp.dtype)
        source = np.where(measured, SOURCE_GAP, SOURCE_BETA).astype(np.int8)
    else:
        rivals = differs.any(axis=2)
        competitor = np.argmin(np.where(rivals, metric, none), axis=1)
        measured = differs[row, competitor] & rivals.any(axis=1)[:, None]
        gap = reliability(metric[row, competitor][:, None])
        f = np.where(measured, gap, beta).astype(rp.dtype)
        source = np.where(measured, SOURCE_GAP, SOURCE_BETA).astype(np.int8)
        zero = (s == 0) & (s3 == 0) & (q == 0)
        f[zero] = gamma
        source[zero] = SOURCE_GAMMA
    source[~found] = SOURCE_NONE
    source[:, :grid_short] = SOURCE_SHORT

    detail = LineDetail(rp=rp, y=y, s=s, q=q, lrp_pos=lrp, lrp_mag=lrp_mag, cand_valid=valid,
                        cand_lrp_flip=lrp_flip, cand_extra=used & ~on_lrp,
                        cand_extra_pos=np.where(used & ~on_lrp, slots, 0),
                        cand_metric=np.where(valid, metric, 0),
                        decision=np.where(found, decision, -1), f=f, source=source, s3=s3)
    return cd, f, detail


def soft_output(rp, cd, f, source):
    """Soft value of step 11: F*d where F is a measured gap, else sat63(R' + F*d)."""
    signed = np.where(cd, -f, f)
    value = np.where(source == SOURCE_GAP, signed, np.clip(rp + signed, -SOFT_MAX, SOFT_MAX))
    return np.where(source == SOURCE_SHORT, SOFT_MAX, value)


# -----------------------------------------------------------------------------
# Vectorised engine
# -----------------------------------------------------------------------------

def _decode_group(r, w, ctx, detail, d=None):
    r = np.asarray(r, dtype=np.int64)
    w = np.asarray(w, dtype=np.int64)
    if r.ndim != 2 or r.shape[1] != ctx.width or w.shape != r.shape:
        raise ValueError(f"R and W must be (L, {ctx.width}), got {r.shape} and {w.shape}")
    if ctx.void:
        return (np.full(r.shape, W_MAX, dtype=np.int64), np.zeros(r.shape, dtype=np.uint8),
                np.full(r.shape, SOFT_MAX, dtype=np.int64), None)
    grid_short = max(ctx.short - ctx.offset, 0)
    if ctx.bypass:
        return _bypass_group(r, d, grid_short)
    rp = soft_input(r, w, ctx.alpha)
    out_w = np.empty(r.shape, dtype=np.int64)
    out_d = np.empty(r.shape, dtype=np.uint8)
    out_soft = np.empty(r.shape, dtype=np.int64)
    parts = []
    for start in range(0, len(r), CHUNK):
        part = slice(start, start + CHUNK)
        cd, f, info = chase(rp[part], ctx.code, ctx.offset, ctx.short, ctx.patterns, ctx.rule,
                            ctx.beta, ctx.gamma, F_MAX)
        value = np.clip(np.where(cd, -f, f) - rp[part], -W_MAX, W_MAX)
        value[:, :grid_short] = W_MAX
        out_w[part] = value
        out_d[part] = cd
        out_soft[part] = soft_output(rp[part], cd, f, info.source)
        if detail:
            parts.append(info)
    if not detail:
        return out_w, out_d, out_soft, None
    joined = LineDetail(**{name: None if getattr(parts[0], name) is None
                           else np.concatenate([getattr(p, name) for p in parts])
                           for name in LineDetail.__dataclass_fields__})
    return out_w, out_d, out_soft, joined


def _bypass_group(r, d, grid_short):
    if d is None:
        raise ValueError("a bypass line needs its input decisions d")
    d = np.asarray(d, dtype=np.uint8)
    if d.shape != r.shape or np.any(d > 1):
        raise ValueError(f"d must be bits of shape {r.shape}")
    out_w = np.zeros(r.shape, dtype=np.int64)
    out_d = d.copy()
    out_soft = np.zeros(r.shape, dtype=np.int64)
    out_w[:, :grid_short] = W_MAX
    out_d[:, :grid_short] = 0
    out_soft[:, :grid_short] = SOFT_MAX
    return out_w, out_d, out_soft, None


def _pack(out_w, out_d, out_soft, info, soft, detail):
    return (out_w, out_d) + ((out_soft,) if soft else ()) + ((info,) if detail else ())


def decode_lines(r, w, ctx, detail=False, soft=False, d=None):
    """W and D of decoded lines.

    Returns (W, D), then the soft values with ``soft``, then the detail with
    ``detail``. Void lines give W = +31, D = 0 and soft +63 everywhere and a
    detail of None. ``d`` holds the input decisions, read on bypass lines only
    (a list of arrays, or None entries, with a list of contexts).
    """
    if isinstance(ctx, LineContext):
        return _pack(*_decode_group(r, w, ctx, detail, d), soft, detail)

    contexts = list(ctx)
    if len(contexts) != len(r) or len(contexts) != len(w):
        raise ValueError("one context, one R and one W per line")
    if d is None:
        d = [None] * len(contexts)
    if len(d) != len(contexts):
        raise ValueError("one d per line")
    groups = defaultdict(list)
    for index, context in enumerate(contexts):
        groups[context.decode_key()].append(index)
    out_w = [None] * len(contexts)
    out_d = [None] * len(contexts)
    out_soft = [None] * len(contexts)
    details = [None] * len(contexts)
    for members in groups.values():
        context = contexts[members[0]]
        group_in_d = np.stack([d[i] for i in members]) if context.bypass else None
        group_w, group_d, group_soft, info = _decode_group(np.stack([r[i] for i in members]),
                                                           np.stack([w[i] for i in members]),
                                                           context, detail, group_in_d)
        for slot, index in enumerate(members):
            out_w[index] = group_w[slot]
            out_d[index] = group_d[slot]
            out_soft[index] = group_soft[slot]
            if info is not None:
                details[index] = LineDetail(**{
                    name: None if getattr(info, name) is None else getattr(info, name)[slot]
                    for name in LineDetail.__dataclass_fields__})
    return _pack(out_w, out_d, out_soft, details, soft, detail)


def response_beats(contexts, r, w, d=None):
    """Expected engine output beats of a line stream.

    ``contexts``, ``r`` and ``w`` hold one entry per line, in stream order,
    and ``d`` the input decisions of the bypass lines. Returns one dict per
    beat: sol, eol, beat, seq, r, w, d and soft (lists of 32).
    """
    out_w, out_d, out_soft = decode_lines(r, w, contexts, soft=True, d=d)
    beats = []
    for context, line_r, line_w, line_d, line_soft in zip(contexts, r, out_w, out_d, out_soft):
        for b in range(context.beats):
            lanes = slice(LANES * b, LANES * (b + 1))
            beats.append(dict(sol=b == 0, eol=b == context.beats - 1, beat=b, seq=context.seq,
                              r=np.asarray(line_r)[lanes].tolist(), w=line_w[lanes].tolist(),
                              d=line_d[lanes].tolist(), soft=line_soft[lanes].tolist()))
    return beats


# -----------------------------------------------------------------------------
# Scalar reference
# -----------------------------------------------------------------------------

def decode_line_scalar(r, w, ctx, soft=False, d=None):
    """One line, step by step, with Python integers.

    Returns (W, D) lists, and the soft values and the source of F of every
    position with ``soft``. A bypass line reads its input decisions ``d``.
    """
    tab = codes.tables(ctx.code)
    width = ctx.width
    if ctx.void:
        return ([W_MAX] * width, [0] * width) + (
            ([SOFT_MAX] * width, [SOURCE_SHORT] * width) if soft else ())
    if ctx.bypass:
        out_w, out_d, out_soft, source = [], [], [], []
        for g in range(width):
            shortened = ctx.offset + g < ctx.short
            out_w.append(W_MAX if shortened else 0)
            out_d.append(0 if shortened else int(d[g]))
            out_soft.append(SOFT_MAX if shortened else 0)
            source.append(SOURCE_SHORT if shortened else SOURCE_NONE)
        return (out_w, out_d) + ((out_soft, source) if soft else ())

    # Step 1, soft input
    shortened = [ctx.offset + g < ctx.short for g in range(width)]
    rp = []
    for g in range(width):
        value = max(int(r[g]), -R_MAX) + ((ctx.alpha * int(w[g]) + 8) >> 4)
        rp.append(max(-RP_MAX, min(RP_MAX, value)))
    y = [0 if shortened[g] else int(rp[g] < 0) for g in range(width)]
    mag = [abs(value) for value in rp]

    # Step 2, syndrome
    s, q, s3 = 0, 0, 0
    for g in range(width):
        if y[g]:
            s ^= int(tab.h[ctx.offset + g])
            q ^= 1
            if tab.t == 2:
                s3 ^= int(tab.h3[ctx.offset + g])

    # Step 3, least reliable positions
    order = sorted((mag[g], g) for g in range(width) if not shortened[g])
    lrp = [g for _, g in order[:LRPS]]

    # Steps 4 to 6, candidates as sets of flipped grid positions
    candidates = []
    for t in range(ctx.patterns):
        flips = {lrp[i] for i in range(LRPS) if t >> i & 1}
        s_t, q_t, s3_t = s, q ^ (len(flips) & 1), s3
        for g in flips:
            s_t ^= int(tab.h[ctx.offset + g])
            if tab.t == 2:
                s3_t ^= int(tab.h3[ctx.offset + g])
        if tab.t == 2:
            valid, positions = codes.correction_t2(s_t, s3_t, q_t, ctx.code, ctx.short)
            if not valid:
                continue
            flips ^= {position - ctx.offset for position in positions}
            candidates.append((sum(mag[g] for g in flips), t, frozenset(flips)))
            continue
        valid, position = codes.correction(s_t, q_t, ctx.code, ctx.short)
        if not valid:
            continue
        if position >= 0:
            flips ^= {position - ctx.offset}
        candidates.append((sum(mag[g] for g in flips), t, frozenset(flips)))

    # Step 7, decision
    measured = set()
    if not candidates:
        f = [ctx.beta] * width
        decision = set()
        source = [SOURCE_NONE] * width
    else:
        md, _, decision = min(candidates)
        f = []
        if ctx.rule == RULE_COMPETITOR:
            # Step 8
            for g in range(width):
                rivals = [metric for metric, _, flips in candidates if (g in flips) != (g in decision)]
                f.append(min(min(rivals) - md, F_MAX) if rivals else ctx.beta)
                if rivals:
                    measured.add(g)
        elif s == 0 and q == 0 and s3 == 0:
            f = [ctx.gamma] * width
        else:
            # Step 9
            rivals = [(metric, t, flips) for metric, t, flips in candidates if flips != decision]
            if rivals:
                mc, _, competitor = min(rivals)
                measured = competitor ^ decision
                f = [min(mc - md, F_MAX) if g in measured else ctx.beta for g in range(width)]
            else:
                f = [ctx.beta] * width
        constant = SOURCE_GAMMA if ctx.rule != RULE_COMPETITOR and s == 0 and q == 0 \
            and s3 == 0 else SOURCE_BETA
        source = [SOURCE_GAP if g in measured else constant for g in range(width)]

    # Step 10, extrinsic output
    out_w, out_d = [], []
    for g in range(width):
        cd = y[g] ^ (g in decision)
        if shortened[g]:
            out_w.append(W_MAX)
            out_d.append(0)
            continue
        value = f[g] * (1 - 2 * cd) - rp[g]
        out_w.append(max(-W_MAX, min(W_MAX, value)))
        out_d.append(cd)
    if not soft:
        return out_w, out_d

    # Step 11, soft output
    out_soft = []
    for g in range(width):
        if shortened[g]:
            source[g] = SOURCE_SHORT
            out_soft.append(SOFT_MAX)
            continue
        signed = f[g] * (1 - 2 * out_d[g])
        if source[g] != SOURCE_GAP:
            signed = max(-SOFT_MAX, min(SOFT_MAX, rp[g] + signed))
        out_soft.append(signed)
    return out_w, out_d, out_soft, source
