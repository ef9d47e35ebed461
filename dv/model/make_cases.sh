#!/usr/bin/env bash
# Writes every case file of the test list, one generator call a job.
set -u
folder=$1
size=$2
python=${PYTHON:-python3}
jobs=${CASE_JOBS:-$(nproc)}
mkdir -p "$folder"

# GENERATOR CALLS
commands=$folder/jobs.txt
# The cases of the top level go to eight calls in turn, because every call spends seconds on
# setting up the model
names=$($python dv/model/gen_cases.py --list) || exit 1
{
  for group in 0 1 2 3 4 5 6 7; do
    echo "dv/model/gen_cases.py --L $size $(echo $names | tr ' ' '\n' | awk -v group=$group \
      'NR % 8 == group { printf "--case %s ", $1 }')$folder"
  done
  echo "dv/model/gen_cases.py --L 2 $folder/l2 --case dci_noisy --case random --case back_to_back --case blind_random"
  echo "dv/model/gen_cases.py --L 4 $folder/l4 --case uci_noisy --case random --case equal_metric_tie --case seg_sizes"
  echo "dv/units/core/gen_core_cases.py --out $folder/core_cases.txt --count 20 --seed 7"
  echo "dv/units/core/gen_core_cases.py --L 4 --out $folder/core_cases_l4.txt --count 20 --seed 8"
  echo "dv/units/core/gen_core_cases.py --L 8 --out $folder/core_cases_l8.txt --count 20 --seed 9"
  echo "dv/units/core/gen_core_cases.py --L 2 --out $folder/core_tail_l2.txt --count 0 --tail 24 --seed 10"
  echo "dv/units/core/gen_core_cases.py --L 8 --out $folder/core_tail_l8.txt --count 0 --tail 24 --seed 11"
  echo "dv/units/core/gen_core_cases.py --L 2 --out $folder/core_retry_l2.txt --count 8 --retries 3 --seed 21"
  echo "dv/units/core/gen_core_cases.py --L 8 --out $folder/core_retry_l8.txt --count 6 --retries 8 --seed 22"
  echo "dv/units/core/gen_core_cases.py --L 2 --out $folder/core_retry_tail_l2.txt --count 0 --tail 24 --retries 2 --seed 23"
  echo "dv/units/core/gen_core_cases.py --L 8 --out $folder/core_retry_tail_l8.txt --count 0 --tail 24 --retries 2 --seed 24"
  echo "dv/units/codecon/expected.py --seed 1 --out $folder/codecon"
  echo "dv/units/encoder/gen_vectors.py --out $folder/encoder"
  echo "dv/units/encoder/gen_vectors.py --out $folder/encoder --odd-tail"
  echo "dv/units/metric/gen_metric_cases.py --out $folder/metric --seed 1"
  echo "dv/units/decmem/gen_decmem_cases.py --L 2 --seed 1 --out $folder/decmem_l2.txt"
  echo "dv/units/decmem/gen_decmem_cases.py --L 8 --seed 2 --out $folder/decmem_l8.txt"
  echo "dv/units/decision/gen_pc_cases.py --L 2 --seed 1 --out $folder/decision_pc_l2.txt"
  echo "dv/units/decision/gen_pc_cases.py --L 8 --seed 2 --out $folder/decision_pc_l8.txt"
  echo "dv/units/decision/gen_segmented.py --L 2 --seed 5 --out $folder/decision_segmented_l2.txt"
  echo "dv/units/decision/gen_segmented.py --L 8 --seed 6 --out $folder/decision_segmented_l8.txt"
} | sed "s|^\(.*\)\$|$python \1 \|\| echo 'FAIL cases (\1)'|" >"$commands"

dv/run_jobs.sh "$commands" "$folder/jobs.mk" "$jobs" | tee "$folder/jobs.log"
! grep -q '^FAIL ' "$folder/jobs.log"
