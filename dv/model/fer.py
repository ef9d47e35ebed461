#!/usr/bin/env python3
import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cfec_model.code import (LINK_DL, MODE_PUNCTURE, MODE_SHORTEN, code_params, construct,
                             polar_transform)
from cfec_model.crc import crc_bits, crc_bits_batch, rnti_bits
from cfec_model.decision import check_paths, select_path
from cfec_model.decoder import FixedDecoder
from cfec_model.float_scl import FloatListDecoder
from cfec_model.ratematch import (arrival_positions, interleave_channel, recover, scale_llrs,
                                  select_bits)

RNTI = 0x5A3C
TARGETS = {"dci": (LINK_DL, 40, 432), "uci": (1, 200, 1024)}
SHORTENED_FLOAT = 60.0


def batch_encode(params, construction, payloads):
    """Codewords of unsegmented jobs without PC bits, one row per frame."""
    if params.link == LINK_DL:
        ones = np.ones((payloads.shape[0], 24), dtype=np.int64)
        parity = crc_bits_batch(np.concatenate([ones, payloads], axis=1), 24)
        parity[:, 8:] ^= rnti_bits(RNTI)
        c = np.concatenate([payloads, parity], axis=1)[:, construction.interleaver]
    else:
        c = np.concatenate([payloads, crc_bits_batch(payloads, params.crc_bits)], axis=1)
    u = np.zeros((payloads.shape[0], params.n), dtype=np.uint8)
    u[:, construction.info_positions] = c
    selected = select_bits(polar_transform(u), params.e_block, params.mode)
    return interleave_channel(selected) if params.link != LINK_DL else selected


def frames(params, construction, count, es_n0_db, seed):
    rng = np.random.default_rng(seed)
    payloads = rng.integers(0, 2, (count, params.a)).astype(np.int64)
    codewords = batch_encode(params, construction, payloads)
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (es_n0_db / 10.0)))
    received = (1.0 - 2.0 * codewords) + sigma * rng.standard_normal(codewords.shape)
    return payloads, 2.0 * received / sigma ** 2


def float_buffer(params, llr):
    positions = arrival_positions(params.e_block, params.n, params.mode, params.link)
    fill = SHORTENED_FLOAT if params.mode == MODE_SHORTEN else 0.0
    buffer = np.full((llr.shape[0], params.n), fill, dtype=np.float64)
    if params.mode in (MODE_PUNCTURE, MODE_SHORTEN):
        buffer[:, positions] = llr
    else:
        buffer[:] = 0.0
        np.add.at(buffer, (slice(None), positions), llr)
    return buffer


def frame_errors(params, construction, payloads, u, live, metric):
    table = [(RNTI, True)] if params.link == LINK_DL else None
    passed, _, _, decoded = check_paths(construction, u, table)
    choice = select_path(passed, live, metric)
    rows = np.arange(u.shape[0])
    chosen = decoded[rows, np.maximum(choice, 0)]
    return (choice < 0) | np.any(chosen != payloads, axis=1)


def run_chunk(job):
    (name, decoder, es_n0_db, count, seed, step, tail_t, tail_s, fast, paths) = job
    params = code_params(*TARGETS[name]) if isinstance(name, str) else code_params(*name)
    construction = construct(params)
    payloads, llr = frames(params, construction, count, es_n0_db, seed)
    if decoder == "float":
        result = FloatListDecoder(construction.kinds, paths).decode(float_buffer(params, llr))
    else:
        raw = np.clip(np.round(llr * step), -128, 127)
        channel = recover(scale_llrs(raw), params.n, params.mode, params.link)
        fixed = FixedDecoder(construction, paths, fast=fast, tail_t=tail_t, tail_s=tail_s,
                             check=False)
        result = fixed.decode(channel)
    errors = frame_errors(params, construction, payloads, result["u"], result["live"],
                          result["metric"])
    return errors


def measure(pool, name, decoder, es_n0_db, frames_total, seed, step=2.0, tail_t=0, tail_s=(),
            fast=True, paths=8, chunk=250):
    jobs = []
    for index, start in enumerate(range(0, frames_total, chunk)):
        count = min(chunk, frames_total - start)
        jobs.append((name, decoder, es_n0_db, count, seed * 100003 + index, step, tail_t,
                     tuple(tail_s), fast, paths))
    errors = np.concatenate(list(pool.map(run_chunk, jobs)))
    return errors


def crossing(points, target=1e-2):
    """Es/N0 where log10(FER) crosses the target, linear between grid points."""
    points = sorted(points)
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= target >= f1 and f1 > 0:
            y0, y1 = np.log10(max(f0, 1e-9)), np.log10(f1)
            return x0 + (np.log10(target) - y0) * (x1 - x0) / (y1 - y0)
    return float("nan")


GRIDS = {"dci": np.arange(-8.5, -5.4, 0.25), "uci": np.arange(-7.25, -4.9, 0.25)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--step", type=float, default=4.0, help="input LLR quantization step")
    parser.add_argument("--targets", nargs="*", default=["dci", "uci"])
    parser.add_argument("--tail", action="append", default=[],
                        help="name:T:S1,S2 adds a tail-mode curve for that code")
    parser.add_argument("--workers", type=int, default=os.cpu_count())
    options = parser.parse_args()
    tails = {}
    for entry in options.tail:
        name, t, s = (entry.split(":") + [""])[:3]
        tails[name] = (int(t), tuple(int(x) for x in s.split(",") if x))

    with ProcessPoolExecutor(options.workers) as pool:
        for name in options.targets:
            link, a, e = TARGETS[name]
            print("%s: A=%d E=%d, %d frames per point, seed %d, LLR step %.2f"
                  % (name.upper(), a, e, options.frames, options.seed, options.step))
            curves = {"float": [], "fixed": []}
            if name in tails:
                curves["tail"] = []
            print("%8s %8s %10s %10s %10s" % ("Es/N0", "Eb/N0", "float", "fixed",
                                             "tail" if name in tails else ""))
            for point, es_n0 in enumerate(GRIDS[name]):
                seed = options.seed * 1000 + point
                row = {}
                started = time.time()
                row["float"] = measure(pool, name, "float", es_n0, options.frames, seed).mean()
                row["fixed"] = measure(pool, name, "fixed", es_n0, options.frames, seed,
                                       options.step).mean()
                if name in tails:
                    t, s = tails[name]
                    row["tail"] = measure(pool, name, "fixed", es_n0, options.frames, seed,
                                          options.step, t, s).mean()
                for key in curves:
                    curves[key].append((es_n0, row[key]))
                eb_n0 = es_n0 - 10 * np.log10(a / e)
                print("%8.2f %8.2f %10.4f %10.4f %10s   (%.0f s)" % (
                    es_n0, eb_n0, row["float"], row["fixed"],
                    "%.4f" % row["tail"] if "tail" in row else "", time.time() - started))
                sys.stdout.flush()
                if row["float"] < 2e-3 and row["fixed"] < 2e-3:
                    break
            at = {key: crossing(curve) for key, curve in curves.items()}
            print("Es/N0 at FER 1e-2: " + ", ".join("%s %.2f dB" % (k, v) for k, v in at.items()))
            print("fixed-point loss against float CA-SCL: %.2f dB" % (at["fixed"] - at["float"]))
            if "tail" in at:
                print("tail-mode loss against fixed point: %.2f dB" % (at["tail"] - at["fixed"]))
            print()


if __name__ == "__main__":
    main()
