#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/lvl}
seed=${SEED:-1}
jobs=$(nproc)

sources=(
  "$root/rtl/gly_pkg.sv"
  "$root/rtl/gly_cfg_if.sv"
  "$root/rtl/gly_code_if.sv"
  "$root/rtl/gly_shw_if.sv"
  "$root/rtl/gly_cres_if.sv"
  "$root/rtl/gly_step_if.sv"
  "$root/rtl/gly_lvl_edge.sv"
  "$root/rtl/gly_lvl_gate.sv"
  "$root/rtl/gly_lvl.sv"
  "$root/dv/unit/lvl/gly_lvl_tb_pkg.sv"
  "$root/dv/unit/lvl/gly_lvl_tb.sv"
)

configs=(
  "default -GRANKS=2 -GGROUPS=20 -GGROUP_BITS=4 -GFINE_W=6"
  "small -GRANKS=1 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=5"
  "wide -GRANKS=4 -GGROUPS=8 -GGROUP_BITS=8 -GFINE_W=7"
  "proof -GRANKS=2 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=4"
)

# UNIT_CONFIG runs one configuration and UNIT_COVERAGE=0 builds without coverage
coverage=(-F "$root/dv/coverage/coverage.f")
if [ "${UNIT_COVERAGE:-1}" = 0 ]; then
  coverage=()
fi
if [ -n "${UNIT_CONFIG:-}" ]; then
  picked=()
  for config in "${configs[@]}"; do
    if [ "${config%% *}" = "$UNIT_CONFIG" ]; then
      picked+=("$config")
    fi
  done
  if [ ${#picked[@]} = 0 ]; then
    echo "lvl: unknown configuration $UNIT_CONFIG"
    exit 1
  fi
  configs=("${picked[@]}")
fi

run_one() {
  local suite=$1
  shift
  if ! verilator --binary --timing -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
    -Wno-UNDRIVEN -Wno-SYMRSVDWORD -j "$(((jobs + 3) / 4))" -O2 "${coverage[@]}" --top-module gly_lvl_tb "$@" \
    --Mdir "$build/$suite" -o sim "${sources[@]}" >"$build/$suite.build.log" 2>&1; then
    { cat "$build/$suite.build.log"; echo "0 passed, 1 failed"; } >"$build/$suite.log"
    return
  fi
  "$build/$suite/sim" +suite="$suite" +seed="$seed" +verilator+coverage+file+"$build/$suite.dat" >"$build/$suite.log" 2>&1
}

mkdir -p "$build"
for config in "${configs[@]}"; do
  read -r suite params <<<"$config"
  # shellcheck disable=SC2086
  run_one "$suite" $params &
done
wait

passed=0
failed=0
for config in "${configs[@]}"; do
  read -r suite _ <<<"$config"
  cat "$build/$suite.log"
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$build/$suite.log" | tail -n 1)
  [ -n "$counts" ] || counts="0 passed, 1 failed"
  passed=$((passed + $(awk '{print $1}' <<<"$counts")))
  failed=$((failed + $(awk '{print $3}' <<<"$counts")))
done
echo "lvl: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
