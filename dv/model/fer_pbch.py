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

from cfec_model import pbch
from cfec_model.decoder import FixedDecoder
from cfec_model.float_scl import FloatListDecoder
from cfec_model.ratematch import scale_llrs

LLR_STEP = 4.0
L_MAX = 8
WORKERS = 3
CHUNK = 250
NOISE_CHUNK = 100

# burst offsets in half frames: one burst, and bursts every 40, 20 and 10 ms
OFFSETS = {1: (0,), 2: (0, 8), 4: (0, 4, 8, 12), 8: (0, 2, 4, 6, 8, 10, 12, 14)}
SINGLE_BURST_GUESS = -11.0         # Es/N0 near FER 1e-2 with one burst


def nominal_factor(bursts, shifts):
    """Input LLR step per burst that puts the combined LLR at the step of make fer."""
    return LLR_STEP * 2 ** shifts[bursts - 1]


def draw(rng, count, offsets):
    """Payloads, cell IDs and true t0 of count frames, and the rate-matched bits of every burst
    (count, bursts, 864)."""
    bursts = len(offsets)
    mib = rng.integers(0, 2, (count, pbch.MIB_BITS)).astype(np.uint8)
    fourth = rng.integers(0, 2, count)
    extra = rng.integers(0, 2, (count, 3))
    cells = rng.integers(0, pbch.CELL_ID_MAX + 1, count)
    starts = rng.integers(0, pbch.HALF_FRAMES - offsets[-1], count)
    payloads = np.zeros((count, bursts, pbch.PAYLOAD_BITS), dtype=np.uint8)
    for frame in range(count):
        for burst, offset in enumerate(offsets):
            payloads[frame, burst] = pbch.payload_bits(mib[frame], starts[frame] + offset,
                                                       fourth[frame], extra[frame])
    a = pbch.interleave(payloads)
    tables = np.stack([pbch.scrambling_table(int(cell), L_MAX) for cell in cells])
    v = 2 * a[..., pbch.THIRD_LSB].astype(np.int64) + a[..., pbch.SECOND_LSB]
    scrambled = a ^ tables[np.arange(count)[:, None], v]
    buffers = pbch.circular_buffer(pbch.attach_crc(scrambled))
    bits = buffers[..., np.arange(pbch.PBCH_E) % pbch.PBCH_PARAMS.n]
    return payloads[:, 0], cells, starts, bits


def true_masks(cells, starts, offsets):
    """Masks of the group of each frame's true t0, (count, bursts, 512)."""
    deltas = np.stack([np.stack([pbch.payload_difference(int(t0), offset, int(cell), L_MAX)
                                 for offset in offsets]) for cell, t0 in zip(cells, starts)])
    return pbch.difference_mask(deltas)


def channel(rng, bits, es_n0_db):
    """LLRs 2y / sigma^2 of BPSK over AWGN, with Es/N0 per burst (bursts,)."""
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (np.asarray(es_n0_db, dtype=np.float64) / 10.0)))
    sigma = sigma[None, :, None]
    received = (1.0 - 2.0 * bits) + sigma * rng.standard_normal(bits.shape)
    return 2.0 * received / sigma ** 2, sigma


def fixed_channel(llr, masks, factor, shifts):
    """The model's combining of 8-bit LLRs round(factor llr), at the combine shift of the
    table given."""
    raw = np.clip(np.round(llr * factor), -128, 127)
    sums = pbch.accumulate(scale_llrs(raw), masks)
    return pbch.round_shift(sums, shifts[llr.shape[-2] - 1])


def run_curve_chunk(job):
    offsets, es_n0, count, seed, shifts, paths = job
    rng = np.random.default_rng(seed)
    payloads, cells, starts, bits = draw(rng, count, offsets)
    masks = true_masks(cells, starts, offsets)
    llr, _ = channel(rng, bits, es_n0)
    members = np.zeros((count, pbch.HALF_FRAMES), dtype=bool)
    members[np.arange(count), starts] = True
    construction = pbch.pbch_construction()
    errors = {}
    results = {
        "float": FloatListDecoder(construction.kinds, paths).decode(pbch.combine_float(llr, masks)),
        "fixed": FixedDecoder(construction, paths, fast=True, check=False).decode(
            fixed_channel(llr, masks, nominal_factor(len(offsets), shifts), shifts)),
    }
    for name, result in results.items():
        choice, t0, payload = pbch.decide(result, members, cells, L_MAX)
        errors[name] = (choice < 0) | (t0 != starts) | np.any(payload != payloads, axis=1)
    return errors["float"], errors["fixed"]


def run_noise_chunk(job):
    offsets, es_n0, count, seed, shifts, scalings, paths = job
    rng = np.random.default_rng(seed)
    cells = rng.integers(0, pbch.CELL_ID_MAX + 1, count)
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (es_n0 / 10.0)))
    llr = 2.0 * sigma * rng.standard_normal((count, len(offsets), pbch.PBCH_E)) / sigma ** 2
    decoder = FixedDecoder(pbch.pbch_construction(), paths, fast=True, check=False)
    rows = []
    for cell in cells:
        rows.append(pbch.group_hypotheses(0xFFFF, offsets, int(cell), L_MAX))
    counts = []
    for scaling in scalings:
        factor = nominal_factor(len(offsets), shifts) * scaling
        channels, members, owners, row_cells, zeros = [], [], [], [], 0
        for frame, groups in enumerate(rows):
            for group in groups:
                raw = np.clip(np.round(llr[frame, :group.bursts] * factor), -128, 127)
                sums = pbch.accumulate(scale_llrs(raw), group.masks)
                combined = pbch.round_shift(sums, shifts[group.bursts - 1])
                zeros += int(np.sum(combined == 0))
                channels.append(combined)
                members.append(pbch.member_flags(group.members))
                owners.append(frame)
                row_cells.append(int(cells[frame]))
        result = decoder.decode(np.stack(channels))
        owners = np.asarray(owners)
        alarms = []
        for zero_rule in (True, False):
            choice, _, _ = pbch.decide(result, np.stack(members), np.asarray(row_cells), L_MAX,
                                       zero_rule)
            alarms.append(len(np.unique(owners[choice >= 0])))
        counts.append((alarms[0], alarms[1], len(channels), zeros))
    return counts


def crossing(points, target=1e-2):
    """Es/N0 where log10(FER) crosses the target, linear between grid points."""
    points = sorted(points)
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= target >= f1 and f1 > 0:
            y0, y1 = np.log10(max(f0, 1e-9)), np.log10(f1)
            return x0 + (np.log10(target) - y0) * (x1 - x0) / (y1 - y0)
    return float("nan")


def jobs_of(offsets, es_n0, frames, seed, shifts, paths):
    jobs = []
    for index, start in enumerate(range(0, frames, CHUNK)):
        jobs.append((offsets, tuple(es_n0), min(CHUNK, frames - start), seed * 100003 + index,
                     shifts, paths))
    return jobs


def curve(pool, options, name, offsets, boost):
    """FER of float and fixed-point combining on a 0.25 dB grid of the weak bursts' Es/N0."""
    bursts = len(offsets)
    powers = np.zeros(bursts)
    powers[0] = boost
    guess = SINGLE_BURST_GUESS - 10 * np.log10(bursts - 1 + 10 ** (boost / 10))
    es_n0 = round(4 * guess) / 4 - 1.0
    points = {"float": [], "fixed": []}
    print("%s: offsets %s, burst 0 at %+.1f dB, %d frames per point, seed %d, input step %g"
          % (name, ",".join(map(str, offsets)), boost, options.frames, options.seed,
             nominal_factor(bursts, options.shifts)))
    print("%8s %10s %10s" % ("Es/N0", "float", "fixed"))
    for point in range(16):
        started = time.time()
        seed = options.seed * 1000 + 50 * bursts + (10 if boost else 0) + point
        parts = list(pool.map(run_curve_chunk, jobs_of(offsets, es_n0 + powers, options.frames,
                                                        seed, options.shifts, 8)))
        row = {"float": np.concatenate([part[0] for part in parts]).mean(),
               "fixed": np.concatenate([part[1] for part in parts]).mean()}
        for key in points:
            points[key].append((es_n0, row[key]))
        print("%8.2f %10.4f %10.4f   (%.0f s)" % (es_n0, row["float"], row["fixed"],
                                                   time.time() - started))
        sys.stdout.flush()
        if point == 0 and min(row.values()) < 1e-2:
            es_n0 -= 1.0
            points = {"float": [], "fixed": []}
            continue
        if max(row.values()) < 3e-3:
            break
        es_n0 += 0.25
    at = {key: crossing(values) for key, values in points.items()}
    loss = at["fixed"] - at["float"]
    print("Es/N0 at FER 1e-2: float %.2f dB, fixed %.2f dB, loss %.2f dB"
          % (at["float"], at["fixed"], loss))
    print()
    return at, loss


def noise_run(pool, options, bursts, es_n0):
    offsets = OFFSETS[bursts]
    jobs = []
    for index, start in enumerate(range(0, options.noise_frames, NOISE_CHUNK)):
        jobs.append((offsets, es_n0, min(NOISE_CHUNK, options.noise_frames - start),
                     (options.seed * 1000 + 900 + bursts) * 100003 + index, options.shifts,
                     tuple(options.scalings), 8))
    parts = list(pool.map(run_noise_chunk, jobs))
    print("noise only, %d bursts (offsets %s), noise of Es/N0 %.2f dB, %d frames, all 16 "
          "hypotheses" % (bursts, ",".join(map(str, offsets)), es_n0, options.noise_frames))
    for index, scaling in enumerate(options.scalings):
        alarms = sum(part[index][0] for part in parts)
        without = sum(part[index][1] for part in parts)
        groups = sum(part[index][2] for part in parts)
        zeros = sum(part[index][3] for part in parts)
        print("  input step %-7g false alarms %d (%.1e), without the all-zero rule %d, "
              "groups decoded %d, combined LLRs at 0 %.1f%%"
              % (nominal_factor(bursts, options.shifts) * scaling, alarms,
                 alarms / options.noise_frames, without, groups,
                 100.0 * zeros / (groups * pbch.PBCH_PARAMS.n)))
    print()
    sys.stdout.flush()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, nargs="*", default=[1, 2, 4, 8])
    parser.add_argument("--strong", type=float, default=6.0,
                        help="dB of the strong burst over three weak ones, 0 for no such run")
    parser.add_argument("--noise-frames", type=int, default=5000)
    parser.add_argument("--scalings", type=float, nargs="*", default=[1.0, 0.25, 0.0625],
                        help="noise-only input steps as fractions of the nominal one")
    parser.add_argument("--shifts", default=",".join(map(str, pbch.COMBINE_SHIFT)),
                        help="combine shift for 1 to 8 bursts")
    parser.add_argument("--workers", type=int, default=WORKERS)
    options = parser.parse_args()
    options.shifts = tuple(int(x) for x in options.shifts.split(","))
    if len(options.shifts) != pbch.BURSTS_MAX:
        raise SystemExit("--shifts needs %d values" % pbch.BURSTS_MAX)

    print("PBCH combining, L_max %d, random cell ID, MIB and true t0, only the true t0 "
          "enabled, combine shifts %s" % (L_MAX, ",".join(map(str, options.shifts))))
    print()
    summary = []
    crossings = {}
    with ProcessPoolExecutor(options.workers) as pool:
        for bursts in options.bursts:
            at, loss = curve(pool, options, "%d bursts, equal SNR" % bursts, OFFSETS[bursts], 0.0)
            crossings[bursts] = at["fixed"]
            summary.append(("%d equal" % bursts, at, loss))
        if options.strong:
            at, loss = curve(pool, options, "1 strong and 3 weak", OFFSETS[4], options.strong)
            summary.append(("1 strong, 3 weak", at, loss))
        if options.noise_frames:
            for bursts in options.bursts:
                if np.isfinite(crossings[bursts]):
                    noise_run(pool, options, bursts, round(20 * crossings[bursts]) / 20)
    print("%-18s %12s %12s %8s" % ("bursts", "float dB", "fixed dB", "loss"))
    for name, at, loss in summary:
        print("%-18s %12.2f %12.2f %8.2f" % (name, at["float"], at["fixed"], loss))
    failed = [name for name, at, loss in summary
              if name in ("4 equal", "8 equal", "1 strong, 3 weak")
              and not (np.isfinite(loss) and loss <= 0.25)]
    if failed:
        raise SystemExit("fixed-point loss above 0.25 dB or not measured: " + ", ".join(failed))


if __name__ == "__main__":
    main()
