#!/usr/bin/env bash
set -u
table=$1
active=dv/mutants/active_units.txt
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p build
results=build/mutants_results.txt

# One job a row. Rows with an equivalence proof start first, because the proof comes after a
# whole test and is the longest part of the run. A late start of one would set the wall time of
# the target.
commands=build/mutants_jobs.txt
tail -n +2 "$table" | while IFS=$'\t' read -r id unit rest; do
  if grep -qx "$unit" "$active"; then
    if grep -qP "^$id\t" dv/mutants/equivalent.txt; then order=0; else order=1; fi
    echo "$order dv/mutants/run_one.sh $id"
  fi
done | sort -s -k1,1n | cut -d' ' -f2- >"$commands"
dv/run_jobs.sh "$commands" build/mutants_jobs.mk "$jobs" >"$results"

sort -t_ -k2 "$results"
! grep -q "^FAIL" "$results"
