"""Fixed-point decoder against the iterative loop of the accuracy run."""

import numpy as np

from accuracy import scl_kernel, walk_steps
from ogcmodel.construct import construct, uci_params
from ogcmodel.crc import POLY
from ogcmodel.decoder import decode, leaf_kinds
from ogcmodel.encoder import encode_uci
from ogcmodel.ratematch import rate_recover

seed_kernel_check = 77
CASES = 200


def test_recursive_and_iterative_decoders_agree():
    # The two decoders are written differently (recursive with whole-state
    # copies, iterative with per-slot arrays), so agreement checks the walk
    rng = np.random.default_rng(seed_kernel_check)
    done = 0
    while done < CASES:
        A = int(rng.integers(12, 20)) if rng.random() < 0.4 else int(rng.integers(20, 700))
        params = uci_params(A, 1000)
        low = params.K + params.n_pc
        E = int(rng.integers(low, min(2000, 6 * low)))
        params = uci_params(A, E)
        if params.segmented:
            continue
        code = construct(params.K, E, params.n_pc, True)
        L = int(rng.choice([1, 2, 4, 8]))
        sent = encode_uci(rng.integers(0, 2, A).astype(np.uint8), E)
        snr = 10 * np.log10(params.K / E) + rng.uniform(-2, 4)
        sigma = np.sqrt(0.5 / 10 ** (snr / 10))
        received = 1 - 2.0 * sent + sigma * rng.standard_normal(E)
        llrs = np.clip(np.round(received * 4 / sigma ** 2), -127, 127).astype(np.int64)
        chan = rate_recover(llrs, E, code.N, params.K, True, int(rng.integers(0, 3)))
        kinds = leaf_kinds(code.N, code.mask, code.pc_pos)
        for leaf in (True, False):
            model = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, leaf=leaf)
            bits, passed, slot = scl_kernel(chan.astype(np.float64), kinds, *walk_steps(kinds, not leaf),
                                            POLY[params.crc_len], params.crc_len, L, True)
            assert np.array_equal(bits, model.bits), (A, E, L, leaf)
            assert passed == model.crc_pass and slot == model.slot, (A, E, L, leaf)
        done += 1
