#!/bin/sh
# Synthesis, layout and equivalence of one unit.
# Usage: tools/pnr.sh UNIT OUT_DIR
set -eu

unit=$1
out=$(realpath -m "$2")
root=$(pwd)
layout_exe=$(command -v laypnr)
flow_args="DESIGN_CONFIG=$root/syn/config.mk WORK_HOME=$out DESIGN_NAME=$unit \
  SYNTH_NETLIST_FILES=$out/synth/$unit.v OPENROAD_EXE=$layout_exe NUM_CORES=${PNR_CORES:-2} \
  PNR_ALIGN_VIRTUAL_CLOCKS=1"
results=$out/results/asap7/$unit/base

# SYNTHESIS
rm -rf "$out"
mkdir -p "$out/synth"
SYNTH_THREADS=${PNR_CORES:-2} gatesyn tools/synth.tcl "$unit" rtl/sbm_top.f syn/sbm_unit.sdc "$out/synth" \
  > "$out/synth.log" 2>&1

# LAYOUT
# The netlist is put in place of the flow's own synthesis, and make is told that this copy is
# made, or it would run every stage again on each call.
mkdir -p "$results"
cp -p "$out/synth/$unit.v" "$results/1_2_yosys.v"
cp -p syn/sbm_unit.sdc "$results/1_2_yosys.sdc"
make -f "$FLOW_HOME/Makefile" $flow_args -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish > "$out/flow.log" 2>&1

# CHECKS
status=0
for corner in WC BC; do
  make -f "$FLOW_HOME/Makefile" $flow_args CORNERS=$corner RUN_SCRIPT="$root/tools/pnr_check.tcl" \
    PNR_CRITERIA="$root/syn/pnr_check.tcl" run > "$out/check_$corner.log" 2>&1 || status=1
  grep '^check' "$out/check_$corner.log" | sed "s/^/$unit /"
done

# EQUIVALENCE
# The checker refuses inputs in its working folder, so they go one folder below it.
eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
gatesyn ref --top "$unit" --ignore-assertions -D SBM_SYNTH_MACROS=1 --findings "$eq/in/findings.txt" \
  -o "$eq/in/ref.v" $(grep -v '^\s*$' rtl/sbm_top.f) > "$eq/ref.log" 2>&1
cp "$results/6_final.v" "$eq/in/net.v"
cp -r "$out/synth/stages" "$eq/in/stages"
libs=
for lib in $(make -s -f "$FLOW_HOME/Makefile" $flow_args print-WC_NLDM_LIB_FILES | sed 's/^[^:]*: *//'); do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" > "$eq/in/$name" ;;
    *) cp "$lib" "$eq/in/$name" ;;
  esac
  libs="$libs${libs:+, }'in/$name'"
done
cat > "$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${PNR_CORES:-2}
budget_wall_s: 1800
JOB
(cd "$eq" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=1
grep 'Verdict' "$eq/eqcheck.log" | sed "s/^.*Verdict/$unit equivalence/"
exit $status
