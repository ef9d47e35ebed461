#!/usr/bin/env bash
set -u
out=${COVERAGE_DIR:-build/coverage}
tests=dv/tests/tests.txt
runs=${COVERAGE_RUNS:-dv/coverage/runs.txt}
jobs=${COVERAGE_JOBS:-$(nproc)}
status=0
start=$(date +%s)

rm -rf "$out/data" "$out/logs" "$out/annotated" "$out/build"
mkdir -p "$out/data" "$out/logs" "$out/build"

# RUN LIST
# A pattern leaves out random-state tests, tests at an L other than 8 and known failures
known=dv/tests/known_failures.txt
: >"$out/runs.txt"
while read -r name rest; do
  case $name in '' | \#*) continue ;; esac
  if [ -n "$rest" ]; then
    echo "$name $rest" >>"$out/runs.txt"
    continue
  fi
  lines=$(awk -v pattern="^${name//\*/.*}\$" '$1 !~ /^#/ && $1 ~ pattern' "$tests")
  if [ "$name" != "${name//\*/}" ]; then
    lines=$(echo "$lines" | grep -v 'random_state=' | grep -vE -- '-GL=([^8]|8[0-9])' |
      awk -v known="$known" 'BEGIN { while ((getline row < known) > 0) { split(row, f); skip[f[1]] } }
        !($1 in skip)')
  fi
  if [ -n "$lines" ]; then
    echo "$lines" >>"$out/runs.txt"
  else
    echo "FAIL coverage_list ($name is not in $tests)"
    status=1
  fi
done <"$runs"
if [ -n "$(cut -d' ' -f1 "$out/runs.txt" | sort | uniq -d)" ]; then
  echo "FAIL coverage_list (runs listed twice: $(cut -d' ' -f1 "$out/runs.txt" | sort | uniq -d | xargs))"
  status=1
fi

# The build of a run is named after its bench and its parameters
build_of() {
  local list=$1; shift
  local name
  name=$(basename "$(dirname "$list")")
  for word in "$@"; do
    case $word in -G*) name="${name}_${word#-G}" ;; esac
  done
  echo "${name//=/}"
}

# JOB GRAPH
# One make graph holds every build and run, so each run starts once its own build is done, and the
# compile jobs of the builds share the same slots. Top-level runs are listed first because they
# and their builds take longest.
graph=$out/jobs.mk
declare -A built
goals=()
{
  echo ".PHONY: all"
  while read -r name list top seed args; do
    # shellcheck disable=SC2086
    build=$(build_of "$list" $args)
    if [ -z "${built[$build]:-}" ]; then
      built[$build]=1
      # shellcheck disable=SC2086
      printf 'build_%s:\n\t+@dv/coverage/build_one.sh %s %s %s %s %s\n' "$build" "$out" "$build" \
        "$list" "$top" "$(echo $args | tr ' ' '\n' | grep '^-G' | xargs)"
    fi
    printf 'run_%s: build_%s\n\t@dv/coverage/run_one.sh %s %s %s %s %s\n' "$name" "$build" "$out" \
      "$build" "$name" "$seed" "$args"
  done < <(grep ' dv/tests/top/top.f ' "$out/runs.txt"; grep -v ' dv/tests/top/top.f ' "$out/runs.txt")
} >"$graph.body"
while read -r name rest; do goals+=("run_$name"); done \
  < <(grep ' dv/tests/top/top.f ' "$out/runs.txt"; grep -v ' dv/tests/top/top.f ' "$out/runs.txt")
{
  echo "all: ${goals[*]}"
  cat "$graph.body"
} >"$graph"
rm -f "$graph.body"

# Under a parent make given -j, the graph takes its slots from the parent's jobserver
case " ${MAKEFLAGS:-} " in
  *--jobserver-auth=* | *--jobserver-fds=*) parallel=() ;;
  *) parallel=(-j "$jobs") ;;
esac
make -k "${parallel[@]}" -f "$graph" all >"$out/logs/make.log" 2>&1 || status=1

# VERDICTS
for build in "${!built[@]}"; do
  if [ "$(cat "$out/build/$build.status" 2>/dev/null)" != ok ]; then
    echo "FAIL coverage_build_$build (see $out/logs/build_$build.log)"
    status=1
  fi
done
while read -r name rest; do
  verdict=$(cat "$out/logs/$name.verdict" 2>/dev/null)
  [ -n "$verdict" ] || verdict="FAIL coverage_run_$name (no verdict, see $out/logs/make.log)"
  echo "$verdict"
  case $verdict in PASS*) ;; *) status=1 ;; esac
done <"$out/runs.txt"
cat "$out"/build/*.time "$out"/logs/*.time 2>/dev/null >"$out/times.txt"
# CPU seconds (user and system) of every build step and run
cat "$out"/build/*.cpu "$out"/logs/*.cpu 2>/dev/null >"$out/cpu.txt"
awk '$2 ~ /^(verilate|runtime|compile)$/ { builds += $4 + $5; next } { runs += $4 + $5 }
  END { printf "coverage CPU: builds %d s, runs %d s\n", builds, runs }' "$out/cpu.txt"
echo "coverage builds and runs: $(($(date +%s) - start)) s"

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
  --filelist rtl/cfec.f --report "$out/report.txt" || status=1
echo "coverage run time: $(($(date +%s) - start)) s (report in $out/report.txt)"
exit $status
