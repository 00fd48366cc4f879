#!/usr/bin/env python3
"""Search job files for the top-level testbench."""

import argparse
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from py3gpp.nrCRCEncode import nrCRCEncode  # noqa: E402
from py3gpp.nrPolarEncode import nrPolarEncode  # noqa: E402
from py3gpp.nrRateMatchPolar import nrRateMatchPolar  # noqa: E402

from gen_jobs import JobWriter, bpsk_llrs, hex_lines  # noqa: E402
from ogcmodel import job as jobmodel  # noqa: E402
from ogcmodel.encoder import encode_dci  # noqa: E402
from ogcmodel.job import BUILDS, OP_ENC_DCI, make_descriptor, pack_bits, run_job  # noqa: E402

CASES_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

# Named seeds
seed_search_payload = 41
seed_search_noise = 42
seed_search_mix = 43
seed_search_load = 44
seed_search_figures = 45

OP_SEARCH = 4
CCE_LLRS = 108
CCES = 128
ENTRIES_MAX = 14
RECORD_BYTES = 32
FULL_BIT = 1 << 14
LEAF_BIT = 1 << 7
AL_CODES = {1: 0, 2: 1, 4: 2, 8: 3, 16: 4}
NOISE_SIGMA = 40.0
CLEAN_LLR = 100
MOTHER_MAX = 512

DEFAULTS = {"L": 8, "a0": 40, "a1": 60, "rntis": "0x1234", "full": 0, "leaf": 0, "scale": 0, "snr": 6.0,
            "llr_scale": 2.0, "cces": 0, "ring": None, "cycles": None, "twin_full": 0, "nent": None, "nrnti": None,
            "alc": None, "loop": 0, "noise": NOISE_SIGMA}


def parse_value(text):
    for kind in (int, float):
        try:
            return kind(text, 0) if kind is int else kind(text)
        except ValueError:
            pass
    return text


class Entry:
    """One candidate of a case, and the DCI it places when it has a label."""

    def __init__(self, text, where):
        parts = text.split(":")
        if len(parts) < 3 or len(parts) > 5:
            raise SystemExit(f"{where}: bad entry '{text}'")
        self.cce, self.al, self.sel = int(parts[0], 0), int(parts[1], 0), int(parts[2], 0)
        self.label = parts[3] if len(parts) > 3 and parts[3] != "-" else None
        self.rnti = parts[4] if len(parts) > 4 else "0"
        self.alc = AL_CODES.get(self.al, 7)


def parse_case(items, where):
    """Return (fields, entries) of the fields of one search case."""
    fields = dict(DEFAULTS)
    entries = []
    for item in items:
        key, sep, value = item.partition("=")
        if key == "e" and sep:
            entries.append(Entry(value, where))
        elif sep and key in DEFAULTS:
            fields[key] = parse_value(value)
        else:
            raise SystemExit(f"{where}: bad field '{item}'")
    return fields, entries


def read_cases(path):
    """Return (name, fields, entries) for every line of a search case list."""
    cases = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, *items = line.split()
            cases.append((name, *parse_case(items, f"{path}:{number}")))
    return cases


def rnti_list(fields):
    return [int(text, 0) for text in str(fields["rntis"]).split(",")]


def py3gpp_dci(payload, rnti, E):
    """Return the E coded bits of a DCI by py3gpp (CRC24C with 24 leading ones and the RNTI, n_max 9, input interleaver)."""
    prefixed = np.concatenate([np.ones(24, dtype=int), np.asarray(payload, dtype=int)])
    block = np.asarray(nrCRCEncode(prefixed, "24C", rnti)).ravel()[24:].astype(int)
    mother = np.asarray(nrPolarEncode(block, E, 9, True)).ravel().astype(int)
    return np.asarray(nrRateMatchPolar(mother, block.size, E, False)).ravel().astype(np.uint8)


def dci_bits(name, payload, rnti, E):
    """Return the coded bits of a DCI and the encoder that gave them.

    py3gpp's rate matching repeats only, so it encodes AL 8 and 16 (E of 864
    or more against N = 512), where the model's encoder must agree with it.
    Below that the model's encoder gives the bits, and the loopback through
    the block's own encoder checks those levels independently.
    """
    model_bits = encode_dci(payload, E, rnti)
    if E < MOTHER_MAX:
        return model_bits, "model"
    bits = py3gpp_dci(payload, rnti, E)
    if not np.array_equal(bits, model_bits):
        raise SystemExit(f"{name}: the model's DCI encoder disagrees with py3gpp at A = {payload.size}, E = {E}")
    return bits, "py3gpp"


def dci_payload(label, A):
    return np.random.default_rng([seed_search_payload, zlib.crc32(label.encode())]).integers(0, 2, A).astype(np.uint8)


def wrong_rnti(rntis):
    value = 0xA5A5
    while value in rntis:
        value = (value + 0x1111) & 0xFFFF
    return value


def make_search(name, fields, entries):
    """Return (descriptor words 0 to 15, CORESET bytes, placed DCIs) of one case."""
    rntis = rnti_list(fields)
    sizes = (fields["a0"], fields["a1"])
    log2l = {1: 0, 2: 1, 4: 2, 8: 3}[fields["L"]]
    nent = len(entries) if fields["nent"] is None else fields["nent"]
    nrnti = len(rntis) if fields["nrnti"] is None else fields["nrnti"]
    words = [0] * 16
    words[0] = (OP_SEARCH | (log2l << 4) | ((fields["leaf"] & 1) << 7) | ((fields["scale"] & 7) << 8)
                | ((fields["full"] & 1) << 14) | ((nent & 0xF) << 24) | ((nrnti & 7) << 28))
    words[2] = (sizes[0] & 0x7FF) | ((sizes[1] & 0x7FF) << 16)
    padded = (rntis + [0, 0, 0, 0])[:4]
    words[3] = padded[0] | (padded[1] << 16)
    words[15] = padded[2] | (padded[3] << 16)
    for index, entry in enumerate(entries[:ENTRIES_MAX]):
        alc = entry.alc if fields["alc"] is None or index else fields["alc"]
        value = (entry.cce & 0x7F) | ((alc & 7) << 8) | ((entry.sel & 1) << 12)
        words[8 + index // 2] |= value << (16 * (index % 2))

    # Noise over the CORESET, then the DCIs of the labelled entries
    reach = max([fields["cces"]] + [min(entry.cce + entry.al, CCES) for entry in entries])
    rng = np.random.default_rng([seed_search_noise, zlib.crc32(name.encode())])
    llrs = np.clip(np.round(rng.normal(0.0, fields["noise"], CCE_LLRS * reach)), -127, 127).astype(np.int64)
    placed = []
    for entry in entries:
        if entry.label is None:
            continue
        A = sizes[entry.sel]
        E = CCE_LLRS * entry.al
        payload = dci_payload(entry.label, A)
        rnti = wrong_rnti(rntis) if entry.rnti == "x" else rntis[int(entry.rnti)]
        bits, _ = dci_bits(name, payload, rnti, E)
        if fields["snr"] >= 30:
            coded = CLEAN_LLR * (1 - 2 * bits.astype(np.int64))
        else:
            coded = bpsk_llrs(rng, bits, fields["snr"], fields["llr_scale"])
        llrs[CCE_LLRS * entry.cce:CCE_LLRS * entry.cce + E] = coded
        placed.append((entry, A, rnti, payload, fields["snr"] >= 30))
    return words, np.clip(llrs, -127, 127).astype(np.int8).tobytes(), placed


def spec_invalid(words, build):
    """Return the INVALID rule of the interface specification that a search descriptor breaks, or None."""
    if not build.enable_enc:
        return "no search without the encoder"
    nent = (words[0] >> 24) & 0xF
    nrnti = (words[0] >> 28) & 0x7
    sizes = (words[2] & 0x7FF, (words[2] >> 16) & 0x7FF)
    if nent == 0 or nent > ENTRIES_MAX:
        return f"NENT {nent}"
    if nrnti == 0 or nrnti > 4:
        return f"NRNTI {nrnti}"
    if (1 << ((words[0] >> 4) & 3)) > build.max_l:
        return "L above MAX_L"
    for index in range(nent):
        entry = (words[8 + index // 2] >> (16 * (index % 2))) & 0xFFFF
        cce, alc, sel = entry & 0x7F, (entry >> 8) & 7, (entry >> 12) & 1
        if alc > 4:
            return f"entry {index} ALC {alc}"
        if cce + (1 << alc) > CCES:
            return f"entry {index} past CCE 127"
        A = sizes[sel]
        if A < 12 or A > 140 or A + 24 > CCE_LLRS << alc:
            return f"entry {index} size {A} at AL {1 << alc}"
    return None


class SearchOutcome:
    """Expected completion of a search job from the reference model."""

    def __init__(self, words, data, build):
        result = run_job(list(words), data, build)
        rule = spec_invalid(words, build)
        if (result.status == jobmodel.ST_INVALID) != (rule is not None):
            raise SystemExit(f"build {build.name}: the model gives status {jobmodel.STATUS_NAMES[result.status]} "
                             f"and the specification's INVALID rules give {rule or 'a valid search'}")
        self.status = result.status
        self.out = bytes(result.out)
        self.crc = result.crc
        self.entries = ""
        if result.status in (jobmodel.ST_OK, jobmodel.ST_WRITE_ERR):
            codewords = list(result.codewords)
            nent = (words[0] >> 24) & 0xF
            if len(codewords) != nent or any(getattr(cw, "dl_hit", None) is None for cw in codewords):
                raise SystemExit("the reference model gives no per-entry search outcome (dl_hit, dl_early)")
            self.entries = "".join("h" if cw.dl_hit else ("e" if cw.dl_early else "m") for cw in codewords)
        hits = self.entries.count("h")
        if len(self.out) != RECORD_BYTES * hits:
            raise SystemExit(f"the model writes {len(self.out)} record bytes for {hits} hits")
        self.word3 = hits | (self.entries.count("e") << 8)

    def key(self):
        return (self.status, self.out, self.word3, self.entries)


class SearchWriter(JobWriter):
    """Write search jobs, once for both builds where they agree."""

    def write_search(self, name, words, data, ring=None, cycles=None, loops=()):
        outcomes = {build: SearchOutcome(words, data, BUILDS[build]) for build in ("default", "small")}
        if outcomes["default"].key() == outcomes["small"].key() and cycles is None:
            targets = [("any", outcomes["default"])]
        else:
            targets = list(outcomes.items())
        for build, outcome in targets:
            self.emit_search(name, words, data, build, outcome, ring, cycles if build != "small" else None, loops)
        return outcomes["default"]

    def emit_search(self, name, words, data, build, outcome, ring, cycles, loops=()):
        out = self.handle
        self.emit_head(name, words, data, build, ring, outcome)
        out.write(f"expect_word3 {outcome.word3:08x}\n")
        if outcome.entries:
            out.write(f"expect_entries {outcome.entries}\n")
        if cycles is not None:
            out.write(f"expect_cycles_max {cycles}\n")
        for encode, cce in loops:
            out.write(f"loop_from {encode} {cce}\n")
        out.write("end\n")
        self.count += 1


def write_loop_encodes(writer, name, placed):
    """Write a DCI encode job for each placed DCI, for the loopback through the block's encoder.

    The search job's CORESET LLRs were made from the model's encoder with
    magnitude 100, the value that the testbench gives the block's output bits.
    """
    loops = []
    for index, (entry, A, rnti, payload, clean) in enumerate(placed):
        if not clean:
            raise SystemExit(f"{name}: a loopback needs snr=40 (noiseless LLRs)")
        encode = f"{name}_enc{index}"
        words = make_descriptor(OP_ENC_DCI, A=A, E=CCE_LLRS * entry.al, rnti=rnti)
        writer.write(encode, words, pack_bits(payload), ring=0)
        loops.append((encode, entry.cce))
    return loops


def check_placed(name, entries, placed, rntis, outcome):
    """Check that every clean DCI on its own entry, with an RNTI of the job, is a hit with its payload.

    This holds the model to py3gpp's encoder: the records come from the
    model's search, the payloads from py3gpp's DCI encoding.
    """
    if outcome.status != jobmodel.ST_OK:
        return
    records = [outcome.out[start:start + RECORD_BYTES] for start in range(0, len(outcome.out), RECORD_BYTES)]
    by_entry = {record[0] & 0xF: record for record in records}
    for entry, A, rnti, payload, clean in placed:
        if not clean or rnti not in rntis:
            continue
        index = entries.index(entry)
        record = by_entry.get(index)
        if record is None:
            raise SystemExit(f"{name}: clean DCI on entry {index} is no hit in the model")
        want = pack_bits(payload)
        if record[8:8 + len(want)] != want or (record[1] & 3) != rntis.index(rnti) or record[2] != A:
            raise SystemExit(f"{name}: the model's record of entry {index} differs from the DCI sent")


def describe(outcome):
    return f"{jobmodel.STATUS_NAMES[outcome.status]} entries {outcome.entries or '-'} word3 {outcome.word3:03x}"


def case_job(name, items, where):
    """Return (descriptor words, CORESET bytes, ring) of a search case in another case list.

    A clean DCI placed on an entry must be a hit of the default build's
    model with the payload sent.
    """
    fields, entries = parse_case(items, where)
    words, data, placed = make_search(name, fields, entries)
    outcome = SearchOutcome(words, data, BUILDS["default"])
    nrnti = len(rnti_list(fields)) if fields["nrnti"] is None else fields["nrnti"]
    check_placed(name, entries[:ENTRIES_MAX], placed, rnti_list(fields)[:nrnti], outcome)
    return words, data, fields["ring"]


def write_case(writer, name, items, where):
    """Write a search case of another case list for both shipped builds; return the default build's outcome."""
    words, data, ring = case_job(name, items, where)
    return writer.write_search(name, words, data, ring)


def write_list(outdir, list_name):
    """Write the job file of a search case list."""
    path = os.path.join(CASES_DIR, list_name)
    stem = os.path.splitext(list_name)[0]
    target = os.path.join(outdir, f"{stem}.jobs")
    writer = SearchWriter(target, [f"Search jobs from {list_name}, written by gen_search_jobs.py"])
    for name, fields, entries in read_cases(path):
        words, data, placed = make_search(name, fields, entries)
        loops = write_loop_encodes(writer, name, placed) if fields["loop"] else ()
        outcome = writer.write_search(name, words, data, fields["ring"], fields["cycles"], loops)
        nrnti = len(rnti_list(fields)) if fields["nrnti"] is None else fields["nrnti"]
        check_placed(name, entries[:ENTRIES_MAX], placed, rnti_list(fields)[:nrnti], outcome)
        print(f"[gen_search_jobs] {stem}: {name} -> {describe(outcome)}", flush=True)
        if fields["twin_full"]:
            twin = list(words)
            twin[0] |= FULL_BIT
            full = writer.write_search(f"{name}_full", twin, data, fields["ring"], fields["cycles"])
            if (full.status, full.out, full.word3 & 0xF) != (outcome.status, outcome.out, outcome.word3 & 0xF):
                raise SystemExit(f"{name}: the model's records differ with FULL")
            print(f"[gen_search_jobs] {stem}: {name}_full -> {describe(full)}", flush=True)
    writer.close()
    return target


def random_search(name, rng, L=None, nent=None, plain=False):
    """Return (fields, entries) of a random search: mixed levels and sizes, some entries holding DCIs."""
    fields = dict(DEFAULTS)
    count = int(rng.integers(1, ENTRIES_MAX + 1)) if nent is None else nent
    nrnti = int(rng.integers(1, 5))
    rntis = [int(value) for value in rng.choice(65536, nrnti, replace=False)]
    a0 = int(rng.integers(12, 85))
    a1 = int(rng.integers(12, 141))
    fields.update(L=int(rng.choice([1, 2, 4, 8])) if L is None else L, a0=a0, a1=a1,
                  rntis=",".join(hex(value) for value in rntis), full=int(rng.random() < 0.25),
                  leaf=int(rng.random() < 0.25), snr=float(rng.uniform(2.0, 8.0)))
    if plain:
        fields.update(full=0, leaf=0)
    entries = []
    for index in range(count):
        while True:
            al = int(rng.choice([1, 2, 4, 8, 16]))
            sel = int(rng.integers(0, 2))
            if (a0, a1)[sel] + 24 <= CCE_LLRS * al:
                break
        cce = int(rng.integers(0, (CCES - al) // al + 1)) * al
        text = f"{cce}:{al}:{sel}"
        if rng.random() < 0.4:
            text += f":{name}_{index}:{int(rng.integers(0, nrnti))}"
        entries.append(Entry(text, name))
    return fields, entries


def write_random_searches(outdir, stem, seed, count, L=None, nent=None, plain=False):
    target = os.path.join(outdir, f"{stem}.jobs")
    writer = SearchWriter(target, [f"Random search jobs, seed {seed}, written by gen_search_jobs.py"])
    rng = np.random.default_rng(seed)
    for index in range(count):
        name = f"{stem}_{index:03d}"
        fields, entries = random_search(name, rng, L, nent, plain)
        words, data, _ = make_search(name, fields, entries)
        outcome = writer.write_search(name, words, data)
        print(f"[gen_search_jobs] {stem}: {name} -> {describe(outcome)}", flush=True)
    writer.close()
    return target


def write_load(outdir):
    """Write the load mix: the decodes and encodes of top_load.txt are in top_load.jobs, these are the searches."""
    return write_random_searches(outdir, "search_load", seed_search_load, 3, L=8, nent=12, plain=True)


def main():
    parser = argparse.ArgumentParser(description="Write search job files for the top-level testbench.")
    parser.add_argument("outdir", help="folder for the job files (the build folder)")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    written = []
    for list_name in sorted(name for name in os.listdir(CASES_DIR) if name.endswith(".srch")):
        written.append(write_list(args.outdir, list_name))
    written.append(write_random_searches(args.outdir, "search_random", seed_search_mix, 16))
    written.append(write_load(args.outdir))
    for path in written:
        print(f"[gen_search_jobs] wrote {path}")


if __name__ == "__main__":
    main()
