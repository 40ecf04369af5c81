#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/eye}
seed=${SEED:-1}
jobs=$(( ($(nproc) + 2) / 3 ))

sources=(
  "$root/rtl/gly_pkg.sv"
  "$root/rtl/gly_cfg_if.sv"
  "$root/rtl/gly_evt_if.sv"
  "$root/rtl/gly_code_if.sv"
  "$root/rtl/gly_shw_if.sv"
  "$root/rtl/gly_cres_if.sv"
  "$root/rtl/gly_step_if.sv"
  "$root/rtl/gly_eye_lane.sv"
  "$root/rtl/gly_eye_vref.sv"
  "$root/rtl/gly_eye.sv"
  "$root/dv/unit/eye/gly_eye_tb_pkg.sv"
  "$root/dv/unit/eye/gly_eye_tb.sv"
)

configs=(
  "small -GRANKS=2 -GGROUPS=4 -GGROUP_BITS=4 -GFINE_W=5"
  "wide -GRANKS=4 -GGROUPS=4 -GGROUP_BITS=8 -GFINE_W=7"
  "default -GRANKS=2 -GGROUPS=20 -GGROUP_BITS=4 -GFINE_W=6"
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
    echo "eye: unknown configuration $UNIT_CONFIG"
    exit 1
  fi
  configs=("${picked[@]}")
fi

build_one() {
  local suite=$1
  shift
  verilator --binary --timing -Wall -Wno-DECLFILENAME -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
    -Wno-UNDRIVEN -Wno-SYMRSVDWORD -j "$jobs" -O2 "${coverage[@]}" --top-module gly_eye_tb "$@" \
    --Mdir "$build/$suite" -o sim "${sources[@]}" >"$build/$suite.build.log" 2>&1 ||
    { cat "$build/$suite.build.log"; return 1; }
}

mkdir -p "$build"
pids=()
for config in "${configs[@]}"; do
  read -r suite params <<<"$config"
  # shellcheck disable=SC2086
  build_one "$suite" $params &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid"
done

passed=0
failed=0
for config in "${configs[@]}"; do
  read -r suite _ <<<"$config"
  "$build/$suite/sim" +suite="$suite" +seed="$seed" +verilator+coverage+file+"$build/$suite.dat" >"$build/$suite.log" 2>&1 || true
  grep -E '^(PASS|FAIL|ERROR)' "$build/$suite.log" || true
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/$suite.log" || echo "0 passed, 1 failed")
  passed=$((passed + $(awk '{print $1}' <<<"$counts")))
  failed=$((failed + $(awk '{print $3}' <<<"$counts")))
done
echo "eye: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
