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

from cfec_model.code import (INFO, LINK_DL, LINK_UL, MODE_PUNCTURE, MODE_SHORTEN, PARITY,
                             code_params, construct, polar_transform)
from cfec_model.crc import crc_bits, crc_bits_batch, rnti_bits
from cfec_model.decision import check_paths, info_sequence, select_path
from cfec_model.decoder import FixedDecoder
from cfec_model.float_scl import FloatListDecoder
from cfec_model.ratematch import (arrival_positions, interleave_channel, recover, scale_llrs,
                                  select_bits)
from cfec_model.schedule import TAIL_RULE, TAIL_RULES, build_schedule

RNTI = 0x5A3C
TARGETS = {"dci": (LINK_DL, 40, 432), "uci": (LINK_UL, 200, 1024)}
SHORTENED_FLOAT = 60.0
LLR_STEP = 4.0
WORKERS = 2

# RNTI table of the noise-only runs: the frames' RNTI, SI, P, RA and four C-RNTIs
NOISE_RNTIS = (RNTI, 0xFFFF, 0xFFFE, 0x0001, 0x1234, 0x4601, 0x8B2D, 0xC0DE)
RETRY_GRIDS = {"dci": np.arange(-8.5, -6.4, 0.25), "uci": np.arange(-7.25, -5.4, 0.25)}


def code_name(code):
    link, a, e = code
    return "%s %d/%d" % ("DL" if link == LINK_DL else "UL", a, e)


def parse_code(text):
    """dci, uci or link:A:E with link dl or ul."""
    if text in TARGETS:
        return TARGETS[text]
    link, a, e = text.split(":")
    return ({"dl": LINK_DL, "ul": LINK_UL}[link.lower()], int(a), int(e))


def parity_fill(kinds, u):
    register = np.zeros((u.shape[0], 5), dtype=np.uint8)
    for index in range(len(kinds)):
        register = np.roll(register, -1, axis=1)
        if kinds[index] == PARITY:
            u[:, index] = register[:, 0]
        elif kinds[index] == INFO:
            register[:, 0] ^= u[:, index]


def batch_encode(params, construction, payloads):
    """Codewords of unsegmented jobs, one row per frame."""
    if params.link == LINK_DL:
        ones = np.ones((payloads.shape[0], 24), dtype=np.int64)
        parity = crc_bits_batch(np.concatenate([ones, payloads], axis=1), 24)
        parity[:, 8:] ^= rnti_bits(RNTI)
        c = np.concatenate([payloads, parity], axis=1)[:, construction.interleaver]
    else:
        c = np.concatenate([payloads, crc_bits_batch(payloads, params.crc_bits)], axis=1)
    u = np.zeros((payloads.shape[0], params.n), dtype=np.uint8)
    u[:, construction.info_positions] = c
    if len(construction.pc_positions):
        parity_fill(construction.kinds, u)
    selected = select_bits(polar_transform(u), params.e_block, params.mode)
    return interleave_channel(selected) if params.link != LINK_DL else selected


def frames(params, construction, count, es_n0_db, seed):
    """BPSK over AWGN; one seed gives the same payloads and noise shape at every Es/N0."""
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
    (code, decoder, es_n0_db, count, seed, step, tail_t, tail_s, tail_rule, fast, paths) = job[:11]
    schedule = job[11] if len(job) > 11 else None
    params = code_params(*code)
    construction = construct(params)
    payloads, llr = frames(params, construction, count, es_n0_db, seed)
    if decoder == "float":
        result = FloatListDecoder(construction.kinds, paths).decode(float_buffer(params, llr))
    else:
        raw = np.clip(np.round(llr * step), -128, 127)
        channel = recover(scale_llrs(raw), params.n, params.mode, params.link)
        fixed = FixedDecoder(construction, paths, fast=fast, tail_t=tail_t, tail_s=tail_s,
                             tail_rule=tail_rule, check=False, schedule=schedule)
        result = fixed.decode(channel)
    return frame_errors(params, construction, payloads, result["u"], result["live"],
                        result["metric"])


def measure(pool, code, decoder, es_n0_db, frames_total, seed, step=LLR_STEP, tail_t=0,
            tail_s=(), fast=True, paths=8, chunk=250, tail_rule=TAIL_RULE, schedule=None):
    """Frame-error flags; the frame set depends on seed, frames_total and chunk only.

    A schedule, when given, replaces the one built from the tail arguments.
    """
    jobs = []
    for index, start in enumerate(range(0, frames_total, chunk)):
        count = min(chunk, frames_total - start)
        jobs.append((tuple(code), decoder, es_n0_db, count, seed * 100003 + index, step,
                     tail_t, tuple(tail_s), tail_rule, fast, paths, schedule))
    return np.concatenate(list(pool.map(run_chunk, jobs)))


def crossing(points, target=1e-2):
    """Es/N0 where log10(FER) crosses the target, linear between grid points."""
    points = sorted(points)
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= target >= f1 and f1 > 0:
            y0, y1 = np.log10(max(f0, 1e-9)), np.log10(f1)
            return x0 + (np.log10(target) - y0) * (x1 - x0) / (y1 - y0)
    return float("nan")


def first_guess(code):
    params = code_params(*code)
    rate = params.k / params.e_block
    return round(4 * (10 * np.log10(2 ** rate - 1) + 2.5)) / 4


def operating_point(pool, code, seed, frames_total=1000, chunk=1000, target=1e-2):
    """Es/N0 on a 0.05 dB grid where the tail-off FER crosses the target."""
    points = {}
    es_n0 = first_guess(code)
    for _ in range(20):
        points[es_n0] = measure(pool, code, "fixed", es_n0, frames_total, seed,
                                chunk=chunk).mean()
        above = [x for x, f in points.items() if f >= target]
        below = [x for x, f in points.items() if f < target]
        if above and below and min(below) - max(above) <= 0.26:
            break
        if not below:
            es_n0 = max(above) + 0.5
        elif not above:
            es_n0 = min(below) - 0.5
        else:
            es_n0 = round(4 * (max(above) + min(below)) / 2) / 4
    else:
        raise RuntimeError("no FER crossing found for %s" % code_name(code))
    low, high = max(above), min(below)
    if points[high] == 0:
        return round(20 * high) / 20
    return round(20 * crossing([(low, points[low]), (high, points[high])], target)) / 20


def float_run(pool, options):
    grids = {"dci": np.arange(-8.5, -5.4, 0.25), "uci": np.arange(-7.25, -4.9, 0.25)}
    for name in options.targets:
        link, a, e = TARGETS[name]
        print("%s: A=%d E=%d, %d frames per point, seed %d, LLR step %.2f"
              % (name.upper(), a, e, options.frames, options.seed, options.step))
        curves = {"float": [], "fixed": []}
        print("%8s %8s %10s %10s" % ("Es/N0", "Eb/N0", "float", "fixed"))
        for point, es_n0 in enumerate(grids[name]):
            seed = options.seed * 1000 + point
            started = time.time()
            row = {"float": measure(pool, TARGETS[name], "float", es_n0, options.frames,
                                    seed).mean(),
                   "fixed": measure(pool, TARGETS[name], "fixed", es_n0, options.frames, seed,
                                    options.step).mean()}
            for key in curves:
                curves[key].append((es_n0, row[key]))
            eb_n0 = es_n0 - 10 * np.log10(a / e)
            print("%8.2f %8.2f %10.4f %10.4f   (%.0f s)" % (
                es_n0, eb_n0, row["float"], row["fixed"], time.time() - started))
            sys.stdout.flush()
            if row["float"] < 2e-3 and row["fixed"] < 2e-3:
                break
        at = {key: crossing(curve) for key, curve in curves.items()}
        print("Es/N0 at FER 1e-2: " + ", ".join("%s %.2f dB" % (k, v) for k, v in at.items()))
        print("fixed-point loss against float CA-SCL: %.2f dB" % (at["fixed"] - at["float"]))
        print()


def tail_run(pool, options, table, rule):
    """Tail off and on over one Es/N0 grid per code, the same frames for both."""
    losses = []
    print("rule %s, %d frames per point, seed %d, LLR step %.2f"
          % (rule, options.frames, options.seed, options.step))
    for code, entry in table.items():
        t, s = entry[:2]
        cap = entry[2] if len(entry) > 2 else 0
        kinds = construct(code_params(*code)).kinds
        schedule = build_schedule(kinds, fast=True, tail_t=t, tail_s=s, tail_rule=rule,
                                  fork_cap=cap)
        centre = operating_point(pool, code, options.seed)
        curves = {"off": [], "on": []}
        print("%s T=%d S=%s C=%d" % (code_name(code), t, ",".join(map(str, s)) or "-", cap))
        print("%8s %10s %10s" % ("Es/N0", "tail off", "tail on"))
        es_n0 = centre - 0.5
        point = 0
        while True:
            seed = options.seed * 1000 + point
            off = measure(pool, code, "fixed", es_n0, options.frames, seed, options.step,
                          chunk=options.chunk).mean()
            on = measure(pool, code, "fixed", es_n0, options.frames, seed, options.step,
                         t, s, chunk=options.chunk, tail_rule=rule, schedule=schedule).mean()
            curves["off"].append((es_n0, off))
            curves["on"].append((es_n0, on))
            print("%8.2f %10.4f %10.4f" % (es_n0, off, on))
            sys.stdout.flush()
            point += 1
            if (off < 3e-3 and on < 3e-3) or point == 12:
                break
            es_n0 += 0.25
        at = {key: crossing(curve) for key, curve in curves.items()}
        loss = at["on"] - at["off"]
        losses.append((code, t, s, at["off"], at["on"], loss))
        print("Es/N0 at FER 1e-2: tail off %.2f dB, tail on %.2f dB, loss %.2f dB"
              % (at["off"], at["on"], loss))
        print()
    print("%-12s %5s %-20s %9s %9s %7s" % ("code", "T", "S", "off dB", "on dB", "loss"))
    for code, t, s, off, on, loss in losses:
        print("%-12s %5d %-20s %9.2f %9.2f %7.2f" % (code_name(code), t,
                                                     ",".join(map(str, s)) or "-", off, on,
                                                     loss))
    print("largest loss: %.2f dB" % max(loss for *_, loss in losses))


def retry_attempts(construction, decoder, channel, table, retries):
    """First passing attempt of every frame (-1 for none up to retries), its payload, per
    attempt the paths whose first 8 CRC bits pass (downlink) or whose CRC passes, the last
    attempt decoded, and the RNTI fields of the downlink paths counted there."""
    params = construction.params
    count = channel.shape[0]
    first_pass = np.full(count, -1, dtype=np.int64)
    payload = np.zeros((count, params.a), dtype=np.int64)
    checks = np.zeros((count, retries + 1), dtype=np.int64)
    last = np.zeros(count, dtype=np.int64)
    fields = []
    frames_left = np.arange(count)
    steps = None
    for attempt in range(retries + 1):
        if attempt:
            frames_left = frames_left[(first_pass[frames_left] < 0)
                                      & (flip_count[frames_left] >= attempt)]
            if not frames_left.size:
                break
            result = decoder.decode(channel[frames_left], steps[frames_left, attempt - 1])
        else:
            result = decoder.decode(channel)
            steps, flip_count = result["flip_steps"], result["flip_count"]
        passed, _, rnti_value, decoded = check_paths(construction, result["u"], table)
        choice = select_path(passed, result["live"], result["metric"])
        hit = choice >= 0
        last[frames_left] = attempt
        first_pass[frames_left[hit]] = attempt
        payload[frames_left[hit]] = decoded[np.flatnonzero(hit), choice[hit]]
        counted = crc_check(construction, result["u"]) & result["live"]
        checks[frames_left, attempt] = np.sum(counted, axis=1)
        fields.append(rnti_value[counted])
    return first_pass, payload, checks, last, np.concatenate(fields)


def crc_check(construction, u):
    """Paths whose first 8 CRC bits pass on the downlink, or whose CRC passes on the uplink."""
    params = construction.params
    c = info_sequence(construction, u.astype(np.int64))
    payload, parity = c[..., :params.a], c[..., params.a:]
    computed = crc_bits_batch(payload.reshape(-1, params.a), params.crc_bits)
    computed = computed.reshape(parity.shape)
    if params.link != LINK_DL:
        return np.all(computed == parity, axis=-1)
    prefix = crc_bits(np.concatenate([np.ones(24, dtype=np.int8),
                                      np.zeros(params.a, dtype=np.int8)]), 24)
    return np.all((computed ^ prefix)[..., :8] == parity[..., :8], axis=-1)


def run_retry_chunk(job):
    (code, es_n0_db, count, seed, step, retries, noise, rntis) = job
    params = code_params(*code)
    construction = construct(params)
    payloads, llr = frames(params, construction, count, es_n0_db, seed)
    if noise:
        # the same noise with no codeword under it
        sigma = np.sqrt(1.0 / (2.0 * 10 ** (es_n0_db / 10.0)))
        llr = llr - 2.0 * (1.0 - 2.0 * batch_encode(params, construction, payloads)) / sigma ** 2
    raw = np.clip(np.round(llr * step), -128, 127)
    channel = recover(scale_llrs(raw), params.n, params.mode, params.link)
    decoder = FixedDecoder(construction, 8, fast=True, check=False)
    table = [(value, True) for value in rntis] if params.link == LINK_DL else None
    first_pass, payload, checks, _, fields = retry_attempts(construction, decoder, channel,
                                                            table, retries)
    correct = np.all(payload == payloads, axis=1)
    return first_pass, correct, checks, fields


def retry_measure(pool, code, es_n0_db, frames_total, seed, retries, noise=False, rntis=(RNTI,),
                  step=LLR_STEP, chunk=250):
    jobs = []
    for index, start in enumerate(range(0, frames_total, chunk)):
        jobs.append((tuple(code), es_n0_db, min(chunk, frames_total - start),
                     seed * 100003 + index, step, retries, noise, tuple(rntis)))
    parts = list(pool.map(run_retry_chunk, jobs))
    return tuple(np.concatenate([part[index] for part in parts]) for index in range(4))


def retry_run(pool, options):
    """FER per RETRIES on one grid per target code, and the false-alarm rate on noise."""
    most = max(options.retries)
    for name in options.targets:
        link, a, e = TARGETS[name]
        print("%s: A=%d E=%d, fixed point L=8, %d frames per point, seed %d, LLR step %.2f"
              % (name.upper(), a, e, options.frames, options.seed, options.step))
        print("%8s " % "Es/N0" + " ".join("%9s" % ("R=%d" % r) for r in options.retries))
        curves = {r: [] for r in options.retries}
        undetected = dict.fromkeys(options.retries, 0)
        grid = [] if name in options.noise_at else RETRY_GRIDS[name]
        for point, es_n0 in enumerate(grid):
            started = time.time()
            first_pass, correct, _, _ = retry_measure(pool, TARGETS[name], es_n0, options.frames,
                                                   options.seed * 1000 + point, most,
                                                   step=options.step)
            row = {}
            for retries in options.retries:
                taken = (first_pass >= 0) & (first_pass <= retries)
                row[retries] = 1.0 - np.mean(taken & correct)
                undetected[retries] += int(np.sum(taken & ~correct))
                curves[retries].append((es_n0, row[retries]))
            print("%8.2f " % es_n0 + " ".join("%9.5f" % row[r] for r in options.retries)
                  + "   (%.0f s)" % (time.time() - started))
            sys.stdout.flush()
            if max(row.values()) < 3e-3:
                break
        if len(grid):
            at = {retries: crossing(curve) for retries, curve in curves.items()}
            for retries in options.retries:
                print("RETRIES %d: Es/N0 at FER 1e-2 %.2f dB, gain %.2f dB"
                      % (retries, at[retries], at[options.retries[0]] - at[retries]))
            print("frames passed with a wrong payload, all points: "
                  + ", ".join("RETRIES %d %d" % item for item in undetected.items()))
            if not np.isfinite(at[options.retries[0]]):
                raise SystemExit("%s: no FER 1e-2 crossing with RETRIES %d on the grid"
                                 % (name.upper(), options.retries[0]))
            es_n0 = round(20 * at[options.retries[0]]) / 20
        else:
            es_n0 = options.noise_at[name]

        # noise only, at the RETRIES 0 crossing
        rntis = NOISE_RNTIS if link == LINK_DL else ()
        noise_frames = dict(entry.split(":") for entry in options.noise_frames)
        noise_frames = int(noise_frames[name])
        started = time.time()
        first_pass, _, checks, fields = retry_measure(pool, TARGETS[name], es_n0, noise_frames,
                                              options.seed * 1000 + 999, most, noise=True,
                                              rntis=rntis, step=options.step)
        print("noise only: %d frames, seed %d, noise of Es/N0 %.2f dB%s   (%.0f s)"
              % (noise_frames, options.seed * 1000 + 999, es_n0,
                 ", RNTI table " + " ".join("%04X" % value for value in rntis) if rntis else "",
                 time.time() - started))
        for retries in options.retries:
            alarms = int(np.sum((first_pass >= 0) & (first_pass <= retries)))
            line = "RETRIES %d: false alarms %d, rate %.2e" % (
                retries, alarms, alarms / noise_frames)
            if link == LINK_DL:
                # 8-bit CRC passes times the chance that a path's RNTI field is in the table
                tried = int(checks[:, :retries + 1].sum())
                line += ", 8-bit CRC passes %d, expected rate for %d RNTIs %.2e" % (
                    tried, len(rntis), tried * len(rntis) / 65536.0 / noise_frames)
            print(line)
        if link == LINK_DL:
            # RNTI fields of every 8-bit CRC pass up to the largest RETRIES, table entries first
            values, counts = np.unique(fields, return_counts=True)
            held = dict(zip(values.tolist(), counts.tolist()))
            print("RNTI fields of the 8-bit CRC passes: %d, in the table %s, most frequent %s"
                  % (len(fields), " ".join("%04X:%d" % (value, held.get(value, 0))
                                           for value in rntis),
                     " ".join("%04X:%d" % (values[index], counts[index])
                              for index in np.argsort(-counts, kind="stable")[:4])))
        print()
        sys.stdout.flush()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--step", type=float, default=LLR_STEP,
                        help="input LLR quantization step")
    parser.add_argument("--float", action="store_true",
                        help="float CA-SCL against fixed point on the target codes")
    parser.add_argument("--targets", nargs="*", default=["dci", "uci"])
    parser.add_argument("--rule", choices=TAIL_RULES, default=TAIL_RULE)
    parser.add_argument("--tail", action="append", default=[],
                        help="link:A:E:T:S1,S2 tail entry; without it, the code set's table")
    parser.add_argument("--retries", type=int, nargs="*",
                        help="FER and noise-only false alarms for these RETRIES on the targets")
    parser.add_argument("--noise-frames", nargs="*", default=["dci:60000", "uci:20000"],
                        help="name:count noise-only frames per target code")
    parser.add_argument("--noise-at", action="append", default=[],
                        help="name:Es/N0 measures only the noise-only input of that code, "
                        "with the noise of this Es/N0")
    parser.add_argument("--chunk", type=int, default=1000)
    parser.add_argument("--workers", type=int, default=WORKERS)
    options = parser.parse_args()
    options.noise_at = {entry.split(":")[0]: float(entry.split(":")[1])
                        for entry in options.noise_at}

    with ProcessPoolExecutor(options.workers) as pool:
        if options.float:
            float_run(pool, options)
            return
        if options.retries:
            retry_run(pool, options)
            return
        if options.tail:
            table = {}
            for entry in options.tail:
                link, a, e, t, s = (entry.split(":") + [""])[:5]
                table[parse_code(":".join((link, a, e)))] = (
                    int(t), tuple(int(x) for x in s.split(",") if x))
        else:
            from budget import TAIL_TABLES
            table = TAIL_TABLES[options.rule]
        tail_run(pool, options, table, options.rule)


if __name__ == "__main__":
    main()
