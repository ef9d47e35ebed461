#!/usr/bin/env python3
import os

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from budget import CODE_SET, code_budget
from cfec_model.code import FROZEN, code_params, construct
from cfec_model.schedule import LEAF_RATE0, TAIL_RULES, TAIL_SPLIT, build_schedule
from fer import WORKERS, code_name, measure, operating_point

S_MAX = 4
MARGIN_DB = 0.1


def tail_steps(kinds, rule):
    """Boundaries that T steps through, last first, each with the S entry that keeps it listed.

    Under the split rule T grows one decided index at a time. Under the whole-leaf rule it
    grows one leaf of the tail-off schedule at a time, and a leaf is kept in list mode by its
    first decided index. Frozen indices and Rate-0 leaves join the tail with the next step.
    """
    if rule == TAIL_SPLIT:
        return [(index, index) for index in range(len(kinds) - 1, -1, -1)
                if kinds[index] != FROZEN]
    steps = []
    for leaf in reversed(build_schedule(kinds, fast=True)):
        if leaf.kind == LEAF_RATE0:
            continue
        decided = [i for i in range(leaf.first, leaf.first + leaf.size) if kinds[i] != FROZEN]
        steps.append((leaf.first, decided[0]))
    return steps


class Trials:
    """Frame errors of tail trials on one fixed frame set, one run per distinct schedule."""

    def __init__(self, pool, code, es_n0, frames, seed, chunk):
        self.pool, self.code, self.es_n0 = pool, code, es_n0
        self.frames, self.seed, self.chunk = frames, seed, chunk
        self.kinds = construct(code_params(*code)).kinds
        self.known = {}
        self.runs = 0

    def errors(self, t, s, rule):
        key = tuple(build_schedule(self.kinds, fast=True, tail_t=t, tail_s=s, tail_rule=rule))
        if key not in self.known:
            self.known[key] = int(measure(self.pool, self.code, "fixed", self.es_n0, self.frames,
                                          self.seed, tail_t=t, tail_s=tuple(s),
                                          chunk=self.chunk, tail_rule=rule).sum())
            self.runs += 1
        return self.known[key]


def search(trials, rule, allowed):
    """Greedy T and S of the tailored CA-SCL paper, Algorithm 2.

    A trial passes when its frame errors are at most allowed. A failing step is retried with
    its index in S, and the search ends when that retry fails too or S is full.
    """
    n = len(trials.kinds)
    t, chosen, trail = 0, [], []
    for boundary, entry in tail_steps(trials.kinds, rule):
        trial = n - boundary
        errors = trials.errors(trial, chosen, rule)
        trail.append((trial, tuple(chosen), errors))
        if errors <= allowed:
            t = trial
            continue
        if len(chosen) == S_MAX:
            break
        retry = trials.errors(trial, chosen + [entry], rule)
        trail.append((trial, tuple(chosen + [entry]), retry))
        if retry > allowed:
            break
        chosen.append(entry)
        t = trial

    # an S entry on the first tail step only moves N - T
    steps = [(n - boundary, entry) for boundary, entry in tail_steps(trials.kinds, rule)]
    while chosen:
        position = [trial for trial, _ in steps].index(t) if t else -1
        if position < 0 or steps[position][1] not in chosen:
            break
        chosen.remove(steps[position][1])
        t = steps[position - 1][0] if position else 0
    return t, tuple(sorted(chosen)), trail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--rules", nargs="*", choices=TAIL_RULES, default=list(TAIL_RULES))
    parser.add_argument("--codes", type=int, nargs="*", help="indices into the code set")
    parser.add_argument("--chunk", type=int, default=1000)
    parser.add_argument("--workers", type=int, default=WORKERS)
    options = parser.parse_args()
    codes = [CODE_SET[i] for i in options.codes] if options.codes else CODE_SET

    results = {rule: [] for rule in options.rules}
    with ProcessPoolExecutor(options.workers) as pool:
        for code in codes:
            started = time.time()
            es_n0 = operating_point(pool, code, options.seed)
            trials = Trials(pool, code, es_n0, options.frames, options.seed, options.chunk)
            baseline = trials.errors(0, (), TAIL_SPLIT)
            allowed = int(measure(pool, code, "fixed", es_n0 - MARGIN_DB, options.frames,
                                  options.seed, chunk=options.chunk).sum())
            print("%s: Es/N0 %.2f dB, %d frames, seed %d, tail off %d errors, "
                  "%d errors at %.2f dB" % (code_name(code), es_n0, options.frames,
                                            options.seed, baseline, allowed,
                                            es_n0 - MARGIN_DB))
            for rule in options.rules:
                t, s, trail = search(trials, rule, allowed)
                _, plain = code_budget(*code)
                _, tailed = code_budget(*code, tail=(t, s), rule=rule)
                saving = 1 - tailed["cycles"] / plain["cycles"]
                errors = trials.errors(t, s, rule)
                results[rule].append((code, t, s, plain["cycles"], tailed["cycles"], saving,
                                      errors))
                print("  %-5s T=%d S=%s, %d errors, decode cycles %d to %d (%.1f%% saved), "
                      "%d trials" % (rule, t, ",".join(map(str, s)) or "-", errors,
                                     plain["cycles"], tailed["cycles"], 100 * saving,
                                     len(trail)))
                print("        last trials (T, S, errors): " + "; ".join(
                    "%d %s %d" % (trial, list(entries), errors)
                    for trial, entries, errors in trail[-3:]))
            print("  %d runs, %.0f s" % (trials.runs, time.time() - started))
            sys.stdout.flush()

    for rule in options.rules:
        print()
        print("rule %s" % rule)
        print("%-12s %5s %-20s %8s %8s %7s" % ("code", "T", "S", "off", "on", "saving"))
        for code, t, s, plain, tailed, saving, _ in results[rule]:
            print("%-12s %5d %-20s %8d %8d %6.1f%%" % (code_name(code), t,
                                                      ",".join(map(str, s)) or "-", plain,
                                                      tailed, 100 * saving))
        print("average saving: %.1f%%" % (100 * np.mean([row[5] for row in results[rule]])))
    print()
    print("TAIL_TABLES = {")
    for rule in options.rules:
        print("    %r: {" % rule)
        for (link, a, e), t, s, *_ in results[rule]:
            print("        (%s, %d, %d): (%d, (%s))," % (
                "LINK_DL" if link == 0 else "LINK_UL", a, e, t,
                ", ".join(map(str, s)) + ("," if len(s) == 1 else "")))
        print("    },")
    print("}")


if __name__ == "__main__":
    main()
