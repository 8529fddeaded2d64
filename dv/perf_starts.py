#!/usr/bin/env python3
import argparse
import re
import statistics
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SEEDS = list(range(1, 65)) + [88498]
STARTS = 16
BUSY_TARGET = 85.0
COLUMNS_TARGET = 1.7

START = re.compile(r"traffic starts (-?\d+) cycles after the cycle that holds T0")
BUSY = re.compile(r"target 1, streaming reads: ([\d.]+)% of DFI data phases busy")
COLUMNS = re.compile(r"pc\d: ([\d.]+) column commands per cycle over")
MISSES = re.compile(r"target 1 missed|column commands per cycle, required at least 1.7")


def run(entries, list_path, args):
    if args.resume:
        entries = [entry for entry in entries if not figures(args.build / "logs" / log_name(entry))]
    list_path.write_text("".join(f"perf_stream {entry}\n" for entry in entries))
    command = [sys.executable, str(ROOT / "dv/run_tests.py"), "--tests", str(list_path), "--only", "perf_stream",
               "--jobs", str(args.jobs), "--build", str(args.build)]
    with open(args.build / "perf_starts.runs.log", "a") as output:
        subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT)


def log_name(entry):
    return ".".join(["perf_stream", *(part.lstrip("+") for part in entry.split())]) + ".log"


def figures(log):
    """(k, busy, lower column rate, other errors) of one run, or None where a figure is missing."""
    text = log.read_text(errors="replace") if log.exists() else ""
    start, busy, columns = START.search(text), BUSY.search(text), COLUMNS.findall(text)
    if not (start and busy and len(columns) == 2 and re.search(r"^TEST ", text, re.MULTILINE)):
        return None
    errors = [line for line in text.splitlines() if line.startswith("ERROR") and not MISSES.search(line)]
    return int(start.group(1)), float(busy.group(1)), min(map(float, columns)), errors


def spread(values, digits):
    return " ".join(f"{value:7.{digits}f}" for value in (min(values), statistics.median(values), max(values)))


def main():
    parser = argparse.ArgumentParser(description="Target 1 over seeds and start cycles.")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", type=Path, default=ROOT / "build/perf-starts")
    parser.add_argument("--report-only", action="store_true", help="read the logs of an earlier sweep")
    parser.add_argument("--resume", action="store_true", help="keep the runs of an earlier sweep that gave figures")
    args = parser.parse_args()
    args.build = args.build.resolve()
    logs = args.build / "logs"
    args.build.mkdir(parents=True, exist_ok=True)

    # The default start of a seed is its earliest k, which depends on where init() polls STATUS, and
    # its other 15 starts follow it. They run start by start, so that a sweep cut short still covers
    # every seed.
    if not args.report_only:
        run([str(seed) for seed in SEEDS], args.build / "starts_default.txt", args)
    default = {seed: figures(logs / log_name(str(seed))) for seed in SEEDS}
    entries = {seed: [str(seed)] for seed in SEEDS}
    for offset in range(1, STARTS):
        for seed in SEEDS:
            if default[seed]:
                entries[seed].append(f"{seed} +start_k={default[seed][0] + offset}")
    if not args.report_only:
        run([entries[seed][offset] for offset in range(1, STARTS) for seed in SEEDS if default[seed]],
            args.build / "starts_later.txt", args)

    # TABLE
    print("perf_stream, first AR handshake in the 16 cycles from the default start, k counted from T0")
    print("seed   busy % low/median/high   columns low/median/high  <85%  <1.7  default k, busy, columns")
    runs, missing, broken = [], [], []
    for seed in SEEDS:
        results = []
        for entry in entries[seed]:
            log = logs / log_name(entry)
            result = figures(log)
            wanted = int(entry.split("=")[1]) if "=" in entry else None
            if not log.exists():
                missing.append(entry)
            elif result is None or result[3] or wanted not in (None, result[0]):
                broken.append(entry)
            else:
                results.append(result)
        if not results:
            continue
        busy = [result[1] for result in results]
        columns = [result[2] for result in results]
        runs += list(zip(busy, columns))
        base = default[seed]
        print(f"{seed:<6} {spread(busy, 2)}  {spread(columns, 3)}  {sum(b < BUSY_TARGET for b in busy):4d}  "
              f"{sum(c < COLUMNS_TARGET for c in columns):4d}  {base[0]}, {base[1]:.2f}%, {base[2]:.3f}"
              + ("" if len(results) == STARTS else f"  ({len(results)} starts)"))
    busy = [pair[0] for pair in runs]
    columns = [pair[1] for pair in runs]
    if runs:
        print(f"all    {spread(busy, 2)}  {spread(columns, 3)}  {sum(b < BUSY_TARGET for b in busy):4d}  "
              f"{sum(c < COLUMNS_TARGET for c in columns):4d}  over {len(runs)} runs")
    for entry in broken:
        print(f"no figures, wrong start or another error: perf_stream {entry}, log {logs / log_name(entry)}")
    if missing:
        print(f"{len(missing)} runs not run")
    missed = sum(b < BUSY_TARGET for b in busy) + sum(c < COLUMNS_TARGET for c in columns)
    return 1 if broken or missing or missed or len(runs) != len(SEEDS) * STARTS else 0

if __name__ == "__main__":
    sys.exit(main())
