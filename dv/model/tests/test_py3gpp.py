import numpy as np
import pytest
from py3gpp import nrCRCEncode, nrPolarEncode, nrRateMatchPolar, nrRateRecoverPolar

from cfec_model.code import LINK_DL, LINK_UL, MODE_REPEAT, code_params, construct
from cfec_model.crc import crc_bits
from cfec_model.encoder import encode
from cfec_model.ratematch import recover


@pytest.mark.parametrize("length,name", [(24, "24C"), (11, "11"), (6, "6")])
def test_crc_matches_py3gpp(length, name):
    rng = np.random.default_rng(length)
    for size in rng.integers(1, 400, 25):
        bits = rng.integers(0, 2, size)
        reference = nrCRCEncode(bits, name)[size:, 0]
        assert np.array_equal(crc_bits(bits, length), reference)


def repetition_cases(rng, count):
    """Random (link, A, E) that py3gpp can encode: E >= N, no PC bits, K <= 164 on the downlink."""
    cases = []
    while len(cases) < count:
        link = int(rng.integers(0, 2))
        a = int(rng.integers(12, 141)) if link == LINK_DL else int(rng.integers(20, 1013))
        e = int(rng.integers(a, 4 * a + 600))
        params = code_params(link, a, e)
        if params.valid and params.mode == MODE_REPEAT and not params.segmented:
            cases.append((link, a, e))
    return cases


def test_encoder_matches_py3gpp_repetition():
    # py3gpp implements repetition only, without PC bits or the channel interleaver, so
    # the comparison stops before channel interleaving and skips A < 20 on the uplink
    rng = np.random.default_rng(7)
    for link, a, e in repetition_cases(rng, 40) + [(LINK_UL, 361, 1088), (LINK_UL, 361, 1089)]:
        payload = rng.integers(0, 2, a).astype(np.int8)
        rnti = int(rng.integers(0, 65536))
        _, stages, params = encode(link, a, e, payload, rnti)
        for stage in stages:
            reference = nrPolarEncode(stage["c"].astype(int), params.n, nmax=params.log2n,
                                      iil=(link == LINK_DL))
            assert np.array_equal(stage["x"], reference), (link, a, e)
            matched = nrRateMatchPolar(reference, params.k, params.e_block)
            assert np.array_equal(stage["selected"], matched), (link, a, e)


def test_recovery_matches_py3gpp_repetition():
    # py3gpp adds repetitions in floating point; inputs of at most 3 keep the model's
    # saturating sums exact
    rng = np.random.default_rng(11)
    for link, a, e in repetition_cases(rng, 30):
        if link == LINK_UL:
            continue
        params = code_params(link, a, e)
        if e > 10 * params.n:
            continue
        llrs = rng.integers(-3, 4, e)
        reference = nrRateRecoverPolar(llrs.astype(float), params.k, params.n,
                                       discardRepetition=False)
        assert np.array_equal(recover(llrs, params.n, params.mode, link), reference)
