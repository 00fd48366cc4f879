#!/usr/bin/env python3
"""Write decoder-core test cases with expected results from the reference model."""
import argparse
import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ogcmodel import decoder, formats  # noqa: E402
from ogcmodel.construct import construct, uci_params  # noqa: E402
from ogcmodel.crc import attach_crc  # noqa: E402
from ogcmodel.encoder import place_bits, polar_transform  # noqa: E402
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


def run_model(case):
    code = case["code"]
    return decoder.decode(case["chan"], code.N, case["k"], code.mask, code.pc_pos, case["crc_len"],
                          1 << case["log2l"], trace=True)


def write_case(out, number, case, result, extra):
    name = os.path.join(out, "case_%d" % number)
    code = case["code"]
    pc = formats.pc_field(code.pc_pos)
    cfg = [code.n, case["log2l"], case["k"], int(case["crc_len"] == 11), len(code.pc_pos),
           pc & 1023, (pc >> 10) & 1023, (pc >> 20) & 1023, int(result.crc_pass), 1,
           extra.get("max_cycles", 0), extra.get("abort_at", 0)]
    with open(name + ".cfg", "w") as f:
        f.write("".join("%x\n" % v for v in cfg))
    rows = formats.chan_rows(case["chan"])
    with open(name + ".chan", "w") as f:
        f.write("".join("%048x\n" % (rows[r] if r < len(rows) else 0) for r in range(32)))
    words = formats.mask_words(code.mask)
    with open(name + ".mask", "w") as f:
        f.write("".join("%08x\n" % (words[w] if w < len(words) else 0) for w in range(32)))
    with open(name + ".bits", "w") as f:
        f.write("".join("%x\n" % int(b) for b in result.bits))
    with open(name + ".pm", "w") as f:
        for record in result.trace:
            word = 0
            for slot, metric in enumerate(record.metrics):
                word |= int(metric) << (12 * slot)
            f.write("%024x\n" % word)
    with open(name + ".live", "w") as f:
        for record in result.trace:
            f.write("%02x\n" % sum(1 << s for s, v in enumerate(record.live) if v))


def find_case(rng, want, tries, **kwargs):
    """Draw cases until the model result satisfies want."""
    for _ in range(tries):
        case = make_case(rng, **kwargs)
        result = run_model(case)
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
    cases.append((make_case(rng, 150, 500, top, 2.0), {"abort_at": 1800}))

    # Latency of N = 1024, K = 512, L = 8
    if max_l == 8:
        cases.append((make_case(rng, 501, 1024, 3, 3.0), {"max_cycles": 4600}))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--max-l", type=int, default=8)
    parser.add_argument("--seed", default="dec_core_cases")
    args = parser.parse_args()
    seed = int.from_bytes(args.seed.encode(), "little") % (2 ** 32)
    rng = np.random.default_rng(seed)
    os.makedirs(args.out, exist_ok=True)
    cases = suite(rng, args.max_l)
    for number, (case, extra) in enumerate(cases):
        result = run_model(case)
        write_case(args.out, number, case, result, extra)
        print("case %d: A %d E %d N %d K %d L %d: pass %d, %d slots pass, peak metric %d" % (
            number, case["a"], case["e"], case["code"].N, case["k"], 1 << case["log2l"],
            int(result.crc_pass), int(result.crc_ok.sum()), peak_metric(result)), flush=True)
    with open(os.path.join(args.out, "count.hex"), "w") as f:
        f.write("%x\n" % len(cases))


if __name__ == "__main__":
    main()
