#!/usr/bin/env bash
set -u
original=$1; mutated=$2; module=$3; parameters=$4
work=$(dirname "$mutated")/equivalence
mkdir -p "$work"
sed "s/^module $module\b/module ${module}_gold/" "$original" >"$work/gold.sv"
sed "s/^module $module\b/module ${module}_gate/" "$mutated" >"$work/gate.sv"
packages=$(grep "_pkg\.sv$" rtl/cfec.f | tr '\n' ' ')

# A proof gets 30 minutes of wall time, because CI runs it beside coverage and the tests. M46 and
# M59, the longest, take about two minutes and one minute alone.
timeout_s=${EQUIV_TIMEOUT:-1800}

# MATCHED SIGNALS
# Every signal of the same name must match, by induction over two cycles.
# Constant tables stay $bmux cells (memory -norom), because as ROMs mapped to mux trees they made
# the M59 design more than twice as large. Combinational cells with the same inputs in both
# copies are merged before the proof, so a matched signal that both copies drive through the
# same logic is proven by construction and equiv_simple only searches the cones that differ.
# Flops and $equiv cells are not merged, so the matched signals and their induction are unchanged.
if [[ " $parameters " != *" --from-reset "* ]]; then
  cat >"$work/equiv.ys" <<SCRIPT
read_slang -DSYNTHESIS --threads 1 $packages $work/gold.sv $work/gate.sv --top ${module}_gold --top ${module}_gate $parameters
proc
memory -norom
memory_map
opt_clean
equiv_make ${module}_gold ${module}_gate equiv
hierarchy -top equiv
flatten
opt_clean
opt_merge t:* t:\$equiv t:\$*ff* t:\$*latch* %u %u %d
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
# The miter compares every output bit. With -ignore_gold_x, the later setundef turned its test for
# x into a test for 0, which hid every bit that is 0 in the original and 1 in the mutant.
slang_options=${parameters/--from-reset/}
cuts=$(grep -oP -- "--blackboxed-module \K\S+" <<<"$parameters" | sed 's/^/t:/' | tr '\n' ' ')
sources=$(grep -vx "$original" rtl/cfec.f | tr '\n' ' ')
cat >"$work/equiv.ys" <<SCRIPT
read_slang -DSYNTHESIS --threads 1 --ignore-assertions $sources $work/gold.sv $work/gate.sv --top ${module}_gold --top ${module}_gate $slang_options
proc
opt_clean
${cuts:+expose -evert $cuts}
memory
memory_map
opt
miter -equiv -flatten ${module}_gold ${module}_gate miter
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

# The steps ahead of dprove are its own first steps, up to the 4-frame signal correspondence,
# without its 1- and 2-frame rounds, which removed almost nothing on M46 and took two thirds of
# its time. When the correspondence empties the miter of flops, dprove ends with a combinational
# check and prints UNSATISFIABLE for a proof.
reduce="dretime -m; lcorr; fraig; dretime; dc2; scorr -F 4"
{
  timeout "$timeout_s" yosys -q "$work/equiv.ys" &&
    timeout "$timeout_s" yosys-abc -c "read_aiger $work/miter.aig; strash; print_stats; $reduce; dprove"
} >"$work/equiv.log" 2>&1 || exit 1

# A miter left without flops was emptied by the flow, which proves nothing
grep -qP "lat = +[1-9]" "$work/equiv.log" || exit 1
grep -q "^Networks are equivalent" "$work/equiv.log" ||
  { grep -q "^The network has no latches" "$work/equiv.log" && grep -q "^UNSATISFIABLE" "$work/equiv.log"; }
