#!/usr/bin/env bash
set -u
original=$1; mutated=$2; module=$3; parameters=$4
work=$(dirname "$mutated")/equivalence
mkdir -p "$work"
sed "s/^module $module\b/module ${module}_gold/" "$original" >"$work/gold.sv"
sed "s/^module $module\b/module ${module}_gate/" "$mutated" >"$work/gate.sv"
packages=$(grep "_pkg\.sv$" rtl/cfec.f | tr '\n' ' ')

# A proof gets 30 minutes of wall time, because CI runs it beside coverage and the tests. M46 and
# M59 take 1.5 and 3 minutes alone and ran past 10 minutes there.
timeout_s=${EQUIV_TIMEOUT:-1800}

# MATCHED SIGNALS
# Every signal of the same name must match, by induction over two cycles.
if [[ " $parameters " != *" --from-reset "* ]]; then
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
  timeout "$timeout_s" yosys -q "$work/equiv.ys" >"$work/equiv.log" 2>&1
  exit
fi

# PORTS FROM RESET
# Only the ports must match, from a start with every flop at zero in both copies and any inputs,
# reset included. A mutated reset value can leave internal signals different while idle, which
# the matched-signal check cannot accept. Each submodule named with --blackboxed-module is cut
# out: its outputs become inputs shared by both copies and its inputs are compared as outputs.
slang_options=${parameters/--from-reset/}
cuts=$(grep -oP -- "--blackboxed-module \K\S+" <<<"$parameters" | sed 's/^/t:/' | tr '\n' ' ')
sources=$(grep -vx "$original" rtl/cfec.f | tr '\n' ' ')
cat >"$work/equiv.ys" <<SCRIPT
read_slang -DSYNTHESIS --ignore-assertions $sources $work/gold.sv $work/gate.sv --top ${module}_gold --top ${module}_gate $slang_options
proc
opt_clean
${cuts:+expose -evert $cuts}
memory
memory_map
opt
miter -equiv -flatten -ignore_gold_x ${module}_gold ${module}_gate miter
hierarchy -top miter
opt -fast
setundef -undriven -zero
setundef -zero -init
techmap
opt -fast
dffunmap
aigmap
setundef -zero
setundef -undriven -zero
write_aiger -zinit $work/miter.aig
SCRIPT
{
  timeout "$timeout_s" yosys -q "$work/equiv.ys" &&
    timeout "$timeout_s" yosys-abc -c "read_aiger $work/miter.aig; strash; print_stats; dprove"
} >"$work/equiv.log" 2>&1 || exit 1

# A miter left without flops was emptied by the flow, which proves nothing
grep -qP "lat = +[1-9]" "$work/equiv.log" && grep -q "^Networks are equivalent" "$work/equiv.log"
