#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib.util
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw import ROOT, read_table, write_table  # noqa: E402

COPY = ["rtl", "dv", "Makefile", "tools", "syn"]
CI_UNITS = ROOT / "dv/mutants/ci_units.txt"
MAX_WAIVED = 2
BUILD_TIMEOUT_S = 0  # raised by --build-timeout on a loaded machine
CORES = len(os.sched_getaffinity(0))
TOP_BUILD = threading.Lock()  # one top harness build at a time
COPIES = None  # folder of every copy, set from --build

# The top harness of a copy is built through the compiler cache without a precompiled header. A
# cached header would name the files of the copy that made it, which may be gone or hold another
# fault. Without one, no compile reads a file of another copy, and a cached object is found only
# for the same preprocessed source and flags. The syntax check stands in for the header's build
# rule. Unit testbenches have no build, because the simulator compiles them on each run.
NO_PCH = "VK_PCH_I_FAST= VK_PCH_I_SLOW= CFG_CXXFLAGS_PCH=-fsyntax-only"


# COPIES
def make_tree(tree, revision=None):
    """Copy the working tree, or a committed revision of it, into tree."""
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    if revision:
        names = [name for name in COPY if (ROOT / name).exists()]
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", revision, *names],
                                 capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", str(tree)], input=archive.stdout, check=True)
        return
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name,
                            ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif source.exists():
            shutil.copy2(source, tree / name)


def find_line(lines, row):
    """Index of the row's line, or None unless exactly one line matches."""
    hits = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) > 1 and row["context"]:
        def above(index):
            for line in reversed(lines[:index]):
                if line.split("//", 1)[0].strip():
                    return line.strip()
            return ""
        hits = [index for index in hits if above(index) == row["context"]]
    return hits[0] if len(hits) == 1 else None


def locate(row, tree):
    """(file, lines, index) of the row's line: in its own file, or else in exactly one other
    RTL file of the file list, because a unit split moves lines without changing them."""
    found = []
    names = [row["file"]]
    file_list = tree / "rtl/sbm_top.f"
    if file_list.exists():
        names += [name.strip() for name in file_list.read_text().splitlines()
                  if name.strip().endswith(".sv") and name.strip() != row["file"]]
    for name in names:
        path = tree / name
        if not path.exists():
            continue
        lines = path.read_text().splitlines(keepends=True)
        index = find_line(lines, row)
        if index is not None:
            found.append((name, lines, index))
        if found and name == row["file"]:
            break
    return found[0] if len(found) == 1 else None


def apply(row, tree):
    """Write the fault into the copy; return the file it went into, or None."""
    place = locate(row, tree) if row["new"] != row["old"] else None
    if place is None:
        return None
    name, lines, index = place
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    (tree / name).write_text("".join(lines))
    return name


# TEST RUNS
def load_runner(tree, jobs):
    """The copy's own test runner, building inside the copy with the given job count."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{tree.name}",
                                                  tree / "dv/run_tests.py")
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    runner.VERILATOR_JOBS = str(jobs)
    return runner


def without_pch(command):
    """The build command with the precompiled header left out of its make call."""
    command = list(command)
    for index, word in enumerate(command):
        if word == "-MAKEFLAGS" and index + 1 < len(command):
            command[index + 1] = f"{command[index + 1]} {NO_PCH}".strip()
            return command
        if word.startswith("TB_MAKEFLAGS="):
            command[index] = f"{word} {NO_PCH}"
            return command
    return command + [f"TB_MAKEFLAGS={NO_PCH}"] if command[:1] == ["make"] else command


def foreign_paths(tree, folder):
    """Build outputs of a copy that name a path of another copy or of a build of the repository,
    as a check on the cache."""
    others = {str(COPIES or tree.parent).encode() + b"/", str(ROOT / "build").encode() + b"/"}
    own = str(tree).encode() + b"/"
    found = []
    for path in folder.rglob("*"):
        if path.suffix not in (".o", ".d", ".a") or not path.is_file():
            continue
        data = path.read_bytes()
        for other in others:
            start = data.find(other)
            while start != -1 and data.startswith(own, start):
                start = data.find(other, start + 1)
            if start != -1:
                found.append(path.name)
                break
    return found


def run_test(tree, test_name, jobs, reference=None, times=None):
    """Outcome per seed: {seed: 'pass' | 'fail' | 'timeout'}, or a string for a failed build.
    Against a reference, only the seeds that passed there run, up to the first that fails.
    Seconds of the build and of each seed go into times, where given."""
    times = {} if times is None else times
    runner = load_runner(tree, jobs)
    unit, unit_builds = runner.unit_tests([], regress=True)
    top, top_builds = runner.top_tests([], jobs)
    builds = {**unit_builds, **top_builds}
    tests = [test for test in unit + top if test.name == test_name]
    if not tests:
        return "no-test"
    key = tests[0].build_key
    if key is None:
        return run_seeds(runner, tests, reference, times)
    if builds.get(key) is None:
        return "build-error"
    (runner.BUILD / key).parent.mkdir(parents=True, exist_ok=True)
    limit = runner.TOP_BUILD_TIMEOUT_S if key == "top" else runner.UNIT_BUILD_TIMEOUT_S
    limit = max(limit, BUILD_TIMEOUT_S)
    command = without_pch(builds[key])
    start = time.monotonic()
    if key == "top":
        # The top harness of a faulty copy gets the low optimisation of the unit testbenches.
        command = [f"{word} {runner.UNIT_OPT} {runner.UNIT_CACHE}".strip()
                   if word.startswith("TB_MAKEFLAGS=") else word for word in command]
        with TOP_BUILD:
            status, output = runner.run_logged(command, runner.build_log(key), limit)
    else:
        status, output = runner.run_logged(command, runner.build_log(key), limit)
    times["build"] = time.monotonic() - start
    if status != 0:
        return "timeout" if "timeout after" in output else "build-error"
    leaks = foreign_paths(tree, runner.BUILD / key)
    if leaks:
        print(f"{tree.name}: {' '.join(leaks[:4])} name another copy", flush=True)
        return "build-error"
    return run_seeds(runner, tests, reference, times)


def run_seeds(runner, tests, reference, times):
    """Outcome per seed of tests whose build is done, as for run_test."""
    seeds = {}
    for test in tests:
        if reference is not None and reference.get(test.seed) != "pass":
            continue
        log = runner.LOGS / f"{test.name.replace('/', '_')}.{test.seed}.log"
        start = time.monotonic()
        if reference is not None and test.name.startswith("unit/"):
            status, output = run_to_first_error(runner, test, log)
        else:
            status, output = runner.run_logged(test.command, log, test.timeout)
        times[test.seed] = time.monotonic() - start
        if status == FIRST_ERROR:
            seeds[test.seed] = "fail"
            break
        if status == NO_COMPILE and "did not compile" in output:
            return "build-error"
        if status in (-1, SIM_TIMEOUT) and "timeout after" in output:
            seeds[test.seed] = "timeout"
        else:
            seeds[test.seed] = "pass" if runner.judge(test, status, output) is None else "fail"
        if reference is not None and seeds[test.seed] == "fail":
            break
    return seeds


# A unit testbench prints a line with ERROR for each failing check, after counting it, and ends
# with a nonzero error count, so the first such line decides a faulty copy's seed. The run is
# stopped there, because a fault that stalls the unit sends every later phase of the testbench
# to its drain limit, which under load outlasted the wall-clock limit of a run.
FIRST_ERROR = -2
ERROR_LINE = re.compile(r"\bERROR\b")

# Exit statuses of the unit simulation script for a bench that did not compile and for a run past
# its limit
NO_COMPILE = 2
SIM_TIMEOUT = 124


def run_to_first_error(runner, test, log):
    """(status, output) of a unit test on a faulty copy; the status is FIRST_ERROR where the run
    was stopped at its first failing check."""
    log.parent.mkdir(parents=True, exist_ok=True)

    # The run is killed at its first error, so its scratch files are kept in the copy's build
    # folder, which goes with the copy.
    scratch = runner.BUILD / "tmp"
    scratch.mkdir(parents=True, exist_ok=True)
    process = subprocess.Popen(test.command, cwd=runner.ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               env={**os.environ, "TMPDIR": str(scratch)})
    expired = threading.Event()

    def expire():
        expired.set()
        runner.stop_tree(process.pid)

    timer = threading.Timer(test.timeout, expire)
    timer.start()
    lines = []
    status = None
    try:
        for line in process.stdout:
            lines.append(line)
            if ERROR_LINE.search(line):
                runner.stop_tree(process.pid)
                status = FIRST_ERROR
                lines.append("stopped at the first failing check\n")
                break
        process.stdout.close()
        code = process.wait()
    finally:
        timer.cancel()
    output = "".join(lines)
    if status is None:
        status = code
        if expired.is_set():
            status, output = -1, output + f"\ntimeout after {test.timeout} s\n"
    log.write_text(" ".join(test.command) + "\n" + output)
    return status, output


class ReusedBaseline:
    """Seeds of a unit test on the unchanged tree, found one at a time as the faulty copies ask
    for them. Most faults are caught on the first seed, so the later seeds of a baseline run only
    for a fault that the first one misses. The first seed ran in the earlier make test whose logs
    are in the folder reuse, and its outcome there is taken where it names the same sources."""

    def __init__(self, test_name, jobs, reuse):
        self.name = test_name
        self.runner = load_runner(ROOT, jobs)
        self.runner.BUILD = reuse
        self.runner.LOGS = reuse / "logs" / "mutant_baseline"
        unit, _ = self.runner.unit_tests([], regress=True)
        self.tests = {test.seed: test for test in unit if test.name == test_name}
        self.known = {}
        self.locks = {seed: threading.Lock() for seed in self.tests}
        results = reuse / "logs" / "results.json"
        self.recorded = json.loads(results.read_text()) if results.exists() else {}

    @staticmethod
    def usable(test_name):
        return test_name.startswith("unit/")

    def get(self, seed):
        if seed not in self.locks:
            return None
        with self.locks[seed]:
            if seed not in self.known:
                test = self.tests[seed]
                entry = self.recorded.get(test.label)
                stamp = self.runner.sources_stamp(test)
                if isinstance(entry, dict) and stamp and entry.get("sources") == stamp:
                    self.known[seed] = entry["outcome"]
                    source = "recorded by make test"
                else:
                    times = {}
                    self.known[seed] = run_seeds(self.runner, [test], None, times)[seed]
                    source = f"took {seconds(times)}"
                print(f"baseline {self.name:22} seed {seed} {self.known[seed]} ({source})",
                      flush=True)
            return self.known[seed]

    def __iter__(self):
        return iter(dict(self.known))

    def __getitem__(self, seed):
        return self.known[seed]

    def values(self):
        return list(self.known.values())


def baseline(build, test_name, jobs, revision):
    """Seeds of the test on the unchanged RTL, built in a copy of its own and cached per test and
    commit."""
    cache = build / "baseline" / (revision or "tree") / f"{test_name.replace('/', '_')}.json"
    if cache.exists():
        return json.loads(cache.read_text())
    tree = build / "baseline" / test_name.replace("/", "_")
    make_tree(tree, revision)
    times = {}
    seeds = run_test(tree, test_name, jobs, times=times)
    print(f"baseline {test_name:22} took {seconds(times)}", flush=True)
    shutil.rmtree(tree, ignore_errors=True)
    cache.parent.mkdir(parents=True, exist_ok=True)
    cache.write_text(json.dumps(seeds))
    return seeds


# A seed that passes on the unchanged RTL and fails with the fault kills it, the testbench's
# cycle watchdog included. A build error or a wall-clock time-out is no kill.
def judge(reference, seeds):
    if isinstance(seeds, str):
        return seeds
    if isinstance(reference, str) or "pass" not in reference.values():
        return "no-baseline"
    if any(reference[seed] == "pass" and seeds.get(seed) == "fail" for seed in reference):
        return "killed"
    if any(reference[seed] == "pass" and seeds.get(seed) == "timeout" for seed in reference):
        return "timeout"
    return "survived"


def seconds(times):
    """Build and seed times as text."""
    return ", ".join(f"{'build' if name == 'build' else 'seed ' + name} {value:.1f} s"
                     for name, value in times.items())


def run_row(row, build, jobs, keep, revision, reference, times):
    tree = build / row["id"]
    make_tree(tree, revision)
    placed = apply(row, tree)
    if placed is None:
        shutil.rmtree(tree, ignore_errors=True)
        return "line-gone"
    if placed != row["file"]:
        print(f"{row['id']} line moved to {placed}", flush=True)
    seeds = run_test(tree, row["test"], jobs, reference, times)
    if not keep:
        shutil.rmtree(tree, ignore_errors=True)
    return seeds


# CI takes a kill, or a survivor noted as proved equivalent ("equivalent: proof") or waived
# ("waived: reason") in the note column.
def accepted(row):
    return row["status"] == "killed" or (
        row["status"] == "survived" and row["note"].startswith(("waived:", "equivalent:")))


def main():
    parser = argparse.ArgumentParser(
        description="Run each mutant of the table on a copy of the tree against its test.")
    parser.add_argument("--all", action="store_true", help="run every row, not only CI units")
    parser.add_argument("--id", nargs="*", help="run only these rows")
    parser.add_argument("--record", action="store_true", help="write the outcomes into the table")
    parser.add_argument("--build", default="build/mutants", help="folder for the copies")
    parser.add_argument("--jobs", type=int, default=1, help="Verilator jobs per build")
    parser.add_argument("--parallel", type=int, default=CORES, help="mutants run at once")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's copy")
    parser.add_argument("--revision", help="copy this commit instead of the working tree")
    parser.add_argument("--build-timeout", type=int, default=0, help="seconds a build may take")
    parser.add_argument("--reuse", metavar="DIR",
                        help="take the first seeds of the unit test baselines from an earlier "
                        "make test in DIR, where its sources are unchanged")
    parser.add_argument("--test", help="run the selected rows against this test instead of "
                        "their own, to time another test (never recorded)")
    args = parser.parse_args()

    global BUILD_TIMEOUT_S, COPIES
    BUILD_TIMEOUT_S = args.build_timeout
    build = (ROOT / args.build).resolve()
    COPIES = build
    ci_units = set()
    if CI_UNITS.exists():
        ci_units = {line.split("#", 1)[0].strip() for line in CI_UNITS.read_text().splitlines()}
    rows = read_table()
    if not rows:
        print("mutants: the table is empty")
        return 1
    waived = [row["id"] for row in rows if row["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED}")
        return 1

    selected = [row for row in rows
                if (not args.id or row["id"] in args.id)
                and (args.all or args.id or row["test"] in ci_units)]
    if not selected:
        print("mutants: no rows selected (check dv/mutants/ci_units.txt)")
        return 1
    if args.revision:
        args.revision = subprocess.run(["git", "-C", str(ROOT), "rev-parse", args.revision],
                                       capture_output=True, text=True, check=True).stdout.strip()
    else:
        shutil.rmtree(build / "baseline" / "tree", ignore_errors=True)
    if args.test:
        if args.record:
            print("mutants: --test and --record exclude each other")
            return 1
        for row in selected:
            row["test"] = args.test

    # Paths are hashed relative to the repository, as in make test, so that each copy finds the
    # objects of the unit build of make test, or of its baseline, that its fault leaves unchanged.
    runner = load_runner(ROOT, args.jobs)
    os.environ.setdefault("CCACHE_DIR", str(build / "ccache"))
    os.environ["CCACHE_BASEDIR"] = str(ROOT)
    os.environ.update(runner.CCACHE_SETTINGS)
    cache_start = runner.cache_counts()

    # BASELINES AND MUTANTS
    # The rows of a test start as soon as its baseline is known, so no core waits for the slowest
    # baseline.
    references = {}
    times = {row["id"]: {} for row in selected}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        # A unit test's baseline runs on the tree itself, which is what the copies are made from
        # unless a revision is given.
        reuse = (ROOT / args.reuse).resolve() if args.reuse else build / "baseline"
        pending = {}
        for name in sorted({row["test"] for row in selected}):
            if not args.revision and ReusedBaseline.usable(name):
                references[name] = ReusedBaseline(name, args.jobs, reuse)
                for row in selected:
                    if row["test"] == name:
                        pending[pool.submit(run_row, row, build, args.jobs, args.keep,
                                            args.revision, references[name],
                                            times[row["id"]])] = row
            else:
                pending[pool.submit(baseline, build, name, args.jobs, args.revision)] = name
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = pending.pop(future)
                if isinstance(item, str):
                    references[item] = future.result()
                    print(f"baseline {item:22} {references[item]}", flush=True)
                    for row in selected:
                        if row["test"] != item:
                            continue
                        if isinstance(references[item], str):
                            row["status"] = judge(references[item], None)
                            print(f"{row['id']} {row['unit']:12} {row['test']:18} {row['status']}",
                                  flush=True)
                            continue
                        pending[pool.submit(run_row, row, build, args.jobs, args.keep,
                                            args.revision, references[item],
                                            times[row["id"]])] = row
                    continue
                row = item
                seeds = future.result()
                row["status"] = judge(references[row["test"]], seeds)
                detail = "" if isinstance(seeds, str) else " ".join(
                    f"{seed}:{outcome}" for seed, outcome in sorted(seeds.items()))
                print(f"{row['id']} {row['unit']:12} {row['test']:18} {row['status']:11} "
                      f"{detail} ({seconds(times[row['id']])})", flush=True)

    # SUMMARY
    failed = [row for row in selected if not accepted(row)]
    for row in failed:
        print(f"mutants: {row['id']} {row['status']} ({row['file']}: {row['old']})")
    if cache_start:
        hits, misses = (now - then for now, then in zip(runner.cache_counts(), cache_start))
        print(f"mutants: compiler cache {hits} hits, {misses} misses")
    if args.record:
        write_table(rows)
    killed = sum(row["status"] == "killed" for row in selected)
    print(f"mutants: {len(selected)} run, {killed} killed, {len(selected) - killed - len(failed)} "
          f"waived, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
