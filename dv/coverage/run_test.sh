#!/usr/bin/env bash
# Run one test on its Verilator build and judge it as make test does.
# usage: run_test.sh NAME BUILD OUT_DIR BINARY SEED PLUSARGS...
set -u
name=$1
build=$2
out=$3
binary=$4
seed=$5
shift 5
log=$out/logs/$name.log
data=$out/data/$build/$name.dat
result=$out/results/$name.result
mkdir -p "$out/logs" "$out/data/$build" "$out/results"
rm -f "$data"

start=$(date +%s)
timeout "${COV_TIMEOUT:-900}" "$binary" +verilator+seed+"$seed" +verilator+coverage+file+"$data" "$@" >"$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

if [ $status -eq 0 ] && grep -q '^CSW_TEST_RESULT PASS' "$log" && ! grep -q '^CSW_TEST_RESULT FAIL' "$log"; then
  echo "PASS $name $seconds" >"$result"
  echo "PASS $name (${seconds}s)"
  exit 0
fi
# Coverage of a failed run is not counted.
rm -f "$data"
reason=$(grep -m 1 '%Error' "$log" || grep -m 1 -E 'CSW_TEST_RESULT FAIL|[Ee]rror' "$log")
reason=$(echo "$reason" | cut -c1-300)
[ $status -eq 124 ] && reason="time-out after ${COV_TIMEOUT:-900}s"
echo "FAIL $name $seconds exit $status: $reason" >"$result"
echo "FAIL $name (exit $status, log $log)"
echo "    $reason"
exit 0
