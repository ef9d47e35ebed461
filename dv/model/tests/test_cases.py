import numpy as np
import pytest

import gen_cases
from cfec_model.code import LINK_DL, LINK_UL
from cfec_model.encoder import codeword_llrs, encode
from cfec_model.job import (RING_BLIND, RING_ENCODE, ST_CAND_ERR, ST_CRC_FAIL, ST_LLR_READ_ERR,
                            ST_OK, ST_PARAM_ERR, ST_TABLE_ERR, ST_WRITE_ERR, Job, Registers,
                            blind_search, encode_job, job_precheck)


def statuses(name, paths=2):
    case = gen_cases.build_case(name, gen_cases.default_seed(name), paths)
    return [result.status for result in case.expected], case


def test_stream_faults_follow_the_tag_rules():
    found, case = statuses("stream_faults")
    assert found == [0x02, 0x00, 0x06, 0x00, 0x00, 0x06, 0x06, 0x09, 0x00, 0x00, 0x05, 0x00,
                     0x00, 0x07]
    assert case.stream_drops == 3


def test_error_statuses():
    assert statuses("bus_errors")[0] == [0x02, 0x03, 0x04, 0x00, 0x00, 0x03]
    assert statuses("param_error")[0] == [0x05] * 6 + [0x00, 0x05, 0x00]
    assert statuses("unsupported")[0] == [0x00] * 6 + [0x05]


def test_equal_metric_tie_has_two_winners():
    # At L = 2 a Rate-1 leaf keeps one flip, too few for the two RNTI codewords
    found, case = statuses("equal_metric_tie", 8)
    block = case.expected[0].blocks[0]
    winners = block["passed"] & block["live"]
    assert winners.sum() >= 2
    assert len(set(block["metric"][winners])) < winners.sum()
    assert case.expected[0].path == int(np.flatnonzero(winners)[0])


def test_case_file_round_trip(tmp_path):
    _, case = statuses("dci_noiseless")
    path = gen_cases.write_case(case, 2, str(tmp_path), "test")
    lines = open(path).read().splitlines()
    jobs = [line for line in lines if line.startswith("job ")]
    expects = [line for line in lines if line.startswith("expect ")]
    assert len(jobs) == len(expects) == len(case.jobs)
    llr_bytes = sum(len(line.split()[1]) // 2 for line in lines if line.startswith("llr "))
    assert llr_bytes == sum(job.e for job in case.jobs)
    for result, line in zip(case.expected, expects):
        fields = line.split()
        assert int(fields[1], 16) == result.status == ST_OK
        payload = bytes.fromhex(fields[7])
        bits = np.unpackbits(np.frombuffer(payload, dtype=np.uint8), bitorder="little")
        assert np.array_equal(bits[:len(result.payload)], result.payload)


def test_single_job_extraction():
    case = gen_cases.build_case("random", 5, 2, only_job=3)
    assert len(case.jobs) == 1 and case.name == "random_seed5_job3"
    full = gen_cases.build_case("random", 5, 2)
    assert case.expected[0].status == full.expected[3].status


def test_path_leaves_rebuild_the_selected_path():
    case = gen_cases.Case(name="trace", seed=1, paths=8)
    rng = np.random.default_rng(4)
    job, _ = gen_cases.build_job(rng, gen_cases.LINK_UL, 200, 1024, snr=-4.0)
    result = gen_cases.traced(case, job)
    block = result.blocks[-1]
    steps = gen_cases.chosen_leaves(result)
    u = np.concatenate([step["u"] for step in steps])
    assert np.array_equal(u, block["u"][block["choice"]])
    assert sum(step["leaf"].size for step in steps) == 1024
    assert any(step["leaf"].size > 1 for step in steps)


@pytest.mark.parametrize("name", sorted(gen_cases.FAST_CASES) + sorted(gen_cases.LATENCY_CASES))
def test_directed_cases_build_at_l8(name):
    case = gen_cases.build_case(name, gen_cases.default_seed(name), 8)
    assert case.jobs and len(case.expected) == len(case.jobs)


def blind_descriptor(count, rnti=0x3C5A, **fields):
    rng = np.random.default_rng(count)
    candidates = []
    for index in range(count):
        payload = rng.integers(0, 2, 20).astype(np.int8)
        codeword, _, _ = encode(LINK_DL, 20, 96, payload, rnti)
        candidates.append(Job(link=LINK_DL, a=20, e=96, ring=RING_BLIND,
                              llrs=codeword_llrs(codeword, 31)))
    return Job(link=LINK_DL, a=20, e=96, ring=RING_BLIND, candidates=candidates, **fields)


def blind_registers():
    registers = Registers()
    registers.rnti[5] = (0x3C5A, True)
    return registers


def test_blind_entries_and_completion():
    job = blind_descriptor(6)
    job.candidates[1].faults = [("llr_read", 0)]
    job.candidates[2].a = 11
    job.candidates[3].llrs = -job.candidates[3].llrs
    result = blind_search(job, blind_registers(), 2)
    assert [entry.status for entry in result.entries] == [ST_OK, ST_LLR_READ_ERR, ST_PARAM_ERR,
                                                          ST_CRC_FAIL, ST_OK, ST_OK]
    assert (result.status, result.cand_pass) == (ST_CAND_ERR, 3)
    assert all(entry.rnti_idx == 5 for entry in result.entries if entry.status == ST_OK)


def test_blind_table_error_and_write_error():
    job = blind_descriptor(5, faults=[("table_read", 2)])
    result = blind_search(job, blind_registers(), 2)
    assert [entry.status for entry in result.entries] == [ST_OK] * 2 + [ST_TABLE_ERR] * 3
    assert (result.status, result.cand_pass) == (ST_CAND_ERR, 2)
    job = blind_descriptor(3, faults=[("result_write", 1)])
    result = blind_search(job, blind_registers(), 2)
    assert (result.status, result.cand_pass) == (ST_WRITE_ERR, 3)


def test_blind_mask_and_descriptor_errors():
    result = blind_search(blind_descriptor(2, rnti_mask=0xDF), blind_registers(), 2)
    assert (result.status, result.cand_pass) == (ST_OK, 0)
    for fields, status in (({"faults": [("count", 0)]}, ST_PARAM_ERR),
                           ({"faults": [("count", 65)]}, ST_PARAM_ERR),
                           ({"faults": [("in_misalign",)]}, ST_PARAM_ERR),
                           ({"tail_en": 1, "faults": [("out_high",)]}, ST_PARAM_ERR)):
        result = blind_search(blind_descriptor(2, **fields), blind_registers(), 2)
        assert (result.status, result.entries) == (status, [])


def test_blind_case_file(tmp_path):
    _, case = statuses("blind_rnti")
    path = gen_cases.write_case(case, 2, str(tmp_path), "test")
    lines = open(path).read().splitlines()
    jobs = [line for line in lines if line.startswith("job ")]
    blind = [line for line in lines if line.startswith("blind ")]
    assert len(jobs) == sum(len(job.candidates) for job in case.jobs)
    assert len(blind) == len(case.jobs)
    for result, line in zip(case.expected, blind):
        assert line.split()[1:] == ["%02x" % result.status, str(result.cand_pass)]


def test_encode_jobs():
    rng = np.random.default_rng(3)
    payload = rng.integers(0, 2, 361).astype(np.int8)
    job = Job(link=LINK_UL, a=361, e=1089, ring=RING_ENCODE, payload=payload)
    result = encode_job(job)
    codeword, _, _ = encode(LINK_UL, 361, 1089, payload)
    assert result.status == ST_OK and np.array_equal(result.payload, codeword)
    assert result.payload[-1] == 0
    for fields, status in (({"faults": [("llr_read", 0)]}, ST_LLR_READ_ERR),
                           ({"faults": [("payload_write",)]}, ST_WRITE_ERR),
                           ({"faults": [("out_misalign",)]}, ST_PARAM_ERR),
                           ({"a": 1707, "payload": None}, ST_PARAM_ERR)):
        options = {"link": LINK_UL, "a": 361, "e": 1089, "ring": RING_ENCODE, "payload": payload}
        options.update(fields)
        assert encode_job(Job(**options)).status == status
    assert job_precheck(job, supported_encoder=False) == 0x08


def test_encode_loop_case():
    _, case = statuses("enc_loop", 8)
    sources = {job.tag: job for job in case.jobs if job.ring == RING_ENCODE}
    for job, result in zip(case.jobs, case.expected):
        if job.source:
            assert np.array_equal(result.payload, sources[job.source].payload)


def test_mixed_case_rules():
    case = gen_cases.build_case("mixed_3", gen_cases.default_seed("mixed_3"), 2)
    stream = [job for job in case.jobs if job.ring == 0 and job.src_stream]
    tags = [job.stream_tag for job in stream]
    assert tags == [(tags[0] + i) % 256 for i in range(len(tags))]
    assert not stream[0].faults
    assert {job.ring for job in case.jobs} == {0, RING_BLIND, RING_ENCODE}
    kinds = {fault[0] for job in case.jobs for fault in job.faults}
    assert {"desc_read", "llr_read", "payload_write", "cpl_write", "in_high", "out_misalign",
            "reserved"} <= kinds
    assert not any(job.tail_idx >= gen_cases.MIXED_TAIL_ENTRIES for job in case.jobs
                   if job.tail_en)


def test_mixed_rnti_pair_differs_in_one_register():
    old = gen_cases.build_case("mixed_rnti", gen_cases.default_seed("mixed_rnti"), 2)
    new = gen_cases.build_case("mixed_rnti_new", gen_cases.default_seed("mixed_rnti_new"), 2)
    assert [job.tag for job in old.jobs] == [job.tag for job in new.jobs]
    changed = [entry for entry in range(8) if old.registers.rnti[entry] != new.registers.rnti[entry]]
    assert changed == [gen_cases.MIXED_RNTI_ENTRY]
    differ = [o.status != n.status for o, n in zip(old.expected, new.expected)]
    assert sum(differ) >= 10
