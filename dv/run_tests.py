#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNIT_DIR = ROOT / "dv" / "unit"
TB_MAKE = ROOT / "dv" / "tb" / "tb.mk"
TEST_LIST = ROOT / "dv" / "tests" / "list.txt"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
BUILD = ROOT / "build"
LOGS = BUILD / "logs"

UNIT_BUILD_TIMEOUT_S = 900
TOP_BUILD_TIMEOUT_S = 2400
UNIT_RUN_TIMEOUT_S = 120
TOP_RUN_TIMEOUT_S = 300
VERILATOR_JOBS = str(max(2, os.cpu_count() or 2))

# Unit testbenches run for seconds, so their C++ is built with little optimisation to save build
# time. The top-level harness keeps the default, because its tests run long.
UNIT_OPT = ["-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]


class Test:
    def __init__(self, name, seed, build_key, command, timeout):
        self.name = name
        self.timeout = timeout
        self.seed = seed
        self.build_key = build_key
        self.command = command
        self.summary = None  # regex the output must match with zero errors

    @property
    def label(self):
        return f"{self.name} seed {self.seed}"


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
    known = {}
    for line in read_lines(KNOWN_ISSUES):
        parts = line.split(None, 1)
        known[parts[0]] = parts[1] if len(parts) > 1 else "(no reason given)"
    return known


def run_logged(command, log_path, timeout):
    """Run a command from the repository root; return (exit status, output)."""
    log_path.parent.mkdir(parents=True, exist_ok=True)
    try:
        done = subprocess.run(
            command,
            cwd=ROOT,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            errors="replace",
            timeout=timeout,
        )
        status, output = done.returncode, done.stdout
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        status, output = -1, output + f"\ntimeout after {timeout} s\n"
    except OSError as error:
        status, output = -1, f"cannot run {command[0]}: {error}\n"
    log_path.write_text(" ".join(shlex.quote(c) for c in command) + "\n" + output)
    return status, output


def unit_tests(extra_flags):
    """One test per unit testbench folder and seed; returns (tests, builds)."""
    tests, builds = [], {}
    if not UNIT_DIR.is_dir():
        return tests, builds
    for folder in sorted(p for p in UNIT_DIR.iterdir() if p.is_dir()):
        name = folder.name
        files = folder / "files.f"
        mdir = BUILD / "unit" / name
        key = f"unit/{name}"
        builds[key] = (
            [
                "verilator",
                "--binary",
                "--timing",
                "--assert",
                "-j",
                VERILATOR_JOBS,
                *UNIT_OPT,
                *extra_flags,
                "-f",
                str(files.relative_to(ROOT)),
                "--top-module",
                f"tb_{name}",
                "-Mdir",
                str(mdir.relative_to(ROOT)),
            ]
            if files.exists()
            else None
        )
        seeds = read_lines(folder / "seeds.txt") or ["1"]
        for seed in seeds:
            test = Test(
                key, seed, key, [str(mdir / f"Vtb_{name}"), f"+seed={seed}"], UNIT_RUN_TIMEOUT_S
            )
            test.summary = re.compile(
                rf"^{re.escape(name)}: (\d+) checks, (\d+) errors", re.MULTILINE
            )
            tests.append(test)
    return tests, builds


def top_tests(extra_flags):
    """Tests of the top-level list; returns (tests, builds)."""
    entries = read_lines(TEST_LIST)
    if not entries:
        return [], {}
    key = "top"
    binary = BUILD / "top" / "sbm_tb"
    command = ["make", "--no-print-directory", "tb-top"]
    if extra_flags:
        command.append("TB_VFLAGS=" + " ".join(extra_flags))
    builds = {key: command if TB_MAKE.exists() else None}
    tests = []
    for entry in entries:
        parts = entry.split()
        if len(parts) < 2 or not parts[1].isdigit():
            sys.exit(f"{TEST_LIST.relative_to(ROOT)}: bad line '{entry}' (want 'name seed')")
        name, seed = parts[0], parts[1]
        run = [
            str(binary),
            f"+test={name}",
            f"+seed={seed}",
            "+verilator+rand+reset+2",
            f"+verilator+seed+{seed}",
        ]
        tests.append(Test(name, seed, key, run, TOP_RUN_TIMEOUT_S))
    return tests, builds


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
    parser.add_argument("--jobs", type=int, default=1, help="testbench builds run at once")
    args = parser.parse_args()

    extra_flags = shlex.split(args.vflags)
    unit, unit_builds = unit_tests(extra_flags)
    top, top_builds = top_tests(extra_flags)
    tests = [t for t in unit + top if args.filter in t.name and args.only in ("", t.name)]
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

    # BUILDS
    build_failure = {}

    def build(key):
        start = time.monotonic()
        (BUILD / key).parent.mkdir(parents=True, exist_ok=True)
        timeout = TOP_BUILD_TIMEOUT_S if key == "top" else UNIT_BUILD_TIMEOUT_S
        status, _ = run_logged(builds[key], build_log(key), timeout)
        return key, status, time.monotonic() - start

    keys = sorted({t.build_key for t in tests}, key=lambda k: (k == "top", k))
    for key in keys:
        if builds[key] is None:
            build_failure[key] = "no build description (files.f or tb.mk) found"
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for key, status, seconds in pool.map(build, [k for k in keys if builds[k] is not None]):
            print(f"build {key}: {'ok' if status == 0 else 'FAILED'} ({seconds:.1f} s)")
            if status != 0:
                build_failure[key] = "build failed"
                print_tail(build_log(key))
            sys.stdout.flush()

    # RUNS
    passed = failed = known_failed = 0
    for test in tests:
        log = LOGS / f"{test.name.replace('/', '_')}.{test.seed}.log"
        start = time.monotonic()
        if test.build_key in build_failure:
            reason = build_failure[test.build_key]
            log = build_log(test.build_key)
        else:
            status, output = run_logged(test.command, log, test.timeout)
            reason = judge(test, status, output)
        seconds = time.monotonic() - start

        if reason is None:
            passed += 1
            note = "  (listed as a known issue, now passes)" if test.name in known else ""
            print(f"PASS   {test.label:40s} {seconds:6.1f} s{note}")
        elif test.name in known:
            known_failed += 1
            print(f"KNOWN  {test.label:40s} {reason}: {known[test.name]}")
        else:
            failed += 1
            print(f"FAIL   {test.label:40s} {reason}, log {log.relative_to(ROOT)}")
            if test.build_key not in build_failure:
                print_tail(log)
        sys.stdout.flush()

    print(f"{passed} passed, {failed} failed, {known_failed} known")
    if build_failure and not passed:
        return 2  # nothing ran: the planted-fault runner counts this as no kill
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
