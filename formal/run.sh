#!/usr/bin/env bash
# Runs every task of every proof file as its own job and prints one verdict a task.
set -u
jobs=${FORMAL_JOBS:-$(nproc)}
out=build/formal
rm -rf "$out"
mkdir -p "$out"

# JOBS
# A file without tasks runs as one job. Each task holds one core, because the job graph runs
# sby on one task at a time. Each task has a prefix of its own, because sby keeps a status
# database under the prefix, and two tasks that created one database at once failed with
# "no such table".
for file in formal/*/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(sby --dumptasks "$file") || { echo "FAIL formal_$name (tasks not listed)"; exit 1; }
  for task in ${tasks:-all}; do
    label=$name${tasks:+_$task}
    mkdir -p "$out/$label"
    echo "sby -f -j 1 --prefix $out/$label/run $file ${tasks:+$task} >$out/$label.log 2>&1; echo \$? >$out/$label.rc"
    echo "$label" >>"$out/labels.txt"
  done
done >"$out/jobs.txt"
dv/run_jobs.sh "$out/jobs.txt" "$out/jobs.mk" "$jobs"

# VERDICTS
status=0
while read -r label; do
  if [ "$(cat "$out/$label.rc" 2>/dev/null)" = 0 ]; then
    echo "PASS formal_$label"
  else
    echo "FAIL formal_$label (see $out/$label.log)"
    status=1
  fi
done <"$out/labels.txt"
exit $status
