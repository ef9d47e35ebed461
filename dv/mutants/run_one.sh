#!/usr/bin/env bash
set -u
# The argument is a row of the table, or the id of one (M46)
row=$1
if [[ "$row" != *$'\t'* ]]; then
  row=$(grep -P "^$row\t" dv/mutants/mutants.tsv)
  if [ -z "$row" ]; then
    echo "FAIL mutant_$1 (not in the table)"
    exit 0
  fi
fi
IFS=$'\t' read -r id unit kind file line old new test <<<"$row"
root=$(pwd)
work=build/mutants/$id
rm -rf "$work"
mkdir -p "$work/build"
cp -r rtl "$work/rtl"
ln -s "$root/dv" "$work/dv"
ln -s "$root/tools" "$work/tools"
ln -s "$root/build/cases" "$work/build/cases"

if ! python3 dv/mutants/apply_mutant.py "$work/$file" "$line" "$old" "$new"; then
  echo "FAIL mutant_$id (the drawn text of $file:$line is gone or no longer unique)"
  exit 0
fi
spec=$(grep -E "^$test\s" dv/tests/tests.txt)
if [ -z "$spec" ]; then
  echo "FAIL mutant_$id (test $test is not in the test list)"
  exit 0
fi
# A kill needs only the first failed check, so the run ends there. A surviving run is unchanged.
verdict=$(cd "$work" && eval tools/run_test.sh "mutant_$spec" stop_on_failure 2>/dev/null)
if [[ "$verdict" == "FAIL "*"(checks,"* ]]; then
  echo "PASS mutant_$id (killed by $test)"
elif [[ "$verdict" == "FAIL "*"(build,"* ]]; then
  echo "FAIL mutant_$id (does not build)"
elif grep -qP "^$id\t" dv/mutants/equivalent.txt; then
  # cut keeps an empty parameter field, which read with a tab separator would skip
  entry=$(grep -P "^$id\t" dv/mutants/equivalent.txt)
  module=$(cut -f2 <<<"$entry")
  parameters=$(cut -f3 <<<"$entry")
  reason=$(cut -f4- <<<"$entry")
  if dv/mutants/prove_equivalent.sh "$file" "$work/$file" "$module" "$parameters"; then
    echo "PASS mutant_$id (survives $test, proved equivalent: $reason)"
  else
    echo "FAIL mutant_$id (survives $test, equivalence not proved, see $work/rtl/equivalence/equiv.log)"
  fi
elif grep -qP "^$id\t" dv/mutants/waivers.txt; then
  echo "WAIVED mutant_$id (survives, waived: $(grep -P "^$id\t" dv/mutants/waivers.txt | cut -f2))"
else
  echo "FAIL mutant_$id (survives $test: $verdict)"
fi
