#!/usr/bin/env python3
# =============================================================================
# gen_tp_dec.py : pattern decoder and locator vectors from the model
# =============================================================================
"""Writes the vectors of the pattern decoder testbench into one folder.

``locator.vec`` holds one locator case a line, every (S1, S3, Q) of every
t = 2 code and every (S1, Q) of every t = 1 code with a few S3 each:

    code short syn1 syn3 par ok corr_on corr_pos0 corr_pos1

``lines_<N>.vec`` holds the lines of the decoder bench of N_MAX = N, one
line of the file each, with the 16 candidates that the model gives:

    t_m1 code short beats_m1 patterns syn syn3 par lrp_pos lrp_mag mag_line
    cases { valid lrp_flip extra extra_pos1 extra_pos0 metric } x 16

``code`` is the size (m - 5), ``lrp_pos`` and ``lrp_mag`` pack LRP i in
bits 8i and 6i up, ``mag_line`` packs grid position g in bits 6g up and
``cases`` holds one bit for each case of CASE_NAMES that the line reaches.
Every value is hexadecimal. The run fails when a case is not reached for
every m at every size.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import code as codes  # noqa: E402
from pzmodel import engine  # noqa: E402
from pzmodel.config import (F_MAX, LANES, LRPS, PATTERN_FIELD, PATTERNS, RP_MAX,  # noqa: E402
                            RULE_COMPETITOR, code_k, code_m, code_n)

SEED = 20261221
SIZES = (32, 128, 256)
PATTERN_BITS = engine.PATTERN_BITS
PATTERN_ODD = engine.PATTERN_ODD

CASE_NAMES = (
    "zero syndrome, even parity",
    "zero syndrome, odd parity",
    "single error, odd parity",
    "single error, even parity",
    "two errors",
    "two errors, odd parity",
    "trace 1",
    "S1 zero, S3 not zero",
    "correction on a flipped LRP",
    "correction on an unflipped LRP",
    "correction shortened",
    "two patterns, one codeword",
    "no codeword",
)
CASE = {name: bit for bit, name in enumerate(CASE_NAMES)}

# lines drawn for each (m, t) at each size before the case check
LINES_T2 = 700
LINES_T1 = 150


# -----------------------------------------------------------------------------
# Locator cases
# -----------------------------------------------------------------------------

def locator_expect(code, short, s1, s3, par):
    """(ok, corr_on, pos0, pos1) of one case from the model's line decoders."""
    if code >= 4:
        valid, positions = codes.correction_t2(s1, s3, par, code, short)
    else:
        valid, position = codes.correction(s1, par, code, short)
        positions = (position,) if position >= 0 else ()
    if not valid:
        return 0, 0, 0, 0
    pos = list(positions) + [0] * (2 - len(positions))
    return 1, (1 << len(positions)) - 1, pos[0], pos[1]


def locator_cases(rng):
    rows = []
    for code in range(8):
        n, k = code_n(code), code_k(code)
        if code >= 4:
            s1, s3, par = (axis.ravel() for axis in np.meshgrid(
                np.arange(n), np.arange(n), np.arange(2), indexing="ij"))
        else:
            s1, par, _ = (axis.ravel() for axis in np.meshgrid(
                np.arange(n), np.arange(2), np.arange(4), indexing="ij"))
            s3 = rng.integers(0, n, len(s1))
        short = np.array((0, k - 1, int(rng.integers(1, k - 1))))[rng.integers(0, 3, len(s1))]
        if code >= 4:
            valid, first, second = codes.locate_t2(s1, s3, par, code)
        else:
            valid = (s1 == 0) | (par == 1)
            first = np.where(par == 1, np.where(s1 == 0, n - 1,
                                                n - 2 - codes.tables(code).log[s1]), -1)
            second = np.full(len(s1), -1)
        slots = np.stack([first, second], axis=1)
        used = slots >= 0
        valid &= ~(used & (slots < short[:, None])).any(axis=1)
        used &= valid[:, None]
        slots = np.where(used, slots, 0)
        corr_on = used[:, 0] + 2 * used[:, 1]
        rows += zip(np.full(len(s1), code).tolist(), short.tolist(), s1.tolist(), s3.tolist(),
                    par.tolist(), valid.astype(int).tolist(), corr_on.tolist(),
                    slots[:, 0].tolist(), slots[:, 1].tolist())

    # The rows above are built from arrays, so a sample is checked against
    # the model's per-line decoders.
    for index in rng.integers(0, len(rows), 4000):
        row = rows[index]
        if tuple(row[5:]) != locator_expect(*row[:5]):
            sys.exit(f"locator row {row} differs from the model's {locator_expect(*row[:5])}")
    return rows


# -----------------------------------------------------------------------------
# Lines
# -----------------------------------------------------------------------------

def random_short(rng, code):
    k = code_k(code)
    choice = int(rng.integers(0, 4))
    if choice == 0:
        return 0
    if choice == 1:
        return k - 1 - int(rng.integers(0, 4))
    return int(rng.integers(0, k))


def draw_line(rng, code, short):
    """R' on the grid window of one line: a codeword seen with a few errors.

    Most lines hold zero to four errors of small magnitude among the least
    reliable positions, so that patterns correct them, miss them or locate
    a third position. Some lines are random values.
    """
    n, k = code_n(code), code_k(code)
    beats = -(-(n - short) // LANES)
    offset = n - LANES * beats
    width = LANES * beats
    if rng.integers(0, 8) == 0:
        rp = rng.integers(-RP_MAX, RP_MAX + 1, width)
        return rp, offset, beats
    info = rng.integers(0, 2, k - short).astype(np.uint8)
    word = codes.encode(info, code, short)[offset:]
    mag = rng.integers(12, RP_MAX + 1, width)
    unshortened = np.arange(max(short - offset, 0), width)
    errors = rng.choice(unshortened, int(rng.choice([0, 1, 1, 2, 2, 2, 3, 3, 4])), replace=False)
    if rng.integers(0, 4) == 0:
        errors = np.union1d(errors, [width - 1])
    weak = rng.choice(unshortened, int(rng.integers(0, 5)), replace=False)
    mag[weak] = rng.integers(0, 12, len(weak))
    mag[errors] = rng.integers(0, 12, len(errors))
    bits = word.copy()
    bits[errors] ^= 1
    rp = np.where(bits == 1, -mag, mag)
    return rp, offset, beats


def pattern_cases(code, short, offset, detail, patterns):
    """Bit mask of CASE_NAMES that the line's patterns reach."""
    tab = codes.tables(code)
    lrp = detail.lrp_pos
    mask = 0
    s_t = np.full(PATTERNS, int(detail.s))
    s3_t = np.full(PATTERNS, int(detail.s3) if detail.s3 is not None else 0)
    for i in range(LRPS):
        s_t ^= np.where(PATTERN_BITS[:, i], int(tab.h[offset + lrp[i]]), 0)
        if tab.t == 2:
            s3_t ^= np.where(PATTERN_BITS[:, i], int(tab.h3[offset + lrp[i]]), 0)
    q_t = int(detail.q) ^ PATTERN_ODD
    for p in range(patterns):
        s1, s3, q = int(s_t[p]), int(s3_t[p]), int(q_t[p])
        if tab.t == 2:
            c = int(codes.multiply(s3, tab.inv_cube[s1], tab)) ^ 1
            if s1 == 0 and s3 == 0:
                mask |= 1 << CASE[f"zero syndrome, {'odd' if q else 'even'} parity"]
            elif s1 == 0:
                mask |= 1 << CASE["S1 zero, S3 not zero"]
            elif c == 0:
                mask |= 1 << CASE[f"single error, {'odd' if q else 'even'} parity"]
            elif tab.trace_one[c]:
                mask |= 1 << CASE["trace 1"]
            else:
                mask |= 1 << CASE["two errors, odd parity" if q else "two errors"]
            valid, first, second = (int(v) for v in codes.locate_t2(s1, s3, q, code))
            located = [pos for pos in (first, second) if pos >= 0] if valid else []
        else:
            if s1 == 0:
                mask |= 1 << CASE[f"zero syndrome, {'odd' if q else 'even'} parity"]
            else:
                mask |= 1 << CASE[f"single error, {'odd' if q else 'even'} parity"]
            valid, position = codes.correction(s1, q, code)
            located = [position] if valid and position >= 0 else []
        if any(pos < short for pos in located):
            mask |= 1 << CASE["correction shortened"]
            continue
        for pos in located:
            for i in range(LRPS):
                if pos - offset == lrp[i]:
                    mask |= 1 << CASE["correction on a flipped LRP" if PATTERN_BITS[p, i]
                                      else "correction on an unflipped LRP"]
    valid = detail.cand_valid[:patterns]
    if not valid.any():
        mask |= 1 << CASE["no codeword"]
    keys = set()
    for p in np.nonzero(valid)[0]:
        key = (tuple(detail.cand_lrp_flip[p]), tuple(np.atleast_1d(detail.cand_extra[p])),
               tuple(np.atleast_1d(detail.cand_extra_pos[p])))
        if key in keys:
            mask |= 1 << CASE["two patterns, one codeword"]
        keys.add(key)
    return mask


def line_words(rng, code, short, offset, beats, patterns, rp, detail, n_max):
    """Fields of one line of lines_<N>.vec."""
    m = code_m(code)
    junk = lambda: (int(rng.integers(0, 256)) << m) & 0xFF if rng.integers(0, 2) else 0  # noqa: E731
    s3 = int(detail.s3) if detail.s3 is not None else int(rng.integers(0, 1 << m))
    mag = np.zeros(n_max, dtype=np.int64)
    mag[: LANES * beats] = np.abs(rp)
    mag[LANES * beats:] = rng.integers(0, RP_MAX + 1, n_max - LANES * beats)
    lrp_pos = sum(int(p) << (8 * i) for i, p in enumerate(detail.lrp_pos))
    lrp_mag = sum(int(v) << (6 * i) for i, v in enumerate(detail.lrp_mag))
    mag_line = sum(int(v) << (6 * g) for g, v in enumerate(mag))
    words = [code >> 2, code & 3, short, beats - 1, PATTERN_FIELD[patterns],
             int(detail.s) | junk(), s3 | junk(), int(detail.q), lrp_pos, lrp_mag, mag_line,
             pattern_cases(code, short, offset, detail, patterns)]
    for p in range(PATTERNS):
        extra = np.zeros(2, dtype=np.int64)
        extra_pos = np.zeros(2, dtype=np.int64)
        slots = np.atleast_1d(detail.cand_extra[p])
        extra[: len(slots)] = slots
        extra_pos[: len(slots)] = np.atleast_1d(detail.cand_extra_pos[p])
        flip = sum(int(f) << i for i, f in enumerate(detail.cand_lrp_flip[p]))
        words += [int(detail.cand_valid[p]), flip, int(extra[0]) | int(extra[1]) << 1,
                  int(extra_pos[1]), int(extra_pos[0]), int(detail.cand_metric[p])]
    return words


def decode(rp, code, offset, short, patterns):
    _, _, detail = engine.chase(rp[None, :], code, offset, short, patterns, RULE_COMPETITOR,
                                0, 0, F_MAX)
    return engine.LineDetail(**{name: None if getattr(detail, name) is None
                                else getattr(detail, name)[0]
                                for name in engine.LineDetail.__dataclass_fields__})


def size_lines(rng, n_max):
    rows = []
    reached = {}
    for code in range(8):
        if code_n(code) > n_max:
            continue
        for _ in range(LINES_T2 if code >= 4 else LINES_T1):
            short = random_short(rng, code)
            patterns = int(rng.choice([4, 8, 16, 16]))
            rp, offset, beats = draw_line(rng, code, short)
            detail = decode(rp, code, offset, short, patterns)
            words = line_words(rng, code, short, offset, beats, patterns, rp, detail, n_max)
            reached[code] = reached.get(code, 0) | words[11]
            rows.append(words)
    rng.shuffle(rows)
    missing = []
    for code, mask in sorted(reached.items()):
        wanted = ((1 << len(CASE_NAMES)) - 1 if code >= 4 else
                  sum(1 << CASE[name] for name in CASE_NAMES if name not in (
                      "two errors", "two errors, odd parity", "trace 1",
                      "S1 zero, S3 not zero")))
        for bit, name in enumerate(CASE_NAMES):
            if wanted >> bit & 1 and not mask >> bit & 1:
                missing.append(f"N_MAX = {n_max}, code {code}: {name}")
    if missing:
        sys.exit("cases not reached:\n  " + "\n  ".join(missing))
    return rows


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write(path, rows):
    with open(path, "w") as out:
        for row in rows:
            out.write(" ".join(f"{value:x}" for value in row) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="folder of the vector files")
    args = parser.parse_args()
    folder = Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    write(folder / "locator.vec", locator_cases(rng))
    for n_max in SIZES:
        write(folder / f"lines_{n_max}.vec", size_lines(rng, n_max))
    (folder / "cases.txt").write_text(
        "".join(f"{bit} {name}\n" for bit, name in enumerate(CASE_NAMES)))


if __name__ == "__main__":
    main()
