#!/usr/bin/env python3
# =============================================================================
# accuracy.py : fixed-point model against the floating-point decoder
# =============================================================================
"""Bit error rate of the fixed-point model and of the floating-point
Chase-Pyndiah decoder on the (64,57) and (64,51) product codes over QPSK and
AWGN.

The target is the Eb/N0 at BER 1e-3 of the fixed-point model (16 patterns,
competitor rule, four iterations) within 0.25 dB of the floating-point
decoder, with at least 2,000 blocks per point. The crossing is found by
linear interpolation of log10(BER) between the two points around it. The
script exits non-zero when the gap is larger or a crossing cannot be found.
Curves for 4, 8 and 16 patterns and both rules are printed for information,
and so is the error rate of the decoded information bits per magnitude of
their soft value, for both rules at one Eb/N0. The bit error rate after one
transmission and after two combined, under the sum and the mean rule, is
printed for information too, at the Eb/N0 of each transmission.

The double-error-correcting (64,51) product code is measured the same way
against the same 0.25 dB, with its own floating-point schedule and its
4, 8 and 16 pattern curves under both rules for information. ``--only``
runs one of the two codes, or the early termination figures alone.

Early termination of the terminal build is printed for information on the
(64,57) target blocks at I = 8: the bit error rate and the mean iterations
run with termination off and on. The stopping rule is applied here to the
model's half-iterations. After column pass 2i - 1 with ET_MIN <= i < I, a
block stops when every row and column of that pass's decisions is a
codeword (``code.product_check``, the model's final check), and that pass's
decisions are its output.

``--sweep`` runs instead the sweep that chose the floating-point schedule of
(64,51)^2, on blocks of its own, prints the table of every setting and exits
non-zero when its choice is not ``floatmodel.SCHEDULE_T2``.

    python3 dv/model/accuracy.py [--blocks 2000] [--info-blocks 1000]
                                 [--soft-blocks 1000] [--comb-blocks 1000]
                                 [--jobs 2] [--only t1|t2|et]
                                 [--sweep [--sweep-blocks 1000]]
"""

import argparse
import itertools
import math
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pzmodel import channel, code, comb, decoder, floatmodel, grid, terminal  # noqa: E402
from pzmodel.config import (COMB_MEAN, COMB_SUM, HI_TUNED, RULE_COMPETITOR,  # noqa: E402
                            RULE_SIMPLIFIED, BlockConfig, code_index)

# -----------------------------------------------------------------------------
# Run settings
# -----------------------------------------------------------------------------

CFG        = BlockConfig(row_code=1, col_code=1, hi=HI_TUNED)
POINTS_DB  = (2.5, 2.75, 3.0, 3.25, 3.5)
INFO_DB    = (2.5, 2.75, 3.0, 3.25, 3.5, 3.75)
TARGET_BER = 1e-3
INFO_BER   = (1e-3, 1e-4)
MAX_GAP_DB = 0.25
CHUNK      = 250
SOFT_DB    = 3.0
SOFT_BIN   = 8
SOFT_MAX   = 63
COMB_DB    = (-0.25, 0.0, 0.25, 0.5, 2.5, 2.75, 3.0, 3.25, 3.5)

CFG_T2       = BlockConfig(row_code=code_index(6, 2), col_code=code_index(6, 2), hi=HI_TUNED)
POINTS_T2_DB = (2.0, 2.25, 2.5, 2.75, 3.0)
INFO_T2_DB   = (2.0, 2.25, 2.5, 2.75, 3.0, 3.25, 3.5)

# Corners of floatmodel.ramp, swept on (64,51)^2 at POINTS_T2_DB
SWEEP_ALPHA_FIRST = (0.1, 0.15, 0.2)
SWEEP_ALPHA_LAST  = (0.25, 0.3, 0.35)
SWEEP_BETA_FIRST  = (0.55, 0.7, 0.85)
SWEEP_BETA_LAST   = (2.0, 2.25, 2.5)

# Early termination, terminal build
ET_CFG       = terminal.TermConfig(row_code=1, col_code=1, iterations=8)
ET_MIN       = 1

COMB_CURVES = (
    ("one transmission", None),
    ("two combined, sum", COMB_SUM),
    ("two combined, mean", COMB_MEAN),
)

# name, decoder, patterns, rule
TARGET_CURVES = (
    ("float, 16 patterns, competitor", "float", 16, RULE_COMPETITOR),
    ("fixed, 16 patterns, competitor", "fixed", 16, RULE_COMPETITOR),
)
INFO_CURVES = (
    ("fixed, 8 patterns, competitor", "fixed", 8, RULE_COMPETITOR),
    ("fixed, 4 patterns, competitor", "fixed", 4, RULE_COMPETITOR),
    ("fixed, 16 patterns, simplified", "fixed", 16, RULE_SIMPLIFIED),
    ("fixed, 8 patterns, simplified", "fixed", 8, RULE_SIMPLIFIED),
    ("fixed, 4 patterns, simplified", "fixed", 4, RULE_SIMPLIFIED),
)
SOFT_CURVES = (
    ("competitor", "soft", 16, RULE_COMPETITOR),
    ("simplified", "soft", 16, RULE_SIMPLIFIED),
)

# Adde, Pyndiah, Inisan and Sichez, GRETSI 1997, section 3
PAPER_GAPS = {
    "fixed, 16 patterns, simplified": "paper 0.10 to 0.15 dB",
    "fixed, 8 patterns, simplified": "paper 0.05 dB at 1e-5",
    "fixed, 4 patterns, simplified": "paper 0.3 dB at 1e-5",
}

INFO_T2_CURVES = (
    ("fixed, 8 patterns, competitor", "fixed", 8, RULE_COMPETITOR),
    ("fixed, 4 patterns, competitor", "fixed", 4, RULE_COMPETITOR),
    ("fixed, 16 patterns, simplified", "fixed", 16, RULE_SIMPLIFIED),
    ("fixed, 8 patterns, simplified", "fixed", 8, RULE_SIMPLIFIED),
    ("fixed, 4 patterns, simplified", "fixed", 4, RULE_SIMPLIFIED),
)


# -----------------------------------------------------------------------------
# One chunk of blocks
# -----------------------------------------------------------------------------

def count_errors(job):
    kind, patterns, rule, ebn0, chunk, blocks, *t2 = job
    base, name, schedule = ((CFG_T2, "64x64-t2", floatmodel.SCHEDULE_T2) if t2
                            else (CFG, "64x64", floatmodel.Schedule()))
    rng = channel.generator(f"accuracy/{name}/{ebn0:.2f}dB/{chunk}")
    info, _, y = channel.random_blocks(base, blocks, ebn0, rng)
    cfg = base.with_(patterns=patterns, rule=rule)
    if kind == "float":
        decisions = floatmodel.decode_blocks(y, cfg, schedule, patterns=patterns, rule=rule)
    elif kind == "soft":
        decisions, soft = decoder.decode_blocks(channel.quantize(y), cfg, soft=True)
    else:
        decisions = decoder.decode_blocks(channel.quantize(y), cfg)
    decoded = code.info_bits(grid.grid_to_code(decisions, cfg), cfg)
    wrong = decoded != info
    if kind != "soft":
        return int(np.count_nonzero(wrong)), int(info.size)

    # errors and bits per soft magnitude
    magnitude = np.abs(code.info_bits(grid.grid_to_code(soft, cfg), cfg)).reshape(-1)
    bits = np.bincount(magnitude, minlength=SOFT_MAX + 1)
    errors = np.bincount(magnitude, weights=wrong.reshape(-1), minlength=SOFT_MAX + 1)
    return errors.astype(np.int64), bits


def count_combined(job):
    """Errors after one transmission and after two combined by each rule.

    The first transmission is drawn as in ``count_errors``, and the second
    carries the same codewords with noise of its own.
    """
    ebn0, chunk, blocks = job
    rng = channel.generator(f"accuracy/combining/64x64/{ebn0:.2f}dB/{chunk}")
    info, arrays, y = channel.random_blocks(CFG, blocks, ebn0, rng)
    resent = channel.awgn(channel.modulate(grid.code_to_grid(arrays, CFG)), ebn0, CFG.rate, rng)
    resent[:, grid.empty_mask(CFG)] = 1.0
    first = grid.format_input(channel.quantize(y), CFG)
    second = grid.format_input(channel.quantize(resent), CFG)
    errors = []
    for _, rule in COMB_CURVES:
        values = first if rule is None else comb.combine(first, second, rule)
        decisions = decoder.decode_blocks(values, CFG.with_(comb_rule=rule or COMB_SUM))
        decoded = code.info_bits(grid.grid_to_code(decisions, CFG), CFG)
        errors.append(int(np.count_nonzero(decoded != info)))
    return errors, int(info.size)


def run_combined(pool, blocks):
    jobs = [(ebn0, chunk, min(CHUNK, blocks - start))
            for ebn0 in COMB_DB for chunk, start in enumerate(range(0, blocks, CHUNK))]
    totals = {}
    for (ebn0, *_), (errors, bits) in zip(jobs, pool.map(count_combined, jobs, chunksize=1)):
        seen = totals.setdefault(ebn0, [[0] * len(COMB_CURVES), 0])
        seen[0] = [old + new for old, new in zip(seen[0], errors)]
        seen[1] += bits
    return {name: [(ebn0, totals[ebn0][0][index], totals[ebn0][1]) for ebn0 in COMB_DB]
            for index, (name, _) in enumerate(COMB_CURVES)}


def show_combined(curves):
    print("Information: Eb/N0 of each transmission at BER 1e-3, and the gain over one "
          "transmission")
    single = crossing(curves[COMB_CURVES[0][0]])
    for name, points in curves.items():
        value = crossing(points)
        shown = "not reached" if value is None else f"{value:.3f} dB"
        gain = "" if value is None or single is None or name == COMB_CURVES[0][0] else (
            f"{single - value:+.3f} dB")
        print(f"  {name:32s} {shown:>12s} {gain:>11s}")


def run_curves(pool, curves, blocks, points, t2=False):
    jobs, owners = [], []
    for name, kind, patterns, rule in curves:
        for ebn0 in points:
            for chunk, start in enumerate(range(0, blocks, CHUNK)):
                jobs.append((kind, patterns, rule, ebn0, chunk, min(CHUNK, blocks - start))
                            + ((True,) if t2 else ()))
                owners.append((name, ebn0))
    totals = {}
    for owner, (errors, bits) in zip(owners, pool.map(count_errors, jobs, chunksize=1)):
        seen = totals.setdefault(owner, [0, 0])
        seen[0] += errors
        seen[1] += bits
    return {name: [(ebn0, *totals[(name, ebn0)]) for ebn0 in points]
            for name, *_ in curves}


# -----------------------------------------------------------------------------
# Early termination
# -----------------------------------------------------------------------------

def stop_decode(r_grids, cfg, et_min=ET_MIN):
    """Decisions with termination off and on, and the iterations run off and on.

    One run of the 2I passes gives both, because a stopped block's later
    passes do not change the decisions it gives.
    """
    r = grid.format_input(r_grids, cfg)
    blocks = len(r)
    stopped = np.zeros(blocks, dtype=bool)
    iterations = np.full(blocks, cfg.iterations)
    early = None
    w = None
    ran = 0
    for index in range(cfg.passes):
        w, d = decoder.half_iteration(r, w, cfg, index + 1)
        ran += 1
        if early is None:
            early = np.zeros_like(d)
        iteration = (index + 1) // 2
        if index % 2 == 0 or not et_min <= iteration < cfg.iterations:
            continue
        passing = code.product_check(grid.grid_to_code(d, cfg), cfg) & ~stopped
        early[passing] = d[passing]
        iterations[passing] = iteration
        stopped |= passing
    early[~stopped] = d[~stopped]
    return d, early, np.full(blocks, ran // 2), iterations


def check_early(r_grids, early, iterations):
    """Raises where the terminal model's own termination differs from the rule
    applied here, on the first chunk of each point."""
    run = terminal.run_passes(r_grids, ET_CFG.with_(et_enable=True, et_min=ET_MIN))
    if not np.array_equal(run.iterations, iterations) or not np.array_equal(run.d, early):
        raise RuntimeError("the terminal model terminates differently from the stopping "
                           "rule of the accuracy run")


def count_early(job):
    """Bit errors off and on, and iterations run on, over one chunk of target blocks."""
    ebn0, chunk, blocks = job
    rng = channel.generator(f"accuracy/64x64/{ebn0:.2f}dB/{chunk}")
    info, _, y = channel.random_blocks(ET_CFG, blocks, ebn0, rng)
    full, early, full_runs, iterations = stop_decode(channel.quantize(y), ET_CFG)
    if chunk == 0:
        check_early(channel.quantize(y), early, iterations)
    errors = []
    for decisions in (full, early):
        decoded = code.info_bits(grid.grid_to_code(decisions, ET_CFG), ET_CFG)
        errors.append(int(np.count_nonzero(decoded != info)))
    stopped = int(np.count_nonzero(iterations < ET_CFG.iterations))
    differ = int(np.count_nonzero((full != early).reshape(blocks, -1).any(axis=1)))
    return (errors, int(info.size), [int(full_runs.sum()), int(iterations.sum())],
            [stopped, differ], blocks)


def run_early(pool, blocks):
    jobs = [(ebn0, chunk, min(CHUNK, blocks - start))
            for ebn0 in POINTS_DB for chunk, start in enumerate(range(0, blocks, CHUNK))]
    totals = {ebn0: [0] * 8 for ebn0 in POINTS_DB}
    for (ebn0, *_), (errors, bits, runs, blocks_seen, count) in zip(
            jobs, pool.map(count_early, jobs, chunksize=1)):
        for position, value in enumerate(errors + [bits] + runs + blocks_seen + [count]):
            totals[ebn0][position] += value
    return totals


def show_early(totals, blocks, seconds):
    cfg = ET_CFG
    print(f"Information: early termination, terminal build, ({cfg.n2},{cfg.k2})^2, "
          f"I = {cfg.iterations}, {cfg.patterns} patterns, competitor rule, "
          f"{blocks} blocks per point (the fixed-point target blocks)")
    print(f"  stopping rule: after column pass 2i - 1 with ET_MIN <= i < I, stop when every "
          f"row and column of its decisions is a codeword, output those decisions; "
          f"ET_MIN = {ET_MIN}; the first {CHUNK} blocks of each point matched the terminal "
          f"model's own termination")
    print(f"{'Eb/N0 (dB)':>12s}  {'BER off':>9s}  {'BER on':>9s}  {'errors off':>10s}  "
          f"{'errors on':>9s}  {'iter. off':>9s}  {'iter. on':>9s}  {'stopped':>8s}  "
          f"{'differ':>7s}")
    for ebn0, (off, on, bits, runs_off, runs_on, stopped, differ, count) in totals.items():
        print(f"{ebn0:12.2f}  {off / bits:9.2e}  {on / bits:9.2e}  {off:10d}  {on:9d}  "
              f"{runs_off / count:9.3f}  {runs_on / count:9.3f}  {stopped:8d}  {differ:7d}")
    print("  stopped counts the blocks that stopped before iteration I, and differ those "
          "whose decisions with termination on differ from those with it off")
    print(f"  early termination figures took {seconds:.0f} s")


def measure_early(pool, args):
    started = time.time()
    totals = run_early(pool, args.blocks)
    show_early(totals, args.blocks, time.time() - started)


# -----------------------------------------------------------------------------
# Schedule sweep of the t = 2 floating-point model
# -----------------------------------------------------------------------------

def count_sweep(job):
    """Bit errors of one chunk, fixed-point for corners None."""
    corners, ebn0, chunk, blocks = job
    rng = channel.generator(f"sweep/64x64-t2/{ebn0:.2f}dB/{chunk}")
    info, _, y = channel.random_blocks(CFG_T2, blocks, ebn0, rng)
    if corners is None:
        decisions = decoder.decode_blocks(channel.quantize(y), CFG_T2)
    else:
        decisions = floatmodel.decode_blocks(y, CFG_T2, floatmodel.ramp(*corners))
    decoded = code.info_bits(grid.grid_to_code(decisions, CFG_T2), CFG_T2)
    return int(np.count_nonzero(decoded != info)), int(info.size)


def sweep_score(errors, fixed):
    """Worst ratio over the points of float to fixed errors, each plus one."""
    return max((mine + 1) / (theirs + 1) for mine, theirs in zip(errors, fixed))


def run_sweep(pool, blocks):
    settings = [None] + list(itertools.product(SWEEP_ALPHA_FIRST, SWEEP_ALPHA_LAST,
                                               SWEEP_BETA_FIRST, SWEEP_BETA_LAST))
    jobs = [(corners, ebn0, chunk, min(CHUNK, blocks - start))
            for corners in settings for ebn0 in POINTS_T2_DB
            for chunk, start in enumerate(range(0, blocks, CHUNK))]
    errors, bits = {}, {}
    for (corners, ebn0, *_), (seen, total) in zip(jobs, pool.map(count_sweep, jobs,
                                                                   chunksize=1)):
        errors[(corners, ebn0)] = errors.get((corners, ebn0), 0) + seen
        bits[ebn0] = bits.get(ebn0, 0) + total
    bits = {ebn0: total // len(settings) for ebn0, total in bits.items()}
    table = {corners: [errors[(corners, ebn0)] for ebn0 in POINTS_T2_DB]
             for corners in settings}
    return table, bits


def show_sweep(table, bits, blocks):
    fixed = table[None]
    print(f"Schedule sweep, (64,51)^2, floatmodel.ramp, {blocks} blocks per point, "
          "bit errors on the same blocks for every setting")
    header = "".join(f"{ebn0:>10.2f}" for ebn0 in POINTS_T2_DB)
    print(f"{'alpha HI1':>9s}{'alpha HI7':>10s}{'beta HI0':>9s}{'beta HI7':>9s}{header}"
          f"{'score':>10s}")
    print(f"{'fixed-point':<37s}" + "".join(f"{e:>10d}" for e in fixed))
    scored = []
    for corners, errors in table.items():
        if corners is None:
            continue
        score = sweep_score(errors, fixed)
        scored.append((score, sum(errors), corners))
        a0, a1, b0, b1 = corners
        print(f"{a0:>9g}{a1:>10g}{b0:>9g}{b1:>9g}" + "".join(f"{e:>10d}" for e in errors)
              + f"{score:>10.3f}")
    print("bits per point: " + ", ".join(f"{bits[e]}" for e in POINTS_T2_DB))
    score, _, corners = min(scored)
    chosen = floatmodel.ramp(*corners)
    print(f"choice: ramp{corners}, score {score:.3f}, alpha "
          + " ".join(f"{a:g}" for a in chosen.alpha) + ", beta "
          + " ".join(f"{b:g}" for b in chosen.beta))
    if chosen != floatmodel.SCHEDULE_T2:
        print("sweep: FAIL, the choice is not floatmodel.SCHEDULE_T2")
        return 1
    print("sweep: PASS, the choice is floatmodel.SCHEDULE_T2")
    return 0


# -----------------------------------------------------------------------------
# Crossing of the target BER
# -----------------------------------------------------------------------------

def run_soft(pool, blocks):
    """Errors and bits per soft magnitude of each rule at SOFT_DB."""
    jobs, owners = [], []
    for name, kind, patterns, rule in SOFT_CURVES:
        for chunk, start in enumerate(range(0, blocks, CHUNK)):
            jobs.append((kind, patterns, rule, SOFT_DB, chunk, min(CHUNK, blocks - start)))
            owners.append(name)
    totals = {name: [np.zeros(SOFT_MAX + 1, dtype=np.int64)] * 2 for name, *_ in SOFT_CURVES}
    for name, (errors, bits) in zip(owners, pool.map(count_errors, jobs, chunksize=1)):
        totals[name] = [totals[name][0] + errors, totals[name][1] + bits]
    return totals


def show_soft(totals, blocks):
    print(f"Information: error rate of the information bits per soft magnitude, "
          f"{SOFT_DB:g} dB, 16 patterns, {blocks} blocks per rule")
    print(f"{'|soft|':>8s}" + "".join(f"  {name:>12s} bits  {'errors':>7s}  {'rate':>8s}"
                                       for name in totals))
    falling = {}
    for low in range(0, SOFT_MAX + 1, SOFT_BIN):
        row = f"{low:>3d}-{low + SOFT_BIN - 1:<4d}"
        for name, (errors, bits) in totals.items():
            seen_errors = int(errors[low:low + SOFT_BIN].sum())
            seen_bits = int(bits[low:low + SOFT_BIN].sum())
            rate = f"{seen_errors / seen_bits:8.2e}" if seen_bits else f"{'-':>8s}"
            row += f"  {seen_bits:>17d}  {seen_errors:>7d}  {rate}"
            if seen_bits:
                falling.setdefault(name, []).append(seen_errors / seen_bits)
        print(row)
    for name, rates in falling.items():
        steady = all(later <= earlier for earlier, later in zip(rates, rates[1:]))
        print(f"  {name}: the rate {'falls' if steady else 'does not fall'} at every bin "
              "that holds bits")


def crossing(points, target=TARGET_BER):
    """Eb/N0 where log10(BER) crosses the target, or None."""
    for (e0, err0, bits0), (e1, err1, bits1) in zip(points, points[1:]):
        if err0 == 0 or err1 == 0:
            continue
        b0, b1 = err0 / bits0, err1 / bits1
        if b0 >= target > b1:
            fraction = (math.log10(b0) - math.log10(target)) / (math.log10(b0) - math.log10(b1))
            return e0 + fraction * (e1 - e0)
    return None


def show(curves, points):
    header = "  ".join(f"{ebn0:>9.2f}" for ebn0 in points)
    print(f"{'Eb/N0 (dB)':34s}  {header}")
    for name, points in curves.items():
        row = "  ".join(f"{errors / bits:9.2e}" for _, errors, bits in points)
        print(f"{name:34s}  {row}")


def show_gap(target):
    """Crossings of the two target curves and the verdict, 0 on a pass."""
    float_db = crossing(target[TARGET_CURVES[0][0]])
    fixed_db = crossing(target[TARGET_CURVES[1][0]])
    print(f"Eb/N0 at BER {TARGET_BER:g}")
    for name, value in ((TARGET_CURVES[0][0], float_db), (TARGET_CURVES[1][0], fixed_db)):
        print(f"  {name:34s} {'not reached' if value is None else f'{value:.3f} dB'}")
    if float_db is None or fixed_db is None:
        print("accuracy: FAIL, a crossing could not be computed from the points")
        return 1
    gap = fixed_db - float_db
    verdict = "PASS" if gap <= MAX_GAP_DB else "FAIL"
    print(f"accuracy: {verdict}, fixed-point is {gap:+.3f} dB from floating-point "
          f"(limit {MAX_GAP_DB} dB)")
    return 0 if gap <= MAX_GAP_DB else 1


def measure_t2(pool, args):
    """Target and information curves of (64,51)^2, 0 when the gap passes."""
    schedule = floatmodel.SCHEDULE_T2
    print("(64,51) product code, QPSK over AWGN, 4 iterations, same fixed-point parameters")
    print("floating-point alpha: " + " ".join(f"{a:g}" for a in schedule.alpha)
          + ", beta: " + " ".join(f"{b:g}" for b in schedule.beta))
    print()
    target = run_curves(pool, TARGET_CURVES, args.blocks, POINTS_T2_DB, t2=True)
    print(f"Target curves, (64,51)^2, {args.blocks} blocks per point")
    show(target, POINTS_T2_DB)
    print()
    info = {}
    if not args.no_info:
        info = run_curves(pool, INFO_T2_CURVES, args.info_blocks, INFO_T2_DB, t2=True)
        print(f"Information curves, (64,51)^2, {args.info_blocks} blocks per point")
        show(info, INFO_T2_DB)
        print()
    status = show_gap(target)
    if info:
        print()
        print("Information: Eb/N0 at BER 1e-3, (64,51)^2, and the gap to the 16-pattern curve "
              "of the same rule (the simplified 16-pattern curve against the competitor rule)")
        reference = {"competitor": crossing(target[TARGET_CURVES[1][0]]),
                     "simplified": crossing(info["fixed, 16 patterns, simplified"])}
        for name, points in info.items():
            value = crossing(points)
            rule = name.rsplit(", ", 1)[1]
            base = reference["competitor" if "16 patterns" in name else rule]
            gap = "" if value is None or base is None else f"{value - base:+.3f} dB"
            shown = "not reached" if value is None else f"{value:.3f} dB"
            print(f"  {name:32s} {shown:>12s} {gap:>11s}")
        print("  The reference paper reports pattern and rule gaps for (64,57)^2 only.")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--blocks", type=int, default=2000)
    parser.add_argument("--info-blocks", type=int, default=1000)
    parser.add_argument("--soft-blocks", type=int, default=1000)
    parser.add_argument("--comb-blocks", type=int, default=1000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--no-info", action="store_true", help="skip the information curves")
    parser.add_argument("--only", choices=("t1", "t2", "et"),
                        help="measure one code only, or early termination only")
    parser.add_argument("--sweep", action="store_true",
                        help="rerun the sweep of the t = 2 floating-point schedule")
    parser.add_argument("--sweep-blocks", type=int, default=1000)
    args = parser.parse_args()

    if args.sweep:
        started = time.time()
        with Pool(args.jobs) as pool:
            table, bits = run_sweep(pool, args.sweep_blocks)
        status = show_sweep(table, bits, args.sweep_blocks)
        print(f"\nran in {time.time() - started:.0f} s on {args.jobs} processes")
        return status
    if args.blocks < 2000:
        print(f"accuracy: {args.blocks} blocks per point is below the 2,000 the target needs")
        return 1

    started = time.time()
    if args.only == "et":
        with Pool(args.jobs) as pool:
            measure_early(pool, args)
        print(f"\nran in {time.time() - started:.0f} s on {args.jobs} processes")
        return 0
    if args.only == "t2":
        with Pool(args.jobs) as pool:
            status = measure_t2(pool, args)
        print(f"\nran in {time.time() - started:.0f} s on {args.jobs} processes")
        return status
    print(f"(64,57) product code, QPSK over AWGN, 4 iterations, quantizer scale "
          f"Q = {channel.QUANT_SCALE:g}")
    print("fixed-point (alpha/16, beta, gamma) per half-iteration: "
          + " ".join(f"({a},{b},{g})" for a, b, g in CFG.hi[:8]))
    schedule = floatmodel.Schedule()
    print("floating-point alpha: " + " ".join(f"{a:g}" for a in schedule.alpha)
          + ", beta: " + " ".join(f"{b:g}" for b in schedule.beta))
    print()

    with Pool(args.jobs) as pool:
        target = run_curves(pool, TARGET_CURVES, args.blocks, POINTS_DB)
        print(f"Target curves, {args.blocks} blocks per point")
        show(target, POINTS_DB)
        print()
        info = {}
        if not args.no_info:
            info = run_curves(pool, INFO_CURVES, args.info_blocks, INFO_DB)
            print(f"Information curves, {args.info_blocks} blocks per point")
            show(info, INFO_DB)
            print()
            soft = run_soft(pool, args.soft_blocks)
            show_soft(soft, args.soft_blocks)
            print()
            combined = run_combined(pool, args.comb_blocks)
            print(f"Information: soft combining, 16 patterns, competitor rule, "
                  f"{args.comb_blocks} blocks per point, Eb/N0 of each transmission")
            show(combined, COMB_DB)
            show_combined(combined)
            print()

    status = show_gap(target)

    if info:
        print()
        print("Information: Eb/N0 at each BER, and the gap to the 16-pattern curve of the same "
              "rule (the simplified 16-pattern curve against the competitor rule)")
        for ber in INFO_BER:
            reference = {"competitor": crossing(target[TARGET_CURVES[1][0]], ber),
                         "simplified": crossing(info["fixed, 16 patterns, simplified"], ber)}
            for name, points in info.items():
                value = crossing(points, ber)
                rule = name.rsplit(", ", 1)[1]
                base = reference["competitor" if "16 patterns" in name else rule]
                gap = "" if value is None or base is None else f"{value - base:+.3f} dB"
                shown = "not reached" if value is None else f"{value:.3f} dB"
                paper = PAPER_GAPS.get(name, "") if ber == INFO_BER[0] else ""
                print(f"  BER {ber:.0e}  {name:32s} {shown:>12s} {gap:>11s}   {paper}")
        print("  The reference paper reports its pattern gaps at BER 1e-5, which these runs "
              "do not reach.")
        print()
        with Pool(args.jobs) as pool:
            measure_early(pool, args)
    if args.only is None:
        print()
        with Pool(args.jobs) as pool:
            status |= measure_t2(pool, args)
    print(f"\nran in {time.time() - started:.0f} s on {args.jobs} processes")
    return status


if __name__ == "__main__":
    sys.exit(main())
