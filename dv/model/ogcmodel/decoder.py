"""Fixed-point CA-SCL decoder."""

from collections import namedtuple

import numpy as np

from .crc import POLY
from . import search

LEAF_FROZEN = 0
LEAF_INFO = 1
LEAF_PC = 2
NODE_RATE0 = 3
NODE_REP = 4
NODE_RATE1 = 5
NODE_SPC = 6
KIND_NAMES = {LEAF_FROZEN: "frozen", LEAF_INFO: "info", LEAF_PC: "pc", NODE_RATE0: "rate0", NODE_REP: "rep",
              NODE_RATE1: "rate1", NODE_SPC: "spc"}
COMMIT_NAMES = {NODE_RATE1: "rate1_commit", NODE_SPC: "spc_commit"}
RATE1_LEVELS = (1, 4)
SPC_LEVELS = (2, 4)

LLR_MAX = 127
PM_MAX = 4095

DecodeResult = namedtuple("DecodeResult",
                          "bits crc_pass slot metrics live norm crc_ok trace dl_hit dl_slot dl_rnti dl_metric "
                          "dl_early dl_stop_leaf dl_payload",
                          defaults=(None, None, None, None, None, None, None))
DecodeResult.__doc__ = """Outcome of one codeword.

``bits`` are the K information and CRC bits of the chosen path in
information-leaf order, ``crc_pass`` the verdict, ``slot`` the chosen slot,
``metrics`` the final metrics of the L slots (dead slots read 0), ``live``
the final live mask, ``norm`` the final value of the normalization register
M, ``crc_ok`` the CRC pass flag of every slot and ``trace`` the per-step
records (None unless asked for).

In downlink mode ``dl_hit`` is the verdict, ``dl_slot`` the chosen slot,
``dl_rnti`` the lowest set bit of its mask R, ``dl_metric`` its metric
after the last leaf and ``dl_payload`` its A payload bits (the last three
None on a miss). ``dl_early`` tells whether the decode stopped early and
``dl_stop_leaf`` is the last leaf of the step after which it stopped, or N -
1. ``crc_pass`` is ``dl_hit``, ``slot`` is ``dl_slot``, ``crc_ok`` marks the
live slots with R nonzero, and ``bits`` holds the K traced-back bits in
information-leaf order on a hit and None on a miss. The downlink fields are
None outside downlink mode.
"""

Downlink = namedtuple("Downlink", "A rntis full", defaults=(False,))
Downlink.__doc__ = """Downlink search mode of a decode.

``A`` is the DCI size (K = A + 24), ``rntis`` the list of one to four RNTIs
and ``full`` the descriptor's ``FULL`` (no early termination).
"""

StepRecord = namedtuple("StepRecord",
                        "leaf kind llr metrics norm live parents bits level first p0 p1 split position entry "
                        "codeword u syn rmask check",
                        defaults=(0, None, None, None, None, None, None, None, None, None, None, None))
StepRecord.__doc__ = """State after one leaf, simplified node, split or commit.

``leaf`` is the leaf index, or the last leaf of a node, and ``first`` and
``level`` the first leaf and level of the step (a leaf is its own first
leaf, at level 0). ``kind`` is one of ``KIND_NAMES`` or ``COMMIT_NAMES``.
``llr`` holds the leaf LLR of every slot (meaningful for the live slots
before the leaf, None for a node), and ``p0``, ``p1`` the penalties of every
slot at a node (0 for a dead slot, None at a leaf). ``metrics`` and ``live``
are the state after the step and ``norm`` the value of M after it.
``parents`` and ``bits`` give, at an information leaf or a repetition node,
the parent slot and the bit of every live slot after the step (-1 for a dead
slot), and are None at other steps.

A rate-1 or SPC node gives one record of kind ``rate1`` or ``spc`` per split
(``split`` = 0 to S - 1), with ``position`` the split position of every slot
before the split (-1 for a dead slot), ``p0`` the keep and ``p1`` the flip
penalty, and ``bits`` the flip bit of every slot after the split. A node
without splits (L = 1) gives one such record with ``split`` = 0, ``parents``
and ``bits`` None, ``p0`` the penalty of the step and ``p1`` None. Its commit
gives one record of kind ``rate1_commit`` or ``spc_commit`` with the metrics
unchanged, ``entry`` the entry slot of every slot (-1 for a dead slot),
``codeword`` the node register beta and ``u`` the node's bits, Nv a slot.

In downlink mode ``syn`` holds the syndrome S of every slot (bit j is S[j])
and ``rmask`` its RNTI mask R after the step, both meaningful for live
slots, and ``check`` is True at a step that decided a CRC bit. All three
are None outside downlink mode.
"""

NodeInfo = namedtuple("NodeInfo", "kind level first")


def leaf_kinds(N, mask, pc_pos):
    """Return the kind of every leaf from the mask and parity-check positions."""
    kinds = np.where(np.asarray(mask)[:N] != 0, LEAF_INFO, LEAF_FROZEN).astype(np.int64)
    for pos in pc_pos:
        if 0 <= pos < N:
            kinds[pos] = LEAF_PC
    return kinds


class NodeClassifier:
    """Simplified-node rule of the decoder specification, on leaf kinds."""

    def __init__(self, kinds):
        kinds = np.asarray(kinds)
        self.kinds = kinds
        self.info = np.concatenate([[0], np.cumsum(kinds == LEAF_INFO)])
        self.parity = np.concatenate([[0], np.cumsum(kinds == LEAF_PC)])

    def kind(self, level, first):
        """Return the node kind (NODE_RATE0 to NODE_SPC) or None for the node at (level, first)."""
        size = 1 << level
        last = first + size
        if self.parity[last] != self.parity[first]:
            return None
        info = self.info[last] - self.info[first]
        if info == 0:
            return NODE_RATE0
        if info == 1 and self.kinds[last - 1] == LEAF_INFO:
            return NODE_REP
        if info == size and RATE1_LEVELS[0] <= level <= RATE1_LEVELS[1]:
            return NODE_RATE1
        if (info == size - 1 and self.kinds[first] == LEAF_FROZEN
                and SPC_LEVELS[0] <= level <= SPC_LEVELS[1]):
            return NODE_SPC
        return None


def simplified_nodes(N, mask, pc_pos):
    """Return the simplified nodes of a code in walk order, as NodeInfo (kind name, level, first leaf).

    The kind name is ``rate0``, ``rep``, ``rate1`` or ``spc``.
    """
    n = N.bit_length() - 1
    classifier = NodeClassifier(leaf_kinds(N, mask, pc_pos))
    nodes = []

    def visit(level, first):
        if 0 < level < n:
            kind = classifier.kind(level, first)
            if kind is not None:
                nodes.append(NodeInfo(KIND_NAMES[kind], level, first))
                return
        if level > 0:
            half = 1 << (level - 1)
            visit(level - 1, first)
            visit(level - 1, first + half)

    visit(n, 0)
    return nodes


def f_fixed(a, b):
    """Return sign-times-minimum of two LLR arrays."""
    magnitude = np.minimum(np.abs(a), np.abs(b))
    return np.where((a < 0) ^ (b < 0), -magnitude, magnitude)


def g_fixed(a, b, u):
    """Return sat(b + a) or sat(b - a) by the partial-sum bit u."""
    return np.clip(np.where(u != 0, b - a, b + a), -LLR_MAX, LLR_MAX)


def g_float(a, b, u):
    """Return b + a or b - a by the partial-sum bit u, without saturation."""
    return np.where(u != 0, b - a, b + a)


class _EarlyStop(Exception):
    """No live path can pass the distributed CRC any more."""


class _ListDecoder:
    """SC list walk shared by the fixed-point and floating-point decoders."""

    def __init__(self, chan, N, K, kinds, crc_len, L, fixed, trace, nodes=False, dl=None):
        self.N = N
        self.n = N.bit_length() - 1
        self.K = K
        self.L = L
        self.kinds = kinds
        self.classifier = NodeClassifier(kinds) if nodes else None
        self.fixed = fixed
        self.crc_len = crc_len
        self.poly = POLY[crc_len]
        self.crc_top = crc_len - 1
        self.crc_full = (1 << crc_len) - 1
        self.g = g_fixed if fixed else g_float
        dtype = np.int64 if fixed else np.float64

        # Start with only slot 0 live
        self.alpha = [None] * (self.n + 1)
        self.alpha[self.n] = np.broadcast_to(np.asarray(chan, dtype=dtype), (L, N))
        self.saved = [None] * (self.n + 1)
        self.metric = np.zeros(L, dtype=dtype)
        self.norm = 0
        self.live = np.zeros(L, dtype=bool)
        self.live[0] = True
        self.crc = np.zeros(L, dtype=np.int64)
        self.parity = np.zeros(L, dtype=np.int64)
        self.rows = []
        self.trace = [] if trace else None

        # Start the distributed CRC of a downlink search
        self.dl = dl
        if dl is not None:
            self.values = search.info_values(K)
            self.syn = np.full(L, search.syn0(dl.A), dtype=np.int64)
            self.rmask = np.full(L, (1 << len(dl.rntis)) - 1, dtype=np.int64)
            self.rnti_ones = [sum(search.rnti_bit(rnti, m) << r for r, rnti in enumerate(dl.rntis))
                              for m in range(search.RNTI_BITS)]
            self.info_count = 0
            self.check = False
            self.stop_leaf = N - 1
            self.early = False

    # Copy every slot's pending state from its parent
    def clone(self, parents):
        if np.array_equal(parents, np.arange(self.L)):
            return
        for level in range(self.n):
            if self.alpha[level] is not None:
                self.alpha[level] = self.alpha[level][parents]
        for level in range(1, self.n + 1):
            if self.saved[level] is not None:
                self.saved[level] = self.saved[level][parents]
        self.crc = self.crc[parents]
        self.parity = self.parity[parents]
        if self.dl is not None:
            self.syn = self.syn[parents]
            self.rmask = self.rmask[parents]

    def walk(self, level, first):
        if level == 0:
            return self.leaf(first)
        if self.classifier is not None and level < self.n:
            kind = self.classifier.kind(level, first)
            if kind in (NODE_RATE1, NODE_SPC):
                return self.split_node(level, first, kind)
            if kind is not None:
                return self.node(level, first, kind)
        half = 1 << (level - 1)
        alpha = self.alpha[level]
        self.alpha[level - 1] = f_fixed(alpha[:, :half], alpha[:, half:])
        self.saved[level] = self.walk(level - 1, first)
        alpha = self.alpha[level]
        self.alpha[level - 1] = self.g(alpha[:, :half], alpha[:, half:], self.saved[level])
        right = self.walk(level - 1, first + half)
        return np.concatenate([self.saved[level] ^ right, right], axis=1)

    def add_metric(self, base, llr, d):
        value = base + np.where(d, np.abs(llr), 0)
        return np.minimum(value, PM_MAX) if self.fixed else value

    def leaf(self, index):
        L = self.L
        llr = self.alpha[0][:, 0]
        kind = self.kinds[index]
        live = self.live
        hard = (llr < 0).astype(np.int64)

        # Take the lagging minimum and subtract the pending one
        if self.fixed:
            norm_next = int(self.metric[live].min()) - self.norm
            base = self.metric - self.norm
        else:
            norm_next = 0
            base = self.metric

        # Rotate the parity-check register
        self.rotate_parity(1)

        parents = None
        taken = None
        if kind == LEAF_FROZEN or kind == LEAF_PC:
            bits = np.zeros(L, dtype=np.int64) if kind == LEAF_FROZEN else self.parity & 1
            new_metric = self.add_metric(base, llr, bits != hard)
            self.metric = np.where(live, new_metric, 0)
        else:
            metric0 = self.add_metric(base, llr, np.zeros(L, dtype=bool))
            metric1 = self.add_metric(base, llr, np.ones(L, dtype=bool))
            bits, parents = self.decide(metric0, metric1, hard)
            taken = bits.copy()
        self.norm = norm_next

        if self.trace is not None:
            self.trace.append(StepRecord(
                index, KIND_NAMES[int(kind)], llr.copy(), self.metric.copy(), self.norm,
                self.live.copy(),
                None if parents is None else np.where(self.live, parents, -1),
                None if taken is None else np.where(self.live, taken, -1),
                0, index,
            ))
        self.end_step(index)
        return bits.reshape(L, 1)

    def rotate_parity(self, count):
        for _ in range(count % 5):
            self.parity = (self.parity >> 1) | ((self.parity & 1) << 4)

    def node(self, level, first, kind):
        L = self.L
        alpha = self.alpha[level]
        live = self.live

        # Sum the penalties of bit 0 and bit 1 at full width
        p0 = np.where(live, np.where(alpha < 0, -alpha, 0).sum(axis=1), 0)
        p1 = np.where(live, np.where(alpha > 0, alpha, 0).sum(axis=1), 0)

        # Take one metric step, as a leaf does
        norm_next = int(self.metric[live].min()) - self.norm
        base = self.metric - self.norm
        self.rotate_parity(1 << level)
        parents = None
        taken = None
        if kind == NODE_RATE0:
            bits = np.zeros(L, dtype=np.int64)
            self.metric = np.where(live, np.minimum(base + p0, PM_MAX), 0)
        else:
            # Let the better bit of each path be its d = 0 candidate, bit 0 on a tie
            metric0 = np.minimum(base + p0, PM_MAX)
            metric1 = np.minimum(base + p1, PM_MAX)
            better = (metric1 < metric0).astype(np.int64)
            bits, parents = self.decide(np.where(better != 0, metric1, metric0),
                                        np.where(better != 0, metric0, metric1), better)
            taken = bits.copy()
        self.norm = norm_next

        if self.trace is not None:
            self.trace.append(StepRecord(
                first + (1 << level) - 1, KIND_NAMES[kind], None, self.metric.copy(), self.norm,
                self.live.copy(),
                None if parents is None else np.where(self.live, parents, -1),
                None if taken is None else np.where(self.live, taken, -1),
                level, first, p0, p1,
            ))
        self.end_step(first + (1 << level) - 1)
        return np.repeat(bits.reshape(L, 1), 1 << level, axis=1)

    def split_node(self, level, first, kind):
        L = self.L
        size = 1 << level
        last = first + size - 1
        rows = np.arange(L)
        spc = kind == NODE_SPC

        # Rank the positions of every entry slot, the lower position first on a tie
        alpha = np.array(self.alpha[level], dtype=np.int64)
        magnitude = np.abs(alpha)
        rank = np.argsort(magnitude, axis=1, kind="stable")
        lowest = rank[:, 0]

        # Load the node registers at entry
        entry = rows.copy()
        beta = (alpha < 0).astype(np.int64)
        parity = beta.sum(axis=1) & 1 if spc else np.zeros(L, dtype=np.int64)
        tau = parity.copy()
        beta[rows, lowest] ^= parity
        splits = min(L, size) - 1 if spc else min(L - 1, size)

        # Take one metric step without candidates when the node has no split
        if splits == 0:
            live = self.live
            penalty = np.where(live, parity * magnitude[rows, lowest], 0)
            norm_next = int(self.metric[live].min()) - self.norm
            self.metric = np.where(live, np.minimum(self.metric - self.norm + penalty, PM_MAX), 0)
            self.norm = norm_next
            if self.trace is not None:
                position = np.where(live, lowest if spc else -1, -1)
                self.trace.append(StepRecord(
                    last, KIND_NAMES[kind], None, self.metric.copy(), self.norm, self.live.copy(),
                    None, None, level, first, penalty, None, 0, position))
            self.end_step(last)

        for split in range(splits):
            live = self.live
            source = entry
            position = rank[source, split + 1] if spc else rank[source, split]
            flip = magnitude[source, position]
            keep = np.zeros(L, dtype=np.int64)
            if spc:
                fix = magnitude[source, lowest[source]]
                flip = flip + np.where(tau == 0, fix, -fix)
                if split == 0:
                    keep = parity[source] * fix
                    flip = flip + keep
            keep = np.where(live, keep, 0)
            flip = np.where(live, flip, 0)

            # Decide as at a repetition node with P0 the keep and P1 the flip
            norm_next = int(self.metric[live].min()) - self.norm
            base = self.metric - self.norm
            metric0 = np.minimum(base + keep, PM_MAX)
            metric1 = np.minimum(base + flip, PM_MAX)
            flips, parents = self.decide(metric0, metric1, np.zeros(L, dtype=np.int64), commit=False)
            self.norm = norm_next

            # Copy the node registers into new slots and apply the flips
            entry = entry[parents]
            beta = beta[parents]
            tau = tau[parents]
            moved = position[parents]
            flipped = np.flatnonzero(flips)
            beta[flipped, moved[flipped]] ^= 1
            if spc:
                beta[flipped, lowest[entry[flipped]]] ^= 1
                tau[flipped] ^= 1

            if self.trace is not None:
                self.trace.append(StepRecord(
                    last, KIND_NAMES[kind], None, self.metric.copy(), self.norm, self.live.copy(),
                    np.where(self.live, parents, -1), np.where(self.live, flips, -1), level, first,
                    keep, flip, split, np.where(live, position, -1)))
            self.end_step(last)

        return self.commit_node(level, first, kind, entry, beta)

    def commit_node(self, level, first, kind, entry, beta):
        L = self.L
        size = 1 << level
        live = self.live

        # Take u = beta G, which is the same transform as x = u G
        u = beta.copy()
        half = 1
        while half < size:
            for start in range(0, size, 2 * half):
                u[:, start:start + half] ^= u[:, start + half:start + 2 * half]
            half *= 2
        if kind == NODE_SPC and np.any(u[live, 0] != 0):
            raise AssertionError("SPC node committed with odd parity")

        # Shift the information bits into the CRC, parity check and survivor memory
        first_info = 1 if kind == NODE_SPC else 0
        for j in range(size):
            self.rotate_parity(1)
            if j < first_info:
                continue
            bits = u[:, j] * live
            self.shift_crc(bits)
            self.check_bits(bits)
            self.parity = self.parity ^ bits
            parents = np.where(live, entry, np.arange(L)) if j == first_info else np.arange(L)
            self.rows.append((parents, bits.copy(), live.copy()))

        if self.trace is not None:
            self.trace.append(StepRecord(
                first + size - 1, COMMIT_NAMES[kind], None, self.metric.copy(), self.norm, live.copy(),
                None, None, level, first, entry=np.where(live, entry, -1), codeword=beta.copy(), u=u.copy()))
        self.end_step(first + size - 1)
        return beta

    def decide(self, metric0, metric1, hard, commit=True):
        """Keep the best candidates of a decision step and move them to slots.

        ``metric0`` and ``metric1`` are the metrics of the d = 0 and d = 1
        candidates of every slot and ``hard`` the bit of the d = 0 candidate.
        Without ``commit`` (a split) the CRC, parity-check registers and
        survivor memory are left alone.
        """
        L = self.L

        # Rank the candidates by (metric, p, d)
        keys = []
        for p in np.flatnonzero(self.live):
            keys.append((metric0[p], p, 0))
            keys.append((metric1[p], p, 1))
        keys.sort()
        survivors = keys[: min(L, len(keys))]

        # Assign survivors to slots
        kept = {}
        for metric, p, d in survivors:
            kept.setdefault(p, []).append((d, metric))
        free = [s for s in range(L) if s not in kept]
        parents = np.arange(L)
        chosen_d = np.zeros(L, dtype=np.int64)
        new_metric = np.zeros_like(self.metric)
        live = np.zeros(L, dtype=bool)
        for p in sorted(kept):
            children = sorted(kept[p])
            d, metric = children[0]
            chosen_d[p] = d
            new_metric[p] = metric
            live[p] = True
            if len(children) == 2:
                slot = free.pop(0)
                parents[slot] = p
                chosen_d[slot] = children[1][0]
                new_metric[slot] = children[1][1]
                live[slot] = True

        # Move parent state and take the bits
        hard_of_parent = hard[parents]
        self.clone(parents)
        bits = (hard_of_parent ^ chosen_d) * live
        self.live = live
        self.metric = new_metric
        if not commit:
            return bits, parents

        # Shift the bits into the CRC and parity-check registers
        self.shift_crc(bits)
        self.check_bits(bits)
        self.parity = self.parity ^ bits
        self.rows.append((parents.copy(), bits.copy(), live.copy()))
        return bits, parents

    def check_bits(self, bits):
        """Apply the syndrome and RNTI-mask rules of one information leaf to the live slots."""
        if self.dl is None:
            return
        live = self.live
        value = int(self.values[self.info_count])
        self.info_count += 1

        # Fold a payload bit into the syndrome
        if value < search.PAYLOAD_VALUES:
            self.syn = np.where(live & (bits != 0), self.syn ^ search.crc_column(value), self.syn)
            return

        # Compare a CRC bit with the syndrome and the RNTI bits
        self.check = True
        j = value - search.PAYLOAD_VALUES
        differs = bits ^ ((self.syn >> j) & 1)
        if j < search.RNTI_FIRST_BIT:
            keep = np.where(differs != 0, 0, self.rmask)
        else:
            ones = self.rnti_ones[j - search.RNTI_FIRST_BIT]
            keep = self.rmask & np.where(differs != 0, ones, ~ones)
        self.rmask = np.where(live, keep, self.rmask)

    def end_step(self, last):
        """Note the downlink state of a step and stop when no live path can pass."""
        if self.dl is None:
            return
        check = self.check
        self.check = False
        if self.trace is not None and self.trace:
            self.trace[-1] = self.trace[-1]._replace(syn=self.syn.copy(), rmask=self.rmask.copy(), check=check)
        if check and not self.dl.full and not np.any(self.live & (self.rmask != 0)):
            self.stop_leaf = last
            self.early = last != self.N - 1
            raise _EarlyStop()

    def shift_crc(self, bits):
        feedback = bits ^ ((self.crc >> self.crc_top) & 1)
        self.crc = ((self.crc << 1) & self.crc_full) ^ np.where(feedback != 0, self.poly, 0)

    def run(self):
        if self.dl is not None:
            return self.run_downlink()
        self.walk(self.n, 0)
        live = self.live
        crc_ok = live & (self.crc == 0)

        # Pick the verdict slot
        pool = crc_ok if crc_ok.any() else live
        candidates = np.flatnonzero(pool)
        slot = int(candidates[np.argmin(self.metric[candidates])])

        # Trace back the decoded bits
        bits = np.zeros(len(self.rows), dtype=np.uint8)
        current = slot
        for k in range(len(self.rows) - 1, -1, -1):
            parents, row_bits, _ = self.rows[k]
            bits[k] = row_bits[current]
            current = parents[current]
        return DecodeResult(bits, bool(crc_ok.any()), slot, self.metric.copy(), live.copy(),
                            self.norm, crc_ok, self.trace)

    def traceback(self, slot):
        bits = np.zeros(len(self.rows), dtype=np.uint8)
        current = slot
        for k in range(len(self.rows) - 1, -1, -1):
            parents, row_bits, _ = self.rows[k]
            bits[k] = row_bits[current]
            current = parents[current]
        return bits

    def run_downlink(self):
        try:
            self.walk(self.n, 0)
        except _EarlyStop:
            pass
        live = self.live.copy()
        passing = live & (self.rmask != 0)
        metrics = self.metric.copy()
        result = DecodeResult(None, False, None, metrics, live, self.norm, passing, self.trace,
                              dl_hit=False, dl_early=self.early, dl_stop_leaf=self.stop_leaf)
        if not passing.any():
            return result

        # Take the passing path of smallest metric, the lowest slot on a tie
        candidates = np.flatnonzero(passing)
        slot = int(candidates[np.argmin(metrics[candidates])])
        rmask = int(self.rmask[slot])
        rnti = (rmask & -rmask).bit_length() - 1

        # Trace back and pick the payload bits out of the pattern walk
        bits = self.traceback(slot)
        A = self.dl.A
        payload = np.zeros(A, dtype=np.uint8)
        for k in range(len(bits) - 1, -1, -1):
            value = int(self.values[k])
            if value < search.PAYLOAD_VALUES:
                payload[value - search.PAYLOAD_VALUES + A] = bits[k]
        return result._replace(bits=bits, crc_pass=True, slot=slot, dl_hit=True, dl_slot=slot, dl_rnti=rnti,
                               dl_metric=int(metrics[slot]), dl_payload=payload)


def decode(chan_llrs, N, K, mask, pc_pos, crc_len, L, trace=False, leaf=False, dl=None):
    """Decode one codeword with the fixed-point CA-SCL algorithm.

    ``chan_llrs`` are the N 6-bit channel LLRs in mother-code order, ``mask``
    has 1 at the K information and CRC leaves, ``pc_pos`` lists the
    parity-check leaves and ``crc_len`` is 6 or 11 (24 is accepted for
    cross-checks). Rate-0 and repetition nodes are decided in one step, and
    rate-1 and SPC nodes in splits and a commit, unless ``leaf`` is set (the
    descriptor's ``LEAF``), which walks every leaf. With ``dl`` (a Downlink)
    the decode is that of a search entry: the distributed CRC replaces the
    CRC register and the verdict, and the decode stops early unless
    ``dl.full`` is set. Returns a DecodeResult.
    """
    chan = np.asarray(chan_llrs, dtype=np.int64)
    if chan.size != N:
        raise ValueError("expected N channel LLRs")
    kinds = leaf_kinds(N, mask, pc_pos)
    if int((kinds == LEAF_INFO).sum()) != K:
        raise ValueError("mask does not hold K information leaves")
    if dl is not None:
        if crc_len != search.CRC_LEN or K != dl.A + search.CRC_LEN or len(pc_pos):
            raise ValueError("a downlink decode takes K = A + 24, CRC24 and no parity-check leaves")
        if not 1 <= len(dl.rntis) <= 4:
            raise ValueError("a downlink decode takes one to four RNTIs")
    return _ListDecoder(chan, N, K, kinds, crc_len, L, True, trace, nodes=not leaf, dl=dl).run()


def decode_float(chan_llrs, N, K, mask, pc_pos, crc_len, L, trace=False):
    """Decode with the same list rules in floating point.

    f is min-sum, g and the metrics are unsaturated and no normalization is
    applied. This is the accuracy reference, not a model of the design.
    """
    chan = np.asarray(chan_llrs, dtype=np.float64)
    kinds = leaf_kinds(N, mask, pc_pos)
    return _ListDecoder(chan, N, K, kinds, crc_len, L, False, trace).run()
