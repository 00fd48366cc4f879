"""Unit-interface word layouts, hand-worked."""

import numpy as np

from ogcmodel.formats import chan_rows, mask_flags, mask_words, pc_field, sum_rows


def test_mask_words():
    mask = np.zeros(64, dtype=int)
    mask[[0, 31, 32, 63]] = 1
    assert mask_words(mask) == [0x80000001, 0x80000001]
    assert len(mask_words(np.ones(1024, dtype=int))) == 32


def test_pc_field():
    assert pc_field([7, 11, 36]) == 7 | (11 << 10) | (36 << 20)
    assert pc_field([]) == 1023 | (1023 << 10) | (1023 << 20)


def test_chan_rows():
    chan = np.arange(64) % 32 - 16
    rows = chan_rows(chan)
    assert len(rows) == 2
    assert (rows[0] & 0x3F) == (chan[0] & 0x3F)
    assert ((rows[0] >> 96) & 0x3F) == (chan[32] & 0x3F)
    assert ((rows[1] >> 90) & 0x3F) == (chan[31] & 0x3F)
    assert ((rows[1] >> 186) & 0x3F) == (chan[63] & 0x3F)
    rows = chan_rows(np.full(32, -1))
    assert rows == [(1 << 192) - 1]


def test_sum_rows():
    sums = np.zeros(32, dtype=int)
    sums[16] = -127
    assert sum_rows(sums) == [0x81 << 128]


def test_mask_flags():
    mask = np.zeros(128, dtype=int)
    mask[63] = 1
    mask[[64, 95]] = 1
    mask[96:] = 1
    assert mask_flags(mask) == 0b00_00_10_01
    assert mask_flags(np.zeros(32, dtype=int)) == 0b01
    mask = np.zeros(32, dtype=int)
    mask[31] = 1
    assert mask_flags(mask) == 0b10
    assert mask_flags(np.zeros(1024, dtype=int)) == int("01" * 32, 2)
