#!/bin/sh
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/model}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"

command -v rumur >/dev/null || { echo "rumur not found (apt package rumur)"; exit 1; }
command -v cc >/dev/null || { echo "cc not found"; exit 1; }

failed=0

# run NAME SOURCE EXPECT [SED]
# EXPECT is "pass" or the text of the one error the run must end with.
run() {
    name=$1
    source=$2
    expect=$3
    edit=${4:-}
    model=$build/$name.m
    if [ -n "$edit" ]; then
        sed "$edit" "$here/$source" > "$model"
        if cmp -s "$here/$source" "$model"; then
            echo "$name: FAIL, the switch was not found in $source"
            failed=1
            return
        fi
    else
        cp "$here/$source" "$model"
    fi

    if ! rumur --threads 2 --deadlock-detection stuck --colour off \
            --output "$build/$name.c" "$model" > "$build/$name.gen.log" 2>&1; then
        echo "$name: FAIL, rumur did not generate the verifier"
        failed=1
        return
    fi
    if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
            > "$build/$name.cc.log" 2>&1; then
        echo "$name: FAIL, the verifier did not compile"
        failed=1
        return
    fi

    start=$(date +%s)
    status=0
    timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1 || status=$?
    seconds=$(( $(date +%s) - start ))
    states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -n 1)

    if [ "$status" -eq 124 ]; then
        echo "$name: FAIL, no result within $limit s"
        failed=1
        return
    fi
    if [ -z "$states" ]; then
        echo "$name: FAIL, the verifier did not finish (exit $status)"
        failed=1
        return
    fi

    if [ "$expect" = pass ]; then
        if [ "$status" -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
            echo "$name: pass, $states states, $seconds s"
        else
            echo "$name: FAIL, see $build/$name.log"
            failed=1
        fi
    else
        errors=$(sed -n 's/^[[:space:]]*\([0-9]*\) error(s) found.*/\1/p' "$build/$name.log")
        if [ "$status" -ne 0 ] && [ "$errors" = 1 ] && grep -qF "$expect" "$build/$name.log"; then
            echo "$name: expected counterexample found ($expect), $states states, $seconds s"
        else
            echo "$name: FAIL, the expected counterexample ($expect) was not the result, see $build/$name.log"
            failed=1
        fi
    fi
}

# MESSAGES, plain receive rules and with recovering ended by polarity p_rx
run msgs_plain ysl_retry_msgs.m \
    'liveness property "every run can finish with all items delivered and acknowledged" violated'
run msgs_polarity ysl_retry_msgs.m pass \
    's/CLEAR_ON_POLARITY: false;/CLEAR_ON_POLARITY: true;/'

# PIPELINE, as specified and with the replay started from the free pointers
run pipe ysl_retry_pipe.m pass
run pipe_free_pointers ysl_retry_pipe.m \
    'read of undefined value in data_store' \
    's/REPLAY_FROM_TABLE: true;/REPLAY_FROM_TABLE: false;/'

exit $failed
