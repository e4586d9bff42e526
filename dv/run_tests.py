#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build, run and judge the registered tests
# =============================================================================
"""Runs pytest and every testbench of the test list in Verilator and in the
simulator whose command line comes from the SIM_CMD environment variable.

SIM_CMD runs through bash with FILES, TOP, SEED, PLUSARGS and DUT set, DUT
naming the RTL modules that the testbench instantiates."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ERROR_LINE = re.compile(r"^(\[\d+\]\s*)?%(Error|Fatal)|^(ERROR|FATAL):|[Aa]ssertion failed")


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------

def read_list(path):
    """Yields (words, comment) for each line of a list file that holds words."""
    if not Path(path).exists():
        return
    for raw in Path(path).read_text().splitlines():
        text, _, comment = raw.partition("#")
        if text.strip():
            yield text.split(), comment.strip()


def read_tests(path):
    tests = {}
    for words, comment in read_list(path):
        if len(words) < 4:
            sys.exit(f"{path}: too few fields in '{' '.join(words)}'")
        name, top, files, *plusargs, seed = words
        only = comment.startswith("verilator-only")
        if only and not comment.partition(":")[2].strip():
            sys.exit(f"{path}: {name} is verilator-only without a reason")
        tests[name] = dict(name=name, top=top, files=files, seed=seed, only=only,
                           plusargs=[arg for arg in plusargs if arg != "-"])
    return tests


def read_known(path):
    known = {}
    for words, comment in read_list(path):
        reason = " ".join(words[1:]) or comment
        if not reason:
            sys.exit(f"{path}: {words[0]} has no reason")
        known[words[0]] = reason
    return known


# -----------------------------------------------------------------------------
# One run with a wall-clock limit
# -----------------------------------------------------------------------------

def run(command, log, cwd, timeout, env=None):
    """Returns the exit code, or None on timeout."""
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            return None


def judge(test, log, code):
    """Returns None if the run passed, else the reason it failed."""
    if code is None:
        return "timeout"
    names = {test["name"], test["top"], test["top"].removeprefix("tb_")}
    checks = 0
    for line in Path(log).read_text(errors="replace").splitlines():
        if ERROR_LINE.search(line):
            return f"error in log: {line.strip()[:100]}"
        match = re.match(r"PASS (\S+) checks=(\d+)\s*$", line)
        if match and match.group(1) in names:
            checks = int(match.group(2))
    if code != 0:
        return f"exit code {code}"
    if checks <= 0:
        return "no PASS line with checks above 0"
    return None


# -----------------------------------------------------------------------------
# Testbench in both simulators
# -----------------------------------------------------------------------------

BUILDS = {}
BUILD_TIMEOUT = int(os.environ.get("BUILD_TIMEOUT", 1800))
BUILDS_LOCK = threading.Lock()


def build_verilator(test, root, build, timeout, threads):
    """Builds each top and file list once a run; returns the binary or None."""
    name = f"{test['top']}-{test['files'].replace('/', '_')}"
    obj = Path(build).resolve() / "verilator" / name
    with BUILDS_LOCK:
        entry = BUILDS.setdefault(obj, {"lock": threading.Lock()})
    with entry["lock"]:
        if "ok" not in entry:
            shutil.rmtree(obj, ignore_errors=True)
            obj.mkdir(parents=True)
            # The C++ of the full top takes minutes at -O2, so the per-cycle code
            # is built at -O1 on every core, with a build limit of its own. The
            # run-once code stays unoptimized, because its coverage set-up is one
            # function of many thousand lines that takes the compiler a quarter
            # of an hour at -O1 and seconds at -O0.
            command = ["verilator", "--binary", "--assert", "--timing", "-O2", "-j",
                       os.environ.get("VERILATOR_JOBS", str(os.cpu_count() or threads)),
                       "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0",
                       "--coverage-line", "--coverage-user", "--x-assign", "unique",
                       "--x-initial", "unique", "rtl/lint_waivers.vlt", "-f", test["files"],
                       "--top-module", test["top"], "--Mdir", str(obj), "-o", "sim"]
            entry["ok"] = run(command, obj / "build.log", root, max(timeout, BUILD_TIMEOUT)) == 0
    return obj / "sim" if entry["ok"] else None


def run_verilator(test, root, build, timeout, threads):
    binary = build_verilator(test, root, build, timeout, threads)
    if binary is None:
        return "build", "build failed, see build.log"
    folder = Path(build).resolve() / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    command = [str(binary), *test["plusargs"], f"+verilator+seed+{test['seed']}",
               "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{folder / 'coverage.dat'}"]
    code = run(command, folder / "verilator.log", root, timeout)
    reason = judge(test, folder / "verilator.log", code)
    return ("pass", None) if reason is None else ("timeout" if code is None else "fail", reason)


def list_sources_f(path, root):
    """Yields the file lists and source files of a file list, following -f lines."""
    yield path
    for raw in (Path(root) / path).read_text().splitlines():
        words = raw.split("//")[0].split()
        if not words or words[0].startswith("+"):
            continue
        if words[0] in ("-f", "-F") and len(words) > 1:
            yield from list_sources_f(words[1], root)
        elif not words[0].startswith("-"):
            yield words[0]


def list_sources(path, root):
    """Yields the source files of a file list, following -f lines."""
    return (name for name in list_sources_f(path, root) if not name.endswith(".f"))


MODULE_LINE = re.compile(r"^\s*module\s+(\w+)", re.M)
INSTANCE_LINE = re.compile(r"^\s*(\w+)\s*(?:#|\w+\s*\()", re.M)


def design_modules(test, root):
    """Returns the RTL modules that the testbench files instantiate."""
    sources = list(dict.fromkeys(list_sources(test["files"], root)))
    design = set()
    for source in sources:
        if source.startswith("rtl/"):
            design.update(MODULE_LINE.findall((Path(root) / source).read_text(errors="replace")))
    found = []
    for source in sources:
        if source.startswith("rtl/"):
            continue
        for name in INSTANCE_LINE.findall((Path(root) / source).read_text(errors="replace")):
            if name in design and name not in found:
                found.append(name)
    return found


def run_simulator(test, root, build, timeout):
    template = os.environ.get("SIM_CMD", "")
    if not template:
        return "error", "SIM_CMD is not set, so the simulator cannot run"
    # The design under test starts from a random two-state value on every
    # flop and memory, drawn from the test's seed.
    modules = design_modules(test, root)
    if not modules:
        return "error", f"no RTL module is instantiated by the testbench files of {test['files']}"
    folder = Path(build).resolve() / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, FILES=test["files"], TOP=test["top"], SEED=test["seed"],
               DUT=" ".join(modules),
               PLUSARGS=" ".join(shlex.quote(arg) for arg in test["plusargs"]))
    code = run(["bash", "-c", template], folder / "sim.log", root, timeout, env)
    reason = judge(test, folder / "sim.log", code)
    return ("pass", None) if reason is None else ("timeout" if code is None else "fail", reason)


def run_testbench(test, root, build, timeout, threads=2, simulators=("verilator", "sim")):
    """Returns (status, reason): status is pass, fail, build, timeout or error.

    error means the test could not run at all, which is never a pass and, for a
    mutant, never a kill.
    """
    results = []
    if "verilator" in simulators:
        results.append(("verilator",) + run_verilator(test, root, build, timeout, threads))
    if "sim" in simulators and not test["only"]:
        results.append(("simulator",) + run_simulator(test, root, build, timeout))
    failed = [(name, status, reason) for name, status, reason in results if status != "pass"]
    if not failed:
        return "pass", None
    return failed[0][1], "; ".join(f"{name}: {reason}" for name, _, reason in failed)


# -----------------------------------------------------------------------------
# pytest, one result per test
# -----------------------------------------------------------------------------

def run_pytest(root, build, timeout):
    folders = [name for name in ("dv/model", "dv/tests") if (Path(root) / name).is_dir()]
    if not folders:
        print("pytest: no dv/model or dv/tests folder yet")
        return {}
    report = Path(build).resolve() / "pytest.xml"
    report.unlink(missing_ok=True)
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               f"--junitxml={report}", *folders]
    code = run(command, Path(build) / "pytest.log", root, timeout)
    if code == 5:
        print("pytest: no tests collected")
        return {}
    if code is None or not report.exists():
        return {"pytest": "pytest did not finish, see build/tests/pytest.log"}
    results = {}
    for case in ElementTree.parse(report).iter("testcase"):
        name = f"{case.get('classname')}::{case.get('name')}"
        if case.find("skipped") is not None:
            print(f"SKIP {name}")
            continue
        bad = case.find("failure") if case.find("failure") is not None else case.find("error")
        results[name] = None if bad is None else (bad.get("message") or "failed")[:100]
    if code not in (0, 1):
        results["pytest"] = f"pytest exit code {code}, see build/tests/pytest.log"
    return results


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="tests to run (pytest selects pytest)")
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failing.list")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", 300)))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    root = Path.cwd()
    Path(args.build).mkdir(parents=True, exist_ok=True)
    tests = read_tests(args.list)
    known = read_known(args.known)
    selected = args.names or list(tests)

    results = {}
    for name in selected:
        if name not in tests and name != "pytest":
            results[name] = "not in the test list"
    if not args.names or "pytest" in args.names:
        results.update(run_pytest(root, args.build, args.timeout))

    chosen = [tests[name] for name in selected if name in tests]
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {test["name"]: pool.submit(run_testbench, test, root, args.build, args.timeout)
                   for test in chosen}
        for name, future in futures.items():
            status, reason = future.result()
            results[name] = None if status == "pass" else reason

    passed = failed = unexpected = 0
    for name, reason in results.items():
        if reason is None:
            passed += 1
            print(f"PASS  {name}" + (" (listed as known failing)" if name in known else ""))
        elif name in known:
            failed += 1
            print(f"KNOWN {name}: {reason} (listed: {known[name]})")
        else:
            failed += 1
            unexpected += 1
            print(f"FAIL  {name}: {reason}")
    if not results:
        print("no test ran")
        unexpected = 1
    # Known failures stay visible above and in the known-issues list; the
    # closing line counts only the failures that must stop a landing.
    if failed > unexpected:
        print(f"{failed - unexpected} known failing, see the known-issues list")
    summary = f"{passed} passed, {unexpected} failed"
    print(summary)
    Path(args.build).mkdir(parents=True, exist_ok=True)
    (Path(args.build) / "summary.txt").write_text(summary + "\n")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
