#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cfec_model.code import LINK_DL, LINK_UL, code_params, construct
from cfec_model.schedule import (LEAF_INFO, LEAF_NAMES, LEAF_PC, LEAF_RATE0, LEAF_RATE1,
                                 LEAF_REP, TAIL_RULE, TAIL_RULES, TAIL_SPLIT, TAIL_SPLIT_S, TAIL_WHOLE,
                                 build_schedule, schedule_summary)
from cfec_model import timing as rtl_timing
from code_set import CODE_SET, TAIL_TABLE
from cfec_model.timing import NO_REDUCTION, RTL, Timing, decode_timing

# Pricing of the leaf schedule: a replay of the RTL sequencer with the RTL's leaf latencies
# (default), or the budget table of the architecture.
PRICING_RTL = "rtl"
PRICING_ARCH = "architecture"
PRICINGS = (PRICING_RTL, PRICING_ARCH)

# ARCHITECTURE BUDGET TABLE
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

# Split-rule entries of an earlier search, kept to compare the rules. The whole-leaf entries
# are the configured table.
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
    TAIL_WHOLE: TAIL_TABLE,
}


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
        if leaf.fork_cap:
            steps = min(steps, leaf.fork_cap)
    else:
        steps = min(paths, leaf.size)
        if leaf.fork_cap:
            steps = min(steps, leaf.fork_cap + 1)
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


def code_budget(link, a, e, paths=8, tail=None, rule=TAIL_RULE, pricing=PRICING_RTL, timing=RTL,
                large_tail=False, frozen_in_list=False, fork_cap=0):
    params = code_params(link, a, e)
    construction = construct(params)
    t, s = tail[:2] if tail else (0, ())
    if tail and len(tail) > 2:
        fork_cap = tail[2]
    schedule = build_schedule(construction.kinds, fast=True, tail_t=t, tail_s=s, tail_rule=rule,
                              large_tail=large_tail, frozen_in_list=frozen_in_list,
                              fork_cap=fork_cap)
    if pricing == PRICING_ARCH:
        totals = decode_cycles(schedule, params.log2n, paths)
    elif pricing == PRICING_RTL:
        cycles, counts = decode_timing(schedule, params.log2n, paths, timing)
        totals = {"cycles": cycles, "internal": len(schedule) - 1,
                  "fork_steps": counts[rtl_timing.FORK] // rtl_timing.SORT_STEP, "leaves": len(schedule), "counts": counts}
    else:
        raise ValueError(pricing)
    totals["schedule"] = schedule
    totals["latency"] = (INGRESS + CONSTRUCTION + totals["cycles"] * params.blocks
                         + DECISION[link] + WRITE_BACK)
    return params, totals


def tail_savings(table, rule, paths=8, pricing=PRICING_RTL, timing=RTL, fork_cap=0):
    rows = []
    for (link, a, e), entry in table.items():
        t, s = entry[:2]
        cap = entry[2] if len(entry) > 2 else fork_cap
        _, plain = code_budget(link, a, e, paths, pricing=pricing)
        _, tailed = code_budget(link, a, e, paths, (t, s, cap), rule, pricing=pricing,
                                timing=timing)
        rows.append(((link, a, e), t, s, cap, plain["cycles"], tailed["cycles"],
                     1 - tailed["cycles"] / plain["cycles"]))
    return rows


TAIL_TIMINGS = {"rtl": RTL, "d-lite": Timing(tail_quick=NO_REDUCTION),
                "d": Timing(tail_latency=1)}


def code_name(code):
    link, a, e = code
    return "%s %d/%d" % ("DL" if link == LINK_DL else "UL", a, e)


# BREAKDOWN
BREAKDOWN = (("F", (rtl_timing.F_STEP,)), ("G", (rtl_timing.G_STEP,)),
             ("comb", (rtl_timing.COMBINE,)), ("issue", (rtl_timing.ISSUE,)),
             ("search", (rtl_timing.SEARCH,)), ("fork", (rtl_timing.FORK,)),
             ("one", (rtl_timing.ONE,)), ("bubble", rtl_timing.BUBBLES))
BUBBLES = rtl_timing.BUBBLES


def print_breakdown(table, paths):
    print("decode cycles by category, %s pricing, L = %d" % (PRICING_RTL, paths))
    print("%-11s %-4s %6s " % ("code", "tail", "cycles") +
          " ".join("%6s" % name for name, _ in BREAKDOWN) + "   bubbles: " +
          " ".join("%5s" % name for name in BUBBLES))
    for code in CODE_SET:
        for label, tail in (("off", None), ("on", table[code])):
            _, totals = code_budget(*code, paths, tail, TAIL_WHOLE)
            counts = totals["counts"]
            assert sum(counts.values()) == totals["cycles"]
            print("%-11s %-4s %6d " % (code_name(code), label, totals["cycles"]) +
                  " ".join("%6d" % sum(counts[c] for c in group) for _, group in BREAKDOWN) +
                  "            " + " ".join("%5d" % counts[c] for c in BUBBLES))


# PREDICTIONS
# Candidate changes of the tail path: schedule options and tail-leaf timing.
CHANGES = {
    "b": ("split rule for S", {"tail_rule": TAIL_SPLIT_S}, RTL),
    "c": ("tail nodes of any size", {"large_tail": True}, RTL),
    "d": ("one-cycle tail leaf", {}, Timing(tail_latency=1)),
    "d-lite": ("one-cycle tail leaf for Rate-0, information, Rate-1 and PC", {},
               Timing(tail_quick=NO_REDUCTION)),
    "e1": ("Rate-0 and PC leaves in list mode", {"frozen_in_list": True}, RTL),
    "e2": ("no hold after a tail update", {}, Timing(tail_hold=False)),
    "e3": ("S leaves priced as tail leaves, a bound", {"no_s": True}, RTL),
    "f1": ("S leaves capped at 1 fork step", {"fork_cap": 1}, RTL),
    "f2": ("S leaves capped at 2 fork steps", {"fork_cap": 2}, RTL),
    "f3": ("S leaves capped at 3 fork steps", {"fork_cap": 3}, RTL),
}
COMBINATIONS = (("b",), ("c",), ("d",), ("e1",), ("e2",), ("e3",), ("b", "c"), ("c", "d"),
                ("b", "d"), ("b", "c", "d"), ("d", "e1"), ("d", "e3"), ("c", "d", "e3"),
                ("b", "c", "d", "e2"), ("d-lite",), ("e3", "d-lite"),
                ("f1",), ("f2",), ("f3",), ("f1", "d-lite"), ("f2", "d-lite"), ("f3", "d-lite"),
                ("f1", "d"), ("f2", "d"), ("f3", "d"))


def change_setup(names):
    options = {}
    latency, hold, quick = RTL.tail_latency, RTL.tail_hold, set(RTL.tail_quick)
    for name in names:
        _, extra, timing = CHANGES[name]
        options.update(extra)
        latency = min(latency, timing.tail_latency)
        hold = hold and timing.tail_hold
        quick |= set(timing.tail_quick)
    return options, Timing(tail_latency=latency, tail_hold=hold, tail_quick=tuple(sorted(quick)))


def tail_steps(code, options):
    """T values at which a leaf boundary reaches N - T, ascending."""
    params = code_params(*code)
    kinds = construct(params).kinds
    firsts = {leaf.first for leaf in build_schedule(kinds, fast=True)}
    schedule_options = {key: value for key, value in options.items() if key != "no_s"}
    firsts |= {leaf.first for leaf in build_schedule(kinds, fast=True, tail_t=params.n,
                                                     tail_s=(), **schedule_options)}
    return sorted(params.n - first for first in firsts)


def saving(code, paths, t, s, options, timing, plain):
    extra = dict(options)
    rule = extra.pop("tail_rule", TAIL_WHOLE)
    if extra.pop("no_s", False):
        s = ()
    _, tailed = code_budget(*code, paths, (t, s), rule, timing=timing, **extra)
    return 1 - tailed["cycles"] / plain


def t_for_target(code, paths, s, options, timing, plain, target=0.10):
    for t in tail_steps(code, options):
        if saving(code, paths, t, s, options, timing, plain) >= target:
            return t
    return None


def print_predictions(table, paths):
    plain = {code: code_budget(*code, paths)[1]["cycles"] for code in CODE_SET}
    print()
    print("saving at each T step, whole-leaf rule, S of the table kept (a)")
    for code in CODE_SET:
        t_now, s = table[code][:2]
        n = code_params(*code).n
        steps = []
        for t in tail_steps(code, {}):
            if t == 0:
                continue
            steps.append("%d:%.1f" % (t, 100 * saving(code, paths, t, s, {}, RTL, plain[code])))
        print("%-11s N %4d T %3d  " % (code_name(code), n, t_now) + " ".join(steps))

    print()
    print("predicted saving at the table's T and S, and T for 10% on every code")
    print("%-10s " % "change" + " ".join("%11s" % code_name(code) for code in CODE_SET) +
          "    mean")
    rows = [("now", {}, RTL)]
    rows += [(", ".join(names),) + change_setup(names) for names in COMBINATIONS]
    for label, options, timing in rows:
        savings = [saving(code, paths, *table[code][:2], options, timing, plain[code])
                   for code in CODE_SET]
        needed = [t_for_target(code, paths, table[code][1], options, timing, plain[code])
                  for code in CODE_SET]
        print("%-10s " % label + " ".join("%10.1f%%" % (100 * x) for x in savings) +
              " %6.1f%%" % (100 * sum(savings) / len(savings)))
        print("%-10s " % "  T 10%" + " ".join("%11s" % ("-" if t is None else t) for t in needed))
    print("changes: " + "; ".join("%s %s" % (name, CHANGES[name][0]) for name in CHANGES))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--L", type=int, default=8)
    parser.add_argument("--pricing", choices=PRICINGS, default=PRICING_RTL,
                        help="replay of the RTL sequencer (default) or the architecture table")
    parser.add_argument("--schedule", action="store_true", help="print every leaf")
    parser.add_argument("--rule", choices=TAIL_RULES, help="tail rule of --tail and --schedule")
    parser.add_argument("--tail", action="append", default=[],
                        help="link:A:E:T:S1,S2[:C] tail entry, overrides the built-in table")
    parser.add_argument("--cap", type=int, default=0,
                        help="fork-step cap C of the S leaves in the tail, 0 for none")
    parser.add_argument("--tail-timing", choices=TAIL_TIMINGS, default="rtl",
                        help="tail-leaf latency of the savings tables")
    options = parser.parse_args()
    tables = {rule: dict(TAIL_TABLES[rule]) for rule in TAIL_RULES}
    for entry in options.tail:
        link, a, e, t, s, c = (entry.split(":") + ["", ""])[:6]
        tables[options.rule or TAIL_RULE][(int(link), int(a), int(e))] = (
            int(t), tuple(int(x) for x in s.split(",") if x), int(c or options.cap))
    timing = TAIL_TIMINGS[options.tail_timing]

    print("%s pricing, L = %d" % (options.pricing, options.L))
    print("%-4s %5s %5s %5s %5s %7s %7s %6s %9s %8s %6s %8s" % (
        "link", "A", "E", "N", "K", "leaves", "intern", "forks", "decode", "latency", "limit",
        "of limit"))
    for link, a, e in CODE_SET:
        params, totals = code_budget(link, a, e, options.L, pricing=options.pricing)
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
            _, totals = code_budget(link, a, e, options.L, tables[rule].get((link, a, e)), rule,
                                    pricing=options.pricing, fork_cap=options.cap)
            for leaf in totals["schedule"]:
                print("        %4d %-5s %2d%s%s" % (leaf.first, LEAF_NAMES[leaf.kind], leaf.size,
                                                    " tail" if leaf.tail else "",
                                                    " cap %d" % leaf.fork_cap if leaf.fork_cap
                                                    else ""))

    for rule in TAIL_RULES:
        if not tables[rule]:
            continue
        print()
        print("tail rule %s%s, %s tail timing" % (rule, " (built)" if rule == TAIL_RULE else "",
                                                  options.tail_timing))
        print("%-4s %5s %5s %5s %-20s %3s %9s %9s %7s" % ("link", "A", "E", "T", "S", "C",
                                                         "no tail", "tail", "saving"))
        rows = tail_savings(tables[rule], rule, options.L, options.pricing, timing, options.cap)
        for (link, a, e), t, s, cap, plain, tailed, share in rows:
            print("%-4s %5d %5d %5d %-20s %3d %9d %9d %6.1f%%" % (
                "DL" if link == LINK_DL else "UL", a, e, t, ",".join(map(str, s)) or "-",
                cap, plain, tailed, 100 * share))
        print("average decode-cycle saving over the code set: %.1f%%"
              % (100 * sum(row[-1] for row in rows) / len(rows)))

    if options.pricing == PRICING_RTL:
        table = TAIL_TABLE
        print()
        print("configured table, whole-leaf rule")
        print("%-11s %4s %-28s %2s %8s " % ("code", "T", "S", "C", "no tail") +
              " ".join("%15s" % timing for timing in TAIL_TIMINGS))
        rows = {timing: tail_savings(table, TAIL_WHOLE, options.L, timing=TAIL_TIMINGS[timing])
                for timing in TAIL_TIMINGS}
        for index, code in enumerate(table):
            t, s, cap = table[code]
            print("%-11s %4d %-28s %2d %8d " % (code_name(code), t, ",".join(map(str, s)),
                                                cap, rows["rtl"][index][4]) +
                  " ".join("%7d (%4.1f%%)" % (rows[timing][index][5],
                                              100 * rows[timing][index][6])
                           for timing in TAIL_TIMINGS))
        print("mean saving: " + ", ".join(
            "%s %.1f%%" % (timing, 100 * sum(row[6] for row in rows[timing]) / len(table))
            for timing in TAIL_TIMINGS))

        print()
        print_breakdown(tables[TAIL_WHOLE], options.L)
        print_predictions(tables[TAIL_WHOLE], options.L)


if __name__ == "__main__":
    main()
