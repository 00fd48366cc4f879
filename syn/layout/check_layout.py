#!/usr/bin/env python3
"""Layout check"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NICKNAME = "ogc"

# Census reports, one per flow step, and the kinds that they count
CENSUS_STEPS = ("1_synth", "2_1_floorplan", "3_5_place_dp", "4_1_cts", "5_1_grt", "6_report")
CENSUS_KINDS = ("tie", "port", "clock", "hold", "repair", "logic", "diode", "new", "synthesis")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_summary(text):
    """Return the figures that the final-report hook writes."""
    fields = {}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "nets" and len(words) == 3:
                fields[f"nets {words[1]}"] = int(words[2])
            elif words[0] in ("cells", "macros") and len(words) == 2:
                fields[words[0]] = int(words[1])
            elif words[0] in ("cell_area", "macro_area") and len(words) == 2:
                fields[words[0]] = float(words[1])
            elif words[0] in ("core_area", "die_area") and len(words) == 4:
                fields[words[0]] = tuple(float(word) for word in words[1:])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"unparsed line in the summary: {line}") from None
    wanted = ("nets routed", "nets unrouted", "cells", "cell_area", "macros",
              "macro_area", "core_area", "die_area")
    missing = [name for name in wanted if name not in fields]
    if missing:
        raise ReportError(f"no {', '.join(missing)} in the summary")
    return fields


def parse_ends(text, name):
    """Return the slacks of an end report, or [] for "No paths found"."""
    if text.strip() == "No paths found.":
        return []
    slacks = []
    in_table = False
    for line in text.splitlines():
        if line.startswith("----"):
            in_table = True
            continue
        if not line.strip():
            in_table = False
            continue
        if not in_table:
            continue
        found = re.match(r"^\S.*?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$", line)
        if not found:
            raise ReportError(f"unparsed line in {name}: {line}")
        slacks.append(float(found.group(3)))
    if not slacks:
        raise ReportError(f"no end in {name}")
    return slacks


def parse_drc(report, log):
    """Return the router's violation count, from its report and its log."""
    entries = len(re.findall(r"^\s*violation type:", report, re.M))
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        raise ReportError("no violation count in the detailed-route log")
    if int(counts[-1]) != entries:
        raise ReportError(f"the detailed-route log counts {counts[-1]} violations, its report {entries}")
    return entries


def parse_census(reports):
    """Return the cell count of each kind after each step."""
    census = {}
    for step in CENSUS_STEPS:
        name = f"census_{step}.rpt"
        counts = {}
        for line in read(reports / name).splitlines():
            words = line.split()
            if len(words) != 2 or words[0] not in CENSUS_KINDS or not words[1].isdigit():
                raise ReportError(f"unparsed line in {name}: {line}")
            counts[words[0]] = int(words[1])
        missing = [kind for kind in CENSUS_KINDS if kind not in counts]
        if missing:
            raise ReportError(f"no {', '.join(missing)} in {name}")
        census[step] = counts
    return census


def added_cells(census):
    """Return the cells that layout added and removed, by kind."""
    def change(kinds, first, last):
        return sum(census[last][kind] - census[first][kind] for kind in kinds)

    synth, floorplan, placed, cts, _, final = CENSUS_STEPS
    return [
        ("tie cells", change(["tie"], synth, final)),
        ("port buffers", change(["port"], synth, final)),
        ("design repair up to placement", change(["repair", "logic"], synth, placed)),
        ("clock tree", change(["clock"], synth, final)),
        ("setup repair after the clock tree", change(["repair", "logic"], placed, cts)),
        ("hold repair", change(["hold"], synth, final)),
        ("repair after global route", change(["repair", "logic"], cts, final)),
        ("other new cells", change(["diode", "new"], synth, final)),
        ("synthesized cells removed up to floorplan", change(["synthesis"], synth, floorplan)),
        ("synthesized cells removed in placement", change(["synthesis"], floorplan, placed)),
        ("synthesized cells removed in repair", change(["synthesis"], placed, final)),
    ]


def check_run(work, run):
    reports = work / "reports" / "asap7" / NICKNAME / run
    logs = work / "logs" / "asap7" / NICKNAME / run
    summary = parse_summary(read(reports / "6_summary.rpt"))
    census = parse_census(reports)
    synthesized = sum(census[CENSUS_STEPS[0]].values())
    final = sum(census[CENSUS_STEPS[-1]].values())
    if final != summary["cells"]:
        raise ReportError(f"the final census counts {final} cells, the summary {summary['cells']}")
    summary["synthesized"] = synthesized
    summary["added"] = added_cells(census)
    drc = parse_drc(read(reports / "5_route_drc.rpt"), read(logs / "5_2_route.log"))
    timing = {}
    for corner in CORNERS:
        for delay in ("max", "min"):
            worst_name = f"6_worst_{corner}_{delay}.rpt"
            worst = parse_ends(read(reports / worst_name), worst_name)
            if not worst:
                raise ReportError(f"no constrained path in {worst_name}")
            failing_name = f"6_failing_{corner}_{delay}.rpt"
            failing = parse_ends(read(reports / failing_name), failing_name)
            timing[corner, delay] = (min(worst), sum(slack for slack in failing if slack < 0), len(failing))
    return summary, drc, timing


def main():
    if len(sys.argv) < 3:
        print("usage: check_layout.py WORK_DIR RUN...", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    failed = 0
    for run in sys.argv[2:]:
        print(f"[check] {run} run, reports in {work / 'reports' / 'asap7' / NICKNAME / run}")
        try:
            summary, drc, timing = check_run(work, run)
        except ReportError as error:
            print(f"FAIL {run}: {error}")
            failed += 1
            continue

        # Print the figures of the run
        core = summary["core_area"]
        die = summary["die_area"]
        print(f"  nets routed {summary['nets routed']:,}, unrouted {summary['nets unrouted']:,}")
        print(f"  router DRC violations {drc}")
        for corner in CORNERS:
            for delay, kind in (("max", "setup"), ("min", "hold")):
                worst, total, count = timing[corner, delay]
                print(f"  {corner} {kind:<5} worst slack {worst:9.2f} ps, total negative {total:10.2f} ps "
                      f"over {count} ends")
        print(f"  cells {summary['cells']:,} in {summary['cell_area']:,.1f} um2, "
              f"macros {summary['macros']} in {summary['macro_area']:,.1f} um2")
        print(f"  cells added by layout {summary['cells'] - summary['synthesized']:+,} "
              f"to {summary['synthesized']:,} synthesized")
        for kind, count in summary["added"]:
            print(f"    {kind:<42} {count:+8,}")
        print(f"  core {core[0]:.2f} x {core[1]:.2f} um ({core[2]:,.1f} um2), "
              f"die {die[0]:.2f} x {die[1]:.2f} um ({die[2]:,.1f} um2)")

        # Hold the run to the limits
        faults = []
        if summary["nets unrouted"]:
            faults.append(f"{summary['nets unrouted']} unrouted nets")
        if drc:
            faults.append(f"{drc} router DRC violations")
        for (corner, delay), (worst, _, _) in timing.items():
            if worst < 0:
                faults.append(f"{'setup' if delay == 'max' else 'hold'} slack {worst:.2f} ps at {corner}")
        if faults:
            print(f"FAIL {run}: {', '.join(faults)}")
            failed += 1
        else:
            print(f"PASS {run}: every net routed, no DRC violation, no negative slack at WC or BC")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
