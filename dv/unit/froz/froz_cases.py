#!/usr/bin/env python3
"""Write code-construction test cases and their expected results.

Expected values come from the reference model (ogcmodel.construct). Cases
that py3gpp's own construction covers (repetition without parity-check bits)
are also checked against py3gpp here. A second file holds the same requests
for a build without the encoder, where every request builds a decode.
Usage: froz_cases.py OUT_DIR
"""

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from ogcmodel import construct as cc  # noqa: E402
from py3gpp.helper import generate_5g_ranking  # noqa: E402

WORDS_PER_CASE = 9 + 32
SEED = "froz-cases"


def add(cases, K, E, n_pc, decode):
    if K < 1 or E < K + n_pc or E > 8192 or K > 1023:
        return
    try:
        code = cc.construct(K, E, n_pc, decode)
    except ValueError:
        return
    cases.append((K, E, n_pc, int(decode), code))


def directed(cases):
    # N from 32 to 1,024 across every mode, decode and encode
    for n in range(5, 11):
        N = 1 << n
        for K in sorted({12, 20, N // 8, N // 4, N // 2, (3 * N) // 4}):
            for E in sorted({K + 3, (16 * K + 6) // 7, (16 * K) // 7, N // 2, (3 * N) // 4,
                             (3 * N) // 4 - 1, N - 1, N, N + 1, 2 * N, (9 * N) // 8, (9 * N) // 8 + 1}):
                add(cases, K, E, 0, True)
                add(cases, K, E, 3, True)
                add(cases, K, E, 0, False)

    # Switch between puncturing and shortening at 16 K = 7 E
    for K in (21, 35, 56, 77, 98, 140, 200, 301, 448):
        for E in range((16 * K) // 7 - 2, (16 * K) // 7 + 3):
            add(cases, K, E, 0, True)
            add(cases, K, E, 0, False)

    # Parity-check bits with n_wm = 0 and 1 around E - K + 3 = 192
    for K in range(18, 26):
        for E in (K + 3, 60, 100, K + 188, K + 189, K + 190, 300, 700, 1100):
            add(cases, K, E, 3, True)

    # Codewords of a two-segment UCI payload, K up to 864 and E up to 4,096
    for K in (191, 262, 518, 700, 864):
        for E in (530, 544, 1024, 1025, 1500, 2048, 3000, 4095, 4096):
            add(cases, K, E, 0, True)

    # DCI and broadcast sizes
    for A in (12, 20, 39, 64, 100, 140):
        for E in (A + 24, 108, 216, 432, 864, 1728, 8192):
            add(cases, A + 24, E, 0, False)
    add(cases, 56, 864, 0, False)


def randomized(cases, count):
    rng = random.Random(SEED)
    while count > 0:
        decode = rng.random() < 0.7
        n_pc = 3 if decode and rng.random() < 0.3 else 0
        if decode:
            K = rng.randint(18, 25) if n_pc else rng.randint(31, 1023)
        else:
            K = rng.randint(36, 164)
        E = rng.randint(K + n_pc, min(8192, 4 * K + 64 if rng.random() < 0.8 else 8192))
        before = len(cases)
        add(cases, K, E, n_pc, decode)
        count -= len(cases) - before


def check_py3gpp(K, n_pc, code):
    # py3gpp builds the information set of a plain N without rate matching
    if code.mode != cc.REPEAT or n_pc:
        return 0
    _, info = generate_5g_ranking(int(K), int(code.N))
    if not np.array_equal(np.sort(info), code.info_pos):
        raise SystemExit("FAIL model and py3gpp disagree at K={} N={}".format(K, code.N))
    return 1


def case_words(K, E, n_pc, decode, code):
    pc = list(code.pc_pos) + [1023] * (3 - len(code.pc_pos))
    mask = np.zeros(1024, dtype=np.int64)
    mask[: code.N] = code.mask
    mask_words = [int(sum(int(mask[32 * w + b]) << b for b in range(32))) for w in range(32)]
    return [K, E, n_pc, decode, code.n, code.mode] + [int(p) for p in pc] + mask_words


def write_cases(path, count, words):
    # Write atomically, as parallel tests read the same file
    with open(path + ".tmp", "w") as f:
        f.write("{:08x}\n".format(count))
        for w in words:
            f.write("{:08x}\n".format(w))
    os.replace(path + ".tmp", path)


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    cases = []
    directed(cases)
    randomized(cases, 400)
    checked = 0
    words = []
    for K, E, n_pc, decode, code in cases:
        checked += check_py3gpp(K, n_pc, code)
        words += case_words(K, E, n_pc, decode, code)
    write_cases(os.path.join(out_dir, "froz_cases.hex"), len(cases), words)

    # Without the encoder the request keeps its flag, and the result is a decode's
    uplink_words = []
    uplink_count = 0
    encode_count = 0
    for K, E, n_pc, decode, code in cases:
        if not decode:
            try:
                code = cc.construct(K, E, n_pc, True)
            except ValueError:
                continue
            encode_count += 1
        uplink_words += case_words(K, E, n_pc, decode, code)
        uplink_count += 1
    write_cases(os.path.join(out_dir, "froz_cases_uplink.hex"), uplink_count, uplink_words)
    print("froz_cases: {} cases for the build without the encoder, {} of them with an encode flag"
          .format(uplink_count, encode_count))
    wm = sum(1 for c in cases if c[4].n_wm == 1)
    high = sum(1 for c in cases if c[4].mode == cc.PUNCTURE and 4 * c[1] >= 3 * c[4].N)
    low = sum(1 for c in cases if c[4].mode == cc.PUNCTURE and 4 * c[1] < 3 * c[4].N)
    sizes = sorted({int(c[4].N) for c in cases})
    modes = [sum(1 for c in cases if c[4].mode == m) for m in (cc.REPEAT, cc.PUNCTURE, cc.SHORTEN)]
    print("froz_cases: {} cases (repeat {}, puncture {} with prefix at E >= 3N/4 {} and below {}, "
          "shorten {}), n_wm = 1 in {}, N in {}, {} also checked against py3gpp"
          .format(len(cases), modes[0], modes[1], high, low, modes[2], wm, sizes, checked))


if __name__ == "__main__":
    main()
