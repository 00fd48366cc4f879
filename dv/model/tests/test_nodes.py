"""Simplified nodes: classification, node arithmetic and LEAF equivalence."""

import hashlib

import numpy as np
import pytest

from ogcmodel.construct import construct, uci_params
from ogcmodel.crc import attach_crc
from ogcmodel.decoder import PM_MAX, decode, simplified_nodes
from ogcmodel.encoder import place_bits, polar_transform
from ogcmodel.ratematch import rate_match, rate_recover
from helpers import bpsk_llrs, uci_codeword

seed_node_codes = 4242


def brute_force_nodes(N, mask, pc_pos):
    """Return the walk's nodes by testing every node against the rule and its ancestors."""
    n = N.bit_length() - 1
    mask = np.asarray(mask)[:N]
    pc = set(int(p) for p in pc_pos)

    def rule(level, first):
        leaves = range(first, first + (1 << level))
        if pc & set(leaves):
            return None
        info = [i for i in leaves if mask[i]]
        if not info:
            return "rate0"
        if info == [first + (1 << level) - 1]:
            return "rep"
        if info == list(leaves) and 1 <= level <= 4:
            return "rate1"
        if info == list(leaves)[1:] and 2 <= level <= 4:
            return "spc"
        return None

    nodes = []
    for level in range(1, n):
        for first in range(0, N, 1 << level):
            kind = rule(level, first)
            ancestors = [(up, first >> up << up) for up in range(level + 1, n)]
            if kind and not any(rule(*ancestor) for ancestor in ancestors):
                nodes.append((first, -level, kind))
    return [(kind, -negative, first) for first, negative, kind in sorted(nodes)]


def random_codes(count):
    rng = np.random.default_rng(seed_node_codes)
    codes = []
    while len(codes) < count:
        A = int(rng.integers(12, 20)) if rng.random() < 0.4 else int(rng.integers(20, 600))
        params = uci_params(A, 1000)
        low = params.K + params.n_pc
        E = int(rng.integers(low, min(2500, 8 * low)))
        params = uci_params(A, E)
        if params.segmented:
            continue
        codes.append((params, construct(params.K, E, params.n_pc, True)))
    return codes


def test_classification_against_brute_force():
    for params, code in random_codes(150):
        nodes = [tuple(node) for node in simplified_nodes(code.N, code.mask, code.pc_pos)]
        assert nodes == brute_force_nodes(code.N, code.mask, code.pc_pos), (params.A, code.E)


def test_classification_matches_decode_steps():
    # Every leaf is covered exactly once, by a node or a leaf step of its own
    rng = np.random.default_rng(seed_node_codes + 1)
    for params, code in random_codes(30):
        chan = rng.integers(-31, 32, code.N)
        result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, 2, trace=True)
        nodes = [(r.kind.replace("_commit", ""), r.level, r.first) for r in result.trace
                 if r.kind in ("rate0", "rep", "rate1_commit", "spc_commit")]
        assert nodes == [tuple(node) for node in simplified_nodes(code.N, code.mask, code.pc_pos)]
        covered = []
        for record in result.trace:
            assert record.leaf == record.first + (1 << record.level) - 1
            if record.kind not in ("rate1", "spc"):
                covered.extend(range(record.first, record.leaf + 1))
        assert covered == list(range(code.N))


def test_parity_check_nodes_walked():
    # A = 16, E = 100 has N = 128 and parity-check leaves 61, 91 and 116
    params = uci_params(16, 100)
    code = construct(params.K, 100, params.n_pc, True)
    assert code.N == 128 and list(code.pc_pos) == [61, 91, 116]
    nodes = simplified_nodes(code.N, code.mask, code.pc_pos)
    for node in nodes:
        assert not any(node.first <= p < node.first + (1 << node.level) for p in code.pc_pos)

    # Leaves 60 and 90 are frozen beside a parity-check leaf, so their pairs would be rate-0
    assert code.mask[60] == 0 and code.mask[90] == 0
    assert ("rate0", 1, 60) not in nodes and ("rate0", 1, 90) not in nodes
    assert any(node.kind == "rate0" for node in nodes) and any(node.kind == "rep" for node in nodes)

    rng = np.random.default_rng(16)
    for L in [1, 2, 4, 8]:
        params, code, block, codeword = uci_codeword(rng, 16, 100)
        sent = rate_match(codeword, 100, params.K, True)
        chan = rate_recover(bpsk_llrs(rng, sent, 4.0, 1.0), 100, code.N, params.K, True, 0)
        result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, trace=True)
        pc_steps = [record.leaf for record in result.trace if record.kind == "pc"]
        assert pc_steps == [61, 91, 116]
        assert result.crc_pass and np.array_equal(result.bits, block)


@pytest.mark.parametrize("A,E", [(12, 30), (16, 100), (19, 60), (12, 250), (15, 200), (18, 1000)])
def test_parity_check_codes_decode(A, E):
    rng = np.random.default_rng(A * 1000 + E)
    for L in [1, 2, 4, 8]:
        params, code, block, codeword = uci_codeword(rng, A, E)
        assert len(code.pc_pos) == 3
        sent = rate_match(codeword, E, params.K, True)
        chan = rate_recover(bpsk_llrs(rng, sent, 8.0, 1.0), E, code.N, params.K, True, 0)
        result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, trace=True)
        assert sorted(r.leaf for r in result.trace if r.kind == "pc") == sorted(code.pc_pos)
        assert result.crc_pass and np.array_equal(result.bits, block)


def test_clean_channel_passes_crc():
    # Noise-free channel LLRs at full scale: every simplified decode returns the K sent bits
    rng = np.random.default_rng(seed_node_codes + 2)
    for params, code in random_codes(60):
        payload = rng.integers(0, 2, params.A).astype(np.uint8)
        block = attach_crc(payload, params.crc_len)
        codeword = polar_transform(place_bits(code, block))
        sent = rate_match(codeword, code.E, params.K, True)
        llrs = np.where(sent == 0, 20, -20)
        chan = rate_recover(llrs, code.E, code.N, params.K, True, 0)
        L = int(rng.choice([1, 2, 4, 8]))
        result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L)
        assert len(result.bits) == params.K
        assert result.crc_pass and np.array_equal(result.bits, block), (params.A, code.E, L)


# Hand-made codes of N = 32: leaf 7 is the only information leaf of leaves 0
# to 15, so the walk meets a repetition node at (level 3, leaf 0) and a rate-0
# node at (level 3, leaf 8). Channel LLRs 8 to 15 are -31 and 16 to 31 are +31,
# which makes the repetition node's LLRs -chan[0:8] and the rate-0 node's LLRs
# -31 + chan[0:8] for node bit 0 and -31 - chan[0:8] for node bit 1.
def hand_code(head):
    mask = np.zeros(32, dtype=np.uint8)
    mask[7] = 1
    mask[16:] = 1
    chan = np.concatenate([head, np.full(8, -31), np.full(16, 31)]).astype(np.int64)
    return chan, mask


def test_hand_repetition_then_rate0():
    chan, mask = hand_code([-5, 3, -2, 7, 0, 1, -1, 4])
    nodes = simplified_nodes(32, mask, [])
    assert [tuple(node) for node in nodes] == [("rep", 3, 0), ("rate0", 3, 8), ("rate1", 4, 16)]

    # Node LLRs 5 -3 2 -7 0 -1 1 -4: P0 = 15, P1 = 8, so bit 1 is the better one
    result = decode(chan, 32, 17, mask, [], 6, 1, trace=True)
    rep, rate0 = result.trace[:2]
    assert (rep.kind, rep.level, rep.first, rep.leaf) == ("rep", 3, 0, 7)
    assert rep.p0.tolist() == [15] and rep.p1.tolist() == [8]
    assert rep.metrics.tolist() == [8] and rep.bits.tolist() == [1] and rep.norm == 0

    # Bit 1 gives rate-0 LLRs -26 -34 -29 -38 -31 -32 -30 -35, P0 = 255
    assert (rate0.kind, rate0.level, rate0.first, rate0.leaf) == ("rate0", 3, 8, 15)
    assert rate0.p0.tolist() == [255] and rate0.metrics.tolist() == [263] and rate0.norm == 8
    assert result.bits[0] == 1

    # With L = 2 both candidates live: (8, slot 0, d = 0) with bit 1 and (15, slot 0, d = 1) with bit 0
    result = decode(chan, 32, 17, mask, [], 6, 2, trace=True)
    rep, rate0 = result.trace[:2]
    assert rep.parents.tolist() == [0, 0] and rep.bits.tolist() == [1, 0]
    assert rep.metrics.tolist() == [8, 15] and rep.live.tolist() == [True, True]
    assert rate0.p0.tolist() == [255, 241] and rate0.metrics.tolist() == [263, 256] and rate0.norm == 8


def test_hand_repetition_tie():
    # Node LLRs 5 -5 0 0 0 0 0 0: P0 = P1 = 5, so m0 == m1 and b0 = 0
    chan, mask = hand_code([-5, 5, 0, 0, 0, 0, 0, 0])
    result = decode(chan, 32, 17, mask, [], 6, 1, trace=True)
    assert result.trace[0].p0.tolist() == [5] and result.trace[0].p1.tolist() == [5]
    assert result.trace[0].bits.tolist() == [0] and result.trace[0].metrics.tolist() == [5]
    result = decode(chan, 32, 17, mask, [], 6, 4, trace=True)
    rep = result.trace[0]
    assert rep.parents.tolist() == [0, 0, -1, -1] and rep.bits.tolist() == [0, 1, -1, -1]
    assert rep.metrics.tolist() == [5, 5, 0, 0]


# Hand-made codes of N = 1,024: leaves 0 to 510 frozen, 511 as given and 512
# to 1023 information. Channel LLRs 512 to 1023 are +31, so the node at
# (level 9, leaf 0) has LLRs chan[0:512].
def wide_code(head, last_info):
    mask = np.zeros(1024, dtype=np.uint8)
    mask[511] = last_info
    mask[512:] = 1
    chan = np.concatenate([head, np.full(512, 31)]).astype(np.int64)
    return chan, mask, int(mask.sum())


def test_hand_both_metrics_saturated():
    # P0 = 200 x 31 = 6200 and P1 = 170 x 31 = 5270 both saturate, so the tie gives b0 = 0
    head = np.zeros(512, dtype=np.int64)
    head[:200] = -31
    head[200:370] = 31
    chan, mask, K = wide_code(head, 1)
    result = decode(chan, 1024, K, mask, [], 11, 2, trace=True)
    rep = result.trace[0]
    assert (rep.kind, rep.level) == ("rep", 9)
    assert rep.p0.tolist() == [6200, 0] and rep.p1.tolist() == [5270, 0]
    assert rep.metrics.tolist() == [PM_MAX, PM_MAX]
    assert rep.parents.tolist() == [0, 0] and rep.bits.tolist() == [0, 1]


def test_hand_penalty_above_4095():
    # P0 = 512 x 31 = 15872 against P1 = 0: bit 1 wins at metric 0, bit 0 saturates
    chan, mask, K = wide_code(np.full(512, -31), 1)
    result = decode(chan, 1024, K, mask, [], 11, 2, trace=True)
    rep = result.trace[0]
    assert rep.p0.tolist() == [15872, 0] and rep.p1.tolist() == [0, 0]
    assert rep.metrics.tolist() == [0, PM_MAX] and rep.bits.tolist() == [1, 0]
    assert result.bits[0] == 1

    # The same LLRs on a rate-0 node saturate the one path
    chan, mask, K = wide_code(np.full(512, -31), 0)
    result = decode(chan, 1024, K, mask, [], 11, 1, trace=True)
    rate0 = result.trace[0]
    assert (rate0.kind, rate0.level, rate0.p0.tolist()) == ("rate0", 9, [15872])
    assert rate0.metrics.tolist() == [PM_MAX]


def test_node_state_matches_leaf_walk_with_node_bits():
    # CRC, parity check and partial sums after a node are those of a walk that took the node's bits,
    # so on a clean channel both modes decode the same bits and pass
    rng = np.random.default_rng(seed_node_codes + 3)
    for params, code in random_codes(20):
        payload = rng.integers(0, 2, params.A).astype(np.uint8)
        block = attach_crc(payload, params.crc_len)
        chan = np.where(polar_transform(place_bits(code, block)) == 0, 31, -31)
        for L in [1, 8]:
            nodes = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L)
            leaves = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, leaf=True)
            assert np.array_equal(nodes.bits, leaves.bits) and nodes.crc_pass and leaves.crc_pass


# Leaf-by-leaf decodes computed with the decoder before simplified nodes were
# added: (A, E, L, Es/N0, bits as hex, pass, slot, metrics, M, steps, trace digest)
LEAF_PINNED = [
    (16, 100, 8, 1.0, "0x105383", 1, 0, [0, 48, 44, 52, 65, 61, 62, 45], 0, 128, "661d90a9f7015a79"),
    (14, 40, 4, -2.0, "0x117e1", 1, 0, [0, 5, 4, 0], 0, 64, "61782cd1e616c344"),
    (60, 200, 2, 0.0, "0x37bf980f025467bab3", 1, 0, [0, 30], 0, 256, "5ba36be2e11f4ffa"),
    (200, 400, 8, 1.5, "0x1850ec30199aca58af1ded95f785d13ac19fb086d17d727c18a8e", 1, 0,
     [0, 3, 29, 19, 27, 30, 22, 30], 0, 512, "8c0cd0e60cc15594"),
    (100, 1500, 4, -6.0, "0x4737d0d98c0d1fcd1867510dd78a", 1, 0, [0, 46, 53, 56], 0, 1024, "690ef81f6aca996f"),
    (501, 1024, 8, 1.0, "0xf8ada3b79c5a47633c28783b152d80e41ea60a3aa72336ae5144515d7ca8730f3995f7f71ded35"
     "b952d0c044df1a8d69fc86f50740477f0b404aed83b688fd06", 1, 0, [0, 29, 35, 35, 34, 37, 36, 33], 0, 1024,
     "0595bb54615952b4"),
    (33, 300, 1, -1.0, "0x12b4946b8cf", 1, 0, [0], 0, 512, "a156aa9a345fc1fa"),
    (19, 500, 8, -7.0, "0x1b17e81", 1, 0, [0, 96, 81, 85, 96, 93, 79, 78], 0, 256, "3cd0e3db788be60d"),
    (40, 120, 8, -3.5, "0x607adec41fa52", 1, 2, [1, 1, 0, 3, 2, 0, 3, 2], 0, 128, "97477facb0866a0a"),
    (300, 600, 4, -1.0, "0x6278d8c73304a74cbf4b17ee96246f9edd0947fa377bb6a4d2fa313e5a080def0e9b0250568758",
     1, 1, [10, 0, 18, 9], 0, 1024, "5ed2a43492f61c23"),
    (12, 24, 2, -4.0, "0x1ef14", 0, 0, [0, 0], 0, 32, "9d356a73ec3e7e64"),
]


def trace_digest(trace):
    digest = hashlib.sha256()
    for record in trace:
        digest.update(np.asarray(record.metrics, dtype=np.int64).tobytes())
        digest.update(np.asarray(record.live, dtype=np.int64).tobytes())
        digest.update(np.int64(record.norm).tobytes())
        if record.parents is not None:
            digest.update(np.asarray(record.parents, dtype=np.int64).tobytes())
            digest.update(np.asarray(record.bits, dtype=np.int64).tobytes())
    return digest.hexdigest()[:16]


def pinned_decode(A, E, L, snr):
    rng = np.random.default_rng([A, E, L])
    params, code, block, codeword = uci_codeword(rng, A, E)
    sent = rate_match(codeword, E, params.K, True)
    chan = rate_recover(bpsk_llrs(rng, sent, snr, 1.0), E, code.N, params.K, True, 0)
    result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, trace=True, leaf=True)
    bits = hex(int("".join(str(int(b)) for b in result.bits), 2))
    return (A, E, L, snr, bits, int(result.crc_pass), result.slot, [int(m) for m in result.metrics],
            int(result.norm), len(result.trace), trace_digest(result.trace))


@pytest.mark.parametrize("pinned", LEAF_PINNED, ids=lambda p: "A%d-E%d-L%d" % p[:3])
def test_leaf_mode_unchanged(pinned):
    assert pinned_decode(*pinned[:4]) == pinned


if __name__ == "__main__":
    # Print the pinned tuples of the current decoder
    for pinned in LEAF_PINNED:
        print(pinned_decode(*pinned[:4]))


def test_node_penalty_is_leaf_walk_penalty():
    # Without saturation, the leaf-by-leaf penalty of the path 0...0 c over a
    # node equals P0 (c = 0) or P1 (c = 1), which is why both modes agree
    # away from saturation
    rng = np.random.default_rng(seed_node_codes + 4)

    def f(a, b):
        magnitude = np.minimum(np.abs(a), np.abs(b))
        return np.where((a < 0) ^ (b < 0), -magnitude, magnitude)

    def walk(alpha, u):
        if alpha.size == 1:
            return (abs(int(alpha[0])) if u[0] != int(alpha[0] < 0) else 0), u.copy()
        half = alpha.size // 2
        left_penalty, left = walk(f(alpha[:half], alpha[half:]), u[:half])
        right_penalty, right = walk(np.where(left == 1, alpha[half:] - alpha[:half], alpha[half:] + alpha[:half]),
                                    u[half:])
        return left_penalty + right_penalty, np.concatenate([left ^ right, right])

    for _ in range(2000):
        size = 1 << int(rng.integers(1, 7))
        alpha = rng.integers(-12, 13, size)
        for c, penalty in ((0, -alpha[alpha < 0].sum()), (1, alpha[alpha > 0].sum())):
            u = np.zeros(size, dtype=np.int64)
            u[-1] = c
            total, codeword = walk(alpha, u)
            assert total == penalty and (codeword == c).all()
