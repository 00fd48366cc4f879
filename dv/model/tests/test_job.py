"""Job model: validation, completions and output bytes."""

import numpy as np
import pytest

from ogcmodel import job
from ogcmodel.encoder import encode_bch, encode_dci, encode_uci
from ogcmodel.job import (DEFAULT_BUILD, OP_DECODE, OP_ENC_BCH, OP_ENC_DCI, SMALL_BUILD, ST_CRC_FAIL,
                          ST_INVALID, ST_OK, make_descriptor, pack_bits, run_job, unpack_bits)
from helpers import bpsk_llrs


def _decode_job(rng, A, E, log2l=3, snr=8.0, scale=0):
    payload = rng.integers(0, 2, A).astype(np.uint8)
    llrs = bpsk_llrs(rng, encode_uci(payload, E), snr, 1.0) if E else np.zeros(0)
    data = llrs.astype(np.int8).tobytes()
    return payload, make_descriptor(OP_DECODE, A=A, E=E, log2l=log2l, ibil=1, scale=scale), data


def test_pack_bits():
    assert pack_bits([1, 0, 0, 0, 0, 0, 0, 0, 1]) == bytes([1, 1])
    assert pack_bits([0, 1, 1]) == bytes([6])
    assert unpack_bits(bytes([6]), 3).tolist() == [0, 1, 1]


@pytest.mark.parametrize("A,E,log2l", [(12, 40, 0), (19, 300, 1), (20, 100, 2), (501, 1024, 3), (100, 111, 3)])
def test_decode_ok(A, E, log2l):
    rng = np.random.default_rng(A + E)
    payload, words, data = _decode_job(rng, A, E, log2l)
    result = run_job(words, data)
    assert result.status == ST_OK and result.crc == 1
    assert result.out == pack_bits(payload)


def test_decode_crc_fail_writes_payload():
    rng = np.random.default_rng(3)
    words = make_descriptor(OP_DECODE, A=100, E=300, log2l=3, ibil=1)
    data = rng.integers(-3, 4, 300).astype(np.int8).tobytes()
    result = run_job(words, data)
    assert result.status == ST_CRC_FAIL and result.crc == 0
    assert len(result.out) == 13


INVALID_DECODES = [
    dict(A=0, E=100), dict(A=11, E=10), dict(A=1707, E=8000), dict(A=100, E=0), dict(A=100, E=8193),
    dict(A=100, E=100), dict(A=12, E=20), dict(A=100, E=300, comb_op=3),
    dict(A=1706, E=1722), dict(A=1013, E=1035),
]


@pytest.mark.parametrize("fields", INVALID_DECODES)
def test_invalid_decodes(fields):
    words = make_descriptor(OP_DECODE, log2l=1, ibil=1, **fields)
    assert run_job(words, bytes(8192)).status == ST_INVALID


def test_smallest_valid_e():
    assert run_job(make_descriptor(OP_DECODE, A=100, E=110), bytes(110)).status == ST_INVALID
    assert run_job(make_descriptor(OP_DECODE, A=100, E=111), bytes(111)).status != ST_INVALID
    assert run_job(make_descriptor(OP_DECODE, A=12, E=20), bytes(20)).status == ST_INVALID
    assert run_job(make_descriptor(OP_DECODE, A=12, E=21), bytes(21)).status != ST_INVALID


def test_build_options():
    rng = np.random.default_rng(8)
    payload, words, data = _decode_job(rng, 40, 200, 3)
    assert run_job(words, data, DEFAULT_BUILD).status == ST_OK
    assert run_job(words, data, SMALL_BUILD).status == ST_INVALID
    words[0] = (words[0] & ~0x30) | (2 << 4)
    assert run_job(words, data, SMALL_BUILD).status == ST_OK
    dci = make_descriptor(OP_ENC_DCI, A=40, E=200, rnti=5)
    assert run_job(dci, bytes(5), DEFAULT_BUILD).status == ST_OK
    assert run_job(dci, bytes(5), SMALL_BUILD).status == ST_INVALID
    for opcode in [0] + list(range(4, 16)):
        assert run_job(make_descriptor(opcode, A=40, E=200), bytes(200)).status == ST_INVALID


def test_encode_jobs():
    rng = np.random.default_rng(12)
    payload = rng.integers(0, 2, 57).astype(np.uint8)
    result = run_job(make_descriptor(OP_ENC_DCI, A=57, E=300, rnti=0xBEEF), pack_bits(payload))
    assert result.status == ST_OK and result.crc == 0
    assert result.out == pack_bits(encode_dci(payload, 300, 0xBEEF))
    assert len(result.out) == 38
    payload = rng.integers(0, 2, 32).astype(np.uint8)
    result = run_job(make_descriptor(OP_ENC_BCH, A=32, E=864), pack_bits(payload))
    assert result.out == pack_bits(encode_bch(payload, 864))
    invalid = [(OP_ENC_DCI, 11, 100), (OP_ENC_DCI, 141, 400), (OP_ENC_DCI, 40, 63), (OP_ENC_DCI, 40, 8193),
               (OP_ENC_BCH, 31, 864), (OP_ENC_BCH, 32, 55), (OP_ENC_BCH, 32, 8193)]
    for opcode, A, E in invalid:
        assert run_job(make_descriptor(opcode, A=A, E=E), bytes(32)).status == ST_INVALID
    assert run_job(make_descriptor(OP_ENC_DCI, A=40, E=64), bytes(5)).status == ST_OK


def test_segmented_jobs():
    rng = np.random.default_rng(21)
    for A, E in [(1013, 1060), (401, 2001), (1706, 8192)]:
        payload, words, data = _decode_job(rng, A, E, 2)
        result = run_job(words, data)
        assert result.status == ST_OK and result.crc == 7
        assert result.out == pack_bits(payload)
        assert len(result.codewords) == 2
    payload, words, data = _decode_job(rng, 1012, 1060, 2)
    assert run_job(words, data).crc == 1


def test_segmented_one_crc_fails():
    rng = np.random.default_rng(5)
    payload, words, data = _decode_job(rng, 401, 2001, 3)
    noisy = np.frombuffer(data, dtype=np.int8).copy()
    noisy[1000:] = rng.integers(-3, 4, noisy.size - 1000)
    result = run_job(words, noisy.tobytes())
    assert result.status == ST_CRC_FAIL and result.crc == job.CRC0 | job.SEG
    # The first codeword carries the filler bit and the first 200 payload bits
    assert unpack_bits(result.out, 200).tolist() == payload[:200].tolist()


def test_combining_store_rules():
    store = job.CombStore()
    rng = np.random.default_rng(21)
    # Zero LLRs would decode to the all-zero block, which passes CRC11
    data = rng.integers(-5, 6, 200).astype(np.int8).tobytes()
    first = make_descriptor(OP_DECODE, A=60, E=200, log2l=2, ibil=1, scale=1, comb_op=1, comb_ctx=3)
    assert run_job(first, data, store=store).status == ST_CRC_FAIL
    key = ((256,), 200, False, 1)
    assert store.check(3, key)
    state, mask, tick, tick_mask = store.state(3)
    assert state == 1 | (1 << 4) | (8 << 8) | (1 << 12) | (200 << 16) and mask == job.CTX_FIELDS_MASK

    # Every mismatch completes COMB_ERR and leaves the context unchanged
    sums = [part.copy() for part in store.contexts[3].sums]
    for fields in [dict(E=210), dict(scale=0), dict(A=60, E=600), dict(ctx=4)]:
        E = fields.get("E", 200)
        words = make_descriptor(OP_DECODE, A=fields.get("A", 60), E=E, log2l=2, ibil=1,
                                scale=fields.get("scale", 1), comb_op=2, comb_ctx=fields.get("ctx", 3))
        assert run_job(words, bytes(E), store=store).status == job.ST_COMB_ERR
        assert store.state(3)[0] == state
        assert all(np.array_equal(a, b) for a, b in zip(sums, store.contexts[3].sums))

    # A matching accumulate combines with the original sums and counts to 15
    acc = make_descriptor(OP_DECODE, A=60, E=200, log2l=2, ibil=1, scale=1, comb_op=2, comb_ctx=3)
    noise = bytes(200)
    for count in range(2, 18):
        result = run_job(acc, noise, store=store)
        assert result.status == ST_CRC_FAIL
        assert (store.state(3)[0] >> 12) & 0xF == min(count, 15)
        assert all(np.array_equal(a, b) for a, b in zip(sums, store.contexts[3].sums))


def test_combining_timeout():
    store = job.CombStore()
    store.timeout = 2
    store.write(5, ((64,), 50, False, 0), [np.zeros(64)], True)
    store.write(6, ((64,), 50, False, 0), [np.zeros(64)], True)
    store.claim(6)
    for _ in range(2):
        store.slot_tick()
    assert store.state(5)[0] & job.CTX_VALID
    store.slot_tick()
    assert not store.state(5)[0] & job.CTX_VALID
    assert store.state(6)[0] & (job.CTX_VALID | job.CTX_BUSY) == job.CTX_VALID | job.CTX_BUSY
    store.release(6)
    assert store.state(6)[2] == 3
    store.slot_tick()
    store.slot_tick()
    assert store.state(6)[0] & job.CTX_VALID
    store.slot_tick()
    assert not store.state(6)[0] & job.CTX_VALID
    # The tick wraps at 2^16 and the age is taken modulo 2^16
    store.tick_count = 0xFFFF
    store.write(7, ((64,), 50, False, 0), [np.zeros(64)], True)
    store.slot_tick()
    store.slot_tick()
    assert store.state(7)[0] & job.CTX_VALID and store.state(7)[2] == 0xFFFF
    store.slot_tick()
    assert not store.state(7)[0] & job.CTX_VALID


def test_combining_needs_the_build():
    words = make_descriptor(OP_DECODE, A=60, E=200, log2l=2, ibil=1, comb_op=1, comb_ctx=3)
    assert run_job(words, bytes(200), SMALL_BUILD).status == ST_INVALID
    assert run_job(words, bytes(200), DEFAULT_BUILD).status != ST_INVALID


def test_abort_outputs():
    # Unchanged or the whole output of a job that writes one, unchanged only otherwise
    rng = np.random.default_rng(17)
    payload, words, data = _decode_job(rng, 60, 300)
    result = run_job(words, data)
    assert job.abort_outputs(result) == (None, pack_bits(payload))
    fail = run_job(make_descriptor(OP_DECODE, A=100, E=300, log2l=3, ibil=1),
                   rng.integers(-3, 4, 300).astype(np.int8).tobytes())
    assert job.abort_outputs(fail) == (None, fail.out)
    coded = run_job(make_descriptor(OP_ENC_DCI, A=40, E=200, rnti=0x1234), bytes(5))
    assert job.abort_outputs(coded) == (None, coded.out) and len(coded.out) == 25
    assert job.abort_outputs(run_job(make_descriptor(OP_DECODE, A=11, E=10), bytes(100))) == (None,)
    assert job.abort_outputs(run_job(make_descriptor(OP_ENC_DCI, A=40, E=200), bytes(5), SMALL_BUILD)) == (None,)


def test_leaf_bit():
    words = make_descriptor(OP_DECODE, A=40, E=120, log2l=2, ibil=1, leaf=1)
    assert words[0] & 0x80 and job.parse_descriptor(words).leaf == 1
    assert job.parse_descriptor(make_descriptor(OP_DECODE, A=40, E=120)).leaf == 0
    assert make_descriptor(OP_DECODE, A=40, E=120, leaf=1)[0] == make_descriptor(OP_DECODE, A=40, E=120)[0] | 0x80


@pytest.mark.parametrize("leaf", [0, 1])
@pytest.mark.parametrize("adapt", [0, 1])
def test_leaf_bit_selects_the_decoder(monkeypatch, leaf, adapt):
    # Record the mode of every decode that the job runs, including a second pass
    seen = []
    plain = job.decode

    def recording(*args, **kwargs):
        seen.append(kwargs.get("leaf"))
        return plain(*args, **kwargs)

    monkeypatch.setattr(job, "decode", recording)
    rng = np.random.default_rng(78)
    data = rng.integers(-3, 4, 300).astype(np.int8).tobytes()
    words = make_descriptor(OP_DECODE, A=100, E=300, log2l=1, ibil=1, leaf=leaf, adapt=adapt)
    result = run_job(words, data)
    assert result.status == ST_CRC_FAIL
    assert seen == [bool(leaf)] * (2 if adapt else 1)


def test_leaf_bit_ignored_by_encodes():
    rng = np.random.default_rng(8)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    data = pack_bits(payload)
    for opcode, A, E in ((OP_ENC_DCI, 40, 200), (OP_ENC_BCH, 32, 864)):
        data = pack_bits(payload[:A])
        plain = run_job(make_descriptor(opcode, A=A, E=E, rnti=0x1234), data)
        leaf = run_job(make_descriptor(opcode, A=A, E=E, rnti=0x1234, leaf=1), data)
        assert plain.status == ST_OK and job.record_key(plain) == job.record_key(leaf)
