import numpy as np
import pytest

from cfec_model.code import (LINK_DL, LINK_UL, MODE_PUNCTURE, MODE_REPEAT, MODE_SHORTEN, PARITY,
                             channel_interleaver, code_params, construct, subblock_map)
from cfec_model.decision import select_path
from cfec_model.decoder import InvariantError, select_survivors
from cfec_model.ratematch import recover, scale_llrs
from cfec_model.stream import Frame, stream_outcomes
from cfec_model.job import Job, ST_LENGTH_ERR, ST_MISSING_FRAME, ST_TIMEOUT


def test_target_codes():
    dci = code_params(LINK_DL, 40, 432)
    assert (dci.n, dci.k, dci.mode, dci.n_pc) == (512, 64, MODE_PUNCTURE, 0)
    uci = code_params(LINK_UL, 200, 1024)
    assert (uci.n, uci.k, uci.mode, uci.crc_bits) == (1024, 211, MODE_REPEAT, 11)


def test_mode_boundary():
    assert code_params(LINK_DL, 25, 112).mode == MODE_PUNCTURE
    assert code_params(LINK_DL, 25, 111).mode == MODE_SHORTEN
    assert code_params(LINK_DL, 40, 513).n == 512
    assert code_params(LINK_DL, 40, 513).mode == MODE_REPEAT


@pytest.mark.parametrize("e,last", [(1088, 544), (1089, 544)])
def test_segmentation(e, last):
    params = code_params(LINK_UL, 361, e)
    assert params.segmented and params.blocks == 2
    assert (params.a_block, params.filler, params.k, params.e_block) == (181, 1, 192, last)
    assert params.n == 512
    assert not code_params(LINK_UL, 360, 1087).segmented
    assert code_params(LINK_UL, 1013, 1100).segmented


def test_pc_bits():
    params = code_params(LINK_UL, 16, 216)
    assert (params.crc_bits, params.n_pc, params.n_wm) == (6, 3, 1)
    construction = construct(params)
    assert len(construction.pc_positions) == 3
    assert np.sum(construction.kinds == PARITY) == 3
    assert code_params(LINK_UL, 16, 200).n_wm == 0


def test_subblock_pattern():
    pattern = subblock_map(512)
    assert list(pattern[:16]) == list(range(16))
    assert list(pattern[48:52]) == [64, 65, 66, 67]
    assert sorted(pattern) == list(range(512))


def test_channel_interleaver_small():
    assert list(channel_interleaver(5)) == [0, 3, 1, 4, 2]
    assert sorted(channel_interleaver(1024)) == list(range(1024))


def test_puncture_positions():
    llrs = np.arange(1, 433) % 31 + 1
    buffer = recover(llrs, 512, MODE_PUNCTURE, LINK_DL)
    assert np.all(buffer[:80] == 0)
    assert buffer[80] == llrs[0]
    assert buffer[subblock_map(512)[511]] == llrs[431]


def test_shorten_positions():
    llrs = -np.ones(100, dtype=np.int16)
    buffer = recover(llrs, 128, MODE_SHORTEN, LINK_DL)
    shortened = subblock_map(128)[100:]
    assert np.all(buffer[shortened] == 31)
    assert np.sum(buffer == -1) == 100


def test_repetition_saturates_in_arrival_order():
    llrs = np.zeros(32 * 3, dtype=np.int16)
    llrs[[0, 32, 64]] = [31, 31, -31]
    buffer = recover(llrs, 32, MODE_REPEAT, LINK_DL)
    assert buffer[subblock_map(32)[0]] == 0
    llrs[[0, 32, 64]] = [31, -31, 31]
    assert recover(llrs, 32, MODE_REPEAT, LINK_DL)[0] == 31


def test_scaling():
    assert list(scale_llrs([-128, -3, -1, 0, 1, 3, 127], 1, 0)) == [-31, -3, -1, 0, 1, 3, 31]
    assert list(scale_llrs([-3, -2, -1, 1, 2, 3], 1, 1)) == [-1, -1, 0, 1, 1, 2]
    assert list(scale_llrs([100, -100], 5, 4)) == [31, -31]
    assert list(scale_llrs([10], 3, 2)) == [8]


def test_survivor_tie_break():
    metric = np.array([[5, 3, 3, 3, 7, 3, 0, 0]])
    valid = np.array([[1, 1, 1, 1, 1, 1, 0, 0]], dtype=bool)
    order, live = select_survivors(metric, valid, 4)
    assert list(order[0]) == [1, 2, 3, 5]
    order, live = select_survivors(metric, valid, 8 // 1)
    assert list(live[0]) == [True] * 6 + [False] * 2


def test_rank_check_catches_a_bad_sort(monkeypatch):
    import cfec_model.decoder as decoder

    real = np.argsort

    def reversed_sort(values, axis=-1, kind=None):
        return real(values, axis=axis, kind=kind)[..., ::-1]

    monkeypatch.setattr(decoder.np, "argsort", reversed_sort)
    with pytest.raises(InvariantError):
        select_survivors(np.array([[1, 2, 3, 4]]), np.ones((1, 4), dtype=bool), 2)


def test_selection_ties_to_lower_slot():
    passed = np.array([False, True, True, True])
    live = np.array([True, True, True, False])
    metric = np.array([0, 4, 4, 1])
    assert select_path(passed, live, metric) == 1
    assert select_path(np.zeros(4, dtype=bool), live, metric) == -1


def stream_job(tag, *faults):
    return Job(link=LINK_DL, a=40, e=432, src_stream=1, stream_tag=tag, faults=list(faults))


def test_stream_tag_rules():
    jobs = [stream_job(255), stream_job(0, ("frame_drop",)), stream_job(1, ("wrong_tag", 200)),
            stream_job(2, ("no_tlast",)), stream_job(3), stream_job(4, ("frame_drop",))]
    outcome, drops = stream_outcomes(jobs, {}, True)
    assert outcome == {0: "loaded", 1: ST_MISSING_FRAME, 2: "loaded", 3: ST_LENGTH_ERR,
                       4: "loaded", 5: ST_TIMEOUT}
    assert drops == 1


def test_stream_descriptor_error_leaves_stale_frame():
    jobs = [stream_job(7), stream_job(8)]
    outcome, drops = stream_outcomes(jobs, {0: "desc_read"}, False)
    assert outcome == {1: "loaded"} and drops == 1
