#!/usr/bin/env bash
# Count test results; a failure listed as a known issue is reported but does not fail the run.
# usage: summary.sh RESULT_DIR KNOWN_ISSUES_FILE EXPECTED_TEST_NAMES...
set -u
result_dir=$1
known=$2
shift 2
passed=0
failed=0
known_failed=0
for name in "$@"; do
  file="$result_dir/$name.result"
  if [ -f "$file" ] && grep -q '^PASS' "$file"; then
    passed=$((passed + 1))
  elif grep -qx "$name" <(grep -v '^#' "$known" 2>/dev/null | awk '{print $1}'); then
    echo "KNOWN ISSUE $name"
    known_failed=$((known_failed + 1))
  else
    echo "FAILED $name"
    failed=$((failed + 1))
  fi
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
