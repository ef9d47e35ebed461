#!/usr/bin/env bash
set -u
out=build/coverage
tests=dv/tests/tests.txt
runs=dv/coverage/runs.txt
jobs=${COVERAGE_JOBS:-3}
limit=${TEST_TIMEOUT:-900}
covers="dv/coverage/cfec_cover_cpl.sv dv/coverage/cfec_cover_codecon.sv
        dv/coverage/cfec_cover_stream.sv dv/coverage/cfec_cover_select.sv"
status=0
start=$(date +%s)

rm -rf "$out/data" "$out/logs" "$out/annotated"
mkdir -p "$out/data" "$out/logs" "$out/build"

# RUN LIST
: >"$out/runs.txt"
while read -r name rest; do
  case $name in '' | \#*) continue ;; esac
  if [ -n "$rest" ]; then
    echo "$name $rest" >>"$out/runs.txt"
  elif line=$(awk -v name="$name" '$1 == name' "$tests") && [ -n "$line" ]; then
    echo "$line" >>"$out/runs.txt"
  else
    echo "FAIL coverage_list ($name is not in $tests)"
    status=1
  fi
done <"$runs"

# The build of a run is named after its file list and its parameters
build_of() {
  local list=$1; shift
  local name
  name=$(basename "$(dirname "$list")")
  for word in "$@"; do
    case $word in -G*) name="${name}_${word#-G}" ;; esac
  done
  echo "${name//=/}"
}

# BUILDS
# The top level compiles at -O1, which builds in half the time of the default -Os and runs as
# fast. Unit benches compile at -O0 because the decision bench makes one 20 MB function that
# takes over 15 minutes at -O1, and unit runs are short. The top-level builds start first.
build_one() {
  local build=$1 list=$2 top=$3; shift 3
  local extra= level=0
  if [ "$list" = dv/tests/top/top.f ]; then
    extra=$covers
    level=1
  fi
  # shellcheck disable=SC2086
  if verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style -j 1 --output-groups 12 \
    -MAKEFLAGS "OPT_FAST=-O$level OPT_SLOW=-O0 OPT_GLOBAL=-O1" --top-module "$top" "$@" \
    rtl/cfec.vlt -f "$list" $extra --Mdir "$out/build/$build" -o sim \
    >"$out/logs/build_$build.log" 2>&1; then
    echo ok >"$out/build/$build.status"
  else
    echo "FAIL coverage_build_$build (see $out/logs/build_$build.log)"
    echo failed >"$out/build/$build.status"
  fi
}

declare -A built
running=0
while read -r name list top seed args; do
  # shellcheck disable=SC2086
  build=$(build_of "$list" $args)
  [ -n "${built[$build]:-}" ] && continue
  built[$build]=1
  rm -f "$out/build/$build.status"
  # shellcheck disable=SC2086
  build_one "$build" "$list" "$top" $(echo $args | tr ' ' '\n' | grep '^-G') &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done < <(grep ' dv/tests/top/top.f ' "$out/runs.txt"; grep -v ' dv/tests/top/top.f ' "$out/runs.txt")
wait
for build in "${!built[@]}"; do
  [ "$(cat "$out/build/$build.status" 2>/dev/null)" = ok ] || status=1
done

# RUNS
run_one() {
  local name=$1 list=$2 top=$3 seed=$4; shift 4
  local build log plusargs=() rc
  build=$(build_of "$list" "$@")
  log=$out/logs/$name.log
  for word in "$@"; do
    case $word in
      -G*) ;;
      random_state=*) echo "FAIL $name (random start state is not supported here)"; return 1 ;;
      *) plusargs+=("$word") ;;
    esac
  done
  if [ "$(cat "$out/build/$build.status" 2>/dev/null)" != ok ]; then
    echo "FAIL $name (build $build failed)"
    return 1
  fi
  timeout "$limit" "$out/build/$build/sim" +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/data/$name.dat" "${plusargs[@]}" >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -qE "TEST( [a-z_0-9]+)? PASSED" "$log" &&
    ! grep -qE "TEST( [a-z_0-9]+)? FAILED" "$log" && [ -s "$out/data/$name.dat" ]; then
    echo "PASS $name"
    return 0
  fi
  # Only passing runs count towards coverage
  rm -f "$out/data/$name.dat"
  [ $rc -eq 124 ] && echo "FAIL $name (time-limit, see $log)" && return 1
  echo "FAIL $name (see $log)"
  return 1
}

running=0
while read -r name list top seed args; do
  # shellcheck disable=SC2086
  run_one "$name" "$list" "$top" "$seed" $args >"$out/logs/$name.verdict" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done <"$out/runs.txt"
wait

while read -r name rest; do
  verdict=$(cat "$out/logs/$name.verdict" 2>/dev/null)
  [ -n "$verdict" ] || verdict="FAIL $name (no verdict)"
  case $verdict in PASS*) ;; *) echo "$verdict"; status=1 ;; esac
done <"$out/runs.txt"
total=$(grep -c . "$out/runs.txt")
passed=$(cat "$out"/logs/*.verdict 2>/dev/null | grep -c '^PASS')
echo "coverage runs: $passed of $total passed"

# MERGE AND REPORT
data=$(ls "$out"/data/*.dat 2>/dev/null)
if [ -z "$data" ]; then
  echo "FAIL coverage (no coverage data)"
  exit 1
fi
# shellcheck disable=SC2086
if ! verilator_coverage --write "$out/merged.dat" $data >"$out/logs/merge.log" 2>&1 ||
  ! verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
    >>"$out/logs/merge.log" 2>&1; then
  echo "FAIL coverage_merge (see $out/logs/merge.log)"
  exit 1
fi

"${PYTHON:-python3}" dv/coverage/summarize.py --data "$out/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --report "$out/report.txt" || status=1
echo "coverage run time: $(($(date +%s) - start)) s (report in $out/report.txt)"
exit $status
