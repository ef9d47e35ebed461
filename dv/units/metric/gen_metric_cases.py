#!/usr/bin/env python3
import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import INFO  # noqa: E402
from cfec_model.decoder import FixedDecoder  # noqa: E402
from cfec_model.schedule import (LEAF_INFO, LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP,  # noqa: E402
                                 LEAF_SPC, Leaf)
from cfec_model.timing import leaf_phases  # noqa: E402

LEAF_MAX = 64
LLR_MAX = 127
N = 1024
SIZES = {
    LEAF_RATE0: range(0, 7),
    LEAF_RATE1: range(1, 7),
    LEAF_REP: range(1, 7),
    LEAF_SPC: range(2, 7),
    LEAF_INFO: range(0, 1),
    LEAF_PC: range(0, 1),
}
KINDS = list(SIZES)


class LeafRunner:
    """Path state of one decoder instance, advanced one leaf at a time by the model's leaf code."""

    def __init__(self, paths):
        construction = SimpleNamespace(kinds=np.full(N, INFO, dtype=np.int64))
        self.decoder = FixedDecoder(construction, paths, fast=True, schedule=[])
        self.paths = paths
        self.reset()

    def reset(self):
        self.decoder._start(np.zeros((1, N), dtype=np.int16))

    def run(self, kind, log2size, llr, pc_bits, cap=0):
        size = 1 << log2size
        decoder = self.decoder
        if kind == LEAF_PC:
            # the PC leaf takes its bit from the register after one rotation
            decoder.register[0, :, 1] = pc_bits
        leaf = Leaf(kind, log2size, 0, False, cap)
        beta = decoder._leaf(leaf, llr[None, :, :size].astype(np.int16))
        origin = decoder.history[-1][2][0]
        bits = [int(sum(int(b) << i for i, b in enumerate(beta[0, slot]))) for slot in range(self.paths)]
        return {
            "live": [bool(v) for v in decoder.live[0]],
            "parent": [int(v) for v in origin],
            "beta": bits,
            "metric": [int(v) for v in decoder.metric[0]],
        }

    def reliability_order(self, magnitude, size):
        order = self.decoder._reliability_order(magnitude[None, :, :size])[0]
        return order


def random_llr(rng, paths, style):
    shape = (paths, LEAF_MAX)
    if style == "small":
        return rng.integers(-3, 4, shape)
    if style == "saturated":
        return rng.choice([-LLR_MAX, LLR_MAX], shape)
    if style == "negative":
        return -rng.integers(0, LLR_MAX + 1, shape)
    if style == "zero":
        return np.zeros(shape, dtype=np.int64)
    if style == "mixed":
        big = rng.integers(-LLR_MAX, LLR_MAX + 1, shape)
        small = rng.integers(-6, 7, shape)
        return np.where(rng.random(shape) < 0.3, small, big)
    return rng.integers(-LLR_MAX, LLR_MAX + 1, shape)


STYLES = ["uniform", "uniform", "mixed", "mixed", "small", "saturated", "negative"]


class Writer:
    def __init__(self, paths, runner, rng):
        self.paths = paths
        self.runner = runner
        self.rng = rng
        self.lines = [f"param {paths}"]
        self.leaves = 0
        self.counts = {}

    def sequence(self):
        self.runner.reset()
        self.pending_init = 1

    def leaf(self, kind, log2size, llr, pc_bits=None, cap=0):
        """One leaf. A cap from 1 to L - 2 marks a list leaf in the tail whose fork steps are cut,
        and the model applies it to Rate-1 and SPC leaves only."""
        rng = self.rng
        if pc_bits is None:
            pc_bits = rng.integers(0, 2, self.paths)
        # lanes past the leaf carry noise, which the design must ignore
        size = 1 << log2size
        noisy = llr.copy()
        noisy[:, size:] = rng.integers(-LLR_MAX, LLR_MAX + 1, (self.paths, LEAF_MAX - size))
        expect = self.runner.run(kind, log2size, llr, pc_bits, cap)
        latency = len(leaf_phases(Leaf(kind, log2size, 0, False, cap), self.paths))
        first = int(rng.integers(0, N // size)) * size
        to_slot = int(rng.integers(0, 2))
        last = int(rng.integers(0, 2))
        pc_mask = sum(int(b) << p for p, b in enumerate(pc_bits))
        live_mask = sum(int(v) << p for p, v in enumerate(expect["live"]))
        self.lines.append(f"leaf {self.pending_init} {kind} {first} {log2size} {to_slot} {last} {pc_mask} "
                          f"{cap} {latency}")
        self.lines.append("llr " + " ".join(str(int(v)) for v in noisy.reshape(-1)))
        self.lines.append("expect {} {} {} {}".format(
            live_mask,
            " ".join(str(v) for v in expect["parent"]),
            " ".join(str(v) for v in expect["metric"]),
            " ".join(f"{v:016x}" for v in expect["beta"])))
        self.pending_init = 0
        self.leaves += 1
        self.counts[(kind, log2size)] = self.counts.get((kind, log2size), 0) + 1
        return expect

    def random_leaf(self, kind=None, log2size=None, style=None, cap=0):
        rng = self.rng
        if kind is None:
            kind = KINDS[int(rng.integers(0, len(KINDS)))]
        if log2size is None:
            sizes = list(SIZES[kind])
            log2size = sizes[int(rng.integers(0, len(sizes)))]
        if style is None:
            style = STYLES[int(rng.integers(0, len(STYLES)))]
        return self.leaf(kind, log2size, random_llr(rng, self.paths, style), cap=cap)

    def random_cap(self):
        if self.paths <= 2 or self.rng.random() < 0.75:
            return 0
        return int(self.rng.integers(1, self.paths - 1))

    def warm_up(self, count):
        for _ in range(count):
            self.random_leaf(kind=[LEAF_INFO, LEAF_REP, LEAF_RATE1, LEAF_SPC][int(self.rng.integers(0, 4))])


def leaf_cases(paths, rng, sequences):
    runner = LeafRunner(paths)
    writer = Writer(paths, runner, rng)

    # every kind and size from several starting states
    for kind in KINDS:
        for log2size in SIZES[kind]:
            for warm in (0, 1, 3):
                writer.sequence()
                writer.warm_up(warm)
                writer.random_leaf(kind, log2size)
                writer.random_leaf(kind, log2size)

    # Rate-0 of 64 saturated LLRs, from one path and from a full list
    for warm in (0, 4):
        writer.sequence()
        writer.warm_up(warm)
        writer.leaf(LEAF_RATE0, 6, np.full((paths, LEAF_MAX), -LLR_MAX))
        writer.random_leaf(LEAF_RATE1, 6)

    # metrics pinned at the limit on all but one path, then forks among saturated candidates
    writer.sequence()
    writer.warm_up(4)
    llr = np.full((paths, LEAF_MAX), -LLR_MAX)
    llr[0] = LLR_MAX
    writer.leaf(LEAF_RATE0, 6, llr)
    writer.random_leaf(LEAF_REP, 6, style="saturated")
    writer.random_leaf(LEAF_SPC, 6, style="saturated")
    writer.random_leaf(LEAF_RATE1, 6, style="saturated")

    # Rate-1 over 64 lanes
    for style in ("uniform", "small", "mixed", "zero"):
        writer.sequence()
        writer.warm_up(int(rng.integers(0, 4)))
        writer.random_leaf(LEAF_RATE1, 6, style=style)

    # repetition ties across a full list of equal metrics
    for log2size in (1, 3, 6):
        writer.sequence()
        while sum(runner.decoder.live[0]) < paths:
            writer.leaf(LEAF_INFO, 0, np.zeros((paths, LEAF_MAX), dtype=np.int64))
        writer.leaf(LEAF_REP, log2size, np.zeros((paths, LEAF_MAX), dtype=np.int64))
        same = np.repeat(random_llr(rng, 1, "small"), paths, axis=0)
        writer.leaf(LEAF_REP, log2size, same)
        writer.random_leaf(LEAF_REP, log2size, style="small")

    # SPC with odd parity where the double flip of the parity candidate survives
    wins = 0
    for _ in range(40):
        writer.sequence()
        writer.warm_up(int(rng.integers(1, 4)))
        log2size = int(rng.integers(2, 7))
        size = 1 << log2size
        llr = rng.integers(8, 40, (paths, LEAF_MAX)) * rng.choice([-1, 1], (paths, LEAF_MAX))
        least = rng.integers(0, size, paths)
        second = (least + 1 + rng.integers(0, size - 1, paths)) % size
        for p in range(paths):
            llr[p, least[p]] = int(rng.choice([-1, 1])) * int(rng.integers(1, 5))
            close = abs(int(llr[p, least[p]])) + int(rng.integers(0, 2))
            llr[p, second[p]] = int(np.sign(llr[p, second[p]])) * close
            if np.bitwise_xor.reduce((llr[p, :size] < 0).astype(np.int64)) == 0:
                llr[p, least[p]] *= -1
        hard = (llr[:, :size] < 0).astype(np.int64)
        order = runner.reliability_order(np.abs(llr), size)
        expect = writer.leaf(LEAF_SPC, log2size, llr)
        # a survivor that differs from the parity-only decision took a fork candidate 2p + 1
        for slot in range(paths):
            origin = expect["parent"][slot]
            plain = hard[origin].copy()
            plain[order[origin, 0]] ^= 1
            plain_bits = int(sum(int(b) << i for i, b in enumerate(plain)))
            if expect["live"][slot] and expect["beta"][slot] != plain_bits:
                wins += 1
    if wins == 0:
        raise SystemExit("no SPC case where a double flip survives")

    # Rate-1 and SPC leaves of a list leaf in the tail, with every cap that cuts
    for kind in (LEAF_RATE1, LEAF_SPC):
        for log2size in SIZES[kind]:
            for cap in range(1, paths - 1):
                writer.sequence()
                writer.warm_up(int(rng.integers(0, 4)))
                writer.random_leaf(kind, log2size, cap=cap)
                writer.random_leaf(kind, log2size)

    # random sequences
    for _ in range(sequences):
        writer.sequence()
        for _ in range(int(rng.integers(1, 12))):
            writer.random_leaf(cap=writer.random_cap())

    writer.lines.append("end")
    return writer


def order_cases(paths, rng, count):
    runner = LeafRunner(paths)
    lines = [f"param {paths}"]
    patterns = ["uniform", "small", "equal", "falling", "rising"]
    for index in range(count):
        log2size = index % 7 if index < 70 else int(rng.integers(0, 7))
        pattern = patterns[index % len(patterns)] if index < 200 else "uniform"
        if pattern == "small":
            magnitude = rng.integers(0, 3, (paths, LEAF_MAX))
        elif pattern == "equal":
            magnitude = np.full((paths, LEAF_MAX), int(rng.integers(0, LLR_MAX + 1)))
        elif pattern == "falling":
            magnitude = np.tile(np.arange(LEAF_MAX, 0, -1) + 63, (paths, 1))
        elif pattern == "rising":
            magnitude = np.tile(np.arange(LEAF_MAX), (paths, 1)) * 2
        else:
            magnitude = rng.integers(0, LLR_MAX + 1, (paths, LEAF_MAX))
        size = 1 << log2size
        order = runner.reliability_order(magnitude, size)
        valid = min(paths, size)
        offsets = []
        magnitudes = []
        for p in range(paths):
            for t in range(paths):
                if t < valid:
                    offsets.append(int(order[p, t]))
                    magnitudes.append(int(magnitude[p, order[p, t]]))
                else:
                    offsets.append(-1)
                    magnitudes.append(-1)
        lines.append(f"order {log2size}")
        lines.append("magnitude " + " ".join(str(int(v)) for v in magnitude.reshape(-1)))
        lines.append("expect " + " ".join(str(v) for v in offsets) + " " + " ".join(str(v) for v in magnitudes))
    lines.append("end")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Leaf vectors for the metric unit bench.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sequences", type=int, default=150)
    parser.add_argument("--orders", type=int, default=600)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for paths in (2, 4, 8):
        rng = np.random.default_rng(args.seed * 100 + paths)
        writer = leaf_cases(paths, rng, args.sequences)
        with open(os.path.join(args.out, f"leaves_l{paths}.txt"), "w") as handle:
            handle.write("\n".join(writer.lines) + "\n")
        with open(os.path.join(args.out, f"order_l{paths}.txt"), "w") as handle:
            handle.write("\n".join(order_cases(paths, rng, args.orders)) + "\n")
        print(f"L={paths}: {writer.leaves} leaves, {args.orders} orders")


if __name__ == "__main__":
    main()
