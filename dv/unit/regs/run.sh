#!/bin/bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/regs/unit}
cd "$root"
mkdir -p "$out"
configs=(
  "default:"
  "small:-GRANKS=1 -GGROUPS=4 -GGROUP_BITS=8 -GFINE_W=4"
  "wide:-GRANKS=4 -GGROUPS=20 -GGROUP_BITS=8 -GFINE_W=7 +define+GLY_ASAP7_MACROS"
)

# UNIT_CONFIG runs one configuration and UNIT_COVERAGE=0 builds without coverage
coverage=(-F dv/coverage/coverage.f)
if [ "${UNIT_COVERAGE:-1}" = 0 ]; then
  coverage=()
fi
if [ -n "${UNIT_CONFIG:-}" ]; then
  picked=()
  for config in "${configs[@]}"; do
    if [ "${config%%:*}" = "$UNIT_CONFIG" ]; then
      picked+=("$config")
    fi
  done
  if [ ${#picked[@]} = 0 ]; then
    echo "regs: unknown configuration $UNIT_CONFIG"
    exit 1
  fi
  configs=("${picked[@]}")
fi

pass=0
fail=0
for config in "${configs[@]}"; do
  name=${config%%:*}
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" ${config#*:} \
    "${coverage[@]}" -f dv/unit/regs/files.f --top-module gly_regs_tb -Mdir "$out/$name" > "$out/$name.build.log" 2>&1 || {
    tail -20 "$out/$name.build.log"
    exit 1
  }
  if "$out/$name/Vgly_regs_tb" +SEED=1 +verilator+coverage+file+"$out/$name.dat" > "$out/$name.log" 2>&1 && grep -q PASS "$out/$name.log"; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    tail -5 "$out/$name.log"
  fi
done
echo "regs: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
