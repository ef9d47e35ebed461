#!/usr/bin/env python3
import os

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import argparse
import json
import resource
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cfec_model.code import LINK_DL, code_params, construct
from cfec_model.decoder import NOT_STOPPED, FixedDecoder
from cfec_model.ratematch import recover, scale_llrs
from cfec_model.schedule import build_schedule
from cfec_model.timing import leaf_update_cycles
from code_set import CODE_SET, EARLY_TERM_TABLE, TAIL_TABLE
from fer import LLR_STEP, batch_encode, code_name, frame_errors, frames, operating_point
from tailsearch import MARGIN_DB, PATHS, Log, allowed_excess, excess_bound

CANDIDATES = 44             # candidates of one blind search
SPACING = 7                 # decoder start and end around every candidate
THRESHOLD_MAX = 65535
NOISE_SEED = 999            # noise-only frames draw from seed * 1000 + NOISE_SEED


# FRAMES

def run_chunk(job):
    """Frame errors and the accumulator after every leaf of one chunk of frames.

    Noise-only frames carry the noise of the real frames at the same Es/N0 and the same LLR
    scaling, with no codeword under it.
    """
    code, es_n0, count, seed, noise, tail = job
    params = code_params(*code)
    construction = construct(params)
    payloads, llr = frames(params, construction, count, es_n0, seed)
    if noise:
        sigma = np.sqrt(1.0 / (2.0 * 10 ** (es_n0 / 10.0)))
        llr = llr - 2.0 * (1.0 - 2.0 * batch_encode(params, construction, payloads)) / sigma ** 2
    raw = np.clip(np.round(llr * LLR_STEP), -128, 127)
    channel = recover(scale_llrs(raw), params.n, params.mode, params.link)
    t, s, cap = tail
    decoder = FixedDecoder(construction, PATHS, fast=True, tail_t=t, tail_s=s, fork_cap=cap,
                           check=False)
    decoder.keep_accumulated = True
    result = decoder.decode(channel)
    errors = frame_errors(params, construction, payloads, result["u"], result["live"],
                          result["metric"])
    return errors, result["accumulated_by_leaf"].astype(np.int32)


def measure(pool, code, es_n0, count, seed, noise, tail, chunk):
    """Errors and accumulators of a frame set; the set depends on seed, count and chunk."""
    jobs = []
    for index, start in enumerate(range(0, count, chunk)):
        jobs.append((tuple(code), es_n0, min(chunk, count - start), seed * 100003 + index, noise,
                     tail))
    parts = list(pool.map(run_chunk, jobs))
    return (np.concatenate([part[0] for part in parts]),
            np.concatenate([part[1] for part in parts]))


class FrameSet:
    """Real frames at the operating point and 0.1 dB below it, and noise-only frames."""

    def __init__(self, pool, code, es_n0, options, seed, frames_total, log):
        started = time.time()
        self.code, self.es_n0, self.frames = code, es_n0, frames_total
        tail = tail_entry(code, options)
        self.errors, self.real = measure(pool, code, es_n0, frames_total, seed, False, tail,
                                         options.chunk)
        self.errors_low, _ = measure(pool, code, es_n0 - MARGIN_DB, frames_total, seed, False,
                                     tail, options.chunk)
        _, self.noise = measure(pool, code, es_n0, options.noise_frames,
                                seed * 1000 + NOISE_SEED, True, tail, options.chunk)
        self.allowed = allowed_excess(self.errors_low, self.errors, frames_total)
        log("  seed %d: %d real frames, FER %.4f, %.4f at %.2f dB, allowed excess %.5f, "
            "%d noise-only frames (%.0f s)" % (seed, frames_total, self.errors.mean(),
                                              self.errors_low.mean(), es_n0 - MARGIN_DB,
                                              self.allowed, options.noise_frames,
                                              time.time() - started))


def tail_entry(code, options):
    if not options.tail:
        return (0, (), 0)
    t, s, cap = TAIL_TABLE[code]
    return (t, tuple(s), cap)


# TERMINATION RULE

class Code:
    """Leaf schedule and stop cycles of one code as the decoder runs it."""

    def __init__(self, code, options):
        construction = construct(code_params(*code))
        t, s, cap = tail_entry(code, options)
        self.schedule = build_schedule(construction.kinds, fast=True, tail_t=t, tail_s=s,
                                       fork_cap=cap)
        self.n = len(construction.kinds)
        log2n = self.n.bit_length() - 1
        self.cycles = np.array(leaf_update_cycles(self.schedule, log2n, PATHS))
        self.full = int(self.cycles[-1])
        self.firsts = np.array([leaf.first for leaf in self.schedule])
        self.listed = np.array([not leaf.tail for leaf in self.schedule])

    def positions(self):
        """P values that give different checks: the first index of every list leaf."""
        return sorted(set(int(first) for first in self.firsts[self.listed]))

    def stops(self, accumulated, position, threshold):
        """Leaf at which each frame stops, or NOT_STOPPED, from its accumulator per leaf."""
        checked = self.listed & (self.firsts >= position) & (threshold > 0)
        over = (accumulated > threshold) & checked[None, :]
        return np.where(over.any(axis=1), over.argmax(axis=1), NOT_STOPPED)

    def frame_cycles(self, stops):
        return np.where(stops == NOT_STOPPED, self.full, self.cycles[np.maximum(stops, 0)])


def judge(code, frame_set, position, threshold):
    """Real frames lost to the stop only, its excess bound, and cycles of the candidates."""
    real_stops = code.stops(frame_set.real, position, threshold)
    lost = int(np.sum((real_stops != NOT_STOPPED) & ~frame_set.errors))
    noise_stops = code.stops(frame_set.noise, position, threshold)
    return {"position": position, "threshold": threshold, "lost": lost,
            "bound": excess_bound(lost, 0, frame_set.frames),
            "passed": bool(excess_bound(lost, 0, frame_set.frames) <= frame_set.allowed),
            "real_cycles": float(code.frame_cycles(real_stops).mean()),
            "noise_cycles": float(code.frame_cycles(noise_stops).mean()),
            "noise_stopped": float(np.mean(noise_stops != NOT_STOPPED))}


def lowest_threshold(code, frame_set, position):
    """Smallest THETA at this P whose stops hold the loss bound, or None.

    A higher THETA stops a subset of the frames that a lower one stops, so the lost frames
    fall as THETA rises and a bisection finds the edge.
    """
    top = min(int(frame_set.real.max()), THRESHOLD_MAX)
    if not judge(code, frame_set, position, top)["passed"]:
        return None
    low, high = 1, top
    while low < high:
        middle = (low + high) // 2
        if judge(code, frame_set, position, middle)["passed"]:
            high = middle
        else:
            low = middle + 1
    return low


def search(code, frame_set):
    """The lowest passing THETA of every P that saves cycles on noise-only frames, most saved
    first, and the later P of two that save alike."""
    states = []
    for position in code.positions():
        threshold = lowest_threshold(code, frame_set, position)
        if threshold is None:
            continue
        state = judge(code, frame_set, position, threshold)
        if state["noise_cycles"] < code.full:
            states.append(state)
    return sorted(states, key=lambda state: (state["noise_cycles"], -state["position"]))


# REPORT

def blind_cycles(code, state, real_count):
    """Mean cycles per candidate of a blind search, decode cycles and spacing."""
    noise_count = CANDIDATES - real_count
    with_stop = (real_count * state["real_cycles"] + noise_count * state["noise_cycles"]
                 ) / CANDIDATES
    return code.full + SPACING, with_stop + SPACING


def state_text(state):
    return ("P=%d THETA=%d: %d real lost, bound %.5f, noise-only stopped %.1f%%, cycles real "
            "%.1f, noise-only %.1f" % (state["position"], state["threshold"], state["lost"],
                                       state["bound"], 100 * state["noise_stopped"],
                                       state["real_cycles"], state["noise_cycles"]))


def run(pool, options, log):
    codes = [CODE_SET[i] for i in options.codes] if options.codes else [
        code for code in CODE_SET if code[0] == LINK_DL]
    log("early termination search, %d real and %d noise-only frames, confirmation on %d real "
        "frames, seeds %d and %d, tail mode %s" % (
            options.frames, options.noise_frames, options.confirm_frames, options.seed,
            options.confirm_seed, "on" if options.tail else "off"))
    rows = []
    for code in codes:
        started = time.time()
        model = Code(code, options)
        es_n0 = operating_point(pool, code, options.seed, frames_total=options.point_frames,
                                chunk=options.chunk)
        log("%s: Es/N0 %.2f dB, %d leaves, %d decode cycles, configured P=%d THETA=%d" % (
            code_name(code), es_n0, len(model.schedule), model.full,
            *EARLY_TERM_TABLE[code]))
        trial = FrameSet(pool, code, es_n0, options, options.seed, options.frames, log)
        states = search(model, trial)
        for state in states[:options.show]:
            log("    " + state_text(state))

        # the states in order of saving, on frames that did not choose them
        check = FrameSet(pool, code, es_n0, options, options.confirm_seed, options.confirm_frames,
                         log)
        kept, stepped = None, 0
        for state in states:
            confirmed = judge(model, check, state["position"], state["threshold"])
            if confirmed["passed"]:
                kept = confirmed
                break
            stepped += 1
        if kept is None:
            kept = judge(model, check, 0, 0)
        off, on = blind_cycles(model, kept, options.real)
        row = dict(kept, code=list(code), code_name=code_name(code), es_n0=es_n0,
                   allowed=check.allowed, stepped_back=stepped, states=len(states),
                   full=model.full, blind_off=off, blind_on=on, seconds=time.time() - started)
        rows.append(row)
        log("  kept %s, %d stepped back, %.0f s" % (state_text(kept), stepped, row["seconds"]))
        with open(os.path.join(options.out, "search_seed%d.json" % options.seed), "w") as handle:
            json.dump(rows, handle, indent=1)

    log()
    log("blind search of %d candidates with %d real DCI, cycles per candidate including %d "
        "of start and end" % (CANDIDATES, options.real, SPACING))
    log("%-12s %8s %5s %6s %6s %8s %9s %10s %10s %7s" % (
        "code", "Es/N0", "P", "THETA", "lost", "bound", "allowed", "without", "with",
        "saving"))
    for row in rows:
        log("%-12s %8.2f %5d %6d %6d %8.5f %9.5f %10.1f %10.1f %6.1f%%" % (
            row["code_name"], row["es_n0"], row["position"], row["threshold"], row["lost"],
            row["bound"], row["allowed"], row["blind_off"], row["blind_on"],
            100 * (1 - row["blind_on"] / row["blind_off"])))
    log("entries: " + " ".join("%s:%d:%d:%d:%d" % (
        "dl" if row["code"][0] == LINK_DL else "ul", row["code"][1], row["code"][2],
        row["position"], row["threshold"]) for row in rows))
    return 0


def cpu_seconds():
    return sum(resource.getrusage(who).ru_utime + resource.getrusage(who).ru_stime
               for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=30000, help="real frames of the search")
    parser.add_argument("--noise-frames", type=int, default=10000,
                        help="noise-only frames of the search and of the confirmation")
    parser.add_argument("--confirm-frames", type=int, default=60000,
                        help="real frames of the confirmation")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--confirm-seed", type=int, default=3)
    parser.add_argument("--point-frames", type=int, default=4000,
                        help="frames per point of the operating-point finder")
    parser.add_argument("--real", type=int, default=1,
                        help="real DCIs among the candidates of the reported blind search")
    parser.add_argument("--tail", action="store_true",
                        help="decode with the configured tail entry of each code")
    parser.add_argument("--codes", type=int, nargs="*", help="indices into the code set")
    parser.add_argument("--show", type=int, default=5, help="best states printed per code")
    parser.add_argument("--chunk", type=int, default=1000)
    parser.add_argument("--workers", type=int, default=1)
    parser.add_argument("--out", default="build/etsearch")
    options = parser.parse_args()
    if not 0 <= options.real <= CANDIDATES:
        parser.error("--real must be 0 to %d" % CANDIDATES)

    os.makedirs(options.out, exist_ok=True)
    log = Log(os.path.join(options.out, "search_seed%d.txt" % options.seed))
    started = time.time()
    with ProcessPoolExecutor(options.workers) as pool:
        status = run(pool, options, log)
    log("total %.0f s on %d workers, %.0f s of CPU" % (time.time() - started, options.workers,
                                                      cpu_seconds()))
    return status


if __name__ == "__main__":
    sys.exit(main())
