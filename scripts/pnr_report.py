#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : slack, DRC count and area of one routed design
# =============================================================================
"""Summarize one place-and-route run of the ASAP7 flow.

Reads dgn_pnr.txt (slack per corner and area, written by syn/pnr_sta.tcl)
from the flow's report folder, the DRC count of detailed routing from
5_2_route.json and the peak memory of every step from the step logs. A
missing report, key or log line is an error. A setup or hold violation at
either corner, a DRC, an unrouted net or an unconstrained endpoint or port
fails the run after the summary.
"""

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
TIMING_KEYS = [f"{check}_{kind}_{corner}" for corner in CORNERS
               for check in ("setup", "hold") for kind in ("wns", "tns")]
AREA_KEYS = ["unconstrained", "unrouted_nets", "core_area_um2", "cell_area_um2", "macro_area_um2", "macro_count", "utilization_pct"]
DRC_KEY = "detailedroute__route__drc_errors"
PEAK = re.compile(r"Peak memory: (\d+)KB")

# Steps run by 'finish', in flow order
STEPS = ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "3_4_place_resized", "3_5_place_dp",
         "4_1_cts", "5_1_grt", "5_2_route", "6_report")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"report {path} is missing")
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def parse_summary(path):
    values = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        try:
            values[words[0]] = float(words[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: '{words[1]}' is not a number") from None
    missing = [key for key in TIMING_KEYS + AREA_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def parse_drc(path):
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    if DRC_KEY not in metrics:
        raise ReportError(f"{path}: no {DRC_KEY}")
    return int(metrics[DRC_KEY])


def parse_memory(logs):
    """Peak resident memory over the step logs, in MiB, and its step."""
    peak = (0, None)
    for step in STEPS:
        paths = glob.glob(os.path.join(logs, f"{step}*.log"))
        if not paths:
            raise ReportError(f"log of step {step} is missing in {logs}")
        for path in paths:
            found = PEAK.findall(read(path))
            if not found:
                raise ReportError(f"{path}: no peak memory line")
            peak = max(peak, (max(int(kb) for kb in found) // 1024, os.path.basename(path)))
    return peak


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--design", required=True)
    parser.add_argument("--params", default="", help="unit parameters of a reduced size, name/value pairs")
    parser.add_argument("--reports", required=True, help="report folder of the flow variant")
    parser.add_argument("--logs", required=True, help="log folder of the flow variant")
    args = parser.parse_args()

    try:
        values = parse_summary(os.path.join(args.reports, "dgn_pnr.txt"))
        drc = parse_drc(os.path.join(args.logs, "5_2_route.json"))
        memory, memory_step = parse_memory(args.logs)
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    print(f"{args.design} after routing (ps, um2), {args.params or 'default build parameters'}")
    print(f"  {'corner':<8}{'setup WNS':>12}{'setup TNS':>12}{'hold WNS':>12}{'hold TNS':>12}")
    for corner in CORNERS:
        print(f"  {corner:<8}{values[f'setup_wns_{corner}']:>12.1f}{values[f'setup_tns_{corner}']:>12.1f}"
              f"{values[f'hold_wns_{corner}']:>12.1f}{values[f'hold_tns_{corner}']:>12.1f}")
    print(f"  DRC count            {drc}")
    print(f"  unrouted nets        {int(values['unrouted_nets'])}")
    print(f"  unconstrained        {int(values['unconstrained'])}")
    print(f"  core utilization     {values['utilization_pct']:.1f} %")
    print(f"  standard-cell area   {values['cell_area_um2']:.1f}")
    print(f"  macros               {int(values['macro_count'])} ({values['macro_area_um2']:.1f})")
    print(f"  core area            {values['core_area_um2']:.1f}")
    print(f"  peak memory          {memory} MiB ({memory_step})")

    failures = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if values[f"{check}_wns_{corner}"] < 0:
                failures.append(f"{check} at {corner}")
    if drc > 0:
        failures.append(f"{drc} DRC")
    if values["unconstrained"] > 0:
        failures.append(f"{int(values['unconstrained'])} unconstrained endpoints or ports")
    if values["unrouted_nets"] > 0:
        failures.append(f"{int(values['unrouted_nets'])} unrouted nets")
    if failures:
        print(f"pnr_report: {args.design} fails {', '.join(failures)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
