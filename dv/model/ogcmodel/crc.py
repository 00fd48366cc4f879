"""CRC attachment of TS 38.212 section 5.1."""

import numpy as np

# Generator polynomials without the leading term
POLY = {
    6: 0x21,
    11: 0x621,
    24: 0xB2B117,
}


def crc_register(bits, length, init=0):
    """Return the CRC register after shifting in ``bits``.

    The register starts at ``init`` and takes one bit per step as in the
    decoder algorithm specification (fb = b XOR R[msb]). The register is zero
    after a block whose attached CRC is correct.
    """
    poly = POLY[length]
    top = length - 1
    full = (1 << length) - 1
    reg = init
    for bit in np.asarray(bits, dtype=np.int64).tolist():
        feedback = (bit & 1) ^ ((reg >> top) & 1)
        reg = (reg << 1) & full
        if feedback:
            reg ^= poly
    return reg


def crc_parity(bits, length):
    """Return the ``length`` CRC parity bits of ``bits``, p_0 first."""
    reg = crc_register(bits, length)
    return np.array([(reg >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.uint8)


def attach_crc(payload, length):
    """Return the payload followed by its CRC (UCI and broadcast)."""
    payload = np.asarray(payload, dtype=np.uint8)
    return np.concatenate([payload, crc_parity(payload, length)])


def attach_crc_dci(payload, rnti):
    """Return a DCI payload followed by its scrambled CRC24C.

    The parity is computed over 24 ones followed by the payload, and the
    last 16 parity bits are XORed with the RNTI, most significant bit first
    (TS 38.212 section 7.3.2). The ones are not part of the result.
    """
    payload = np.asarray(payload, dtype=np.uint8)
    parity = crc_parity(np.concatenate([np.ones(24, dtype=np.uint8), payload]), 24)
    rnti_bits = np.array([(rnti >> (15 - i)) & 1 for i in range(16)], dtype=np.uint8)
    parity[8:] ^= rnti_bits
    return np.concatenate([payload, parity])


def crc_check(block, length):
    """Return True when ``block`` (payload and CRC) has a zero remainder."""
    return crc_register(block, length) == 0
