"""Polar code construction of TS 38.212 sections 5.3.1, 5.4.1 and 6.3.1."""

import math
from collections import namedtuple

import numpy as np

from .tables import RELIABILITY, SUBBLOCK_PATTERN

# Rate-matching modes, numbered as in the shared definitions
REPEAT = 0
PUNCTURE = 1
SHORTEN = 2
MODE_NAMES = {REPEAT: "repeat", PUNCTURE: "puncture", SHORTEN: "shorten"}

DEC_NMAX = 10
ENC_NMAX = 9
N_MIN_LOG2 = 5
NPC = 3

UciParams = namedtuple(
    "UciParams",
    "A crc_len n_pc K segmented segments A_r K_r E_r filler",
)
UciParams.__doc__ = """UCI coding parameters of one decode job.

``K`` is A plus the CRC length for an unsegmented job. For a segmented job
``A_r``, ``K_r`` and ``E_r`` are those of one codeword and ``filler`` is the
number of leading filler bits of the first codeword (0 or 1). For an
unsegmented job ``A_r`` = A, ``K_r`` = K and ``E_r`` = E.
"""

Construction = namedtuple(
    "Construction",
    "N n K E n_pc n_wm mode mask info_set pc_pos info_pos frozen",
)
Construction.__doc__ = """Result of code construction.

``mask`` has one entry per u-index: 1 for an information or CRC bit, 0 for a
frozen or parity-check bit (the mask RAM convention). ``info_set`` is the
whole information set (K + n_PC indices, ascending), ``pc_pos`` the
parity-check indices (ascending), ``info_pos`` the K indices that carry the
information and CRC bits (ascending, which is their bit order) and
``frozen`` a boolean array, True for a frozen index.
"""


def ceil_log2(x):
    """Return ceil(log2 x) for a positive integer."""
    return (int(x) - 1).bit_length()


def segmented(A, E):
    """Return True when a UCI payload is split into two codewords."""
    return A >= 1013 or (A >= 360 and E >= 1088)


def uci_params(A, E):
    """Return the UCI parameters (CRC length, n_PC, K, segmentation) of A and E.

    12 <= A <= 19 uses CRC6 with three parity-check bits, A >= 20 uses CRC11.
    A segmented job has two codewords with A_r = ceil(A / 2), K_r = A_r + 11
    and E_r = floor(E / 2).
    """
    if A < 12:
        raise ValueError("A below 12 is not polar coded")
    if A <= 19:
        crc_len, n_pc = 6, NPC
    else:
        crc_len, n_pc = 11, 0
    K = A + crc_len
    if segmented(A, E):
        A_r = (A + 1) // 2
        return UciParams(A, crc_len, n_pc, K, True, 2, A_r, A_r + crc_len, E // 2, 2 * A_r - A)
    return UciParams(A, crc_len, n_pc, K, False, 1, A, K, E, 0)


def mother_log2(K, E, n_max):
    """Return n of the mother code length N = 2^n (section 5.3.1)."""
    ce = ceil_log2(E)
    if 8 * E <= 9 * (1 << (ce - 1)) and 16 * K < 9 * E:
        n1 = ce - 1
    else:
        n1 = ce
    n2 = ceil_log2(8 * K)
    return max(min(n1, n2, n_max), N_MIN_LOG2)


def rate_match_mode(K, E, N):
    """Return REPEAT, PUNCTURE or SHORTEN (section 5.4.1.2)."""
    if E >= N:
        return REPEAT
    if 16 * K <= 7 * E:
        return PUNCTURE
    return SHORTEN


def subblock_pattern(N):
    """Return J with y_n = d_J(n), the sub-block interleaver of section 5.4.1.1."""
    n = np.arange(N)
    return SUBBLOCK_PATTERN[(32 * n) // N] * (N // 32) + n % (N // 32)


def reliability(N):
    """Return the indices below N, least reliable first."""
    return RELIABILITY[RELIABILITY < N]


def construct(K, E, n_pc, decode):
    """Build the code of K information and CRC bits sent in E bits.

    ``decode`` selects n_max = 10 (UCI decode) or 9 (DCI and broadcast
    encode). Raises ValueError when the information set cannot be filled.
    """
    n = mother_log2(K, E, DEC_NMAX if decode else ENC_NMAX)
    N = 1 << n
    mode = rate_match_mode(K, E, N)
    pattern = subblock_pattern(N)

    # Collect frozen positions of rate matching
    frozen_rm = np.zeros(N, dtype=bool)
    if mode == PUNCTURE:
        frozen_rm[pattern[: N - E]] = True
        if 4 * E >= 3 * N:
            T = math.ceil(3 * N / 4 - E / 2)
        else:
            T = math.ceil(9 * N / 16 - E / 4)
        frozen_rm[:T] = True
    elif mode == SHORTEN:
        frozen_rm[pattern[E:]] = True

    # Take the most reliable remaining indices
    order = reliability(N)
    remaining = order[~frozen_rm[order]]
    size = K + n_pc
    if size > remaining.size:
        raise ValueError(f"K + n_PC = {size} exceeds the {remaining.size} usable indices")
    by_reliability = remaining[remaining.size - size:]
    info_set = np.sort(by_reliability)

    # Place parity-check bits
    n_wm = 0
    pc_pos = np.zeros(0, dtype=np.int64)
    if n_pc:
        n_wm = 1 if E - K + 3 > 192 else 0
        pc_pos = by_reliability[: n_pc - n_wm]
        if n_wm:
            candidates = by_reliability[n_pc:]
            weights = np.array([bin(int(i)).count("1") for i in candidates])
            lightest = np.flatnonzero(weights == weights.min())
            pc_pos = np.concatenate([pc_pos, candidates[lightest[-1:]]])
        pc_pos = np.sort(pc_pos)

    mask = np.zeros(N, dtype=np.uint8)
    mask[info_set] = 1
    mask[pc_pos] = 0
    info_pos = np.flatnonzero(mask)
    frozen = np.ones(N, dtype=bool)
    frozen[info_set] = False
    return Construction(N, n, K, E, n_pc, n_wm, mode, mask, info_set, pc_pos, info_pos, frozen)
