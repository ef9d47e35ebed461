import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.job import ST_CRC_FAIL, ST_OK  # noqa: E402

CRC_CODES = {24: 0, 11: 1, 6: 2}


def hex_bits(bits):
    value = 0
    for index, bit in enumerate(np.asarray(bits, dtype=np.int64).tolist()):
        value |= int(bit) << index
    return "%x" % value


def main(scenarios, seed, noun):
    """Write the jobs of scenarios(rng, L) as a decision case file and count their outcomes."""
    parser = argparse.ArgumentParser()
    parser.add_argument("--L", type=int, default=2, choices=(2, 4, 8))
    parser.add_argument("--seed", type=int, default=seed)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    rng = np.random.default_rng(options.seed)
    jobs = scenarios(rng, options.L)
    os.makedirs(os.path.dirname(os.path.abspath(options.out)), exist_ok=True)
    with open(options.out, "w") as handle:
        handle.write("param L %d\n" % options.L)
        for job in jobs:
            handle.write("\n".join(job) + "\n")
    outcomes = [line.split()[1] for job in jobs for line in job if line.startswith("expect")]
    print("%s: %d %s, %d pass, %d CRC_FAIL" % (
        options.out, len(jobs), noun, outcomes.count(str(ST_OK)), outcomes.count(str(ST_CRC_FAIL))))
