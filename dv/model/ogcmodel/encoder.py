"""Polar encoders for DCI, broadcast and UCI."""

import numpy as np

from .construct import construct, uci_params
from .crc import attach_crc, attach_crc_dci
from .ratematch import rate_match
from .tables import INPUT_INTERLEAVER_MAX, K_IL_MAX


def input_interleaver(K):
    """Return pi with c'_k = c_pi(k), the input interleaver of section 5.3.1.1."""
    if K > K_IL_MAX:
        raise ValueError("K above 164 has no input interleaver")
    return INPUT_INTERLEAVER_MAX[INPUT_INTERLEAVER_MAX >= K_IL_MAX - K] - (K_IL_MAX - K)


def polar_transform(u):
    """Return x = u G_N over GF(2)."""
    x = np.array(u, dtype=np.uint8)
    N = x.size
    half = 1
    while half < N:
        x = x.reshape(-1, 2, half)
        x[:, 0, :] ^= x[:, 1, :]
        x = x.reshape(N)
        half *= 2
    return x


def place_bits(code, block):
    """Return u with the block at the information positions and parity-check bits.

    Parity-check bits follow the register of section 5.3.1.2. Frozen bits
    are 0.
    """
    u = np.zeros(code.N, dtype=np.uint8)
    u[code.info_pos] = block
    if code.n_pc:
        pc = set(int(p) for p in code.pc_pos)
        register = 0
        for index in range(code.N):
            register = (register >> 1) | ((register & 1) << 4)
            if index in pc:
                u[index] = register & 1
            elif code.mask[index]:
                register ^= int(u[index])
    return u


def encode_block(block, E, n_pc, decode, ibil, interleave):
    """Return (rate-matched bits, construction, mother codeword) of one block."""
    block = np.asarray(block, dtype=np.uint8)
    K = block.size
    code = construct(K, E, n_pc, decode)
    if interleave:
        block = block[input_interleaver(K)]
    codeword = polar_transform(place_bits(code, block))
    return rate_match(codeword, E, K, ibil), code, codeword


def encode_dci(payload, E, rnti):
    """Return the E coded bits of a DCI payload (section 7.3)."""
    block = attach_crc_dci(payload, rnti)
    return encode_block(block, E, 0, False, False, True)[0]


def encode_bch(payload, E):
    """Return the E coded bits of a 32-bit broadcast payload (section 7.1.4)."""
    block = attach_crc(payload, 24)
    return encode_block(block, E, 0, False, False, True)[0]


def encode_uci(payload, E, ibil=True):
    """Return the E coded bits of a UCI payload of 12 bits or more (section 6.3.1).

    A segmented payload is split into two codewords of E_r bits each,
    with one leading filler 0 when A is odd. When E is odd the last bit is
    a 0 that carries nothing.
    """
    payload = np.asarray(payload, dtype=np.uint8)
    params = uci_params(payload.size, E)
    if not params.segmented:
        block = attach_crc(payload, params.crc_len)
        return encode_block(block, E, params.n_pc, True, ibil, False)[0]
    padded = np.concatenate([np.zeros(params.filler, dtype=np.uint8), payload])
    parts = []
    for r in range(2):
        block = attach_crc(padded[r * params.A_r:(r + 1) * params.A_r], params.crc_len)
        parts.append(encode_block(block, params.E_r, 0, True, ibil, False)[0])
    parts.append(np.zeros(E - 2 * params.E_r, dtype=np.uint8))
    return np.concatenate(parts)
