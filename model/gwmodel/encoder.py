# ============================================================================
# encoder.py : CRC attach, polar encoding and rate matching
# ============================================================================

import functools

import numpy as np

from . import construct
from . import params as prm
from . import tables

# ----------------------------------------------------------------------------
# CRC attach
# ----------------------------------------------------------------------------

def crc_bits(bits, crc_type):
    length = tables.crc_length(crc_type)
    value = tables.crc_remainder(bits, crc_type)
    return np.array([(value >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.int64)


def attach_crc(job_type, payload, crc_type, rnti=0):
    payload = np.asarray(payload, dtype=np.int64)
    if prm.base_type(job_type) == prm.DEC_DCI:
        # the leading ones enter the CRC and are then dropped
        parity = crc_bits(np.concatenate([np.ones(24, dtype=np.int64), payload]), crc_type)
        mask = np.array([(rnti >> (15 - i)) & 1 for i in range(16)], dtype=np.int64)
        parity[-16:] ^= mask
    else:
        parity = crc_bits(payload, crc_type)
    return np.concatenate([payload, parity])


# ----------------------------------------------------------------------------
# Polar transform
# ----------------------------------------------------------------------------

def polar_transform(bits):
    """x = u G_N, also u = x G_N."""
    values = np.array(bits, dtype=np.int64) & 1
    size = values.shape[-1]
    step = 1
    while step < size:
        shaped = values.reshape(values.shape[:-1] + (size // (2 * step), 2, step))
        shaped[..., 0, :] ^= shaped[..., 1, :]
        step *= 2
    return values


def place_bits(code, crc_input):
    """u vector with PC bits, TS 38.212 5.3.1.2."""
    interleaved = np.asarray(crc_input, dtype=np.int64)[code.crc_index]
    u = np.zeros(code.n_size, dtype=np.int64)
    if not code.has_pc:
        u[code.info_positions] = interleaved
        return u
    register = [0] * 5
    taken = 0
    for n in range(code.n_size):
        register = register[1:] + register[:1]
        if code.leaf[n] == construct.LEAF_PC:
            u[n] = register[0]
        elif code.leaf[n] == construct.LEAF_INFO:
            u[n] = interleaved[taken]
            taken += 1
            register[0] ^= u[n]
    return u


# ----------------------------------------------------------------------------
# Rate matching, TS 38.212 5.4.1
# ----------------------------------------------------------------------------

def bit_selection(code_bits, e_len, rm_mode):
    n_size = len(code_bits)
    interleaved = code_bits[tables.subblock_pattern(n_size)]
    if e_len >= n_size:
        return interleaved[np.arange(e_len) % n_size]
    if rm_mode == prm.RM_PUNCT:
        return interleaved[n_size - e_len:]
    return interleaved[:e_len]


@functools.cache
def channel_interleaver(e_len):
    """f_k = e_(perm(k)), TS 38.212 5.4.1.3."""
    side = 0
    while side * (side + 1) // 2 < e_len:
        side += 1
    table = -np.ones((side, side), dtype=np.int64)
    index = 0
    for row in range(side):
        for column in range(side - row):
            if index < e_len:
                table[row, column] = index
            index += 1
    order = [table[row, column] for column in range(side) for row in range(side - column)
             if table[row, column] >= 0]
    perm = np.array(order, dtype=np.int64)
    perm.setflags(write=False)
    return perm


# ----------------------------------------------------------------------------
# Encode job
# ----------------------------------------------------------------------------

def split_payload(payload, params, a):
    payload = np.asarray(payload, dtype=np.int64)
    if params is None or not params["segmented"]:
        return [payload]
    padded = np.concatenate([np.zeros(params["filler"], dtype=np.int64), payload])
    half = params["a_seg"]
    return [padded[:half], padded[half:]]


def encode_segment(code, payload, rnti=0):
    crc_input = attach_crc(code.job_type, payload, code.crc_type, rnti)
    u = place_bits(code, crc_input)
    code_bits = polar_transform(u)
    selected = bit_selection(code_bits, code.params["e_seg"], code.params["rm_mode"])
    if code.params["uplink"]:
        selected = selected[channel_interleaver(len(selected))]
    return selected


def encode(job_type, payload_bits, e, rnti=0, shortcuts=construct.SHORTCUTS_ALL):
    payload = np.asarray(payload_bits, dtype=np.int64)
    a = len(payload)
    params = prm.code_params(job_type, a, e)
    code = construct.build(job_type, a, e, tuple(shortcuts))
    pieces = split_payload(payload, params, a)
    coded = [encode_segment(code, piece, rnti) for piece in pieces]
    return np.concatenate(coded)


# ----------------------------------------------------------------------------
# Compute time
# ----------------------------------------------------------------------------

TRI_LANES = 16
TRI_DRAIN = 4


def triangle_side(e_len):
    """Smallest T with T (T + 1) / 2 >= E."""
    side = 0
    while side * (side + 1) // 2 < e_len:
        side += 1
    return side


def tri_groups(e_len):
    """Row groups the channel interleaver reads, ceil((T - c) / 16) per column."""
    side_groups, side_rest = divmod(triangle_side(e_len), TRI_LANES)
    return (side_groups + 1) * (side_groups * TRI_LANES // 2 + side_rest)


def enc_cycles(job_type, a, e):
    """Encoder compute time from start to finish, both segments."""
    params = prm.code_params(job_type, a, e)
    n_log2 = params["n_log2"]
    a_seg = params["a_seg"]
    e_seg = params["e_seg"]
    uplink = params["uplink"]
    interleave = 0 if uplink else 21
    rows = max(1, (1 << n_log2) // 64)
    transform = max(1, n_log2 - 5)
    output = tri_groups(e_seg) + TRI_DRAIN if uplink else -(-e_seg // 64)
    per_segment = (1 + a_seg // 32 + a_seg % 32 + tables.crc_length(params["crc_type"]) + interleave
                   + rows + 1 + transform + 1 + output)
    return 3 + per_segment * (2 if params["segmented"] else 1)
