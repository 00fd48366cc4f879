#!/usr/bin/env python3
"""Fixed-point decoder accuracy against the floating-point model."""

import argparse
import functools
import multiprocessing
import os
import sys
import time

import numpy as np
from numba import njit

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ogcmodel.construct import construct, uci_params  # noqa: E402
from ogcmodel.crc import POLY, attach_crc  # noqa: E402
from ogcmodel.decoder import (LEAF_FROZEN, LEAF_INFO, LEAF_PC, NODE_RATE0, NODE_RATE1, NODE_REP, NODE_SPC,  # noqa: E402
                              NodeClassifier, decode, decode_float, leaf_kinds)
from ogcmodel.encoder import place_bits, polar_transform  # noqa: E402
from ogcmodel import short  # noqa: E402

seed_accuracy = 31

# Codes of the sweep: (A, E = N), K = A + 11 at rates 1/4 and 1/2
CODES = [(53, 256), (117, 256), (245, 1024), (501, 1024)]
LIST_SIZES = [1, 2, 4, 8]
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.25
LLR_STEP = 0.5

# Each point runs until both decoders have FRAME_ERRORS failed frames. A
# sweep starts at START_DB and climbs in STEP_DB steps until both decoders
# are below the target FER.
FRAME_ERRORS = 100
START_DB = 0.0
STEP_DB = 0.25
MAX_FRAMES = 400000
BATCH = 200
CROSS_CHECK_FRAMES = 12

# Short-code points: (A, E), the 8-bit LLR step and SCALE of the fixed-point
# input, and the errors a point runs to. A sweep starts at SHORT_START_DB.
SHORT_CODES = [(3, 64), (6, 64), (11, 64)]
SHORT_LLR_STEP = 0.25
SHORT_SCALE = 0
SHORT_FRAME_ERRORS = 200
SHORT_START_DB = -1.0


def walk_steps(kinds, nodes):
    """Return the first leaf, level and kind of every step of the walk.

    A leaf step has level 0 and the leaf's kind. With ``nodes`` every
    simplified node of the decoder specification is a single step of kind
    NODE_RATE0, NODE_REP, NODE_RATE1 or NODE_SPC, and the kernel makes the
    splits of a rate-1 or SPC node inside that step.
    """
    N = len(kinds)
    n = N.bit_length() - 1
    classifier = NodeClassifier(kinds) if nodes else None
    firsts, levels, steps = [], [], []

    def visit(level, first):
        if classifier is not None and 0 < level < n:
            kind = classifier.kind(level, first)
            if kind is not None:
                firsts.append(first)
                levels.append(level)
                steps.append(kind)
                return
        if level == 0:
            firsts.append(first)
            levels.append(0)
            steps.append(int(kinds[first]))
            return
        visit(level - 1, first)
        visit(level - 1, first + (1 << (level - 1)))

    visit(n, 0)
    return (np.array(firsts, dtype=np.int64), np.array(levels, dtype=np.int64),
            np.array(steps, dtype=np.int64))


@njit(cache=True)
def select_survivors(L, live, first_metric, second_metric, cand_metric, cand_index, has, kept_metric, free_slots,
                     parents, chosen, new_live, new_metric):
    """Keep the min(L, 2 live) smallest keys (metric, p, d) and assign them to slots."""
    count = 0
    for p in range(L):
        if not live[p]:
            continue
        cand_metric[count] = first_metric[p]
        cand_metric[count + 1] = second_metric[p]
        cand_index[count] = 2 * p
        cand_index[count + 1] = 2 * p + 1
        count += 2

    # Rank candidates by (metric, p, d)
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
    has[:, :] = False
    for r in range(keep):
        p = cand_index[r] >> 1
        d = cand_index[r] & 1
        has[p, d] = True
        kept_metric[p, d] = cand_metric[r]

    # Assign survivors to slots
    for s in range(L):
        parents[s] = s
        chosen[s] = 0
        new_live[s] = False
        new_metric[s] = 0.0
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


@njit(cache=True)
def scl_kernel(chan, kinds, step_first, step_level, step_kind, crc_poly, crc_len, L, fixed):
    """Decode one codeword by the list rules of the decoder model.

    The same loop serves both models: with ``fixed`` the channel values are
    6-bit integers, internal LLRs saturate at 127, metrics at 4095 and
    normalization lags one step, otherwise everything is unsaturated.
    The steps come from ``walk_steps``, leaf by leaf or with simplified
    nodes (fixed point only).
    LLRs and left partial sums are shared between paths through pointer
    tables, so a clone copies one row of pointers per table.
    Returns (bits, crc pass, slot).
    """
    N = chan.size
    n = 0
    while (1 << n) < N:
        n += 1
    alpha = np.zeros((L, 2 * N))
    left = np.zeros((L, 2 * N), dtype=np.int64)
    alpha_ptr = np.zeros((L, n + 1), dtype=np.int64)
    left_ptr = np.zeros((L, n + 1), dtype=np.int64)
    for j in range(N):
        alpha[0, N + j] = chan[j]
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
    has = np.zeros((L, 2), dtype=np.bool_)
    kept_metric = np.zeros((L, 2))
    parents = np.zeros(L, dtype=np.int64)
    chosen = np.zeros(L, dtype=np.int64)
    new_live = np.zeros(L, dtype=np.bool_)
    new_metric = np.zeros(L)
    free_slots = np.zeros(L, dtype=np.int64)
    hard_parent = np.zeros(L, dtype=np.int64)
    first_bit = np.zeros(L, dtype=np.int64)
    first_metric = np.zeros(L)
    second_metric = np.zeros(L)
    entry = np.zeros(L, dtype=np.int64)
    entry_parity = np.zeros(L, dtype=np.int64)
    tau = np.zeros(L, dtype=np.int64)
    position = np.zeros(L, dtype=np.int64)
    node_abs = np.zeros((L, 16))
    rank = np.zeros((L, 16), dtype=np.int64)
    beta = np.zeros((L, 16), dtype=np.int64)
    word = np.zeros((L, 16), dtype=np.int64)
    norm = 0.0
    crc_top = crc_len - 1
    crc_full = (1 << crc_len) - 1
    info = 0

    for step in range(step_first.size):
        i = step_first[step]
        bottom = step_level[step]
        kind = step_kind[step]

        # Compute the LLRs of the leaf or node in every live slot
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
            for t in range(top, bottom - 1, -1):
                half = 1 << t
                source = alpha_ptr[p, t + 1]
                sums = left_ptr[p, t]
                for j in range(half):
                    a = alpha[source, 2 * half + j]
                    b = alpha[source, 2 * half + half + j]
                    if t == top and i > 0:
                        if left[sums, half + j] != 0:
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
                alpha_ptr[p, t] = p

        # Normalize and rotate the parity registers
        if fixed:
            lowest = 1e18
            for p in range(L):
                if live[p] and metric[p] < lowest:
                    lowest = metric[p]
            norm_next = lowest - norm
        else:
            norm_next = 0.0
        if kind != NODE_RATE1 and kind != NODE_SPC:
            for _ in range((1 << bottom) % 5):
                for p in range(L):
                    parity[p] = (parity[p] >> 1) | ((parity[p] & 1) << 4)

        size = 1 << bottom
        if kind == NODE_RATE0:
            for p in range(L):
                if not live[p]:
                    continue
                penalty = 0.0
                for j in range(size):
                    if alpha[p, size + j] < 0:
                        penalty -= alpha[p, size + j]
                value = metric[p] - norm + penalty
                if value > 4095:
                    value = 4095.0
                metric[p] = value
                bits[p] = 0
        elif kind == LEAF_FROZEN or kind == LEAF_PC:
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
        elif kind == NODE_RATE1 or kind == NODE_SPC:
            spc = kind == NODE_SPC

            # Load the node registers and rank every slot's positions, the lower first on a tie
            for p in range(L):
                entry[p] = p
                if not live[p]:
                    continue
                par = 0
                for j in range(size):
                    value = alpha[p, size + j]
                    node_abs[p, j] = abs(value)
                    beta[p, j] = 1 if value < 0 else 0
                    par ^= beta[p, j]
                    y = j - 1
                    while y >= 0 and node_abs[p, rank[p, y]] > abs(value):
                        rank[p, y + 1] = rank[p, y]
                        y -= 1
                    rank[p, y + 1] = j
                if not spc:
                    par = 0
                entry_parity[p] = par
                tau[p] = par
                if par:
                    beta[p, rank[p, 0]] ^= 1
            splits = min(L, size) - 1 if spc else min(L - 1, size)

            # Take one step without candidates when the node has no split
            if splits == 0:
                for p in range(L):
                    if live[p]:
                        value = metric[p] - norm + entry_parity[p] * node_abs[p, rank[p, 0]]
                        metric[p] = min(value, 4095.0)

            for split in range(splits):
                lowest = 1e18
                for p in range(L):
                    if live[p] and metric[p] < lowest:
                        lowest = metric[p]
                norm_next = lowest - norm
                for p in range(L):
                    if not live[p]:
                        continue
                    e = entry[p]
                    keep = 0.0
                    if spc:
                        position[p] = rank[e, split + 1]
                        fix = node_abs[e, rank[e, 0]]
                        flip = node_abs[e, position[p]] + (fix if tau[p] == 0 else -fix)
                        if split == 0:
                            keep = entry_parity[e] * fix
                            flip += keep
                    else:
                        position[p] = rank[e, split]
                        flip = node_abs[e, position[p]]
                    first_metric[p] = min(metric[p] - norm + keep, 4095.0)
                    second_metric[p] = min(metric[p] - norm + flip, 4095.0)
                select_survivors(L, live, first_metric, second_metric, cand_metric, cand_index, has, kept_metric,
                                 free_slots, parents, chosen, new_live, new_metric)

                # Copy pointers and registers into new slots, then flip
                for s in range(L):
                    p = parents[s]
                    if p != s:
                        for t in range(n + 1):
                            alpha_ptr[s, t] = alpha_ptr[p, t]
                            left_ptr[s, t] = left_ptr[p, t]
                        crc[s] = crc[p]
                        parity[s] = parity[p]
                        entry[s] = entry[p]
                        tau[s] = tau[p]
                        position[s] = position[p]
                        for j in range(size):
                            beta[s, j] = beta[p, j]
                for s in range(L):
                    live[s] = new_live[s]
                    metric[s] = new_metric[s]
                    if live[s] and chosen[s] == 1:
                        beta[s, position[s]] ^= 1
                        if spc:
                            beta[s, rank[entry[s], 0]] ^= 1
                            tau[s] ^= 1
                norm = norm_next

            # Commit u = beta G into the CRC, parity-check registers and survivor rows
            for p in range(L):
                for j in range(size):
                    word[p, j] = beta[p, j]
                half = 1
                while half < size:
                    for start in range(0, size, 2 * half):
                        for j in range(start, start + half):
                            word[p, j] ^= word[p, j + half]
                    half *= 2
            first_info = 1 if spc else 0
            for j in range(size):
                for p in range(L):
                    parity[p] = (parity[p] >> 1) | ((parity[p] & 1) << 4)
                if j < first_info:
                    continue
                for s in range(L):
                    b = word[s, j] if live[s] else 0
                    feedback = b ^ ((crc[s] >> crc_top) & 1)
                    crc[s] = (crc[s] << 1) & crc_full
                    if feedback:
                        crc[s] ^= crc_poly
                    parity[s] ^= b
                    rows_parent[info, s] = entry[s] if (j == first_info and live[s]) else s
                    rows_bit[info, s] = b
                info += 1
        else:
            # Give the d = 0 and d = 1 metric of every live slot
            for p in range(L):
                if not live[p]:
                    continue
                base = metric[p] - norm
                if kind == NODE_REP:
                    penalty0 = 0.0
                    penalty1 = 0.0
                    for j in range(size):
                        if alpha[p, size + j] < 0:
                            penalty0 -= alpha[p, size + j]
                        else:
                            penalty1 += alpha[p, size + j]
                    metric0 = min(base + penalty0, 4095.0)
                    metric1 = min(base + penalty1, 4095.0)
                    first_bit[p] = 1 if metric1 < metric0 else 0
                    first_metric[p] = min(metric0, metric1)
                    second_metric[p] = max(metric0, metric1)
                else:
                    lam = alpha[p, 1]
                    first_bit[p] = 1 if lam < 0 else 0
                    first_metric[p] = base
                    value = base + abs(lam)
                    if fixed and value > 4095:
                        value = 4095.0
                    second_metric[p] = value
            select_survivors(L, live, first_metric, second_metric, cand_metric, cand_index, has, kept_metric,
                             free_slots, parents, chosen, new_live, new_metric)

            # Copy the parent's pointers and registers into cloned slots
            for s in range(L):
                hard_parent[s] = first_bit[parents[s]]
            for s in range(L):
                p = parents[s]
                if p != s:
                    for t in range(n + 1):
                        alpha_ptr[s, t] = alpha_ptr[p, t]
                        left_ptr[s, t] = left_ptr[p, t]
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
            for j in range(1 << bottom):
                temp[j] = beta[p, j] if kind == NODE_RATE1 or kind == NODE_SPC else bits[p]
            size = 1 << bottom
            index = i >> bottom
            t = bottom
            while (index & 1) == 1 and t < n:
                sums = left_ptr[p, t]
                for j in range(size):
                    temp[size + j] = temp[j]
                    temp[j] = left[sums, size + j] ^ temp[j]
                size *= 2
                t += 1
                index >>= 1
            if t < n:
                for j in range(size):
                    left[p, size + j] = temp[j]
                left_ptr[p, t] = p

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
    steps = {"leaf": walk_steps(kinds, False), "nodes": walk_steps(kinds, True)}
    return params, code, kinds, steps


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


# Decoders of the sweep: (label, fixed point, steps), the floating-point one last
DECODERS = [("leaf", True, "leaf"), ("nodes", True, "nodes"), ("float", False, "leaf")]


def run_point(params, code, kinds, steps, L, ebn0_db, point):
    """Run every decoder on the same frames until each has FRAME_ERRORS failures.

    Returns (frames, errors of each decoder in DECODERS order).
    """
    poly = POLY[params.crc_len]
    errors = {label: 0 for label, _, _ in DECODERS}
    frames = 0
    while frames < MAX_FRAMES and min(errors.values()) < FRAME_ERRORS:
        # Draw the frames of each batch from one generator
        if frames % BATCH == 0:
            rng = np.random.default_rng([seed_accuracy, point, frames // BATCH])
        block, llr, chan6 = draw_frame(rng, params, code, ebn0_db)
        for label, fixed, walk in DECODERS:
            bits, passed, _ = scl_kernel(chan6 if fixed else llr, kinds, *steps[walk], poly, params.crc_len, L,
                                         fixed)
            if not (passed and np.array_equal(bits[: params.A], block[: params.A])):
                errors[label] += 1
        frames += 1
    return frames, [errors[label] for label, _, _ in DECODERS]


def run_sweep(task):
    """Climb Eb/N0 for one (L, code) until every decoder falls below the target FER."""
    L, A, E, index = task
    started = time.process_time()
    params, code, kinds, steps = setup(A, E)
    points = []
    step = 0
    while True:
        ebn0 = round(START_DB + STEP_DB * step, 2)
        frames, errors = run_point(params, code, kinds, steps, L, ebn0, 1000 * index + step)
        points.append((ebn0, frames, *errors))
        capped = " (frame limit)" if frames >= MAX_FRAMES else ""
        rates = ", ".join(f"{label} {count / frames:.4f}" for (label, _, _), count in zip(DECODERS, errors))
        print(f"[accuracy] L = {L}, A = {A}, N = {E}, Eb/N0 {ebn0:5.2f} dB: {frames} frames{capped}, FER {rates}",
              flush=True)
        if all(count / frames < TARGET_FER for count in errors):
            break
        step += 1
    return L, A, E, points, time.process_time() - started


def cross_check(pool):
    """Compare the fast kernel with the model decoders near the waterfall, at every L and code."""
    tasks = [(L, A, E) for L in LIST_SIZES for A, E in CODES]
    for L, A, E, checked in pool.imap_unordered(cross_check_one, tasks):
        print(f"[accuracy] L = {L}, A = {A}, N = {E}: kernel matches the three model decodes on {checked} "
              f"frames", flush=True)


def cross_check_one(task):
    L, A, E = task
    params, code, kinds, steps = setup(A, E)
    poly = POLY[params.crc_len]
    for frame in range(CROSS_CHECK_FRAMES):
        rng = np.random.default_rng([seed_accuracy, 999, L, E, A, frame])
        ebn0 = 0.5 + 3.0 * frame / CROSS_CHECK_FRAMES
        block, llr, chan6 = draw_frame(rng, params, code, ebn0)
        chan = chan6.astype(np.int64)
        models = {
            "leaf": decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L, leaf=True),
            "nodes": decode(chan, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L),
            "float": decode_float(llr, code.N, params.K, code.mask, code.pc_pos, params.crc_len, L),
        }
        for label, fixed, walk in DECODERS:
            model = models[label]
            bits, passed, slot = scl_kernel(chan6 if fixed else llr, kinds, *steps[walk], poly, params.crc_len, L,
                                            fixed)
            if not (np.array_equal(bits, model.bits) and passed == model.crc_pass and slot == model.slot):
                raise RuntimeError(f"fast kernel differs from the {label} model decode (L = {L}, A = {A}, "
                                   f"frame {frame})")
    return L, A, E, CROSS_CHECK_FRAMES


def short_frame(rng, A, E, ebn0_db):
    """Return (payload value, float LLRs, 8-bit LLRs) of one short-code frame."""
    value = int(rng.integers(0, 1 << A))
    bits = np.array(short.transmit_bits([(value >> n) & 1 for n in range(A)], 1, E), dtype=float)
    sigma = np.sqrt(1.0 / (2 * (A / E) * 10 ** (ebn0_db / 10)))
    llr = 2.0 * (1.0 - 2.0 * bits + sigma * rng.standard_normal(E)) / sigma ** 2
    in8 = np.clip(np.round(llr / SHORT_LLR_STEP), -128, 127).astype(np.int64)
    return value, llr, in8


@functools.lru_cache(maxsize=None)
def short_codebook(A):
    """Return the (2^A, P) matrix of 1 - 2 c of every payload value."""
    return np.array([[1 - 2 * bit for bit in short.code_bits([(value >> n) & 1 for n in range(A)], 1)]
                     for value in range(1 << A)], dtype=float)


def short_ml(llr, A, E):
    """Return the payload value of the largest floating-point correlation (maximum likelihood)."""
    length = short.coded_length(A, 1)
    sums = np.zeros(length)
    np.add.at(sums, np.arange(E) % length, llr)
    return int(np.argmax(short_codebook(A) @ sums))


def run_short_sweep(task):
    """Climb Eb/N0 for one short code until both decoders fall below the target block error rate.

    The fixed-point decode is ``short.decode`` on the 8-bit LLRs, the
    floating-point one maximum likelihood on the unquantized LLRs of the same
    frames. Each point runs until both have SHORT_FRAME_ERRORS errors.
    """
    A, E, index = task
    started = time.process_time()
    points = []
    step = 0
    while True:
        ebn0 = round(SHORT_START_DB + STEP_DB * step, 2)
        errors = [0, 0]
        frames = 0
        while frames < MAX_FRAMES and min(errors) < SHORT_FRAME_ERRORS:
            if frames % BATCH == 0:
                rng = np.random.default_rng([seed_accuracy, 5000 + index, step, frames // BATCH])
            value, llr, in8 = short_frame(rng, A, E, ebn0)
            errors[0] += short.decode(in8, A, 1, SHORT_SCALE).value != value
            errors[1] += short_ml(llr, A, E) != value
            frames += 1
        points.append((ebn0, frames, *errors))
        capped = " (frame limit)" if frames >= MAX_FRAMES else ""
        print(f"[accuracy] short code A = {A}, E = {E}, Eb/N0 {ebn0:5.2f} dB: {frames} frames{capped}, BLER "
              f"fixed {errors[0] / frames:.4f} float {errors[1] / frames:.4f}", flush=True)
        if all(count / frames < TARGET_FER for count in errors):
            break
        step += 1
    return A, E, points, time.process_time() - started


def short_report(results, cpu):
    """Print the short-code table and return True when every point meets the target."""
    print(f"[accuracy] short codes: BPSK over AWGN, 8-bit LLR step {SHORT_LLR_STEP}, SCALE {SHORT_SCALE}, "
          f"{SHORT_FRAME_ERRORS} block errors a point, sweeps {sum(cpu.values()):.0f} s of CPU")
    print("[accuracy]   A     E  float dB  fixed dB  gap dB")
    met = True
    for A, E in SHORT_CODES:
        points = results[(A, E)]
        fixed_db, float_db = crossing(points, 2), crossing(points, 3)
        capped = any(point[1] >= MAX_FRAMES for point in points)
        if fixed_db is None or float_db is None or capped:
            print(f"[accuracy] {A:3d} {E:5d}  BLER {TARGET_FER} not measured "
                  f"({'frame limit reached' if capped else 'not bracketed'})")
            met = False
            continue
        gap = fixed_db - float_db
        verdict = "meets" if gap <= TARGET_GAP_DB else "MISSES"
        met = met and gap <= TARGET_GAP_DB
        print(f"[accuracy] {A:3d} {E:5d}  {float_db:8.2f}  {fixed_db:8.2f}  {gap:6.2f}  {verdict} the "
              f"{TARGET_GAP_DB} dB target")
    return met


def crossing(points, column):
    """Return the Eb/N0 where the FER falls through the target, by log interpolation."""
    for before, after in zip(points, points[1:]):
        x0, f0 = before[0], before[column] / before[1]
        x1, f1 = after[0], after[column] / after[1]
        if f0 >= TARGET_FER > f1:
            if f1 <= 0:
                return x1
            y0, y1 = np.log10(f0), np.log10(f1)
            return x0 + (np.log10(TARGET_FER) - y0) * (x1 - x0) / (y1 - y0)
    return None


def main():
    parser = argparse.ArgumentParser(description="Measure the fixed-point loss at FER 1e-2.")
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--quick", action="store_true", help="few errors a point, for a smoke run")
    parser.add_argument("--short-only", action="store_true", help="run only the short-code points")
    args = parser.parse_args()
    global FRAME_ERRORS, CROSS_CHECK_FRAMES, SHORT_FRAME_ERRORS
    if args.quick:
        FRAME_ERRORS, CROSS_CHECK_FRAMES, SHORT_FRAME_ERRORS = 10, 2, 20

    start = time.time()
    short_results = {}
    short_cpu = {}
    with multiprocessing.Pool(args.workers) as pool:
        # Queue the short-code sweeps ahead of the polar ones
        short_tasks = [(A, E, index) for index, (A, E) in enumerate(SHORT_CODES)]
        pending = pool.map_async(run_short_sweep, short_tasks)
        if not args.short_only:
            polar = run_polar(pool, args)
        for A, E, points, seconds in pending.get():
            short_results[(A, E)] = points
            short_cpu[(A, E)] = seconds
            print(f"[accuracy] short code A = {A}, E = {E}: sweep done, {len(points)} points, {seconds:.0f} s of CPU",
                  flush=True)
    met = True
    if not args.short_only:
        met = polar_report(*polar, args, start)
    met = short_report(short_results, short_cpu) and met
    print(f"[accuracy] {time.time() - start:.0f} s on {args.workers} workers")
    print(f"[accuracy] target {'met' if met else 'NOT met'}")
    if not met:
        sys.exit(1)


def run_polar(pool, args):
    """Run the kernel cross-check and the polar sweeps; return their points and CPU seconds."""
    cross_check(pool)

    # Longest sweeps first, so that they do not start last
    tasks = [(L, A, E, index) for index, (L, (A, E)) in
             enumerate((L, code) for L in LIST_SIZES for code in CODES)]
    tasks.sort(key=lambda task: -task[0] * task[2])
    results = {}
    cpu = {}
    for L, A, E, points, seconds in pool.imap_unordered(run_sweep, tasks):
        results[(L, A, E)] = points
        cpu[(L, A, E)] = seconds
        print(f"[accuracy] L = {L}, A = {A}, N = {E}: sweep done, {len(points)} points, "
              f"{seconds:.0f} s of CPU", flush=True)
    return results, cpu


def polar_report(results, cpu, args, start):
    """Print the polar table and return True when every point meets the target."""
    print(f"[accuracy] BPSK over AWGN, channel LLR step {LLR_STEP}, {FRAME_ERRORS} frame errors a point, "
          f"{time.time() - start:.0f} s on {args.workers} workers, sweeps {sum(cpu.values()):.0f} s of CPU "
          f"(longest {max(cpu.values()):.0f} s)")
    print("[accuracy]  L     N     K  rate  float dB  LEAF dB  gap dB  nodes dB  gap dB")
    met = True
    for L in LIST_SIZES:
        for A, E in CODES:
            points = results[(L, A, E)]
            K = uci_params(A, E).K
            leaf_db, nodes_db, float_db = (crossing(points, 2 + column) for column in range(len(DECODERS)))
            capped = any(point[1] >= MAX_FRAMES for point in points)
            if leaf_db is None or nodes_db is None or float_db is None or capped:
                print(f"[accuracy] {L:2d} {E:5d} {K:5d}  {K / E:.2f}  FER {TARGET_FER} not measured "
                      f"({'frame limit reached' if capped else 'not bracketed'})")
                met = False
                continue
            gaps = [leaf_db - float_db, nodes_db - float_db]
            verdict = "meets" if max(gaps) <= TARGET_GAP_DB else "MISSES"
            met = met and max(gaps) <= TARGET_GAP_DB
            print(f"[accuracy] {L:2d} {E:5d} {K:5d}  {K / E:.2f}  {float_db:8.2f} {leaf_db:8.2f}  {gaps[0]:6.2f}  "
                  f"{nodes_db:8.2f}  {gaps[1]:6.2f}  {verdict} the {TARGET_GAP_DB} dB target")
    return met


if __name__ == "__main__":
    main()
