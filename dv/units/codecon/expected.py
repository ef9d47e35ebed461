#!/usr/bin/env python3
import argparse
import importlib
import os
import random
import sys

import numpy as np
from py3gpp import helper

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import (LINK_DL, LINK_UL, MODE_REPEAT, code_params, construct,  # noqa: E402
                             input_interleaver)
from cfec_model.schedule import LEAF_RATE1, LEAF_SPC, build_schedule  # noqa: E402

E_MAX = 8192
K_MAX_DL = 164
PATHS = 8  # list size of the code context in the bench
T_MAX = 2047
S_SLOTS = 8
FORKS = (0, 1, 2, 3, 6, 7, 15)

FIXED = [
    (LINK_DL, 40, 432),    # DCI target
    (LINK_UL, 200, 1024),  # UCI target
    (LINK_UL, 38, 112),    # K = 49, K/E = 7/16, puncturing
    (LINK_UL, 38, 111),    # one LLR less, shortening
    (LINK_DL, 40, 384),    # E = 3N/4
    (LINK_DL, 40, 513),    # E = N + 1, repetition
    (LINK_UL, 12, 21),     # N = 32
    (LINK_UL, 16, 216),    # weight-matched parity-check bit
    (LINK_UL, 16, 210),    # parity-check bits without it
    (LINK_UL, 361, 1089),  # segmented, odd A and E
    (LINK_UL, 1706, 8192),
    (LINK_DL, 140, 164),
]


def random_code(rng):
    while True:
        kind = rng.randrange(6)
        if kind == 0:
            link, a = LINK_DL, rng.randint(12, 140)
            e = rng.randint(a + 24, 2 * (a + 24) + 64)
        elif kind == 1:
            link, a = LINK_DL, rng.randint(12, 140)
            e = rng.randint(a + 24, 1200)
        elif kind == 2:
            link, a = LINK_UL, rng.randint(12, 19)
            e = rng.randint(a + 9, a + 195)
        elif kind == 3:
            link, a = LINK_UL, rng.randint(12, 19)
            e = rng.randint(a + 196, 2500)
        elif kind == 4:
            link, a = LINK_UL, rng.randint(20, 400)
            e = rng.randint(a + 11, 3000)
        else:
            link, a = LINK_UL, rng.randint(20, 1706)
            e = rng.randint(a + 11, E_MAX)
        if code_params(link, a, e).valid:
            return link, a, e


def random_tail(rng, n, leaves):
    """A tail entry for a code of n bits: T, FORKS and eight (index, valid) S slots. One valid
    index often lies in a Rate-1 or SPC leaf inside the tail, so that the leaf is capped."""
    t = rng.choice([0, rng.randint(1, n), rng.randint(1, max(1, n // 4)), n, T_MAX])
    forks = rng.choice(FORKS)
    valid = rng.randint(0, S_SLOTS)
    slots = []
    wide = [leaf for leaf in leaves if leaf.first >= n - t and leaf.kind in (LEAF_RATE1, LEAF_SPC)]
    if valid and wide and rng.random() < 0.7:
        leaf = rng.choice(wide)
        slots.append((leaf.first + rng.randrange(leaf.size), 1))
    while len(slots) < valid:
        slots.append((rng.randrange(n) if rng.random() < 0.9 else rng.randrange(1024), 1))
    # invalid slots, some of them inside the tail
    while len(slots) < S_SLOTS:
        slots.append((rng.randrange(max(0, n - t), n) if t else rng.randrange(1024), 0))
    rng.shuffle(slots)
    return t, forks, slots


def tail_marks(kinds, leaves, t, forks, slots):
    """Tail mark of each leaf from the model, and the cap mark of the read port: a list leaf that
    starts at N - T or later, with a FORKS that cuts below L - 1 fork steps."""
    s = [index for index, valid in slots if valid]
    marked = build_schedule(kinds, fast=True, tail_t=t, tail_s=s, fork_cap=forks)
    assert [(leaf.first, leaf.log2size, leaf.kind) for leaf in marked] == \
        [(leaf.first, leaf.log2size, leaf.kind) for leaf in leaves]
    marks = []
    for leaf in marked:
        capped = (not leaf.tail and leaf.first >= len(kinds) - t and 0 < forks < PATHS - 1)
        marks += [int(leaf.tail), int(capped), forks if capped else 0]
    return marks


def write_list(handle, name, values):
    if values is None:
        handle.write(f"{name} -1\n")
    else:
        values = [int(value) for value in values]
        handle.write(f"{name} {len(values)} {' '.join(map(str, values))}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=300)
    parser.add_argument("--out", default="build/codecon")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)

    # Tables for the bench's own reference, straight from py3gpp.
    rate_match = importlib.import_module("py3gpp.nrRateMatchPolar")
    tables = (
        ("reliability", helper.frozen_pos_table),
        ("subblock", rate_match.subblock_interleaving(np.arange(32))),
    )
    with open(os.path.join(args.out, "tables.txt"), "w", encoding="ascii") as handle:
        for name, values in tables:
            write_list(handle, name, values)

    # The model gives every map. py3gpp ranks without rate-matching exclusions,
    # so its set is written only for E >= N.
    codes = FIXED + [random_code(rng) for _ in range(args.cases)]
    with open(os.path.join(args.out, "cases.txt"), "w", encoding="ascii") as handle:
        for number, (link, a, e) in enumerate(codes):
            params = code_params(link, a, e)
            built = construct(params)
            handle.write(f"case {link} {a} {e} {params.log2n} {params.k} {params.n_pc} "
                         f"{params.n_wm}\n")
            write_list(handle, "info", built.info_positions)
            write_list(handle, "pc", built.pc_positions)
            selected = None
            if params.mode == MODE_REPEAT:
                _, selected = helper.generate_5g_ranking(params.k + params.n_pc, params.n)
            write_list(handle, "sel", selected)
            leaves = build_schedule(built.kinds, fast=True)
            write_list(handle, "leaves", [value for leaf in leaves
                                          for value in (leaf.first, leaf.log2size, leaf.kind)])
            # every other code is built in tail mode
            if number % 2 == 0:
                t, forks, slots = random_tail(rng, params.n, leaves)
                write_list(handle, "tail", [t, forks] + [v for slot in slots for v in slot])
                write_list(handle, "marks", tail_marks(built.kinds, leaves, t, forks, slots))
            else:
                write_list(handle, "tail", None)
                write_list(handle, "marks", None)
        handle.write("end\n")

    # Input-interleaver pattern of the model for every downlink K
    with open(os.path.join(args.out, "patterns.txt"), "w", encoding="ascii") as handle:
        for k in range(1, K_MAX_DL + 1):
            write_list(handle, f"pattern{k}", input_interleaver(k))


if __name__ == "__main__":
    main()
