#!/usr/bin/env python3
import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import LINK_DL, LINK_UL, code_params, construct, pc_register_run, polar_transform  # noqa: E402
from cfec_model.crc import dci_attach, uci_attach  # noqa: E402
from cfec_model.decision import check_paths, select_path  # noqa: E402
from cfec_model.decoder import FixedDecoder  # noqa: E402
from cfec_model.encoder import encode_block  # noqa: E402
from cfec_model.schedule import LEAF_NAMES, build_schedule  # noqa: E402

CH_MAX = 31
TARGETS = [(LINK_DL, 40, 432), (LINK_UL, 200, 1024)]
# codes that are a single leaf: SPC and Rate-1 of 32 and 64 bits
WHOLE_CODE = [(LINK_UL, 20, 32), (LINK_UL, 21, 32), (LINK_UL, 52, 64), (LINK_UL, 53, 64)]
RNTI = 0x4A3C
T_MAX = 2047
S_MAX = 4

# T and S of the target codes from the tail-table search
TAIL_TARGETS = [((LINK_DL, 40, 432), 32, (483, 496)), ((LINK_UL, 200, 1024), 64, (962, 964, 968))]
# every parity-check bit of this CRC6 code (215, 219, 248) lies in the tail
TAIL_PC = ((LINK_UL, 16, 216), 48, (236,))
# a 64-bit SPC code that is one tail leaf
TAIL_WHOLE_CODE = ((LINK_UL, 52, 64), 64, ())


def random_code(rng):
    while True:
        link = int(rng.integers(0, 2))
        a = int(rng.integers(12, 141 if link == LINK_DL else 300))
        e = int(rng.integers(a + 30, 4 * a + 200))
        params = code_params(link, a, e)
        if params.valid and not params.segmented:
            return params


def small_code(rng):
    # uplink CRC6 codes reach N = 32 and 64
    while True:
        a = int(rng.integers(12, 20))
        e = int(rng.integers(a + 10, 60))
        params = code_params(LINK_UL, a, e)
        if params.valid and params.log2n <= 6:
            return params


def channel_for(construction, rng, style):
    n = len(construction.kinds)
    k = len(construction.info_positions)
    params = construction.params
    if style == "random":
        return rng.integers(-CH_MAX, CH_MAX + 1, n)
    if style == "crc":
        # a payload with a valid CRC, so that some paths pass and the selection means something
        payload = rng.integers(0, 2, params.a).astype(np.int8)
        if params.link == LINK_DL:
            block = dci_attach(payload, RNTI)
        else:
            block = uci_attach(payload, params.crc_bits)
        _, x, _ = encode_block(construction, block)
    else:
        info = rng.integers(0, 2, k)
        u = pc_register_run(construction.kinds, info)
        x = polar_transform(np.asarray(u, dtype=np.uint8)[None, :])[0]
    signal = np.where(x != 0, -1.0, 1.0)
    if style == "saturated":
        return np.where(signal < 0, -CH_MAX, CH_MAX).astype(np.int64)
    sigma = float(rng.uniform(0.6, 1.1))
    llr = 8.0 * (signal + sigma * rng.standard_normal(n))
    return np.clip(np.rint(llr), -CH_MAX, CH_MAX).astype(np.int64)


def whole_leaf_schedule(kinds, t, s):
    """List-mode leaves, marked tail when they start at N - T or later and hold no index of S."""
    boundary = len(kinds) - t
    leaves = []
    for leaf in build_schedule(kinds, fast=True):
        special = any(leaf.first <= index < leaf.first + leaf.size for index in s)
        leaves.append(dataclasses.replace(leaf, tail=leaf.first >= boundary and not special))
    return leaves


def random_tail(rng, n):
    """T anywhere from 0 to past N, and S with one index inside the tail when there is one."""
    t = int(rng.choice([rng.integers(0, n + 1), rng.integers(0, n // 4 + 1), n, T_MAX]))
    s = [int(x) for x in rng.integers(0, n, int(rng.integers(0, S_MAX)))]
    if t > 0:
        s.append(int(rng.integers(max(0, n - t), n)))
    return t, tuple(sorted(set(s)))


def write_case(out, params, rng, style, paths, tail=None):
    construction = construct(params)
    if tail is None:
        leaves = build_schedule(construction.kinds, fast=True)
    else:
        leaves = whole_leaf_schedule(construction.kinds, *tail)
    channel = channel_for(construction, rng, style)
    decoder = FixedDecoder(construction, paths, fast=True, schedule=leaves)
    result = decoder.decode(channel[None, :])
    passed, _, _, _ = check_paths(construction, result["u"][0], [(RNTI, True)])
    choice = int(select_path(passed, result["live"][0], result["metric"][0]))
    n = 1 << params.log2n
    title = f"link {params.link} A {params.a} E {params.e} K {params.k} style {style}"
    if tail is not None:
        title += f" T {tail[0]} S {','.join(map(str, tail[1])) or '-'}"
    out.write(f"# {title}\n")
    out.write(f"case {params.log2n} {len(leaves)}\n")
    for leaf in leaves:
        out.write(f"leaf {leaf.kind} {leaf.log2size} {leaf.first} {int(leaf.tail)}\n")
    out.write("ch " + "".join(f"{int(v) & 0xFF:02x}" for v in channel) + "\n")
    for path in range(paths):
        bits = result["u"][0, path]
        value = sum(int(b) << i for i, b in enumerate(bits[:n]))
        live = int(result["live"][0, path])
        metric = int(result["metric"][0, path])
        out.write(f"expect {path} {live} {metric} {value:0{n // 4}x}\n")
    out.write(f"pass {sum(int(p) << i for i, p in enumerate(passed)):x}\n")
    out.write(f"select {choice}\n")
    out.write("end\n")
    return leaves, tail


def tail_coverage(written):
    """Fails the run when the tail cases miss a leaf kind or never resume list decoding."""
    kinds = set()
    resumed = False
    for leaves, (t, s) in written:
        boundary = leaves[-1].first + leaves[-1].size - t
        for leaf in leaves:
            if leaf.tail:
                kinds.add(leaf.kind)
            elif leaf.first >= boundary and any(leaf.first <= i < leaf.first + leaf.size for i in s):
                resumed = True
    missing = sorted(LEAF_NAMES[kind] for kind in set(LEAF_NAMES) - kinds)
    if missing or not resumed:
        sys.exit(f"tail cases miss leaf kinds {missing} or a list leaf inside the tail")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--L", type=int, default=2)
    parser.add_argument("--count", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tail", type=int, default=0, help="tail-mode cases after the others")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    styles = ["noisy", "random", "saturated"]
    with open(args.out, "w") as out:
        out.write(f"param L {args.L}\n")
        for link, a, e in TARGETS:
            write_case(out, code_params(link, a, e), rng, "noisy", args.L)
        for index in range(2):
            write_case(out, small_code(rng), rng, styles[index % 3], args.L)
        for index, (link, a, e) in enumerate(WHOLE_CODE):
            write_case(out, code_params(link, a, e), rng, styles[index % 3], args.L)
        for index in range(args.count):
            write_case(out, random_code(rng), rng, styles[index % 3], args.L)
        if args.tail:
            written = []
            for (link, a, e), t, s in TAIL_TARGETS + [TAIL_PC, TAIL_WHOLE_CODE]:
                written.append(write_case(out, code_params(link, a, e), rng, "crc", args.L, (t, s)))
            tail_styles = ["crc", "noisy", "random", "saturated"]
            for index in range(args.tail):
                params = small_code(rng) if index % 4 == 3 else random_code(rng)
                tail = random_tail(rng, 1 << params.log2n)
                written.append(write_case(out, params, rng, tail_styles[index % 4], args.L, tail))
            tail_coverage(written)


if __name__ == "__main__":
    main()
