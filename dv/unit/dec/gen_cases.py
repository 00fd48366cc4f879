#!/usr/bin/env python3
"""Write decoder-core test cases with expected results from the reference model."""
import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ogcmodel import decoder, formats, search  # noqa: E402
from ogcmodel.construct import construct, uci_params  # noqa: E402
from ogcmodel.crc import attach_crc  # noqa: E402
from ogcmodel.crc import attach_crc_dci  # noqa: E402
from ogcmodel.encoder import encode_dci, place_bits, polar_transform  # noqa: E402
from ogcmodel.ratematch import rate_match, rate_recover  # noqa: E402

def make_case(rng, a, e, log2l, snr_db, scale=0, corrupt=False):
    """Encode a random UCI payload, send it over AWGN and recover the channel LLRs."""
    params = uci_params(a, e)
    code = construct(params.K, e, params.n_pc, True)
    payload = rng.integers(0, 2, a).astype(np.uint8)
    block = np.asarray(attach_crc(payload, params.crc_len), dtype=np.uint8)
    if corrupt:
        block[0] ^= 1
    codeword = polar_transform(place_bits(code, block))
    sent = rate_match(codeword, e, params.K, True)
    sigma = 10 ** (-snr_db / 20)
    received = 1.0 - 2.0 * sent + rng.normal(0, sigma, e)
    llrs = np.clip(np.round(received * 2 / sigma ** 2 * 4), -127, 127).astype(np.int64)
    chan = rate_recover(llrs, e, code.N, params.K, True, scale)
    return dict(a=a, e=e, code=code, chan=np.asarray(chan), log2l=log2l,
                crc_len=params.crc_len, k=params.K)


def crafted_case(a, e, log2l, chan):
    """Wrap channel LLRs written by hand, in mother-code order, as a case."""
    params = uci_params(a, e)
    code = construct(params.K, e, params.n_pc, True)
    chan = np.asarray(chan, dtype=np.int64)
    assert len(chan) == code.N and np.all(np.abs(chan) <= 31)
    return dict(a=a, e=e, code=code, chan=chan, log2l=log2l, crc_len=params.crc_len, k=params.K)


def saturation_case(log2l):
    """Drive one path of two into metric saturation over 480 frozen leaves.

    Only leaf 511 and the last 30 leaves carry information. Leaf 511 splits
    path A (bit 0, left codeword all zero) from path B (bit 1, all ones). With
    left-half LLR 31 s and right-half LLR b, the right half gives A the LLRs b +
    31 s and B the LLRs b - 31 s. A and b are chosen so that B sees the stored
    penalty pattern at the frozen node of leaves 512 to 767 and A sees no
    negative LLR there, so B saturates at 4,095 while A stays at 0.
    """
    here = os.path.dirname(os.path.abspath(__file__))
    with open(os.path.join(here, "..", "..", "tests", "cases", "dec_saturation_pattern.txt")) as f:
        pattern = [int(v) for v in f.read().split("\n") if v and not v.startswith("#")]
    n = 10
    size = 1 << n
    half = size // 2
    info = [half - 1] + list(range(size - 30, size))
    mask = np.zeros(size, dtype=np.uint8)
    mask[info] = 1
    target = list(pattern) + [62] * (half - len(pattern))
    chan = np.zeros(size, dtype=np.int64)
    for j, value in enumerate(target):
        sign = 1 if value >= 0 else -1
        chan[j] = -31 * sign if value != 0 else 31
        chan[half + j] = 31 * sign if value != 0 else 31
    code = SimpleNamespace(N=size, n=n, mask=mask, pc_pos=[])
    return dict(a=len(info) - 11, e=size, code=code, chan=chan, log2l=log2l, crc_len=11,
                k=len(info))


def run_model(case, leaf):
    code = case["code"]
    dl = case.get("dl")
    if dl is not None:
        leaf = dl["leaf"]
        dl = decoder.Downlink(case["a"], dl["rntis"], dl["full"])
    return decoder.decode(case["chan"], code.N, case["k"], code.mask, code.pc_pos, case["crc_len"],
                          1 << case["log2l"], trace=True, leaf=leaf, dl=dl)


def dl_case(rng, a, al, log2l, snr_db, rntis, sent, full=False, leaf=False):
    """Encode a random DCI for RNTI index sent (None: another RNTI) and recover its LLRs."""
    e = 108 * al
    k = a + 24
    code = construct(k, e, 0, False)
    payload = rng.integers(0, 2, a).astype(np.uint8)
    rnti = rntis[sent] if sent is not None else int(rng.integers(0, 1 << 16))
    sent_bits = encode_dci(payload, e, rnti)
    sigma = 10 ** (-snr_db / 20)
    received = 1.0 - 2.0 * sent_bits + rng.normal(0, sigma, e)
    llrs = np.clip(np.round(received * 2 / sigma ** 2 * 4), -127, 127).astype(np.int64)
    chan = rate_recover(llrs, e, code.N, k, False, 0)
    return dict(a=a, e=e, code=code, chan=np.asarray(chan), log2l=log2l, crc_len=24, k=k,
                dl=dict(rntis=list(rntis), full=full, leaf=leaf, sent=sent, payload=payload))


def node_code(n, nodes):
    """Return a code of N = 2^n whose walk meets exactly the given nodes.

    ``nodes`` lists (kind, level, first leaf). Every other leaf pair is
    (information, frozen), which no node rule takes, so the walk visits those
    leaves one by one. The walk's node list is checked against the request.
    """
    size = 1 << n
    mask = np.zeros(size, dtype=np.uint8)
    mask[0::2] = 1
    for kind, level, first in nodes:
        last = first + (1 << level)
        mask[first:last] = 1 if kind in ("rate1", "spc") else 0
        if kind == "rep":
            mask[last - 1] = 1
        if kind == "spc":
            mask[first] = 0
    walked = [tuple(node) for node in decoder.simplified_nodes(size, mask, [])]
    assert walked == sorted(nodes, key=lambda node: node[2]), walked
    return SimpleNamespace(N=size, n=n, mask=mask, pc_pos=[])


def noisy_case(rng, code, log2l, snr_db, crc_len=6):
    """Send a random block over AWGN on a code given by its mask."""
    k = int(code.mask.sum())
    u = np.zeros(code.N, dtype=np.uint8)
    u[np.flatnonzero(code.mask)] = attach_crc(rng.integers(0, 2, k - crc_len).astype(np.uint8), crc_len)
    sigma = 10 ** (-snr_db / 20)
    received = 1.0 - 2.0 * polar_transform(u) + rng.normal(0, sigma, code.N)
    chan = np.clip(np.round(received * 2 / sigma ** 2 * 4), -31, 31).astype(np.int64)
    return dict(a=k - crc_len, e=code.N, code=code, chan=chan, log2l=log2l, crc_len=crc_len, k=k)


STEP_KINDS = {"frozen": 0, "info": 1, "pc": 2, "rate0": 3, "rep": 4, "rate1": 5, "spc": 6, "commit": 7}
COMMITS = ("rate1_commit", "spc_commit")


def step_kind(record):
    return "commit" if record.kind in COMMITS else record.kind


def write_case(out, number, case, result, extra, leaf):
    name = os.path.join(out, "case_%d" % number)
    code = case["code"]
    pc = formats.pc_field(code.pc_pos)
    counts = [sum(step_kind(record) == kind for record in result.trace) for kind in STEP_KINDS]
    cfg = [code.n, case["log2l"], case["k"], int(case["crc_len"] == 11), len(code.pc_pos),
           pc & 1023, (pc >> 10) & 1023, (pc >> 20) & 1023, int(result.crc_pass), 1,
           extra.get("max_cycles", 0), extra.get("abort_at", 0), int(leaf), len(result.trace)] + counts[:5]
    cfg.append(0 if leaf else extra.get("abort_after_verdict", 0))
    cfg += counts[5:]

    # Downlink fields: mode, FULL, s0(A), RNTIs, start mask and the expected verdict
    dl = case.get("dl")
    if dl is not None:
        rntis = dl["rntis"] + [0] * (4 - len(dl["rntis"]))
        verdict = int(result.dl_hit) | (result.dl_rnti or 0) << 1 | int(result.dl_early) << 3
        verdict |= (result.dl_metric or 0) << 4
        cfg += [1, int(dl["full"]), search.syn0(case["a"]), rntis[0] | rntis[1] << 16,
                rntis[2] | rntis[3] << 16, (1 << len(dl["rntis"])) - 1, verdict]
    else:
        cfg += [0] * 7
    with open(name + ".cfg", "w") as f:
        f.write("".join("%x\n" % v for v in cfg))
    rows = formats.chan_rows(case["chan"])
    with open(name + ".chan", "w") as f:
        f.write("".join("%048x\n" % (rows[r] if r < len(rows) else 0) for r in range(32)))
    words = formats.mask_words(code.mask)
    with open(name + ".mask", "w") as f:
        f.write("".join("%08x\n" % (words[w] if w < len(words) else 0) for w in range(32)))
    bits = result.bits if result.bits is not None else np.zeros(case["k"], dtype=np.uint8)
    with open(name + ".bits", "w") as f:
        f.write("".join("%x\n" % int(b) for b in bits))

    # Traceback index of every information leaf: the leaf itself, or v - (164 - K) downlink
    order = np.arange(case["k"])
    if dl is not None:
        order = search.info_values(case["k"]) - (len(search.PATTERN) - case["k"])
    with open(name + ".order", "w") as f:
        f.write("".join("%x\n" % int(i) for i in order))

    # Syndrome and RNTI mask of every slot after every step, 28 bits a slot
    with open(name + ".syn", "w") as f:
        for record in result.trace:
            word = 0
            if record.syn is not None:
                for slot in range(len(record.syn)):
                    word |= (int(record.syn[slot]) | int(record.rmask[slot]) << 24) << (28 * slot)
            f.write("%056x\n" % word)
    with open(name + ".pm", "w") as f:
        for record in result.trace:
            word = 0
            for slot, metric in enumerate(record.metrics):
                word |= int(metric) << (12 * slot)
            f.write("%024x\n" % word)
    with open(name + ".live", "w") as f:
        for record in result.trace:
            f.write("%02x\n" % sum(1 << s for s, v in enumerate(record.live) if v))

    # Kind, level and last leaf of every step, and the penalties of every node
    with open(name + ".step", "w") as f:
        for record in result.trace:
            f.write("%05x\n" % (STEP_KINDS[step_kind(record)] << 14 | record.level << 10 | record.leaf))
    with open(name + ".pen", "w") as f:
        for record in result.trace:
            word = 0
            if record.p0 is not None:
                for slot in range(len(record.p0)):
                    flip = 0 if record.p1 is None else int(record.p1[slot])
                    word |= int(record.p0[slot]) << (16 * slot) | flip << (16 * (8 + slot))
            f.write("%064x\n" % word)

    # Codeword beta and entry slot of every slot at a commit, zero at other steps
    with open(name + ".code", "w") as f:
        for record in result.trace:
            word = 0
            if record.kind in COMMITS:
                for slot in range(len(record.live)):
                    beta = sum(int(bit) << j for j, bit in enumerate(record.codeword[slot]))
                    word |= beta << (16 * slot) | max(int(record.entry[slot]), 0) << (128 + 3 * slot)
            f.write("%038x\n" % word)


def find_case(rng, want, tries, leaf=True, **kwargs):
    """Draw cases until the model result satisfies want."""
    for _ in range(tries):
        case = make_case(rng, **kwargs)
        result = run_model(case, leaf)
        if want(result):
            return case, result
    raise RuntimeError("no case found for %r" % (kwargs,))


def peak_metric(result):
    return max(int(m) for r in result.trace for m, v in zip(r.metrics, r.live) if v)


def suite(rng, max_l):
    lists = [0, 1, 2, 3] if max_l == 8 else [0, 1, 2]
    cases = []

    # Every list size at every code length, at an SNR that mostly passes
    for a, e in ((14, 32), (20, 60), (40, 120), (80, 250), (160, 500), (300, 1000)):
        for log2l in lists:
            cases.append((make_case(rng, a, e, log2l, 1.0 + rng.uniform(0, 2)), {}))

    # Parity-check payloads of 12 to 19 bits
    for a in range(12, 20):
        e = [30, 60, 120, 250][a % 4]
        cases.append((make_case(rng, a, e, lists[a % len(lists)], 0.5 + rng.uniform(0, 2)), {}))

    # Several CRC-passing paths at the end, and none
    top = lists[-1]
    case, result = find_case(rng, lambda r: int(r.crc_ok.sum()) >= 2, 4000, a=12, e=40, log2l=top,
                             snr_db=-6.0)
    cases.append((case, {}))
    case, result = find_case(rng, lambda r: int(r.crc_ok.sum()) >= 2,
                             4000, a=13, e=32, log2l=top, snr_db=-8.0)
    cases.append((case, {}))
    cases.append((make_case(rng, 100, 400, top, 2.0, corrupt=True), {}))
    cases.append((make_case(rng, 60, 200, top, -4.0), {}))

    # Zero channel LLRs: every leaf LLR is 0, so all 2L candidate metrics are equal at every
    # information leaf and the tie-break alone picks the survivors
    for a, e in ((12, 32), (40, 120), (89, 1024)):
        code_n = construct(uci_params(a, e).K, e, uci_params(a, e).n_pc, True).N
        cases.append((crafted_case(a, e, top, np.zeros(code_n)), {}))

    # Metric saturation at 4,095 and ties between saturated candidates
    for log2l in lists[1:]:
        cases.append((saturation_case(log2l), {}))

    # Long frozen prefix at low SNR
    for log2l in (0, top):
        cases.append((make_case(rng, 89, 1024, log2l, -7.0), {}))

    # Random payload sizes, lengths, list sizes and noise
    drawn = 0
    while drawn < 24:
        a = int(rng.integers(12, 400))
        e = int(rng.integers(a + 24, min(a * 6, 1400) + 25))
        if uci_params(a, e).segmented:
            continue
        try:
            case = make_case(rng, a, e, int(rng.choice(lists)), float(rng.uniform(-2.0, 4.0)))
        except ValueError:
            continue
        cases.append((case, {}))
        drawn += 1

    # Shortening makes the last leaf frozen
    cases.append((make_case(rng, 200, 400, top, 3.0), {}))

    # Abort in the tree walk and in the traceback, then decode the same codeword
    cases.append((make_case(rng, 150, 500, top, 2.0), {"abort_at": 700}))
    # Nodes shorten the walk by an amount the model does not predict, so without LEAF the
    # second abort counts from the verdict
    cases.append((make_case(rng, 150, 500, top, 2.0), {"abort_at": 1800, "abort_after_verdict": 60}))

    # Latency of N = 1024, K = 512, L = 8
    if max_l == 8:
        cases.append((make_case(rng, 501, 1024, 3, 3.0), {"max_cycles": 4600}))
    return cases


def dl_suite(rng, max_l):
    """Search entries: CRC bits inside nodes, sibling nodes, early stops and every RNTI."""
    lists = [0, 1, 2, 3] if max_l == 8 else [0, 1, 2]
    top = lists[-1]
    rntis = [0x4a3f, 0xffff, 0x0001, 0xc35a]
    cases = []

    def find(want, tries, **kwargs):
        for _ in range(tries):
            case = dl_case(rng, **kwargs)
            result = run_model(case, False)
            if want(case, result):
                return case
        raise RuntimeError("no search case found for %r" % (kwargs,))

    def checked_in(kind):
        return lambda case, result: any(r.kind == kind and r.check for r in result.trace)

    # CRC bits inside rate-1, SPC and repetition nodes, at the largest L, on the first sizes
    # whose codes place one there
    for kind in ("rate1_commit", "spc_commit", "rep"):
        for a, al in ((a, al) for al in (1, 2, 4) for a in range(12, 141, 3) if a + 32 <= 108 * al):
            case = dl_case(rng, a, al, top, 4.0, rntis[:2], 1)
            result = run_model(case, False)
            if checked_in(kind)(case, result) and result.dl_hit:
                cases.append((case, {}))
                break
        else:
            raise RuntimeError("no code places a CRC bit in a %s node" % kind)

    # Sibling rate-1 and SPC nodes at N = 512 (A = 140, AL 8), hits with and without FULL
    def sibling_checks(case, result):
        commits = [r for r in result.trace if r.kind in COMMITS and r.check]
        return any(b.first == a.leaf + 1 for a, b in zip(commits, commits[1:]))

    for full in (False, True):
        for _ in range(2):
            case = find(lambda case, result: result.dl_hit and sibling_checks(case, result), 20, a=140, al=8,
                        log2l=top, snr_db=1.0 + rng.uniform(0, 2), rntis=rntis, sent=int(rng.integers(0, 4)),
                        full=full)
            cases.append((case, {}))

    # A hit on every RNTI index, LEAF and nodes, at every L
    for sent in range(4):
        for leaf in (False, True):
            log2l = lists[(sent + int(leaf)) % len(lists)]
            a = int(rng.integers(12, 141))
            al = int(rng.choice([al for al in (1, 2, 4, 8) if 108 * al >= a + 24 + 8]))
            cases.append((dl_case(rng, a, al, log2l, 4.0, rntis, sent, leaf=leaf), {}))

    # Early stops in a leaf (LEAF) and at a node commit, and the same entries with FULL
    stop_leaf = find(lambda case, result: result.dl_early, 50, a=40, al=2, log2l=top, snr_db=0.0,
                     rntis=rntis[:1], sent=None, leaf=True)
    cases.append((stop_leaf, {}))
    for a, al, log2l in ((a, al, log2l) for log2l in (1, 0) for al in (1, 2) for a in range(12, 141, 4)
                         if a + 32 <= 108 * al):
        stop_commit = dl_case(rng, a, al, log2l, -2.0, rntis[:1], None)
        result = run_model(stop_commit, False)
        if result.dl_early and result.trace[-1].kind in COMMITS:
            break
    else:
        raise RuntimeError("no search entry stops at a node commit")
    cases.append((stop_commit, {}))
    for case in (stop_leaf, stop_commit):
        again = dict(case, dl=dict(case["dl"], full=True))
        cases.append((again, {}))

    # Noise-only and other-RNTI entries at every L, both modes
    for log2l in lists:
        for leaf in (False, True):
            a = int(rng.integers(12, 141))
            al = int(rng.choice([al for al in (2, 4, 8) if 108 * al >= a + 24 + 8]))
            cases.append((dl_case(rng, a, al, log2l, float(rng.uniform(-3.0, 1.0)), rntis[:1 + log2l], None,
                                  leaf=leaf), {}))

    # Codes of N = 256 whose commits take values faster than a walk with gaps finds them
    # (A = 93 and 94, AL 2), and a sweep of sizes at AL 2
    for a in (93, 94):
        for log2l in lists:
            cases.append((dl_case(rng, a, 2, log2l, 4.0, rntis[:3], 2), {}))
    for a in range(12, 141, 16):
        cases.append((dl_case(rng, a, 2, top, 3.0, rntis[:2], 0), {}))

    # Random sizes, levels, list sizes and noise
    for _ in range(12):
        a = int(rng.integers(12, 141))
        al = int(rng.choice([al for al in (1, 2, 4, 8) if 108 * al >= a + 24 + 8]))
        count = int(rng.integers(1, 5))
        sent = int(rng.integers(0, count)) if rng.uniform() < 0.7 else None
        cases.append((dl_case(rng, a, al, int(rng.choice(lists)), float(rng.uniform(-1.0, 4.0)), rntis[:count],
                              sent, full=bool(rng.uniform() < 0.3), leaf=bool(rng.uniform() < 0.4)), {}))
    return cases


# Nodes of the level codes: every kind at every level 1 to 9 over the three, and
# each node at level 5 to 9 a left child, so that a g reads its partial sums
LEVEL_CODES = [
    (10, [("rate0", 9, 0), ("rep", 8, 512), ("rate0", 7, 768), ("rep", 6, 896), ("rate0", 5, 960),
          ("rep", 3, 992)]),
    (10, [("rep", 9, 0), ("rate0", 8, 512), ("rep", 7, 768), ("rate0", 6, 896), ("rep", 5, 960),
          ("rate0", 4, 992)]),
    (7, [("rate0", 1, 0), ("rep", 1, 4), ("rate0", 2, 8), ("rep", 2, 16), ("rate0", 3, 24), ("rep", 3, 32),
         ("rep", 4, 64), ("rate0", 1, 98), ("rep", 2, 108)]),
]


def wide_case(log2l, head, last_info):
    """Give the node of leaves 0 to 511 the LLRs ``head`` (right half +31) before 512 leaves walked one by one."""
    mask = np.zeros(1024, dtype=np.uint8)
    mask[511] = last_info
    mask[512::2] = 1
    chan = np.concatenate([head, np.full(512, 31)]).astype(np.int64)
    code = SimpleNamespace(N=1024, n=10, mask=mask, pc_pos=[])
    k = int(mask.sum())
    return dict(a=k - 11, e=1024, code=code, chan=chan, log2l=log2l, crc_len=11, k=k)


def sparse_code(rng, n):
    """Return a code whose leaf pairs are (frozen, frozen), (frozen, info) or (info, frozen).

    Such a code has rate-0 and repetition nodes and no rate-1 or SPC node.
    """
    while True:
        pairs = rng.choice(3, 1 << (n - 1), p=[0.45, 0.35, 0.2])
        mask = np.zeros(1 << n, dtype=np.uint8)
        mask[1::2] = pairs == 1
        mask[0::2] = pairs == 2
        if mask.sum() >= 8:
            return SimpleNamespace(N=1 << n, n=n, mask=mask, pc_pos=[])


def node_suite(rng, max_l):
    """Rate-0 and repetition nodes on codes without rate-1 or SPC nodes."""
    lists = [0, 1, 2, 3] if max_l == 8 else [0, 1, 2]
    top = lists[-1]
    cases = []

    # Both node kinds at every level and list size
    for n, nodes in LEVEL_CODES:
        code = node_code(n, nodes)
        for log2l in lists:
            cases.append((noisy_case(rng, code, log2l, 1.0 + rng.uniform(0, 2)), {}))

    # Codes of every length with both kinds, at every list size
    for n in range(5, 11):
        for log2l in lists:
            cases.append((noisy_case(rng, sparse_code(rng, n), log2l, rng.uniform(-1, 3)), {}))

    # Repetition nodes with P0 = P1 > 0 on small LLRs
    for _ in range(400):
        case = noisy_case(rng, sparse_code(rng, 7), top, -12.0)
        if tie_steps(run_model(case, False), positive=True) > 0:
            cases.append((case, {}))
            break
    else:
        raise RuntimeError("no repetition node with P0 = P1 > 0 found")

    # Zero channel LLRs: every repetition node after the list fills has all 2L candidates equal
    code = sparse_code(rng, 8)
    cases.append((dict(a=int(code.mask.sum()) - 6, e=code.N, code=code, chan=np.zeros(code.N, dtype=np.int64),
                       log2l=top, crc_len=6, k=int(code.mask.sum())), {}))

    # Level-9 node with P0 = 6200 and P1 = 5270: both metrics saturate and tie
    head = np.zeros(512, dtype=np.int64)
    head[:200] = -31
    head[200:370] = 31
    for log2l in (1, top):
        cases.append((wide_case(log2l, head, 1), {}))

    # Penalties above 4,095 on a repetition and a rate-0 node
    cases.append((wide_case(1, np.full(512, -31), 1), {}))
    cases.append((wide_case(top, np.full(512, -31), 0), {}))

    # Low SNR on long codes: rate-0 penalties drive metrics up
    for log2l in (0, 1, top):
        cases.append((noisy_case(rng, sparse_code(rng, 10), log2l, -9.0), {}))
    return cases


# Rate-1 and SPC nodes at every level they take, as left and right children
SPLIT_CODES = [
    (7, [("rate1", 1, 0), ("spc", 2, 4), ("rate1", 2, 8), ("spc", 3, 16), ("rate1", 3, 32), ("spc", 4, 48),
         ("rate1", 4, 64), ("rate1", 1, 82), ("spc", 2, 84), ("rate1", 2, 92), ("rate1", 3, 104),
         ("spc", 3, 120)]),
    (6, [("spc", 4, 0), ("rate1", 1, 16), ("rate0", 1, 18), ("rate1", 2, 20), ("rep", 2, 24), ("spc", 2, 28),
         ("rate1", 4, 32), ("rate1", 3, 48), ("spc", 3, 56)]),
    (8, [("rate0", 6, 0), ("spc", 4, 64), ("rate1", 4, 80), ("rep", 4, 96), ("rate1", 4, 112), ("spc", 4, 128),
         ("spc", 4, 160), ("rate1", 4, 176), ("rate1", 4, 192), ("spc", 4, 208), ("rate1", 4, 224),
         ("spc", 4, 240)]),
]


def node_at_end(kind, alpha, log2l):
    """Place a node with LLRs ``alpha`` (|alpha| <= 31) on the last leaves of 32, after frozen leaves with LLR 0."""
    size = len(alpha)
    mask = np.zeros(32, dtype=np.uint8)
    mask[32 - size:] = 1
    if kind == "spc":
        mask[32 - size] = 0
    chan = np.concatenate([np.zeros(32 - size), alpha]).astype(np.int64)
    code = SimpleNamespace(N=32, n=5, mask=mask, pc_pos=[])
    k = int(mask.sum())
    return dict(a=k - 6, e=32, code=code, chan=chan, log2l=log2l, crc_len=6, k=k)


def split_suite(rng, max_l):
    """Rate-1 and SPC nodes: every level and list size, hand-made splits, parity-check codes."""
    lists = [0, 1, 2, 3] if max_l == 8 else [0, 1, 2]
    top = lists[-1]
    cases = []

    # Every level of both kinds at every list size, on noisy channels
    for n, nodes in SPLIT_CODES:
        code = node_code(n, nodes)
        for log2l in lists:
            for snr in (1.0 + rng.uniform(0, 2), -2.0 + rng.uniform(0, 2)):
                cases.append((noisy_case(rng, code, log2l, snr), {}))

    # Node LLRs -127 -127 -127 +127 at L = 2 and 1: odd parity, every magnitude tied
    mask = np.zeros(32, dtype=np.uint8)
    mask[29:32] = 1
    code = SimpleNamespace(N=32, n=5, mask=mask, pc_pos=[])
    for log2l in (0, 1):
        cases.append((dict(a=0, e=32, code=code, chan=np.tile([-31, -31, -31, 31], 8), log2l=log2l, crc_len=6,
                           k=3), {}))

    # Hand-made splits: ties in magnitude, a flip after the toggle, one live path at the largest L
    for log2l in lists:
        cases.append((node_at_end("rate1", [5, -3, 3, -5], log2l), {}))
        cases.append((node_at_end("spc", [2, 4, -6, -8], log2l), {}))
        cases.append((node_at_end("rate1", [7, -2, 9, 1, 0, 0, -4, 3, 31, -31, 2, -2, 6, 6, -6, 1], log2l), {}))
        cases.append((node_at_end("spc", [0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0], log2l), {}))

    # A rate-0 node saturates the path before a rate-1 node splits with m0 = m1 = 4,095
    mask = np.zeros(512, dtype=np.uint8)
    mask[256:] = 1
    code = SimpleNamespace(N=512, n=9, mask=mask, pc_pos=[])
    cases.append((dict(a=245, e=512, code=code, chan=np.concatenate([np.full(256, -31), np.full(256, 31)]),
                       log2l=top, crc_len=11, k=256), {}))

    # Parity-check codes: nodes that hold a parity-check leaf are walked
    for a, e in ((16, 100), (12, 30), (19, 250), (14, 60), (17, 140)):
        for log2l in (lists if (a, e) == (16, 100) else [top]):
            cases.append((make_case(rng, a, e, log2l, 1.0 + rng.uniform(0, 2)), {}))

    # Low SNR at the largest L, so that full lists split onto cloned slots
    for a, e in ((40, 120), (200, 512), (501, 1024)):
        cases.append((make_case(rng, a, e, top, -1.0), {}))
    return cases


def tie_steps(result, positive=False):
    """Count repetition nodes at which a live path has P0 = P1 (above 0 when asked)."""
    count = 0
    for record in result.trace:
        if record.kind == "rep":
            live = before_live(result, record)
            tied = (record.p0 == record.p1) & ((record.p0 > 0) if positive else True)
            count += int(np.any(tied[live]))
    return count


def before_live(result, record):
    """Return the live mask before a step."""
    index = result.trace.index(record)
    if index == 0:
        live = np.zeros(len(record.live), dtype=bool)
        live[0] = True
        return live
    return result.trace[index - 1].live


NODE_KINDS = {"rate0": 0, "rep": 1, "rate1_commit": 2, "spc_commit": 3}
POINTS = 4 * 10 * 4 * 2


def node_points(result, log2l):
    """Return the cover points of the nodes of one decode: (kind, level, L, left child)."""
    points = set()
    for record in result.trace:
        if record.kind in NODE_KINDS:
            left = (record.first >> record.level) & 1 == 0
            points.add((NODE_KINDS[record.kind], record.level, log2l, int(left)))
    return points


def point_index(point):
    kind, level, log2l, left = point
    return ((kind * 10 + level) * 4 + log2l) * 2 + left


def special_points(result):
    """Return the corner cases that one node-mode decode shows, by name."""
    seen = set()
    norm = 0
    metrics = np.zeros(len(result.trace[0].live), dtype=np.int64)
    live = before_live(result, result.trace[0])
    for record in result.trace:
        if record.kind in ("rate0", "rep"):
            big = np.maximum(record.p0, record.p1)[live]
            if np.any(big > decoder.PM_MAX):
                seen.add("penalty_above_4095_" + record.kind)
        if record.kind == "rep":
            base = metrics - norm
            m0 = np.minimum(base + record.p0, decoder.PM_MAX)[live]
            m1 = np.minimum(base + record.p1, decoder.PM_MAX)[live]
            if np.any(record.p0[live] == record.p1[live]):
                seen.add("rep_tie")
            if np.any((m0 == decoder.PM_MAX) & (m1 == decoder.PM_MAX)):
                seen.add("rep_both_saturated")
            if live.sum() > 1 and np.all(m0 == m0[0]) and np.all(m1 == m0[0]):
                seen.add("rep_all_candidates_equal")
        if record.kind == "rate0" and np.any(record.metrics[record.live] == decoder.PM_MAX):
            seen.add("rate0_saturates_metric")

        # A split of a full list whose flip survivors move into other slots
        if record.kind in ("rate1", "spc") and record.parents is not None:
            slots = np.flatnonzero(record.live)
            if live.sum() == len(live) and np.any(record.parents[slots] != slots):
                seen.add("split_clone_full_L%d" % len(live))
            if record.kind == "spc" and record.split == 0 and np.any((record.p0 == record.p1) & (record.p0 > 0)):
                seen.add("spc_keep_equals_flip")
        if record.kind not in decoder.COMMIT_NAMES.values():
            norm = record.norm
            metrics = record.metrics
            live = record.live
    return seen


SPECIALS = ["penalty_above_4095_rate0", "penalty_above_4095_rep", "rep_tie", "rep_both_saturated",
            "rep_all_candidates_equal", "rate0_saturates_metric"]

# Corner cases that the testbench counts from the RTL, in the bit order of require.hex
TB_COUNTERS = ["rep_tie", "penalty_above_4095_rate0", "penalty_above_4095_rep", "rep_all_candidates_equal",
               "rate0_saturates_metric", "split_clone_full"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--max-l", type=int, default=8)
    parser.add_argument("--mode", choices=["leaf", "nodes", "split", "dl"], default="leaf",
                        help="leaf: every core case with LEAF set; nodes: rate-0 and repetition nodes on codes "
                             "without rate-1 or SPC nodes; split: every core case without LEAF and the rate-1 "
                             "and SPC cases; dl: search entries, each with its own LEAF")
    parser.add_argument("--seed", default="dec_core_cases")
    parser.add_argument("--node-seed", default="dec_node_cases")
    parser.add_argument("--split-seed", default="dec_split_cases")
    parser.add_argument("--dl-seed", default="dec_search_cases")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    leaf = args.mode == "leaf"
    lists = [0, 1, 2, 3] if args.max_l == 8 else [0, 1, 2]

    def named_rng(name):
        return np.random.default_rng(int.from_bytes(name.encode(), "little") % (2 ** 32))

    if args.mode == "nodes":
        cases = node_suite(named_rng(args.node_seed), args.max_l)
    elif args.mode == "dl":
        cases = dl_suite(named_rng(args.dl_seed), args.max_l)
    else:
        cases = suite(named_rng(args.seed), args.max_l)
        if args.mode == "split":
            cases += split_suite(named_rng(args.split_seed), args.max_l)

    # Write each case with the model's results in the chosen mode
    points = set()
    specials = set()
    for number, (case, extra) in enumerate(cases):
        case_leaf = case["dl"]["leaf"] if "dl" in case else leaf
        result = run_model(case, case_leaf)
        write_case(args.out, number, case, result, extra, case_leaf)
        points |= node_points(result, case["log2l"])
        if not case_leaf:
            specials |= special_points(result)
        kinds = " ".join("%s %d" % (kind, sum(step_kind(r) == kind for r in result.trace)) for kind in STEP_KINDS)
        search_note = ""
        if "dl" in case:
            search_note = ", search %s%s: hit %d rnti %s early %d stop leaf %d" % (
                "leaf" if case_leaf else "nodes", " full" if case["dl"]["full"] else "", int(result.dl_hit),
                result.dl_rnti, int(result.dl_early), result.dl_stop_leaf)
        print("case %d: A %d E %d N %d K %d L %d %s: pass %d, %d slots pass, peak metric %d, %s%s" % (
            number, case["a"], case["e"], case["code"].N, case["k"], 1 << case["log2l"],
            args.mode, int(result.crc_pass), int(result.crc_ok.sum()), peak_metric(result), kinds, search_note),
            flush=True)

    # Require the node cover points of the suite before handing them to the testbench
    required = set()
    missing = set()
    if args.mode == "nodes":
        wanted = {(kind, level, log2l) for kind in (0, 1) for level in range(1, 10) for log2l in lists}
        missing = wanted - {point[:3] for point in points}
        missing |= {(kind, level, "left") for kind in (0, 1) for level in range(5, 10)
                    if not any(p[0] == kind and p[1] == level and p[3] for p in points)}
        required = set(SPECIALS)
    elif args.mode == "split":
        wanted = {(2, level, log2l) for level in range(1, 5) for log2l in lists}
        wanted |= {(3, level, log2l) for level in range(2, 5) for log2l in lists}
        missing = wanted - {point[:3] for point in points}
        missing |= {(kind, level, side) for kind, level, _ in wanted for side in (0, 1)
                    if not any(p[0] == kind and p[1] == level and p[3] == side for p in points)}
        required = {"split_clone_full_L%d" % args.max_l, "spc_keep_equals_flip"}
    if not leaf:
        missing |= required - specials
        if missing:
            raise SystemExit("node cases miss cover points: %s" % sorted(missing, key=str))
        print("node cover points: %d, corner cases: %s" % (len(points), " ".join(sorted(specials))))
    counters = {name for name in TB_COUNTERS if any(seen.startswith(name) for seen in required & specials)}
    with open(os.path.join(args.out, "require.hex"), "w") as f:
        f.write("%x\n" % sum(1 << bit for bit, name in enumerate(TB_COUNTERS) if name in counters))
    with open(os.path.join(args.out, "points.hex"), "w") as f:
        f.write("".join("%x\n" % int(i in {point_index(p) for p in points}) for i in range(POINTS)))
    with open(os.path.join(args.out, "count.hex"), "w") as f:
        f.write("%x\n" % len(cases))


if __name__ == "__main__":
    main()
