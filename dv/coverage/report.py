#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the test plan's cover points from Verilator's data."""

import argparse
import fnmatch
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


COVER_NAME = re.compile(r"^c[p]?_[a-z0-9_]+(\.[a-z0-9_\[\]]+)?\*?$")


def plan_cover_points(path):
    """Return [(name, row)] from every "Cover point" column of the test plan's list tables."""
    if not os.path.isfile(path):
        fail(f"no test plan {path}")
    with open(path) as handle:
        lines = handle.read().splitlines()
    names = []
    columns = 0
    index = 0
    while index < len(lines):
        if not lines[index].strip().startswith(".. list-table::"):
            index += 1
            continue
        # Gather the rows of one table
        rows = []
        index += 1
        while index < len(lines) and (not lines[index].strip() or lines[index].startswith("   ")):
            text = lines[index]
            if text.startswith("   * - "):
                rows.append([text[7:].strip()])
            elif text.startswith("     - ") and rows:
                rows[-1].append(text[7:].strip())
            elif text.startswith("       ") and rows:
                rows[-1][-1] += " " + text.strip()
            index += 1
        if not rows:
            continue
        header = rows[0]
        found = [number for number, cell in enumerate(header) if cell.lower().startswith("cover point")]
        if not found:
            continue
        columns += 1
        column = found[0]
        for number, row in enumerate(rows[1:], 2):
            if len(row) != len(header):
                fail(f"{path}: table of '{header[0]}', row {number} has {len(row)} cells, not {len(header)}")
            cell = row[column]
            literals = re.findall(r"``([^`]+)``", cell)
            if not literals and not cell.lower().startswith("none"):
                fail(f"{path}: row '{row[0]}' names no cover point and does not say none: {cell}")
            for literal in literals:
                if not COVER_NAME.match(literal):
                    fail(f"{path}: row '{row[0]}': '{literal}' is not a cover point name")
                names.append((literal, row[0]))
    if not columns:
        fail(f"{path}: no table with a Cover points column")
    return names


def read_cover_data(dats):
    """Return {(name, bin): [count, {run: count}]} for named cover properties and covergroup bins."""
    points = {}
    for dat in dats:
        run = os.path.basename(dat)[:-len(".dat")]
        with open(dat, errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = re.match(r"^C '(.*)' (\d+)$", text)
                if not match:
                    fail(f"{dat}:{number}: unparsed line: {text[:80]}")
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
                kind = fields.get("t")
                if kind == "user":
                    name = fields.get("o", "")
                    if not COVER_NAME.match(name):
                        continue
                    key = (name, "")
                elif kind == "covergroup":
                    parts = fields.get("h", "").split(".", 2)
                    if len(parts) != 3:
                        fail(f"{dat}:{number}: covergroup point without group, coverpoint and bin: {fields.get('h')}")
                    key = (parts[1], parts[2])
                else:
                    continue
                entry = points.setdefault(key, [0, {}])
                count = int(match.group(2))
                entry[0] += count
                if count:
                    entry[1][run] = entry[1].get(run, 0) + count
    return points


def build_rule_of(label, build_rules, kind):
    """Return the first build rule of a kind that matches a cover point."""
    for rule in build_rules:
        if rule[0] == kind and fnmatch.fnmatchcase(label, rule[1]):
            return rule
    return None


def apply_build_rules(points, build_rules, run_builds):
    """Apply the rules on cover points that exist only in some builds, and return the failures.

    A "builds" rule keeps the counts of the runs of its builds only, so that
    a point is reached only by a run of a build that has it. A "never" rule
    fails the report when a run of one of its builds reaches the point, for
    logic that such a build must leave out. A rule that matches no point in
    the data fails too. Runs missing from the run list are unit runs.
    """
    failures = 0
    used = set()
    for key, entry in points.items():
        label = key[0] + (f".{key[1]}" if key[1] else "")
        never = build_rule_of(label, build_rules, "never")
        if never:
            used.add(never[4])
            for run, count in sorted(entry[1].items()):
                build = run_builds.get(run, "unit")
                if count and build in never[2]:
                    print(f"[coverage] error: {label} must not be reached in the {build} build ({never[3]}), "
                          f"but run {run} reached it {count} times")
                    failures += 1
        rule = build_rule_of(label, build_rules, "builds")
        if not rule:
            continue
        used.add(rule[4])
        kept = {run: count for run, count in entry[1].items() if run_builds.get(run, "unit") in rule[2]}
        dropped = sum(entry[1].values()) - sum(kept.values())
        if dropped:
            print(f"[coverage] {label}: {dropped} hits of runs outside the builds {', '.join(rule[2])} not counted")
        entry[0] = sum(kept.values())
        entry[1] = kept
    for kind, pattern, builds, reason, number in build_rules:
        if number not in used:
            print(f"[coverage] error: {kind} rule {number} matches no cover point in the data: {pattern}")
            failures += 1
    return failures


def check_cover_points(plan, points, rules, build_rules=(), run_builds=None):
    """Print every cover point of the test plan and return the number of failures."""
    names = plan_cover_points(plan)
    excluded = {name: (reason, number) for name, reason, number in rules}
    failures = apply_build_rules(points, build_rules, run_builds or {})
    resolved = []
    seen = set()
    for name, row in names:
        if name in seen:
            continue
        seen.add(name)
        if "*" in name:
            keys = sorted(key for key in points
                          if fnmatch.fnmatchcase(key[0], name) or fnmatch.fnmatchcase(".".join(key).rstrip("."), name))
        elif "." in name:
            keys = [key for key in points if ".".join(key) == name]
        else:
            keys = sorted(key for key in points if key[0] == name)
        if not keys:
            print(f"[coverage] error: {name} ({row}) is not in the coverage data")
            failures += 1
            continue
        resolved += [(key, name, row) for key in keys]

    print(f"\n[coverage] {len(resolved)} cover points of {plan} ({len(seen)} names)")
    print(f"  {'cover point':<44} {'count':>9} {'runs':>5}  run with the most")
    unreached = []
    used_rules = set()
    for key, name, row in resolved:
        label = key[0] + (f".{key[1]}" if key[1] else "")
        count, runs = points[key]
        rule = excluded.get(label) or excluded.get(key[0]) or excluded.get(name)
        if rule:
            used_rules.add(rule[1])
        first = max(sorted(runs), key=lambda run: runs[run]) if runs else "-"
        note = ""
        if count and rule:
            note = "  reached, but excluded"
            failures += 1
        elif not count and rule:
            note = f"  excluded: {rule[0]}"
        elif not count:
            note = "  NOT REACHED"
            unreached.append(label)
        print(f"  {label:<44} {count:>9} {len(runs):>5}  {first}{note}")
    for name, reason, number in rules:
        if number not in used_rules:
            print(f"[coverage] error: cover exclusion {number} names no cover point of the test plan: {name}")
            failures += 1
    if unreached:
        print(f"[coverage] {len(unreached)} cover points reached by no run: {' '.join(unreached)}")
    failures += len(unreached)
    others = sorted(".".join(key).rstrip(".") for key in points
                    if not any(key == entry[0] for entry in resolved))
    if others:
        print(f"[coverage] {len(others)} cover points in the data are not in the test plan: {' '.join(others)}")
    return failures


def read_exclusions(path):
    """Return the line rules (file, first text, last text, reason, line number), the
    cover point rules (name, reason, line number) and the build rules (kind, name
    pattern, builds, reason, line number)."""
    rules = []
    covers = []
    builds = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if fields[0] == "cover":
                if len(fields) != 3 or not COVER_NAME.match(fields[1]) or not fields[2]:
                    fail(f"{path}:{number}: expected 'cover | name | reason': {text}")
                covers.append((fields[1], fields[2], number))
                continue
            if fields[0] in ("builds", "never"):
                names = [name.strip() for name in fields[2].split(",")] if len(fields) == 4 else []
                if len(fields) != 4 or not fields[1] or not all(names) or not fields[3]:
                    fail(f"{path}:{number}: expected '{fields[0]} | name pattern | build, build | reason': {text}")
                builds.append((fields[0], fields[1], tuple(names), fields[3], number))
                continue
            if len(fields) == 3:
                fields.insert(2, "")
            if len(fields) != 4 or not all(fields[:2]) or not fields[3]:
                fail(f"{path}:{number}: expected 'file | text | [last text |] reason': {text}")
            rules.append((*fields, number))
    return rules, covers, builds


def read_run_builds(path):
    """Return {run: build} from lines of a run name and its build."""
    run_builds = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            fields = text.split()
            if not fields:
                continue
            if len(fields) != 2:
                fail(f"{path}:{number}: expected 'run build': {text.strip()}")
            run_builds[fields[0]] = fields[1]
    return run_builds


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
    parser.add_argument("--plan", required=True, help="test plan whose cover points must be reached")
    parser.add_argument("--run-builds", required=True, help="file of lines 'run build' for the top-level runs")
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
    line_rules, cover_rules, build_rules = read_exclusions(args.exclusions)
    run_builds = read_run_builds(args.run_builds)
    dropped = apply_exclusions(rtl, line_rules)
    points = read_cover_data(args.dats)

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

    # Check the cover points last, so that the figures above are printed either way
    failures = check_cover_points(args.plan, points, cover_rules, build_rules, run_builds)
    if failures:
        print(f"[coverage] error: {failures} cover point checks failed")
    if line_total < TARGET or branch_total < TARGET:
        print(f"[coverage] error: line or branch coverage under {TARGET:.0f}%")
        failures += 1
    if failed:
        print(f"[coverage] error: {len(failed)} runs failed")
        failures += 1
    if failures:
        sys.exit(1)
    print("[coverage] every cover point of the test plan was reached or is excluded with a reason")


if __name__ == "__main__":
    main()
