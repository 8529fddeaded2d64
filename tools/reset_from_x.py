#!/usr/bin/env python3
"""Starts a unit netlist from unknown state in Poppy and checks its outputs after reset."""
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

CLOCK = "clk"
RESET = "rst_n"
HALF_PERIOD_PS = 1389
RESET_CYCLES = 4
CHECK_CYCLES = 16


def fail(message):
    print(f"reset_from_x: {message}", file=sys.stderr)
    sys.exit(3)


def read_ports(netlist, top):
    text = Path(netlist).read_text()
    match = re.search(r"^module\s+%s\s*\(" % re.escape(top), text, re.M)
    if not match:
        fail(f"module {top} not found in {netlist}")
    body = text[match.end():text.find("endmodule", match.end())]
    ports = []
    for direction, width, names in re.findall(
            r"^\s*(input|output)\s+(?:wire\s+)?(\[\s*\d+\s*:\s*\d+\s*\])?\s*([^;]+);", body, re.M):
        for name in names.split(","):
            ports.append((direction, width.replace(" ", ""), name.strip()))
    return ports


def testbench(top, ports, payload, ones):
    lines = ["`timescale 1ps/1ps", "module tb_reset_from_x;"]
    outputs = [(width, name) for direction, width, name in ports
               if direction == "output" and name not in payload]
    inputs = [(width, name) for direction, width, name in ports if direction == "input"]
    names = {name for _, name in inputs}

    # SIGNALS
    for width, name in inputs:
        if name == CLOCK:
            lines.append(f"  logic {name} = 1'b0;")
        elif name == RESET:
            lines.append(f"  logic {name} = 1'b1;")
        elif name in ones:
            lines.append(f"  logic {width} {name} = '1;")
        else:
            lines.append(f"  logic {width} {name} = '0;")
    for width, name in outputs:
        lines.append(f"  wire {width} {name};")
    connections = ",\n".join(f"    .{name}({name})" for _, _, name in ports)
    lines.append(f"  {top} dut (\n{connections}\n  );")
    lines.append(f"  always #{HALF_PERIOD_PS} {CLOCK} = ~{CLOCK};")

    # CHECKS
    # Outputs are sampled at the falling edge, half a cycle after the registers load. Before reset
    # they are also sampled ahead of the first rising edge, because a register that only takes its
    # input is already known at the first falling edge.
    lines.append("  int unknown_start;")
    lines.append("  int unknown_before;")
    lines.append("  int unknown_after;")
    lines.append("  task automatic count_unknown(output int bits, input bit report);")
    lines.append("    bits = 0;")
    for width, name in outputs:
        if width:
            lines.append(f"    for (int i = 0; i < $bits({name}); i++) if ($isunknown({name}[i])) begin")
            lines.append("      bits++;")
            lines.append(f"      if (report) $display(\"unknown %s[%0d] at %0t\", \"{name}\", i, $time);")
        else:
            lines.append(f"    if ($isunknown({name})) begin")
            lines.append("      bits++;")
            lines.append(f"      if (report) $display(\"unknown %s at %0t\", \"{name}\", $time);")
        lines.append("    end")
    lines.append("  endtask")
    lines.append("  initial begin")
    lines.append("    #1;")
    lines.append("    count_unknown(unknown_start, 1'b0);")
    lines.append(f"    @(negedge {CLOCK});")
    lines.append("    count_unknown(unknown_before, 1'b0);")
    lines.append("    if (unknown_start > unknown_before) unknown_before = unknown_start;")
    if RESET in names:
        lines.append(f"    {RESET} = 1'b0;")
        lines.append(f"    repeat ({RESET_CYCLES}) @(negedge {CLOCK});")
        lines.append(f"    {RESET} = 1'b1;")
    lines.append("    unknown_after = 0;")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append(f"      @(negedge {CLOCK});")
    lines.append("      begin")
    lines.append("        int bits;")
    lines.append("        count_unknown(bits, unknown_after == 0);")
    lines.append("        unknown_after += bits;")
    lines.append("      end")
    lines.append("    end")
    total = " + ".join(f"$bits({name})" for _, name in outputs) or "0"
    lines.append(f"    $display(\"{top}: %0d control output bits, %0d unknown before reset, %0d unknown "
                 f"bit-cycles in {CHECK_CYCLES} cycles after reset\", {total}, unknown_before, unknown_after);")
    lines.append("    if (unknown_before == 0) $error(\"no control output unknown before reset, so the check shows nothing\");")
    lines.append("    if (unknown_after != 0) $error(\"outputs unknown after reset\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("top")
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--models", nargs="*", default=[], help="more model files, such as macros")
    parser.add_argument("--payload", nargs="*", default=[],
                        help="outputs qualified by a valid output, left out of the check")
    parser.add_argument("--ones", nargs="*", default=[],
                        help="inputs held at all ones rather than zero, such as an enable")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    bench = out / "tb_reset_from_x.sv"
    ports = read_ports(args.netlist, args.top)
    unknown = set(args.payload) - {name for _, _, name in ports}
    if unknown:
        fail(f"no output named {' '.join(sorted(unknown))}")
    unknown = set(args.ones) - {name for direction, _, name in ports if direction == "input"}
    if unknown:
        fail(f"no input named {' '.join(sorted(unknown))}")
    bench.write_text(testbench(args.top, ports, set(args.payload), set(args.ones)))

    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(str(path) for path in cells.glob("asap7sc7p5t_*_RVT_*.v"))
    models.append(str(cells / "empty.v"))
    command = ["poppy", "sim", "-nospecify", "--top", "tb_reset_from_x", *models, *args.models,
               args.netlist, str(bench)]
    with open(out / "poppy.log", "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    text = (out / "poppy.log").read_text()
    summary = [line for line in text.splitlines() if line.startswith(args.top + ":")]
    counts = re.search(r": (\d+) control output bits, (\d+) unknown before reset, (\d+) unknown "
                       r"bit-cycles", summary[-1]) if summary else None
    if not counts:
        fail(f"no summary from {out / 'poppy.log'}, exit {result.returncode}")
    print(summary[-1])
    _, before, after = (int(count) for count in counts.groups())

    # A run in which nothing was unknown before reset shows nothing about reset, so it fails.
    if before == 0:
        print(f"{args.top}: no control output bit was unknown before reset, so the check cannot fail. "
              "Hold an input at all ones (--ones) that lets the registers reach the outputs.")
        sys.exit(2)
    if after != 0 or result.returncode != 0:
        sys.exit(1)
    sys.exit(0)


if __name__ == "__main__":
    main()
