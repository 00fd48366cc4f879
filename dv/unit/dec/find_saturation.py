#!/usr/bin/env python3
"""Search the rate-0 input pattern that gives one path the largest metric.

The decoder-core saturation case feeds this pattern to a 256-leaf node whose
leaves are all frozen. Each entry is 0, +62 or -62, the range of a g output of
two channel LLRs. The penalty is that of SC with min-sum f, saturating g at
+-127 and frozen bits 0, as in the decoder specification. The result goes to
dv/tests/cases/dec_saturation_pattern.txt, one value a line.
"""
import argparse
import os

import numpy as np

LLR_MAX = 127


def penalty(values):
    """Metric that a path collects over a node of frozen leaves."""
    if len(values) == 1:
        return max(0, -int(values[0]))
    half = len(values) // 2
    low, high = values[:half], values[half:]
    sign = np.where((low < 0) == (high < 0), 1, -1)
    f_out = sign * np.minimum(np.abs(low), np.abs(high))
    g_out = np.clip(low + high, -LLR_MAX, LLR_MAX)
    return penalty(f_out) + penalty(g_out)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                                      "..", "tests", "cases", "dec_saturation_pattern.txt"))
    parser.add_argument("--size", type=int, default=256)
    parser.add_argument("--steps", type=int, default=5000)
    parser.add_argument("--seed", default="dec_saturation")
    args = parser.parse_args()
    rng = np.random.default_rng(int.from_bytes(args.seed.encode(), "little") % (2 ** 32))
    choices = np.array([0, -62, 62])
    pattern = rng.choice(choices, args.size)
    best = penalty(pattern)
    for step in range(args.steps):
        trial = pattern.copy()
        picks = rng.integers(0, args.size, rng.integers(1, 3))
        trial[picks] = rng.choice(choices, len(picks))
        score = penalty(trial)
        if score >= best:
            best, pattern = score, trial
        if step % 1000 == 0:
            print("step %d: penalty %d" % (step, best), flush=True)
    print("final penalty %d over %d leaves" % (best, args.size), flush=True)
    with open(args.out, "w") as f:
        f.write("# Written by dv/unit/dec/find_saturation.py, penalty %d\n" % best)
        f.write("".join("%d\n" % v for v in pattern))


if __name__ == "__main__":
    main()
