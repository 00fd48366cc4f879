#!/usr/bin/env python3
"""Job-file writer for the job queue, register and DMA tests at the top level."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_jobs import CASES_DIR, JobWriter, build_case, read_cases  # noqa: E402
from ogcmodel import job as jobmodel  # noqa: E402

# Named seed of the noise draws
seed_queue_tests = 23


def write_list(outdir, list_name):
    stem = os.path.splitext(list_name)[0]
    target = os.path.join(outdir, f"{stem}.jobs")
    writer = JobWriter(target, [f"Jobs from {list_name}, written by gen_queue_jobs.py",
                                f"seed_queue_tests = {seed_queue_tests}"])
    for name, fields in read_cases(os.path.join(CASES_DIR, list_name)):
        words, data = build_case(name, fields, seed_queue_tests)
        result = writer.write(name, words, data, fields["ring"], fields["cycles"])
        print(f"[gen_queue_jobs] {stem}: {name} -> {jobmodel.STATUS_NAMES[result.status]}", flush=True)
    writer.close()
    return target


def main():
    parser = argparse.ArgumentParser(description="Write the queue-test job files.")
    parser.add_argument("outdir", help="folder for the job files")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    lists = sorted(name for name in os.listdir(CASES_DIR) if name.startswith("queue_") and name.endswith(".cases"))
    if not lists:
        raise SystemExit(f"no queue_*.cases list in {CASES_DIR}")
    for list_name in lists:
        print(f"[gen_queue_jobs] wrote {write_list(args.outdir, list_name)}", flush=True)


if __name__ == "__main__":
    main()
