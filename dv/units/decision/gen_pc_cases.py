#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import (INFO, LINK_UL, PARITY, code_params, construct,  # noqa: E402
                             pc_register_run)
from cfec_model.crc import uci_attach  # noqa: E402
from cfec_model.decision import check_paths, select_path  # noqa: E402
from cfec_model.encoder import codeword_llrs, encode  # noqa: E402
from cfec_model.job import ST_CRC_FAIL, ST_OK, decode_blocks  # noqa: E402
from case_file import CRC_CODES, hex_bits, main  # noqa: E402

MAGNITUDE = 31
GOOD, FOLDED, BAD_PC, BAD_CRC, OTHER = "good", "folded", "bad_pc", "bad_crc", "other"

# Uplink codes whose parity-check bits share a class mod 5 above information bits of that class
CODES = [
    (18, 55),  # N = 64, PC bits 42, 44, 49
    (18, 64),  # N = 64, repetition
    (15, 37),  # N = 64, shortening
    (16, 42),
    (19, 64),
    (12, 100),  # N = 128, PC bits 93 and 103 in row 1, information bit 63 in row 0
    (12, 144),  # N = 128, repetition
]


def folded_run(kinds, info_values):
    """PC walk in which each parity-check bit also feeds the register, which clears it."""
    u = np.zeros(len(kinds), dtype=np.int8)
    register = [0] * 5
    position = 0
    for index in range(len(kinds)):
        register = register[1:] + register[:1]
        if kinds[index] == PARITY:
            u[index] = register[0]
            register[0] = 0
        elif kinds[index] == INFO:
            u[index] = info_values[position]
            position += 1
            register[0] ^= int(u[index])
    return u


def exposed_bits(construction):
    """c indices whose sum a parity-check bit would cancel for a later one of its class."""
    kinds = construction.kinds
    info = np.flatnonzero(kinds == INFO)
    parity = np.flatnonzero(kinds == PARITY)
    for later in parity:
        cancelled = set()
        for earlier in parity[parity < later]:
            if earlier % 5 == later % 5:
                below = (info < earlier) & (info % 5 == earlier % 5)
                cancelled ^= set(np.flatnonzero(below).tolist())
        if cancelled:
            return sorted(cancelled)
    return []


def class_payload(rng, a, indices, parity):
    """Random payload whose bits at indices sum to parity."""
    payload = rng.integers(0, 2, a).astype(np.int8)
    payload[indices[-1]] ^= (int(np.sum(payload[indices])) & 1) ^ parity
    return payload


def header(params):
    return ["single %d %d %d %d %d %d %d" % (params.a, params.e, params.log2n, params.k,
                                             CRC_CODES[params.crc_bits], params.n_pc,
                                             params.filler)]


def map_line(construction):
    kinds = construction.kinds
    return ["map %s %s" % (hex_bits(kinds == INFO), hex_bits(kinds == PARITY))]


def expect_lines(construction, u, live, metric, cycles):
    passed, _, _, payload = check_paths(construction, u, None, 0)
    choice = int(select_path(passed, live, metric))
    lines = []
    for p in range(len(u)):
        lines.append("path 0 %d %d %d %s" % (p, int(live[p]), int(metric[p]), hex_bits(u[p])))
    lines.append("cycles 0 %d" % cycles)
    if choice < 0:
        lines.append("expect %d 0 0 %d -" % (ST_CRC_FAIL, cycles))
    else:
        lines.append("expect %d %d %d %d %s" % (ST_OK, choice, int(metric[choice]), cycles,
                                                hex_bits(payload[choice])))
    lines.append("end")
    return lines, choice, payload


def decoded_job(paths, a, e, payload):
    """Paths of the model decoder on the noiseless codeword."""
    codeword, _, params = encode(LINK_UL, a, e, payload)
    construction = construct(params)
    outcome = decode_blocks(params, codeword_llrs(codeword, MAGNITUDE), paths, None)[0]
    cycles = min(int(outcome["cycles"]), 65535)
    lines, choice, decided = expect_lines(construction, outcome["u"], outcome["live"],
                                          outcome["metric"], cycles)
    assert choice >= 0 and np.array_equal(decided[choice], payload), (a, e)
    assert int(outcome["metric"][choice]) == 0, (a, e)
    return header(params) + map_line(construction) + lines


def composed_job(rng, paths, a, e, payload, kinds_of_paths, metric):
    """Paths built from the payload: the standard walk, the folded walk and damaged copies."""
    params = code_params(LINK_UL, a, e)
    construction = construct(params)
    kinds = construction.kinds
    info = uci_attach(payload, params.crc_bits)
    rows = []
    for kind in kinds_of_paths:
        if kind == GOOD:
            u = pc_register_run(kinds, info)
        elif kind == FOLDED:
            u = folded_run(kinds, info)
        elif kind == BAD_PC:
            u = pc_register_run(kinds, info)
            u[rng.choice(np.flatnonzero(kinds == PARITY))] ^= 1
        elif kind == BAD_CRC:
            damaged = info.copy()
            damaged[int(rng.integers(0, len(info)))] ^= 1
            u = pc_register_run(kinds, damaged)
        else:
            u = pc_register_run(kinds, uci_attach(rng.integers(0, 2, a).astype(np.int8),
                                                  params.crc_bits))
        rows.append(u)
    u = np.stack(rows).astype(np.uint8)
    live = np.ones(len(rows), dtype=bool)
    lines, _, _ = expect_lines(construction, u, live, np.array(metric), int(rng.integers(1, 40000)))
    return header(params) + map_line(construction) + lines


def scenarios(rng, paths):
    jobs = []
    exposed = {}
    for a, e in CODES:
        indices = exposed_bits(construct(code_params(LINK_UL, a, e)))
        assert indices and max(indices) < a, (a, e, indices)
        exposed[(a, e)] = indices
        counts = 4 if (a, e) == (18, 55) else 2
        for parity in (1, 0):
            for index in range(counts):
                payload = class_payload(rng, a, indices, parity)
                jobs.append(["# A=%d E=%d noiseless, a%s sum %d, %d" % (
                    a, e, "+a".join(str(i) for i in indices), parity, index)] +
                    decoded_job(paths, a, e, payload))

    # The folded path carries the payload but breaks the later parity-check bit, so it must
    # lose to the standard path behind it, and alone it must fail.
    for a, e in (CODES[0], CODES[5]):
        payload = class_payload(rng, a, exposed[(a, e)], 1)
        kinds = [FOLDED, GOOD] + [OTHER, BAD_PC, BAD_CRC][:paths - 2] + [OTHER] * (paths - 5)
        metric = [0] + [5 + 7 * p for p in range(paths - 1)]
        jobs.append(["# A=%d E=%d folded path first" % (a, e)] +
                    composed_job(rng, paths, a, e, payload, kinds, metric))
        payload = class_payload(rng, a, exposed[(a, e)], 1)
        kinds = [FOLDED] + [BAD_CRC, BAD_PC] * (paths // 2)
        metric = [3 * p for p in range(paths)]
        jobs.append(["# A=%d E=%d folded path only" % (a, e)] +
                    composed_job(rng, paths, a, e, payload, kinds[:paths], metric))
    return jobs


if __name__ == "__main__":
    main(scenarios, 1, "jobs")
