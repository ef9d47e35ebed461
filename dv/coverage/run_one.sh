#!/usr/bin/env bash
set -u
out=$1; build=$2; name=$3; seed=$4; shift 4
limit=${TEST_TIMEOUT:-900}
log=$out/logs/$name.log
data=$out/data/$name.dat
verdict=$out/logs/$name.verdict
plusargs=()
for word in "$@"; do
  case $word in
    -G*) ;;
    random_state=*)
      echo "FAIL coverage_run_$name (random start state is not supported here)" >"$verdict"
      exit 0
      ;;
    *) plusargs+=("$word") ;;
  esac
done
if [ "$(cat "$out/build/$build.status" 2>/dev/null)" != ok ]; then
  echo "FAIL coverage_run_$name (build $build failed, see $out/logs/build_$build.log)" >"$verdict"
  exit 0
fi

start=$(date +%s)
# The wall, user and system seconds of the run go to $name.cpu
TIMEFORMAT="$name $build %R %U %S"
{ time timeout "$limit" "$out/build/$build/sim" +verilator+seed+"$seed" \
  +verilator+coverage+file+"$data" "${plusargs[@]}" >"$log" 2>&1; } 2>"$out/logs/$name.cpu"
rc=$?
echo "run $name $build $(($(date +%s) - start)) s" >"$out/logs/$name.time"
if [ $rc -eq 0 ] && grep -qE "TEST( [a-z_0-9]+)? PASSED" "$log" &&
  ! grep -qE "TEST( [a-z_0-9]+)? FAILED" "$log" && [ -s "$data" ]; then
  echo "PASS coverage_run_$name" >"$verdict"
  exit 0
fi

# Only passing runs count towards coverage
rm -f "$data"
if [ $rc -eq 124 ]; then
  echo "FAIL coverage_run_$name (time-limit, see $log)" >"$verdict"
else
  echo "FAIL coverage_run_$name (exit $rc, see $log)" >"$verdict"
fi
