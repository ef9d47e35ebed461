#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np
from py3gpp import nrCRCEncode, nrPolarEncode, nrRateMatchPolar

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import (INFO, LINK_DL, LINK_UL, MODE_REPEAT, PARITY,  # noqa: E402
                             code_params, construct)
from cfec_model.encoder import encode  # noqa: E402

# Every codeword comes from the reference model. The model's result of each step
# below is checked against py3gpp, and jobs that py3gpp can encode end to end
# also carry a second codeword built from py3gpp and the channel interleaver
# written here. The model takes its interleaver pattern and reliability table
# from py3gpp, so the tables are shared and only the code using them is checked.
PY3GPP_STEPS = (
    "CRC attach (CRC24C with RNTI mask, CRC11, CRC6)",
    "input interleaving, bit placement and polar transform, repetition-mode codes without PC bits",
    "sub-block interleaving and repetition",
)
NOT_PY3GPP = ("puncturing", "shortening", "frozen-set exclusions", "PC bits",
              "channel interleaver", "segmentation split")

FAULT_NONE, FAULT_READ, FAULT_WRITE, FAULT_RESET = 0, 1, 2, 3
ROW_BITS = 64
IL_LANES = 16
BEAT_BITS = 128


def bits_to_beats(bits):
    bits = np.asarray(bits, dtype=np.int64)
    beats = []
    for start in range(0, len(bits), BEAT_BITS):
        value = 0
        for offset, bit in enumerate(bits[start:start + BEAT_BITS].tolist()):
            value |= int(bit) << offset
        beats.append(value)
    return beats


def channel_interleave(bits):
    """Triangular interleaver written from TS 38.212 clause 5.4.1.3."""
    e = len(bits)
    side = 1
    while side * (side + 1) // 2 < e:
        side += 1
    grid = {}
    k = 0
    for row in range(side):
        for col in range(side - row):
            if k < e:
                grid[(row, col)] = bits[k]
            k += 1
    out = []
    for col in range(side):
        for row in range(side - col):
            if (row, col) in grid:
                out.append(grid[(row, col)])
    return np.array(out, dtype=np.int8)


class CrossCheck:
    def __init__(self):
        self.counts = {step: 0 for step in PY3GPP_STEPS}

    def crc(self, link, bits, c, rnti):
        if link == LINK_DL:
            ones = np.ones(24, dtype=int)
            reference = nrCRCEncode(np.concatenate([ones, bits]).astype(int), "24C",
                                    mask=rnti)[24:, 0]
        else:
            name = "6" if len(c) - len(bits) == 6 else "11"
            reference = nrCRCEncode(np.asarray(bits, dtype=int), name)[:, 0]
        assert np.array_equal(reference, c), "CRC differs from py3gpp"
        self.counts[PY3GPP_STEPS[0]] += 1
        return reference

    def block(self, params, c, stage):
        x = nrPolarEncode(np.asarray(c, dtype=int), params.e_block, nmax=params.log2n,
                          iil=(params.link == LINK_DL))
        assert np.array_equal(x, stage["x"]), "polar transform differs from py3gpp"
        self.counts[PY3GPP_STEPS[1]] += 1
        selected = nrRateMatchPolar(x, params.k, params.e_block)
        assert np.array_equal(selected, stage["selected"]), "rate matching differs"
        self.counts[PY3GPP_STEPS[2]] += 1
        return selected


def py3gpp_eligible(params):
    return params.mode == MODE_REPEAT and params.n_pc == 0


def make_job(rng, tag, link, a, e, fault, checks):
    params = code_params(link, a, e)
    assert params.valid, (link, a, e)
    payload = rng.integers(0, 2, a).astype(np.int8)
    rnti = int(rng.integers(0, 1 << 16)) if link == LINK_DL else 0
    output, stages, params = encode(link, a, e, payload, rnti)
    construction = construct(params)

    # py3gpp cross-checks and the independent codeword
    padded = np.concatenate([np.zeros(params.filler, dtype=np.int8), payload])
    reference_pieces = []
    for block, stage in enumerate(stages):
        block_bits = payload if link == LINK_DL else \
            padded[block * params.a_block:(block + 1) * params.a_block]
        c_reference = checks.crc(link, block_bits, stage["c"], rnti)
        if py3gpp_eligible(params):
            selected = checks.block(params, c_reference, stage)
            reference_pieces.append(channel_interleave(selected) if link == LINK_UL
                                    else selected)
    reference = None
    if py3gpp_eligible(params):
        reference_pieces.append(np.zeros(e - params.blocks * params.e_block, dtype=np.int8))
        reference = np.concatenate(reference_pieces)

    # the model's own channel interleaver must agree with the one written here
    if link == LINK_UL:
        for stage in stages:
            assert np.array_equal(stage["output"], channel_interleave(stage["selected"]))

    # payload bytes, with random bits beyond A
    payload_bits = rng.integers(0, 2, BEAT_BITS * (-(-a // BEAT_BITS))).astype(np.int8)
    payload_bits[:a] = payload

    kinds = construction.kinds
    rows = []
    for start in range(0, max(params.n, ROW_BITS), ROW_BITS):
        info = 0
        pc = 0
        for offset in range(ROW_BITS):
            if start + offset < params.n:
                info |= int(kinds[start + offset] == INFO) << offset
                pc |= int(kinds[start + offset] == PARITY) << offset
        rows.append((info, pc))
    groups = []
    if link == LINK_DL:
        pattern = list(construction.interleaver) + [0] * IL_LANES
        for start in range(0, params.k, IL_LANES):
            value = 0
            for lane in range(IL_LANES):
                value |= int(pattern[start + lane]) << (8 * lane)
            groups.append(value)

    in_addr = int(rng.integers(1, 1 << 20)) << 4
    out_addr = (int(rng.integers(1, 1 << 20)) << 4) | (1 << 36)
    return {
        "tag": tag, "link": link, "a": a, "e": e, "rnti": rnti, "in_addr": in_addr,
        "out_addr": out_addr, "fault": fault, "params": params,
        "payload": bits_to_beats(payload_bits), "rows": rows, "groups": groups,
        "expect": bits_to_beats(output), "reference": bits_to_beats(reference)
        if reference is not None else None,
    }


def random_valid(rng, link, segmented=None, pc=False, repeat=None):
    while True:
        if link == LINK_DL:
            a = int(rng.integers(12, 141))
        elif pc:
            a = int(rng.integers(12, 20))
        elif segmented:
            a = int(rng.integers(360, 1707))
        else:
            a = int(rng.integers(20, 1013))
        e = int(np.exp(rng.uniform(np.log(a + 10), np.log(8192))))
        params = code_params(link, a, e)
        if not params.valid:
            continue
        if segmented is not None and params.segmented != segmented:
            continue
        if repeat is not None and (params.mode == MODE_REPEAT) != repeat:
            continue
        return a, e


def job_list(rng):
    fixed = [
        (LINK_DL, 40, 432), (LINK_UL, 200, 1024),
        (LINK_DL, 140, 8192), (LINK_UL, 1706, 8192), (LINK_UL, 1012, 1087),
        (LINK_UL, 12, 8192), (LINK_UL, 19, 200), (LINK_UL, 361, 1088), (LINK_UL, 361, 1089),
        (LINK_UL, 1013, 2051), (LINK_DL, 12, 36), (LINK_UL, 12, 21),
    ]
    jobs = [(link, a, e, FAULT_NONE) for link, a, e in fixed]
    for _ in range(8):
        jobs.append((LINK_DL, *random_valid(rng, LINK_DL), FAULT_NONE))
    for _ in range(3):
        jobs.append((LINK_DL, *random_valid(rng, LINK_DL, repeat=True), FAULT_NONE))
    for _ in range(8):
        jobs.append((LINK_UL, *random_valid(rng, LINK_UL, segmented=False), FAULT_NONE))
    for _ in range(3):
        jobs.append((LINK_UL, *random_valid(rng, LINK_UL, segmented=False, repeat=True),
                     FAULT_NONE))
    for _ in range(5):
        jobs.append((LINK_UL, *random_valid(rng, LINK_UL, segmented=True), FAULT_NONE))
    for _ in range(4):
        jobs.append((LINK_UL, *random_valid(rng, LINK_UL, pc=True), FAULT_NONE))
    order = rng.permutation(len(jobs) - 2) + 2
    jobs = jobs[:2] + [jobs[i] for i in order]
    # faults on random jobs, each followed by a normal job
    for fault in (FAULT_READ, FAULT_WRITE, FAULT_RESET):
        link = int(rng.integers(0, 2))
        position = int(rng.integers(3, len(jobs)))
        jobs.insert(position, (link, *random_valid(rng, link), fault))
    return jobs


# Segmented uplink jobs of E = 1 mod 128 end on a beat that holds only the
# trailing zero. Each one is followed by other jobs, among them one-block jobs
# and two-block jobs that end inside a beat or on its edge.
ODD_TAIL_JOBS = (
    (LINK_UL, 1013, 2049), (LINK_DL, 40, 432), (LINK_UL, 400, 1153), (LINK_DL, 40, 432),
    (LINK_UL, 1013, 1793), (LINK_UL, 200, 1024), (LINK_UL, 400, 1921), (LINK_UL, 100, 129),
    (LINK_UL, 1706, 8065), (LINK_DL, 40, 385), (LINK_UL, 361, 1089), (LINK_UL, 1013, 2048),
    (LINK_UL, 1013, 2047), (LINK_UL, 360, 1153), (LINK_DL, 40, 432),
)
ODD_TAIL_SEED = 3


def write_file(path, jobs):
    with open(path, "w") as out:
        out.write(f"jobs {len(jobs)}\n")
        for job in jobs:
            params = job["params"]
            out.write(f"job {job['tag']:x} {job['link']} {job['a']:x} {job['e']:x} "
                      f"{job['rnti']:x} {job['in_addr']:x} {job['out_addr']:x} "
                      f"{job['fault']} {params.k:x} {params.log2n:x} {params.mode} "
                      f"{int(params.segmented)} {int(job['reference'] is not None)}\n")
            out.write(f"payload {len(job['payload']):x} "
                      + " ".join(f"{v:x}" for v in job["payload"]) + "\n")
            out.write(f"rows {len(job['rows']):x} "
                      + " ".join(f"{info:x} {pc:x}" for info, pc in job["rows"]) + "\n")
            out.write(f"il {len(job['groups']):x} "
                      + " ".join(f"{v:x}" for v in job["groups"]) + "\n")
            out.write(f"expect {len(job['expect']):x} "
                      + " ".join(f"{v:x}" for v in job["expect"]) + "\n")
            reference = job["reference"] or []
            out.write(f"reference {len(reference):x} "
                      + " ".join(f"{v:x}" for v in reference) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Encoder unit vectors")
    parser.add_argument("--out", default="build/cases/encoder")
    parser.add_argument("--seed", type=int, action="append")
    parser.add_argument("--odd-tail", action="store_true",
                        help="write only odd_tail.txt, from the fixed job list")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    lists = [("odd_tail", ODD_TAIL_SEED)] if args.odd_tail else \
        [(f"seed{seed}", seed) for seed in args.seed or [1, 2]]
    for name, seed in lists:
        rng = np.random.default_rng(seed)
        checks = CrossCheck()
        if name == "odd_tail":
            specs = [(link, a, e, FAULT_NONE) for link, a, e in ODD_TAIL_JOBS]
        else:
            specs = job_list(rng)
        jobs = [make_job(rng, tag, link, a, e, fault, checks)
                for tag, (link, a, e, fault) in enumerate(specs)]
        path = os.path.join(args.out, f"{name}.txt")
        write_file(path, jobs)
        with_reference = sum(job["reference"] is not None for job in jobs)
        print(f"{path}: {len(jobs)} jobs, {with_reference} with a py3gpp codeword")
        for step, count in checks.counts.items():
            print(f"  py3gpp cross-checked: {step}: {count} blocks")
        print("  not in py3gpp, checked against the model: " + ", ".join(NOT_PY3GPP))


if __name__ == "__main__":
    main()
