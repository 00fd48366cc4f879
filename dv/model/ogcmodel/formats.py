"""Word layouts of the unit interfaces."""

import numpy as np

PC_UNUSED = 1023


def mask_words(mask):
    """Return the mask RAM words: bit b of word w is leaf 32 w + b (at least one word)."""
    mask = np.asarray(mask, dtype=np.int64)
    words = []
    for start in range(0, max(32, mask.size), 32):
        word = 0
        for bit, value in enumerate(mask[start:start + 32]):
            word |= int(value & 1) << bit
        words.append(word)
    return words


def mask_flags(mask):
    """Return the 64-bit mask flags: bit 2w when word w is all zero, bit 2w + 1 when only its bit 31 is set.

    Only the words that code construction writes (N / 32, at least one)
    have flags, and the others read 0.
    """
    flags = 0
    for w, word in enumerate(mask_words(mask)):
        if word == 0:
            flags |= 1 << (2 * w)
        if word == 1 << 31:
            flags |= 1 << (2 * w + 1)
    return flags


def pc_field(pc_pos):
    """Return the 30-bit parity-check field, ascending indices from bits 9:0 up, unused 1023."""
    positions = sorted(int(p) for p in pc_pos) + [PC_UNUSED] * (3 - len(pc_pos))
    return positions[0] | (positions[1] << 10) | (positions[2] << 20)


def chan_rows(chan):
    """Return the channel-buffer rows of N 6-bit LLRs as 192-bit integers.

    Row r holds positions 16 r to 16 r + 15 in bits 95:0 and N/2 + 16 r to
    N/2 + 16 r + 15 in bits 191:96, six bits each in two's complement.
    """
    chan = np.asarray(chan, dtype=np.int64)
    N = chan.size
    rows = []
    for r in range(max(1, N // 32)):
        row = 0
        positions = list(range(16 * r, 16 * r + 16)) + list(range(N // 2 + 16 * r, N // 2 + 16 * r + 16))
        for i, position in enumerate(positions):
            row |= (int(chan[position]) & 0x3F) << (6 * i)
        rows.append(row)
    return rows


def sum_rows(sums):
    """Return the 256-bit combining rows of N 8-bit sums, in channel-row order."""
    sums = np.asarray(sums, dtype=np.int64)
    N = sums.size
    rows = []
    for r in range(max(1, N // 32)):
        row = 0
        positions = list(range(16 * r, 16 * r + 16)) + list(range(N // 2 + 16 * r, N // 2 + 16 * r + 16))
        for i, position in enumerate(positions):
            row |= (int(sums[position]) & 0xFF) << (8 * i)
        rows.append(row)
    return rows
