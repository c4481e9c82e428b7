#!/usr/bin/env bash
# Judge one layout run: no router DRC violation, every net routed, no negative setup or hold slack at any corner.
set -u
dir=$1
design=$2
route_metrics=$dir/logs/asap7/$design/base/5_2_route.json
signoff=$dir/signoff.log
[ -s "$route_metrics" ] || { echo "missing $route_metrics"; exit 1; }
[ -s "$signoff" ] || { echo "missing $signoff"; exit 1; }

drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' "$route_metrics") \
  || { echo "no DRC count in $route_metrics"; exit 1; }
unrouted=$(awk '$1 == "signoff" && $2 == "unrouted" {print $3}' "$signoff")
corners=$(grep -c '^signoff corner ' "$signoff")
[ -n "$unrouted" ] || { echo "no unrouted net count in $signoff"; exit 1; }
[ "$corners" -ge 2 ] || { echo "fewer than two corners timed in $signoff"; exit 1; }

status=0
echo "router DRC violations $drc, unrouted nets $unrouted"
[ "$drc" -eq 0 ] || status=1
[ "$unrouted" -eq 0 ] || status=1
while read -r _ _ corner _ setup _ hold; do
  echo "corner $corner: setup slack $setup ps, hold slack $hold ps"
  awk -v setup="$setup" -v hold="$hold" 'BEGIN {exit !(setup < 0 || hold < 0)}' && status=1
done < <(grep '^signoff corner ' "$signoff")
[ $status -eq 0 ] && echo "layout clean" || echo "layout fails"
exit $status
