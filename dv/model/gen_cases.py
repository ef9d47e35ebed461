#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from cfec_model.code import (A_MAX, INFO, LINK_DL, LINK_UL, MODE_NAMES, MODE_PUNCTURE,
                             MODE_REPEAT, MODE_SHORTEN, PARITY, code_params, construct)
from cfec_model.decoder import LLR_MAX, offer_flip, path_leaves
from cfec_model.encoder import codeword_llrs, encode
from cfec_model.job import (RING_BLIND, RING_ENCODE, ST_CAND_ERR, ST_CRC_FAIL,
                            ST_DESC_READ_ERR, ST_LLR_READ_ERR, ST_OK, ST_PARAM_ERR,
                            ST_TABLE_ERR, ST_WRITE_ERR, Job, Registers, Result, TailEntry,
                            blind_search, block_decoder, decode_block, decode_frames,
                            decode_job, decode_jobs, decode_retries, encode_job, job_precheck)
from cfec_model.ratematch import recover, scale_llrs
from cfec_model.schedule import (LEAF_INFO, LEAF_NAMES, LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP,
                                 LEAF_SPC, build_schedule)
from cfec_model.stream import stream_outcomes
from code_set import CODE_SET, TAIL_TABLE

REG_LLR_SCALE = 0x010
REG_STREAM_TIMEOUT = 0x014
REG_RNTI = 0x200
REG_TAIL = 0x300
TAIL_STRIDE = 32
TAIL_SLOTS = 8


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
    records: bool = False   # write ATTEMPT, CYCLES and the retries run of every record
    batches: dict = field(default_factory=dict)  # job number: (batch, reference batch, hold)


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
    sent = rnti if params.valid and link == LINK_DL else None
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
    return Job(link=link, a=a, e=e, llrs=raw, sent_rnti=sent, **fields), payload


def add_job(case, job, payload):
    job.tag = job.tag or len(case.jobs) + 1
    case.jobs.append(job)
    case.payloads.append(payload)
    return job


def make_job(case, rng, link, a, e, rnti=0, snr=None, raw_magnitude=31, step=4, flips=0.0,
             **fields):
    job, payload = build_job(rng, link, a, e, rnti, snr, raw_magnitude, step, flips, **fields)
    return add_job(case, job, payload)


def blind_candidate(rng, a, e, rnti=0, note="", faults=(), **stimulus):
    candidate, payload = build_job(rng, LINK_DL, a, e, rnti, **stimulus)
    candidate.ring = RING_BLIND
    candidate.note = note or "A=%d E=%d" % (a, e)
    candidate.faults = list(faults)
    return candidate, payload


def noise_candidate(rng, a, e, note="random strong LLRs", faults=()):
    candidate, payload = blind_candidate(rng, a, e, note=note, faults=faults)
    candidate.llrs = rng.choice(np.array([-31, 31]), max(e, 0)).astype(np.int16)
    candidate.sent_rnti = None
    return candidate, payload


def add_blind(case, candidates, note="", faults=(), **fields):
    descriptor = Job(link=LINK_DL, a=candidates[0][0].a, e=candidates[0][0].e, ring=RING_BLIND,
                     faults=list(faults), note=note, **fields)
    descriptor.candidates = [candidate for candidate, _ in candidates]
    return add_job(case, descriptor, [payload for _, payload in candidates])


def make_encode(case, rng, link, a, e, rnti=0, note="", faults=()):
    job = Job(link=link, a=a, e=e, ring=RING_ENCODE, rnti=rnti if link == LINK_DL else 0,
              payload=random_payload(rng, max(a, 0)), faults=list(faults),
              note=note or "encode %s A=%d E=%d" % ("UL" if link else "DL", a, e))
    return add_job(case, job, job.payload)


def make_loop(case, rng, link, a, e, rnti=0, src_stream=0, stream_tag=0, magnitude=100):
    """An encode job and a decode job whose LLRs are the encoder's output."""
    source = make_encode(case, rng, link, a, e, rnti)
    return loop_decode(case, source, src_stream, stream_tag, magnitude)


def loop_decode(case, source, src_stream=0, stream_tag=0, magnitude=100):
    """A decode job whose LLRs are the output of the encode job source."""
    link, a, e = source.link, source.a, source.e
    codeword, _, _ = encode(link, a, e, source.payload, source.rnti)
    job = Job(link=link, a=a, e=e, llrs=codeword_llrs(codeword, magnitude), source=source.tag,
              src_stream=src_stream, stream_tag=stream_tag,
              sent_rnti=source.rnti if link == LINK_DL else None,
              note="decodes the codeword of job %d%s" % (
                  source.tag - 1, ", stream tag %d" % stream_tag if src_stream else ""))
    return add_job(case, job, source.payload)


def program_rnti(case, entry, value, enable=True):
    case.registers.rnti[entry] = (value, enable)


def search_draws(rng, attempts, draw, judge, take):
    """Hands each of up to attempts draws to take, with its verdict, until take returns True.

    draw(attempt) takes one item from rng alone, and judge gives the verdicts of a list of
    items. The items are drawn and judged in batches, because the decoder is far faster on a
    batch of frames. The generator is then set back to its state before the first item not
    handed over, where a search of one item at a time leaves it.
    """
    drawn, batch = 0, 8
    while drawn < attempts:
        states, items = [], []
        for _ in range(min(batch, attempts - drawn)):
            states.append(rng.bit_generator.state)
            items.append(draw(drawn + len(items)))
        drawn += len(items)
        for index, (item, verdict) in enumerate(zip(items, judge(items))):
            if take(item, verdict):
                if index + 1 < len(items):
                    rng.bit_generator.state = states[index + 1]
                return
        batch = min(2 * batch, 32)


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
    decodes = []
    for number, job in enumerate(case.jobs):
        kinds = [fault[0] for fault in job.faults]
        if prestatus[number] == "desc_read":
            results.append(Result(status=ST_DESC_READ_ERR))
            continue
        if job.ring == RING_BLIND:
            results.append(blind_search(job, registers, paths, fast=fast))
            continue
        if job.ring == RING_ENCODE:
            results.append(encode_job(job))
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
        results.append(None)
        decodes.append(number)

    # decode jobs
    decoded = decode_jobs([case.jobs[number] for number in decodes], registers, paths, fast=fast)
    for number, result in zip(decodes, decoded):
        if result.status == ST_OK and case.jobs[number].has_fault("payload_write"):
            result = Result(status=ST_WRITE_ERR, attempt=result.attempt, cycles=result.cycles,
                            retries_run=result.retries_run)
        results[number] = result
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
        words = tail_words(tail)
        if not any(words):
            continue
        for offset, word in enumerate(words):
            lines.append("reg %03x %08x" % (tail_register(entry, offset), word))
    return lines


def tail_register(entry, word):
    return REG_TAIL + TAIL_STRIDE * entry + 4 * word


def tail_words(tail):
    """TAIL_T, TAIL_S01, TAIL_S23, TAIL_S45 and TAIL_S67 of one entry."""
    if isinstance(tail, TailSlots):
        slots = tail.slots
    else:
        slots = [(index, True) for index in tail.s]
    assert len(slots) <= TAIL_SLOTS and 0 <= tail.t < 2048 and 0 <= tail.forks < 16, tail
    words = [tail.t | (tail.forks << 12), 0, 0, 0, 0]
    for slot, (index, valid) in enumerate(slots):
        assert 0 <= index < 1024, tail
        word, half = 1 + slot // 2, slot % 2
        words[word] |= (index | (int(valid) << 15)) << (16 * half)
    return words


def descriptor_line(job, a, e):
    return "job %d %d %d %d %d %d %02x %d %d %d %d %d %d" % (
        job.ring, job.tag, job.src_stream, job.link, a, e, job.rnti_mask, job.tail_en,
        job.tail_idx, job.scale_ovr, job.factor, job.shift, job.stream_tag)


def llr_lines(llrs):
    raw = (np.asarray(list(llrs), dtype=np.int64) & 0xFF).astype(np.uint8)
    return ["llr " + raw[start:start + 64].tobytes().hex() for start in range(0, len(raw), 64)]


def fault_lines(faults):
    return ["fault " + " ".join(str(part) for part in fault) for fault in faults]


def expect_line(result, rnti=None):
    payload = payload_hex(result.payload) if result.status == ST_OK else "-"
    return "expect %02x %d %d %04x %d %d %s" % (
        result.status, result.rnti_hit, result.rnti_idx, result.rnti if rnti is None else rnti,
        result.path, result.metric, payload)


def stimulus_lines(job, result):
    """What the testbench cannot see at the ports: the RNTI the LLRs were
    encoded with, the code of an encode job and the outcome of each code block."""
    lines = []
    if job.sent_rnti is not None:
        lines.append("sent %04x" % job.sent_rnti)
    params = code_params(job.link, job.a, job.e)
    if job.ring == RING_ENCODE and params.valid:
        lines.append("code %d %s" % (params.n, MODE_NAMES[params.mode]))
    if job.ring == 0 and len(result.blocks) > 1:
        lines.append("blocks " + " ".join("pass" if block["choice"] >= 0 else "fail"
                                          for block in result.blocks))
    return lines


def record_line(result):
    return "record %d %d %d" % (result.attempt, result.cycles, result.retries_run)


def setup_lines(job, batch):
    """RETRIES of word 1 and the batch a test posts the descriptor in."""
    lines = ["retries %d" % job.retries] if job.retries else []
    if batch is not None:
        lines.append("batch %d %d %d" % batch)
    return lines


def job_lines(job, result, records=False, batch=None):
    """An encode job carries its payload on llr lines and its RNTI in the
    RNTI field of its expect line, whose payload is the codeword."""
    if job.ring == RING_BLIND:
        return blind_lines(job, result, records, batch)
    lines = [descriptor_line(job, job.a, job.e)]
    lines.extend(setup_lines(job, batch))
    lines.extend(stimulus_lines(job, result))
    if job.ring == 0 and job.llrs is not None and len(job.llrs):
        lines.extend(llr_lines(job.llrs))
    if job.ring == RING_ENCODE and job.payload is not None:
        lines.extend(llr_lines(bytes.fromhex(payload_hex(job.payload))))
    if job.source:
        lines.append("source %d" % job.source)
    lines.extend(fault_lines(job.faults))
    lines.append(expect_line(result, job.rnti if job.ring == RING_ENCODE else None))
    if records and job.ring == 0:
        lines.append(record_line(result))
    lines.append("end")
    return lines


def blind_lines(job, result, records=False, batch=None):
    """One job line per candidate. The first carries the descriptor fields and
    faults and the descriptor's own result on its blind line."""
    lines = []
    for index, candidate in enumerate(job.candidates):
        if candidate.note:
            lines.append("# candidate %d: %s" % (index, candidate.note))
        lines.append(descriptor_line(job, candidate.a, candidate.e))
        if index == 0:
            lines.extend(setup_lines(job, batch))
        entry = result.entries[index] if result.entries else Result(status=result.status)
        lines.extend(stimulus_lines(candidate, entry))
        if candidate.llrs is not None and len(candidate.llrs):
            lines.extend(llr_lines(candidate.llrs))
        if index == 0:
            lines.extend(fault_lines(job.faults))
            lines.append("blind %02x %d" % (result.status, result.cand_pass))
            if records:
                lines.append(record_line(result))
        lines.extend(fault_lines(candidate.faults))
        lines.append(expect_line(entry))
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
        lines.extend(job_lines(job, result, case.records, case.batches.get(number)))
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
        job.sent_rnti = None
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


def other_rnti_job(case, rng, a, e, sent, other, **fields):
    """A job sent on one RNTI whose best passing path matches another.

    The LLRs are those of the codeword of sent, erased where it differs from
    the codeword of other, and one of those bits is received weakly as in the
    codeword of other.
    """
    for attempt in range(400):
        payload = random_payload(rng, a)
        one, _, _ = encode(LINK_DL, a, e, payload, sent)
        two, _, _ = encode(LINK_DL, a, e, payload, other)
        differ = np.flatnonzero(one != two)
        if not len(differ):
            continue
        raw = codeword_llrs(one, 31)
        raw[differ] = 0
        raw[differ[0]] = 4 * (1 - 2 * int(two[differ[0]]))
        job = Job(link=LINK_DL, a=a, e=e, llrs=raw, sent_rnti=sent, **fields)
        result = decode_job(job, case.registers, case.paths, fast=case.fast)
        if result.status == ST_OK and result.rnti == other:
            return job, payload
    raise RuntimeError("no job sent on %04x that passes on %04x" % (sent, other))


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
    # RNTIs whose codewords differ in few positions: 27 for bit 15 at A = 40,
    # E = 432 and 32 for bit 0 at A = 64, E = 200
    job = add_job(case, *other_rnti_job(case, rng, 40, 432, 0x93C7, 0x13C7))
    job.note = "RNTI 93c7 in no entry, passes on entry 2"
    job = add_job(case, *other_rnti_job(case, rng, 64, 200, 0x13C7, 0x13C6, rnti_mask=0x08))
    job.note = "RNTI masked off, passes on entry 3"


def case_saturated_llrs(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    for link, a, e in ((LINK_DL, 40, 432), (LINK_UL, 200, 1024), (LINK_DL, 12, 864)):
        job = make_job(case, rng, link, a, e, rntis[0], raw_magnitude=127)
        job.llrs = np.where(job.llrs < 0, -128, 127).astype(np.int16)
        job.note = "raw LLRs -128 and 127"
    job = make_job(case, rng, LINK_DL, 40, 432, rntis[0])
    job.llrs = np.full(432, 127, dtype=np.int16)
    job.sent_rnti = None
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
    """Descriptors that the decoder-only and no-tail builds refuse, around ones
    that every build runs."""
    rntis = dl_table(case, rng, 1)
    case.registers.tail[2] = TailEntry(t=32, s=(483, 496))
    add_blind(case, [blind_candidate(rng, 40, 432, rntis[0])], tail_en=1, tail_idx=2,
              note="blind search with TAIL_EN")
    make_encode(case, rng, LINK_DL, 40, 432, rntis[0], note="encode")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], tail_en=1, tail_idx=2, note="tail mode")
    make_job(case, rng, LINK_UL, 400, 1100, tail_en=1, note="segmented uplink in tail mode")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], note="decodes")
    add_blind(case, [blind_candidate(rng, 40, 432, rntis[0])], note="blind search decodes")
    make_encode(case, rng, LINK_UL, 11, 100, note="encode with A below 12")

# BLIND-SEARCH CASES

def two_rnti_candidate(case, rng, a, e, first, second, weak):
    """A candidate on which live paths pass on RNTI entries first and second.

    The LLRs where the two codewords differ are set to weak toward the first
    codeword, so weak = 0 gives the two paths equal metrics.
    """
    values = case.registers.rnti
    for attempt in range(400):
        payload = random_payload(rng, a)
        one, _, _ = encode(LINK_DL, a, e, payload, values[first][0])
        two, _, _ = encode(LINK_DL, a, e, payload, values[second][0])
        raw = codeword_llrs(one, 31)
        differ = one != two
        raw[differ] = codeword_llrs(one[differ], weak)
        candidate = Job(link=LINK_DL, a=a, e=e, llrs=raw)
        result = decode_job(candidate, case.registers, case.paths, fast=case.fast)
        candidate.ring = RING_BLIND
        if result.status != ST_OK:
            continue
        block = result.blocks[0]
        winners = block["passed"] & block["live"]
        if {first, second} <= set(int(x) for x in block["rnti_index"][winners]):
            metrics = sorted(set(int(x) for x in block["metric"][winners]))
            candidate.note = "A=%d E=%d, paths pass on RNTI entries %d and %d, metrics %s" % (
                a, e, first, second, metrics)
            return candidate, payload
    raise RuntimeError("no candidate with two passing RNTIs for A=%d E=%d" % (a, e))


def case_blind_mixed_codes(case, rng, paths):
    # Entries 1 to 3 differ from entry 0 in one bit each, so that the codewords
    # of a payload under two of them differ in few positions
    base = int(rng.integers(1, 0x7FFF))
    for entry, flip in enumerate((0x0000, 0x8000, 0x0002, 0x1000)):
        program_rnti(case, entry, base ^ flip)
    for entry in range(4, 8):
        program_rnti(case, entry, int(rng.integers(1, 0xFFF0)))
    rntis = [value for value, _ in case.registers.rnti]
    case.registers.scale_shift = 2
    first = [two_rnti_candidate(case, rng, 40, 432, 0, 1, 0),
             blind_candidate(rng, 12, 54, rntis[5]),
             blind_candidate(rng, 140, 432, rntis[6]),
             two_rnti_candidate(case, rng, 64, 200, 2, 0, 8),
             blind_candidate(rng, 25, 111, rntis[4], snr=1.0),
             blind_candidate(rng, 40, 864, rntis[7]),
             noise_candidate(rng, 33, 100),
             blind_candidate(rng, 90, 180, rntis[2], snr=2.0)]
    add_blind(case, first, note="codes of N 64 to 512 with two-RNTI decisions")
    second = [two_rnti_candidate(case, rng, 20, 216, 3, 0, 4),
              blind_candidate(rng, 40, 432, rntis[1], snr=-6.0),
              two_rnti_candidate(case, rng, 100, 300, 1, 0, 0),
              blind_candidate(rng, 12, 36, rntis[0])]
    add_blind(case, second, note="second descriptor right behind the first")
    make_job(case, rng, LINK_DL, 40, 432, rntis[3], note="decode job after the blind ring")


def blind_mix(rng, rntis, count, faults_at=None, rnti_entries=None):
    """count candidates of assorted codes, about a third of them noise."""
    codes = ((40, 432), (12, 54), (64, 200), (40, 108), (140, 432), (24, 96), (80, 864), (16, 48))
    candidates = []
    for index in range(count):
        a, e = codes[int(rng.integers(0, len(codes)))]
        faults = (faults_at or {}).get(index, ())
        if rng.random() < 0.3:
            candidates.append(noise_candidate(rng, a, e, faults=faults))
        else:
            entry = int(rng.integers(0, len(rntis))) if rnti_entries is None else rnti_entries
            candidates.append(blind_candidate(rng, a, e, rntis[entry], faults=faults,
                                              note="A=%d E=%d RNTI entry %d" % (a, e, entry)))
    return candidates


def case_blind_llr_error(case, rng, paths):
    rntis = dl_table(case, rng, 4)
    candidates = blind_mix(rng, rntis, 64, faults_at={10: [("llr_read", 1)]})
    candidates[10][0].note += ", LLR read error"
    add_blind(case, candidates, note="64 candidates, LLR read error on candidate 10")
    add_blind(case, blind_mix(rng, rntis, 3), note="next descriptor")


def case_blind_table_error(case, rng, paths):
    rntis = dl_table(case, rng, 4)
    add_blind(case, blind_mix(rng, rntis, 40), faults=[("table_read", 21)],
              note="table read error on entry 21 of 40, in the second burst")
    add_blind(case, blind_mix(rng, rntis, 5), faults=[("table_read", 0)],
              note="table read error on entry 0")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], note="decode job")
    add_blind(case, blind_mix(rng, rntis, 17), faults=[("table_read", 16)],
              note="table read error on the first entry of the second burst")
    add_blind(case, blind_mix(rng, rntis, 4), note="clean descriptor")


def case_blind_rnti(case, rng, paths):
    program_rnti(case, 0, 0x4601)
    program_rnti(case, 1, 0x8A52, enable=False)
    program_rnti(case, 2, 0x13C7)
    program_rnti(case, 3, 0x13C6)
    plan = ((0x7E19, "RNTI in no entry"), (0x8A52, "RNTI in a disabled entry"),
            (0x13C7, "RNTI masked off, entry 3 one bit away"), (0x4601, "entry 0"),
            (0x13C6, "entry 3"))
    add_blind(case, [blind_candidate(rng, 40, 432, rnti, note=note) for rnti, note in plan],
              rnti_mask=0xFB, note="RNTI_MASK 0xFB")
    plan = ((0x4601, "RNTI masked off"), (0x13C7, "entry 2"), (0x8A52, "RNTI in a disabled entry"))
    add_blind(case, [blind_candidate(rng, 64, 200, rnti, note=note) for rnti, note in plan],
              rnti_mask=0x06, note="RNTI_MASK 0x06")
    candidates = []
    for a, e, sent, other, note in ((40, 432, 0x93C7, 0x13C7, "RNTI 93c7 in no entry, passes on entry 2"),
                                    (64, 200, 0x13C7, 0x13C6, "sent on entry 2, passes on entry 3")):
        candidate, payload = other_rnti_job(case, rng, a, e, sent, other, rnti_mask=0x0C)
        candidate.ring = RING_BLIND
        candidate.note = note
        candidates.append((candidate, payload))
    add_blind(case, candidates, rnti_mask=0x0C, note="RNTI_MASK 0x0C, paths pass on RNTIs not sent")


def case_blind_two_pass(case, rng, paths):
    rntis = dl_table(case, rng, 3)
    candidates = [noise_candidate(rng, 40, 432),
                  blind_candidate(rng, 40, 432, rntis[0], note="passes on entry 0"),
                  noise_candidate(rng, 40, 216),
                  blind_candidate(rng, 40, 216, rntis[0], snr=-7.0, step=1,
                                  note="weak LLRs"),
                  blind_candidate(rng, 40, 864, rntis[2], note="passes on entry 2"),
                  noise_candidate(rng, 40, 864)]
    add_blind(case, candidates, note="two candidates pass")


def case_blind_param(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    good = lambda: [blind_candidate(rng, 40, 432, rntis[0])]
    for faults, note in (([("count", 0)], "count 0"), ([("count", 65)], "count 65"),
                         ([("in_misalign",)], "table address not aligned"),
                         ([("out_misalign",)], "result address not aligned"),
                         ([("in_high",)], "table address bit 40"),
                         ([("out_high",)], "result address bit 40"),
                         ([("reserved",)], "reserved bit of word 1"),
                         ([("desc_read",)], "descriptor read error")):
        add_blind(case, good(), faults=faults, note=note)
    case.registers.tail[3] = TailEntry(t=32, s=(483, 496))
    add_blind(case, good(), tail_en=1, tail_idx=3, note="TAIL_EN with entry 3")

    plan = ((11, 432, (), "A below 12"), (141, 432, (), "A above 140"), (40, 0, (), "E of 0"),
            (40, 8193, (), "E above 8192"), (40, 63, (), "E below A + 24"),
            (40, 64, (), "E of A + 24"),
            (40, 432, [("entry_reserved",)], "reserved bit of the entry"),
            (40, 432, [("llr_misalign",)], "LLR address not aligned"),
            (40, 432, [("llr_high",)], "LLR address bit 40"))
    candidates = []
    for a, e, faults, note in plan:
        candidate, payload = blind_candidate(rng, a, e, rntis[1], note=note, faults=faults)
        if not 0 < e <= 8192:
            candidate.llrs = np.zeros(0, dtype=np.int16)
        candidates.append((candidate, payload))
    scaled = blind_candidate(rng, 40, 432, rntis[0], raw_magnitude=100,
                             note="raw LLRs of 100 scaled by 5/16")
    candidates.insert(3, scaled)
    add_blind(case, candidates, scale_ovr=1, factor=5, shift=4,
              note="out-of-range entries around valid ones, SCALE_OVR")

    candidates = [blind_candidate(rng, 40, 432, rntis[number % 2]) for number in range(4)]
    add_blind(case, candidates, faults=[("result_write", 1)],
              note="result write error on the entry of candidate 1")
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], note="decode job after them")


def case_blind_interleaved(case, rng, paths):
    rntis = dl_table(case, rng, 4)
    tag = 40
    for round_number in range(3):
        for link, a, e in ((LINK_DL, 40, 432), (LINK_UL, 200, 1024)):
            job = make_job(case, rng, link, a, e, rntis[0], src_stream=1, stream_tag=tag)
            job.note = "stream tag %d" % tag
            tag += 1
        make_job(case, rng, LINK_UL, 16, 216, note="memory decode job")
        faults = {2: [("llr_read", 0)]} if round_number == 1 else None
        add_blind(case, blind_mix(rng, rntis, 6, faults_at=faults),
                  note="blind descriptor %d" % round_number)
        make_job(case, rng, LINK_DL, 64, 200, rntis[1], note="memory decode job")
    add_blind(case, blind_mix(rng, rntis, 12), note="long blind descriptor")


def case_blind_random(case, rng, paths):
    rntis = dl_table(case, rng, 8)
    case.registers.scale_shift = 2
    for number in range(8):
        if rng.random() < 0.4:
            a = int(rng.integers(12, 141))
            e = int(rng.integers(a + 24, 4 * a + 200))
            make_job(case, rng, LINK_DL, a, e, rntis[int(rng.integers(0, 8))],
                     snr=float(rng.uniform(-6.0, 0.0)), note="decode job A=%d E=%d" % (a, e))
        count = int(rng.integers(33, 65)) if number == 3 else int(rng.integers(1, 12))
        candidates = []
        for index in range(count):
            a = int(rng.integers(12, 141))
            e = int(rng.integers(a + 24, 4 * a + 200))
            if rng.random() < 0.3:
                candidates.append(noise_candidate(rng, a, e))
            else:
                snr = float(rng.uniform(-6.0, 0.0))
                candidates.append(blind_candidate(rng, a, e, rntis[int(rng.integers(0, 8))],
                                                  snr=snr, note="A=%d E=%d Es/N0 %.1f dB" % (
                                                      a, e, snr)))
        faults = []
        if rng.random() < 0.3:
            faults.append(("table_read", int(rng.integers(0, count))))
        if rng.random() < 0.3:
            victim = candidates[int(rng.integers(0, count))][0]
            victim.faults.append(("llr_read", int(rng.integers(0, -(-victim.e // 16)))))
            victim.note += ", LLR read error"
        mask = 0xFF if rng.random() < 0.6 else int(rng.integers(1, 256))
        add_blind(case, candidates, faults=faults, rnti_mask=mask,
                  note="%d candidate%s, RNTI_MASK %02x%s" % (
                      count, "s" if count > 1 else "", mask,
                      ", table read error" if faults else ""))


def case_blind_throughput(case, rng, paths):
    rntis = dl_table(case, rng, 8)
    for number in range(12):
        make_job(case, rng, LINK_DL, 40, 432, rntis[number % 8],
                 note="decode job of the candidate code")
    add_blind(case, [blind_candidate(rng, 40, 432, rntis[1])], note="one candidate")
    candidates = [blind_candidate(rng, 40, 432, rntis[number % 8]) for number in range(44)]
    add_blind(case, candidates, note="44 DCI candidates")


# SEGMENTATION CASES

def assert_segmented(case, expected):
    for job in case.jobs:
        if job.ring != 0:
            continue
        params = code_params(job.link, job.a, job.e)
        wanted = expected(job) if callable(expected) else expected
        assert params.segmented == wanted, (job.a, job.e, params.segmented)


def case_seg_sizes(case, rng, paths):
    plan = ((361, 1089, "odd A, odd E"), (400, 1100, "even A, even E"),
            (401, 1101, "odd A, odd E"), (360, 1088, "at both thresholds"),
            (360, 1087, "E one below the threshold, one block"),
            (1012, 1087, "largest unsegmented A at E 1087, one block"),
            (1013, 1100, "A at its threshold"), (1013, 2039, "A at its threshold, odd E"),
            (1706, 1728, "largest A, smallest E"), (1706, 4097, "largest A, odd E"),
            (1706, 8192, "largest A and E"), (359, 1088, "A one below the threshold, one block"))
    for a, e, note in plan:
        params = code_params(LINK_UL, a, e)
        make_job(case, rng, LINK_UL, a, e, note="A=%d E=%d N=%d K=%d, %s" % (
            a, e, params.n, params.k, note))
    assert_segmented(case, lambda job: "one block" not in job.note)


def case_seg_noisy(case, rng, paths):
    case.registers.scale_shift = 2
    for a, e, snr in ((361, 1089, -1.0), (500, 1200, -0.5), (1013, 2100, 0.0), (400, 1100, -1.5),
                      (800, 1700, 0.5), (1706, 3600, -0.5)):
        make_job(case, rng, LINK_UL, a, e, snr=snr, note="A=%d E=%d Es/N0 %.1f dB" % (a, e, snr))
    assert_segmented(case, True)


def flip_block(job, block):
    """Invert the LLRs of one code block in transmission order."""
    params = code_params(job.link, job.a, job.e)
    piece = slice(block * params.e_block, (block + 1) * params.e_block)
    job.llrs[piece] = -job.llrs[piece]


def block_code(link, a, e):
    params = code_params(link, a, e)
    return (params.k, params.e_block, params.log2n, params.mode, params.n_pc, params.n_wm)


def make_block_job(case, rng, a, e):
    half_a, half_e = -(-a // 2), e // 2
    assert block_code(LINK_UL, a, e) == block_code(LINK_UL, half_a, half_e)
    make_job(case, rng, LINK_UL, half_a, half_e,
             note="A=%d E=%d, one block of the code of A=%d E=%d" % (half_a, half_e, a, e))


# The job with the code of one block gives the testbench the decode cycles of a block
def case_seg_block_fail(case, rng, paths):
    for a, e in ((361, 1089), (1013, 2048)):
        for block in (0, 1):
            job = make_job(case, rng, LINK_UL, a, e)
            flip_block(job, block)
            job.note = "A=%d E=%d, block %d inverted" % (a, e, block)
            if block == 0:
                make_block_job(case, rng, a, e)
        make_job(case, rng, LINK_UL, a, e, note="A=%d E=%d, both blocks clean" % (a, e))
    job = make_job(case, rng, LINK_UL, 600, 1401, note="A=600 E=1401, trailing LLR of -128")
    job.llrs[-1] = -128
    make_block_job(case, rng, 600, 1401)
    job = make_job(case, rng, LINK_UL, 601, 1401, note="A=601 E=1401, trailing LLR inverted")
    job.llrs[-1] = -job.llrs[-1]
    make_block_job(case, rng, 601, 1401)
    assert_segmented(case, lambda job: "one block" not in job.note)


def case_seg_mixed(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    tag = 100
    plan = ((LINK_UL, 361, 1089, 0), (LINK_DL, 40, 432, 0), (LINK_UL, 1013, 2100, 1),
            (LINK_UL, 200, 1024, 0), (LINK_UL, 700, 1500, 1), (LINK_UL, 16, 216, 1),
            (LINK_UL, 1706, 3500, 0), (LINK_UL, 360, 1088, 1), (LINK_DL, 140, 432, 1),
            (LINK_UL, 401, 1101, 1), (LINK_UL, 500, 1200, 0))
    for link, a, e, stream in plan:
        job = make_job(case, rng, link, a, e, rntis[0], src_stream=stream,
                       stream_tag=tag if stream else 0)
        job.note = "A=%d E=%d %s%s" % (a, e, "segmented " if code_params(link, a, e).segmented
                                       else "", "stream tag %d" % tag if stream else "memory")
        tag += stream
    add_blind(case, blind_mix(rng, rntis, 5), note="blind descriptor among them")


def case_seg_back_to_back(case, rng, paths):
    case.registers.scale_shift = 2
    for number, (a, e) in enumerate(((361, 1089), (1013, 2100), (400, 1100), (1706, 3500),
                                     (600, 1400), (361, 1088), (800, 1700), (1013, 1100))):
        snr = -0.5 if number % 3 == 2 else None
        make_job(case, rng, LINK_UL, a, e, snr=snr, raw_magnitude=124,
                 note="A=%d E=%d%s" % (a, e, ", Es/N0 -0.5 dB" if snr is not None else ""))
    assert_segmented(case, True)


def case_seg_overlap(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    for first, second in (((LINK_UL, 361, 1089), (LINK_DL, 40, 432)),
                          ((LINK_UL, 1013, 2100), (LINK_UL, 200, 1024)),
                          ((LINK_UL, 1706, 3500), (LINK_UL, 16, 216)),
                          ((LINK_UL, 1706, 3500), (LINK_UL, 361, 1088)),
                          ((LINK_DL, 40, 432), (LINK_UL, 600, 1400))):
        for link, a, e in (first, second):
            make_job(case, rng, link, a, e, rntis[0], note="A=%d E=%d%s" % (
                a, e, ", segmented" if code_params(link, a, e).segmented else ""))


# ENCODER CASES

def random_code(rng, link, a_max=None):
    while True:
        a = int(rng.integers(12, (a_max or A_MAX[link]) + 1))
        k = code_params(link, a, 8192).k + (3 if link == LINK_UL and a < 20 else 0)
        e = int(rng.integers(k, min(8192, 4 * k + 200) + 1))
        if code_params(link, a, e).valid:
            return a, e


def case_enc_codewords(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    plan = [(LINK_DL, 40, 432), (LINK_DL, 12, 36), (LINK_DL, 140, 8192), (LINK_DL, 140, 164),
            (LINK_DL, 25, 111), (LINK_UL, 200, 1024), (LINK_UL, 16, 216), (LINK_UL, 12, 21),
            (LINK_UL, 19, 8192), (LINK_UL, 1706, 8192), (LINK_UL, 361, 1089), (LINK_UL, 360, 1087),
            (LINK_UL, 1013, 2039), (LINK_UL, 1706, 1728)]
    for link in (LINK_DL, LINK_UL, LINK_DL, LINK_UL, LINK_UL, LINK_UL):
        plan.append((link,) + random_code(rng, link))
    for link, a, e in plan:
        rnti = int(rng.integers(0, 0x10000))
        make_encode(case, rng, link, a, e, rnti, note="encode %s A=%d E=%d%s%s" % (
            "UL" if link else "DL", a, e, " RNTI %04x" % rnti if link == LINK_DL else "",
            ", segmented" if code_params(link, a, e).segmented else ""))


def case_enc_loop(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    tag = 60
    plan = ((LINK_DL, 40, 432), (LINK_DL, 100, 140), (LINK_DL, 40, 864), (LINK_UL, 200, 1024),
            (LINK_UL, 64, 80), (LINK_UL, 300, 900), (LINK_UL, 16, 216), (LINK_UL, 361, 1089),
            (LINK_UL, 1013, 2100), (LINK_UL, 1706, 3500), (LINK_DL, 12, 54), (LINK_UL, 19, 100))
    for number, (link, a, e) in enumerate(plan):
        stream = number % 2
        make_loop(case, rng, link, a, e, rntis[number % 2], src_stream=stream,
                  stream_tag=tag if stream else 0)
        tag += stream
    modes = {(job.link, code_params(job.link, job.a, job.e).mode) for job in case.jobs}
    assert len(modes) == 6, modes


def case_enc_errors(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    plan = ((LINK_DL, 11, 432, (), "A below 12"), (LINK_DL, 141, 432, (), "A above 140"),
            (LINK_UL, 1707, 8000, (), "A above 1706"), (LINK_DL, 40, 0, (), "E of 0"),
            (LINK_UL, 200, 8193, (), "E above 8192"), (LINK_DL, 40, 63, (), "E below K"),
            (LINK_UL, 16, 24, (), "E below K + 3"), (LINK_UL, 361, 1087, (), "one block at E 1087"),
            (LINK_DL, 40, 432, [("in_misalign",)], "payload address not aligned"),
            (LINK_DL, 40, 432, [("out_misalign",)], "codeword address not aligned"),
            (LINK_UL, 200, 1024, [("in_high",)], "payload address bit 40"),
            (LINK_UL, 200, 1024, [("out_high",)], "codeword address bit 40"),
            (LINK_UL, 200, 1024, [("reserved",)], "reserved word 3"),
            (LINK_DL, 40, 432, [("desc_read",)], "descriptor read error"),
            (LINK_DL, 40, 432, [("llr_read", 0)], "payload read error"),
            (LINK_UL, 1706, 8192, [("payload_write",)], "codeword write error"),
            (LINK_UL, 200, 1024, [("cpl_write",)], "completion record write error"),
            (LINK_DL, 40, 432, (), "valid"))
    for link, a, e, faults, note in plan:
        make_encode(case, rng, link, a, e, rntis[0], note=note, faults=faults)
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], note="decode job")


def case_enc_mixed(case, rng, paths):
    rntis = dl_table(case, rng, 4)
    for number in range(4):
        make_encode(case, rng, LINK_UL, 200, 1024)
        make_job(case, rng, LINK_DL, 40, 432, rntis[number % 4])
        make_encode(case, rng, LINK_DL, 40, 432, rntis[0])
        make_job(case, rng, LINK_UL, 16, 216)
        make_encode(case, rng, LINK_UL, 1013, 2100)
        if number % 2:
            add_blind(case, blind_mix(rng, rntis, 4), note="blind descriptor")
    make_loop(case, rng, LINK_UL, 500, 1200)


def case_enc_throughput(case, rng, paths):
    for number in range(12):
        make_encode(case, rng, LINK_DL, 40, 432, int(rng.integers(0, 0x10000)),
                    note="DCI A=40 E=432")
    for number in range(12):
        make_encode(case, rng, LINK_UL, 200, 1024, note="UCI A=200 E=1024")


# Two blocks of E/2 bits fill whole beats of 128 bits here, so the trailing bit of the codeword
# is the only bit of the last beat
def case_enc_trailing_beat(case, rng, paths):
    rntis = dl_table(case, rng, 1)
    first = make_encode(case, rng, LINK_UL, 1013, 2049)
    make_encode(case, rng, LINK_DL, 40, 432, rntis[0])
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], note="A=40 E=432")
    loop_decode(case, first)
    make_loop(case, rng, LINK_UL, 400, 1153)
    for job in case.jobs:
        params = code_params(job.link, job.a, job.e)
        if job.ring == RING_ENCODE and params.segmented:
            assert job.e % 128 == 1 and 2 * params.e_block == job.e - 1, (job.a, job.e)
            job.note += ", segmented, trailing bit alone in the last beat"
    case.notes.append("the segmented encode jobs have E = 1 mod 128")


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


# PARITY-CHECK CLASS CASES

# A, E and payloads of each class
PC_CLASS_CODES = ((18, 55, 4), (12, 100, 2), (16, 38, 2))
PC_CLASS_LOOPS = ((18, 64, 2), (18, 55, 1))   # decoded from the encoder's own codeword
PC_CLASS_MAGNITUDE = 40   # 31 after scaling


def shared_class(a, e):
    """Two parity-check bits of one class mod 5, and the payload indices of the information
    bits of that class below the first of them."""
    kinds = construct(code_params(LINK_UL, a, e)).kinds
    checks = np.flatnonzero(kinds == PARITY)
    information = np.flatnonzero(kinds == INFO)
    pairs = []
    for number, first in enumerate(checks):
        below = [int(bit) for bit in np.flatnonzero((information < first)
                                                    & (information % 5 == first % 5))]
        for second in checks[number + 1:]:
            if second % 5 == first % 5 and below:
                pairs.append((int(first), int(second), below))
    assert len(pairs) == 1 and max(pairs[0][2]) < a, (a, e, pairs)
    return pairs[0]


def class_payload(rng, a, bits, parity):
    payload = random_payload(rng, a)
    if int(np.bitwise_xor.reduce(payload[bits])) != parity:
        payload[bits[0]] ^= 1
    return payload


def class_text(first, second, bits, parity):
    return "%s = %d, PC bits %d and %d" % (" xor ".join("a_%d" % bit for bit in bits), parity,
                                           first, second)


def case_pc_same_class(case, rng, paths):
    for a, e, count in PC_CLASS_CODES:
        first, second, bits = shared_class(a, e)
        mode = MODE_NAMES[code_params(LINK_UL, a, e).mode]
        for number in range(2 * count):
            parity = number % 2
            payload = class_payload(rng, a, bits, parity)
            codeword, _, _ = encode(LINK_UL, a, e, payload)
            job = Job(link=LINK_UL, a=a, e=e, llrs=codeword_llrs(codeword, PC_CLASS_MAGNITUDE),
                      note="A=%d E=%d %s, %s" % (a, e, mode, class_text(first, second, bits,
                                                                         parity)))
            add_job(case, job, payload)
    for a, e, count in PC_CLASS_LOOPS:
        first, second, bits = shared_class(a, e)
        for number in range(2 * count):
            parity = number % 2
            source = make_encode(case, rng, LINK_UL, a, e, note="encode UL A=%d E=%d, %s" % (
                a, e, class_text(first, second, bits, parity)))
            source.payload[:] = class_payload(rng, a, bits, parity)
            loop_decode(case, source, magnitude=PC_CLASS_MAGNITUDE)


# TAIL-MODE CASES

@dataclass
class TailSlots(TailEntry):
    """A tail entry written slot by slot, (index, valid) per S slot."""
    slots: tuple = ()


def tail_slots(t, slots, forks=0):
    slots = tuple((int(index), bool(valid)) for index, valid in slots)
    return TailSlots(t=t, s=tuple(index for index, valid in slots if valid), forks=forks,
                     slots=slots)


TAIL_CODE_SET = tuple(code + TAIL_TABLE[code] for code in CODE_SET)


def tail_schedule(job, registers):
    construction = construct(code_params(job.link, job.a, job.e))
    tail = registers.tail[job.tail_idx] if job.tail_en else TailEntry()
    return construction, build_schedule(construction.kinds, tail_t=tail.t, tail_s=tail.s,
                                        fork_cap=tail.forks)


def fork_count(leaf, paths, cap=0):
    """Fork steps of a list leaf, capped as the entry's FORKS asks."""
    if leaf.kind == LEAF_RATE1:
        steps = min(paths - 1, leaf.size)
    elif leaf.kind == LEAF_SPC:
        steps = min(paths, leaf.size) - 1
    else:
        return 1 if leaf.kind in (LEAF_REP, LEAF_INFO) else 0
    return min(steps, cap) if cap else steps


def tail_cover(job, registers):
    """Labels of what a tail-mode job reaches in its leaf schedule."""
    if not job.tail_en:
        return set()
    construction, schedule = tail_schedule(job, registers)
    tail = registers.tail[job.tail_idx]
    n = len(construction.kinds)
    boundary = n - tail.t
    labels = {"link %s" % ("UL" if job.link else "DL")}
    if boundary <= 0:
        labels.add("every leaf in tail mode")
    for leaf in schedule:
        last = leaf.first + leaf.size - 1
        if leaf.tail:
            labels.add("tail %s" % LEAF_NAMES[leaf.kind])
        elif leaf.first < boundary <= last:
            labels.add("leaf across N - T")
        elif leaf.first >= boundary:
            labels.add("S leaf inside the tail")
            if fork_count(leaf, 8, leaf.fork_cap) < fork_count(leaf, 8):
                labels.add("capped %s %d" % (LEAF_NAMES[leaf.kind], leaf.size))
    if isinstance(tail, TailSlots):
        for index, valid in tail.slots:
            holder = [leaf for leaf in schedule if leaf.first <= index < leaf.first + leaf.size]
            if not valid and holder and holder[0].tail:
                labels.add("unused S slot inside the tail")
    return labels


def reached_cover(case):
    reached = set()
    for job in case.jobs:
        reached |= tail_cover(job, case.registers)
    return reached


def require_cover(case, wanted):
    reached = reached_cover(case)
    missing = sorted(set(wanted) - reached)
    if missing:
        raise RuntimeError("%s misses %s" % (case.name, ", ".join(missing)))
    case.notes.append("reaches: " + ", ".join(sorted(reached)))


def entry_text(tail):
    """T, FORKS and S of an entry, unused slots in brackets."""
    if isinstance(tail, TailSlots):
        slots = [str(index) if valid else "[%d]" % index for index, valid in tail.slots]
    else:
        slots = [str(index) for index in tail.s]
    text = "T=%d" % tail.t
    if tail.forks:
        text += " FORKS=%d" % tail.forks
    return text + " S=%s" % (",".join(slots) or "none")


def tail_note(job, registers, snr=None):
    tail = registers.tail[job.tail_idx]
    text = "%s A=%d E=%d N=%d" % ("UL" if job.link else "DL", job.a, job.e,
                                  code_params(job.link, job.a, job.e).n)
    if snr is not None:
        text += " Es/N0 %.1f dB" % snr
    if job.tail_en:
        text += ", tail entry %d %s" % (job.tail_idx, entry_text(tail))
    return text


def random_tail_entry(rng, n):
    """T mostly within the last quarter, S indices in and around the tail, FORKS mostly 0."""
    draw = rng.random()
    if draw < 0.08:
        t = int(rng.choice([n, n + 1, 2047]))
    elif draw < 0.2:
        t = int(rng.integers(n // 4, n))
    else:
        t = int(rng.integers(0, n // 4 + 1))
    boundary = max(n - t, 0)
    slots = []
    for _ in range(int(rng.integers(0, TAIL_SLOTS + 1))):
        where = rng.random()
        if where < 0.6 and boundary < n:
            index = int(rng.integers(boundary, n))
        elif where < 0.85:
            index = int(rng.integers(max(boundary - 64, 0), min(boundary + 8, n)))
        else:
            index = int(rng.integers(0, 1024))
        slots.append((index, bool(rng.random() < 0.8)))
    while len(slots) < TAIL_SLOTS and rng.random() < 0.3:
        slots.insert(int(rng.integers(0, len(slots) + 1)), (int(rng.integers(0, 1024)), False))
    forks = int(rng.choice([0, 0, 0, 1, 2, 3, 5, 7, 15]))
    return tail_slots(t, slots, forks)


def case_tail_random(case, rng, paths):
    rntis = dl_table(case, rng, 8)
    case.registers.scale_shift = 2
    wanted = ("link DL", "link UL", "tail rate0", "tail rate1", "tail rep", "tail spc",
              "tail info", "leaf across N - T", "S leaf inside the tail",
              "unused S slot inside the tail", "every leaf in tail mode")

    # S index 496 of the DCI target sits in a Rate-1 leaf that starts inside the tail
    case.registers.tail[0] = tail_slots(64, ((500, False), (496, True)))
    job = make_job(case, rng, LINK_DL, 40, 432, rntis[0], snr=-6.0, tail_en=1, tail_idx=0)
    job.note = tail_note(job, case.registers, -6.0)
    job = make_job(case, rng, LINK_UL, 200, 1024, snr=-4.0)
    job.note = tail_note(job, case.registers, -4.0)
    case.registers.tail[1] = tail_slots(2047, ((60, False),))
    job = make_job(case, rng, LINK_UL, 19, 100, snr=0.0, tail_en=1, tail_idx=1)
    job.note = tail_note(job, case.registers, 0.0)

    # Past 26 jobs, more jobs on the entries so far until every point is reached
    entry = 2
    while len(case.jobs) < 26 or (len(case.jobs) < 60 and set(wanted) - reached_cover(case)):
        link = int(rng.integers(0, 2))
        a = int(rng.integers(12, 141 if link == LINK_DL else 360))
        k = code_params(link, a, 4096).k + (3 if link == LINK_UL and a < 20 else 0)
        e = int(rng.integers(k, 4 * k + 64))
        params = code_params(link, a, e)
        if not params.valid or params.segmented:
            continue
        snr = float(rng.uniform(-7.0, 0.0) if link == LINK_DL else rng.uniform(-5.0, 0.0))
        fields = {}
        if len(case.jobs) >= 26:
            fields = {"tail_en": 1, "tail_idx": int(rng.integers(0, entry))}
        elif rng.random() < 0.7:
            if entry < 16 and rng.random() < 0.8:
                case.registers.tail[entry] = random_tail_entry(rng, params.n)
                fields = {"tail_en": 1, "tail_idx": entry}
                entry += 1
            else:
                fields = {"tail_en": 1, "tail_idx": int(rng.integers(0, max(entry, 1)))}
        elif rng.random() < 0.3:
            # TAIL_IDX without TAIL_EN selects nothing
            fields = {"tail_idx": int(rng.integers(0, 16))}
        job = make_job(case, rng, link, a, e, rntis[int(rng.integers(0, 8))], snr=snr, **fields)
        job.note = tail_note(job, case.registers, snr)
    require_cover(case, wanted)


def case_tail_pc_uplink(case, rng, paths):
    # UCI A = 16, E = 216 has its PC bits at 215, 219 and 248 (248 weight-matched)
    case.registers.scale_shift = 2
    entries = (tail_slots(8, ()), tail_slots(37, ()), tail_slots(41, ()),
               tail_slots(41, ((248, True),)), tail_slots(64, ((219, True), (230, False))),
               tail_slots(256, ()))
    for number, entry in enumerate(entries):
        case.registers.tail[number] = entry
    construction = construct(code_params(LINK_UL, 16, 216))
    assert list(construction.pc_positions) == [215, 219, 248], construction.pc_positions

    found = 0
    for attempt in range(400):
        number = attempt % len(entries)
        snr = (-1.0, -3.0)[attempt // len(entries) % 2]
        job, payload = build_job(rng, LINK_UL, 16, 216, snr=snr, tail_en=1, tail_idx=number)
        result = decode_job(job, case.registers, paths, fast=case.fast, supported_tail=True,
                            trace=True)
        if result.status != ST_OK:
            continue
        ones = [step["leaf"].first for step in chosen_leaves(result)
                if step["leaf"].kind == LEAF_PC and step["leaf"].tail and step["u"][0] == 1]
        if ones:
            add_job(case, job, payload)
            job.note = tail_note(job, case.registers, snr) + (
                ", PC bit %s = 1 decided in tail mode" % ",".join(str(x) for x in ones))
            found += 1
            if found == 8:
                break
    if found < 8:
        raise RuntimeError("tail_pc_uplink: %d jobs with a PC bit of 1 in the tail" % found)

    # design-review row R4: a wrong payload that passes CRC6 with the PC bits in the tail
    wrong = 0
    for attempt in range(200):
        number = (0, 1, 2, 5)[attempt % 4]
        job, payload = build_job(rng, LINK_UL, 16, 216, tail_en=1, tail_idx=number)
        job.llrs = rng.integers(-31, 32, 216).astype(np.int16)
        result = decode_job(job, case.registers, paths, fast=case.fast, supported_tail=True)
        if result.status == ST_OK:
            add_job(case, job, payload)
            job.note = tail_note(job, case.registers) + (
                ", noise only, a wrong payload passes CRC6 and the PC checks")
            wrong += 1
            if wrong == 2:
                break
    if wrong == 0:
        raise RuntimeError("tail_pc_uplink: no wrong payload passes")
    make_job(case, rng, LINK_UL, 16, 216, snr=-2.0, note="UL A=16 E=216 Es/N0 -2.0 dB, no tail")
    make_job(case, rng, LINK_UL, 16, 216, snr=-2.0, tail_en=1, tail_idx=3)
    case.jobs[-1].note = tail_note(case.jobs[-1], case.registers, -2.0)
    require_cover(case, ("tail pc", "S leaf inside the tail", "every leaf in tail mode"))


def case_tail_code_set(case, rng, paths):
    """Every code of the configured code set without and then with its tail entry."""
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    levels = (0.0, -3.0, -5.0, -6.0, -1.0, -1.0, -3.0, -3.0)
    for entry, (link, a, e, t, s, forks) in enumerate(TAIL_CODE_SET):
        case.registers.tail[entry] = TailEntry(t=t, s=s, forks=forks)
        snr = levels[entry]
        job = make_job(case, rng, link, a, e, rntis[entry % 2], snr=snr)
        job.note = tail_note(job, case.registers, snr)
        twin = add_job(case, replace(job, tag=0, tail_en=1, tail_idx=entry), case.payloads[-1])
        twin.note = tail_note(twin, case.registers, snr)
    require_cover(case, ("link DL", "link UL", "S leaf inside the tail", "capped rate1 16",
                         "capped spc 16"))


def case_tail_reset(case, rng, paths):
    """Tail-mode jobs only, with long tails, eight S and a fork cap, so that a reset lands in
    a tail-mode decode whose S leaves are capped."""
    rntis = dl_table(case, rng, 1)
    case.registers.scale_shift = 2
    plan = ((LINK_UL, 200, 1024, 512, (636, 700, 752, 828, 856, 880, 944, 992), 2),
            (LINK_DL, 40, 432, 256, (380, 438, 440, 460, 472, 484, 488, 496), 1),
            (LINK_UL, 100, 576, 256, (348, 364, 376, 412, 436, 440, 464, 480), 3),
            (LINK_DL, 60, 864, 44, (468, 472, 482, 484, 488, 496, 500, 510), 1))
    for entry, (link, a, e, t, s, forks) in enumerate(plan):
        case.registers.tail[entry] = TailEntry(t=t, s=s, forks=forks)
    for number in range(8):
        link, a, e = plan[number % 4][:3]
        job = make_job(case, rng, link, a, e, rntis[0], snr=-2.0 if link else -4.0, tail_en=1,
                       tail_idx=number % 4)
        job.note = tail_note(job, case.registers)
    require_cover(case, ("capped rate1 16", "capped spc 8", "capped spc 16", "capped rate1 32"))


def tail_candidates(rng, specs):
    """Candidates of a blind descriptor, random strong LLRs where no Es/N0 is given."""
    candidates = []
    for a, e, rnti, snr in specs:
        if snr is None:
            candidates.append(noise_candidate(rng, a, e, note="A=%d E=%d, random strong LLRs" % (
                a, e)))
        else:
            candidates.append(blind_candidate(rng, a, e, rnti, snr=snr,
                                              note="A=%d E=%d Es/N0 %.1f dB" % (a, e, snr)))
    return candidates


def add_tail_blind(case, candidates, tag, **fields):
    descriptor = add_blind(case, candidates, tag=tag, **fields)
    descriptor.note = "blind descriptor"
    if descriptor.tail_en:
        tail = case.registers.tail[descriptor.tail_idx]
        descriptor.note += ", tail entry %d %s" % (descriptor.tail_idx, entry_text(tail))
    else:
        descriptor.note += " without tail mode"
    if descriptor.rnti_mask != 0xFF:
        descriptor.note += ", RNTI_MASK %02x" % descriptor.rnti_mask
    return descriptor


def tail_differs(case, tailed, plain, paths):
    """True when a candidate's entry differs with the tail entry and without it."""
    with_tail = blind_search(tailed, case.registers, paths, fast=case.fast)
    without = blind_search(plain, case.registers, paths, fast=case.fast)
    return any((one.status, one.path, one.metric) != (two.status, two.path, two.metric)
               for one, two in zip(with_tail.entries, without.entries))


def case_tail_blind(case, rng, paths):
    rntis = dl_table(case, rng, 4)
    case.registers.scale_shift = 2
    case.registers.tail[0] = TailEntry(t=24, s=(496,))
    case.registers.tail[1] = tail_slots(48, ((470, True), (505, False), (0, False), (0, False),
                                             (486, True), (489, False), (500, True), (476, True)),
                                        forks=2)
    case.registers.tail[9] = TailEntry(t=0, s=())
    case.registers.tail[12] = tail_slots(2047, ((100, False),))
    specs = [(40, 432, rntis[0], -6.0), (40, 216, rntis[1], -4.0), (60, 864, 0, None),
             (40, 108, rntis[2], -2.0), (12, 54, rntis[3], -1.0), (40, 432, rntis[1], -7.0)]
    candidates = tail_candidates(rng, specs)
    tailed = add_tail_blind(case, candidates, 100, tail_en=1, tail_idx=1)
    make_job(case, rng, LINK_DL, 40, 432, rntis[0], snr=-6.0, tail_en=1, tail_idx=0)
    case.jobs[-1].note = tail_note(case.jobs[-1], case.registers, -6.0)
    twins = [(replace(candidate, note=candidate.note.split(",")[0] + ", same LLRs"), payload)
             for candidate, payload in candidates]
    plain = add_tail_blind(case, twins, 101)
    make_job(case, rng, LINK_UL, 200, 1024, snr=-3.0, tail_en=1, tail_idx=1,
             note="UL decode job with the blind descriptor's tail entry")
    add_tail_blind(case, tail_candidates(rng, specs[:1]), 102, tail_en=1, tail_idx=9)
    add_tail_blind(case, tail_candidates(rng, [(40, 432, rntis[number], -5.0)
                                               for number in range(3)]),
                   103, tail_en=1, tail_idx=12)
    add_tail_blind(case, tail_candidates(rng, specs[3:]), 104, tail_en=1, tail_idx=0,
                   rnti_mask=0x0C)
    if not tail_differs(case, tailed, plain, paths):
        raise RuntimeError("tail_blind: tail mode changes no candidate's result")

    # S only in S45 and S67, the same candidates with FORKS 1 and uncapped
    slots = ((0, False),) * 4 + ((461, True), (0, False), (490, True), (500, True))
    case.registers.tail[3] = tail_slots(64, slots, forks=1)
    case.registers.tail[4] = tail_slots(64, slots)
    found, kept = 0, []

    def draw(attempt):
        return blind_candidate(rng, 40, 432, rntis[attempt % 4], snr=-7.0,
                               note="A=40 E=432 Es/N0 -7.0 dB")

    def judge(candidates):
        probes = [Job(link=LINK_DL, a=40, e=432, tail_en=1, llrs=candidate.llrs)
                  for candidate, _ in candidates]
        capped, uncapped = (decode_jobs([replace(probe, tail_idx=index) for probe in probes],
                                        case.registers, paths, fast=case.fast)
                            for index in (3, 4))
        return [result_key(one) != result_key(two) for one, two in zip(capped, uncapped)]

    def take(candidate, differs):
        nonlocal found
        if differs and found < 3:
            candidate[0].note += ", FORKS 1 changes the entry"
            kept.append(candidate)
            found += 1
        elif not differs and len(kept) - found < 2:
            kept.append(candidate)
        return found == 3 and len(kept) == 5

    search_draws(rng, 300, draw, judge, take)
    if found == 0:
        raise RuntimeError("tail_blind: FORKS 1 changes no candidate")
    add_tail_blind(case, kept, 105, tail_en=1, tail_idx=3)
    add_tail_blind(case, [(replace(candidate, note=candidate.note.split(",")[0] + ", same LLRs"),
                           payload) for candidate, payload in kept], 106, tail_en=1, tail_idx=4)
    case.notes.append("descriptors 105 and 106 hold the same %d candidates, %d of which FORKS 1 "
                      "changes" % (len(kept), found))
    require_cover(case, ("capped rate1 16", "capped spc 8", "capped spc 4"))


def result_key(result):
    """Status, path, metric and payload of a record."""
    payload = payload_hex(result.payload) if result.status == ST_OK else "-"
    return (result.status, result.path, result.metric, payload)


def with_entry(registers, index, tail):
    trial = replace(registers, tail=list(registers.tail))
    trial.tail[index] = tail
    return trial


def entry_outcome(case, job, tail, paths):
    """Record of a tail-mode job decoded with another entry in its place."""
    return result_key(decode_job(job, with_entry(case.registers, job.tail_idx, tail), paths,
                                 fast=case.fast))


def entry_outcomes(case, jobs, entries, paths):
    """Records of tail-mode jobs, each decoded with entries[index] in place of its entry."""
    registers = replace(case.registers, tail=list(case.registers.tail))
    for index, tail in entries.items():
        registers.tail[index] = tail
    return [result_key(result) for result in decode_jobs(jobs, registers, paths, fast=case.fast)]


def swap_word(base, other, word):
    """Entry base with one of its five registers taken from entry other."""
    def slots_of(tail):
        slots = list(tail.slots) if isinstance(tail, TailSlots) else [(i, True) for i in tail.s]
        return slots + [(0, False)] * (TAIL_SLOTS - len(slots))
    slots = slots_of(base)
    t, forks = base.t, base.forks
    if word == 0:
        t, forks = other.t, other.forks
    else:
        slots[2 * word - 2:2 * word] = slots_of(other)[2 * word - 2:2 * word]
    return tail_slots(t, slots, forks)


# The old entry matters at its own T and at the new one, and so do the new entry's S, so that
# a copy that mixes the two shows in some record
REWRITE_ENTRY = 5
REWRITE_OLD = tail_slots(64, ((496, True), (461, True), (465, True), (0, False), (0, False),
                              (470, True), (473, False), (485, True)))
REWRITE_NEW = tail_slots(100, ((441, True), (476, True), (490, True), (485, False), (462, True),
                               (466, True), (500, True), (470, True)), forks=2)
REWRITE_OTHER = 6
REWRITE_GROUPS = ("before", "other", "after")
REWRITE_SNR = -8.0


def rewrite_case(case, rng, paths, tail):
    """One UL job without tail mode keeps the decoder busy. Four DL jobs on entry 5 are
    posted before the rewrite and passed by CONS, three on entry 6 are posted before it
    and may not yet be passed, and four on entry 5 are posted after it."""
    rntis = dl_table(case, rng, 1)
    case.registers.scale_shift = 2
    case.registers.tail[REWRITE_OTHER] = tail_slots(32, ((496, True), (0, False), (486, True)),
                                                    forks=1)
    make_job(case, rng, LINK_UL, 200, 1024, snr=-3.0, note="UL A=200 E=1024, no tail")
    groups = {group: [] for group in REWRITE_GROUPS}
    seen = {group: set() for group in ("before", "after")}
    for attempt in range(600):
        if len(groups["before"]) == 4 and len(groups["after"]) == 4:
            break
        group = "before" if len(groups["before"]) < 4 and (
            attempt % 2 == 0 or len(groups["after"]) == 4) else "after"
        job, payload = build_job(rng, LINK_DL, 40, 432, rntis[0], snr=REWRITE_SNR, tail_en=1,
                                 tail_idx=REWRITE_ENTRY)
        own, other = (REWRITE_OLD, REWRITE_NEW) if group == "before" else (REWRITE_NEW, REWRITE_OLD)
        expected = entry_outcome(case, job, own, paths)
        if expected == entry_outcome(case, job, other, paths):
            continue
        mixed = {word for word in range(5)
                 if entry_outcome(case, job, swap_word(own, other, word), paths) != expected}
        # the last job of a group must add a register not yet told apart
        if len(groups[group]) == 3 and mixed <= seen[group] and len(seen[group]) < 5:
            continue
        seen[group] |= mixed
        groups[group].append((job, payload))
    for group in ("before", "after"):
        if len(groups[group]) < 4 or len(seen[group]) < 5:
            raise RuntimeError("tail_rewrite: %d jobs %s the rewrite tell the entries apart, "
                               "and %d registers" % (len(groups[group]), group, len(seen[group])))
    for _ in range(3):
        groups["other"].append(build_job(rng, LINK_DL, 40, 432, rntis[0], snr=REWRITE_SNR,
                                         tail_en=1, tail_idx=REWRITE_OTHER))
    for group in REWRITE_GROUPS:
        for job, payload in groups[group]:
            add_job(case, job, payload)
            job.note = "DL A=40 E=432 Es/N0 %.1f dB, tail entry %d, posted %s" % (
                REWRITE_SNR, job.tail_idx,
                "before the rewrite" if group != "after" else "after the rewrite")
    case.registers.tail[REWRITE_ENTRY] = tail
    case.notes.append("tail entry %d %s, the other file of the pair has %s" % (
        REWRITE_ENTRY, entry_text(tail),
        entry_text(REWRITE_NEW if tail is REWRITE_OLD else REWRITE_OLD)))
    case.notes.append("registers told apart from a mixed copy: %s before the rewrite, %s after" % (
        ",".join(str(word) for word in sorted(seen["before"])),
        ",".join(str(word) for word in sorted(seen["after"]))))
    case.notes.append("the first %d jobs are posted before the rewrite" % (
        1 + len(groups["before"]) + len(groups["other"])))


def case_tail_rewrite(case, rng, paths):
    rewrite_case(case, rng, paths, REWRITE_OLD)


def case_tail_rewrite_new(case, rng, paths):
    rewrite_case(case, rng, paths, REWRITE_NEW)


# S TABLES, FORK CAPS, SEGMENTED JOBS

# Eight S positions in distinct leaves of the tail, each table as (index, valid) per slot. The
# 8-entry tables hold an S below N - T, one on a frozen bit of a Rate-0 leaf in the tail and,
# where N allows, one of N or more.
S_TABLE_PLAN = (
    ((LINK_DL, 60, 864), 96, -10.0, (
        ((426, 0), (430, 0), (437, 0), (444, 0), (462, 0), (475, 0), (490, 0), (500, 0)),
        ((426, 0), (430, 0), (437, 0), (444, 0), (462, 0), (475, 0), (490, 0), (500, 1)),
        ((426, 0), (430, 0), (437, 0), (444, 0), (462, 1), (475, 1), (490, 1), (500, 1)),
        ((426, 1), (430, 0), (437, 1), (444, 0), (462, 1), (475, 1), (490, 0), (500, 1)),
        ((430, 1), (300, 1), (418, 1), (444, 1), (700, 1), (475, 1), (490, 1), (500, 1)))),
    ((LINK_UL, 100, 576), 96, -7.0, (
        ((420, 0), (429, 0), (435, 0), (438, 0), (445, 0), (459, 0), (470, 0), (495, 0)),
        ((420, 0), (429, 0), (435, 0), (438, 0), (445, 0), (459, 0), (470, 0), (495, 1)),
        ((420, 0), (429, 0), (435, 0), (438, 0), (445, 1), (459, 1), (470, 1), (495, 1)),
        ((420, 1), (429, 0), (435, 1), (438, 0), (445, 1), (459, 1), (470, 0), (495, 1)),
        ((420, 1), (429, 1), (433, 1), (445, 1), (200, 1), (600, 1), (470, 1), (495, 1)))),
    ((LINK_UL, 200, 1024), 128, -6.0, (
        ((906, 0), (910, 1), (925, 0), (940, 1), (950, 1), (963, 0), (980, 1), (1000, 1)),
        ((906, 1), (898, 1), (925, 1), (940, 1), (500, 1), (963, 1), (980, 1), (1000, 1)))),
    ((LINK_DL, 40, 216), 48, -6.0, (
        ((210, 0), (0, 0), (213, 1), (0, 0), (218, 1), (300, 1), (235, 1), (245, 1)),)),
    ((LINK_DL, 40, 108), 40, -3.0, (
        ((98, 0), (0, 0), (0, 0), (0, 0), (0, 0), (0, 0), (105, 1), (0, 0)),)),
)


def slot_matters(kinds, tail, slot):
    """True when turning the valid bit of one slot over changes the leaf schedule."""
    index, valid = tail.slots[slot]
    others = tuple(i for k, (i, v) in enumerate(tail.slots) if v and k != slot)
    return (build_schedule(kinds, tail_t=tail.t, tail_s=others)
            != build_schedule(kinds, tail_t=tail.t, tail_s=others + (index,)))


def search_frames(case, rng, code, rnti, snr, entries, paths, attempts, take):
    """Draws up to attempts frames of a code and hands each to take, with whether its record
    differs between the entries, until take returns True."""
    def draw(attempt):
        return build_job(rng, *code, rnti=rnti, snr=snr, tail_en=1, tail_idx=entries[0])

    def judge(frames):
        records = [set() for _ in frames]
        for entry in entries:
            results = decode_jobs([replace(job, tail_idx=entry) for job, _ in frames],
                                  case.registers, paths, fast=case.fast)
            for record, result in zip(records, results):
                record.add(result_key(result))
        return [len(record) > 1 for record in records]

    search_draws(rng, attempts, draw, judge, lambda frame, differs: take(*frame, differs))


def pick_frames(case, rng, code, rnti, snr, count, entries, paths, attempts=60):
    """Frames of a code whose records differ between some of the entries, topped up with
    frames whose records do not."""
    differing, alike = [], []

    def take(job, payload, differs):
        (differing if differs else alike).append((job, payload))
        return len(differing) >= count - 1 and len(differing) + len(alike) >= count

    search_frames(case, rng, code, rnti, snr, entries, paths, attempts, take)
    frames = differing[:count]
    return frames + alike[:count - len(frames)], min(len(differing), count)


def case_tail_s_tables(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    entry = 0
    counts = {LINK_DL: set(), LINK_UL: set()}
    slot_used = [False] * TAIL_SLOTS
    slot_unused = [False] * TAIL_SLOTS
    frozen_slots = {}
    for code, t, snr, tables in S_TABLE_PLAN:
        link = code[0]
        construction = construct(code_params(*code))
        kinds, n = construction.kinds, len(construction.kinds)
        entries = []
        for table in tables:
            tail = tail_slots(t, table)
            case.registers.tail[entry] = tail
            entries.append(entry)
            counts[link].add(len(tail.s))
            for slot in range(TAIL_SLOTS):
                if slot_matters(kinds, tail, slot):
                    (slot_used if tail.slots[slot][1] else slot_unused)[slot] = True
            if len(tail.s) == TAIL_SLOTS:
                schedule = build_schedule(kinds, tail_t=t, tail_s=tail.s)
                frozen = [index for index in tail.s if n - t <= index < n
                          and any(leaf.kind == LEAF_RATE0 and not leaf.tail
                                  and leaf.first <= index < leaf.first + leaf.size
                                  for leaf in schedule)]
                below = [index for index in tail.s if index < n - t]
                beyond = [index for index in tail.s if index >= n]
                assert len(frozen) == 1 and below and (beyond or n == 1024), (code, tail)
                frozen_slots[entry] = tail.s.index(frozen[0])
            entry += 1
        rnti = rntis[0] if link == LINK_DL else 0
        frames, differing = pick_frames(case, rng, code, rnti, snr, 3, entries, paths)
        if len(entries) > 1 and differing == 0:
            raise RuntimeError("tail_s_tables: no frame of %s tells its S tables apart" % (code,))
        for job, payload in frames:
            for index in entries:
                twin = add_job(case, replace(job, tag=0, tail_idx=index), payload)
                twin.note = tail_note(twin, case.registers, snr)
        case.notes.append("%s A=%d E=%d: %d of %d frames give different records across entries %s"
                          % ("UL" if link else "DL", code[1], code[2], differing, len(frames),
                             ",".join(str(index) for index in entries)))

    for link in (LINK_DL, LINK_UL):
        missing = {0, 1, 4, 5, 8} - counts[link]
        if missing:
            raise RuntimeError("tail_s_tables: no %s table of %s valid S" % (
                "UL" if link else "DL", ",".join(str(count) for count in sorted(missing))))
    if not all(slot_used) or not all(slot_unused):
        raise RuntimeError("tail_s_tables: a slot never matters when valid (%s) or unused (%s)" % (
            slot_used, slot_unused))

    # records that the S table or the S on a frozen bit changes
    tails = case.registers.tail
    bare = {job.tail_idx: tail_slots(tails[job.tail_idx].t, ()) for job in case.jobs}
    own = entry_outcomes(case, case.jobs, {}, paths)
    changed = sum(one != two for one, two in zip(own, entry_outcomes(case, case.jobs, bare, paths)))
    thawed = {}
    for index, frozen in frozen_slots.items():
        slots = tails[index].slots
        thawed[index] = tail_slots(tails[index].t, [(s, valid and slot != frozen)
                                                    for slot, (s, valid) in enumerate(slots)])
    numbers = [number for number, job in enumerate(case.jobs) if job.tail_idx in frozen_slots]
    records = entry_outcomes(case, [case.jobs[number] for number in numbers], thawed, paths)
    frozen_changed = sum(own[number] != record for number, record in zip(numbers, records))
    case.notes.append("%d of %d jobs give another record without their S, %d of the jobs on the "
                      "8-S tables without their S on a frozen bit" % (
                          changed, len(case.jobs), frozen_changed))
    if changed == 0:
        raise RuntimeError("tail_s_tables: S changes no record")
    require_cover(case, ("link DL", "link UL", "S leaf inside the tail", "tail rate0"))


FORKS_VALUES = (0, 1, 2, 3, 7, 15)

# Codes whose S leaves in the tail are Rate-1 leaves of 2 to 64 bits and SPC leaves of 4 to 64
FORK_PLAN = (
    ((LINK_UL, 300, 900), 200, (826, 845, 851, 870, 905, 915, 930, 1000), -4.5),
    ((LINK_DL, 140, 432), 96, (421, 426, 440, 453, 460, 470, 490), -4.0),
)


def pick_capped_frames(case, rng, code, rnti, snr, entries, paths, wanted, plain, attempts):
    """Frames of a code for which some FORKS value changes the record, and plain frames."""
    differing, alike = [], []

    def take(job, payload, differs):
        if differs and len(differing) < wanted:
            differing.append((job, payload))
        elif not differs and len(alike) < plain:
            alike.append((job, payload))
        return len(differing) >= wanted and len(alike) >= plain

    search_frames(case, rng, code, rnti, snr, entries, paths, attempts, take)
    return differing, alike


def case_tail_forks(case, rng, paths):
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    entry = 0
    capped_jobs = []
    for code, t, s, snr in FORK_PLAN:
        entries = []
        for forks in FORKS_VALUES:
            case.registers.tail[entry] = TailEntry(t=t, s=s, forks=forks)
            entries.append(entry)
            entry += 1
        uncapped, capped = entries[0], entries[1:4]
        differing, alike = pick_capped_frames(case, rng, code, rntis[0], snr,
                                              [uncapped] + capped, paths, 3, 1, 400)
        if not differing:
            raise RuntimeError("tail_forks: no frame of %s changes with FORKS" % (code,))
        for job, payload in differing + alike:
            for index in entries:
                twin = add_job(case, replace(job, tag=0, tail_idx=index), payload)
                twin.note = tail_note(twin, case.registers, snr)

    # single entries: SPC of 64, T = 0, DL target, T of 2,047
    case.registers.tail[12] = TailEntry(t=80, s=(433, 450), forks=2)
    case.registers.tail[13] = TailEntry(t=0, s=(433, 450, 470), forks=3)
    case.registers.tail[14] = TailEntry(t=24, s=(496,), forks=1)
    case.registers.tail[15] = TailEntry(t=2047, s=(217, 227, 229, 241), forks=1)
    for code, index, snr, count in (((LINK_UL, 200, 500), 12, -3.5, 2),
                                    ((LINK_DL, 40, 432), 14, -6.5, 2),
                                    ((LINK_UL, 64, 256), 15, 1.0, 2)):
        for _ in range(count):
            job = make_job(case, rng, *code, rnti=rntis[1], snr=snr, tail_en=1, tail_idx=index)
            job.note = tail_note(job, case.registers, snr)
    for code, snr in (((LINK_UL, 200, 500), -3.5), ((LINK_DL, 140, 432), -4.0)):
        job = make_job(case, rng, *code, rnti=rntis[1], snr=snr, tail_en=1, tail_idx=13)
        job.note = tail_note(job, case.registers, snr) + ", T = 0 with FORKS set"
        plain = add_job(case, replace(job, tag=0, tail_en=0, tail_idx=0), case.payloads[-1])
        plain.note = tail_note(plain, case.registers, snr) + ", the same frame without tail mode"
        if entry_outcome(case, job, case.registers.tail[13], paths) != result_key(
                decode_job(plain, case.registers, paths, fast=case.fast)):
            raise RuntimeError("tail_forks: T = 0 with FORKS changes a record in the model")

    # what the caps change
    tailed = [job for job in case.jobs if job.tail_en]
    uncapped = {job.tail_idx: replace(case.registers.tail[job.tail_idx], forks=0) for job in tailed}
    for job, own, loose in zip(tailed, entry_outcomes(case, tailed, {}, paths),
                               entry_outcomes(case, tailed, uncapped, paths)):
        tail = case.registers.tail[job.tail_idx]
        if tail.forks >= paths - 1 and own != loose:
            raise RuntimeError("tail_forks: FORKS %d changes a record in the model" % tail.forks)
        if own != loose:
            capped_jobs.append(job)
            job.note += ", the cap changes the record"
    kinds = sorted(set(" ".join(label.split()[1:]) for label in reached_cover(case)
                       if label.startswith("capped")))
    case.notes.append("%d of %d tail-mode jobs give another record without the cap" % (
        len(capped_jobs), sum(job.tail_en for job in case.jobs)))
    case.notes.append("capped leaves: " + ", ".join(kinds))
    if len(capped_jobs) < 3:
        raise RuntimeError("tail_forks: the cap changes only %d records" % len(capped_jobs))
    require_cover(case, ["capped rate1 %d" % size for size in (2, 4, 8, 16, 32, 64)]
                  + ["capped spc %d" % size for size in (4, 8, 16, 32, 64)])


def block_outcomes(case, jobs, tail, paths):
    """Per-block decodes of segmented jobs of one code with the given entry, or None for no
    tail mode."""
    params = code_params(jobs[0].link, jobs[0].a, jobs[0].e)
    channels = [scale_llrs(job.llrs, case.registers.scale_factor, case.registers.scale_shift)
                for job in jobs]
    return params, decode_frames(params, channels, paths, None, fast=case.fast, tail=tail)


def joined_key(params, blocks):
    if any(block["choice"] < 0 for block in blocks):
        return (ST_CRC_FAIL, 0, 0, "-")
    choice = blocks[-1]["choice"]
    payload = np.concatenate([block["payload"][block["choice"]] for block in blocks])
    return (ST_OK, choice, int(blocks[-1]["metric"][choice]),
            payload_hex(payload[params.filler:].astype(np.uint8)))


# Block codes of N = 512 (A = 361 and 400) and N = 1,024 (A = 1,013)
SEGMENT_PLAN = (
    ((LINK_UL, 400, 1100), 0, -3.0), ((LINK_UL, 361, 1089), 0, -3.0),
    ((LINK_UL, 1013, 2048), 1, -2.0))


def case_tail_segmented(case, rng, paths):
    case.registers.scale_shift = 2
    case.registers.tail[0] = TailEntry(t=96, s=(425, 433, 450, 470, 482), forks=2)
    case.registers.tail[1] = tail_slots(150, ((880, True), (900, False), (920, True), (940, True),
                                              (500, True), (980, True), (0, False), (1000, True)),
                                        forks=1)
    counts = {"block 0 fails": 0, "block 1 fails": 0, "both pass": 0}
    shown = {"block 0": 0, "block 1": 0}
    for number, (code, index, snr) in enumerate(SEGMENT_PLAN):
        tail = case.registers.tail[index]
        kept = {"block 0 fails": 0, "block 1 fails": 0, "both pass": 0}

        def draw(attempt):
            return build_job(rng, *code, snr=snr, tail_en=1, tail_idx=index)

        def judge(frames):
            return block_outcomes(case, [job for job, _ in frames], tail, paths)[1]

        def take(frame, tailed):
            job, payload = frame
            passed = [block["choice"] >= 0 for block in tailed]
            kind = ("both pass" if all(passed) else "block 0 fails" if not passed[0]
                    else "block 1 fails" if passed == [True, False] else None)
            skip = kind is None or (kept[kind] and sum(kept.values()) >= 4) or kept[kind] >= 2
            if not skip:
                params, (plain,) = block_outcomes(case, [job], None, paths)
                full = joined_key(params, tailed)
                for block in (0, 1):
                    mixed = [tailed[k] if k == block else plain[k] for k in (0, 1)]
                    if joined_key(params, mixed) != full:
                        shown["block %d" % (1 - block)] += 1
                add_job(case, job, payload)
                job.note = tail_note(job, case.registers, snr) + ", " + kind
                kept[kind] += 1
                counts[kind] += 1
            return all(kept.values()) and sum(kept.values()) >= 4

        search_draws(rng, 120, draw, judge, take)

        # flipped LLRs fail a block whatever the noise
        job = make_job(case, rng, *code, snr=snr + 3.0, tail_en=1, tail_idx=index)
        flip_block(job, number % 2)
        job.note = tail_note(job, case.registers, snr + 3.0) + ", block %d inverted" % (number % 2)
        half_a, half_e = -(-code[1] // 2), code[2] // 2
        assert block_code(*code) == block_code(LINK_UL, half_a, half_e)
        job = make_job(case, rng, LINK_UL, half_a, half_e, snr=snr + 3.0, tail_en=1,
                       tail_idx=index)
        job.note = tail_note(job, case.registers, snr + 3.0) + (
            ", one block of the code of A=%d E=%d" % (code[1], code[2]))
    assert_segmented(case, lambda job: "one block" not in job.note)
    results = decode_jobs(case.jobs, case.registers, paths, fast=case.fast)
    failed = sum(result.status == ST_CRC_FAIL for result in results)
    case.notes.append("noisy jobs: %s" % ", ".join("%d %s" % (count, kind)
                                                   for kind, count in counts.items()))
    case.notes.append("records that change when tail mode is left out of block 0: %d, of "
                      "block 1: %d" % (shown["block 0"], shown["block 1"]))
    if failed < 2 or not counts["both pass"] or not (counts["block 0 fails"]
                                                     and counts["block 1 fails"]):
        raise RuntimeError("tail_segmented: %s, %d failing jobs" % (counts, failed))
    if not shown["block 1"]:
        raise RuntimeError("tail_segmented: no record shows tail mode in block 1")


TAIL_CASES = {
    "tail_random": case_tail_random,
    "tail_pc_uplink": case_tail_pc_uplink,
    "tail_code_set": case_tail_code_set,
    "tail_reset": case_tail_reset,
    "tail_blind": case_tail_blind,
    "tail_rewrite": case_tail_rewrite,
    "tail_rewrite_new": case_tail_rewrite_new,
}

TAIL_TABLE_CASES = {
    "tail_s_tables": case_tail_s_tables,
    "tail_forks": case_tail_forks,
    "tail_segmented": case_tail_segmented,
}


# RING CLEARS AND REGISTER REWRITES WITH JOBS IN FLIGHT

def case_ring_move(case, rng, paths):
    """Jobs on all three request rings. The test moves one ring after its first jobs and
    posts the others on the new ring, while the other two rings run."""
    rntis = dl_table(case, rng, 2)
    codes = ((LINK_DL, 40, 432), (LINK_UL, 16, 216), (LINK_DL, 12, 54), (LINK_UL, 64, 256))
    for number in range(10):
        link, a, e = codes[number % len(codes)]
        make_job(case, rng, link, a, e, rntis[number % 2],
                 note="%s A=%d E=%d" % ("UL" if link else "DL", a, e))
    for number in range(7):
        count = 1 + number % 3
        add_blind(case, [blind_candidate(rng, 40, 216, rntis[(number + k) % 2]) for k in range(count)],
                  note="%d candidates of A=40 E=216" % count)
    for number in range(10):
        link, a, e = codes[(number + 1) % len(codes)]
        make_encode(case, rng, link, a, e, rntis[number % 2])


SCALE_OLD = (1, 1)   # FACTOR and SHIFT: x / 2
SCALE_NEW = (3, 2)   # 3x / 4
SCALE_BEFORE = 10    # decode jobs posted before the rewrites, two of them with SCALE_OVR
SCALE_AFTER = 4
SCALE_CODES = ((40, 432), (60, 864), (140, 432))


def scaled_outcome(case, job, channel, paths):
    """Record of a job whose scaled LLRs are given."""
    plain = replace(job, llrs=np.asarray(channel, dtype=np.int16), scale_ovr=1, factor=1, shift=0)
    return result_key(decode_job(plain, case.registers, paths, fast=case.fast))


def masked_rnti_job(case, rng, a, e):
    """A DCI sent with RNTI entry 0 and decoded with entry 1 alone, which differs in one bit.
    The LLRs are strong, and weak toward the sent codeword where the two codewords differ, so
    the path that passes carries the weak LLRs in its metric."""
    payload = random_payload(rng, a)
    sent, _, _ = encode(LINK_DL, a, e, payload, case.registers.rnti[0][0])
    other, _, _ = encode(LINK_DL, a, e, payload, case.registers.rnti[1][0])
    raw = codeword_llrs(sent, 100)
    differ = sent != other
    magnitude = rng.integers(1, 6, int(differ.sum()))
    raw[differ] = np.where(sent[differ] == 1, -magnitude, magnitude)
    return Job(link=LINK_DL, a=a, e=e, llrs=raw, rnti_mask=0x02), payload


def scale_case(case, rng, paths, scale):
    """A job takes LLR_SCALE when CONS moves past its descriptor. Every job on LLR_SCALE is picked so that
    the two values give different metrics, and so that LLRs scaled half with one value and
    half with the other give a third record."""
    base = int(rng.integers(1, 0x7FFF))
    program_rnti(case, 0, base)
    program_rnti(case, 1, base ^ 0x8000)
    wanted = SCALE_BEFORE + SCALE_AFTER - 2
    picked = []
    for attempt in range(200):
        if len(picked) == wanted:
            break
        a, e = SCALE_CODES[len(picked) % len(SCALE_CODES)]
        job, payload = masked_rnti_job(case, rng, a, e)
        old = scale_llrs(job.llrs, *SCALE_OLD)
        new = scale_llrs(job.llrs, *SCALE_NEW)
        outcomes = {scaled_outcome(case, job, old, paths), scaled_outcome(case, job, new, paths)}
        if len(outcomes) < 2 or any(outcome[0] != ST_OK for outcome in outcomes):
            continue
        half = e // 2
        mixes = {scaled_outcome(case, job, np.concatenate((old[:half], new[half:])), paths),
                 scaled_outcome(case, job, np.concatenate((new[:half], old[half:])), paths)}
        if mixes & outcomes:
            continue
        metrics = sorted(outcome[2] for outcome in outcomes)
        job.note = "DL A=%d E=%d, RNTI entry 0 sent, entry 1 selected, metric %d or %d" % (
            a, e, metrics[0], metrics[1])
        picked.append((job, payload))
    if len(picked) < wanted:
        raise RuntimeError("scale_rewrite: %d jobs tell the two values and their mix apart" % len(picked))

    overrides = []
    for _ in range(2):
        job, payload = build_job(rng, LINK_DL, 40, 432, base, snr=-6.5, step=8, scale_ovr=1,
                                 factor=5, shift=3)
        job.note = "DL A=40 E=432 on AWGN, SCALE_OVR 5/8"
        overrides.append((job, payload))
    before = picked[:SCALE_BEFORE - 2]
    ordered = before[:3] + overrides[:1] + before[3:6] + overrides[1:] + before[6:]
    for number, (job, payload) in enumerate(ordered + picked[SCALE_BEFORE - 2:]):
        add_job(case, job, payload)
        job.note += ", posted before the rewrites" if number < SCALE_BEFORE else \
            ", posted after the queue drained"
    case.registers.scale_factor, case.registers.scale_shift = scale
    other = SCALE_NEW if scale == SCALE_OLD else SCALE_OLD
    case.notes.append("LLR_SCALE factor %d shift %d, the other file of the pair has factor %d "
                      "shift %d" % (scale + other))
    case.notes.append("the first %d jobs are posted before the rewrites" % SCALE_BEFORE)


def case_scale_rewrite(case, rng, paths):
    scale_case(case, rng, paths, SCALE_OLD)


def case_scale_rewrite_new(case, rng, paths):
    scale_case(case, rng, paths, SCALE_NEW)


def case_cpl_clear(case, rng, paths):
    """Records of every ring around the one that halts the completion ring."""
    rntis = dl_table(case, rng, 2)
    for number in range(4):
        link, a, e = ((LINK_DL, 40, 432), (LINK_UL, 16, 216))[number % 2]
        make_job(case, rng, link, a, e, rntis[number % 2], note="A=%d E=%d" % (a, e))
        if number % 2:
            make_encode(case, rng, LINK_DL, 40, 216, rntis[1])
            add_blind(case, [blind_candidate(rng, 40, 216, rntis[k % 2]) for k in range(2)],
                      note="two candidates of A=40 E=216")
    for number in range(5):
        link, a, e = ((LINK_UL, 64, 256), (LINK_DL, 12, 54), (LINK_UL, 200, 1024))[number % 3]
        make_job(case, rng, link, a, e, rntis[number % 2], note="A=%d E=%d" % (a, e))
    make_encode(case, rng, LINK_UL, 64, 256)


def case_pause_payloads(case, rng, paths):
    """Uplink jobs with payloads of 5 to 14 beats, and a short downlink one."""
    plan = ((1706, 3600), (1000, 1060), (700, 1000), (1200, 2400), (1706, 3500), (900, 1024),
            (600, 800), (1400, 3000), (1100, 2300), (1650, 3400), (1300, 2700), (800, 950),
            (1706, 3300), (500, 700), (1250, 2600))
    for a, e in plan:
        make_job(case, rng, LINK_UL, a, e, note="UL A=%d E=%d, %s" % (
            a, e, "segmented" if code_params(LINK_UL, a, e).segmented else "one block"))
    make_job(case, rng, LINK_DL, 140, 432, dl_table(case, rng, 1)[0], note="DL A=140 E=432")


RING_CASES = {
    "ring_move": case_ring_move,
    "scale_rewrite": case_scale_rewrite,
    "scale_rewrite_new": case_scale_rewrite_new,
    "cpl_clear": case_cpl_clear,
    "pause_payloads": case_pause_payloads,
}


# MIXED-TRAFFIC CASES

# RNTI entries 4 to 7 stay disabled and tail entries 4 to 15 stay empty, so that a test may
# rewrite them while the jobs run
MIXED_RNTI_ENTRIES = 4
MIXED_TAIL_ENTRIES = 4
MIXED_CPL_FAULTS = 2


def mixed_code(rng, link, segmented=False):
    """A valid code of the link, split in two blocks when segmented is set."""
    while True:
        if segmented:
            a = int(rng.integers(360, 1200))
            e = int(rng.integers(1088, 2600))
        else:
            a = int(rng.integers(12, (141 if link == LINK_DL else 400)))
            k = code_params(link, a, 8192).k + (3 if link == LINK_UL and a < 20 else 0)
            e = int(rng.integers(k, min(8192, 4 * k + 200) + 1))
        params = code_params(link, a, e)
        if params.valid and params.segmented == segmented:
            return a, e


class Deck:
    """Kinds drawn in a shuffled order, every kind once before any repeats."""

    def __init__(self, rng, kinds):
        self.rng = rng
        self.kinds = list(kinds)
        self.left = []
        self.drawn = set()

    def draw(self):
        if not self.left:
            self.left = [self.kinds[i] for i in self.rng.permutation(len(self.kinds))]
        kind = self.left.pop()
        self.drawn.add(kind)
        return kind

    def unseen(self):
        return [kind for kind in self.kinds if kind not in self.drawn]


class MixedStream:
    """Stream tags in decode-ring order, and which stream jobs may carry a frame fault."""

    def __init__(self, rng):
        self.tag = int(rng.integers(200, 256))

    def next(self):
        tag = self.tag % 256
        self.tag += 1
        return tag


def mixed_decode(case, rng, rntis, stream, link, segmented=False, source_stream=False, tail=True):
    a, e = mixed_code(rng, link, segmented)
    fields = {}
    if source_stream:
        fields = {"src_stream": 1, "stream_tag": stream.next()}
    if link == LINK_DL and rng.random() < 0.3:
        fields["rnti_mask"] = int(rng.integers(1, 16))
    if rng.random() < 0.25 and tail:
        fields.update(tail_en=1, tail_idx=int(rng.integers(0, MIXED_TAIL_ENTRIES)))
    if rng.random() < 0.15:
        fields.update(scale_ovr=1, factor=int(rng.integers(1, 9)), shift=int(rng.integers(1, 5)))
    draw = rng.random()
    if draw < 0.4:
        snr = None
        magnitude = int(rng.integers(20, 125))
    else:
        snr = float(rng.uniform(-6.5, 0.5) if link == LINK_DL else rng.uniform(-4.5, 1.0))
        magnitude = 31
    rnti = rntis[int(rng.integers(0, MIXED_RNTI_ENTRIES))]
    job = make_job(case, rng, link, a, e, rnti, snr=snr, raw_magnitude=magnitude, **fields)
    job.note = "%s A=%d E=%d%s%s%s%s" % (
        "UL" if link else "DL", a, e, ", segmented" if segmented else "",
        ", stream tag %d" % job.stream_tag if source_stream else ", memory",
        ", Es/N0 %.1f dB" % snr if snr is not None else ", raw LLRs of %d" % magnitude,
        ", tail entry %d" % job.tail_idx if job.tail_en else "")
    return job


def mixed_blind(case, rng, rntis, faults=False):
    count = int(rng.integers(17, 41)) if rng.random() < 0.15 else int(rng.integers(1, 9))
    candidates = []
    for index in range(count):
        a = int(rng.integers(12, 141))
        e = int(rng.integers(a + 24, 4 * a + 200))
        if rng.random() < 0.3:
            candidates.append(noise_candidate(rng, a, e))
        else:
            snr = float(rng.uniform(-6.0, 1.0))
            entry = int(rng.integers(0, MIXED_RNTI_ENTRIES))
            candidates.append(blind_candidate(rng, a, e, rntis[entry], snr=snr,
                                              note="A=%d E=%d Es/N0 %.1f dB RNTI entry %d" % (
                                                  a, e, snr, entry)))
    fields = {}
    if rng.random() < 0.2:
        fields.update(tail_en=1, tail_idx=int(rng.integers(0, MIXED_TAIL_ENTRIES)))
    if rng.random() < 0.3:
        fields["rnti_mask"] = int(rng.integers(1, 16))
    notes = []
    descriptor_faults = []
    if faults:
        kind = int(rng.integers(0, 4))
        if kind == 0:
            index = int(rng.integers(0, count))
            descriptor_faults.append(("table_read", index))
            notes.append("table read error on entry %d" % index)
        elif kind == 1:
            victim = candidates[int(rng.integers(0, count))][0]
            victim.faults.append(("llr_read", int(rng.integers(0, -(-victim.e // 16)))))
            victim.note += ", LLR read error"
            notes.append("candidate LLR read error")
        elif kind == 2:
            index = int(rng.integers(0, count))
            descriptor_faults.append(("result_write", index))
            notes.append("result write error on entry %d" % index)
        else:
            victim = candidates[int(rng.integers(0, count))][0]
            victim.faults.append((str(rng.choice(["entry_reserved", "llr_misalign", "llr_high"])),))
            victim.note += ", entry out of range"
            notes.append("candidate entry out of range")
    if fields.get("tail_en"):
        notes.insert(0, "tail entry %d" % fields["tail_idx"])
    add_blind(case, candidates, faults=descriptor_faults,
              note="%d candidate%s%s" % (count, "s" if count > 1 else "",
                                         "".join(", " + note for note in notes)), **fields)


def mixed_encode(case, rng, faults=False):
    link = int(rng.integers(0, 2))
    segmented = link == LINK_UL and rng.random() < 0.25
    if segmented:
        a, e = mixed_code(rng, link, True)
    else:
        a, e = random_code(rng, link, a_max=None if link == LINK_DL else 600)
    job_faults = []
    if faults:
        job_faults = [[("llr_read", 0)], [("payload_write",)], [("in_misalign",)],
                      [("out_high",)], [("reserved",)]][int(rng.integers(0, 5))]
    rnti = int(rng.integers(0, 0x10000))
    job = make_encode(case, rng, link, a, e, rnti, faults=job_faults)
    job.note += "%s%s" % (", segmented" if code_params(link, a, e).segmented else "",
                          "".join(", " + fault[0] for fault in job_faults))
    return job


def mixed_error_decode(case, rng, rntis, deck, cpl_faults, kind=None):
    """A decode descriptor that fails its checks or meets a bus error."""
    kind = kind or deck.draw()
    if kind == "cpl_write" and cpl_faults >= MIXED_CPL_FAULTS:
        kind = "desc_read"
    link = int(rng.integers(0, 2))
    if kind == "a_range":
        a = 141 if link == LINK_DL else 1707
        job = make_job(case, rng, link, a, 1500, rntis[0])
    elif kind == "e_short":
        a = int(rng.integers(20, 120))
        k = code_params(link, a, 8192).k
        job = make_job(case, rng, link, a, int(rng.integers(1, k)), rntis[0])
    else:
        a, e = mixed_code(rng, link)
        job = make_job(case, rng, link, a, e, rntis[0])
        if kind == "llr_read":
            job.faults = [("llr_read", int(rng.integers(0, -(-e // 16))))]
        else:
            job.faults = [(kind,)]
    job.note = "%s A=%d E=%d, memory, %s" % ("UL" if link else "DL", job.a, job.e, kind)
    return job, kind == "cpl_write"


def mixed_stream_fault(case, rng, rntis, stream):
    """A stream job whose frame is wrong, followed by a clean stream job."""
    link = int(rng.integers(0, 2))
    a, e = mixed_code(rng, link)
    kind = ["stale_frame", "wrong_tag", "frame_short", "frame_long", "frame_drop",
            "no_tlast"][int(rng.integers(0, 6))]
    job = make_job(case, rng, link, a, e, rntis[0], src_stream=1, stream_tag=stream.next())
    if kind == "stale_frame":
        job.faults = [(kind, (job.stream_tag - int(rng.integers(1, 100))) % 256)]
    elif kind == "wrong_tag":
        job.faults = [(kind, (job.stream_tag + int(rng.integers(129, 255))) % 256)]
    elif kind == "frame_short":
        job.faults = [(kind, int(rng.integers(1, e)))]
    elif kind == "frame_long":
        job.faults = [(kind, int(rng.integers(1, 40)))]
    else:
        job.faults = [(kind,)]
    job.note = "%s A=%d E=%d, stream tag %d, %s" % ("UL" if link else "DL", a, e, job.stream_tag,
                                                  " ".join(str(x) for x in job.faults[0]))
    follower = mixed_decode(case, rng, rntis, stream, int(rng.integers(0, 2)),
                            source_stream=True, tail=False)
    follower.note += ", after a frame fault"


def mixed_case(case, rng, paths, count, faults=True, loops=True):
    """Decode, blind and encode descriptors in one random order: memory and stream jobs of both
    links, segmented jobs, blind searches, encode jobs, decodes of encoded codewords, tail
    entries, and descriptors that fail their checks or meet bus errors."""
    rntis = dl_table(case, rng, MIXED_RNTI_ENTRIES)
    case.registers.scale_shift = 2
    for entry, code in enumerate(((LINK_DL, 40, 432), (LINK_UL, 200, 1024))):
        t, s, forks = TAIL_TABLE[code]
        case.registers.tail[entry] = TailEntry(t=t, s=s, forks=forks)
    case.registers.tail[2] = random_tail_entry(rng, 512)
    case.registers.tail[3] = random_tail_entry(rng, 256)
    stream = MixedStream(rng)
    error_deck = Deck(rng, ("a_range", "e_short", "reserved", "out_misalign", "in_high",
                            "desc_read", "llr_read", "payload_write", "cpl_write"))
    cpl_faults = 0
    clean_stream = False
    while len(case.jobs) < count:
        draw = rng.random()
        link = int(rng.integers(0, 2))
        if draw < 0.22:
            mixed_decode(case, rng, rntis, stream, link)
        elif draw < 0.36 or not clean_stream:
            # the first stream job is clean, for the reset test
            mixed_decode(case, rng, rntis, stream, link, source_stream=True, tail=clean_stream)
            clean_stream = True
        elif draw < 0.44:
            mixed_decode(case, rng, rntis, stream, LINK_UL, segmented=True,
                         source_stream=rng.random() < 0.4)
        elif draw < 0.58:
            mixed_blind(case, rng, rntis, faults=faults and rng.random() < 0.3)
        elif draw < 0.74:
            mixed_encode(case, rng, faults=faults and rng.random() < 0.15)
        elif draw < 0.80 and loops:
            a, e = mixed_code(rng, link, segmented=link == LINK_UL and rng.random() < 0.3)
            source_stream = rng.random() < 0.5
            make_loop(case, rng, link, a, e, rntis[int(rng.integers(0, MIXED_RNTI_ENTRIES))],
                      src_stream=int(source_stream),
                      stream_tag=stream.next() if source_stream else 0)
        elif draw < 0.92 and faults:
            job, cpl = mixed_error_decode(case, rng, rntis, error_deck, cpl_faults)
            cpl_faults += cpl
        elif faults:
            mixed_stream_fault(case, rng, rntis, stream)
        else:
            mixed_decode(case, rng, rntis, stream, link, source_stream=rng.random() < 0.5)
    # every error kind at least once, placed in the first half
    for kind in error_deck.unseen() if faults else ():
        mixed_error_decode(case, rng, rntis, error_deck, 0, kind)
        where = int(rng.integers(count // 8, count // 2))
        case.jobs.insert(where, case.jobs.pop())
        case.payloads.insert(where, case.payloads.pop())
    assert {job.ring for job in case.jobs} == {0, 1, 2}, case.name
    counts = {}
    for job in case.jobs:
        kind = ("decode", "blind", "encode")[job.ring]
        if job.ring == 0 and job.src_stream:
            kind = "stream decode"
        if job.ring == 0 and code_params(job.link, job.a, job.e).segmented:
            kind += " segmented"
        counts[kind] = counts.get(kind, 0) + 1
    case.notes.append("descriptors: " + ", ".join("%d %s" % (counts[kind], kind)
                                                  for kind in sorted(counts)))


def case_mixed_1(case, rng, paths):
    mixed_case(case, rng, paths, 80)


def case_mixed_2(case, rng, paths):
    mixed_case(case, rng, paths, 80)


def case_mixed_3(case, rng, paths):
    """No decode of an encoded codeword, so that the decoder-only build can run it too."""
    mixed_case(case, rng, paths, 80, loops=False)


def case_mixed_clean(case, rng, paths):
    """No fault at all, for tests that own the error paths themselves."""
    mixed_case(case, rng, paths, 60, faults=False)


def mixed_rewrite_case(case, rng, paths, tail):
    """The jobs of the tail_rewrite pair, with blind searches on entry 6 and on no entry and
    encode jobs behind them in the other two rings."""
    rewrite_case(case, rng, paths, tail)
    rntis = [value for value, _ in case.registers.rnti]
    for number in range(4):
        count = int(rng.integers(6, 16))
        candidates = [blind_candidate(rng, 40, 432, rntis[0], snr=REWRITE_SNR,
                                      note="A=40 E=432 Es/N0 %.1f dB" % REWRITE_SNR)
                      for _ in range(count)]
        fields = {"tail_en": 1, "tail_idx": REWRITE_OTHER} if number % 2 else {}
        add_blind(case, candidates, note="%d candidates%s" % (
            count, ", tail entry %d" % REWRITE_OTHER if number % 2 else ""), **fields)
    for number in range(12):
        link = number % 2
        a, e = random_code(rng, link, a_max=None if link == LINK_DL else 600)
        make_encode(case, rng, link, a, e, int(rng.integers(0, 0x10000)))


def case_mixed_tail_rewrite(case, rng, paths):
    mixed_rewrite_case(case, rng, paths, REWRITE_OLD)


def case_mixed_tail_rewrite_new(case, rng, paths):
    mixed_rewrite_case(case, rng, paths, REWRITE_NEW)


# RNTI entry 2 holds MIXED_RNTI_OLD in one file of the pair and MIXED_RNTI_NEW in the other
MIXED_RNTI_ENTRY = 2
MIXED_RNTI_OLD = 0x5A3C
MIXED_RNTI_NEW = 0x5A3D


def mixed_rnti_case(case, rng, paths, value):
    """DL jobs on both values of entry 2 and on entries 0 and 1, between UL, blind and encode
    jobs that no value of entry 2 changes."""
    rntis = dl_table(case, rng, 2)
    program_rnti(case, MIXED_RNTI_ENTRY, value)
    case.registers.scale_shift = 2
    stream = MixedStream(rng)
    choices = (rntis[0], rntis[1], MIXED_RNTI_OLD, MIXED_RNTI_NEW)
    while len(case.jobs) < 60:
        draw = rng.random()
        if draw < 0.55:
            rnti = choices[int(rng.choice(4, p=(0.15, 0.15, 0.35, 0.35)))]
            a, e = mixed_code(rng, LINK_DL)
            source_stream = rng.random() < 0.4
            fields = {"src_stream": 1, "stream_tag": stream.next()} if source_stream else {}
            snr = float(rng.uniform(-4.0, 1.0)) if rng.random() < 0.3 else None
            job = make_job(case, rng, LINK_DL, a, e, rnti, snr=snr, raw_magnitude=60, **fields)
            job.note = "DL A=%d E=%d, %s, RNTI %04x%s" % (
                a, e, "stream tag %d" % job.stream_tag if source_stream else "memory", rnti,
                ", Es/N0 %.1f dB" % snr if snr is not None else "")
        elif draw < 0.7:
            mixed_decode(case, rng, rntis * 2, stream, LINK_UL, source_stream=rng.random() < 0.3,
                         tail=False)
        elif draw < 0.82:
            count = int(rng.integers(2, 10))
            candidates = [blind_candidate(rng, 40, 432, rntis[int(rng.integers(0, 2))])
                          for _ in range(count)]
            add_blind(case, candidates, note="%d candidates on entries 0 and 1" % count)
        else:
            mixed_encode(case, rng)
    case.notes.append("RNTI entry %d holds %04x, the other file of the pair %04x" % (
        MIXED_RNTI_ENTRY, value, MIXED_RNTI_OLD if value == MIXED_RNTI_NEW else MIXED_RNTI_NEW))


def case_mixed_rnti(case, rng, paths):
    mixed_rnti_case(case, rng, paths, MIXED_RNTI_OLD)


def case_mixed_rnti_new(case, rng, paths):
    mixed_rnti_case(case, rng, paths, MIXED_RNTI_NEW)


MIXED_CASES = {
    "mixed_1": case_mixed_1,
    "mixed_2": case_mixed_2,
    "mixed_3": case_mixed_3,
    "mixed_clean": case_mixed_clean,
    "mixed_tail_rewrite": case_mixed_tail_rewrite,
    "mixed_tail_rewrite_new": case_mixed_tail_rewrite_new,
    "mixed_rnti": case_mixed_rnti,
    "mixed_rnti_new": case_mixed_rnti_new,
}


# RETRY CASES

RETRIES_MAX = 8
RETRY_DCI = (LINK_DL, 40, 432)
RETRY_UCI = (LINK_UL, 200, 1024)
RETRY_SHORT = (LINK_UL, 19, 30)          # N = 32, where retries often pass
RETRY_SEGMENTED = (LINK_UL, 360, 1088)   # two blocks of one code, A = 180 and E = 544 each
RETRY_SMALL = (LINK_UL, 16, 40)          # a quick job ahead of the others
RETRY_LONG = (LINK_UL, 200, 8192)        # 512 beats of LLRs, a load longer than a decode
RETRY_DCI_SNR = -9.0                     # about 40% of DCI first attempts fail
# Every leaf of the DCI in tail mode except the SPC leaf at 440, whose forks give four entries
RETRY_TAIL_SHORT = TailEntry(t=2047, s=(440,))
RETRY_TAIL_EMPTY = TailEntry(t=2047, s=())


def passes_on(attempt):
    return lambda result, job: result.status == ST_OK and result.attempt == attempt


def passes_between(first, last):
    return lambda result, job: result.status == ST_OK and first <= result.attempt <= last


def fails_after(attempt):
    return lambda result, job: result.status == ST_CRC_FAIL and result.attempt == attempt


def attempt_text(result):
    if result.status == ST_OK:
        return "passes on retry %d" % result.attempt if result.attempt else "passes on the first attempt"
    if result.status == ST_CRC_FAIL:
        return "fails, last attempt %d" % result.attempt
    return "status %02x" % result.status


def code_text(code):
    link, a, e = code
    return "%s A=%d E=%d" % ("UL" if link else "DL", a, e)


def find_frame(case, rng, paths, code, condition, limit, probe=RETRIES_MAX, **stimulus):
    """The first of up to limit frames of code that meets condition(result, job) when decoded
    with RETRIES probe, and the number of frames drawn. A frame that first passes on retry r does
    so for any RETRIES of r or more, so the search decodes no more attempts than it needs."""
    link, a, e = code
    found = []

    def draw(number):
        return (number + 1,) + build_job(rng, link, a, e, retries=probe, **stimulus)

    def judge(frames):
        return decode_jobs([job for _, job, _ in frames], case.registers, paths, fast=case.fast)

    def take(frame, result):
        if condition(result, frame[1]):
            found.append(frame)
        return bool(found)

    search_draws(rng, limit, draw, judge, take)
    if not found:
        raise RuntimeError("%s: no frame of %s in %d draws" % (case.name, code_text(code), limit))
    draws, job, payload = found[0]
    return job, payload, draws


def add_retry_job(case, job, payload, retries, note, **fields):
    """A copy of a frame with its own tag, RETRIES and descriptor fields."""
    job = add_job(case, replace(job, tag=0, retries=retries, **fields), payload)
    job.note = "%s, RETRIES %d, %s" % (code_text((job.link, job.a, job.e)), retries, note)
    if job.tail_en:
        job.note += ", tail entry %d" % job.tail_idx
    return job


def note_attempts(case, results):
    """What every decode job with retries ended on, in its note."""
    for job, result in zip(case.jobs, results):
        if job.ring == 0 and job.retries and result.status in (ST_OK, ST_CRC_FAIL):
            job.note += " (%s)" % attempt_text(result)
    counts = {}
    for result in results:
        counts[attempt_text(result)] = counts.get(attempt_text(result), 0) + 1
    case.notes.append("records: " + ", ".join("%d %s" % (counts[text], text)
                                              for text in sorted(counts)))
    case.notes.append("retry decodes %d, jobs passing on a retry %d" % (
        sum(result.retries_run for result in results),
        sum(result.retry_ok for result in results)))


# SEGMENTED JOBS WITH RETRIES

def block_pool(case, rng, paths, wanted, limit, snr):
    """Code blocks of RETRY_SEGMENTED as (LLRs, payload half, attempt on which the block first
    passes with RETRIES 8 or None, flip-list length). Both blocks have one code, so a block can
    take either place in a job. The search stops once wanted(pool) holds."""
    params = code_params(*RETRY_SEGMENTED)
    assert params.blocks == 2 and params.filler == 0 and params.e == 2 * params.e_block
    half = params.a_block
    pool = []
    found = []

    def draw(number):
        return (number + 1,) + build_job(rng, *RETRY_SEGMENTED, snr=snr)

    def judge(frames):
        channels = [scale_llrs(job.llrs, case.registers.scale_factor, case.registers.scale_shift)
                    for _, job, _ in frames]
        # every block retried on its own, as a job of one block
        blocks = [[outcome] for outcomes in decode_frames(params, channels, paths, None,
                                                          fast=case.fast)
                  for outcome in outcomes]
        finals = [outcomes[0] for outcomes, _ in decode_retries(
            blocks, [RETRIES_MAX] * len(blocks), None, paths, fast=case.fast)]
        verdicts = [(final["attempt"] if final["choice"] >= 0 else None,
                     len(final["block_flip_list"])) for final in finals]
        return [verdicts[frame * params.blocks:(frame + 1) * params.blocks]
                for frame in range(len(frames))]

    def take(frame, verdict):
        number, job, payload = frame
        for block, (passed, listed) in enumerate(verdict):
            piece = slice(block * params.e_block, (block + 1) * params.e_block)
            pool.append((job.llrs[piece].copy(), payload[block * half:(block + 1) * half],
                         passed, listed))
        if wanted(pool):
            found.append(number)
        return bool(found)

    search_draws(rng, limit, draw, judge, take)
    if not found:
        raise RuntimeError("%s: code blocks not found in %d frames" % (case.name, limit))
    return pool, found[0]


def segmented_job(case, first, second, note):
    job = Job(link=LINK_UL, a=RETRY_SEGMENTED[1], e=RETRY_SEGMENTED[2],
              llrs=np.concatenate((first[0], second[0])), retries=RETRIES_MAX)
    job = add_job(case, job, np.concatenate((first[1], second[1])))
    job.note = "%s, RETRIES 8, %s" % (code_text(RETRY_SEGMENTED), note)
    return job


def add_segmented_retries(case, rng, paths):
    """Segmented jobs whose blocks pass on a retry or never, put together from single blocks."""
    def enough(pool):
        return (sum(bool(entry[2]) for entry in pool) >= 3
                and sum(entry[2] == 0 for entry in pool) >= 2
                and any(entry[2] is None and entry[3] == RETRIES_MAX for entry in pool))
    pool, draws = block_pool(case, rng, paths, enough, 200, -4.0)
    retried = [entry for entry in pool if entry[2]]
    never = next(entry for entry in pool if entry[2] is None and entry[3] == RETRIES_MAX)
    clean = [entry for entry in pool if entry[2] == 0]
    plan = ((retried[0], clean[0], ST_OK, retried[0][2],
             "block 0 passes on retry %d" % retried[0][2]),
            (clean[1], retried[1], ST_OK, retried[1][2],
             "block 1 passes on retry %d" % retried[1][2]),
            (retried[2], retried[0], ST_OK, max(retried[2][2], retried[0][2]),
             "blocks pass on retries %d and %d" % (retried[2][2], retried[0][2])),
            (never, clean[0], ST_CRC_FAIL, RETRIES_MAX, "block 0 fails every retry"),
            (clean[1], never, ST_CRC_FAIL, RETRIES_MAX, "block 1 fails every retry"))
    for first, second, status, attempt, note in plan:
        job = segmented_job(case, first, second, note)
        result = decode_job(job, case.registers, paths, fast=case.fast)
        if (result.status, result.attempt) != (status, attempt):
            raise RuntimeError("%s: %s ends on attempt %d with status %02x" % (
                case.name, job.note, result.attempt, result.status))
    case.notes.append("segmented jobs from %d code blocks of %d noisy frames at Es/N0 -4.0 dB" % (
        len(pool), draws))


def case_retry_attempts(case, rng, paths):
    """Decode jobs that pass on the first attempt, on retry 1, on retries 4 and 8, fail after
    every retry, end early on RETRIES or on a short flip list, and segmented jobs."""
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    case.registers.tail[0] = RETRY_TAIL_SHORT
    case.registers.tail[1] = RETRY_TAIL_EMPTY
    case.records = True
    dci = {"rnti": rntis[0], "snr": RETRY_DCI_SNR}

    job, payload, draws = find_frame(case, rng, paths, RETRY_DCI, passes_on(0), 20,
                                     rnti=rntis[0], snr=-7.0)
    add_retry_job(case, job, payload, 8, "Es/N0 -7.0 dB")
    job, payload, draws = find_frame(case, rng, paths, RETRY_DCI, passes_on(1), 600, probe=1,
                                     **dci)
    case.notes.append("DCI passing on retry 1: frame %d at Es/N0 %.1f dB" % (draws, RETRY_DCI_SNR))
    first_retry = (job, payload)
    add_retry_job(case, job, payload, 8, "Es/N0 %.1f dB" % RETRY_DCI_SNR)
    add_retry_job(case, job, payload, 0, "the same frame")
    add_retry_job(case, job, payload, 8, "the same frame, stream tag 30", src_stream=1,
                  stream_tag=30)

    job, payload, draws = find_frame(case, rng, paths, RETRY_SHORT, passes_on(4), 600, probe=4,
                                     snr=-2.0)
    case.notes.append("UL A=19 E=30 passing on retry 4: frame %d at Es/N0 -2.0 dB" % draws)
    add_retry_job(case, job, payload, 8, "Es/N0 -2.0 dB")
    add_retry_job(case, job, payload, 4, "the same frame")
    add_retry_job(case, job, payload, 3, "the same frame")
    job, payload, draws = find_frame(case, rng, paths, RETRY_SHORT, passes_on(8), 2000, snr=-2.0)
    case.notes.append("UL A=19 E=30 passing on retry 8: frame %d at Es/N0 -2.0 dB" % draws)
    add_retry_job(case, job, payload, 8, "Es/N0 -2.0 dB")

    job, payload, draws = find_frame(case, rng, paths, RETRY_DCI, fails_after(8), 40,
                                     rnti=rntis[1], snr=-10.0)
    add_retry_job(case, job, payload, 8, "Es/N0 -10.0 dB")
    add_retry_job(case, job, payload, 2, "the same frame")

    # flip lists of four entries and of none in tail mode
    short_list = lambda result, job: (result.status == ST_CRC_FAIL and 0 < result.attempt < 8
                                      and result.attempt == len(result.blocks[0]["block_flip_list"]))
    job, payload, draws = find_frame(case, rng, paths, RETRY_DCI, short_list, 100, rnti=rntis[0],
                                     snr=-7.0, tail_en=1, tail_idx=0)
    add_retry_job(case, job, payload, 8, "Es/N0 -7.0 dB, T=2047 S=440")
    job, payload, draws = find_frame(case, rng, paths, RETRY_DCI, fails_after(0), 100,
                                     rnti=rntis[0], snr=-7.0, tail_en=1, tail_idx=1)
    add_retry_job(case, job, payload, 8, "Es/N0 -7.0 dB, T=2047 without S")

    job, payload = first_retry
    add_retry_job(case, job, payload, 8, "the frame passing on retry 1, payload write error",
                  faults=[("payload_write",)])
    make_job(case, rng, *RETRY_UCI, retries=8, note="UL A=200 E=1024, RETRIES 8, noiseless")
    add_segmented_retries(case, rng, paths)


# STOP OF THE NEXT BLOCK

def stale_list_shows(case, job, paths, first_prefix):
    """True when the record of a one-block job changes if its flip list also held the gaps of
    a stopped first attempt, for a stop after any number of fork steps from first_prefix on."""
    params = code_params(job.link, job.a, job.e)
    decoder = block_decoder(construct(params), paths, fast=case.fast)
    factor, shift = ((job.factor, job.shift) if job.scale_ovr else
                     (case.registers.scale_factor, case.registers.scale_shift))
    buffer = recover(scale_llrs(job.llrs, factor, shift), params.n, params.mode, params.link)
    table = case.registers.rnti_table(job.rnti_mask) if job.link == LINK_DL else None
    gaps = decoder.decode(buffer[None, :])["gaps"][0]
    expected = decode_job(job, case.registers, paths, fast=case.fast)
    passing = {}

    def first_pass(entries):
        for attempt, (step, _) in enumerate(entries[:job.retries], start=1):
            if step not in passing:
                outcome = decode_block(decoder, buffer, table, 0, attempt, step)
                choice = outcome["choice"]
                passing[step] = (choice, int(outcome["metric"][choice])) if choice >= 0 else None
            if passing[step] is not None:
                return (attempt,) + passing[step]
        return None

    kept = (expected.attempt, expected.path, expected.metric) if expected.status == ST_OK else None
    for prefix in range(first_prefix, len(gaps) + 1):
        entries = []
        for step in list(range(prefix)) + list(range(len(gaps))):
            if gaps[step] >= 0:
                offer_flip(entries, step, int(gaps[step]))
        if first_pass(entries) == kept:
            return False
    return True


def add_batch(case, number, reference, adders, hold=0):
    """Descriptors that the test posts together, after the records of the batch before."""
    for adder in adders:
        case.batches[len(case.jobs)] = (number, reference, hold)
        adder()


def case_retry_stop(case, rng, paths):
    """A DCI passing on a retry, followed by a decode job with retries of its own, a blind
    candidate, a stream job and a segmented job, each pair also posted behind a DCI that passes
    on its first attempt. In the last batch a quick job, the DCI and a segmented stream job
    are posted while the write-back is held, so that block 1 decodes when the retry comes."""
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    case.records = True
    dci = {"rnti": rntis[0], "snr": RETRY_DCI_SNR}
    failing, failing_payload, draws = find_frame(case, rng, paths, RETRY_DCI,
                                                 passes_between(2, 6), 600, probe=6, **dci)
    case.notes.append("DCI passing on a retry of 2 to 6: frame %d at Es/N0 %.1f dB" % (
        draws, RETRY_DCI_SNR))
    plain, plain_payload, _ = find_frame(case, rng, paths, RETRY_DCI, passes_on(0), 20,
                                         rnti=rntis[0], snr=-6.0)
    following, following_payload, draws = find_frame(case, rng, paths, RETRY_DCI,
                                                     passes_between(1, 3), 600, probe=3, **dci)
    case.notes.append("next DCI passing on a retry of 1 to 3: frame %d" % draws)
    # a short code whose first fork steps come before any plausible stop
    shows = lambda result, job: (result.status == ST_OK and result.attempt >= 2
                                 and stale_list_shows(case, job, paths, 4))
    short, short_payload, draws = find_frame(case, rng, paths, RETRY_SHORT, shows, 400, snr=-2.0)
    case.notes.append("next UL A=19 E=30 passing on a retry, whose record changes if the gaps of a "
                      "stopped first attempt of 4 or more fork steps stay in its flip list: frame "
                      "%d" % draws)
    candidate = blind_candidate(rng, *RETRY_DCI[1:], rntis[1], note="A=40 E=432 noiseless")
    streamed, streamed_payload = build_job(rng, *RETRY_DCI, rntis[1])
    segmented, segmented_payload = build_job(rng, *RETRY_SEGMENTED)
    quick, quick_payload = build_job(rng, *RETRY_SMALL)
    tags = iter(range(40, 50))

    def lead(retry):
        if retry:
            return lambda: add_retry_job(case, failing, failing_payload, 8, "Es/N0 %.1f dB" % (
                RETRY_DCI_SNR))
        return lambda: add_retry_job(case, plain, plain_payload, 0, "Es/N0 -6.0 dB")

    def stream_job(job, payload):
        tag = next(tags)
        add_retry_job(case, job, payload, 0, "noiseless, stream tag %d" % tag, src_stream=1,
                      stream_tag=tag)

    nexts = (
        lambda: add_retry_job(case, following, following_payload, 8, "Es/N0 %.1f dB" % (
            RETRY_DCI_SNR)),
        lambda: add_retry_job(case, short, short_payload, 8, "Es/N0 -2.0 dB"),
        lambda: add_blind(case, [candidate], note="one DCI candidate"),
        lambda: stream_job(streamed, streamed_payload),
        lambda: add_retry_job(case, segmented, segmented_payload, 0, "noiseless"))
    for number, follow in enumerate(nexts):
        add_batch(case, 2 * number, -1, (lead(False), follow))
        add_batch(case, 2 * number + 1, 2 * number, (lead(True), follow))
    held = 2 * len(nexts)
    add_batch(case, held, -1, (lambda: add_retry_job(case, quick, quick_payload, 0, "noiseless"),
                               lead(True), lambda: stream_job(segmented, segmented_payload)),
              hold=1)
    case.notes.append("batches 0 to %d in pairs: a DCI with RETRIES 0, then the DCI with "
                      "retries, each followed by the same next job; batch %d is posted with "
                      "CPL_EN clear" % (held - 1, held))


# LATENCY, EVENTS AND RANGE

def retry_latency_case(case, rng, paths, code, fail_snr, retried=False):
    """Pairs of a failing job and a clean job of one code, posted as batches: the failing
    frame with RETRIES 0 and then with RETRIES 8, each time with the clean job behind it."""
    rnti = dl_table(case, rng, 1)[0] if code[0] == LINK_DL else 0
    case.registers.scale_shift = 2
    case.records = True
    frames = []
    job, payload, draws = find_frame(case, rng, paths, code, fails_after(RETRIES_MAX), 40,
                                     rnti=rnti, snr=fail_snr)
    frames.append((job, payload, "Es/N0 %.1f dB" % fail_snr))
    if retried:
        job, payload, draws = find_frame(case, rng, paths, code, passes_on(3), 600, probe=3,
                                         rnti=rnti, snr=RETRY_DCI_SNR)
        frames.append((job, payload, "Es/N0 %.1f dB" % RETRY_DCI_SNR))
        case.notes.append("%s passing on retry 3: frame %d" % (code_text(code), draws))
    clean, clean_payload = build_job(rng, *code, rnti)
    for number, (job, payload, note) in enumerate(frames):
        for retries in (0, RETRIES_MAX):
            add_batch(case, 2 * number + bool(retries), 2 * number if retries else -1, (
                lambda: add_retry_job(case, job, payload, retries, note),
                lambda: add_retry_job(case, clean, clean_payload, 0, "noiseless, queued")))
    case.notes.append("batches in pairs: the job with RETRIES 0 and the same job with RETRIES 8, "
                      "each with a clean job queued behind it")


def case_retry_latency_dci(case, rng, paths):
    retry_latency_case(case, rng, paths, RETRY_DCI, -10.0, retried=True)


def case_retry_latency_uci(case, rng, paths):
    retry_latency_case(case, rng, paths, RETRY_UCI, -8.0)


def case_retry_events(case, rng, paths):
    """A DCI that fails every retry, and behind it jobs with bus faults, retries, a stream
    frame and a blind search. A test resets, clears the decode ring or posts the faulty jobs
    while the first job's retries run."""
    rntis = dl_table(case, rng, 2)
    case.registers.scale_shift = 2
    case.records = True
    job, payload, draws = find_frame(case, rng, paths, RETRY_DCI, fails_after(RETRIES_MAX), 40,
                                     rnti=rntis[0], snr=-10.0)
    add_retry_job(case, job, payload, 8, "Es/N0 -10.0 dB")
    make_job(case, rng, *RETRY_DCI, rntis[0], faults=[("desc_read",)],
             note="DL A=40 E=432, descriptor read error")
    make_job(case, rng, *RETRY_DCI, rntis[0], retries=8, faults=[("llr_read", 2)],
             note="DL A=40 E=432, RETRIES 8, LLR read error")
    make_job(case, rng, *RETRY_DCI, rntis[1], note="DL A=40 E=432, noiseless")
    job, payload, draws = find_frame(case, rng, paths, RETRY_DCI, passes_between(1, 2), 600,
                                     probe=2, rnti=rntis[1], snr=RETRY_DCI_SNR)
    add_retry_job(case, job, payload, 8, "Es/N0 %.1f dB" % RETRY_DCI_SNR)
    make_job(case, rng, *RETRY_DCI, rntis[1], src_stream=1, stream_tag=50,
             note="DL A=40 E=432, noiseless, stream tag 50")
    candidates = [blind_candidate(rng, *RETRY_DCI[1:], rntis[number % 2]) for number in range(3)]
    candidates[0][0].faults = [("llr_read", 1)]
    candidates[0][0].note += ", LLR read error"
    add_blind(case, candidates, note="three DCI candidates, LLR read error on candidate 0")
    make_job(case, rng, *RETRY_UCI, retries=4, note="UL A=200 E=1024, RETRIES 4, noiseless")
    make_job(case, rng, *RETRY_DCI, rntis[0], note="DL A=40 E=432, noiseless")


def case_retry_param(case, rng, paths):
    """RETRIES above 8 on decode jobs, and RETRIES set in blind and encode descriptors."""
    rntis = dl_table(case, rng, 2)
    case.registers.stream_timeout = 20000
    case.records = True
    for retries in (9, 15, 8, 1):
        make_job(case, rng, *RETRY_DCI, rntis[0], retries=retries,
                 note="DL A=40 E=432, RETRIES %d" % retries)
    make_job(case, rng, *RETRY_UCI, retries=12, src_stream=1, stream_tag=20,
             note="UL A=200 E=1024, RETRIES 12, stream tag 20")
    make_job(case, rng, *RETRY_DCI, rntis[1], retries=8, src_stream=1, stream_tag=21,
             note="DL A=40 E=432, RETRIES 8, stream tag 21")
    for retries in (1, 8, 15):
        add_blind(case, [blind_candidate(rng, *RETRY_DCI[1:], rntis[0])], retries=retries,
                  note="one candidate, RETRIES %d" % retries)
    add_blind(case, [blind_candidate(rng, *RETRY_DCI[1:], rntis[number]) for number in range(2)],
              note="two candidates")
    job = make_encode(case, rng, LINK_DL, 40, 432, rntis[0], note="encode, RETRIES 2")
    job.retries = 2
    make_encode(case, rng, LINK_UL, 200, 1024, note="encode UL A=200 E=1024")
    make_job(case, rng, *RETRY_SEGMENTED, retries=9, note="UL A=360 E=1088, RETRIES 9")
    make_job(case, rng, *RETRY_DCI, rntis[1], note="DL A=40 E=432")


def case_retry_mixed(case, rng, paths):
    """Decode jobs with and without retries on both links, from memory and stream, segmented
    and in tail mode, between blind searches and encode jobs, with bus faults."""
    rntis = dl_table(case, rng, 4)
    case.registers.scale_shift = 2
    for entry, code in enumerate((RETRY_DCI, RETRY_UCI)):
        t, s, forks = TAIL_TABLE[code]
        case.registers.tail[entry] = TailEntry(t=t, s=s, forks=forks)
    case.records = True
    stream = MixedStream(rng)
    dci = {"rnti": rntis[1], "snr": RETRY_DCI_SNR}
    found = [find_frame(case, rng, paths, RETRY_DCI, passes_between(1, 4), 600, probe=4, **dci),
             find_frame(case, rng, paths, RETRY_SHORT, passes_between(2, 8), 600, snr=-2.0),
             find_frame(case, rng, paths, RETRY_DCI, fails_after(RETRIES_MAX), 40, rnti=rntis[2],
                        snr=-10.0),
             find_frame(case, rng, paths, RETRY_DCI, passes_between(1, 8), 600, rnti=rntis[1],
                        snr=RETRY_DCI_SNR, tail_en=1, tail_idx=0)]
    faults = ("llr_read", "desc_read", "payload_write")
    errors = 0
    while len(case.jobs) < 36:
        draw = rng.random()
        retries = int(rng.integers(0, RETRIES_MAX + 1)) if rng.random() < 0.6 else 0
        if draw < 0.35:
            link = int(rng.integers(0, 2))
            job = mixed_decode(case, rng, rntis, stream, link, source_stream=rng.random() < 0.3)
            job.retries = retries
            job.note += ", RETRIES %d" % retries
        elif draw < 0.45:
            job = mixed_decode(case, rng, rntis, stream, LINK_UL, segmented=True,
                               source_stream=rng.random() < 0.3, tail=False)
            job.retries = retries
            job.note += ", RETRIES %d" % retries
        elif draw < 0.6 and found:
            job, payload, draws = found.pop(0)
            fields = {}
            if rng.random() < 0.5:
                fields = {"src_stream": 1, "stream_tag": stream.next()}
            add_retry_job(case, job, payload, RETRIES_MAX, "found in %d frames%s" % (
                draws, ", stream tag %d" % fields["stream_tag"] if fields else ""), **fields)
        elif draw < 0.72:
            mixed_blind(case, rng, rntis, faults=rng.random() < 0.3)
        elif draw < 0.84:
            mixed_encode(case, rng, faults=rng.random() < 0.2)
        else:
            add_error_retry(case, rng, rntis, faults[errors % len(faults)])
            errors += 1
    for kind in faults[errors:]:
        add_error_retry(case, rng, rntis, kind)
    for job, payload, draws in found:
        add_retry_job(case, job, payload, RETRIES_MAX, "found in %d frames" % draws)


def add_error_retry(case, rng, rntis, kind):
    job, _ = mixed_error_decode(case, rng, rntis, None, 0, kind)
    job.retries = RETRIES_MAX
    job.note += ", RETRIES 8"


def retry_hold_case(case, rng, paths, code):
    """A job of code passing on its first attempt, with RETRIES 0 and then 8, each time followed
    by a quick job and a job of 8,192 LLRs. The quick job takes the other channel-buffer half and
    decodes briefly, so the long job waits for the first job's half and its load is on the
    critical path."""
    rnti = dl_table(case, rng, 1)[0] if code[0] == LINK_DL else 0
    case.registers.scale_shift = 2
    case.records = True
    full_list = lambda result, job: (result.status == ST_OK and result.attempt == 0
                                     and len(result.blocks[0]["block_flip_list"]) == RETRIES_MAX)
    snr = -6.0 if code == RETRY_DCI else -4.0
    job, payload, draws = find_frame(case, rng, paths, code, full_list, 40, rnti=rnti, snr=snr)
    quick, quick_payload = build_job(rng, *RETRY_SMALL)
    long_job, long_payload = build_job(rng, *RETRY_LONG)
    for retries in (0, RETRIES_MAX):
        add_batch(case, 1 if retries else 0, 0 if retries else -1, (
            lambda: add_retry_job(case, job, payload, retries, "Es/N0 %.1f dB" % snr),
            lambda: add_retry_job(case, quick, quick_payload, 0, "noiseless, queued"),
            lambda: add_retry_job(case, long_job, long_payload, 0, "noiseless, queued")))
    case.notes.append("batch 0 holds the first job with RETRIES 0 and batch 1 the same job with "
                      "RETRIES 8, each followed by the same quick and long jobs")


def case_retry_hold_dci(case, rng, paths):
    retry_hold_case(case, rng, paths, RETRY_DCI)


def case_retry_hold_uci(case, rng, paths):
    retry_hold_case(case, rng, paths, RETRY_UCI)


RETRY_CASES = {
    "retry_attempts": case_retry_attempts,
    "retry_stop": case_retry_stop,
    "retry_latency_dci": case_retry_latency_dci,
    "retry_latency_uci": case_retry_latency_uci,
    "retry_events": case_retry_events,
    "retry_param": case_retry_param,
    "retry_mixed": case_retry_mixed,
}

# Kept apart from RETRY_CASES, whose seeds follow the sorted names
RETRY_HOLD_CASES = {
    "retry_hold_dci": case_retry_hold_dci,
    "retry_hold_uci": case_retry_hold_uci,
}

# Kept apart from ENCODER_CASES and FAST_CASES, whose seeds follow the sorted names
EDGE_CASES = {
    "enc_trailing_beat": case_enc_trailing_beat,
    "pc_same_class": case_pc_same_class,
}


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

BLIND_CASES = {
    "blind_mixed_codes": case_blind_mixed_codes,
    "blind_llr_error": case_blind_llr_error,
    "blind_table_error": case_blind_table_error,
    "blind_rnti": case_blind_rnti,
    "blind_two_pass": case_blind_two_pass,
    "blind_param": case_blind_param,
    "blind_interleaved": case_blind_interleaved,
    "blind_random": case_blind_random,
    "blind_throughput": case_blind_throughput,
}

SEGMENTATION_CASES = {
    "seg_sizes": case_seg_sizes,
    "seg_noisy": case_seg_noisy,
    "seg_block_fail": case_seg_block_fail,
    "seg_mixed": case_seg_mixed,
    "seg_back_to_back": case_seg_back_to_back,
    "seg_overlap": case_seg_overlap,
}

ENCODER_CASES = {
    "enc_codewords": case_enc_codewords,
    "enc_loop": case_enc_loop,
    "enc_errors": case_enc_errors,
    "enc_mixed": case_enc_mixed,
    "enc_throughput": case_enc_throughput,
}

LATENCY_CASES = {
    "latency_dci": case_latency_dci,
    "latency_uci": case_latency_uci,
}

ALL_CASES = {**CASES, **FAST_CASES, **BLIND_CASES, **SEGMENTATION_CASES, **ENCODER_CASES,
             **LATENCY_CASES, **TAIL_CASES, **TAIL_TABLE_CASES, **RING_CASES, **MIXED_CASES,
             **RETRY_CASES, **RETRY_HOLD_CASES, **EDGE_CASES}

CHECKS = {
    "dci_noiseless": lambda r: all(x.status == ST_OK for x in r),
    "uci_noiseless": lambda r: all(x.status == ST_OK for x in r),
    "all_fail": lambda r: all(x.status == ST_CRC_FAIL for x in r),
    "latency_dci": lambda r: all(x.status == ST_OK for x in r),
    "latency_uci": lambda r: all(x.status == ST_OK for x in r),
    "unprogrammed_rnti": lambda r: ([x.status for x in r][:4] == [1, 1, 1, 0]
                                    and [(x.status, x.rnti) for x in r[5:]] == [(0, 0x13C7),
                                                                                (0, 0x13C6)]),
    "blind_mixed_codes": lambda r: (r[0].status == r[1].status == ST_OK
                                    and r[0].cand_pass + r[1].cand_pass >= 8),
    "blind_llr_error": lambda r: (r[0].status == ST_CAND_ERR
                                  and entry_statuses(r[0])[10] == ST_LLR_READ_ERR
                                  and entry_statuses(r[0]).count(ST_LLR_READ_ERR) == 1
                                  and entry_statuses(r[0])[11:].count(ST_OK) > 20),
    "blind_table_error": lambda r: (entry_statuses(r[0])[21:] == [ST_TABLE_ERR] * 19
                                    and ST_TABLE_ERR not in entry_statuses(r[0])[:21]
                                    and entry_statuses(r[1]) == [ST_TABLE_ERR] * 5
                                    and entry_statuses(r[3])[16:] == [ST_TABLE_ERR]
                                    and r[4].status == ST_OK),
    "blind_rnti": lambda r: (entry_statuses(r[0]) == [1, 1, 1, 0, 0]
                             and [x.rnti_idx for x in r[0].entries[3:]] == [0, 3]
                             and entry_statuses(r[1]) == [1, 0, 1]
                             and [(x.status, x.rnti) for x in r[2].entries] == [(0, 0x13C7),
                                                                               (0, 0x13C6)]),
    "blind_two_pass": lambda r: r[0].status == ST_OK and r[0].cand_pass == 2,
    "blind_param": lambda r: ([x.status for x in r] == [ST_PARAM_ERR] * 7 + [
        ST_DESC_READ_ERR, ST_OK, ST_CAND_ERR, ST_WRITE_ERR, ST_OK]
        and entry_statuses(r[9]) == [5, 5, 5, 0, 5, 5, 0, 5, 5, 5]
        and r[10].cand_pass == 4),
    "blind_throughput": lambda r: r[-1].status == ST_OK and r[-1].cand_pass == 44,
    "seg_sizes": lambda r: all(x.status == ST_OK for x in r),
    "seg_noisy": lambda r: {x.status for x in r} == {ST_OK, ST_CRC_FAIL},
    "seg_block_fail": lambda r: [x.status for x in r] == [ST_CRC_FAIL, ST_OK, ST_CRC_FAIL, ST_OK] * 2
    + [ST_OK] * 4,
    "seg_mixed": lambda r: all(x.status == ST_OK for x in r[:-1]),
    "enc_codewords": lambda r: all(x.status == ST_OK for x in r),
    "enc_loop": lambda r: all(x.status == ST_OK for x in r),
    "enc_errors": lambda r: [x.status for x in r] == [ST_PARAM_ERR] * 7 + [ST_OK] + [
        ST_PARAM_ERR] * 5 + [ST_DESC_READ_ERR, ST_LLR_READ_ERR, ST_WRITE_ERR, ST_OK, ST_OK, ST_OK],
    "enc_throughput": lambda r: all(x.status == ST_OK for x in r),
    "enc_trailing_beat": lambda r: all(x.status == ST_OK for x in r),
    "pc_same_class": lambda r: all(x.status == ST_OK and x.metric == 0 for x in r),
    "ring_move": lambda r: all(x.status == ST_OK for x in r),
    "cpl_clear": lambda r: all(x.status == ST_OK for x in r),
    "pause_payloads": lambda r: all(x.status == ST_OK and x.payload is not None for x in r),
    "scale_rewrite": lambda r: all(x.status == ST_OK for x in r),
    "scale_rewrite_new": lambda r: all(x.status == ST_OK for x in r),
    "mixed_1": lambda r: mixed_statuses(r, True),
    "mixed_2": lambda r: mixed_statuses(r, True),
    "mixed_3": lambda r: mixed_statuses(r, True),
    "mixed_clean": lambda r: mixed_statuses(r, False),
    "retry_attempts": lambda r: (
        {0, 1, 4, 8} <= {x.attempt for x in r if x.status == ST_OK}
        and {0, 2, 3, 4, 8} <= {x.attempt for x in r if x.status == ST_CRC_FAIL}
        and any(x.status == ST_WRITE_ERR and x.retries_run for x in r)),
    "retry_stop": lambda r: all(x.status == ST_OK for x in r),
    "retry_latency_dci": lambda r: [(x.status, x.attempt) for x in r] == [
        (ST_CRC_FAIL, 0), (ST_OK, 0), (ST_CRC_FAIL, 8), (ST_OK, 0), (ST_CRC_FAIL, 0), (ST_OK, 0),
        (ST_OK, 3), (ST_OK, 0)],
    "retry_latency_uci": lambda r: [(x.status, x.attempt) for x in r] == [
        (ST_CRC_FAIL, 0), (ST_OK, 0), (ST_CRC_FAIL, 8), (ST_OK, 0)],
    "retry_events": lambda r: (r[0].status == ST_CRC_FAIL and r[0].attempt == 8
                               and [x.status for x in r[1:4]] == [ST_DESC_READ_ERR,
                                                                  ST_LLR_READ_ERR, ST_OK]
                               and r[4].status == ST_OK and r[4].attempt > 0),
    "retry_param": lambda r: [x.status for x in r] == [
        ST_PARAM_ERR, ST_PARAM_ERR, ST_OK, ST_OK, ST_PARAM_ERR, ST_OK, ST_PARAM_ERR, ST_PARAM_ERR,
        ST_PARAM_ERR, ST_OK, ST_PARAM_ERR, ST_OK, ST_PARAM_ERR, ST_OK],
    "retry_hold_dci": lambda r: [(x.status, x.attempt, x.retries_run) for x in r] == [
        (ST_OK, 0, 0)] * 6,
    "retry_hold_uci": lambda r: [(x.status, x.attempt, x.retries_run) for x in r] == [
        (ST_OK, 0, 0)] * 6,
    "retry_mixed": lambda r: (any(x.status == ST_OK and x.attempt for x in r)
                              and any(x.status == ST_CRC_FAIL and x.attempt for x in r)
                              and {ST_DESC_READ_ERR, ST_LLR_READ_ERR, ST_WRITE_ERR} <= {
                                  x.status for x in r}),
}


def mixed_statuses(results, faults):
    """Passing and failing decodes, and with faults, error completions of several kinds."""
    statuses = {result.status for result in results}
    wanted = {ST_OK, ST_CRC_FAIL}
    if faults:
        wanted |= {ST_PARAM_ERR, ST_DESC_READ_ERR, ST_LLR_READ_ERR, ST_WRITE_ERR, ST_CAND_ERR}
    return wanted <= statuses


def entry_statuses(result):
    return [entry.status for entry in result.entries]


def default_seed(name):
    if name in RETRY_CASES:
        return 9000 + sorted(RETRY_CASES).index(name)
    if name in RETRY_HOLD_CASES:
        return 9100 + sorted(RETRY_HOLD_CASES).index(name)
    if name in EDGE_CASES:
        return 9200 + sorted(EDGE_CASES).index(name)
    if name in TAIL_TABLE_CASES:
        return 7000 + sorted(TAIL_TABLE_CASES).index(name)
    if name in RING_CASES:
        # the rewrite pair shares its jobs
        return 8000 + sorted(RING_CASES).index(name.replace("_new", ""))
    if name in TAIL_CASES:
        # the rewrite pair shares its jobs
        return 4000 + sorted(TAIL_CASES).index(name.replace("_new", ""))
    if name in LATENCY_CASES:
        return 3000 + sorted(LATENCY_CASES).index(name)
    if name in MIXED_CASES:
        if name.startswith("mixed_tail_rewrite"):
            # the decode jobs of tail_rewrite, which the search finds at its seed
            return default_seed("tail_rewrite")
        # the pairs share their jobs
        return 8000 + sorted(MIXED_CASES).index(name.replace("_new", ""))
    if name in FAST_CASES:
        return 2000 + sorted(FAST_CASES).index(name)
    if name in BLIND_CASES:
        return 4000 + sorted(BLIND_CASES).index(name)
    if name in SEGMENTATION_CASES:
        return 5000 + sorted(SEGMENTATION_CASES).index(name)
    if name in ENCODER_CASES:
        return 6000 + sorted(ENCODER_CASES).index(name)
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
    if case.records:
        note_attempts(case, results)
    return case


def generate(name, options):
    seed = options.seed if options.seed is not None else default_seed(name)
    case = build_case(name, seed, options.L, options.job, options.leaves == "fast")
    command = "dv/model/gen_cases.py --case %s --seed %d --L %d" % (name, seed, options.L)
    if options.job is not None:
        command += " --job %d" % options.job
    if options.leaves != "fast":
        command += " --leaves %s" % options.leaves
    path = write_case(case, options.L, options.folder, command)
    statuses = " ".join("%02x" % result.status for result in case.expected)
    return "%-22s %2d jobs  status %s" % (os.path.basename(path), len(case.jobs), statuses)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", nargs="?", default=os.path.join("build", "cases"))
    parser.add_argument("--L", type=int, default=2, choices=(2, 4, 8))
    parser.add_argument("--case", action="append", choices=sorted(ALL_CASES))
    parser.add_argument("--seed", type=int)
    parser.add_argument("--job", type=int, help="emit only this job of the case")
    parser.add_argument("--leaves", choices=("fast", "single"), default="fast",
                        help="decoder schedule of the expected values")
    parser.add_argument("--jobs", type=int, default=1, help="cases built in parallel")
    parser.add_argument("--list", action="store_true", help="print the case names and stop")
    options = parser.parse_args()
    if options.list:
        print("\n".join(ALL_CASES))
        return
    os.makedirs(options.folder, exist_ok=True)
    names = options.case or list(ALL_CASES)
    if options.jobs > 1:
        with multiprocessing.Pool(options.jobs) as pool:
            lines = pool.starmap(generate, [(name, options) for name in names])
    else:
        lines = [generate(name, options) for name in names]
    for line in lines:
        print(line)


if __name__ == "__main__":
    main()
