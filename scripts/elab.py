#!/usr/bin/env python3
# =============================================================================
# elab.py : Yosys elaboration with latch, loop and driver checks
# =============================================================================
"""Elaborate the design in Yosys and fail on any latch, combinational loop,
undriven or multiply driven net.

Yosys reads the design through read_slang, runs hierarchy -check, proc and
flatten, then check -nolatches, and writes the netlist as RTLIL. The log is
parsed line by line: every warning and error fails the run, and so does a
missing pass banner or a missing closing line. read_slang drives a net that
has no driver from a constant x through a buffer, so such buffers in the
RTLIL are reported as undriven nets. read_slang also turns an always_comb
that does not assign a variable on every path into a multiplexer feeding its
own output, so an inferred latch is reported as a logic loop.
"""

import argparse
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import flist  # noqa: E402

REQUIRED = [
    "Executing HIERARCHY pass",
    "Executing PROC pass",
    "Executing FLATTEN pass",
    "Executing CHECK pass",
    "Found and reported 0 problems.",
    "End of script.",
]


def undriven_nets(rtlil_path):
    """Names of wires driven by a constant with x bits, through a $buf cell
    or a module-level connect."""
    found = []
    cell_type = None
    ports = {}
    with open(rtlil_path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "cell":
                cell_type = words[1]
                ports = {}
            elif words[0] == "end" and cell_type is not None:
                if cell_type == "$buf" and re.fullmatch(r"\d+'[x]+", ports.get("\\A", "")):
                    found.append(ports.get("\\Y", "?"))
                cell_type = None
            elif words[0] == "connect" and cell_type is not None and len(words) >= 3:
                ports[words[1]] = " ".join(words[2:])
            elif words[0] == "connect" and cell_type is None and len(words) >= 3:
                if re.fullmatch(r"\d+'[01xz]*x[01xz]*", words[-1]):
                    found.append(words[1])
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", required=True, help="directory that stands for rtl/")
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--list", default="rtl/dgn.f")
    parser.add_argument("-G", dest="params", action="append", default=[], help="NAME=VALUE")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    log_path = os.path.join(args.out, "yosys.log")
    rtlil_path = os.path.join(args.out, f"{args.top}.il")

    try:
        sources = flist.files([args.list], args.root)
    except (OSError, ValueError) as error:
        print(f"elab: FAIL, {error}")
        return 1

    params = " ".join(f"-G {p}" for p in args.params)
    script = "\n".join([
        f"read_slang -D SYNTHESIS --top {args.top} {params} " + " ".join(sources),
        f"hierarchy -check -top {args.top}",
        "proc",
        "flatten",
        "check -nolatches",
        f"write_rtlil {rtlil_path}",
        "stat",
    ])
    script_path = os.path.join(args.out, "elab.ys")
    with open(script_path, "w", encoding="utf-8") as handle:
        handle.write(script + "\n")

    result = subprocess.run(["yosys", "-q", "-l", log_path, "-s", script_path],
                            stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, check=False)

    problems = []
    if result.returncode != 0:
        problems.append(f"yosys exited with {result.returncode}")
    try:
        with open(log_path, encoding="utf-8", errors="replace") as handle:
            log = handle.read().splitlines()
    except OSError:
        log = []
        problems.append("no Yosys log")

    for needed in REQUIRED:
        if not any(needed in line for line in log):
            problems.append(f"log line missing: '{needed}'")
    for number, line in enumerate(log, 1):
        if re.match(r"\s*(Warning|ERROR|Error)\b", line) or "Latch inferred" in line:
            detail = [line.strip()]
            for follow in log[number:number + 8]:
                if not follow.startswith(" "):
                    break
                detail.append(follow.strip())
            problems.append(f"yosys.log:{number}: " + " | ".join(detail))

    if os.path.isfile(rtlil_path) and result.returncode == 0:
        for net in undriven_nets(rtlil_path):
            problems.append(f"undriven net {net}")
    elif result.returncode == 0:
        problems.append("netlist was not written")

    if problems:
        for problem in problems:
            print(f"elab: {problem}")
        print(f"elab: FAIL, {len(problems)} problems, log {log_path}")
        return 1
    print(f"elab: PASS, {args.top} with no latch, loop, undriven or multiply driven net")
    return 0


if __name__ == "__main__":
    sys.exit(main())
