"""Job files read back against the model."""

import os
import subprocess
import sys

import pytest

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
            if desc.opcode == OP_DECODE and ((1 << desc.log2l) > build.max_l
                                             or (desc.comb_op and not build.enable_comb)):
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
