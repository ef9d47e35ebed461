#!/usr/bin/env bash
set -u
out=$1; build=$2; list=$3; top=$4; shift 4
dir=$out/build/$build
log=$out/logs/build_$build.log
covers="dv/coverage/cfec_cover_cpl.sv dv/coverage/cfec_cover_codecon.sv
        dv/coverage/cfec_cover_stream.sv dv/coverage/cfec_cover_select.sv
        dv/coverage/cfec_cover_records.sv"
start=$(date +%s)
rm -f "$dir.status"

extra=
if [ "$list" = dv/tests/top/top.f ]; then
  extra=$covers
fi

# VERILATE
# shellcheck disable=SC2086
if ! verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --output-groups 24 --top-module "$top" "$@" \
  rtl/cfec.vlt -f "$list" $extra --Mdir "$dir" -o sim >"$log" 2>&1; then
  echo failed >"$dir.status"
  exit 0
fi

# COMPILE
# Everything compiles at -O1, which builds in half the time of the default -Os and runs as fast,
# except files of over 4 MB. These hold testbench code that Verilator inlines into one function
# (the harness tasks of the top level, the cases of the decision bench), which takes minutes at
# -O1 and ten times less at -O0, for runs about a fifth slower. Such a file also skips the
# precompiled header, which is built at -O1.
{
  echo "include V$top.mk"
  find "$dir" -maxdepth 1 -name '*.cpp' ! -name '*Slow*' -size +4M -printf '%f\n' | sed 's/\.cpp$/.o/' |
    while read -r object; do
      echo "$object: override OPT_FAST = -O0"
      echo "$object: override VK_PCH_I_FAST ="
    done
} >"$dir/levels.mk"

# The compile runs under the caller's make, so its jobs share the caller's job slots
if ! make -C "$dir" -f levels.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 >>"$log" 2>&1 ||
  [ ! -x "$dir/sim" ]; then
  echo failed >"$dir.status"
  exit 0
fi
echo ok >"$dir.status"
echo "build $build $(($(date +%s) - start)) s" >"$dir.time"
