"""Rate-1 and SPC nodes: classification, splits, commit and traceback."""

from itertools import combinations

import numpy as np
import pytest

from ogcmodel.crc import attach_crc
from ogcmodel.decoder import PM_MAX, decode, simplified_nodes
from ogcmodel.encoder import place_bits, polar_transform
from test_nodes import random_codes, trace_digest

seed_split_nodes = 5150


def split_records(result, kind):
    return [record for record in result.trace if record.kind == kind]


def commit_record(result, kind):
    records = [record for record in result.trace if record.kind == kind + "_commit"]
    assert len(records) == 1
    return records[0]


def penalty(alpha, beta):
    """Return the sum of |alpha_j| over the positions where beta disagrees with the hard decision."""
    alpha = np.asarray(alpha)
    return int(np.abs(alpha)[np.asarray(beta) != (alpha < 0)].sum())


def ranking(alpha):
    return sorted(range(len(alpha)), key=lambda j: (abs(alpha[j]), j))


def node_at_end(kind, alpha, n=5):
    """Place a node with LLRs ``alpha`` (|alpha| <= 31) on the last leaves of a code of 2^n leaves.

    Every other leaf is frozen and its channel LLR is 0, so the walk reaches
    the node with metric 0 and M = 0, and the g on the way adds 0 to the node
    LLRs.
    """
    size = len(alpha)
    N = 1 << n
    mask = np.zeros(N, dtype=np.uint8)
    mask[N - size:] = 1
    if kind == "spc":
        mask[N - size] = 0
    chan = np.concatenate([np.zeros(N - size), alpha]).astype(np.int64)
    return chan, mask, int(mask.sum())


# Classification


def test_levels_of_each_kind():
    # Rate-1 at levels 1 to 4 and SPC at 2 to 4; a larger all-information node is split
    mask = np.zeros(128, dtype=np.uint8)
    mask[64:128] = 1
    nodes = [tuple(node) for node in simplified_nodes(128, mask, [])]
    assert nodes == [("rate0", 6, 0), ("rate1", 4, 64), ("rate1", 4, 80), ("rate1", 4, 96), ("rate1", 4, 112)]

    mask = np.zeros(64, dtype=np.uint8)
    mask[33:64] = 1
    nodes = [tuple(node) for node in simplified_nodes(64, mask, [])]
    assert nodes == [("rate0", 5, 0), ("spc", 4, 32), ("rate1", 4, 48)]

    # Leaves (frozen, information) make a repetition node, never an SPC node of level 1
    mask = np.zeros(32, dtype=np.uint8)
    mask[[17, 19]] = 1
    mask[20:24] = 1
    mask[25:32] = 1
    nodes = [tuple(node) for node in simplified_nodes(32, mask, [])]
    assert nodes == [("rate0", 4, 0), ("rep", 1, 16), ("rep", 1, 18), ("rate1", 2, 20), ("spc", 3, 24)]

    # An SPC pattern of 32 leaves is split into an SPC node and a rate-1 node
    mask = np.ones(64, dtype=np.uint8)
    mask[:32] = 0
    mask[32] = 0
    assert ("spc", 4, 32) in [tuple(node) for node in simplified_nodes(64, mask, [])]


def test_parity_check_leaf_blocks_rate1_and_spc():
    # Leaves 16 to 31 hold information except leaf 20, which would make (2, 20) an SPC node
    mask = np.zeros(32, dtype=np.uint8)
    mask[16:32] = 1
    mask[20] = 0
    nodes = [tuple(node) for node in simplified_nodes(32, mask, [])]
    assert nodes == [("rate0", 4, 0), ("rate1", 2, 16), ("spc", 2, 20), ("rate1", 3, 24)]

    # As a parity-check leaf it keeps (2, 20) and (1, 20) from being simplified
    nodes = [tuple(node) for node in simplified_nodes(32, mask, [20])]
    assert nodes == [("rate0", 4, 0), ("rate1", 2, 16), ("rate1", 1, 22), ("rate1", 3, 24)]

    # A parity-check leaf inside an all-information group keeps it from being rate-1
    mask[20] = 1
    mask[26] = 0
    nodes = [tuple(node) for node in simplified_nodes(32, mask, [26])]
    assert nodes == [("rate0", 4, 0), ("rate1", 3, 16), ("rate1", 1, 24), ("rate1", 2, 28)]


# Splits


NODE_SIZES = [("rate1", 2), ("rate1", 4), ("rate1", 8), ("rate1", 16), ("spc", 4), ("spc", 8), ("spc", 16)]


@pytest.mark.parametrize("kind,size", NODE_SIZES)
@pytest.mark.parametrize("L", [1, 2, 4, 8])
def test_splits_of_every_size(kind, size, L):
    rng = np.random.default_rng([seed_split_nodes, size, L, kind == "spc"])
    for _ in range(20):
        alpha = rng.integers(-31, 32, size)
        chan, mask, K = node_at_end(kind, alpha)
        result = decode(chan, 32, K, mask, [], 6, L, trace=True)
        splits = split_records(result, kind)
        order = ranking(alpha)
        hard = (alpha < 0).astype(int)
        parity = int(hard.sum()) & 1 if kind == "spc" else 0
        count = (min(L, size) - 1) if kind == "spc" else min(L - 1, size)

        # One record per split, or one step without candidates
        assert len(splits) == max(count, 1)
        if count == 0:
            assert splits[0].parents is None and splits[0].p1 is None
            assert splits[0].p0.tolist() == [parity * abs(alpha[order[0]])]
            assert splits[0].metrics.tolist() == [parity * abs(alpha[order[0]])]

        # Split k is on j_k (rate-1) or j_(k+1) (SPC) of the one entry slot
        for k in range(count):
            record = splits[k]
            assert record.split == k
            before = np.flatnonzero(record.parents >= 0)
            expected = order[k + 1] if kind == "spc" else order[k]
            assert set(record.position[record.position >= 0].tolist()) == {expected}
            assert record.live.sum() == min(L, 2 ** (k + 1))
            assert np.all(record.p0 <= record.p1) and np.all(record.p0 >= 0)
            assert len(before) == record.live.sum()

        # Survivors are distinct codewords, even for SPC, with metrics apart by their penalties
        commit = commit_record(result, kind)
        live = np.flatnonzero(commit.live)
        words = [tuple(commit.codeword[s]) for s in live]
        assert len(set(words)) == len(words) == min(L, 2 ** count)
        if kind == "spc":
            assert all(sum(word) % 2 == 0 for word in words)
        penalties = np.array([penalty(alpha, word) for word in words])
        metrics = commit.metrics[live]
        assert np.all(metrics - metrics.min() == penalties - penalties.min())

        # Rate-1 keeps the best words that flip only the S least reliable positions
        if kind == "rate1":
            family = [sum(abs(alpha[order[j]]) for j in subset)
                      for r in range(count + 1) for subset in combinations(range(count), r)]
            assert sorted(penalties.tolist()) == sorted(family)[:len(words)]

        # Enough splits reach every codeword of the node
        if kind == "spc" and count == size - 1 and L >= 2 ** count:
            assert len(words) == 2 ** (size - 1)


def test_spc_tied_fix_at_l2():
    # Node LLRs -127 -127 -127 +127: hard bits 1 1 1 0 with odd parity, every magnitude tied
    mask = np.zeros(32, dtype=np.uint8)
    mask[29:32] = 1
    chan = np.tile([-31, -31, -31, 31], 8)
    assert [tuple(node) for node in simplified_nodes(32, mask, [])][-1] == ("spc", 2, 28)
    result = decode(chan, 32, 3, mask, [], 6, 2, trace=True)
    (split,) = split_records(result, "spc")
    assert split.metrics.tolist() == [127, 127] and split.norm == 0

    # The fix on j_0 = 0 costs 127 either way and the flip on j_1 = 1 adds 0
    assert split.position.tolist() == [1, -1]
    assert split.p0.tolist() == [127, 0] and split.p1.tolist() == [127, 0]

    # The keep stays in slot 0 with d = 0, the flip moves to slot 1
    assert split.parents.tolist() == [0, 0] and split.bits.tolist() == [0, 1]
    commit = commit_record(result, "spc")
    assert commit.codeword.tolist() == [[0, 1, 1, 0], [1, 0, 1, 0]]
    assert commit.u.tolist() == [[0, 1, 1, 0], [0, 0, 1, 0]]
    assert commit.entry.tolist() == [0, 0]

    # At L = 1 the same node is one step with the fix penalty
    result = decode(chan, 32, 3, mask, [], 6, 1, trace=True)
    (step,) = split_records(result, "spc")
    assert step.p0.tolist() == [127] and step.metrics.tolist() == [127] and step.position.tolist() == [0]


def test_rate1_hand_worked_with_ties():
    # |alpha| = 5 3 3 5: rank 1, 2, 0, 3 (the lower position first on equal magnitude)
    alpha = [5, -3, 3, -5]
    chan, mask, K = node_at_end("rate1", alpha)
    result = decode(chan, 32, K, mask, [], 6, 4, trace=True)
    splits = split_records(result, "rate1")
    assert [s.position[s.position >= 0].tolist() for s in splits] == [[1], [2, 2], [0, 0, 0, 0]]
    assert splits[0].p1.tolist() == [3, 0, 0, 0]
    assert splits[1].p1.tolist() == [3, 3, 0, 0]

    # Split 1: (0, 0, 0) (3, 0, 1) (3, 1, 0) (6, 1, 1) keeps 0 and 3, 3 and 6
    assert splits[1].metrics.tolist() == [0, 3, 3, 6]
    assert splits[1].parents.tolist() == [0, 1, 0, 1] and splits[1].bits.tolist() == [0, 0, 1, 1]

    # Split 2 on position 0 costs 5: keys 0 3 3 5 6 8 8 11 keep slots 0, 1, 2 and the flip of slot 0
    assert splits[2].metrics.tolist() == [0, 3, 3, 5]
    assert splits[2].parents.tolist() == [0, 1, 2, 0] and splits[2].bits.tolist() == [0, 0, 0, 1]
    commit = commit_record(result, "rate1")
    hard = [0, 1, 0, 1]
    assert commit.codeword.tolist() == [hard, [0, 0, 0, 1], [0, 1, 1, 1], [1, 1, 0, 1]]
    assert commit.entry.tolist() == [0, 0, 0, 0]


def test_spc_flip_after_toggle():
    # SPC 4 with |alpha| 2 4 6 8 and even parity: split 0 flips j1 and j0 (+6), split 1 flips j2 and j0
    alpha = [2, 4, -6, -8]
    chan, mask, K = node_at_end("spc", alpha)
    result = decode(chan, 32, K, mask, [], 6, 4, trace=True)
    splits = split_records(result, "spc")
    assert splits[0].p0.tolist()[:1] == [0] and splits[0].p1.tolist()[:1] == [6]
    assert splits[0].metrics.tolist()[:2] == [0, 6]

    # Slot 1 has tau = 1, so its flip of j2 costs 6 - 2 = 4
    assert splits[1].p1.tolist()[:2] == [8, 4]
    assert splits[1].metrics.tolist() == [0, 6, 8, 10]

    # Split 2 on j3 costs 10, 6, 6 and 10: keys 0 6 8 then (10, 0, 1) before (10, 3, 0)
    assert splits[2].p1.tolist() == [10, 6, 6, 10]
    assert splits[2].metrics.tolist() == [0, 6, 8, 10]
    assert splits[2].parents.tolist() == [0, 1, 2, 0] and splits[2].bits.tolist() == [0, 0, 0, 1]
    commit = commit_record(result, "spc")
    assert commit.codeword.tolist() == [[0, 0, 1, 1], [1, 1, 1, 1], [1, 0, 0, 1], [1, 0, 1, 0]]


def test_rate1_with_one_live_path_at_l8():
    # The first decision of the code is a rate-1 node of four leaves: 1, 2, 4, 8 and 8 paths
    alpha = [7, -2, 9, 1]
    chan, mask, K = node_at_end("rate1", alpha)
    result = decode(chan, 32, K, mask, [], 6, 8, trace=True)
    splits = split_records(result, "rate1")
    assert [int(s.live.sum()) for s in splits] == [2, 4, 8, 8]
    assert splits[0].parents.tolist() == [0, 0, -1, -1, -1, -1, -1, -1]
    commit = commit_record(result, "rate1")
    assert sorted(penalty(alpha, commit.codeword[s]) for s in range(8)) == [0, 1, 2, 3, 7, 8, 9, 9]


# Commit and traceback


def test_commit_and_traceback_through_entry_slot():
    # A repetition node, then a rate-1 node whose splits move paths away from their entry slots
    mask = np.zeros(32, dtype=np.uint8)
    mask[15] = 1
    mask[28:32] = 1
    chan = np.zeros(32, dtype=np.int64)
    chan[:16] = [3, -1, 2, 1, -2, 1, 1, 1, 4, -2, 1, 1, -1, 2, 1, 1]
    chan[16:] = [1, -3, 2, 1, 0, 2, -1, 1, 2, -5, 1, 3, 6, -1, 2, -4]
    nodes = [tuple(node) for node in simplified_nodes(32, mask, [])]
    assert nodes == [("rep", 4, 0), ("rate0", 3, 16), ("rate0", 2, 24), ("rate1", 2, 28)]
    for L in (2, 4, 8):
        result = decode(chan, 32, 5, mask, [], 6, L, trace=True)
        rep = split_records(result, "rep")[0]
        commit = commit_record(result, "rate1")

        # u = beta G of every live slot
        for s in np.flatnonzero(commit.live):
            assert commit.u[s].tolist() == polar_transform(commit.codeword[s]).tolist()

        # Every slot descends from its entry slot, which holds the repetition bit of its path
        slot = result.slot
        assert result.bits[1:].tolist() == commit.u[slot].tolist()
        assert result.bits[0] == rep.bits[commit.entry[slot]]
        if L > 2:
            assert any(commit.entry[s] != s for s in np.flatnonzero(commit.live))


def test_commit_updates_crc_and_parity_as_leaves():
    # On a clean channel the node decode equals the leaf decode, CRC and parity-check leaves included
    rng = np.random.default_rng(seed_split_nodes + 1)
    kinds = set()
    for params, code in random_codes(40):
        block = attach_crc(rng.integers(0, 2, params.A).astype(np.uint8), params.crc_len)
        chan = np.where(polar_transform(place_bits(code, block)) == 0, 31, -31)
        for L in (1, 2, 8):
            result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, trace=True)
            kinds |= {record.kind for record in result.trace}
            assert result.crc_pass and np.array_equal(result.bits, block), (params.A, code.E, L)
    assert {"rate1", "spc", "rate1_commit", "spc_commit"} <= kinds


# Live paths


@pytest.mark.parametrize("L", [1, 2, 4, 8])
def test_live_paths_after_every_split(L):
    rng = np.random.default_rng([seed_split_nodes, 2, L])
    seen = set()
    for params, code in random_codes(25):
        chan = rng.integers(-31, 32, code.N)
        result = decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, trace=True)
        steps = 0
        for record in result.trace:
            if record.parents is not None:
                steps += 1
                seen.add(record.kind)
                assert record.live.sum() == min(L, 2 ** steps), (params.A, code.E, record.kind, record.leaf)
        assert result.live.sum() == min(L, 2 ** steps)
        assert len(result.bits) == params.K
    if L > 1:
        assert {"rate1", "spc", "info", "rep"} <= seen


def test_split_after_saturated_metric():
    # A rate-0 node of 256 leaves with LLRs -31 saturates the path, and the lag of M
    # leaves the first split of the next rate-1 node (LLRs 0) with m0 = m1 = 4,095
    chan = np.concatenate([np.full(256, -31), np.full(256, 31)]).astype(np.int64)
    mask = np.zeros(512, dtype=np.uint8)
    mask[256:] = 1
    result = decode(chan, 512, 256, mask, [], 11, 4, trace=True)
    rate0 = result.trace[0]
    assert (rate0.kind, rate0.p0.tolist()[:1], rate0.metrics.tolist()[:1]) == ("rate0", [7936], [PM_MAX])
    split = result.trace[1]
    assert (split.kind, split.level, split.first, split.split) == ("rate1", 4, 256, 0)
    assert split.metrics.tolist() == [PM_MAX, PM_MAX, 0, 0] and split.norm == PM_MAX
    assert split.parents.tolist() == [0, 0, -1, -1] and split.bits.tolist() == [0, 1, -1, -1]


# Rate-0 and repetition decodes computed before rate-1 and SPC nodes were
# added, on codes with neither: (n, L, Es/N0, bits as hex, pass, slot,
# metrics, M, steps, trace digest)
NODES_PINNED = [
    (5, 1, 2.0, "0x3ab", 1, 0, [0], 0, 14, "cca3fb9970d77be1"),
    (6, 2, 0.0, "0x78fa", 0, 0, [0, 28], 0, 28, "7900406bb2cb1623"),
    (7, 4, 1.0, "0x4c7b5adf4", 0, 0, [66, 73, 196, 183], 66, 62, "a291509926d695ca"),
    (8, 8, -1.0, "0x14957cbdc60a1ad78", 0, 4, [30, 14, 35, 100, 0, 44, 45, 37], 0, 127, "b8313f0a37df1129"),
    (9, 8, 1.0, "0x58185bed2f9c6e1162e5d38711a72661c8dd", 0, 4, [70, 81, 126, 91, 0, 19, 72, 94], 0, 278,
     "3785dc0539b7d0f6"),
    (10, 4, 0.0, "0x5ce447b71fe4296306ba0c8712dba32792240d3542c4f388e1ab93f0523823e596157bad7", 0, 3,
     [104, 155, 60, 0], 0, 531, "26394ba0f924daf1"),
    (10, 8, -2.0, "0x10767bc7c0b173a1058d5a2dc9cec7921d4e493ee908238ba0e1131c21a425525ee1", 0, 0,
     [0, 127, 63, 127, 92, 89, 96, 93], 0, 513, "f83c739b5adbcb17"),
    (8, 2, 3.0, "0x40a734ca41438fa22e", 0, 1, [35, 0], 0, 131, "ded8cd6aa4627b99"),
]


def sparse_code(rng, n):
    """Return a mask in which every leaf pair is (frozen, frozen), (frozen, info) or (info, frozen)."""
    pairs = rng.choice(3, 1 << (n - 1), p=[0.45, 0.35, 0.2])
    mask = np.zeros(1 << n, dtype=np.uint8)
    mask[1::2] = pairs == 1
    mask[0::2] = pairs == 2
    return mask


def pinned_nodes_decode(index, n, L, snr):
    rng = np.random.default_rng([99, index])
    mask = sparse_code(rng, n)
    N = 1 << n
    K = int(mask.sum())
    u = np.zeros(N, dtype=np.uint8)
    u[np.flatnonzero(mask)] = attach_crc(rng.integers(0, 2, K - 6).astype(np.uint8), 6)
    sigma = 10 ** (-snr / 20)
    received = 1.0 - 2.0 * polar_transform(u) + rng.normal(0, sigma, N)
    chan = np.clip(np.round(received * 2 / sigma ** 2 * 4), -31, 31).astype(np.int64)
    assert {node.kind for node in simplified_nodes(N, mask, [])} == {"rate0", "rep"}
    result = decode(chan, N, K, mask, [], 6, L, trace=True)
    bits = hex(int("".join(str(int(b)) for b in result.bits), 2))
    return (n, L, snr, bits, int(result.crc_pass), result.slot, [int(m) for m in result.metrics],
            int(result.norm), len(result.trace), trace_digest(result.trace))


@pytest.mark.parametrize("index", range(len(NODES_PINNED)))
def test_rate0_and_repetition_decodes_unchanged(index):
    pinned = NODES_PINNED[index]
    assert pinned_nodes_decode(index, *pinned[:3]) == pinned
