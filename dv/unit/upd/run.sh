#!/bin/bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/upd/unit}
seed=${2:-1}

cd "$root"

# a single configuration, default, and UNIT_COVERAGE=0 builds without coverage
if [ -n "${UNIT_CONFIG:-}" ] && [ "$UNIT_CONFIG" != default ]; then
  echo "upd: unknown configuration $UNIT_CONFIG"
  exit 1
fi
coverage=(-F dv/coverage/coverage.f)
if [ "${UNIT_COVERAGE:-1}" = 0 ]; then
  coverage=()
fi

mkdir -p "$(dirname "$out")"
verilator --binary --timing -j "${JOBS:-2}" --x-assign unique --x-initial unique \
  "${coverage[@]}" --top-module gly_upd_tb -Mdir "$out" \
  rtl/gly_pkg.sv rtl/gly_cfg_if.sv rtl/gly_evt_if.sv rtl/gly_code_if.sv rtl/gly_shw_if.sv \
  rtl/gly_win_if.sv rtl/gly_upd_pick.sv rtl/gly_upd.sv \
  dv/unit/upd/gly_upd_bench.sv dv/unit/upd/gly_upd_tb.sv > "$out.log" 2>&1 || {
  cat "$out.log"
  exit 1
}
"$out/Vgly_upd_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +verilator+coverage+file+"$out/upd.dat"
