#!/usr/bin/env bash
set -u
known=$1
name=$2
log=$3
result=${log%.log}.result
root=$(cd "$(dirname "$0")/../.." && pwd)

# The simulator's text for a failed assertion comes from the tool settings.
assert_message=${SIM_ASSERT_MESSAGE:-$(printf 'print-assert-message:\n\t@printf "%%s\\n" "$(SIM_ASSERT_MESSAGE)"\n' |
  make -s --no-print-directory -C "$root" -f tools/tools.mk -f - print-assert-message 2>/dev/null)}
[ -n "$assert_message" ] || { echo "no assertion message in the tool settings"; exit 1; }

# Entry
entry=$(grep -v '^#' "$known" 2>/dev/null | awk -F'\t' -v name="$name" '$1 == name')
[ -n "$entry" ] || { echo "not a known issue"; exit 1; }
expected=$(awk -F'\t' 'NF == 3 {print $2}' <<<"$entry")
[ -n "$expected" ] || { echo "known issue without its expected error text in $known"; exit 1; }

# Exit status
# A testbench failure ends the run with one error of its own, so the simulator exits with
# status 1. A crash, a time-out or a build error gives any other status or none.
[ -f "$result" ] || { echo "known issue, but no result file"; exit 1; }
status=$(sed -n 's/^exit status \([0-9]*\)$/\1/p' "$result")
[ -n "$status" ] || { echo "known issue, but no exit status ($(sed -n 2p "$result"))"; exit 1; }
[ "$status" = 1 ] || { echo "known issue, but exit status $status"; exit 1; }

# Testbench result
grep -q '^CSW_TEST_RESULT FAIL' "$log" 2>/dev/null ||
  { echo "known issue, but no result line from the testbench"; exit 1; }
! grep -q '^CSW_TEST_RESULT PASS' "$log" || { echo "known issue, but the testbench also passed"; exit 1; }
shown=$(grep -c '^CSW_ERROR' "$log")
[ "$shown" -gt 0 ] || { echo "known issue, but no error printed"; exit 1; }
other=$(grep '^CSW_ERROR' "$log" | grep -v -F -- "$expected" | head -n 1)
[ -z "$other" ] || { echo "known issue, but another error: $other"; exit 1; }
counted=$(sed -n 's/^CSW_INFO [0-9]* jobs, [0-9]* cycles, \([0-9]*\) errors$/\1/p' "$log")
[ "$counted" = "$shown" ] ||
  { echo "known issue, but the testbench counted ${counted:-no} errors and printed $shown"; exit 1; }

# Simulator errors
! grep -q -F -- "$assert_message" "$log" ||
  { echo "known issue, but an assertion failed: $(grep -m 1 -F -- "$assert_message" "$log")"; exit 1; }
# The testbench closes a failed run with one error of its own that gives the count. Before
# that line, no other line may report an error. After it, the simulator only ends the run.
closing=$(grep -n -E ": $shown errors\$" "$log" | grep -v -E '^[0-9]+:CSW_' | tail -n 1 | cut -d: -f1)
[ -n "$closing" ] || { echo "known issue, but no closing report of $shown errors"; exit 1; }
other=$(head -n $((closing - 1)) "$log" | grep -v '^CSW_' |
  grep -i -E 'error|fatal|assert|fail|abort|time-?out' | head -n 1)
[ -z "$other" ] || { echo "known issue, but the simulator reported: $other"; exit 1; }
