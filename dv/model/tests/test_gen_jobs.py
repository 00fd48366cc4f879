"""Job files read back against the model."""

import os
import subprocess
import sys

import numpy as np
import pytest

from ogcmodel import job as jobmodel
from ogcmodel import short
from ogcmodel.job import BUILDS, abort_outputs, run_job

HERE = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LISTS = ["decode_directed", "encode_directed", "invalid_directed", "landing_switches", "abort_sweeps", "adapt_decodes"]


def read_jobs(path):
    """Parse a job file strictly and return its jobs as dictionaries."""
    jobs = []
    build = None
    current = None
    pending = None
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        if line.startswith("#") or not line.strip():
            continue
        if pending is not None:
            key, count, data = pending
            if len(data) < count:
                values = [int(token, 16) for token in line.split()]
                assert 0 < len(values) <= 32, where
                data.extend(values)
                if len(data) > count:
                    raise AssertionError(f"{where}: too many bytes")
                if len(data) == count:
                    current[key] = bytes(data)
                    pending = None
                continue
        words = line.split()
        if words[0] == "build":
            assert words[1] in ("any", "default", "small"), where
            build = words[1]
        elif words[0] == "job":
            assert current is None and build is not None, where
            current = {"name": words[1], "build": build}
        elif words[0] == "ring":
            current["ring"] = int(words[1])
            assert 0 <= current["ring"] <= 3, where
        elif words[0] == "desc":
            current["desc"] = [int(word, 16) for word in words[1:]]
            assert len(current["desc"]) == 4 or (len(current["desc"]) == 16 and current["desc"][0] & 0xF == 4), where
        elif words[0] in ("in", "expect_out"):
            key = "in" if words[0] == "in" else "out"
            count = int(words[1])
            current[key] = b""
            if count:
                pending = (key, count, [])
        elif words[0] in ("expect_status", "expect_crc", "expect_cycles_max", "expect_retry"):
            current[words[0]] = int(words[1])
        elif words[0] == "expect_cycles_sum":
            assert len(words) >= 2, where
            current[words[0]] = words[1:]
        elif words[0] == "expect_abort":
            assert words[1] in ("full", "none"), where
            current[words[0]] = words[1]
        elif words[0] == "expect_word3":
            current[words[0]] = int(words[1], 16)
        elif words[0] == "expect_entries":
            assert set(words[1]) <= set("hme"), where
            current[words[0]] = words[1]
        elif words[0] == "end":
            search = len(current["desc"]) == 16
            needed = ("ring", "desc", "in", "out", "expect_status", "expect_crc")
            for key in needed + (("expect_word3",) if search else ("expect_abort",)):
                assert key in current, f"{where}: {key} missing"
            jobs.append(current)
            current = None
        else:
            raise AssertionError(f"{where}: unknown line '{line}'")
    assert current is None and pending is None
    return jobs


@pytest.fixture(scope="module")
def job_dir(tmp_path_factory):
    target = tmp_path_factory.mktemp("jobs")
    subprocess.run([sys.executable, os.path.join(HERE, "gen_jobs.py"), str(target), "--only", *LISTS],
                   check=True, stdout=subprocess.DEVNULL)
    return target


@pytest.mark.parametrize("stem", LISTS)
def test_job_file_reads_back(job_dir, stem):
    jobs = read_jobs(os.path.join(job_dir, f"{stem}.jobs"))
    assert jobs
    names = {}
    for job in jobs:
        builds = ["default", "small"] if job["build"] == "any" else [job["build"]]
        for build in builds:
            key = (job["name"], build)
            assert key not in names, key
            names[key] = job
            result = run_job(job["desc"], job["in"], BUILDS[build])
            assert result.status == job["expect_status"], job["name"]
            assert result.crc == job["expect_crc"], job["name"]
            assert result.retry == job.get("expect_retry", 0), job["name"]
            assert result.out == job["out"], job["name"]
            assert job["expect_abort"] == ("full" if len(abort_outputs(result)) > 1 else "none"), job["name"]
            check_short_lines(job, result)


def is_short_desc(words):
    return len(words) == 4 and words[0] & 0xF == 1 and 1 <= words[2] & 0x7FF <= 11


def check_short_lines(job, result):
    """A short-code decode gives word 3 and, when OK, the CYCLES bound; no other decode gives them."""
    if is_short_desc(job["desc"]):
        assert job["expect_word3"] == jobmodel.word3(result), job["name"]
        assert job["expect_word3"] == result.corr | (result.margin << 16), job["name"]
        if result.status == jobmodel.ST_OK:
            assert job["expect_cycles_max"] == 300, job["name"]
    elif len(job["desc"]) == 4:
        assert "expect_word3" not in job, job["name"]


def test_cycle_twins(job_dir):
    from ogcmodel.job import parse_descriptor

    # Every twin named by a sum is a one-pass job of the same build, at the job's L or at MAX_L
    jobs = read_jobs(os.path.join(job_dir, "adapt_decodes.jobs"))
    sums = 0
    for build, max_l in (("default", 8), ("small", 4)):
        visible = {job["name"]: job for job in jobs if job["build"] in ("any", build)}
        for job in visible.values():
            if "expect_cycles_sum" not in job:
                continue
            sums += 1
            desc = parse_descriptor(job["desc"])
            twins = [visible[name] for name in job["expect_cycles_sum"]]
            assert len(twins) == 1 + bin(job["expect_retry"]).count("1"), job["name"]
            levels = [1 << parse_descriptor(twin["desc"]).log2l for twin in twins]
            assert levels == [1 << desc.log2l] + [max_l] * (len(twins) - 1), job["name"]
            assert all(not parse_descriptor(twin["desc"]).adapt and twin["in"] == job["in"] for twin in twins)
    assert sums >= 20


def test_latency_case_present(job_dir):
    jobs = read_jobs(os.path.join(job_dir, "decode_directed.jobs"))
    latency = [job for job in jobs if job["name"] == "dec_latency_k512" and job["build"] == "default"]
    assert latency and latency[0]["expect_cycles_max"] == 4600
    assert latency[0]["desc"][2] == (1024 << 16) | 501


COMBINATIONS = ["default", "small", "enc1-comb1-l4", "enc1-comb0-l8", "enc1-comb0-l4", "enc0-comb1-l8",
                "enc0-comb1-l4", "enc0-comb0-l8"]


@pytest.fixture(scope="module")
def build_mix_dir(tmp_path_factory):
    target = tmp_path_factory.mktemp("build_jobs")
    subprocess.run([sys.executable, os.path.join(HERE, "gen_jobs.py"), str(target), "--build-mix", *COMBINATIONS],
                   check=True, stdout=subprocess.DEVNULL)
    return target


def test_build_mixes(build_mix_dir):
    from ogcmodel.job import OP_DECODE, ST_INVALID, Build, CombStore, parse_descriptor

    # Read every mix back and recompute it in file order on its own build
    mixes = {}
    for name in COMBINATIONS:
        jobs = read_jobs(os.path.join(build_mix_dir, f"build_mix_{name}.jobs"))
        assert jobs and all(job["build"] == "any" for job in jobs)
        if name in BUILDS:
            build = BUILDS[name]
        else:
            enc, comb, max_l = (int(part.lstrip("enccombl")) for part in name.split("-"))
            build = Build(name, bool(enc), bool(comb), max_l)
        store = CombStore()
        searched = []
        for job in jobs:
            result = run_job(job["desc"], job["in"], build, store)
            assert (result.status, result.crc, result.out, result.retry) == (
                job["expect_status"], job["expect_crc"], job["out"], job.get("expect_retry", 0)), (name, job["name"])
            if len(job["desc"]) == 16:
                assert job["expect_word3"] == result.hits | (result.early << 8), (name, job["name"])
                assert job.get("expect_entries", "") == "".join(
                    "h" if cw.dl_hit else ("e" if cw.dl_early else "m") for cw in result.codewords), (name, job["name"])
                searched.append(result.status)

            # Check the build options against the descriptor directly
            desc = parse_descriptor(job["desc"])
            if desc.opcode in (2, 3, 4) and not build.enable_enc:
                assert job["expect_status"] == ST_INVALID, (name, job["name"])
            # A short code ignores L, and its INVALID rules are the model's own
            polar = desc.opcode == OP_DECODE and desc.A >= 12
            if polar and ((1 << desc.log2l) > build.max_l or (desc.comb_op and not build.enable_comb)):
                assert job["expect_status"] == ST_INVALID, (name, job["name"])

        # A build with the encoder finds hits in at least one search, and one without rejects every search
        if build.enable_enc:
            assert 0 in searched, name
        else:
            assert searched and set(searched) == {ST_INVALID}, name
        mixes[name] = jobs

    # Every combination runs the same descriptors and inputs
    reference = [(job["name"], job["desc"], job["in"]) for job in mixes["default"]]
    for name, jobs in mixes.items():
        assert [(job["name"], job["desc"], job["in"]) for job in jobs] == reference, name

    # The mix reaches every outcome that it is meant to on the default build
    statuses = {job["expect_status"] for job in mixes["default"]}
    assert statuses == {0, 1, 2, 7}


def test_gate_mix(tmp_path):
    from ogcmodel.job import ST_INVALID, ST_OK

    # One short search: hits on the default build, INVALID on the small build
    subprocess.run([sys.executable, os.path.join(HERE, "gen_jobs.py"), str(tmp_path), "--only", "gate_mix"],
                   check=True, stdout=subprocess.DEVNULL)
    jobs = read_jobs(os.path.join(tmp_path, "gate_mix.jobs"))
    searches = {job["build"]: job for job in jobs if len(job["desc"]) == 16}
    assert sorted(searches) == ["default", "small"]
    assert searches["default"]["desc"] == searches["small"]["desc"]
    assert searches["default"]["expect_status"] == ST_OK and searches["default"]["expect_word3"] & 0xF >= 1
    assert len(searches["default"]["expect_entries"]) <= 2
    assert searches["small"]["expect_status"] == ST_INVALID and searches["small"]["out"] == b""
    for build, job in searches.items():
        assert run_job(job["desc"], job["in"], BUILDS[build]).status == job["expect_status"]


SHORT_CASES = [("short_a%d_qm%d_e%d" % (a, qm, e), dict(A=a, E=e, qm=qm, snr=snr, llr=llr))
               for a in range(1, 12) for qm in (short.QM_VALUES if a <= 2 else (1, 9))
               for e, snr, llr in ((a, 20.0, "awgn"), (40, 0.0, "awgn"), (3000, -10.0, "inverted"))]
SHORT_CASES += [
    ("short_zero", dict(A=7, E=64, llr="zero")),
    ("short_random", dict(A=9, E=100, llr="random", scale=2)),
    ("short_tie", dict(A=11, E=16, snr=5.0, want="tie")),
    ("short_e_below_a", dict(A=11, E=10)),
    ("short_comb", dict(A=4, E=64, comb_op=1)),
    ("short_bad_qm", dict(A=2, E=64, qm=3)),
    ("short_l8_adapt_leaf", dict(A=5, E=64, L=8, adapt=1, leaf=1, comb_ctx=9)),
]


def test_short_cases(tmp_path):
    import gen_jobs

    # Write every A and QM through the job writer, read back and recompute
    path = os.path.join(tmp_path, "short.jobs")
    writer = gen_jobs.JobWriter(path, ["short-code cases of the model tests"])
    sent = {}
    for name, values in SHORT_CASES:
        fields = dict(gen_jobs.DEFAULTS)
        fields.update(values)
        words, data = gen_jobs.build_case(name, fields, 99)
        if values.get("llr", "awgn") in ("awgn", "inverted") and values.get("want") is None:
            rng = np.random.default_rng([99, gen_jobs.zlib.crc32(name.encode()), 0])
            again, payload = gen_jobs.short_input(fields, rng)
            assert again == data
            sent[name] = payload
        writer.write(name, words, data)
    writer.close()
    jobs = {job["name"]: job for job in read_jobs(path)}
    assert len(jobs) == len(SHORT_CASES)
    for name, values in SHORT_CASES:
        job = jobs[name]
        assert job["build"] == "any" and is_short_desc(job["desc"])
        assert (job["desc"][0] >> 24) & 0xF == values.get("qm", 1), name
        for build in BUILDS.values():
            result = run_job(job["desc"], job["in"], build)
            assert (result.status, result.out) == (job["expect_status"], job["out"]), name
            check_short_lines(job, result)
        # Clean inputs decode their payload, except where E < 32 leaves payloads that share their bits.
        # Inverted LLRs give the complement, the payload with a_0 flipped (A = 2 has no complement).
        if values.get("snr", 0) >= 20.0 and values["A"] <= 3:
            assert job["out"] == short.payload_bytes(sent[name].tolist()), name
        if values.get("llr") == "inverted" and values["A"] != 2:
            flipped = sent[name].copy()
            flipped[0] ^= 1
            assert job["out"] == short.payload_bytes(flipped.tolist()), name
    assert jobs["short_zero"]["expect_word3"] == 0 and jobs["short_zero"]["out"] == b"\x00"
    assert jobs["short_tie"]["expect_word3"] >> 16 == 0 and jobs["short_tie"]["expect_word3"] != 0
    for name in ("short_e_below_a", "short_comb", "short_bad_qm"):
        assert jobs[name]["expect_status"] == jobmodel.ST_INVALID and jobs[name]["expect_word3"] == 0
        assert "expect_cycles_max" not in jobs[name]
    assert jobs["short_l8_adapt_leaf"]["expect_status"] == jobmodel.ST_OK


def test_random_short_fields(tmp_path):
    import gen_jobs

    # Draw a mix, write it and check the spread of its fields and how many jobs decode their payload
    rng = np.random.default_rng(123)
    path = os.path.join(tmp_path, "random_short.jobs")
    writer = gen_jobs.JobWriter(path, ["random short-code jobs of the model tests"])
    drawn = []
    right = 0
    for index in range(150):
        fields = gen_jobs.random_short_fields(rng)
        words, data = gen_jobs.make_job(fields, np.random.default_rng([123, index]))
        _, payload = gen_jobs.short_input(fields, np.random.default_rng([123, index]))
        result = writer.write(f"random_short_{index:03d}", words, data)
        assert result.status == jobmodel.ST_OK
        right += result.out == short.payload_bytes(payload.tolist())
        drawn.append(fields)
    writer.close()
    for job in read_jobs(path):
        check_short_lines(job, run_job(job["desc"], job["in"], BUILDS["default"]))
    assert right >= 0.9 * len(drawn)
    assert {fields["A"] for fields in drawn} == set(range(1, 12))
    assert {fields["qm"] for fields in drawn if fields["A"] <= 2} == set(short.QM_VALUES)
    assert {fields["scale"] for fields in drawn} == {0, 1, 2, 3}
    assert all(fields["A"] <= fields["E"] <= 8192 for fields in drawn)
    assert any(fields["E"] > 1024 for fields in drawn) and any(fields["E"] < 32 for fields in drawn)


def test_random_invalid_short_rules():
    import gen_jobs

    # Every draw is INVALID on both builds, and the short-code rules appear
    rng = np.random.default_rng(321)
    kinds = set()
    for index in range(300):
        fields = gen_jobs.random_invalid_fields(rng, short_rules=True)
        words, data = gen_jobs.make_job(fields, np.random.default_rng([321, index]))
        for build in BUILDS.values():
            assert run_job(words, data, build).status == jobmodel.ST_INVALID, fields
        if fields["op"] == "decode" and 1 <= fields["A"] <= 11:
            if fields["E"] < fields["A"]:
                kinds.add("e_below_a")
            elif fields["comb_op"]:
                kinds.add("comb_op")
            elif fields["qm"] not in short.QM_VALUES:
                kinds.add("qm")
    assert kinds == {"e_below_a", "comb_op", "qm"}
