#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and their faults into the table
# =============================================================================
"""Draws one-line faults over the RTL units that the table does not hold yet.

Candidate lines are statements of rtl/pz_*.sv (not packages, tops or
generated constant tables) on which at least one operator applies. Declarations, comments and assertion
lines are left out, and so is the reset branch. A line is control logic if it lies inside an always_ff
block or names a state, valid, ready, count, last, start, abort, busy, done or
enable signal; every other line is data logic.

The first draw takes 30 lines, half of them control. A later draw adds rows
only for units that no earlier draw saw (drawn_units.list), as many as their
share of 30 by candidate lines. Units named on the command line that hold no
row take part again, even when an earlier draw saw them. Lines are drawn with
shuf from the committed random source, and each line takes operator (line
number mod the number that apply) from the fixed list below.

With --each, every named unit takes exactly one row instead of its share.
The named units are shuffled, the first half (rounded up) draw a control
line and the rest a data line, and a unit without a line of its kind draws
the other kind.

With --changed REV, the named units may already hold rows. Each takes one
row, as with --each, drawn only from the lines that differ from revision
REV, so that a feature's new logic gets rows of its own.

With --kind, every named unit draws a line of that kind, and a unit
without one stops the draw. With --decisions, a line that decides also
counts as control: a comparison, a logical operator, or the condition of an
if, case or ?: select. Loop headers, generate conditions and elaboration
messages stay data. A line that already holds a row is never drawn again.
"""

import argparse
import csv
import math
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import run_tests  # noqa: E402

TABLE = Path("dv/mutants/table.csv")
SOURCE = Path("dv/mutants/random.src")
DRAWN = Path("dv/mutants/drawn_units.list")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
TOTAL = 30

CONTROL = re.compile(r"state|valid|ready|count|last|start|abort|busy|done|enable", re.I)
SKIP = re.compile(r"^\s*(//|/\*|\*|`|import|module|endmodule|input|output|inout|logic|wire|"
                  r"localparam|parameter|typedef|genvar|function|endfunction|task)|"
                  r"assert|assume|cover|property|\bif\s*\(\s*!\s*rst_n\s*\)|\$past|\$rose|\$fell|\$stable|\|->|\|=>")
DECISION = re.compile(r"==|!=|(?<=\s)[<>]=?(?=\s)|&&|\|\||(?:^|[\s(])!(?!=)|\?|\b(if|case)\s*\(")
STRUCTURE = re.compile(r"\bfor\s*\(|\bbegin\s*:|\$(error|fatal|warning|info|display)\b")

# -----------------------------------------------------------------------------
# Operators, in fixed order
# -----------------------------------------------------------------------------


def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth, start = 0, match.end() - 1
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return f"{text[:start]}(!{text[start:index + 1]}){text[index + 1:]}"
    return None


def substitute(pattern, replacement):
    return lambda text: re.sub(pattern, replacement, text, count=1) \
        if re.search(pattern, text) else None


def off_by_one(text):
    match = re.search(r"(?<![\w'.\[:])(\d+)(?![\w'.\]:])|'d(\d+)", text.split("<=", 1)[-1])
    if not match:
        return None
    offset = len(text) - len(text.split("<=", 1)[-1])
    group = 1 if match.group(1) else 2
    begin, end = match.span(group)
    return text[:offset + begin] + str(int(match.group(group)) + 1) + text[offset + end:]


OPERATORS = [
    ("eq-to-ne", substitute(r"==", "!=")),
    ("ne-to-eq", substitute(r"!=", "==")),
    ("lt-to-le", substitute(r"(?<=\s)<(?=\s)", "<=")),
    ("gt-to-ge", substitute(r"(?<=\s)>(?=\s)", ">=")),
    ("add-to-sub", substitute(r"(?<=\s)\+(?=\s)", "-")),
    ("sub-to-add", substitute(r"(?<=\s)-(?=\s)", "+")),
    ("and-to-or", substitute(r"&&", "||")),
    ("or-to-and", substitute(r"\|\|", "&&")),
    ("bitand-to-bitor", substitute(r"(?<=\s)&(?=\s)", "|")),
    ("bitor-to-bitand", substitute(r"(?<=\s)\|(?=\s)", "&")),
    ("invert-condition", invert_condition),
    ("constant-plus-one", off_by_one),
]

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------


def candidates(path, decisions=False):
    """Yields (line number, kind, text) for each line that an operator changes.

    Lines of simulation-only blocks and the continuation lines of a property
    statement are left out, because they hold no logic of the design."""
    in_flop, opened, depth = False, False, 0
    sim_only, in_property = False, False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0]
        if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
            sim_only = True
        elif sim_only and re.match(r"\s*`endif", code):
            sim_only = False
        starts_property = re.search(r"\b(assert|assume|cover)\s+property\b", code)
        continues_property = in_property
        if starts_property or in_property:
            in_property = not code.rstrip().endswith(";")
        if sim_only or continues_property:
            continue
        if "always_ff" in code:
            in_flop, opened, depth = True, False, 0
        was_flop = in_flop
        if in_flop:
            begins = len(re.findall(r"\bbegin\b", code))
            depth += begins - len(re.findall(r"\bend\b", code))
            opened = opened or begins > 0
            if opened and depth <= 0 or not opened and code.rstrip().endswith(";"):
                in_flop = False
        decides = decisions and DECISION.search(code) and not STRUCTURE.search(code)
        kind = "control" if was_flop or CONTROL.search(code) or decides else "data"
        if code.strip() and not SKIP.search(code) and \
                any(apply(code) for _, apply in OPERATORS):
            yield number, kind, text


def changed_lines(path, revision):
    """Line numbers of path that differ from the same file at revision."""
    out = subprocess.run(["git", "diff", "-U0", revision, "--", str(path)],
                         check=True, capture_output=True, text=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        count = 1 if count == "" else int(count)
        numbers.update(range(int(start), int(start) + count))
    return numbers


def shuffle(keys, count):
    with tempfile.NamedTemporaryFile("w") as pool:
        pool.write("".join(f"{key}\n" for key in keys))
        pool.flush()
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={SOURCE}", pool.name],
                             check=True, capture_output=True, text=True).stdout
    return out.split()


def test_for(unit, path, tests):
    short = unit.removeprefix("pz_")
    for test in tests.values():
        if short in (test["name"], test["top"].removeprefix("tb_")):
            return test["name"]
    for test in tests.values():
        files = Path(test["files"])
        if files.exists() and path.name in files.read_text():
            return test["name"]
    return ""


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

def write(rows):
    with TABLE.open("w", newline="") as out:
        writer = csv.DictWriter(out, FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*", help="units without a row to draw again")
    parser.add_argument("--each", action="store_true", help="one row for every named unit")
    parser.add_argument("--changed", metavar="REV",
                        help="one row for every named unit, from its lines changed since REV")
    parser.add_argument("--kind", choices=("control", "data"),
                        help="every named unit draws a line of this kind")
    parser.add_argument("--decisions", action="store_true",
                        help="count comparisons, logical operators and conditions as control")
    args = parser.parse_args()
    if args.kind and not (args.each or args.changed):
        sys.exit("mutants-draw: --kind needs --each or --changed")
    args.each = args.each or bool(args.changed)

    rows = list(csv.DictReader(TABLE.open())) if TABLE.exists() else []
    done = {words[0] for words, _ in run_tests.read_list(DRAWN)}
    units = {path.stem: path for path in sorted(Path("rtl").glob("pz_*.sv"))
             if not path.stem.endswith(("_pkg", "_top"))
             and "Generated" not in "".join(path.read_text().splitlines(True)[:10])}
    if not units:
        sys.exit("mutants-draw: no unit RTL yet, nothing drawn")

    lines = {unit: list(candidates(path, args.decisions)) for unit, path in units.items()}
    taken = {(row["file"], row["old"]) for row in rows}
    for unit, path in units.items():
        lines[unit] = [item for item in lines[unit] if (str(path), item[2]) not in taken]
    tests = run_tests.read_tests("dv/tests.list")
    for row in rows:
        if not row["test"] and row["unit"] in units:
            row["test"] = test_for(row["unit"], units[row["unit"]], tests)
    held = {row["unit"] for row in rows}
    for unit in args.units:
        if unit not in units or (unit in held and not args.changed):
            sys.exit(f"mutants-draw: {unit} is not a unit without rows")
    if args.changed:
        for unit in args.units:
            keep = changed_lines(units[unit], args.changed)
            lines[unit] = [item for item in lines[unit] if item[0] in keep]
    if args.each and not args.units:
        sys.exit("mutants-draw: --each needs the units named")
    new = [unit for unit in units if unit not in done or unit in args.units]
    if args.each:
        new = [unit for unit in units if unit in args.units]
    if not new:
        write(rows)
        print("mutants-draw: no unit is new since the last draw, nothing drawn")
        return 0
    share = sum(len(lines[unit]) for unit in new) / max(1, sum(map(len, lines.values())))
    count = TOTAL if not rows else max(2, round(TOTAL * share))

    pools = {kind: [f"{unit}:{number}" for unit in new for number, found, _ in lines[unit]
                    if found == kind] for kind in ("control", "data")}
    control = min(math.ceil(count / 2), len(pools["control"]))
    data = min(count - control, len(pools["data"]))
    control = min(count - data, len(pools["control"]))
    drawn = shuffle(pools["control"], control) + shuffle(pools["data"], data)

    # One row per named unit
    if args.each:
        order = shuffle(new, len(new))
        drawn = []
        for index, unit in enumerate(order):
            kinds = ["control", "data"] if index < math.ceil(len(order) / 2) else ["data", "control"]
            if args.kind:
                kinds = [args.kind]
            kind = next((kind for kind in kinds
                         if any(found == kind for _, found, _ in lines[unit])), None)
            if kind is None:
                sys.exit(f"mutants-draw: {unit} has no {' or '.join(kinds)} line that an "
                         "operator changes")
            drawn += shuffle([f"{unit}:{number}" for number, found, _ in lines[unit]
                              if found == kind], 1)

    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for key in drawn:
        unit, number = key.split(":")
        number, kind, text = next(item for item in lines[unit] if item[0] == int(number))
        usable = [(name, apply) for name, apply in OPERATORS if apply(text.split("//")[0])]
        name, apply = usable[number % len(usable)]
        comment = text[len(text.split("//")[0]):]
        rows.append(dict(id=next_id, unit=unit, file=str(units[unit]), line=number, kind=kind,
                         operator=name, old=text, new=apply(text.split("//")[0]) + comment,
                         test=test_for(unit, units[unit], tests), status="new"))
        next_id += 1

    write(rows)
    with DRAWN.open("a") as out:
        out.write("".join(f"{unit}\n" for unit in new if unit not in done))
    print(f"mutants-draw: {len(drawn)} rows added for {', '.join(new)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
