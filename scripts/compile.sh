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

compile() {
  if command -v ccache >/dev/null 2>&1; then
    ccache "$@"
  else
    "$@"
  fi
}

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

# the same arguments at -O0 with the plain header
slow_args() {
  local index
  for index in "${!args[@]}"; do
    case ${args[index]} in
      -O[1-9s] | -Ofast) args[index]=-O0 ;;
      *__pch.h.fast) args[index]=${args[index]%.fast} ;;
    esac
  done
}

if ! [[ $source == *.cpp && $source != *__Slow.cpp && " ${args[*]} " == *" -include "*"__pch.h.fast "* &&
  " ${args[*]} " != *" -O0 "* ]]; then
  compile "${args[@]}"
  exit
fi

# an output group is sorted by the files it includes, and a file without
# functions goes with the other code
folder=$(dirname "$source")
members=()
for name in $(grep -o '^#include "[^"]*\.cpp"' "$source" | cut -d'"' -f2); do
  members+=("$folder/$name")
done
[ ${#members[@]} = 0 ] && members=("$source")
processes=()
others=()
functions=0
for member in "${members[@]}"; do
  defined=$(grep -h '^[A-Za-z].*) {$' "$member")
  if [ -z "$defined" ]; then
    others+=("$member")
  elif grep -qv '^VlCoroutine ' <<<"$defined"; then
    others+=("$member")
    functions=1
  else
    processes+=("$member")
  fi
done

if [ ${#processes[@]} = 0 ]; then
  compile "${args[@]}"
  exit
fi
if [ $functions = 0 ]; then
  slow_args
  compile "${args[@]}"
  exit
fi

# The output groups of a unit testbench are not split, because its test
# processes drive the unit in every clock and ran half again as long at -O0.
if [ "${GLY_SPLIT_GROUPS:-0}" != 1 ]; then
  compile "${args[@]}"
  exit
fi

# Verilator puts test processes and evaluation code into one output group
# where they fall side by side, and such a group of the top-level testbench
# took minutes at -O2. It is compiled in two parts, test processes at -O0,
# and the parts are joined into the object that make expects. The optimized
# part comes first, so that its copies of shared inline functions are kept.
base=$(basename "$source" .cpp)
object=$base.o
for index in "${!args[@]}"; do
  [ "${args[index]}" = -o ] && object=${args[index + 1]}
done
part() {
  local name=$1
  shift
  {
    echo "// Verilated -*- C++ -*-"
    printf '#include "%s"\n' "${@##*/}"
  } >"$folder/${base}__$name.cpp"
}
part processes "${processes[@]}"
part others "${others[@]}"
stem=${object%.o}
fast=("${args[@]:0:${#args[@]}-1}")
slow_args
slow=("${args[@]:0:${#args[@]}-1}")
compile "${fast[@]}" -o "${stem}__others.o" "$folder/${base}__others.cpp" || exit
compile "${slow[@]}" -o "${stem}__processes.o" "$folder/${base}__processes.cpp" || exit
ld -r -o "$object" "${stem}__others.o" "${stem}__processes.o" || exit
if [ -f "${stem}__others.d" ]; then
  sed -e "s|^${stem}__[a-z]*\.o:|$object:|" "${stem}__others.d" "${stem}__processes.d" >"$stem.d"
fi
