#!/usr/bin/env python3
import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import FROZEN, INFO, LINK_DL, LINK_UL, PARITY, code_params, construct, polar_transform  # noqa: E402
from cfec_model.decoder import PC_REGISTER, FixedDecoder, gather  # noqa: E402
from cfec_model.schedule import (LEAF_INFO, LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP,  # noqa: E402
                                 LEAF_SPC, build_schedule)

LANES = 32
ROW_W = 64
FORKING = (LEAF_INFO, LEAF_REP, LEAF_RATE1, LEAF_SPC)
REAL_CODES = [(LINK_DL, 40, 432), (LINK_UL, 200, 1024), (LINK_UL, 16, 216), (LINK_UL, 20, 32),
              (LINK_UL, 53, 64)]


def random_kinds(rng, log2n):
    """Bit classes built node by node, so that every fast-leaf kind and size turns up."""
    kinds = np.zeros(1 << log2n, dtype=np.int8)

    def fill(log2size, first):
        size = 1 << log2size
        choice = rng.random()
        if log2size <= 6 and choice < 0.45:
            pattern = rng.integers(4)
            segment = np.full(size, FROZEN if pattern in (0, 2) else INFO, dtype=np.int8)
            if pattern == 2:
                segment[-1] = INFO
            elif pattern == 3:
                segment[0] = FROZEN
            kinds[first:first + size] = segment
        elif log2size == 0:
            kinds[first] = rng.choice([FROZEN, INFO, PARITY], p=[0.4, 0.45, 0.15])
        else:
            fill(log2size - 1, first)
            fill(log2size - 1, first + size // 2)

    fill(log2n, 0)
    return kinds


def leaf_beta(rng, kind, size, paths):
    if kind == LEAF_RATE0:
        return np.zeros((paths, size), dtype=np.uint8)
    if kind == LEAF_REP:
        return np.repeat(rng.integers(0, 2, (paths, 1), dtype=np.uint8), size, axis=1)
    beta = rng.integers(0, 2, (paths, size), dtype=np.uint8)
    if kind == LEAF_SPC:
        beta[:, 0] ^= np.bitwise_xor.reduce(beta, axis=1)
    return beta


def survivors(rng, live, paths):
    """Random parents for a fork step, live paths doubling up to the list size."""
    old = np.flatnonzero(live)
    count = min(paths, 2 * len(old))
    slots = rng.permutation(paths)[:count]
    new_live = np.zeros(paths, dtype=bool)
    new_live[slots] = True
    parent = np.zeros(paths, dtype=np.int64)
    parent[slots] = rng.choice(old, size=count)
    return new_live, parent


def hex_bits(bits):
    value = 0
    for index, bit in enumerate(bits):
        value |= int(bit) << index
    return f"{value:x}"


def decode_case(out, rng, kinds, paths, dm_slot):
    n = len(kinds)
    log2n = n.bit_length() - 1
    schedule = build_schedule(kinds, fast=True)
    leaf_at = {(leaf.first, leaf.log2size): leaf for leaf in schedule}
    model = FixedDecoder(SimpleNamespace(kinds=kinds), paths, schedule=schedule)
    model.register = np.zeros((1, paths, PC_REGISTER), dtype=np.uint8)
    live = np.zeros(paths, dtype=bool)
    live[0] = True
    u_full = np.zeros((paths, n), dtype=np.uint8)
    last_first = schedule[-1].first
    out.write(f"decode {log2n} {dm_slot} {len(schedule)}\n")

    def update(leaf, to_slot):
        nonlocal live, u_full
        size = leaf.size
        if leaf.kind in FORKING:
            live_next, parent = survivors(rng, live, paths)
        else:
            live_next, parent = live.copy(), np.arange(paths)
        model.register = gather(model.register, parent[None, :])
        if leaf.kind == LEAF_PC:
            # the register rotates before the bit, and the bit is its new position 0
            beta = np.roll(model.register, -1, axis=2)[0, :, :1].copy()
        else:
            beta = leaf_beta(rng, leaf.kind, size, paths)
        u = polar_transform(beta) if size > 1 else beta
        model._advance_register(leaf, u[None, :, :])
        u_full = u_full[parent]
        u_full[:, leaf.first:leaf.first + size] = u
        live = live_next
        out.write(f"update {leaf.first} {leaf.log2size} {leaf.kind} {int(to_slot)} "
                  f"{int(leaf.first == last_first)} {hex_bits(live)}\n")
        for path in range(paths):
            out.write(f"slot {path} {parent[path]} {hex_bits(beta[path])} "
                      f"{hex_bits(model.register[0, path])}\n")

    def node(log2size, first, left_child, right_spine):
        leaf = leaf_at.get((first, log2size))
        if leaf is not None:
            update(leaf, left_child and first != last_first)
            return
        half = 1 << (log2size - 1)
        node(log2size - 1, first, True, False)
        for row in range(max(1, half // LANES)):
            low = row * LANES
            out.write(f"g {log2size} {row} {hex_bits(live)}\n")
            for path in range(paths):
                beta = polar_transform(u_full[path, first:first + half])
                out.write(f"lane {path} {hex_bits(beta[low:low + LANES])}\n")
        node(log2size - 1, first + half, False, right_spine)
        if not right_spine:
            out.write(f"combine {log2size} {int(left_child)}\n")

    node(log2n, 0, False, True)
    out.write("end\n")
    rows = []
    for path in np.flatnonzero(live):
        for row in range(max(1, n // ROW_W)):
            bits = u_full[path, row * ROW_W:(row + 1) * ROW_W]
            rows.append((dm_slot, int(path), row, min(n, ROW_W), hex_bits(bits)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--L", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=24)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    codes = [construct(code_params(*code)).kinds for code in REAL_CODES]
    for index in range(args.count - len(codes)):
        codes.append(random_kinds(rng, int(rng.integers(5, 11))))
    with open(args.out, "w") as out:
        out.write(f"param L {args.L}\n")
        previous = []
        for index, kinds in enumerate(codes):
            rows = decode_case(out, rng, np.asarray(kinds), args.L, index % 2)
            # rows of the other job slot are read again to show that this decode left them alone
            for entry in rows + previous:
                out.write("row " + " ".join(str(f) for f in entry) + "\n")
            previous = rows
        out.write("done\n")


if __name__ == "__main__":
    main()
