#!/bin/sh
# Runs the unit testbenches that carry the bound checkers of the formal properties in Poppy.
# Usage: tools/sim_assertions.sh OUT_DIR [BENCH...]
set -u

out=${1:-build/sim_assertions}
shift 2>/dev/null
benches=${*:-reorder_cam pc}
mkdir -p "$out"
status=0

# The CAM properties sit in sbm_reorder_cam_chk, the bypass bound in sbm_bypass_bound_chk and the
# tracker bounds in sbm_rh_bound_chk, which the files.f of these benches list. The SEC-DED
# properties sit in the ecc bench itself.
for bench in $benches; do
  for seed in $(grep -v '^\s*#' "dv/unit/$bench/seeds.txt"); do
    log=$out/${bench}_$seed.log
    sh tools/unit_sim.sh . "$bench" "$seed" 900 > "$log" 2>&1
    code=$?
    summary=$(grep -E "^$bench: [0-9]+ checks, [0-9]+ errors" "$log" | tail -n 1)
    if [ $code -eq 0 ]; then
      echo "$bench seed $seed passed: $summary"
    else
      echo "$bench seed $seed FAILED (exit $code): ${summary:-no summary}"
      grep -m 3 -E 'ERROR|error|assert' "$log" | sed 's/^/  /'
      status=1
    fi
  done
done
exit $status
