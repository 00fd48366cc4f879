"""Encoded DCI codewords decoded again at high SNR."""

import numpy as np
import pytest
from py3gpp.nrPolarDecode import nrPolarDecode
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

from ogcmodel.encoder import encode_dci


@pytest.mark.parametrize("A,E,rnti", [(12, 864, 0x0000), (40, 864, 0x4321), (100, 1152, 0xFFFF), (140, 1728, 0x0001)])
def test_dci_codeword_decodes_back(A, E, rnti):
    # Encode with the model, send over BPSK at high SNR, decode with py3gpp
    rng = np.random.default_rng(A + E)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    codeword = np.asarray(encode_dci(payload, E, rnti), dtype=float)
    symbols = 1.0 - 2.0 * codeword
    received = symbols + rng.normal(0.0, 0.3, E)
    llrs = 2.0 * received / 0.09
    K = A + 24
    recovered = nrRateRecoverPolar(llrs, K, 512, False)
    decoded = np.asarray(nrPolarDecode(recovered, K, E, 8, padCRC=True, nmax=9, iil=True, CRClen=24)).ravel()

    # Compare the payload bits, because the CRC bits carry the RNTI mask
    assert np.array_equal(decoded[:A].astype(np.uint8), payload)
