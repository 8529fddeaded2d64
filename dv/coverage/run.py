#!/usr/bin/env python3
import argparse
import fnmatch
import importlib.util
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
SOURCES = ["rtl", "dv/tb", "dv/ref", "dv/tests", "dv/unit", "dv/coverage"]
BUILT_FROM = {".sv", ".svh", ".v", ".f", ".vlt", ".cpp", ".h", ".mk"}
MINIMUM = 90.0


def load_runner(build):
    """The test runner, pointed at the builds of a coverage run."""
    spec = importlib.util.spec_from_file_location("run_tests", ROOT / "dv/run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    runner.BUILD = build
    runner.LOGS = build / "logs"
    return runner


def read_exclusions():
    """(glob or cover:POINT, reason) pairs; a line without a reason is refused."""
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


def relative(name):
    path = Path(name)
    return str(path.relative_to(ROOT)) if path.is_absolute() else name


def newest_source():
    files = [path for folder in SOURCES for path in (ROOT / folder).rglob("*")
             if path.is_file() and path.suffix in BUILT_FROM]
    return max(files, key=lambda path: path.stat().st_mtime)


# LINES AND BRANCHES
def parse_info(path):
    """{file: [lines found, lines hit, branches found, branches hit]} from an lcov file."""
    figures = {}
    name = None
    for raw in path.read_text().splitlines():
        if raw.startswith("SF:"):
            name = relative(raw[3:])
            figures.setdefault(name, [0, 0, 0, 0])
        elif raw.startswith("DA:") and name:
            figures[name][0] += 1
            figures[name][1] += int(raw.split(",")[1]) > 0
        elif raw.startswith("BRDA:") and name:
            figures[name][2] += 1
            figures[name][3] += raw.split(",")[3] not in ("-", "0")
        elif raw == "end_of_record":
            name = None
    return figures


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def report_lines(info, rules, shipped):
    problems = []
    figures = parse_info(info)
    totals = [0, 0, 0, 0]
    print(f"{'file':32} {'lines':>16} {'branches':>16}")
    for name in sorted(shipped):
        reason = next((why for glob, why in rules if fnmatch.fnmatch(name, glob)), None)
        if reason:
            print(f"{name:32} excluded")
            continue
        # Every shipped file is compiled into the top-level harness, so a file missing here
        # holds no statement (a package of types, say).
        if name not in figures:
            print(f"{name:32} no coverage points")
            continue
        figure = figures[name]
        totals = [a + b for a, b in zip(totals, figure)]
        line_percent = percent(figure[1], figure[0])
        branch_percent = percent(figure[3], figure[2])
        low = " low" if min(line_percent, branch_percent) < MINIMUM else ""
        print(f"{name:32} {line_percent:6.1f}% {figure[1]:>4}/{figure[0]:<4} "
              f"{branch_percent:6.1f}% {figure[3]:>4}/{figure[2]:<4}{low}")
    line_percent = percent(totals[1], totals[0])
    branch_percent = percent(totals[3], totals[2])
    print(f"{'total':32} {line_percent:6.1f}% {totals[1]:>5}/{totals[0]:<5}"
          f"{branch_percent:6.1f}% {totals[3]:>5}/{totals[2]:<5}")
    for glob, why in rules:
        if not glob.startswith("cover:"):
            print(f"excluded {glob}: {why}")
    if line_percent < MINIMUM or branch_percent < MINIMUM:
        problems.append(f"below {MINIMUM:.0f}% (lines {line_percent:.1f}%, "
                        f"branches {branch_percent:.1f}%)")
    return problems


# TEST-PLAN COVER POINTS
def report_points(files, binary):
    problems = []
    totals = {}
    names = None
    for path in files:
        counts = {}
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) != 3 or fields[0] != "cover" or not fields[2].isdigit():
                problems.append(f"{path.name}: bad line '{line}'")
                continue
            counts[fields[1]] = int(fields[2])
        if names is None:
            names = set(counts)
        elif set(counts) != names:
            problems.append(f"{path.name} lists other points than {files[0].name}")
        for name, count in counts.items():
            totals[name] = totals.get(name, 0) + count

    expected = set()
    if (ROOT / binary).is_file():
        listed = subprocess.run([str(ROOT / binary), "+cover_list"], stdout=subprocess.PIPE,
                                text=True, cwd=ROOT)
        expected = set(listed.stdout.split()) if listed.returncode == 0 else set()
    if not expected:
        problems.append(f"no point list from {relative(str(binary))} +cover_list")
    for name in sorted(expected - set(totals)):
        problems.append(f"cover point {name} is in no cover file")
    never = sorted(name for name, count in totals.items() if count == 0)
    print(f"cover points: {len(totals) - len(never)} of {len(totals)} hit over {len(files)} runs")
    excluded = {rule[len("cover:"):]: why for rule, why in read_exclusions() if rule.startswith("cover:")}
    for name in never:
        if name in excluded:
            print(f"cover point {name} excluded: {excluded[name]}")
        else:
            problems.append(f"cover point {name} never hit")
    return problems


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage of the RTL and the test plan's cover points, over the "
        "counts that the tests wrote with dv/run_tests.py --coverage.")
    parser.add_argument("--build", default="build/cov", help="folder that holds data/")
    parser.add_argument("--jobs", type=int, help="passed to dv/run_tests.py")
    parser.add_argument("--binary", help="top-level harness that lists the cover points")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    data = build / "data"
    runner = load_runner(build)

    # RUNS
    # Counts that make test left are used as they are, so the tests run once in CI.
    if not list(data.glob("*.dat")):
        jobs = ["--jobs", str(args.jobs)] if args.jobs else []
        subprocess.run([sys.executable, str(ROOT / "dv/run_tests.py"), *jobs,
                        "--coverage", str(build)], cwd=ROOT)
    # Only the top-level harness is built with counters.
    top, _ = runner.top_tests([])
    problems = []
    counts = []
    covers = []
    for test in top:
        stem = test.log_name
        target = data / f"{stem}.dat"
        if target.exists():
            counts.append(target)
        else:
            problems.append(f"{test.label} wrote no counts")
        cover = data / f"{stem}.cover"
        if cover.exists():
            covers.append(cover)
        else:
            problems.append(f"{test.label} wrote no cover file")
    if not counts:
        print("coverage: no counts found")
        return 1
    source = newest_source()
    oldest = min(counts, key=lambda path: path.stat().st_mtime)
    if source.stat().st_mtime > oldest.stat().st_mtime:
        problems.append(f"{relative(str(source))} changed after {oldest.name} was written")

    # MERGE
    merged = build / "merged.dat"
    info = build / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, counts)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    # FIGURES
    shipped = {line.strip() for line in (ROOT / "rtl/sbm_top.f").read_text().splitlines()
               if line.strip().endswith(".sv")}
    print(f"{len(counts)} runs merged")
    problems += report_lines(info, read_exclusions(), shipped)
    if top:
        problems += report_points(covers, Path(args.binary or top[0].command[0]))

    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
