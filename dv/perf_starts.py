#!/usr/bin/env python3
import argparse
import math
import re
import statistics
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "interface.rst"
SEEDS = list(range(1, 65)) + [88498]
STARTS = 24
CK_PER_CYCLE = 4  # DFI phases per controller cycle
BUSY_TARGET = 85.0
COLUMNS_TARGET = 1.7

# Starts at which target 1 was found missed outside the spread, as (seed, k)
CASES = [(11, 88), (85741, 149), (52, 71), (24577, 1435), (33, 1325)]

START = re.compile(r"traffic starts (-?\d+) cycles after the cycle that holds T0")
BUSY = re.compile(r"target 1, streaming reads: ([\d.]+)% of DFI data phases busy")
COLUMNS = re.compile(r"pc\d: ([\d.]+) column commands per cycle over")
MISSES = re.compile(r"target 1 missed|column commands per cycle, required at least 1.7")


def refresh_interval():
    """tREFI in CK from the default timing set of the interface specification."""
    text = SPEC.read_text()
    section = text.split("\nDefault timing set\n", 1)[-1]
    match = re.search(r"^\d+\s+tREFI\s+(\d+)\s", section, re.MULTILINE)
    if "\nDefault timing set\n" not in text or not match:
        sys.exit(f"no tREFI in the default timing set of {SPEC}")
    return int(match.group(1))


def spread_starts(first, last, count):
    """count starts from first to last, both included, as evenly spaced as whole cycles allow."""
    if count < 2 or last <= first:
        return [first]
    return sorted({first + (i * (last - first) + (count - 1) // 2) // (count - 1) for i in range(count)})


def run(entries, list_path, args):
    if args.resume:
        entries = [entry for entry in entries if not figures(args.build / "logs" / log_name(entry))]
    if not entries:
        return
    list_path.write_text("".join(f"perf_stream {entry}\n" for entry in entries))
    command = [sys.executable, str(ROOT / "dv/run_tests.py"), "--tests", str(list_path), "--only", "perf_stream",
               "--jobs", str(args.jobs), "--build", str(args.build)]
    with open(args.build / "perf_starts.runs.log", "a") as output:
        subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT)


def log_name(entry):
    return ".".join(["perf_stream", *(part.lstrip("+") for part in entry.split())]) + ".log"


def figures(log):
    """(k, earliest k, busy, lower column rate, other errors) of one run, or None where a figure is missing."""
    text = log.read_text(errors="replace") if log.exists() else ""
    start, busy, columns = START.search(text), BUSY.search(text), COLUMNS.findall(text)
    earliest = re.search(r"earliest start k = (-?\d+)", text)
    if not (start and earliest and busy and len(columns) == 2 and re.search(r"^TEST ", text, re.MULTILINE)):
        return None
    errors = [line for line in text.splitlines() if line.startswith("ERROR") and not MISSES.search(line)]
    return int(start.group(1)), int(earliest.group(1)), float(busy.group(1)), min(map(float, columns)), errors


def spread(values, digits):
    return " ".join(f"{value:7.{digits}f}" for value in (min(values), statistics.median(values), max(values)))


def summary(name, results):
    busy = [result[2] for result in results]
    columns = [result[3] for result in results]
    low_busy = sum(value < BUSY_TARGET for value in busy)
    low_columns = sum(value < COLUMNS_TARGET for value in columns)
    return (f"{name:<6} {spread(busy, 2)}  {spread(columns, 3)}  {low_busy:4d}  {low_columns:4d}  {len(results):4d}",
            low_busy, low_columns)


def main():
    parser = argparse.ArgumentParser(description="Target 1 over seeds and start cycles across a refresh round.")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", type=Path, default=ROOT / "build/perf-starts")
    parser.add_argument("--starts", type=int, default=STARTS, help="evenly spaced starts per seed")
    parser.add_argument("--seeds", help="comma-separated seeds, for a partial sweep (default: every seed of "
                        "target 1 and the listed cases)")
    parser.add_argument("--report-only", action="store_true", help="read the logs of an earlier sweep")
    parser.add_argument("--resume", action="store_true", help="keep the runs of an earlier sweep that gave figures")
    args = parser.parse_args()
    args.build = args.build.resolve()
    logs = args.build / "logs"
    args.build.mkdir(parents=True, exist_ok=True)

    chosen = set(map(int, args.seeds.split(","))) if args.seeds else set(SEEDS) | {seed for seed, _ in CASES}
    unknown = chosen - set(SEEDS) - {seed for seed, _ in CASES}
    if unknown:
        sys.exit(f"--seeds: {sorted(unknown)} neither a seed of target 1 nor of a listed case")
    seeds = [seed for seed in SEEDS if seed in chosen]
    cases = [(seed, k) for seed, k in CASES if seed in chosen]

    # STARTS
    # The starts run from a seed's earliest k, which depends on where init() polls STATUS, to one
    # round of per-bank refreshes and one interval more. An earliest k inside the first interval so
    # still leaves a whole round. The default run gives the earliest k and is the first start. Later
    # starts run start by start, so that a sweep cut short still covers every seed.
    refi = refresh_interval()
    last_k = math.ceil((refi + (refi >> 4)) / CK_PER_CYCLE)
    if not args.report_only:
        run([str(seed) for seed in seeds] + [f"{seed} +start_k={k}" for seed, k in cases],
            args.build / "starts_first.txt", args)
    default = {seed: figures(logs / log_name(str(seed))) for seed in seeds}
    planned = {seed: spread_starts(default[seed][1], last_k, args.starts) if default[seed] else [] for seed in seeds}
    entries = {seed: [str(seed)] for seed in seeds}
    for index in range(1, args.starts):
        for seed in seeds:
            if index < len(planned[seed]):
                entries[seed].append(f"{seed} +start_k={planned[seed][index]}")
    # A case that falls on a start of the spread is counted once, in the spread
    cases = [(seed, k) for seed, k in cases if k not in planned.get(seed, [])]
    if not args.report_only:
        run([entries[seed][index] for index in range(1, args.starts) for seed in seeds if index < len(entries[seed])],
            args.build / "starts_later.txt", args)

    # RESULTS
    missing, broken = [], []

    def collect(entry):
        log = logs / log_name(entry)
        result = figures(log)
        wanted = int(entry.split("=")[1]) if "=" in entry else result and result[1]
        if not log.exists():
            missing.append(entry)
        elif result is None or result[4] or wanted != result[0]:
            broken.append(entry)
        else:
            return result
        return None

    spread_runs = {seed: [r for r in map(collect, entries[seed]) if r] for seed in seeds}
    case_runs = {case: collect(f"{case[0]} +start_k={case[1]}") for case in cases}

    print(f"perf_stream, first AR handshake k cycles after the cycle that holds T0. Each seed runs at {args.starts} "
          f"evenly spaced starts from its earliest k to k = {last_k} (tREFI/4 + I/4 cycles, tREFI {refi} CK of the "
          f"default timing set), and the listed cases run beside them.")
    print("seed   busy % low/median/high   columns low/median/high  <85%  <1.7  runs  starts")
    rows = sorted(set(seeds) | {seed for seed, _ in cases}, key=lambda seed: (seed not in SEEDS, seed))
    for seed in rows:
        results = spread_runs.get(seed, []) + [case_runs[case] for case in cases if case[0] == seed and case_runs[case]]
        if not results:
            continue
        starts = [f"k {planned[seed][0]} to {planned[seed][-1]} ({len(planned[seed])})"] if planned.get(seed) else []
        starts += [f"k {k} (case)" for case_seed, k in cases if case_seed == seed]
        print(f"{summary(seed, results)[0]}  {', '.join(starts)}")

    all_spread = [result for seed in seeds for result in spread_runs[seed]]
    all_runs = all_spread + [result for result in case_runs.values() if result]
    print()
    print("over    busy % low/median/high   columns low/median/high  <85%  <1.7  runs")
    for name, results in (("spread", all_spread), ("all", all_runs)):
        if results:
            line, low_busy, low_columns = summary(name, results)
            print(f"{line}  ({100 * low_busy / len(results):.1f}% below 85%, "
                  f"{100 * low_columns / len(results):.1f}% below 1.7)")
    if all_spread:
        firsts = [planned[seed][0] for seed in seeds if planned[seed]]
        print(f"spread starts: {args.starts} per seed over {len(firsts)} seeds, from the earliest k of each seed "
              f"({min(firsts)} to {max(firsts)}) to k = {last_k}")
    for (seed, k), result in case_runs.items():
        if result:
            print(f"case seed {seed} k = {k}: {result[2]:.2f}% busy, {result[3]:.3f} columns")

    for entry in broken:
        print(f"no figures, wrong start or another error: perf_stream {entry}, log {logs / log_name(entry)}")
    for entry in missing:
        print(f"not run: perf_stream {entry}")
    for seed in seeds:
        if not planned[seed]:
            print(f"no later starts of seed {seed}, because its default run gave no earliest k")
    expected = sum(len(planned[seed]) or args.starts for seed in seeds) + len(cases)
    missed = any(result[2] < BUSY_TARGET or result[3] < COLUMNS_TARGET for result in all_runs)
    if broken or missing or len(all_runs) != expected:
        print(f"FAILED: {len(all_runs)} of {expected} runs gave figures")
        return 1
    print(f"{len(all_runs)} runs, target 1 {'missed' if missed else 'met'}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
