#!/usr/bin/env bash
# Print worst slack, cell count and macro count of one synthesis run; fail if a report is missing.
set -u
dir=$1
for report in wns.rpt area.rpt timing.rpt; do
  [ -s "$dir/$report" ] || { echo "missing report $dir/$report"; exit 1; }
done
wns=$(awk '$1 == "wns" {print $2; exit}' "$dir/wns.rpt")
cells=$(awk '$3 == "cells" {print $1; exit}' "$dir/area.rpt")
macros=$(awk '$3 ~ /^fakeregfile/ {sum += $1} END {print sum + 0}' "$dir/area.rpt")
[ -n "$wns" ] || { echo "no worst slack in $dir/wns.rpt"; exit 1; }
[ -n "$cells" ] || { echo "no cell count in $dir/area.rpt"; exit 1; }
echo "worst slack $wns ps, cells $cells, macros $macros"
