from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .code import LINK_DL, MODE_REPEAT, code_params, construct, polar_transform, subblock_map
from .crc import crc_bits_batch
from .decision import info_sequence, select_path
from .encoder import encode_block
from .ratematch import CHANNEL_MAX, arrival_positions, scale_llrs

PAYLOAD_BITS = 32
MIB_BITS = 24
PBCH_E = 864
PBCH_PARAMS = code_params(LINK_DL, PAYLOAD_BITS, PBCH_E)
HALF_FRAMES = 16                 # positions t of one 80 ms TTI
BURSTS_MAX = 8
CELL_ID_MAX = 1007
L_MAX_VALUES = (4, 8, 64)        # LMAX field 0, 1, 2
GOLD_NC = 1600
ACCUMULATOR_MAX = 2047           # 12-bit signed sum of a position
TERMS_MAX = 2 * BURSTS_MAX       # E = 864 over N = 512 repeats a position at most twice

# combine shift by the number of bursts included, 1 to 8
COMBINE_SHIFT = (0, 1, 1, 1, 2, 2, 2, 2)

# interleaving pattern G of TS 38.212 table 7.1.1-1
PATTERN = np.array([16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
                    9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31])

# payload bits a-bar: SFN MSBs at 1 to 6, SFN 4th to 1st LSB at 24 to 27, half frame at 28
SFN_BITS = (1, 2, 3, 4, 5, 6, 24, 25, 26, 27)
HALF_FRAME_BIT = 28
EXTRA_BITS = (29, 30, 31)        # SSB index bits for L_max 64, otherwise k_SSB MSB and reserved

# interleaved positions of the timing bits
THIRD_LSB = int(PATTERN[7])
SECOND_LSB = int(PATTERN[8])
FIRST_LSB = int(PATTERN[9])
HALF_FRAME = int(PATTERN[10])
SSB_POSITIONS = tuple(int(x) for x in PATTERN[11:14])


def _payload_positions():
    """Interleaved position a_G(j) of every payload bit a-bar_i (7.1.1)."""
    positions = np.zeros(PAYLOAD_BITS, dtype=np.int64)
    sfn, other = 0, 14
    extra = 11
    for index in range(PAYLOAD_BITS):
        if index in SFN_BITS:
            positions[index] = PATTERN[sfn]
            sfn += 1
        elif index == HALF_FRAME_BIT:
            positions[index] = PATTERN[10]
        elif index in EXTRA_BITS:
            positions[index] = PATTERN[extra]
            extra += 1
        else:
            positions[index] = PATTERN[other]
            other += 1
    return positions


PAYLOAD_POSITIONS = _payload_positions()


# GOLD SEQUENCE AND SCRAMBLING

@lru_cache(maxsize=None)
def gold_sequence(c_init, length):
    """c(0) to c(length - 1) of TS 38.211 clause 5.2.1."""
    total = GOLD_NC + length
    x1 = np.zeros(total + 31, dtype=np.uint8)
    x2 = np.zeros(total + 31, dtype=np.uint8)
    x1[0] = 1
    x2[:31] = [(c_init >> bit) & 1 for bit in range(31)]
    for n in range(total):
        x1[n + 31] = x1[n + 3] ^ x1[n]
        x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n]
    sequence = x1[GOLD_NC:total] ^ x2[GOLD_NC:total]
    sequence.flags.writeable = False
    return sequence


def scramble_step(l_max):
    """M of 7.1.2: A - 3 for L_max 4 and 8, A - 6 for 64."""
    return PAYLOAD_BITS - (6 if l_max == 64 else 3)


def unscrambled_positions(l_max):
    positions = {THIRD_LSB, SECOND_LSB, HALF_FRAME}
    if l_max == 64:
        positions |= set(SSB_POSITIONS)
    return positions


@lru_cache(maxsize=None)
def scrambling_table(cell_id, l_max):
    """Scrambling bits s_i over the interleaved payload for v = 0 to 3, shape (4, 32)."""
    step = scramble_step(l_max)
    sequence = gold_sequence(cell_id, 4 * step)
    skip = unscrambled_positions(l_max)
    table = np.zeros((4, PAYLOAD_BITS), dtype=np.uint8)
    for v in range(4):
        j = 0
        for index in range(PAYLOAD_BITS):
            if index in skip:
                continue
            table[v, index] = sequence[j + v * step]
            j += 1
    table.flags.writeable = False
    return table


def timing_bits(position):
    """SFN 3rd, 2nd and 1st LSB and the half-frame bit of half frame t of a TTI."""
    return ((position >> 3) & 1, (position >> 2) & 1, (position >> 1) & 1, position & 1)


def sequence_phase(position):
    """v of 7.1.2, from the SFN's 3rd and 2nd LSB."""
    return position >> 2


# ENCODER

def payload_bits(mib, position, sfn_fourth=0, extra=(0, 0, 0)):
    """The 32 bits a-bar of one burst: the 24 MIB bits, the SFN's 4th LSB, the timing bits of
    its half frame and the three last bits."""
    bits = np.zeros(PAYLOAD_BITS, dtype=np.uint8)
    bits[:MIB_BITS] = mib
    bits[24] = sfn_fourth
    bits[25:29] = timing_bits(position)
    bits[29:32] = extra
    return bits


def interleave(payload):
    a = np.zeros(np.shape(payload), dtype=np.uint8)
    a[..., PAYLOAD_POSITIONS] = payload
    return a


def deinterleave(a):
    return np.asarray(a)[..., PAYLOAD_POSITIONS].astype(np.uint8)


def scramble(a, cell_id, l_max):
    """a' of 7.1.2. The unscrambled bits choose v, so the same call also descrambles."""
    a = np.asarray(a, dtype=np.uint8)
    v = 2 * a[..., THIRD_LSB].astype(np.int64) + a[..., SECOND_LSB]
    return a ^ scrambling_table(cell_id, l_max)[v]


def attach_crc(scrambled):
    """K = 56 bits c: a' and its CRC24C from a zero register, no RNTI (7.1.3)."""
    scrambled = np.asarray(scrambled, dtype=np.int64)
    flat = scrambled.reshape(-1, PAYLOAD_BITS)
    parity = crc_bits_batch(flat, 24).reshape(scrambled.shape[:-1] + (24,))
    return np.concatenate([scrambled, parity], axis=-1).astype(np.int8)


@lru_cache(maxsize=None)
def pbch_construction():
    return construct(PBCH_PARAMS)


def circular_buffer(c):
    """The 512-bit circular buffer of K = 56 bits c (input interleaving, polar transform,
    sub-block interleaving). Rate-matched bit k is bit k mod 512 of it."""
    construction = pbch_construction()
    c = np.asarray(c, dtype=np.uint8)
    u = np.zeros(c.shape[:-1] + (PBCH_PARAMS.n,), dtype=np.uint8)
    u[..., construction.info_positions] = c[..., construction.interleaver]
    return polar_transform(u)[..., subblock_map(PBCH_PARAMS.n)]


def pbch_encode(payload, cell_id, l_max):
    """Rate-matched E = 864 bits of one burst from its payload a-bar, with the stages."""
    a = interleave(payload)
    scrambled = scramble(a, cell_id, l_max)
    c = attach_crc(scrambled)
    u, x, selected = encode_block(pbch_construction(), c)
    return selected.astype(np.uint8), {"a": a, "scrambled": scrambled, "c": c, "u": u, "x": x}


# DIFFERENCE MASKS AND GROUPS

def payload_difference(t0, offset, cell_id, l_max):
    """a' of the burst at t0 + offset XOR a' of the burst at t0, for any MIB."""
    later = t0 + offset
    delta = np.zeros(PAYLOAD_BITS, dtype=np.uint8)
    for position, first, second in zip((THIRD_LSB, SECOND_LSB, FIRST_LSB, HALF_FRAME),
                                       timing_bits(later), timing_bits(t0)):
        delta[position] = first ^ second
    table = scrambling_table(cell_id, l_max)
    return delta ^ table[sequence_phase(later)] ^ table[sequence_phase(t0)]


def difference_mask(delta):
    """512-bit circular-buffer mask of a payload difference: CRC24C from zero is linear, so
    the codeword of the difference is the XOR of the two bursts' codewords."""
    return circular_buffer(attach_crc(delta))


def included_bursts(t0, offsets):
    """Bursts of the same TTI as the first under t0. Offsets rise, so this is a prefix."""
    return sum(1 for offset in offsets if t0 + offset < HALF_FRAMES)


@dataclass
class Group:
    members: tuple               # enabled hypotheses t0 of the group, rising
    bursts: int                  # bursts included
    deltas: np.ndarray           # (bursts, 32) payload differences, row 0 zero
    masks: np.ndarray            # (bursts, 512) circular-buffer masks

    @property
    def first(self):
        return self.members[0]


def group_hypotheses(hypotheses, offsets, cell_id, l_max):
    """Enabled hypotheses with equal included bursts and masks, in the order of their lowest
    t0."""
    keys = {}
    for t0 in range(HALF_FRAMES):
        if not (hypotheses >> t0) & 1:
            continue
        count = included_bursts(t0, offsets)
        deltas = np.stack([payload_difference(t0, offsets[burst], cell_id, l_max)
                           for burst in range(count)])
        key = (count, deltas.tobytes())
        if key in keys:
            keys[key].append(t0)
        else:
            keys[key] = [t0]
    groups = []
    for (count, _), members in keys.items():
        deltas = np.stack([payload_difference(members[0], offsets[burst], cell_id, l_max)
                           for burst in range(count)])
        groups.append(Group(members=tuple(members), bursts=count, deltas=deltas,
                            masks=difference_mask(deltas)))
    return sorted(groups, key=lambda group: group.first)


# COMBINING

def combine_shift(bursts):
    return COMBINE_SHIFT[bursts - 1]


def accumulate(channel, masks):
    """12-bit sums per codeword position of 6-bit LLRs (..., bursts, 864), signs flipped
    where the burst's mask (..., bursts, 512) is set."""
    channel = np.asarray(channel, dtype=np.int64)
    e = channel.shape[-1]
    n = PBCH_PARAMS.n
    flips = np.asarray(masks, dtype=bool)[..., np.arange(e) % n]
    signed = np.where(flips, -channel, channel)
    positions = arrival_positions(e, n, MODE_REPEAT, LINK_DL)
    sums = np.zeros(channel.shape[:-2] + (n,), dtype=np.int64)
    np.add.at(sums, (Ellipsis, positions), signed.sum(axis=-2))
    if np.any(np.abs(sums) > ACCUMULATOR_MAX):
        raise AssertionError("PBCH sum leaves 12 bits")
    return sums


def round_shift(sums, shift):
    """Right shift with rounding half up and saturation to the 6-bit channel range."""
    rounding = (1 << (shift - 1)) if shift > 0 else 0
    return np.clip((np.asarray(sums) + rounding) >> shift, -CHANNEL_MAX,
                   CHANNEL_MAX).astype(np.int16)


def combine(raw, masks, factor=1, shift=0):
    """6-bit channel LLRs in codeword order of one group from the raw 8-bit LLRs of its
    included bursts (..., bursts, 864), and the 12-bit sums."""
    raw = np.asarray(raw)
    sums = accumulate(scale_llrs(raw, factor, shift), masks)
    return round_shift(sums, combine_shift(raw.shape[-2])), sums


def combine_float(llrs, masks):
    """Floating-point sums of the flipped LLRs per codeword position, the reference."""
    llrs = np.asarray(llrs, dtype=np.float64)
    e = llrs.shape[-1]
    n = PBCH_PARAMS.n
    flips = np.asarray(masks, dtype=bool)[..., np.arange(e) % n]
    signed = np.where(flips, -llrs, llrs).sum(axis=-2)
    sums = np.zeros(llrs.shape[:-2] + (n,), dtype=np.float64)
    np.add.at(sums, (Ellipsis, arrival_positions(e, n, MODE_REPEAT, LINK_DL)), signed)
    return sums


# DECISION

def check_paths(u, members, cell_id, l_max, zero_rule=True):
    """PBCH checks of every path of u (B, L, 512) against enabled members (B, 16) bool.

    A path passes when its CRC24C from zero matches, its 56 information bits are not all
    zero and its decoded timing names a member. Returns the pass flags, the decoded t and
    the payload a-bar of every path. cell_id is one value or one per frame.
    """
    construction = pbch_construction()
    c = info_sequence(construction, np.asarray(u, dtype=np.int64))
    scrambled = c[..., :PAYLOAD_BITS]
    parity = c[..., PAYLOAD_BITS:]
    shape = c.shape[:-1]
    computed = crc_bits_batch(scrambled.reshape(-1, PAYLOAD_BITS), 24).reshape(shape + (24,))
    passed = np.all(computed == parity, axis=-1)
    if zero_rule:
        passed &= np.any(c != 0, axis=-1)

    cells = np.broadcast_to(np.asarray(cell_id), shape[:1])
    tables = np.stack([scrambling_table(int(cell), l_max) for cell in cells])
    v = 2 * scrambled[..., THIRD_LSB] + scrambled[..., SECOND_LSB]
    a = scrambled ^ tables[np.arange(shape[0])[:, None], v]
    t = 8 * a[..., THIRD_LSB] + 4 * a[..., SECOND_LSB] + 2 * a[..., FIRST_LSB] + a[..., HALF_FRAME]
    members = np.broadcast_to(np.asarray(members, dtype=bool), (shape[0], HALF_FRAMES))
    passed &= members[np.arange(shape[0])[:, None], t]
    return passed, t, deinterleave(a)


def member_flags(members):
    flags = np.zeros(HALF_FRAMES, dtype=bool)
    flags[list(members)] = True
    return flags


def decide(result, members, cell_id, l_max, zero_rule=True):
    """Selected slot (-1 for none), decoded t and payload of every frame of a decode."""
    passed, t, payload = check_paths(result["u"], members, cell_id, l_max, zero_rule)
    choice = select_path(passed, result["live"], result["metric"])
    rows = np.arange(len(choice))
    slot = np.maximum(choice, 0)
    return choice, t[rows, slot], payload[rows, slot]


__all__ = ["BURSTS_MAX", "CELL_ID_MAX", "COMBINE_SHIFT", "Group", "HALF_FRAMES", "L_MAX_VALUES",
           "PBCH_E", "PBCH_PARAMS", "accumulate", "check_paths", "circular_buffer", "combine",
           "combine_float", "combine_shift", "decide", "deinterleave", "difference_mask",
           "gold_sequence", "group_hypotheses", "included_bursts", "interleave",
           "member_flags", "payload_bits", "payload_difference", "pbch_construction",
           "pbch_encode", "round_shift", "scramble", "scrambling_table"]
