#!/usr/bin/env python3
import argparse
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cfec_model.code import (INFO, LINK_DL, LINK_UL, MODE_PUNCTURE, MODE_REPEAT, MODE_SHORTEN,
                             code_params)
from cfec_model.decoder import LLR_MAX, path_leaves
from cfec_model.encoder import codeword_llrs, encode
from cfec_model.job import (RING_BLIND, RING_ENCODE, ST_CRC_FAIL, ST_DESC_READ_ERR,
                            ST_LLR_READ_ERR, ST_OK, ST_WRITE_ERR, Job, Registers, Result,
                            decode_job, job_precheck)
from cfec_model.ratematch import scale_llrs
from cfec_model.schedule import LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC
from cfec_model.stream import stream_outcomes

REG_LLR_SCALE = 0x010
REG_STREAM_TIMEOUT = 0x014
REG_RNTI = 0x200
REG_TAIL = 0x300


@dataclass
class Case:
    name: str
    seed: int
    registers: Registers = field(default_factory=Registers)
    jobs: list = field(default_factory=list)
    payloads: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    stream_drops: int = 0
    notes: list = field(default_factory=list)
    paths: int = 2
    fast: bool = True


# STIMULUS

def random_payload(rng, a):
    return rng.integers(0, 2, a).astype(np.int8)


def quantize(llr_float, step):
    return np.clip(np.round(llr_float * step), -128, 127).astype(np.int16)


def channel_llrs(rng, codeword, es_n0_db):
    """BPSK over AWGN, exact LLRs as floats."""
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (es_n0_db / 10.0)))
    received = (1.0 - 2.0 * codeword) + sigma * rng.standard_normal(codeword.shape)
    return 2.0 * received / sigma ** 2


def build_job(rng, link, a, e, rnti=0, snr=None, raw_magnitude=31, step=4, flips=0.0,
              **fields):
    payload = random_payload(rng, a)
    params = code_params(link, a, e)
    if params.valid:
        codeword, _, _ = encode(link, a, e, payload, rnti)
        if snr is None:
            raw = codeword_llrs(codeword, raw_magnitude)
            if flips:
                wrong = rng.random(len(raw)) < flips
                raw[wrong] = -raw[wrong]
        else:
            raw = quantize(channel_llrs(rng, codeword, snr), step)
    else:
        raw = rng.integers(-31, 32, max(e, 0)).astype(np.int16)
    return Job(link=link, a=a, e=e, llrs=raw, **fields), payload


def add_job(case, job, payload):
    job.tag = job.tag or len(case.jobs) + 1
    case.jobs.append(job)
    case.payloads.append(payload)
    return job


def make_job(case, rng, link, a, e, rnti=0, snr=None, raw_magnitude=31, step=4, flips=0.0,
             **fields):
    job, payload = build_job(rng, link, a, e, rnti, snr, raw_magnitude, step, flips, **fields)
    return add_job(case, job, payload)


def program_rnti(case, entry, value, enable=True):
    case.registers.rnti[entry] = (value, enable)


# EXPECTED VALUES

def expected_results(case, paths, fast=True):
    registers = case.registers
    prestatus = {}
    for number, job in enumerate(case.jobs):
        if any(fault[0] == "desc_read" for fault in job.faults):
            prestatus[number] = "desc_read"
        else:
            prestatus[number] = job_precheck(job)
    outcome, drops = stream_outcomes(case.jobs, prestatus, registers.stream_timeout != 0)
    case.stream_drops = drops
    results = []
    for number, job in enumerate(case.jobs):
        kinds = [fault[0] for fault in job.faults]
        if prestatus[number] == "desc_read":
            results.append(Result(status=ST_DESC_READ_ERR))
            continue
        if job.ring == 0 and job.src_stream:
            if outcome[number] != "loaded":
                results.append(Result(status=outcome[number]))
                continue
        elif prestatus[number] is not None:
            results.append(Result(status=prestatus[number]))
            continue
        if "llr_read" in kinds and not job.src_stream:
            results.append(Result(status=ST_LLR_READ_ERR))
            continue
        result = decode_job(job, registers, paths, fast=fast)
        if result.status == ST_OK and "payload_write" in kinds:
            result = Result(status=ST_WRITE_ERR)
        results.append(result)
    case.expected = results
    return results


# CASE FILE

def payload_hex(bits):
    padded = np.zeros(-(-len(bits) // 8) * 8, dtype=np.uint8)
    padded[:len(bits)] = bits
    values = np.packbits(padded.reshape(-1, 8)[:, ::-1], axis=1)[:, 0]
    return "".join("%02x" % value for value in values)


def register_lines(registers):
    lines = ["reg %03x %08x" % (REG_LLR_SCALE, registers.scale_factor | (registers.scale_shift << 8))]
    lines.append("reg %03x %08x" % (REG_STREAM_TIMEOUT, registers.stream_timeout))
    for entry, (value, enable) in enumerate(registers.rnti):
        lines.append("reg %03x %08x" % (REG_RNTI + 4 * entry, value | (int(enable) << 16)))
    for entry, tail in enumerate(registers.tail):
        if tail.t == 0 and not tail.s:
            continue
        words = [tail.t, 0, 0]
        for slot, index in enumerate(tail.s[:4]):
            word, half = 1 + slot // 2, slot % 2
            words[word] |= (index | (1 << 15)) << (16 * half)
        for offset, word in enumerate(words):
            lines.append("reg %03x %08x" % (REG_TAIL + 16 * entry + 4 * offset, word))
    return lines


def job_lines(job, result):
    lines = ["job %d %d %d %d %d %d %02x %d %d %d %d %d %d" % (
        job.ring, job.tag, job.src_stream, job.link, job.a, job.e, job.rnti_mask, job.tail_en,
        job.tail_idx, job.scale_ovr, job.factor, job.shift, job.stream_tag)]
    if job.ring == 0 and job.llrs is not None and len(job.llrs):
        raw = (np.asarray(job.llrs, dtype=np.int64) & 0xFF).astype(np.uint8)
        for start in range(0, len(raw), 64):
            lines.append("llr " + raw[start:start + 64].tobytes().hex())
    for fault in job.faults:
        lines.append("fault " + " ".join(str(part) for part in fault))
    payload = payload_hex(result.payload) if result.status == ST_OK else "-"
    lines.append("expect %02x %d %d %04x %d %d %s" % (
        result.status, result.rnti_hit, result.rnti_idx, result.rnti, result.path, result.metric,
        payload))
    lines.append("end")
    return lines


def write_case(case, paths, folder, command):
    path = os.path.join(folder, case.name + ".txt")
    lines = ["# %s, generated by %s; do not edit" % (case.name, command)]
    for note in case.notes:
        lines.append("# " + note)
    if case.stream_drops:
        lines.append("# stale stream frames drained: %d" % case.stream_drops)
    lines.append("param L %d" % paths)
    lines.extend(register_lines(case.registers))
    for number, (job, result) in enumerate(zip(case.jobs, case.expected)):
        lines.append("# job %d" % number + (": " + job.note if job.note else ""))
        lines.extend(job_lines(job, result))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return path


# NAMED CASES

def dl_table(case, rng, count=4):
    values = []
    for entry in range(count):
        value = int(rng.integers(1, 0xFFF0))
        program_rnti(case, entry, value)
        values.append(value)
    return values


def case_dci_noiseless(case, rng, paths):
    rntis = dl_table(case, rng)
    for a, e, entry in ((40, 432, 0), (40, 432, 3), (12, 108, 1), (140, 432, 2), (64, 200, 0)):
        make_job(case, rng, LINK_DL, a, e, rntis[entry], note="A=%d E=%d entry %d" % (a, e, entry))
    job = make_job(case, rng, LINK_DL, 40, 432, rntis[1], raw_magnitude=100, scale_ovr=1,
                   factor=5, shift=4)
    job.note = "raw LLRs of 100 scaled by 5/16"


def case_dci_noisy(case, rng, paths):
    rntis = dl_table(case, rng)
    case.registers.scale_shift = 2
    for snr in (-4.0, -6.0, -7.0, -7.5, -8.0, -9.0, -10.0):
        make_job(case, rng, LINK_DL, 40, 432, rntis[int(rng.integers(0, 4))], snr=snr,
                 note="Es/N0 %.1f dB" % snr)


def case_uci_noiseless(case, rng, paths):
    for a, e in ((200, 1024), (16, 216), (12, 40), (19, 100), (100, 300), (20, 31 + 1)):
        make_job(case, rng, LINK_UL, a, e, note="A=%d E=%d" % (a, e))


def case_uci_noisy(case, rng, paths):
    case.registers.scale_shift = 2
    for snr in (-2.0, -4.0, -5.0, -5.5, -6.0):
        make_job(case, rng, LINK_UL, 200, 1024, snr=snr, note="Es/N0 %.1f dB" % snr)
    for snr in (-1.0, -3.0):
        make_job(case, rng, LINK_UL, 16, 216, snr=snr, note="A=16 E=216 Es/N0 %.1f dB" % snr)


def assert_mode(case, mode):
    for job in case.jobs:
        params = code_params(job.link, job.a, job.e)
        assert params.mode == mode, (job.link, job.a, job.e, params.mode)


def case_puncture(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    for link, a, e in ((LINK_DL, 40, 200), (LINK_DL, 80, 300), (LINK_UL, 30, 150),
                       (LINK_UL, 16, 120), (LINK_UL, 300, 900)):
        make_job(case, rng, link, a, e, rntis[0], note="A=%d E=%d" % (a, e))
    assert_mode(case, MODE_PUNCTURE)


def case_shorten(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    for link, a, e in ((LINK_DL, 100, 140), (LINK_DL, 40, 100), (LINK_UL, 64, 80),
                       (LINK_UL, 19, 30), (LINK_UL, 500, 700)):
        make_job(case, rng, link, a, e, rntis[0], note="A=%d E=%d" % (a, e))
    assert_mode(case, MODE_SHORTEN)


def case_boundary(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    # K = 49 on both links: puncturing needs 16 K <= 7 E, so E = 112 is the last puncture
    for link, a in ((LINK_DL, 25), (LINK_UL, 38)):
        for e in (111, 112, 113):
            make_job(case, rng, link, a, e, rntis[0], note="K=49 E=%d" % e)
    case.registers.scale_shift = 2
    for e in (111, 112):
        make_job(case, rng, LINK_DL, 25, e, rntis[0], snr=1.0, note="K=49 E=%d noisy" % e)


def case_repetition_n_plus_1(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    for link, a in ((LINK_DL, 40), (LINK_UL, 200), (LINK_DL, 12), (LINK_UL, 16)):
        k = code_params(link, a, 4096).k
        e = next(e for e in range(k + 1, 4096)
                 if code_params(link, a, e).mode == MODE_REPEAT and e == code_params(link, a, e).n + 1)
        make_job(case, rng, link, a, e - 1, rntis[0], note="E=%d, N=%d" % (e - 1, e - 1))
        make_job(case, rng, link, a, e, rntis[0], note="E=N+1=%d" % e)


def case_all_fail(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    for link, a, e in ((LINK_DL, 40, 432), (LINK_UL, 200, 1024), (LINK_UL, 16, 216)):
        job = make_job(case, rng, link, a, e, rntis[0])
        job.llrs = rng.choice(np.array([-31, 31]), e).astype(np.int16)
        job.note = "random strong LLRs"


def case_equal_metric_tie(case, rng, paths):
    """Two codewords that differ only in the RNTI bits, LLRs 0 where they differ."""
    program_rnti(case, 0, 0x1111)
    program_rnti(case, 1, 0x2222)
    for attempt in range(400):
        payload = random_payload(rng, 40)
        first, _, _ = encode(LINK_DL, 40, 432, payload, case.registers.rnti[0][0])
        second, _, _ = encode(LINK_DL, 40, 432, payload, case.registers.rnti[1][0])
        raw = codeword_llrs(first, 31)
        raw[first != second] = 0
        job = Job(link=LINK_DL, a=40, e=432, llrs=raw, tag=1)
        result = decode_job(job, case.registers, paths, fast=case.fast)
        block = result.blocks[0] if result.blocks else None
        if block is None or result.status != ST_OK:
            continue
        winners = block["passed"] & block["live"]
        metrics = block["metric"][winners]
        if winners.sum() >= 2 and np.sum(metrics == metrics.min()) >= 2:
            indices = set(int(x) for x in block["rnti_index"][winners])
            if indices >= {0, 1}:
                job.note = "two passing paths with equal metric, RNTI entries 0 and 1"
                case.jobs.append(job)
                case.payloads.append(payload)
                return
    raise RuntimeError("no equal-metric tie found")


def case_unprogrammed_rnti(case, rng, paths):
    program_rnti(case, 0, 0x4601)
    program_rnti(case, 1, 0x8A52, enable=False)
    program_rnti(case, 2, 0x13C7)
    program_rnti(case, 3, 0x13C6)
    make_job(case, rng, LINK_DL, 40, 432, 0x7E19, note="RNTI in no entry")
    make_job(case, rng, LINK_DL, 40, 432, 0x8A52, note="RNTI in a disabled entry")
    make_job(case, rng, LINK_DL, 40, 432, 0x13C7, rnti_mask=0xF3, note="RNTI masked off")
    make_job(case, rng, LINK_DL, 40, 432, 0x13C7, rnti_mask=0x04, note="RNTI selected")
    make_job(case, rng, LINK_DL, 40, 432, 0x13C7, rnti_mask=0x0B,
             note="RNTI masked off, entry 3 one bit away")


def case_saturated_llrs(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    for link, a, e in ((LINK_DL, 40, 432), (LINK_UL, 200, 1024), (LINK_DL, 12, 864)):
        job = make_job(case, rng, link, a, e, rntis[0], raw_magnitude=127)
        job.llrs = np.where(job.llrs < 0, -128, 127).astype(np.int16)
        job.note = "raw LLRs -128 and 127"
    job = make_job(case, rng, LINK_DL, 40, 432, rntis[0])
    job.llrs = np.full(432, 127, dtype=np.int16)
    job.note = "every LLR 127"


def case_back_to_back(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    plan = ((LINK_DL, 40, 432), (LINK_UL, 200, 1024), (LINK_DL, 12, 54), (LINK_UL, 12, 24),
            (LINK_DL, 140, 432), (LINK_UL, 16, 216), (LINK_DL, 40, 864), (LINK_UL, 200, 1024))
    for link, a, e in plan:
        make_job(case, rng, link, a, e, rntis[int(rng.integers(0, 2))],
                 note="N=%d" % code_params(link, a, e).n)


def case_random(case, rng, paths):
    rntis = dl_table(case, rng, 8)
    case.registers.scale_shift = 2
    while len(case.jobs) < 20:
        link = int(rng.integers(0, 2))
        a = int(rng.integers(12, 141 if link == LINK_DL else 360))
        k = code_params(link, a, 4096).k + (3 if link == LINK_UL and a < 20 else 0)
        e = int(rng.integers(k, 4 * k + 64))
        params = code_params(link, a, e)
        if not params.valid or params.segmented:
            continue
        snr = float(rng.uniform(-7.0, 0.0))
        make_job(case, rng, link, a, e, rntis[int(rng.integers(0, 8))], snr=snr,
                 note="%s A=%d E=%d Es/N0 %.1f dB" % ("UL" if link else "DL", a, e, snr))


def stream_jobs(case, rng, rntis, specs, first_tag):
    tag = first_tag
    for spec in specs:
        link, a, e = spec[:3]
        stream = spec[3] if len(spec) > 3 else 1
        job = make_job(case, rng, link, a, e, rntis[0], src_stream=stream,
                       stream_tag=tag % 256 if stream else 0)
        job.note = ("stream tag %d" % (tag % 256)) if stream else "memory job"
        if stream:
            tag += 1
    return case.jobs


def case_stream_basic(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    stream_jobs(case, rng, rntis, ((LINK_DL, 40, 432), (LINK_UL, 200, 1024),
                                   (LINK_DL, 40, 432, 0), (LINK_UL, 16, 216),
                                   (LINK_DL, 33, 100), (LINK_UL, 50, 77)), 254)


def case_stream_faults(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    case.registers.stream_timeout = 20000
    specs = [(LINK_DL, 40, 432)] * 12 + [(LINK_DL, 40, 432, 0)] + [(LINK_UL, 30, 100)]
    jobs = stream_jobs(case, rng, rntis, specs, 10)
    plan = {
        0: [("desc_read",)],
        2: [("no_tlast",)],
        4: [("wrong_tag", 9)],
        5: [("frame_short", 100)],
        6: [("frame_long", 16)],
        7: [("frame_drop",)],
        9: [("stale_frame", 18)],
        13: [("frame_drop",)],
    }
    for number, faults in plan.items():
        jobs[number].faults = faults
        jobs[number].note += ", " + " ".join(" ".join(str(x) for x in f) for f in faults)
    jobs[10].a = 150
    jobs[10].note += ", A=150 out of range"
    case.notes.append("job 7's frame is missing, so job 8's frame (d=1) ends job 7 and is held for job 8")
    case.notes.append("job 13 is the last stream job and its frame is missing, so it times out")


def case_bus_errors(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    faults = ([("desc_read",)], [("llr_read", 2)], [("payload_write",)], [("cpl_write",)],
              [], [("llr_read", 0)])
    for number, fault in enumerate(faults):
        link = LINK_DL if number % 2 == 0 else LINK_UL
        a, e = (40, 432) if link == LINK_DL else (200, 1024)
        job = make_job(case, rng, link, a, e, rntis[0])
        job.faults = list(fault)
        job.note = " ".join(fault[0][0:1]) if fault else "no fault"


def case_param_error(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    case.registers.stream_timeout = 20000
    for link, a, e, note in ((LINK_DL, 11, 432, "A below 12"), (LINK_DL, 141, 432, "A above 140"),
                             (LINK_UL, 1707, 4000, "A above 1706"),
                             (LINK_DL, 40, 63, "E below K"), (LINK_UL, 16, 23, "E below K + 3"),
                             (LINK_DL, 40, 8193, "E above 8192"), (LINK_DL, 40, 432, "valid")):
        make_job(case, rng, link, a, e, rntis[0], note=note)
    job = make_job(case, rng, LINK_DL, 150, 432, rntis[0], src_stream=1, stream_tag=7,
                   note="stream job with A above 140")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], src_stream=1, stream_tag=8,
             note="stream job after it")


def case_unsupported(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], ring=RING_BLIND, note="blind search")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], ring=RING_ENCODE, note="encode")
    make_job(case, rng, LINK_UL, 400, 1100, note="segmented uplink")
    make_job(case, rng, LINK_UL, 1013, 1100, note="segmented uplink, A=1013")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], tail_en=1, note="tail mode")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], note="decodes")
    for job in case.jobs:
        if job.ring != 0:
            job.llrs = None


# FAST-LEAF CASES

def traced(case, job):
    return decode_job(job, case.registers, case.paths, fast=case.fast, trace=True)


def chosen_leaves(result):
    block = result.blocks[-1]
    return path_leaves(block["trace"], block["choice"])


def search_jobs(case, rng, count, attempts, specs, condition):
    """Draw jobs from specs in turn and keep the first count that meet condition.

    condition(job, result) returns a short note or None.
    """
    notes = []
    for attempt in range(attempts):
        spec = dict(specs[attempt % len(specs)])
        link, a, e = spec.pop("code")
        job, payload = build_job(rng, link, a, e, **spec)
        found = condition(job, traced(case, job))
        if found:
            stimulus = ""
            if "snr" in spec:
                stimulus = ", Es/N0 %.1f dB" % spec["snr"]
            elif spec.get("flips"):
                stimulus = ", %g%% of LLRs flipped" % (100 * spec["flips"])
            job.note = "%s A=%d E=%d%s, %s" % ("UL" if link else "DL", a, e, stimulus, found)
            add_job(case, job, payload)
            notes.append(found)
            if len(notes) == count:
                return notes
    raise RuntimeError("%s: %d of %d jobs found in %d attempts" % (case.name, len(notes), count,
                                                                  attempts))


def leaf_label(leaf):
    names = {LEAF_RATE0: "Rate-0", LEAF_RATE1: "Rate-1", LEAF_REP: "repetition", LEAF_SPC: "SPC"}
    return "%s leaf %d+%d" % (names.get(leaf.kind, "leaf"), leaf.first, leaf.size)


def transformed_leaf(job, result, index=None):
    """A Rate-1 or SPC leaf of the selected path whose u bits differ from its codeword
    bits at an information index."""
    if result.status != ST_OK:
        return None
    kinds = result.blocks[-1]["construction"].kinds
    for step in chosen_leaves(result):
        leaf = step["leaf"]
        if leaf.kind not in (LEAF_RATE1, LEAF_SPC):
            continue
        information = kinds[leaf.first:leaf.first + leaf.size] == INFO
        if not np.any((step["u"] != step["x"]) & information):
            continue
        if index is None or leaf.first <= index < leaf.first + leaf.size:
            return "selected path's %s has u bits that differ from its codeword bits" % (
                leaf_label(leaf))
    return None


def case_fast_r2_dci(case, rng, paths):
    rntis = dl_table(case, rng)
    case.registers.scale_shift = 2
    # K = 64, N = 512: information indices 508 to 511 sit inside one fast leaf
    specs = [{"code": (LINK_DL, 40, 432), "rnti": rntis[0], "raw_magnitude": 124},
             {"code": (LINK_DL, 40, 432), "rnti": rntis[1], "snr": -6.0},
             {"code": (LINK_DL, 40, 432), "rnti": rntis[2], "snr": -7.0}]
    search_jobs(case, rng, 4, 60, specs, lambda job, result: transformed_leaf(job, result, 508))
    specs = [{"code": (LINK_DL, 140, 432), "rnti": rntis[3], "raw_magnitude": 124},
             {"code": (LINK_DL, 64, 200), "rnti": rntis[0], "snr": -2.0}]
    search_jobs(case, rng, 2, 40, specs, transformed_leaf)


def case_fast_r2_uci(case, rng, paths):
    case.registers.scale_shift = 2
    specs = [{"code": (LINK_UL, 200, 1024), "raw_magnitude": 124},
             {"code": (LINK_UL, 200, 1024), "snr": -5.0},
             {"code": (LINK_UL, 100, 300), "snr": -2.0},
             {"code": (LINK_UL, 16, 216), "snr": -2.0}]
    search_jobs(case, rng, 6, 80, specs, transformed_leaf)


def spc_flips(least):
    """The selected path decided an SPC leaf with at least least bits off its hard decisions."""
    def condition(job, result):
        if result.status != ST_OK:
            return None
        for step in chosen_leaves(result):
            if step["leaf"].kind != LEAF_SPC:
                continue
            hard = (step["llr"] < 0).astype(np.uint8)
            parity = int(np.bitwise_xor.reduce(hard))
            flips = int(np.sum(step["x"] != hard))
            if flips >= least:
                return "selected path's %s, hard parity %d, flips %d" % (
                    leaf_label(step["leaf"]), parity, flips)
        return None
    return condition


def case_fast_spc_parity(case, rng, paths):
    case.registers.scale_shift = 2
    specs = [{"code": (LINK_UL, 300, 400), "snr": 1.5},
             {"code": (LINK_UL, 200, 300), "snr": 1.0},
             {"code": (LINK_UL, 500, 700), "snr": 2.0}]
    notes = search_jobs(case, rng, 4, 200, specs, spc_flips(1))
    if not any("parity 1" in note for note in notes):
        raise RuntimeError("fast_spc_parity: no leaf with odd hard parity")
    search_jobs(case, rng, 2, 200, [{"code": (LINK_UL, 64, 80), "snr": 3.0}], spc_flips(2))


def repetition_tie(job, result):
    """A repetition fork step in which equal candidates fall on both sides of the cut."""
    if result.status != ST_OK:
        return None
    for entry in result.blocks[-1]["trace"]:
        if entry["leaf"].kind != LEAF_REP:
            continue
        for fork in entry["forks"]:
            metric, valid = fork["candidate"][0], fork["valid"][0]
            order, live = fork["order"][0], fork["live"][0]
            kept = np.zeros(len(metric), dtype=bool)
            kept[order[live]] = True
            dropped = valid & ~kept
            if kept.any() and np.any(metric[dropped] == metric[kept].max()):
                return "tie at the survivor cut in %s" % leaf_label(entry["leaf"])
    return None


def case_fast_rep_tie(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    specs = [{"code": (LINK_DL, 40, 432), "rnti": rntis[0], "snr": -7.0},
             {"code": (LINK_UL, 200, 1024), "snr": -5.0},
             {"code": (LINK_UL, 19, 100), "snr": -2.0},
             {"code": (LINK_DL, 12, 108), "rnti": rntis[1], "snr": -5.0}]
    search_jobs(case, rng, 6, 160, specs, repetition_tie)


def saturated_rate0(negative):
    """A Rate-0 leaf of at least two bits holding saturated LLRs on a live path.

    With negative set, some of them must be -127, so they count in the increment.
    """
    def condition(job, result):
        if result.status != ST_OK:
            return None
        for entry in result.blocks[-1]["trace"]:
            leaf = entry["leaf"]
            if leaf.kind != LEAF_RATE0 or leaf.size < 2:
                continue
            for slot in np.flatnonzero(entry["live_in"][0]):
                llr = entry["llr"][0, slot]
                if negative and np.any(llr == -LLR_MAX):
                    return "%s holds %d LLRs of -127 on slot %d" % (
                        leaf_label(leaf), int(np.sum(llr == -LLR_MAX)), slot)
                if not negative and np.all(np.abs(llr) == LLR_MAX):
                    return "%s holds LLRs of 127 only" % leaf_label(leaf)
        return None
    return condition


def case_fast_rate0_saturated(case, rng, paths):
    # Shortened positions read +31, and the g steps above the last leaves saturate them
    search_jobs(case, rng, 1, 4, [{"code": (LINK_UL, 500, 700)}], saturated_rate0(False))
    specs = [{"code": (LINK_UL, 500, 700), "flips": 0.02},
             {"code": (LINK_UL, 64, 80), "flips": 0.02},
             {"code": (LINK_UL, 300, 400), "flips": 0.03}]
    search_jobs(case, rng, 4, 200, specs, saturated_rate0(True))


def every_path_fails(job, result):
    if result.status != ST_CRC_FAIL or not result.blocks:
        return None
    live = result.blocks[-1]["live"]
    return "all %d live paths fail" % live.sum() if live.all() else None


def case_fast_all_fail(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    specs = [{"code": (LINK_DL, 40, 432), "rnti": rntis[0], "flips": 0.5},
             {"code": (LINK_UL, 200, 1024), "flips": 0.5},
             {"code": (LINK_UL, 16, 216), "flips": 0.5},
             {"code": (LINK_DL, 40, 432), "rnti": rntis[1], "snr": -12.0, "step": 16},
             {"code": (LINK_UL, 200, 1024), "snr": -10.0, "step": 16}]
    for spec in specs:
        search_jobs(case, rng, 1, 10, [spec], every_path_fails)


def saturated_channel(job, result):
    """Every channel LLR at +31 or -31 after the reset LLR_SCALE, and the job decodes."""
    channel = scale_llrs(job.llrs, 1, 0)
    if result.status != ST_OK or not np.all(np.abs(channel) == 31):
        return None
    return "raw LLRs of 127 and -127, some of them wrong"


def case_fast_saturated_channel(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    specs = [{"code": (LINK_DL, 40, 432), "rnti": rntis[0], "raw_magnitude": 127, "flips": 0.03},
             {"code": (LINK_UL, 200, 1024), "raw_magnitude": 127, "flips": 0.03},
             {"code": (LINK_UL, 16, 216), "raw_magnitude": 127, "flips": 0.02},
             {"code": (LINK_DL, 140, 432), "rnti": rntis[0], "raw_magnitude": 127, "flips": 0.02}]
    search_jobs(case, rng, 6, 60, specs, saturated_channel)


def pc_next_to_fast_leaf(job, result):
    """A parity-check leaf right after a fast leaf that holds information bits."""
    if result.status != ST_OK:
        return None
    block = result.blocks[-1]
    kinds = block["construction"].kinds
    schedule = block["schedule"]
    for number, leaf in enumerate(schedule[1:], start=1):
        before = schedule[number - 1]
        if leaf.kind != LEAF_PC or before.size < 2:
            continue
        if np.any(kinds[before.first:before.first + before.size] == INFO):
            value = int(block["u"][block["choice"]][leaf.first])
            return "PC bit %d = %d right after %s" % (leaf.first, value, leaf_label(before))
    return None


def case_fast_pc_uplink(case, rng, paths):
    case.registers.scale_shift = 2
    specs = [{"code": (LINK_UL, 16, 216)},
             {"code": (LINK_UL, 16, 216), "snr": -2.0},
             {"code": (LINK_UL, 12, 60)},
             {"code": (LINK_UL, 14, 300), "snr": -4.0},
             {"code": (LINK_UL, 12, 40), "snr": 0.0}]
    notes = search_jobs(case, rng, 8, 80, specs, pc_next_to_fast_leaf)
    if not any("= 1 right after" in note for note in notes):
        raise RuntimeError("fast_pc_uplink: every PC bit after a fast leaf is 0")


# LATENCY CASES

def case_latency_dci(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    for number in range(3):
        make_job(case, rng, LINK_DL, 40, 432, rntis[number % 2], raw_magnitude=124,
                 note="A=40 E=432")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], snr=-6.0, note="A=40 E=432 Es/N0 -6.0 dB")


def case_latency_uci(case, rng, paths):
    case.registers.scale_shift = 2
    for number in range(3):
        make_job(case, rng, LINK_UL, 200, 1024, raw_magnitude=124, note="A=200 E=1024")
    make_job(case, rng, LINK_UL, 200, 1024, snr=-4.0, note="A=200 E=1024 Es/N0 -4.0 dB")


CASES = {
    "dci_noiseless": case_dci_noiseless,
    "dci_noisy": case_dci_noisy,
    "uci_noiseless": case_uci_noiseless,
    "uci_noisy": case_uci_noisy,
    "puncture": case_puncture,
    "shorten": case_shorten,
    "boundary": case_boundary,
    "repetition_n_plus_1": case_repetition_n_plus_1,
    "all_fail": case_all_fail,
    "equal_metric_tie": case_equal_metric_tie,
    "unprogrammed_rnti": case_unprogrammed_rnti,
    "saturated_llrs": case_saturated_llrs,
    "back_to_back": case_back_to_back,
    "random": case_random,
    "stream_basic": case_stream_basic,
    "stream_faults": case_stream_faults,
    "bus_errors": case_bus_errors,
    "param_error": case_param_error,
    "unsupported": case_unsupported,
}

FAST_CASES = {
    "fast_r2_dci": case_fast_r2_dci,
    "fast_r2_uci": case_fast_r2_uci,
    "fast_spc_parity": case_fast_spc_parity,
    "fast_rep_tie": case_fast_rep_tie,
    "fast_rate0_saturated": case_fast_rate0_saturated,
    "fast_all_fail": case_fast_all_fail,
    "fast_saturated_channel": case_fast_saturated_channel,
    "fast_pc_uplink": case_fast_pc_uplink,
}

LATENCY_CASES = {
    "latency_dci": case_latency_dci,
    "latency_uci": case_latency_uci,
}

ALL_CASES = {**CASES, **FAST_CASES, **LATENCY_CASES}

CHECKS = {
    "dci_noiseless": lambda r: all(x.status == ST_OK for x in r),
    "uci_noiseless": lambda r: all(x.status == ST_OK for x in r),
    "all_fail": lambda r: all(x.status == ST_CRC_FAIL for x in r),
    "latency_dci": lambda r: all(x.status == ST_OK for x in r),
    "latency_uci": lambda r: all(x.status == ST_OK for x in r),
    "unprogrammed_rnti": lambda r: [x.status for x in r][:4] == [1, 1, 1, 0],
}


def default_seed(name):
    if name in LATENCY_CASES:
        return 3000 + sorted(LATENCY_CASES).index(name)
    if name in FAST_CASES:
        return 2000 + sorted(FAST_CASES).index(name)
    return 1000 + sorted(CASES).index(name)


def build_case(name, seed, paths, only_job=None, fast=True):
    case = Case(name=name, seed=seed, paths=paths, fast=fast)
    rng = np.random.default_rng(seed)
    ALL_CASES[name](case, rng, paths)
    if only_job is not None:
        case.jobs = [case.jobs[only_job]]
        case.payloads = [case.payloads[only_job]]
        case.name = "%s_seed%d_job%d" % (name, seed, only_job)
    results = expected_results(case, paths, fast)
    if only_job is None and name in CHECKS and not CHECKS[name](results):
        raise RuntimeError("case %s does not exercise what it is named for" % name)
    return case


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", nargs="?", default=os.path.join("build", "cases"))
    parser.add_argument("--L", type=int, default=2, choices=(2, 4, 8))
    parser.add_argument("--case", action="append", choices=sorted(ALL_CASES))
    parser.add_argument("--seed", type=int)
    parser.add_argument("--job", type=int, help="emit only this job of the case")
    parser.add_argument("--leaves", choices=("fast", "single"), default="fast",
                        help="decoder schedule of the expected values")
    options = parser.parse_args()
    os.makedirs(options.folder, exist_ok=True)
    names = options.case or list(ALL_CASES)
    for name in names:
        seed = options.seed if options.seed is not None else default_seed(name)
        case = build_case(name, seed, options.L, options.job, options.leaves == "fast")
        command = "dv/model/gen_cases.py --case %s --seed %d --L %d" % (name, seed, options.L)
        if options.job is not None:
            command += " --job %d" % options.job
        if options.leaves != "fast":
            command += " --leaves %s" % options.leaves
        path = write_case(case, options.L, options.folder, command)
        statuses = " ".join("%02x" % result.status for result in case.expected)
        print("%-22s %2d jobs  status %s" % (os.path.basename(path), len(case.jobs), statuses))


if __name__ == "__main__":
    main()
