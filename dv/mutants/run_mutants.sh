#!/usr/bin/env bash
set -u
table=$1
active=dv/mutants/active_units.txt
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p build
results=build/mutants_results.txt

tail -n +2 "$table" | while IFS=$'\t' read -r id unit rest; do
  if grep -qx "$unit" "$active"; then
    printf '%s\t%s\t%s\n' "$id" "$unit" "$rest"
  fi
done | xargs -d '\n' -P "$jobs" -n 1 dv/mutants/run_one.sh >"$results"

sort -t_ -k2 "$results"
! grep -q "^FAIL" "$results"
