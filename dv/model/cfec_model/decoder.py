import numpy as np

from .code import INFO, polar_transform
from .schedule import (LEAF_INFO, LEAF_PC, LEAF_RATE0, LEAF_RATE1, LEAF_REP, LEAF_SPC,
                       TAIL_RULE, build_schedule)

LLR_MAX = 127
METRIC_MAX = 1023
PC_REGISTER = 5
METRIC_NONE = np.iinfo(np.int32).max
KEY_NONE = np.iinfo(np.int64).max
ROTATE_ONCE = np.roll(np.arange(PC_REGISTER), -1)
FLIP_LIST = 8               # entries of a code block's flip list
NO_FLIP = -1
ACCUMULATED_MAX = 65535     # 16-bit sum of the minima that normalization subtracts
NOT_STOPPED = -1


class InvariantError(AssertionError):
    pass


def f_min(a, b):
    magnitude = np.minimum(np.abs(a), np.abs(b))
    return np.where((a < 0) ^ (b < 0), -magnitude, magnitude).astype(np.int16)


def g_sum(a, b, bits):
    total = b.astype(np.int16) + np.where(bits != 0, -a, a).astype(np.int16)
    return np.clip(total, -LLR_MAX, LLR_MAX).astype(np.int16)


def gather(array, index):
    """array (B, L, ...) reordered along the path axis by index (B, L)."""
    return array[np.arange(index.shape[0])[:, None], index]


def select_survivors(metric, valid, paths, check=True, shifted=None):
    """The L smallest valid candidates in (metric, index) order.

    metric and valid are (B, 2L); returns candidate index (B, L) and a live mask. Where
    shifted (B,) is set, the survivors are the candidates ranked L to 2L - 1 instead.
    """
    order, live, _ = rank_survivors(metric, valid, paths, check, shifted)
    return order, live


def rank_survivors(metric, valid, paths, check=True, shifted=None):
    """select_survivors, with the full rank order (B, 2L) as a third result."""
    batch, count = metric.shape
    index = np.arange(count)
    key = np.where(valid, metric.astype(np.int64) * count + index, KEY_NONE)
    ranked = np.argsort(key, axis=1, kind="stable")
    order = ranked[:, :paths]
    if shifted is not None:
        order = np.where(shifted[:, None], ranked[:, paths:2 * paths], order)
    live = gather(valid, order)
    if check:
        # ranks counted from pairwise wins, the way the sorter does it
        ahead = (metric[:, None, :] < metric[:, :, None]) | (
            (metric[:, None, :] == metric[:, :, None]) & (index[None, None, :] < index[None, :, None]))
        rank = np.sum(ahead & valid[:, None, :], axis=2)
        slots = np.arange(paths)[None, :]
        if shifted is not None:
            slots = slots + np.where(shifted, paths, 0)[:, None]
        hit = (rank[:, None, :] == slots[:, :, None]) & valid[:, None, :]
        has = hit.any(axis=2)
        count_wrong = (has != live).any(axis=0)
        pick_wrong = (has & (np.argmax(hit, axis=2) != order)).any(axis=0)
        wrong = np.flatnonzero(count_wrong | pick_wrong)
        if wrong.size:
            if count_wrong[wrong[0]]:
                raise InvariantError("survivor count differs from rank selection")
            raise InvariantError("survivor differs from rank selection")
    return order, live, ranked


def offer_flip(entries, step, gap, size=FLIP_LIST):
    """Offer one fork step to a flip list of (step, gap) entries, in place."""
    if len(entries) < size or gap < entries[-1][1]:
        position = sum(1 for _, held in entries if held <= gap)
        entries.insert(position, (step, gap))
        del entries[size:]
    return entries


def flip_lists(gaps, size=FLIP_LIST):
    """Flip list of every frame from the gaps (B, F) of its fork steps, -1 where none.

    Taking the smallest (gap, step) pairs gives the list that offer_flip builds step by step.
    """
    batch, steps = gaps.shape
    key = np.where(gaps >= 0, gaps.astype(np.int64) * (steps + 1) + np.arange(steps), KEY_NONE)
    order = np.argsort(key, axis=1, kind="stable")[:, :size]
    chosen = np.take_along_axis(gaps, order, axis=1)
    held = chosen >= 0
    step = np.where(held, order, NO_FLIP)
    gap = np.where(held, chosen, NO_FLIP)
    if step.shape[1] < size:
        pad = np.full((batch, size - step.shape[1]), NO_FLIP, dtype=np.int64)
        step, gap = np.concatenate([step, pad], axis=1), np.concatenate([gap, pad], axis=1)
    return step, gap, held.sum(axis=1)


class FixedDecoder:
    """Fixed-point list decoder, batched over frames and paths."""

    def __init__(self, construction, paths, fast=False, tail_t=0, tail_s=(), check=True,
                 schedule=None, tail_rule=TAIL_RULE, fork_cap=0, stop_position=0,
                 stop_threshold=0):
        self.construction = construction
        self.kinds = construction.kinds
        self.n = len(self.kinds)
        self.log2n = self.n.bit_length() - 1
        self.paths = paths
        self.check = check
        if schedule is None:
            schedule = build_schedule(self.kinds, fast=fast, tail_t=tail_t, tail_s=tail_s,
                                      tail_rule=tail_rule, fork_cap=fork_cap)
        self.schedule = schedule
        self.leaf_at = {(leaf.first, leaf.log2size): leaf for leaf in schedule}
        self.leaf_number = {(leaf.first, leaf.log2size): number
                            for number, leaf in enumerate(schedule)}
        self.stop_position = stop_position          # P
        self.stop_threshold = stop_threshold        # THETA, 0 for no check
        self.stats = {"fork_steps": 0, "leaves": 0}
        self.trace = None
        self.keep_accumulated = False               # accumulator after every leaf

    # PATH STATE

    def _start(self, channel):
        batch = channel.shape[0]
        paths = self.paths
        self.batch = batch
        self.alpha = [None] * (self.log2n + 1)
        self.alpha_ptr = [None] * (self.log2n + 1)
        self.alpha[self.log2n] = channel.astype(np.int16)[:, None, :]
        self.left = [None] * (self.log2n + 1)
        self.left_ptr = [None] * (self.log2n + 1)
        self.identity = np.broadcast_to(np.arange(paths), (batch, paths)).copy()
        self.frames = np.arange(batch)
        self.rows = self.frames[:, None]
        self.columns = np.arange(paths)[None, :]
        self.metric = np.zeros((batch, paths), dtype=np.int32)
        self.live = np.zeros((batch, paths), dtype=bool)
        self.live[:, 0] = True
        self.register = np.zeros((batch, paths, PC_REGISTER), dtype=np.uint8)
        self.history = []
        self.forks = []
        self.fork_index = 0
        self.flip_step = np.full(batch, NO_FLIP, dtype=np.int64)
        self.flip_at = set()             # fork steps flipped in some frame
        self.gaps = []
        self.accumulated = np.zeros(batch, dtype=np.int64)
        self.stopped = np.full(batch, NOT_STOPPED, dtype=np.int64)
        self.accumulated_by_leaf = [] if self.keep_accumulated else None
        self.checking = False
        self.current_leaf = NOT_STOPPED
        if self.trace is not None:
            self.trace.clear()

    def _read_alpha(self, stage):
        if stage == self.log2n:
            return np.broadcast_to(self.alpha[stage], (self.batch, self.paths, self.n))
        return gather(self.alpha[stage], self.alpha_ptr[stage])

    def _write_alpha(self, stage, values):
        self.alpha[stage] = values
        self.alpha_ptr[stage] = self.identity.copy()

    def _apply_parents(self, parent):
        for stage in range(self.log2n):
            if self.alpha_ptr[stage] is not None:
                self.alpha_ptr[stage] = gather(self.alpha_ptr[stage], parent)
            if self.left_ptr[stage + 1] is not None:
                self.left_ptr[stage + 1] = gather(self.left_ptr[stage + 1], parent)
        self.register = gather(self.register, parent)

    def _normalize(self):
        low = np.min(np.where(self.live, self.metric, METRIC_NONE), axis=1)
        self.metric = np.where(self.live, self.metric - low[:, None], 0)
        self.accumulated = np.minimum(self.accumulated + low, ACCUMULATED_MAX)
        if self.checking:
            over = (self.accumulated > self.stop_threshold) & (self.stopped == NOT_STOPPED)
            self.stopped[over] = self.current_leaf
        if self.check:
            live_metric = self.metric[self.live]
            if live_metric.size and (live_metric.min() < 0 or live_metric.max() > METRIC_MAX):
                raise InvariantError("metric out of range")

    def _add_metric(self, metric, penalty):
        return np.minimum(metric + penalty, METRIC_MAX)

    def _fork(self, penalty0, penalty1, state):
        """One fork step; penalty0/1 are (B, L); state arrays are reordered in place."""
        paths = self.paths
        base = self.metric
        candidate = np.empty((self.batch, 2 * paths), dtype=np.int32)
        candidate[:, 0::2] = self._add_metric(base, penalty0)
        candidate[:, 1::2] = self._add_metric(base, penalty1)
        valid = np.repeat(self.live, 2, axis=1)
        shifted = self.flip_step == self.fork_index if self.fork_index in self.flip_at else None
        order, live, ranked = rank_survivors(candidate, valid, paths, self.check, shifted)

        # gap of a step that discards a candidate, whose rank L candidate is valid
        cut = ranked[:, paths]
        gap = candidate[self.frames, cut] - candidate[self.frames, ranked[:, paths - 1]]
        self.gaps.append(np.where(valid[self.frames, cut], gap, NO_FLIP))

        parent = np.where(live, order // 2, 0)
        bit = np.where(live, order % 2, 0).astype(np.uint8)
        if self.trace is not None:
            self.forks.append({"candidate": candidate, "valid": valid, "order": order,
                               "live": live, "step": self.fork_index,
                               "shifted": self.flip_step == self.fork_index,
                               "gap": self.gaps[-1]})
        self.metric = np.where(live, gather(candidate, order), 0)
        self.live = live
        for name in state:
            state[name] = gather(state[name], parent)
        self.stats["fork_steps"] += 1
        self.fork_index += 1
        self._normalize()
        return parent, bit

    # LEAVES

    def _leaf(self, leaf, llr):
        size = leaf.size
        batch, paths = self.batch, self.paths
        hard = (llr < 0).astype(np.uint8)
        magnitude = np.abs(llr).astype(np.int32)
        against_zero = np.where(llr < 0, magnitude, 0)
        against_one = np.where(llr > 0, magnitude, 0)
        origin = self.identity.copy()
        kind = leaf.kind
        self.stats["leaves"] += 1
        self.forks = []
        self.current_leaf = self.leaf_number.get((leaf.first, leaf.log2size), NOT_STOPPED)
        self.checking = self.stop_threshold > 0 and leaf.first >= self.stop_position
        if self.trace is not None:
            self.leaf_entry = {"leaf": leaf, "llr": llr.copy(), "live_in": self.live.copy(),
                               "metric_in": self.metric.copy()}

        if kind == LEAF_PC:
            self.register = self.register[:, :, ROTATE_ONCE]
            beta = self.register[:, :, :1].copy()
            if not leaf.tail:
                penalty = np.where(beta[:, :, 0] != hard[:, :, 0], magnitude[:, :, 0], 0)
                self.metric = np.where(self.live, self._add_metric(self.metric, penalty), 0)
                self._normalize()
            self._record(leaf, origin, beta)
            return beta

        if kind == LEAF_RATE0:
            beta = np.zeros((batch, paths, size), dtype=np.uint8)
            if not leaf.tail:
                penalty = against_zero.sum(axis=2)
                self.metric = np.where(self.live, self._add_metric(self.metric, penalty), 0)
                self._normalize()
        elif leaf.tail:
            beta = hard.copy()
            if kind == LEAF_REP:
                total = llr.astype(np.int32).sum(axis=2, keepdims=True)
                beta = np.broadcast_to((total < 0).astype(np.uint8), llr.shape).copy()
            elif kind == LEAF_SPC:
                least = np.argsort(magnitude, axis=2, kind="stable")[:, :, :1]
                parity = np.bitwise_xor.reduce(hard, axis=2)[:, :, None]
                flipped = np.take_along_axis(beta, least, axis=2) ^ parity
                np.put_along_axis(beta, least, flipped, axis=2)
        elif kind == LEAF_INFO:
            state = {"origin": origin}
            _, bit = self._fork(against_zero[:, :, 0], against_one[:, :, 0], state)
            origin = state["origin"]
            beta = bit[:, :, None]
        elif kind == LEAF_REP:
            state = {"origin": origin}
            _, bit = self._fork(against_zero.sum(axis=2), against_one.sum(axis=2), state)
            origin = state["origin"]
            beta = np.repeat(bit[:, :, None], size, axis=2)
        elif kind == LEAF_RATE1:
            beta, origin = self._rate1(hard, magnitude, origin, leaf.fork_cap)
        elif kind == LEAF_SPC:
            beta, origin = self._spc(hard, magnitude, origin, leaf.fork_cap)
        else:
            raise ValueError(kind)

        if kind != LEAF_PC:
            self._apply_parents(origin)
        if size > 1:
            u = polar_transform(beta)
        else:
            u = beta
        self._advance_register(leaf, u)
        self._record(leaf, origin, u)
        return beta

    def _reliability_order(self, magnitude):
        return np.argsort(magnitude, axis=2, kind="stable")

    def _rate1(self, hard, magnitude, origin, cap=0):
        steps = min(self.paths - 1, hard.shape[2])
        if cap:
            steps = min(steps, cap)
        order = self._reliability_order(magnitude)[:, :, :steps]
        state = {"origin": origin, "beta": hard.copy(), "order": order, "magnitude": magnitude}
        rows, columns = self.rows, self.columns
        for step in range(steps):
            position = state["order"][:, :, step]
            weight = state["magnitude"][rows, columns, position]
            _, bit = self._fork(np.zeros_like(weight), weight, state)
            beta = state["beta"]
            position = state["order"][:, :, step]
            beta[rows, columns, position] = beta[rows, columns, position] ^ bit
        return state["beta"], state["origin"]

    def _spc(self, hard, magnitude, origin, cap=0):
        steps = min(self.paths, hard.shape[2])
        if cap:
            steps = min(steps, cap + 1)
        order = self._reliability_order(magnitude)[:, :, :steps]
        rows, columns = self.rows, self.columns
        least = order[:, :, 0]
        least_weight = magnitude[rows, columns, least]
        parity = np.bitwise_xor.reduce(hard, axis=2)
        beta = hard.copy()
        beta[rows, columns, least] = beta[rows, columns, least] ^ parity

        # parity step, one candidate per path
        penalty = np.where(parity != 0, least_weight, 0)
        self.metric = np.where(self.live, self._add_metric(self.metric, penalty), 0)
        self.stats["fork_steps"] += 1
        self._normalize()

        state = {"origin": origin, "beta": beta, "order": order, "magnitude": magnitude,
                 "hard": hard}
        for step in range(1, steps):
            position = state["order"][:, :, step]
            least = state["order"][:, :, 0]
            weight = state["magnitude"][rows, columns, position]
            least_weight = state["magnitude"][rows, columns, least]
            least_flipped = (state["beta"][rows, columns, least]
                             != state["hard"][rows, columns, least])
            flip_cost = weight + np.where(least_flipped, -least_weight, least_weight)
            _, bit = self._fork(np.zeros_like(weight), flip_cost, state)
            beta = state["beta"]
            position = state["order"][:, :, step]
            least = state["order"][:, :, 0]
            for where in (position, least):
                beta[rows, columns, where] = beta[rows, columns, where] ^ bit
        return state["beta"], state["origin"]

    def _advance_register(self, leaf, u):
        # Bit k of the leaf enters after k + 1 turns, so it lands on cell (k + 1) mod 5 of the
        # register as it was, and the turns of the whole leaf are applied once at the end
        size = leaf.size
        info = np.asarray(self.kinds[leaf.first:leaf.first + size]) == INFO
        rounds = -(-(size + 1) // PC_REGISTER)
        lanes = np.zeros(u.shape[:2] + (rounds * PC_REGISTER,), dtype=u.dtype)
        lanes[:, :, 1:size + 1] = np.where(info, u[:, :, :size], 0)
        register = self.register.copy()
        register ^= np.bitwise_xor.reduce(lanes.reshape(u.shape[:2] + (rounds, PC_REGISTER)),
                                          axis=2)
        self.register = register[:, :, (np.arange(PC_REGISTER) + size) % PC_REGISTER]

    def _record(self, leaf, origin, u):
        self.history.append((leaf.first, leaf.size, origin, u.astype(np.uint8)))
        if self.accumulated_by_leaf is not None:
            self.accumulated_by_leaf.append(self.accumulated.copy())
        if self.trace is not None:
            entry = dict(self.leaf_entry)
            entry.update({"origin": origin, "u": u.astype(np.uint8), "forks": self.forks,
                          "live": self.live.copy(), "metric": self.metric.copy()})
            self.trace.append(entry)

    # TREE WALK

    def _node(self, log2size, first):
        leaf = self.leaf_at.get((first, log2size))
        alpha = self._read_alpha(log2size)
        if leaf is not None:
            return self._leaf(leaf, alpha)
        half = 1 << (log2size - 1)
        self._write_alpha(log2size - 1, f_min(alpha[:, :, :half], alpha[:, :, half:]))
        left = self._node(log2size - 1, first)
        self.alpha_ptr[log2size - 1] = None

        self.left[log2size] = left
        self.left_ptr[log2size] = self.identity.copy()
        alpha = self._read_alpha(log2size)
        self._write_alpha(log2size - 1, g_sum(alpha[:, :, :half], alpha[:, :, half:], left))
        if log2size < self.log2n:
            self.alpha_ptr[log2size] = None
        right = self._node(log2size - 1, first + half)
        self.alpha_ptr[log2size - 1] = None

        left = gather(self.left[log2size], self.left_ptr[log2size])
        self.left[log2size] = None
        self.left_ptr[log2size] = None
        return np.concatenate([left ^ right, right], axis=2)

    def decode(self, channel, flip_step=None):
        """channel: (B, N) 6-bit LLRs in codeword order.

        flip_step is None, one fork step for every frame, or (B,) with NO_FLIP for a frame
        decoded without a flip. The flip step is pruned by shifted pruning.

        With a stop threshold, "stopped" names the leaf at which a frame would have stopped, or
        NOT_STOPPED. The batch is still decoded to the end, and the rest of a stopped frame's
        result is of no use.
        """
        channel = np.asarray(channel)
        if channel.ndim == 1:
            channel = channel[None, :]
        self._start(channel)
        if flip_step is not None:
            self.flip_step = np.broadcast_to(np.asarray(flip_step, dtype=np.int64),
                                             (self.batch,))
            self.flip_at = set(int(step) for step in self.flip_step) - {NO_FLIP}
        root = self._node(self.log2n, 0)

        # decided u bits per final slot
        u = np.zeros((self.batch, self.paths, self.n), dtype=np.uint8)
        index = self.identity.copy()
        for first, size, origin, bits in reversed(self.history):
            u[:, :, first:first + size] = gather(bits, index)
            index = gather(origin, index)
        if self.check:
            encoded = polar_transform(u)
            mismatch = np.any(encoded != root, axis=2) & self.live
            if mismatch.any():
                raise InvariantError("re-encoded u differs from the partial sums")
        gaps = (np.stack(self.gaps, axis=1) if self.gaps
                else np.zeros((self.batch, 0), dtype=np.int64))
        flip_steps, flip_gaps, flip_count = flip_lists(gaps)
        result = {"u": u, "metric": self.metric.copy(), "live": self.live.copy(), "beta": root,
                  "fork_count": self.fork_index, "gaps": gaps, "flip_steps": flip_steps,
                  "flip_gaps": flip_gaps, "flip_count": flip_count,
                  "accumulated": self.accumulated.copy(), "stopped": self.stopped.copy()}
        if self.accumulated_by_leaf is not None:
            result["accumulated_by_leaf"] = np.stack(self.accumulated_by_leaf, axis=1)
        return result


def path_leaves(trace, slot, frame=0):
    """The leaves decided by the path that ends in slot, in decoding order.

    Each entry holds the leaf, its LLRs as the path saw them, its u bits and
    its codeword bits.
    """
    steps = []
    for entry in reversed(trace):
        start = int(entry["origin"][frame, slot])
        u = entry["u"][frame, slot]
        steps.append({"leaf": entry["leaf"], "llr": entry["llr"][frame, start],
                      "u": u, "x": polar_transform(u), "entry": entry, "slot": slot,
                      "start": start})
        slot = start
    return steps[::-1]
