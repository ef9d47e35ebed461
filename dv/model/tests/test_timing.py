import numpy as np
import pytest

from budget import CODE_SET, PRICING_ARCH, code_budget
from cfec_model.code import FROZEN, INFO
from cfec_model.schedule import (LEAF_INFO, LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC, TAIL_SPLIT_S,
                                 TAIL_WHOLE, Leaf, build_schedule)
from cfec_model.timing import CATEGORIES, RTL, Timing, decode_timing, leaf_phases


def kinds_of(text):
    return np.array([INFO if c == "i" else FROZEN for c in text])


def leaves_of(schedule):
    return [(leaf.kind, leaf.log2size, leaf.first, leaf.tail) for leaf in schedule]


# SCHEDULE OPTIONS

def test_split_s_rule():
    kinds = kinds_of("ffffffff" + "fiiiiiii")
    assert leaves_of(build_schedule(kinds, tail_t=8, tail_s=(10,), tail_rule=TAIL_WHOLE)) == [
        (LEAF_RATE0, 3, 0, False), (LEAF_SPC, 3, 8, False)]
    assert leaves_of(build_schedule(kinds, tail_t=8, tail_s=(10,), tail_rule=TAIL_SPLIT_S)) == [
        (LEAF_RATE0, 3, 0, False), (LEAF_REP, 1, 8, True), (LEAF_INFO, 0, 10, False),
        (LEAF_INFO, 0, 11, True), (LEAF_RATE1, 2, 12, True)]


def test_split_s_keeps_crossing_leaf():
    kinds = kinds_of("ffffffff" + "fiiiiiii")
    whole = build_schedule(kinds, tail_t=6, tail_s=(12,), tail_rule=TAIL_WHOLE)
    assert build_schedule(kinds, tail_t=6, tail_s=(12,), tail_rule=TAIL_SPLIT_S) == whole
    assert leaves_of(whole)[-1] == (LEAF_SPC, 3, 8, False)


def test_large_tail_nodes():
    kinds = kinds_of("f" * 128 + "i" * 128)
    assert leaves_of(build_schedule(kinds, tail_t=128, large_tail=True)) == [
        (LEAF_RATE0, 6, 0, False), (LEAF_RATE0, 6, 64, False), (LEAF_RATE1, 7, 128, True)]
    assert leaves_of(build_schedule(kinds, tail_t=128, tail_s=(200,), large_tail=True)) == [
        (LEAF_RATE0, 6, 0, False), (LEAF_RATE0, 6, 64, False), (LEAF_RATE1, 6, 128, True),
        (LEAF_RATE1, 6, 192, False)]
    assert build_schedule(kinds, tail_t=64) == build_schedule(kinds, tail_t=64, large_tail=True)


def test_frozen_in_list():
    kinds = kinds_of("ffffffff" + "fiiiiiii")
    leaves = build_schedule(kinds, tail_t=16, tail_rule=TAIL_SPLIT_S, frozen_in_list=True)
    assert leaves_of(leaves) == [(LEAF_RATE0, 3, 0, False), (LEAF_SPC, 3, 8, True)]


# SEQUENCER REPLAY

def test_leaf_latencies():
    def latency(kind, log2size, tail=False, timing=RTL):
        return len(leaf_phases(Leaf(kind, log2size, 0, tail), 8, timing)) + 1

    assert latency(LEAF_RATE0, 0) == 1
    assert latency(LEAF_RATE0, 6) == 3
    assert latency(LEAF_INFO, 0) == 4
    assert latency(LEAF_REP, 3) == 5
    assert latency(LEAF_RATE1, 6) == 6 + 3 * 7
    assert latency(LEAF_RATE1, 1) == 6 + 3 * 2
    assert latency(LEAF_SPC, 2) == 7 + 3 * 3
    assert latency(LEAF_SPC, 6, True) == 3
    assert latency(LEAF_REP, 2, True) == 3
    for kind, log2size in ((LEAF_RATE0, 0), (LEAF_RATE0, 5), (LEAF_INFO, 0), (LEAF_RATE1, 6),
                           (LEAF_PC, 0)):
        assert latency(kind, log2size, True) == 1
    assert latency(LEAF_SPC, 8, True) == 6
    assert latency(LEAF_RATE0, 0, True, Timing(tail_latency=1)) == 1


def test_two_leaf_code():
    # F at stage 7 (two rows), Rate-0 leaf, G at stage 7 (two rows), Rate-1 leaf
    schedule = [Leaf(LEAF_RATE0, 6, 0, False), Leaf(LEAF_RATE1, 6, 64, False)]
    cycles, counts = decode_timing(schedule, 7)
    assert cycles == 2 + 1 + 2 + 2 + 1 + 5 + 21 + 1
    assert counts["F"] == 2 and counts["G"] == 2 and counts["issue"] == 2
    assert counts["search"] == 5 and counts["fork"] == 21 and counts["last"] == 1


def test_whole_code_leaf():
    assert decode_timing([Leaf(LEAF_RATE1, 5, 0, False)], 5)[0] == 1 + 1 + 27
    assert decode_timing([Leaf(LEAF_RATE1, 5, 0, True)], 5)[0] == 1 + 1 + 1
    assert decode_timing([Leaf(LEAF_SPC, 5, 0, True)], 5)[0] == 1 + 1 + 3


@pytest.mark.parametrize("code", CODE_SET)
def test_categories_add_up(code):
    for tail in (None, (64, ())):
        _, totals = code_budget(*code, tail=tail)
        assert sum(totals["counts"].values()) == totals["cycles"]
        assert set(totals["counts"]) == set(CATEGORIES)


def test_architecture_pricing_kept():
    _, arch = code_budget(*CODE_SET[2], pricing=PRICING_ARCH)
    assert arch["cycles"] == 628
