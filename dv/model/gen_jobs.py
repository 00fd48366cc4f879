#!/usr/bin/env python3
"""Job-file writer for the top-level testbench."""

import argparse
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ogcmodel import job as jobmodel  # noqa: E402
from ogcmodel import short  # noqa: E402
from ogcmodel.construct import construct, uci_params  # noqa: E402
from ogcmodel.crc import attach_crc  # noqa: E402
from ogcmodel.encoder import encode_block, encode_uci  # noqa: E402
from ogcmodel.job import (BUILDS, OP_DECODE, OP_ENC_BCH, OP_ENC_DCI, make_descriptor,  # noqa: E402
                          pack_bits, record_key, run_job)
from ogcmodel.ratematch import channel_interleave, mother_index  # noqa: E402

CASES_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

# Named seeds
seed_directed = 7
seed_decode_mix = 11
seed_encode_mix = 12
seed_invalid_mix = 13
seed_codeword = 14
seed_steps = 15
seed_build_mix = 16
seed_leaf_mix = 17
seed_short_mix = 18
seed_invalid_short_mix = 19

# Descriptor word 0 bit 7, and the share of random decodes that set it
LEAF_BIT = 1 << 7
LEAF_SHARE = 1 / 3

# Build combinations by name, as the Makefile names them
BUILD_MIX_CASES = "build_mix.cases"
COMBINATIONS = {"default": (1, 1, 8), "small": (0, 0, 4)}
for _enc in (1, 0):
    for _comb in (1, 0):
        for _max_l in (8, 4):
            COMBINATIONS.setdefault(f"enc{_enc}-comb{_comb}-l{_max_l}", (_enc, _comb, _max_l))

DECODE_MIX_JOBS = 120
ENCODE_MIX_JOBS = 80
INVALID_MIX_JOBS = 40
SHORT_MIX_JOBS = 60
INVALID_SHORT_MIX_JOBS = 30
WANT_ATTEMPTS = 300

DEFAULTS = {
    "op": "decode", "A": 40, "E": 200, "L": 8, "ibil": 1, "scale": 0, "snr": 3.0, "llr_scale": 2.0,
    "want": "any", "llr": "awgn", "rnti": 0, "comb_op": 0, "comb_ctx": 0, "opcode": None,
    "ring": None, "cycles": None, "codeword": None, "twin": None, "adapt": 0, "cycle_twins": 0, "leaf": 0,
    "qm": 1,
}
OPCODES = {"decode": OP_DECODE, "dci": OP_ENC_DCI, "bch": OP_ENC_BCH}

# CYCLES bound of a short-code decode (interface specification, Short-code decoding)
SHORT_CYCLES_MAX = 300
SHORT_LLR_STYLES = ("awgn", "zero", "random", "inverted")
REVIEW_COPIES = [100, 100, -100, -60]


def parse_value(text):
    for kind in (int, float):
        try:
            return kind(text, 0) if kind is int else kind(text)
        except ValueError:
            pass
    return text


def read_cases(path):
    """Return (name, fields) for every line of a directed case list."""
    cases = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, *items = line.split()
            # Keep the fields of a search case for the search writer
            if "op=search" in items:
                cases.append((name, {"op": "search", "items": [item for item in items if item != "op=search"],
                                     "where": f"{path}:{number}"}))
                continue
            fields = dict(DEFAULTS)
            for item in items:
                key, sep, value = item.partition("=")
                if not sep or key not in DEFAULTS:
                    raise SystemExit(f"{path}:{number}: bad field '{item}'")
                fields[key] = parse_value(value)
            cases.append((name, fields))
    return cases


def bpsk_llrs(rng, bits, snr_db, llr_scale):
    """Return 8-bit LLRs of BPSK bits over AWGN at Es/N0 = snr_db."""
    sigma = np.sqrt(0.5 / 10 ** (snr_db / 10))
    received = 1.0 - 2.0 * np.asarray(bits, dtype=float) + sigma * rng.standard_normal(len(bits))
    return np.clip(np.round(received * 2 / sigma ** 2 * llr_scale), -127, 127).astype(np.int64)


def review_llrs(payload, E, ibil):
    """Give the copies of every mother bit the values +100, +100, -100, -60 toward the bit."""
    params = uci_params(payload.size, E)
    _, code, codeword = encode_block(attach_crc(payload, params.crc_len), E, params.n_pc, True, False, False)
    positions = mother_index(E, code.N, params.K)
    copy = np.arange(E) // code.N
    values = np.array(REVIEW_COPIES)[copy % 4] * (1 - 2 * codeword[positions].astype(np.int64))
    return channel_interleave(values) if ibil else values


def codeword_payload(fields):
    """Return the payload of a case, fixed by its codeword label when it has one."""
    if fields["codeword"] is None:
        return None
    return np.random.default_rng([seed_codeword, fields["codeword"]]).integers(0, 2, fields["A"]).astype(np.uint8)


def is_short(fields):
    return fields["op"] == "decode" and jobmodel.SHORT_A_MIN <= fields["A"] <= jobmodel.SHORT_A_MAX


def short_input(fields, rng):
    """Return (E input bytes, sent payload) of a short-code decode case.

    The payload goes through ``short.transmit_bits``. An x position carries
    a random bit, so its LLR is random, and a y position carries c0. A QM
    that A = 1 or 2 cannot use gives random LLRs and no payload.
    """
    A, E, qm = fields["A"], fields["E"], fields["qm"]
    style = fields["llr"]
    if style not in SHORT_LLR_STYLES:
        raise SystemExit(f"llr={style} does not apply to a short-code decode")
    if style == "zero":
        return bytes(E), None
    if style == "random" or (A <= 2 and qm not in short.QM_VALUES):
        return rng.integers(-127, 128, E).astype(np.int8).tobytes(), None
    payload = rng.integers(0, 2, A).astype(np.uint8)
    if fields["codeword"] is not None:
        payload = codeword_payload(fields)
    sent = short.transmit_bits(payload.tolist(), qm, E)
    bits = np.array([int(rng.integers(0, 2)) if bit is None else bit for bit in sent], dtype=np.int64)
    if style == "inverted":
        llrs = 127 * (2 * bits - 1)
    else:
        llrs = bpsk_llrs(rng, bits, fields["snr"], fields["llr_scale"])
    return np.clip(llrs, -127, 127).astype(np.int8).tobytes(), payload


def decode_input(fields, rng):
    """Return the E input bytes of a decode case."""
    A, E = fields["A"], fields["E"]
    if E < 1 or E > jobmodel.E_MAX:
        return b""
    if is_short(fields):
        return short_input(fields, rng)[0]
    style = fields["llr"]
    encodable = 12 <= A <= jobmodel.DEC_A_MAX
    if encodable:
        params = uci_params(A, E)
        encodable = params.K_r + params.n_pc <= params.E_r
    if style == "zero":
        llrs = np.zeros(E, dtype=np.int64)
    elif style == "random" or not encodable:
        llrs = rng.integers(-127, 128, E)
    else:
        payload = rng.integers(0, 2, A).astype(np.uint8)
        if fields["codeword"] is not None:
            payload = codeword_payload(fields)
        if style == "review":
            llrs = review_llrs(payload, E, fields["ibil"])
        else:
            sent = encode_uci(payload, E, bool(fields["ibil"]))
            if style == "inverted":
                llrs = 127 * (2 * sent.astype(np.int64) - 1)
            else:
                llrs = bpsk_llrs(rng, sent, fields["snr"], fields["llr_scale"])
            half = uci_params(A, E).E_r
            if style == "first_bad":
                llrs[:half] = rng.integers(-4, 5, half)
            elif style == "second_bad":
                llrs[half:] = rng.integers(-4, 5, E - half)
    return np.clip(llrs, -127, 127).astype(np.int8).tobytes()


def make_job(fields, rng):
    """Return (descriptor words 0 to 3, input bytes) of one case."""
    op = fields["op"]
    opcode = fields["opcode"] if fields["opcode"] is not None else OPCODES.get(op, 0)
    log2l = {1: 0, 2: 1, 4: 2, 8: 3}[fields["L"]]
    # QM goes only into short-code descriptors, so that other descriptors stay as they were
    qm = fields["qm"] if opcode == OP_DECODE and is_short(fields) else 0
    words = make_descriptor(opcode, A=fields["A"], E=fields["E"], log2l=log2l, ibil=fields["ibil"],
                            scale=fields["scale"], comb_op=fields["comb_op"], comb_ctx=fields["comb_ctx"],
                            rnti=fields["rnti"], adapt=fields["adapt"], qm=qm)
    if fields["leaf"]:
        words[0] |= LEAF_BIT
    if opcode == OP_DECODE:
        data = decode_input(fields, rng)
    else:
        data = pack_bits(rng.integers(0, 2, fields["A"]).astype(np.uint8))
    return words, data


# Outcomes of adaptive decodes: the codewords whose first pass fails, and whether their retries pass
ADAPT_WANTS = {
    "first_pass": ((), None),
    "retry_pass": ("all", True),
    "retry_fail": ("all", False),
    "retry_cw0_only": ((0,), True),
    "retry_cw1_only": ((1,), True),
    "retry_both": ((0, 1), True),
    "retry_both_fail": ((0, 1), False),
}


def adapt_wanted(want, words, data, store):
    """Return True when an ADAPT decode has the wanted passes on every build that runs it.

    The first pass is the same on both builds. A retry must pass (or fail)
    on every build that decodes the codeword a second time.
    """
    if not jobmodel.parse_descriptor(words).adapt:
        raise SystemExit(f"want={want} needs adapt=1")
    failing, retry_passes = ADAPT_WANTS[want]
    outcomes = [run_job(list(words), data, build, store.copy() if store else None) for build in BUILDS.values()]
    outcomes = [outcome for outcome in outcomes if outcome.first]
    if not outcomes:
        return False
    first_fail = tuple(index for index, result in enumerate(outcomes[0].first) if not result.crc_pass)
    if failing == "all":
        failing = tuple(range(len(outcomes[0].first)))
    elif any(index >= len(outcomes[0].first) for index in failing):
        raise SystemExit(f"want={want} needs a segmented job")
    if first_fail != failing:
        return False
    for outcome in outcomes:
        for index in failing:
            if outcome.retry & (jobmodel.RETRY0 << index) and outcome.codewords[index].crc_pass != retry_passes:
                return False
    return True


def wanted(outcome, want, words=None, data=None, store=None, fields=None):
    if want == "any":
        return True
    if jobmodel.is_short(outcome) and want != "tie":
        raise SystemExit(f"want={want} does not apply to a short-code decode")
    if want in ADAPT_WANTS:
        return adapt_wanted(want, words, data, store)
    if want in ("alone_fail", "comb_pass", "comb_fail"):
        alone = list(words)
        alone[0] &= ~0x3000
        if run_job(alone, data, BUILDS["default"]).status != jobmodel.ST_CRC_FAIL:
            return False
        combined = run_job(words, data, BUILDS["default"], store.copy())
        if want == "comb_pass":
            payload = codeword_payload(fields)
            return combined.status == jobmodel.ST_OK and (payload is None or combined.out == pack_bits(payload))
        if want == "comb_fail":
            return combined.status == jobmodel.ST_CRC_FAIL
        return True
    if want == "tie":
        return jobmodel.is_short(outcome) and outcome.margin == 0
    if want == "seg_one_fail":
        return outcome.crc in (jobmodel.CRC0 | jobmodel.SEG, jobmodel.CRC1 | jobmodel.SEG)
    if not outcome.codewords:
        return False
    result = outcome.codewords[0]
    live = np.flatnonzero(result.live)
    if want == "crc_pass":
        return result.crc_pass
    if want == "no_pass":
        return not result.crc_pass
    if want == "multi_pass":
        return int(result.crc_ok.sum()) >= 2
    if want == "pass_not_best":
        return result.crc_pass and result.metrics[result.slot] > result.metrics[live].min()
    raise SystemExit(f"unknown want '{want}'")


def build_case(name, fields, seed, store=None):
    """Return (words, data) of a case, drawing noise until its outcome is the wanted one.

    ``store`` is the combining store that the job will meet, for the
    combining outcomes.
    """
    if fields["op"] == "search":
        raise SystemExit(f"{fields['where']}: a search case is not allowed here")
    for attempt in range(WANT_ATTEMPTS):
        rng = np.random.default_rng([seed, zlib.crc32(name.encode()), attempt])
        words, data = make_job(fields, rng)
        if fields["want"] == "any":
            return words, data
        outcome = run_job(words, data, BUILDS["default"], store.copy() if store else None)
        if wanted(outcome, fields["want"], words, data, store or jobmodel.CombStore(), fields):
            return words, data
    raise SystemExit(f"{name}: no draw gave '{fields['want']}' in {WANT_ATTEMPTS} attempts")


def hex_lines(data):
    for start in range(0, len(data), 32):
        yield " ".join(f"{byte:02x}" for byte in data[start:start + 32])


class JobWriter:
    """Write jobs with the build line only where the build changes."""

    def __init__(self, path, header):
        self.handle = open(path, "w")
        self.build = None
        self.count = 0
        for line in header:
            self.handle.write(f"# {line}\n")

    def write(self, name, words, data, ring=None, cycles=None, cycle_twins=False):
        results = {build: run_job(list(words), data, BUILDS[build]) for build in ("default", "small")}
        twins = {build: cycle_twins_of(name, words, data, BUILDS[build], results[build]) if cycle_twins else None
                 for build in results}
        same = all(record_key(results["default"]) == record_key(results[b]) and twins["default"] == twins[b]
                   for b in results)
        targets = [("any", results["default"])] if same and cycles is None else list(results.items())
        for build, result in targets:
            own = twins["default" if build == "any" else build]
            sums = [twin[0] for twin in own] if own else None
            self.emit(name, words, data, build, result, ring, cycles if build != "small" else None, sums=sums)
        if cycle_twins:
            self.write_twins(twins, ring)
        return results["default"]

    def write_twins(self, twins, ring):
        """Write each twin once, under the builds whose sums name it."""
        names = []
        for build in ("default", "small"):
            for twin in twins[build] or []:
                if twin[0] not in names:
                    names.append(twin[0])
        for twin_name in names:
            holders = {build: twin for build in twins for twin in twins[build] or [] if twin[0] == twin_name}
            twin_words, twin_data = next(iter(holders.values()))[1:]
            results = {build: run_job(list(twin_words), twin_data, BUILDS[build]) for build in holders}
            if len(holders) == 2 and record_key(results["default"]) == record_key(results["small"]):
                results = {"any": results["default"]}
            for build, result in results.items():
                self.emit(twin_name, twin_words, twin_data, build, result, ring, None)

    def emit_head(self, name, words, data, build, ring, result):
        """Write a job's descriptor, input and expected status, CRC flags and output; return its words."""
        out = self.handle
        if build != self.build:
            out.write(f"build {build}\n")
            self.build = build
        words = list(words)
        words[1] = zlib.crc32(name.encode()) & 0xFFFFFFFF
        out.write(f"job {name}\n")
        out.write(f"ring {self.count % 4 if ring is None else ring}\n")
        out.write("desc " + " ".join(f"{w & 0xFFFFFFFF:08x}" for w in words) + "\n")
        out.write(f"in {len(data)}\n")
        for line in hex_lines(data):
            out.write(line + "\n")
        out.write(f"expect_status {result.status}\n")
        out.write(f"expect_crc {result.crc}\n")
        out.write(f"expect_out {len(result.out)}\n")
        for line in hex_lines(result.out):
            out.write(line + "\n")
        return words

    def emit(self, name, words, data, build, result, ring, cycles, twin=None, sums=None):
        out = self.handle
        words = self.emit_head(name, words, data, build, ring, result)
        desc = jobmodel.parse_descriptor(words)
        short_code = desc.opcode == OP_DECODE and jobmodel.SHORT_A_MIN <= desc.A <= jobmodel.SHORT_A_MAX
        if short_code:
            out.write(f"expect_word3 {jobmodel.word3(result):08x}\n")
            if result.status == jobmodel.ST_OK:
                cycles = SHORT_CYCLES_MAX if cycles is None else min(cycles, SHORT_CYCLES_MAX)
        out.write(f"expect_abort {'full' if len(jobmodel.abort_outputs(result)) > 1 else 'none'}\n")
        if desc.adapt or result.retry:
            out.write(f"expect_retry {result.retry}\n")
        if sums:
            out.write(f"expect_cycles_sum {' '.join(sums)}\n")
        if cycles is not None:
            out.write(f"expect_cycles_max {cycles}\n")
        if twin is not None and result.status in (jobmodel.ST_OK, jobmodel.ST_CRC_FAIL):
            out.write(f"expect_cycles_twin {twin}\n")
        out.write("end\n")
        self.count += 1

    def close(self):
        self.handle.close()


def cycle_twins_of(name, words, data, build, result):
    """Return (name, words, data) of the one-pass twins whose CYCLES add up to those of an ADAPT decode.

    The first twin is the job without ADAPT at its own L. A retried codeword
    adds a twin at MAX_L on the same channel LLRs: the whole job when it has
    one codeword, and a plain one-codeword job on that codeword's half of
    the input (A = ceil(A / 2), E = floor(E / 2), the same code) when the job
    is segmented. A job that does not decode, or that combines, has none.
    """
    desc = jobmodel.parse_descriptor(words)
    if desc.opcode != OP_DECODE or not desc.adapt or desc.comb_op or desc.A <= jobmodel.SHORT_A_MAX:
        return None
    if result.status not in (jobmodel.ST_OK, jobmodel.ST_CRC_FAIL):
        return None
    log2_max = build.max_l.bit_length() - 1
    plain = list(words)
    plain[0] &= ~(1 << 11)
    twins = [(f"{name}_twin_l{1 << desc.log2l}", plain, data)]
    params = uci_params(desc.A, desc.E)
    for index in range(params.segments):
        if not result.retry & (jobmodel.RETRY0 << index):
            continue
        if not params.segmented:
            again = make_descriptor(OP_DECODE, A=desc.A, E=desc.E, log2l=log2_max, ibil=desc.ibil, scale=desc.scale)
            again[0] |= words[0] & LEAF_BIT
            twins.append((f"{name}_twin_l{build.max_l}", again, data))
            continue
        if uci_params(params.A_r, params.E_r).segmented:
            raise SystemExit(f"{name}: one codeword of A = {params.A_r}, E = {params.E_r} would be segmented again")
        part = data[index * params.E_r:(index + 1) * params.E_r]
        again = make_descriptor(OP_DECODE, A=params.A_r, E=params.E_r, log2l=log2_max, ibil=desc.ibil,
                                scale=desc.scale)
        again[0] |= words[0] & LEAF_BIT
        twins.append((f"{name}_twin_cw{index}_l{build.max_l}", again, part))
    return twins


ARM_KINDS = ("read_error", "write_error", "abort_prefetch", "abort_spill", "abort_queued", "reset_spill")


class StepWriter(JobWriter):
    """Write a step file: jobs in order with register steps between them.

    Each build keeps its own combining store. Jobs on one context must share
    a ring and the ticks between their post and the next sync must come
    after a wait for the context to be busy, so the model's order is the
    block's order. A context is busy from its job's post to the next sync.
    """

    def __init__(self, path, header):
        super().__init__(path, header)
        self.stores = {build: jobmodel.CombStore() for build in BUILDS}
        self.pending = {build: {} for build in BUILDS}
        self.armed = None
        self.last_job = None

    def step_job(self, name, fields, seed):
        words, data = build_case(name, fields, seed, self.stores["default"])
        results = {}
        for build in BUILDS:
            store = self.stores[build]
            before = store.copy()
            result = run_job(list(words), data, BUILDS[build], store)
            desc = jobmodel.parse_descriptor(words)
            moved = desc.opcode == OP_DECODE and desc.comb_op and result.status not in (
                jobmodel.ST_INVALID, jobmodel.ST_COMB_ERR)
            armed = self.armed if build == "default" else None
            if armed and not moved:
                raise SystemExit(f"{name}: '{armed}' needs a combining job that moves data")
            if armed == "read_error":
                result = jobmodel.JobResult(jobmodel.ST_READ_ERR, 0, b"", [])
                store.free(desc.comb_ctx)
            elif armed == "write_error":
                result = jobmodel.JobResult(jobmodel.ST_WRITE_ERR, result.crc, result.out, result.codewords,
                                            result.retry, result.first)
                store.free(desc.comb_ctx)
            elif armed == "abort_queued":
                result = jobmodel.JobResult(jobmodel.ST_ABORTED, 0, b"", [])
                self.stores[build] = store = before
                moved = False
            elif armed == "reset_spill":
                self.stores[build] = store = jobmodel.CombStore()
                self.pending[build] = {}
                moved = False
            if moved:
                self.pending[build].setdefault(desc.comb_ctx, desc.comb_op)
                store.claim(desc.comb_ctx)
            if build == "default":
                self.last_job = (words, before, result)
            results[build] = result
        self.armed = None
        same = record_key(results["default"]) == record_key(results["small"])
        targets = [("any", results["default"])] if same else list(results.items())
        for build, result in targets:
            self.emit(name, words, data, build, result, fields["ring"], None, fields["twin"])
        return results["default"]

    def command(self, text, build="any"):
        if build != self.build:
            self.handle.write(f"build {build}\n")
            self.build = build
        self.handle.write(text + "\n")

    def step_sync(self):
        for build in BUILDS:
            for ctx in self.pending[build]:
                self.stores[build].release(ctx)
            self.pending[build] = {}
        self.command("sync")

    def step_tick(self, count):
        for build in BUILDS:
            for _ in range(count):
                self.stores[build].slot_tick()
        self.command(f"tick {count}")

    def step_timeout(self, value):
        for build in BUILDS:
            self.stores[build].timeout = value
        self.command(f"timeout {value}")

    def ctx_line(self, build, ctx):
        if build == "small":
            return f"ctx {ctx} 00000000 ffffffff 00000000 ffffffff"
        store = self.stores[build]
        if ctx in self.pending[build]:
            # While a job runs only busy is fixed, and valid too when the job accumulates
            if self.pending[build][ctx] == 2:
                mask = jobmodel.CTX_VALID | jobmodel.CTX_BUSY
            else:
                mask = jobmodel.CTX_BUSY
            return f"ctx {ctx} {mask:08x} {mask:08x} 00000000 00000000"
        state, mask, tick, tick_mask = store.state(ctx)
        return f"ctx {ctx} {state:08x} {mask:08x} {tick:08x} {tick_mask:08x}"

    def step_ctx(self, ctx):
        lines = {build: self.ctx_line(build, ctx) for build in BUILDS}
        if lines["default"] == lines["small"]:
            self.command(lines["default"])
        else:
            for build in BUILDS:
                self.command(lines[build], build)

    def step_wait_busy(self, ctx):
        if ctx not in self.pending["default"]:
            raise SystemExit(f"wait_busy {ctx}: no job on the context since the last sync")
        self.command(f"wait_busy {ctx}", "default")

    def step_watch(self, ctx, ticks):
        """Give the context registers of the adaptive job just posted, while it runs and once it ends.

        From its context check to its end the context shows the job's
        fields with busy set, and its tick stays that of the last update
        before the job. ``ticks`` slot ticks come during the job, so they
        age the busy context without freeing it.
        """
        if self.last_job is None:
            raise SystemExit(f"watch {ctx}: no job before it")
        words, before, result = self.last_job
        desc = jobmodel.parse_descriptor(words)
        if not (desc.opcode == OP_DECODE and desc.adapt and desc.comb_op and desc.comb_ctx == ctx):
            raise SystemExit(f"watch {ctx}: the job before it is not an adaptive combining decode on it")
        if ctx not in self.pending["default"] or result.status not in (jobmodel.ST_OK, jobmodel.ST_CRC_FAIL):
            raise SystemExit(f"watch {ctx}: the job before it does not run to a verdict")
        if not result.retry:
            raise SystemExit(f"watch {ctx}: the job before it decodes no codeword twice")
        params = uci_params(desc.A, desc.E)
        codes = [construct(params.K_r, params.E_r, params.n_pc, True) for _ in range(params.segments)]
        key = (tuple(code.N for code in codes), desc.E, params.segmented, desc.scale)
        running = before.copy()
        running.write(ctx, key, [], desc.comb_op == 1)
        running.claim(ctx)
        run_state, run_mask, _, _ = running.state(ctx)
        if desc.comb_op == 2:
            run_tick, run_tick_mask = before.contexts[ctx].tick, jobmodel.TICK_MASK
        else:
            run_tick, run_tick_mask = 0, 0
        for build in BUILDS:
            for _ in range(ticks):
                self.stores[build].slot_tick()
        ended = self.stores["default"].copy()
        ended.release(ctx)
        end = ended.state(ctx)
        values = " ".join(f"{value:08x}" for value in (run_state, run_mask, run_tick, run_tick_mask) + end)
        self.command(f"watch {ctx} {ticks} {values}", "default")

    def step_arm(self, kind, ctx):
        if kind not in ARM_KINDS:
            raise SystemExit(f"unknown arm kind '{kind}'")
        self.armed = kind
        self.command(f"arm {kind} {ctx}", "default")


def write_steps(outdir, step_name):
    """Write the job file of a step list from dv/tests/cases."""
    path = os.path.join(CASES_DIR, step_name)
    stem = os.path.splitext(step_name)[0]
    target = os.path.join(outdir, f"{stem}.jobs")
    writer = StepWriter(target, [f"Steps from {step_name}, written by gen_jobs.py"])
    with open(path) as handle:
        lines = list(enumerate(handle, 1))
    for number, line in lines:
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        verb, *items = line.split()
        where = f"{path}:{number}"
        if verb == "job":
            name, *pairs = items
            fields = dict(DEFAULTS)
            for item in pairs:
                key, sep, value = item.partition("=")
                if not sep or key not in DEFAULTS:
                    raise SystemExit(f"{where}: bad field '{item}'")
                fields[key] = parse_value(value)
            if fields["ring"] is None:
                raise SystemExit(f"{where}: a step job needs a ring")
            result = writer.step_job(name, fields, seed_steps)
            print(f"[gen_jobs] {stem}: {name} -> {jobmodel.STATUS_NAMES[result.status]}", flush=True)
        elif verb == "sync" and not items:
            writer.step_sync()
        elif verb == "tick" and len(items) == 1:
            writer.step_tick(int(items[0], 0))
        elif verb == "timeout" and len(items) == 1:
            writer.step_timeout(int(items[0], 0))
        elif verb == "ctx" and items:
            for item in items:
                writer.step_ctx(int(item, 0))
        elif verb == "wait_busy" and len(items) == 1:
            writer.step_wait_busy(int(items[0], 0))
        elif verb == "watch" and len(items) in (1, 2):
            writer.step_watch(int(items[0], 0), int(items[1], 0) if len(items) == 2 else 0)
        elif verb == "arm" and len(items) == 2:
            writer.step_arm(items[0], int(items[1], 0))
        else:
            raise SystemExit(f"{where}: bad step '{line}'")
    if writer.pending["default"]:
        raise SystemExit(f"{path}: jobs after the last sync")
    writer.close()
    return target


def search_writer(path, header):
    """Return a job writer that also writes search jobs."""
    # Import here, because gen_search_jobs imports this module
    from gen_search_jobs import SearchWriter
    return SearchWriter(path, header)


def write_directed(outdir, list_name):
    import gen_search_jobs

    path = os.path.join(CASES_DIR, list_name)
    stem = os.path.splitext(list_name)[0]
    target = os.path.join(outdir, f"{stem}.jobs")
    writer = search_writer(target, [f"Directed jobs from {list_name}, written by gen_jobs.py",
                                    f"COMB_BUILT={jobmodel.COMB_BUILT} SEG_BUILT={jobmodel.SEG_BUILT}"])
    for name, fields in read_cases(path):
        if fields["op"] == "search":
            outcome = gen_search_jobs.write_case(writer, name, fields["items"], fields["where"])
            print(f"[gen_jobs] {stem}: {name} -> {gen_search_jobs.describe(outcome)}", flush=True)
            continue
        words, data = build_case(name, fields, seed_directed)
        result = writer.write(name, words, data, fields["ring"], fields["cycles"], bool(fields["cycle_twins"]))
        print(f"[gen_jobs] {stem}: {name} -> {jobmodel.STATUS_NAMES[result.status]}", flush=True)
    writer.close()
    return target


def combination(name):
    """Return the model build of a build combination name."""
    if name not in COMBINATIONS:
        raise SystemExit(f"unknown build combination '{name}'")
    enc, comb, max_l = COMBINATIONS[name]
    return jobmodel.Build(name, bool(enc), bool(comb), max_l)


def write_build_mixes(outdir, names):
    """Write the job mix of each named build combination, every job as that build expects it.

    The jobs are drawn once against the default build, so every combination
    runs the same descriptors and inputs. Each file is for its own build
    only, and its jobs are written under ``build any`` because the
    testbench knows only the two shipped builds by name.
    """
    import gen_search_jobs

    builds = [combination(name) for name in names]
    path = os.path.join(CASES_DIR, BUILD_MIX_CASES)
    writers = []
    for name in names:
        enc, comb, max_l = COMBINATIONS[name]
        writer = search_writer(os.path.join(outdir, f"build_mix_{name}.jobs"),
                               [f"Job mix of build {name} (ENABLE_ENC={enc} ENABLE_COMB={comb} MAX_L={max_l}) "
                                f"from {BUILD_MIX_CASES}, written by gen_jobs.py", "For this build only"])
        writer.build = "any"
        writer.handle.write("build any\n")
        writers.append(writer)
    draw_store = jobmodel.CombStore()
    stores = [jobmodel.CombStore() for _ in names]
    for case_name, fields in read_cases(path):
        if fields["op"] == "search":
            words, data, ring = gen_search_jobs.case_job(case_name, fields["items"], fields["where"])
            statuses = []
            for build, writer in zip(builds, writers):
                outcome = gen_search_jobs.SearchOutcome(words, data, build)
                writer.emit_search(case_name, words, data, "any", outcome, ring, None)
                statuses.append(f"{build.name} {gen_search_jobs.describe(outcome)}")
            print(f"[gen_jobs] build mixes: {case_name} -> {', '.join(statuses)}", flush=True)
            continue
        words, data = build_case(case_name, fields, seed_build_mix, draw_store)
        run_job(list(words), data, BUILDS["default"], draw_store)
        statuses = []
        for build, writer, store in zip(builds, writers, stores):
            result = run_job(list(words), data, build, store)
            writer.emit(case_name, words, data, "any", result, fields["ring"], None)
            statuses.append(f"{build.name} {jobmodel.STATUS_NAMES[result.status]}")
        print(f"[gen_jobs] build mixes: {case_name} -> {', '.join(statuses)}", flush=True)
    for writer in writers:
        writer.close()
    return [writer.handle.name for writer in writers]


def log_uniform(rng, low, high):
    return int(round(np.exp(rng.uniform(np.log(low), np.log(high)))))


def random_decode_fields(rng):
    fields = dict(DEFAULTS)
    A = int(rng.integers(12, 20)) if rng.random() < 0.3 else log_uniform(rng, 20, 1012)
    params = uci_params(A, 1000)
    low = params.K + params.n_pc
    E = log_uniform(rng, low, min(8192, max(low, 8 * low)))
    if uci_params(A, E).segmented:
        E = min(E, 1087)
    fields.update(A=A, E=E, L=int(rng.choice([1, 2, 4, 8])), ibil=int(rng.random() < 0.9))
    scale = int(rng.integers(0, 4))
    eb_n0 = rng.uniform(-1.0, 5.0)
    fields.update(scale=scale, llr_scale=2.0 * 2 ** scale, snr=eb_n0 + 10 * np.log10(params.K / E))
    if rng.random() < 0.1:
        fields["llr"] = "random"
    return fields


def random_short_fields(rng):
    """Return the fields of a random short-code decode.

    E runs from A to 1,024, and to 8,192 in one job of ten. QM takes every
    modulation order, and for the block code, which ignores it, any value
    in one job of five. The fields that the decode ignores are drawn too.
    Eb/N0 is drawn from 4 to 10 dB, and ``llr_scale`` aims the mean of a
    position's sum after the SCALE shift at about 16, so that most jobs
    decode their payload.
    """
    fields = dict(DEFAULTS)
    A = int(rng.integers(jobmodel.SHORT_A_MIN, jobmodel.SHORT_A_MAX + 1))
    E = log_uniform(rng, 1025, 8192) if rng.random() < 0.1 else log_uniform(rng, A, 1024)
    qm = int(rng.choice(short.QM_VALUES))
    if A >= 3 and rng.random() < 0.2:
        qm = int(rng.integers(0, 16))
    scale = int(rng.integers(0, 4))
    fields.update(A=A, E=E, qm=qm, scale=scale, L=int(rng.choice([1, 2, 4, 8])), ibil=int(rng.random() < 0.5),
                  adapt=int(rng.random() < 0.2), comb_ctx=int(rng.integers(0, 32)))
    snr = rng.uniform(4.0, 10.0) + 10 * np.log10(A / E)
    copies = E / short.coded_length(A, qm if A <= 2 else 1)
    fields.update(snr=snr, llr_scale=short_llr_scale(snr, copies, scale))
    return fields


def short_llr_scale(snr_db, copies, scale, target=16.0):
    """Return the LLR scale that gives a position sum of mean ``target`` after the SCALE shift."""
    mean_llr = 4 * 10 ** (snr_db / 10)
    return float(np.clip(target * 2 ** scale / (max(copies, 1.0) * mean_llr), 0.25, 64.0))


def random_encode_fields(rng):
    fields = dict(DEFAULTS)
    if rng.random() < 0.2:
        fields.update(op="bch", A=32, E=log_uniform(rng, 56, 8192))
    else:
        A = int(rng.integers(12, 141))
        fields.update(op="dci", A=A, E=log_uniform(rng, A + 24, 8192), rnti=int(rng.integers(0, 65536)))
    return fields


def random_invalid_fields(rng, short_rules=False):
    """Return the fields of a random invalid descriptor.

    With ``short_rules`` the draw also takes the rules of short-code
    decodes, and A = 0 stands for the A below 12 that the rules of polar
    decodes alone would reject. Without it the draws are those of the
    existing random job files, in which an A from 1 to 11 with E = 200 is
    now a valid short-code decode.
    """
    fields = dict(DEFAULTS)
    kind = int(rng.integers(0, 11 if short_rules else 8))
    if kind == 0:
        fields.update(op="raw", opcode=int(rng.choice([0, 4, 5, 6, 8, 9, 12, 15])))
    elif kind == 1:
        A = int(rng.integers(0, 12))
        fields.update(A=0 if short_rules else A)
    elif kind == 2:
        fields.update(A=int(rng.integers(1707, 2048)), E=8000)
    elif kind == 3:
        fields.update(E=int(rng.choice([0, 8193, int(rng.integers(8193, 16384))])))
    elif kind == 4:
        A = int(rng.integers(12, 1013))
        params = uci_params(A, 100)
        fields.update(A=A, E=int(rng.integers(max(1, params.K + params.n_pc - 30), params.K + params.n_pc)))
    elif kind == 5:
        fields.update(comb_op=3, comb_ctx=int(rng.integers(0, 32)))
    elif kind == 6:
        A = int(rng.integers(12, 141))
        fields.update(op="dci", A=A, E=int(rng.integers(1, A + 24)))
    elif kind == 7:
        fields.update(op="bch", A=int(rng.choice([0, 31, 33, 140])), E=864)
    elif kind == 8:
        A = int(rng.integers(2, 12))
        fields.update(A=A, E=int(rng.integers(1, A)), qm=int(rng.choice(short.QM_VALUES)))
    elif kind == 9:
        A = int(rng.integers(1, 12))
        fields.update(A=A, E=log_uniform(rng, A, 1024), comb_op=int(rng.integers(1, 4)),
                      comb_ctx=int(rng.integers(0, 32)), qm=int(rng.choice(short.QM_VALUES)))
    else:
        fields.update(A=int(rng.integers(1, 3)), E=int(rng.integers(2, 200)),
                      qm=int(rng.choice([0, 3, 5, 7, 9, 10, 11, 12, 13, 14, 15])))
    return fields


def write_random(outdir, stem, seed, count, draw):
    target = os.path.join(outdir, f"{stem}.jobs")
    writer = JobWriter(target, [f"Random jobs, seed {stem.replace('random_', 'seed_')}_mix = {seed}",
                                f"COMB_BUILT={jobmodel.COMB_BUILT} SEG_BUILT={jobmodel.SEG_BUILT}"])
    rng = np.random.default_rng(seed)
    leaf_rng = np.random.default_rng([seed, seed_leaf_mix])
    for index in range(count):
        fields = draw(rng)
        # Draw LEAF from a stream of its own, so that the other fields of the mix stay as they were
        if fields["op"] == "decode":
            fields["leaf"] = int(leaf_rng.random() < LEAF_SHARE)
        name = f"{stem}_{index:03d}"
        words, data = make_job(fields, np.random.default_rng([seed, index]))
        result = writer.write(name, words, data)
        print(f"[gen_jobs] {stem}: {name} A={fields['A']} E={fields['E']} LEAF={fields['leaf']} "
              f"-> {jobmodel.STATUS_NAMES[result.status]}", flush=True)
    writer.close()
    return target


def main():
    parser = argparse.ArgumentParser(description="Write job files for the top-level testbench.")
    parser.add_argument("outdir", help="folder for the job files (the build folder)")
    parser.add_argument("--only", nargs="*", default=None,
                        help="file stems to write (default: all)")
    parser.add_argument("--build-mix", nargs="+", default=None, metavar="BUILD",
                        help="write only the job mixes of these build combinations")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    if args.build_mix is not None:
        for path in write_build_mixes(args.outdir, args.build_mix):
            print(f"[gen_jobs] wrote {path}")
        return

    lists = sorted(name for name in os.listdir(CASES_DIR) if name.endswith(".txt"))
    written = []
    for list_name in lists:
        stem = os.path.splitext(list_name)[0]
        if args.only is None or stem in args.only:
            written.append(write_directed(args.outdir, list_name))
    steps = sorted(name for name in os.listdir(CASES_DIR) if name.endswith(".steps"))
    for step_name in steps:
        stem = os.path.splitext(step_name)[0]
        if args.only is None or stem in args.only:
            written.append(write_steps(args.outdir, step_name))
    randoms = [
        ("random_decode", seed_decode_mix, DECODE_MIX_JOBS, random_decode_fields),
        ("random_encode", seed_encode_mix, ENCODE_MIX_JOBS, random_encode_fields),
        ("random_invalid", seed_invalid_mix, INVALID_MIX_JOBS, random_invalid_fields),
        ("random_short", seed_short_mix, SHORT_MIX_JOBS, random_short_fields),
        ("random_invalid_short", seed_invalid_short_mix, INVALID_SHORT_MIX_JOBS,
         lambda rng: random_invalid_fields(rng, short_rules=True)),
    ]
    for stem, seed, count, draw in randoms:
        if args.only is None or stem in args.only:
            written.append(write_random(args.outdir, stem, seed, count, draw))
    for path in written:
        print(f"[gen_jobs] wrote {path}")


if __name__ == "__main__":
    main()
