from statistics import NormalDist

import numpy as np
import pytest

from budget import CODE_SET, PRICING_ARCH, SHORT_LEAF, TAIL_TABLES, code_budget, leaf_cycles
from cfec_model.code import FROZEN, LINK_DL, LINK_UL, code_params, construct
from cfec_model.decoder import FixedDecoder
from cfec_model.encoder import encode
from cfec_model.ratematch import recover, scale_llrs
from cfec_model.schedule import (LEAF_INFO, LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC,
                                 TAIL_RULES, TAIL_SPLIT, TAIL_WHOLE, Leaf, build_schedule,
                                 node_kind)
from fer import RNTI, batch_encode, run_chunk
from tailsearch import (TAIL_SPLIT_S, Z_95, allowed_excess, excess_bound, paired_counts, search,
                        split_s_schedule, tail_steps)


def holds(leaf, entries):
    return any(leaf.first <= x < leaf.first + leaf.size for x in entries)


def noisy_channel(construction, count, seed, sigma=0.9):
    params = construction.params
    rng = np.random.default_rng(seed)
    payloads = rng.integers(0, 2, (count, params.a)).astype(np.int64)
    codewords = batch_encode(params, construction, payloads)
    llr = 2 * ((1.0 - 2.0 * codewords) + sigma * rng.standard_normal(codewords.shape)) / sigma ** 2
    raw = np.clip(np.round(4 * llr), -128, 127)
    return recover(scale_llrs(raw), params.n, params.mode, params.link)


# SCHEDULE RULES

@pytest.mark.parametrize("code", CODE_SET)
def test_whole_rule_keeps_leaves(code):
    kinds = construct(code_params(*code)).kinds
    n = len(kinds)
    plain = build_schedule(kinds, fast=True)
    for t, s in ((n // 8 + 3, ()), (n // 4, (n - 5, n - n // 8 + 1)), (n, (1, n // 2))):
        leaves = build_schedule(kinds, fast=True, tail_t=t, tail_s=s, tail_rule=TAIL_WHOLE)
        assert [(x.first, x.log2size, x.kind) for x in leaves] == \
            [(x.first, x.log2size, x.kind) for x in plain]
        for leaf in leaves:
            assert leaf.tail == (leaf.first >= n - t and not holds(leaf, s))


def test_rules_differ_only_at_the_boundary():
    kinds = construct(code_params(LINK_UL, 200, 1024)).kinds
    split = build_schedule(kinds, fast=True, tail_t=40, tail_s=(1000,), tail_rule=TAIL_SPLIT)
    whole = build_schedule(kinds, fast=True, tail_t=40, tail_s=(1000,), tail_rule=TAIL_WHOLE)
    assert len(split) > len(whole)
    assert [leaf for leaf in split if leaf.first < 976] == [leaf for leaf in whole
                                                            if leaf.first < 976]
    assert [leaf.tail for leaf in whole if leaf.first >= 976] == [False, False]
    for leaf in split:
        assert leaf.tail == (leaf.first >= 984 and not holds(leaf, (1000,)))


def test_tail_steps():
    kinds = construct(code_params(LINK_DL, 40, 432)).kinds
    split = tail_steps(kinds, TAIL_SPLIT)
    assert [entry for _, entry in split] == [i for i in range(511, -1, -1) if kinds[i] != FROZEN]
    whole = tail_steps(kinds, TAIL_WHOLE)
    assert whole[:3] == [(496, 496), (488, 489), (484, 485)]
    assert tail_steps(kinds, TAIL_SPLIT_S) == whole


class BadLeaves:
    """Stands in for the frame-error runs: a trial fails while a listed leaf is in the tail."""

    def __init__(self, kinds, bad):
        self.kinds, self.bad = kinds, bad

    def errors(self, t, s, rule):
        leaves = build_schedule(self.kinds, fast=True, tail_t=t, tail_s=s, tail_rule=rule)
        return sum(1 for leaf in leaves if leaf.tail and self.bad(leaf.first))

    def accepts(self, t, s, rule, cap=0):
        return self.errors(t, s, rule) == 0


@pytest.mark.parametrize("s_max", [4, 8])
def test_greedy_search(s_max):
    kinds = construct(code_params(LINK_DL, 40, 432)).kinds
    trials = BadLeaves(kinds, lambda first: first == 488 or first < 470)
    t, s, trail = search(trials, TAIL_WHOLE, s_max)
    assert (t, s) == (40, (489,))
    # S fills up at four, and a retry with a fifth entry fails on a Rate-0 leaf below 470
    assert max(len(entries) for _, entries, _ in trail) == {4: 4, 8: 5}[s_max]
    assert not trail[-1][2]
    assert trials.errors(t, s, TAIL_WHOLE) == 0


# PAIRED FRAMES

def test_paired_counts():
    off = np.array([0, 1, 1, 0, 0, 1, 0], dtype=bool)
    on = np.array([1, 1, 0, 0, 1, 1, 0], dtype=bool)
    assert paired_counts(off, on) == (2, 1)
    assert paired_counts(on, on) == (0, 0)


def test_excess_bound():
    assert Z_95 == pytest.approx(NormalDist().inv_cdf(0.95), abs=1e-6)
    assert excess_bound(0, 0, 1000) == 0.0
    assert excess_bound(40, 10, 10000) == pytest.approx(0.0041620, abs=1e-7)
    assert excess_bound(10, 40, 10000) < 0 < excess_bound(40, 10, 10000)
    assert excess_bound(41, 10, 10000) > excess_bound(40, 10, 10000)

    # mean and variance of the per-frame differences
    rng = np.random.default_rng(6)
    off = rng.random(5000) < 0.02
    on = np.where(rng.random(5000) < 0.05, ~off, off)
    difference = on.astype(float) - off.astype(float)
    expected = difference.mean() + Z_95 * np.sqrt(difference.var() / difference.size)
    assert excess_bound(*paired_counts(off, on), 5000) == pytest.approx(expected, rel=1e-9)


def test_allowed_excess():
    at = np.zeros(1000, dtype=bool)
    at[:10] = True
    low = at.copy()
    low[500:504] = True
    assert allowed_excess(low, at, 1000) == pytest.approx(0.004)


# SPLIT-FOR-S RULE

def could_grow(kinds, leaf, s, boundary):
    size = 2 * leaf.size
    first = leaf.first - leaf.first % size
    if size > 64 or first < boundary or any(first <= x < first + size for x in s):
        return False
    return node_kind(kinds[first:first + size]) is not None


@pytest.mark.parametrize("code", CODE_SET)
def test_split_s_rule(code):
    kinds = construct(code_params(*code)).kinds
    n = len(kinds)
    plain = build_schedule(kinds, fast=True)
    for t in (0, n // 8, n // 2):
        assert split_s_schedule(kinds, t, ()) == build_schedule(kinds, fast=True, tail_t=t,
                                                                tail_rule=TAIL_WHOLE)
    decided = [i for i in range(n) if kinds[i] != FROZEN]
    for t, s in ((n // 4, tuple(decided[-3:])), (n // 8, (n - n // 8, n - 1)),
                 (n // 2, (n // 2 + 1, n // 2 + 2, n - n // 16 + 3))):
        boundary = n - t
        leaves = split_s_schedule(kinds, t, s)
        assert sum(leaf.size for leaf in leaves) == n
        assert [leaf for leaf in leaves if leaf.first + leaf.size <= boundary] == \
            [leaf for leaf in plain if leaf.first + leaf.size <= boundary]
        for leaf in leaves:
            if leaf.first < boundary:
                assert not leaf.tail
                assert leaf in plain or leaf.first + leaf.size <= boundary
            elif holds(leaf, s):
                assert leaf.size == 1 and not leaf.tail
            else:
                assert leaf.tail and not could_grow(kinds, leaf, s, boundary)
        assert {leaf.first for leaf in leaves if not leaf.tail and leaf.first >= boundary} \
            == {x for x in s if x >= boundary}


def test_split_s_keeps_crossing_leaf():
    kinds = construct(code_params(LINK_DL, 40, 432)).kinds
    leaves = split_s_schedule(kinds, 10, (503,))
    assert Leaf(LEAF_RATE1, 4, 496, False) in leaves
    assert not any(leaf.tail for leaf in leaves)


# BUDGET

def test_tail_leaf_price():
    for kind in (LEAF_RATE1, LEAF_SPC, LEAF_REP, LEAF_INFO, LEAF_RATE0, LEAF_PC):
        assert leaf_cycles(Leaf(kind, 4 if kind not in (LEAF_INFO, LEAF_PC) else 0, 0, True),
                           8) == (SHORT_LEAF, 0)
    _, plain = code_budget(LINK_DL, 40, 432, pricing=PRICING_ARCH)
    _, tailed = code_budget(LINK_DL, 40, 432, tail=(16, ()), rule=TAIL_WHOLE, pricing=PRICING_ARCH)
    listed, _ = leaf_cycles(Leaf(LEAF_RATE1, 4, 496, False), 8)
    assert plain["cycles"] - tailed["cycles"] == listed - SHORT_LEAF == 35


@pytest.mark.parametrize("rule", TAIL_RULES)
def test_table_entries(rule):
    table = TAIL_TABLES[rule]
    assert set(table) == set(CODE_SET)
    for code, entry in table.items():
        t, s = entry[:2]
        n = code_params(*code).n
        assert 0 <= t <= n and len(s) <= 8
        assert all(n - t <= x < n for x in s)


# LEAF DECISIONS

def tail_leaf(kind, llr, register=None):
    construction = construct(code_params(LINK_DL, 40, 432))
    decoder = FixedDecoder(construction, 8, fast=True)
    batch = llr.shape[0]
    decoder._start(np.zeros((batch, 512), dtype=np.int16))
    decoder.live[:] = True
    decoder.metric = np.arange(8, dtype=np.int32)[None, :].repeat(batch, axis=0) * 7
    if register is not None:
        decoder.register[:] = register
    before = decoder.metric.copy()
    log2size = int(llr.shape[2]).bit_length() - 1
    beta = decoder._leaf(Leaf(kind, log2size, 448, True), llr.astype(np.int16))
    assert np.array_equal(decoder.metric, before)
    assert decoder.stats["fork_steps"] == 0
    assert np.array_equal(decoder.history[-1][2], decoder.identity)
    return beta


def test_tail_leaf_decisions():
    rng = np.random.default_rng(4)
    llr = rng.integers(-40, 41, (64, 8, 8))
    hard = (llr < 0).astype(np.uint8)

    assert np.array_equal(tail_leaf(LEAF_RATE1, llr), hard)
    assert not tail_leaf(LEAF_RATE0, llr).any()

    total = llr.sum(axis=2)
    repetition = tail_leaf(LEAF_REP, llr)
    assert np.array_equal(repetition, np.repeat((total < 0)[:, :, None], 8, axis=2))

    spc = tail_leaf(LEAF_SPC, llr)
    assert not np.bitwise_xor.reduce(spc, axis=2).any()
    changed = spc != hard
    parity = np.bitwise_xor.reduce(hard, axis=2)
    assert np.array_equal(changed.sum(axis=2), parity)
    least = np.argsort(np.abs(llr), axis=2, kind="stable")[:, :, 0]
    flipped = np.argmax(changed, axis=2)
    assert np.array_equal(flipped[parity == 1], least[parity == 1])

    register = rng.integers(0, 2, (64, 8, 5)).astype(np.uint8)
    pc = tail_leaf(LEAF_PC, llr[:, :, :1], register)
    assert np.array_equal(pc[:, :, 0], register[:, :, 1])


def test_tail_repetition_uses_exact_sum():
    llr = np.array([[[-9, 2, 3, 3]]]).repeat(8, axis=1)
    assert tail_leaf(LEAF_REP, llr).all()
    llr = np.array([[[-7, 2, 3, 3]]]).repeat(8, axis=1)
    assert not tail_leaf(LEAF_REP, llr).any()


# DECODING

@pytest.mark.parametrize("rule", TAIL_RULES)
@pytest.mark.parametrize("code", [(LINK_DL, 40, 432), (LINK_UL, 16, 216), (LINK_UL, 64, 256)])
def test_full_tail_is_sc(code, rule):
    construction = construct(code_params(*code))
    n = construction.params.n
    channel = noisy_channel(construction, 40, 11)
    single = FixedDecoder(construction, 1, fast=True).decode(channel)
    tailed = FixedDecoder(construction, 8, fast=True, tail_t=n, tail_rule=rule).decode(channel)
    assert np.array_equal(tailed["u"][:, 0], single["u"][:, 0])
    assert not tailed["live"][:, 1:].any()
    assert not tailed["metric"].any()


@pytest.mark.parametrize("rule", TAIL_RULES)
def test_tail_keeps_slots_and_metrics(rule):
    construction = construct(code_params(LINK_UL, 200, 1024))
    channel = noisy_channel(construction, 24, 5, sigma=1.1)
    decoder = FixedDecoder(construction, 8, fast=True, tail_t=100, tail_s=(962, 990),
                           tail_rule=rule)
    leaf_step = decoder._leaf
    seen = {"tail": 0, "list": 0}

    def checked(leaf, llr):
        metric, live = decoder.metric.copy(), decoder.live.copy()
        beta = leaf_step(leaf, llr)
        if leaf.tail:
            seen["tail"] += 1
            assert np.array_equal(decoder.metric, metric)
            assert np.array_equal(decoder.live, live)
            assert np.array_equal(decoder.history[-1][2], decoder.identity)
        elif leaf.first >= 924:
            seen["list"] += 1
        return beta

    decoder._leaf = checked
    decoder.decode(channel)
    assert seen["tail"] > 0 and seen["list"] >= 2
    assert decoder.live[:, 1:].any()


def test_batch_encoder_matches_model():
    rng = np.random.default_rng(2)
    for link, a, e in CODE_SET:
        params = code_params(link, a, e)
        construction = construct(params)
        payloads = rng.integers(0, 2, (3, a)).astype(np.int64)
        rows = batch_encode(params, construction, payloads)
        for row, payload in zip(rows, payloads):
            codeword, _, _ = encode(link, a, e, payload.astype(np.int8), RNTI)
            assert np.array_equal(row, codeword)


@pytest.mark.parametrize("rule", TAIL_RULES)
def test_table_decodes_clean_frames(rule):
    for code, entry in TAIL_TABLES[rule].items():
        t, s = entry[:2]
        errors = run_chunk((code, "fixed", 6.0, 40, 3, 4.0, t, s, rule, True, 8))
        assert not errors.any()


def test_split_s_decodes():
    construction = construct(code_params(LINK_UL, 64, 256))
    channel = noisy_channel(construction, 40, 11)
    single = FixedDecoder(construction, 1, fast=True).decode(channel)
    schedule = split_s_schedule(construction.kinds, 256, ())
    tailed = FixedDecoder(construction, 8, schedule=schedule).decode(channel)
    assert np.array_equal(tailed["u"][:, 0], single["u"][:, 0])

    schedule = split_s_schedule(construction.kinds, 40, (216, 226, 228, 232))
    errors = run_chunk(((LINK_UL, 64, 256), "fixed", 6.0, 40, 3, 4.0, 0, (), TAIL_WHOLE, True,
                        8, schedule))
    assert not errors.any()
