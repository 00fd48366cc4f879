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


def check(E, ibil, failures):
    """Check one E; return the bank counts of every write piece."""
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
    else:
        k = np.arange(E)
        row = np.zeros(E, dtype=np.int64)
        col = np.zeros(E, dtype=np.int64)
        size = 1

    # Bijection into 16 banks of BANK_DEPTH entries
    bank = k & (BANKS - 1)
    addr = k >> 4
    slots = addr * BANKS + bank
    if np.unique(slots).size != E or addr.max() >= BANK_DEPTH:
        failures.append("E=%d ibil=%d: mapping is not a bijection into the banks" % (E, ibil))

    # Column pieces: a beat and a column at a time
    f = np.arange(E)
    new_piece = np.ones(E, dtype=bool)
    new_piece[1:] = ((f[1:] & 15) == 0) | (col[1:] != col[:-1])
    piece = np.cumsum(new_piece) - 1
    first = np.flatnonzero(new_piece)
    lane = f - first[piece]
    if ibil:
        stride = size - row[first[piece]]
        predicted = k[first[piece]] + lane * stride - lane * (lane - 1) // 2
    else:
        predicted = k[first[piece]] + lane
    if np.any(predicted != k):
        failures.append("E=%d ibil=%d: lane index formula differs" % (E, ibil))

    # Each piece takes a bank at most twice, so it writes in one or two cycles
    counts = np.bincount(piece * BANKS + bank, minlength=(piece[-1] + 1) * BANKS)
    per_piece = counts.reshape(-1, BANKS).max(axis=1)
    if per_piece.max() > 2:
        failures.append("E=%d ibil=%d: a piece takes one bank %d times" % (
            E, ibil, per_piece.max()))

    # Row segments: any 16 consecutive indices sit in 16 different banks
    window = min(E, BANKS)
    order = np.empty(E, dtype=np.int64)
    order[k] = bank
    windows = np.sort(np.lib.stride_tricks.sliding_window_view(order, window), axis=1)
    if np.any(np.diff(windows, axis=1) == 0):
        failures.append("E=%d ibil=%d: a gather read repeats a bank" % (E, ibil))
    return counts.reshape(-1, BANKS)


def write_cycles(counts):
    """Count the write cycles with one held write per bank.

    A piece is taken when no bank has both a held write and two new lanes.
    A bank then writes its held lane or its first new lane, and holds what
    is left. A piece that is refused waits one cycle while the holds drain.
    """
    held = np.zeros(BANKS, dtype=np.int64)
    cycles = 0
    for lanes in counts:
        cycles += 1
        if np.any(held + lanes > 2):
            held[:] = 0
            cycles += 1
        held = np.maximum(held + lanes - 1, 0)
    return cycles + int(held.any())


def main():
    failures = []
    worst = {}
    for E in range(1, E_MAX + 1):
        for ibil in (1, 0):
            counts = check(E, ibil, failures)
            if E == E_MAX and counts is not None:
                worst[ibil] = write_cycles(counts)
        if E % 1024 == 0:
            print("staging map: E up to %d checked, %d failures" % (E, len(failures)), flush=True)
    for line in failures[:20]:
        print("FAIL: " + line)
    print("staging map: E=%d writes in %d cycles with IBIL and %d without" % (
        E_MAX, worst.get(1, 0), worst.get(0, 0)))
    if failures:
        print("FAIL: %d failures" % len(failures))
        return 1
    print("PASS: staging map is a bijection into %d banks of %d for E 1 to %d" % (
        BANKS, BANK_DEPTH, E_MAX))
    return 0


if __name__ == "__main__":
    sys.exit(main())
