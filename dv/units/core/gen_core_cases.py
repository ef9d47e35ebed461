#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import LINK_DL, LINK_UL, code_params, construct, pc_register_run, polar_transform  # noqa: E402
from cfec_model.decoder import FixedDecoder  # noqa: E402
from cfec_model.schedule import build_schedule  # noqa: E402

CH_MAX = 31
TARGETS = [(LINK_DL, 40, 432), (LINK_UL, 200, 1024)]
# codes that are a single leaf: SPC and Rate-1 of 32 and 64 bits
WHOLE_CODE = [(LINK_UL, 20, 32), (LINK_UL, 21, 32), (LINK_UL, 52, 64), (LINK_UL, 53, 64)]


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
    if style == "random":
        return rng.integers(-CH_MAX, CH_MAX + 1, n)
    info = rng.integers(0, 2, k)
    u = pc_register_run(construction.kinds, info)
    x = polar_transform(np.asarray(u, dtype=np.uint8)[None, :])[0]
    signal = np.where(x != 0, -1.0, 1.0)
    if style == "saturated":
        return np.where(signal < 0, -CH_MAX, CH_MAX).astype(np.int64)
    sigma = float(rng.uniform(0.6, 1.1))
    llr = 8.0 * (signal + sigma * rng.standard_normal(n))
    return np.clip(np.rint(llr), -CH_MAX, CH_MAX).astype(np.int64)


def write_case(out, params, rng, style, paths):
    construction = construct(params)
    leaves = build_schedule(construction.kinds, fast=True)
    channel = channel_for(construction, rng, style)
    decoder = FixedDecoder(construction, paths, fast=True, schedule=leaves)
    result = decoder.decode(channel[None, :])
    n = 1 << params.log2n
    out.write(f"# link {params.link} A {params.a} E {params.e} K {params.k} style {style}\n")
    out.write(f"case {params.log2n} {len(leaves)}\n")
    for leaf in leaves:
        out.write(f"leaf {leaf.kind} {leaf.log2size} {leaf.first}\n")
    out.write("ch " + "".join(f"{int(v) & 0xFF:02x}" for v in channel) + "\n")
    for path in range(paths):
        bits = result["u"][0, path]
        value = sum(int(b) << i for i, b in enumerate(bits[:n]))
        live = int(result["live"][0, path])
        metric = int(result["metric"][0, path])
        out.write(f"expect {path} {live} {metric} {value:0{n // 4}x}\n")
    out.write("end\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--L", type=int, default=2)
    parser.add_argument("--count", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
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


if __name__ == "__main__":
    main()
