#!/usr/bin/env python3
"""Write rate-recovery test cases and the channel-buffer rows the model expects.

Expected rows come from the reference model (ogcmodel.ratematch). Usage:
rrec_cases.py OUT_DIR
"""

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from ogcmodel import ratematch as rm  # noqa: E402
from ogcmodel.construct import PUNCTURE, REPEAT, SHORTEN, rate_match_mode  # noqa: E402

SEED = "rrec-cases"
CASE_WORDS = 16
MODE_CODE = {REPEAT: 0, PUNCTURE: 1, SHORTEN: 2}
COMB_FIRST = 1
SIZE = 1
NULLS = 2
FETCH = 3
GATHER = 5


class Cases:
    def __init__(self):
        self.words = []
        self.llrs = []
        self.rows = []
        self.comb_in = []
        self.comb_out = []
        self.names = []

    def add(self, name, E, n, K, ibil, scale, llrs, err=False, abort_at=0, stored=None,
            phase=0, reset_at=0):
        N = 1 << n
        llrs = np.asarray(llrs, dtype=np.int64)
        assert llrs.size == E
        mode = rate_match_mode(K, E, N)
        comb_base = len(self.comb_in)
        if stored is None:
            chan = rm.rate_recover(llrs, E, N, K, ibil, scale)
            comb_op = 0
        else:
            sums, _ = rm.rate_recover_sums(llrs, E, N, K, ibil, scale)
            chan, combined = rm.rate_recover(llrs, E, N, K, ibil, scale, stored=stored)
            self.comb_in.extend(pack_sums(sums, N))
            self.comb_out.extend(pack_sums(combined, N))
            comb_op = COMB_FIRST
        row_base = len(self.rows)
        self.rows.extend(pack_rows(chan, N))
        slot = len(self.names) & 1
        self.words.extend([E, n, MODE_CODE[mode], int(ibil), scale, int(err), len(self.llrs),
                           row_base, comb_op, comb_base, abort_at, slot, phase, reset_at, phase,
                           0])
        self.llrs.extend(int(v) & 0xFF for v in llrs)
        self.names.append(name)

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "cases.hex"), "w") as f:
            f.write("%08x\n" % len(self.names))
            for w in self.words:
                f.write("%08x\n" % w)
        with open(os.path.join(out, "llrs.hex"), "w") as f:
            for v in self.llrs:
                f.write("%02x\n" % v)
        with open(os.path.join(out, "rows.hex"), "w") as f:
            for v in self.rows:
                f.write("%048x\n" % v)
        with open(os.path.join(out, "comb.hex"), "w") as f:
            for a, b in zip(self.comb_in or [0], self.comb_out or [0]):
                f.write("%064x\n%064x\n" % (a, b))
        with open(os.path.join(out, "names.txt"), "w") as f:
            for i, name in enumerate(self.names):
                f.write("%d %s\n" % (i, name))


def pack_rows(chan, N):
    """Pack channel LLRs into 192-bit rows, lower half in bits 95:0."""
    rows = []
    for r in range(max(N // 32, 1)):
        value = 0
        for i in range(16):
            value |= (int(chan[16 * r + i]) & 0x3F) << (6 * i)
            value |= (int(chan[N // 2 + 16 * r + i]) & 0x3F) << (96 + 6 * i)
        rows.append(value)
    return rows


def pack_sums(sums, N):
    """Pack 8-bit sums into 256-bit rows in the same position order."""
    rows = []
    for r in range(max(N // 32, 1)):
        value = 0
        for i in range(16):
            value |= (int(sums[16 * r + i]) & 0xFF) << (8 * i)
            value |= (int(sums[N // 2 + 16 * r + i]) & 0xFF) << (128 + 8 * i)
        rows.append(value)
    return rows


def k_for(mode, E):
    """Pick K so that the model selects the wanted mode for E below N."""
    if mode == PUNCTURE:
        return (7 * E) // 16
    return (7 * E) // 16 + 1


def main():
    out = sys.argv[1]
    rng = random.Random(SEED)
    cases = Cases()

    def random_llrs(E, low=-128, high=127):
        return [rng.randint(low, high) for _ in range(E)]

    # Repetition, puncturing and shortening at every N, with and without IBIL
    for n in range(5, 11):
        N = 1 << n
        for ibil in (1, 0):
            for E in sorted({N, N + 1, 2 * N - 3, N + N // 2}):
                cases.add("repeat N=%d E=%d ibil=%d" % (N, E, ibil), E, n, 18, ibil, 0,
                          random_llrs(E))
            for E in sorted({N // 2, N - 1, (3 * N) // 4 + 1}):
                if E < 2:
                    continue
                for mode in (PUNCTURE, SHORTEN):
                    K = k_for(mode, E)
                    cases.add("%s N=%d E=%d ibil=%d" % (
                        "puncture" if mode == PUNCTURE else "shorten", N, E, ibil),
                        E, n, K, ibil, rng.randint(0, 2), random_llrs(E))

    # Switch between puncturing and shortening at 16 K = 7 E
    for K, E in ((49, 112), (50, 112), (98, 224), (99, 224), (210, 480), (211, 480)):
        cases.add("switch K=%d E=%d" % (K, E), E, 9, K, 1, 1, random_llrs(E))

    # Small E
    for E in (1, 2, 3, 7, 15, 16, 17, 31):
        cases.add("small E=%d" % E, E, 5, 18, 1, 0, random_llrs(E))

    # Every scale
    for scale in range(8):
        E = 900
        cases.add("scale=%d" % scale, E, 9, 18, 1, scale, random_llrs(E))

    # Copies +100, +100, -100, -60 at E = 4 N sum to +40
    for ibil in (0, 1):
        for scale in (0, 1):
            N = 64
            E = 4 * N
            e = np.zeros(E, dtype=np.int64)
            for t, value in enumerate((100, 100, -100, -60)):
                e[t * N:(t + 1) * N] = value
            llrs = rm.channel_interleave(e) if ibil else e
            cases.add("copies sum +40 ibil=%d scale=%d" % (ibil, scale), E, 6, 18, ibil, scale,
                      llrs)

    # Shortened job with scale 3
    cases.add("shorten scale=3", 700, 10, k_for(SHORTEN, 700), 1, 3,
              random_llrs(700, -40, 40))

    # Heavy repetition and the largest E
    cases.add("E=8192 N=256", 8192, 8, 18, 1, 3, random_llrs(8192))
    cases.add("E=8192 N=1024", 8192, 10, 100, 1, 2, random_llrs(8192))
    cases.add("E=8192 N=32", 8192, 5, 4, 0, 7, random_llrs(8192))
    cases.add("E=8191 N=512", 8191, 9, 60, 1, 4, random_llrs(8191))
    cases.add("E=8128 N=1024", 8128, 10, 60, 1, 2, random_llrs(8128))
    cases.add("E=8192 N=1024 combining", 8192, 10, 100, 1, 3, random_llrs(8192),
              stored=[rng.randint(-127, 127) for _ in range(1024)])

    # Random jobs
    for index in range(24):
        n = rng.randint(5, 10)
        N = 1 << n
        E = rng.randint(max(2, N // 4), min(8192, 6 * N))
        K = rng.randint(1, E)
        ibil = rng.randint(0, 1)
        cases.add("random %d N=%d E=%d K=%d ibil=%d" % (index, N, E, K, ibil), E, n, K, ibil,
                  rng.randint(0, 7), random_llrs(E))

    # Read error, then aborts in the fetch and in the gather
    cases.add("read error", 2000, 10, 18, 1, 0, random_llrs(2000), err=True)
    cases.add("after read error", 300, 9, k_for(PUNCTURE, 300), 1, 0, random_llrs(300))
    cases.add("abort in fetch", 4000, 10, 18, 1, 0, random_llrs(4000), abort_at=150,
              phase=FETCH)
    cases.add("after abort in fetch", 1500, 10, 18, 1, 1, random_llrs(1500))
    cases.add("abort in gather", 1200, 10, 18, 0, 0, random_llrs(1200), abort_at=200,
              phase=GATHER)
    cases.add("after abort in gather", 1100, 10, 18, 0, 0, random_llrs(1100))

    # Reset in the fetch and in the gather, each followed by a job in the first cycle after it
    cases.add("reset in fetch", 6000, 10, 18, 1, 0, random_llrs(6000), reset_at=200,
              phase=FETCH)
    cases.add("after reset in fetch", 1000, 9, 18, 1, 2, random_llrs(1000))
    cases.add("reset in gather", 1100, 10, 18, 0, 0, random_llrs(1100), reset_at=185,
              phase=GATHER)
    cases.add("after reset in gather", 600, 10, k_for(SHORTEN, 600), 1, 3, random_llrs(600))

    # Abort in the cycle that the fetch ends
    cases.add("abort at fetch end", 900, 10, 18, 1, 0, random_llrs(900), abort_at=0xFFFF)
    cases.add("after abort at fetch end", 900, 10, 18, 1, 0, random_llrs(900))

    # Abort while the triangle size is found
    cases.add("abort in size", 8000, 10, 18, 1, 0, random_llrs(8000), abort_at=4, phase=SIZE)
    cases.add("after abort in size", 2000, 10, 18, 1, 1, random_llrs(2000))
    cases.add("abort in null count", 8028, 10, 18, 1, 0, random_llrs(8028), abort_at=28,
              phase=NULLS)
    cases.add("after abort in null count", 8028, 10, 18, 1, 0, random_llrs(8028))

    # Combining path, with an abort in the gather
    for n, E, K in ((10, 1500, 18), (9, 300, 200), (5, 100, 18), (8, 200, 60)):
        N = 1 << n
        stored = [rng.randint(-127, 127) for _ in range(N)]
        cases.add("combine N=%d E=%d" % (N, E), E, n, K, 1, 1, random_llrs(E), stored=stored)
    stored = [rng.randint(-127, 127) for _ in range(1024)]
    cases.add("abort in combining gather", 1200, 10, 18, 0, 2, random_llrs(1200), stored=stored,
              abort_at=230, phase=GATHER)
    stored = [rng.randint(-127, 127) for _ in range(512)]
    cases.add("after abort in combining gather", 700, 9, 18, 1, 0, random_llrs(700),
              stored=stored)

    cases.write(out)
    print("rrec cases: %d jobs, %d LLR bytes, %d rows written to %s" % (
        len(cases.names), len(cases.llrs), len(cases.rows), out))


if __name__ == "__main__":
    main()
