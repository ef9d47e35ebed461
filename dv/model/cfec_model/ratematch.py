import numpy as np

from .code import (LINK_UL, MODE_PUNCTURE, MODE_REPEAT, MODE_SHORTEN, channel_interleaver,
                   subblock_map)

CHANNEL_MAX = 31


def scale_llrs(raw, factor=1, shift=0):
    raw = np.asarray(raw, dtype=np.int64)
    rounding = (1 << (shift - 1)) if shift > 0 else 0
    return np.clip((raw * factor + rounding) >> shift, -CHANNEL_MAX, CHANNEL_MAX).astype(np.int16)


# ENCODER SIDE

def select_bits(x, e, mode):
    n = x.shape[-1]
    y = x[..., subblock_map(n)]
    if mode == MODE_PUNCTURE:
        return y[..., n - e:]
    if mode == MODE_SHORTEN:
        return y[..., :e]
    return y[..., np.arange(e) % n]


def interleave_channel(bits):
    return bits[..., channel_interleaver(bits.shape[-1])]


# DECODER SIDE

def deinterleave_channel(llrs):
    perm = channel_interleaver(llrs.shape[-1])
    out = np.empty_like(llrs)
    out[..., perm] = llrs
    return out


def arrival_positions(e, n, mode, link):
    """Codeword position of each LLR, in the order the LLRs arrive."""
    if link == LINK_UL:
        rate_index = channel_interleaver(e)
    else:
        rate_index = np.arange(e)
    if mode == MODE_PUNCTURE:
        buffer_index = rate_index + n - e
    else:
        buffer_index = rate_index % n
    return subblock_map(n)[buffer_index]


def recover(llrs, n, mode, link):
    """Channel LLRs (..., E) in arrival order to the N-entry codeword buffer."""
    llrs = np.asarray(llrs, dtype=np.int16)
    e = llrs.shape[-1]
    positions = arrival_positions(e, n, mode, link)
    lead = llrs.shape[:-1]
    fill = CHANNEL_MAX if mode == MODE_SHORTEN else 0
    buffer = np.full(lead + (n,), fill, dtype=np.int16)
    if mode != MODE_REPEAT:
        buffer[..., positions] = llrs
        return buffer

    # repeated positions add in arrival order, saturating after every addition
    buffer[...] = 0
    order = np.argsort(positions, kind="stable")
    sorted_positions = positions[order]
    starts = np.searchsorted(sorted_positions, sorted_positions, side="left")
    occurrence = np.empty(e, dtype=np.int64)
    occurrence[order] = np.arange(e) - starts
    for round_index in range(int(occurrence.max()) + 1):
        chosen = np.flatnonzero(occurrence == round_index)
        where = positions[chosen]
        total = buffer[..., where] + llrs[..., chosen]
        buffer[..., where] = np.clip(total, -CHANNEL_MAX, CHANNEL_MAX)
    return buffer
