"""CRC attachment against py3gpp."""

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode

from ogcmodel.crc import attach_crc, attach_crc_dci, crc_check, crc_register

NAMES = {6: "6", 11: "11", 24: "24C"}


@pytest.mark.parametrize("length", [6, 11, 24])
def test_crc_against_py3gpp(length):
    rng = np.random.default_rng(length)
    for size in [1, 12, 19, 20, 33, 100, 500, 1012]:
        payload = rng.integers(0, 2, size).astype(np.uint8)
        expected = nrCRCEncode(payload.astype(int), NAMES[length]).ravel()
        block = attach_crc(payload, length)
        assert np.array_equal(block, expected)
        assert crc_check(block, length)
        block[rng.integers(size)] ^= 1
        assert not crc_check(block, length)


def test_dci_crc_against_py3gpp():
    rng = np.random.default_rng(24)
    for size, rnti in [(12, 0), (40, 0xFFFF), (57, 0x1234), (140, 0xA5C3)]:
        payload = rng.integers(0, 2, size).astype(np.uint8)
        prefixed = np.concatenate([np.ones(24, dtype=int), payload])
        expected = nrCRCEncode(prefixed, "24C", rnti).ravel()[24:]
        assert np.array_equal(attach_crc_dci(payload, rnti), expected)


def test_crc_register_hand_worked():
    # A single 1 leaves the polynomial in the register
    assert crc_register([1], 6) == 0x21
    assert crc_register([1], 11) == 0x621
    assert crc_register([1, 0], 6) == (0x21 << 1) & 0x3F ^ 0x21
