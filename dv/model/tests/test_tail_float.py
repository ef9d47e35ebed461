import numpy as np
import pytest

from cfec_model.code import LINK_DL, LINK_UL, code_params, construct
from cfec_model.encoder import codeword_llrs, encode
from cfec_model.float_scl import FloatListDecoder
from cfec_model.job import Job, Registers, TailEntry, decode_job
from cfec_model.decision import check_paths, select_path
from cfec_model.ratematch import recover
from cfec_model.schedule import TAIL_SPLIT, build_schedule


@pytest.mark.parametrize("fast", [False, True])
def test_tail_split_rules(fast):
    construction = construct(code_params(LINK_DL, 40, 432))
    n = 512
    t, s = 150, (380, 420)
    leaves = build_schedule(construction.kinds, fast=fast, tail_t=t, tail_s=s,
                            tail_rule=TAIL_SPLIT)
    assert sum(leaf.size for leaf in leaves) == n
    for leaf in leaves:
        last = leaf.first + leaf.size - 1
        assert last < n - t or leaf.first >= n - t
        inside = [x for x in s if leaf.first <= x <= last]
        assert not inside or leaf.size == 1
        assert leaf.tail == (leaf.first >= n - t and not inside)


@pytest.mark.parametrize("fast", [False, True])
def test_tail_mode_noiseless(fast):
    rng = np.random.default_rng(3)
    registers = Registers()
    registers.rnti[0] = (0x0101, True)
    registers.tail[2] = TailEntry(t=200, s=(400, 450))
    for link, a, e in ((LINK_DL, 40, 432), (LINK_UL, 200, 1024), (LINK_UL, 16, 216)):
        payload = rng.integers(0, 2, a).astype(np.int8)
        codeword, _, _ = encode(link, a, e, payload, 0x0101)
        job = Job(link=link, a=a, e=e, llrs=codeword_llrs(codeword), tail_en=1, tail_idx=2)
        result = decode_job(job, registers, 8, fast=fast, supported_tail=True)
        assert result.status == 0 and np.array_equal(result.payload, payload)


def test_float_list_decoder():
    rng = np.random.default_rng(9)
    for link, a, e in ((LINK_DL, 40, 432), (LINK_UL, 16, 216), (LINK_UL, 30, 100)):
        params = code_params(link, a, e)
        construction = construct(params)
        payloads = rng.integers(0, 2, (6, a)).astype(np.int8)
        buffers = []
        for payload in payloads:
            codeword, _, _ = encode(link, a, e, payload, 0x77)
            buffers.append(recover(codeword_llrs(codeword, 4), params.n, params.mode, link))
        result = FloatListDecoder(construction.kinds, 8).decode(np.array(buffers, dtype=float))
        passed, _, _, decoded = check_paths(construction, result["u"], [(0x77, True)])
        choice = select_path(passed, result["live"], result["metric"])
        for frame in range(len(payloads)):
            assert choice[frame] >= 0
            assert np.array_equal(decoded[frame, choice[frame]], payloads[frame])
