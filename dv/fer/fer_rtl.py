#!/usr/bin/env python3
import argparse
import ast
import importlib
import os
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import fer
from cfec_model.code import code_params, construct
from cfec_model.decoder import FixedDecoder
from cfec_model.job import CYCLES_MAX, schedule_cycles
from cfec_model.ratematch import recover, scale_llrs
from cfec_model.schedule import TAIL_WHOLE
from cfec_model.timing import FLIP_EXTRA

FER_TARGET = 1e-2
GAP_LIMIT = 0.25
LOSS_LIMIT = 0.1
STATUS_OK = 0
STATUS_CRC_FAIL = 1
CHUNK = 250
PATHS = 8
GRIDS = {"dci": np.arange(-8.5, -5.4, 0.25), "uci": np.arange(-7.25, -4.9, 0.25)}
CASES_SHOWN = 20

log_file = None


def report(text=""):
    print(text)
    sys.stdout.flush()
    if log_file:
        log_file.write(text + "\n")
        log_file.flush()


def chunk_frames(name, es_n0_db, count, seed, step):
    """Payloads, float LLRs and the quantized input LLRs of one chunk, as in make fer."""
    params = code_params(*fer.TARGETS[name])
    construction = construct(params)
    payloads, llr = fer.frames(params, construction, count, es_n0_db, seed)
    raw = np.clip(np.round(llr * step), -128, 127)
    return params, construction, payloads, llr, raw


def rtl_chunk(job):
    """Status, cycles, attempt and written payload of every frame of one chunk, decoded by the
    RTL, and its retry counters."""
    (harness, folder, name, es_n0_db, count, seed, step, tail, retries) = job
    params, _, payloads, _, raw = chunk_frames(name, es_n0_db, count, seed, step)
    link, a, e = fer.TARGETS[name]

    with tempfile.NamedTemporaryFile(dir=folder, suffix=".llr") as handle:
        handle.write(raw.astype(np.int8).tobytes())
        handle.flush()
        command = [harness, str(link), str(a), str(e), hex(fer.RNTI), str(retries), handle.name]
        if tail is not None:
            t, s, forks = tail
            command += [str(t), str(forks), ",".join(map(str, s)) or "-"]
        result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("harness failed (exit %d): %s" % (result.returncode,
                                                            result.stderr.strip()))

    status = np.full(count, -1, dtype=np.int64)
    cycles = np.zeros(count, dtype=np.int64)
    attempt = np.zeros(count, dtype=np.int64)
    bits = np.zeros((count, a), dtype=np.int64)
    counters = None
    for line in result.stdout.splitlines():
        words = line.split()
        if not words or words[0] == "cycles":
            continue
        if words[0] == "stats" and len(words) == 5:
            counters = (int(words[2]), int(words[4]))
            continue
        if len(words) != 10 or words[0] != "frame":
            raise RuntimeError("harness line not understood: %s" % line)
        frame = int(words[1])
        if status[frame] >= 0:
            raise RuntimeError("frame %d reported twice" % frame)
        status[frame], cycles[frame], attempt[frame] = int(words[3]), int(words[5]), int(words[7])
        written = np.frombuffer(bytes.fromhex(words[9]), dtype=np.uint8)
        bits[frame] = np.unpackbits(written, bitorder="little")[:a]
    if np.any(status < 0):
        raise RuntimeError("%d of %d frames have no record" % (np.sum(status < 0), count))
    if retries and counters is None:
        raise RuntimeError("harness gave no retry counters")
    errors = (status != STATUS_OK) | np.any(bits != payloads, axis=1)
    return errors, status, bits, cycles, attempt, counters


def model_chunk(job):
    """Pass flag, chosen payload, ATTEMPT and CYCLES of every frame of one chunk, from the
    fixed-point model."""
    (name, es_n0_db, count, seed, step, tail, retries) = job
    params, construction, payloads, _, raw = chunk_frames(name, es_n0_db, count, seed, step)
    channel = recover(scale_llrs(raw), params.n, params.mode, params.link)
    t, s, forks = tail if tail is not None else (0, (), 0)
    decoder = FixedDecoder(construction, PATHS, fast=True, tail_t=t, tail_s=s,
                           tail_rule=TAIL_WHOLE, fork_cap=forks, check=False)
    table = [(fer.RNTI, True)] if params.link == fer.LINK_DL else None
    first_pass, chosen, _, attempt, _ = fer.retry_attempts(construction, decoder, channel,
                                                           table, retries)
    found = first_pass >= 0
    errors = ~found | np.any(chosen != payloads, axis=1)
    base = schedule_cycles(decoder.schedule, params.log2n, PATHS)
    cycles = np.minimum(base * (1 + attempt) + FLIP_EXTRA * attempt, CYCLES_MAX)
    return errors, found, chosen, attempt, cycles


def float_chunk(job):
    (name, es_n0_db, count, seed) = job
    return fer.run_chunk((fer.TARGETS[name], "float", es_n0_db, count, seed, 0, 0, (),
                          TAIL_WHOLE, True, PATHS))


def payload_text(bits):
    return np.packbits(bits.astype(np.uint8), bitorder="little").tobytes().hex()


def disagreements(name, es_n0_db, seed_of, model, rtl, mode):
    """Frames where the RTL's record is not the model's, and chunks whose retry counters
    differ from the model's sums."""
    cases = []
    for chunk, (expected, observed) in enumerate(zip(model, rtl)):
        (_, found, chosen, attempt, cycles) = expected
        (_, status, bits, rtl_cycles, rtl_attempt, counters) = observed
        agree = np.where(found, (status == STATUS_OK) & np.all(bits == chosen, axis=1),
                         status == STATUS_CRC_FAIL)
        agree &= (rtl_attempt == attempt) & (rtl_cycles == cycles)
        where = "  %s %s Es/N0 %.2f dB seed %d chunk %d" % (name, mode, es_n0_db,
                                                          seed_of[chunk], chunk)
        for frame in np.flatnonzero(~agree):
            text = "OK %s" % payload_text(chosen[frame]) if found[frame] else "CRC_FAIL"
            got = "status %d %s" % (status[frame], payload_text(bits[frame]))
            cases.append("%s frame %d: model %s attempt %d cycles %d, RTL %s attempt %d "
                         "cycles %d" % (where, frame, text, attempt[frame], cycles[frame], got,
                                        rtl_attempt[frame], rtl_cycles[frame]))
        if counters is not None:
            expected_counters = (int(attempt.sum()), int(np.sum(found & (attempt > 0))))
            if counters != expected_counters:
                cases.append("%s: STAT_RETRIES, STAT_RETRY_OK %d, %d, model %d, %d"
                             % ((where,) + counters + expected_counters))
    return cases


def measure_point(pool, options, name, es_n0_db, seed, tail):
    """Float, fixed-point and RTL results of one point, tail off and on, on the same frames."""
    chunks = []
    for index, start in enumerate(range(0, options.frames, CHUNK)):
        chunks.append((min(CHUNK, options.frames - start), seed * 100003 + index))
    modes = {"off": None, "on": tail}

    # The long RTL chunks go first, so the model chunks fill the end of the point
    rtl = {mode: [pool.submit(rtl_chunk, (options.harness, options.work, name, es_n0_db, count,
                                          chunk_seed, options.step, entry, options.retries))
                  for count, chunk_seed in chunks] for mode, entry in modes.items()}
    model = {mode: [pool.submit(model_chunk, (name, es_n0_db, count, chunk_seed, options.step,
                                              entry, options.retries))
                    for count, chunk_seed in chunks] for mode, entry in modes.items()}
    floats = [pool.submit(float_chunk, (name, es_n0_db, count, chunk_seed))
              for count, chunk_seed in chunks]

    seed_of = [chunk_seed for _, chunk_seed in chunks]
    result = {"float": np.concatenate([future.result() for future in floats]), "cases": []}
    for mode in modes:
        rtl_parts = [future.result() for future in rtl[mode]]
        model_parts = [future.result() for future in model[mode]]
        result["rtl_" + mode] = np.concatenate([part[0] for part in rtl_parts])
        result["fixed_" + mode] = np.concatenate([part[0] for part in model_parts])
        result["cycles_" + mode] = np.concatenate([part[3] for part in rtl_parts])
        result["cases"] += disagreements(name, es_n0_db, seed_of, model_parts, rtl_parts, mode)
    return result


def run_code(pool, options, name, tail):
    link, a, e = fer.TARGETS[name]
    t, s, forks = tail
    report("%s: A=%d E=%d, %d frames per point, seed %d, LLR step %.2f, L=%d, RETRIES %d"
           % (name.upper(), a, e, options.frames, options.seed, options.step, PATHS,
              options.retries))
    report("tail entry: T=%d FORKS=%d S=%s" % (t, forks, ",".join(map(str, s)) or "none"))
    report("%7s %7s | %7s %7s %7s | %7s %7s | %5s %5s | %6s %6s %6s"
           % ("Es/N0", "Eb/N0", "float", "fixed", "RTL", "fixed", "RTL", "b", "c",
              "differ", "cycles", "cycles"))
    report("%7s %7s | %23s | %15s | %11s | %6s %6s %6s"
           % ("", "", "tail off", "tail on", "paired", "", "off", "on"))
    keys = ("float", "fixed_off", "rtl_off", "fixed_on", "rtl_on")
    curves = {key: [] for key in keys}
    cases = []
    paired = []
    cycles = {"off": [], "on": []}
    frames = 0
    for point, es_n0 in enumerate(GRIDS[name]):
        if es_n0 < options.first.get(name, -np.inf) - 1e-9:
            continue
        started = time.time()
        seed = options.seed * 1000 + point
        result = measure_point(pool, options, name, es_n0, seed, tail)
        for key in keys:
            curves[key].append((es_n0, result[key].mean()))
        only_on = int(np.sum(result["rtl_on"] & ~result["rtl_off"]))
        only_off = int(np.sum(result["rtl_off"] & ~result["rtl_on"]))
        paired.append((es_n0, seed, only_on, only_off))
        cases += result["cases"]
        frames += 2 * options.frames
        for mode in cycles:
            cycles[mode].append(result["cycles_" + mode])
        eb_n0 = es_n0 - 10 * np.log10(a / e)
        report("%7.2f %7.2f | %7.4f %7.4f %7.4f | %7.4f %7.4f | %5d %5d | %6d %6.0f %6.0f   "
               "(seed %d, %.0f s)"
               % (es_n0, eb_n0, result["float"].mean(), result["fixed_off"].mean(),
                  result["rtl_off"].mean(), result["fixed_on"].mean(), result["rtl_on"].mean(),
                  only_on, only_off, len(result["cases"]), result["cycles_off"].mean(),
                  result["cycles_on"].mean(), seed, time.time() - started))
        # Points past the first one below the target leave every crossing as it is
        if all(result[key].mean() < FER_TARGET for key in keys):
            break

    at = {key: fer.crossing(curve, FER_TARGET) for key, curve in curves.items()}
    gap = at["rtl_off"] - at["float"]
    loss = at["rtl_on"] - at["rtl_off"]
    off_cycles, on_cycles = (np.concatenate(cycles[mode]).mean() for mode in ("off", "on"))
    # the accuracy and tail-mode targets are judged with RETRIES at 0
    if options.retries:
        checks = {"retries%d_match" % options.retries: not cases}
    else:
        checks = {"gap": bool(np.isfinite(gap) and gap <= GAP_LIMIT),
                  "tail_loss": bool(np.isfinite(loss) and loss <= LOSS_LIMIT),
                  "match": not cases}
    judged = {True: "PASS", False: "FAIL", None: "not judged with retries"}
    report("Es/N0 at FER 1e-2, tail off: float %.2f dB, fixed %.2f dB, RTL %.2f dB"
           % (at["float"], at["fixed_off"], at["rtl_off"]))
    report("Es/N0 at FER 1e-2, tail on: fixed %.2f dB, RTL %.2f dB"
           % (at["fixed_on"], at["rtl_on"]))
    report("RTL gap to float CA-SCL, tail off: %.2f dB (limit %.2f dB) %s"
           % (round(gap, 2) + 0.0, GAP_LIMIT, judged[checks.get("gap")]))
    report("RTL tail-mode loss: %.2f dB (limit %.2f dB) %s"
           % (round(loss, 2) + 0.0, LOSS_LIMIT, judged[checks.get("tail_loss")]))
    report("paired frames, all points: %d lost only in tail mode, %d lost only with tail off"
           % (sum(p[2] for p in paired), sum(p[3] for p in paired)))
    report("decode cycles: %.0f tail off, %.0f tail on (%.1f%% saving)"
           % (off_cycles, on_cycles, 100 * (1 - on_cycles / off_cycles)))
    report("frames and counters that differ from the model: %d, of %d frames" % (len(cases), frames))
    for case in cases[:CASES_SHOWN]:
        report(case)
    if len(cases) > CASES_SHOWN:
        report("  and %d more" % (len(cases) - CASES_SHOWN))
    report()
    return checks


def tail_entries(options):
    """T, S and FORKS per target code, from the named model table or from --tail."""
    path, _, keys = options.table.partition("[")
    module, _, attribute = path.rpartition(".")
    table = getattr(importlib.import_module(module), attribute)
    for key in keys.rstrip("]").split("]["):
        if key:
            table = table[ast.literal_eval(key)]
    entries = {}
    for name in options.targets:
        entry = table[fer.TARGETS[name]]
        t, s, forks = (tuple(entry) + (0,))[:3]
        entries[name] = (int(t), tuple(int(x) for x in s), int(forks))
    for text in options.tail:
        name, t, forks, s = (text.split(":") + [""])[:4]
        entries[name] = (int(t), tuple(int(x) for x in s.split(",") if x), int(forks))
    for name, (t, s, forks) in entries.items():
        if len(s) > 8 or not 0 <= forks <= 15:
            raise SystemExit("tail entry of %s does not fit the registers: %r" % (name, entries[name]))
    return entries


def main():
    global log_file
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True, help="simulator binary of cfec_top")
    parser.add_argument("--work", required=True, help="folder for the frame files")
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--step", type=float, default=fer.LLR_STEP,
                        help="input LLR quantization step")
    parser.add_argument("--targets", nargs="*", default=["dci", "uci"])
    parser.add_argument("--first", action="append", default=[],
                        help="name:Es/N0 starts that code's grid at this point")
    parser.add_argument("--table", default="budget.TAIL_TABLE",
                        help="model tail table as module.NAME or module.NAME[KEY], "
                        "entries (T, S) or (T, S, FORKS) per code")
    parser.add_argument("--tail", action="append", default=[],
                        help="name:T:FORKS:S1,S2 replaces that code's table entry")
    parser.add_argument("--progress", help="file that receives a copy of the report")
    parser.add_argument("--retries", type=int, default=0, choices=range(9),
                        help="RETRIES of every descriptor")
    parser.add_argument("--workers", type=int, default=3)
    options = parser.parse_args()
    options.first = {entry.split(":")[0]: float(entry.split(":")[1]) for entry in options.first}
    options.harness = os.path.abspath(options.harness)
    os.makedirs(options.work, exist_ok=True)
    entries = tail_entries(options)
    if options.progress:
        log_file = open(options.progress, "w")
        report("table %s%s" % (options.table, "".join(" --tail " + x for x in options.tail)))

    started = time.time()
    results = {}
    with ProcessPoolExecutor(options.workers) as pool:
        for name in options.targets:
            code_started = time.time()
            results[name] = run_code(pool, options, name, entries[name])
            report("%s run time %.0f s" % (name.upper(), time.time() - code_started))
            report()
    report("run time %.0f s" % (time.time() - started))
    for name, checks in results.items():
        for check, passed in checks.items():
            report("TEST fer_rtl_%s_%s %s" % (name, check, "PASSED" if passed else "FAILED"))
    return 0 if all(all(checks.values()) for checks in results.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
