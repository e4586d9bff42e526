#!/usr/bin/env python3
# =============================================================================
# report.py : layout results of every unit in one table
# =============================================================================
import argparse
import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

CORNER_LINE = re.compile(r"^corner (\w+)\s+setup\s+(-?[\d.]+)\s+hold\s+(-?[\d.]+)$")
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")

COLUMNS = [
    ("unit", "{:<11}"),
    ("size", "{:<9}"),
    ("cells", "{:>7}"),
    ("macros", "{:>6}"),
    ("core um2", "{:>9}"),
    ("WC setup", "{:>9}"),
    ("WC hold", "{:>8}"),
    ("BC setup", "{:>9}"),
    ("BC hold", "{:>8}"),
    ("DRC", "{:>4}"),
    ("unrouted", "{:>8}"),
    ("equiv", "{:<5}"),
    ("minutes", "{:>7}"),
]


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"{path} has no {key}")
    return data[key]


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        corner = CORNER_LINE.match(line)
        routed = UNROUTED_LINE.match(line)
        if corner:
            slack[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif routed:
            unrouted = int(routed.group(1))
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in ("WC", "BC"):
        if corner not in slack:
            raise ReportError(f"{path} has no {corner} corner")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted count")
    return slack, unrouted


def read_number(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text().strip()
    if not re.fullmatch(r"-?\d+", text):
        raise ReportError(f"{path}: cannot parse '{text}'")
    return int(text)


def size_name(n_max):
    if not n_max:
        return "any"
    n = int(n_max)
    return f"({n},{n - int(math.log2(n)) - 1})"


def unit_row(build, unit, n_max):
    work = build / unit
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT

    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    slack, unrouted = read_corners(reports / "6_corners.rpt")
    equivalence = read_number(work / "eq" / "exit")
    seconds = read_number(work / "layout.seconds")

    row = {
        "unit": unit,
        "size": size_name(n_max),
        "cells": int(metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        "macros": int(metric(finish, "finish__design__instance__count__macros", finish_path)),
        "core um2": round(float(metric(finish, "finish__design__core__area", finish_path))),
        "WC setup": slack["WC"][0],
        "WC hold": slack["WC"][1],
        "BC setup": slack["BC"][0],
        "BC hold": slack["BC"][1],
        "DRC": int(metric(route, "detailedroute__route__drc_errors", route_path)),
        "unrouted": unrouted,
        "equiv": "pass" if equivalence == 0 else f"exit{equivalence}",
        "minutes": round(seconds / 60, 1),
    }

    misses = [name for name in ("WC setup", "WC hold", "BC setup", "BC hold") if row[name] < 0]
    misses += [name for name in ("DRC", "unrouted") if row[name] != 0]
    if equivalence != 0:
        misses.append("equiv")
    return row, misses


def main():
    parser = argparse.ArgumentParser(description="layout results of every unit")
    parser.add_argument("build", type=Path, help="layout build folder")
    parser.add_argument("units", nargs="+", help="unit or unit:N_MAX")
    args = parser.parse_args()

    print("  ".join(fmt.format(name) for name, fmt in COLUMNS))
    failed = []
    for word in args.units:
        unit, _, n_max = word.partition(":")
        try:
            row, misses = unit_row(args.build, unit, n_max)
        except ReportError as error:
            print(f"{unit:<11}  FAIL, {error}")
            failed.append(unit)
            continue
        print("  ".join(fmt.format(row[name]) for name, fmt in COLUMNS))
        if misses:
            failed.append(f"{unit} ({', '.join(misses)})")

    if failed:
        print(f"pnr: FAIL, {'; '.join(failed)}")
        return 1
    print(f"pnr: {len(args.units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
