#!/usr/bin/env python3
# =============================================================================
# gen_engine.py : half-iteration engine vectors from the model
# =============================================================================
"""Writes the cycle-by-cycle stimulus and expected output of the engine
testbench. Every line of the file is one clock cycle:

    rst_n valid sol eol beat code short beats_m1 void bypass patterns rule
    alpha beta gamma seq r w d abort_valid abort_seq expect exp_w exp_d
    exp_soft case

in hexadecimal. ``d`` is the input decision of each lane, which only bypass
lines read, and is random on every other line. ``expect`` is 1 on a beat of a whole line, whose output W, D
and soft values follow (``exp_soft`` holds lane i in bits 7i+6 to 7i). Beats
of a line cut short by a new start or an abort carry 0. ``code`` is the
code index {t_m1, code}, 0 to 7. The testbench applies the abort rule and
the engine latency itself. A legend file beside the vectors names every case
number. ``--n-max`` picks the engine build (32, 128 or 256), which sets the
codes of both t, B_MAX and L_ENG of the cases, and their settings file by
default.
"""

import argparse
import itertools
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from pzmodel import channel, engine  # noqa: E402
from pzmodel import code as codes  # noqa: E402
from pzmodel.config import (CODES, LANES, LRPS, PATTERN_FIELD, PATTERNS, RP_MAX,  # noqa: E402
                            W_MAX, LineContext, code_k, code_n, code_t)

SEQ_MODULO = 256
R_BITS = 5
W_BITS = 6
SOFT_BITS = 7
ENG_PIPE = 28
CASES = Path(__file__).parent / "cases"


class Build:
    """Engine size of one build: N_MAX, B_MAX, L_ENG and the codes of both t
    it takes."""

    def __init__(self, n_max):
        self.n_max = n_max
        self.b_max = n_max // LANES
        self.latency = self.b_max + ENG_PIPE
        self.codes = tuple(code for code in CODES if code_n(code) <= n_max)
        self.codes_t2 = tuple(code for code in self.codes if code_t(code) == 2)

# -----------------------------------------------------------------------------
# Lines
# -----------------------------------------------------------------------------


def short_range(code, b):
    """Shortenings of ``code`` that give ``b`` beats per line."""
    low = max(code_n(code) - LANES * b, 0)
    high = min(code_n(code) - LANES * (b - 1) - 1, code_k(code) - 1)
    return low, high


def beat_choices(code):
    return [b for b in range(1, code_n(code) // LANES + 1)
            if short_range(code, b)[0] <= short_range(code, b)[1]]


def make_ctx(rng, code, b=None, short=None, **fields):
    if short is None:
        b = int(rng.choice(beat_choices(code))) if b is None else b
        low, high = short_range(code, b)
        short = int(rng.integers(low, high + 1))
    values = dict(patterns=int(rng.choice([4, 8, 16])), rule=int(rng.integers(0, 2)),
                  alpha=int(rng.integers(0, 32)), beta=int(rng.integers(0, 64)),
                  gamma=int(rng.integers(0, 64)), seq=0)
    values.update(fields)
    return LineContext(code=code, short=short, beats=-(-(code_n(code) - short) // LANES),
                       **values)


def grid_short(ctx):
    return max(ctx.short - ctx.offset, 0)


def noisy_line(rng, ctx, ebn0_db, w_mode=None):
    """R of a noisy codeword on the line's window, with W of a previous pass."""
    k = code_k(ctx.code)
    word = codes.encode(rng.integers(0, 2, k - ctx.short), ctx.code, ctx.short)[ctx.offset:]
    word = word.astype(np.int64)
    rate = (k - ctx.short) / (ctx.n - ctx.short)
    y = channel.awgn(channel.modulate(word), ebn0_db, rate, rng)
    r = channel.quantize(y)
    r[(r == -15) & (rng.random(ctx.width) < 0.5)] = -16
    w_mode = w_mode or rng.choice(["zero", "soft", "random"])
    if w_mode == "zero":
        w = np.zeros(ctx.width, dtype=np.int64)
    elif w_mode == "soft":
        sign = 1 - 2 * (word ^ (rng.random(ctx.width) < 0.15).astype(np.int64))
        w = sign * rng.integers(0, 32, ctx.width)
    else:
        w = rng.integers(-31, 32, ctx.width)

    # shortened lanes carry junk that the engine must ignore
    cut = grid_short(ctx)
    r[:cut] = rng.integers(-16, 16, cut)
    w[:cut] = rng.integers(-31, 32, cut)
    return r.astype(np.int64), w.astype(np.int64)


def junk_line(rng, ctx):
    return rng.integers(-16, 16, ctx.width), rng.integers(-31, 32, ctx.width)


# -----------------------------------------------------------------------------
# Cycle stream
# -----------------------------------------------------------------------------


class Stream:
    """Cycle records of the engine input, with the lines they carry."""

    def __init__(self, rng, build, side_rng):
        self.rng = rng
        # The input decisions and the idle bypass bit come from a generator of
        # their own, so that the other cases draw what they drew before them.
        self.side_rng = side_rng
        self.build = build
        self.records = []
        self.lines = []
        self.aborts = {}
        self.cases = []
        self.case = 0
        self.seq = 0

    def start_case(self, name):
        self.cases.append(name)
        self.case = len(self.cases) - 1

    def next_seq(self):
        self.seq = (self.seq + 1) % SEQ_MODULO
        return self.seq

    def _record(self, **fields):
        record = dict(rst_n=1, valid=0, sol=0, eol=0, beat=0, code=0, short=0, beats_m1=0,
                      void=0, bypass=0, patterns=0, rule=0, alpha=0, beta=0, gamma=0, seq=0,
                      r=self.rng.integers(-16, 16, LANES), w=self.rng.integers(-32, 32, LANES),
                      d=self.side_rng.integers(0, 2, LANES), expect=0, line=-1, case=self.case)
        if not fields.get("valid"):
            # junk control fields on idle cycles
            record.update(sol=int(self.rng.integers(0, 2)), eol=int(self.rng.integers(0, 2)),
                          beat=int(self.rng.integers(0, self.build.b_max)),
                          seq=int(self.rng.integers(0, 256)),
                          void=int(self.rng.integers(0, 2)), alpha=int(self.rng.integers(0, 32)),
                          bypass=int(self.side_rng.integers(0, 2)))
        record.update(fields)
        self.records.append(record)
        return len(self.records) - 1

    def idle(self, count=1):
        for _ in range(count):
            self._record()

    def reset(self, count):
        for _ in range(count):
            self._record(rst_n=0)

    def line(self, ctx, r, w, sent=None, d=None):
        """Beats of one line; ``sent`` below B cuts it short. ``d`` holds the
        input decisions, random by default. Returns record indices."""
        r = np.asarray(r, dtype=np.int64)
        w = np.asarray(w, dtype=np.int64)
        if r.min() < -16 or r.max() > 15 or np.abs(w).max() > W_MAX:
            raise ValueError("R or W outside its format")
        d = self.side_rng.integers(0, 2, ctx.width) if d is None else np.asarray(d, dtype=np.int64)
        b = ctx.beats
        sent = b if sent is None else sent
        whole = sent == b
        index = len(self.lines)
        self.lines.append(dict(ctx=ctx, r=np.asarray(r), w=np.asarray(w), d=d, whole=whole,
                               records=[]))
        for beat in range(sent):
            lanes = slice(LANES * beat, LANES * (beat + 1))
            position = self._record(
                valid=1, sol=int(beat == 0), eol=int(beat == b - 1), beat=beat, code=ctx.code,
                short=ctx.short, beats_m1=b - 1, void=int(ctx.void), bypass=int(ctx.bypass),
                patterns=PATTERN_FIELD[ctx.patterns], rule=ctx.rule, alpha=ctx.alpha,
                beta=ctx.beta, gamma=ctx.gamma, seq=ctx.seq, r=np.asarray(r)[lanes],
                w=np.asarray(w)[lanes], d=d[lanes], expect=int(whole), line=index)
            self.lines[index]["records"].append(position)
        return self.lines[index]["records"]

    def orphans(self, ctx, r, w, first):
        """Beats ``first`` to B-1 of a line whose sol is not sent, so none is expected."""
        index = len(self.lines)
        self.lines.append(dict(ctx=ctx, r=r, w=w, whole=False, records=[]))
        for beat in range(first, ctx.beats):
            lanes = slice(LANES * beat, LANES * (beat + 1))
            self._record(valid=1, sol=0, eol=int(beat == ctx.beats - 1), beat=beat,
                         code=ctx.code, short=ctx.short, beats_m1=ctx.beats - 1,
                         void=int(ctx.void), bypass=int(ctx.bypass),
                         patterns=PATTERN_FIELD[ctx.patterns], rule=ctx.rule,
                         alpha=ctx.alpha, beta=ctx.beta, gamma=ctx.gamma, seq=ctx.seq,
                         r=r[lanes], w=w[lanes], expect=0, line=index)

    def abort(self, seq, at=None):
        """Abort ``seq`` in the cycle of record ``at`` (the next record by default)."""
        at = len(self.records) if at is None else at
        if at in self.aborts:
            raise ValueError(f"two aborts in cycle {at}")
        self.aborts[at] = seq

    # Expected values
    def solve(self):
        whole = [line for line in self.lines if line["whole"]]
        out_w, out_d, out_soft, details = engine.decode_lines([line["r"] for line in whole],
                                                              [line["w"] for line in whole],
                                                              [line["ctx"] for line in whole],
                                                              detail=True, soft=True,
                                                              d=[line["d"] for line in whole])
        for line, w, d, soft in zip(whole, out_w, out_d, out_soft):
            for beat, position in enumerate(line["records"]):
                lanes = slice(LANES * beat, LANES * (beat + 1))
                self.records[position]["exp_w"] = w[lanes]
                self.records[position]["exp_d"] = d[lanes]
                self.records[position]["exp_soft"] = soft[lanes]
        return whole, out_w, details

    def write(self, path):
        last = max(self.aborts, default=-1)
        while len(self.records) <= last:
            self.idle()
        with open(path, "w") as out:
            for index, rec in enumerate(self.records):
                abort_seq = self.aborts.get(index)
                exp_w = rec.get("exp_w", np.zeros(LANES, dtype=np.int64))
                exp_d = rec.get("exp_d", np.zeros(LANES, dtype=np.int64))
                exp_soft = rec.get("exp_soft", np.zeros(LANES, dtype=np.int64))
                fields = [rec["rst_n"], rec["valid"], rec["sol"], rec["eol"], rec["beat"],
                          rec["code"], rec["short"], rec["beats_m1"], rec["void"], rec["bypass"],
                          rec["patterns"], rec["rule"], rec["alpha"], rec["beta"], rec["gamma"],
                          rec["seq"]]
                words = [f"{value:x}" for value in fields]
                words.append(f"{pack(rec['r'], R_BITS):040x}")
                words.append(f"{pack(rec['w'], W_BITS):048x}")
                words.append(f"{pack(rec['d'], 1):08x}")
                words.append(f"{int(abort_seq is not None):x}")
                words.append(f"{(abort_seq or 0):x}")
                words.append(f"{rec['expect']:x}")
                words.append(f"{pack(exp_w, W_BITS):048x}")
                words.append(f"{pack(exp_d, 1):08x}")
                words.append(f"{pack(exp_soft, SOFT_BITS):056x}")
                words.append(f"{rec['case']:x}")
                out.write(" ".join(words) + "\n")


def pack(lanes, width):
    value = 0
    mask = (1 << width) - 1
    for i, lane in enumerate(np.asarray(lanes).tolist()):
        value |= (int(lane) & mask) << (width * i)
    return value


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------


def add_groups(stream, rng, spec):
    """Every code, pattern count, rule and noise level, lines back to back."""
    sets = ((spec["codes"], spec["lines_per_group"]),
            (spec["codes_t2"], spec["lines_per_group_t2"]))
    for code_set, count in sets:
        for code in code_set:
            for patterns in spec["patterns"]:
                for rule in spec["rules"]:
                    stream.start_case(f"random code {code} P={patterns} rule {rule}")
                    for ebn0 in spec["noise_db"]:
                        seq = stream.next_seq()
                        for _ in range(count):
                            ctx = make_ctx(rng, code, patterns=patterns, rule=rule, seq=seq)
                            stream.line(ctx, *noisy_line(rng, ctx, ebn0))


def add_void(stream, rng):
    stream.start_case("void lines between decoded lines")
    codes_in = stream.build.codes
    for code in codes_in + codes_in[:0:-1]:
        seq = stream.next_seq()
        for void in (True, False, True):
            ctx = make_ctx(rng, code, void=void, seq=seq)
            stream.line(ctx, *junk_line(rng, ctx) if void else noisy_line(rng, ctx, 4.0))


def add_ties(stream, rng, count):
    stream.start_case("tied least reliable values")
    for code in stream.build.codes:
        boundary = 0
        for b in beat_choices(code):
            seq = stream.next_seq()
            for trial in range(count):
                ctx = make_ctx(rng, code, b=b, seq=seq, alpha=0)
                cut = grid_short(ctx)
                if trial == 0:
                    # every unshortened value equal
                    r = 3 * (1 - 2 * rng.integers(0, 2, ctx.width))
                else:
                    # equal values around the fourth and fifth LRP, some in other beats
                    r = 9 * (1 - 2 * rng.integers(0, 2, ctx.width))
                    spots = rng.choice(np.arange(cut, ctx.width), size=min(6, ctx.width - cut),
                                       replace=False)
                    r[spots] = rng.choice([-2, 2], size=len(spots))
                    r[spots[:2]] = rng.choice([-1, 1], size=2)
                r[:cut] = rng.integers(-16, 16, cut)
                stream.line(ctx, r, np.zeros(ctx.width, dtype=np.int64))
                live = np.sort(np.abs(engine.soft_input(r[cut:], 0, 0)))
                boundary += int(len(live) > LRPS and live[LRPS - 1] == live[LRPS])
        if boundary == 0:
            raise SystemExit(f"no tie of the fourth and fifth LRP for code {code}")


def add_no_codeword(stream, rng, count):
    stream.start_case("lines where no pattern yields a codeword")
    for code in stream.build.codes:
        if code_t(code) == 2:
            add_no_codeword_t2(stream, rng, code, count)
            continue
        for patterns in (4, 8, 16):
            for rule in (0, 1):
                seq = stream.next_seq()
                found = 0
                # Only heavy shortening can reject every odd-weight pattern, whose
                # single correction is otherwise always valid.
                for _ in range(4000):
                    short = int(rng.integers(code_k(code) // 2, code_k(code)))
                    ctx = make_ctx(rng, code, short=short, patterns=patterns, rule=rule, seq=seq)
                    r, w = noisy_line(rng, ctx, -2.0, "zero")
                    _, _, detail = engine.decode_lines(r[None], w[None], ctx, detail=True)
                    if detail.decision[0] < 0:
                        stream.line(ctx, r, w)
                        found += 1
                        if found == count:
                            break
                if found < count:
                    raise SystemExit(f"no line without a codeword found for code {code}, "
                                     f"P={patterns}")


def add_no_codeword_t2(stream, rng, code, count):
    """A t = 2 line is rejected by most syndromes, so a batch of noisy lines
    under one context is decoded at once and the lines without a codeword
    are taken."""
    for patterns in (4, 8, 16):
        for rule in (0, 1):
            seq = stream.next_seq()
            found = 0
            for _ in range(40):
                ctx = make_ctx(rng, code, patterns=patterns, rule=rule, seq=seq)
                batch = [noisy_line(rng, ctx, -2.0, "zero") for _ in range(64)]
                r = np.stack([line[0] for line in batch])
                w = np.stack([line[1] for line in batch])
                _, _, detail = engine.decode_lines(r, w, ctx, detail=True)
                for index in np.flatnonzero(detail.decision < 0)[:count - found]:
                    stream.line(ctx, r[index], w[index])
                    found += 1
                if found == count:
                    break
            if found < count:
                raise SystemExit(f"no line without a codeword found for code {code}, "
                                 f"P={patterns}")


def add_max_short(stream, rng):
    stream.start_case("maximum shortening s = k-1, junk on shortened lanes")
    for code in stream.build.codes:
        for rule in (0, 1):
            for patterns in (4, 16):
                seq = stream.next_seq()
                ctx = make_ctx(rng, code, short=code_k(code) - 1, rule=rule, patterns=patterns,
                               alpha=int(rng.integers(16, 32)), seq=seq)
                r, w = noisy_line(rng, ctx, 2.0)
                cut = grid_short(ctx)
                r[:cut] = -16
                w[:cut] = -31
                stream.line(ctx, r, w)


def add_saturation(stream, rng):
    """R' at +-63 on every symbol from R and W at full scale.

    Lines whose signs form a codeword under the simplified rule take F = gamma
    below 32, so their output W saturates on every symbol too.
    """
    stream.start_case("R' and W saturated on every symbol")
    chosen = []
    for code in stream.build.codes:
        for rule in (0, 1):
            seq = stream.next_seq()
            for b in beat_choices(code):
                ctx = make_ctx(rng, code, b=b, rule=rule, alpha=31,
                               beta=int(rng.integers(0, 20)), gamma=int(rng.integers(0, 20)),
                               seq=seq)
                for codeword in (False, True):
                    if codeword:
                        info = rng.integers(0, 2, code_k(code) - ctx.short)
                        bits = codes.encode(info, code, ctx.short)[ctx.offset:]
                        sign = 1 - 2 * bits.astype(np.int64)
                    else:
                        sign = 1 - 2 * rng.integers(0, 2, ctx.width)
                    r = np.where(sign > 0, 15, rng.choice([-15, -16], size=ctx.width))
                    w = 31 * sign
                    stream.line(ctx, r, w)
                    chosen.append((ctx, r, w, codeword))
    whole_w = 0
    for ctx, r, w, codeword in chosen:
        out_w, _, detail = engine.decode_lines(r[None], w[None], ctx, detail=True)
        live = slice(grid_short(ctx), None)
        if not np.all(np.abs(detail.rp[0, live]) == RP_MAX):
            raise SystemExit("saturation case leaves R' below full scale")
        full = bool(np.all(np.abs(out_w[0, live]) == W_MAX))
        if codeword and ctx.rule == 1 and not full:
            raise SystemExit("saturation case leaves W below full scale")
        whole_w += int(full)
    if whole_w == 0:
        raise SystemExit("no saturation line with W at full scale")


# every B after every other at least once in the larger build
BEAT_ORDERS = {
    1: [1] * 20,
    4: [1, 4, 2, 3, 1, 1, 4, 4, 2, 1, 3, 3, 2, 2, 4, 1, 2, 4, 3, 1],
    8: [1, 8, 2, 7, 1, 1, 8, 8, 3, 6, 4, 5, 5, 4, 6, 3, 7, 2, 8, 1, 2, 8, 5, 1, 6, 6, 1, 3,
        8, 4, 7, 7, 5, 2, 6, 8, 7, 3, 4, 1],
}


def add_beat_mix(stream, rng):
    stream.start_case("back-to-back lines of changing B and context")
    for b in BEAT_ORDERS[stream.build.b_max]:
        code = int(rng.choice([code for code in stream.build.codes if b in beat_choices(code)]))
        ctx = make_ctx(rng, code, b=b, seq=stream.next_seq())
        stream.line(ctx, *noisy_line(rng, ctx, float(rng.choice([2.0, 5.0]))))


def context_for_b(rng, b, seq, **fields):
    code = (b - 1).bit_length() + 4 * int(rng.integers(0, 2))
    return make_ctx(rng, code, b=b, seq=seq, **fields)


def add_t_mix(stream, rng):
    """Lines of t = 1 and t = 2 codes of one size alternating with no gap."""
    stream.start_case("t = 1 and t = 2 lines back to back")
    for code in stream.build.codes:
        if code_t(code) != 1:
            continue
        seq = stream.next_seq()
        for index in range(8):
            if index == 4:
                seq = stream.next_seq()
            line_code = code + 4 * (index % 2)
            ctx = make_ctx(rng, line_code, seq=seq)
            stream.line(ctx, *noisy_line(rng, ctx, float(rng.choice([2.0, 4.0, 6.0]))))


# -----------------------------------------------------------------------------
# Case table of the t = 2 locator
# -----------------------------------------------------------------------------

PATTERN_BITS = ((np.arange(PATTERNS)[:, None] >> np.arange(LRPS)) & 1).astype(bool)

CASE_TABLE = ("located position on a flipped LRP", "located position shortened",
              "S1 = 0 with S3 not 0", "c of trace 1", "one error with even parity",
              "two patterns giving the same codeword", "two errors located",
              "two errors with odd parity", "zero syndrome with odd parity")


def pattern_outcomes(ctx, detail):
    """Case-table outcomes that the line's P patterns reach, by name."""
    tab = codes.tables(ctx.code)
    lrp = ctx.offset + detail.lrp_pos
    s1 = np.full(PATTERNS, int(detail.s))
    s3 = np.full(PATTERNS, int(detail.s3))
    for i in range(LRPS):
        s1 ^= np.where(PATTERN_BITS[:, i], tab.h[lrp[i]], 0)
        s3 ^= np.where(PATTERN_BITS[:, i], tab.h3[lrp[i]], 0)
    q = int(detail.q) ^ (PATTERN_BITS.sum(axis=1) & 1)
    used = np.arange(PATTERNS) < ctx.patterns
    c = codes.multiply(s3, tab.inv_cube[s1], tab) ^ 1
    located, first, second = codes.locate_t2(s1, s3, q, ctx.code)
    slot_short = ((first >= 0) & (first < ctx.short)) | ((second >= 0) & (second < ctx.short))
    valid = detail.cand_valid & used
    unflipped = (PATTERN_BITS & ~detail.cand_lrp_flip).any(axis=1) & valid
    flip_sets = []
    for p in np.flatnonzero(valid):
        flips = {int(detail.lrp_pos[i]) for i in range(LRPS) if detail.cand_lrp_flip[p, i]}
        flips |= {int(detail.cand_extra_pos[p, k]) for k in range(2) if detail.cand_extra[p, k]}
        flip_sets.append(frozenset(flips))
    two_errors = (s1 != 0) & (c != 0) & ~tab.trace_one[c]
    reached = {
        CASE_TABLE[0]: unflipped.any(),
        CASE_TABLE[1]: (used & located & slot_short).any(),
        CASE_TABLE[2]: (used & (s1 == 0) & (s3 != 0)).any(),
        CASE_TABLE[3]: (used & (s1 != 0) & (c != 0) & tab.trace_one[c]).any(),
        CASE_TABLE[4]: (valid & (s1 != 0) & (c == 0) & (q == 0)).any(),
        CASE_TABLE[5]: len(set(flip_sets)) < len(flip_sets),
        CASE_TABLE[6]: (valid & two_errors & (q == 0) & (second >= 0)).any(),
        CASE_TABLE[7]: (used & two_errors & (q == 1) & ~detail.cand_valid).any(),
        CASE_TABLE[8]: (valid & (s1 == 0) & (s3 == 0) & (q == 1)).any(),
    }
    return {name for name, hit in reached.items() if hit}


def first_line(detail):
    """The first line of a LineDetail of several."""
    return engine.LineDetail(**{
        field: None if getattr(detail, field) is None else getattr(detail, field)[0]
        for field in engine.LineDetail.__dataclass_fields__})


def crafted_line(rng, ctx, errors):
    """R of a codeword with hard errors at the code positions ``errors``, the
    four least reliable values elsewhere, and W = 0."""
    info = rng.integers(0, 2, code_k(ctx.code) - ctx.short)
    word = codes.encode(info, ctx.code, ctx.short)[ctx.offset:].astype(np.int64)
    cut = grid_short(ctx)
    wrong = np.asarray(sorted(errors), dtype=np.int64) - ctx.offset
    free = np.setdiff1d(np.arange(cut, ctx.width), wrong)
    weak = rng.choice(free, size=LRPS, replace=False)
    mag = rng.integers(9, 16, ctx.width)
    mag[weak] = rng.permutation(np.arange(1, 6))[:LRPS]
    mag[wrong] = rng.integers(6, 9, len(wrong))
    r = (1 - 2 * word) * mag
    r[wrong] = -r[wrong]
    r[:cut] = rng.integers(-16, 16, cut)
    return r, np.zeros(ctx.width, dtype=np.int64)


def case_errors(rng, ctx, name):
    """Code positions of the hard errors that take pattern 0 (or 1) to the
    case ``name``, or None where this draw does not fit the line."""
    tab = codes.tables(ctx.code)
    n = ctx.n
    live = np.arange(ctx.short, n - 1)
    if name in (CASE_TABLE[0], CASE_TABLE[5]):
        # one error: pattern 0 corrects it, and a pattern that flips one
        # correct LRP corrects both, unflipping the LRP to the same codeword
        return [int(rng.choice(live))]
    if name == CASE_TABLE[4]:
        return [int(rng.choice(live)), n - 1]
    if name == CASE_TABLE[6]:
        return [int(x) for x in rng.choice(live, size=2, replace=False)]
    if name == CASE_TABLE[7]:
        return [int(x) for x in rng.choice(live, size=2, replace=False)] + [n - 1]
    if name == CASE_TABLE[8]:
        return [n - 1]
    if name == CASE_TABLE[2]:
        # With n-1 as well the line has S1 = 0 and even parity, which must
        # not take gamma under the simplified rule.
        a, b = (int(x) for x in rng.choice(live, size=2, replace=False))
        third = n - 2 - int(tab.log[tab.h[a] ^ tab.h[b]])
        return [a, b, third] + [n - 1] * ctx.rule if third >= ctx.short else None
    if name == CASE_TABLE[3]:
        picked = [int(x) for x in rng.choice(live, size=3, replace=False)]
        s1 = int(np.bitwise_xor.reduce(tab.h[picked]))
        s3 = int(np.bitwise_xor.reduce(tab.h3[picked]))
        c = int(codes.multiply(s3, tab.inv_cube[s1], tab)) ^ 1
        return picked if s1 != 0 and c != 0 and tab.trace_one[c] else None
    # Pattern 0 sees the syndrome of a shortened position and a live one,
    # made of three live errors and n-1 so that the parity is even.
    if ctx.short == 0:
        return None
    shortened = int(rng.integers(0, ctx.short))
    target = [shortened, int(rng.choice(live))]
    first = int(rng.choice(live))
    s1 = int(np.bitwise_xor.reduce(tab.h[target + [first]]))
    s3 = int(np.bitwise_xor.reduce(tab.h3[target + [first]]))
    valid, x1, x2 = (int(v) for v in codes.locate_t2(s1, s3, 0, ctx.code))
    picked = {first, x1, x2}
    if not valid or x2 < 0 or len(picked) < 3 or min(picked) < ctx.short:
        return None
    return sorted(picked) + [n - 1]


def add_case_table(stream, rng):
    """Every outcome of the t = 2 case table, reached by a pattern of a line
    at every pattern count and rule."""
    for name in CASE_TABLE:
        stream.start_case(f"t = 2 case table: {name}")
        for code, rule, patterns in itertools.product(stream.build.codes_t2, (0, 1), (4, 8, 16)):
            seq = stream.next_seq()
            for _ in range(200):
                ctx = make_ctx(rng, code, rule=rule, patterns=patterns, seq=seq)
                errors = case_errors(rng, ctx, name)
                if errors is None:
                    continue
                r, w = crafted_line(rng, ctx, errors)
                _, _, detail = engine.decode_lines(r[None], w[None], ctx, detail=True)
                if name in pattern_outcomes(ctx, first_line(detail)):
                    stream.line(ctx, r, w)
                    break
            else:
                raise SystemExit(f"case '{name}' not reached for code {code}, rule {rule}, "
                                 f"P={patterns}")


def add_aborts(stream, rng):
    """Aborts at every beat position, after the line, and of older blocks."""
    b_max = stream.build.b_max
    latency = stream.build.latency
    for b in range(1, b_max + 1):
        stream.start_case(f"abort at each beat of a B={b} line, next line at once")
        for p in range(b):
            seq = stream.next_seq()
            ctx = context_for_b(rng, b, seq)
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))
            records = stream.line(ctx, *noisy_line(rng, ctx, 4.0), sent=p + 1)
            stream.abort(seq, at=records[-1])
            ctx = context_for_b(rng, b_max + 1 - b, stream.next_seq())
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))

        stream.start_case(f"abort at each beat of a B={b} line, then idle")
        for p in range(b):
            seq = stream.next_seq()
            ctx = context_for_b(rng, b, seq)
            records = stream.line(ctx, *noisy_line(rng, ctx, 4.0), sent=p + 1)
            stream.abort(seq, at=records[-1])
            stream.idle(latency + 6)

        stream.start_case(f"beats of a B={b} line after its abort, with no sol")
        for p in range(b - 1):
            seq = stream.next_seq()
            ctx = context_for_b(rng, b, seq)
            r, w = noisy_line(rng, ctx, 4.0)
            records = stream.line(ctx, r, w, sent=p + 1)
            stream.abort(seq, at=records[-1])
            stream.orphans(ctx, r, w, first=p + 1)
            stream.idle(int(rng.integers(0, 3)))
            ctx = context_for_b(rng, b, stream.next_seq())
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))
            stream.orphans(ctx, *noisy_line(rng, ctx, 4.0), first=1)

        stream.start_case(f"abort in the cycle after a whole B={b} line")
        seq = stream.next_seq()
        ctx = context_for_b(rng, b, seq)
        stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        stream.abort(seq)
        ctx = context_for_b(rng, b, stream.next_seq())
        stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        stream.line(ctx, *noisy_line(rng, ctx, 4.0))

        if b > 1:
            stream.start_case(f"new start of line cuts a B={b} line")
        for p in range(b - 1):
            seq = stream.next_seq()
            ctx = context_for_b(rng, b, seq)
            stream.line(ctx, *noisy_line(rng, ctx, 4.0), sent=p + 1)
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))
            ctx = context_for_b(rng, b, seq)
            stream.line(ctx, *noisy_line(rng, ctx, 4.0), sent=p + 1)
            ctx = context_for_b(rng, 1 + (b % b_max), stream.next_seq())
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))

    # Older block aborted while a newer one streams. Its lines that already
    # left stay, and the beat leaving in the abort cycle is either way.
    stream.start_case("abort of an older block, newer block untouched")
    for delay in (0, 5, 20, latency - 1, latency, latency + 1, latency + 3, latency + 12):
        old = stream.next_seq()
        for _ in range(6):
            ctx = context_for_b(rng, int(rng.integers(1, b_max + 1)), old)
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        new = stream.next_seq()
        abort_at = len(stream.records) + delay
        while len(stream.records) < abort_at + 8:
            ctx = context_for_b(rng, int(rng.integers(1, b_max + 1)), new)
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        stream.abort(old, at=abort_at)
        stream.abort((new + 17) % SEQ_MODULO, at=abort_at + 3)

    stream.start_case("abort of the current block in the cycle a newer line starts")
    for b in (1, 2, 4, 8)[:b_max.bit_length()]:
        old = stream.next_seq()
        ctx = context_for_b(rng, b, old)
        stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        ctx = context_for_b(rng, b_max + 1 - b if b > 1 else min(3, b_max), stream.next_seq())
        records = stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        stream.abort(old, at=records[0])
        stream.abort(ctx.seq, at=records[-1] + 2)


def add_mixed(stream, rng, spec):
    """Blocks of lines sharing a context, cut by aborts or new starts at random."""
    stream.start_case("mixed blocks with random aborts and gaps")
    low, high = spec["mixed_lines_per_block"]
    for _ in range(spec["mixed_blocks"]):
        seq = stream.next_seq()
        base = make_ctx(rng, int(rng.choice(stream.build.codes)), seq=seq)
        ebn0 = float(rng.choice(spec["noise_db"]))
        lines = int(rng.integers(low, high + 1))
        for index in range(lines):
            ctx = LineContext(**{**base.__dict__, "void": bool(rng.random() < 0.1)})
            r, w = junk_line(rng, ctx) if ctx.void else noisy_line(rng, ctx, ebn0)
            if index == lines - 1 and rng.random() < spec["mixed_abort_chance"]:
                sent = int(rng.integers(1, ctx.beats + 1))
                records = stream.line(ctx, r, w, sent=sent)
                at = records[-1] + int(rng.integers(0, 2))
                if rng.random() < 0.7 and at not in stream.aborts:
                    stream.abort(seq, at=at)
                break
            stream.line(ctx, r, w)
            if rng.random() < spec["mixed_gap_chance"]:
                stream.idle(int(rng.integers(1, 6)))


def bypass_context(rng, build, seq, bypass=True, void=False):
    code = int(rng.choice(build.codes))
    return make_ctx(rng, code, seq=seq, bypass=bypass, void=void)


def bypass_line(stream, rng, ctx, sent=None):
    if ctx.void:
        r, w = junk_line(rng, ctx)
    elif ctx.bypass:
        # the transpose memory holds W = 0 for a bypass pass, or junk here
        r, w = noisy_line(rng, ctx, float(rng.choice([1.0, 4.0])), "zero")
        if rng.random() < 0.5:
            w = rng.integers(-31, 32, ctx.width)
    else:
        r, w = noisy_line(rng, ctx, float(rng.choice([2.0, 4.0, 6.0])))
    return stream.line(ctx, r, w, sent=sent)


def add_bypass(stream, rng, spec):
    """Bypass lines of terminated blocks among decoded lines of other blocks."""
    build = stream.build

    stream.start_case("bypass lines and decoded lines of other blocks back to back")
    for _ in range(spec["bypass_runs"]):
        kept = stream.next_seq()
        passed = stream.next_seq()
        for _ in range(int(rng.integers(1, 7))):
            seq, bypass = (passed, True) if rng.random() < 0.5 else (kept, False)
            ctx = bypass_context(rng, build, seq, bypass, void=bool(rng.random() < 0.15))
            bypass_line(stream, rng, ctx)

    stream.start_case("bypass lines of every code, shortened, void and at t = 2")
    for code in build.codes:
        seq = stream.next_seq()
        other = stream.next_seq()
        for b in beat_choices(code):
            for void in (False, True):
                ctx = make_ctx(rng, code, b=b, seq=seq, bypass=True, void=void)
                bypass_line(stream, rng, ctx)
                ctx = make_ctx(rng, code, b=b, seq=other)
                bypass_line(stream, rng, ctx)
        ctx = make_ctx(rng, code, short=code_k(code) - 1, seq=seq, bypass=True)
        bypass_line(stream, rng, ctx)

    # A long run leaves the units on the last decoded line's inputs, which
    # must not reach the next decoded line.
    stream.start_case("long bypass run between decoded lines")
    for code in (build.codes[0], build.codes[-1]):
        decoded = stream.next_seq()
        passed = stream.next_seq()
        ctx = make_ctx(rng, code, seq=decoded)
        bypass_line(stream, rng, ctx)
        for _ in range(build.latency + 8):
            bypass_line(stream, rng, bypass_context(rng, build, passed))
        for _ in range(4):
            bypass_line(stream, rng, make_ctx(rng, code, seq=decoded))
            bypass_line(stream, rng, bypass_context(rng, build, passed))

    stream.start_case("bypass lines cut short by a new start, and beats with no sol")
    for b in range(2, build.b_max + 1):
        for first_bypass, second_bypass in itertools.product((False, True), repeat=2):
            seq = stream.next_seq()
            ctx = context_for_b(rng, b, seq, bypass=first_bypass)
            bypass_line(stream, rng, ctx, sent=int(rng.integers(1, b)))
            ctx = context_for_b(rng, int(rng.integers(1, build.b_max + 1)), stream.next_seq(),
                                bypass=second_bypass)
            bypass_line(stream, rng, ctx)
        seq = stream.next_seq()
        ctx = context_for_b(rng, b, seq, bypass=True)
        r, w = noisy_line(rng, ctx, 4.0, "zero")
        records = stream.line(ctx, r, w, sent=1)
        stream.abort(seq, at=records[-1])
        stream.orphans(ctx, r, w, first=1)
        ctx = context_for_b(rng, b, stream.next_seq(), bypass=True)
        bypass_line(stream, rng, ctx)

    stream.start_case("abort of a block in bypass, decoded block untouched")
    latency = build.latency
    for delay in (0, 3, latency - 2, latency - 1, latency, latency + 4):
        passed = stream.next_seq()
        decoded = stream.next_seq()
        start = len(stream.records)
        first_line = len(stream.lines)
        while len(stream.records) < start + delay + 2 * build.b_max + 4:
            bypass = rng.random() < 0.5
            ctx = bypass_context(rng, build, passed if bypass else decoded, bypass)
            bypass_line(stream, rng, ctx)
        at = start + delay
        stream.abort(passed, at=at)
        # a line of the aborted block that straddles the abort loses its sol or
        # its earlier beats, so none of it leaves
        for line in stream.lines[first_line:]:
            if line["ctx"].seq == passed and line["records"][0] <= at < line["records"][-1]:
                line["whole"] = False
                for position in line["records"]:
                    stream.records[position]["expect"] = 0


def add_reset(stream, rng, count):
    stream.start_case("reset with lines in flight, a line in the first cycle after")
    for cycles in (1, 3):
        seq = stream.next_seq()
        for _ in range(count):
            ctx = make_ctx(rng, int(rng.choice(stream.build.codes)), seq=seq)
            stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        stream.reset(cycles)
        ctx = make_ctx(rng, stream.build.codes[-1], b=stream.build.b_max, seq=stream.next_seq())
        stream.line(ctx, *noisy_line(rng, ctx, 4.0))
        stream.line(ctx, *noisy_line(rng, ctx, 4.0))
    stream.idle(40)


# -----------------------------------------------------------------------------
# Coverage of the outcomes
# -----------------------------------------------------------------------------

def tally(lines, details, build):
    seen = dict(no_codeword=0, corrected=0, zero_syndrome=0, beta_position=0, competitor=0,
                void=0, shortened=0, widest=0, t2=0, t2_pair=0, t2_no_codeword=0, bypass=0,
                bypass_shortened=0, bypass_void=0, bypass_t2=0, bypass_widest=0)
    for line, detail in zip(lines, details):
        ctx = line["ctx"]
        seen["widest"] += int(ctx.beats == build.b_max)
        if ctx.bypass:
            seen["bypass"] += 1
            seen["bypass_shortened"] += int(grid_short(ctx) > 0 and not ctx.void)
            seen["bypass_void"] += int(ctx.void)
            seen["bypass_t2"] += int(code_t(ctx.code) == 2)
            seen["bypass_widest"] += int(ctx.beats == build.b_max)
            continue
        if detail is None:
            seen["void"] += 1
            continue
        seen["shortened"] += int(grid_short(ctx) > 0)
        t2 = code_t(ctx.code) == 2
        seen["t2"] += int(t2)
        if detail.decision < 0:
            seen["no_codeword"] += 1
            seen["t2_no_codeword"] += int(t2)
            continue
        seen["zero_syndrome"] += int(detail.s == 0 and detail.q == 0
                                     and (not t2 or detail.s3 == 0))
        extra = detail.cand_extra[detail.decision]
        seen["t2_pair"] += int(t2 and bool(np.all(extra)))
        flips = detail.cand_lrp_flip[detail.decision].any() or np.any(extra)
        seen["corrected"] += int(bool(flips))
        f = detail.f[grid_short(ctx):]
        seen["beta_position"] += int(np.any(f == ctx.beta))
        seen["competitor"] += int(np.any(f != ctx.beta))
    return seen


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n-max", type=int, choices=(32, 128, 256), default=128,
                        help="engine build, N_MAX")
    parser.add_argument("--cases", help="case settings (default: by N_MAX)")
    parser.add_argument("--out", required=True, help="vector file")
    args = parser.parse_args()

    build = Build(args.n_max)
    default_cases = "hi_engine.json" if args.n_max == 128 else f"hi_engine_{args.n_max}.json"
    spec = json.loads(Path(args.cases or CASES / default_cases).read_text())
    if any(code not in build.codes for code in spec["codes"] + spec["codes_t2"]):
        raise SystemExit(f"codes {spec['codes'] + spec['codes_t2']} do not fit "
                         f"N_MAX = {args.n_max}")
    rng = channel.generator(spec["seed"])
    stream = Stream(rng, build, channel.generator(spec["seed"] + "_decisions"))
    stream.start_case("start")
    stream.idle(2)
    add_groups(stream, rng, spec)
    add_void(stream, rng)
    add_ties(stream, rng, spec["tie_lines"])
    add_no_codeword(stream, rng, spec["no_codeword_lines"])
    add_max_short(stream, rng)
    add_saturation(stream, rng)
    add_beat_mix(stream, rng)
    add_t_mix(stream, rng)
    add_case_table(stream, rng)
    add_aborts(stream, rng)
    add_mixed(stream, rng, spec)
    add_reset(stream, rng, spec["reset_lines"])
    add_bypass(stream, rng, spec)

    lines, _, details = stream.solve()
    seen = tally(lines, details, build)
    missing = [name for name, count in seen.items() if count == 0]
    if missing:
        raise SystemExit(f"vectors miss outcomes: {', '.join(missing)}")

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    stream.write(out)
    legend = out.with_suffix(".cases")
    legend.write_text("".join(f"{index} {name}\n" for index, name in enumerate(stream.cases)))
    print(f"{out}: {len(stream.records)} cycles, {len(stream.lines)} lines, "
          + ", ".join(f"{name} {count}" for name, count in seen.items()))


if __name__ == "__main__":
    main()
