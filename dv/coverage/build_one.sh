#!/usr/bin/env bash
set -u
out=$1; build=$2; list=$3; top=$4; shift 4
dir=$out/build/$build
log=$out/logs/build_$build.log
covers="dv/coverage/cfec_cover_cpl.sv dv/coverage/cfec_cover_codecon.sv
        dv/coverage/cfec_cover_stream.sv dv/coverage/cfec_cover_select.sv
        dv/coverage/cfec_cover_records.sv"
start=$(date +%s)
rm -f "$dir.status" "$dir.cpu"

extra=
if [ "$list" = dv/tests/top/top.f ]; then
  extra=$covers
fi

# VERILATE
# The wall, user and system seconds of each step go to $dir.cpu
TIMEFORMAT="$build verilate %R %U %S"
# shellcheck disable=SC2086
if ! { time verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --output-groups 24 --top-module "$top" "$@" \
  dv/coverage/coverage.vlt rtl/cfec.vlt -f "$list" $extra --Mdir "$dir" -o sim >"$log" 2>&1; } 2>>"$dir.cpu"; then
  echo failed >"$dir.status"
  exit 0
fi

# COMPILE
# Verilator inlines every harness task at every call of the test program, into coroutines of the
# initial blocks. These are over half of a top-level build's code and little of its run time, so
# when the compile units that hold mostly such code add up to 4 MB or more they compile at -O0,
# which builds four to five times faster than -O1. The rest evaluates the design every cycle and
# compiles at -O1, which builds in half the time of the default -Os and runs as fast. A small test
# program stays at -O1, because the 0.8 MB one of the sorter bench ran 12 times longer at -O0.
# "private" keeps an object's level from passing to the precompiled header that it needs.
awk '/^VM_CLASSES_FAST/ { fast = 1; next } fast && /^ +[A-Za-z]/ { print $1; next } { fast = 0 }' \
  "$dir/V${top}_classes.mk" |
  while read -r unit; do
    files=$dir/$unit.cpp
    case $unit in
      *_vm_classes_*) files=$(sed -n "s|^#include \"\\(.*\\)\"\$|$dir/\\1|p" "$dir/$unit.cpp") ;;
    esac
    # shellcheck disable=SC2086
    awk -v unit="$unit" 'FNR == 1 { initial = 0 }
      /^[A-Za-z].*\(.*\{$/ { initial = /___eval_initial__/ }
      { total += length($0) + 1; if (initial) part += length($0) + 1 }
      END { if (2 * part >= total) print unit, total }' $files
  done >"$dir/programs.txt"
{
  echo "include V$top.mk"
  echo "OPT_FAST = -O1"
  echo "OPT_SLOW = -O0"
  echo "OPT_GLOBAL = -O1"
  awk '{ units[NR] = $1; bytes += $2 }
    END {
      if (bytes < 4000000) exit
      for (i = 1; i <= NR; i++) {
        print units[i] ".o: private override OPT_FAST = -O0"
        print units[i] ".o: private override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)"
        print units[i] ".o: $(VK_PCH_H).slow.gch"
      }
    }' "$dir/programs.txt"
} >"$dir/levels.mk"

# RUNTIME
# Every build links the same run-time library objects, built with the same options, so the first
# build compiles them once under a lock and every build copies them. A copy is newer than its
# sources, so the build's own make leaves it alone.
runtime=$out/build/runtime
globals=$(sed -n '/^VM_GLOBAL_FAST/,/^$/s/^ *\([a-z_][a-z_]*\) *\\*$/\1.o/p' "$dir/V${top}_classes.mk" | xargs)
TIMEFORMAT="$build runtime %R %U %S"
# shellcheck disable=SC2016,SC2086
if ! { time flock "$runtime.lock" sh -c 'runtime=$1 dir=$2 top=$3; shift 3
  mkdir -p "$runtime" && cd "$runtime" || exit 1
  if [ ! -f runtime.mk ]; then
    cp "$dir/V$top.mk" "$dir/V${top}_classes.mk" . && echo "include V$top.mk" >runtime.mk || exit 1
  fi
  make -f runtime.mk OPT_FAST=-O1 OPT_GLOBAL=-O1 "$@" && cp "$@" "$dir/"' \
  sh "$runtime" "$PWD/$dir" "$top" $globals >>"$log" 2>&1; } 2>>"$dir.cpu"; then
  echo failed >"$dir.status"
  exit 0
fi

# The compile runs under the caller's make, so its jobs share the caller's job slots
TIMEFORMAT="$build compile %R %U %S"
if ! { time make -C "$dir" -f levels.mk >>"$log" 2>&1; } 2>>"$dir.cpu" || [ ! -x "$dir/sim" ]; then
  echo failed >"$dir.status"
  exit 0
fi
echo ok >"$dir.status"
echo "build $build $(($(date +%s) - start)) s" >"$dir.time"
