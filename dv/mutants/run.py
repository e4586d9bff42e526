#!/usr/bin/env python3
# =============================================================================
# run.py : run the mutants of the units that joined CI
# =============================================================================
"""Applies each table row of a joined unit to a copy of rtl/ and runs its test.

Only a failing test kills a mutant. A mutant builds when both Verilator's lint
and slang take it with its test's files. A mutant that does not build, whose
line is gone or that reaches the wall-clock limit is reported and fails the
target.
A survivor fails it too unless its status is waived or equivalent, with a
reason, and at most two rows are waived.
"""

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

TABLE = Path("dv/mutants/table.csv")
UNITS = Path("dv/mutants/units_in_ci.list")


def run_mutant(row, tests, build, timeout):
    root = Path(build).resolve() / row["id"]
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree("rtl", root / "rtl")
    (root / "dv").symlink_to(Path("dv").resolve())

    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip("\n") != row["old"]:
        # A line that edits above it have moved is still the drawn line when
        # its text stands once in the file. Where the text stands several
        # times, as in repeated port maps, the copy nearest the drawn line
        # number is taken, and a tie counts as gone.
        matches = [index + 1 for index, text in enumerate(lines)
                   if text.rstrip("\n") == row["old"]]
        distances = sorted(abs(match - number) for match in matches)
        if not matches or len(distances) > 1 and distances[0] == distances[1]:
            return "line gone"
        number = min(matches, key=lambda match: abs(match - number))
    lines[number - 1] = row["new"] + "\n"
    path.write_text("".join(lines))

    test = tests.get(row["test"])
    if test is None:
        return "no test"

    # The test reads its case files relative to the copy, so they are linked
    # in, and a missing one fails the row instead of failing the testbench.
    (root / "build").mkdir()
    (root / "build" / "vectors").symlink_to(Path("build/vectors").resolve())
    for arg in test["plusargs"]:
        if arg.startswith("+vectors="):
            case = root / arg.partition("=")[2]
            if not case.exists() and not any(case.parent.glob(case.name + ".*")):
                return "no vectors"

    # The simulator reports a compile error like a failed run, so the mutant
    # must first build on its own: a build error is never a kill. The dataflow
    # optimizer only rewrites logic and slowed the check, so it is off.
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "--timing", "-fno-dfg", "-f", test["files"], "--top-module", test["top"]],
                          cwd=root, capture_output=True)
    if lint.returncode != 0:
        return "build error"
    # Verilator accepts some constant-function faults, such as an index past
    # the end of a vector, that the lint's and synthesis's reader refuse.
    elaborate = subprocess.run(["slang", "-q", "-f", test["files"], "--top", test["top"]],
                               cwd=root, capture_output=True)
    if elaborate.returncode != 0:
        return "build error"
    # The simulator compiles and runs at once; Verilator only where the test needs it.
    simulators = ("verilator",) if test["only"] else ("sim",)
    status, _ = run_tests.run_testbench(test, root, root / "build", timeout,
                                        simulators=simulators)
    return {"fail": "killed", "pass": "survived", "build": "build error",
            "timeout": "timeout", "error": "cannot run"}[status]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("MUTANT_TIMEOUT", 120)))
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("MUTANT_JOBS", run_tests.CORES)))
    parser.add_argument("ids", nargs="*", help="rows to run, whether or not their unit joined CI")
    args = parser.parse_args()

    units = {words[0] for words, _ in run_tests.read_list(UNITS)}
    if not units and not args.ids:
        print("mutants: no unit has joined CI yet, so no mutant was run")
        return 0
    rows = [row for row in csv.DictReader(TABLE.open())] if TABLE.exists() else []
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: FAIL, no table rows {', '.join(sorted(unknown))}")
            return 1
        units = {row["unit"] for row in rows if row["id"] in args.ids}
        rows = [row for row in rows if row["id"] in args.ids]
    # A row whose line is gone has left the table, as its status says.
    rows = [row for row in rows if row["unit"] in units and not row["status"].startswith("gone:")]
    missing = units - {row["unit"] for row in rows}
    if missing:
        print(f"mutants: FAIL, no table rows for {', '.join(sorted(missing))}")
        return 1

    waived = [row for row in rows if row["status"].startswith(("waived", "equivalent"))]
    if len([row for row in waived if row["status"].startswith("waived")]) > 2:
        print("mutants: FAIL, more than two rows are waived")
        return 1
    if any(":" not in row["status"] or not row["status"].split(":", 1)[1].strip()
           for row in waived):
        print("mutants: FAIL, a waived or equivalent row has no reason")
        return 1

    tests = run_tests.read_tests("dv/tests.list")
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda row: run_mutant(row, tests, args.build, args.timeout),
                                rows))

    bad = 0
    for row, result in zip(rows, results):
        excused = result == "survived" and row in waived
        bad += result != "killed" and not excused
        note = f" ({row['status']})" if excused else ""
        print(f"{result:12} {row['id']:>3} {row['unit']}:{row['line']} "
              f"{row['operator']} -> {row['test']}{note}")
    killed = results.count("killed")
    print(f"mutants: {killed} killed, {len(rows) - killed} not killed, {bad} unexcused")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
