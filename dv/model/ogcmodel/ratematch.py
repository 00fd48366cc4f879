"""Rate matching and rate recovery of TS 38.212 section 5.4.1."""

import numpy as np

from .construct import PUNCTURE, REPEAT, SHORTEN, rate_match_mode, subblock_pattern

LLR_IN_MAX = 127
LLR_CH_MAX = 31


def subblock_interleave(d):
    """Return y with y_n = d_J(n) (section 5.4.1.1)."""
    d = np.asarray(d)
    return d[subblock_pattern(d.shape[-1])]


def selection(E, N, K):
    """Return the sub-block position m carried by each e_k (section 5.4.1.2)."""
    mode = rate_match_mode(K, E, N)
    k = np.arange(E)
    if mode == REPEAT:
        return k % N
    if mode == PUNCTURE:
        return k + (N - E)
    return k


def channel_interleaver_size(E):
    """Return T, the smallest integer with T (T + 1) / 2 >= E."""
    T = int(np.floor(np.sqrt(2 * E)))
    while T * (T + 1) // 2 < E:
        T += 1
    while T > 1 and (T - 1) * T // 2 >= E:
        T -= 1
    return T


def channel_interleaver_pattern(E):
    """Return p with f_k = e_p(k), the channel interleaver of section 5.4.1.3.

    The triangle is filled row by row with e and read column by column, and
    the unused cells after e_(E-1) are skipped.
    """
    T = channel_interleaver_size(E)
    rows = np.concatenate([np.full(T - i, i) for i in range(T)])
    cols = np.concatenate([np.arange(T - i) for i in range(T)])
    index = np.full((T, T), -1, dtype=np.int64)
    used = min(E, rows.size)
    index[rows[:used], cols[:used]] = np.arange(used)
    order = []
    for j in range(T):
        column = index[: T - j, j]
        order.append(column[column >= 0])
    return np.concatenate(order)


def channel_interleave(e):
    """Return f from e (section 5.4.1.3)."""
    e = np.asarray(e)
    return e[channel_interleaver_pattern(e.shape[-1])]


def channel_deinterleave(f):
    """Return e from f, the inverse of channel_interleave."""
    f = np.asarray(f)
    e = np.empty_like(f)
    e[channel_interleaver_pattern(f.shape[-1])] = f
    return e


def rate_match(codeword_bits, E, K, ibil):
    """Return the E rate-matched bits of an N-bit mother codeword.

    K (information and CRC bits, without parity-check bits) selects
    puncturing or shortening. ``ibil`` applies the channel interleaver.
    """
    d = np.asarray(codeword_bits, dtype=np.uint8)
    N = d.size
    y = subblock_interleave(d)
    e = y[selection(E, N, K)]
    return channel_interleave(e) if ibil else e


def mother_index(E, N, K):
    """Return, for each e_k, the mother-code position j = J(m) it carries."""
    return subblock_pattern(N)[selection(E, N, K)]


def rate_recover_sums(llrs, E, N, K, ibil, scale):
    """Return the 8-bit sums s_j and the carried mask in mother-code order.

    This is steps 1 to 3 of the rate recovery of the decoder algorithm
    specification: every e_k carrying position j is summed without
    saturation, shifted right by ``scale`` and saturated to 127. ``carried``
    is False at punctured or shortened positions, whose sum is 0.
    """
    llrs = np.asarray(llrs, dtype=np.int64)
    if llrs.size != E:
        raise ValueError("expected E LLRs")
    e = channel_deinterleave(llrs) if ibil else llrs
    target = mother_index(E, N, K)
    total = np.zeros(N, dtype=np.int64)
    np.add.at(total, target, e)
    carried = np.zeros(N, dtype=bool)
    carried[target] = True
    sums = np.clip(total >> scale, -LLR_IN_MAX, LLR_IN_MAX)
    return sums, carried


def channel_llrs(sums, carried, mode):
    """Return the 6-bit channel LLRs c_j from the 8-bit sums (step 5)."""
    chan = np.clip(np.asarray(sums, dtype=np.int64), -LLR_CH_MAX, LLR_CH_MAX)
    if mode == PUNCTURE:
        chan[~carried] = 0
    elif mode == SHORTEN:
        chan[~carried] = LLR_CH_MAX
    return chan


def combine(sums, stored):
    """Return the combined sums sat(s_j + stored_j, 127) (step 4)."""
    return np.clip(np.asarray(sums, dtype=np.int64) + np.asarray(stored, dtype=np.int64),
                   -LLR_IN_MAX, LLR_IN_MAX)


def rate_recover(llrs, E, N, K, ibil, scale, stored=None):
    """Return the N 6-bit channel LLRs in mother-code order.

    ``llrs`` are the E received signed 8-bit LLRs in transmission order.
    With ``stored`` (combining), returns (channel LLRs, new stored sums).
    """
    sums, carried = rate_recover_sums(llrs, E, N, K, ibil, scale)
    mode = rate_match_mode(K, E, N)
    if stored is None:
        return channel_llrs(sums, carried, mode)
    sums = combine(sums, stored)
    return channel_llrs(sums, carried, mode), sums
