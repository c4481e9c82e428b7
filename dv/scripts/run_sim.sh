#!/usr/bin/env bash
set -u
name=$1
log_dir=$2
seed=$3
top=$4
shift 4
mkdir -p "$log_dir"
log="$log_dir/$name.log"
: "${SIM:?SIM is not set}"
# shellcheck disable=SC2086
$SIM $SIM_FLAGS "$@" $SIM_TOP "$top" $SIM_SEED "$seed" >"$log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q '^CSW_TEST_RESULT PASS' "$log" && ! grep -q '^CSW_TEST_RESULT FAIL' "$log"; then
  echo "PASS $name" | tee "$log_dir/$name.result"
  exit 0
fi
printf 'FAIL %s\nexit status %s\n' "$name" "$status" >"$log_dir/$name.result"
echo "FAIL $name (exit $status, log $log)"
grep -m 20 -i -E 'error|fail|mismatch|assert|timeout' "$log" | sed 's/^/    /'
exit 1
