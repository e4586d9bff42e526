#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the last test run
# =============================================================================
"""Merges the coverage.dat of every test with verilator_coverage and reports
line and branch coverage of the RTL per file and in total.

Points are Verilator's own. A line point is a statement block, a case item or
an if/else arm (type "line"), and a branch point is one arm of an if or a ?:
(type "branch"). Points of one source location are merged over instances, so a
point is hit when any instance hit it. The tests are never run from here.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

KINDS = ("line", "branch")


def fail(message):
    print(f"coverage: FAIL, {message}")
    sys.exit(2)


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def read_points(path):
    """Returns {(file, line, column, comment): count} from a coverage.dat."""
    points = defaultdict(int)
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = re.match(r"C '(.*)' (\d+)\s*$", raw)
        if not match:
            fail(f"{path}:{number} cannot be parsed")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
        if "f" not in fields or not fields.get("l", "").isdigit():
            fail(f"{path}:{number} has no file or line")
        name = os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else fields["f"]
        key = (name, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        points[key] += int(match.group(2))
    return points


def merge(inputs, out):
    """Merges with verilator_coverage and splits the result by point type."""
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    steps = [["verilator_coverage", "--write", str(merged), *map(str, inputs)]]
    steps += [["verilator_coverage", "--filter-type", kind, "--write", str(out / f"{kind}.dat"),
               str(merged)] for kind in KINDS]
    steps.append(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-all",
                  str(merged)])
    for command in steps:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"{' '.join(command[:3])} exited {result.returncode}: "
                 f"{(result.stderr or result.stdout).strip()[:200]}")
    return {kind: read_points(out / f"{kind}.dat") for kind in KINDS}


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        words = raw.split(None, 2)
        if len(words) < 3:
            fail(f"{path}:{number} needs a path, a selector and a reason")
        selector = words[1]
        if selector != "*" and not re.match(r"(section|function|line)=\S+$", selector):
            fail(f"{path}:{number} has an unknown selector '{selector}'")
        exclusions.append(dict(number=number, glob=words[0], selector=selector, reason=words[2],
                               removed={kind: [0, 0] for kind in KINDS}))
    return exclusions


def selected_lines(source, selector):
    """Returns the set of source lines a selector picks, or None for all."""
    if selector == "*":
        return None
    kind, _, value = selector.partition("=")
    text = Path(source).read_text(errors="replace").splitlines() if Path(source).exists() else []
    lines = set()
    if kind == "line":
        pattern = re.compile(value)
        return {number for number, line in enumerate(text, 1) if pattern.search(line)}
    if kind == "section":
        start = re.compile(rf"^\s*//\s*{re.escape(value)}\s*$")
        close = re.compile(r"^\s*end(module|package|interface)\b")
    else:
        start = re.compile(rf"^\s*function\b.*\b{re.escape(value)}\s*\(")
        close = re.compile(r"^\s*endfunction\b")
    inside = False
    for number, line in enumerate(text, 1):
        inside = inside or bool(start.search(line))
        if inside:
            lines.add(number)
            inside = not close.search(line)
    return lines


def excluded_by(point, exclusions, cache):
    name, line = point[0], point[1]
    for exclusion in exclusions:
        if not fnmatch.fnmatch(name, exclusion["glob"]):
            continue
        key = (name, exclusion["selector"])
        if key not in cache:
            cache[key] = selected_lines(name, exclusion["selector"])
        if cache[key] is None or line in cache[key]:
            return exclusion
    return None


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def percent(hit, total):
    return f"{100.0 * hit / total:6.1f}" if total else "     -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/tests", help="folder of the test runs")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.list")
    parser.add_argument("--goal", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--strict", action="store_true", help="fail below the goal")
    args = parser.parse_args()

    # Inputs
    inputs = sorted(Path(args.build).glob("*/coverage.dat"))
    if not inputs:
        fail(f"no coverage data under {args.build}/*/coverage.dat, run make test first")
    tests = run_tests.read_tests(args.list)
    missing = sorted(set(tests) - {path.parent.name for path in inputs})
    oldest = min(path.stat().st_mtime for path in inputs)
    if missing:
        fail(f"no coverage data for {len(missing)} tests of {args.list} ({', '.join(missing)}), "
             "run make test")
    for path in inputs:
        with open(path, errors="replace") as data:
            if not data.readline().startswith("# SystemC::Coverage"):
                fail(f"{path} is not a Verilator coverage file")
    print(f"coverage: {len(inputs)} coverage files from {args.build} merged into {args.out}")
    for path in inputs:
        if path.parent.name not in tests:
            print(f"WARNING  {path} belongs to no test of {args.list}, yet it is merged")

    points = merge(inputs, Path(args.out))
    exclusions = read_exclusions(args.exclusions)

    # Count per file
    counts = defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    misses = []
    cache = {}
    for kind in KINDS:
        for point, count in points[kind].items():
            exclusion = excluded_by(point, exclusions, cache)
            target = exclusion["removed"][kind] if exclusion else counts[point[0]][kind]
            target[0] += count > 0
            target[1] += 1
            if not exclusion and count == 0:
                misses.append((point[0], point[1], kind, point[3]))
    for source in sorted(Path("rtl").glob("*.sv")):
        counts[str(source)]

    # Per file table
    width = max(len(name) for name in counts)
    print("Lines are Verilator's line points (statement blocks, case items, if/else arms) and")
    print("branches its branch points (arms of if and ?:), each merged over instances.")
    print(f"Annotated sources are in {args.out}/annotated.")
    print()
    print(f"{'file':<{width}}  {'lines':>11}  {'%':>6}  {'branches':>11}  {'%':>6}")
    total = {kind: [0, 0] for kind in KINDS}
    for name in sorted(counts):
        cells = []
        for kind in KINDS:
            hit, all_points = counts[name][kind]
            total[kind][0] += hit
            total[kind][1] += all_points
            cells.append(f"{hit:>5}/{all_points:<5}  {percent(hit, all_points)}")
        note = "  no points" if not any(counts[name][kind][1] for kind in KINDS) else ""
        if Path(name).exists() and Path(name).stat().st_mtime > oldest:
            note += "  changed after the test run"
        print(f"{name:<{width}}  {'  '.join(cells)}{note}")
    print(f"{'total':<{width}}  " + "  ".join(
        f"{total[kind][0]:>5}/{total[kind][1]:<5}  {percent(*total[kind])}" for kind in KINDS))

    # Points not hit
    print()
    print(f"Points not hit ({len(misses)}):")
    for name, line, kind, comment in sorted(misses):
        print(f"  {name}:{line}  {kind} {comment}")

    # Exclusions
    print()
    print(f"Exclusions ({args.exclusions}), points removed as hit/all:")
    for exclusion in exclusions:
        removed = exclusion["removed"]
        used = any(removed[kind][1] for kind in KINDS)
        print(f"  {exclusion['glob']} {exclusion['selector']}: lines {removed['line'][0]}/"
              f"{removed['line'][1]}, branches {removed['branch'][0]}/{removed['branch'][1]}"
              f"{'' if used else '  WARNING removes no point'}")
        print(f"      {exclusion['reason']}")

    # Verdict
    print()
    stale = [name for name in counts if Path(name).exists() and Path(name).stat().st_mtime > oldest]
    if stale:
        print(f"WARNING  {len(stale)} RTL file(s) changed after the test run, run make test to refresh")
    if not total["line"][1] or not total["branch"][1]:
        fail("the data holds no line or branch point of the RTL")
    below = [kind for kind in KINDS if 100.0 * total[kind][0] / total[kind][1] < args.goal]
    summary = ", ".join(f"{label} {percent(*total[kind]).strip()} %"
                        for kind, label in zip(KINDS, ("lines", "branches")))
    if below:
        print(f"coverage: BELOW GOAL of {args.goal:g} % ({summary})")
        return 1 if args.strict else 0
    print(f"coverage: PASS, goal of {args.goal:g} % met ({summary})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
