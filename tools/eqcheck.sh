#!/usr/bin/env bash
set -u

# ARGUMENTS
name= top= netlist= golden= stages= out= root= list= part=
wall=3600 rss= threads=4
params=() libs=() boxes=()
for word in "$@"; do
  key=${word%%=*}
  value=${word#*=}
  case $key in
    name | top | netlist | golden | stages | out | root | list | part | wall | rss | threads) printf -v "$key" '%s' "$value" ;;
    param) [[ -n $value ]] && params+=("$value") ;;
    lib) libs+=("$value") ;;
    box) boxes+=("$value") ;;
    *)
      echo "eqcheck.sh: '$word' is not a known key=value" >&2
      exit 2
      ;;
  esac
done
for key in name top netlist out root; do
  if [[ -z ${!key} ]]; then
    echo "eqcheck.sh: $key= is missing" >&2
    exit 2
  fi
done

fail() {
  echo "FAIL eqcheck_$name ($1)"
  exit 1
}

# INPUTS
if [[ -n $golden ]]; then
  inputs=("$golden")
else
  [[ -n $list ]] || fail "no list= of RTL files"
  [[ -f $stages/ladder.txt ]] || fail "no stages in $stages"
  inputs=("$list")
fi
for path in "$netlist" "${inputs[@]}" "${libs[@]}"; do
  [[ -s $path ]] || fail "missing $path"
done
mkdir -p "$out/in"
rm -f "$out"/in/ref.v* "$out"/in/part.v "$out"/part.log "$out"/in/findings.txt "$out"/ref.log "$out"/job.yaml "$out"/report.json \
  "$out"/eqcheck.log "$out"/eqcheck.out "$out"/usage.txt

# The checker refuses links and paths with .., and its inputs must lie below the folder it runs in,
# so an input outside the root is copied into the run folder first.
shown=$out
root=$(cd -P "$root" && pwd) || fail "no folder $root"
out=$(cd -P "$out" && pwd)
inside() {
  local path
  path=$(realpath "$1")
  case $path in
    "$root"/*/*) echo "${path#"$root"/}" ;;
    *) return 1 ;;
  esac
}
placed() {
  inside "$1" && return
  rm -rf "${out:?}/in/$2"
  cp -r "$1" "$out/in/$2" && inside "$out/in/$2"
}
out_rel=$(inside "$out/job.yaml") || fail "run folder $shown is not below $root"
out_rel=${out_rel%/job.yaml}

# PART OF A HIERARCHICAL NETLIST
# Under part=yes the candidate is the module top of the netlist with the modules below it, and each
# box= module is left out, so that the boxes file stands for it on both sides.
if [[ $part == yes ]]; then
  part_args=()
  for box in "${boxes[@]}"; do
    part_args+=(--box "$box")
  done
  python3 "$(dirname "$0")/netlist_part.py" part "$netlist" "$top" "$out/in/part.v" "${part_args[@]}" \
    >"$out/part.log" 2>&1 || fail "no part $top in $netlist, see $shown/part.log"
  netlist=$out/in/part.v
elif [[ ${#boxes[@]} -gt 0 ]]; then
  fail "box= needs part=yes"
fi
netlist_rel=$(placed "$netlist" netlist.v) || fail "copy of $netlist"

# GOLDEN
# A netlist against a netlist keeps every register and compares them one to one. Against the RTL
# registers may be merged or dropped, so the stages of the synthesis run lead the search.
if [[ -n $golden ]]; then
  golden_rel=$(placed "$golden" golden.v) || fail "copy of $golden"
  golden_paths=("$golden_rel")
  claim=("registers: paired")
  summary="registers paired"
else
  stages_rel=$(placed "$stages" stages) || fail "copy of $stages"
  ref_args=(--top "$top" --ignore-assertions --findings "$out/in/findings.txt" -o "$out/in/ref.v")
  for param in "${params[@]}"; do
    ref_args+=(-G "$param")
  done
  for box in "${boxes[@]}"; do
    ref_args+=(--blackbox "$box")
  done
  # The macros are read from their Liberty files as in synthesis, so both sides hold them as cells
  for lib in "${libs[@]}"; do
    ref_args+=(--lib "$lib")
  done
  gatesyn ref "${ref_args[@]}" -f "$list" >"$out/ref.log" 2>&1 || fail "reference not written, see $shown/ref.log"
  [[ -s $out/in/ref.v && -f $out/in/ref.v.boxes ]] || fail "reference not written, see $shown/ref.log"
  grep -q '^stop' "$out/in/findings.txt" && fail "reference stopped, see $shown/in/findings.txt"

  # An x in the RTL (a read past the end of a table, say) leaves synthesis free to pick any value,
  # so such a reference needs golden_x: dont_care. Without such findings the stricter free is kept.
  golden_x=free
  if grep -qE '^(x|z|undriven|full_case|parallel_case) ' "$out/in/findings.txt"; then
    golden_x=dont_care
  fi
  golden_paths=("$out_rel/in/ref.v" "$out_rel/in/ref.v.boxes")
  claim=("mode: replace" "golden_x: $golden_x" "coarse_cells: true" "hints: ['$stages_rel']")
  summary="golden_x $golden_x"
fi

# JOB
quoted() {
  local items=() item
  for item in "$@"; do
    items+=("'$item'")
  done
  local IFS=,
  echo "[${items[*]}]"
}
lib_paths=()
for lib in "${libs[@]}"; do
  lib_paths+=("$(realpath "$lib")")
done
candidate_paths=("$netlist_rel")
[[ -z $golden ]] && candidate_paths+=("$out_rel/in/ref.v.boxes")
{
  echo "input_paths:"
  echo "  - $(quoted "${golden_paths[@]}")"
  echo "  - $(quoted "${candidate_paths[@]}")"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quoted "${lib_paths[@]}")"
  printf '%s\n' "${claim[@]}"
  echo "clock: ['i_clk']"
  echo "threads: $threads"
  echo "budget_wall_s: $wall"
  [[ -n $rss ]] && echo "budget_rss_gb: $rss"
  echo "report_json: '$out_rel/report.json'"
  echo "log_file: '$out_rel/eqcheck.log'"
} >"$out/job.yaml"

# CHECK
# The checker keeps its own budget, and the timeout only catches a run that overstays it by far
(cd "$root" && timeout $((wall + 600)) /usr/bin/time -f '%e %M' -o "$out/usage.txt" \
  eqcheck --config "$out_rel/job.yaml") >"$out/eqcheck.out" 2>&1
rc=$?
read -r seconds kilobytes < <(tail -1 "$out/usage.txt" 2>/dev/null)
usage="${seconds:-?} s, $(awk -v kb="${kilobytes:-0}" 'BEGIN { printf "%.1f", kb / 1048576 }') GB"

# VERDICT
# verdict, compared points, seconds, peak memory, boxes and use of the stages from the checker's
# own report
read -r verdict points seconds megabytes box_count ladder < <(python3 -c '
import json, re, sys
report = json.load(open(sys.argv[1]))
resources = report.get("resources") or {}
boxes = re.search(r"boxes, compared at their pins alone: (\d+)", report.get("claim", ""))
print(report["verdict"], (report.get("comparison") or {}).get("compare_points_compared", 0),
      round(resources.get("wall_s", 0)), resources.get("peak_rss_mb", 0), boxes.group(1) if boxes else 0,
      "dropped" if re.search(r"ladder left out|ran short while it was read", report.get("hints") or "") else "read")
' "$out/report.json" 2>/dev/null)
why=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1])).get("why", ""))' "$out/report.json" 2>/dev/null)
if [[ -n ${seconds:-} ]]; then
  usage="$seconds s, $(awk -v mb="$megabytes" 'BEGIN { printf "%.1f", mb / 1024 }') GB"
fi
if [[ $rc -eq 0 && ${verdict:-} == EQUIVALENT ]]; then
  [[ ${points:-0} -gt 0 ]] || fail "no point compared, see $shown/report.json"
  # The unit boxes come on top of any macros, which the checker counts as boxes too
  if [[ ${#boxes[@]} -gt 0 ]]; then
    [[ ${box_count:-0} -ge ${#boxes[@]} ]] || fail "${box_count:-0} boxes compared for ${#boxes[@]} units, see $shown/report.json"
    summary+=", $box_count boxes"
  fi
  [[ -z $golden && ${ladder:-} == dropped ]] && summary+=", stages not read"
  echo "PASS eqcheck_$name ($points points, $summary, $usage)"
  exit 0
fi
case $rc in
  1) reason="not equivalent" ;;
  2)
    reason="no answer${why:+: $why}"
    [[ -z $golden && ${ladder:-} == dropped ]] && reason+=", stages not read"
    ;;
  3) reason="netlist refused" ;;
  4) reason="job, library or reference refused" ;;
  5) reason="checker could not run" ;;
  124) reason="time-limit" ;;
  *) reason="no verdict, exit $rc" ;;
esac
fail "$reason, $usage, see $shown/eqcheck.out"
