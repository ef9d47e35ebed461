import numpy as np

from .code import INFO, LINK_DL, PARITY
from .crc import crc_bits, crc_bits_batch

STATUS_OK = 0x00
STATUS_CRC_FAIL = 0x01


def info_sequence(construction, u):
    """u (..., N) to the K bits c in CRC order."""
    ordered = u[..., construction.info_positions]
    if construction.params.link != LINK_DL:
        return ordered
    c = np.empty_like(ordered)
    c[..., construction.interleaver] = ordered
    return c


def parity_recheck(construction, u):
    """True where every parity-check bit equals the register run over u."""
    kinds = construction.kinds
    if not np.any(kinds == PARITY):
        return np.ones(u.shape[:-1], dtype=bool)
    register = np.zeros(u.shape[:-1] + (5,), dtype=np.uint8)
    good = np.ones(u.shape[:-1], dtype=bool)
    for index in range(len(kinds)):
        register = np.roll(register, -1, axis=-1)
        if kinds[index] == PARITY:
            good &= u[..., index] == register[..., 0]
        elif kinds[index] == INFO:
            register[..., 0] ^= u[..., index]
    return good


def check_paths(construction, u, rnti_table=None, block=0):
    """Per path pass flag, matched RNTI entry and value, and payload bits.

    rnti_table is a list of (value, usable) pairs for the downlink.
    """
    params = construction.params
    c = info_sequence(construction, u.astype(np.int64))
    payload_bits = params.a_block if params.link != LINK_DL else params.a
    payload = c[..., :payload_bits]
    parity = c[..., payload_bits:]
    flat = payload.reshape(-1, payload_bits)
    computed = crc_bits_batch(flat, params.crc_bits).reshape(parity.shape)
    shape = u.shape[:-1]
    rnti_index = np.full(shape, -1, dtype=np.int64)
    rnti_value = np.zeros(shape, dtype=np.int64)
    if params.link == LINK_DL:
        prefix = crc_bits(np.concatenate([np.ones(24, dtype=np.int8),
                                          np.zeros(payload_bits, dtype=np.int8)]), 24)
        computed = computed ^ prefix
        passed = np.all(computed[..., :8] == parity[..., :8], axis=-1)
        weights = 1 << np.arange(15, -1, -1)
        rnti_value = np.sum((computed[..., 8:] ^ parity[..., 8:]) * weights, axis=-1)
        matched = np.zeros(shape, dtype=bool)
        for entry, (value, usable) in enumerate(rnti_table or []):
            hit = usable & (rnti_value == value) & ~matched
            rnti_index = np.where(hit, entry, rnti_index)
            matched |= hit
        passed &= matched
    else:
        passed = np.all(computed == parity, axis=-1)
        passed &= parity_recheck(construction, u)
        if params.filler and block == 0:
            passed &= np.all(payload[..., :params.filler] == 0, axis=-1)
    return passed, rnti_index, rnti_value, payload


def select_path(passed, live, metric):
    """Lowest metric among passing live paths, ties to the lower slot; -1 if none."""
    usable = passed & live
    big = np.iinfo(np.int64).max
    key = np.where(usable, metric.astype(np.int64), big)
    choice = np.argmin(key, axis=-1)
    return np.where(usable.any(axis=-1), choice, -1)
