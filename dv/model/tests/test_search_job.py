"""Search jobs: descriptor, validation, hit records and completion."""

import numpy as np
import pytest

from ogcmodel import search
from ogcmodel.construct import construct
from ogcmodel.decoder import Downlink, decode
from ogcmodel.encoder import encode_dci
from ogcmodel import job
from ogcmodel.job import (DEFAULT_BUILD, OP_SEARCH, SMALL_BUILD, ST_INVALID, ST_OK, ST_READ_ERR, ST_WRITE_ERR, Build,
                          Counters, make_search_descriptor, parse_descriptor, record_key, run_job)
from ogcmodel.ratematch import rate_recover
from helpers import bpsk_llrs

CORESET_BYTES = search.CCES * search.CCE_LLRS
RNTIS = [0x4A11, 0xFFFE, 0x0001, 0x8C3D]

# Builds with the encoder at MAX_L = 4, and every build without it
ENC_L4_BUILD = Build("enc1-comb0-l4", True, False, 4)
NO_ENC_BUILDS = [SMALL_BUILD, Build("enc0-comb1-l8", False, True, 8), Build("enc0-comb1-l4", False, True, 4),
                 Build("enc0-comb0-l8", False, False, 8)]


def coreset(rng, sends, snr=8.0):
    """Return CORESET bytes with noise and a DCI at each (CCE, AL, payload, RNTI) of ``sends``."""
    llrs = np.clip(np.round(rng.normal(0.0, 10.0, CORESET_BYTES)), -127, 127).astype(np.int64)
    for cce, AL, payload, rnti in sends:
        E = search.CCE_LLRS * AL
        llrs[search.CCE_LLRS * cce:search.CCE_LLRS * cce + E] = bpsk_llrs(rng, encode_dci(payload, E, rnti), snr, 1.0)
    return llrs.astype(np.int8).tobytes()


def test_descriptor_fields_round_trip():
    rng = np.random.default_rng(8)
    for _ in range(50):
        count = int(rng.integers(1, 15))
        entries = [tuple(int(x) for x in (rng.integers(128), rng.integers(8), rng.integers(2))) for _ in range(count)]
        rntis = [int(r) for r in rng.integers(0, 1 << 16, int(rng.integers(1, 5)))]
        sizes = tuple(int(a) for a in rng.integers(0, 1 << 11, 2))
        fields = dict(log2l=int(rng.integers(4)), leaf=int(rng.integers(2)), scale=int(rng.integers(8)),
                      full=int(rng.integers(2)), tag=int(rng.integers(1 << 32)), in_addr=int(rng.integers(1 << 62)),
                      out_addr=int(rng.integers(1 << 62)))
        words = make_search_descriptor(entries, rntis, sizes, **fields)
        assert len(words) == 16 and all(0 <= w < 1 << 32 for w in words)
        desc = search.parse_descriptor(words)
        assert desc.opcode == OP_SEARCH and desc.nent == count and desc.nrnti == len(rntis)
        assert desc.sizes == sizes and list(desc.rntis[:len(rntis)]) == rntis
        assert [tuple(e) for e in desc.entries[:count]] == entries
        assert all(tuple(e) == (0, 0, 0) for e in desc.entries[count:])
        for name, value in fields.items():
            assert getattr(desc, name) == value, name

        # Read the shared fields through the decode descriptor as well
        common = parse_descriptor(words)
        assert (common.log2l, common.leaf, common.scale, common.full, common.nent, common.nrnti, common.A) == (
            fields["log2l"], fields["leaf"], fields["scale"], fields["full"], count, len(rntis), sizes[0])


def test_descriptor_bit_positions():
    # Entry 3 sits in bits 31:16 of word 9, RNTI 2 and 3 in word 15
    words = make_search_descriptor([(0, 0, 0)] * 3 + [(0x55, 3, 1)], [1, 2, 0x1234, 0xABCD], (12, 0x7FF), full=1)
    assert words[0] == (4 | (1 << 14) | (4 << 24) | (4 << 28))
    assert words[2] == 12 | (0x7FF << 16)
    assert words[3] == 1 | (2 << 16)
    assert words[9] == (0x55 | (3 << 8) | (1 << 12)) << 16
    assert words[15] == 0x1234 | (0xABCD << 16)


def _words(entries=((0, 0, 0),), rntis=(1,), sizes=(40, 100), **fields):
    return make_search_descriptor(list(entries), list(rntis), sizes, **fields)


INVALID_SEARCHES = {
    "no entries": _words(entries=()),
    "15 entries": _words(nent=15),
    "no RNTI": _words(rntis=()),
    "5 RNTIs": _words(nrnti=5),
    "7 RNTIs": _words(nrnti=7),
    "ALC 5": _words(entries=[(0, 5, 0)]),
    "ALC 7": _words(entries=[(0, 7, 0)]),
    "CCE 127 at AL 2": _words(entries=[(127, 1, 0)]),
    "CCE 113 at AL 16": _words(entries=[(113, 4, 0)]),
    "A0 11": _words(sizes=(11, 40)),
    "A1 141": _words(entries=[(0, 1, 1)], sizes=(40, 141)),
    "A 85 at AL 1": _words(sizes=(85, 40)),
    "A 0": _words(sizes=(0, 40)),
    "bad last entry": _words(entries=[(0, 0, 0)] * 13 + [(127, 2, 0)]),
}

VALID_SEARCHES = {
    "14 entries": _words(entries=[(8 * i, 3, i % 2) for i in range(14)]),
    "4 RNTIs": _words(rntis=RNTIS),
    "CCE 127 at AL 1": _words(entries=[(127, 0, 0)]),
    "CCE 112 at AL 16": _words(entries=[(112, 4, 1)]),
    "A 84 at AL 1": _words(sizes=(84, 141)),
    "A 140 at AL 2": _words(entries=[(0, 1, 1)], sizes=(0, 140)),
    "A 12": _words(sizes=(12, 0)),
    "bad entry at NENT": _words(entries=[(0, 0, 0), (127, 7, 1)], sizes=(40, 2000), nent=1),
    "L = 8": _words(log2l=3),
}


@pytest.mark.parametrize("name", list(INVALID_SEARCHES))
def test_invalid_searches(name):
    # An invalid descriptor reads no LLR, so an empty CORESET must do
    for build in (DEFAULT_BUILD, SMALL_BUILD):
        result = run_job(INVALID_SEARCHES[name], b"", build)
        assert result.status == ST_INVALID
        assert result.out == b"" and result.codewords == [] and result.hits == 0 and result.early == 0


@pytest.mark.parametrize("name", list(VALID_SEARCHES))
def test_valid_searches(name):
    result = run_job(VALID_SEARCHES[name], bytes(CORESET_BYTES), DEFAULT_BUILD)
    assert result.status == ST_OK
    desc = search.parse_descriptor(VALID_SEARCHES[name])
    assert len(result.codewords) == desc.nent


def test_list_size_against_build():
    assert run_job(_words(log2l=3), bytes(CORESET_BYTES), ENC_L4_BUILD).status == ST_INVALID
    assert run_job(_words(log2l=2), bytes(CORESET_BYTES), ENC_L4_BUILD).status == ST_OK


class NoData:
    """A CORESET buffer that fails the test when anything reads it."""

    def __getitem__(self, key):
        raise AssertionError("the model read LLRs of a search that the build rejects")

    def __len__(self):
        raise AssertionError("the model sized the LLRs of a search that the build rejects")

    def __bytes__(self):
        raise AssertionError("the model read LLRs of a search that the build rejects")


def _no_search_checks(words, build, **errors):
    result = run_job(words, NoData(), build, **errors)
    assert result.status == ST_INVALID, build.name
    assert (result.crc, result.out, result.codewords, result.retry, result.hits, result.early, result.undefined) == (
        0, b"", [], 0, 0, 0, ()), build.name
    assert job.abort_outputs(result) == (None,) and search.abort_outputs(result) == [(0, b"")]
    return result


@pytest.mark.parametrize("build", NO_ENC_BUILDS, ids=[build.name for build in NO_ENC_BUILDS])
def test_no_search_without_encoder(build):
    rng = np.random.default_rng(90)

    # Valid and invalid descriptors, with errors planned on their reads and writes
    for words in list(VALID_SEARCHES.values()) + list(INVALID_SEARCHES.values()):
        _no_search_checks(words, build)
        _no_search_checks(words, build, read_error=0)
        _no_search_checks(words, build, write_error=0)
    words, data, _ = _mixed_job(rng)
    assert run_job(words, data, DEFAULT_BUILD).hits >= 3
    _no_search_checks(words, build)
    _no_search_checks(words, build, read_error=5, write_error=1)

    # Whatever the other fields hold: random words, and descriptors cut short
    for _ in range(200):
        words = [int(value) for value in rng.integers(0, 1 << 32, 16, dtype=np.uint64)]
        words[0] = (words[0] & ~0xF) | OP_SEARCH
        _no_search_checks(words, build)
        _no_search_checks(words[:int(rng.integers(4, 16))], build)
    _no_search_checks([OP_SEARCH, 0, 0, 0], build)


def test_counters_without_encoder():
    rng = np.random.default_rng(91)
    words, data, _ = _mixed_job(rng)
    invalid = INVALID_SEARCHES["no RNTI"]
    decode = job.make_descriptor(job.OP_DECODE, A=40, E=200, log2l=1)
    jobs = [(words, data), (invalid, b""), (decode, bytes(200)), (words, data)]
    counters = {build.name: Counters(build) for build in [DEFAULT_BUILD] + NO_ENC_BUILDS}
    for build_name, counter in counters.items():
        build = counter.build
        for descriptor, buffer in jobs:
            counter.complete(run_job(descriptor, buffer, build))
    whole = run_job(words, data, DEFAULT_BUILD)
    decoded = run_job(decode, bytes(200), DEFAULT_BUILD).status

    # The default build counts every entry of both searches
    full = counters["default"]
    assert full.read("CNT_SRCH_ENT") == 24
    assert full.read("CNT_SRCH_EARLY") == 2 * whole.early and full.read("CNT_SRCH_HIT") == 2 * whole.hits
    assert full.read("CNT_STATUS_0") == 2 + (decoded == ST_OK) and full.read("CNT_STATUS_2") == 1
    full.write("CNT_SRCH_HIT")
    assert full.read("CNT_SRCH_HIT") == 0 and full.read("CNT_SRCH_ENT") == 24

    # Without the encoder both searches are INVALID, and the search counters stay 0 through writes
    for build in NO_ENC_BUILDS:
        counter = counters[build.name]
        assert counter.read("CNT_STATUS_2") == 3 and counter.read("CNT_STATUS_%d" % decoded) == 1
        assert sum(counter.read("CNT_STATUS_%d" % status) for status in range(8)) == 4
        for name in job.SEARCH_COUNTERS:
            assert counter.read(name) == 0
            counter.write(name)
            assert counter.read(name) == 0
        counter.write("CNT_STATUS_2")
        assert counter.read("CNT_STATUS_2") == 0


def test_record_packing():
    payload = np.zeros(140, dtype=np.uint8)
    payload[[0, 9, 139]] = 1
    record = search.hit_record(13, 3, 140, 4095, payload)
    assert len(record) == 32
    assert record[0:4] == bytes([13, 3, 140, 0])
    assert record[4:8] == bytes([0xFF, 0x0F, 0, 0])
    assert record[8] == 0x01 and record[9] == 0x02
    assert record[8 + 139 // 8] == 1 << (139 % 8)
    assert record[8 + 18:] == bytes(6)
    assert sum(bin(b).count("1") for b in record[8:]) == 3

    # Read the fields back from random records
    rng = np.random.default_rng(32)
    for _ in range(100):
        A = int(rng.integers(12, 141))
        fields = (int(rng.integers(14)), int(rng.integers(4)), A, int(rng.integers(4096)))
        payload = rng.integers(0, 2, A).astype(np.uint8)
        record = search.hit_record(*fields, payload)
        parsed = search.parse_record(record)
        assert (parsed.entry, parsed.rnti, parsed.A, parsed.metric) == fields
        assert np.array_equal(parsed.payload, payload)
        assert record[8 + (A + 7) // 8:] == bytes(32 - 8 - (A + 7) // 8)
        assert int.from_bytes(record[0:4], "little") >> 24 == 0 and (record[1] & 0xFC) == 0
        assert int.from_bytes(record[4:8], "little") >> 12 == 0


def _mixed_job(rng, **fields):
    """Return (words, data, sent) of 12 entries, some holding DCIs."""
    sizes = (39, 70)
    sends = {}
    entries = []
    plan = [(0, 3, 0, 0), (8, 2, 1, 1), (12, 1, 0, None), (16, 0, 0, 2), (17, 0, 0, None), (20, 2, 1, 3),
            (32, 4, 1, None), (48, 4, 0, 1), (0, 2, 0, None), (100, 1, 1, None), (24, 3, 0, None), (16, 0, 1, 2)]
    for cce, alc, sel, rnti in plan:
        entries.append((cce, alc, sel))
        if rnti is not None and (cce, alc) not in sends:
            payload = rng.integers(0, 2, sizes[sel]).astype(np.uint8)
            sends[(cce, alc)] = (payload, rnti, sel)
    data = coreset(rng, [(cce, 1 << alc, payload, RNTIS[rnti]) for (cce, alc), (payload, rnti, _) in sends.items()])
    return make_search_descriptor(entries, RNTIS, sizes, log2l=2, **fields), data, sends


def _expected_records(words, sends):
    """Return the records that the DCIs sent should give: entry, RNTI index, A and payload."""
    desc = search.parse_descriptor(words)
    expected = []
    for index, entry in enumerate(desc.entries[:desc.nent]):
        sent = sends.get((entry.cce, entry.alc))
        if sent is not None and sent[2] == entry.sel:
            expected.append((index, sent[1], desc.sizes[entry.sel], sent[0]))
    return expected


@pytest.mark.parametrize("leaf", [0, 1], ids=["nodes", "leaf"])
def test_search_job_records(leaf):
    rng = np.random.default_rng(12 + leaf)
    words, data, sends = _mixed_job(rng, leaf=leaf, tag=0x5EA4C4)
    result = run_job(words, data, DEFAULT_BUILD)
    print(f"status {result.status} hits {result.hits} early {result.early}")
    assert result.status == ST_OK and result.crc == 0 and result.retry == 0
    expected = _expected_records(words, sends)
    assert result.hits == len(expected) == len(result.out) // 32
    for number, (index, rnti, A, payload) in enumerate(expected):
        parsed = search.parse_record(result.out[32 * number:32 * number + 32])
        assert (parsed.entry, parsed.rnti, parsed.A) == (index, rnti, A)
        assert np.array_equal(parsed.payload, payload)
        assert parsed.metric == result.codewords[index].dl_metric
    assert result.early == sum(1 for decoded in result.codewords if decoded.dl_early)
    assert result.early >= 1

    # FULL changes nothing but EARLY, a build with the encoder at MAX_L = 4 agrees, and the small build rejects it
    full = run_job([words[0] | (1 << 14)] + words[1:], data, DEFAULT_BUILD)
    assert full.out == result.out and full.hits == result.hits and full.early == 0
    assert record_key(run_job(words, data, ENC_L4_BUILD)) == record_key(result)
    assert run_job(words, data, SMALL_BUILD).status == ST_INVALID


def test_search_read_error():
    rng = np.random.default_rng(77)
    words, data, sends = _mixed_job(rng)
    whole = run_job(words, data)
    for entry in range(12):
        result = run_job(words, data, read_error=entry)
        before = whole.codewords[:entry]
        hits = sum(1 for decoded in before if decoded.dl_hit)
        assert result.status == ST_READ_ERR
        assert result.hits == hits and result.out == whole.out[:32 * hits]
        assert result.early == sum(1 for decoded in before if decoded.dl_early)
        assert len(result.codewords) == entry
    assert record_key(run_job(words, data, read_error=12)) == record_key(whole)


def test_search_write_error():
    rng = np.random.default_rng(78)
    words, data, _ = _mixed_job(rng)
    whole = run_job(words, data)
    assert whole.hits >= 3
    result = run_job(words, data, write_error=1)
    assert result.status == ST_WRITE_ERR
    assert (result.out, result.hits, result.early) == (whole.out, whole.hits, whole.early)
    assert result.undefined == ((32, 32),)

    # Let a later read error win
    result = run_job(words, data, read_error=11, write_error=0)
    assert result.status == ST_READ_ERR and result.undefined == ((0, 32),)
    assert run_job(words, data, write_error=whole.hits).status == ST_OK


def test_search_abort_outputs():
    rng = np.random.default_rng(79)
    words, data, _ = _mixed_job(rng)
    result = run_job(words, data)
    outputs = search.abort_outputs(result)
    assert [hits for hits, _ in outputs] == list(range(result.hits + 1))
    assert outputs[-1][1] == result.out and outputs[0][1] == b""


def test_entry_reads_its_own_cces():
    # The same DCI found at two overlapping entries, missed at a shifted one
    rng = np.random.default_rng(5)
    payload = rng.integers(0, 2, 60).astype(np.uint8)
    data = coreset(rng, [(40, 4, payload, RNTIS[2])])
    words = make_search_descriptor([(40, 2, 1), (41, 2, 1), (40, 2, 1), (40, 2, 0)], RNTIS[:3], (61, 60), full=1)
    result = run_job(words, data)
    records = [search.parse_record(result.out[i:i + 32]) for i in range(0, len(result.out), 32)]
    assert [(r.entry, r.rnti, r.A) for r in records] == [(0, 2, 60), (2, 2, 60)]
    assert all(np.array_equal(r.payload, payload) for r in records)


def test_scale_reaches_the_decode_and_other_bits_do_not():
    rng = np.random.default_rng(6)
    payload = rng.integers(0, 2, 30).astype(np.uint8)
    data = coreset(rng, [(2, 2, payload, RNTIS[0])], snr=12.0)
    entries = [(2, 1, 0), (9, 0, 0)]
    results = {}
    for scale in (0, 3):
        words = make_search_descriptor(entries, RNTIS[:1], (30, 0), log2l=1, scale=scale, full=1)
        results[scale] = run_job(words, data)
        for index, (cce, alc, _) in enumerate(entries):
            E = search.CCE_LLRS << alc
            llrs = np.frombuffer(data[search.CCE_LLRS * cce:search.CCE_LLRS * cce + E], dtype=np.int8)
            code = construct(54, E, 0, False)
            chan = rate_recover(llrs.astype(np.int64), E, code.N, 54, False, scale)
            direct = decode(chan, code.N, 54, code.mask, code.pc_pos, 24, 2, dl=Downlink(30, RNTIS[:1], True))
            assert np.array_equal(results[scale].codewords[index].metrics, direct.metrics)
            assert results[scale].codewords[index].dl_hit == direct.dl_hit
        assert results[scale].hits == 1
    assert not np.array_equal(results[0].codewords[0].metrics, results[3].codewords[0].metrics)

    # Let IBIL, ADAPT, COMB_OP, COMB_CTX, the spare entry bits and E leave a search alone
    words = make_search_descriptor(entries, RNTIS[:1], (30, 0), log2l=1, full=1)
    noisy = list(words)
    noisy[0] |= (1 << 6) | (1 << 11) | (3 << 12) | (0x1F << 16) | (1 << 15) | (1 << 31)
    noisy[2] |= 0x3800F800
    noisy[8] |= (1 << 7) | (1 << 11) | (0x7 << 13) | (((1 << 7) | (0x7 << 13)) << 16)
    assert record_key(run_job(noisy, data)) == record_key(run_job(words, data))
