import numpy as np
import pytest
from py3gpp import nrCRCEncode, nrPolarEncode

import fer
from cfec_model import job as job_module
from cfec_model.code import LINK_DL, LINK_UL, code_params, construct
from cfec_model.decoder import NO_FLIP, FixedDecoder, flip_lists, offer_flip, rank_survivors
from cfec_model.job import (RING_BLIND, RING_ENCODE, ST_CRC_FAIL, ST_OK, ST_PARAM_ERR, Job,
                            Registers, block_decoder, decode_block, decode_job, decode_jobs,
                            job_precheck)
from cfec_model.ratematch import recover, scale_llrs, select_bits
from cfec_model.schedule import LEAF_INFO, LEAF_RATE1, LEAF_REP, LEAF_SPC
from cfec_model.timing import FLIP_EXTRA, decode_timing

RNTI = 0x5A3C
PATHS = 8
DCI = (LINK_DL, 40, 432)
UCI = (LINK_UL, 200, 1024)
SEGMENTED = (LINK_UL, 361, 1089)
WHOLE_RATE1 = (LINK_UL, 21, 32)     # one Rate-1 leaf of 32 bits, 7 fork steps
SHORT = (LINK_UL, 19, 30)           # N = 32, where retries often pass


def registers():
    table = Registers()
    table.rnti[0] = (RNTI, True)
    return table


def reference_ranking(candidate, valid):
    """Candidate indices of one frame ranked by (metric, c), valid ones only."""
    return sorted((int(candidate[c]), c) for c in range(len(candidate)) if valid[c])


def reference_gap(ranking, paths):
    if len(ranking) <= paths:
        return None
    return ranking[paths][0] - ranking[paths - 1][0]


def traced_decode(construction, channel, flip_step=None, paths=PATHS, **options):
    decoder = FixedDecoder(construction, paths, fast=True, **options)
    decoder.trace = []
    result = decoder.decode(channel[None, :], flip_step)
    forks = [fork for entry in decoder.trace for fork in entry["forks"]]
    return decoder, result, forks


def noisy_frames(code, count, es_n0_db, seed):
    """Payloads and scaled 6-bit LLRs in arrival order, as in make fer."""
    params = code_params(*code)
    construction = construct(params)
    payloads, llr = fer.frames(params, construction, count, es_n0_db, seed)
    raw = np.clip(np.round(llr * fer.LLR_STEP), -128, 127).astype(np.int64)
    return params, construction, payloads, raw


def buffers(params, raw):
    return recover(scale_llrs(raw), params.n, params.mode, params.link)


# FLIP LIST RULE

def test_flip_list_insertion_by_hand():
    entries = []
    for step, gap in ((4, 7), (5, 3), (6, 7), (7, 3), (9, 0)):
        offer_flip(entries, step, gap)
    assert entries == [(9, 0), (5, 3), (7, 3), (4, 7), (6, 7)]

    # a full list takes only a gap below its largest, and drops its last entry
    entries = [(step, 10) for step in range(8)]
    offer_flip(entries, 20, 10)
    assert entries == [(step, 10) for step in range(8)]
    offer_flip(entries, 21, 9)
    assert entries == [(21, 9)] + [(step, 10) for step in range(7)]
    offer_flip(entries, 22, 10)
    assert entries == [(21, 9)] + [(step, 10) for step in range(7)]
    offer_flip(entries, 23, 0)
    assert entries == [(23, 0), (21, 9)] + [(step, 10) for step in range(6)]


def test_flip_list_short_and_sparse():
    # steps that discard nothing carry -1 and never enter
    gaps = np.array([[-1, -1, -1, 5, -1, 2, 5],
                     [-1, -1, -1, -1, -1, -1, -1]])
    steps, held_gaps, count = flip_lists(gaps)
    assert list(count) == [3, 0]
    assert list(steps[0]) == [5, 3, 6] + [NO_FLIP] * 5
    assert list(held_gaps[0]) == [2, 5, 5] + [NO_FLIP] * 5
    assert list(steps[1]) == [NO_FLIP] * 8


def test_flip_list_forms_agree():
    rng = np.random.default_rng(3)
    for _ in range(300):
        length = int(rng.integers(0, 40))
        gaps = rng.integers(-1, 6, (1, length))
        entries = []
        for step in range(length):
            if gaps[0, step] >= 0:
                offer_flip(entries, step, int(gaps[0, step]))
        steps, held_gaps, count = flip_lists(gaps)
        assert count[0] == len(entries)
        assert [(int(s), int(g)) for s, g in zip(steps[0], held_gaps[0])][:count[0]] == entries


@pytest.mark.parametrize("code,es_n0", [(DCI, -7.5), (UCI, -6.5), ((LINK_UL, 16, 216), -8.5)])
def test_flip_list_of_a_decode(code, es_n0):
    # gaps and list rebuilt from the trace by plain sorting and the insertion rule
    params, construction, _, raw = noisy_frames(code, 6, es_n0, 21)
    channel = buffers(params, raw)
    for frame in range(len(channel)):
        decoder, result, forks = traced_decode(construction, channel[frame])
        assert len(forks) == result["fork_count"]
        entries = []
        for step, fork in enumerate(forks):
            assert fork["step"] == step
            ranking = reference_ranking(fork["candidate"][0], fork["valid"][0])
            gap = reference_gap(ranking, PATHS)
            if gap is None:
                assert result["gaps"][0, step] == NO_FLIP
            else:
                assert result["gaps"][0, step] == gap
                offer_flip(entries, step, gap)
            assert list(fork["order"][0][fork["live"][0]]) == [c for _, c in ranking[:PATHS]]
        count = int(result["flip_count"][0])
        held = list(zip(result["flip_steps"][0, :count], result["flip_gaps"][0, :count]))
        assert held == entries
        # the first forks of one, two and four live paths discard nothing
        assert all(step >= 3 for step, _ in entries)


def test_flip_list_shorter_than_eight():
    params = code_params(*WHOLE_RATE1)
    construction = construct(params)
    channel = np.random.default_rng(5).integers(-31, 32, (20, params.n))
    result = FixedDecoder(construction, PATHS, fast=True).decode(channel)
    assert result["fork_count"] == 7
    assert np.all(result["flip_count"] == 4)
    assert np.all(np.sort(result["flip_steps"][:, :4], axis=1) == [3, 4, 5, 6])


# SHIFTED PRUNING

def test_shifted_ranks_by_hand():
    # six live parents (V = 12) at L = 8: ranks 8 to 11 survive, slots 4 to 7 are dead
    metric = np.array([[9, 1, 4, 4, 0, 7, 2, 8, 5, 3, 6, 10, 0, 0, 0, 0]])
    valid = np.array([[True] * 12 + [False] * 4])
    order, live, _ = rank_survivors(metric, valid, 8, shifted=np.array([True]))
    ranking = reference_ranking(metric[0], valid[0])
    assert list(order[0, :4]) == [c for _, c in ranking[8:12]]
    assert list(live[0]) == [True] * 4 + [False] * 4
    order, live, _ = rank_survivors(metric, valid, 8, shifted=np.array([False]))
    assert list(order[0]) == [c for _, c in ranking[:8]] and live.all()


def test_shifted_pruning_below_two_l():
    # at L = 6 the fourth fork step holds four paths, V = 8: ranks 6 and 7 survive
    paths = 6
    params, construction, _, raw = noisy_frames(DCI, 3, -7.0, 8)
    channel = buffers(params, raw)
    for frame in range(len(channel)):
        _, first, forks = traced_decode(construction, channel[frame], paths=paths)
        step = next(index for index, fork in enumerate(forks) if fork["valid"][0].sum() > paths)
        assert forks[step]["valid"][0].sum() == 8
        _, retry, retry_forks = traced_decode(construction, channel[frame], step, paths=paths)
        fork = retry_forks[step]
        ranking = reference_ranking(fork["candidate"][0], fork["valid"][0])
        assert fork["shifted"][0]
        assert list(fork["order"][0, :2]) == [c for _, c in ranking[6:8]]
        assert list(fork["live"][0]) == [True, True] + [False] * 4


@pytest.mark.parametrize("code,es_n0", [(DCI, -7.5), (UCI, -6.5)])
def test_retry_repeats_attempt_zero_up_to_its_step(code, es_n0):
    params, construction, _, raw = noisy_frames(code, 3, es_n0, 33)
    channel = buffers(params, raw)
    for frame in range(len(channel)):
        _, first, forks = traced_decode(construction, channel[frame])
        count = int(first["flip_count"][0])
        for step in first["flip_steps"][0, [0, count - 1]]:
            _, retry, retry_forks = traced_decode(construction, channel[frame], int(step))
            assert retry["fork_count"] == first["fork_count"]
            for before, again in zip(forks[:step], retry_forks[:step]):
                for key in ("candidate", "valid", "order", "live"):
                    assert np.array_equal(before[key], again[key])
            flipped = retry_forks[step]
            assert np.array_equal(flipped["candidate"], forks[step]["candidate"])
            ranking = reference_ranking(flipped["candidate"][0], flipped["valid"][0])
            assert list(flipped["order"][0]) == [c for _, c in ranking[PATHS:2 * PATHS]]
            assert not any(fork["shifted"][0] for fork in retry_forks[:step])
            assert not any(fork["shifted"][0] for fork in retry_forks[step + 1:])


def test_flip_in_tail_mode_counts_list_steps():
    # tail leaves form no fork steps, and the S leaves of the tail keep theirs
    params, construction, _, raw = noisy_frames(DCI, 2, -7.0, 4)
    channel = buffers(params, raw)
    tail = {"tail_t": 44, "tail_s": (469, 473, 483, 485, 496), "fork_cap": 1}
    decoder = FixedDecoder(construction, PATHS, fast=True, **tail)
    list_forks = 0
    for leaf in decoder.schedule:
        steps = 0
        if leaf.tail:
            steps = 0
        elif leaf.kind in (LEAF_INFO, LEAF_REP):
            steps = 1
        elif leaf.kind == LEAF_RATE1:
            steps = min(PATHS - 1, leaf.size)
        elif leaf.kind == LEAF_SPC:
            steps = min(PATHS, leaf.size) - 1
        if leaf.fork_cap:
            steps = min(steps, leaf.fork_cap)
        list_forks += steps
    assert any(leaf.tail for leaf in decoder.schedule)
    assert any(leaf.fork_cap for leaf in decoder.schedule)
    _, first, forks = traced_decode(construction, channel[0], **tail)
    assert first["fork_count"] == list_forks
    last = int(first["flip_steps"][0, 0])
    _, retry, retry_forks = traced_decode(construction, channel[0], last, **tail)
    assert retry_forks[last]["shifted"][0]


# CYCLES

@pytest.mark.parametrize("code", [DCI, UCI, WHOLE_RATE1])
def test_retry_cycles(code):
    params, _, _, raw = noisy_frames(code, 1, -8.0, 2)
    decoder = block_decoder(construct(params), PATHS, fast=True)
    base = decode_timing(decoder.schedule, params.log2n, PATHS)[0]
    buffer = buffers(params, raw)[0]
    first = decode_block(decoder, buffer, [(RNTI, True)])
    assert first["cycles"] == base
    for attempt, (step, _) in enumerate(first["flip_list"][:3], start=1):
        again = decode_block(decoder, buffer, [(RNTI, True)], 0, attempt, step)
        assert again["cycles"] == base + FLIP_EXTRA == base + 3
    if code == DCI:
        assert base + 7 == 452


def test_cycles_saturate(monkeypatch):
    monkeypatch.setattr(job_module, "schedule_cycles", lambda *args: 20000)
    params = code_params(*WHOLE_RATE1)
    failing = failing_whole_rate1(1)[0]
    result = decode_job(Job(link=LINK_UL, a=params.a, e=params.e, llrs=failing, retries=2),
                        Registers(), PATHS, fast=True)
    assert result.retries_run == 2 and result.cycles == 60006
    result = decode_job(Job(link=LINK_UL, a=params.a, e=params.e, llrs=failing, retries=3),
                        Registers(), PATHS, fast=True)
    assert result.retries_run == 3 and result.cycles == 65535


# JOB LOOP

def failing_whole_rate1(count):
    """Random frames of the 32-bit Rate-1 code that fail every attempt."""
    params = code_params(*WHOLE_RATE1)
    rng = np.random.default_rng(12)
    found = []
    while len(found) < count:
        llrs = rng.integers(-31, 32, params.e)
        result = decode_job(Job(link=LINK_UL, a=params.a, e=params.e, llrs=llrs, retries=8),
                            Registers(), PATHS, fast=True)
        if result.status == ST_CRC_FAIL:
            found.append(llrs)
    return found


def test_list_shorter_than_retries():
    params = code_params(*WHOLE_RATE1)
    base = decode_timing(block_decoder(construct(params), PATHS, fast=True).schedule,
                         params.log2n, PATHS)[0]
    for llrs in failing_whole_rate1(3):
        for retries, runs in ((0, 0), (2, 2), (4, 4), (8, 4)):
            result = decode_job(Job(link=LINK_UL, a=params.a, e=params.e, llrs=llrs,
                                    retries=retries), Registers(), PATHS, fast=True)
            assert result.status == ST_CRC_FAIL
            assert result.attempt == runs and result.retries_run == runs
            assert result.cycles == base + runs * (base + 3)
            assert not result.retry_ok
            flips = result.blocks[0]["block_flip_list"]
            assert [outcome["flip_step"] for outcome in result.attempts] == (
                [NO_FLIP] + [step for step, _ in flips[:runs]])


def dci_crc_pass(payload_and_crc, rnti):
    """py3gpp check of a DCI block: CRC24C over 24 ones and the payload, RNTI-masked."""
    payload = payload_and_crc[:-24].astype(int)
    block = nrCRCEncode(np.concatenate([np.ones(24, dtype=int), payload])[:, None], "24C", rnti)
    return np.array_equal(block[-24:, 0], payload_and_crc[-24:])


def py3gpp_dci_frames(count, es_n0_db, seed):
    """DCI frames whose CRC and polar transform come from py3gpp."""
    params = code_params(*DCI)
    construction = construct(params)
    rng = np.random.default_rng(seed)
    payloads = rng.integers(0, 2, (count, params.a))
    codewords = []
    for payload in payloads:
        block = nrCRCEncode(np.concatenate([np.ones(24, dtype=int), payload])[:, None], "24C",
                            RNTI)[24:, 0]
        x = nrPolarEncode(block.astype(int), params.n, nmax=params.log2n, iil=True)
        codewords.append(select_bits(np.asarray(x, dtype=np.uint8)[None, :], params.e,
                                     params.mode)[0])
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (es_n0_db / 10.0)))
    received = (1.0 - 2.0 * np.array(codewords)) + sigma * rng.standard_normal((count, params.e))
    raw = np.clip(np.round(2.0 * received / sigma ** 2 * fer.LLR_STEP), -128, 127)
    return payloads, raw.astype(np.int64)


def test_dci_retries_against_py3gpp():
    payloads, raw = py3gpp_dci_frames(50, -8.0, 17)
    gained = 0
    for frame in range(len(raw)):
        results = {retries: decode_job(Job(link=LINK_DL, a=40, e=432, llrs=raw[frame],
                                           rnti_mask=1, retries=retries),
                                       registers(), PATHS, fast=True, check=False)
                   for retries in (0, 2, 8)}
        plain = results[0]
        assert plain.attempt == 0 and plain.retries_run == 0
        for retries, result in results.items():
            if plain.status == ST_OK:
                # a passing first attempt is never retried
                assert result.attempt == 0 and result.cycles == plain.cycles
                assert np.array_equal(result.payload, plain.payload)
            if result.status == ST_OK:
                crc = np.array([int(result.blocks[0]["u"][result.path][i]) for i in
                                construct(code_params(*DCI)).info_positions])
                bits = np.zeros(64, dtype=int)
                bits[construct(code_params(*DCI)).interleaver] = crc
                assert dci_crc_pass(bits, RNTI)
                assert result.rnti == RNTI and result.rnti_hit == 1
            else:
                assert result.attempt == min(retries, len(result.blocks[0]["block_flip_list"]))
            assert result.retry_ok == (result.status == ST_OK and result.attempt > 0)
        if plain.status != ST_OK and results[8].status == ST_OK:
            gained += np.array_equal(results[8].payload, payloads[frame])
            # a job that passes on retry r ran retries 1 to r
            assert results[8].retries_run == results[8].attempt
            if results[8].attempt <= 2:
                assert results[2].status == ST_OK and results[2].attempt == results[8].attempt
    assert gained > 0


def test_segmented_retries():
    params = code_params(*SEGMENTED)
    assert params.segmented
    rng = np.random.default_rng(9)
    payload = rng.integers(0, 2, params.a).astype(np.int8)
    from cfec_model.encoder import encode
    codeword, _, _ = encode(LINK_UL, params.a, params.e, payload, 0)
    clean = np.where(codeword != 0, -20, 20).astype(np.int64)
    base = decode_timing(block_decoder(construct(params), PATHS, fast=True).schedule,
                         params.log2n, PATHS)[0]

    for block in (0, 1):
        # an inverted block fails every attempt; block 0 is retried first
        llrs = clean.copy()
        piece = slice(block * params.e_block, (block + 1) * params.e_block)
        llrs[piece] = -llrs[piece]
        for retries in (0, 1, 3):
            result = decode_job(Job(link=LINK_UL, a=params.a, e=params.e, llrs=llrs,
                                    retries=retries), Registers(), PATHS, fast=True)
            assert result.status == ST_CRC_FAIL
            assert result.attempt == retries == result.retries_run
            assert [outcome["attempt"] for outcome in result.blocks] == (
                [retries, 0] if block == 0 else [0, retries])
            assert [outcome["choice"] >= 0 for outcome in result.blocks] == [block == 1,
                                                                              block == 0]
            assert result.cycles == 2 * base + retries * (base + 3)

    clean_result = decode_job(Job(link=LINK_UL, a=params.a, e=params.e, llrs=clean, retries=8),
                              Registers(), PATHS, fast=True)
    assert clean_result.status == ST_OK and clean_result.attempt == 0
    assert np.array_equal(clean_result.payload, payload)


def reference_segmented_loop(params, channel, retries):
    """The job loop written out over decode_block: first failing block, one retry at a time."""
    decoder = block_decoder(construct(params), PATHS, fast=True)
    pieces = [buffers(params, channel[b * params.e_block:(b + 1) * params.e_block][None, :])[0]
              for b in range(2)]
    first = [decode_block(decoder, piece, None, b) for b, piece in enumerate(pieces)]
    final = list(first)
    order = [(0, 0), (1, 0)]  # (block, attempt) as run
    while True:
        failing = [b for b in range(2) if final[b]["choice"] < 0]
        if not failing:
            break
        b = failing[0]
        attempt = final[b]["attempt"] + 1
        if attempt > retries or attempt > len(first[b]["flip_list"]):
            break
        final[b] = decode_block(decoder, pieces[b], None, b, attempt,
                                first[b]["flip_list"][attempt - 1][0])
        order.append((b, attempt))
    return final, order


def test_segmented_noisy_against_written_loop():
    params = code_params(*SEGMENTED)
    from cfec_model.encoder import encode
    rng = np.random.default_rng(31)
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (-4.0 / 10.0)))
    seen = set()
    for _ in range(16):
        payload = rng.integers(0, 2, params.a).astype(np.int8)
        codeword, _, _ = encode(LINK_UL, params.a, params.e, payload, 0)
        received = (1.0 - 2.0 * codeword) + sigma * rng.standard_normal(params.e)
        llrs = np.clip(np.round(2.0 * received / sigma ** 2 * fer.LLR_STEP), -128, 127)
        llrs = llrs.astype(np.int64)
        result = decode_job(Job(link=LINK_UL, a=params.a, e=params.e, llrs=llrs, retries=4),
                            Registers(), PATHS, fast=True, check=False)
        final, order = reference_segmented_loop(params, scale_llrs(llrs, 1, 0), 4)
        assert [(o["block"], o["attempt"]) for o in result.attempts] == order
        assert [o["attempt"] for o in result.blocks] == [o["attempt"] for o in final]
        passed = all(o["choice"] >= 0 for o in final)
        assert result.status == (ST_OK if passed else ST_CRC_FAIL)
        assert result.attempt == max(o["attempt"] for o in final)
        assert result.cycles == sum(o["cycles"] for o in result.attempts)
        assert result.retries_run == len(order) - 2
        if passed:
            assert np.array_equal(result.payload, payload)
        seen |= {block for block, attempt in order if attempt}
        if order[-1][0] == 1 and any(block == 0 and attempt for block, attempt in order):
            seen.add("block 1 after block 0")
    assert seen == {0, 1, "block 1 after block 0"}


def reference_job_loop(job, table):
    """The job loop written out over decode_block for any code, one attempt at a time."""
    params = code_params(job.link, job.a, job.e)
    decoder = block_decoder(construct(params), PATHS, fast=True)
    channel = scale_llrs(job.llrs)
    pieces = [recover(channel[b * params.e_block:(b + 1) * params.e_block], params.n,
                      params.mode, params.link) for b in range(params.blocks)]
    first = [decode_block(decoder, piece, table, b) for b, piece in enumerate(pieces)]
    final = list(first)
    ran = list(first)
    while True:
        failing = [b for b in range(params.blocks) if final[b]["choice"] < 0]
        if not failing:
            break
        b = failing[0]
        attempt = final[b]["attempt"] + 1
        if attempt > job.retries or attempt > len(first[b]["flip_list"]):
            break
        final[b] = decode_block(decoder, pieces[b], table, b, attempt,
                                first[b]["flip_list"][attempt - 1][0])
        ran.append(final[b])
    return final, ran


def test_jobs_side_by_side_match_one_by_one():
    # decode_jobs takes attempt 0 of a code's jobs and then every retry due for a block in
    # batches, and keeps the attempts up to the first that passes
    from cfec_model.encoder import encode
    _, _, _, dci = noisy_frames(DCI, 12, -8.5, 71)
    rng = np.random.default_rng(72)
    sigma = np.sqrt(1.0 / (2.0 * 10 ** (-4.0 / 10.0)))
    segmented = []
    for _ in range(9):
        codeword, _, _ = encode(LINK_UL, 361, 1089, rng.integers(0, 2, 361).astype(np.int8), 0)
        received = (1.0 - 2.0 * codeword) + sigma * rng.standard_normal(1089)
        segmented.append(np.clip(np.round(2.0 * received / sigma ** 2 * fer.LLR_STEP), -128,
                                 127).astype(np.int64))
    _, _, _, short = noisy_frames(SHORT, 16, -2.0, 74)
    jobs = [Job(link=LINK_DL, a=40, e=432, llrs=llrs, rnti_mask=1, retries=(0, 2, 8)[n % 3])
            for n, llrs in enumerate(dci)]
    jobs += [Job(link=LINK_UL, a=361, e=1089, llrs=llrs, retries=(4, 8, 0)[n % 3])
             for n, llrs in enumerate(segmented)]
    jobs += [Job(link=LINK_UL, a=19, e=30, llrs=llrs, retries=(8, 3)[n % 2])
             for n, llrs in enumerate(short)]
    batched = decode_jobs(jobs, registers(), PATHS, fast=True)
    early = 0
    for job, result in zip(jobs, batched):
        table = registers().rnti_table(1) if job.link == LINK_DL else None
        final, ran = reference_job_loop(job, table)
        assert [(o["block"], o["attempt"], o["flip_step"]) for o in result.attempts] == [
            (o["block"], o["attempt"], o["flip_step"]) for o in ran]
        passed = all(o["choice"] >= 0 for o in final)
        assert result.status == (ST_OK if passed else ST_CRC_FAIL)
        assert result.attempt == max(o["attempt"] for o in final)
        assert result.cycles == sum(o["cycles"] for o in ran)
        if passed:
            assert result.path == final[-1]["choice"]
            alone = decode_job(job, registers(), PATHS, fast=True)
            assert np.array_equal(result.payload, alone.payload)
        early += any(o["attempt"] and o["choice"] >= 0
                     and o["attempt"] < min(job.retries, len(o["block_flip_list"]))
                     for o in result.blocks)
    assert any(result.retries_run for result in batched[12:21])
    assert early >= 2


# DESCRIPTORS

def test_retries_field_checks():
    dci = dict(link=LINK_DL, a=40, e=432)
    assert job_precheck(Job(retries=8, **dci)) is None
    assert job_precheck(Job(retries=9, **dci)) == ST_PARAM_ERR
    assert job_precheck(Job(retries=15, **dci)) == ST_PARAM_ERR
    candidate = Job(**dci)
    assert job_precheck(Job(ring=RING_BLIND, candidates=[candidate], **dci)) is None
    assert job_precheck(Job(ring=RING_BLIND, candidates=[candidate], retries=1, **dci)) == (
        ST_PARAM_ERR)
    assert job_precheck(Job(ring=RING_ENCODE, retries=1, **dci)) == ST_PARAM_ERR


def test_retries_zero_is_attempt_zero():
    # RETRIES = 0 and RETRIES = 8 agree on every job whose first attempt passes, and
    # RETRIES = 0 never decodes twice
    params, _, _, raw = noisy_frames(UCI, 16, -6.0, 44)
    base = decode_timing(block_decoder(construct(params), PATHS, fast=True).schedule,
                         params.log2n, PATHS)[0]
    for llrs in raw:
        plain = decode_job(Job(link=LINK_UL, a=200, e=1024, llrs=llrs), Registers(), PATHS,
                           fast=True, check=False)
        assert plain.attempt == 0 and plain.retries_run == 0 and plain.cycles == base
        assert len(plain.attempts) == 1
        retried = decode_job(Job(link=LINK_UL, a=200, e=1024, llrs=llrs, retries=8),
                             Registers(), PATHS, fast=True, check=False)
        if plain.status == ST_OK:
            assert retried.attempt == 0 and retried.status == ST_OK
            assert (retried.path, retried.metric) == (plain.path, plain.metric)
            assert np.array_equal(retried.payload, plain.payload)


def test_frame_error_loop_matches_the_job_model():
    # the batched attempts of make fer against decode_job, frame by frame
    params, construction, payloads, raw = noisy_frames(DCI, 40, -8.5, 62)
    decoder = FixedDecoder(construction, PATHS, fast=True, check=False)
    first_pass, payload, _, last, _ = fer.retry_attempts(construction, decoder,
                                                         buffers(params, raw), [(RNTI, True)], 8)
    assert np.any(first_pass > 0)
    for frame, llrs in enumerate(raw):
        result = decode_job(Job(link=LINK_DL, a=40, e=432, llrs=llrs, rnti_mask=1, retries=8),
                            registers(), PATHS, fast=True, check=False)
        if result.status == ST_OK:
            assert first_pass[frame] == result.attempt
            assert np.array_equal(payload[frame], result.payload)
        else:
            assert first_pass[frame] == -1
        assert last[frame] == result.attempt
