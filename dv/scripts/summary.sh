#!/usr/bin/env bash
set -u
result_dir=$1
known=$2
shift 2
[ $# -gt 0 ] || { echo "no test names given"; exit 1; }
passed=0
failed=0
known_failed=0
known_passed=0
for name in "$@"; do
  file="$result_dir/$name.result"
  listed=0
  grep -qx "$name" <(grep -v '^#' "$known" 2>/dev/null | awk '{print $1}') && listed=1
  if [ ! -f "$file" ]; then
    echo "FAILED $name (no result)"
    failed=$((failed + 1))
  elif grep -q '^PASS' "$file"; then
    passed=$((passed + 1))
    # A known issue that passes stays counted as passed; its entry is out of date.
    if [ $listed -eq 1 ]; then
      echo "KNOWN ISSUE PASSES $name, take it off $known"
      known_passed=$((known_passed + 1))
    fi
  elif [ $listed -eq 1 ]; then
    # A crash, a build error, a watchdog or any other error fails the run as usual.
    if why=$(dv/scripts/known_issue.sh "$known" "$name" "$result_dir/$name.log"); then
      echo "KNOWN ISSUE $name"
      known_failed=$((known_failed + 1))
    else
      echo "FAILED $name ($why)"
      failed=$((failed + 1))
    fi
  else
    echo "FAILED $name"
    failed=$((failed + 1))
  fi
done
echo "known issues failing: $known_failed, passing: $known_passed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
