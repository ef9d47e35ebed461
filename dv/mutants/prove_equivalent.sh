#!/usr/bin/env bash
set -u
original=$1; mutated=$2; module=$3; parameters=$4
work=$(dirname "$mutated")/equivalence
mkdir -p "$work"
sed "s/^module $module\b/module ${module}_gold/" "$original" >"$work/gold.sv"
sed "s/^module $module\b/module ${module}_gate/" "$mutated" >"$work/gate.sv"
packages=$(grep "_pkg\.sv$" rtl/cfec.f | tr '\n' ' ')
cat >"$work/equiv.ys" <<SCRIPT
read_slang -DSYNTHESIS $packages $work/gold.sv $work/gate.sv --top ${module}_gold --top ${module}_gate $parameters
proc
memory
memory_map
opt_clean
equiv_make ${module}_gold ${module}_gate equiv
hierarchy -top equiv
flatten
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
SCRIPT
timeout "${EQUIV_TIMEOUT:-600}" yosys -q "$work/equiv.ys" >"$work/equiv.log" 2>&1
