#!/usr/bin/env python3
"""Fixed-point decoder accuracy against the floating-point model."""

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np
from numba import njit

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ogcmodel.construct import construct, uci_params  # noqa: E402
from ogcmodel.crc import POLY, attach_crc  # noqa: E402
from ogcmodel.decoder import LEAF_FROZEN, LEAF_INFO, decode, decode_float, leaf_kinds  # noqa: E402
from ogcmodel.encoder import place_bits, polar_transform  # noqa: E402

seed_accuracy = 31

# Codes of the sweep: (name, A, E), rate about 1/2, L = 8
CODES = [("N=256", 117, 256), ("N=1024", 501, 1024)]
LIST_SIZE = 8
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.25
LLR_STEP = 0.5
EBN0_GRID = {"N=256": np.arange(1.0, 4.01, 0.2), "N=1024": np.arange(0.8, 3.01, 0.2)}
MAX_FRAMES = 20000
MIN_ERRORS = 300
BATCH = 500
CROSS_CHECK_FRAMES = 60


@njit(cache=True)
def scl_kernel(chan, kinds, crc_poly, crc_len, L, fixed):
    """Decode one codeword by the list rules of the decoder model.

    The same loop serves both models: with ``fixed`` the channel values are
    6-bit integers, internal LLRs saturate at 127, metrics at 4095 and
    normalization lags one leaf, otherwise everything is unsaturated.
    Returns (bits, crc pass, slot).
    """
    N = chan.size
    n = 0
    while (1 << n) < N:
        n += 1
    alpha = np.zeros((L, 2 * N))
    left = np.zeros((L, 2 * N), dtype=np.int64)
    for p in range(L):
        for j in range(N):
            alpha[p, N + j] = chan[j]
    metric = np.zeros(L)
    live = np.zeros(L, dtype=np.bool_)
    live[0] = True
    crc = np.zeros(L, dtype=np.int64)
    parity = np.zeros(L, dtype=np.int64)
    K = 0
    for i in range(N):
        if kinds[i] == LEAF_INFO:
            K += 1
    rows_parent = np.zeros((K, L), dtype=np.int64)
    rows_bit = np.zeros((K, L), dtype=np.int64)
    bits = np.zeros(L, dtype=np.int64)
    temp = np.zeros(N, dtype=np.int64)
    cand_metric = np.zeros(2 * L)
    cand_index = np.zeros(2 * L, dtype=np.int64)
    norm = 0.0
    crc_top = crc_len - 1
    crc_full = (1 << crc_len) - 1
    info = 0

    for i in range(N):
        # Compute the leaf LLRs of every live slot
        if i == 0:
            top = n - 1
        else:
            tz = 0
            v = i
            while (v & 1) == 0:
                v >>= 1
                tz += 1
            top = tz
        for p in range(L):
            if not live[p]:
                continue
            for t in range(top, -1, -1):
                half = 1 << t
                for j in range(half):
                    a = alpha[p, 2 * half + j]
                    b = alpha[p, 2 * half + half + j]
                    if t == top and i > 0:
                        if left[p, half + j] != 0:
                            value = b - a
                        else:
                            value = b + a
                        if fixed:
                            if value > 127:
                                value = 127.0
                            elif value < -127:
                                value = -127.0
                    else:
                        magnitude = min(abs(a), abs(b))
                        value = -magnitude if (a < 0) != (b < 0) else magnitude
                    alpha[p, half + j] = value

        # Normalize and rotate the parity registers
        if fixed:
            lowest = 1e18
            for p in range(L):
                if live[p] and metric[p] < lowest:
                    lowest = metric[p]
            norm_next = lowest - norm
        else:
            norm_next = 0.0
        for p in range(L):
            parity[p] = (parity[p] >> 1) | ((parity[p] & 1) << 4)

        kind = kinds[i]
        if kind != LEAF_INFO:
            for p in range(L):
                if not live[p]:
                    continue
                lam = alpha[p, 1]
                b = 0 if kind == LEAF_FROZEN else parity[p] & 1
                hard = 1 if lam < 0 else 0
                value = metric[p] - norm
                if b != hard:
                    value += abs(lam)
                if fixed and value > 4095:
                    value = 4095.0
                metric[p] = value
                bits[p] = b
        else:
            # Rank candidates by (metric, p, d)
            count = 0
            for p in range(L):
                if not live[p]:
                    continue
                lam = alpha[p, 1]
                base = metric[p] - norm
                for d in range(2):
                    value = base + (abs(lam) if d else 0.0)
                    if fixed and value > 4095:
                        value = 4095.0
                    cand_metric[count] = value
                    cand_index[count] = 2 * p + d
                    count += 1
            for x in range(1, count):
                key_metric = cand_metric[x]
                key_index = cand_index[x]
                y = x - 1
                while y >= 0 and (cand_metric[y] > key_metric
                                  or (cand_metric[y] == key_metric and cand_index[y] > key_index)):
                    cand_metric[y + 1] = cand_metric[y]
                    cand_index[y + 1] = cand_index[y]
                    y -= 1
                cand_metric[y + 1] = key_metric
                cand_index[y + 1] = key_index
            keep = min(L, count)
            has = np.zeros((L, 2), dtype=np.bool_)
            kept_metric = np.zeros((L, 2))
            for r in range(keep):
                p = cand_index[r] >> 1
                d = cand_index[r] & 1
                has[p, d] = True
                kept_metric[p, d] = cand_metric[r]

            # Assign survivors to slots
            parents = np.arange(L)
            chosen = np.zeros(L, dtype=np.int64)
            new_live = np.zeros(L, dtype=np.bool_)
            new_metric = np.zeros(L)
            free_slots = np.zeros(L, dtype=np.int64)
            free_count = 0
            for s in range(L):
                if not (has[s, 0] or has[s, 1]):
                    free_slots[free_count] = s
                    free_count += 1
            next_free = 0
            for p in range(L):
                if has[p, 0]:
                    chosen[p] = 0
                    new_metric[p] = kept_metric[p, 0]
                    new_live[p] = True
                    if has[p, 1]:
                        q = free_slots[next_free]
                        next_free += 1
                        parents[q] = p
                        chosen[q] = 1
                        new_metric[q] = kept_metric[p, 1]
                        new_live[q] = True
                elif has[p, 1]:
                    chosen[p] = 1
                    new_metric[p] = kept_metric[p, 1]
                    new_live[p] = True

            # Copy parent state into cloned slots
            hard_parent = np.zeros(L, dtype=np.int64)
            for s in range(L):
                hard_parent[s] = 1 if alpha[parents[s], 1] < 0 else 0
            for s in range(L):
                p = parents[s]
                if p != s:
                    for j in range(2 * N):
                        alpha[s, j] = alpha[p, j]
                        left[s, j] = left[p, j]
                    crc[s] = crc[p]
                    parity[s] = parity[p]
            for s in range(L):
                live[s] = new_live[s]
                metric[s] = new_metric[s]
                b = (hard_parent[s] ^ chosen[s]) if live[s] else 0
                bits[s] = b
                feedback = b ^ ((crc[s] >> crc_top) & 1)
                crc[s] = (crc[s] << 1) & crc_full
                if feedback:
                    crc[s] ^= crc_poly
                parity[s] ^= b
                rows_parent[info, s] = parents[s]
                rows_bit[info, s] = b
            info += 1
        norm = norm_next

        # Combine partial sums up the tree
        for p in range(L):
            if not live[p]:
                continue
            temp[0] = bits[p]
            size = 1
            index = i
            t = 0
            while (index & 1) == 1 and t < n:
                for j in range(size):
                    temp[size + j] = temp[j]
                    temp[j] = left[p, size + j] ^ temp[j]
                size *= 2
                t += 1
                index >>= 1
            if t < n:
                for j in range(size):
                    left[p, size + j] = temp[j]

    # Pick the verdict slot
    slot = -1
    passed = False
    for p in range(L):
        if live[p] and crc[p] == 0:
            if slot < 0 or metric[p] < metric[slot]:
                slot = p
            passed = True
    if not passed:
        for p in range(L):
            if live[p] and (slot < 0 or metric[p] < metric[slot]):
                slot = p
    out = np.zeros(K, dtype=np.int64)
    current = slot
    for k in range(K - 1, -1, -1):
        out[k] = rows_bit[k, current]
        current = rows_parent[k, current]
    return out, passed, slot


def setup(A, E):
    params = uci_params(A, E)
    code = construct(params.K, E, params.n_pc, True)
    kinds = leaf_kinds(code.N, code.mask, code.pc_pos)
    return params, code, kinds


def draw_frame(rng, params, code, ebn0_db):
    """Return (block, float channel LLRs, 6-bit channel LLRs) of one frame."""
    payload = rng.integers(0, 2, params.A).astype(np.uint8)
    block = attach_crc(payload, params.crc_len)
    codeword = polar_transform(place_bits(code, block))
    rate = params.A / code.E
    sigma = np.sqrt(1.0 / (2 * rate * 10 ** (ebn0_db / 10)))
    received = 1.0 - 2.0 * codeword + sigma * rng.standard_normal(code.N)
    llr = 2.0 * received / sigma ** 2

    # Quantize as the demapper would, then rate recovery with SCALE = 0
    in8 = np.clip(np.round(llr / LLR_STEP), -127, 127)
    chan6 = np.clip(in8, -31, 31)
    return block, llr, chan6


def run_point(task):
    """Simulate one (code, Eb/N0) point with both decoders on the same frames."""
    name, A, E, ebn0_db, point = task
    params, code, kinds = setup(A, E)
    poly = POLY[params.crc_len]
    errors = {"fixed": 0, "float": 0}
    frames = 0
    while frames < MAX_FRAMES and min(errors.values()) < MIN_ERRORS:
        for _ in range(BATCH):
            rng = np.random.default_rng([seed_accuracy, point, frames])
            block, llr, chan6 = draw_frame(rng, params, code, ebn0_db)
            for label, chan, fixed in (("fixed", chan6, True), ("float", llr, False)):
                bits, passed, _ = scl_kernel(chan.astype(np.float64), kinds, poly, params.crc_len,
                                             LIST_SIZE, fixed)
                if not (passed and np.array_equal(bits[: params.A], block[: params.A])):
                    errors[label] += 1
            frames += 1
    return name, ebn0_db, frames, errors["fixed"], errors["float"]


def cross_check():
    """Compare the fast kernel with the model on frames near the waterfall."""
    for name, A, E in CODES:
        params, code, kinds = setup(A, E)
        poly = POLY[params.crc_len]
        for frame in range(CROSS_CHECK_FRAMES):
            rng = np.random.default_rng([seed_accuracy, 999, frame])
            ebn0 = 1.0 + 2.0 * frame / CROSS_CHECK_FRAMES
            block, llr, chan6 = draw_frame(rng, params, code, ebn0)
            model = decode(chan6.astype(np.int64), code.N, params.K, code.mask, code.pc_pos,
                           params.crc_len, LIST_SIZE)
            bits, passed, slot = scl_kernel(chan6.astype(np.float64), kinds, poly, params.crc_len,
                                            LIST_SIZE, True)
            if not (np.array_equal(bits, model.bits) and passed == model.crc_pass and slot == model.slot):
                raise RuntimeError(f"fast kernel differs from the fixed-point model ({name}, frame {frame})")
            model = decode_float(llr, code.N, params.K, code.mask, code.pc_pos, params.crc_len, LIST_SIZE)
            bits, passed, slot = scl_kernel(llr, kinds, poly, params.crc_len, LIST_SIZE, False)
            if not (np.array_equal(bits, model.bits) and passed == model.crc_pass and slot == model.slot):
                raise RuntimeError(f"fast kernel differs from the floating-point model ({name}, frame {frame})")
        print(f"[accuracy] {name}: kernel matches both models on {CROSS_CHECK_FRAMES} frames", flush=True)


def crossing(points, column):
    """Return the Eb/N0 where the FER falls through the target, by log interpolation."""
    points = sorted(points)
    for (x0, f0), (x1, f1) in zip([(p[0], p[column]) for p in points], [(p[0], p[column]) for p in points[1:]]):
        if f0 >= TARGET_FER > f1:
            if f1 <= 0:
                return x1
            y0, y1 = np.log10(f0), np.log10(f1)
            return x0 + (np.log10(TARGET_FER) - y0) * (x1 - x0) / (y1 - y0)
    return None


def main():
    parser = argparse.ArgumentParser(description="Measure the fixed-point loss at FER 1e-2.")
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--quick", action="store_true", help="few frames, for a smoke run")
    args = parser.parse_args()
    global MAX_FRAMES, MIN_ERRORS, BATCH
    if args.quick:
        MAX_FRAMES, MIN_ERRORS, BATCH = 400, 20, 100

    start = time.time()
    cross_check()
    tasks = []
    for name, A, E in CODES:
        for ebn0 in EBN0_GRID[name]:
            tasks.append((name, A, E, round(float(ebn0), 2), len(tasks)))
    results = {name: [] for name, _, _ in CODES}
    with multiprocessing.Pool(args.workers) as pool:
        for name, ebn0, frames, fixed_errors, float_errors in pool.imap_unordered(run_point, tasks):
            results[name].append((ebn0, fixed_errors / frames, float_errors / frames))
            print(f"[accuracy] {name} Eb/N0 {ebn0:4.1f} dB: {frames} frames, FER fixed "
                  f"{fixed_errors / frames:.4f}, float {float_errors / frames:.4f}", flush=True)

    print(f"[accuracy] L = {LIST_SIZE}, BPSK over AWGN, channel LLR step {LLR_STEP}, "
          f"{time.time() - start:.0f} s")
    met = True
    for name, A, E in CODES:
        fixed_db = crossing(results[name], 1)
        float_db = crossing(results[name], 2)
        if fixed_db is None or float_db is None:
            print(f"[accuracy] {name} (A = {A}, E = {E}): FER {TARGET_FER} not bracketed by the sweep")
            met = False
            continue
        gap = fixed_db - float_db
        verdict = "meets" if gap <= TARGET_GAP_DB else "misses"
        met = met and gap <= TARGET_GAP_DB
        print(f"[accuracy] {name} (A = {A}, E = {E}): float {float_db:.2f} dB, fixed {fixed_db:.2f} dB, "
              f"gap {gap:.2f} dB, {verdict} the {TARGET_GAP_DB} dB target")
    print(f"[accuracy] target {'met' if met else 'NOT met'}")


if __name__ == "__main__":
    main()
