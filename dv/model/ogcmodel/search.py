"""Downlink blind search: distributed CRC tables."""

from functools import lru_cache

import numpy as np

from .crc import POLY
from .tables import INPUT_INTERLEAVER_MAX, K_IL_MAX

PATTERN = INPUT_INTERLEAVER_MAX
CRC_LEN = 24
PAYLOAD_VALUES = K_IL_MAX - CRC_LEN
RNTI_BITS = 16
RNTI_FIRST_BIT = CRC_LEN - RNTI_BITS

_GENERATOR = (1 << CRC_LEN) | POLY[CRC_LEN]


def _power_mod(exponent):
    """Return x^exponent mod g(x) as an int with bit i the coefficient of x^i."""
    value = 1
    for _ in range(exponent):
        value <<= 1
        if value >> CRC_LEN:
            value ^= _GENERATOR
    return value


def _reverse(value):
    """Return the remainder with bit j the coefficient of x^(23 - j)."""
    return int(format(value, f"0{CRC_LEN}b")[::-1], 2)


_COLUMNS = [_reverse(_power_mod(K_IL_MAX - 1 - v)) for v in range(PAYLOAD_VALUES)]


def crc_column(v):
    """Return col(v), the 24 parity bits that a payload bit of value v flips (bit j is p_j)."""
    if not 0 <= v < PAYLOAD_VALUES:
        raise ValueError("col(v) is defined for v below 140")
    return _COLUMNS[v]


@lru_cache(maxsize=None)
def syn0(A):
    """Return s0(A), the parity of 24 leading ones followed by A zero bits (bit j is p_j)."""
    value = 0
    for exponent in range(CRC_LEN + A, 2 * CRC_LEN + A):
        value ^= _power_mod(exponent)
    return _reverse(value)


def info_values(K):
    """Return v_0 to v_(K-1), the pattern values that information leaves 0 to K - 1 carry."""
    if not CRC_LEN < K <= K_IL_MAX:
        raise ValueError("K must lie in 25 to 164")
    return PATTERN[PATTERN >= K_IL_MAX - K].copy()


def rnti_bit(rnti, m):
    """Return x_(r,m), bit 15 - m of an RNTI (the most significant bit first)."""
    return (int(rnti) >> (RNTI_BITS - 1 - m)) & 1


def parity_of(payload):
    """Return the 24 unscrambled CRC bits of a payload as an int, from the columns."""
    payload = np.asarray(payload)
    A = payload.size
    value = syn0(A)
    for i in np.flatnonzero(payload):
        value ^= _COLUMNS[int(i) + PAYLOAD_VALUES - A]
    return value
