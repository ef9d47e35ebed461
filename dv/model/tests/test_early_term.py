from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

import etsearch
import fer
from cfec_model.code import LINK_DL, code_params, construct
from cfec_model.decoder import ACCUMULATED_MAX, NOT_STOPPED, FixedDecoder, path_leaves
from cfec_model.job import (RING_BLIND, RING_ENCODE, ST_CAND_ERR, ST_CRC_FAIL, ST_EARLY_TERM,
                            ST_OK, ST_PARAM_ERR, ST_UNSUPPORTED, Job, Registers, TailEntry,
                            blind_search, decode_job, decode_jobs, job_precheck)
from cfec_model.ratematch import recover, scale_llrs
from cfec_model.schedule import build_schedule
from cfec_model.timing import decode_timing, leaf_phases, leaf_update_cycles

RNTI = 0x5A3C
PATHS = 8
DCI = (LINK_DL, 40, 432)
SHORT_DCI = (LINK_DL, 40, 108)
DCI_POINT = -7.25           # Es/N0 of FER 1e-2 without tail mode
CLEAN = -2.0                # Es/N0 where every test frame of the DCI decodes
TAIL_DCI = TailEntry(t=44, s=(469, 473, 483, 485, 496), forks=1)


def registers(**entries):
    table = Registers()
    table.rnti[0] = (RNTI, True)
    for index, entry in entries.items():
        table.tail[int(index[1:])] = entry
    return table


def frame_set(code, count, es_n0, seed):
    """Payloads, raw LLRs of real frames, and raw LLRs of the same noise without a codeword."""
    params = code_params(*code)
    construction = construct(params)
    payloads, llr = fer.frames(params, construction, count, es_n0, seed)
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (es_n0 / 10.0)))
    noise = llr - 2.0 * (1.0 - 2.0 * fer.batch_encode(params, construction, payloads)) / sigma ** 2

    def quantize(values):
        return np.clip(np.round(values * fer.LLR_STEP), -128, 127).astype(np.int64)

    return params, construction, payloads, quantize(llr), quantize(noise)


def buffers(params, raw):
    return recover(scale_llrs(raw), params.n, params.mode, params.link)


def decode(construction, channel, stop=(0, 0), keep=False, trace=False):
    decoder = FixedDecoder(construction, PATHS, fast=True, stop_position=stop[0],
                           stop_threshold=stop[1])
    decoder.keep_accumulated = keep
    decoder.trace = [] if trace else None
    return decoder, decoder.decode(channel)


def reference_accumulated(trace, frame):
    """Accumulator after every leaf, summed along the best path from its own decisions.

    Every decided bit of a list leaf that differs from the hard decision of its LLR costs the
    LLR's magnitude, and the best path is a live one whose normalized metric is 0.
    """
    values = []
    for number, entry in enumerate(trace):
        live, metric = entry["live"][frame], entry["metric"][frame]
        best = int(np.flatnonzero(live & (metric == 0))[0])
        total = 0
        for step in path_leaves(trace[:number + 1], best, frame):
            if step["leaf"].tail:
                continue
            llr = step["llr"].astype(np.int64)
            total += int(np.sum(np.where(step["x"] != (llr < 0), np.abs(llr), 0)))
        values.append(total)
    return values


def first_stop(schedule, accumulated, position, threshold):
    """Leaf where the rule stops a block with this accumulator after every leaf, or none."""
    for number, leaf in enumerate(schedule):
        if threshold and leaf.first >= position and not leaf.tail and (
                accumulated[number] > threshold):
            return number
    return NOT_STOPPED


def candidate(code, raw):
    return Job(link=LINK_DL, a=code[1], e=code[2], llrs=raw)


def blind(code, raws, **fields):
    return Job(ring=RING_BLIND, link=LINK_DL, a=code[1], e=code[2], rnti_mask=0x01,
               candidates=[candidate(code, raw) for raw in raws], **fields)


def entry_fields(result):
    return [(entry.status, entry.cycles, entry.path, entry.metric,
             None if entry.payload is None else entry.payload.tolist())
            for entry in result.entries]


# ACCUMULATOR

@pytest.mark.parametrize("code,es_n0", [(DCI, DCI_POINT), (SHORT_DCI, 0.05)])
def test_accumulator_is_the_best_path_metric(code, es_n0):
    params, construction, _, real, noise = frame_set(code, 3, es_n0, 31)
    for raw in (real, noise):
        channel = buffers(params, raw)
        for frame in range(len(channel)):
            decoder, result = decode(construction, channel[frame][None, :], keep=True,
                                     trace=True)
            expected = reference_accumulated(decoder.trace, 0)
            assert list(result["accumulated_by_leaf"][0]) == expected
            assert result["accumulated"][0] == expected[-1] > 0


def test_accumulator_saturates():
    params, construction, _, _, noise = frame_set(DCI, 4, DCI_POINT, 32)
    channel = buffers(params, noise)
    _, plain = decode(construction, channel, keep=True)
    start = ACCUMULATED_MAX - 100

    class Preset(FixedDecoder):
        def _start(self, channel):
            super()._start(channel)
            self.accumulated[:] = start

    schedule = build_schedule(construction.kinds, fast=True)
    for threshold in (ACCUMULATED_MAX, ACCUMULATED_MAX - 1):
        decoder = Preset(construction, PATHS, fast=True, stop_threshold=threshold)
        decoder.keep_accumulated = True
        result = decoder.decode(channel)
        expected = np.minimum(start + plain["accumulated_by_leaf"], ACCUMULATED_MAX)
        assert np.array_equal(result["accumulated_by_leaf"], expected)
        assert np.all(result["accumulated"] == ACCUMULATED_MAX)
        for frame in range(len(channel)):
            assert result["stopped"][frame] == first_stop(schedule, expected[frame], 0,
                                                          threshold)
        if threshold == ACCUMULATED_MAX:
            assert np.all(result["stopped"] == NOT_STOPPED)
        else:
            assert np.all(result["stopped"] != NOT_STOPPED)


def test_accumulator_cleared_for_every_decode():
    # a restart decodes from the first leaf, so a batch, a reordered batch and single frames
    # must agree
    params, construction, _, real, noise = frame_set(DCI, 4, DCI_POINT, 33)
    channel = buffers(params, np.concatenate([real, noise]))
    decoder = FixedDecoder(construction, PATHS, fast=True, stop_threshold=300)
    first = decoder.decode(channel)
    order = np.arange(len(channel))[::-1]
    again = decoder.decode(channel[order])
    assert np.array_equal(again["stopped"], first["stopped"][order])
    assert np.array_equal(again["accumulated"], first["accumulated"][order])
    for frame in range(len(channel)):
        alone = decoder.decode(channel[frame][None, :])
        assert alone["stopped"][0] == first["stopped"][frame]
        assert alone["accumulated"][0] == first["accumulated"][frame]


# TERMINATION RULE

def test_theta_zero_turns_the_check_off():
    params, construction, _, real, noise = frame_set(DCI, 6, DCI_POINT, 34)
    channel = buffers(params, np.concatenate([real, noise]))
    _, plain = decode(construction, channel)
    for position in (0, 5, 300):
        _, result = decode(construction, channel, stop=(position, 0))
        assert np.all(result["stopped"] == NOT_STOPPED)
        assert np.all(result["accumulated"] == plain["accumulated"])
        assert np.all(result["accumulated"] > 0)
        for key in ("u", "metric", "live", "flip_steps", "flip_gaps"):
            assert np.array_equal(result[key], plain[key])


def test_position_beyond_the_last_leaf():
    params, construction, _, real, noise = frame_set(DCI, 4, DCI_POINT, 35)
    channel = buffers(params, np.concatenate([real, noise]))
    schedule = build_schedule(construction.kinds, fast=True)
    last = schedule[-1]
    for position in (last.first + 1, params.n, 2047):
        _, result = decode(construction, channel, stop=(position, 1))
        assert np.all(result["stopped"] == NOT_STOPPED)

    # from the last leaf on, only that leaf is checked, and the stop costs the full decode
    _, result = decode(construction, channel, stop=(last.first, 1))
    assert np.all(result["stopped"] == len(schedule) - 1)
    table = registers(e3=TailEntry(position=last.first, threshold=1))
    search = blind_search(blind(DCI, np.concatenate([real, noise]), early_term=1, tail_idx=3),
                          table, PATHS, fast=True)
    full = decode_timing(schedule, construction.params.n.bit_length() - 1, PATHS)[0]
    assert [entry.status for entry in search.entries] == [ST_EARLY_TERM] * len(channel)
    assert [entry.cycles for entry in search.entries] == [full] * len(channel)


@pytest.mark.parametrize("code,es_n0", [(DCI, DCI_POINT), (SHORT_DCI, 0.05)])
def test_theta_one_stops_at_the_first_metric(code, es_n0):
    params, construction, _, real, noise = frame_set(code, 3, es_n0, 36)
    channel = buffers(params, np.concatenate([real, noise]))
    schedule = build_schedule(construction.kinds, fast=True)
    log2n = params.n.bit_length() - 1
    for frame in range(len(channel)):
        decoder, result = decode(construction, channel[frame][None, :], trace=True)
        expected = reference_accumulated(decoder.trace, 0)
        stopped = decode(construction, channel[frame][None, :], stop=(0, 1))[1]["stopped"][0]
        assert stopped == first_stop(schedule, expected, 0, 1) != NOT_STOPPED
        assert expected[stopped] > 1
        assert all(value <= 1 for value in expected[:stopped])

    # the job view of the same candidates
    table = registers(e2=TailEntry(threshold=1))
    search = blind_search(blind(code, np.concatenate([real, noise]), early_term=1, tail_idx=2),
                          table, PATHS, fast=True)
    stops = decode(construction, channel, stop=(0, 1))[1]["stopped"]
    cycles = leaf_update_cycles(schedule, log2n, PATHS)
    assert search.status == ST_OK and search.cand_pass == 0
    assert search.early_terms == len(channel)
    for entry, leaf in zip(search.entries, stops):
        assert entry.status == ST_EARLY_TERM and entry.cycles == cycles[leaf]
        assert (entry.path, entry.metric, entry.rnti_hit, entry.payload) == (0, 0, 0, None)
    assert search.cycles == sum(cycles[leaf] for leaf in stops)


def test_stop_from_a_middle_leaf():
    params, construction, _, real, noise = frame_set(DCI, 8, DCI_POINT, 37)
    channel = buffers(params, np.concatenate([real, noise]))
    schedule = build_schedule(construction.kinds, fast=True)
    _, plain = decode(construction, channel, keep=True)
    middle = schedule[len(schedule) // 2]
    threshold = int(np.median(plain["accumulated"]))
    for position in (middle.first, middle.first - 1, middle.first + 1):
        _, result = decode(construction, channel, stop=(position, threshold))
        for frame in range(len(channel)):
            assert result["stopped"][frame] == first_stop(
                schedule, plain["accumulated_by_leaf"][frame], position, threshold)
    assert np.any(result["stopped"] != NOT_STOPPED)
    assert np.any(result["stopped"] == NOT_STOPPED)


def test_tail_leaves_are_not_checked():
    params, construction, _, _, noise = frame_set(DCI, 4, DCI_POINT, 38)
    channel = buffers(params, noise)
    schedule = build_schedule(construction.kinds, fast=True, tail_t=TAIL_DCI.t,
                              tail_s=TAIL_DCI.s, fork_cap=TAIL_DCI.forks)
    decoder = FixedDecoder(construction, PATHS, fast=True, tail_t=TAIL_DCI.t,
                           tail_s=TAIL_DCI.s, fork_cap=TAIL_DCI.forks)
    decoder.keep_accumulated = True
    plain = decoder.decode(channel)
    position = params.n - TAIL_DCI.t
    threshold = int(plain["accumulated_by_leaf"][:, -1].min()) - 1
    stopped = FixedDecoder(construction, PATHS, fast=True, tail_t=TAIL_DCI.t, tail_s=TAIL_DCI.s,
                           fork_cap=TAIL_DCI.forks, stop_position=position,
                           stop_threshold=threshold).decode(channel)["stopped"]
    assert any(leaf.tail for leaf in schedule if leaf.first >= position)
    for frame in range(len(channel)):
        leaf = int(stopped[frame])
        assert leaf == first_stop(schedule, plain["accumulated_by_leaf"][frame], position,
                                  threshold) != NOT_STOPPED
        assert not schedule[leaf].tail


def test_stop_cycles_follow_the_sequencer():
    for code, tail in ((DCI, None), (DCI, TAIL_DCI), (SHORT_DCI, None)):
        construction = construct(code_params(*code))
        log2n = construction.params.n.bit_length() - 1
        schedule = build_schedule(construction.kinds, fast=True,
                                  **({} if tail is None else dict(
                                      tail_t=tail.t, tail_s=tail.s, fork_cap=tail.forks)))
        cycles = leaf_update_cycles(schedule, log2n, PATHS)
        assert cycles[-1] == decode_timing(schedule, log2n, PATHS)[0]
        # a leaf updates at the earliest one cycle after the end of its own phases
        for before, after, leaf in zip(cycles, cycles[1:], schedule[1:]):
            assert after - before >= len(leaf_phases(leaf, PATHS)) + 1


# JOBS AND DESCRIPTORS

def test_decode_jobs_are_never_stopped():
    params, _, payloads, real, noise = frame_set(DCI, 4, DCI_POINT, 39)
    stopping = registers(e0=TailEntry(threshold=1), e4=replace(TAIL_DCI, threshold=1))
    plain = registers(e4=TAIL_DCI)
    jobs = [Job(link=LINK_DL, a=40, e=432, rnti_mask=0x01, llrs=raw, tail_en=tail, tail_idx=index)
            for raw in np.concatenate([real, noise]) for tail, index in ((0, 0), (1, 4))]
    batched = decode_jobs(jobs, stopping, PATHS, fast=True)
    expected = decode_jobs(jobs, plain, PATHS, fast=True)
    for job, got, want in zip(jobs, batched, expected):
        alone = decode_job(job, stopping, PATHS, fast=True)
        for result in (got, alone):
            assert result.status in (ST_OK, ST_CRC_FAIL)
            assert (result.status, result.cycles, result.path, result.metric) == (
                want.status, want.cycles, want.path, want.metric)
    assert sum(result.status == ST_OK for result in batched) >= 2

    # ET_EN is a reserved bit of the other descriptors
    dci = dict(link=LINK_DL, a=40, e=432)
    assert decode_job(Job(early_term=1, llrs=real[0], **dci), stopping, PATHS).status == (
        ST_PARAM_ERR)
    assert job_precheck(Job(ring=RING_ENCODE, early_term=1, **dci)) == ST_PARAM_ERR
    assert job_precheck(blind(DCI, real[:1], early_term=1)) is None


def test_enable_clear_ignores_the_threshold():
    _, _, _, real, noise = frame_set(DCI, 4, DCI_POINT, 40)
    raws = np.concatenate([real, noise])
    stopping = registers(e6=TailEntry(position=0, threshold=1))
    off = blind_search(blind(DCI, raws, tail_idx=6), stopping, PATHS, fast=True)
    plain = blind_search(blind(DCI, raws, tail_idx=6), registers(), PATHS, fast=True)
    on = blind_search(blind(DCI, raws, tail_idx=6, early_term=1), stopping, PATHS, fast=True)
    assert entry_fields(off) == entry_fields(plain)
    assert (off.status, off.cand_pass, off.cycles, off.early_terms) == (
        plain.status, plain.cand_pass, plain.cycles, 0)
    assert on.early_terms == len(raws) and on.cycles < off.cycles


def test_without_tail_mode_and_with_an_unwritten_entry():
    params, construction, payloads, real, noise = frame_set(DCI, 6, CLEAN, 41)
    channel = buffers(params, np.concatenate([real, noise]))
    _, plain = decode(construction, channel)
    raws = np.concatenate([real, noise])
    count = len(real)

    # a threshold between the real DCIs and the noise, both from the model
    highest_real = int(plain["accumulated"][:count].max())
    threshold = highest_real + 1
    assert plain["accumulated"][count:].min() > threshold

    # the build without tail mode still copies P and THETA, and leaves T and S unused
    table = registers(e9=replace(TAIL_DCI, threshold=threshold))
    search = blind_search(blind(DCI, raws, early_term=1, tail_idx=9), table, PATHS, fast=True,
                          supported_tail=False)
    assert search.status == ST_OK and search.cand_pass == count
    assert search.early_terms == len(noise)
    for entry, payload in zip(search.entries, payloads):
        assert entry.status == ST_OK and entry.payload.tolist() == payload.tolist()
    untailed = blind_search(blind(DCI, real), registers(), PATHS, fast=True)
    assert entry_fields(search)[:count] == entry_fields(untailed)
    tailed = blind(DCI, raws, early_term=1, tail_idx=9, tail_en=1)
    assert blind_search(tailed, table, PATHS, fast=True, supported_tail=False).status == (
        ST_UNSUPPORTED)

    # the default build with an entry never written stops nothing
    for supported_tail in (True, False):
        unwritten = blind_search(blind(DCI, raws, early_term=1, tail_idx=11), registers(),
                                 PATHS, fast=True, supported_tail=supported_tail)
        off = blind_search(blind(DCI, raws, tail_idx=11), registers(), PATHS, fast=True)
        assert unwritten.cand_pass == count and unwritten.early_terms == 0
        assert entry_fields(unwritten) == entry_fields(off)
        assert unwritten.cycles == off.cycles


def test_descriptor_status_with_stopped_candidates():
    _, _, _, real, noise = frame_set(DCI, 2, CLEAN, 42)
    table = registers(e1=TailEntry(threshold=500))
    search = blind_search(blind(DCI, np.concatenate([real, noise]), early_term=1, tail_idx=1),
                          table, PATHS, fast=True)
    statuses = [entry.status for entry in search.entries]
    assert statuses == [ST_OK, ST_OK, ST_EARLY_TERM, ST_EARLY_TERM]
    assert search.status == ST_OK and search.cand_pass == 2
    assert search.cycles == sum(entry.cycles for entry in search.entries)

    # an error entry beside stopped ones makes CAND_ERR, and retries stay a parameter error
    job = blind(DCI, np.concatenate([real, noise]), early_term=1, tail_idx=1)
    job.candidates.append(Job(link=LINK_DL, a=8, e=432, llrs=real[0]))
    result = blind_search(job, table, PATHS, fast=True)
    assert result.status == ST_CAND_ERR and result.early_terms == 2
    assert [entry.status for entry in result.entries][-1] == ST_PARAM_ERR
    retried = blind(DCI, real, early_term=1, tail_idx=1, retries=1)
    assert blind_search(retried, table, PATHS, fast=True).status == ST_PARAM_ERR


# SEARCH

def test_search_reads_the_stops_of_the_decoder():
    # the search takes every stop from one decode per frame, which must agree with the
    # decoder and the job model stopping on their own
    options = SimpleNamespace(tail=False)
    code = etsearch.Code(DCI, options)
    params, construction, _, real, noise = frame_set(DCI, 4, DCI_POINT, 43)
    raws = np.concatenate([real, noise])
    _, plain = decode(construction, buffers(params, raws), keep=True)
    thresholds = sorted(set(int(value) for value in plain["accumulated"]))
    for position in (0, code.positions()[len(code.positions()) // 2]):
        for threshold in (0, 1, thresholds[2], thresholds[-1]):
            stops = code.stops(plain["accumulated_by_leaf"], position, threshold)
            _, result = decode(construction, buffers(params, raws), stop=(position, threshold))
            assert np.array_equal(stops, result["stopped"])
            table = registers(e7=TailEntry(position=position, threshold=threshold))
            search = blind_search(blind(DCI, raws, early_term=1, tail_idx=7), table, PATHS,
                                  fast=True)
            assert [entry.cycles for entry in search.entries] == list(code.frame_cycles(stops))


def test_search_finds_the_lowest_passing_threshold():
    code = etsearch.Code(SHORT_DCI, SimpleNamespace(tail=False))
    rng = np.random.default_rng(44)
    leaves = len(code.schedule)
    real = np.cumsum(rng.integers(0, 6, (400, leaves)), axis=1)
    noise = np.cumsum(rng.integers(0, 9, (100, leaves)), axis=1)
    frame_set = SimpleNamespace(real=real, noise=noise, errors=rng.random(400) < 0.02,
                                frames=400, allowed=0.01)
    for position in code.positions():
        found = etsearch.lowest_threshold(code, frame_set, position)
        passing = [threshold for threshold in range(1, int(real.max()) + 1)
                   if etsearch.judge(code, frame_set, position, threshold)["passed"]]
        assert found == passing[0]
        assert all(threshold in passing for threshold in range(found, int(real.max()) + 1))
    states = etsearch.search(code, frame_set)
    assert [state["noise_cycles"] for state in states] == sorted(
        state["noise_cycles"] for state in states)
