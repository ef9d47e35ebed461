from dataclasses import dataclass

import numpy as np

from .code import FROZEN, INFO, PARITY

LEAF_RATE0 = 0
LEAF_RATE1 = 1
LEAF_REP = 2
LEAF_SPC = 3
LEAF_INFO = 4
LEAF_PC = 5
LEAF_NAMES = {LEAF_RATE0: "rate0", LEAF_RATE1: "rate1", LEAF_REP: "rep", LEAF_SPC: "spc",
              LEAF_INFO: "info", LEAF_PC: "pc"}

MAX_FAST_LOG2 = 6

TAIL_SPLIT = "split"
TAIL_WHOLE = "whole"
TAIL_SPLIT_S = "split_s"
TAIL_RULES = (TAIL_SPLIT, TAIL_WHOLE)
TAIL_RULES_ALL = TAIL_RULES + (TAIL_SPLIT_S,)
TAIL_RULE = TAIL_WHOLE

_SCHEDULES = {}


@dataclass(frozen=True)
class Leaf:
    kind: int
    log2size: int
    first: int
    tail: bool
    fork_cap: int = 0       # most fork steps of a list leaf, 0 for no cap

    @property
    def size(self):
        return 1 << self.log2size


def node_kind(segment):
    if len(segment) == 1:
        return {FROZEN: LEAF_RATE0, INFO: LEAF_INFO, PARITY: LEAF_PC}[int(segment[0])]
    if np.any(segment == PARITY):
        return None
    if np.all(segment == FROZEN):
        return LEAF_RATE0
    if np.all(segment == INFO):
        return LEAF_RATE1
    if np.all(segment[:-1] == FROZEN) and segment[-1] == INFO:
        return LEAF_REP
    if segment[0] == FROZEN and np.all(segment[1:] == INFO):
        return LEAF_SPC
    return None


def build_schedule(kinds, fast=True, tail_t=0, tail_s=(), tail_rule=TAIL_RULE, large_tail=False,
                   frozen_in_list=False, fork_cap=0):
    """Depth-first leaf list of the decoding tree.

    A fast node that crosses N - T or holds an index of S is split under the split rule and
    kept whole in list mode under the whole-leaf rule. The split_s rule splits only the nodes
    at or past N - T that hold an index of S, so every S index there becomes a one-bit list leaf.
    With large_tail, a fast node of any size that lies in the tail and holds no index of S is
    one tail leaf. With frozen_in_list, Rate-0 and parity-check leaves are never tail leaves.
    A fork_cap above 0 limits the fork steps of every Rate-1 or SPC list leaf that starts at or
    past N - T, which is one that holds an index of S.
    """
    if tail_rule not in TAIL_RULES_ALL:
        raise ValueError(tail_rule)
    kinds = np.asarray(kinds)

    # The leaves keep the types of tail_t and fork_cap, so these are part of the key
    key = (kinds.dtype.str, kinds.tobytes(), bool(fast), type(tail_t), tail_t,
           frozenset(int(s) for s in tail_s), tail_rule, bool(large_tail), bool(frozen_in_list),
           type(fork_cap), fork_cap)
    if key not in _SCHEDULES:
        _SCHEDULES[key] = tuple(_walk_schedule(kinds, fast, tail_t, tail_s, tail_rule, large_tail,
                                               frozen_in_list, fork_cap))
    return list(_SCHEDULES[key])


def _walk_schedule(kinds, fast, tail_t, tail_s, tail_rule, large_tail, frozen_in_list, fork_cap):
    n = len(kinds)
    boundary = n - tail_t
    special = set(int(s) for s in tail_s)
    leaves = []

    def holds_special(first, size):
        return any(first <= s < first + size for s in special)

    def walk(log2size, first):
        size = 1 << log2size
        segment = kinds[first:first + size]
        in_tail = first >= boundary and not holds_special(first, size)
        kind = None
        if size == 1 or (fast and log2size <= MAX_FAST_LOG2) or (fast and large_tail and in_tail):
            kind = node_kind(segment)
        if kind is not None and size > 1:
            if tail_rule == TAIL_SPLIT:
                crosses = first < boundary <= first + size - 1
                if crosses or holds_special(first, size):
                    kind = None
            elif tail_rule == TAIL_SPLIT_S:
                if first >= boundary and holds_special(first, size):
                    kind = None
        if kind is not None:
            tail = in_tail and not (frozen_in_list and kind in (LEAF_RATE0, LEAF_PC))
            cap = 0
            if fork_cap and first >= boundary and not tail and kind in (LEAF_RATE1, LEAF_SPC):
                cap = fork_cap
            leaves.append(Leaf(kind, log2size, first, tail, cap))
            return
        walk(log2size - 1, first)
        walk(log2size - 1, first + size // 2)

    walk(int(n).bit_length() - 1, 0)
    return leaves


def schedule_summary(leaves):
    counts = {}
    for leaf in leaves:
        key = (LEAF_NAMES[leaf.kind], leaf.size)
        counts[key] = counts.get(key, 0) + 1
    return counts
