#!/bin/sh
# Runs every line of the test list, jobs at a time, and prints one result line per test. With jobs
# set to 0 it runs nothing and reports the results that make test-link left in the output folder.
set -u
tb=$1
list=$2
known=$3
out=$4
jobs=$5
limit=$6

mkdir -p "$out"

if [ "$jobs" -gt 0 ]; then
  rm -f "$out"/*.log "$out"/*.rc "$out"/*.seconds
  grep -v '^[[:space:]]*#' "$list" | grep -v '^[[:space:]]*$' |
    xargs -P "$jobs" -L 1 sh -c '
      tb=$1 out=$2 limit=$3 name=$4 seed=$5
      start=$(date +%s)
      timeout "$limit" "$tb" --test "$name" --seed "$seed" >"$out/$name@$seed.log" 2>&1
      echo $? >"$out/$name@$seed.rc"
      echo "$name@$seed $(( $(date +%s) - start ))" >"$out/$name@$seed.seconds"
    ' run "$tb" "$out" "$limit" 2>/dev/null
fi

passed=0
failed=0
known_failed=0
while read -r name seed rest; do
  case "$name" in ''|\#*) continue ;; esac
  rc=$(cat "$out/$name@$seed.rc" 2>/dev/null || echo missing)
  reason=$(awk -v n="$name" -v ns="$name@$seed" '$1 == n || $1 == ns { $1 = ""; sub(/^ /, ""); print; exit }' "$known")
  if [ "$rc" = 0 ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS $name seed $seed (listed as a known issue: $reason)"
    else
      echo "PASS $name seed $seed"
    fi
  else
    case "$rc" in
      124) why="wall-clock time-out" ;;
      missing) why="did not run" ;;
      *)
        # The first error the testbench counted, and for an assertion the first simulator
        # message after the first edges of power-up, which are not counted.
        log="$out/$name@$seed.log"
        why=$(grep -m1 -o -E 'ERROR [0-9.]+ us .*|WATCHDOG: .*' "$log")
        case "$why" in
          *"assertion or"*) why=$(awk -F'[][]' '/%Error/ && $2 + 0 > 30000 { sub(/.*%Error: /, ""); print; exit }' "$log") ;;
        esac
        why=$(echo "$why" | cut -c1-160) ;;
    esac
    if [ -n "$reason" ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN-FAIL $name seed $seed: $reason"
    else
      failed=$((failed + 1))
      echo "FAIL $name seed $seed: ${why:-exit code $rc} (log $out/$name@$seed.log)"
    fi
  fi
done <"$list"

echo "$known_failed known failures listed in $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
