#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build, run and judge the registered tests
# =============================================================================
"""Runs pytest and every testbench of the test list in Verilator and in the
simulator whose command line comes from the SIM_CMD environment variable.

SIM_CMD runs through bash with FILES, TOP, SEED, PLUSARGS and DUT set, DUT
naming the RTL modules that the testbench instantiates."""

import argparse
import heapq
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ERROR_LINE = re.compile(r"^(\[\d+\]\s*)?%(Error|Fatal)|^(ERROR|FATAL):|[Aa]ssertion failed")


def available_cores():
    """Cores this process may run on, which taskset and CI runners narrow."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


CORES = available_cores()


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

# CPU seconds (user and system) of the commands that this thread ran since
# its task began, children included
CPU = threading.local()


def cpu_seconds():
    return getattr(CPU, "seconds", 0.0)


def run(command, log, cwd, timeout, env=None, mode="w"):
    """Returns the exit code, or None on timeout."""
    with open(log, mode) as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        expired = threading.Event()

        def kill():
            expired.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        # wait4 gives this command's own usage, which the other jobs running
        # at the same time would blur in the usage of the whole process.
        timer = threading.Timer(timeout, kill)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        CPU.seconds = cpu_seconds() + usage.ru_utime + usage.ru_stime
        if expired.is_set():
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
            return None
        return process.returncode


def judge(test, log, code):
    """Returns None if the run passed, else the reason it failed."""
    if code is None:
        return "timeout"
    names = {test["name"], test["top"], test["top"].removeprefix("tb_")}
    checks = 0
    # A failing run can write gigabytes, so the log is read a line at a time.
    with open(log, errors="replace") as text:
        for line in text:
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
RUNTIME_LOCK = threading.Lock()


def build_name(test):
    return f"{test['top']}-{test['files'].replace('/', '_')}"


# A build with more per-cycle C++ than this for each of its tests compiles it
# without optimization. Such builds (the register block, the selector) run for
# seconds, while their C++ takes minutes at -O1.
UNOPTIMIZED_BYTES = int(os.environ.get("VERILATOR_O0_BYTES", 6_000_000))

# A build whose tests replay more stimulus lines than this in all compiles at
# -O1 whatever its size. A link top took about 150 CPU seconds longer to build
# at -O1 than at -O0, and then ran about ten times as fast (0.4 against 3.9 ms
# a cycle), so -O1 pays from about 40,000 cycles on.
OPTIMIZED_CYCLES = int(os.environ.get("VERILATOR_O1_CYCLES", 40_000))


def stimulus_lines(test, root):
    """Lines of the test's stimulus file, one a cycle, or 0 when it has none."""
    for arg in test["plusargs"]:
        if arg.startswith("+vectors="):
            path = Path(root) / f"{arg.partition('=')[2]}.stim"
            if path.is_file():
                with open(path, "rb") as stim:
                    blocks = iter(lambda: stim.read(1 << 20), b"")
                    return sum(block.count(b"\n") for block in blocks)
    return 0


def find_clang():
    """Returns the newest clang++ on the PATH, or None."""
    found = {}
    for folder in os.environ.get("PATH", "").split(os.pathsep):
        for path in Path(folder or ".").glob("clang++*"):
            match = re.fullmatch(r"clang\+\+(?:-(\d+))?", path.name)
            if match and os.access(path, os.X_OK):
                found.setdefault(int(match.group(1) or 0), str(path))
    return found[max(found)] if found else None


# The C++ of the tops compiles in about half the CPU time under clang as under
# gcc at -O0, and in three quarters at -O1, and runs as fast. VERILATOR_CXX
# names another compiler, and VERILATOR_CXX=c++ keeps the default one.
CLANG = os.environ.get("VERILATOR_CXX") or find_clang()


def compiler_flags():
    """Returns the make variables that select the compiler of the models."""
    if not CLANG or Path(CLANG).name == "c++":
        return []
    # Coroutines of the timing runtime need C++20 under clang, and gcc's
    # warning switches in the runtime's defaults are unknown to it.
    return [f"CXX={CLANG}", f"LINK={CLANG}", "CFG_CXXFLAGS_COROUTINES=-std=c++20",
            "CFG_CXXFLAGS_NO_UNUSED=-faligned-new -w"]


def runtime_objects(obj, top):
    """Returns the object files of the Verilator runtime that a build links."""
    text = (obj / f"V{top}_classes.mk").read_text()
    names = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:[ \t]+\S+ \\\n)*)", text, re.M):
        names += [f"{line.split()[0]}.o" for line in block.splitlines() if line.strip()]
    return names


def build_verilator(test, root, build, timeout, threads=None, runs=1, cycles=0):
    """Builds each top and file list once a run; returns the binary or None."""
    obj = Path(build).resolve() / "verilator" / build_name(test)
    with BUILDS_LOCK:
        entry = BUILDS.setdefault(obj, {"lock": threading.Lock()})
    with entry["lock"]:
        if "ok" not in entry:
            shutil.rmtree(obj, ignore_errors=True)
            obj.mkdir(parents=True)
            jobs = os.environ.get("VERILATOR_JOBS", str(threads or CORES))
            limit = max(timeout, BUILD_TIMEOUT)
            start = time.monotonic()

            # Verilate. Functions are split at 2,000 statements, because the
            # compiler's time grows faster than the size of a function. Split
            # like this, the terminal top compiled in a sixth less CPU time and
            # ran as fast. The files are then joined into one per-cycle and one
            # run-once file, each of which parses the headers once.
            command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-O2",
                       "-j", jobs, "--output-groups", "1", "--output-split-cfuncs", "2000",
                       "--coverage-line",
                       "--coverage-user", "--x-assign", "unique", "--x-initial", "unique",
                       "rtl/lint_waivers.vlt", "-f", test["files"], "--top-module", test["top"],
                       "--Mdir", str(obj), "-o", "sim"]
            code = run(command, obj / "build.log", root, limit)

            # Compile
            if code == 0:
                fast = sum(path.stat().st_size for path in obj.glob("*.cpp")
                           if "Slow" not in path.name and "vm_classes" not in path.name)
                level = "-O0" if fast > UNOPTIMIZED_BYTES * runs and cycles <= OPTIMIZED_CYCLES \
                    else "-O1"
                entry["level"] = level
                # The run-once code stays unoptimized, because its coverage set-up
                # is one function of many thousand lines that takes the compiler a
                # quarter of an hour at -O1 and seconds at -O0.
                # The precompiled header is left out by the make flags below.
                # It holds the whole model and took 6 s or more to build at each
                # optimization level, which the few joined files did not repay.
                header = f"V{test['top']}__pch.h"
                command = ["make", "-C", str(obj), "-f", f"V{test['top']}.mk", "-j", jobs,
                           f"OPT_FAST={level}", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0",
                           "-o", f"{header}.fast.gch", "-o", f"{header}.slow.gch",
                           "VK_PCH_I_FAST=", "VK_PCH_I_SLOW=", *compiler_flags()]
                env = None
                with open(obj / "build.log", "a") as out:
                    out.write(f"\nper-cycle C++ {fast} bytes, {runs} test(s), {cycles} stimulus "
                              f"lines: OPT_FAST={level}, compiler {CLANG or 'c++'}\n")

                # Every build compiles the same Verilator runtime, so with ccache
                # present it is compiled once a run. The builds take turns at it,
                # so that the first fills the cache before the others look.
                if shutil.which("ccache"):
                    command.append("OBJCACHE=ccache")
                    env = dict(os.environ)
                    env.setdefault("CCACHE_DIR", str(Path(build).resolve() / "ccache"))
                    with RUNTIME_LOCK:
                        remaining = max(1, limit - (time.monotonic() - start))
                        code = run(command + runtime_objects(obj, test["top"]),
                                   obj / "build.log", root, remaining, env, mode="a")
                if code == 0:
                    remaining = max(1, limit - (time.monotonic() - start))
                    code = run(command, obj / "build.log", root, remaining, env, mode="a")
            entry["seconds"] = time.monotonic() - start
            entry["ok"] = code == 0 and (obj / "sim").exists()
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


def run_testbench(test, root, build, timeout, threads=None, simulators=("verilator", "sim")):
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
# Scheduling
# -----------------------------------------------------------------------------

class TaskQueue:
    """Runs tasks on a fixed number of threads, lowest rank first.

    A running task may add tasks. An exception ends its task only, and is
    handed to the task's own error handler.
    """

    def __init__(self):
        self.heap = []
        self.added = 0
        self.pending = 0
        self.condition = threading.Condition()

    def add(self, rank, function, on_error):
        with self.condition:
            heapq.heappush(self.heap, (rank, self.added, function, on_error))
            self.added += 1
            self.pending += 1
            self.condition.notify()

    def work(self):
        while True:
            with self.condition:
                while not self.heap and self.pending:
                    self.condition.wait()
                if not self.heap:
                    return
                _, _, function, on_error = heapq.heappop(self.heap)
            try:
                function()
            except Exception as error:  # noqa: BLE001
                on_error(f"{type(error).__name__}: {error}")
            finally:
                with self.condition:
                    self.pending -= 1
                    self.condition.notify_all()

    def run(self, workers):
        threads = [threading.Thread(target=self.work) for _ in range(max(1, workers))]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def source_bytes(files, root):
    return sum((Path(root) / name).stat().st_size
               for name in set(list_sources(files, root)) if (Path(root) / name).exists())


def run_all(chosen, root, build, timeout, jobs, with_pytest):
    """Runs pytest and the testbenches; returns ({name: reason or None}, times).

    Each Verilator build starts as early as it can, the largest first, since
    the full tops take longest to build and carry the most runs. Runs follow
    their build, and pytest and the simulator runs fill the cores in between.
    """
    queue = TaskQueue()
    lock = threading.Lock()
    parts = {test["name"]: [] for test in chosen}
    times = {}
    pytest_results = {}

    def note(label, seconds, status="done"):
        with lock:
            times[label] = seconds
            print(f"{status:8} {seconds[0]:7.1f} s {seconds[1]:7.1f} cpu  {label}", flush=True)

    def record(name, simulator, status, reason, seconds=None):
        with lock:
            parts[name].append((simulator, status, reason))
        if seconds is not None:
            note(f"{simulator} {name}", seconds, status)

    def timed(function, *args):
        """Returns the result and (wall, CPU) seconds of one task."""
        CPU.seconds = 0.0
        start = time.monotonic()
        result = function(*args)
        return result, (time.monotonic() - start, cpu_seconds())

    def verilator_run(test):
        (status, reason), seconds = timed(run_verilator, test, root, build, timeout, None)
        record(test["name"], "verilator", status, reason, seconds)

    # Verilator builds, then their runs
    groups = {}
    for test in chosen:
        groups.setdefault(build_name(test), []).append(test)
    weights = {key: source_bytes(tests[0]["files"], root) * (1 + len(tests))
               for key, tests in groups.items()}
    for order, key in enumerate(sorted(groups, key=lambda key: -weights[key])):
        tests = groups[key]

        def verilator_build(tests=tests, order=order):
            cycles = sum(stimulus_lines(test, root) for test in tests)
            binary, seconds = timed(build_verilator, tests[0], root, build, timeout, None,
                                    len(tests), cycles)
            level = BUILDS.get(Path(build).resolve() / "verilator" / build_name(tests[0]),
                               {}).get("level", "")
            note(f"build {tests[0]['top']} ({tests[0]['files']}) {level}".rstrip(), seconds,
                 "built" if binary else "failed")
            for test in tests:
                if binary is None:
                    record(test["name"], "verilator", "build", "build failed, see build.log")
                else:
                    queue.add((1, order), lambda test=test: verilator_run(test),
                              lambda error, test=test: record(test["name"], "verilator",
                                                              "error", error))

        queue.add((0, order), verilator_build,
                  lambda error, tests=tests: [record(test["name"], "verilator", "error", error)
                                              for test in tests])

    # pytest
    if with_pytest:
        def pytest_task():
            results, seconds = timed(run_pytest, root, build, timeout)
            pytest_results.update(results)
            note("pytest", seconds)

        queue.add((2, 0), pytest_task,
                  lambda error: pytest_results.update(pytest=f"pytest did not run: {error}"))

    # Simulator runs, the largest designs first, since the simulator compiles
    # the design on every run and the short runs then fill the last minutes
    sizes = {test["files"]: source_bytes(test["files"], root) for test in chosen}
    for order, test in enumerate(sorted(chosen, key=lambda test: -sizes[test["files"]])):
        if test["only"]:
            continue

        def simulator_run(test=test):
            (status, reason), seconds = timed(run_simulator, test, root, build, timeout)
            record(test["name"], "simulator", status, reason, seconds)

        queue.add((3, order), simulator_run,
                  lambda error, test=test: record(test["name"], "simulator", "error", error))

    queue.run(jobs)

    results = dict(pytest_results)
    for test in chosen:
        expected = 1 if test["only"] else 2
        failed = [part for part in parts[test["name"]] if part[1] != "pass"]
        if len(parts[test["name"]]) < expected:
            failed.append(("runner", "error", "a run of this test never finished"))
        results[test["name"]] = "; ".join(f"{simulator}: {reason}"
                                          for simulator, _, reason in failed) or None
    return results, times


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
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("TEST_JOBS", CORES)))
    parser.add_argument("--no-pytest", action="store_true", help="run the testbenches alone")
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
    chosen = [tests[name] for name in selected if name in tests]
    print(f"run_tests: {len(chosen)} testbenches on {args.jobs} threads, "
          f"{CORES} cores available")
    start = time.monotonic()
    ran, times = run_all(chosen, root, args.build, args.timeout, args.jobs,
                         not args.no_pytest and (not args.names or "pytest" in args.names))
    results.update(ran)

    # Times, most CPU first
    header = f"{'wall':>8}  {'cpu':>8}  job"
    jobs = [f"{wall:8.1f}  {cpu:8.1f}  {name}" for name, (wall, cpu) in
            sorted(times.items(), key=lambda item: -item[1][1])]
    sums = []
    for kind in ("build", "verilator", "simulator", "pytest"):
        chosen_times = [value for name, value in times.items() if name.split()[0] == kind]
        sums.append(f"{sum(wall for wall, _ in chosen_times):8.1f}  "
                    f"{sum(cpu for _, cpu in chosen_times):8.1f}  "
                    f"sum of {len(chosen_times)} {kind} jobs")
    sums.append(f"{time.monotonic() - start:8.1f}  {sum(cpu for _, cpu in times.values()):8.1f}  "
                f"whole run on {args.jobs} threads, wall clock and CPU of its jobs")
    (Path(args.build) / "times.txt").write_text("\n".join([header, *jobs, *sums]) + "\n")
    print(f"Seconds of each build and run, most CPU first ({args.build}/times.txt):")
    for line in [header, *jobs[:10], *sums]:
        print(line)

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
