#!/usr/bin/env python3
# =============================================================================
# coverage.py : line and branch coverage of the last test run
# =============================================================================
"""Merges the coverage.dat of every test with verilator_coverage and reports
line and branch coverage of the RTL per file and in total, then the cover
points of the test plan.

Points are Verilator's own. A line point is a statement block, a case item or
an if/else arm (type "line"), and a branch point is one arm of an if or a ?:
(type "branch"). Points of one source location are merged over instances, so a
point is hit when any instance hit it. The tests are never run from here.

Cover points are the SVA cover properties (type "user") and covergroup bins
(type "covergroup") of the checkers, read from each test's own data so that
every hit is credited to its test and build. The test plan's cover point
table names each point, its build and the test that must reach it.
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
# Cover points
# -----------------------------------------------------------------------------

PLAN_ROW = re.compile(r"^(pz_\w+)\.(c_\w+|cg_\w+\.\w+)\s+(link|terminal)\s+([\w,]+)(\s|$)")


def read_plan(path):
    """Returns [(module, point, build, tests)] from the test plan's cover table.

    The tests are one name, or several joined by commas when the bins of a
    covergroup are reached by several tests together. Rows of one point and
    build are joined in the same way.
    """
    if not Path(path).exists():
        fail(f"{path} does not exist, so the cover points are unknown")
    rows = {}
    for match in map(PLAN_ROW.match, Path(path).read_text().splitlines()):
        if match:
            module, point, build, named = match.groups()[:4]
            rows.setdefault((module, point, build), []).extend(named.split(","))
    if not rows:
        fail(f"{path} holds no cover point row")
    return [(*key, ",".join(named)) for key, named in rows.items()]


def test_build(test, root="."):
    sources = " ".join(run_tests.list_sources_f(test["files"], root))
    return "link" if "rtl/link.f" in sources else "terminal" if "rtl/term.f" in sources else None


def read_cover(path):
    """Returns {(module or covergroup, name): count} of a test's cover points.

    A cover property is keyed by its checker module and label, a covergroup bin
    by the covergroup and its coverpoint or cross, with the bin as a third part.
    """
    points = defaultdict(int)
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        match = re.match(r"C '(.*)' (\d+)\s*$", raw)
        if not match:
            fail(f"{path}:{number} cannot be parsed")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
        kind = fields.get("t")
        if kind == "user":
            # Verilator appends the parameters to the name of a specialized module,
            # and ends the name of one specialized by a type parameter with "_"
            module = fields.get("page", "").rpartition("/")[2].partition("__")[0].rstrip("_")
            key = (module, fields.get("h", "").rpartition(".")[2], "")
        elif kind == "covergroup":
            group, _, rest = fields.get("h", "").partition(".")
            item, _, bin_name = rest.partition(".")
            key = (group, item, bin_name)
        else:
            continue
        if not all(key[:2]):
            fail(f"{path}:{number} is a cover point without a name")
        points[key] += int(match.group(2))
    return points


def check_cover(plan, inputs, tests):
    """Prints the cover table and returns the rows that fail."""
    data = {}
    for path in inputs:
        test = tests.get(path.parent.name)
        if test is not None:
            data[test["name"]] = (test_build(test), read_cover(path))
    failures = []
    seen = set()
    print(f"{'cover point':<44} {'build':<9} {'hits':>7}  reached by")
    for module, point, build, named in plan:
        label = f"{module}.{point}"
        if point.startswith("cg_"):
            group, _, item = point.partition(".")
            keys = {key for points_build, points in data.values() if points_build == build
                    for key in points if key[0] == group and key[1] == item}
        else:
            keys = {(module, point, "")}
        seen.update(keys)
        hits = {key: 0 for key in keys}
        reached = defaultdict(set)
        present = False
        for name, (test_build_name, points) in data.items():
            if test_build_name != build:
                continue
            for key in keys:
                if key in points:
                    present = True
                    hits[key] += points[key]
                    if points[key]:
                        reached[key].add(name)
        reaching = sorted(set().union(*reached.values())) if reached else []
        total = sum(hits.values())
        if not present:
            problem = "not in the data of any test of this build"
        elif any(count == 0 for count in hits.values()):
            missing = [key[2] or key[1] for key, count in sorted(hits.items()) if count == 0]
            problem = f"unhit: {', '.join(missing)}"
        elif not set(named.split(",")) <= set(data):
            problem = f"the plan names {named}, which has no coverage data"
        elif any(not reached[key] & set(named.split(",")) for key in keys):
            problem = f"not reached by {named.replace(',', ', ')}, which the plan names"
        else:
            problem = None
        shown = ", ".join(reaching[:4]) + (f" and {len(reaching) - 4} more" if len(reaching) > 4 else "")
        print(f"{label:<44} {build:<9} {total:>7}  {shown or '-'}")
        if point.startswith("cg_"):
            print(f"{'':<44} {'':<9} {'':>7}  {sum(1 for c in hits.values() if c)}/{len(hits)} bins")
        if problem:
            print(f"{'':<44} {'':<9} {'':>7}  MISSING, {problem}")
            failures.append(f"{label} ({build})")

    # A coverpoint that only feeds a planned cross needs no row of its own
    groups = {key[0] for key in seen if key[2]}
    unplanned = sorted({key[:2] for _, points in data.values() for key in points
                        if key not in seen and key[0] not in groups})
    for key in unplanned:
        print(f"WARNING  cover point {key[0]}.{key[1]} is not in the test plan")
    return failures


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


RULE = re.compile(r"^\s*//\s*={10,}\s*$")
TITLE = re.compile(r"^\s*//\s*(\w.*?)\s*$")
UNIT_END = re.compile(r"^\s*end(module|package|interface)\b")
BLOCK_WORD = re.compile(r"\b(begin|end|generate|endgenerate)\b")


def ruled_title(text, index):
    """Returns the title whose upper rule is line index (from 0), or None."""
    if index + 2 >= len(text) or not (RULE.match(text[index]) and RULE.match(text[index + 2])):
        return None
    match = TITLE.match(text[index + 1])
    return match.group(1) if match else None


def section_lines(text, title):
    """Returns the lines of every section ruled with "=" and titled TITLE.

    A section stops at the next such title, and before the line that closes
    the block or generate branch holding its title. A section at the end of
    one generate branch therefore leaves out the branches after it.
    """
    lines = set()
    inside = False
    depth = 0
    for index, line in enumerate(text):
        found = ruled_title(text, index)
        if found is not None:
            inside = found == title
            depth = 0
        if not inside:
            continue
        code = re.sub(r'"(\\.|[^"\\])*"', '""', line.split("//", 1)[0])
        code = re.sub(r"/\*.*?\*/", "", code)
        if UNIT_END.match(code):
            inside = False
            continue
        for word in BLOCK_WORD.findall(code):
            depth += 1 if word in ("begin", "generate") else -1
            if depth < 0:
                inside = False
                break
        if inside:
            lines.add(index + 1)
    return lines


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
        return section_lines(text, value)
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
    parser.add_argument("--plan", default="doc/test_plan.rst", help="cover point table")
    parser.add_argument("--report-only", action="store_true",
                        help="report without failing on a missed goal or cover point")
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

    # Cover points
    print()
    plan = read_plan(args.plan)
    print(f"Cover points of {args.plan} ({len(plan)}):")
    failures = check_cover(plan, inputs, tests)

    print()
    cover = f"{len(plan) - len(failures)} of {len(plan)} cover points reached"
    if below or failures:
        reasons = ([f"lines and branches below the goal of {args.goal:g} %"] if below else []) \
                  + ([f"not reached: {', '.join(failures)}"] if failures else [])
        print(f"coverage: FAIL ({summary}, {cover}), {'; '.join(reasons)}")
        return 0 if args.report_only else 1
    print(f"coverage: PASS, goal of {args.goal:g} % met ({summary}), {cover}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
