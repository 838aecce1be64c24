# ============================================================================
# tables.py : 3GPP tables read from py3gpp
# ============================================================================

import functools

import numpy as np
from py3gpp import helper
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrRateMatchPolar import subblock_interleaving

# ----------------------------------------------------------------------------
# CRC types as gw_pkg::crc_type_e
# ----------------------------------------------------------------------------

CRC_24C = 0
CRC_11  = 1
CRC_6   = 2

CRC_NAMES = {CRC_24C: "24C", CRC_11: "11", CRC_6: "6"}


def _frozen(array):
    array = np.asarray(array, dtype=np.int64)
    array.setflags(write=False)
    return array


# ----------------------------------------------------------------------------
# Sequences
# ----------------------------------------------------------------------------

@functools.cache
def reliability(n_size):
    """Bit indices below n_size, least reliable first (TS 38.212 table 5.3.1.2-1)."""
    sequence = np.asarray(helper.frozen_pos_table, dtype=np.int64)
    return _frozen(sequence[sequence < n_size])


@functools.cache
def subblock_pattern(n_size):
    """J(n): sub-block interleaver output n takes code bit J(n)."""
    return _frozen(subblock_interleaving(np.arange(n_size)))


@functools.cache
def input_interleaver(k_len):
    """Pi(k): interleaved bit k is CRC input bit Pi(k)."""
    return _frozen(helper.polar_precode_interleave(k_len))


# ----------------------------------------------------------------------------
# CRC polynomials
# ----------------------------------------------------------------------------

@functools.cache
def crc_poly(crc_type):
    """(length, generator with the x^L term) from the CRC of a single one."""
    coded = np.asarray(nrCRCEncode(np.array([1]), CRC_NAMES[crc_type])).ravel()
    parity = coded[1:]
    length = len(parity)
    low = 0
    for bit in parity:
        low = (low << 1) | int(bit)
    return length, (1 << length) | low


def crc_length(crc_type):
    return crc_poly(crc_type)[0]


def crc_remainder(bits, crc_type):
    """Remainder of bits(x) x^L, first bit the highest power, as an integer."""
    length, poly = crc_poly(crc_type)
    register = 0
    top = 1 << length
    for bit in bits:
        register = (register << 1) | int(bit)
        if register & top:
            register ^= poly
    for _ in range(length):
        register <<= 1
        if register & top:
            register ^= poly
    return register


@functools.cache
def crc_columns(k_len, crc_type):
    """col(k) = x^(K-1-k) mod g for k = 0 .. K-1."""
    length, poly = crc_poly(crc_type)
    top = 1 << length
    columns = np.zeros(k_len, dtype=np.int64)
    value = 1
    for index in range(k_len - 1, -1, -1):
        columns[index] = value
        value <<= 1
        if value & top:
            value ^= poly
    return _frozen(columns)


def crc_syndrome(bits, crc_type):
    columns = crc_columns(len(bits), crc_type)
    return int(np.bitwise_xor.reduce(columns[np.asarray(bits, dtype=bool)], initial=0))


def dci_expected(k_len):
    """S_1: residue of the 24 leading ones, sum of x^(K+j) for j = 0 .. 23."""
    length, poly = crc_poly(CRC_24C)
    top = 1 << length
    value = 1
    residue = 0
    for power in range(k_len + 24):
        if power >= k_len:
            residue ^= value
        value <<= 1
        if value & top:
            value ^= poly
    return residue
