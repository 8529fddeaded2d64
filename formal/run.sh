#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=${1:-build/formal}
limit=${FORMAL_TIMEOUT:-1200}  # seconds per task; a task cut off is undecided
mkdir -p "$out"

passed=0
failed=0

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

for job in formal/*/*.sby; do
  [ -e "$job" ] || { echo "formal: no .sby files under formal/"; exit 1; }
  name=$(basename "$(dirname "$job")")_$(basename "$job" .sby)
  tasks=$(sby --dumptasks "$job" 2>/dev/null)
  [ -n "$tasks" ] || tasks="-"

  for task in $tasks; do
    if [ "$task" = "-" ]; then
      label=$name
      config=$(sby --dumpcfg "$job" 2>/dev/null)
      workdir=$out/$name
      args=()
    else
      label=${name}_$task
      config=$(sby --dumpcfg "$job" "$task" 2>/dev/null)
      workdir=$out/$label
      args=("$task")
    fi
    depth=$(printf '%s\n' "$config" | describe)
    mode=$(printf '%s\n' "$config" | awk '/^mode /{print $2; exit}')

    rm -f "$workdir/status"
    timeout --kill-after=30 "$limit" sby -f -d "$workdir" "$job" "${args[@]}" > "$out/$label.log" 2>&1
    code=$?
    result=ERROR
    if [ "$code" -eq 124 ]; then
      result=TIMEOUT
    elif [ -s "$workdir/status" ]; then
      result=$(awk '{print $1; exit}' "$workdir/status")
    fi

    if [ "$result" = "PASS" ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    printf '%-28s %-6s %-8s %s\n' "$label" "$mode" "$result" "$depth"
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
