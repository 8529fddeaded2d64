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
#   FIX is a comma-separated list of constants set to false for this run, or "-" for the model as
#   written.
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
        for one in $(echo "$fix" | tr , ' '); do
            set_const "$src" "$one" false || ok=0
        done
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

check rmw rmw_msg.m - - ok
check rmw_two_blocks rmw_msg.m - "NUM_BLOCKS=2" ok
check rmw_three_reads rmw_msg.m - "READS=3" ok
check rmw_three_writes rmw_msg.m - "READS=1 WRITES=3" ok
check rmw_limit rmw_msg.m - "LIMITS=1" ok
check rmw_stream rmw_msg.m - "LIMITS=1 STREAM=true" ok
check rmw_no_reserve rmw_msg.m FIX_RQ_RESERVE "READS=3 WRITES=1" ok
check rmw_no_read_first rmw_msg.m FIX_RMW_READ_FIRST "READS=3 WRITES=1" ok
check rmw_two_entries rmw_msg.m - "RMW_ENTRIES=2 WRITES=3 STREAM=true" ok
check rmw_two_scrubs rmw_msg.m - "SCRUBS=2 ERRORS=2" ok
check rmw_batch_sizes rmw_msg.m - "WQ_HIGH=2 MIN_READ_BATCH=2 MAX_WRITE_BATCH=1 STREAM=true LIMITS=1" ok
check rmw_two_reads_three_writes rmw_msg.m - "WRITES=3" ok
check rmw_scrub_complete rmw_msg.m FIX_COMPLETE_WAW "NO_STROBE=false" \
    "read returned data older than a write visible to it"
check rmw_no_strobe_complete rmw_msg.m FIX_COMPLETE_WAW - \
    "read returned data older than a write visible to it"
check rmw_waw_wait rmw_msg.m FIX_WAW_WAIT - \
    "writes to one block reached the DRAM out of queue order"
check rmw_older_only rmw_msg.m FIX_RMW_OLDER_ONLY - "deadlock"
check rmw_poison rmw_msg.m FIX_POISON - \
    'invariant "no DRAM word holds stale or corrupt data under check bits that decode clean" failed'
check rmw_complete_dir rmw_msg.m FIX_COMPLETE_ANY_DIR - "deadlock"
check rmw_batch_issuable rmw_msg.m FIX_BATCH_ISSUABLE - "deadlock"
check rmw_batch rmw_msg.m FIX_RMW_BATCH "STREAM=true" "deadlock"
check rmw_scrub_trigger rmw_msg.m FIX_SCRUB_TRIGGER "STREAM=true" "deadlock"
check rmw_any_write rmw_msg.m FIX_ANY_WRITE "STREAM=true" "deadlock"
check rmw_read_first rmw_msg.m FIX_RMW_READ_FIRST "LIMITS=1" "deadlock"
check rmw_rq_reserve rmw_msg.m FIX_RQ_RESERVE,FIX_RMW_READ_FIRST "READS=3 WRITES=1" "deadlock"

check rmw_pipe rmw_pipe.m - - ok
check rmw_pipe_two_blocks rmw_pipe.m - "NUM_BLOCKS=2 WRITES=4" ok
check rmw_pipe_lane_raw rmw_pipe.m FIX_LANE_RAW - "a merged write put back stale data"
check rmw_pipe_lane_waw rmw_pipe.m FIX_LANE_WAW - \
    "writes to one block reached the DRAM out of queue order"
check rmw_pipe_rmw_tag rmw_pipe.m FIX_RMW_TAG - "deadlock"
check rmw_pipe_waw_tag rmw_pipe.m FIX_WAW_TAG - "deadlock"
check rmw_pipe_age rmw_pipe.m FIX_RMW_AGE - "deadlock"

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
