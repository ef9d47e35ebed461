#!/usr/bin/env bash
# Runs every line of a command list as one job of a make graph.
#
# Under a parent make that was given -j, the graph takes its job slots from the parent's jobserver,
# so that every CI target together runs no more jobs than the parent allows. Alone it runs
# JOBS at a time. Each command prints its own verdict, so a failing command does not stop the
# others and the graph's own exit status is not used.
set -u
list=$1
graph=$2
jobs=${3:-$(nproc)}

{
  goals=()
  number=0
  while IFS= read -r command; do
    [ -n "$command" ] || continue
    number=$((number + 1))
    goals+=("job_$number")
    printf 'job_%d:\n\t@%s || true\n' "$number" "${command//\$/\$\$}"
  done <"$list"
  echo ".PHONY: all ${goals[*]}"
  echo "all: ${goals[*]}"
} >"$graph"

case " ${MAKEFLAGS:-} " in
  *--jobserver-auth=* | *--jobserver-fds=*) parallel=() ;;
  *) parallel=(-j "$jobs") ;;
esac
make --no-print-directory -k "${parallel[@]}" -f "$graph" all
