"""Rate matching and recovery."""

import numpy as np
import pytest
from py3gpp.nrRateMatchPolar import nrRateMatchPolar
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

from ogcmodel.construct import PUNCTURE, REPEAT, SHORTEN, rate_match_mode, subblock_pattern
from ogcmodel.ratematch import (channel_deinterleave, channel_interleave, channel_interleaver_pattern,
                                mother_index, rate_match, rate_recover, rate_recover_sums)


@pytest.mark.parametrize("N,E", [(32, 32), (64, 100), (128, 500), (256, 256), (512, 864), (1024, 8192)])
def test_repetition_against_py3gpp(N, E):
    rng = np.random.default_rng(N + E)
    codeword = rng.integers(0, 2, N).astype(np.uint8)
    expected = nrRateMatchPolar(codeword.astype(int), 1, E, False)
    assert np.array_equal(rate_match(codeword, E, 1, False), expected)


@pytest.mark.parametrize("N,E", [(32, 32), (64, 100), (256, 1000), (1024, 4096)])
def test_recovery_sums_against_py3gpp(N, E):
    rng = np.random.default_rng(N * E)
    llrs = rng.integers(-3, 4, E)
    expected = nrRateRecoverPolar(llrs.astype(float), 1, N, False, discardRepetition=False)
    sums, carried = rate_recover_sums(llrs, E, N, 1, False, 0)
    assert carried.all()
    assert np.array_equal(sums, expected.astype(np.int64))


def test_channel_interleaver_hand_worked():
    # E = 10 gives T = 4, rows e0-e3, e4-e6, e7-e8, e9 read by columns
    assert channel_interleaver_pattern(10).tolist() == [0, 4, 7, 9, 1, 5, 8, 2, 6, 3]
    # E = 8 leaves the last two cells of the triangle empty
    assert channel_interleaver_pattern(8).tolist() == [0, 4, 7, 1, 5, 2, 6, 3]


@pytest.mark.parametrize("E", [1, 2, 3, 55, 56, 864, 1000, 4095, 8192])
def test_channel_interleaver_inverse(E):
    values = np.arange(E)
    interleaved = channel_interleave(values)
    assert sorted(interleaved.tolist()) == list(range(E))
    assert np.array_equal(channel_deinterleave(interleaved), values)


def test_selection_hand_worked():
    # Puncturing drops the first N - E interleaved bits, shortening the last
    N = 64
    J = subblock_pattern(N)
    assert rate_match_mode(12, 40, N) == PUNCTURE
    assert np.array_equal(mother_index(40, N, 12), J[24:])
    assert rate_match_mode(18, 40, N) == SHORTEN
    assert np.array_equal(mother_index(40, N, 18), J[:40])
    assert rate_match_mode(18, 64, N) == REPEAT
    assert np.array_equal(mother_index(70, N, 18), J[np.arange(70) % 64])


def _copies(N, E, values, scale):
    """Put the given values on every copy of mother position J(0) = 0."""
    llrs = np.zeros(E, dtype=np.int64)
    positions = np.flatnonzero(mother_index(E, N, 1) == 0)
    llrs[positions] = values
    return rate_recover_sums(llrs, E, N, 1, False, scale)[0][0]


def test_repetition_sum_then_saturate():
    # Four copies +100 +100 -100 -60 sum to +40, not the -33 of running saturation
    assert _copies(256, 1024, [100, 100, -100, -60], 0) == 40
    assert _copies(256, 1024, [100, 100, -100, -60], 1) == 20
    chan = rate_recover(np.where(mother_index(1024, 256, 1) == 0,
                                 np.resize([100, 100, -100, -60], 1024), 0), 1024, 256, 1, False, 0)
    assert chan[0] == 31
    # Large sums saturate once after the shift
    assert _copies(256, 8192, [127] * 32, 0) == 127
    assert _copies(256, 8192, [127] * 32, 5) == 127
    assert _copies(256, 8192, [-127] * 32, 7) == -32
    # The shift rounds toward minus infinity
    assert _copies(256, 512, [-1, -2], 1) == -2


def test_fill_values():
    N, E = 64, 40
    rng = np.random.default_rng(7)
    llrs = rng.integers(-127, 128, E)
    J = subblock_pattern(N)
    # Shortening with SCALE 3 writes +31 at every shortened position
    chan = rate_recover(llrs, E, N, 18, False, 3)
    assert (chan[J[40:]] == 31).all()
    assert np.array_equal(chan[J[:40]], np.clip(llrs >> 3, -31, 31))
    # Puncturing writes 0
    chan = rate_recover(llrs, E, N, 12, True, 0)
    assert (chan[J[:24]] == 0).all()
    assert np.array_equal(chan[J[24:]], np.clip(channel_deinterleave(llrs), -31, 31))


def test_match_then_recover_round_trip():
    rng = np.random.default_rng(3)
    for N, E, K in [(64, 40, 12), (64, 40, 18), (128, 300, 30), (1024, 700, 400), (32, 8192, 20)]:
        codeword = rng.integers(0, 2, N).astype(np.uint8)
        sent = rate_match(codeword, E, K, True)
        llrs = np.where(sent == 0, 4, -4)
        chan = rate_recover(llrs, E, N, K, True, 0)
        carried = rate_recover_sums(llrs, E, N, K, True, 0)[1]
        assert np.array_equal((chan[carried] < 0).astype(np.uint8), codeword[carried])
