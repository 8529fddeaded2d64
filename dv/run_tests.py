#!/usr/bin/env python3
import argparse
import hashlib
import itertools
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNIT_DIR = ROOT / "dv" / "unit"
TB_MAKE = ROOT / "dv" / "tb" / "tb.mk"
TEST_LIST = ROOT / "dv" / "tests" / "list.txt"
REGRESS_LIST = ROOT / "dv" / "tests" / "regress.txt"  # further seeds, outside CI
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
BUILD = ROOT / "build"
LOGS = BUILD / "logs"

# Wall-clock limits against a hung build or run. Builds and runs share the cores, so a unit gets
# the limits of the top level.
UNIT_BUILD_TIMEOUT_S = 2400
UNIT_SIM_TIMEOUT_S = 900  # compile and run of one seed in the simulator
TOP_BUILD_TIMEOUT_S = 2400
UNIT_RUN_TIMEOUT_S = 300
TOP_RUN_TIMEOUT_S = 300
CORES = len(os.sched_getaffinity(0))
VERILATOR_JOBS = "1"  # a unit build runs beside other jobs, and one file takes most of its time
TIMES = LOGS / "times.json"
STEPS = LOGS / "steps.json"  # wall and CPU seconds of every build and run of the last call
RESULTS = LOGS / "results.json"  # outcome and build or sources of every run, for the faults

# The simulator compiles and runs a unit testbench in one step, so the unit tests have no build.
# Verilator builds them instead with --verilator-units.
UNIT_SIM = ROOT / "tools" / "unit_sim.sh"

# Unit testbenches run for seconds, so their C++ is built with little optimisation to save build
# time, and Verilator splits its long functions, because clang takes far longer on one long
# function than on the same code in short ones. On the queue testbench the split took the build
# from 645 s to 398 s of CPU, and the run from 38 s to 42 s. Without optimisation the build took
# 151 s but the run 119 s. The top-level harness keeps the default, because its tests run long.
UNIT_OPT = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
UNIT_SPLIT = ["--output-split-cfuncs", "300"]

# These units build without optimisation, because their first seed runs for under a second and
# their faulty copies stop within a second. On unit/pc, -O1 took 1.7 times the CPU of -O0 on the
# code of the clocked logic, but its first seed ran for 12 s at -O1 and for over 100 s at -O0.
# unit/bank_timing ran for 94 s at -O0 against about 9 s at -O1.
UNOPTIMISED_UNITS = {"init_power", "page_policy", "regs"}
UNIT_NO_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Clang where one is installed, because g++ took over 3 GB for one function of unit/pc. It takes
# the coroutines of --timing from C++20, not from the flag that Verilator sets up for g++.
CLANG = next(filter(None, map(shutil.which, ["clang++", "clang++-19", "clang++-14"])), None)
UNIT_CXX = f"CXX={CLANG} LINK={CLANG} CFG_CXXFLAGS_COROUTINES=-std=c++20" if CLANG else ""

# A compiler cache where one is installed. A unit testbench built again from the same sources and
# flags is then found there, and so is the Verilator runtime of every build. The cache keys on the
# preprocessed source and the flags, so a changed module is always compiled again. The grouping of
# the C++ files is fixed, because Verilator would follow the job count otherwise.
UNIT_GROUPS = "2"
CCACHE = shutil.which("ccache")
UNIT_CACHE = "OBJCACHE=ccache" if CCACHE else ""

# Verilator writes its headers just before it compiles them, and the cache would pass over every
# precompiled header as too new. Clang must also leave the time out of the precompiled header,
# or it refuses one that the cache put back.
CCACHE_SETTINGS = {
    "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime",
}
UNIT_CFLAGS = ["-CFLAGS", "-Xclang -fno-pch-timestamp"] if CCACHE and CLANG else []

# Coverage is counted in the top-level harness alone, which reaches every unit. The unit
# testbenches build without counters, because the counters more than double their compile time.
COVERAGE_FLAGS = ["--coverage-line", str(ROOT / "dv/coverage/coverage.vlt")]
COVERAGE_TOP = [ROOT / "dv/coverage/sbm_coverage_dump.sv", ROOT / "dv/coverage/coverage_dump.cpp"]


class Test:
    def __init__(self, name, seed, build_key, command, timeout, plusargs=()):
        self.name = name
        self.timeout = timeout
        self.seed = seed
        self.plusargs = tuple(plusargs)  # given after the seed in a test list
        self.build_key = build_key
        self.command = command
        self.summary = None  # regex the output must match with zero errors
        self.sources = None  # files whose contents identify a unit test run without a build

    @property
    def label(self):
        return " ".join([self.name, "seed", self.seed, *self.plusargs])

    @property
    def log_name(self):
        return ".".join([self.name.replace("/", "_"), self.seed, *(a.lstrip("+") for a in self.plusargs)])


def read_lines(path):
    """Non-empty lines of a file, without comments."""
    if not path.exists():
        return []
    lines = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            lines.append(line)
    return lines


def read_known_issues():
    """Reasons by test name, or by (name, seed, plus arguments) for a line that names a seed after
    the test. The plus arguments follow the seed, as in the test lists."""
    known = {}
    for line in read_lines(KNOWN_ISSUES):
        parts = line.split()
        if len(parts) > 1 and parts[1].isdigit():
            plusargs = tuple(itertools.takewhile(lambda part: part.startswith("+"), parts[2:]))
            reason = " ".join(parts[2 + len(plusargs):]) or "(no reason given)"
            known[(parts[0], parts[1], plusargs)] = reason
        else:
            known[parts[0]] = " ".join(parts[1:]) or "(no reason given)"
    return known


def known_reason(known, test):
    return known.get((test.name, test.seed, test.plusargs), known.get(test.name))


def stop_tree(pid):
    """Stop a process and every process below it. Each is frozen first, so none can start
    another before it is killed."""
    stopped = set()
    while True:
        below = {}
        for entry in Path("/proc").iterdir():
            if not entry.name.isdigit():
                continue
            try:
                parent = int((entry / "stat").read_text().rsplit(")", 1)[1].split()[1])
            except (OSError, ValueError, IndexError):
                continue
            below.setdefault(parent, []).append(int(entry.name))
        tree, todo = set(), [pid]
        while todo:
            current = todo.pop()
            tree.add(current)
            todo += below.get(current, [])
        if tree <= stopped:
            break
        for current in tree - stopped:
            try:
                os.kill(current, signal.SIGSTOP)
            except OSError:
                pass
        stopped |= tree
    for current in stopped:
        try:
            os.kill(current, signal.SIGKILL)
        except OSError:
            pass


def run_logged(command, log_path, timeout, usage=None):
    """Run a command from the repository root; return (exit status, output). The CPU seconds of
    the command and of every process it waited for go into usage["cpu"], where given."""
    log_path.parent.mkdir(parents=True, exist_ok=True)
    cpu = 0.0
    try:
        process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT)
    except OSError as error:
        status, output = -1, f"cannot run {command[0]}: {error}\n"
    else:
        # The child is reaped with wait4 rather than by Popen, because only wait4 reports the
        # CPU time of the whole tree. A time-out also stops the compilers and simulators that the
        # command started.
        expired = threading.Event()

        def expire():
            expired.set()
            stop_tree(process.pid)

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            output = process.stdout.read().decode(errors="replace")
            _, wait_status, rusage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            process.stdout.close()
        status = process.returncode = os.waitstatus_to_exitcode(wait_status)
        cpu = rusage.ru_utime + rusage.ru_stime
        if expired.is_set():
            status, output = -1, output + f"\ntimeout after {timeout} s\n"
    if usage is not None:
        usage["cpu"] = cpu
    log_path.write_text(" ".join(shlex.quote(c) for c in command) + "\n" + output)
    return status, output


def unit_tests(extra_flags, regress=False, verilator=False):
    """One test per unit testbench folder and seed; returns (tests, builds). Without regress
    only the first seed of each unit runs. The tests run in the simulator and have no build,
    unless verilator is set."""
    tests, builds = [], {}
    if not UNIT_DIR.is_dir():
        return tests, builds
    for folder in sorted(p for p in UNIT_DIR.iterdir() if p.is_dir()):
        name = folder.name
        files = folder / "files.f"
        key = f"unit/{name}"
        seeds = read_lines(folder / "seeds.txt") or ["1"]
        if not regress:
            seeds = seeds[:1]
        summary = re.compile(rf"^{re.escape(name)}: (\d+) checks, (\d+) errors", re.MULTILINE)
        if not verilator:
            sources = [UNIT_SIM, files] + [ROOT / line for line in read_lines(files)]
            for seed in seeds:
                command = ["sh", str(UNIT_SIM), str(ROOT), name, seed, str(UNIT_SIM_TIMEOUT_S)]
                test = Test(key, seed, None, command, UNIT_SIM_TIMEOUT_S + 60)
                test.summary = summary
                test.sources = sources
                tests.append(test)
            continue
        mdir = BUILD / "unit" / name
        opt = UNIT_NO_OPT if name in UNOPTIMISED_UNITS else UNIT_OPT
        builds[key] = (
            [
                "verilator",
                "--binary",
                "--timing",
                "--assert",
                "-j",
                VERILATOR_JOBS,
                "--output-groups",
                UNIT_GROUPS,
                *UNIT_SPLIT,
                "-MAKEFLAGS",
                " ".join(filter(None, [opt, UNIT_CXX, UNIT_CACHE])),
                *UNIT_CFLAGS,
                *extra_flags,
                "-f",
                str(files.relative_to(ROOT)),
                "--top-module",
                f"tb_{name}",
                "-Mdir",
                str(mdir),
            ]
            if files.exists()
            else None
        )
        for seed in seeds:
            test = Test(
                key, seed, key, [str(mdir / f"Vtb_{name}"), f"+seed={seed}"], UNIT_RUN_TIMEOUT_S
            )
            test.summary = summary
            tests.append(test)
    return tests, builds


def top_tests(extra_flags, jobs=2, regress=False, lists=None):
    """Tests of the top-level list, and of the regression list with regress, or of the given lists;
    returns (tests, builds). A line is a test name, a seed and any plus arguments for the run."""
    lists = lists or [TEST_LIST] + ([REGRESS_LIST] if regress else [])
    entries = [entry for path in lists for entry in read_lines(path)]
    if not entries:
        return [], {}
    key = "top"
    binary = BUILD / "top" / "sbm_tb"
    command = ["make", "--no-print-directory", "tb-top", f"TB_BUILD={BUILD / 'top'}",
               f"TB_JOBS={jobs}"]
    if extra_flags:
        command.append("TB_VFLAGS=" + " ".join(extra_flags))
    builds = {key: command if TB_MAKE.exists() else None}
    tests = []
    for entry in entries:
        parts = entry.split()
        if len(parts) < 2 or not parts[1].isdigit() or not all(p.startswith("+") for p in parts[2:]):
            sys.exit(f"bad test list line '{entry}' (want 'name seed [+plusarg ...]')")
        name, seed, plusargs = parts[0], parts[1], parts[2:]
        run = [
            str(binary),
            f"+test={name}",
            f"+seed={seed}",
            "+verilator+rand+reset+2",
            f"+verilator+seed+{seed}",
            *plusargs,
        ]
        tests.append(Test(name, seed, key, run, TOP_RUN_TIMEOUT_S, plusargs))
    return tests, builds


def use_cache(folder):
    """Keep the compiler cache in folder, unless the caller has chosen one. Paths are hashed
    relative to the repository, which holds every build folder and the copies of the planted
    faults, so that these find the objects of make test."""
    os.environ.setdefault("CCACHE_DIR", str(folder))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
    for name, value in CCACHE_SETTINGS.items():
        os.environ.setdefault(name, value)


def cache_counts():
    """(hits, misses) of the compiler cache so far, or None without one."""
    if not CCACHE:
        return None
    done = subprocess.run([CCACHE, "--print-stats"], capture_output=True, text=True)
    stats = dict(line.split("\t", 1) for line in done.stdout.splitlines() if "\t" in line)
    hits = sum(int(stats.get(name, 0)) for name in ("direct_cache_hit", "preprocessed_cache_hit"))
    return hits, int(stats.get("cache_miss", 0))


def binary_stamp(test):
    """Modification time of the test's binary, which ties a recorded outcome to one build."""
    try:
        return Path(test.command[0]).stat().st_mtime_ns
    except OSError:
        return None


def sources_stamp(test):
    """Digest of the files that a unit test without a build reads, or None for other tests."""
    if test.sources is None:
        return None
    digest = hashlib.sha256()
    for path in test.sources:
        digest.update(str(path.relative_to(ROOT)).encode() + b"\0")
        try:
            digest.update(path.read_bytes())
        except OSError:
            digest.update(b"missing")
    return digest.hexdigest()


def record(test, outcome):
    """Entry of results.json for one run."""
    if test.sources is not None:
        return {"outcome": outcome, "sources": sources_stamp(test)}
    return {"outcome": outcome, "binary": binary_stamp(test)}


def build_log(key):
    return LOGS / f"{key.replace('/', '_')}.build.log"


def print_tail(log, lines=12, width=160):
    if not log.exists():
        return
    for line in log.read_text(errors="replace").splitlines()[-lines:]:
        if len(line) > width:
            line = line[: width - 3] + "..."
        print(f"       | {line}")


def judge(test, status, output):
    """Reason the test failed, or None when it passed."""
    if status != 0:
        return f"exit status {status}"
    if test.summary is not None:
        found = test.summary.findall(output)
        if not found:
            return "no summary line"
        checks, errors = (int(v) for v in found[-1])
        if errors != 0:
            return f"{errors} errors"
        if checks == 0:
            return "no checks ran"
    return None


def main():
    parser = argparse.ArgumentParser(description="Build and run the unit and top-level tests.")
    parser.add_argument("--filter", default="", help="run only tests whose name contains this")
    parser.add_argument("--only", default="", help="run only the test of exactly this name")
    parser.add_argument("--vflags", default="", help="extra Verilator options for every build")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--jobs", type=int, default=CORES, help="cores to use for builds and runs")
    parser.add_argument("--coverage", metavar="DIR", help="build with coverage, counts into DIR")
    parser.add_argument("--build", metavar="DIR", help="build folder (default build)")
    parser.add_argument("--regress", action="store_true",
                        help="also run the further seeds of the units and of the regression list")
    parser.add_argument("--verilator-units", action="store_true",
                        help="build and run the unit testbenches with Verilator")
    parser.add_argument("--seeds", metavar="FIRST-LAST",
                        help="run each selected top-level test on these seeds instead of the list's")
    parser.add_argument("--tests", metavar="FILE", action="append",
                        help="take the top-level tests from this list instead of the project's")
    args = parser.parse_args()
    jobs = max(1, args.jobs)

    # A coverage build goes into a folder of its own, because make would take a plain top
    # harness as up to date.
    global BUILD, LOGS, TIMES, STEPS, RESULTS
    extra_flags = shlex.split(args.vflags)
    top_flags = extra_flags
    if args.build:
        BUILD = (ROOT / args.build).resolve()
    if args.coverage:
        BUILD = (ROOT / args.coverage).resolve()
    LOGS = BUILD / "logs"
    TIMES = LOGS / "times.json"
    STEPS = LOGS / "steps.json"
    RESULTS = LOGS / "results.json"
    use_cache(BUILD / "ccache")
    cache_start = cache_counts()
    if args.coverage:
        data = BUILD / "data"
        data.mkdir(parents=True, exist_ok=True)
        top_flags = extra_flags + COVERAGE_FLAGS + [str(path) for path in COVERAGE_TOP]
    unit, unit_builds = unit_tests(extra_flags, args.regress, args.verilator_units)
    lists = [Path(path).resolve() for path in args.tests or []]
    top, top_builds = top_tests(top_flags, jobs, args.regress, lists)
    tests = [t for t in unit + top if args.filter in t.name and args.only in ("", t.name)]
    if args.seeds:
        match = re.fullmatch(r"(\d+)-(\d+)", args.seeds)
        if not match:
            sys.exit(f"--seeds: want FIRST-LAST, got '{args.seeds}'")
        first, last = int(match.group(1)), int(match.group(2))
        # The plain entry of a test serves as the model, without the plus arguments of another
        picked = {}
        for t in tests:
            if t.build_key == "top" and (t.name not in picked or picked[t.name].plusargs and not t.plusargs):
                picked[t.name] = t
        tests = [t for t in tests if t.build_key != "top"]
        for name, model in sorted(picked.items()):
            for seed in range(first, last + 1):
                command = [re.sub(r"(seed[=+])\d+$", rf"\g<1>{seed}", arg) for arg in model.command]
                tests.append(Test(name, str(seed), "top", command, model.timeout, model.plusargs))
    builds = {**unit_builds, **top_builds}
    known = read_known_issues()

    if args.list:
        for test in tests:
            print(test.label)
        return 0
    if not tests:
        print("no tests found")
        print("0 passed, 0 failed")
        return 1
    if args.coverage:
        if not args.filter and not args.only:
            for old in [*data.glob("*.dat"), *data.glob("*.cover")]:
                old.unlink()
        for test in tests:
            if test.build_key == "top":
                stem = data / test.log_name
                test.command.append(f"+verilator+coverage+file+{stem}.dat")
                test.command.append(f"+cover_file={stem}.cover")

    # BUILDS AND RUNS
    # Each core takes the next job as it comes free: the builds, the top harness first because it
    # takes longest, and then the tests of finished builds, longest first by the times of the last
    # run. Tests so start while the other builds go on, and no core waits for the slowest build.
    build_failure = {}
    keys = sorted({t.build_key for t in tests if t.build_key}, key=lambda k: (k != "top", k))
    for key in keys:
        if builds[key] is None:
            build_failure[key] = "no build description (files.f or tb.mk) found"
    times = json.loads(TIMES.read_text()) if TIMES.exists() else {}
    order = sorted(tests, key=lambda t: -times.get(t.label, TOP_RUN_TIMEOUT_S))
    waiting = [k for k in keys if builds[k] is not None]
    building = set()
    ready = [t for t in order if t.build_key in build_failure or not t.build_key]
    state = threading.Condition()
    counts = {"passed": 0, "failed": 0, "known": 0}
    results = {}
    steps = []  # (seconds, label) of every build and run, for the longest-steps list
    runner_errors = []

    def build(key):
        start = time.monotonic()
        (BUILD / key).parent.mkdir(parents=True, exist_ok=True)
        timeout = TOP_BUILD_TIMEOUT_S if key == "top" else UNIT_BUILD_TIMEOUT_S
        usage = {}
        status, _ = run_logged(builds[key], build_log(key), timeout, usage)
        seconds = time.monotonic() - start
        with state:
            steps.append((seconds, usage["cpu"], f"build {key}"))
            print(f"build {key}: {'ok' if status == 0 else 'FAILED'} ({seconds:.1f} s, "
                  f"{usage['cpu']:.1f} s CPU)")
            if status != 0:
                build_failure[key] = "build failed"
                print_tail(build_log(key))
            sys.stdout.flush()
            building.discard(key)
            ready.extend(t for t in order if t.build_key == key)
            ready.sort(key=order.index)
            state.notify_all()

    def run(test):
        log = LOGS / f"{test.log_name}.log"
        start = time.monotonic()
        usage = {"cpu": 0.0}
        if test.build_key in build_failure:
            reason, log, seconds = build_failure[test.build_key], build_log(test.build_key), 0.0
        else:
            status, output = run_logged(test.command, log, test.timeout, usage)
            reason, seconds = judge(test, status, output), time.monotonic() - start
        with state:
            report(test, reason, log, seconds, usage["cpu"])

    def report(test, reason, log, seconds, cpu):
        if test.build_key not in build_failure:
            times[test.label] = round(seconds, 1)
            steps.append((seconds, cpu, f"run {test.label}"))
        results[test.label] = record(test, "pass" if reason is None else "fail")
        issue = known_reason(known, test)
        if reason is None:
            counts["passed"] += 1
            note = "  (listed as a known issue, now passes)" if issue else ""
            print(f"PASS   {test.label:40s} {seconds:6.1f} s{note}")
        elif issue:
            counts["known"] += 1
            print(f"KNOWN  {test.label:40s} {reason}: {issue}")
        else:
            counts["failed"] += 1
            print(f"FAIL   {test.label:40s} {reason}, log {os.path.relpath(log, ROOT)}")
            if test.build_key not in build_failure:
                print_tail(log)
        sys.stdout.flush()

    def worker():
        while True:
            with state:
                while not waiting and not ready and building:
                    state.wait()
                if waiting:
                    key = waiting.pop(0)
                    building.add(key)
                    job = (build, key)
                elif ready:
                    job = (run, ready.pop(0))
                else:
                    return
            try:
                job[0](job[1])
            except Exception as error:  # a fault of the runner itself fails the step
                with state:
                    runner_errors.append(f"{getattr(job[1], 'label', job[1])}: {error!r}")
                    if job[0] is build:
                        build_failure[job[1]] = "runner error"
                        building.discard(job[1])
                        ready.extend(t for t in order if t.build_key == job[1])
                        ready.sort(key=order.index)
                    state.notify_all()

    workers = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    if cache_start:
        hits, misses = (now - then for now, then in zip(cache_counts(), cache_start))
        print(f"compiler cache: {hits} hits, {misses} misses")
    passed, failed, known_failed = counts["passed"], counts["failed"], counts["known"]
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    TIMES.write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")
    # Read again just before writing, so that the outcomes of a call that ran alongside are kept
    recorded = json.loads(RESULTS.read_text()) if RESULTS.exists() else {}
    recorded.update(results)
    RESULTS.write_text(json.dumps(recorded, indent=1, sort_keys=True) + "\n")

    # Wall time swells on a loaded machine, so each step also gives its CPU seconds, which the
    # budget of CI is counted in.
    STEPS.write_text(json.dumps({label: {"wall": round(seconds, 1), "cpu": round(cpu, 1)}
                                 for seconds, cpu, label in steps}, indent=1, sort_keys=True)
                     + "\n")
    print("longest steps (wall, CPU):")
    for seconds, cpu, label in sorted(steps, reverse=True)[:20]:
        print(f"  {seconds:7.1f} s {cpu:7.1f} s  {label}")
    builds_cpu = sum(cpu for _, cpu, label in steps if label.startswith("build "))
    runs_cpu = sum(cpu for _, cpu, label in steps if label.startswith("run "))
    print(f"CPU: builds {builds_cpu:.0f} s, runs {runs_cpu:.0f} s")
    print(f"{passed} passed, {failed} failed, {known_failed} known")
    unreported = len(tests) - passed - failed - known_failed
    for error in runner_errors:
        print(f"runner error: {error}")
    if unreported or runner_errors:
        print(f"{unreported} of {len(tests)} tests have no result")
        return 1
    if build_failure and not passed:
        return 2  # nothing ran: the planted-fault runner counts this as no kill
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
