"""Step files replayed against the model."""

import os
import subprocess
import sys

import numpy as np
import pytest

from ogcmodel import job
from ogcmodel.job import BUILDS, run_job
from test_gen_jobs import HERE

STEP_LINES = ("sync", "tick", "timeout", "ctx", "wait_busy", "arm")


def read_steps(path):
    """Return the jobs and steps of the default build, in file order."""
    items = []
    build = "any"
    current = None
    pending = None
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    for line in lines:
        if line.startswith("#") or not line.strip():
            continue
        if pending is not None:
            key, count, data = pending
            data.extend(int(token, 16) for token in line.split())
            if len(data) == count:
                current[key] = bytes(data)
                pending = None
            continue
        words = line.split()
        keep = build in ("any", "default")
        if words[0] == "build":
            build = words[1]
        elif words[0] in STEP_LINES:
            if keep:
                items.append(("step", words))
        elif words[0] == "job":
            current = {"name": words[1], "in": b"", "out": b""}
        elif words[0] == "desc":
            current["desc"] = [int(word, 16) for word in words[1:]]
        elif words[0] in ("in", "expect_out"):
            key = "in" if words[0] == "in" else "out"
            if int(words[1]):
                pending = (key, int(words[1]), [])
        elif words[0] in ("expect_status", "expect_crc"):
            current[words[0]] = int(words[1])
        elif words[0] == "end":
            if keep:
                items.append(("job", current))
            current = None
    return items


@pytest.fixture(scope="module")
def comb_steps(tmp_path_factory):
    target = tmp_path_factory.mktemp("steps")
    subprocess.run([sys.executable, os.path.join(HERE, "gen_jobs.py"), str(target), "--only", "comb_transmissions"],
                   check=True, stdout=subprocess.DEVNULL)
    return read_steps(os.path.join(target, "comb_transmissions.jobs"))


def test_steps_replay(comb_steps):
    # Replay jobs in order on one store, and compare every record and context line
    store = job.CombStore()
    contexts = {}
    for kind, item in comb_steps:
        if kind == "job":
            result = run_job(item["desc"], item["in"], BUILDS["default"], store)
            assert (result.status, result.crc, result.out) == (item["expect_status"], item["expect_crc"],
                                                               item["out"]), item["name"]
            desc = job.parse_descriptor(item["desc"])
            if desc.comb_op:
                contexts.setdefault(desc.comb_ctx, []).append(result.status)
        elif item[0] == "timeout":
            store.timeout = int(item[1])
        elif item[0] == "ctx":
            state, mask, tick, tick_mask = store.state(int(item[1]))
            assert [int(word, 16) for word in item[2:]] == [state, mask, tick, tick_mask]
    # Each codeword fails on every transmission but the last, which passes
    assert len(contexts) == 4
    for statuses in contexts.values():
        assert 2 <= len(statuses) <= 4
        assert statuses[:-1] == [job.ST_CRC_FAIL] * (len(statuses) - 1) and statuses[-1] == job.ST_OK


def test_steps_singles_fail(comb_steps):
    # Every combining transmission decoded alone fails its CRC
    for kind, item in comb_steps:
        if kind == "job" and job.parse_descriptor(item["desc"]).comb_op:
            alone = list(item["desc"])
            alone[0] &= ~0x3000
            assert run_job(alone, item["in"]).status == job.ST_CRC_FAIL, item["name"]
