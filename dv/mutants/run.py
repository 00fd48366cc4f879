#!/usr/bin/env python3
# Mutant runner
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "before", "after", "operator", "class", "test", "status", "note"]
MAX_WAIVED = 2
SKIP_ENTRIES = {".git", "build", "rtl"}


class JobSlots:
    # Take job slots from the calling make's job server, so that the mutants share the cores with
    # the other targets of that make; without one, every worker of the pool runs freely
    def __init__(self):
        self.fifo = None
        self.lock = threading.Lock()
        self.own_free = True
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match and os.path.exists(match.group(1)):
            self.fifo = os.open(match.group(1), os.O_RDWR)

    def take(self):
        if self.fifo is None:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return b""
        return os.read(self.fifo, 1)

    def give(self, token):
        if token == b"":
            with self.lock:
                self.own_free = True
        elif token is not None:
            os.write(self.fifo, token)

    def run(self, function, *args):
        token = self.take()
        try:
            return function(*args)
        finally:
            self.give(token)


def read_table(path):
    with open(path) as handle:
        header = [line for line in handle if line.startswith("#")]
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return header, list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(path, header, rows):
    with open(path, "w") as handle:
        handle.writelines(header)
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def make_tree(root, tree):
    # Copy rtl/ and link everything else
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for entry in sorted(os.listdir(root)):
        if entry not in SKIP_ENTRIES:
            os.symlink(os.path.abspath(os.path.join(root, entry)), os.path.join(tree, entry))
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(tree, "rtl"))


def plant(tree, row):
    # Find the line by its text, so unrelated edits do not move it
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return "line-gone", "file is gone"
    with open(path) as handle:
        lines = handle.readlines()
    # Compare with runs of spaces folded, so that reformatting keeps the row
    wanted = " ".join(row["before"].split())
    hits = [index for index, line in enumerate(lines)
            if " ".join(line.split("//", 1)[0].split()) == wanted]
    if len(hits) != 1:
        return "line-gone", f"line found {len(hits)} times"
    line = lines[hits[0]]
    indent = line[:len(line) - len(line.lstrip())]
    lines[hits[0]] = f"{indent}{row['after']}\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None, f"line {hits[0] + 1}"


def builds(tree, log):
    # Check for errors only, because warnings belong to the lint target
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Irtl",
               "-f", "rtl/ogc.f", "dv/models/ogc_macro_models.v", "--top-module", "ogc_top"]
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0


def failed_check(log):
    # Look for the testbench's own failure lines, watchdog included
    if not os.path.exists(log):
        return None
    with open(log, errors="replace") as handle:
        for line in handle:
            if line.startswith(("FAIL", "ERROR")):
                return line.strip()
    return None


def run_target(tree, target, timeout):
    results = os.path.join(tree, "results")
    log = os.path.join(results, f"{target}.log")
    # Name the tree's own build folder, because a BUILD given to the calling make reaches this one
    # through the environment, and the trees that run side by side would then share that folder
    command = ["make", "--no-print-directory", target, "BUILD=build", "RESULTS=results",
               "PYTHON=" + sys.executable]

    # Start a fresh make, free of the calling make's flags and job server
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    start = time.time()
    process = subprocess.Popen(command, cwd=tree, env=env, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)

    # Stop at the first failing check, so a mutant that hangs every case ends early
    while process.poll() is None:
        time.sleep(0.5)
        if failed_check(log) or time.time() - start > timeout:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            break
    seconds = time.time() - start
    if failed_check(log) or os.path.exists(os.path.join(results, f"{target}.fail")):
        return "fail", seconds
    if process.returncode != 0 and seconds > timeout:
        return "timeout", seconds
    if os.path.exists(os.path.join(results, f"{target}.pass")):
        return "pass", seconds
    return "no-result", seconds


def prove_equivalent(root, tree, row):
    # Read the mutated module and its neighbours in full, so that a fault that only changes a
    # child's parameters is compared inside the child; the common blocks stay black boxes
    module_file = row["file"]
    folder = os.path.dirname(module_file)
    def sources(base):
        return sorted(os.path.join(base, name) for name in os.listdir(os.path.join(root, base))
                      if name.endswith(".v") and os.path.join(base, name) != module_file)
    top = os.path.splitext(os.path.basename(module_file))[0]
    sides = []
    for side, base in (("gold", os.path.abspath(root)), ("gate", os.path.abspath(tree))):
        libraries = " ".join(os.path.join(base, name) for name in sources("rtl/common"))
        neighbours = " ".join(os.path.join(base, name) for name in sources(folder))
        sides.append(f"[{side}]\n"
                     f"read_verilog -sv -lib -I{base}/rtl {libraries}\n"
                     f"read_verilog -sv -I{base}/rtl {neighbours} {base}/{module_file}\n"
                     f"prep -top {top}\nmemory_map\nopt_clean\n")
    config = "\n".join(sides) + "\n[collect *]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 5\n"
    folder = os.path.join(tree, "equiv")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    with open(os.path.join(folder, "mutant.eqy"), "w") as handle:
        handle.write(config)
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        process = subprocess.Popen(["eqy", "-f", "mutant.eqy"], cwd=folder, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=600)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return False
    return process.returncode == 0


def run_baseline(root, work, target, timeout):
    tree = os.path.join(work, "baseline", target)
    make_tree(root, tree)
    outcome, seconds = run_target(tree, target, timeout)
    print(f"[mutants] baseline {target}: {outcome} ({seconds:.0f}s)", flush=True)
    return outcome, seconds


def run_mutant(root, work, row, limits):
    tree = os.path.join(work, row["id"])
    make_tree(root, tree)
    status, where = plant(tree, row)
    if status:
        return status, where
    if not builds(tree, os.path.join(tree, "lint.log")):
        return "no-build", f"{where}, see {tree}/lint.log"

    # Stop at the first test that fails
    timed_out = []
    for target in row["test"].split():
        outcome, seconds = run_target(tree, target, limits[target])
        if outcome == "fail":
            return "killed", f"by {target} ({seconds:.0f}s)"
        if outcome == "timeout":
            timed_out.append(target)
        elif outcome != "pass":
            return "error", f"{target} left no result"
    if timed_out:
        return "timeout", "wall-clock limit in " + " ".join(timed_out)

    # Try to prove a survivor equal to the RTL
    if prove_equivalent(root, tree, row):
        return "equivalent", f"proved by eqy, see {tree}/equiv"
    return "survived", f"every test passed, no equivalence proof ({tree}/equiv)"


def main():
    parser = argparse.ArgumentParser(description="Plant each mutant in a copy of the RTL and run its tests")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--targets", default="", help="test targets that may run; a row runs if all of its tests are listed")
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout-factor", type=float, default=10.0)
    parser.add_argument("--min-timeout", type=float, default=60.0)
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--update-table", action="store_true", help="write each result into the status column")
    args = parser.parse_args()

    root = os.getcwd()
    slots = JobSlots()
    header, rows = read_table(args.table)
    allowed = set(args.targets.split())
    chosen = [row for row in rows
              if (args.all or set(row["test"].split()) <= allowed)
              and (not args.ids or row["id"] in args.ids)]
    skipped = [row for row in rows if row not in chosen and (not args.ids or row["id"] in args.ids)]
    sharing = ", slots shared with make" if slots.fifo is not None else ""
    print(f"[mutants] {len(chosen)} of {len(rows)} rows to run, {args.jobs} jobs{sharing}", flush=True)
    for row in skipped:
        print(f"[mutants] {row['id']} {row['unit']}: not run, {row['test']} not in the CI list", flush=True)
    os.makedirs(args.work, exist_ok=True)

    # Check that the unmutated copy builds, or no-build means nothing
    tree = os.path.join(args.work, "baseline", "lint")
    make_tree(root, tree)
    if not builds(tree, os.path.join(tree, "lint.log")):
        print(f"[mutants] FAIL the unmutated RTL does not build, see {tree}/lint.log")
        print(f"0 passed, {len(chosen)} failed")
        return 1

    # Run the unmutated tests first, to set time limits and to catch a test that fails anyway
    targets = sorted({target for row in chosen for target in row["test"].split()})
    limits, broken = {}, set()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {target: pool.submit(slots.run, run_baseline, root, args.work, target, 600) for target in targets}
        for target, future in futures.items():
            outcome, seconds = future.result()
            limits[target] = max(args.min_timeout, args.timeout_factor * seconds)
            if outcome != "pass":
                broken.add(target)

    # Run the mutants in parallel
    results = {}
    runnable = []
    for row in chosen:
        bad = broken & set(row["test"].split())
        if bad:
            results[row["id"]] = ("baseline-fail", "unmutated " + " ".join(sorted(bad)) + " fails")
        else:
            runnable.append(row)

    # Start the rows with the slowest tests first, so that none of them starts last and holds up the end
    runnable.sort(key=lambda row: max(limits[target] for target in row["test"].split()), reverse=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(slots.run, run_mutant, root, args.work, row, limits): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            results[row["id"]] = future.result()
            print(f"[mutants] {row['id']} {row['unit']} {row['operator']}: "
                  f"{results[row['id']][0]}, {results[row['id']][1]}", flush=True)

    # Count killed and equivalent rows as passed, waived survivors neither way
    passed = failed = waived = 0
    with open(os.path.join(args.work, "results.tsv"), "w") as handle:
        for row in chosen:
            status, detail = results[row["id"]]
            handle.write(f"{row['id']}\t{row['unit']}\t{status}\t{detail}\n")
            is_waived = row["note"].startswith("waived")
            if status in ("killed", "equivalent"):
                passed += 1
            elif status == "survived" and is_waived:
                waived += 1
            else:
                failed += 1
                print(f"[mutants] FAIL {row['id']} {row['file']}: {status}, {detail}")
            if args.update_table and status != "baseline-fail":
                row["status"] = status if status != "killed" else "killed " + detail.split()[1]
    if args.update_table:
        for row in skipped:
            if row["status"] == "drawn":
                row["status"] = "not run"
        write_table(args.table, header, rows)
    if sum(row["note"].startswith("waived") for row in rows) > MAX_WAIVED:
        print(f"[mutants] FAIL more than {MAX_WAIVED} rows waived")
        failed += 1
    print(f"[mutants] {waived} waived, {len(skipped)} not run, results in {args.work}/results.tsv")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
