# ============================================================================
# ratematch.py : fixed-point rate recovery
# ============================================================================

import numpy as np

from . import encoder
from . import params as prm
from . import tables

LLR_CH_MAX      = 31

# large finite value, so G never forms inf - inf
SHORTENED_FLOAT = 1.0e9


def channel_llrs(llr_mem, llr_shift, limit=LLR_CH_MAX):
    values = np.asarray(llr_mem, dtype=np.int64) >> llr_shift
    return np.clip(values, -limit, limit)


def recover(llr_mem, n_log2, rm_mode, ibil, llr_shift=0, limit=LLR_CH_MAX, arrival="memory"):
    """Channel LLRs y_0 .. y_(N-1) in code-bit order from E memory LLRs.

    Repetition is folded with saturation in memory order (arrival="memory")
    or in the order of the rate-matched bits e_k (arrival="selection").
    """
    received = channel_llrs(llr_mem, llr_shift, limit)
    e_len = len(received)
    n_size = 1 << n_log2

    # position in the circular buffer of every memory LLR
    if ibil:
        selection_index = np.array(encoder.channel_interleaver(e_len))
    else:
        selection_index = np.arange(e_len)
    if e_len >= n_size:
        position = selection_index % n_size
    elif rm_mode == prm.RM_PUNCT:
        position = selection_index + n_size - e_len
    else:
        position = selection_index

    buffer = np.zeros(n_size, dtype=np.int64)
    if e_len < n_size and rm_mode == prm.RM_SHORTEN:
        buffer[e_len:] = limit

    if e_len > n_size:
        order = np.argsort(selection_index, kind="stable") if arrival == "selection" else np.arange(e_len)
        for index in order:
            slot = position[index]
            buffer[slot] = min(max(buffer[slot] + received[index], -limit), limit)
    else:
        buffer[position] = received

    # sub-block deinterleaver
    y = np.zeros(n_size, dtype=np.int64)
    y[tables.subblock_pattern(n_size)] = buffer
    return y


def recover_float(llr, n_log2, rm_mode, ibil):
    """Floating-point recovery for the error-rate reference."""
    llr = np.asarray(llr, dtype=np.float64)
    e_len = len(llr)
    n_size = 1 << n_log2
    selection_index = np.array(encoder.channel_interleaver(e_len)) if ibil else np.arange(e_len)
    if e_len >= n_size:
        position = selection_index % n_size
    elif rm_mode == prm.RM_PUNCT:
        position = selection_index + n_size - e_len
    else:
        position = selection_index
    buffer = np.zeros(n_size)
    if e_len < n_size and rm_mode == prm.RM_SHORTEN:
        buffer[e_len:] = SHORTENED_FLOAT
    np.add.at(buffer, position, llr)
    y = np.zeros(n_size)
    y[tables.subblock_pattern(n_size)] = buffer
    return y
