"""Fixed-point decoder: py3gpp cross-checks, hand-worked cases and properties."""

import numpy as np
import pytest
from py3gpp.nrPolarDecode import nrPolarDecode

from ogcmodel.construct import construct
from ogcmodel.decoder import PM_MAX, decode, decode_float
from ogcmodel.ratematch import rate_match, rate_recover
from helpers import bpsk_llrs, uci_codeword


def test_decode_1024_against_py3gpp_sc():
    # E = N = 1024 gives py3gpp's n_max = 10 code, decoded by its SC decoder
    rng = np.random.default_rng(1024)
    for A in [80, 300, 501]:
        params, code, block, codeword = uci_codeword(rng, A, 1024)
        llrs = bpsk_llrs(rng, codeword, 6.0, 1.0)
        chan = np.clip(llrs, -31, 31)
        ours = decode(chan, code.N, params.K, code.mask, code.pc_pos, 11, 8, leaf=True)
        theirs = nrPolarDecode(chan.astype(float), params.K, 1024, 8, nmax=10, iil=False, CRClen=11)
        assert ours.crc_pass
        assert np.array_equal(ours.bits, block)
        assert np.array_equal(theirs, block)


@pytest.mark.parametrize("A,E", [(12, 24), (12, 100), (15, 400), (19, 8192), (20, 100), (100, 1000),
                                 (200, 300), (300, 330), (501, 1024), (1012, 1087), (359, 8192)])
@pytest.mark.parametrize("L", [1, 2, 4, 8])
@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
def test_decode_high_snr(A, E, L, leaf):
    rng = np.random.default_rng(A * 10 + L)
    params, code, block, codeword = uci_codeword(rng, A, E)
    sent = rate_match(codeword, E, params.K, True)
    llrs = bpsk_llrs(rng, sent, 8.0, 1.0)
    chan = rate_recover(llrs, E, code.N, params.K, True, 0)
    result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, leaf=leaf)
    assert result.crc_pass
    assert np.array_equal(result.bits, block)
    assert result.metrics.min() >= 0


def _decode_traced(rng, A, E, L, snr, leaf=True):
    params, code, block, codeword = uci_codeword(rng, A, E)
    sent = rate_match(codeword, E, params.K, True)
    llrs = bpsk_llrs(rng, sent, snr, 1.0)
    chan = rate_recover(llrs, E, code.N, params.K, True, 0)
    result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, trace=True, leaf=leaf)
    return code, result


def _first_bit(record, before, norm_before):
    """Return the bit of the d = 0 candidate of every slot at a decision step."""
    if record.kind == "info":
        return (record.llr < 0).astype(int)
    if record.kind in ("rate1", "spc"):
        return np.zeros(len(record.live), dtype=int)
    base = before - norm_before
    metric0 = np.minimum(base + record.p0, PM_MAX)
    metric1 = np.minimum(base + record.p1, PM_MAX)
    return (metric1 < metric0).astype(int)


@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
@pytest.mark.parametrize("A,E,L,snr", [(20, 100, 8, -2.0), (100, 300, 4, 0.0), (15, 120, 8, -3.0),
                                       (40, 1024, 2, -6.0), (100, 1024, 8, -8.0), (30, 64, 8, 20.0),
                                       (16, 100, 8, -1.0), (200, 1024, 4, -3.0)])
def test_properties(A, E, L, snr, leaf):
    rng = np.random.default_rng(int(A + E + L))
    code, result = _decode_traced(rng, A, E, L, snr, leaf)
    steps = 0
    norm = 0
    metrics = np.zeros(L, dtype=np.int64)
    previous = None
    for record in result.trace:
        # Metrics stay in 0 to 4095 and the lag register follows the live minimum
        assert record.metrics[record.live].min() >= 0
        assert record.metrics.max() <= PM_MAX
        if record.kind.endswith("_commit"):
            # A commit changes no metric, live slot or M
            assert np.array_equal(record.metrics, previous.metrics) and record.norm == previous.norm
            assert np.array_equal(record.live, previous.live)
            continue
        if previous is not None:
            assert record.norm == previous.metrics[previous.live].min() - norm
        if record.kind in ("info", "rep") or (record.kind in ("rate1", "spc") and record.parents is not None):
            # Exactly min(L, 2^steps) paths live after every decision step
            steps += 1
            assert record.live.sum() == min(L, 2 ** steps)

            # A d = 1 child survives only together with its d = 0 sibling
            hard = _first_bit(record, metrics, norm)
            for slot in np.flatnonzero(record.live):
                parent = record.parents[slot]
                if record.bits[slot] != hard[parent]:
                    siblings = [s for s in np.flatnonzero(record.live)
                                if record.parents[s] == parent and record.bits[s] == hard[parent]]
                    assert siblings == [parent]
        else:
            assert record.parents is None
        norm = record.norm
        metrics = record.metrics
        previous = record
    assert len(result.bits) == code.K
    if leaf:
        assert steps == code.K
        assert [record.leaf for record in result.trace] == list(range(code.N))
    else:
        assert any(record.kind in ("rate0", "rep") for record in result.trace)


@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
def test_all_candidates_equal(leaf):
    # Zero channel LLRs make every key tie on metric 0, so (p, d) decides
    N = 32
    code = construct(20, 32, 0, True)
    result = decode(np.zeros(N, dtype=int), N, 20, code.mask, code.pc_pos, 11, 4, trace=True, leaf=leaf)
    steps = [record for record in result.trace if record.parents is not None]
    assert len(steps) == 20 if leaf else len(steps) >= 2
    assert steps[0].parents.tolist() == [0, 0, -1, -1] and steps[0].bits.tolist() == [0, 1, -1, -1]
    assert steps[1].parents.tolist() == [0, 1, 0, 1] and steps[1].bits.tolist() == [0, 0, 1, 1]
    for record in steps[2:]:
        assert record.parents.tolist() == [0, 1, 0, 1] and record.bits.tolist() == [0, 0, 1, 1]
    assert (result.metrics == 0).all()
    assert leaf or steps[0].kind == "rep"


@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
def test_metric_saturation_long_frozen_prefix(leaf):
    # Strongly wrong LLRs on a low-rate code would saturate without normalization
    N = 1024
    code = construct(111, 1024, 0, True)
    chan = np.full(N, -31)
    for L in [1, 8]:
        result = decode(chan, N, 111, code.mask, code.pc_pos, 11, L, trace=True, leaf=leaf)
        peak = max(int(record.metrics[record.live].max()) for record in result.trace)
        assert peak <= PM_MAX
        assert result.metrics[result.live].min() >= 0
        assert result.live.sum() == L


def test_verdict_prefers_crc_pass_then_metric():
    rng = np.random.default_rng(9)
    for _ in range(20):
        code, result = _decode_traced(rng, 20, 60, 8, -1.0)
        live = np.flatnonzero(result.live)
        passing = [s for s in live if result.crc_ok[s]]
        pool = passing if passing else list(live)
        best = min(pool, key=lambda s: (result.metrics[s], s))
        assert result.slot == best
        assert result.crc_pass == bool(passing)


def test_float_matches_fixed_at_high_snr():
    rng = np.random.default_rng(4)
    params, code, block, codeword = uci_codeword(rng, 60, 256)
    chan = np.where(codeword == 0, 8, -8)
    fixed = decode(chan, code.N, params.K, code.mask, code.pc_pos, 11, 4)
    floating = decode_float(chan.astype(float), code.N, params.K, code.mask, code.pc_pos, 11, 4)
    assert np.array_equal(fixed.bits, block) and np.array_equal(floating.bits, block)


@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
def test_speed_1024_l8(leaf):
    import time
    rng = np.random.default_rng(5)
    params, code, block, codeword = uci_codeword(rng, 501, 1024)
    chan = np.clip(bpsk_llrs(rng, codeword, 2.0, 1.0), -31, 31)
    # Count processor time, so a loaded machine running other tests does not fail it
    start = time.process_time()
    decode(chan, code.N, params.K, code.mask, code.pc_pos, 11, 8, leaf=leaf)
    assert time.process_time() - start < 1.0
