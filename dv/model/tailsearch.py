#!/usr/bin/env python3
import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from budget import CODE_SET, code_budget
from cfec_model.code import FROZEN, LINK_DL, code_params, construct
from fer import measure

S_MAX = 4


def operating_point(pool, code, frames, seed, low, high):
    """Es/N0 on a 0.25 dB grid where the tail-off FER is closest above 3e-2."""
    best = None
    for es_n0 in np.arange(high, low - 0.01, -0.25):
        rate = measure(pool, code, "fixed", es_n0, frames, seed).mean()
        best = (es_n0, rate)
        if rate >= 3e-2:
            break
    return best


def search(pool, code, es_n0, frames, seed, margin):
    """Greedy T and S of the tailored CA-SCL paper, section 4, Algorithm 2.

    T grows one information index at a time (frozen indices join the tail with the next
    information index). When the frame errors on the fixed frame set stop being similar
    to those of plain CA-SCL, the index that just entered the tail goes to S if that
    restores them; otherwise, or with S full, the search stops.
    """
    params = code_params(*code)
    kinds = construct(params).kinds
    n = params.n
    baseline = int(measure(pool, code, "fixed", es_n0, frames, seed).sum())
    allowed = baseline * (1 + margin) + 2
    trail = []
    t, chosen = 0, []
    decided = [i for i in range(n - 1, -1, -1) if kinds[i] != FROZEN]
    for index in decided:
        trial = n - index
        errors = int(measure(pool, code, "fixed", es_n0, frames, seed, tail_t=trial,
                             tail_s=chosen).sum())
        trail.append((trial, tuple(chosen), errors))
        if errors <= allowed:
            t = trial
            continue
        if len(chosen) == S_MAX:
            break

        # an S index that does not restore the frame errors ends the search
        retry = int(measure(pool, code, "fixed", es_n0, frames, seed, tail_t=trial,
                            tail_s=chosen + [index]).sum())
        trail.append((trial, tuple(chosen + [index]), retry))
        if retry > allowed:
            break
        chosen.append(index)
        t = trial
    else:
        index = -1
    # frozen indices below the failing one stay in the tail
    t = n - index - 1 if index >= 0 else n
    return t, sorted(chosen), baseline, trail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--margin", type=float, default=0.15,
                        help="relative frame-error growth still counted as similar")
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    parser.add_argument("--codes", type=int, nargs="*", help="indices into the code set")
    options = parser.parse_args()
    codes = [CODE_SET[i] for i in options.codes] if options.codes else CODE_SET

    results = []
    with ProcessPoolExecutor(options.workers) as pool:
        for code in codes:
            started = time.time()
            link, a, e = code
            rate = (a + (24 if link == LINK_DL else 11)) / e
            high = -1.0 + 10 * np.log10(rate / 0.5)
            es_n0, fer = operating_point(pool, code, 1000, options.seed, high - 6.0, high)
            t, s, baseline, trail = search(pool, code, es_n0, options.frames, options.seed,
                                           options.margin)
            _, plain = code_budget(link, a, e)
            _, tailed = code_budget(link, a, e, tail=(t, tuple(s)))
            saving = 1 - tailed["cycles"] / plain["cycles"]
            results.append((code, t, s, saving))
            print("%s A=%d E=%d: Es/N0 %.2f dB (FER %.3f on 1000 frames), %d frames, seed %d, "
                  "%d errors without tail" % ("DL" if link == LINK_DL else "UL", a, e, es_n0,
                                              fer, options.frames, options.seed, baseline))
            print("  T=%d S=%s, decode cycles %d -> %d (%.1f%% saved), %d trials, %.0f s" % (
                t, ",".join(map(str, s)) or "-", plain["cycles"], tailed["cycles"],
                100 * saving, len(trail), time.time() - started))
            print("  last trials (T, S, errors): " + "; ".join(
                "%d %s %d" % (trial, list(chosen), errors) for trial, chosen, errors in trail[-4:]))
            sys.stdout.flush()
    print("average saving: %.1f%%" % (100 * np.mean([r[3] for r in results])))
    print("TAIL_TABLE = {")
    for (link, a, e), t, s, _ in results:
        print("    (%d, %d, %d): (%d, (%s))," % (link, a, e, t, ", ".join(map(str, s)) +
                                                   ("," if len(s) == 1 else "")))
    print("}")


if __name__ == "__main__":
    main()
