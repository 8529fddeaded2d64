# Equivalence check of a netlist against the reference of its RTL, shared by pnr.sh and
# mutant_equiv.sh. Expects EQ_DIR/in/ref.v, ref.v.boxes, net.v and stages in place.
# Usage: equiv_check EQ_DIR UNIT CORES BUDGET_S LIBERTY_FILE...
# Prints the verdict and returns the checker's exit status.
equiv_check() {
  eq_dir=$1
  eq_unit=$2
  eq_cores=$3
  eq_budget=$4
  shift 4

  eq_libs=
  for lib in "$@"; do
    name=$(basename "$lib" .gz)
    case $lib in
      *.gz) gzip -dc "$lib" > "$eq_dir/in/$name" ;;
      *) cp "$lib" "$eq_dir/in/$name" ;;
    esac
    eq_libs="$eq_libs${eq_libs:+, }'in/$name'"
  done

  # Mode replace: every power-up of the netlist must act as some power-up of the RTL, and an
  # unknown of the reference may not be chosen to hide a difference.
  cat > "$eq_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$eq_unit'
verilog_design2_top: '$eq_unit'
liberty_files: [$eq_libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $eq_cores
budget_wall_s: $eq_budget
JOB
  (cd "$eq_dir" && eqcheck --config job.yaml > eqcheck.log 2>&1)
  eq_status=$?
  eq_verdict=$(sed -n 's/^.*Verdict: \([A-Z_-]*\).*$/\1/p' "$eq_dir/eqcheck.log" | tail -1)
  echo "${eq_verdict:-no verdict}"
  return $eq_status
}
