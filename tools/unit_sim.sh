#!/bin/sh
set -u

if [ $# -lt 3 ]; then
  echo "usage: $0 TREE BENCH SEED [TIMEOUT_S]" >&2
  exit 2
fi
tree=$1
bench=$2
seed=$3
limit=${4:-900}
cd "$tree" || exit 2
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# COMPILE AND RUN
# Registers start from unknown values in four states, and the seed sets the stimulus. -initreg
# only reaches the tables of user primitives, and --two-state is still a trial of the simulator.
{
  timeout "$limit" "${POPPY:-poppy}" sim -f "dv/unit/$bench/files.f" --top "tb_$bench" --seed "$seed" \
    "+seed=$seed" --threads 1 --build-threads 1 --status "$work/status" --status-ended 2>&1
  echo $? > "$work/code"
} | tee "$work/log"
code=$(cat "$work/code")
ended=$(head -n 1 "$work/status" 2> /dev/null)

# VERDICT
# Exit 2 is a bench that did not compile and 124 a run past the limit, and neither is a failing
# check. A run that ends without the bench's summary, or with errors in it, fails.
case $ended in
  refused*)
    echo "unit_sim: $bench seed $seed did not compile"
    exit 2
    ;;
esac
if [ "$code" -eq 124 ]; then
  echo "unit_sim: $bench seed $seed timeout after $limit s"
  exit 124
fi
summary=$(grep -E "^$bench: [0-9]+ checks, [0-9]+ errors" "$work/log" | tail -n 1)
if [ "$code" -eq 0 ] && ! echo "$summary" | grep -q ' [1-9][0-9]* checks, 0 errors$'; then
  code=1
fi
echo "unit_sim: $bench seed $seed exit $code (${summary:-no summary})"
exit "$code"
