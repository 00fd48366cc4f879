"""Two-codeword segmentation against py3gpp."""

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from ogcmodel.construct import uci_params
from ogcmodel.encoder import encode_uci
from ogcmodel.job import CRC0, CRC1, OP_DECODE, SEG, ST_OK, make_descriptor, pack_bits, run_job


def py3gpp_segments(payload, E):
    """Encode the two codewords of a segmented UCI payload with py3gpp."""
    params = uci_params(payload.size, E)
    padded = np.concatenate([np.zeros(params.filler, dtype=int), payload.astype(int)])
    parts = []
    for r in range(2):
        block = nrCRCEncode(padded[r * params.A_r:(r + 1) * params.A_r], "11").ravel()
        codeword = nrPolarEncode(block, params.E_r, nmax=10, iil=False)
        parts.append(nrRateMatchPolar(codeword, block.size, params.E_r, False))
    return parts


# Repetition (E_r >= N) so that py3gpp chooses N, and no channel interleaver, which py3gpp lacks
@pytest.mark.parametrize("A,E", [(400, 4096), (401, 4097), (1013, 4100), (1706, 8192)])
def test_segments_against_py3gpp(A, E):
    rng = np.random.default_rng(A + E)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    params = uci_params(A, E)
    assert params.segmented and params.filler == A % 2
    parts = py3gpp_segments(payload, E)
    coded = encode_uci(payload, E, False)
    assert np.array_equal(coded[:params.E_r], parts[0])
    assert np.array_equal(coded[params.E_r:2 * params.E_r], parts[1])

    # Decode the py3gpp codewords as one job, with the odd bit of E carrying nothing
    sent = np.concatenate(parts + [np.zeros(E - 2 * params.E_r, dtype=int)])
    llrs = (40 * (1 - 2 * sent)).astype(np.int8)
    words = make_descriptor(OP_DECODE, A=A, E=E, log2l=2, ibil=0)
    result = run_job(words, llrs.tobytes())
    assert result.status == ST_OK and result.crc == CRC0 | CRC1 | SEG
    assert result.out == pack_bits(payload)
