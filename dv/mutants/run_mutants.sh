#!/usr/bin/env bash
set -u
table=$1
active=dv/mutants/active_units.txt
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p build
results=build/mutants_results.txt

# Rows with an equivalence proof start first, because the proof comes after a whole test and
# is the longest part of the run. A late start of one would set the wall time of the target.
tail -n +2 "$table" | while IFS=$'\t' read -r id unit rest; do
  if grep -qx "$unit" "$active"; then
    if grep -qP "^$id\t" dv/mutants/equivalent.txt; then order=0; else order=1; fi
    printf '%s\t%s\t%s\t%s\n' "$order" "$id" "$unit" "$rest"
  fi
done | sort -s -t$'\t' -k1,1n | cut -f2- | xargs -d '\n' -P "$jobs" -n 1 dv/mutants/run_one.sh >"$results"

sort -t_ -k2 "$results"
! grep -q "^FAIL" "$results"
