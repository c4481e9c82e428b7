#!/usr/bin/env bash
set -u
dir=$1
for report in worst_slack.rpt wns.rpt tns.rpt area.rpt timing.rpt; do
  [ -s "$dir/$report" ] || { echo "missing report $dir/$report"; exit 1; }
done
slack=$(awk '$1 == "worst" && $2 == "slack" {print $3; exit}' "$dir/worst_slack.rpt")
wns=$(awk '$1 == "wns" {print $2; exit}' "$dir/wns.rpt")
tns=$(awk '{print $NF; exit}' "$dir/tns.rpt")
cells=$(awk '$3 == "cells" {print $1; exit}' "$dir/area.rpt")
macros=$(awk '$3 ~ /^fake(regfile|ram)/ {sum += $1} END {print sum + 0}' "$dir/area.rpt")
# A run that timed nothing prints a word in place of a slack, which must not pass.
number='^-?[0-9]+(\.[0-9]+)?$'
[[ $slack =~ $number ]] || { echo "no worst slack in $dir/worst_slack.rpt (read '$slack')"; exit 1; }
[[ $wns =~ $number ]] || { echo "no negative slack figure in $dir/wns.rpt (read '$wns')"; exit 1; }
[[ $tns =~ $number ]] || { echo "no total negative slack in $dir/tns.rpt (read '$tns')"; exit 1; }
[[ $cells =~ ^[0-9]+$ ]] || { echo "no cell count in $dir/area.rpt (read '$cells')"; exit 1; }
echo "worst slack $slack ps, worst negative slack $wns ps, total negative slack $tns ps, cells $cells, macros $macros"
"$(dirname "$0")/paths.sh" "$dir" 5 || exit 1
if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
  echo "setup missed at the constrained period"
  exit 1
fi
