"""Short-code decoding of TS 38.212 section 5.3.3."""

from collections import namedtuple
from functools import lru_cache

import numpy as np

A_MIN = 1
A_MAX = 11
QM_VALUES = (1, 2, 4, 6, 8)
BLOCK_LENGTH = 32
LAMBDA_MAX = 31
LLR_MIN = -128
LLR_MAX = 127

# Position kinds of a placeholder pattern
X = -1

# TS 38.212 Table 5.3.3.3-1, one row per i, M(i, 0) first
_ROWS = (
    "11000000001", "11100000011", "10010010111", "10110000101",
    "11110001001", "11001011101", "10101010111", "10011001101",
    "11011001011", "10111010011", "10100111011", "11100110101",
    "10010101111", "11010101011", "10001101001", "11001111011",
    "11101110010", "10011100100", "11011111000", "10000110000",
    "10100010001", "11010000011", "10001001101", "11101000111",
    "11111011110", "11000111001", "10110100110", "11110101110",
    "10101110100", "10111111100", "11111111111", "10000000000",
)
BASIS = tuple(int(row[::-1], 2) for row in _ROWS)

ShortResult = namedtuple("ShortResult", "bits value corr margin")
ShortResult.__doc__ = """Decision of a short-code decode.

``bits`` is the payload a_0 to a_(A-1), ``value`` the payload read as
v = sum a_n 2^n, ``corr`` the correlation of the decided payload and
``margin`` that correlation minus the largest one of any other payload.
"""


def _check(a, qm):
    if not A_MIN <= a <= A_MAX:
        raise ValueError(f"A = {a} is not a short code")
    if a <= 2 and qm not in QM_VALUES:
        raise ValueError(f"Qm = {qm} is not a modulation order")


@lru_cache(maxsize=None)
def pattern(a, qm=1):
    """Return the coded bit index of every position, 0 for a y position and X for an x position."""
    _check(a, qm)
    if a >= 3:
        return tuple(range(BLOCK_LENGTH))
    fill = (X,) * (qm - 2)
    if a == 1:
        return (0,) if qm == 1 else (0, 0) + fill
    if qm == 1:
        return (0, 1, 2)
    if qm == 2:
        return (0, 1, 2, 0, 1, 2)
    return (0, 1) + fill + (2, 0) + fill + (1, 2) + fill


def coded_length(a, qm=1):
    """Return P, the length of the coded sequence."""
    return len(pattern(a, qm))


def _coded(value, a):
    """Return the coded bits c_j of payload value v."""
    if a == 1:
        return (value & 1,)
    if a == 2:
        return (value & 1, (value >> 1) & 1, (value ^ (value >> 1)) & 1)
    return tuple(bin(row & value).count("1") & 1 for row in BASIS)


def _value(bits):
    return sum((int(bit) & 1) << n for n, bit in enumerate(bits))


def code_bits(bits, qm=1):
    """Return the bit of every coded position, None for an x position."""
    a = len(bits)
    coded = _coded(_value(bits), a)
    return [None if index == X else coded[index] for index in pattern(a, qm)]


def transmit_bits(bits, qm, e):
    """Return the E rate-matched bits, position k carrying coded position k mod P."""
    coded = code_bits(bits, qm)
    return [coded[k % len(coded)] for k in range(e)]


@lru_cache(maxsize=None)
def _signs(a, qm):
    """Return the (2^A, P) matrix of 1 - 2 c, 0 at x positions, one row per payload value."""
    places = pattern(a, qm)
    signs = np.zeros((1 << a, len(places)), dtype=np.int64)
    for value in range(1 << a):
        coded = _coded(value, a)
        for position, index in enumerate(places):
            if index != X:
                signs[value, position] = 1 - 2 * coded[index]
    signs.flags.writeable = False
    return signs


def position_llrs(llrs, a, qm, scale):
    """Return lambda_p of every coded position: exact sums, one shift and one saturation."""
    values = np.asarray(llrs, dtype=np.int64).reshape(-1)
    if values.size and (values.min() < LLR_MIN or values.max() > LLR_MAX):
        raise ValueError("LLRs must be signed 8-bit values")
    length = coded_length(a, qm)
    sums = np.zeros(length, dtype=np.int64)
    np.add.at(sums, np.arange(values.size) % length, values)
    return np.clip(sums >> int(scale), -LAMBDA_MAX, LAMBDA_MAX)


def correlations(llrs, a, qm, scale):
    """Return corr(v) of every payload value v."""
    return _signs(a, qm) @ position_llrs(llrs, a, qm, scale)


def decode(llrs, a, qm, scale):
    """Return the ShortResult of E = len(llrs) LLRs, a positive LLR favouring 0.

    Every payload is correlated, the largest correlation wins and the lowest
    value breaks a tie.
    """
    corr = correlations(llrs, a, qm, scale)
    value = int(np.argmax(corr))
    others = np.delete(corr, value)
    best = int(corr[value])
    bits = [(value >> n) & 1 for n in range(a)]
    return ShortResult(bits, value, best, best - int(others.max()))


def payload_bytes(bits):
    """Return the payload packed little-endian, ceil(A / 8) bytes."""
    data = bytearray((len(bits) + 7) // 8)
    for n, bit in enumerate(bits):
        data[n // 8] |= (int(bit) & 1) << (n % 8)
    return bytes(data)
