"""Short-code model against TS 38.212 section 5.3.3 and the interface specification.

py3gpp has no short block codes, so the basis table is checked entry by
entry against the transcription of TS 38.212 Table 5.3.3.3-1 in
dv/tests/fixtures, and the decoder against a brute-force correlation and a
fast Hadamard transform decoder written here from the specification.
"""

import os

import numpy as np
import pytest

from ogcmodel import short

FIXTURE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "fixtures",
                       "ts38212_basis_32.txt")

# Coded sequences of the interface specification, section "Short-code decoding"
PATTERN_TABLE = {
    (1, 1): "c0",
    (1, 2): "c0 y",
    (1, 4): "c0 y x x",
    (1, 6): "c0 y x x x x",
    (1, 8): "c0 y x x x x x x",
    (2, 1): "c0 c1 c2",
    (2, 2): "c0 c1 c2 c0 c1 c2",
    (2, 4): "c0 c1 x x c2 c0 x x c1 c2 x x",
    (2, 6): "c0 c1 x x x x c2 c0 x x x x c1 c2 x x x x",
    (2, 8): "c0 c1 x x x x x x c2 c0 x x x x x x c1 c2 x x x x x x",
}
CASES = [(a, qm) for a in (1, 2) for qm in short.QM_VALUES] + [(a, 1) for a in range(3, 12)]


def read_fixture():
    rows = []
    with open(FIXTURE) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                rows.append([int(token) for token in line.split()])
    return rows


TABLE = read_fixture()


# Reference decoder, straight from the formulas of the specification
def reference_coded(value, a):
    bits = [(value >> n) & 1 for n in range(a)]
    if a == 1:
        return [bits[0]]
    if a == 2:
        return [bits[0], bits[1], bits[0] ^ bits[1]]
    return [sum(bits[n] * TABLE[i][n] for n in range(a)) % 2 for i in range(32)]


def reference_lambdas(llrs, length, scale):
    sums = [0] * length
    for k, llr in enumerate(llrs):
        sums[k % length] += int(llr)
    return [max(-31, min(31, total >> scale)) for total in sums]


def reference_corr(lambdas, a, qm):
    places = PATTERN_TABLE[(a, qm)].split() if a <= 2 else [f"c{i}" for i in range(32)]
    S = [0, 0, 0] if a <= 2 else None
    if a <= 2:
        for place, lam in zip(places, lambdas):
            if place == "y":
                S[0] += lam
            elif place != "x":
                S[int(place[1:])] += lam
    corr = []
    for value in range(1 << a):
        c = reference_coded(value, a)
        if a == 1:
            corr.append((1 - 2 * c[0]) * S[0])
        elif a == 2:
            corr.append(sum((1 - 2 * c[j]) * S[j] for j in range(3)))
        else:
            corr.append(sum((1 - 2 * c[i]) * lambdas[i] for i in range(32)))
    return corr


def pick(corr):
    """Return (value, CORR, MARGIN): largest correlation, lowest value on a tie."""
    order = sorted(range(len(corr)), key=lambda value: (-corr[value], value))
    best = order[0]
    return best, corr[best], corr[best] - corr[order[1]]


def reference_decode(llrs, a, qm, scale):
    length = len(PATTERN_TABLE[(a, qm)].split()) if a <= 2 else 32
    return pick(reference_corr(reference_lambdas(llrs, length, scale), a, qm))


def fht_decode(lambdas, a):
    """Decode the (32, A) code with a fast Hadamard transform per mask of a_6 to a_(A-1).

    Sequences 1 to 5 label the positions, sequence 0 flips the sign and the
    rest form the masks.
    """
    labels = [sum(TABLE[i][n] << (n - 1) for n in range(1, 6)) for i in range(32)]
    low = min(a, 6)
    candidates = []
    for high in range(1 << max(0, a - 6)):
        mask = [sum(((high >> m) & 1) * TABLE[i][6 + m] for m in range(a - 6)) % 2 if a > 6 else 0
                for i in range(32)]
        spectrum = [0] * 32
        for i in range(32):
            spectrum[labels[i]] = lambdas[i] * (1 - 2 * mask[i])
        span = 1
        while span < 32:
            for start in range(0, 32, 2 * span):
                for j in range(start, start + span):
                    x, y = spectrum[j], spectrum[j + span]
                    spectrum[j], spectrum[j + span] = x + y, x - y
            span *= 2
        for u in range(1 << (low - 1)):
            for a0 in (0, 1):
                value = a0 | (u << 1) | (high << 6)
                candidates.append((value, spectrum[u] if a0 == 0 else -spectrum[u]))
    corr = [0] * (1 << a)
    for value, total in candidates:
        corr[value] = total
    assert len(candidates) == 1 << a
    return pick(corr)


def random_llrs(rng, size):
    style = rng.integers(0, 4)
    if style == 0:
        return rng.integers(-128, 128, size)
    if style == 1:
        return rng.integers(-2, 3, size)
    if style == 2:
        return rng.choice([-128, 127, 0, 1, -1], size)
    return np.clip(np.round(rng.normal(0, 20, size)), -128, 127).astype(np.int64)


# Basis table
def test_basis_matches_standard_table():
    assert len(TABLE) == 32 and all(len(row) == 11 for row in TABLE)
    assert len(short.BASIS) == 32
    for i, row in enumerate(TABLE):
        for n, bit in enumerate(row):
            assert (short.BASIS[i] >> n) & 1 == bit, f"M({i}, {n})"
        assert short.BASIS[i] >> 11 == 0, i


def test_basis_structure():
    # Sequence 0 is all ones, and sequences 1 to 5 label the 32 positions
    assert all(row & 1 for row in short.BASIS)
    labels = {(row >> 1) & 0x1F for row in short.BASIS}
    assert len(labels) == 32
    # Every A up to 11 gives 2^A distinct codewords
    for a in range(3, 12):
        words = {tuple(short.code_bits([(value >> n) & 1 for n in range(a)], 1)) for value in range(1 << a)}
        assert len(words) == 1 << a, a


# Patterns, encoder and rate matching
@pytest.mark.parametrize("a,qm", sorted(PATTERN_TABLE))
def test_placeholder_patterns(a, qm):
    expected = tuple(-1 if place == "x" else 0 if place == "y" else int(place[1:])
                     for place in PATTERN_TABLE[(a, qm)].split())
    assert short.pattern(a, qm) == expected
    assert short.coded_length(a, qm) == {1: qm, 2: 3 * qm}[a]


def test_block_code_pattern_ignores_qm():
    for a in range(3, 12):
        for qm in (0, 1, 3, 8, 15):
            assert short.pattern(a, qm) == tuple(range(32))
            assert short.coded_length(a, qm) == 32


def test_bad_arguments():
    for qm in (0, 3, 5, 7, 9, 15):
        with pytest.raises(ValueError):
            short.pattern(1, qm)
        with pytest.raises(ValueError):
            short.pattern(2, qm)
    for a in (0, 12):
        with pytest.raises(ValueError):
            short.pattern(a, 1)
    with pytest.raises(ValueError):
        short.decode([128], 1, 1, 0)
    with pytest.raises(ValueError):
        short.decode([-129], 1, 1, 0)


@pytest.mark.parametrize("a,qm", CASES)
def test_code_bits(a, qm):
    places = PATTERN_TABLE[(a, qm)].split() if a <= 2 else [f"c{i}" for i in range(32)]
    for value in range(1 << a):
        bits = [(value >> n) & 1 for n in range(a)]
        coded = reference_coded(value, a)
        expected = [None if place == "x" else coded[0] if place == "y" else coded[int(place[1:])]
                    for place in places]
        assert short.code_bits(bits, qm) == expected, (a, qm, value)


@pytest.mark.parametrize("a,qm", CASES)
def test_transmit_bits(a, qm):
    rng = np.random.default_rng([41, a, qm])
    bits = rng.integers(0, 2, a).tolist()
    coded = short.code_bits(bits, qm)
    for e in (1, a, len(coded) - 1, len(coded), len(coded) + 1, 3 * len(coded) + 5, 8192):
        if e < 1:
            continue
        sent = short.transmit_bits(bits, qm, e)
        assert len(sent) == e
        assert all(sent[k] == coded[k % len(coded)] for k in range(e))


def test_payload_bytes():
    assert short.payload_bytes([1]) == b"\x01"
    assert short.payload_bytes([0, 1]) == b"\x02"
    assert short.payload_bytes([1, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1]) == bytes([0x01, 0x07])
    for a in range(1, 12):
        assert len(short.payload_bytes([1] * a)) == (a + 7) // 8
        value = (1 << a) - 1
        assert int.from_bytes(short.payload_bytes([1] * a), "little") == value


# Decoder against the references
@pytest.mark.parametrize("a,qm", CASES)
def test_decode_against_brute_force(a, qm):
    rng = np.random.default_rng([42, a, qm])
    length = short.coded_length(a, qm)
    for trial in range(60):
        e = int(rng.choice([int(rng.integers(a, length + 1)), int(rng.integers(a, 200)),
                            int(rng.integers(a, 8193))]))
        scale = int(rng.integers(0, 8))
        llrs = random_llrs(rng, e)
        got = short.decode(llrs.tolist(), a, qm, scale)
        value, corr, margin = reference_decode(llrs.tolist(), a, qm, scale)
        assert (got.value, got.corr, got.margin) == (value, corr, margin), (a, qm, trial, e, scale)
        assert got.bits == [(value >> n) & 1 for n in range(a)]
        assert 0 <= got.corr <= 992 and 0 <= got.margin <= 1984


@pytest.mark.parametrize("a", range(3, 12))
def test_fht_against_brute_force(a):
    rng = np.random.default_rng([43, a])
    ties = 0
    for trial in range(40):
        lambdas = rng.integers(-31, 32, 32) if trial % 2 else rng.integers(-1, 2, 32)
        lambdas = [int(x) for x in lambdas]
        expected = pick(reference_corr(lambdas, a, 1))
        assert fht_decode(lambdas, a) == expected, (a, trial)
        got = short.decode(lambdas, a, 1, 0)
        assert (got.value, got.corr, got.margin) == expected, (a, trial)
        ties += expected[2] == 0
    assert ties > 0


def test_fht_on_random_frames():
    # Full LLR paths through the model, the FHT fed with the reference sums
    rng = np.random.default_rng(44)
    for trial in range(200):
        a = int(rng.integers(3, 12))
        e = int(rng.integers(a, 1025))
        scale = int(rng.integers(0, 4))
        llrs = random_llrs(rng, e).tolist()
        got = short.decode(llrs, a, 1, scale)
        assert (got.value, got.corr, got.margin) == fht_decode(reference_lambdas(llrs, 32, scale), a), trial


@pytest.mark.parametrize("a,qm", CASES)
def test_all_zero_ties(a, qm):
    for e in sorted({a, short.coded_length(a, qm), 100, 8192}):
        got = short.decode([0] * e, a, qm, 0)
        assert got == short.ShortResult([0] * a, 0, 0, 0)


def test_tie_goes_to_lowest_value():
    # A = 1: S0 = 0 with nonzero LLRs
    assert short.decode([5, -5], 1, 1, 0).value == 0
    assert short.decode([5, -5], 1, 2, 0) == short.ShortResult([0], 0, 0, 0)
    # A = 2: c0 and c1 zero, only c2 seen: payloads 0 and 3 tie
    got = short.decode([0, 0, 7], 2, 1, 0)
    assert (got.value, got.corr, got.margin) == (0, 7, 0)
    got = short.decode([0, 0, -7], 2, 1, 0)
    assert (got.value, got.corr, got.margin) == (1, 7, 0)
    # Block code: lambda on position 31 only, where only a_0 counts
    llrs = [0] * 31 + [-9]
    got = short.decode(llrs, 11, 1, 0)
    assert (got.value, got.corr, got.margin) == (1, 9, 0)


@pytest.mark.parametrize("a,qm", CASES)
def test_unreached_positions(a, qm):
    rng = np.random.default_rng([45, a, qm])
    length = short.coded_length(a, qm)
    for e in range(a, length):
        llrs = rng.integers(-128, 128, e).tolist()
        lambdas = short.position_llrs(llrs, a, qm, 0)
        assert lambdas[e:].tolist() == [0] * (length - e)
        assert short.decode(llrs, a, qm, 0) == short.decode(llrs + [0] * (length - e), a, qm, 0)
        value, corr, margin = reference_decode(llrs, a, qm, 0)
        assert short.decode(llrs, a, qm, 0)[1:] == (value, corr, margin)


@pytest.mark.parametrize("a", range(1, 12))
def test_e_equals_a(a):
    rng = np.random.default_rng([46, a])
    for qm in (short.QM_VALUES if a <= 2 else (1,)):
        for trial in range(20):
            llrs = rng.integers(-128, 128, a).tolist()
            scale = trial % 4
            got = short.decode(llrs, a, qm, scale)
            assert got[1:] == reference_decode(llrs, a, qm, scale), (a, qm, trial)


@pytest.mark.parametrize("a,qm,length", [(1, 1, 1), (2, 1, 3), (11, 1, 32)])
def test_full_scale_sums(a, qm, length):
    assert short.coded_length(a, qm) == length
    e = 8192
    copies = [len(range(p, e, length)) for p in range(length)]

    # Every LLR at full scale: the sums reach -2^20 at P = 1, which needs 21 bits, and saturate at every SCALE
    for value in (127, -128):
        sums = [value * count for count in copies]
        if length == 1 and value == -128:
            assert sums == [-(1 << 20)]
        for scale in range(8):
            assert short.position_llrs([value] * e, a, qm, scale).tolist() == [31 if value > 0 else -31] * length
        got = short.decode([value] * e, a, qm, 0)
        # All ones is the codeword of v = 1 except for A = 2, where payloads 1, 2 and 3 tie
        assert (got.value, got.margin == 0) == ((0, False) if value > 0 else (1, a == 2))
        assert got[1:] == reference_decode([value] * e, a, qm, 0)

    # Half +127 then half -128: large partial sums, a small total per position
    llrs = [127] * 4096 + [-128] * 4056 + [-88] + [0] * 39
    assert len(llrs) == e
    for scale in range(8):
        assert short.position_llrs(llrs, a, qm, scale).tolist() == reference_lambdas(llrs, length, scale)
        assert short.decode(llrs, a, qm, scale)[1:] == reference_decode(llrs, a, qm, scale)
    if length == 1:
        assert sum(llrs) == 936
        assert [short.position_llrs(llrs, a, qm, scale)[0] for scale in (0, 4, 5, 6, 7)] == [31, 31, 29, 14, 7]


def test_arithmetic_shift():
    # The shift rounds toward minus infinity
    assert short.position_llrs([-1], 1, 1, 1).tolist() == [-1]
    assert short.position_llrs([-3], 1, 1, 1).tolist() == [-2]
    assert short.position_llrs([3], 1, 1, 1).tolist() == [1]
    assert short.position_llrs([-128, -128, 64], 1, 1, 3).tolist() == [-24]
    assert short.position_llrs([-128] * 2 + [-100], 1, 1, 7).tolist() == [-3]


@pytest.mark.parametrize("a,qm", CASES)
def test_noiseless_round_trips(a, qm):
    rng = np.random.default_rng([47, a, qm])
    length = short.coded_length(a, qm)
    for value in range(1 << a) if a <= 6 else rng.integers(0, 1 << a, 64):
        bits = [(int(value) >> n) & 1 for n in range(a)]
        for e in (length, 2 * length + 1, 1024):
            sent = short.transmit_bits(bits, qm, e)
            llrs = [int(rng.integers(-128, 128)) if bit is None else 127 - 254 * bit for bit in sent]
            got = short.decode(llrs, a, qm, 0)
            assert got.bits == bits and got.value == value, (a, qm, value, e)
            assert got.margin > 0
            assert short.payload_bytes(got.bits) == int(value).to_bytes((a + 7) // 8, "little")
    # A clean block code at E = 32 reaches the largest CORR
    if a >= 3:
        bits = [1] * a
        llrs = [127 - 254 * bit for bit in short.transmit_bits(bits, qm, 32)]
        assert short.decode(llrs, a, qm, 0).corr == 992


def test_largest_correlations():
    # S0 of A = 1 reaches 62 with a y position, and MARGIN is then 124
    assert short.decode([127] * 8, 1, 8, 0) == short.ShortResult([0], 0, 62, 124)
    assert short.decode([-128] * 64, 1, 2, 0) == short.ShortResult([1], 1, 62, 124)


def test_smallest_e_that_separates_payloads():
    # Below this E two payloads of the block code send the same bits, so the lower value always wins with MARGIN 0
    smallest = {3: 3, 4: 5, 5: 6, 6: 11, 7: 11, 8: 11, 9: 11, 10: 11, 11: 17}
    for a, e_min in smallest.items():
        for e in (e_min - 1, e_min):
            sent = {tuple(short.transmit_bits([(value >> n) & 1 for n in range(a)], 1, e)) for value in range(1 << a)}
            assert (len(sent) == 1 << a) == (e == e_min), (a, e)
