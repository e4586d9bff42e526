#!/usr/bin/env python3
# =============================================================================
# gen_enc.py : encoder unit stimulus and expected grid beats
# =============================================================================
"""Writes one case of the encoder unit testbench as two files.

``<case>.stim`` starts with two header lines and then holds one line per
source item, in hexadecimal::

    sink <xorshift seed> <ready percent>
    throughput <0 or 1> <bound on ready-low cycles>
    b <idle> <idle setting> <sob> <data> <setting> <prompt> <marked> <discard>
    r <cycles> <valid held through reset>

A ``b`` item is presented after ``idle`` cycles with tvalid low and held
until accepted. The setting is the ENC_CODE word that ``enc_cfg_blk`` shows
while the beat is presented, and the idle setting the one it shows before.
``prompt`` asks for acceptance in the first cycle once every earlier block
has left (a beat with no start-of-block outside a block is taken at once
whatever is in flight), ``marked`` flags a start-of-block inside a block and ``discard`` a
beat that the encoder drops. An ``r``
item holds rst_n low for that many cycles right after the previous item is
accepted.

``<case>.exp`` holds one line per expected grid beat and a closing count::

    o <data> <tuser> <tlast> <epoch> <block>
    n <starts> <errors> <discards>

The epoch counts the resets before a block started. Beats of a block still
open at a reset are the grid of its information so far, so the testbench
may only see a prefix of them.

``--n-max 256`` writes the cases of ``enc_256.json`` for an encoder built at
N_MAX = 256, whose settings also draw the codes (256,247) and (256,239).

A case draws the single-error-correcting codes of the build unless its
``codes`` entry is ``all``, which adds the double-error-correcting ones, and
``pairs`` can keep the code pairs that hold a t = 2 code (``t2``) or one
code index. Every block's grid is checked against a product code built
row by row and column by column with the galois library's BCH codes (designed
distance 3 or 5 on the specification's field polynomial, plus the overall
parity) before any file is written.
"""

import argparse
import json
import sys
from pathlib import Path

from functools import lru_cache

import galois
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, code, encoder, grid  # noqa: E402
from pzmodel.config import CODES, LANES, code_k, code_m, code_n, code_t  # noqa: E402

galois.GF2.compile("python-calculate")

DRAIN_IDLE = 1200


# -----------------------------------------------------------------------------
# Plan
# -----------------------------------------------------------------------------

class Plan:
    def __init__(self, rng, codes, sink_percent=100, throughput=False):
        self.rng = rng
        self.codes = codes
        self.items = []
        self.sink_seed = int(rng.integers(1, 1 << 32))
        self.sink_percent = sink_percent
        self.throughput = throughput
        self.model = encoder.Encoder()
        self.marked = 0

    def junk_setting(self):
        row, col = (self.codes[value] for value in self.rng.integers(0, len(self.codes), 2))
        return encoder.setting_word(encoder.setting(
            row, int(self.rng.integers(0, code_k(row))), col,
            int(self.rng.integers(0, code_k(col)))))

    def beat(self, data, sob=False, cfg=None, idle=0):
        model = self.model
        marked = sob and model.in_block
        prompt = not model.in_block
        self.items.append(dict(kind="b", idle=idle, idle_cfg=self.junk_setting(), sob=int(sob),
                               data=int(data) & 0xFFFFFFFF,
                               cfg=encoder.setting_word(cfg) if sob else self.junk_setting(),
                               prompt=int(prompt), marked=int(marked),
                               discard=int(not sob and not model.in_block)))
        model.beat(data, sob, cfg)

    def block(self, cfg, idle=None, sent=None):
        """One block's beats, junk in the unused bits of its last beat."""
        info = self.rng.integers(0, 2, cfg.info_bits, dtype=np.uint8)
        words = encoder.pack_words(info)
        spare = len(words) * LANES - cfg.info_bits
        if spare:
            words[-1] |= int(self.rng.integers(0, 1 << spare)) << (LANES - spare)
        sent = len(words) if sent is None else sent
        for index in range(sent):
            gap = idle(index) if callable(idle) else (idle or 0) if index == 0 else 0
            self.beat(words[index], index == 0, cfg, gap)
        return info

    def stray(self, idle=0):
        self.beat(int(self.rng.integers(0, 1 << 32)), idle=idle)

    def reset(self, cycles, valid_through=False):
        self.items.append(dict(kind="r", cycles=cycles, valid=int(valid_through)))
        self.model.reset()


def random_setting(rng, codes, short_chance=0.6):
    row, col = (codes[value] for value in rng.integers(0, len(codes), 2))
    shorts = []
    for code in (row, col):
        k = code_k(code)
        draw = rng.random()
        shorts.append(0 if draw > short_chance else k - 1 if draw < 0.15
                      else int(rng.integers(1, k)))
    return encoder.setting(row, shorts[0], col, shorts[1])


def source_idle(rng, chance, longest):
    return lambda index: int(rng.integers(1, longest + 1)) if rng.random() < chance else 0


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

def pair_kept(spec, row, col):
    pairs = spec.get("pairs")
    if pairs is None:
        return True
    if pairs == "t2":
        return code_t(row) == 2 or code_t(col) == 2
    return int(pairs) in (row, col)


def case_b2b(spec, rng, codes):
    """Every code pair at no, some and the most shortening, back to back."""
    plan = Plan(rng, codes, throughput=True)
    some = {int(code): values for code, values in spec["some"].items()}
    turn = {code: 0 for code in some}

    def level(code, which):
        if which == "none":
            return 0
        if which == "most":
            return code_k(code) - 1
        value = some[code][turn[code] % len(some[code])]
        turn[code] += 1
        return value

    levels = ("none", "some", "most")
    settings = []
    for row in codes:
        for col in codes:
            if not pair_kept(spec, row, col):
                continue
            for row_level in levels:
                for col_level in levels:
                    settings.append(encoder.setting(row, level(row, row_level), col,
                                                    level(col, col_level)))

    # no two neighbours share a code pair, so every block changes code
    order = [int(index) for index in rng.permutation(len(settings))]
    for _ in range(1000):
        clash = [i for i in range(1, len(order)) if
                 (settings[order[i]].row_code, settings[order[i]].col_code)
                 == (settings[order[i - 1]].row_code, settings[order[i - 1]].col_code)]
        if not clash:
            break
        i = clash[0]
        j = int(rng.integers(0, len(order)))
        order[i], order[j] = order[j], order[i]
    else:
        raise SystemExit("b2b: no order without repeated code pairs")
    for index in order:
        plan.block(settings[index])
    return plan


def case_stalls(spec, rng, codes):
    """Random settings with random source gaps and sink stalls."""
    plan = Plan(rng, codes, sink_percent=spec["sink_percent"])
    idle = source_idle(rng, spec["gap_chance"], spec["gap_longest"])
    for _ in range(spec["blocks"]):
        plan.block(random_setting(rng, codes), idle=idle)
    return plan


def case_sob(spec, rng, codes):
    """Start-of-block inside blocks, and beats with no start-of-block."""
    plan = Plan(rng, codes, sink_percent=spec["sink_percent"])
    idle = source_idle(rng, spec["gap_chance"], 3)
    plan.stray()
    plan.stray(idle=2)
    for row, s2, col, s1 in spec["cut"]:
        cfg = encoder.setting(row, s2, col, s1)
        beats = encoder.info_beats(cfg)
        for sent in sorted({1, beats // 2, beats - 1} - {0}):
            plan.block(cfg, idle=idle, sent=sent)
        plan.block(cfg, idle=idle)

        # strays right after the last beat, after a gap, then a start
        plan.stray()
        plan.stray(idle=int(rng.integers(1, 40)))
        plan.block(random_setting(rng, codes), idle=idle, sent=1)
        plan.block(random_setting(rng, codes), idle=idle)
    return plan


def case_reset(spec, rng, codes):
    """Reset alone in mid-block and in a block's parity rows."""
    plan = Plan(rng, codes, sink_percent=spec["sink_percent"])
    small = encoder.setting(0, 0, 0, 0)
    large = encoder.setting(2, 0, 2, 0)
    for index, (cycles, where, after, held) in enumerate(spec["resets"]):
        for _ in range(2):
            plan.block(random_setting(rng, codes), idle=int(rng.integers(0, 4)))
        cfg = large if index % 2 == 0 else encoder.setting(1, 9, 2, 31)
        beats = encoder.info_beats(cfg)
        sent = {"first": 1, "middle": beats // 2, "last": beats}[where]
        plan.block(cfg, idle=DRAIN_IDLE, sent=sent)
        plan.reset(cycles, valid_through=held)
        if after == "stray":
            plan.stray()
            plan.block(small, idle=int(rng.integers(0, 3)))
        else:
            plan.block(small if index % 2 else large)
    plan.block(random_setting(rng, codes))
    return plan


CASES = {"b2b": case_b2b, "stalls": case_stalls, "sob": case_sob, "reset": case_reset}


# -----------------------------------------------------------------------------
# Check against galois
# -----------------------------------------------------------------------------

@lru_cache(maxsize=None)
def galois_bch(code_index):
    m = code_m(code_index)
    field = galois.GF(2**m, irreducible_poly=code.FIELD_POLY[m], compile="python-calculate")
    bch = galois.BCH(code_n(code_index) - 1, d=2 * code_t(code_index) + 1, extension_field=field)
    if bch.k != code_k(code_index):
        raise SystemExit(f"galois gives k = {bch.k} for code {code_index}")
    return bch


def galois_lines(info, code_index, short):
    """Extended codewords (positions 0 to n-1) of a stack of information lines."""
    n = code_n(code_index)
    words = np.zeros((info.shape[0], n), dtype=np.uint8)
    if info.shape[0]:
        words[:, short:n - 1] = np.asarray(galois_bch(code_index).encode(galois.GF2(info)))
        words[:, n - 1] = words[:, :n - 1].sum(axis=1) % 2
    return words


def galois_product(info, cfg):
    """n1 x n2 product code array of a block, rows first, then columns."""
    array = np.zeros((cfg.n1, cfg.n2), dtype=np.uint8)
    lines = info.reshape(cfg.k1 - cfg.s1, cfg.k2 - cfg.s2)
    array[cfg.s1:cfg.k1] = galois_lines(lines, cfg.row_code, cfg.s2)
    array[cfg.s1:] = galois_lines(array[cfg.s1:cfg.k1].T, cfg.col_code, cfg.s1).T[cfg.s1:]
    return array


def check_galois(plan):
    """Every block's grid equals the galois product code of its information."""
    for index, block in enumerate(plan.model.blocks):
        cfg = block.cfg
        ours = grid.grid_to_code(block.grid, cfg)
        theirs = galois_product(block.info, cfg)
        if not np.array_equal(ours, theirs):
            rows, cols = np.nonzero(ours != theirs)
            raise SystemExit(f"block {index} ({cfg.n2},{cfg.k2}) s2 = {cfg.s2} by "
                             f"({cfg.n1},{cfg.k1}) s1 = {cfg.s1}: model and galois differ at "
                             f"row {rows[0]}, position {cols[0]}")
    return len(plan.model.blocks)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def expected(plan):
    lines = []
    for index, block in enumerate(plan.model.blocks):
        for beat in block.beats:
            lines.append((beat.data, int(beat.first), int(beat.last), block.epoch, index))
    return lines


def ready_bound(plan):
    """Ready-low cycles allowed with the source always valid and the sink ready."""
    return sum(block.cfg.block_time - block.needed for block in plan.model.blocks)


def write(plan, folder, name):
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / f"{name}.stim", "w") as out:
        out.write(f"sink {plan.sink_seed:08x} {plan.sink_percent:x}\n")
        out.write(f"throughput {int(plan.throughput):x} {ready_bound(plan):x}\n")
        for item in plan.items:
            if item["kind"] == "b":
                out.write(f"b {item['idle']:x} {item['idle_cfg']:08x} {item['sob']:x} "
                          f"{item['data']:08x} {item['cfg']:08x} {item['prompt']:x} "
                          f"{item['marked']:x} {item['discard']:x}\n")
            else:
                out.write(f"r {item['cycles']:x} {item['valid']:x}\n")
    beats = expected(plan)
    model = plan.model
    with open(folder / f"{name}.exp", "w") as out:
        for data, first, last, epoch, block in beats:
            out.write(f"o {data:08x} {first:x} {last:x} {epoch:x} {block:x}\n")
        out.write(f"n {model.starts:x} {model.errors:x} {model.discards:x}\n")
    return beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n-max", type=int, choices=(128, 256), default=128,
                        help="largest code length of the encoder build")
    parser.add_argument("--cases", help="case file (enc.json, or enc_256.json at N_MAX = 256)")
    parser.add_argument("--out", required=True, help="folder of the case files")
    parser.add_argument("names", nargs="*", help="cases to write (all by default)")
    args = parser.parse_args()

    default_cases = "enc.json" if args.n_max == 128 else f"enc_{args.n_max}.json"
    cases = Path(args.cases) if args.cases else Path(__file__).parent / "cases" / default_cases
    built = tuple(code for code in CODES if code_n(code) <= args.n_max)
    specs = json.loads(cases.read_text())
    for name in args.names or list(specs):
        spec = specs[name]
        codes = built if spec.get("codes") == "all" else tuple(c for c in built if code_t(c) == 1)
        plan = CASES[spec.get("kind", name)](spec, channel.generator(spec["seed"]), codes)
        checked = check_galois(plan)
        beats = write(plan, Path(args.out), name)
        model = plan.model
        print(f"{args.out}/{name}: {len(plan.items)} items, {len(model.blocks)} blocks, "
              f"{len(beats)} grid beats, {model.errors} errors, {model.discards} discards, "
              f"{model.epoch} resets, {checked} grids equal to galois")


if __name__ == "__main__":
    main()
