#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator info file."""

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0


def fail(message):
    print(f"[coverage] error: {message}")
    sys.exit(1)


def read_info(path):
    """Return {file: (lines {line: count}, branches {(line, block, name): count})}."""
    files = {}
    current = None
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text:
                continue
            tag, _, value = text.partition(":")
            if tag == "SF":
                current = files.setdefault(value, ({}, {}))
            elif tag == "DA":
                line, count = value.split(",")[:2]
                current[0][int(line)] = current[0].get(int(line), 0) + int(count)
            elif tag == "BRDA":
                line, block, name, count = value.split(",")
                key = (int(line), block, name)
                current[1][key] = current[1].get(key, 0) + (0 if count == "-" else int(count))
            elif tag in ("TN", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH", "end_of_record"):
                continue
            else:
                fail(f"{path}:{number}: unparsed line: {text}")
    return files


def read_exclusions(path):
    """Return (file, first text, last text, reason, line number) for every exclusion."""
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) == 3:
                fields.insert(2, "")
            if len(fields) != 4 or not all(fields[:2]) or not fields[3]:
                fail(f"{path}:{number}: expected 'file | text | [last text |] reason': {text}")
            rules.append((*fields, number))
    return rules


def excluded_lines(source, first, last):
    """Return the lines holding first, or each range from first to the next line holding last."""
    lines = []
    index = 0
    while index < len(source):
        if first in source[index]:
            end = index
            if last:
                while end < len(source) and last not in source[end]:
                    end += 1
                if end == len(source):
                    return []
            lines += range(index + 1, end + 2)
            index = end
        index += 1
    return lines


def apply_exclusions(files, rules):
    """Drop the lines and branches that match an exclusion, and return what was dropped."""
    dropped = []
    for name, first, last, reason, number in rules:
        if not os.path.isfile(name):
            fail(f"exclusion {number}: no file {name}")
        with open(name) as handle:
            source = handle.read().splitlines()
        lines = excluded_lines(source, first, last)
        if not lines:
            fail(f"exclusion {number}: '{first}' not found in {name}")
        hits, branches = files.get(name, ({}, {}))
        found = 0
        for line in lines:
            if line in hits:
                del hits[line]
                found += 1
            for key in [key for key in branches if key[0] == line]:
                del branches[key]
                found += 1
        if not found:
            fail(f"exclusion {number}: {name} lines {lines[0]}-{lines[-1]} hold no coverage point")
        dropped.append((name, f"{lines[0]}-{lines[-1]}" if len(lines) > 1 else str(lines[0]), found, reason))
    return dropped


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit:>6}/{total:<6} {percent(hit, total):>6.1f}" if total else f"{hit:>6}/{total:<6} {'-':>6}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--missed", help="write the unreached lines and branches here")
    parser.add_argument("dats", nargs="+")
    args = parser.parse_args()

    # Check every run left its data and a verdict
    verdicts = []
    for dat in args.dats:
        name = os.path.basename(dat)[:-len(".dat")]
        log = os.path.join(args.runs, name + ".log")
        if not os.path.isfile(dat) or os.path.getsize(dat) == 0:
            fail(f"{name}: no coverage data in {dat}")
        if not os.path.isfile(log):
            fail(f"{name}: no log {log}")
        with open(log) as handle:
            text = handle.read()
        exit_code = re.findall(r"^exit (\d+)$", text, re.M)
        verdict = re.findall(r"^((?:PASS|FAIL)\b.*)$", text, re.M)
        if not verdict:
            fail(f"{name}: no PASS or FAIL line in {log}")
        if not exit_code or (exit_code[-1] != "0" and verdict[-1].startswith("PASS")):
            fail(f"{name}: simulation exited with {exit_code[-1] if exit_code else 'no code'}")
        verdicts.append((name, verdict[-1]))

    if not os.path.isfile(args.info):
        fail(f"no merged coverage {args.info}")
    files = read_info(args.info)
    rtl = {name: data for name, data in files.items() if name.startswith("rtl/")}
    if not rtl:
        fail("no RTL file in the merged coverage")
    dropped = apply_exclusions(rtl, read_exclusions(args.exclusions))

    # Name the RTL files that hold no coverage point at all
    bare = sorted(name for name in glob.glob("rtl/*/*.v") if name not in rtl)

    # Print the runs
    print("[coverage] runs")
    for name, verdict in verdicts:
        print(f"  {name:<20} {verdict}")

    # Print per-file figures
    print(f"\n{'file':<36} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    total = [0, 0, 0, 0]
    below = []
    missed = []
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name in sorted(rtl):
        hits, branches = rtl[name]
        counts = [sum(1 for count in hits.values() if count), len(hits),
                  sum(1 for count in branches.values() if count), len(branches)]
        line_pct = percent(counts[0], counts[1])
        branch_pct = percent(counts[2], counts[3])
        print(f"{name:<36} {figure(counts[0], counts[1])} {figure(counts[2], counts[3])}")
        unit = name.split("/")[1]
        for index in range(4):
            total[index] += counts[index]
            units[unit][index] += counts[index]
        if line_pct < TARGET or branch_pct < TARGET:
            below.append((name, line_pct, branch_pct))
        missed += [(name, line, "line") for line, count in sorted(hits.items()) if not count]
        missed += [(name, key[0], key[2]) for key, count in sorted(branches.items()) if not count]

    # Print per-unit figures and the total
    print(f"\n{'unit':<36} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for unit in sorted(units):
        counts = units[unit]
        print(f"{unit:<36} {figure(counts[0], counts[1])} {figure(counts[2], counts[3])}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':<36} {figure(total[0], total[1])} {figure(total[2], total[3])}")

    # Print exclusions and the shortfall
    print(f"\n[coverage] {len(dropped)} exclusions applied")
    for name, lines, found, reason in dropped:
        print(f"  {name}:{lines} ({found} points): {reason}")
    print(f"\n[coverage] target {TARGET:.0f}% of lines and of branches: "
          f"lines {line_total:.1f}% {'met' if line_total >= TARGET else 'NOT MET'}, "
          f"branches {branch_total:.1f}% {'met' if branch_total >= TARGET else 'NOT MET'}")
    if below:
        print(f"[coverage] {len(below)} files under {TARGET:.0f}%")
        for name, line_pct, branch_pct in below:
            print(f"  {name:<36} lines {line_pct:5.1f}%  branches {branch_pct:5.1f}%")
    if bare:
        print(f"[coverage] {len(bare)} RTL files hold no line or branch point (continuous assignments "
              f"and instances only): {' '.join(bare)}")
    failed = [name for name, verdict in verdicts if not verdict.startswith("PASS")]
    if failed:
        print(f"[coverage] {len(failed)} runs did not pass in this simulator: {' '.join(failed)}")

    # Write the unreached points
    if args.missed:
        with open(args.missed, "w") as handle:
            for name, line, kind in missed:
                handle.write(f"{name}:{line} {kind}\n")
        print(f"[coverage] {len(missed)} unreached lines and branches listed in {args.missed}")


if __name__ == "__main__":
    main()
