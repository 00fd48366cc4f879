"""Shared helpers of the model tests."""

import numpy as np

from ogcmodel.construct import uci_params, construct
from ogcmodel.crc import attach_crc
from ogcmodel.encoder import place_bits, polar_transform


def uci_codeword(rng, A, E):
    """Return (code, block, mother codeword) of a random unsegmented UCI payload."""
    params = uci_params(A, E)
    code = construct(params.K, E, params.n_pc, True)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    block = attach_crc(payload, params.crc_len)
    return params, code, block, polar_transform(place_bits(code, block))


def bpsk_llrs(rng, bits, snr_db, scale):
    """Return 8-bit LLRs of BPSK bits over AWGN at a given Es/N0."""
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
    received = 1.0 - 2.0 * bits + sigma * rng.standard_normal(bits.size)
    return np.clip(np.round(received * 2 / sigma ** 2 * scale), -127, 127).astype(np.int64)
