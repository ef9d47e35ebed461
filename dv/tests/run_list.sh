#!/usr/bin/env bash
set -u
list=$1
known=dv/tests/known_failures.txt
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p build/logs
results=build/logs/results_$(basename "$list" .txt).txt

# One job a test
commands=build/logs/jobs_$(basename "$list" .txt).txt
grep -v '^\s*#' "$list" | grep -v '^\s*$' | sed 's|^|tools/run_test.sh |' >"$commands"
dv/run_jobs.sh "$commands" "${commands%.txt}.mk" "$jobs" >"$results"

passed=0; failed=0; known_failed=0
while read -r verdict name rest; do
  if grep -q "^$name\b" "$known" 2>/dev/null; then
    if [ "$verdict" = PASS ]; then
      echo "PASS $name (listed as a known issue, now passing)"
      passed=$((passed + 1))
    else
      echo "KNOWN $name $rest"
      known_failed=$((known_failed + 1))
    fi
  elif [ "$verdict" = PASS ]; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name $rest"
    failed=$((failed + 1))
  fi
done < <(sort -k2 "$results")

expected=$(grep -v '^\s*#' "$list" | grep -cv '^\s*$')
seen=$((passed + failed + known_failed))
if [ "$seen" -ne "$expected" ]; then
  echo "FAIL run_list: $expected tests listed, $seen reported"
  failed=$((failed + expected - seen))
fi
echo "tests: $passed passed, $failed failed, $known_failed known issues"
[ "$failed" -eq 0 ]
