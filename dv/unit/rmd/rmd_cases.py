#!/usr/bin/env python3
"""Write short-code decoder test cases with the results the model expects.

Expected payloads, CORR and MARGIN come from the reference model
(ogcmodel.short). Usage: rmd_cases.py OUT_DIR
"""

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from ogcmodel import short  # noqa: E402

SEED = "rmd-cases"
CASE_WORDS = 16
QMS = (1, 2, 4, 6, 8)

# Flags of word 10
READ_ERR = 1
WRITE_ERR = 2
OTHER_ID = 4
NO_GAPS = 8

# Points of a job where the testbench aborts or resets it (word 11 and 12)
BEFORE_CMD = 1
IN_BEATS = 2
DECIDING = 3
DECIDED = 4
WRITE_CMD = 5
WRITE_SENT = 6
DONE_WAIT = 7
IDLE = 8
# DECIDING, this many cycles before the decision of an earlier job of the same A
BEFORE_DECISION = 9


class Cases:
    def __init__(self, rng):
        self.rng = rng
        self.words = []
        self.llrs = []
        self.names = []
        self.count_a = [0] * 12

    def add(self, name, a, qm, scale, llrs, flags=0, abort=(0, 0), reset=(0, 0),
            in_addr=None, out_addr=None, job_id=None):
        rng = self.rng
        e = len(llrs)
        assert a <= e <= 8192 and all(-128 <= v <= 127 for v in llrs)
        if in_addr is None:
            in_addr = rng.randrange(0, 1 << 36) * 16 + rng.randrange(16)
        if out_addr is None:
            out_addr = rng.randrange(0, 1 << 36) * 16 + rng.randrange(16)
        if job_id is None:
            job_id = rng.randrange(16)
        result = short.decode(list(llrs), a, qm, scale)
        payload = short.payload_bytes(result.bits)
        value = int.from_bytes(payload, "little")
        assert len(payload) == (a + 7) // 8 and value == result.value < (1 << a)
        assert 0 <= result.margin and 0 <= result.corr <= 992 and result.margin <= 1984
        self.words.extend([
            a, qm, e, scale, job_id, len(self.llrs),
            in_addr & 0xFFFFFFFF, in_addr >> 32, out_addr & 0xFFFFFFFF, out_addr >> 32,
            flags, abort[0] | (abort[1] << 8), reset[0] | (reset[1] << 8),
            value, result.corr, result.margin])
        self.llrs.extend(v & 0xFF for v in llrs)
        self.names.append("%s: A=%d Qm=%d E=%d SCALE=%d -> v=%d CORR=%d MARGIN=%d" % (
            name, a, qm, e, scale, value, result.corr, result.margin))
        self.count_a[a] += 1
        return result

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "cases.hex"), "w") as f:
            f.write("%08x\n" % len(self.names))
            for w in self.words:
                f.write("%08x\n" % w)
        with open(os.path.join(out, "llrs.hex"), "w") as f:
            for v in self.llrs:
                f.write("%02x\n" % v)
        with open(os.path.join(out, "names.txt"), "w") as f:
            for i, name in enumerate(self.names):
                f.write("%d %s\n" % (i, name))


def codes():
    """Every A with every QM it reads, QM 1 standing in for A of 3 or more."""
    for a in (1, 2):
        for qm in QMS:
            yield a, qm
    for a in range(3, 12):
        yield a, 1


def main():
    out = sys.argv[1]
    rng = random.Random(SEED)
    cases = Cases(rng)
    sent_ok = [0, 0]

    def noisy(a, qm, e, amplitude, noise):
        """LLRs of a random payload, positive for 0, with uniform noise."""
        bits = [rng.randint(0, 1) for _ in range(a)]
        tx = short.transmit_bits(bits, qm, e)
        llrs = []
        for bit in tx:
            if bit is None:
                value = rng.randint(-128, 127)
            else:
                value = (amplitude if bit == 0 else -amplitude) + rng.randint(-noise, noise)
            llrs.append(max(-128, min(127, value)))
        return bits, llrs

    def random_llrs(e, low=-128, high=127):
        return [rng.randint(low, high) for _ in range(e)]

    def random_e():
        pick = rng.random()
        if pick < 0.6:
            return rng.randint(1, 64)
        if pick < 0.9:
            return rng.randint(65, 1024)
        return rng.randint(1025, 8192)

    # Every A and QM with a clean codeword
    for a, qm in codes():
        e = rng.randint(max(a, 40), 200)
        bits, llrs = noisy(a, qm, e, 20, 10)
        result = cases.add("codeword", a, qm, rng.randint(0, 3), llrs)
        sent_ok[0] += 1
        sent_ok[1] += result.bits == bits

    # E below 32, E = A and E = 32
    for a, qm in codes():
        p = short.coded_length(a, qm)
        for e in sorted({a, max(a, p - 1), max(a, rng.randint(a, 31)), 32}):
            bits, llrs = noisy(a, qm, e, 30, 40)
            cases.add("short E", a, qm, rng.randint(0, 2), llrs)

    # Review case: A = 1, QM = 1, E = 40 of +127, which wraps a 13-bit sum
    cases.add("full scale +127 E=40", 1, 1, 0, [127] * 40)

    # Full-scale LLRs at E = 8192 with P = 1, 3 and 32
    full_scale = (("+127", lambda k: 127), ("-128", lambda k: -128),
                  ("alternating", lambda k: 127 if k % 2 == 0 else -128))
    for a, qm in ((1, 1), (2, 1), (3, 1), (11, 1)):
        for label, level in full_scale:
            for scale in (0, 7):
                cases.add("full scale %s P=%d" % (label, short.coded_length(a, qm)), a, qm,
                          scale, [level(k) for k in range(8192)])

    # Alternating pairs at P = 1 and 3 give sums near zero after 8192 LLRs
    for a in (1, 2):
        cases.add("full scale pairs", a, 1, 0, [127 if k % 4 < 2 else -128 for k in range(8192)])

    # Ties: zero LLRs at every A and QM, and opposite LLRs that cancel
    for a, qm in codes():
        e = rng.randint(a, 100)
        cases.add("zero LLRs", a, qm, rng.randint(0, 7), [0] * e)
    for a, qm in ((1, 1), (1, 4), (2, 1), (2, 6)):
        p = short.coded_length(a, qm)
        half = [rng.randint(-127, 127) for _ in range(p * 3)]
        cases.add("cancelling LLRs", a, qm, 0, half + [-v for v in half])
    cases.add("tie of payloads 1 and 2", 2, 1, 0, [5, 5, -10])
    cases.add("tie of payloads 1 and 2 with y", 2, 2, 1, [5, 5, -10, 5, 5, -10] * 2)
    cases.add("tie of payloads 0 and 1", 1, 2, 0, [9, -9])

    # Sparse LLRs, where many payloads share the largest correlation
    for a in range(3, 12):
        for count in (1, 2, 3):
            llrs = [0] * 32
            for position in rng.sample(range(32), count):
                llrs[position] = rng.choice((-1, 1)) * rng.randint(1, 9)
            cases.add("sparse LLRs", a, 1, 0, llrs)

    # Random cases at every A, some saturating
    for a, qm in codes():
        count = 4 if a <= 2 else 10
        for index in range(count):
            e = max(a, random_e())
            scale = rng.randint(0, 7)
            if index % 2:
                bits, llrs = noisy(a, qm, e, rng.randint(1, 127), rng.randint(0, 127))
            else:
                llrs = random_llrs(e)
            # QM is read only for A of 1 or 2
            if index == count - 1:
                qm = rng.choice(QMS) if a <= 2 else rng.randrange(16)
            cases.add("random", a, qm, scale, llrs)

    # Gaps left out, and addresses at the ends of the range
    for a, qm in ((1, 8), (2, 4), (7, 1), (11, 1)):
        bits, llrs = noisy(a, qm, 8192 - rng.randint(0, 15), 3, 100)
        cases.add("no gaps", a, qm, 5, llrs, flags=NO_GAPS)
    bits, llrs = noisy(9, 1, 333, 10, 20)
    cases.add("top addresses", 9, 1, 1, llrs, in_addr=(1 << 40) - 333, out_addr=(1 << 40) - 2)
    bits, llrs = noisy(4, 1, 17, 10, 20)
    cases.add("zero addresses", 4, 1, 1, llrs, in_addr=0, out_addr=0)

    # Read and write errors, each followed by a plain job
    for a, qm, e in ((1, 2, 1), (2, 8, 100), (6, 1, 16), (11, 1, 2000)):
        bits, llrs = noisy(a, qm, e, 40, 30)
        cases.add("read error", a, qm, 1, llrs, flags=READ_ERR)
        bits, llrs = noisy(a, qm, e, 40, 30)
        cases.add("write error", a, qm, 1, llrs, flags=WRITE_ERR)
        bits, llrs = noisy(a, qm, 50, 40, 30)
        cases.add("after errors", a, qm, 0, llrs)

    # Aborts at every point, each followed by a plain job
    aborts = [
        (IDLE, 2, 5, 1, 100), (BEFORE_CMD, 1, 3, 1, 300), (BEFORE_CMD, 4, 1, 4, 20),
        (IN_BEATS, 0, 8, 1, 900), (IN_BEATS, 1, 2, 6, 64), (IN_BEATS, 20, 11, 1, 2000),
        (IN_BEATS, 55, 5, 1, 900), (IN_BEATS, 511, 10, 1, 8192),
        (DECIDING, 1, 11, 1, 200), (DECIDING, 1, 7, 1, 33), (DECIDING, 3, 4, 1, 90),
        (DECIDING, 1, 2, 1, 48),
        (BEFORE_DECISION, 1, 1, 2, 60), (BEFORE_DECISION, 1, 6, 1, 60),
        (BEFORE_DECISION, 1, 11, 1, 60), (BEFORE_DECISION, 2, 9, 1, 60),
        (DECIDED, 0, 1, 8, 100), (DECIDED, 0, 2, 2, 100), (DECIDED, 0, 9, 1, 100),
        (DECIDED, 0, 11, 1, 100),
        (WRITE_CMD, 0, 3, 1, 80), (WRITE_CMD, 1, 10, 1, 80),
        (WRITE_SENT, 0, 1, 1, 80), (WRITE_SENT, 0, 11, 1, 80),
        (DONE_WAIT, 0, 6, 1, 80),
    ]
    for point, param, a, qm, e in aborts:
        bits, llrs = noisy(a, qm, e, 30, 30)
        cases.add("abort at %d.%d" % (point, param), a, qm, 2, llrs, abort=(point, param))
        if point == WRITE_SENT:
            bits, llrs = noisy(a, qm, e, 30, 30)
            cases.add("abort at %d.%d, write error" % (point, param), a, qm, 2, llrs,
                      abort=(point, param), flags=WRITE_ERR)
        bits, llrs = noisy(a, qm, rng.randint(a, 120), 30, 30)
        cases.add("after abort", a, qm, 0, llrs)

    # Aborts that name another job
    for point, param, a, qm, e in ((BEFORE_CMD, 2, 3, 1, 50), (IN_BEATS, 3, 8, 1, 300),
                                    (DECIDING, 1, 11, 1, 64), (BEFORE_DECISION, 1, 7, 1, 40),
                                    (DECIDED, 0, 1, 6, 40),
                                    (WRITE_CMD, 0, 5, 1, 40), (WRITE_SENT, 0, 2, 4, 40),
                                    (DONE_WAIT, 0, 10, 1, 40)):
        bits, llrs = noisy(a, qm, e, 30, 30)
        cases.add("abort of another job at %d.%d" % (point, param), a, qm, 1, llrs,
                  abort=(point, param), flags=OTHER_ID)

    # Reset in the beats, in the decision and in the write, each with a job right after
    for point, param, a, qm, e in ((IN_BEATS, 30, 9, 1, 1500), (DECIDING, 2, 11, 1, 500),
                                    (WRITE_SENT, 0, 2, 2, 70)):
        bits, llrs = noisy(a, qm, e, 30, 30)
        cases.add("reset at %d.%d" % (point, param), a, qm, 1, llrs, reset=(point, param))
        bits, llrs = noisy(a, qm, rng.randint(a, 300), 30, 30)
        cases.add("after reset", a, qm, 3, llrs)

    cases.write(out)
    print("rmd cases: %d jobs, %d LLR bytes written to %s" % (
        len(cases.names), len(cases.llrs), out))
    print("jobs by A: %s" % ", ".join("%d: %d" % (a, cases.count_a[a]) for a in range(1, 12)))
    print("codeword cases decided as sent: %d of %d" % (sent_ok[1], sent_ok[0]))


if __name__ == "__main__":
    main()
