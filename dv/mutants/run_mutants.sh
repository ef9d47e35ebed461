#!/usr/bin/env bash
# Applies each mutant of the active units to a copy of rtl/ and runs its test there.
set -u
table=$1
active=dv/mutants/active_units.txt
waivers=dv/mutants/waivers.txt
tests=dv/tests/tests.txt
root=$(pwd)
status=0

while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = id ] && continue
  grep -qx "$unit" "$active" 2>/dev/null || continue
  work=build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"
  ln -s "$root/dv" "$work/dv"
  ln -s "$root/tools" "$work/tools"
  mkdir -p "$work/build"
  ln -s "$root/build/cases" "$work/build/cases"
  if ! OLD="$old" NEW="$new" LINE="$line" python3 - "$work/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
number = int(os.environ["LINE"]) - 1
if lines[number].strip() != os.environ["OLD"]:
    sys.exit(1)
lines[number] = lines[number].replace(os.environ["OLD"], os.environ["NEW"], 1)
open(path, "w").write("\n".join(lines))
PY
  then
    echo "FAIL mutant_$id (line $file:$line no longer holds the drawn text)"
    status=1
    continue
  fi
  spec=$(grep -E "^$test\s" "$tests")
  if [ -z "$spec" ]; then
    echo "FAIL mutant_$id (test $test not in $tests)"
    status=1
    continue
  fi
  verdict=$( cd "$work" && eval tools/run_test.sh "mutant_$spec" 2>/dev/null )
  if [[ "$verdict" == "FAIL "*"(checks,"* ]]; then
    echo "PASS mutant_$id (killed by $test)"
  elif [[ "$verdict" == "FAIL "*"(build,"* ]]; then
    echo "FAIL mutant_$id (does not build)"
    status=1
  elif grep -qP "^$id\t" "$waivers" 2>/dev/null; then
    echo "WAIVED mutant_$id (survives, waived: $(grep -P "^$id\t" "$waivers" | cut -f2))"
  else
    echo "FAIL mutant_$id (survives $test)"
    status=1
  fi
done <"$table"
exit $status
