#!/usr/bin/env bash
# Print worst slack, cell count and macro count of one synthesis run; fail if a report is missing.
set -u
dir=$1
for report in worst_slack.rpt wns.rpt area.rpt timing.rpt; do
  [ -s "$dir/$report" ] || { echo "missing report $dir/$report"; exit 1; }
done
slack=$(awk '$1 == "worst" && $2 == "slack" {print $3; exit}' "$dir/worst_slack.rpt")
wns=$(awk '$1 == "wns" {print $2; exit}' "$dir/wns.rpt")
cells=$(awk '$3 == "cells" {print $1; exit}' "$dir/area.rpt")
macros=$(awk '$3 ~ /^fakeregfile/ {sum += $1} END {print sum + 0}' "$dir/area.rpt")
[ -n "$slack" ] || { echo "no worst slack in $dir/worst_slack.rpt"; exit 1; }
[ -n "$cells" ] || { echo "no cell count in $dir/area.rpt"; exit 1; }
echo "worst slack $slack ps, negative slack total $wns ps, cells $cells, macros $macros"
