#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from draw import ROOT, read_table  # noqa: E402
from run import apply, make_tree  # noqa: E402

HERE = Path(__file__).resolve().parent


def main():
    parser = argparse.ArgumentParser(
        description="Prove a surviving mutant equal to the RTL of its unit.")
    parser.add_argument("id", help="row of the mutant table")
    parser.add_argument("--method", choices=["eqy", "netlist"], default="eqy",
                        help="eqy on the two RTL copies, or the faulty copy synthesized and its "
                             "netlist checked against the unchanged RTL")
    parser.add_argument("--module", help="module to compare (netlist method), by default the "
                                         "file's own module")
    parser.add_argument("--build", default="build/mutants/eqy", help="folder for the copies")
    parser.add_argument("--revision", help="copy this commit instead of the working tree")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table()}
    row = rows.get(args.id)
    if row is None:
        print(f"prove: no row {args.id}")
        return 1
    script = HERE / f"{Path(row['file']).stem}.eqy"
    if args.method == "eqy" and not script.exists():
        print(f"prove: no equivalence script {script.relative_to(ROOT)}")
        return 1

    # GOLD AND GATE COPIES
    folder = (ROOT / args.build / args.id).resolve()
    shutil.rmtree(folder, ignore_errors=True)
    make_tree(folder / "gold", args.revision)
    make_tree(folder / "gate", args.revision)
    if apply(row, folder / "gate") is None:
        print(f"prove: {args.id} line gone")
        return 1

    # Any exit but 0, an undecided partition or an exhausted budget included, is no proof.
    if args.method == "eqy":
        result = subprocess.run(["eqy", "-f", str(script), "-d", "work"], cwd=folder)
    else:
        module = args.module or Path(row["file"]).stem
        result = subprocess.run(["sh", "tools/mutant_equiv.sh", module, str(folder / "gold"),
                                 str(folder / "gate"), str(folder / "netlist")], cwd=ROOT)
    print(f"prove: {args.id} {'equivalent' if result.returncode == 0 else 'not proved'}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
