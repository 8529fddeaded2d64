#!/bin/sh
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../build/model}
mkdir -p "$build"

passed=0
failed=0

# set_const FILE NAME VALUE
set_const() {
    grep -q "^  $2: [^;]*;" "$1" || return 1
    sed -i "s/^  $2: [^;]*;/  $2: $3;/" "$1"
}

# check NAME MODEL FIX SIZES EXPECTED
#   FIX is a constant set to false for this run, or "-" for the model as written.
#   SIZES is a list of CONSTANT=VALUE that shrink the model for this run, or "-".
#   EXPECTED is "ok" or a line of the error the run must report.
# Every run has one verifier thread, so the search is breadth first and a trace is a shortest one.
check() {
    name=$1
    model=$2
    fix=$3
    sizes=$4
    expected=$5
    src=$build/$name.m
    cp "$here/$model" "$src"
    ok=1
    if [ "$fix" != "-" ]; then
        set_const "$src" "$fix" false || ok=0
    fi
    if [ "$sizes" != "-" ]; then
        for size in $sizes; do
            set_const "$src" "${size%%=*}" "${size#*=}" || ok=0
        done
    fi
    if [ "$ok" -eq 0 ] ||
        ! rumur --threads 1 --output "$build/$name.c" "$src" > "$build/$name.rumur.log" 2>&1 ||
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

check msg ordering_msg.m - - ok
check msg_two_writes ordering_msg.m - "READ_BEATS=2 WRITE_BEATS=2" ok
check msg_older_read ordering_msg.m FIX_OLDER_READ "READ_BEATS=2 WRITE_BEATS=2" \
    "reads of one ID and block observed writes going backwards"
check msg_burst_start ordering_msg.m FIX_BURST_START "WRITE_BEATS=0" "deadlock"
check msg_partial_wait ordering_msg.m FIX_PARTIAL_WAIT "READ_BEATS=1 WRITE_BEATS=2" \
    "read returned data older than a write visible to it"
check msg_age_pick ordering_msg.m FIX_AGE_PICK "READ_BEATS=2" \
    "reads of one ID and block observed writes going backwards"

check pipe ordering_pipe.m - - ok
check pipe_two_writes ordering_pipe.m - "READS=2 WRITES=2" ok
check pipe_fwd_count ordering_pipe.m FIX_FWD_COUNT "READS=2 WRITES=2" \
    "read returned data of another block"
check pipe_same_cycle_tag ordering_pipe.m FIX_SAME_CYCLE_TAG - "deadlock"
check pipe_older_read ordering_pipe.m FIX_OLDER_READ "READS=2 WRITES=2" \
    "reads of one block observed writes going backwards"

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
