from dataclasses import dataclass

from .schedule import (LEAF_INFO, LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC,
                       MAX_FAST_LOG2)

MACRO_STAGE = 7             # first stage held in macros
WIDE_STAGE = 6              # 32 f/g results per row
ORDER_LAT = 5               # least-reliable search
SORT_STEP = 3               # fork step, launch to survivors
TAIL_LAT = 3                # tail leaf, issue to update
TAIL_READ = 64              # LLRs per cycle when a larger tail node reads its stage vector
FLIP_EXTRA = 3              # flipped fork step, second sorter pass

# cycle categories
F_STEP = "F"
G_STEP = "G"
COMBINE = "combine"
ISSUE = "issue"
SEARCH = "search"
FORK = "fork"
ONE = "one"
STAGE_GAP = "gap"
MACRO_PORT = "macro"
UPDATE_HOLD = "hold"
FETCH_WAIT = "fetch"
LEAF_PIPE = "pipe"
TAIL_WAIT = "tail"
LAST_UPDATE = "last"
CATEGORIES = (F_STEP, G_STEP, COMBINE, ISSUE, SEARCH, FORK, ONE, STAGE_GAP, MACRO_PORT,
              UPDATE_HOLD, FETCH_WAIT, LEAF_PIPE, TAIL_WAIT, LAST_UPDATE)
BUBBLES = (STAGE_GAP, MACRO_PORT, UPDATE_HOLD, FETCH_WAIT, LEAF_PIPE, TAIL_WAIT, LAST_UPDATE)


@dataclass(frozen=True)
class Timing:
    """Leaf and sequencer costs. RTL below holds those of the RTL."""

    tail_latency: int = TAIL_LAT
    tail_hold: bool = True          # a macro read after a tail update waits one more cycle
    tail_quick: tuple = ()          # tail leaf kinds updated the cycle after their issue


# tail leaves whose decision needs no reduction over the leaf
NO_REDUCTION = (LEAF_RATE0, LEAF_INFO, LEAF_RATE1, LEAF_PC)

RTL = Timing(tail_quick=NO_REDUCTION)

(IDLE, FETCH, COMBINE_ST, STEP, LOAD, LEAF, DRAIN) = range(7)


def fork_steps(kind, log2size, paths, cap=0):
    path_bits = (paths - 1).bit_length()
    if kind == LEAF_RATE1:
        steps = paths - 1 if log2size >= path_bits else 1 << log2size
    elif kind == LEAF_SPC:
        steps = paths - 1 if log2size >= path_bits else (1 << log2size) - 1
    elif kind in (LEAF_REP, LEAF_INFO):
        return 1
    else:
        return 0
    return min(steps, cap) if cap else steps


def leaf_phases(leaf, paths, timing=RTL):
    """Categories of the cycles between a leaf's issue and its update, update excluded."""
    if leaf.tail:
        reads = max(1, leaf.size // TAIL_READ)
        latency = 1 if leaf.kind in timing.tail_quick else timing.tail_latency
        return [TAIL_WAIT] * (latency - 1 + reads - 1)
    forks = [FORK] * (SORT_STEP * fork_steps(leaf.kind, leaf.log2size, paths, leaf.fork_cap))
    if leaf.kind == LEAF_RATE1:
        return [SEARCH] * ORDER_LAT + forks
    if leaf.kind == LEAF_SPC:
        return [SEARCH] * ORDER_LAT + [ONE] + forks
    if leaf.kind == LEAF_INFO:
        return forks
    if leaf.kind == LEAF_REP:
        return [LEAF_PIPE] + forks
    if leaf.kind == LEAF_RATE0 and leaf.log2size > 0:
        return [ONE] * 2
    return []


def decode_timing(schedule, log2n, paths=8, timing=RTL, updates_at=None):
    """Cycle-by-cycle replay of the decoder sequencer over a leaf schedule.

    Returns the decode cycles (first step to the update of the last leaf) and the cycles per
    category. Leaves above 64 bits are tail nodes read from their own stage vector. A list
    given as updates_at receives the decode cycles up to the update of every leaf, in order.
    """
    leaves = list(schedule)
    code_length = 1 << log2n
    state = FETCH
    stage = g = row = comb_top = gap = 0
    wr_pipe = [False, False]
    upd_wait = False
    fetch_index = 0
    fetch_pending = fetch_done = buf_valid = False
    buf = cur = None
    cur_last = False
    updates = {}
    inflight = None
    counting = False
    counts = dict.fromkeys(CATEGORIES, 0)
    cycles = 0
    last_seen = False
    now = 0

    def ctz(value):
        return (value & -value).bit_length() - 1 if value else log2n

    while True:
        upd = updates.pop(now, None)
        upd_valid = upd is not None
        src_ch = stage == log2n
        src_macro = stage >= MACRO_STAGE and not src_ch
        dst_macro = stage > MACRO_STAGE
        row_last = (1 << (stage - WIDE_STAGE)) - 1 if stage > WIDE_STAGE else 0
        hold_combine = upd_wait and not upd_valid
        hold_step = upd_wait and not (upd_valid and not (src_macro and upd.hold))
        macro_blocked = src_macro and wr_pipe[1]
        fetch = (state in (FETCH, COMBINE_ST, STEP, LOAD, LEAF) and not buf_valid
                 and not fetch_pending and not fetch_done and fetch_index < len(leaves))

        load_g = False
        if buf is not None and buf_valid:
            buf_ctz = ctz(buf.first)
            if buf.first == 0 and buf.log2size == log2n:
                load_state, load_stage = LOAD, log2n
            elif buf.first == 0:
                load_state, load_stage = STEP, log2n
            elif buf_ctz > cur.log2size:
                load_state, load_stage = COMBINE_ST, cur.log2size + 1
            else:
                load_state, load_stage, load_g = STEP, buf_ctz + 1, True

        state_nxt, stage_nxt, g_nxt, row_nxt, comb_nxt = state, stage, g, row, comb_top
        gap_nxt = gap - 1 if gap else 0
        issue_step = issue_combine = issue_leaf = issue_load = load_leaf = False
        label = None

        if state == FETCH:
            load_leaf = buf_valid
            label = FETCH_WAIT
        elif state == COMBINE_ST:
            if gap == 0 and not hold_combine:
                issue_combine = True
                label = COMBINE
                if stage == comb_top:
                    state_nxt, stage_nxt, g_nxt, row_nxt = STEP, comb_top + 1, True, 0
                else:
                    stage_nxt = stage + 1
        elif state == STEP:
            if gap == 0 and not hold_step and not macro_blocked:
                issue_step = True
                label = G_STEP if g else F_STEP
                if row == row_last:
                    row_nxt = 0
                    if stage - 1 == cur.log2size:
                        state_nxt = LEAF
                        # a tail node above 64 bits reads its vector after the macro write
                        if cur.log2size > MAX_FAST_LOG2 and dst_macro:
                            gap_nxt = 2
                    else:
                        stage_nxt, g_nxt = stage - 1, False
                        gap_nxt = 2 if dst_macro else 1
                else:
                    row_nxt = row + 1
            elif gap:
                label = STAGE_GAP
            elif hold_step and upd_valid:
                label = UPDATE_HOLD
            elif macro_blocked:
                label = MACRO_PORT
        elif state == LOAD:
            issue_load = True
            state_nxt = LEAF
            label = F_STEP
        elif state == LEAF:
            if gap == 0:
                issue_leaf = True
                label = ISSUE
                if cur_last:
                    state_nxt = DRAIN
                elif buf_valid:
                    load_leaf = True
                else:
                    state_nxt = FETCH
            else:
                label = STAGE_GAP
        elif state == DRAIN:
            if upd_valid:
                label = LAST_UPDATE
                last_seen = True

        if load_leaf:
            state_nxt, stage_nxt, g_nxt, row_nxt = load_state, load_stage, load_g, 0
            comb_nxt = buf_ctz

        # waiting on an issued leaf outranks the sequencer's own reason
        if upd_wait and not upd_valid:
            issued, phases = inflight
            label = phases[now - issued - 1]

        first_issue = (issue_step or issue_load) and not counting
        if first_issue or counting:
            cycles += 1
            counts[label] += 1
        if upd_valid and updates_at is not None:
            updates_at.append(cycles)
        if last_seen:
            break

        # registers
        if issue_leaf:
            phases = leaf_phases(cur, paths, timing)
            updates[now + len(phases) + 1] = Update(hold=not cur.tail or timing.tail_hold)
            inflight = (now, phases)
            upd_wait = True
        elif upd_valid:
            upd_wait = False
        if first_issue:
            counting = True
        if fetch_pending:
            buf = leaves[fetch_index]
            end = buf.first + buf.size
            fetch_index += 1
            buf_valid = True
            fetch_done = end == code_length
        elif load_leaf:
            buf_valid = False
        if load_leaf:
            cur = buf
            cur_last = buf.first + buf.size == code_length
        fetch_pending = fetch
        wr_pipe = [issue_step and dst_macro, wr_pipe[0]]
        state, stage, g, row, comb_top, gap = state_nxt, stage_nxt, g_nxt, row_nxt, comb_nxt, gap_nxt
        now += 1
        if now > 100000:
            raise RuntimeError("sequencer replay does not end")

    return cycles, counts


def leaf_update_cycles(schedule, log2n, paths=8, timing=RTL):
    """Decode cycles of a block stopped at the update of each leaf of its schedule."""
    updates_at = []
    cycles = decode_timing(schedule, log2n, paths, timing, updates_at)[0]
    if len(updates_at) != len(schedule) or updates_at[-1] != cycles:
        raise RuntimeError("sequencer replay gives %d updates for %d leaves"
                           % (len(updates_at), len(schedule)))
    return updates_at


def attempt_cycles(cycles, attempt):
    """Decode cycles of an attempt from those of attempt 0."""
    return cycles + FLIP_EXTRA if attempt else cycles


@dataclass(frozen=True)
class Update:
    hold: bool
