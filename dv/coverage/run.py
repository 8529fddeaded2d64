#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import importlib.util
import re
import shlex
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
DUMP_FILES = [ROOT / "dv/coverage/sbm_coverage_dump.sv", ROOT / "dv/coverage/coverage_dump.cpp"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
MINIMUM = 90.0


def load_runner(build, jobs):
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv/run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    runner.VERILATOR_JOBS = str(jobs)
    runner.BUILD = build
    runner.LOGS = build / "logs"
    return runner


def read_exclusions():
    """(glob, reason) pairs; a line without a reason is refused."""
    rules = []
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            raise SystemExit(f"{EXCLUSIONS.relative_to(ROOT)}:{number}: exclusion without a reason")
        rules.append((parts[0], parts[1]))
    return rules


# BUILDS AND RUNS
def testbenches(runner, build, jobs, with_top, units):
    """Tests and build commands of every testbench."""
    unit, builds = runner.unit_tests(COVERAGE_FLAGS)
    tests = [test for test in unit if not units or test.name in units]
    if with_top:
        top, _ = runner.top_tests([])
        tests += top
        flags = COVERAGE_FLAGS + [str(path) for path in DUMP_FILES]
        builds["top"] = ["make", "--no-print-directory", "tb-top", f"TB_BUILD={build / 'top'}",
                         f"TB_JOBS={jobs}", "TB_VFLAGS=" + " ".join(shlex.quote(f) for f in flags)]
    return tests, builds


def build_one(runner, build, key, command):
    (build / key).parent.mkdir(parents=True, exist_ok=True)
    limit = runner.TOP_BUILD_TIMEOUT_S if key == "top" else runner.UNIT_BUILD_TIMEOUT_S
    status, _ = runner.run_logged(command, runner.build_log(key), limit)
    print(f"build {key}: {'ok' if status == 0 else 'FAILED'}", flush=True)
    return status == 0


def run_one(runner, test, data):
    stem = f"{test.name.replace('/', '_')}.{test.seed}"
    target = data / f"{stem}.dat"
    target.unlink(missing_ok=True)
    command = test.command + [f"+verilator+coverage+file+{target}"]
    status, output = runner.run_logged(command, runner.LOGS / f"{stem}.log", test.timeout)
    reason = runner.judge(test, status, output)
    return test, reason, target if target.exists() else None


# REPORT
def parse_info(path):
    """{file: (lines found, lines hit, branches found, branches hit)} from an lcov file."""
    figures = {}
    name = None
    lines_found = lines_hit = branches_found = branches_hit = 0
    for raw in path.read_text().splitlines():
        if raw.startswith("SF:"):
            name = raw[3:]
            lines_found = lines_hit = branches_found = branches_hit = 0
        elif raw.startswith("DA:"):
            lines_found += 1
            lines_hit += int(raw.split(",")[1]) > 0
        elif raw.startswith("BRDA:"):
            branches_found += 1
            count = raw.split(",")[3]
            branches_hit += count not in ("-", "0")
        elif raw == "end_of_record" and name:
            figures[name] = (lines_found, lines_hit, branches_found, branches_hit)
            name = None
    return figures


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage of the RTL over the unit and top-level tests.")
    parser.add_argument("--build", default="build/cov", help="folder for builds and counts")
    parser.add_argument("--jobs", type=int, default=2, help="Verilator jobs per build")
    parser.add_argument("--parallel", type=int, default=2, help="tests run at once")
    parser.add_argument("--merge-only", action="store_true", help="report the counts already run")
    parser.add_argument("--units", nargs="*", help="only these unit tests (a partial run)")
    parser.add_argument("--no-top", action="store_true", help="skip the top level (a partial run)")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    data = build / "data"
    data.mkdir(parents=True, exist_ok=True)
    rules = read_exclusions()
    runner = load_runner(build, args.jobs)
    problems = []

    if not args.merge_only:
        for old in data.glob("*.dat"):
            old.unlink()
        tests, builds = testbenches(runner, build, args.jobs, not args.no_top, args.units)
        keys = sorted({test.build_key for test in tests}, key=lambda k: (k == "top", k))
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
            for key in keys:
                if not build_one(runner, build, key, builds[key]):
                    problems.append(f"build {key} failed")
                    continue
                runnable = [test for test in tests if test.build_key == key]
                for test, reason, target in pool.map(lambda t: run_one(runner, t, data),
                                                     runnable):
                    verdict = "PASS" if reason is None else f"FAIL ({reason})"
                    print(f"{verdict:6} {test.label}"
                          f"{'' if target else '  (no counts written)'}", flush=True)
                    if target is None:
                        problems.append(f"{test.label} wrote no counts")

    # MERGE
    counts = sorted(str(path) for path in data.glob("*.dat"))
    if not counts:
        print("coverage: no counts found")
        return 1
    merged = build / "merged.dat"
    info = build / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *counts], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    # FIGURES
    totals = [0, 0, 0, 0]
    excluded = set()
    print(f"{'file':32} {'lines':>14} {'branches':>14}")
    for name, figure in sorted(parse_info(info).items()):
        path = Path(name)
        relative = str(path.relative_to(ROOT)) if path.is_absolute() else name
        if not relative.startswith("rtl/"):
            continue
        reason = next((why for glob, why in rules if fnmatch.fnmatch(relative, glob)), None)
        if reason:
            excluded.add(relative)
            continue
        lines_found, lines_hit, branches_found, branches_hit = figure
        totals = [a + b for a, b in zip(totals, figure)]
        print(f"{relative:32} {percent(lines_hit, lines_found):6.1f}% "
              f"{lines_hit:>4}/{lines_found:<4} {percent(branches_hit, branches_found):6.1f}% "
              f"{branches_hit:>4}/{branches_found:<4}")
    line_percent = percent(totals[1], totals[0])
    branch_percent = percent(totals[3], totals[2])
    print(f"{'total':32} {line_percent:6.1f}% {totals[1]:>4}/{totals[0]:<4}"
          f" {branch_percent:6.1f}% {totals[3]:>4}/{totals[2]:<4}")
    if excluded:
        print(f"excluded: {' '.join(sorted(excluded))}")

    shipped = {line.strip() for line in (ROOT / "rtl/sbm_top.f").read_text().splitlines()}
    seen = {str(Path(n).relative_to(ROOT)) if Path(n).is_absolute() else n
            for n in parse_info(info)}
    missing = sorted(f for f in shipped if re.match(r"rtl/.*\.sv$", f) and f not in seen
                     and not f.endswith("_pkg.sv"))
    if missing:
        problems.append(f"no counts at all for {' '.join(missing)}")

    for problem in problems:
        print(f"coverage: {problem}")
    if args.units or args.no_top or args.merge_only:
        problems.append("partial run, so no verdict")
    short = line_percent < MINIMUM or branch_percent < MINIMUM
    if short:
        print(f"coverage: below {MINIMUM:.0f}% (lines {line_percent:.1f}%, "
              f"branches {branch_percent:.1f}%)")
    return 1 if short or problems else 0


if __name__ == "__main__":
    sys.exit(main())
