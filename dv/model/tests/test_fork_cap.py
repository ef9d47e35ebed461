from types import SimpleNamespace

import numpy as np
import pytest

from budget import TAIL_TABLES, code_budget
from cfec_model.code import FROZEN, INFO, LINK_DL, code_params, construct
from cfec_model.decoder import FixedDecoder
from cfec_model.schedule import (LEAF_INFO, LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC,
                                 TAIL_WHOLE, Leaf, build_schedule)
from cfec_model.timing import NO_REDUCTION, Timing, leaf_phases
from fer import run_chunk
from code_set import CODE_SET, TAIL_TABLE
from tailsearch import entry_text, parse_entry, schedule_cycles, search
from test_tail_rules import noisy_channel


def one_leaf(kinds, kind, cap, llr, paths=4):
    """Decode a code that is a single list leaf."""
    kinds = np.array(kinds)
    log2size = len(kinds).bit_length() - 1
    schedule = [Leaf(kind, log2size, 0, False, cap)]
    decoder = FixedDecoder(SimpleNamespace(kinds=kinds), paths, schedule=schedule)
    result = decoder.decode(np.array([llr], dtype=np.int16))
    live = result["live"][0]
    return ([(tuple(int(b) for b in result["beta"][0, slot]), int(result["metric"][0, slot]))
             for slot in range(paths) if live[slot]], decoder.stats["fork_steps"])


# HAND-CHECKED LEAVES

def test_rate1_cap():
    # hard 0101, least reliable order 1, 3, 2, 0
    llr = [5, -1, 3, -2]
    kinds = [INFO] * 4
    assert one_leaf(kinds, LEAF_RATE1, 1, llr) == ([((0, 1, 0, 1), 0), ((0, 0, 0, 1), 1)], 1)
    assert one_leaf(kinds, LEAF_RATE1, 2, llr) == (
        [((0, 1, 0, 1), 0), ((0, 0, 0, 1), 1), ((0, 1, 0, 0), 2), ((0, 0, 0, 0), 3)], 2)

    # the third step keeps 0111 over 0000 on the tie, by candidate index
    full = ([((0, 1, 0, 1), 0), ((0, 0, 0, 1), 1), ((0, 1, 0, 0), 2), ((0, 1, 1, 1), 3)], 3)
    assert one_leaf(kinds, LEAF_RATE1, 3, llr) == full
    assert one_leaf(kinds, LEAF_RATE1, 0, llr) == full
    assert one_leaf(kinds, LEAF_RATE1, 7, llr) == full


def test_spc_cap():
    # even parity, so the one-candidate step adds nothing
    llr = [5, -1, 3, -2]
    kinds = [FROZEN, INFO, INFO, INFO]
    assert one_leaf(kinds, LEAF_SPC, 1, llr) == ([((0, 1, 0, 1), 0), ((0, 0, 0, 0), 3)], 2)
    full = one_leaf(kinds, LEAF_SPC, 0, llr)
    assert full[1] == 4
    assert one_leaf(kinds, LEAF_SPC, 3, llr) == full

    # odd parity flips the least reliable bit first, and normalization takes its cost off
    assert one_leaf(kinds, LEAF_SPC, 1, [5, -1, 3, 2]) == (
        [((0, 0, 0, 0), 0), ((0, 1, 0, 1), 1)], 2)


# CAPPED DECODE IS THE TRUNCATED ONE

def traced(construction, schedule, channel):
    decoder = FixedDecoder(construction, 8, schedule=schedule)
    decoder.trace = []
    result = decoder.decode(channel)
    return result, decoder.trace


@pytest.mark.parametrize("cap", [1, 2, 3])
def test_cap_truncates_forks(cap):
    code = (LINK_DL, 60, 864)
    construction = construct(code_params(*code))
    t, s = 44, (472, 482, 484, 488)
    plain = build_schedule(construction.kinds, tail_t=t, tail_s=s)
    capped = build_schedule(construction.kinds, tail_t=t, tail_s=s, fork_cap=cap)
    marked = [index for index, leaf in enumerate(capped) if leaf.fork_cap]
    assert [capped[index].first for index in marked] == [472, 482, 484, 488]

    channel = noisy_channel(construction, 32, 5, sigma=1.2)
    _, full_trace = traced(construction, plain, channel)
    _, cap_trace = traced(construction, capped, channel)
    first = marked[0]
    for index in range(first):
        assert np.array_equal(cap_trace[index]["u"], full_trace[index]["u"])
        assert np.array_equal(cap_trace[index]["metric"], full_trace[index]["metric"])

    # the first capped leaf sees the same state and takes the first forks of the full leaf
    entry, full = cap_trace[first], full_trace[first]
    assert np.array_equal(entry["llr"], full["llr"])
    assert len(entry["forks"]) == min(cap, len(full["forks"]))
    for step, fork in enumerate(entry["forks"]):
        for name in ("candidate", "valid", "order", "live"):
            assert np.array_equal(fork[name], full["forks"][step][name])


def test_no_cap_is_unchanged():
    code = (LINK_DL, 40, 216)
    construction = construct(code_params(*code))
    t, s = TAIL_TABLE[code][:2]
    assert build_schedule(construction.kinds, tail_t=t, tail_s=s, fork_cap=0) == \
        build_schedule(construction.kinds, tail_t=t, tail_s=s)

    # a cap at the list size changes no decision
    channel = noisy_channel(construction, 32, 6, sigma=1.2)
    plain = FixedDecoder(construction, 8, fast=True, tail_t=t, tail_s=s).decode(channel)
    loose = FixedDecoder(construction, 8, fast=True, tail_t=t, tail_s=s,
                         fork_cap=7).decode(channel)
    for name in ("u", "metric", "live"):
        assert np.array_equal(plain[name], loose[name])

    # a cap of 1 changes the list on noisy frames
    tight = FixedDecoder(construction, 8, fast=True, tail_t=t, tail_s=s,
                         fork_cap=1).decode(channel)
    assert not np.array_equal(plain["metric"], tight["metric"])


def test_cap_marks():
    kinds = np.array([FROZEN] * 8 + [FROZEN] + [INFO] * 7 + [INFO] * 16)
    leaves = build_schedule(kinds, tail_t=24, tail_s=(10, 20), fork_cap=2)
    assert [(leaf.kind, leaf.first, leaf.tail, leaf.fork_cap) for leaf in leaves] == [
        (LEAF_RATE0, 0, False, 0), (LEAF_SPC, 8, False, 2), (LEAF_RATE1, 16, False, 2)]

    # a leaf that crosses N - T keeps its full list decode
    leaves = build_schedule(kinds, tail_t=20, tail_s=(10,), fork_cap=2)
    assert [(leaf.first, leaf.tail, leaf.fork_cap) for leaf in leaves] == [
        (0, False, 0), (8, False, 0), (16, True, 0)]
    assert build_schedule(kinds, tail_t=0, tail_s=(20,), fork_cap=2) == build_schedule(kinds)


# PRICE

def test_capped_leaf_latency():
    def latency(leaf, timing=Timing()):
        return len(leaf_phases(leaf, 8, timing)) + 1

    for cap, forks in ((0, 7), (1, 1), (2, 2), (3, 3), (9, 7)):
        assert latency(Leaf(LEAF_RATE1, 4, 0, False, cap)) == 6 + 3 * forks
        assert latency(Leaf(LEAF_SPC, 4, 0, False, cap)) == 7 + 3 * forks
    assert latency(Leaf(LEAF_RATE1, 1, 0, False, 3)) == 6 + 3 * 2
    assert latency(Leaf(LEAF_SPC, 2, 0, False, 1)) == 7 + 3


def test_tail_lite_latency():
    lite = Timing(tail_quick=NO_REDUCTION)
    for kind, log2size in ((LEAF_RATE0, 3), (LEAF_RATE1, 4), (LEAF_INFO, 0)):
        assert len(leaf_phases(Leaf(kind, log2size, 0, True), 8, lite)) == 0
    for kind in (LEAF_REP, LEAF_SPC):
        assert len(leaf_phases(Leaf(kind, 3, 0, True), 8, lite)) == 2
    assert len(leaf_phases(Leaf(LEAF_RATE1, 4, 0, False), 8, lite)) == 5 + 21


def test_capped_budget():
    # DL 40/432 at T = 24, S = 496: the Rate-1 leaf of 16 bits loses 6 of its 7 fork steps
    code = (LINK_DL, 40, 432)
    t, s = 24, (496,)
    _, full = code_budget(*code, tail=(t, s))
    _, capped = code_budget(*code, tail=(t, s), fork_cap=1)
    assert full["cycles"] - capped["cycles"] == 3 * 6
    _, entry = code_budget(*code, tail=(t, s, 1))
    assert entry["cycles"] == capped["cycles"]


# GREEDY SEARCH WITH A CAP

class CappedLeaves:
    """A trial fails while a bad leaf is in the tail or a weak leaf is a capped list leaf."""

    def __init__(self, kinds, bad, weak=()):
        self.kinds, self.bad, self.weak = kinds, bad, weak

    def accepts(self, t, s, rule, cap=0):
        for leaf in build_schedule(self.kinds, tail_t=t, tail_s=s, tail_rule=rule, fork_cap=cap):
            if (leaf.tail and self.bad(leaf.first)) or (leaf.fork_cap and leaf.first in self.weak):
                return False
        return True


def test_search_with_cap():
    kinds = construct(code_params(LINK_DL, 40, 432)).kinds
    bad = lambda first: first == 488 or first < 470  # noqa: E731
    assert search(CappedLeaves(kinds, bad), TAIL_WHOLE, 8)[:2] == (40, (489,))

    # capped S leaves are cheap enough that the state with four entries wins
    trials = CappedLeaves(kinds, bad)
    t, s, _ = search(trials, TAIL_WHOLE, 8, 1)
    assert (t, s) == (52, (461, 467, 469, 489))
    assert trials.accepts(t, s, TAIL_WHOLE, 1)
    assert schedule_cycles(kinds, t, s, TAIL_WHOLE, 1) < schedule_cycles(kinds, 40, (489,),
                                                                         TAIL_WHOLE, 1)

    # the retry of the SPC leaf at 488 fails when its capped decode loses frames
    t, s, trail = search(CappedLeaves(kinds, bad, weak=(488,)), TAIL_WHOLE, 8, 1)
    assert (t, s) == (16, ())
    assert trail[-1] == (24, (489,), False)


def test_search_keeps_capped_first_step():
    kinds = construct(code_params(LINK_DL, 40, 432)).kinds
    bad = lambda first: first <= 488  # noqa: E731

    # uncapped, S = 489 at T = 24 is the schedule of T = 16, so the entry is dropped
    assert search(CappedLeaves(kinds, bad), TAIL_WHOLE, 1)[:2] == (16, ())

    # capped, the SPC leaf at 488 saves 6 fork steps and keeps its entry
    assert search(CappedLeaves(kinds, bad), TAIL_WHOLE, 1, 1)[:2] == (24, (489,))


def test_entry_text():
    code = (LINK_DL, 40, 432)
    assert entry_text("whole", code, 24, (496,), 1) == "whole:dl:40:432:24:496:1"
    assert parse_entry("whole:dl:40:432:24:496:1") == ("whole", code, 24, (496,), 1)
    assert parse_entry("whole:dl:40:432:24:496") == ("whole", code, 24, (496,), 0)
    assert parse_entry(entry_text("whole", code, 16, ())) == ("whole", code, 16, (), 0)


def test_configured_table():
    assert set(TAIL_TABLE) == set(CODE_SET)
    for code, (t, s, cap) in TAIL_TABLE.items():
        n = code_params(*code).n
        assert 0 <= t <= n and cap in (0, 1, 2)
        assert len(s) <= 8
        assert all(n - t <= x < n for x in s)
        schedule = build_schedule(construct(code_params(*code)).kinds, tail_t=t, tail_s=s,
                                  fork_cap=cap)
        errors = run_chunk((code, "fixed", 6.0, 40, 3, 4.0, 0, (), TAIL_WHOLE, True, 8, schedule))
        assert not errors.any()
