#!/usr/bin/env bash
set -u
gls_list=$1
rtl_list=$2
jobs=${TEST_JOBS:-2}
mkdir -p build/logs
twins=build/logs/gls_twins.txt
: >"$twins"
status=0

# RTL TWINS
# A gate-level run named gls_NAME is compared with NAME of the regular list,
# which must have the same seed and arguments.
while read -r name list top seed args; do
  twin=${name#gls_}
  line=$(grep -E "^$twin[[:space:]]" "$rtl_list") || continue
  read -r _ twin_list twin_top twin_seed twin_args <<<"$line"
  if [ "$seed $(echo $args)" != "$twin_seed $(echo $twin_args)" ]; then
    echo "FAIL compare_$twin (seed or arguments differ from $name)"
    status=1
    continue
  fi
  echo "$line" >>"$twins"
done < <(grep -v '^\s*#' "$gls_list" | grep -v '^\s*$')

xargs -P "$jobs" -L 1 tools/run_test.sh <"$twins" >build/logs/results_gls_twins.txt

# CYCLE LINES
while read -r twin rest; do
  gls_log=build/logs/gls_$twin.log
  rtl_log=build/logs/$twin.log
  if ! grep -q "^PASS $twin$" build/logs/results_gls_twins.txt; then
    if grep -qE "TEST( [a-z_0-9]+)? PASSED" "$gls_log" 2>/dev/null; then
      echo "FAIL compare_$twin (the RTL run failed, see $rtl_log)"
      status=1
    else
      echo "SKIP compare_$twin (neither run passed)"
    fi
    continue
  fi
  if ! grep -qE "TEST( [a-z_0-9]+)? PASSED" "$gls_log" 2>/dev/null; then
    echo "SKIP compare_$twin (the gate-level run did not pass)"
    continue
  fi
  lines=$(grep -cE '^(CFEC_|TEST )' "$rtl_log")
  if diff <(grep -E '^(CFEC_|TEST )' "$rtl_log") <(grep -E '^(CFEC_|TEST )' "$gls_log") >/dev/null; then
    echo "PASS compare_$twin ($lines cycle lines alike)"
  else
    echo "FAIL compare_$twin (cycle lines differ, see $rtl_log and $gls_log)"
    status=1
  fi
done <"$twins"
exit $status
