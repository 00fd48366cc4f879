"""Downlink search decode: distributed CRC tables, decodes and early termination."""

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar

from ogcmodel import search
from ogcmodel.construct import construct
from ogcmodel.crc import attach_crc_dci
from ogcmodel.decoder import Downlink, decode
from ogcmodel.encoder import encode_dci, input_interleaver
from ogcmodel.ratematch import rate_recover
from helpers import bpsk_llrs

ALS = [1, 2, 4, 8, 16]
CCE_LLRS = 108


def py3gpp_parity(payload, rnti=0):
    """Return the 24 CRC bits of a DCI payload from py3gpp, p_0 first."""
    prefixed = np.concatenate([np.ones(24, dtype=int), np.asarray(payload, dtype=int)])
    return nrCRCEncode(prefixed, "24C", rnti).ravel()[24 + len(payload):]


def as_bits(value):
    return np.array([(value >> j) & 1 for j in range(24)], dtype=np.uint8)


def entry_code(A, AL):
    K = A + 24
    E = CCE_LLRS * AL
    return K, E, construct(K, E, 0, False)


def decode_entry(llrs, A, AL, L, rntis, leaf, full=False, trace=False, scale=0):
    """Recover and decode one search entry as the search job does."""
    K, E, code = entry_code(A, AL)
    chan = rate_recover(llrs, E, code.N, K, False, scale)
    return code, decode(chan, code.N, K, code.mask, code.pc_pos, 24, L, trace=trace, leaf=leaf,
                        dl=Downlink(A, list(rntis), full))


def valid_sizes(AL):
    top = min(140, CCE_LLRS * AL - 24)
    return sorted({12, (12 + top) // 2, top})


# Distributed order and tables

def test_crc_bits_follow_their_payload_bits():
    # Every CRC bit of K = 164 comes after each payload bit that flips it
    values = search.info_values(164)
    assert np.array_equal(values, search.PATTERN)
    position = {int(v): k for k, v in enumerate(values)}
    for j in range(24):
        row = [v for v in range(140) if (search.crc_column(v) >> j) & 1]
        assert row, f"CRC bit {j} has an empty row"
        late = [v for v in row if position[v] > position[140 + j]]
        assert not late, f"CRC bit {j} precedes payload values {late}"

    # Every smaller K walks a subsequence of the same pattern
    for K in range(36, 165):
        values = search.info_values(K)
        assert values.size == K
        assert np.array_equal(values - (164 - K), input_interleaver(K))


def test_columns_against_py3gpp():
    rng = np.random.default_rng(140)
    for v in range(140):
        # Take col(v) as the parity change of one payload bit, at A = 140 and a random A
        for A in sorted({140, int(rng.integers(max(12, 140 - v), 141))}):
            payload = np.zeros(A, dtype=np.uint8)
            base = py3gpp_parity(payload)
            payload[v - 140 + A] = 1
            expected = py3gpp_parity(payload) ^ base
            assert np.array_equal(as_bits(search.crc_column(v)), expected), f"col({v}) at A = {A}"


def test_syn0_against_py3gpp():
    for A in range(12, 141):
        assert np.array_equal(as_bits(search.syn0(A)), py3gpp_parity(np.zeros(A, dtype=np.uint8))), f"A = {A}"


def test_rnti_bit_order_against_py3gpp():
    rng = np.random.default_rng(16)
    for _ in range(200):
        A = int(rng.integers(12, 141))
        rnti = int(rng.integers(0, 1 << 16))
        payload = rng.integers(0, 2, A).astype(np.uint8)
        parity = as_bits(search.parity_of(payload))
        for m in range(16):
            parity[8 + m] ^= search.rnti_bit(rnti, m)
        assert np.array_equal(parity, py3gpp_parity(payload, rnti)), f"A = {A}, RNTI {rnti:#06x}"
        assert np.array_equal(parity, attach_crc_dci(payload, rnti)[A:])


# Decodes of encoded DCIs

def rnti_set(rng, count):
    return [int(r) for r in rng.choice(1 << 16, size=count, replace=False)]


@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
@pytest.mark.parametrize("AL", ALS)
def test_model_encoded_dci_hits(AL, leaf):
    rng = np.random.default_rng(100 * AL + leaf)
    for index, A in enumerate(valid_sizes(AL)):
        count = 1 + (index + AL) % 4
        L = [1, 2, 4, 8][(index + AL) % 4]
        rntis = rnti_set(rng, count)
        target = int(rng.integers(count))
        payload = rng.integers(0, 2, A).astype(np.uint8)
        sent = encode_dci(payload, CCE_LLRS * AL, rntis[target])
        llrs = bpsk_llrs(rng, sent, 10.0, 1.0)
        print(f"AL {AL} A {A} L {L} RNTIs {count} target {target}")

        _, result = decode_entry(llrs, A, AL, L, rntis, leaf)
        assert result.dl_hit and result.crc_pass
        assert result.dl_rnti == target
        assert np.array_equal(result.dl_payload, payload)
        assert result.dl_metric == result.metrics[result.dl_slot]
        assert not result.dl_early

        # Leave the sender's RNTI out
        others = [r for r in rntis if r != rntis[target]] or [rntis[target] ^ 0x8001]
        _, result = decode_entry(llrs, A, AL, L, others, leaf)
        assert not result.dl_hit
        assert result.dl_payload is None and result.dl_rnti is None


@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
@pytest.mark.parametrize("AL", [8, 16])
def test_py3gpp_encoded_dci_hits(AL, leaf):
    # py3gpp encodes N = 512 with repetition only, which AL 8 and 16 use
    rng = np.random.default_rng(300 + AL + leaf)
    E = CCE_LLRS * AL
    for index, A in enumerate([12, 39, 70, 140]):
        count = 1 + index
        rntis = rnti_set(rng, count)
        target = count - 1
        payload = rng.integers(0, 2, A).astype(np.uint8)
        prefixed = np.concatenate([np.ones(24, dtype=int), payload])
        block = nrCRCEncode(prefixed, "24C", rntis[target]).ravel()[24:]
        sent = nrRateMatchPolar(nrPolarEncode(block, E, nmax=9, iil=True), block.size, E, False)
        llrs = bpsk_llrs(rng, np.asarray(sent), 6.0, 1.0)
        L = [8, 4, 2, 1][index]
        print(f"AL {AL} A {A} L {L} RNTIs {count}")
        _, result = decode_entry(llrs, A, AL, L, rntis, leaf)
        assert result.dl_hit
        assert result.dl_rnti == target
        assert np.array_equal(result.dl_payload, payload)


def test_lowest_rnti_wins_a_repeat():
    # The same RNTI at two indices passes both, and the lower index is reported
    rng = np.random.default_rng(2)
    payload = rng.integers(0, 2, 40).astype(np.uint8)
    llrs = bpsk_llrs(rng, encode_dci(payload, 216, 0xBEEF), 10.0, 1.0)
    _, result = decode_entry(llrs, 40, 2, 4, [0x1234, 0xBEEF, 0x0042, 0xBEEF], False)
    assert result.dl_hit and result.dl_rnti == 1
    assert int(result.crc_ok.sum()) >= 1


# Early termination and trace

def info_leaves(code, record):
    """Return the information leaves of a commit record in leaf order."""
    leaves = np.arange(record.first, record.leaf + 1)
    return leaves[code.mask[leaves] != 0]


def path_histories(code, trace):
    """Yield (record, bits of every slot so far) by replaying the parents and bits of a trace."""
    L = len(trace[0].live)
    history = [[] for _ in range(L)]
    for record in trace:
        if record.kind.endswith("_commit"):
            picks = info_leaves(code, record) - record.first
            history = [history[s] + list(record.u[s, picks]) if record.live[s] else history[s] for s in range(L)]
        elif record.parents is not None:
            history = [list(history[record.parents[s]]) if record.live[s] else [] for s in range(L)]
            if record.kind in ("info", "rep"):
                for s in np.flatnonzero(record.live):
                    history[s].append(int(record.bits[s]))
        yield record, history


def expected_state(bits, A, rntis):
    """Return S and R of a path from its bits in information-leaf order, by the plain rules."""
    values = search.info_values(A + 24)
    syn = search.syn0(A)
    rmask = (1 << len(rntis)) - 1
    for value, bit in zip(values, bits):
        if value < 140:
            syn ^= search.crc_column(int(value)) if bit else 0
            continue
        j = int(value) - 140
        for r, rnti in enumerate(rntis):
            x = search.rnti_bit(rnti, j - 8) if j >= 8 else 0
            if bit != ((syn >> j) & 1) ^ x:
                rmask &= ~(1 << r)
    return syn, rmask


def final_state_from_crc(bits, A, rntis):
    """Return S and R at the last leaf from the CRC of the de-interleaved block."""
    block = np.zeros(A + 24, dtype=np.uint8)
    block[input_interleaver(A + 24)] = bits
    payload = block[:A]
    syn = sum(int(bit) << j for j, bit in enumerate(attach_crc_dci(payload, 0)[A:]))
    rmask = sum(1 << r for r, rnti in enumerate(rntis) if np.array_equal(attach_crc_dci(payload, rnti)[A:], block[A:]))
    return syn, rmask


@pytest.mark.parametrize("leaf", [True, False], ids=["leaf", "nodes"])
@pytest.mark.parametrize("A,AL,L", [(40, 1, 8), (20, 2, 4), (84, 1, 4), (57, 4, 8), (12, 8, 2)])
def test_trace_syndrome_and_mask(A, AL, L, leaf):
    # Replay every path of a full decode and check S, R and the check flag of every step
    rng = np.random.default_rng(A * AL + L)
    rntis = rnti_set(rng, 3)
    payload = rng.integers(0, 2, A).astype(np.uint8)
    llrs = bpsk_llrs(rng, encode_dci(payload, CCE_LLRS * AL, rntis[1]), -2.0, 1.0)
    code, result = decode_entry(llrs, A, AL, L, rntis, leaf, full=True, trace=True)
    values = search.info_values(A + 24)
    decided = 0
    for record, history in path_histories(code, result.trace):
        count = max(len(history[s]) for s in np.flatnonzero(record.live))
        assert record.check == any(values[k] >= 140 for k in range(decided, count))
        decided = count
        for s in np.flatnonzero(record.live):
            assert (int(record.syn[s]), int(record.rmask[s])) == expected_state(history[s], A, rntis)
    assert decided == A + 24

    # Take S and R at the last leaf from the plain CRC of every live path
    for s in np.flatnonzero(record.live):
        assert (int(record.syn[s]), int(record.rmask[s])) == final_state_from_crc(history[s], A, rntis)
    assert np.array_equal(result.crc_ok, record.live & (record.rmask != 0))


def random_entry(rng, noise_only):
    """Return (A, AL, L, RNTIs, LLRs) of a random entry, noise or a DCI at low SNR."""
    AL = int(rng.choice([1, 1, 2, 2, 4, 8]))
    A = int(rng.integers(12, min(140, CCE_LLRS * AL - 24) + 1))
    L = int(rng.choice([1, 2, 4, 8]))
    rntis = rnti_set(rng, int(rng.integers(1, 5)))
    E = CCE_LLRS * AL
    if noise_only:
        llrs = np.clip(np.round(rng.normal(0.0, 12.0, E)), -127, 127).astype(np.int64)
    else:
        payload = rng.integers(0, 2, A).astype(np.uint8)
        sent = encode_dci(payload, E, rntis[int(rng.integers(len(rntis)))])
        llrs = bpsk_llrs(rng, sent, float(rng.uniform(-4.0, 4.0)), 1.0)
    return A, AL, L, rntis, llrs


@pytest.mark.parametrize("noise_only", [True, False], ids=["noise", "dci"])
def test_early_termination_keeps_verdicts(noise_only):
    rng = np.random.default_rng(404 if noise_only else 505)
    entries = 120
    early = 0
    hits = 0
    for index in range(entries):
        A, AL, L, rntis, llrs = random_entry(rng, noise_only)
        leaf = bool(index % 2)
        code, full = decode_entry(llrs, A, AL, L, rntis, leaf, full=True, trace=True)
        _, fast = decode_entry(llrs, A, AL, L, rntis, leaf, trace=True)

        # Compare the verdict, RNTI, metric and payload
        assert fast.dl_hit == full.dl_hit
        assert fast.dl_rnti == full.dl_rnti and fast.dl_metric == full.dl_metric
        assert fast.dl_slot == full.dl_slot
        if full.dl_hit:
            assert np.array_equal(fast.dl_payload, full.dl_payload)
        assert not full.dl_early and full.dl_stop_leaf == code.N - 1
        hits += int(full.dl_hit)

        # Stop at the first check step after which no live path has R nonzero
        stops = [n for n, record in enumerate(full.trace)
                 if record.check and not np.any(record.live & (record.rmask != 0))]
        steps = len(fast.trace)
        if stops:
            assert steps == stops[0] + 1
            assert fast.dl_stop_leaf == full.trace[stops[0]].leaf
            assert fast.dl_early == (fast.dl_stop_leaf != code.N - 1)
            assert not full.dl_hit
        else:
            assert steps == len(full.trace)
            assert not fast.dl_early and fast.dl_stop_leaf == code.N - 1
        for mine, theirs in zip(fast.trace, full.trace[:steps]):
            assert mine.leaf == theirs.leaf and mine.kind == theirs.kind
            assert np.array_equal(mine.metrics, theirs.metrics) and np.array_equal(mine.live, theirs.live)
            assert np.array_equal(mine.rmask, theirs.rmask) and np.array_equal(mine.syn, theirs.syn)
        early += int(fast.dl_early)

    share = early / entries
    print(f"{'noise' if noise_only else 'DCI'} entries: {early} of {entries} stopped early ({share:.0%}), "
          f"{hits} hits")
    if noise_only:
        assert share >= 0.8
        assert hits <= 2
