#!/usr/bin/env bash
set -u
dir=$1
count=${2:-10}
report=$dir/timing.rpt
[ -s "$report" ] || { echo "missing report $report"; exit 1; }

awk -v count="$count" '
  function flush() {
    if (endpoint != "" && shown < count) {
      printf "%10s  %-48s -> %-40s %3d cells %9s ps\n", slack, start, endpoint, depth, arrival
      shown++
    }
  }
  /^Endpoint / {
    flush()
    endpoint = $2; sub(/,$/, "", endpoint)
    sub(/\$_[A-Z0-9_]+\/[A-Z]+$/, "", endpoint)
    slack = $4
    start = ""; depth = 0; arrival = ""
    next
  }
  /^Startpoint / {
    start = $2; sub(/,$/, "", start)
    sub(/\$_[A-Z0-9_]+\/CLK$/, "", start)
    sub(/\/CLK$/, "", start)
    next
  }
  / -> / && /\(/ { depth++ }
  /arrival at/ { arrival = $1 }
  END {
    flush()
    if (shown == 0) { print "no paths in report"; exit 1 }
  }
' "$report"
