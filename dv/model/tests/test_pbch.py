import copy

import numpy as np
import pytest
from py3gpp import nrBCH, nrBCHDecode, nrPRBS

from cfec_model import pbch
from cfec_model.job import (KIND_PBCH, RING_BLIND, ST_CRC_FAIL, ST_LLR_READ_ERR, ST_OK,
                            ST_PARAM_ERR, ST_TABLE_ERR, ST_WRITE_ERR, Burst, Job, Registers,
                            blind_search, pbch_search)

EVERY_20_MS = (0, 4, 8, 12)
EVERY_10_MS = (0, 2, 4, 6, 8, 10, 12, 14)
LMAX_CODE = {4: 0, 8: 1, 64: 2}
PBCH_DECODE_CYCLES = 402     # sequencer replay of the K = 56, N = 512 schedule at L = 8


def sfn_payload(rng, sfn, half_frame, extra=(0, 0, 0)):
    """a-bar of a burst of frame sfn, with the SFN MSBs in the MIB."""
    mib = rng.integers(0, 2, pbch.MIB_BITS).astype(np.uint8)
    mib[1:7] = [(sfn >> (9 - bit)) & 1 for bit in range(6)]
    position = 2 * (sfn % 8) + half_frame
    return mib, pbch.payload_bits(mib, position, (sfn >> 3) & 1, extra)


def burst_llrs(rng, payload, cell_id, l_max, magnitude=8, noise=0):
    bits, _ = pbch.pbch_encode(payload, cell_id, l_max)
    llrs = np.where(bits == 0, magnitude, -magnitude)
    if noise:
        llrs = llrs + rng.integers(-noise, noise + 1, llrs.shape)
    return np.clip(llrs, -128, 127)


def pbch_job(bursts, cell_id=0, l_max=8, hypotheses=0xFFFF, **fields):
    return Job(link=0, a=0, e=0, ring=RING_BLIND, kind=KIND_PBCH, bursts=bursts,
               cell_id=cell_id, l_max=LMAX_CODE[l_max], hypotheses=hypotheses, **fields)


def tti_job(rng, t0, offsets, cell_id, l_max, noise=0, hypotheses=0xFFFF, magnitude=8):
    """Bursts at t0 + offset, those past half frame 15 from the next TTI, whose MIB differs."""
    mib = rng.integers(0, 2, pbch.MIB_BITS).astype(np.uint8)
    later = mib.copy()
    later[6] ^= 1
    extra = tuple(int(x) for x in rng.integers(0, 2, 3))
    bursts = []
    for offset in offsets:
        position = t0 + offset
        source = mib if position < pbch.HALF_FRAMES else later
        payload = pbch.payload_bits(source, position % pbch.HALF_FRAMES, 1, extra)
        bursts.append(Burst(llrs=burst_llrs(rng, payload, cell_id, l_max, magnitude, noise),
                            offset=offset))
    expected = pbch.payload_bits(mib, t0, 1, extra)
    return pbch_job(bursts, cell_id, l_max, hypotheses), expected


# PAYLOAD GENERATION

def test_encoder_matches_py3gpp():
    # py3gpp's nrBCH leaves the last three payload bits at 0
    rng = np.random.default_rng(5)
    for trial in range(6):
        l_max = (4, 8, 64)[trial % 3]
        cell_id = int(rng.integers(0, pbch.CELL_ID_MAX + 1))
        sfn, half_frame = int(rng.integers(0, 1024)), int(rng.integers(0, 2))
        mib, payload = sfn_payload(rng, sfn, half_frame)
        reference = nrBCH(mib.astype(int), sfn, half_frame, l_max, 0, cell_id)
        bits, _ = pbch.pbch_encode(payload, cell_id, l_max)
        assert np.array_equal(bits, reference), (l_max, cell_id, sfn, half_frame)


def test_gold_sequence_matches_py3gpp():
    for c_init in (0, 1, 77, 1007, 2 ** 31 - 1):
        assert np.array_equal(pbch.gold_sequence(c_init, 120), nrPRBS(c_init, 120))


def test_decoding_matches_py3gpp():
    # nrBCHDecode descrambles with L_max 8 whatever it is given, so only L_max 8 is compared
    rng = np.random.default_rng(9)
    for t0 in (3, 12):
        cell_id = int(rng.integers(0, pbch.CELL_ID_MAX + 1))
        sfn = 8 * int(rng.integers(0, 128)) + t0 // 2
        mib, payload = sfn_payload(rng, sfn, t0 % 2)
        bits, _ = pbch.pbch_encode(payload, cell_id, 8)
        _, crc, reference, lsbs, half_frame, _ = nrBCHDecode(1.0 - 2.0 * bits, 8, 8, cell_id)
        assert crc[0] == 0
        result = pbch_search(pbch_job([Burst(llrs=np.where(bits == 0, 8, -8), offset=0)],
                                      cell_id), Registers(), 8)
        assert result.status == ST_OK and result.t0 == t0
        assert np.array_equal(result.payload[:24], reference)
        assert np.array_equal(result.payload[24:28], lsbs)
        assert result.payload[28] == half_frame


def test_interleaving_pattern():
    # interleaved positions read from table 7.1.1-1 for the MIB choice bit, the first SFN MSB,
    # the last MIB bit, the SFN 4th and 1st LSB, the half-frame bit and the last three bits
    typed = {0: 1, 1: 16, 7: 4, 23: 31, 24: 10, 25: 6, 26: 24, 27: 7, 28: 0, 29: 5, 30: 3,
             31: 2}
    for index, position in typed.items():
        payload = np.zeros(32, dtype=np.uint8)
        payload[index] = 1
        assert np.flatnonzero(pbch.interleave(payload)).tolist() == [position]
    assert sorted(pbch.PAYLOAD_POSITIONS.tolist()) == list(range(32))
    payload = np.random.default_rng(1).integers(0, 2, 32).astype(np.uint8)
    assert np.array_equal(pbch.deinterleave(pbch.interleave(payload)), payload)


@pytest.mark.parametrize("l_max,step,kept", [(4, 29, (0, 6, 24)), (8, 29, (0, 6, 24)),
                                             (64, 26, (0, 2, 3, 5, 6, 24))])
def test_scrambling(l_max, step, kept):
    cell_id = 613
    gold = pbch.gold_sequence(cell_id, 4 * step)
    table = pbch.scrambling_table(cell_id, l_max)
    scrambled = [index for index in range(32) if index not in kept]
    for v in range(4):
        assert not table[v, list(kept)].any()
        assert np.array_equal(table[v, scrambled], gold[v * step:(v + 1) * step])


def test_last_three_bits_round_trip():
    # scrambled for L_max 4 and 8, sent as they are for 64
    rng = np.random.default_rng(4)
    for l_max in (4, 8, 64):
        payload = pbch.payload_bits(rng.integers(0, 2, 24), 9, 1, (1, 0, 1))
        if l_max == 64:
            a = pbch.interleave(payload)
            positions = list(pbch.SSB_POSITIONS)
            assert np.array_equal(pbch.scramble(a, 33, l_max)[positions], a[positions])
        job = pbch_job([Burst(llrs=burst_llrs(rng, payload, 33, l_max), offset=0)], 33, l_max)
        result = pbch_search(job, Registers(), 8)
        assert result.status == ST_OK and np.array_equal(result.payload, payload)


# DIFFERENCE MASKS AND GROUPS

def test_difference_mask_is_codeword_difference():
    rng = np.random.default_rng(12)
    for _ in range(20):
        l_max = (4, 8, 64)[int(rng.integers(0, 3))]
        cell_id = int(rng.integers(0, pbch.CELL_ID_MAX + 1))
        t0 = int(rng.integers(0, 16))
        offset = int(rng.integers(0, 16 - t0))
        mib = rng.integers(0, 2, 24)
        extra = rng.integers(0, 2, 3)
        first, _ = pbch.pbch_encode(pbch.payload_bits(mib, t0, 0, extra), cell_id, l_max)
        later, _ = pbch.pbch_encode(pbch.payload_bits(mib, t0 + offset, 0, extra), cell_id, l_max)
        mask = pbch.difference_mask(pbch.payload_difference(t0, offset, cell_id, l_max))
        assert np.array_equal(first ^ later, mask[np.arange(864) % 512])


def encoded_groups(hypotheses, offsets, cell_id, l_max):
    """Groups found from the encoder's codewords of one MIB, by brute force."""
    mib = np.random.default_rng(0).integers(0, 2, 24)
    keys = {}
    for t0 in range(16):
        if (hypotheses >> t0) & 1:
            count = pbch.included_bursts(t0, offsets)
            words = [pbch.pbch_encode(pbch.payload_bits(mib, t0 + offset, 0), cell_id,
                                      l_max)[0] for offset in offsets[:count]]
            key = (count, b"".join((word ^ words[0]).tobytes() for word in words))
            keys.setdefault(key, []).append(t0)
    return sorted((tuple(members), count) for (count, _), members in keys.items())


@pytest.mark.parametrize("offsets,hypotheses,l_max", [
    (EVERY_20_MS, 0xFFFF, 8), (EVERY_10_MS, 0xFFFF, 4), ((0, 1, 5), 0xFFFF, 64),
    ((0, 3), 0x5A5A, 8), ((0,), 0xFFFF, 8)])
def test_groups(offsets, hypotheses, l_max):
    groups = pbch.group_hypotheses(hypotheses, offsets, 901, l_max)
    found = [(group.members, group.bursts) for group in groups]
    assert found == encoded_groups(hypotheses, offsets, 901, l_max)
    assert [group.first for group in groups] == sorted(group.first for group in groups)


def test_groups_every_20_ms():
    groups = pbch.group_hypotheses(0xFFFF, EVERY_20_MS, 17, 8)
    assert [(group.members, group.bursts) for group in groups] == [
        ((0, 1, 2, 3), 4), ((4, 5, 6, 7), 3), ((8, 9, 10, 11), 2), ((12, 13, 14, 15), 1)]


# COMBINING

def test_combining_arithmetic():
    # position 0 of the circular buffer is sent twice (LLRs 0 and 512): a strong first burst
    # and three weak ones sum to 50 - 36 = 14 at 12 bits, and the shift of 4 bursts halves it
    raw = np.zeros((4, 864), dtype=np.int64)
    raw[0, [0, 512]] = 25
    raw[1:, 0] = -6
    raw[1:, 512] = -6
    masks = np.zeros((4, 512), dtype=np.uint8)
    channel, sums = pbch.combine(raw, masks)
    assert sums[0] == 14 and channel[0] == 7

    # a set mask bit flips both copies of its position
    masks[2, 0] = 1
    channel, sums = pbch.combine(raw, masks)
    assert sums[0] == 38 and channel[0] == 19

    # rounding half up below zero, and saturation after the shift
    assert pbch.round_shift(np.array([-3, -2, 3, 496]), 1).tolist() == [-1, -1, 2, 31]
    assert pbch.round_shift(np.array([-496, 61, 62]), 2).tolist() == [-31, 15, 16]

    # the input saturates at 6 bits before it is summed
    raw = np.full((8, 864), 127, dtype=np.int64)
    channel, sums = pbch.combine(raw, np.zeros((8, 512), dtype=np.uint8))
    assert sums.max() == 16 * 31 and sums.min() == 8 * 31 and channel.max() == 31


def test_combine_shift_rule():
    assert [pbch.combine_shift(count) for count in range(1, 9)] == [0, 1, 1, 1, 2, 2, 2, 2]


# DECISION AND JOBS

def test_every_t0_every_20_ms():
    rng = np.random.default_rng(21)
    for t0 in range(16):
        job, expected = tti_job(rng, t0, EVERY_20_MS, 250 + t0, 8, noise=10)
        result = pbch_search(job, Registers(), 8)
        assert result.status == ST_OK, t0
        assert result.t0 == t0 and np.array_equal(result.payload, expected)
        assert result.combined == pbch.included_bursts(t0, EVERY_20_MS)
        assert result.groups == t0 // 4 + 1
        assert result.cycles == result.groups * PBCH_DECODE_CYCLES


def test_timing_names_an_enabled_member():
    # t0 = 6 shares its group with 4, 5 and 7, and passes only while 6 is enabled
    rng = np.random.default_rng(22)
    job, expected = tti_job(rng, 6, EVERY_20_MS, 40, 8, hypotheses=0xFFFF & ~(1 << 6))
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_CRC_FAIL
    assert result.groups == 4 and result.cycles == 4 * PBCH_DECODE_CYCLES
    job.hypotheses = 1 << 6
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_OK and result.t0 == 6 and result.groups == 1


def test_strong_first_burst_and_three_weak():
    # Three weak bursts of the wrong sign against a strong first one: at a repeated position
    # 50 - 36 keeps the sign, where running 6-bit saturation would give 31 - 36
    rng = np.random.default_rng(23)
    job, expected = tti_job(rng, 1, EVERY_20_MS, 5, 8, magnitude=25)
    for burst in job.bursts[1:]:
        burst.llrs = -np.sign(burst.llrs) * 6
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_OK and np.array_equal(result.payload, expected)
    assert result.combined == 4


@pytest.mark.parametrize("l_max", [4, 64])
def test_other_l_max(l_max):
    rng = np.random.default_rng(24)
    job, expected = tti_job(rng, 9, (0, 2, 6), 1007, l_max, noise=8)
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_OK and result.t0 == 9 and np.array_equal(result.payload, expected)


def test_all_zero_bursts_fail():
    job = pbch_job([Burst(llrs=np.zeros(864, dtype=np.int64), offset=offset)
                    for offset in EVERY_20_MS], cell_id=77)
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_CRC_FAIL and result.groups == 4
    assert pbch_search(job, Registers(), 8, zero_rule=False).status == ST_OK


def test_scaling_of_the_descriptor():
    # SHIFT 3 turns LLRs of 3 into 0, which only the all-zero rule stops
    rng = np.random.default_rng(25)
    job, _ = tti_job(rng, 0, (0,), 3, 8, magnitude=3)
    assert pbch_search(job, Registers(), 8).status == ST_OK
    job.scale_ovr, job.factor, job.shift = 1, 1, 3
    assert pbch_search(job, Registers(), 8).status == ST_CRC_FAIL


def test_outcomes_in_group_order():
    rng = np.random.default_rng(26)
    job, expected = tti_job(rng, 5, EVERY_20_MS, 600, 8)
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_OK and result.group_trail == [ST_CRC_FAIL, ST_OK]

    # an error after the passing group is never reached
    job.faults = [("llr_read", 2)]
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_OK and result.t0 == 5 and result.groups == 2

    # an error on the passing group or before it is the first outcome
    job.faults = [("llr_read", 1)]
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_LLR_READ_ERR and result.groups == 1
    assert result.cycles == PBCH_DECODE_CYCLES and result.payload is None
    job.faults = [("llr_read", 0)]
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_LLR_READ_ERR and result.groups == 0 and result.cycles == 0

    job.faults = [("table_read", 2)]
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_TABLE_ERR and result.cycles == 0
    job.faults = [("result_write",)]
    result = pbch_search(job, Registers(), 8)
    assert result.status == ST_WRITE_ERR and result.cycles == 2 * PBCH_DECODE_CYCLES


def test_parameter_errors():
    base = tti_job(np.random.default_rng(27), 2, EVERY_20_MS, 100, 8, hypotheses=1 << 2)[0]

    def fresh():
        return copy.deepcopy(base)

    assert blind_search(fresh(), Registers(), 8).status == ST_OK
    changes = [
        ("retries", 1), ("early_term", 1), ("tail_en", 1), ("src_stream", 1),
        ("cell_id", 1008), ("hypotheses", 0), ("l_max", 3), ("kind", 2), ("kind", 3),
    ]
    for name, value in changes:
        job = fresh()
        setattr(job, name, value)
        assert blind_search(job, Registers(), 8).status == ST_PARAM_ERR, name
    for faults in ([("count", 0)], [("count", 9)], [("reserved",)], [("in_misalign",)],
                   [("in_high",)], [("out_misalign",)], [("out_high",)]):
        job = fresh()
        job.faults = faults
        assert blind_search(job, Registers(), 8).status == ST_PARAM_ERR, faults
    for offsets in ((0, 4, 4, 12), (0, 8, 4, 12), (1, 4, 8, 12), (0, 4, 8, 16)):
        job = fresh()
        for burst, offset in zip(job.bursts, offsets):
            burst.offset = offset
        assert blind_search(job, Registers(), 8).status == ST_PARAM_ERR, offsets
    for kind in ("entry_reserved", "llr_misalign", "llr_high"):
        job = fresh()
        job.bursts[3].faults = [(kind,)]
        assert blind_search(job, Registers(), 8).status == ST_PARAM_ERR, kind

    # nine bursts, and eight
    job = fresh()
    job.bursts = [Burst(llrs=job.bursts[0].llrs, offset=offset) for offset in range(9)]
    assert blind_search(job, Registers(), 8).status == ST_PARAM_ERR
    job.bursts = job.bursts[:8]
    assert blind_search(job, Registers(), 8).status != ST_PARAM_ERR

    # the RTL as built takes KIND as a reserved field
    assert blind_search(fresh(), Registers(), 8, supported_pbch=False).status == ST_PARAM_ERR
