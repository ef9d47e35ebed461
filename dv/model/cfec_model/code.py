from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave

LINK_DL = 0
LINK_UL = 1

MODE_PUNCTURE = 0
MODE_SHORTEN = 1
MODE_REPEAT = 2
MODE_NAMES = {MODE_PUNCTURE: "puncture", MODE_SHORTEN: "shorten", MODE_REPEAT: "repeat"}

FROZEN = 0
INFO = 1
PARITY = 2

A_MIN = 12
A_MAX = {LINK_DL: 140, LINK_UL: 1706}
E_MAX = 8192
N_MAX_LOG2 = {LINK_DL: 9, LINK_UL: 10}
N_MIN_LOG2 = 5

# reliability sequence Q of TS 38.212 table 5.3.1.2-1, least reliable first
RELIABILITY = np.asarray(frozen_pos_table, dtype=np.int64)

SUBBLOCK_PATTERN = np.array([0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
                             12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31])


def ceil_log2(value):
    return int(value - 1).bit_length() if value > 1 else 0


@dataclass(frozen=True)
class CodeParams:
    link: int
    a: int
    e: int
    crc_bits: int
    n_pc: int
    n_wm: int
    segmented: bool
    blocks: int
    a_block: int
    filler: int
    k: int
    e_block: int
    log2n: int
    mode: int
    valid: bool

    @property
    def n(self):
        return 1 << self.log2n


def mother_log2(k, e, link):
    e_log = ceil_log2(e)
    if 8 * e <= 9 * (1 << (e_log - 1)) and 16 * k < 9 * e:
        n1 = e_log - 1
    else:
        n1 = e_log
    n2 = ceil_log2(k) + 3
    return max(min(n1, n2, N_MAX_LOG2[link]), N_MIN_LOG2)


def rate_match_mode(k, e, n):
    if e >= n:
        return MODE_REPEAT
    if 16 * k <= 7 * e:
        return MODE_PUNCTURE
    return MODE_SHORTEN


def code_params(link, a, e):
    if link == LINK_DL:
        crc_bits, n_pc = 24, 0
    elif a < 20:
        crc_bits, n_pc = 6, 3
    else:
        crc_bits, n_pc = 11, 0

    segmented = link == LINK_UL and (a >= 1013 or (a >= 360 and e >= 1088))
    blocks = 2 if segmented else 1
    a_block = -(-a // blocks)
    filler = a_block * blocks - a
    e_block = e // blocks
    k = a_block + crc_bits
    n_wm = 1 if n_pc and e_block - k + 3 > 192 else 0

    valid = (A_MIN <= a <= A_MAX[link] and 0 < e <= E_MAX and e_block >= k + n_pc)
    if e_block > 0:
        log2n = mother_log2(k, e_block, link)
        mode = rate_match_mode(k, e_block, 1 << log2n)
    else:
        log2n, mode = N_MIN_LOG2, MODE_REPEAT
    return CodeParams(link=link, a=a, e=e, crc_bits=crc_bits, n_pc=n_pc, n_wm=n_wm,
                      segmented=segmented, blocks=blocks, a_block=a_block, filler=filler,
                      k=k, e_block=e_block, log2n=log2n, mode=mode, valid=valid)


@lru_cache(maxsize=None)
def subblock_map(n):
    index = np.arange(n)
    return SUBBLOCK_PATTERN[(32 * index) // n] * (n // 32) + index % (n // 32)


@lru_cache(maxsize=None)
def reliability_order(n):
    return RELIABILITY[RELIABILITY < n]


@lru_cache(maxsize=None)
def channel_interleaver(e):
    """Output k of the triangular interleaver takes input index perm[k]."""
    side = 0
    while side * (side + 1) // 2 < e:
        side += 1
    grid = -np.ones((side, side), dtype=np.int64)
    count = 0
    for row in range(side):
        for col in range(side - row):
            if count < e:
                grid[row, col] = count
            count += 1
    columns = grid.T.reshape(-1)
    return columns[columns >= 0]


@lru_cache(maxsize=None)
def input_interleaver(k):
    return np.asarray(polar_precode_interleave(k), dtype=np.int64)


def excluded_positions(k, e, n, mode):
    pattern = subblock_map(n)
    excluded = np.zeros(n, dtype=bool)
    if e >= n:
        return excluded
    if mode == MODE_PUNCTURE:
        excluded[pattern[:n - e]] = True
        if 4 * e >= 3 * n:
            limit = -(-(6 * n - 4 * e) // 8)
        else:
            limit = -(-(9 * n - 4 * e) // 16)
        excluded[:limit] = True
    else:
        excluded[pattern[e:]] = True
    return excluded


@dataclass
class Construction:
    params: CodeParams
    kinds: np.ndarray            # FROZEN, INFO or PARITY per u index
    info_positions: np.ndarray   # ascending, K entries
    pc_positions: np.ndarray
    interleaver: np.ndarray = field(default=None)


@lru_cache(maxsize=None)
def _construct(k, e, log2n, mode, n_pc, n_wm, link):
    n = 1 << log2n
    order = reliability_order(n)
    excluded = excluded_positions(k, e, n, mode)
    candidates = order[~excluded[order]]
    selected = candidates[len(candidates) - (k + n_pc):]
    kinds = np.full(n, FROZEN, dtype=np.int8)
    kinds[selected] = INFO
    pc = []
    if n_pc:
        # selected is least reliable first
        pc.extend(int(x) for x in selected[:n_pc - n_wm])
        if n_wm:
            most_reliable = selected[n_pc:]
            weights = np.array([bin(int(x)).count("1") for x in most_reliable])
            lightest = np.flatnonzero(weights == weights.min())
            pc.append(int(most_reliable[lightest[-1]]))
    pc = np.array(sorted(pc), dtype=np.int64)
    kinds[pc] = PARITY
    info = np.flatnonzero(kinds == INFO)
    interleaver = input_interleaver(k) if link == LINK_DL else None
    return kinds, info, pc, interleaver


def construct(params):
    kinds, info, pc, interleaver = _construct(params.k, params.e_block, params.log2n,
                                              params.mode, params.n_pc, params.n_wm,
                                              params.link)
    return Construction(params=params, kinds=kinds, info_positions=info,
                        pc_positions=pc, interleaver=interleaver)


def pc_register_run(kinds, info_values):
    """Standard parity-check encoding walk: returns u and the parity values."""
    n = len(kinds)
    u = np.zeros(n, dtype=np.int8)
    register = [0] * 5
    position = 0
    for index in range(n):
        register = register[1:] + register[:1]
        if kinds[index] == PARITY:
            u[index] = register[0]
        elif kinds[index] == INFO:
            u[index] = info_values[position]
            position += 1
            register[0] ^= int(u[index])
    return u


@lru_cache(maxsize=None)
def transform_matrix(log2n):
    matrix = np.ones((1, 1), dtype=np.uint8)
    kernel = np.array([[1, 0], [1, 1]], dtype=np.uint8)
    for _ in range(log2n):
        matrix = np.kron(matrix, kernel)
    return matrix


def polar_transform(bits):
    """x = u G over the last axis, in place on a copy, any leading shape."""
    x = np.array(bits, dtype=np.uint8, copy=True)
    n = x.shape[-1]
    span = 1
    while span < n:
        view = x.reshape(x.shape[:-1] + (n // (2 * span), 2, span))
        view[..., 0, :] ^= view[..., 1, :]
        span *= 2
    return x
