import numpy as np
import pytest

import gen_cases
from cfec_model.job import ST_OK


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
    assert statuses("unsupported")[0] == [0x08] * 5 + [0x00]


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
