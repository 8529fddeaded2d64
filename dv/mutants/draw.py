#!/usr/bin/env python3
import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
FILE_LIST = ROOT / "rtl/sbm_top.f"
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py applies to a copy",
    "# of the RTL, never to the product, and runs against the named test. A row is found by its",
    "# old text, and by the line before it (context) where the old text occurs more than once.",
]
COLUMNS = ["id", "unit", "file", "kind", "operator", "old", "new", "context", "test", "status",
           "note"]
DEFAULT_COUNT = 30

# CATCHING TESTS
# Unit testbench of the unit the file is in, or a top-level test for files without one
FILE_TESTS = {
    "rtl/sbm_addr_map.sv": "unit/axi_port",
    "rtl/sbm_axi_port.sv": "unit/axi_port",
    "rtl/sbm_axi_port_read.sv": "unit/axi_port",
    "rtl/sbm_axi_port_split.sv": "unit/axi_port",
    "rtl/sbm_port_arb.sv": "unit/port_arb",
    "rtl/sbm_read_return.sv": "unit/read_return",
    "rtl/sbm_read_return_pc.sv": "unit/read_return",
    "rtl/sbm_regfile_2w2r.sv": "unit/read_return",
    "rtl/sbm_reorder_cam.sv": "unit/reorder_cam",
    "rtl/sbm_read_queue.sv": "unit/queues",
    "rtl/sbm_write_queue.sv": "unit/queues",
    "rtl/sbm_write_queue_rmw.sv": "unit/rmw_queues",
    "rtl/sbm_ram_1r1w.sv": "unit/queues",
    "rtl/sbm_page_policy.sv": "unit/page_policy",
    "rtl/sbm_scheduler.sv": "unit/pc",
    "rtl/sbm_sched_batch.sv": "unit/pc",
    "rtl/sbm_sched_col_pick.sv": "unit/pc",
    "rtl/sbm_sched_held.sv": "unit/pc",
    "rtl/sbm_sched_issue_pipe.sv": "unit/pc",
    "rtl/sbm_sched_issue_decode.sv": "unit/pc",
    "rtl/sbm_pc.sv": "unit/pc",
    "rtl/sbm_bank_timing.sv": "unit/bank_timing",
    "rtl/sbm_refresh.sv": "unit/refresh",
    "rtl/sbm_rh_tracker.sv": "unit/rh_tracker",
    "rtl/sbm_init_power.sv": "unit/init_power",
    "rtl/sbm_dfi_mux.sv": "unit/init_power",
    "rtl/sbm_regs.sv": "unit/regs",
    "rtl/sbm_ecc_regs.sv": "unit/regs",
    "rtl/sbm_rh_regs.sv": "unit/regs",
    "rtl/sbm_ecc_encode.sv": "unit/ecc",
    "rtl/sbm_ecc_decode.sv": "unit/ecc",
    "rtl/sbm_ecc_wrdata.sv": "unit/ecc_wrdata",
    "rtl/sbm_rmw_buffer.sv": "unit/rmw_buffer",
    "rtl/sbm_scrub.sv": "unit/scrub",
    "rtl/sbm_counters.sv": "unit/regs",
    "rtl/sbm_top.sv": "random_mix",
    "rtl/sbm_rst_sync.sv": "reset_first_access",
}

# Generate blocks that no simulation build elaborates (the macro tiling is only built with
# SBM_SYNTH_MACROS), so a fault there could never be seen
DEAD_BLOCKS = {"rtl/sbm_ram_1r1w.sv": ["g_macro"]}
SYNTH_DEFINES = {"SBM_SYNTH_MACROS"}

# OPERATORS
# Fixed list, in a fixed order: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("one_to_zero", r"(?<![\w'])1'b1(?![01_])", "1'b0"),
    ("zero_to_one", r"(?<![\w'])1'b0(?![01_])", "1'b1"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("bitand_to_or", r" & ", " | "),
    ("bitor_to_and", r" \| ", " & "),
]

# LINE CLASSES
# Control logic decides: conditions, comparisons, logical operators and enables or handshakes.
# The rest moves or computes data.
CONTROL = re.compile(
    r"\bif \(|\bcase \(|\s\?\s|&&|\|\||!(?!=)|[=!]=|\s[<>]\s|\s>=\s|"
    r"\b\w*(valid|ready|grant|pick|hit|state|_ok|hold|busy|stall|credit|issued|wait|last|_en|"
    r"load|fire|req|ack|done|start|stop|lock)\w*(\[[^\]]*\])*\s*(<=|=)[^=]"
)
KEYWORD = re.compile(
    r"^\s*(localparam|parameter|typedef|import|module|endmodule|input|output|inout|logic|wire|"
    r"bit|int|genvar|function|endfunction|package|endpackage|assert|assume|cover|property|"
    r"bind|`|/\*)"
)
DECLARATION = re.compile(
    r"^\s*\w+(::\w+)?(\s+(signed|unsigned))?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*"
    r"(\s*,\s*\w+(\s*\[[^\]]*\])*)*\s*[;,]?\s*$"
)
STRUCTURE = re.compile(
    r"^\s*(end\s+else\s+)?(for|if)\s*\(.*\bbegin\s*:\s*g_\w+|"
    r"^\s*for\s*\(|^\s*\.[A-Z][A-Z0-9_]*\s*\("
)
TASKS = re.compile(r"\$(error|fatal|warning|info|display|finish|stop)\b")


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def is_logic(code):
    """True for a line that computes something, as opposed to declares or structures."""
    if not code.strip() or "\t" in code:
        return False
    if KEYWORD.search(code) or DECLARATION.match(code) or STRUCTURE.search(code):
        return False
    return not TASKS.search(code)


def sites(code):
    """Every place an operator applies: (operator index, start, end)."""
    found = []
    for index, (_, pattern, _) in enumerate(OPERATORS):
        for match in re.finditer(pattern, code):
            found.append((index, match.start(), match.end()))
    return found


def rtl_files():
    files = []
    for raw in FILE_LIST.read_text().splitlines():
        name = raw.split("//", 1)[0].strip()
        if name.endswith(".sv") and not name.endswith("_pkg.sv"):
            if name not in FILE_TESTS:
                raise SystemExit(f"draw: {name} has no catching test in FILE_TESTS")
            files.append(name)
    return files


def dead_lines(name, text):
    """Line numbers inside synthesis-only `ifdef branches and unelaborated generate blocks."""
    dead = set()
    skip_depth = 0
    stack = []
    for number, line in enumerate(text, 1):
        directive = re.match(r"^\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", line)
        if directive:
            word, macro = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(word == "ifdef" and macro in SYNTH_DEFINES)
            elif word in ("else", "elsif") and stack:
                stack[-1] = False
            elif word == "endif" and stack:
                stack.pop()
            dead.add(number)
            continue
        if any(stack):
            dead.add(number)
    for label in DEAD_BLOCKS.get(name, []):
        depth = 0
        inside = False
        for number, line in enumerate(text, 1):
            code = code_of(line)
            if not inside and re.search(rf"\bbegin\s*:\s*{label}\b", code):
                inside = True
            if inside:
                dead.add(number)
                depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
                if depth <= 0:
                    break
    return dead


def previous_code(text, index):
    """Stripped text of the nearest code line above line index (0-based)."""
    for line in reversed(text[:index]):
        if code_of(line).strip():
            return line.strip()
    return ""


STATEMENT_END = re.compile(
    r"(;|\bbegin(\s*:\s*\w+)?|\bend(\s*:\s*\w+)?|\belse|\bendcase|^\s*\w+\s*:)$")


def statement_of(text, index):
    """Code of the whole statement that line index (0-based) belongs to, up to that line."""
    start = index
    while start > 0:
        above = code_of(text[start - 1]).strip()
        if above and STATEMENT_END.search(above):
            break
        start -= 1
    return " ".join(code_of(line).strip() for line in text[start:index + 1])


# Control and other lines are pooled across all units, each pool is ordered once by shuf, and
# the first rows of each are taken, so that half of the faults sit in control logic.
def candidates(only=None):
    """Candidate lines split into control and other, in file-list and line order. With only,
    a map of file to line ranges (None for the whole file), lines elsewhere are left out."""
    control, other = [], []
    for name in rtl_files():
        if only is not None and name not in only:
            continue
        text = (ROOT / name).read_text().splitlines()
        dead = dead_lines(name, text)
        keys = [(line.strip(), previous_code(text, index)) for index, line in enumerate(text)]
        for index, line in enumerate(text):
            code = code_of(line)
            if index + 1 in dead or not is_logic(code) or not sites(code):
                continue
            if only is not None and only[name] is not None and not any(
                    first <= index + 1 <= last for first, last in only[name]):
                continue
            old, context = keys[index]
            if keys.count(keys[index]) != 1:
                continue  # neither the text nor its context would find this line again
            entry = {"file": name, "line": index + 1, "old": old,
                     "context": context if [k[0] for k in keys].count(old) > 1 else "",
                     "kind": "control" if CONTROL.search(statement_of(text, index)) else "other"}
            (control if entry["kind"] == "control" else other).append(entry)
    return control, other


def shuf(entries, seed):
    """Order entries with shuf, fed from a fixed random source."""
    if not entries:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 20))
        source.flush()
        lines = "".join(f"{index}\n" for index in range(len(entries)))
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input=lines,
                                text=True, capture_output=True, check=True)
    return [entries[int(index)] for index in result.stdout.split()]


def read_table(path=TABLE):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows, path=TABLE):
    out = HEADER + ["\t".join(COLUMNS)]
    out += ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows]
    path.write_text("\n".join(out) + "\n")


def mutate(entry, chooser):
    """Pick one operator site of the line and return (operator name, new text)."""
    line = entry["old"]
    code = code_of(line)
    index, start, end = chooser.choice(sites(code))
    name, _, replacement = OPERATORS[index]
    return name, line[:start] + replacement + line[end:]


def parse_only(specs):
    """{file: [(first, last), ...] or None} from FILE or FILE:FIRST-LAST,FIRST-LAST."""
    if not specs:
        return None
    only = {}
    for spec in specs:
        name, _, ranges = spec.partition(":")
        if name not in FILE_TESTS:
            raise SystemExit(f"draw: {name} is not a file of the design")
        if not ranges:
            only[name] = None
            continue
        spans = []
        for part in ranges.split(","):
            match = re.fullmatch(r"(\d+)-(\d+)", part)
            if not match:
                raise SystemExit(f"draw: bad line range '{part}' (want FIRST-LAST)")
            spans.append((int(match.group(1)), int(match.group(2))))
        only[name] = (only.get(name) or []) + spans
    return only


def parse_tests(specs):
    """{file: test} from FILE=TEST, for rows whose file's own test does not reach the lines."""
    tests = {}
    for spec in specs or []:
        name, _, test = spec.partition("=")
        if not test:
            raise SystemExit(f"draw: bad test '{spec}' (want FILE=TEST)")
        if name not in FILE_TESTS:
            raise SystemExit(f"draw: {name} is not a file of the design")
        if test.startswith("unit/") and not (ROOT / "dv" / test).is_dir():
            raise SystemExit(f"draw: no unit testbench {test}")
        tests[name] = test
    return tests


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--add", type=int, default=0,
                        help="append this many rows to an existing table")
    parser.add_argument("--only", action="append", metavar="FILE[:FIRST-LAST,...]",
                        help="draw only from this file, or from these lines of it (repeatable)")
    parser.add_argument("--test", action="append", metavar="FILE=TEST",
                        help="name TEST as the catching test of the rows drawn from FILE "
                        "(repeatable)")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, write nothing")
    args = parser.parse_args()

    rows = read_table()
    if rows and not args.add:
        print("draw: the table is drawn already; use --add to append rows", file=sys.stderr)
        return 1
    count = args.add or DEFAULT_COUNT
    tests = {**FILE_TESTS, **parse_tests(args.test)}
    seed = args.seed + len(rows)

    # DRAW
    taken = {(row["file"], row["old"], row["context"]) for row in rows}
    control, other = candidates(parse_only(args.only))
    control = [e for e in control if (e["file"], e["old"], e["context"]) not in taken]
    other = [e for e in other if (e["file"], e["old"], e["context"]) not in taken]
    # Added rows keep the whole table half control logic.
    have_control = sum(row["kind"] == "control" for row in rows)
    want_control = (len(rows) + count + 1) // 2 - have_control
    control_count = min(max(0, min(count, want_control)), len(control))
    # A draw from lines with too few of one kind takes the rest from the other kind, and later
    # draws bring the table back to half control logic.
    other_count = min(count - control_count, len(other))
    control_count = min(count - other_count, len(control))
    picks = shuf(control, seed)[:control_count]
    picks += shuf(other, seed + 1)[:other_count]
    if len(picks) < count:
        print(f"draw: only {len(picks)} candidate lines for {count} rows", file=sys.stderr)
        return 1

    # FAULTS
    chooser = random.Random(seed)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for entry in picks:
        operator, new = mutate(entry, chooser)
        unit = Path(entry["file"]).stem.removeprefix("sbm_")
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": entry["file"],
                     "kind": entry["kind"], "operator": operator, "old": entry["old"],
                     "new": new, "context": entry["context"], "test": tests[entry["file"]],
                     "status": "not-run", "note": ""})
        print(f"M{next_id:02d} {entry['file']}:{entry['line']} {entry['kind']:7} {operator}")
        next_id += 1
    print(f"draw: {len(control)} control and {len(other)} other candidate lines")
    if not args.dry_run:
        write_table(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
