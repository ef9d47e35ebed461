#!/usr/bin/env bash
set -u
name=$1
dir=$2
results=$dir/results.rpt
log=$dir/synth.log

field() { awk -v key="$1" 'index($0, key " ") == 1 { print $NF; exit }' "$results"; }

if [[ ! -s $results ]]; then
  echo "FAIL synth_$name (no results, see $log)"
  exit 1
fi
cells=$(field cells)
registers=$(field registers)
slack=$(field "worst slack")
estimate=$(grep -o '\[FLOW-04[02]\].*' "$log" | head -1)
if [[ -z $cells || -z $slack || $slack == none || -z $estimate ]]; then
  echo "FAIL synth_$name (unparsed results, see $dir)"
  exit 1
fi

summary="$cells cells, $registers registers, worst slack $slack ps"
if awk -v slack="$slack" 'BEGIN { exit !(slack >= 0) }' && [[ $estimate == *"is met"* ]]; then
  echo "PASS synth_$name ($summary)"
else
  echo "FAIL synth_$name ($summary; ${estimate#*\] })"
  exit 1
fi
