#!/usr/bin/env bash
# Verilator runs every C++ compile through this script (OBJCACHE). A file whose
# functions are all coroutines holds test processes, which the optimizer takes
# many minutes over and which run rarely, so it is compiled at -O0. It reads
# the plain header then, because the precompiled one of the other files was
# built at their level and GCC refuses it at another. Such a file also emits
# -O0 copies of the runtime's inline functions, which the linker may pick for
# every caller, so dv/tb/gly_inline.cpp supplies optimized copies ahead of
# them. Every compile goes through ccache where it is installed.

args=("$@")
source=${args[-1]}

# one level for every file of a build, precompiled header included
if [ -n "${GLY_CXX_OPT:-}" ]; then
  for index in "${!args[@]}"; do
    case ${args[index]} in
      -O[0-9s] | -Ofast) args[index]=$GLY_CXX_OPT ;;
    esac
  done
fi

# the runtime's inline functions, linked first
if [[ $source == *gly_inline.cpp ]]; then
  args=("${args[@]:0:${#args[@]}-1}" -O2 -fkeep-inline-functions "$source")
fi

test_processes() {
  local files=("$1")
  local folder
  folder=$(dirname "$1")
  for name in $(grep -o '^#include "[^"]*\.cpp"' "$1" | cut -d'"' -f2); do
    files+=("$folder/$name")
  done
  local defined
  defined=$(grep -h '^[A-Za-z].*) {$' "${files[@]}")
  [ -n "$defined" ] && ! grep -qv '^VlCoroutine ' <<<"$defined"
}

if [[ $source == *.cpp && $source != *__Slow.cpp && " ${args[*]} " == *" -include "*"__pch.h.fast "* &&
  " ${args[*]} " != *" -O0 "* ]] && test_processes "$source"; then
  for index in "${!args[@]}"; do
    case ${args[index]} in
      -O[1-9s] | -Ofast) args[index]=-O0 ;;
      *__pch.h.fast) args[index]=${args[index]%.fast} ;;
    esac
  done
fi

if command -v ccache >/dev/null 2>&1; then
  exec ccache "${args[@]}"
fi
exec "${args[@]}"
