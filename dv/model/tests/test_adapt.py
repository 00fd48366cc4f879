"""Adaptive list size: second pass at MAX_L on a CRC failure."""

import numpy as np
import pytest

import gen_jobs
from ogcmodel import job
from ogcmodel.construct import uci_params
from ogcmodel.encoder import encode_uci
from ogcmodel.job import (BUILDS, OP_DECODE, OP_ENC_DCI, RETRY0, RETRY1, ST_CRC_FAIL, ST_INVALID, ST_OK,
                          CombStore, make_descriptor, parse_descriptor, record_key, run_job)
from helpers import bpsk_llrs

LOG2 = {1: 0, 2: 1, 4: 2, 8: 3}


def _noisy(seed, A, E, snr):
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    llrs = bpsk_llrs(rng, encode_uci(payload, E).astype(float), snr, 2.0)
    return llrs.astype(np.int8).tobytes()


def _plain(words, log2l=None):
    plain = list(words)
    plain[0] &= ~(1 << 11)
    if log2l is not None:
        plain[0] = (plain[0] & ~0x30) | (log2l << 4)
    return plain


def test_descriptor_bit():
    words = make_descriptor(OP_DECODE, A=40, E=200, log2l=1, adapt=1)
    assert words[0] == 0x811
    assert parse_descriptor(words).adapt == 1
    assert parse_descriptor(_plain(words)).adapt == 0


@pytest.mark.parametrize("build", ["default", "small"])
@pytest.mark.parametrize("L", [1, 2, 4])
def test_retry_is_a_decode_at_max_l(build, L):
    build = BUILDS[build]
    retried = kept = 0
    for seed in range(12):
        data = _noisy([seed, L], 40, 200, -5.5)
        words = make_descriptor(OP_DECODE, A=40, E=200, log2l=LOG2[L], ibil=1, adapt=1)
        result = run_job(words, data, build)
        at_l = run_job(_plain(words), data, build)
        at_max = run_job(_plain(words, LOG2[build.max_l]), data, build)
        if at_l.status == ST_OK or L == build.max_l:
            assert record_key(result) == record_key(at_l)
            assert result.retry == 0
            kept += 1
        else:
            assert result.retry == RETRY0
            assert record_key(result)[:3] == record_key(at_max)[:3]
            assert not result.first[0].crc_pass
            retried += 1
    assert kept and (retried or L == build.max_l)


@pytest.mark.parametrize("build", ["default", "small"])
def test_one_pass_at_max_l(build):
    build = BUILDS[build]
    for seed in range(6):
        data = _noisy([seed, 99], 40, 200, -6.5)
        words = make_descriptor(OP_DECODE, A=40, E=200, log2l=LOG2[build.max_l], ibil=1, adapt=1)
        result = run_job(words, data, build)
        assert result.retry == 0
        assert record_key(result) == record_key(run_job(_plain(words), data, build))


def test_segmented_codewords_retry_alone():
    build = BUILDS["default"]
    A, E = 400, 2000
    params = uci_params(A, E)
    seen = set()
    for seed in range(8):
        data = _noisy([seed, 7], A, E, -6.5)
        words = make_descriptor(OP_DECODE, A=A, E=E, log2l=1, ibil=1, adapt=1)
        result = run_job(words, data, build)
        assert result.crc & job.SEG
        for index in range(2):
            part = data[index * params.E_r:(index + 1) * params.E_r]
            one = make_descriptor(OP_DECODE, A=params.A_r, E=params.E_r, log2l=1, ibil=1)
            first = run_job(one, part, build)
            again = run_job(_plain(one, 3), part, build)
            retried = bool(result.retry & (RETRY0 << index))
            assert retried == (first.status == ST_CRC_FAIL)
            final = again if retried else first
            assert bool(result.crc & (job.CRC0 << index)) == (final.status == ST_OK)
            assert result.codewords[index].bits.tolist() == final.codewords[0].bits.tolist()
        seen.add(result.retry)
    assert len(seen) >= 2


def test_adapt_makes_nothing_invalid():
    for fields in [dict(A=11, E=10), dict(A=100, E=100), dict(A=100, E=300, comb_op=3)]:
        words = make_descriptor(OP_DECODE, log2l=1, ibil=1, adapt=1, **fields)
        assert run_job(words, bytes(8192)).status == ST_INVALID
    words = make_descriptor(OP_DECODE, A=40, E=200, log2l=3, adapt=1)
    assert run_job(words, bytes(200), BUILDS["small"]).status == ST_INVALID
    assert run_job(words, bytes(200)).status in (ST_OK, ST_CRC_FAIL)


def test_encode_ignores_adapt():
    payload = bytes([0x5A, 0x33, 0x0F, 0xC3, 0x81])
    words = make_descriptor(OP_ENC_DCI, A=40, E=200, rnti=0x1234)
    flagged = make_descriptor(OP_ENC_DCI, A=40, E=200, rnti=0x1234, adapt=1)
    assert record_key(run_job(flagged, payload)) == record_key(run_job(words, payload))


def test_combining_follows_the_final_verdict():
    outcomes = set()
    for seed in range(16):
        data = _noisy([seed, 5], 40, 200, -5.5)
        store = CombStore()
        words = make_descriptor(OP_DECODE, A=40, E=200, log2l=0, ibil=1, comb_op=1, comb_ctx=4, adapt=1)
        result = run_job(words, data, BUILDS["default"], store)
        assert store.contexts[4].valid == (result.status == ST_CRC_FAIL)
        outcomes.add((result.retry, result.status))
    assert (RETRY0, ST_OK) in outcomes and (0, ST_OK) in outcomes


@pytest.mark.parametrize("want", ["first_pass", "retry_pass", "retry_fail"])
def test_wants(want):
    fields = dict(gen_jobs.DEFAULTS, A=40, E=200, L=2, snr=-5.5, adapt=1, want=want)
    words, data = gen_jobs.build_case(f"test_{want}", fields, 1)
    failing, retry_passes = gen_jobs.ADAPT_WANTS[want]
    for build in BUILDS.values():
        result = run_job(words, data, build)
        assert bool(result.retry) == (want != "first_pass")
        if result.retry:
            assert (result.status == ST_OK) == retry_passes


def test_segmented_want_and_twins():
    fields = dict(gen_jobs.DEFAULTS, A=400, E=2000, L=2, snr=-6.5, adapt=1, want="retry_cw1_only")
    words, data = gen_jobs.build_case("test_cw1", fields, 1)
    build = BUILDS["default"]
    result = run_job(words, data, build)
    assert result.retry == RETRY1 and result.first[0].crc_pass and not result.first[1].crc_pass
    twins = gen_jobs.cycle_twins_of("cw1", words, data, build, result)
    assert [twin[0] for twin in twins] == ["cw1_twin_l2", "cw1_twin_cw1_l8"]
    assert parse_descriptor(twins[0][1]).adapt == 0
    one = run_job(twins[1][1], twins[1][2], build)
    assert (one.status == ST_OK) == bool(result.crc & job.CRC1)
    assert parse_descriptor(twins[1][1]).log2l == 3 and len(twins[1][2]) == 1000
    small = run_job(words, data, BUILDS["small"])
    assert [twin[0] for twin in gen_jobs.cycle_twins_of("cw1", words, data, BUILDS["small"], small)][-1] == \
        "cw1_twin_cw1_l4"
