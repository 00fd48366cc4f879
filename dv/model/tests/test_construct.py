"""Code construction against hand-worked cases of TS 38.212."""

import numpy as np
import pytest

from ogcmodel.construct import (PUNCTURE, REPEAT, SHORTEN, construct, mother_log2, subblock_pattern,
                                uci_params)
from ogcmodel.tables import RELIABILITY

# (K, E, n_max, N, mode) worked by hand from sections 5.3.1 and 5.4.1.2
MOTHER_CASES = [
    (31, 100, 10, 128, PUNCTURE),   # n1 = 7 (100 > 72), n2 = 8
    (18, 40, 10, 64, SHORTEN),      # 288 > 280
    (12, 40, 10, 64, PUNCTURE),
    (20, 72, 10, 64, REPEAT),       # 72 <= 9/8 64 and 20/72 < 9/16 give n1 = 6
    (20, 73, 10, 128, PUNCTURE),
    (41, 72, 10, 128, SHORTEN),     # 41/72 >= 9/16 keeps n1 = 7
    (18, 20, 10, 32, SHORTEN),      # n_min = 5
    (512, 8192, 10, 1024, REPEAT),  # n_max = 10
    (512, 1024, 10, 1024, REPEAT),
    (164, 8192, 9, 512, REPEAT),    # encoder n_max = 9
    (56, 864, 9, 512, REPEAT),      # broadcast: n2 = 9
    (111, 111, 10, 128, SHORTEN),
]


@pytest.mark.parametrize("K,E,n_max,N,mode", MOTHER_CASES)
def test_mother_code(K, E, n_max, N, mode):
    assert 1 << mother_log2(K, E, n_max) == N
    code = construct(K, E, 0, n_max == 10)
    assert code.N == N and code.mode == mode


def test_puncturing_prefix():
    # N = 128, E = 100 >= 3N/4: T = ceil(96 - 50) = 46
    code = construct(31, 100, 0, True)
    assert code.frozen[:46].all()
    assert code.frozen[subblock_pattern(128)[:28]].all()
    # N = 128, E = 80 < 3N/4: T = ceil(72 - 20) = 52
    code = construct(31, 80, 0, True)
    assert code.N == 128 and code.mode == PUNCTURE
    assert code.frozen[:52].all()
    assert code.frozen[subblock_pattern(128)[:48]].all()
    # The information set is the K most reliable remaining indices
    remaining = [i for i in RELIABILITY if i < 128 and i >= 52 and i not in set(subblock_pattern(128)[:48])]
    assert sorted(remaining[-31:]) == code.info_set.tolist()


def test_shortening_set():
    code = construct(18, 40, 0, True)
    assert code.frozen[subblock_pattern(64)[40:]].all()


def test_uci_params():
    assert uci_params(12, 100)[1:5] == (6, 3, 18, False)
    assert uci_params(19, 100)[1:5] == (6, 3, 25, False)
    assert uci_params(20, 100)[1:5] == (11, 0, 31, False)
    # Segmentation boundaries
    assert not uci_params(1012, 1060).segmented
    params = uci_params(1013, 1060)
    assert params.segmented and params.A_r == 507 and params.K_r == 518 and params.E_r == 530
    assert params.filler == 1
    assert uci_params(360, 1088).segmented and not uci_params(360, 1087).segmented
    assert not uci_params(359, 4000).segmented
    params = uci_params(400, 2001)
    assert params.A_r == 200 and params.E_r == 1000 and params.filler == 0


def _pc_reference(code):
    """Return the parity-check positions by the wording of section 5.3.1.2."""
    order = [int(i) for i in RELIABILITY if i < code.N and not code.frozen[i]]
    least = order[: 3 - code.n_wm]
    if not code.n_wm:
        return sorted(least)
    top = order[3:]
    weights = {i: 2 ** bin(i).count("1") for i in top}
    lightest = min(weights.values())
    best = [i for i in top if weights[i] == lightest][-1]
    return sorted(least + [best])


@pytest.mark.parametrize("A,E", [(12, 30), (12, 100), (12, 207), (12, 208), (15, 400), (19, 1000),
                                 (19, 8192), (13, 300), (17, 50)])
def test_parity_check_positions(A, E):
    params = uci_params(A, E)
    code = construct(params.K, E, params.n_pc, True)
    assert code.n_wm == (1 if E - params.K + 3 > 192 else 0)
    assert code.pc_pos.tolist() == _pc_reference(code)
    assert code.info_set.size == params.K + 3 and code.info_pos.size == params.K
    assert int(code.mask.sum()) == params.K and not code.mask[code.pc_pos].any()


def test_wm_boundary_hand_worked():
    # A = 12 gives K = 18, and E - 18 + 3 > 192 starts at E = 208
    assert construct(18, 207, 3, True).n_wm == 0
    assert construct(18, 208, 3, True).n_wm == 1


def test_every_valid_uci_size_fills():
    # K + n_PC <= E must always leave enough usable indices
    rng = np.random.default_rng(5)
    for _ in range(3000):
        A = int(rng.integers(12, 1707))
        E = int(rng.integers(1, 8193))
        params = uci_params(A, E)
        if params.K_r + params.n_pc > params.E_r:
            continue
        code = construct(params.K_r, params.E_r, params.n_pc, True)
        assert code.info_set.size == params.K_r + params.n_pc
    for A in range(12, 20):
        E = uci_params(A, 100).K + 3
        construct(uci_params(A, E).K, E, 3, True)
