#!/usr/bin/env python3
import os

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import argparse
import json
import math
import re
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from budget import PRICING_ARCH, PRICING_RTL, PRICINGS, TAIL_TIMINGS, decode_cycles
from cfec_model.code import FROZEN, LINK_DL, code_params, construct
from cfec_model.schedule import (LEAF_RATE0, MAX_FAST_LOG2, TAIL_RULE, TAIL_RULES, TAIL_SPLIT,
                                 TAIL_WHOLE, Leaf, build_schedule, node_kind)
from cfec_model.timing import RTL, decode_timing
from code_set import CODE_SET, TAIL_TABLE
from fer import WORKERS, code_name, crossing, measure, operating_point, parse_code

TAIL_SPLIT_S = "split-s"
SEARCH_RULES = TAIL_RULES + (TAIL_SPLIT_S,)
S_MAX = 8
S_REGISTERS = 4             # S entries that one tail-table entry holds
MARGIN_DB = 0.1
Z_95 = 1.6448536            # one-sided 95% normal quantile
PATHS = 8
FER_TARGET = 1e-2
GRID_STEP = 0.25
GRID_POINTS = 16


# SPLIT-FOR-S RULE

def split_s_schedule(kinds, tail_t, tail_s):
    """Leaf schedule of the split-for-S rule.

    A leaf that starts at N - T or later and holds an index of S is split down to that index,
    which is decided alone in list mode, and the rest of it is cut into the largest aligned
    fast leaves that hold no S index, in tail mode. A leaf that crosses N - T stays whole in
    list mode. Without S the schedule is the one of the whole-leaf rule.
    """
    kinds = np.asarray(kinds)
    n = len(kinds)
    boundary = max(n - tail_t, 0)
    special = set(int(x) for x in tail_s if boundary <= x < n)
    leaves = []

    def walk(log2size, first):
        size = 1 << log2size
        kind = node_kind(kinds[first:first + size]) if log2size <= MAX_FAST_LOG2 else None
        listed = any(first <= x < first + size for x in special)
        if kind is not None and size > 1 and listed and first >= boundary:
            kind = None
        if kind is not None:
            leaves.append(Leaf(kind, log2size, first, first >= boundary and not listed))
            return
        walk(log2size - 1, first)
        walk(log2size - 1, first + size // 2)

    walk(n.bit_length() - 1, 0)
    return leaves


def tail_schedule(kinds, tail_t, tail_s, rule, cap=0):
    if rule == TAIL_SPLIT_S:
        return split_s_schedule(kinds, tail_t, tail_s)
    return build_schedule(kinds, fast=True, tail_t=tail_t, tail_s=tail_s, tail_rule=rule,
                          fork_cap=cap)


def schedule_cycles(kinds, tail_t, tail_s, rule, cap=0, pricing=PRICING_RTL, timing=RTL):
    log2n = len(kinds).bit_length() - 1
    schedule = tail_schedule(kinds, tail_t, tail_s, rule, cap)
    if pricing == PRICING_ARCH:
        return decode_cycles(schedule, log2n, PATHS)["cycles"]
    return decode_timing(schedule, log2n, PATHS, timing)[0]


def variant_name(rule, cap):
    return "%s-c%d" % (rule, cap) if cap else rule


def tail_steps(kinds, rule):
    """Boundaries that T steps through, last first, each with the S entry that keeps it listed.

    Under the split rule T grows one decided index at a time. Under the whole-leaf and
    split-for-S rules it grows one leaf of the tail-off schedule at a time, and the S entry of
    a leaf is its first decided index. Frozen indices and Rate-0 leaves join the tail with the
    next step.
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


# PAIRED FRAME ERRORS

def paired_counts(off, on):
    """Frames lost by tail mode only, and frames lost by tail off only."""
    off = np.asarray(off, dtype=bool)
    on = np.asarray(on, dtype=bool)
    return int(np.sum(on & ~off)), int(np.sum(off & ~on))


def excess_bound(tail_only, off_only, frames, z=Z_95):
    """Upper one-sided bound of the FER excess of tail mode over tail off.

    Normal approximation of the paired difference, whose variance per frame is
    (b + c) / n - ((b - c) / n)^2 for b frames lost by tail mode only and c by tail off only.
    """
    difference = tail_only - off_only
    variance = max(tail_only + off_only - difference * difference / frames, 0.0)
    return (difference + z * math.sqrt(variance)) / frames


def allowed_excess(errors_low, errors_at, frames):
    """FER increase that a 0.1 dB loss causes, from tail-off errors on one frame set."""
    return (int(np.sum(errors_low)) - int(np.sum(errors_at))) / frames


class PairedTrials:
    """Tail trials on one frame set, each judged against tail off on the same frames."""

    def __init__(self, pool, code, es_n0, frames, seed, chunk, log=None):
        self.pool, self.code, self.es_n0 = pool, code, es_n0
        self.frames, self.seed, self.chunk = frames, seed, chunk
        self.log = log
        self.kinds = construct(code_params(*code)).kinds
        self.runs = 0
        self.off = self._run(es_n0)
        self.low = self._run(es_n0 - MARGIN_DB)
        self.allowed = allowed_excess(self.low, self.off, frames)
        self.plain = tuple(build_schedule(self.kinds, fast=True))
        self.known = {}

    def _run(self, es_n0, schedule=None):
        self.runs += 1
        return measure(self.pool, self.code, "fixed", es_n0, self.frames, self.seed,
                       chunk=self.chunk, schedule=schedule)

    def outcome(self, t, s, rule, cap=0):
        schedule = tail_schedule(self.kinds, t, s, rule, cap)
        key = tuple(schedule)
        if key not in self.known:
            started = time.time()
            on = self.off if key == self.plain else self._run(self.es_n0, schedule)
            tail_only, off_only = paired_counts(self.off, on)
            self.known[key] = {"tail_only": tail_only, "off_only": off_only,
                               "bound": excess_bound(tail_only, off_only, self.frames),
                               "errors": int(on.sum())}
            if self.log:
                bound = self.known[key]["bound"]
                self.log("    %-10s T=%d S=%s: %d/%d, bound %.5f, %s (%.0f s)" % (
                    variant_name(rule, cap), t, s_text(s), tail_only, off_only, bound,
                    "pass" if bound <= self.allowed else "fail", time.time() - started))
        return self.known[key]

    def accepts(self, t, s, rule, cap=0):
        return self.outcome(t, s, rule, cap)["bound"] <= self.allowed


# GREEDY SEARCH

def search(trials, rule, s_max=S_MAX, cap=0, price=schedule_cycles):
    """Greedy T and S of the tailored CA-SCL paper, Algorithm 2.

    A failing step is retried with its S entry, and the search ends when that retry fails
    too or S is full. With a cap, the retried leaf is a list leaf of at most cap fork steps.
    Of the states it accepted, the one of fewest decode cycles is returned, the later one on
    a tie.
    """
    n = len(trials.kinds)
    steps = [(n - boundary, entry) for boundary, entry in tail_steps(trials.kinds, rule)]
    t, chosen, trail = 0, [], []
    accepted = [(0, ())]
    for trial, entry in steps:
        passed = trials.accepts(trial, chosen, rule, cap)
        trail.append((trial, tuple(chosen), passed))
        if not passed:
            if len(chosen) == s_max:
                break
            passed = trials.accepts(trial, chosen + [entry], rule, cap)
            trail.append((trial, tuple(chosen + [entry]), passed))
            if not passed:
                break
            chosen.append(entry)
        t = trial
        accepted.append((t, tuple(chosen)))

    # ties go to the later state
    cycles = [price(trials.kinds, t, s, rule, cap) for t, s in accepted]
    best = min(range(len(accepted)), key=lambda index: (cycles[index], -index))
    t, chosen = accepted[best][0], list(accepted[best][1])

    # An S entry on the first tail step only moves N - T, except under split-for-S, where it
    # lists one index and leaves the rest of its leaf in tail mode, and on a capped leaf.
    while chosen and rule != TAIL_SPLIT_S:
        position = [trial for trial, _ in steps].index(t) if t else -1
        if position < 0 or steps[position][1] not in chosen:
            break
        first = n - t
        if any(leaf.first == first and leaf.fork_cap
               for leaf in tail_schedule(trials.kinds, t, chosen, rule, cap)):
            break
        chosen.remove(steps[position][1])
        t = steps[position - 1][0] if position else 0
    return t, tuple(sorted(chosen)), trail


# OUTPUT

class Log:
    def __init__(self, path):
        os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
        self.file = open(path, "w")

    def __call__(self, text=""):
        print(text)
        sys.stdout.flush()
        self.file.write(text + "\n")
        self.file.flush()


def entry_text(rule, code, t, s, cap=0):
    link, a, e = code
    text = "%s:%s:%d:%d:%d:%s" % (rule, "dl" if link == LINK_DL else "ul", a, e, t,
                                  ",".join(map(str, s)))
    return text + (":%d" % cap if cap else "")


def s_text(s):
    return ",".join(map(str, s)) or "-"


def judged(trials, t, s, rule, cap, options):
    outcome = trials.outcome(t, s, rule, cap)
    return dict(outcome, t=t, s=list(s), cap=cap, passed=outcome["bound"] <= trials.allowed,
                **judge_cycles(trials.kinds, t, s, rule, cap, options))


def judge_cycles(kinds, t, s, rule, cap, options):
    row = {}
    for name, timing in pricings(options):
        plain = schedule_cycles(kinds, 0, (), rule, 0, options.pricing, timing)
        tailed = schedule_cycles(kinds, t, s, rule, cap, options.pricing, timing)
        row["cycles_" + name] = [plain, tailed]
        row["saving_" + name] = 1 - tailed / plain
    row["cycles_off"], row["cycles_on"] = row["cycles_" + options.tail_timing]
    row["saving"] = row["saving_" + options.tail_timing]
    return row


def pricings(options):
    if options.pricing == PRICING_ARCH:
        return [(options.tail_timing, None)]
    return list(TAIL_TIMINGS.items())


def outcome_text(row, frames):
    return ("T=%d S=%s C=%d, tail only %d, off only %d, bound %.5f, cycles %d to %d (%.1f%%)"
            % (row["t"], s_text(row["s"]), row["cap"], row["tail_only"], row["off_only"],
               row["bound"], row["cycles_off"], row["cycles_on"], 100 * row["saving"]))


def summary(log, rows, frames, title, options):
    names = [name for name, _ in pricings(options)]
    log()
    log(title)
    log("%-12s %8s %7s %5s %-24s %2s %5s %5s %8s %8s %10s " % (
        "code", "Es/N0", "FER", "T", "S", "C", "b", "c", "allowed", "bound", "cycles") +
        " ".join("%7s" % name for name in names) + " result")
    for row in rows:
        log("%-12s %8.2f %7.4f %5d %-24s %2d %5d %5d %8.5f %8.5f %10s " % (
            row["code_name"], row["es_n0"], row["fer_off"], row["t"], s_text(row["s"]),
            row["cap"], row["tail_only"], row["off_only"], row["allowed"], row["bound"],
            "%d/%d" % (row["cycles_on"], row["cycles_off"])) +
            " ".join("%6.1f%%" % (100 * row["saving_" + name]) for name in names) +
            " " + ("pass" if row["passed"] else "FAIL"))
    if rows:
        log("average saving " + ", ".join(
            "%s %.1f%%" % (name, 100 * np.mean([row["saving_" + name] for row in rows]))
            for name in names) + ", %d frames per trial" % frames)


def start_code(pool, code, options, log):
    started = time.time()
    es_n0 = operating_point(pool, code, options.seed, frames_total=options.point_frames,
                            chunk=options.chunk)
    trials = PairedTrials(pool, code, es_n0, options.frames, options.seed, options.chunk, log)
    base = {"code": list(code), "code_name": code_name(code), "es_n0": es_n0,
            "fer_off": float(trials.off.mean()), "fer_low": float(trials.low.mean()),
            "allowed": trials.allowed, "frames": options.frames, "seed": options.seed}
    log("%s: Es/N0 %.2f dB, %d frames, seed %d, tail off FER %.4f, %.4f at %.2f dB, "
        "allowed excess %.5f (%.0f s)" % (code_name(code), es_n0, options.frames,
                                          options.seed, base["fer_off"], base["fer_low"],
                                          es_n0 - MARGIN_DB, trials.allowed,
                                          time.time() - started))
    return trials, base


# RUNS

def search_variants(options):
    variants = []
    for rule in options.rules:
        for cap in (options.caps if rule == TAIL_WHOLE else [0]):
            variants.append((rule, cap))
    return variants


def run_search(pool, options, log):
    codes = [CODE_SET[i] for i in options.codes] if options.codes else CODE_SET
    variants = search_variants(options)
    results = {variant_name(*variant): {"full": [], "registers": []} for variant in variants}
    path = os.path.join(options.out, "search_seed%d.json" % options.seed)

    def price(kinds, t, s, rule, cap):
        return schedule_cycles(kinds, t, s, rule, cap, options.pricing,
                               TAIL_TIMINGS[options.tail_timing])

    for code in codes:
        started = time.time()
        trials, base = start_code(pool, code, options, log)
        for rule, cap in variants:
            name = variant_name(rule, cap)
            ruled = time.time()
            t, s, trail = search(trials, rule, options.s_max, cap, price)
            full = dict(base, **judged(trials, t, s, rule, cap, options), trials=len(trail),
                        seconds=time.time() - ruled,
                        trail=[[trial, list(entries), passed] for trial, entries, passed in trail])
            results[name]["full"].append(full)
            log("  %-10s %s, %d trials, %.0f s" % (name, outcome_text(full, options.frames),
                                                   len(trail), full["seconds"]))
            if options.s_max > S_REGISTERS:
                t, s, trail = search(trials, rule, S_REGISTERS, cap, price)
                registers = dict(base, **judged(trials, t, s, rule, cap, options),
                                 trials=len(trail))
                results[name]["registers"].append(registers)
                log("  %-10s S up to %d: %s" % (name, S_REGISTERS,
                                                outcome_text(registers, options.frames)))
        log("  %d runs, %.0f s" % (trials.runs, time.time() - started))
        with open(path, "w") as handle:
            json.dump(results, handle, indent=1)

    for rule, cap in variants:
        name = variant_name(rule, cap)
        summary(log, results[name]["full"], options.frames,
                "rule %s, S up to %d, seed %d" % (name, options.s_max, options.seed), options)
        if results[name]["registers"]:
            summary(log, results[name]["registers"], options.frames,
                    "rule %s, S up to %d, seed %d" % (name, S_REGISTERS, options.seed), options)
        log("entries: " + " ".join(entry_text(rule, tuple(row["code"]), row["t"], row["s"], cap)
                                   for row in results[name]["full"]))
    return 0


def parse_entry(text):
    """RULE:link:A:E:T:S1,S2[:C], with the S list empty when S is."""
    rule, link, a, e, t, s, cap = (text.split(":") + ["", ""])[:7]
    if rule not in SEARCH_RULES:
        raise ValueError("unknown tail rule in %s" % text)
    return (rule, parse_code(":".join((link, a, e))), int(t),
            tuple(int(x) for x in s.split(",") if x), int(cap or 0))


def run_check(pool, options, log):
    tables = {}
    for text in options.tail:
        name, _, text = text.rpartition("=")
        rule, code, t, s, cap = parse_entry(text)
        name = name or variant_name(rule, cap)
        if tables.setdefault(name, (rule, {}))[0] != rule:
            raise ValueError("table %s mixes rules" % name)
        tables[name][1][code] = (t, s, cap)
    if options.built:
        tables["configured"] = (TAIL_RULE, dict(TAIL_TABLE))
    if not tables:
        log("no tail entries to check")
        return 1

    rows = {name: [] for name in tables}
    codes = [code for code in CODE_SET if any(code in table for _, table in tables.values())]
    codes += [code for _, table in tables.values() for code in table if code not in codes]
    for code in codes:
        started = time.time()
        trials, base = start_code(pool, code, options, log)
        for name, (rule, table) in tables.items():
            if code not in table:
                continue
            row = dict(base, **judged(trials, *table[code][:2], rule, table[code][2], options))
            rows[name].append(row)
            log("  %-10s %s, %s" % (name, outcome_text(row, options.frames),
                                    "pass" if row["passed"] else "FAIL"))
        log("  %d runs, %.0f s" % (trials.runs, time.time() - started))

    for name, (rule, _) in tables.items():
        summary(log, rows[name], options.frames, "paired check, %s (rule %s), seed %d" % (
            name, rule, options.seed), options)
    with open(os.path.join(options.out, "check_seed%d.json" % options.seed), "w") as handle:
        json.dump(rows, handle, indent=1)
    return 0 if all(row["passed"] for name in rows for row in rows[name]) else 1


# CONFIRMATION ON OWN FRAMES

TRIAL_LINE = re.compile(r"^    (\S+)\s+T=(\d+) S=([\d,]+|-): (\d+)/(\d+), bound ([\d.]+), (pass|fail)")


class LoggedTrials:
    """Search outcomes read back from a search log, so that a trail can be replayed.

    The log prints a trial only the first time its schedule is met, so outcomes are keyed by
    schedule, and a state whose schedule is missing raises instead of passing.
    """

    def __init__(self, code, outcomes):
        self.kinds = construct(code_params(*code)).kinds
        self.plain = tuple(build_schedule(self.kinds, fast=True))
        self.known = {}
        for rule, cap, t, s, passed in outcomes:
            self.known[tuple(tail_schedule(self.kinds, t, s, rule, cap))] = passed

    def accepts(self, t, s, rule, cap=0):
        key = tuple(tail_schedule(self.kinds, t, s, rule, cap))
        if key == self.plain:
            return True
        if key not in self.known:
            raise KeyError("no logged outcome for T=%d S=%s C=%d" % (t, s_text(s), cap))
        return self.known[key]


def logged_outcomes(path):
    """Trial outcomes of a search log, by code name."""
    outcomes, code = {}, None
    with open(path) as handle:
        for line in handle:
            if not line.startswith(" ") and ": Es/N0 " in line:
                code = line.split(":")[0]
                outcomes[code] = []
                continue
            match = TRIAL_LINE.match(line)
            if match:
                name, t, s, _, _, _, result = match.groups()
                rule, _, cap = name.partition("-c")
                entries = tuple(int(x) for x in s.split(",")) if s != "-" else ()
                outcomes[code].append((rule, int(cap or 0), int(t), entries, result == "pass"))
    return outcomes


def search_trails(path, s_max=S_MAX):
    """Trail per code and variant of a search, from its JSON or else replayed from its log."""
    with open(path) as handle:
        results = json.load(handle)
    logged = None
    trails = {}
    for name, rows in results.items():
        rule, _, cap = name.partition("-c")
        for row in rows["full"]:
            code = tuple(row["code"])
            if "trail" in row:
                trail = [(t, tuple(s), passed) for t, s, passed in row["trail"]]
            else:
                if logged is None:
                    logged = logged_outcomes(path[:-len(".json")] + ".txt")
                replay = LoggedTrials(code, logged[row["code_name"]])
                trail = search(replay, rule, s_max, int(cap or 0))[2]
            trails.setdefault(code, []).append((rule, int(cap or 0), trail))
    return trails


def candidates(kinds, trails, price):
    """States accepted by the search, best saving first, one per schedule.

    States that give the same schedule keep the one of fewest S entries and lowest cap.
    """
    states = {(0, (), TAIL_WHOLE, 0)}
    for rule, cap, trail in trails:
        states.update((t, tuple(sorted(s)), rule, cap) for t, s, passed in trail if passed)
    best = {}
    for t, s, rule, cap in states:
        key = tuple(tail_schedule(kinds, t, s, rule, cap))
        rank = (len(s), cap, t)
        if key not in best or rank < best[key][0]:
            best[key] = (rank, (t, s, rule, cap))
    ranked = [state for _, state in best.values()]
    return sorted(ranked, key=lambda state: (price(kinds, *state), len(state[1]), state[3],
                                            -state[0]))


def step_back(states, passes):
    """First state that passes, with every state tried on the way."""
    tried = []
    for state in states:
        passed = passes(state)
        tried.append((state, passed))
        if passed:
            return state, tried
    return None, tried


def run_confirm(pool, options, log):
    source = os.path.join(options.out, "search_seed%d.json" % options.confirm)
    trails = search_trails(source, options.s_max)
    timing = TAIL_TIMINGS[options.tail_timing]

    def price(kinds, t, s, rule, cap):
        return schedule_cycles(kinds, t, s, rule, cap, options.pricing, timing)

    rows = []
    codes = [CODE_SET[i] for i in options.codes] if options.codes else CODE_SET
    for code in codes:
        started = time.time()
        trials, base = start_code(pool, code, options, log)
        states = candidates(trials.kinds, trails[code], price)
        log("  %d accepted states from the seed %d search" % (len(states), options.confirm))
        state, tried = step_back(states, lambda state: trials.accepts(*state))
        t, s, rule, cap = state
        row = dict(base, **judged(trials, t, s, rule, cap, options), stepped_back=len(tried) - 1,
                   tried=[[t, list(s), cap, passed] for (t, s, _, cap), passed in tried])
        rows.append(row)
        log("  confirmed %s, %d stepped back, %.0f s" % (
            outcome_text(row, options.frames), row["stepped_back"], time.time() - started))
        with open(os.path.join(options.out, "confirm_seed%d.json" % options.seed), "w") as handle:
            json.dump(rows, handle, indent=1)

    summary(log, rows, options.frames, "confirmed table, search seed %d, frames seed %d" % (
        options.confirm, options.seed), options)
    log("entries: " + " ".join(entry_text(TAIL_WHOLE, tuple(row["code"]), row["t"], row["s"],
                                          row["cap"]) for row in rows))
    return 0 if all(row["passed"] for row in rows) else 1


# CROSSING LOSS

class CrossingTrials:
    """FER curves against Es/N0 on one frame set per seed, tail off and on.

    Every grid point has its own frames, the same for every schedule, and a curve grows
    until each seed's FER and the pooled FER cross the target between two points.
    """

    def __init__(self, pool, code, frames, seeds, chunk, centre):
        self.pool, self.code, self.frames = pool, code, frames
        self.seeds, self.chunk = seeds, chunk
        self.kinds = construct(code_params(*code)).kinds
        self.plain = tuple(build_schedule(self.kinds, fast=True))
        self.centre = round(centre / GRID_STEP) * GRID_STEP
        self.runs = 0
        self.known = {}

    def _errors(self, es_n0, schedule):
        key = (round(es_n0 / GRID_STEP), schedule)
        if key not in self.known:
            point_seed = 1000 * np.array(self.seeds) + round((es_n0 + 20) / GRID_STEP)
            self.known[key] = [measure(self.pool, self.code, "fixed", es_n0, self.frames,
                                       int(seed), chunk=self.chunk,
                                       schedule=None if schedule == self.plain else schedule)
                               for seed in point_seed]
            self.runs += len(point_seed)
        return self.known[key]

    def curves(self, schedule):
        """Points per seed and pooled, as (Es/N0, FER) lists."""
        rates = {}

        def rate(es_n0):
            if es_n0 not in rates:
                errors = self._errors(es_n0, schedule)
                rates[es_n0] = [float(e.mean()) for e in errors] + [
                    float(np.concatenate(errors).mean())]
            return rates[es_n0]

        low = high = self.centre
        for _ in range(GRID_POINTS):
            if min(rate(low)) < FER_TARGET:
                low -= GRID_STEP
            elif max(rate(high)) >= FER_TARGET:
                high += GRID_STEP
            else:
                break
        else:
            raise RuntimeError("no FER crossing within %d points for %s"
                               % (GRID_POINTS, code_name(self.code)))
        grid = [x for x in sorted(rates) if low - 1e-9 <= x <= high + 1e-9]
        return [[(x, rates[x][index]) for x in grid] for index in range(len(self.seeds) + 1)]

    def crossings(self, t, s, rule, cap=0):
        schedule = tuple(tail_schedule(self.kinds, t, s, rule, cap))
        return [crossing(curve, FER_TARGET) for curve in self.curves(schedule)]


def crossing_row(trials, base, state, options):
    t, s, rule, cap = state
    on = trials.crossings(t, s, rule, cap)
    losses = [b - a for a, b in zip(base, on)]
    row = dict(judge_cycles(trials.kinds, t, s, rule, cap, options), t=t, s=list(s), cap=cap,
               off=base[-1], on=on[-1], losses=losses, loss=losses[-1])
    row["passed"] = bool(all(np.isfinite(losses)) and max(losses) <= MARGIN_DB + 1e-9)
    return row


def crossing_text(row):
    return ("T=%d S=%s C=%d, loss %s dB, pooled %.3f dB, cycles %d to %d (%.1f%%)"
            % (row["t"], s_text(row["s"]), row["cap"],
               " ".join("%.3f" % x for x in row["losses"][:-1]), row["loss"],
               row["cycles_off"], row["cycles_on"], 100 * row["saving"]))


def run_crossing(pool, options, log):
    trails = search_trails(options.trail, options.s_max) if options.trail else {}
    timing = TAIL_TIMINGS[options.tail_timing]

    def price(kinds, t, s, rule, cap):
        return schedule_cycles(kinds, t, s, rule, cap, options.pricing, timing)

    seeds = options.seeds
    log("crossing loss at FER %.0e, %d frames per point and seed, seeds %s, grid %.2f dB"
        % (FER_TARGET, options.frames, " ".join(map(str, seeds)), GRID_STEP))
    rows = []
    codes = [CODE_SET[i] for i in options.codes] if options.codes else CODE_SET
    for code in codes:
        started = time.time()
        centre = operating_point(pool, code, seeds[0], frames_total=options.point_frames,
                                 chunk=options.chunk)
        trials = CrossingTrials(pool, code, options.frames, seeds, options.chunk, centre)
        base = trials.crossings(0, (), TAIL_RULE)
        t, s, cap = TAIL_TABLE[code]
        entry = (t, tuple(sorted(s)), TAIL_RULE, cap)
        log("%s: tail off at FER 1e-2 %s dB, pooled %.3f dB" % (
            code_name(code), " ".join("%.3f" % x for x in base[:-1]), base[-1]))

        # step back from the configured entry, largest saving first
        states = [entry]
        if code in trails:
            ranked = candidates(trials.kinds, trails[code], price)
            key = tuple(tail_schedule(trials.kinds, *entry))
            keys = [tuple(tail_schedule(trials.kinds, *state)) for state in ranked]
            after = keys.index(key) + 1 if key in keys else 0
            states += [state for state in ranked[after:]
                       if price(trials.kinds, *state) >= price(trials.kinds, *entry)]
        tried = []
        for state in states:
            row = crossing_row(trials, base, state, options)
            tried.append(row)
            log("    %s, %s" % (crossing_text(row), "pass" if row["passed"] else "fail"))
            if row["passed"]:
                break
        row = dict(row, code=list(code), code_name=code_name(code), seeds=seeds,
                   frames=options.frames, off_seeds=base[:-1], stepped_back=len(tried) - 1,
                   tried=[[x["t"], x["s"], x["cap"], x["losses"]] for x in tried])
        rows.append(row)
        log("  %s %s, %d stepped back, %d runs, %.0f s" % (
            "kept" if row["stepped_back"] == 0 else "stepped back to", crossing_text(row),
            row["stepped_back"], trials.runs, time.time() - started))
        with open(os.path.join(options.out, "crossing_seed%s.json" % "_".join(map(str, seeds))),
                  "w") as handle:
            json.dump(rows, handle, indent=1)

    names = [name for name, _ in pricings(options)]
    log()
    log("crossing loss, %d frames per point and seed, seeds %s" % (
        options.frames, " ".join(map(str, seeds))))
    log("%-12s %5s %-28s %2s %8s %8s %s %7s %10s " % (
        "code", "T", "S", "C", "off dB", "on dB",
        " ".join("%6s" % ("s%d" % seed) for seed in seeds), "pooled", "cycles") +
        " ".join("%7s" % name for name in names) + " result")
    for row in rows:
        log("%-12s %5d %-28s %2d %8.2f %8.2f %s %7.3f %10s " % (
            row["code_name"], row["t"], s_text(row["s"]), row["cap"], row["off"], row["on"],
            " ".join("%6.3f" % x for x in row["losses"][:-1]), row["loss"],
            "%d/%d" % (row["cycles_on"], row["cycles_off"])) +
            " ".join("%6.1f%%" % (100 * row["saving_" + name]) for name in names) +
            " " + ("pass" if row["passed"] else "FAIL"))
    if rows:
        log("average saving " + ", ".join(
            "%s %.1f%%" % (name, 100 * np.mean([row["saving_" + name] for row in rows]))
            for name in names))
    log("entries: " + " ".join(entry_text(TAIL_WHOLE, tuple(row["code"]), row["t"], row["s"],
                                          row["cap"]) for row in rows))
    return 0 if all(row["passed"] for row in rows) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--point-frames", type=int, default=4000,
                        help="frames per point of the operating-point finder")
    parser.add_argument("--rules", nargs="*", choices=SEARCH_RULES,
                        default=[TAIL_WHOLE, TAIL_SPLIT_S])
    parser.add_argument("--caps", type=int, nargs="*", default=[0],
                        help="fork-step caps C of the S leaves, searched under the whole-leaf "
                             "rule, 0 for none")
    parser.add_argument("--pricing", choices=PRICINGS, default=PRICING_RTL,
                        help="decode cycles from the sequencer replay or the architecture table")
    parser.add_argument("--tail-timing", choices=sorted(TAIL_TIMINGS), default="rtl",
                        help="tail-leaf latency that picks the cheapest accepted state")
    parser.add_argument("--codes", type=int, nargs="*", help="indices into the code set")
    parser.add_argument("--s-max", type=int, default=S_MAX)
    parser.add_argument("--chunk", type=int, default=1000)
    parser.add_argument("--workers", type=int, default=WORKERS)
    parser.add_argument("--out", default="build/tailsearch")
    parser.add_argument("--check", action="store_true",
                        help="judge tail entries on one frame set instead of searching")
    parser.add_argument("--tail", action="append", default=[],
                        help="[NAME=]RULE:link:A:E:T:S1,S2[:C] entry of --check, grouped by "
                             "NAME or by rule and cap")
    parser.add_argument("--built", action="store_true",
                        help="add the configured table of code_set.py to --check")
    parser.add_argument("--confirm", type=int, metavar="SEED",
                        help="step back the states of the seed SEED search until one passes "
                             "on the frames of --seed")
    parser.add_argument("--crossing", action="store_true",
                        help="Es/N0 at FER 1e-2 with tail on minus tail off for the configured "
                             "table, stepping back along the --trail search where it exceeds "
                             "0.1 dB")
    parser.add_argument("--seeds", type=int, nargs="*", default=[1, 2],
                        help="frame seeds of --crossing, each with its own frames")
    parser.add_argument("--trail", help="search_seedN.json of the search behind the table")
    options = parser.parse_args()
    if options.pricing == PRICING_ARCH and options.tail_timing != "rtl":
        parser.error("--tail-timing needs the sequencer replay")

    if options.crossing:
        name, run = "crossing", run_crossing
        options.seed = "_".join(map(str, options.seeds))
    elif options.confirm is not None:
        name, run = "confirm", run_confirm
    elif options.check:
        name, run = "check", run_check
    else:
        name, run = "search", run_search
    log = Log(os.path.join(options.out, "%s_seed%s.txt" % (name, options.seed)))
    started = time.time()
    with ProcessPoolExecutor(options.workers) as pool:
        status = run(pool, options, log)
    log("total %.0f s on %d workers" % (time.time() - started, options.workers))
    return status


if __name__ == "__main__":
    sys.exit(main())
