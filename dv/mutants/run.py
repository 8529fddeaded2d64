#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its catching test.

A mutant is killed when its test fails, the testbench's cycle watchdog included. A build error
or a wall-clock time-out is no kill. Only units named in dv/mutants/ci_units.txt are run by
default; every mutant that runs must be killed, else the run fails.
"""
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import ROOT, read_table, write_table  # noqa: E402

COPY = ["rtl", "dv", "Makefile", "tools", "formal"]
BUILD_ERROR = 2
WALL_LIMIT = 600


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    hits = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        return False
    indent = lines[hits[0]][: len(lines[hits[0]]) - len(lines[hits[0]].lstrip())]
    lines[hits[0]] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(row):
    tree = ROOT / "build/mutants" / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, tree / name)
    if not apply(row, tree):
        return "line-gone"
    try:
        result = subprocess.run([sys.executable, "dv/run_tests.py", "--only", row["test"]],
                                cwd=tree, capture_output=True, text=True, timeout=WALL_LIMIT)
    except subprocess.TimeoutExpired:
        return "timeout"
    if result.returncode == BUILD_ERROR:
        return "build-error"
    return "killed" if result.returncode else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="run every row, not only CI units")
    parser.add_argument("--id", nargs="*", help="run only these rows")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the table")
    args = parser.parse_args()

    ci_file = ROOT / "dv/mutants/ci_units.txt"
    ci_units = set(ci_file.read_text().split()) if ci_file.exists() else set()
    rows = read_table()
    if not rows:
        print("mutants: table is empty")
        return 1
    failed = 0
    ran = 0
    for row in rows:
        if args.id and row["id"] not in args.id:
            continue
        if not (args.all or args.id or row["unit"] in ci_units):
            continue
        row["status"] = run(row)
        ran += 1
        failed += row["status"] != "killed"
        print(f"{row['id']} {row['unit']:12} {row['test']:24} {row['status']}", flush=True)
    if args.record:
        write_table(rows)
    print(f"mutants: {ran - failed} passed, {failed} failed")
    return 1 if failed or not ran else 0


if __name__ == "__main__":
    sys.exit(main())
