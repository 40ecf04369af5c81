#!/bin/bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/regs/unit}
cd "$root"
mkdir -p "$out"
pass=0
fail=0
for config in "default:" "small:-GRANKS=1 -GGROUPS=4 -GGROUP_BITS=8 -GFINE_W=4" \
  "wide:-GRANKS=4 -GGROUPS=20 -GGROUP_BITS=8 -GFINE_W=7 +define+GLY_ASAP7_MACROS"; do
  name=${config%%:*}
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" ${config#*:} \
    -F dv/coverage/coverage.f -f dv/unit/regs/files.f --top-module gly_regs_tb -Mdir "$out/$name" > "$out/$name.build.log" 2>&1 || {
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
