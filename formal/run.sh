#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=${1:-build/formal}
limit=${FORMAL_TIMEOUT:-1200}  # seconds per task; a task cut off is undecided
parallel=${FORMAL_JOBS:-$(nproc)}
mkdir -p "$out"

# Depth as sby reads it: abc pdr is unbounded, smtbmc induction is unbounded with its own
# induction length, and bmc and cover stop at the depth (sby's default is 20).
describe() {
  awk '
    /^\[/ { section = $0; next }
    section == "[options]" && $1 == "mode" { mode = $2 }
    section == "[options]" && $1 == "depth" { depth = $2 }
    section == "[engines]" && NF > 0 && engine == "" { engine = $0 }
    END {
      if (depth == "") depth = 20
      if (mode == "prove" && engine ~ /^abc pdr/) print "unbounded"
      else if (mode == "prove") print "unbounded, induction length " depth
      else print "depth " depth
    }'
}

# ONE TASK
run_task() {
  local job=$1 task=$2 label=$3
  local workdir=$out/$label config args=()
  if [ "$task" = "-" ]; then
    config=$(sby --dumpcfg "$job" 2>/dev/null)
  else
    config=$(sby --dumpcfg "$job" "$task" 2>/dev/null)
    args=("$task")
  fi
  local depth mode start code result
  depth=$(printf '%s\n' "$config" | describe)
  mode=$(printf '%s\n' "$config" | awk '/^mode /{print $2; exit}')

  rm -f "$workdir/status"
  start=$(date +%s)
  timeout --kill-after=30 "$limit" sby -f -d "$workdir" "$job" "${args[@]}" > "$out/$label.log" 2>&1
  code=$?
  result=ERROR
  if [ "$code" -eq 124 ]; then
    result=TIMEOUT
  elif [ -s "$workdir/status" ]; then
    result=$(awk '{print $1; exit}' "$workdir/status")
  fi
  printf '%-28s %-6s %-8s %-12s %5d s\n' "$label" "$mode" "$result" "$depth" \
    $(($(date +%s) - start)) > "$out/$label.result"
}

# Tasks listed in formal/known_issues.txt are not run. Each is reported with its reason and
# counted apart, never as a pass.
known=formal/known_issues.txt
reason_of() {
  [ -f "$known" ] && awk -v label="$1" '$1 == label { $1 = ""; sub(/^ /, ""); print; exit }' "$known"
}

# ALL TASKS
labels=()
skipped=()
for job in formal/*/*.sby; do
  [ -e "$job" ] || { echo "formal: no .sby files under formal/"; exit 1; }
  name=$(basename "$(dirname "$job")")_$(basename "$job" .sby)
  tasks=$(sby --dumptasks "$job" 2>/dev/null)
  [ -n "$tasks" ] || tasks="-"
  for task in $tasks; do
    if [ "$task" = "-" ]; then label=$name; else label=${name}_$task; fi
    rm -f "$out/$label.result"
    if [ -n "$(reason_of "$label")" ]; then
      skipped+=("$label")
      continue
    fi
    labels+=("$label")
    while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
    run_task "$job" "$task" "$label" &
  done
done
wait

passed=0
failed=0
for label in "${labels[@]}"; do
  if [ -s "$out/$label.result" ]; then
    cat "$out/$label.result"
    read -r _ _ result _ < "$out/$label.result"
  else
    echo "$label: no result"
    result=ERROR
  fi
  if [ "$result" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

for label in "${skipped[@]}"; do
  printf '%-28s known issue, not run: %s\n' "$label" "$(reason_of "$label")"
done

echo "$passed passed, $failed failed, ${#skipped[@]} known"
[ "$failed" -eq 0 ]
