import json

import pytest

from cfec_model.code import LINK_DL, code_params, construct
from cfec_model.schedule import TAIL_WHOLE
from tailsearch import LoggedTrials, candidates, schedule_cycles, search_trails, step_back

CODE = (LINK_DL, 40, 108)


def price(kinds, t, s, rule, cap):
    return schedule_cycles(kinds, t, s, rule, cap)


# STEP-BACK ORDER

def test_step_back_keeps_first_pass():
    states = ["a", "b", "c", "d"]
    outcomes = {"a": False, "b": False, "c": True, "d": True}
    state, tried = step_back(states, outcomes.get)
    assert state == "c"
    assert tried == [("a", False), ("b", False), ("c", True)]


def test_step_back_none_passes():
    state, tried = step_back(["a", "b"], lambda state: False)
    assert state is None and len(tried) == 2


def test_candidates_best_first():
    kinds = construct(code_params(*CODE)).kinds
    trails = [
        ("whole", 1, [(24, (), True), (32, (), True), (48, (), False), (48, (81,), True),
                      (56, (81,), False), (56, (81, 73), False)]),
        ("whole", 2, [(48, (81,), True), (56, (81,), False), (56, (81, 73), True)]),
    ]
    states = candidates(kinds, trails, price)
    cycles = [price(kinds, *state) for state in states]
    assert cycles == sorted(cycles)
    assert states[-1] == (0, (), TAIL_WHOLE, 0)

    # rejected states never come back, accepted ones all do
    assert (48, (), TAIL_WHOLE, 1) not in states
    assert (56, (81,), TAIL_WHOLE, 2) not in states
    for state in [(24, (), TAIL_WHOLE, 1), (32, (), TAIL_WHOLE, 1), (48, (81,), TAIL_WHOLE, 1),
                  (48, (81,), TAIL_WHOLE, 2), (56, (73, 81), TAIL_WHOLE, 2)]:
        assert state in states

    # the fabricated outcomes step back from the best two to the third
    failing = set(states[:2])
    state, tried = step_back(states, lambda state: state not in failing)
    assert state == states[2] and len(tried) == 3


# TRAIL FROM A SEARCH LOG

def test_trail_replayed_from_log(tmp_path):
    log = tmp_path / "search_seed7.txt"
    log.write_text("\n".join([
        "DL 40/108: Es/N0 0.05 dB, 100 frames, seed 7, tail off FER 0.0100",
        "    whole-c1   T=24 S=-: 1/0, bound 0.00100, pass (1 s)",
        "    whole-c1   T=32 S=-: 1/0, bound 0.00100, pass (1 s)",
        "    whole-c1   T=48 S=-: 9/0, bound 0.09000, fail (1 s)",
        "    whole-c1   T=48 S=81: 1/0, bound 0.00100, pass (1 s)",
        "    whole-c1   T=56 S=81: 9/0, bound 0.09000, fail (1 s)",
        "    whole-c1   T=56 S=81,73: 9/0, bound 0.09000, fail (1 s)",
        ""]))
    (tmp_path / "search_seed7.json").write_text(json.dumps({"whole-c1": {"full": [
        {"code": list(CODE), "code_name": "DL 40/108"}]}}))
    trails = search_trails(str(tmp_path / "search_seed7.json"))
    rule, cap, trail = trails[CODE][0]
    assert (rule, cap) == ("whole", 1)
    assert [passed for _, _, passed in trail] == [True, True, False, True, False, False]


def test_missing_outcome_raises():
    replay = LoggedTrials(CODE, [("whole", 1, 24, (), True)])
    assert replay.accepts(24, (), "whole", 1)
    with pytest.raises(KeyError):
        replay.accepts(48, (81,), "whole", 1)
