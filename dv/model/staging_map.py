#!/usr/bin/env python3
"""Check the rate-recovery staging-bank mapping for every E from 1 to 8,192.

The mapping and the walk are those of the rate-recovery design document. The
channel interleaver comes from the reference model (ogcmodel.ratematch).
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
from ogcmodel.ratematch import channel_interleaver_pattern, channel_interleaver_size  # noqa: E402

BANKS = 16
BANK_DEPTH = 512
LANES = 8
E_MAX = 8192


def triangle_size(E):
    """Find T as the hardware does: steps of 16, then steps of 1."""
    size, cells = 0, 0
    while cells + 16 * size + 136 < E:
        cells += 16 * size + 136
        size += 16
    while cells < E:
        size += 1
        cells += size
    return size, cells - E


def null_rows(nulls):
    """Return Q and z' for the null cells at the bottom of the triangle."""
    rows, cells = 0, 0
    while cells + rows + 1 <= nulls:
        cells += rows + 1
        rows += 1
    return rows, nulls - cells


def column_length(j, size, rows, tail):
    length = size - j - max(0, rows - j)
    if j <= rows and j + tail >= rows + 1:
        length -= 1
    return length


def lane_step(d, stride):
    """Index step from lane 0 to lane d of a piece that starts at stride s."""
    return d * stride - d * (d - 1) // 2


def piece_counts(stride, remain):
    """Cut one column of the walk into pieces, as the walker does.

    A piece has at most LANES lanes and, with IBIL, at most (stride mod 16)
    + 1, and it ends with the column. Beats are assumed to arrive every
    cycle, so the beat boundary never cuts a piece.
    """
    counts = []
    while remain > 0:
        count = min(LANES, stride % BANKS + 1, remain)
        counts.append(count)
        stride -= count
        remain -= count
    return counts


def check_bank_rule(failures):
    """Check that the piece rule keeps the lanes of a piece in different banks."""
    for stride in range(1, 256):
        for count in range(1, min(LANES, stride % BANKS + 1, stride) + 1):
            banks = {lane_step(d, stride) % BANKS for d in range(count)}
            if len(banks) != count:
                failures.append("stride %d: %d lanes share a bank" % (stride, count))


def check(E, ibil, failures, memo):
    """Check one E; return the number of pieces, one write cycle each."""
    if ibil:
        size, nulls = triangle_size(E)
        if size != channel_interleaver_size(E):
            failures.append("E=%d: T %d, model %d" % (E, size, channel_interleaver_size(E)))
            return None
        k = channel_interleaver_pattern(E)
        starts = np.concatenate(([0], np.cumsum(size - np.arange(size))))
        row = np.searchsorted(starts, k, side="right") - 1
        col = k - starts[row]
        rows, tail = null_rows(nulls)
        expected = np.array([column_length(j, size, rows, tail) for j in range(size)])
        found = np.bincount(col, minlength=size)
        if np.any(expected != found) or np.any(expected < 1):
            failures.append("E=%d: column lengths differ from the walk" % E)
            return None
        same = col[1:] == col[:-1]
        if np.any(np.diff(col) < 0) or np.any(np.diff(row)[same] != 1):
            failures.append("E=%d: arrival order is not column order" % E)
        # Piece starts, column by column
        new_piece = np.zeros(E, dtype=bool)
        head = 0
        for length in expected:
            key = (size, int(length))
            if key not in memo:
                memo[key] = np.cumsum([0] + piece_counts(size, int(length))[:-1])
            new_piece[head + memo[key]] = True
            head += length
    else:
        k = np.arange(E)
        row = np.zeros(E, dtype=np.int64)
        col = np.zeros(E, dtype=np.int64)
        size = 1
        new_piece = (np.arange(E) % LANES) == 0

    # Bijection into 16 banks of BANK_DEPTH entries
    bank = k & (BANKS - 1)
    addr = k >> 4
    slots = addr * BANKS + bank
    if np.unique(slots).size != E or addr.max() >= BANK_DEPTH:
        failures.append("E=%d ibil=%d: mapping is not a bijection into the banks" % (E, ibil))

    # Lane indices: the piece start plus the stepped strides
    f = np.arange(E)
    piece = np.cumsum(new_piece) - 1
    first = np.flatnonzero(new_piece)
    lane = f - first[piece]
    if lane.max() >= LANES:
        failures.append("E=%d ibil=%d: a piece has more than %d lanes" % (E, ibil, LANES))
    if ibil:
        predicted = k[first[piece]] + lane_step(lane, size - row[first[piece]])
    else:
        predicted = k[first[piece]] + lane
    if np.any(predicted != k):
        failures.append("E=%d ibil=%d: lane index formula differs" % (E, ibil))

    # A piece never takes one bank twice
    counts = np.bincount(piece * BANKS + bank, minlength=(piece[-1] + 1) * BANKS)
    if counts.max() > 1:
        failures.append("E=%d ibil=%d: a piece takes one bank twice" % (E, ibil))

    # Row segments: any 16 consecutive indices sit in 16 different banks
    window = min(E, BANKS)
    order = np.empty(E, dtype=np.int64)
    order[k] = bank
    windows = np.sort(np.lib.stride_tricks.sliding_window_view(order, window), axis=1)
    if np.any(np.diff(windows, axis=1) == 0):
        failures.append("E=%d ibil=%d: a gather read repeats a bank" % (E, ibil))
    return first.size


def main():
    failures = []
    check_bank_rule(failures)
    print("staging map: piece rule checked for strides 1 to 255, %d failures" % len(failures),
          flush=True)
    cycles = {}
    memo = {}
    for E in range(1, E_MAX + 1):
        for ibil in (1, 0):
            pieces = check(E, ibil, failures, memo)
            if E == E_MAX and pieces is not None:
                cycles[ibil] = pieces
        if E % 1024 == 0:
            print("staging map: E up to %d checked, %d failures" % (E, len(failures)), flush=True)
    for line in failures[:20]:
        print("FAIL: " + line)
    print("staging map: E=%d writes in %d cycles with IBIL and %d without" % (
        E_MAX, cycles.get(1, 0), cycles.get(0, 0)))
    if failures:
        print("FAIL: %d failures" % len(failures))
        return 1
    print("PASS: staging map is a bijection into %d banks of %d for E 1 to %d" % (
        BANKS, BANK_DEPTH, E_MAX))
    return 0


if __name__ == "__main__":
    sys.exit(main())
