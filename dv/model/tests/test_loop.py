import numpy as np
import pytest

from cfec_model.code import LINK_DL, LINK_UL, code_params
from cfec_model.encoder import codeword_llrs, encode
from cfec_model.job import Job, Registers, decode_job

FIXED = [(LINK_DL, 40, 432), (LINK_UL, 200, 1024), (LINK_DL, 25, 112), (LINK_DL, 25, 111),
         (LINK_UL, 38, 112), (LINK_DL, 40, 513), (LINK_UL, 200, 1025), (LINK_UL, 361, 1088),
         (LINK_UL, 361, 1089), (LINK_UL, 16, 216), (LINK_UL, 12, 40), (LINK_DL, 140, 170)]


def random_codes(seed, count):
    rng = np.random.default_rng(seed)
    codes = []
    while len(codes) < count:
        link = int(rng.integers(0, 2))
        a = int(rng.integers(12, 141 if link == LINK_DL else 400))
        e = int(rng.integers(a, 3 * a + 200))
        if code_params(link, a, e).valid:
            codes.append((link, a, e))
    return codes


@pytest.mark.parametrize("paths", [2, 4, 8])
@pytest.mark.parametrize("fast", [False, True])
def test_noiseless_loop(paths, fast):
    rng = np.random.default_rng(100 + paths + 10 * fast)
    registers = Registers()
    registers.rnti[3] = (0xBEEF, True)
    for link, a, e in FIXED + random_codes(paths * 2 + fast, 6):
        payload = rng.integers(0, 2, a).astype(np.int8)
        codeword, _, _ = encode(link, a, e, payload, 0xBEEF)
        job = Job(link=link, a=a, e=e, llrs=codeword_llrs(codeword, 31))
        result = decode_job(job, registers, paths, fast=fast, supported_segmentation=True)
        assert result.status == 0, (link, a, e)
        assert np.array_equal(result.payload, payload), (link, a, e)
        assert result.metric == 0
        if link == LINK_DL:
            assert (result.rnti_hit, result.rnti_idx, result.rnti) == (1, 3, 0xBEEF)


@pytest.mark.parametrize("fast", [False, True])
def test_noisy_decode_holds_invariants(fast):
    rng = np.random.default_rng(5)
    registers = Registers()
    registers.rnti[0] = (0x1234, True)
    for link, a, e, snr in ((LINK_DL, 40, 432, -7.0), (LINK_UL, 200, 1024, -4.0),
                            (LINK_UL, 16, 216, -2.0)):
        for _ in range(3):
            payload = rng.integers(0, 2, a).astype(np.int8)
            codeword, _, _ = encode(link, a, e, payload, 0x1234)
            sigma = np.sqrt(1 / (2 * 10 ** (snr / 10)))
            llr = 2 * ((1 - 2 * codeword) + sigma * rng.standard_normal(e)) / sigma ** 2
            raw = np.clip(np.round(llr * 2), -128, 127).astype(np.int16)
            job = Job(link=link, a=a, e=e, llrs=raw)
            result = decode_job(job, registers, 8, fast=fast, check=True)
            assert result.status in (0, 1)
            for block in result.blocks:
                live = block["metric"][block["live"]]
                assert live.min() == 0 and live.max() <= 1023
