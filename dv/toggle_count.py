#!/usr/bin/env python3
# =============================================================================
# toggle_count.py : engine decoding unit toggles, termination off and on
# =============================================================================
"""Builds the terminal top testbench with toggle coverage, runs each case
and sums the toggle counts of the engine's decoding units.

A unit is every instance of ``pz_lrp_sel``, ``pz_tp_dec`` and ``pz_rel``
under the engine instance of the top. Its count is the sum of the toggle
points of every RTL signal declared in it or in an instance below it,
input ports included. The clock is left out, because it toggles in every
cycle whatever the unit does. The first case is the reference of the ratio.

    python3 dv/toggle_count.py --build build/toggles --vectors build/toggles/vectors
                               et_off et_on
"""

import argparse
import re
import shutil
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from run_tests import compiler_flags, run  # noqa: E402

ROOT = Path(__file__).resolve().parents[1]

TOP       = "tb_term_top_n64"
FILES     = "dv/tb/term_top/files_n64.f"
SCOPE     = "dv/tb/term_top/toggles.vlt"
ENGINE    = ".u_dut.u_engine"
UNITS     = ("pz_lrp_sel", "pz_tp_dec", "pz_rel")
CLOCK     = "clk"
SEED      = 1
MAX_WIDTH = 65536
TIMEOUT   = 3600

POINT  = re.compile(r"^C '(.*)' (\d+)$")
SIGNAL = re.compile(r"^([A-Za-z_][\w$]*)")
HEADER = "# SystemC::Coverage-3"


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------

def build(folder):
    obj = folder / "obj"
    shutil.rmtree(obj, ignore_errors=True)
    obj.mkdir(parents=True)
    log = obj / "build.log"
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-O2",
               "-j", "1", "--output-groups", "1", "--output-split-cfuncs", "2000",
               "--coverage-toggle", "--coverage-per-instance",
               "--coverage-max-width", str(MAX_WIDTH),
               "--x-assign", "unique", "--x-initial", "unique",
               "rtl/lint_waivers.vlt", SCOPE, "-f", FILES, "--top-module", TOP,
               "--Mdir", str(obj), "-o", "sim"]
    if run(command, log, ROOT, TIMEOUT) != 0:
        sys.exit(f"toggles: FAIL, the model did not verilate, see {log}")
    header = f"V{TOP}__pch.h"
    command = ["make", "-C", str(obj), "-f", f"V{TOP}.mk", "-j", "1",
               "OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0",
               "-o", f"{header}.fast.gch", "-o", f"{header}.slow.gch",
               "VK_PCH_I_FAST=", "VK_PCH_I_SLOW=", *compiler_flags()]
    if run(command, log, ROOT, TIMEOUT, mode="a") != 0 or not (obj / "sim").exists():
        sys.exit(f"toggles: FAIL, the model did not compile, see {log}")
    return obj / "sim"


def simulate(binary, folder, vectors, case):
    out = folder / case
    out.mkdir(parents=True, exist_ok=True)
    data = out / "coverage.dat"
    data.unlink(missing_ok=True)
    log = out / "sim.log"
    command = [str(binary), f"+vectors={vectors / case}", f"+verilator+seed+{SEED}",
               "+verilator+rand+reset+2", f"+verilator+coverage+file+{data}"]
    code = run(command, log, ROOT, TIMEOUT)
    passed = [line for line in log.read_text().splitlines() if line.startswith("PASS ")]
    if code != 0 or not passed:
        sys.exit(f"toggles: FAIL, case {case} did not pass (exit {code}), see {log}")
    return data


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def read_points(path):
    """Yields (keys, count) of every point of a coverage data file."""
    if not path.is_file():
        sys.exit(f"toggles: FAIL, no coverage data at {path}")
    lines = path.read_text(errors="strict").splitlines()
    if not lines or lines[0] != HEADER:
        sys.exit(f"toggles: FAIL, {path} does not begin with '{HEADER}'")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if match is None:
            sys.exit(f"toggles: FAIL, {path} line {number} is not a coverage point: {line[:80]}")
        keys = {}
        for field in match.group(1).split("\x01"):
            if not field:
                continue
            key, separator, value = field.partition("\x02")
            if not separator:
                sys.exit(f"toggles: FAIL, {path} line {number} holds a key without a value")
            keys[key] = value
        yield keys, int(match.group(2))


def unit_counts(path):
    """Toggle count and point count of every decoding unit instance in the engine."""
    points = [(keys, count) for keys, count in read_points(path)
              if keys.get("page", "").startswith("v_toggle/")]
    if not points:
        sys.exit(f"toggles: FAIL, {path} holds no toggle point")
    for keys, _ in points:
        if "h" not in keys or "f" not in keys:
            sys.exit(f"toggles: FAIL, a toggle point of {path} has no hierarchy or file")

    # Instances of the units inside the engine, by the module and file of
    # their own points. The simulator appends parameter values or a hash to
    # the module name, after one or two underscores.
    instances = {}
    for keys, _ in points:
        module = keys["page"].split("/", 1)[1]
        stem = Path(keys["f"]).stem
        if (stem in UNITS and (module == stem or module.startswith(stem + "_"))
                and ENGINE + "." in keys["h"]):
            instances[keys["h"]] = stem
    for unit in UNITS:
        if unit not in instances.values():
            sys.exit(f"toggles: FAIL, no toggle point of {unit} under {ENGINE} in {path}")

    # a unit inside another unit counts with the outer one
    outer = {name: module for name, module in instances.items()
             if not any(name.startswith(other + ".") for other in instances)}

    counts = {name: [0, 0] for name in outer}
    for keys, count in points:
        owner = [name for name in outer if keys["h"] == name or keys["h"].startswith(name + ".")]
        if not owner:
            continue
        signal = SIGNAL.match(keys.get("o", ""))
        if signal is None:
            sys.exit(f"toggles: FAIL, a point under {owner[0]} names no signal: {keys.get('o')}")
        if signal.group(1) == CLOCK:
            continue
        if "/rtl/" not in "/" + keys["f"].replace("\\", "/"):
            sys.exit(f"toggles: FAIL, a point under {owner[0]} lies outside rtl/: {keys['f']}")
        counts[owner[0]][0] += count
        counts[owner[0]][1] += 1
    return {name: (outer[name], *value) for name, value in counts.items()}


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder of the model and its runs")
    parser.add_argument("--vectors", required=True, help="folder of the case files")
    parser.add_argument("cases", nargs=2, help="reference case, then the measured case")
    args = parser.parse_args()
    folder = Path(args.build).resolve()
    vectors = Path(args.vectors).resolve()

    started = time.monotonic()
    binary = build(folder)
    print(f"toggles: {TOP} built with toggle coverage in {time.monotonic() - started:.0f} s")

    results = {}
    for case in args.cases:
        started = time.monotonic()
        results[case] = unit_counts(simulate(binary, folder, vectors, case))
        print(f"toggles: {case} ran and passed in {time.monotonic() - started:.0f} s")

    reference, measured = args.cases
    if set(results[reference]) != set(results[measured]):
        sys.exit("toggles: FAIL, the two runs hold different unit instances")
    print(f"\n{'instance':60s} {'unit':11s} {'points':>7s} {reference:>13s} {measured:>13s}"
          f" {'ratio':>7s}")
    totals = [0, 0]
    for name in sorted(results[reference]):
        unit, off, points = results[reference][name]
        on = results[measured][name][1]
        totals[0] += off
        totals[1] += on
        ratio = f"{on / off:7.3f}" if off else f"{'-':>7s}"
        print(f"{name:60s} {unit:11s} {points:7d} {off:13d} {on:13d} {ratio}")
    if totals[0] == 0:
        sys.exit("toggles: FAIL, the reference case counted no toggle")
    print(f"{'total':60s} {'':11s} {'':7s} {totals[0]:13d} {totals[1]:13d} "
          f"{totals[1] / totals[0]:7.3f}")
    print(f"toggles: {measured} against {reference}, {totals[1]} against {totals[0]} toggles, "
          f"ratio {totals[1] / totals[0]:.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
