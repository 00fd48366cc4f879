"""Constant tables against py3gpp."""

import numpy as np
import pytest
from py3gpp.helper import frozen_pos_table, generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

from ogcmodel.construct import construct, subblock_pattern
from ogcmodel.encoder import input_interleaver
from ogcmodel.tables import RELIABILITY


def test_reliability_sequence():
    assert RELIABILITY.size == 1024
    assert np.array_equal(RELIABILITY, frozen_pos_table)
    assert sorted(RELIABILITY.tolist()) == list(range(1024))


@pytest.mark.parametrize("N", [32, 64, 128, 256, 512, 1024])
def test_information_set_without_rate_matching(N):
    # With E = N there is no rate-matching frozen set, so py3gpp's ranking applies
    for K in range(max(1, N // 8 + 1), N, max(1, N // 37)):
        code = construct(K, N, 0, True)
        if code.N != N:
            continue
        _, info = generate_5g_ranking(int(K), int(N))
        assert np.array_equal(code.info_set, info), (N, K)


@pytest.mark.parametrize("K", range(1, 165))
def test_input_interleaver(K):
    assert np.array_equal(input_interleaver(K), polar_precode_interleave(K))


@pytest.mark.parametrize("N", [32, 64, 128, 256, 512, 1024])
def test_subblock_pattern(N):
    assert np.array_equal(subblock_pattern(N), subblock_interleaving(np.arange(N)))
