#!/usr/bin/env python3
# =============================================================================
# gen_term_toggles.py : terminal top cases of the toggle measure
# =============================================================================
"""Writes the cases of ``make toggles`` with the terminal top generator.

Every case of the case file sends the same blocks from the same seed, and
the cases differ only in the early termination fields of DECODE (bit 20 and
bits 27 to 24), which the commit writes. Each case is written as
``gen_term.py`` writes its own, with the model deciding termination. The
iterations that each block runs in the model are printed, and the script
fails where they differ from those of the stopping rule of ``accuracy.py``.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_term  # noqa: E402

import accuracy  # noqa: E402
from pzmodel.terminal import TermConfig  # noqa: E402


def case_et_toggles(bench, spec, rng):
    """Back-to-back blocks of one code at one iteration count."""
    gen_term.opening(bench)
    row, col = spec["codes"]
    cfg = TermConfig(row_code=row, col_code=col, iterations=spec["iterations"],
                     et_enable=bool(spec["et_enable"]), et_min=spec["et_min"],
                     n_max=bench.n_max)
    bench.run_to(bench.commit(cfg))
    bench.open_window(cfg, measure=spec["blocks"] > cfg.interleave)
    for _ in range(spec["blocks"]):
        bench.offer(cfg, spec["ebn0_db"])
    bench.drain_queue()
    bench.close_window()
    bench.report.append((cfg, spec["blocks"]))
    return bench.cycle


def block_iterations(bench, result, spec):
    """Iterations of each complete block in the model, checked against the
    stopping rule of ``accuracy.py`` when termination is on."""
    complete = bench.term.complete
    model = [int(result.decoded[block.start].iterations) for block in complete]
    if spec["et_enable"]:
        grids = np.array([bench.grids[block.tag] for block in complete])
        _, _, _, rule = accuracy.stop_decode(grids, complete[0].cfg, spec["et_min"])
        if [int(value) for value in rule] != model:
            raise SystemExit(f"the model runs {model} iterations, the stopping rule of "
                             f"accuracy.py gives {list(rule)}")
    return model


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default=str(Path(__file__).parent / "cases"
                                               / "term_toggles_n64.json"))
    parser.add_argument("--n-max", type=int, default=64, help="N_MAX of the terminal top")
    parser.add_argument("--out", required=True, help="folder of the case files")
    args = parser.parse_args()

    gen_term.CASES["et_toggles"] = case_et_toggles
    specs = json.loads(Path(args.cases).read_text())
    for name, spec in specs.items():
        bench, result = gen_term.build(name, spec, args.n_max)
        gen_term.write(bench, result, Path(args.out), name)
        iterations = block_iterations(bench, result, spec)
        print(f"{args.out}/{name}: {bench.cycle} cycles, {len(result.decoded)} complete blocks, "
              f"{len(result.transfers)} output beats, et_enable {spec['et_enable']}, "
              f"ET_MIN {spec['et_min']}, Eb/N0 {spec['ebn0_db']} dB")
        for cfg, blocks in bench.report:
            print(f"  ({cfg.n2},{cfg.k2}) x ({cfg.n1},{cfg.k1}) I={cfg.iterations} "
                  f"T={cfg.block_time} K={cfg.interleave} blocks={blocks} "
                  f"patterns={cfg.patterns} rule={cfg.rule}")
        print(f"  iterations run in the model: {iterations}, "
              f"mean {sum(iterations) / len(iterations):.3f}")


if __name__ == "__main__":
    main()
