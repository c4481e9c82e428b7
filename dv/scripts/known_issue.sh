#!/usr/bin/env bash
set -u
known=$1
name=$2
log=$3
entry=$(grep -v '^#' "$known" 2>/dev/null | awk -F'\t' -v name="$name" '$1 == name')
[ -n "$entry" ] || { echo "not a known issue"; exit 1; }
expected=$(awk -F'\t' 'NF == 3 {print $2}' <<<"$entry")
[ -n "$expected" ] || { echo "known issue without its expected error text in $known"; exit 1; }
grep -q '^CSW_TEST_RESULT FAIL' "$log" 2>/dev/null ||
  { echo "known issue, but no result line from the testbench"; exit 1; }
grep -q '^CSW_ERROR' "$log" || { echo "known issue, but no error printed"; exit 1; }
other=$(grep '^CSW_ERROR' "$log" | grep -v -F -- "$expected" | head -n 1)
[ -z "$other" ] || { echo "known issue, but another error: $other"; exit 1; }
