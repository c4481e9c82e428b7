#!/usr/bin/env bash
set -u
dir=$1
design=$2
route_metrics=$dir/logs/asap7/$design/base/5_2_route.json
final_metrics=$dir/logs/asap7/$design/base/6_report.json
signoff=$dir/signoff.log
number='^-?[0-9]+(\.[0-9]+)?$'
[ -s "$route_metrics" ] || { echo "missing $route_metrics"; exit 1; }
[ -s "$signoff" ] || { echo "missing $signoff"; exit 1; }
[ -s "$final_metrics" ] || { echo "missing $final_metrics"; exit 1; }

# ROUTING
drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$route_metrics" 2>/dev/null)
[[ $drc =~ ^[0-9]+$ ]] || { echo "no DRC count in $route_metrics"; exit 1; }
unrouted=$(awk '$1 == "signoff" && $2 == "unrouted" {print $3}' "$signoff")
[[ $unrouted =~ ^[0-9]+$ ]] || { echo "no unrouted net count in $signoff"; exit 1; }
status=0
[ "$drc" -eq 0 ] || status=1
[ "$unrouted" -eq 0 ] || status=1
figures="DRC $drc, unrouted $unrouted"

# SLACK
# A corner without a line, or a slack that is not a number, fails the run.
for corner in WC BC; do
  read -r setup hold < <(awk -v corner="$corner" '$1 == "signoff" && $2 == "corner" && $3 == corner {print $5, $7}' "$signoff")
  [[ ${setup:-} =~ $number && ${hold:-} =~ $number ]] || { echo "no slack for corner $corner in $signoff"; exit 1; }
  awk -v setup="$setup" -v hold="$hold" 'BEGIN {exit !(setup < 0 || hold < 0)}' && status=1
  figures="$figures, $corner setup $setup hold $hold"
done

# AREA
# Cell and macro area against the core, fill cells left out
read -r area core utilization < <(python3 -c '
import json, sys
metrics = json.load(open(sys.argv[1]))
print("%.0f %.0f %.1f" % (metrics["finish__design__instance__area"], metrics["finish__design__core__area"],
                          100 * metrics["finish__design__instance__utilization"]))' "$final_metrics" 2>/dev/null)
[[ ${area:-} =~ $number && ${core:-} =~ $number && ${utilization:-} =~ $number ]] \
  || { echo "no area or utilization in $final_metrics"; exit 1; }
figures="$figures, area $area um2 of $core um2 core, utilization $utilization%"

echo "$figures"
exit $status
