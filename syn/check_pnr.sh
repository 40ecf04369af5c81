#!/usr/bin/env bash
# reads the layout reports of the reduced-size build and fails on any
# missing report, unrouted net, router DRC violation or negative slack
set -uo pipefail
build=$1
base=gly_top_small/base
logs=$build/logs/asap7/$base
reports=$build/reports/asap7/$base
status=0

fail() { echo "FAIL $*"; status=1; }

route_log=$logs/5_2_route.log
[ -f "$route_log" ] || { fail "missing $route_log"; exit 1; }
drc=$(grep -oP 'Number of violations = \K[0-9]+' "$route_log" | tail -1)
[ -n "$drc" ] || fail "no violation count in the route log"
[ "${drc:-1}" = 0 ] || fail "router DRC violations: ${drc:-unknown}"
echo "router DRC violations: ${drc:-unknown}"

grep -q "Complete detail routing" "$route_log" || fail "detailed routing did not complete"
unrouted=$(grep -ohP '"[a-z_]*unrouted[a-z_]*"\s*:\s*\K[0-9]+' "$logs"/5_*.json 2>/dev/null | tail -1)
[ -n "$unrouted" ] || fail "no unrouted-net count in the route metrics"
[ "${unrouted:-1}" = 0 ] || fail "unrouted nets: ${unrouted:-unknown}"
echo "unrouted nets: ${unrouted:-unknown}"

timing=$reports/pnr_timing.rpt
[ -f "$timing" ] || { fail "missing $timing"; exit 1; }
for corner in WC BC; do
  for delay in max min; do
    slack=$(awk -v h="== corner $corner $delay" '$0==h{f=1;next} /^== /{f=0} f && /slack \(/{print $1; exit}' "$timing")
    [ -n "$slack" ] || { fail "no $delay slack at corner $corner"; continue; }
    echo "worst $delay slack at $corner: $slack ps"
    awk -v s="$slack" 'BEGIN{exit !(s < 0)}' && fail "negative $delay slack at $corner"
  done
done
for path in phyupd_ack ledger_head; do
  slack=$(awk -v h="== path $path WC max" '$0==h{f=1;next} /^== /{f=0} f && /slack \(/{print $1; exit}' "$timing")
  [ -n "$slack" ] || { fail "no slack for the $path path"; continue; }
  echo "$path path slack at WC: $slack ps"
done

area=$(grep -oP 'Design area \K[0-9.]+ um\^2 [0-9]+% utilization' "$reports/6_finish.rpt" 2>/dev/null | tail -1)
[ -n "$area" ] || fail "no design area in 6_finish.rpt"
echo "design area: $area"
exit $status
