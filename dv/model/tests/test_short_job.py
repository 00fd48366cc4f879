"""Short-code decodes at the job level: validation, records, errors and counters."""

import numpy as np
import pytest

from ogcmodel import job, short
from ogcmodel.job import (BUILDS, OP_DECODE, ST_ABORTED, ST_INVALID, ST_OK, ST_READ_ERR, ST_WRITE_ERR, CombStore,
                          Counters, make_descriptor, parse_descriptor, record_key, run_job)
from helpers import bpsk_llrs

SHIPPED = list(BUILDS.values())


def short_job(rng, a, e, qm=1, scale=0, snr=2.0, **fields):
    """Return (payload, words, data) of a short-code decode over BPSK and AWGN."""
    payload = rng.integers(0, 2, a).tolist()
    sent = short.transmit_bits(payload, qm if a <= 2 else 1, e)
    bits = np.array([int(rng.integers(0, 2)) if bit is None else bit for bit in sent], dtype=np.int64)
    data = bpsk_llrs(rng, bits, snr, 1.0).astype(np.int8).tobytes()
    return payload, make_descriptor(OP_DECODE, A=a, E=e, qm=qm, scale=scale, **fields), data


def stored_state(store):
    """Return everything a combining store holds, for comparison."""
    state = []
    for ctx in range(job.CONTEXTS):
        context = store.contexts[ctx]
        sums = None if context.sums is None else [np.asarray(part).tolist() for part in context.sums]
        state.append((store.state(ctx), context.count, context.tick, sums))
    return state, store.tick_count, store.timeout


def filled_store():
    """Return a store with three valid contexts, one of them busy."""
    rng = np.random.default_rng(5)
    store = CombStore()
    for ctx in (0, 7, 31):
        store.write(ctx, ((512,), 500, False, 1), [rng.integers(-127, 128, 512)], True)
    store.claim(7)
    return store


def test_qm_field():
    words = make_descriptor(OP_DECODE, A=2, E=12, qm=4)
    assert words[0] & 0x0F00_0000 == 4 << 24
    assert words[0] & ~0x0F00_0000 == make_descriptor(OP_DECODE, A=2, E=12)[0]
    for qm in range(16):
        assert parse_descriptor(make_descriptor(OP_DECODE, A=1, E=8, qm=qm, comb_ctx=31, scale=7)).qm == qm
    assert make_descriptor(OP_DECODE, A=1, E=8, qm=0x1F)[0] >> 24 == 0xF


@pytest.mark.parametrize("build", SHIPPED, ids=lambda build: build.name)
def test_validation(build):
    rng = np.random.default_rng(6)
    for a in range(1, 12):
        for qm in short.QM_VALUES if a <= 2 else (1,):
            # E from A to 8,192
            assert run_job(make_descriptor(OP_DECODE, A=a, E=a - 1, qm=qm), bytes(16), build).status == ST_INVALID
            for e in (a, a + 1, 8192):
                data = rng.integers(-128, 128, e).astype(np.int8).tobytes()
                assert run_job(make_descriptor(OP_DECODE, A=a, E=e, qm=qm), data, build).status == ST_OK, (a, e)
            assert run_job(make_descriptor(OP_DECODE, A=a, E=8193, qm=qm), bytes(8193), build).status == ST_INVALID

            # Any COMB_OP
            for comb_op in (1, 2, 3):
                words = make_descriptor(OP_DECODE, A=a, E=40, qm=qm, comb_op=comb_op)
                assert run_job(words, bytes(40), build).status == ST_INVALID

    # QM of A = 1 and 2, and of the block code, which ignores it
    for qm in range(16):
        for a in (1, 2):
            words = make_descriptor(OP_DECODE, A=a, E=48, qm=qm)
            expected = ST_OK if qm in short.QM_VALUES else ST_INVALID
            assert run_job(words, bytes(48), build).status == expected, (a, qm)
        data = rng.integers(-128, 128, 48).astype(np.int8).tobytes()
        for a in (3, 7, 11):
            assert record_key(run_job(make_descriptor(OP_DECODE, A=a, E=48, qm=qm), data, build)) == \
                record_key(run_job(make_descriptor(OP_DECODE, A=a, E=48, qm=1), data, build))
    assert run_job(make_descriptor(OP_DECODE, A=0, E=48, qm=1), bytes(48), build).status == ST_INVALID


@pytest.mark.parametrize("build", SHIPPED, ids=lambda build: build.name)
def test_ignored_fields(build):
    # L above MAX_L, IBIL, LEAF, ADAPT and COMB_CTX change nothing
    rng = np.random.default_rng(7)
    for a in range(1, 12):
        qm = int(rng.choice(short.QM_VALUES))
        _, words, data = short_job(rng, a, int(rng.integers(a, 300)), qm=qm, scale=int(rng.integers(0, 4)))
        plain = run_job(words, data, build)
        assert plain.status == ST_OK
        for log2l in range(4):
            for extra in (0, 1 << 6, 1 << 7, 1 << 11, 31 << 16, (1 << 6) | (1 << 7) | (1 << 11) | (17 << 16)):
                changed = list(words)
                changed[0] = (words[0] & ~0x30) | (log2l << 4) | extra
                assert record_key(run_job(changed, data, build)) == record_key(plain), (a, log2l, extra)


def test_polar_decode_ignores_qm():
    rng = np.random.default_rng(8)
    data = rng.integers(-20, 21, 200).astype(np.int8).tobytes()
    plain = run_job(make_descriptor(OP_DECODE, A=12, E=200, log2l=2), data)
    for qm in (1, 3, 15):
        assert record_key(run_job(make_descriptor(OP_DECODE, A=12, E=200, log2l=2, qm=qm), data)) == record_key(plain)
    assert plain.corr == 0 and plain.margin == 0 and job.word3(plain) == 0


@pytest.mark.parametrize("build", SHIPPED, ids=lambda build: build.name)
def test_record_and_payload(build):
    rng = np.random.default_rng(9)
    for a in range(1, 12):
        for qm in short.QM_VALUES if a <= 2 else (1, 6):
            for e in (a, 32, int(rng.integers(a, 1025)), int(rng.integers(1025, 8193))):
                scale = int(rng.integers(0, 4))
                payload, words, data = short_job(rng, a, e, qm=qm, scale=scale, snr=float(rng.uniform(-8, 4)))
                result = run_job(words, data, build)
                decided = short.decode(np.frombuffer(data, dtype=np.int8), a, qm, scale)
                assert result.status == ST_OK and result.crc == 0 and result.retry == 0
                assert (result.corr, result.margin) == (decided.corr, decided.margin)
                assert result.out == short.payload_bytes(decided.bits) and len(result.out) == (a + 7) // 8
                assert int.from_bytes(result.out, "little") == decided.value
                word3 = job.word3(result)
                assert word3 & 0x7FF == decided.corr and (word3 >> 16) & 0x7FF == decided.margin
                assert word3 & ~0x07FF_07FF == 0
                assert result.codewords == [decided]


def test_clean_jobs_return_the_payload():
    rng = np.random.default_rng(10)
    for a in range(1, 12):
        payload, words, data = short_job(rng, a, 64, qm=2 if a <= 2 else 1, snr=30.0)
        result = run_job(words, data)
        assert result.status == ST_OK and result.out == short.payload_bytes(payload)


def test_input_bytes_are_signed():
    # 0x80 is -128, 0x7F +127
    words = make_descriptor(OP_DECODE, A=1, E=2, qm=1)
    assert run_job(words, bytes([0x80, 0x7F])).corr == 1
    assert run_job(words, bytes([0x80, 0x80])).out == b"\x01"


@pytest.mark.parametrize("build", SHIPPED, ids=lambda build: build.name)
def test_errors_and_abort(build):
    rng = np.random.default_rng(11)
    for a in (1, 2, 5, 11):
        payload, words, data = short_job(rng, a, 100, qm=4, snr=0.0)
        whole = run_job(words, data, build)

        # Read error: nothing written, nothing decided
        failed = run_job(words, data, build, read_error=0)
        assert (failed.status, failed.crc, failed.out, failed.corr, failed.margin) == (ST_READ_ERR, 0, b"", 0, 0)
        assert job.word3(failed) == 0 and job.abort_outputs(failed) == (None,)

        # Write error: CORR and MARGIN kept, the payload bytes undefined
        failed = run_job(words, data, build, write_error=0)
        assert failed.status == ST_WRITE_ERR and failed.crc == 0 and failed.retry == 0
        assert (failed.corr, failed.margin) == (whole.corr, whole.margin)
        assert failed.out == whole.out and failed.undefined == ((0, len(whole.out)),)

        # Abort: unchanged or the whole payload, and a record with word 3 0
        assert job.abort_outputs(whole) == (None, whole.out)
        record = job.aborted_result()
        assert (record.status, record.crc, record.retry, job.word3(record)) == (ST_ABORTED, 0, 0, 0)

        # An invalid descriptor touches no data, so a planned error never takes effect
        invalid = list(words)
        invalid[0] |= 1 << 12
        for kind in ("read_error", "write_error"):
            result = run_job(invalid, data, build, **{kind: 0})
            assert result.status == ST_INVALID and result.out == b"" and job.word3(result) == 0


@pytest.mark.parametrize("build", SHIPPED, ids=lambda build: build.name)
def test_contexts_untouched(build):
    rng = np.random.default_rng(12)
    store = filled_store()
    before = stored_state(store)
    for a in range(1, 12):
        for comb_op in (0, 1, 2, 3):
            for ctx in (0, 7, 12, 31):
                _, words, data = short_job(rng, a, 80, qm=1, comb_op=comb_op, comb_ctx=ctx)
                result = run_job(words, data, build, store)
                assert result.status == (ST_OK if comb_op == 0 else ST_INVALID)
                assert stored_state(store) == before, (a, comb_op, ctx)


@pytest.mark.parametrize("build", SHIPPED, ids=lambda build: build.name)
def test_cnt_short(build):
    rng = np.random.default_rng(13)
    counters = Counters(build)
    _, words, data = short_job(rng, 6, 64)
    ok = run_job(words, data, build)
    counters.complete(ok)
    counters.complete(run_job(words, data, build, write_error=0))
    counters.complete(run_job(words, data, build, read_error=0))
    counters.complete(run_job(make_descriptor(OP_DECODE, A=6, E=5), bytes(5), build))
    counters.complete(job.aborted_result())
    polar = run_job(make_descriptor(OP_DECODE, A=20, E=100, log2l=1), bytes(100), build)
    counters.complete(polar)
    assert counters.read("CNT_SHORT") == 2
    expected = [0, 0, 1, 0, 1, 1, 1, 0]
    expected[ST_OK] += 1
    expected[polar.status] += 1
    assert [counters.read(f"CNT_STATUS_{status}") for status in range(8)] == expected

    # Saturates, and a write clears it in every build
    counters.values["CNT_SHORT"] = job.COUNTER_MAX
    counters.complete(ok)
    assert counters.read("CNT_SHORT") == job.COUNTER_MAX
    counters.write("CNT_SHORT")
    assert counters.read("CNT_SHORT") == 0
    counters.complete(ok)
    assert counters.read("CNT_SHORT") == 1
