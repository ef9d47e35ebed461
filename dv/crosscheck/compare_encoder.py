#!/usr/bin/env python3
import os

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import argparse
import contextlib
import io
import sys
from collections import Counter

import numpy as np
import torch

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from cfec_model.code import (FROZEN, LINK_DL, LINK_UL, MODE_NAMES, MODE_PUNCTURE, MODE_REPEAT,
                             MODE_SHORTEN, PARITY, code_params, construct)
from cfec_model.encoder import encode
from cfec_model.ratematch import CHANNEL_MAX, recover
from sionna.phy.fec.crc import CRCEncoder
from sionna.phy.fec.polar import Polar5GEncoder, PolarEncoder
from sionna.phy.fec.polar.utils import generate_5g_ranking

# sionna's limits for Polar5GEncoder: no segmentation, E at most 1,088 (576 on the downlink)
E_MAX = {LINK_DL: 576, LINK_UL: 1088}
E_MIN = {LINK_DL: 25, LINK_UL: 18}
LINK_NAMES = {LINK_DL: "DL", LINK_UL: "UL"}


def quiet(function, *args, **kwargs):
    # sionna prints a warning on every uplink encoder with A below 20
    with contextlib.redirect_stdout(io.StringIO()):
        return function(*args, **kwargs)


def sionna_encoder(link, a, e):
    return quiet(Polar5GEncoder, a, e, "downlink" if link == LINK_DL else "uplink")


def as_bits(tensor):
    return tensor.detach().numpy().round().astype(np.int8)


def supported(link, a, e):
    params = code_params(link, a, e)
    return (params.valid and not params.segmented and E_MIN[link] <= e <= E_MAX[link]
            and params.k + params.n_pc <= e)


# CASES

def random_codes(rng, count, taken):
    codes = []
    taken = set(taken)
    while len(codes) < count:
        link = int(rng.integers(0, 2))
        if link == LINK_DL:
            a = int(rng.integers(12, 141))
        else:
            a = int(rng.integers(12, 1013)) if rng.random() < 0.8 else int(rng.integers(12, 20))
        params = code_params(link, a, E_MAX[link])
        low = max(E_MIN[link], params.k + params.n_pc)
        if low > E_MAX[link]:
            continue
        e = int(rng.integers(low, E_MAX[link] + 1))
        if supported(link, a, e) and (link, a, e) not in taken:
            taken.add((link, a, e))
            codes.append((link, a, e))
    return codes


def boundary_codes():
    """E on and next to the thresholds of N, mode and the puncture pre-freeze."""
    codes = {(LINK_DL, 40, 432), (LINK_UL, 200, 1024)}
    for link, sizes in ((LINK_DL, (12, 19, 40, 64, 100, 140)),
                        (LINK_UL, (12, 16, 19, 20, 40, 100, 200, 359, 500, 1012))):
        for a in sizes:
            k = code_params(link, a, 100).k
            edges = [-(-16 * k // 7), 16 * k // 7]
            for log2n in range(5, 11):
                n = 1 << log2n
                edges += [n, 3 * n // 4, 9 * n // 16, 9 * n // 8, n // 2]
            for edge in edges:
                for e in (edge - 1, edge, edge + 1):
                    if supported(link, a, e):
                        codes.add((link, a, e))
    return sorted(codes)


# REFERENCES

def prefreeze_edge(n, e):
    """Last index of the run 0.. that is frozen when puncturing."""
    if 4 * e >= 3 * n:
        return -(-(6 * n - 4 * e) // 8) - 1
    return -(-(9 * n - 4 * e) // 16) - 1


def prefrozen(encoder, params, pattern_length, run_end):
    n, e = params.n, params.e_block
    if e >= n:
        return set()
    pattern = encoder.subblock_interleaving(np.arange(pattern_length)).astype(int)
    if params.mode != MODE_PUNCTURE:
        return set(pattern[e:n].tolist())
    return set(pattern[:n - e].tolist()) | set(range(run_end + 1))


def frozen_from(excluded, ranking, n, count):
    candidates = [int(index) for index in ranking if index not in excluded]
    return np.setdiff1d(np.arange(n), candidates[len(candidates) - count:])


def explain_frozen(encoder, params, model_frozen, sionna_frozen):
    """Name the sionna reading of 5.3.1.2 that gives its frozen set, or None.

    When puncturing, TS 38.212 5.3.1.2 freezes J(0)..J(N-E-1), with J the
    sub-block pattern of length N (5.4.1.1), and the run 0..edge. sionna 2.2.0
    takes J from a pattern of length 32 ceil((N-E)/32) and ends the run at
    edge - 1. A difference counts as sionna's only if the clause's reading
    gives the model's set and one of sionna's readings gives sionna's set.
    """
    if params.mode != MODE_PUNCTURE:
        return None
    n, e = params.n, params.e_block
    ranking, _ = generate_5g_ranking(0, n, sort=False)
    count = params.k + params.n_pc
    edge = prefreeze_edge(n, e)
    short = 32 * -(-(n - e) // 32)
    readings = {"spec": (n, edge), "run": (n, edge - 1), "pattern": (short, edge),
                "both": (short, edge - 1)}
    sets = {key: frozen_from(prefrozen(encoder, params, *value), ranking, n, count)
            for key, value in readings.items()}
    if not np.array_equal(sets["spec"], model_frozen):
        return None
    for key in ("run", "pattern", "both"):
        if np.array_equal(sets[key], sionna_frozen):
            return key
    return None


def pc_reference(positions, ranking, c_bits, params):
    """u of a code with PC bits, written from TS 38.212 5.3.1.2 on sionna's ranking."""
    n = params.n
    rank = {int(index): order for order, index in enumerate(ranking)}
    chosen = sorted(positions, key=lambda index: rank[index])  # least reliable first
    parity = set(chosen[:params.n_pc - params.n_wm])
    if params.n_wm:
        reliable = chosen[params.n_pc:]
        lightest = min(bin(index).count("1") for index in reliable)
        parity.add([index for index in reliable if bin(index).count("1") == lightest][-1])
    information = set(chosen)
    u = np.zeros(n, dtype=np.int8)
    register = [0] * 5
    taken = 0
    for index in range(n):
        register = register[1:] + register[:1]
        if index in parity:
            u[index] = register[0]
        elif index in information:
            u[index] = c_bits[taken]
            taken += 1
            register[0] ^= int(u[index])
    return u, sorted(parity)


def transform_and_match(frozen, n, rate_matching, u_information):
    polar = PolarEncoder(np.asarray(frozen, dtype=int), n)
    x = polar(torch.tensor(u_information, dtype=torch.float32))
    return as_bits(x)[..., rate_matching]


# CHECKS

class Tally:
    def __init__(self):
        self.counts = Counter()
        self.failures = []
        self.deviations = []

    def fail(self, case, text):
        self.failures.append("%s: %s" % (case, text))


def case_name(link, a, e):
    return "%s A=%d E=%d" % (LINK_NAMES[link], a, e)


def check_code(link, a, e, rng, payload_count, tally):
    params = code_params(link, a, e)
    construction = construct(params)
    name = case_name(link, a, e)
    group = (LINK_NAMES[link], MODE_NAMES[params.mode] + (" PC" if params.n_pc else ""))
    tally.counts[group] += 1
    if params.n_wm:
        tally.counts[("UL", "PC with a bit placed by row weight")] += 1

    encoder = sionna_encoder(link, a, e)
    if encoder.n_polar != params.n:
        tally.fail(name, "N %d, sionna %d" % (params.n, encoder.n_polar))
        return

    payloads = rng.integers(0, 2, (payload_count, a)).astype(np.int8)
    rntis = rng.integers(0, 65536, payload_count)
    model = [encode(link, a, e, payloads[row], int(rntis[row])) for row in range(payload_count)]
    codewords = np.array([word for word, _, _ in model])
    c_model = np.array([stages[0]["c"] for _, stages, _ in model])
    u_model = np.array([stages[0]["u"] for _, stages, _ in model])

    # CRC
    if link == LINK_DL:
        ones = np.ones((payload_count, 24), dtype=np.float32)
        crc = CRCEncoder("CRC24C", k=a + 24)
        c_ref = as_bits(crc(torch.tensor(np.concatenate([ones, payloads], axis=1),
                                         dtype=torch.float32)))[:, 24:]
        rnti_bits = (rntis[:, None] >> np.arange(15, -1, -1)) & 1
        c_ref[:, a + 8:] ^= rnti_bits.astype(np.int8)
    else:
        crc = CRCEncoder("CRC6" if a < 20 else "CRC11", k=a)
        c_ref = as_bits(crc(torch.tensor(payloads, dtype=torch.float32)))
    if not np.array_equal(c_ref, c_model):
        tally.fail(name, "CRC bits differ")
        return

    # frozen set
    model_frozen = np.flatnonzero(construction.kinds == FROZEN)
    rate_matching = encoder._ind_rate_matching.astype(np.int64)
    frozen = np.sort(encoder.frozen_pos)
    if params.n_pc:
        frozen = pc_frozen_set(link, a, e, params, tally, name)
        if frozen is None:
            frozen = model_frozen
    if not np.array_equal(frozen, model_frozen):
        reading = explain_frozen(encoder, params, model_frozen, frozen)
        detail = "model only %s, sionna only %s" % (np.setdiff1d(model_frozen, frozen).tolist(),
                                                    np.setdiff1d(frozen, model_frozen).tolist())
        if reading is None:
            tally.fail(name, "frozen set differs: " + detail)
            return
        tally.deviations.append((name, reading, detail))
        frozen = model_frozen

    # u, transform, sub-block interleaving, bit selection, channel interleaving
    information = np.setdiff1d(np.arange(params.n), frozen)
    if params.n_pc:
        ranking, _ = generate_5g_ranking(0, params.n, sort=False)
        rows = [pc_reference(information, ranking, c_ref[row], params) for row in range(payload_count)]
        u_ref = np.array([u for u, _ in rows])
        model_parity = np.flatnonzero(construction.kinds == PARITY).tolist()
        if rows[0][1] != model_parity:
            tally.fail(name, "PC positions %s, reference %s" % (model_parity, rows[0][1]))
            return
        if not np.array_equal(u_ref, u_model):
            tally.fail(name, "u differs with PC bits")
            return
        reference = transform_and_match(frozen, params.n, rate_matching, u_ref[:, information])
    else:
        ordered = c_ref[:, encoder._ind_input_int] if link == LINK_DL else c_ref
        reference = transform_and_match(frozen, params.n, rate_matching, ordered)
        if np.array_equal(frozen, np.sort(encoder.frozen_pos)):
            # the composed chain must be sionna's own encoder when its CRC is used
            plain = as_bits(encoder(torch.tensor(payloads, dtype=torch.float32)))
            tally.counts[(LINK_NAMES[link], "sionna's own encoder call compared")] += 1
            if link == LINK_UL and not np.array_equal(plain, reference):
                tally.fail(name, "sionna's encoder differs from its own steps")
                return
            if link == LINK_DL:
                crc_plain = CRCEncoder("CRC24C", k=a)
                c_plain = as_bits(crc_plain(torch.tensor(payloads, dtype=torch.float32)))
                steps = transform_and_match(frozen, params.n, rate_matching,
                                            c_plain[:, encoder._ind_input_int])
                if not np.array_equal(plain, steps):
                    tally.fail(name, "sionna's encoder differs from its own steps")
                    return

    if not np.array_equal(reference, codewords):
        rows, columns = np.nonzero(reference != codewords)
        tally.fail(name, "codeword differs in %d bits, first at payload %d bit %d" % (
            len(rows), rows[0], columns[0]))
        return
    tally.counts[("codewords matched",)] += 1

    # rate recovery on sionna's position map
    llrs = rng.integers(-CHANNEL_MAX, CHANNEL_MAX + 1, (payload_count, e)).astype(np.int16)
    expected = np.full((payload_count, params.n), CHANNEL_MAX if params.mode == MODE_SHORTEN else 0)
    if params.mode == MODE_REPEAT:
        for index, position in enumerate(rate_matching):
            expected[:, position] = np.clip(expected[:, position] + llrs[:, index],
                                            -CHANNEL_MAX, CHANNEL_MAX)
    else:
        expected[:, rate_matching] = llrs
    if not np.array_equal(recover(llrs, params.n, params.mode, link), expected):
        tally.fail(name, "rate recovery differs")
        return
    tally.counts[("rate recovery matched",)] += 1


def pc_frozen_set(link, a, e, params, tally, name):
    """Frozen set of K + 3 information positions, from a sionna code of that K.

    sionna has no PC bits, so it picks K most reliable positions. An uplink
    encoder for A + 3 (CRC6) or a downlink one for A - 15 (CRC24C) has the
    same K + 3 and, away from the thresholds, the same N and mode.
    """
    target = params.k + params.n_pc
    if a + 3 < 20:
        sibling = sionna_encoder(LINK_UL, a + 3, e)
    elif e <= E_MAX[LINK_DL] and e >= E_MIN[LINK_DL]:
        sibling = sionna_encoder(LINK_DL, target - 24, e)
    else:
        tally.counts[("UL", "PC frozen set from model")] += 1
        return None
    same_mode = (16 * params.k <= 7 * e) == (16 * target <= 7 * e)
    if sibling.n_polar != params.n or sibling.k_polar != target or not same_mode:
        tally.counts[("UL", "PC frozen set from model")] += 1
        return None
    return np.sort(sibling.frozen_pos)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--codes", type=int, default=3000, help="random (link, A, E) codes")
    parser.add_argument("--payloads", type=int, default=4, help="payloads per code")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    torch.set_num_threads(1)

    rng = np.random.default_rng(options.seed)
    boundary = boundary_codes()
    codes = boundary + random_codes(rng, options.codes, boundary)
    tally = Tally()
    with torch.no_grad():
        for link, a, e in codes:
            check_code(link, a, e, rng, options.payloads, tally)

    print("%d codes (%d boundary, %d random), %d payloads each, seed %d" % (
        len(codes), len(codes) - options.codes, options.codes, options.payloads, options.seed))
    for key in sorted(tally.counts):
        print("  %-40s %6d" % (" ".join(key), tally.counts[key]))
    causes = {"run": "puncture run one short", "pattern": "short sub-block pattern",
              "both": "short pattern and run"}
    for name, reading, detail in tally.deviations:
        print("sionna frozen set off 5.3.1.2 (%s): %s, %s" % (causes[reading], name, detail))
    for line in tally.failures:
        print("mismatch: " + line)

    needed = [(link, mode) for link in ("DL", "UL") for mode in ("puncture", "shorten", "repeat")]
    needed += [("UL", mode + " PC") for mode in ("puncture", "shorten", "repeat")]
    needed += [("UL", "PC with a bit placed by row weight")]
    missing = [group for group in needed if tally.counts[group] == 0]
    for group in missing:
        print("no case of " + " ".join(group))
    if tally.failures or missing:
        print("FAIL crosscheck_encoder (%d mismatches)" % len(tally.failures))
        return 1
    print("PASS crosscheck_encoder (%d codes, %d codewords, %d with sionna's pre-freeze deviation)"
          % (len(codes), len(codes) * options.payloads, len(tally.deviations)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
