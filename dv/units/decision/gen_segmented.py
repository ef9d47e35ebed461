#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import INFO, LINK_UL, code_params, construct, pc_register_run  # noqa: E402
from cfec_model.crc import uci_attach  # noqa: E402
from cfec_model.decision import check_paths, select_path  # noqa: E402
from cfec_model.job import ST_CRC_FAIL, ST_OK  # noqa: E402
from case_file import CRC_CODES, hex_bits, main  # noqa: E402

GOOD, OTHER, BAD_CRC, FILLER_ONE = "good", "other", "bad_crc", "filler_one"


def block_u(construction, params, payload_bits, kind, rng):
    """u of one path of one block, from the model's CRC attach and PC walk."""
    bits = np.array(payload_bits, dtype=np.int8)
    if kind == OTHER:
        bits = rng.integers(0, 2, len(bits)).astype(np.int8)
        if params.filler:
            bits[:params.filler] = 0
    if kind == FILLER_ONE:
        bits[0] = 1
    info = uci_attach(bits, params.crc_bits)
    if kind == BAD_CRC:
        flip = int(rng.integers(0, len(info)))
        info = info.copy()
        info[flip] ^= 1
    return pc_register_run(construction.kinds, info)


def make_job(rng, paths, a, e, kinds, live=None, metrics=None):
    """kinds[block][path]; returns the vector lines and the expected result."""
    params = code_params(LINK_UL, a, e)
    assert params.segmented and params.valid, (a, e)
    construction = construct(params)
    payload = rng.integers(0, 2, a).astype(np.int8)
    padded = np.concatenate([np.zeros(params.filler, dtype=np.int8), payload])
    lines = ["job %d %d %d %d %d %d %d" % (a, e, params.log2n, params.k, CRC_CODES[params.crc_bits],
                                           params.n_pc, params.filler)]
    info_map = (construction.kinds == INFO).astype(np.int8)
    pc_map = (construction.kinds == 2).astype(np.int8)
    lines.append("map %s %s" % (hex_bits(info_map), hex_bits(pc_map)))

    outcomes = []
    cycles = []
    for block in range(2):
        piece = padded[block * params.a_block:(block + 1) * params.a_block]
        u = np.stack([block_u(construction, params, piece, kinds[block][p], rng)
                      for p in range(paths)])
        block_live = np.array(live[block] if live else [1] * paths, dtype=bool)
        block_metric = np.array(metrics[block] if metrics else rng.integers(0, 1024, paths))
        passed, _, _, block_payload = check_paths(construction, u, None, block)
        choice = int(select_path(passed, block_live, block_metric))
        outcomes.append((choice, block_metric, block_payload))
        cycle_count = int(rng.integers(1, 40000))
        cycles.append(cycle_count)
        for p in range(paths):
            lines.append("path %d %d %d %d %s" % (block, p, int(block_live[p]),
                                                  int(block_metric[p]), hex_bits(u[p])))
        lines.append("cycles %d %d" % (block, cycle_count))

    # job outcome by the rule of the model's decode_job
    total = min(sum(cycles), 65535)
    if any(choice < 0 for choice, _, _ in outcomes):
        lines.append("expect %d 0 0 %d -" % (ST_CRC_FAIL, total))
    else:
        pieces = [block_payload[choice] for choice, _, block_payload in outcomes]
        job_payload = np.concatenate(pieces)[params.filler:]
        if all(kinds[b][outcomes[b][0]] == GOOD for b in range(2)):
            assert np.array_equal(job_payload, payload)
        choice, block_metric, _ = outcomes[-1]
        lines.append("expect %d %d %d %d %s" % (ST_OK, choice, int(block_metric[choice]), total,
                                                hex_bits(job_payload)))
    lines.append("end")
    return lines


def scenarios(rng, paths):
    jobs = []

    def uniform(kind):
        return [[kind] * paths, [kind] * paths]

    def add(name, a, e, kinds, live=None, metrics=None):
        jobs.append(["# " + name] + make_job(rng, paths, a, e, kinds, live, metrics))

    low_first = [[p * 10 for p in range(paths)]] * 2
    add("odd A, every path good", 361, 1089, uniform(GOOD), metrics=low_first)
    kinds = uniform(GOOD)
    kinds[0][0] = FILLER_ONE
    add("odd A, best path of block 1 has the filler set", 361, 1089, kinds, metrics=low_first)
    kinds = uniform(FILLER_ONE)
    kinds[1] = [GOOD] * paths
    add("odd A, every path of block 1 has the filler set", 1013, 2101, kinds)
    kinds = uniform(GOOD)
    kinds[1] = [BAD_CRC] * paths
    add("even A, block 2 fails", 600, 1500, kinds)
    kinds = uniform(GOOD)
    kinds[0] = [BAD_CRC] * paths
    add("block 1 fails", 401, 1301, kinds)
    kinds = uniform(GOOD)
    kinds[0][0] = BAD_CRC
    kinds[1][1 % paths] = OTHER
    live = [[1] * paths, [1] * paths]
    live[1][0] = 0
    add("largest A, best of block 1 bad, best of block 2 dead", 1706, 4000, kinds, live=live,
        metrics=low_first)
    add("threshold A=360 E=1088", 360, 1088, uniform(GOOD))
    add("threshold A=1013 E=1100", 1013, 4000, uniform(GOOD))
    add("largest A and E", 1706, 8192, uniform(GOOD))
    for index in range(10):
        a = int(rng.integers(360, 1707))
        e = int(rng.integers(max(1088, 2 * (a // 2 + 12)), 8193))
        kinds = [[[GOOD, OTHER, BAD_CRC, FILLER_ONE][int(rng.integers(0, 4))]
                  for _ in range(paths)] for _ in range(2)]
        live = [[int(rng.integers(0, 8) != 0) for _ in range(paths)] for _ in range(2)]
        add("random %d" % index, a, e, kinds, live=live)
    return jobs


if __name__ == "__main__":
    main(scenarios, 5, "segmented jobs")
