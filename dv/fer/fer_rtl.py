#!/usr/bin/env python3
import argparse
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

FER_TARGET = 1e-2
GAP_LIMIT = 0.25
STATUS_OK = 0
CHUNK = 250


def rtl_chunk(job):
    """Frame errors of one chunk decoded by the RTL, judged against the sent payloads."""
    (harness, folder, name, es_n0_db, count, seed, step) = job
    link, a, e = fer.TARGETS[name]
    params = code_params(link, a, e)
    construction = construct(params)
    payloads, llr = fer.frames(params, construction, count, es_n0_db, seed)
    raw = np.clip(np.round(llr * step), -128, 127).astype(np.int8)

    with tempfile.NamedTemporaryFile(dir=folder, suffix=".llr") as handle:
        handle.write(raw.tobytes())
        handle.flush()
        command = [harness, str(link), str(a), str(e), hex(fer.RNTI), handle.name]
        result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("harness failed (exit %d): %s" % (result.returncode,
                                                            result.stderr.strip()))

    errors = np.ones(count, dtype=bool)
    cycles = np.zeros(count, dtype=np.int64)
    seen = np.zeros(count, dtype=bool)
    for line in result.stdout.splitlines():
        words = line.split()
        if not words or words[0] != "frame":
            continue
        frame, status, decode_cycles = int(words[1]), int(words[3]), int(words[5])
        if seen[frame]:
            raise RuntimeError("frame %d reported twice" % frame)
        seen[frame] = True
        written = np.frombuffer(bytes.fromhex(words[7]), dtype=np.uint8)
        bits = np.unpackbits(written, bitorder="little")[:a]
        errors[frame] = status != STATUS_OK or np.any(bits != payloads[frame])
        cycles[frame] = decode_cycles
    if not seen.all():
        raise RuntimeError("%d of %d frames have no record" % (count - seen.sum(), count))
    return errors, cycles


def model_job(name, decoder, es_n0_db, count, seed, step):
    return (name, decoder, es_n0_db, count, seed, step, 0, (), True, 8)


def measure_point(pool, options, name, es_n0_db, seed):
    """Float, fixed-point and RTL errors of one point on the same frames."""
    chunks = []
    for index, start in enumerate(range(0, options.frames, CHUNK)):
        chunks.append((min(CHUNK, options.frames - start), seed * 100003 + index))

    # The long RTL chunks go first, so the model chunks fill the tail
    rtl = [pool.submit(rtl_chunk, (options.harness, options.work, name, es_n0_db, count,
                                   chunk_seed, options.step)) for count, chunk_seed in chunks]
    model = {decoder: [pool.submit(fer.run_chunk, model_job(name, decoder, es_n0_db, count,
                                                            chunk_seed, options.step))
                       for count, chunk_seed in chunks] for decoder in ("float", "fixed")}

    rtl = [future.result() for future in rtl]
    result = {decoder: np.concatenate([future.result() for future in futures])
              for decoder, futures in model.items()}
    result["rtl"] = np.concatenate([errors for errors, _ in rtl])
    result["cycles"] = np.concatenate([cycles for _, cycles in rtl])
    return result


def run_code(pool, options, name):
    link, a, e = fer.TARGETS[name]
    print("%s: A=%d E=%d, %d frames per point, seed %d, LLR step %.2f, L=8, tail off"
          % (name.upper(), a, e, options.frames, options.seed, options.step))
    print("%8s %8s %8s %8s %8s %8s %8s" % ("Es/N0", "Eb/N0", "float", "fixed", "RTL",
                                           "differ", "cycles"))
    curves = {"float": [], "fixed": [], "rtl": []}
    for point, es_n0 in enumerate(fer.GRIDS[name]):
        if es_n0 < options.first.get(name, -np.inf) - 1e-9:
            continue
        started = time.time()
        result = measure_point(pool, options, name, es_n0, options.seed * 1000 + point)
        for key in curves:
            curves[key].append((es_n0, result[key].mean()))
        differ = int(np.sum(result["fixed"] != result["rtl"]))
        eb_n0 = es_n0 - 10 * np.log10(a / e)
        print("%8.2f %8.2f %8.4f %8.4f %8.4f %8d %8.1f   (%.0f s)" % (
            es_n0, eb_n0, result["float"].mean(), result["fixed"].mean(), result["rtl"].mean(),
            differ, result["cycles"].mean(), time.time() - started))
        sys.stdout.flush()
        # Points past the first one below the target leave every crossing as it is
        if all(result[key].mean() < FER_TARGET for key in curves):
            break

    at = {key: fer.crossing(curve, FER_TARGET) for key, curve in curves.items()}
    gap = at["rtl"] - at["float"]
    passed = bool(np.isfinite(gap) and gap <= GAP_LIMIT)
    print("Es/N0 at FER 1e-2: float %.2f dB, fixed %.2f dB, RTL %.2f dB"
          % (at["float"], at["fixed"], at["rtl"]))
    print("RTL gap to float CA-SCL: %.2f dB (limit %.2f dB) %s"
          % (round(gap, 2) + 0.0, GAP_LIMIT, "PASS" if passed else "FAIL"))
    print()
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True, help="simulator binary of cfec_top")
    parser.add_argument("--work", required=True, help="folder for the frame files")
    parser.add_argument("--frames", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--step", type=float, default=4.0, help="input LLR quantization step")
    parser.add_argument("--targets", nargs="*", default=["dci", "uci"])
    parser.add_argument("--first", action="append", default=[],
                        help="name:Es/N0 starts that code's grid at this point")
    parser.add_argument("--workers", type=int, default=3)
    options = parser.parse_args()
    options.first = {entry.split(":")[0]: float(entry.split(":")[1]) for entry in options.first}
    options.harness = os.path.abspath(options.harness)
    os.makedirs(options.work, exist_ok=True)

    started = time.time()
    results = {}
    with ProcessPoolExecutor(options.workers) as pool:
        for name in options.targets:
            results[name] = run_code(pool, options, name)
    print("run time %.0f s" % (time.time() - started))
    for name, passed in results.items():
        print("TEST fer_rtl_%s %s" % (name, "PASSED" if passed else "FAILED"))
    return 0 if all(results.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
