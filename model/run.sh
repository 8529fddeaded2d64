#!/bin/sh
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../build/model}
mkdir -p "$build"

passed=0
failed=0

# check NAME MODEL FIX EXPECTED
#   FIX is a constant set to false for this run, or "-" for the model as written.
#   EXPECTED is "ok" or a line of the error the run must report.
check() {
    name=$1
    model=$2
    fix=$3
    expected=$4
    src=$build/$name.m
    if [ "$fix" = "-" ]; then
        cp "$here/$model" "$src"
        threads=2
    else
        sed "s/^  $fix: true;/  $fix: false;/" "$here/$model" > "$src"
        # one thread keeps the search breadth first, so the trace is a shortest one
        threads=1
    fi
    if ! rumur --threads "$threads" --output "$build/$name.c" "$src" > "$build/$name.rumur.log" 2>&1 ||
        ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
        echo "$name: FAIL (does not build, see $build)"
        failed=$((failed + 1))
        return
    fi
    start=$(date +%s)
    timeout 300 "$build/$name" > "$build/$name.log" 2>&1
    end=$(date +%s)
    states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -n 1)
    if [ "$expected" = "ok" ]; then
        grep -q "No error found" "$build/$name.log"
    else
        grep -q "^[[:space:]]*$expected\$" "$build/$name.log"
    fi
    if [ $? -eq 0 ]; then
        echo "$name: pass (${states:-?} states, $((end - start)) s)"
        passed=$((passed + 1))
    else
        echo "$name: FAIL (expected: $expected; log $build/$name.log)"
        failed=$((failed + 1))
    fi
}

check msg ordering_msg.m - ok
check msg_older_read ordering_msg.m FIX_OLDER_READ \
    "reads of one ID and block observed writes going backwards"
check msg_burst_start ordering_msg.m FIX_BURST_START "deadlock"
check msg_partial_wait ordering_msg.m FIX_PARTIAL_WAIT \
    "read returned data older than a write visible to it"
check msg_age_pick ordering_msg.m FIX_AGE_PICK \
    "reads of one ID and block observed writes going backwards"

check pipe ordering_pipe.m - ok
check pipe_fwd_count ordering_pipe.m FIX_FWD_COUNT "read returned data of another block"
check pipe_same_cycle_tag ordering_pipe.m FIX_SAME_CYCLE_TAG "deadlock"
check pipe_older_read ordering_pipe.m FIX_OLDER_READ \
    "reads of one block observed writes going backwards"

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
