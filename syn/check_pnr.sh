#!/usr/bin/env bash
# one line per laid-out unit, failing on a missing report or figure, an
# unrouted net, a router DRC violation or negative slack
set -uo pipefail
build=$1
shift
status=0

fail() { echo "FAIL $*"; status=1; }

# first slack of a report section, "== <name>"
slack() {
  awk -v h="== $2" '$0==h{f=1;next} /^== /{f=0} f && /slack \(/{print $1; exit}' "$1"
}

for unit in "$@"; do
  logs=$build/logs/asap7/$unit/base
  reports=$build/reports/asap7/$unit/base
  line="$unit:"
  missing=0
  need() {
    if [ -z "$2" ]; then
      fail "$unit: no $1"
      missing=1
    fi
    line="$line $1 ${2:-?}"
  }

  stat=$reports/synth_stat.txt
  [ -f "$stat" ] || fail "$unit: missing $stat"
  need cells "$(grep -oP '^\s*\K[0-9]+(?= +[0-9.E+-]+ +cells$)' "$stat" 2>/dev/null | tail -1)"
  macros=$(grep -oP '^\s*\K[0-9]+(?= .*fakeram7_256x32)' "$stat" 2>/dev/null | tail -1)
  [ -f "$stat" ] && line="$line macros ${macros:-0}"
  need area "$(grep -oP 'Design area \K[0-9.]+' "$logs/6_report.log" 2>/dev/null | tail -1)"

  timing=$reports/pnr_timing.rpt
  [ -f "$timing" ] || fail "$unit: missing $timing"
  for corner in WC BC; do
    for delay in max min; do
      value=$(slack "$timing" "corner $corner $delay" 2>/dev/null)
      need "$corner-$delay" "$value"
      [ -n "$value" ] && awk -v s="$value" 'BEGIN{exit !(s < 0)}' && fail "$unit: negative $delay slack at $corner"
    done
  done

  route_log=$logs/5_2_route.log
  drc=$(grep -oP 'Number of violations = \K[0-9]+' "$route_log" 2>/dev/null | tail -1)
  grep -qs "Complete detail routing" "$route_log" || fail "$unit: detailed routing did not complete"
  need drc "$drc"
  [ "${drc:-0}" = 0 ] || fail "$unit: router DRC violations"
  unrouted=$(grep -oP '^unrouted nets: \K[0-9]+' "$timing" 2>/dev/null | tail -1)
  need unrouted "$unrouted"
  [ "${unrouted:-0}" = 0 ] || fail "$unit: unrouted nets"

  for path in phyupd_ack ledger_head; do
    if grep -qs "^== path $path" "$timing"; then
      need "$path-WC" "$(slack "$timing" "path $path WC max")"
    fi
  done
  echo "$line"
done
exit $status
