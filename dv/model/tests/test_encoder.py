"""Encoders against py3gpp."""

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from ogcmodel.construct import construct
from ogcmodel.encoder import encode_bch, encode_block, encode_dci, place_bits, polar_transform


@pytest.mark.parametrize("n_max,K", [(9, 40), (9, 100), (9, 164), (10, 65), (10, 300), (10, 1000)])
def test_polar_transform_against_py3gpp(n_max, K):
    # E = N leaves the information set of py3gpp's N = 2^n_max code
    N = 1 << n_max
    rng = np.random.default_rng(K)
    block = rng.integers(0, 2, K).astype(np.uint8)
    interleave = K <= 164
    _, code, codeword = encode_block(block, N, 0, n_max == 10, False, interleave)
    assert code.N == N
    expected = nrPolarEncode(block.astype(int), N, nmax=n_max, iil=interleave)
    assert np.array_equal(codeword, expected)


@pytest.mark.parametrize("A,E,rnti", [(12, 512, 0), (40, 600, 0x4321), (100, 864, 0xFFFF), (140, 1500, 0x0001)])
def test_dci_against_py3gpp(A, E, rnti):
    rng = np.random.default_rng(A)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    block = nrCRCEncode(np.concatenate([np.ones(24, dtype=int), payload]), "24C", rnti).ravel()[24:]
    codeword = nrPolarEncode(block, E, nmax=9, iil=True)
    expected = nrRateMatchPolar(codeword, block.size, E, False)
    assert np.array_equal(encode_dci(payload, E, rnti), expected)


def test_bch_against_py3gpp():
    rng = np.random.default_rng(32)
    payload = rng.integers(0, 2, 32).astype(np.uint8)
    block = nrCRCEncode(payload.astype(int), "24C").ravel()
    codeword = nrPolarEncode(block, 864, nmax=9, iil=True)
    expected = nrRateMatchPolar(codeword, 56, 864, False)
    assert np.array_equal(encode_bch(payload, 864), expected)


def test_parity_check_bits_hand_worked():
    # A parity-check bit is the XOR of the earlier non-parity-check information
    # bits whose distance to it is a multiple of 5
    rng = np.random.default_rng(11)
    for E in [30, 100, 300]:
        code = construct(18, E, 3, True)
        block = rng.integers(0, 2, 18).astype(np.uint8)
        u = place_bits(code, block)
        for pc in code.pc_pos:
            earlier = [j for j in code.info_pos if j < pc and (pc - j) % 5 == 0]
            assert u[pc] == (int(u[earlier].sum()) & 1 if earlier else 0)
        assert np.array_equal(u[code.info_pos], block)
        assert not u[code.frozen].any()


def test_transform_is_involution():
    rng = np.random.default_rng(2)
    for N in [32, 256, 1024]:
        u = rng.integers(0, 2, N).astype(np.uint8)
        assert np.array_equal(polar_transform(polar_transform(u)), u)
