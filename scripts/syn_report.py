#!/usr/bin/env python3
# =============================================================================
# syn_report.py : cells per unit and setup slack per clock
# =============================================================================
"""Summarize one synthesis run of the ASAP7 flow.

Reads synth_stat.txt (Yosys statistics of the hierarchical netlist) and
dgn_sta.txt (worst setup path per corner and clock, written by syn/sta.tcl)
from the flow's report folder. Prints the worst setup slack of every clock at
every corner and the cell count of every unit, then the total. A missing
report, a missing section or a line that does not parse is an error, and a
negative slack or an unconstrained endpoint or port fails the run after the
summary.

A design that was synthesized unit by unit names the statistics of its top
level with --glue and those of every unit left there as a black box with
--unit. Each black box then counts as the cells of its unit, and the netlists
given with --netlists must not define a module twice.
"""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"report {path} is missing")
    with open(path, encoding="utf-8") as handle:
        return handle.read()


# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------
def parse_stat(text, path):
    """Local cell count of every module, and the total of the hierarchy."""
    sections = re.split(r"^=== (.+) ===\s*$", text, flags=re.MULTILINE)
    if len(sections) < 3:
        raise ReportError(f"{path}: no module sections")
    local = {}
    total = None
    for name, body in zip(sections[1::2], sections[2::2]):
        counts = re.findall(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", body, flags=re.MULTILINE)
        if name == "design hierarchy":
            if not counts:
                raise ReportError(f"{path}: design hierarchy has no cell total")
            total = int(counts[-1])
            continue
        if len(counts) > 1:
            raise ReportError(f"{path}: module {name} has {len(counts)} cell counts")
        if not counts and not re.search(r"^\s*\d+\s+(?:\S+\s+)?submodules$", body, flags=re.MULTILINE):
            raise ReportError(f"{path}: module {name} has neither cells nor submodules")
        local[name] = int(counts[0]) if counts else 0
    # Yosys leaves out the hierarchy section when the design is one module
    if total is None and len(local) == 1:
        total = sum(local.values())
    if total is None:
        raise ReportError(f"{path}: design hierarchy section is missing")
    if sum(local.values()) != total:
        raise ReportError(f"{path}: module counts add to {sum(local.values())}, total is {total}")
    return local, total


def parse_boxes(text, units):
    """Black-box instances of every module, by unit module name."""
    boxes = {}
    sections = re.split(r"^=== (.+) ===\s*$", text, flags=re.MULTILINE)
    for name, body in zip(sections[1::2], sections[2::2]):
        if name == "design hierarchy":
            continue
        # Lines after the submodule count list submodules, not cells
        cells = re.split(r"^\s*\d+\s+(?:\S+\s+)?submodules$", body, flags=re.MULTILINE)[0]
        for count, kind in re.findall(r"^\s*(\d+)\s+-\s+(\S+)$", cells, flags=re.MULTILINE):
            if kind in units:
                boxes.setdefault(name, {})[kind] = int(count)
    return boxes


def check_netlists(paths):
    """Every module is defined once across the netlists read together."""
    seen = {}
    for path in paths:
        for module in re.findall(r"^module\s+(\S+)", read(path), flags=re.MULTILINE):
            if module in seen:
                raise ReportError(f"module {module} is defined in {seen[module]} and {path}")
            seen[module] = path
    return seen


def hier_cells(args):
    """Cells per unit of a design synthesized unit by unit."""
    unit_dirs = {}
    for spec in args.unit:
        module, _, folder = spec.partition("=")
        if not folder:
            raise ReportError(f"--unit {spec} is not MODULE=FOLDER")
        unit_dirs[module] = folder
    glue_path = os.path.join(args.glue, "synth_stat.txt")
    glue_text = read(glue_path)
    local, total = parse_stat(glue_text, glue_path)
    boxes = parse_boxes(glue_text, unit_dirs)
    units, kinds = unit_cells(local, args.design)

    used = {}
    for module, counts in boxes.items():
        key = unit_of(module, args.design) or f"{args.design} (own logic)"
        for kind, count in counts.items():
            units[key] -= count
            total -= count
            used[kind] = used.get(kind, 0) + count
    for module in unit_dirs:
        if module not in used:
            raise ReportError(f"unit {module} is not a black box of {glue_path}")

    for module, count in used.items():
        path = os.path.join(unit_dirs[module], "synth_stat.txt")
        _, unit_total = parse_stat(read(path), path)
        key = module if count == 1 else f"{module} x{count}"
        units[key] = unit_total * count
        kinds[key] = "unit netlist"
        total += unit_total * count
    return units, kinds, total


def unit_of(module, design):
    """Instance path of the unit that holds a module: up to the first u_ step."""
    if module == design or "$" not in module:
        return None
    path = module.split("$", 1)[1].split(".")
    if path[0] == design:
        path = path[1:]
    for depth, step in enumerate(path):
        if step.startswith("u_"):
            return ".".join(path[:depth + 1])
    return ".".join(path)


def unit_cells(local, design):
    units = {}
    kinds = {}
    for module, cells in local.items():
        unit = unit_of(module, design)
        key = unit or f"{design} (own logic)"
        units[key] = units.get(key, 0) + cells
        if unit and module.split("$", 1)[1].split(".")[-1] == unit.split(".")[-1]:
            kinds[key] = module.split("$", 1)[0]
    if f"{design} (own logic)" not in units:
        raise ReportError(f"top module {design} is not in the statistics")
    return units, kinds


# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
def parse_sta(text, path):
    rows = []
    unconstrained = None
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        if fields[0] == "unconstrained":
            if len(fields) != 2 or not fields[1].isdigit():
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            unconstrained = int(fields[1])
            continue
        if len(fields) != 5:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        corner, clock, slack, start, end = fields
        if slack != "none":
            try:
                slack = float(slack)
            except ValueError as error:
                raise ReportError(f"{path}:{number}: slack '{slack}' is not a number") from error
        rows.append((corner, clock, slack, start, end))
    for corner in CORNERS:
        if not any(row[0] == corner for row in rows):
            raise ReportError(f"{path}: corner {corner} is missing")
    if not any(row[1] == "core_clk" for row in rows):
        raise ReportError(f"{path}: clock core_clk is missing")
    if unconstrained is None:
        raise ReportError(f"{path}: count of unconstrained endpoints is missing")
    return rows, unconstrained


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--design", required=True)
    parser.add_argument("--variant", required=True)
    parser.add_argument("--reports", required=True, help="flow report folder of the run")
    parser.add_argument("--logs", required=True, help="flow log folder of the run")
    parser.add_argument("--glue", help="report folder of the top level synthesized with black boxes")
    parser.add_argument("--unit", action="append", default=[],
                        help="MODULE=FOLDER, report folder of a unit left as a black box")
    parser.add_argument("--netlists", nargs="*", default=[], help="netlists read together")
    args = parser.parse_args()

    try:
        sta_path = os.path.join(args.reports, "dgn_sta.txt")
        if args.glue:
            if not args.unit or not args.netlists:
                raise ReportError("--glue needs --unit and --netlists")
            check_netlists(args.netlists)
            units, kinds, total = hier_cells(args)
        else:
            stat_path = os.path.join(args.reports, "synth_stat.txt")
            local, total = parse_stat(read(stat_path), stat_path)
            units, kinds = unit_cells(local, args.design)
        timing, unconstrained = parse_sta(read(sta_path), sta_path)
        read(os.path.join(args.logs, "dgn_sta.log"))
    except ReportError as error:
        print(f"syn_report: FAIL, {error}")
        return 1

    print(f"Synthesis of {args.design}, flow variant {args.variant}, ASAP7")
    print()
    print("Worst setup slack before placement (ps), paths from the reset ports left out")
    print(f"  {'corner':6} {'clock':10} {'slack':>9}  startpoint -> endpoint")
    failing = 0
    for corner, clock, slack, start, end in timing:
        shown = "no path" if slack == "none" else f"{slack:9.1f}"
        print(f"  {corner:6} {clock:10} {shown:>9}  {start} -> {end}")
        failing += slack != "none" and slack < 0
    print()
    print("Cells per unit")
    width = max(len(name) for name in units) + 2
    for name in sorted(units, key=lambda name: (-units[name], name)):
        kind = kinds.get(name, "")
        print(f"  {name:{width}} {kind:16} {units[name]:>9,}")
    print(f"  {'total':{width}} {'':16} {total:>9,}")
    print()
    print(f"setup: {'met' if failing == 0 else f'{failing} corner and clock pairs fail'}")
    print(f"unconstrained endpoints and ports: {unconstrained}"
          f"{'' if unconstrained == 0 else ', listed in dgn_sta_unconstrained.txt'}")
    return 0 if failing == 0 and unconstrained == 0 else 2


if __name__ == "__main__":
    sys.exit(main())
