import numpy as np

from .code import LINK_DL, LINK_UL, code_params, construct, pc_register_run, polar_transform
from .crc import dci_attach, uci_attach
from .ratematch import interleave_channel, select_bits


def encode_block(construction, info_bits):
    """Returns u, x and the rate-matched block before channel interleaving."""
    params = construction.params
    info_bits = np.asarray(info_bits, dtype=np.int8)
    if params.link == LINK_DL:
        ordered = info_bits[construction.interleaver]
        u = np.zeros(params.n, dtype=np.int8)
        u[construction.info_positions] = ordered
    else:
        u = pc_register_run(construction.kinds, info_bits)
    x = polar_transform(u)
    selected = select_bits(x, params.e_block, params.mode)
    return u, x, selected


def encode(link, a, e, payload, rnti=0):
    """Rate-matched codeword of E bits for one job, plus the per-block stages."""
    params = code_params(link, a, e)
    construction = construct(params)
    payload = np.asarray(payload, dtype=np.int8)
    assert payload.shape == (a,)
    stages = []
    if link == LINK_DL:
        block_bits = [dci_attach(payload, rnti)]
    else:
        padded = np.concatenate([np.zeros(params.filler, dtype=np.int8), payload])
        block_bits = [uci_attach(padded[r * params.a_block:(r + 1) * params.a_block],
                                 params.crc_bits) for r in range(params.blocks)]

    pieces = []
    for bits in block_bits:
        u, x, selected = encode_block(construction, bits)
        output = interleave_channel(selected) if link == LINK_UL else selected
        stages.append({"c": bits, "u": u, "x": x, "selected": selected, "output": output})
        pieces.append(output)
    leftover = e - params.blocks * params.e_block
    pieces.append(np.zeros(leftover, dtype=np.int8))
    return np.concatenate(pieces).astype(np.int8), stages, params


def codeword_llrs(bits, magnitude=31):
    return np.where(np.asarray(bits) == 0, magnitude, -magnitude).astype(np.int16)


__all__ = ["encode", "encode_block", "codeword_llrs", "LINK_DL", "LINK_UL"]
