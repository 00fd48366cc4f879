#!/usr/bin/env python3
"""Synthesis summary"""

import os
import re
import sys
from pathlib import Path

TARGET = {"default": 150000, "small": 80000}
BUDGET = Path(__file__).resolve().parent.parent / "syn" / "budget.tsv"
MACRO = re.compile(r"^fake(ram|regfile)")
PATH_COUNT = 10


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_cells(text):
    """Return {module: standard cells without macros}."""
    modules = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^=== (.+?) ===$", line)
        if header:
            name = header.group(1)
            continue
        if name is None or name == "design hierarchy":
            continue
        total = re.match(r"^\s+(\d+)\s+[\d.]+ cells$", line)
        if total:
            modules[name] = int(total.group(1))
            continue
        cell = re.match(r"^\s+(\d+)\s+[\d.]+\s+(\S+)$", line)
        if cell and MACRO.match(cell.group(2)):
            if name not in modules:
                raise ReportError(f"macro line before the cell count of {name}")
            modules[name] -= int(cell.group(1))
    if not modules:
        raise ReportError("no module found in the cell report")
    return modules


def parse_totals(text):
    """Return standard-cell area and {macro: count} of the whole design."""
    section = text.split("=== design hierarchy ===", 1)
    if len(section) != 2:
        raise ReportError("no design hierarchy section in the cell report")
    total = None
    macros = {}
    macro_area = 0.0
    for line in section[1].splitlines():
        found = re.match(r"^\s+(\d+)\s+([\d.]+) cells$", line)
        if found and total is None:
            total = float(found.group(2))
            continue
        cell = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if cell and MACRO.match(cell.group(3)):
            macros[cell.group(3)] = macros.get(cell.group(3), 0) + int(cell.group(1))
            macro_area += float(cell.group(2))
    if total is None:
        raise ReportError("no total area in the design hierarchy section")
    return total - macro_area, macros


def lef_area(macro):
    """Return the LEF SIZE area of one macro in um2."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise ReportError("FLOW_HOME is not set, so the macro LEF files cannot be read")
    path = Path(flow_home) / "platforms" / "asap7" / "lef" / f"{macro}.lef"
    found = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", read(path), re.M)
    if not found:
        raise ReportError(f"no SIZE in {path}")
    return float(found.group(1)) * float(found.group(2))


def parse_instances(text, top):
    """Map each kept instance path to its module, from the netlist."""
    children = {}
    module = None
    for line in text.splitlines():
        start = re.match(r"^module (\S+?)\(", line)
        if start:
            module = start.group(1)
            children[module] = []
            continue
        inst = re.match(r"^\s+(ogc_[\w$]+)\s+(\\\S+ |\w+)\s*\($", line)
        if inst and module:
            children[module].append((inst.group(2).strip().lstrip("\\"), inst.group(1)))
    if top not in children:
        raise ReportError(f"no module {top} in the netlist")
    paths = {}

    def walk(module, prefix):
        for inst, child in children.get(module, []):
            path = prefix + inst
            paths[path] = child
            walk(child, path + "/")

    walk(top, "")
    return paths


def unit_of(point, paths):
    parts = point.split("/")
    if len(parts) == 1:
        return "port"
    for depth in range(len(parts) - 1, 0, -1):
        prefix = "/".join(parts[:depth])
        if prefix in paths:
            return paths[prefix]
    return "ogc_top"


def parse_estimate(text):
    """Return the slack of the tool's own layout estimate."""
    found = re.search(r"the clock of \d+ ps is (met with|missed by) (-?[\d.]+) ps", text)
    if not found:
        raise ReportError("no layout estimate (FLOW-040) in the synthesis log")
    slack = float(found.group(2))
    return slack if found.group(1) == "met with" else -abs(slack)


def parse_timing(text):
    lines = text.splitlines()
    worst = None
    for line in lines:
        found = re.match(r"^worst slack (-?[\d.]+)$", line)
        if found:
            worst = float(found.group(1))
    if worst is None:
        raise ReportError("no worst slack in the timing report")
    ends = []
    for line in lines:
        found = re.match(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", line)
        if found:
            ends.append((float(found.group(2)), found.group(3), found.group(1)))
        elif line.startswith("Endpoint"):
            raise ReportError(f"unparsed line in the timing report: {line}")
    if not ends:
        raise ReportError("no endpoint in the timing report")
    return worst, ends


def base_name(module):
    """Strip the suffixes that synthesis gives to parameter variants and copies."""
    return re.sub(r"(__[0-9a-f]{8})?(\$\d+)?$", "", module)


def read_budget(build):
    """Return [(label, modules, allocation)] for one build."""
    column = 2 if build == "default" else 3
    parts = []
    for line in read(BUDGET).splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4:
            raise ReportError(f"unparsed line in {BUDGET.name}: {line}")
        parts.append((fields[0], fields[1].split(), int(fields[column])))
    if not parts:
        raise ReportError(f"no unit in {BUDGET.name}")
    return parts


def bus_name(point):
    """Name a point without bit and tile indices, so buses group."""
    return re.sub(r"\[\d+\]", "[*]", point)


def main():
    args = sys.argv[1:]
    units_folder = None
    if len(args) == 4 and args[0] == "--units":
        units_folder = Path(args[1])
        args = args[2:]
    if len(args) != 2 or args[1] not in TARGET:
        print("usage: synth_report.py [--units UNITS_DIR] BUILD_DIR default|small", file=sys.stderr)
        return 2
    folder = Path(args[0])
    build = args[1]
    # The cells per unit come from a synthesis that keeps the unit borders,
    # where the netlist of layout is optimized over them
    units_folder = units_folder or folder
    try:
        parts = read_budget(build)
        cells_text = read(folder / "cells.rpt")
        cell_area, macros = parse_totals(cells_text)
        cells = parse_cells(read(units_folder / "cells.rpt"))
        macro_sizes = {macro: lef_area(macro) for macro in macros}
        unit_paths = parse_instances(read(units_folder / "ogc_top.v"), "ogc_top")
        paths = parse_instances(read(folder / "ogc_top.v"), "ogc_top")
        block_cells = None
        if units_folder != folder:
            # Count every instance of the netlist of layout once
            block_modules = parse_cells(cells_text)
            counted = ["ogc_top"] + list(paths.values())
            lost = sorted(set(counted) - set(block_modules))
            if lost:
                raise ReportError(f"no cell count for modules {' '.join(lost)}")
            block_cells = sum(block_modules[module] for module in counted)
        worst, ends = parse_timing(read(folder / "timing.rpt"))
        layout_slack = parse_estimate(read(folder / "synth.log"))
        missing = sorted(set(unit_paths.values()) - set(cells))
        if missing:
            raise ReportError(f"no cell count for kept modules {' '.join(missing)}")
    except ReportError as error:
        print(f"FAIL {build} build: {error}")
        return 1

    # Give every instance to the nearest enclosing budgeted unit
    owner_of = {}
    for label, modules, _ in parts:
        for module in modules:
            owner_of[module] = label
    instances = [("", "ogc_top")] + sorted(unit_paths.items())
    part_cells = {label: 0 for label, _, _ in parts}
    sub_cells = {label: {} for label, _, _ in parts}
    for path, module in instances:
        chain = [module]
        prefix = path
        while "/" in prefix:
            prefix = prefix.rsplit("/", 1)[0]
            chain.append(unit_paths[prefix])
        if path:
            chain.append("ogc_top")
        label = next((owner_of[base_name(name)] for name in chain if base_name(name) in owner_of), None)
        if label is None:
            print(f"FAIL {build} build: instance {path} ({module}) lies under no budgeted unit")
            return 1
        count = cells[module]
        part_cells[label] += count
        name = base_name(module)
        sub_cells[label][name] = sub_cells[label].get(name, 0) + count

    # Print cells per unit and sub-unit beside the allocation
    if units_folder != folder:
        print(f"[report] {build} build (make synth-{build}), standard cells without RAM macros, "
              f"per unit from the synthesis with unit borders kept")
    else:
        print(f"[report] {build} build (make synth-{build}), standard cells without RAM macros")
    print(f"  {'Unit, own cells per module':<34} {'Allocation':>10} {'Cells':>9}  Note")
    total = 0
    allocation_total = 0
    for label, _, allocation in parts:
        count = part_cells[label]
        total += count
        allocation_total += allocation
        if count == 0:
            note = "not in the netlist"
        elif count > allocation:
            note = f"over by {count - allocation:,}"
        else:
            note = ""
        print(f"  {label:<34} {allocation:>10,} {count:>9,}  {note}")
        for name, sub in sorted(sub_cells[label].items(), key=lambda item: -item[1]):
            if len(sub_cells[label]) > 1:
                print(f"    {name:<32} {'':>10} {sub:>9,}")
    print(f"  {'Total':<34} {allocation_total:>10,} {total:>9,}")

    # Compare the netlist of layout with the area target
    if block_cells is not None:
        print(f"[report] netlist of layout, optimized over the unit borders: {block_cells:,} cells "
              f"({total - block_cells:,} fewer than with the borders kept)")
        total = block_cells
    target = TARGET[build]
    if total < target:
        print(f"AREA met: {total:,} cells, target under {target:,}")
    else:
        print(f"AREA MISSED: {total:,} cells, target under {target:,}, over by {total - target:,}")

    # Report the macros and the silicon area
    macro_count = sum(macros.values())
    macro_area = sum(count * macro_sizes[macro] for macro, count in macros.items())
    print("[report] RAM macros, area from the LEF SIZE")
    print(f"  {'Macro':<34} {'Count':>10} {'Area um2':>9}")
    for macro, count in sorted(macros.items()):
        print(f"  {macro:<34} {count:>10,} {count * macro_sizes[macro]:>9,.1f}")
    print(f"  {'Total':<34} {macro_count:>10,} {macro_area:>9,.1f}")
    print(f"[report] silicon area: {total:,} cells in {cell_area:,.1f} um2, "
          f"{macro_count} macros in {macro_area:,.1f} um2, total {cell_area + macro_area:,.1f} um2")

    # Report the slack
    verdict = "met" if worst >= 0 else "MISSED"
    print(f"TIMING {verdict}: worst setup slack {worst:.1f} ps at 3,125 ps, ideal clock and wires by fan-out")
    print(f"[report] slack by the layout estimate of synthesis: {layout_slack:.1f} ps")

    # Group the worst endpoints by start and end unit
    groups = {}
    for slack, start, end in sorted(ends):
        key = (unit_of(start, paths), unit_of(end, paths), bus_name(start), bus_name(end))
        if key not in groups:
            groups[key] = [slack, 0]
        groups[key][1] += 1
    print(f"[report] {PATH_COUNT} worst path groups (slack ps, endpoints, start unit -> end unit)")
    for (start_unit, end_unit, start, end), (slack, count) in list(groups.items())[:PATH_COUNT]:
        print(f"  {slack:9.1f} {count:4d}  {start_unit} -> {end_unit}: {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
