#!/usr/bin/env bash
set -u
name=$1; list=$2; top=$3; seed=$4; shift 4
args=()
for word in "$@"; do
  case $word in
    random_state=*) args+=("--two-state=random:$seed" "--two-state-module" "${word#random_state=}") ;;
    stop_on_failure) args+=("--stop-after-errors" "1" "+stop_on_failure") ;;
    *) args+=("$word") ;;
  esac
done
mkdir -p build/logs
log=build/logs/$name.log
limit=${TEST_TIMEOUT:-900}
# One simulation thread, because the test lists run one simulation per core. The code builder
# still takes a second thread for part of the run (see tools/README.rst).
TIMEFORMAT='%R %U %S'
{ time timeout "$limit" poppy sim --threads 1 --build-threads 1 -f "$list" --top "$top" --seed "$seed" "${args[@]}" \
    >"$log" 2>&1; } 2>"build/logs/$name.time"
rc=$?
if [ $rc -eq 0 ] && grep -qE "TEST( [a-z_0-9]+)? PASSED" "$log" && ! grep -qE "TEST( [a-z_0-9]+)? FAILED" "$log"; then
  echo "PASS $name"
  exit 0
fi
if [ $rc -eq 124 ]; then
  reason=time-limit
elif grep -qE "TEST( [a-z_0-9]+)? FAILED|^ERROR: |^FATAL: " "$log"; then
  reason=checks
elif grep -q ": error: " "$log"; then
  reason=build
else
  reason=no-verdict
fi
echo "FAIL $name ($reason, see $log)"
exit 1
