import numpy as np

EXPONENTS = {
    24: (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0),  # CRC24C
    11: (11, 10, 9, 5, 0),
    6: (6, 5, 0),
}
POLYNOMIALS = {length: sum(1 << power for power in powers) for length, powers in EXPONENTS.items()}


def crc_bits(bits, length):
    """Parity bits p_0..p_{L-1} of TS 38.212 clause 5.1, first bit most significant."""
    poly = POLYNOMIALS[length]
    register = 0
    top = 1 << (length - 1)
    for bit in np.asarray(bits, dtype=np.int64).tolist():
        feedback = ((register & top) != 0) ^ bool(bit)
        register = (register << 1) & ((1 << length) - 1)
        if feedback:
            register ^= poly & ((1 << length) - 1)
    return np.array([(register >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.int8)


def crc_bits_batch(bits, length):
    """Same as crc_bits over the last axis of a 2-D array, by a linear map."""
    bits = np.asarray(bits, dtype=np.int64)
    width = bits.shape[-1]
    matrix = _crc_matrix(width, length)
    return ((bits @ matrix) & 1).astype(np.int8)


_MATRICES = {}


def _crc_matrix(width, length):
    key = (width, length)
    if key not in _MATRICES:
        # Row i is the CRC of a one at bit i. The register after that one is the polynomial,
        # and each of the width - 1 - i zeros after it is one more step of the register.
        mask = (1 << length) - 1
        poly = POLYNOMIALS[length] & mask
        top = 1 << (length - 1)
        rows = np.zeros((width, length), dtype=np.int64)
        register = poly
        for i in reversed(range(width)):
            rows[i] = [(register >> (length - 1 - j)) & 1 for j in range(length)]
            register = ((register << 1) & mask) ^ (poly if register & top else 0)
        _MATRICES[key] = rows
    return _MATRICES[key]


def rnti_bits(rnti):
    return np.array([(rnti >> (15 - i)) & 1 for i in range(16)], dtype=np.int8)


def bits_to_int(bits):
    value = 0
    for bit in np.asarray(bits).tolist():
        value = (value << 1) | int(bit)
    return value


def dci_attach(payload, rnti):
    """Payload plus CRC24C over 24 ones and the payload, last 16 bits scrambled (7.3.2)."""
    payload = np.asarray(payload, dtype=np.int8)
    parity = crc_bits(np.concatenate([np.ones(24, dtype=np.int8), payload]), 24)
    parity[8:] ^= rnti_bits(rnti)
    return np.concatenate([payload, parity])


def uci_attach(block, length):
    block = np.asarray(block, dtype=np.int8)
    return np.concatenate([block, crc_bits(block, length)])
