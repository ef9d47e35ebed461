#!/usr/bin/env python3
import os

# One thread per process. On the shared machine four torch threads ran slower than one.
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ[variable] = "1"

import argparse
import contextlib
import io
import multiprocessing
import sys
import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

import fer
from cfec_model.code import LINK_DL, code_params, construct
from cfec_model.float_scl import FloatListDecoder

STARTS = {"dci": -7.75, "uci": -6.5}
STEP = 0.25
GUARD_FRAMES = 250
TARGET = 1e-2
MAX_POINTS = 12


class Sionna:
    """sionna's 5G encoder and CA-SCL decoder for one code, on the CPU."""

    def __init__(self, code, probe_seed):
        # torch is loaded in the workers only when they first decode with sionna
        import torch
        from sionna.phy.fec.polar import Polar5GDecoder, Polar5GEncoder

        torch.set_num_threads(1)
        link, a, e = code
        self.torch = torch
        with contextlib.redirect_stdout(io.StringIO()):
            self.encoder = Polar5GEncoder(a, e, "downlink" if link == LINK_DL else "uplink")
        self.decoder = Polar5GDecoder(self.encoder, "SCL", list_size=8, return_crc_status=True)
        self.params = code_params(*code)
        self.construction = construct(self.params)
        probe, _ = fer.frames(self.params, self.construction, 64, 0.0, probe_seed)
        self.learn_offset(self.params, self.construction, probe)

    def encode(self, payloads):
        with self.torch.no_grad():
            words = self.encoder(self.torch.tensor(payloads, dtype=self.torch.float32))
        return words.numpy().round().astype(np.uint8)

    def learn_offset(self, params, construction, payloads):
        """Codeword difference of the model and sionna for the same payloads.

        sionna's downlink CRC has no leading ones and no RNTI scrambling, so
        its codewords differ from the model's by one fixed codeword of the
        same code. Flipping the LLRs on that word turns a model frame into a
        sionna frame with the same noise. On the uplink the offset must be 0.
        """
        difference = fer.batch_encode(params, construction, payloads) ^ self.encode(payloads)
        if np.any(difference != difference[0]):
            raise RuntimeError("model and sionna codewords differ by more than a fixed word")
        if params.link != LINK_DL and np.any(difference):
            raise RuntimeError("uplink codewords of the model and sionna differ")
        self.offset = difference[0]

    def errors(self, payloads, llr, batch=1000):
        # fer.py LLRs are positive for bit 0, sionna takes logits of bit 1
        logits = -llr * (1.0 - 2.0 * self.offset)
        flags = []
        with self.torch.no_grad():
            for start in range(0, len(payloads), batch):
                decoded, passed = self.decoder(
                    self.torch.tensor(logits[start:start + batch], dtype=self.torch.float32))
                wrong = np.any(decoded.numpy().round().astype(np.int64)
                               != payloads[start:start + batch], axis=1)
                flags.append(wrong | ~passed.numpy())
        return np.concatenate(flags)


WORKER_CODES = {}


def sionna_chunk(job):
    code, es_n0, count, seed, probe_seed = job
    if code not in WORKER_CODES:
        WORKER_CODES[code] = Sionna(code, probe_seed)
    sionna = WORKER_CODES[code]
    payloads, llr = fer.frames(sionna.params, sionna.construction, count, es_n0, seed)
    return sionna.errors(payloads, llr)


def chunk_seeds(seed, total, chunk):
    """Chunk sizes and seeds as fer.measure draws them."""
    return [(min(chunk, total - start), seed * 100003 + index)
            for index, start in enumerate(range(0, total, chunk))]


def check_frames(pool, code, params, construction, es_n0, seed):
    """fer.measure must decode the frames that fer.frames gives for its chunk seeds."""
    measured = fer.measure(pool, code, "float", es_n0, GUARD_FRAMES, seed, chunk=GUARD_FRAMES)
    ((count, chunk_seed),) = chunk_seeds(seed, GUARD_FRAMES, GUARD_FRAMES)
    payloads, llr = fer.frames(params, construction, count, es_n0, chunk_seed)
    result = FloatListDecoder(construction.kinds, 8).decode(fer.float_buffer(params, llr))
    own = fer.frame_errors(params, construction, payloads, result["u"], result["live"],
                           result["metric"])
    if not np.array_equal(measured, own) or not measured.any():
        raise SystemExit("FAIL crosscheck_fer: cannot reproduce the frames of fer.measure")


def run_code(pool, name, options):
    code = fer.TARGETS[name]
    params = code_params(*code)
    construction = construct(params)
    check_frames(pool, code, params, construction, STARTS[name] - 1.5, options.seed)

    print("%s: A=%d E=%d N=%d, %d frames per point, seed %d" % (
        name.upper(), params.a, params.e, params.n, options.frames, options.seed))
    print("%8s %8s %12s %12s %8s" % ("Es/N0", "Eb/N0", "model float", "sionna", "time"))
    curves = {"model": {}, "sionna": {}}

    def run_point(es_n0):
        started = time.time()
        point = int(round((es_n0 - STARTS[name]) / STEP)) + 100
        seed = options.seed * 1000 + point
        pending = [pool.submit(sionna_chunk, (code, es_n0, count, chunk_seed, options.seed))
                   for count, chunk_seed in chunk_seeds(seed, options.frames, options.chunk)]
        model = fer.measure(pool, code, "float", es_n0, options.frames, seed,
                            chunk=options.chunk)
        other = np.concatenate([future.result() for future in pending])
        curves["model"][es_n0] = model.mean()
        curves["sionna"][es_n0] = other.mean()
        eb_n0 = es_n0 - 10 * np.log10(params.a / params.e)
        print("%8.2f %8.2f %7.4f %4d %7.4f %4d %7.0f s" % (
            es_n0, eb_n0, model.mean(), model.sum(), other.mean(), other.sum(),
            time.time() - started))
        sys.stdout.flush()

    def covered(side):
        return all(any(side(fer_value) for fer_value in curve.values())
                   for curve in curves.values())

    run_point(STARTS[name])
    while not covered(lambda value: value >= TARGET) and len(curves["model"]) < MAX_POINTS:
        run_point(min(curves["model"]) - STEP)
    while not covered(lambda value: value < TARGET) and len(curves["model"]) < MAX_POINTS:
        run_point(max(curves["model"]) + STEP)

    at = {key: fer.crossing(list(curve.items()), TARGET) for key, curve in curves.items()}
    if any(np.isnan(value) for value in at.values()):
        raise SystemExit("FAIL crosscheck_fer: no crossing of FER 1e-2 for " + name)
    print("Es/N0 at FER 1e-2: model float %.2f dB, sionna %.2f dB, gap %.2f dB" % (
        at["model"], at["sionna"], at["sionna"] - at["model"]))
    print()
    return at


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--chunk", type=int, default=1000)
    parser.add_argument("--workers", type=int, default=4, help="processes of one thread each")
    parser.add_argument("--targets", nargs="*", default=["dci", "uci"])
    options = parser.parse_args()

    results = {}
    with ProcessPoolExecutor(options.workers,
                             mp_context=multiprocessing.get_context("spawn")) as pool:
        for name in options.targets:
            results[name] = run_code(pool, name, options)
    for name, at in results.items():
        print("%s Es/N0 at FER 1e-2: model float %.2f dB, sionna %.2f dB, gap %.2f dB" % (
            name.upper(), at["model"], at["sionna"], at["sionna"] - at["model"]))


if __name__ == "__main__":
    main()
