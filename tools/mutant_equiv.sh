#!/bin/sh
# Proof that a change to a copy of the tree, such as a planted fault, leaves its unit unchanged.
# Usage: tools/mutant_equiv.sh MODULE GOLD_TREE GATE_TREE OUT_DIR [PARAMETER=VALUE ...]
set -u

unit=$1
gold=$(realpath "$2")
gate=$(realpath "$3")
out=$(realpath -m "$4")
shift 4
root=$(pwd)
cores=${EQUIV_CORES:-2}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# SOURCES
# Both copies take the top-level file list, rewritten to point into their own tree.
rm -rf "$out"
mkdir -p "$out/eq/in"
for side in gold gate; do
  tree=$gold
  [ $side = gate ] && tree=$gate
  grep -v -e '^\s*$' -e '^\s*#' -e '^\s*//' "$tree/rtl/sbm_top.f" | sed "s#^#$tree/#" > "$out/$side.f"
done

# NETLIST OF THE CHANGED COPY
SYNTH_THREADS=$cores gatesyn tools/synth.tcl "$unit" "$out/gate.f" syn/sbm_unit.sdc "$out/synth" \
  "$@" > "$out/synth.log" 2>&1 || { echo "$unit: synthesis of the changed copy failed"; exit 1; }

# REFERENCE OF THE UNCHANGED COPY
# The macro libraries let the reference keep the register-file macros of a large RAM as cells.
parameters=
for parameter in "$@"; do
  parameters="$parameters -G $parameter"
done
gatesyn ref --top "$unit" --ignore-assertions -D SBM_SYNTH_MACROS=1 $parameters \
  --lib "$lib_dir/fakeregfile_64x64.lib" --lib "$lib_dir/fakeregfile_128x64.lib" \
  --findings "$out/eq/in/findings.txt" -o "$out/eq/in/ref.v" $(cat "$out/gold.f") \
  > "$out/ref.log" 2>&1 || { echo "$unit: reference of the unchanged copy failed"; exit 1; }

# The checker refuses inputs in its working folder, so they go one folder below it.
cp "$out/synth/$unit.v" "$out/eq/in/net.v"
cp -r "$out/synth/stages" "$out/eq/in/stages"

# CHECK
. "$root/tools/equiv.sh"
verdict=$(equiv_check "$out/eq" "$unit" "$cores" "${EQUIV_WALL_S:-3600}" \
  "$lib_dir"/asap7sc7p5t_AO_RVT_SS_nldm_*.lib* "$lib_dir"/asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib* \
  "$lib_dir"/asap7sc7p5t_OA_RVT_SS_nldm_*.lib* "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib* \
  "$lib_dir"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_*.lib* "$lib_dir"/fakeregfile_64x64.lib \
  "$lib_dir"/fakeregfile_128x64.lib)
status=$?
echo "$unit: $verdict (exit $status)"
exit $status
