#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cfec_model.code import LINK_DL, LINK_UL, code_params, construct
from cfec_model.schedule import (LEAF_INFO, LEAF_NAMES, LEAF_PC, LEAF_RATE0, LEAF_RATE1,
                                 LEAF_REP, TAIL_RULE, TAIL_RULES, TAIL_SPLIT, TAIL_WHOLE, build_schedule,
                                 schedule_summary)

MACRO_MIN_LOG2 = 7          # LLR vectors of 128 entries or more sit in macros
PE_PER_PATH = 32
FORK_STEP = 5
SEARCH = 3
SHORT_LEAF = 3
INGRESS = 20
CONSTRUCTION = 30
WRITE_BACK = 60
DECISION = {LINK_DL: 60, LINK_UL: 150}
LIMIT = {LINK_DL: 1200, LINK_UL: 3500}

CODE_SET = [
    (LINK_DL, 40, 108),
    (LINK_DL, 40, 216),
    (LINK_DL, 40, 432),
    (LINK_DL, 60, 864),
    (LINK_UL, 16, 216),
    (LINK_UL, 64, 256),
    (LINK_UL, 100, 576),
    (LINK_UL, 200, 1024),
]

# T and S per code from tailsearch.py
TAIL_TABLES = {
    TAIL_SPLIT: {
        (LINK_DL, 40, 108): (53, (76, 81)),
        (LINK_DL, 40, 216): (25, (232,)),
        (LINK_DL, 40, 432): (26, (496,)),
        (LINK_DL, 60, 864): (41, (472, 482, 484, 488)),
        (LINK_UL, 16, 216): (10, ()),
        (LINK_UL, 64, 256): (42, (216, 226, 228, 232)),
        (LINK_UL, 100, 576): (45, (468,)),
        (LINK_UL, 200, 1024): (93, (936, 944, 962, 964)),
    },
    TAIL_WHOLE: {
        (LINK_DL, 40, 108): (32, ()),
        (LINK_DL, 40, 216): (32, (232, 240)),
        (LINK_DL, 40, 432): (24, (496,)),
        (LINK_DL, 60, 864): (44, (472, 482, 484, 488)),
        (LINK_UL, 16, 216): (8, ()),
        (LINK_UL, 64, 256): (16, ()),
        (LINK_UL, 100, 576): (32, ()),
        (LINK_UL, 200, 1024): (56, ()),
    },
}
TAIL_TABLE = TAIL_TABLES[TAIL_RULE]


def step_cycles(stage, log2n):
    cycles = max(1, (1 << (stage - 1)) // PE_PER_PATH)
    if stage < log2n and stage - 1 >= MACRO_MIN_LOG2:
        cycles *= 2
    return cycles + 2


def leaf_cycles(leaf, paths):
    if leaf.tail or leaf.kind in (LEAF_RATE0, LEAF_PC):
        return SHORT_LEAF, 0
    if leaf.kind in (LEAF_INFO, LEAF_REP):
        return FORK_STEP, 1
    if leaf.kind == LEAF_RATE1:
        steps = min(paths - 1, leaf.size)
    else:
        steps = min(paths, leaf.size)
    return SEARCH + FORK_STEP * steps, steps


def decode_cycles(schedule, log2n, paths):
    leaves = {(leaf.first, leaf.log2size): leaf for leaf in schedule}
    totals = {"cycles": 0, "internal": 0, "fork_steps": 0, "leaves": len(schedule)}

    def walk(stage, first):
        leaf = leaves.get((first, stage))
        if leaf is not None:
            cycles, forks = leaf_cycles(leaf, paths)
            totals["cycles"] += cycles
            totals["fork_steps"] += forks
            return
        totals["internal"] += 1
        totals["cycles"] += 2 * step_cycles(stage, log2n) + 1
        walk(stage - 1, first)
        walk(stage - 1, first + (1 << (stage - 1)))

    walk(log2n, 0)
    return totals


def code_budget(link, a, e, paths=8, tail=None, rule=TAIL_RULE):
    params = code_params(link, a, e)
    construction = construct(params)
    t, s = tail if tail else (0, ())
    schedule = build_schedule(construction.kinds, fast=True, tail_t=t, tail_s=s, tail_rule=rule)
    totals = decode_cycles(schedule, params.log2n, paths)
    totals["schedule"] = schedule
    totals["latency"] = (INGRESS + CONSTRUCTION + totals["cycles"] * params.blocks
                         + DECISION[link] + WRITE_BACK)
    return params, totals


def tail_savings(table, rule, paths=8):
    rows = []
    for (link, a, e), (t, s) in table.items():
        _, plain = code_budget(link, a, e, paths)
        _, tailed = code_budget(link, a, e, paths, (t, s), rule)
        rows.append(((link, a, e), t, s, plain["cycles"], tailed["cycles"],
                     1 - tailed["cycles"] / plain["cycles"]))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--L", type=int, default=8)
    parser.add_argument("--schedule", action="store_true", help="print every leaf")
    parser.add_argument("--rule", choices=TAIL_RULES, help="tail rule of --tail and --schedule")
    parser.add_argument("--tail", action="append", default=[],
                        help="link:A:E:T:S1,S2 tail entry, overrides the built-in table")
    options = parser.parse_args()
    tables = {rule: dict(TAIL_TABLES[rule]) for rule in TAIL_RULES}
    for entry in options.tail:
        link, a, e, t, s = (entry.split(":") + [""])[:5]
        tables[options.rule or TAIL_RULE][(int(link), int(a), int(e))] = (
            int(t), tuple(int(x) for x in s.split(",") if x))

    print("%-4s %5s %5s %5s %5s %7s %7s %6s %9s %8s %6s %8s" % (
        "link", "A", "E", "N", "K", "leaves", "intern", "forks", "decode", "latency", "limit",
        "of limit"))
    for link, a, e in CODE_SET:
        params, totals = code_budget(link, a, e, options.L)
        share = totals["latency"] / LIMIT[link]
        print("%-4s %5d %5d %5d %5d %7d %7d %6d %9d %8d %6d %7.0f%%" % (
            "DL" if link == LINK_DL else "UL", a, e, params.n, params.k, totals["leaves"],
            totals["internal"], totals["fork_steps"], totals["cycles"], totals["latency"],
            LIMIT[link], 100 * share))
        counts = schedule_summary(totals["schedule"])
        print("      leaves: " + ", ".join("%s/%d x%d" % (kind, size, count)
                                           for (kind, size), count in sorted(counts.items())))
        if options.schedule:
            rule = options.rule or TAIL_RULE
            _, totals = code_budget(link, a, e, options.L, tables[rule].get((link, a, e)), rule)
            for leaf in totals["schedule"]:
                print("        %4d %-5s %2d%s" % (leaf.first, LEAF_NAMES[leaf.kind], leaf.size,
                                                  " tail" if leaf.tail else ""))

    for rule in TAIL_RULES:
        if not tables[rule]:
            continue
        print()
        print("tail rule %s%s" % (rule, " (built)" if rule == TAIL_RULE else ""))
        print("%-4s %5s %5s %5s %-20s %9s %9s %7s" % ("link", "A", "E", "T", "S", "no tail",
                                                     "tail", "saving"))
        rows = tail_savings(tables[rule], rule, options.L)
        for (link, a, e), t, s, plain, tailed, saving in rows:
            print("%-4s %5d %5d %5d %-20s %9d %9d %6.1f%%" % (
                "DL" if link == LINK_DL else "UL", a, e, t, ",".join(map(str, s)) or "-",
                plain, tailed, 100 * saving))
        print("average decode-cycle saving over the code set: %.1f%%"
              % (100 * sum(row[-1] for row in rows) / len(rows)))


if __name__ == "__main__":
    main()
