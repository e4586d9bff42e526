#!/usr/bin/env python3
# =============================================================================
# equiv.py : prove a surviving mutant equivalent to the RTL
# =============================================================================
"""Runs the equivalence passes of Yosys (equiv_make, equiv_simple,
equiv_induct) between a unit and its mutant, at the parameters given.

    equiv.py ROW TOP [--seq=N] [NAME=VALUE ...] [-SLANG_OPTION ...]

--seq sets the depth of the sequential passes (5 by default). --identical
instead writes both elaborated designs, without source locations, and
passes only if they are the same text, which proves a mutant that changes
nothing that synthesis keeps (an assertion, or the message of an error that
never elaborates) without a long equivalence search. --list=FILE
reads the sources from a file list instead of the default set, for a unit
with submodules, and can be given more than once. Other options
that start with a dash go to the reader of both designs, for example
-Wno-index-oob to elaborate a constant index past the end of an array, which
the language drops on a write.

Exit 0 only when every $equiv cell is proven.
"""

import csv
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/table.csv")
SOURCES = ["rtl/pz_pkg.sv", "rtl/pz_eng_pkg.sv", "rtl/pz_out_pkg.sv", "rtl/macros/fakeram7_256x32.sv", "rtl/pz_ram_sp.sv"]


def read(label, files, top, params, options):
    sets = " ".join([f"-G {param}" for param in params] + options)
    return (f"read_slang --ignore-assertions --unroll-limit=100000 {sets} --top {top} {' '.join(files)}\n"
            f"hierarchy -top {top}\n"
            "proc; flatten; async2sync; opt -full; memory; memory_map; opt -full\n"
            f"rename {top} {label}\n"
            f"design -stash {label}\n")


def same_text(folder, base, row, gate, top, params, options):
    """Elaborates both designs and compares them as text, source locations left out."""
    texts = []
    for label, source in (("gold", row["file"]), ("gate", str(gate))):
        out = Path(folder) / f"{label}.il"
        script = (read(label, base + [source], top, params, options)
                  + f"design -load {label}\nrename {label} {top}\n"
                  + f"write_rtlil -selected {out}\n")
        code = subprocess.run(["yosys", "-q", "-p", script], capture_output=True).returncode
        if code != 0 or not out.exists():
            print(f"equiv: row {row['id']}: {label} did not elaborate")
            return 1
        texts.append([line for line in out.read_text().splitlines()
                      if "attribute \\src" not in line and not line.startswith("autoidx")])
    same = texts[0] == texts[1]
    print(f"equiv: row {row['id']}: {'identical designs, proven equivalent' if same else 'designs differ, NOT proven'}")
    return 0 if same else 1


def main():
    row_id, top, *rest = sys.argv[1:]
    lists = [word.split("=", 1)[1] for word in rest if word.startswith("--list=")]
    rest = [word for word in rest if not word.startswith("--list=")]
    identical = "--identical" in rest
    rest = [word for word in rest if word != "--identical"]
    sources = [line.strip() for name in lists for line in Path(name).read_text().splitlines()
               if line.strip().endswith(".sv") and not line.lstrip().startswith("//")] or SOURCES
    depths = [int(word.split("=", 1)[1]) for word in rest if word.startswith("--seq=")]
    params = [word for word in rest if not word.startswith("-")]
    options = [word for word in rest if word.startswith("-") and not word.startswith("--seq=")]
    depth = depths[-1] if depths else 5
    row = next(row for row in csv.DictReader(TABLE.open()) if row["id"] == row_id)
    lines = Path(row["file"]).read_text().splitlines(True)
    matches = [index for index, text in enumerate(lines) if text.rstrip("\n") == row["old"]]
    number = int(row["line"]) - 1
    if lines[number].rstrip("\n") != row["old"] and len(matches) != 1:
        sys.exit(f"equiv: row {row_id}: line gone")
    number = number if lines[number].rstrip("\n") == row["old"] else matches[0]

    with tempfile.TemporaryDirectory() as folder:
        gate = Path(folder) / Path(row["file"]).name
        lines[number] = row["new"] + "\n"
        gate.write_text("".join(lines))
        base = [source for source in sources if source != row["file"]]
        if identical:
            return same_text(folder, base, row, gate, top, params, options)
        script = (read("gold", base + [row["file"]], top, params, options)
                  + read("gate", base + [str(gate)], top, params, options)
                  + "design -copy-from gold -as gold gold\n"
                  + "design -copy-from gate -as gate gate\n"
                  + "equiv_make gold gate equiv\nhierarchy -top equiv\n"
                  + f"equiv_simple -seq {depth}\nequiv_induct -seq {depth}\n"
                  + "equiv_status -assert\n")
        log = Path(folder) / "equiv.log"
        code = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script],
                              capture_output=True).returncode
        summary = [line for line in log.read_text().splitlines()
                   if "proven" in line or "ERROR" in line]
    print("\n".join(summary[-2:]))
    print(f"equiv: row {row_id}: {'proven equivalent' if code == 0 else 'NOT proven'}")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
