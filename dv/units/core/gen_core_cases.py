#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cfec_model.code import LINK_DL, LINK_UL, code_params, construct, pc_register_run, polar_transform  # noqa: E402
from cfec_model.crc import dci_attach, uci_attach  # noqa: E402
from cfec_model.decision import check_paths, select_path  # noqa: E402
from cfec_model.decoder import FixedDecoder  # noqa: E402
from cfec_model.encoder import encode_block  # noqa: E402
from cfec_model.schedule import (LEAF_INFO, LEAF_NAMES, LEAF_RATE1, LEAF_REP, LEAF_SPC,  # noqa: E402
                                 build_schedule)
from cfec_model.timing import NO_REDUCTION, attempt_cycles, decode_timing  # noqa: E402

CH_MAX = 31
TARGETS = [(LINK_DL, 40, 432), (LINK_UL, 200, 1024)]
# codes that are a single leaf: SPC and Rate-1 of 32 and 64 bits
WHOLE_CODE = [(LINK_UL, 20, 32), (LINK_UL, 21, 32), (LINK_UL, 52, 64), (LINK_UL, 53, 64)]
RNTI = 0x4A3C
T_MAX = 2047
S_MAX = 8
FORKS = (0, 1, 2, 3, 7, 15)

# T and S of the target codes in the configured code set
TAIL_TARGETS = [((LINK_DL, 40, 432), 24, (496,)), ((LINK_UL, 200, 1024), 56, ())]
# configured code set of the interface specification with its T and S, decoded with FORKS 0 and 1
CODE_SET = [
    ((LINK_DL, 40, 108), 32, ()),
    ((LINK_DL, 40, 216), 32, (232, 240)),
    ((LINK_DL, 40, 432), 24, (496,)),
    ((LINK_DL, 60, 864), 44, (472, 482, 484, 488)),
    ((LINK_UL, 16, 216), 8, ()),
    ((LINK_UL, 64, 256), 16, ()),
    ((LINK_UL, 100, 576), 32, ()),
    ((LINK_UL, 200, 1024), 56, ()),
]
CODE_SET_FORKS = (0, 1)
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


def holds(leaf, s):
    return any(leaf.first <= index < leaf.first + leaf.size for index in s)


def capped_mark(leaf, tail, paths):
    """Cap mark and cap of the code context's read port: a list leaf that starts at N - T or
    later, with a FORKS that cuts below the L - 1 fork steps of the largest leaf."""
    n, t, s, forks = tail
    if leaf.tail or leaf.first < n - t or not holds(leaf, s) or not 0 < forks < paths - 1:
        return 0, 0
    return 1, forks


def random_tail(rng, n, count, forks):
    """T anywhere from 0 to past N, and count distinct S indices of up to 10 bits, one of them
    inside the tail when there is one."""
    t = int(rng.choice([rng.integers(0, n + 1), rng.integers(0, n // 4 + 1), n, T_MAX]))
    s = set()
    if t > 0 and count > 0:
        s.add(int(rng.integers(max(0, n - t), n)))
    while len(s) < count:
        s.add(int(rng.integers(0, 1024)) if rng.random() < 0.1 else int(rng.integers(0, n)))
    return t, tuple(sorted(s)), forks


def write_case(out, params, rng, style, paths, tail=None, note="", full=False, retries=0):
    """Attempt 0 of one code block, followed by up to retries retries that flip the entries of
    its flip list in order."""
    construction = construct(params)
    n = 1 << params.log2n
    if tail is None:
        leaves = build_schedule(construction.kinds, fast=True)
        marks = [(0, 0)] * len(leaves)
    else:
        t, s, forks = tail
        leaves = build_schedule(construction.kinds, fast=True, tail_t=t, tail_s=s, fork_cap=forks)
        marks = [capped_mark(leaf, (n, t, s, forks), paths) for leaf in leaves]
    cycles, _ = decode_timing(leaves, params.log2n, paths)
    channel = channel_for(construction, rng, style)
    decoder = FixedDecoder(construction, paths, fast=True, schedule=leaves)
    title = f"link {params.link} A {params.a} E {params.e} K {params.k} style {style}"
    if tail is not None:
        title += f" T {tail[0]} S {','.join(map(str, tail[1])) or '-'} FORKS {tail[2]}"
    if note:
        title += f" {note}"
    first = decoder.decode(channel[None, :])
    steps = [int(step) for step in first["flip_steps"][0, :int(first["flip_count"][0])]]
    for attempt in range(min(retries, len(steps)) + 1):
        flip_step = steps[attempt - 1] if attempt else 0
        result = decoder.decode(channel[None, :], flip_step) if attempt else first
        passed, _, _, _ = check_paths(construction, result["u"][0], [(RNTI, True)])
        choice = int(select_path(passed, result["live"][0], result["metric"][0]))
        retry = f" retry {attempt} step {flip_step}" if attempt else ""
        out.write(f"# {title}{retry}\n")
        out.write(f"case {params.log2n} {len(leaves)} {int(full)}\n")
        for leaf, (capped, forks) in zip(leaves, marks):
            out.write(f"leaf {leaf.kind} {leaf.log2size} {leaf.first} {int(leaf.tail)} {capped} {forks}\n")
        out.write(f"start {attempt} {flip_step}\n")
        out.write(f"cycles {attempt_cycles(cycles, attempt)}\n")
        out.write("ch " + "".join(f"{int(v) & 0xFF:02x}" for v in channel) + "\n")
        for path in range(paths):
            bits = result["u"][0, path]
            value = sum(int(b) << i for i, b in enumerate(bits[:n]))
            live = int(result["live"][0, path])
            metric = int(result["metric"][0, path])
            out.write(f"expect {path} {live} {metric} {value:0{n // 4}x}\n")
        out.write(f"pass {sum(int(p) << i for i, p in enumerate(passed)):x}\n")
        out.write(f"select {choice}\n")
        if not attempt:
            out.write(f"flip {len(steps)} " + " ".join(map(str, steps + [0] * (8 - len(steps)))) +
                      "\n")
        out.write("end\n")
    return leaves, tail, marks


def leaf_class(leaf):
    if not leaf.tail:
        return "list"
    return "quick" if leaf.kind in NO_REDUCTION else "reduced"


def tail_labels(leaves, tail, marks):
    """What one tail case reaches."""
    t, s, forks = tail
    boundary = leaves[-1].first + leaves[-1].size - t
    labels = {f"S table of {len(s)}", f"FORKS {forks}"}
    for leaf, (capped, _) in zip(leaves, marks):
        if leaf.tail:
            labels.add(f"tail {LEAF_NAMES[leaf.kind]}")
        elif leaf.first >= boundary and holds(leaf, s):
            labels.add("list leaf inside the tail")
        if capped and leaf.kind in (LEAF_RATE1, LEAF_SPC):
            labels.add(f"capped {LEAF_NAMES[leaf.kind]} {leaf.size}")
    for before, after in zip(leaves, leaves[1:]):
        if before.tail and before.kind in (LEAF_INFO, LEAF_RATE1):
            # a left child is followed by the G step of its parent, a right child by a combine
            step = "combine" if (before.first >> before.log2size) & 1 else "G step"
            labels.add(f"tail {LEAF_NAMES[before.kind]} before a {step}")
        first, second = leaf_class(before), leaf_class(after)
        if first == "quick" and second != "quick":
            labels.add(f"quick tail leaf before a {second} leaf")
        if second == "quick" and first != "quick":
            labels.add(f"quick tail leaf after a {first} leaf")
    return labels


def wanted_labels(paths):
    wanted = {f"S table of {count}" for count in range(S_MAX + 1)}
    wanted |= {f"FORKS {forks}" for forks in FORKS}
    wanted |= {f"tail {name}" for name in LEAF_NAMES.values()}
    wanted.add("list leaf inside the tail")
    wanted |= {f"tail {kind} before a {step}" for kind in ("info", "rate1")
               for step in ("G step", "combine")}
    wanted |= {f"quick tail leaf {where} a {other} leaf" for where in ("before", "after")
               for other in ("list", "reduced")}
    if paths > 2:
        wanted |= {f"capped rate1 {size}" for size in (2, 4, 8, 16, 64)}
        wanted |= {f"capped spc {size}" for size in (4, 8, 16, 64)}
    return wanted


def capped_targets(rng, paths):
    """Codes with T and S that put one S index in a Rate-1 or SPC leaf of each size, with a
    FORKS below the leaf's fork steps."""
    found = {}
    wanted = {(kind, log2size) for kind in (LEAF_RATE1, LEAF_SPC) for log2size in range(1, 7)}
    for _ in range(400):
        params = random_code(rng) if rng.random() < 0.8 else small_code(rng)
        kinds = construct(params).kinds
        n = 1 << params.log2n
        for leaf in build_schedule(kinds, fast=True):
            key = (leaf.kind, leaf.log2size)
            if key in wanted and key not in found:
                t = n - leaf.first + int(rng.integers(0, 2)) * int(rng.integers(0, leaf.first + 1))
                s = {leaf.first + int(rng.integers(0, leaf.size))}
                while len(s) < int(rng.integers(1, S_MAX + 1)):
                    s.add(int(rng.integers(0, n)))
                forks = int(rng.integers(1, max(2, min(paths - 1, leaf.size))))
                found[key] = (params, (t, tuple(sorted(s)), forks))
        if len(found) == len(wanted):
            break
    return [found[key] for key in sorted(found)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--L", type=int, default=2)
    parser.add_argument("--count", type=int, default=12)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tail", type=int, default=0, help="tail-mode cases after the others")
    parser.add_argument("--retries", type=int, default=0,
                        help="retry cases after the first attempt of every code, up to 8")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    styles = ["noisy", "random", "saturated"]
    with open(args.out, "w") as out:
        out.write(f"param L {args.L}\n")
        for link, a, e in TARGETS:
            write_case(out, code_params(link, a, e), rng, "noisy", args.L,
                       retries=args.retries)
        for index in range(2):
            write_case(out, small_code(rng), rng, styles[index % 3], args.L, retries=args.retries)
        for index, (link, a, e) in enumerate(WHOLE_CODE):
            write_case(out, code_params(link, a, e), rng, styles[index % 3], args.L,
                       retries=args.retries)
        for index in range(args.count):
            write_case(out, random_code(rng), rng, styles[index % 3], args.L, retries=args.retries)
        if args.tail:
            labels = set()
            fixed = TAIL_TARGETS + [TAIL_PC, TAIL_WHOLE_CODE]
            for index, ((link, a, e), t, s) in enumerate(fixed):
                tail = (t, s, FORKS[(index + 1) % len(FORKS)])
                labels |= tail_labels(*write_case(out, code_params(link, a, e), rng, "crc", args.L,
                                                  tail, retries=args.retries))
            tail_styles = ["crc", "noisy", "random", "saturated"]
            for index, (params, tail) in enumerate(capped_targets(rng, args.L)):
                labels |= tail_labels(*write_case(out, params, rng, tail_styles[index % 4], args.L,
                                                  tail, retries=args.retries))
            for index in range(args.tail):
                params = small_code(rng) if index % 4 == 3 else random_code(rng)
                tail = random_tail(rng, 1 << params.log2n, index % (S_MAX + 1),
                                   FORKS[index % len(FORKS)])
                labels |= tail_labels(*write_case(out, params, rng, tail_styles[index % 4], args.L,
                                                  tail, retries=args.retries))
            for (link, a, e), t, s in CODE_SET:
                for forks in CODE_SET_FORKS:
                    labels |= tail_labels(*write_case(out, code_params(link, a, e), rng, "crc",
                                                      args.L, (t, s, forks), "code set", True,
                                                      args.retries))
            missing = sorted(wanted_labels(args.L) - labels)
            if missing:
                sys.exit("tail cases miss: " + ", ".join(missing))


if __name__ == "__main__":
    main()
