#!/bin/sh
# Synthesis, layout and equivalence of one unit.
# Usage: tools/pnr.sh MODULE OUT_DIR [PARAMETER=VALUE ...]
set -u

unit=$1
out=$(realpath -m "$2")
shift 2
root=$(pwd)
cores=${PNR_CORES:-2}
layout_exe=$(command -v laypnr)
flow_args="DESIGN_CONFIG=$root/syn/config.mk WORK_HOME=$out DESIGN_NAME=$unit \
  SYNTH_NETLIST_FILES=$out/synth/$unit.v OPENROAD_EXE=$layout_exe NUM_CORES=$cores \
  PNR_ALIGN_VIRTUAL_CLOCKS=1 POST_CTS_TCL=$root/tools/cts_hook.tcl PNR_SYN_DIR=$root/syn \
  ${PNR_FLOW:-}"
results=$out/results/asap7/$unit/base
status=0

# SYNTHESIS
rm -rf "$out"
mkdir -p "$out/synth"
SYNTH_THREADS=$cores gatesyn tools/synth.tcl "$unit" rtl/sbm_top.f syn/sbm_unit.sdc "$out/synth" "$@" \
  > "$out/synth.log" 2>&1 || status=1
cells=$(awk '$1 == "cells" {print $2}' "$out/synth/results.txt" 2>/dev/null)

# LAYOUT
# The netlist is put in place of the flow's own synthesis, and make is told that this copy is
# made, or it would run every stage again on each call.
if [ $status -eq 0 ]; then
  mkdir -p "$results"
  cp -p "$out/synth/$unit.v" "$results/1_2_yosys.v"
  cp -p syn/sbm_unit.sdc "$results/1_2_yosys.sdc"
  make -f "$FLOW_HOME/Makefile" $flow_args -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
    finish > "$out/flow.log" 2>&1 || status=1
fi

# CHECKS
if [ $status -eq 0 ]; then
  for corner in WC BC; do
    make -f "$FLOW_HOME/Makefile" $flow_args CORNERS=$corner RUN_SCRIPT="$root/tools/pnr_check.tcl" \
      PNR_CRITERIA="$root/syn/pnr_check.tcl" run > "$out/check_$corner.log" 2>&1 || status=1
    grep '^check' "$out/check_$corner.log" | sed "s/^/$unit /"
  done
fi

# EQUIVALENCE
# The checker refuses inputs in its working folder, so they go one folder below it.
verdict="not run"
if [ -f "$results/6_final.v" ]; then
  eq=$out/eq
  mkdir -p "$eq/in"
  parameters=
  for parameter in "$@"; do
    parameters="$parameters -G $parameter"
  done
  macro_libs=
  for lib in $(make -s -f "$FLOW_HOME/Makefile" $flow_args print-ADDITIONAL_LIBS | sed 's/^[^:]*: *//'); do
    macro_libs="$macro_libs --lib $lib"
  done
  gatesyn ref --top "$unit" --ignore-assertions -D SBM_SYNTH_MACROS=1 $parameters $macro_libs \
    --findings "$eq/in/findings.txt" -o "$eq/in/ref.v" $(grep -v '^\s*$' rtl/sbm_top.f) > "$eq/ref.log" 2>&1
  cp "$results/6_final.v" "$eq/in/net.v"
  cp -r "$out/synth/stages" "$eq/in/stages"
  . "$root/tools/equiv.sh"
  verdict=$(equiv_check "$eq" "$unit" "$cores" 1800 \
    $(make -s -f "$FLOW_HOME/Makefile" $flow_args print-WC_LIB_FILES | sed 's/^[^:]*: *//')) ||
    status=1
  echo "$unit equivalence $verdict"
else
  status=1
fi

# RESET FROM X
# Outputs in PNR_PAYLOAD are qualified by a valid output of the unit and are not checked. Inputs
# in PNR_RESET_ONES are held at all ones instead of zero. The register-file macros run from their
# simulation models. A run with no control output unknown before reset is reported as untested
# and fails. A unit with PNR_RESET_CHECK set to none has no control output and is not checked.
reset=none
if [ "${PNR_RESET_CHECK:-}" = none ]; then
  reset=exempt
elif [ -f "$results/6_final.v" ]; then
  python3 tools/reset_from_x.py "$unit" "$results/6_final.v" "$out/reset_x" \
    --payload ${PNR_PAYLOAD:-} --ones ${PNR_RESET_ONES:-} --models $(cat rtl/sbm_macro_models.f)
  case $? in
    0) reset=known ;;
    1) reset=unknown ;;
    2) reset=untested ;;
    *) reset=error ;;
  esac
  [ $reset = known ] || status=1
fi

# SUMMARY
# One line per unit: cells, setup and hold slack at each corner (ps), unrouted nets, router
# violations, equivalence, control outputs after reset from X, result.
value() {
  sed -n "s/^check $1 $2 slack //p" "$out/check_$1.log" 2>/dev/null | head -1
}
count() {
  sed -n "s/^check $1 //p" "$out/check_WC.log" 2>/dev/null | head -1
}
result=passed
[ $status -eq 0 ] || result=FAILED
echo "$(basename "$out") ${cells:--} $(value WC max) $(value WC min) $(value BC max) $(value BC min)" \
  "$(count 'unrouted nets') $(count 'router violations') ${verdict:-none} $reset $result" \
  | awk '{for (i = 1; i <= NF; i++) if ($i == "") $i = "-"; print}' > "$out/summary.txt"
exit $status
