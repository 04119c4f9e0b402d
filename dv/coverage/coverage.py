#!/usr/bin/env python3
# =============================================================================
# coverage.py : check the coverage data of the last make test
# =============================================================================
"""Check the coverage of the last make test.

make test builds every model with line and branch coverage and writes one data
file per test run into the data folder, with results.txt naming every test of
the run and its exit code. verilator_coverage merges the files, writes the lcov
file and annotates the sources. This script only reads that output: a line is
an lcov DA line of a file under rtl/, hit when any point on it is hit, and a
branch is a point of the merged data other than a plain block, merged across
instances and builds by source position (file, line, column, kind). Files that
coverage.vlt turns off carry no points. The check fails on a partial run, a
test without its data, an unparsed line, a unit below the limits, a cover point
neither hit nor waived, and an exclusion that no longer matches.
"""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")
FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")


def table(path, what):
    """First word and the rest of every line of a list, without comments."""
    rows = {}
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split(None, 1)
            if not words or words[0].startswith("#"):
                continue
            if len(words) < 2 or words[0] in rows:
                raise SystemExit(f"coverage: {path}:{number}: {what} without its text, or listed twice")
            rows[words[0]] = words[1].strip()
    return rows


def tests_of_run(args, problems, notes):
    """Data and cover files of the run, after checking every test of the list."""
    results_path = os.path.join(args.data, "results.txt")
    if not os.path.exists(results_path):
        raise SystemExit(f"coverage: {results_path} is missing, run make test first (with COVERAGE=1)")
    results = {}
    with open(results_path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split()
            if len(words) != 2 or not words[1].isdigit():
                raise SystemExit(f"coverage: {results_path}:{number}: unparsed line: {text.strip()}")
            results[words[0]] = int(words[1])
    known = table(args.known, "known issue")
    data, covers = [], []
    for name, code in results.items():
        if name not in args.tests:
            continue
        files = sorted(glob.glob(os.path.join(args.data, f"{name}.dat")) +
                       glob.glob(os.path.join(args.data, f"{name}.[0-9]*.dat")))
        cover = os.path.join(args.data, f"{name}.cover")
        if code == 0 and not files:
            problems.append(f"{name} passed without its data file {name}.dat")
        elif code == 0 and name.startswith("top_") and not os.path.exists(cover):
            problems.append(f"{name} passed without its cover-point file {name}.cover")
        elif code != 0 and name in known:
            notes.append(f"{name} failed (exit {code}), a known issue, {len(files)} data files kept")
        elif code != 0:
            problems.append(f"{name} failed (exit {code})")
        data += files
        if name.startswith("top_") and os.path.exists(cover):
            covers.append((name, cover))
    missing = [name for name in args.tests if name not in results]
    return results, missing, data, covers


def verilator_coverage(args, data):
    """Merged data, lcov file and annotation, from verilator_coverage."""
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "coverage.info")
    log = os.path.join(args.out, "verilator_coverage.log")
    with open(log, "w", encoding="utf-8") as handle:
        for command in (["--write", merged, *data],
                        ["--write-info", info, "--annotate", os.path.join(args.out, "annotated"),
                         "--annotate-min", "1", merged]):
            if subprocess.run(["verilator_coverage", *command], stdout=handle, stderr=subprocess.STDOUT,
                              check=False).returncode:
                raise SystemExit(f"coverage: verilator_coverage failed, log {log}")
    return merged, info


def rtl_path(path, root):
    path = os.path.normpath(path)
    return "rtl/" + os.path.relpath(path, root) if path.startswith(root + os.sep) else None


def read_info(info, root):
    """Hits of every RTL line, from the DA records of the lcov file."""
    lines = {}
    source = None
    with open(info, encoding="utf-8", errors="surrogateescape") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if text.startswith("SF:"):
                source = rtl_path(text[3:], root)
            elif text.startswith("DA:") and re.fullmatch(r"DA:\d+,\d+", text):
                if source:
                    line, count = text[3:].split(",")
                    lines[(source, int(line))] = lines.get((source, int(line)), 0) + int(count)
            elif not re.match(r"(TN:|BRDA:|BRF:|BRH:|end_of_record$)", text):
                raise SystemExit(f"coverage: {info}:{number}: unparsed line: {text[:80]}")
    return lines


def read_points(merged, root):
    """Branch arms by source position, and user cover points by instance."""
    branches = defaultdict(int)
    user = {}
    with open(merged, encoding="utf-8", errors="surrogateescape") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#"):
                continue
            match = POINT.match(text.rstrip("\n"))
            fields = dict(FIELD.findall(match.group(1))) if match else {}
            if not all(key in fields for key in "flnt"):
                raise SystemExit(f"coverage: {merged}:{number}: unparsed line: {text[:80]}")
            path = rtl_path(fields["f"], root)
            count = int(match.group(2))
            if fields["t"] == "user":
                key = (path or fields["f"], int(fields["l"]), fields.get("h", ""))
                user[key] = user.get(key, 0) + count
            elif path and fields["t"] in ("line", "branch") and fields.get("o") != "block":
                branches[(path, int(fields["l"]), fields["n"], fields.get("o", ""))] += count
    return branches, user


def read_exclusions(path, root):
    """file, line range or 'file', kind, anchor word on the first line, reason."""
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            words = text.split(None, 4)
            if not words or words[0].startswith("#"):
                continue
            match = re.fullmatch(r"(\d+)(?:-(\d+))?|file", words[1]) if len(words) == 5 else None
            source = os.path.join(root, os.path.relpath(words[0], "rtl"))
            if not match or words[2] not in ("all", "line", "branch") or not os.path.isfile(source):
                raise SystemExit(f"coverage: {path}:{number}: need a file under rtl/, lines, kind, anchor, reason")
            first = int(match.group(1) or 1)
            last = int(match.group(2) or match.group(1) or 1 << 30)
            with open(source, encoding="utf-8") as handle_source:
                code = handle_source.read().split("\n")
            if first > len(code) or words[3] not in code[first - 1]:
                raise SystemExit(f"coverage: {path}:{number}: line {first} of {words[0]} no longer holds "
                                 f"'{words[3]}', so the exclusion does not fit the code")
            exclusions.append({"name": f"{words[0]}:{words[1]} {words[2]}", "file": words[0], "first": first,
                               "last": last, "kind": words[2], "points": 0, "hit": 0})
    return exclusions


def excluded(exclusions, path, line, kind):
    for exclusion in exclusions:
        if (exclusion["file"] == path and exclusion["first"] <= line <= exclusion["last"]
                and exclusion["kind"] in ("all", kind)):
            return exclusion
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data", required=True, help="data folder of make test")
    parser.add_argument("--out", required=True, help="folder for the merged data and the report")
    parser.add_argument("--rtl-root", required=True)
    parser.add_argument("--tests", required=True, help="every test of make test that simulates RTL")
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--config", required=True, help="Verilator coverage configuration (coverage_off files)")
    parser.add_argument("--points", required=True)
    parser.add_argument("--points-waived", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    args = parser.parse_args()
    args.tests = args.tests.split()
    root = os.path.normpath(os.path.abspath(args.rtl_root))
    os.makedirs(args.out, exist_ok=True)
    problems, notes, out = [], [], []

    results, missing, data, covers = tests_of_run(args, problems, notes)
    if not data:
        raise SystemExit("coverage: no test of the last make test wrote coverage data")
    merged, info = verilator_coverage(args, data)
    lines = read_info(info, root)
    branches, user = read_points(merged, root)

    # Exclusions, which must still match points that no test reached
    exclusions = read_exclusions(args.exclude, root)
    units = defaultdict(lambda: [0, 0, 0, 0])
    for kind, points in (("line", lines), ("branch", branches)):
        for key, count in points.items():
            exclusion = excluded(exclusions, key[0], key[1], kind)
            if exclusion:
                exclusion["points"] += 1
                exclusion["hit"] += count > 0
                continue
            figures = units[key[0].split("/")[1]]
            offset = 0 if kind == "line" else 2
            figures[offset] += count > 0
            figures[offset + 1] += 1
    for exclusion in exclusions:
        if not exclusion["points"]:
            problems.append(f"exclusion {exclusion['name']} matches no point")
        elif exclusion["hit"]:
            problems.append(f"exclusion {exclusion['name']} matches {exclusion['hit']} points that a test reached")

    # RTL files holding a module that no test simulated, apart from the files
    # whose counters the Verilator configuration turns off, each of which
    # must still name a file
    with open(args.config, encoding="utf-8") as handle:
        off = re.findall(r'^\s*coverage_off\s+-file\s+"([^"]+)"', handle.read(), re.M)
    sources = sorted(glob.glob(os.path.join(root, "**", "*.sv"), recursive=True))
    for pattern in off:
        if not any(fnmatch.fnmatch(path, pattern) for path in sources):
            problems.append(f"coverage_off -file \"{pattern}\" of {args.config} matches no file under rtl/")
    seen = {key[0] for key in lines} | {key[0] for key in branches}
    for path in sources:
        with open(path, encoding="utf-8") as handle:
            if (re.search(r"^\s*module\b", handle.read(), re.M) and rtl_path(path, root) not in seen
                    and not any(fnmatch.fnmatch(path, pattern) for pattern in off)):
                problems.append(f"{rtl_path(path, root)} holds a module that no test simulated")

    out.append(f"Tests: {len(results)} run by the last make test, {len(data)} data files merged")
    if missing:
        out.append(f"PARTIAL: {len(missing)} of the {len(args.tests)} tests of make test did not run "
                   f"({' '.join(missing[:8])}{' ...' if len(missing) > 8 else ''}), so the figures below "
                   f"are of part of the tests and the check fails")
        problems.insert(0, f"partial run, {len(missing)} tests of make test have no result")
    out += notes
    out.append("")
    out.append(f"{'unit':10s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        line_figure = 100.0 * figures[0] / max(figures[1], 1)
        branch_figure = 100.0 * figures[2] / max(figures[3], 1)
        out.append(f"{unit:10s} {figures[0]:6d}/{figures[1]:<6d} {line_figure:6.1f} "
                   f"{figures[2]:6d}/{figures[3]:<6d} {branch_figure:6.1f}")
        if line_figure < args.line_min or branch_figure < args.branch_min:
            problems.append(f"unit {unit}: lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
                            f"below {args.line_min:.0f}% and {args.branch_min:.0f}%")
    out.append(f"{'total':10s} {total[0]:6d}/{total[1]:<6d} {100.0 * total[0] / max(total[1], 1):6.1f} "
               f"{total[2]:6d}/{total[3]:<6d} {100.0 * total[2] / max(total[3], 1):6.1f}")
    out.append(f"Missed lines and branches are marked in {os.path.join(args.out, 'annotated')}")
    missed = defaultdict(set)
    for key, count in list(lines.items()) + list(branches.items()):
        if not count and not excluded(exclusions, key[0], key[1], "line" if len(key) == 2 else "branch"):
            missed[key[0]].add(key[1])
    for path in sorted(missed, key=lambda path: -len(missed[path]))[:20]:
        out.append(f"  {path}: lines {', '.join(str(n) for n in sorted(missed[path])[:12])}"
                   f"{' ...' if len(missed[path]) > 12 else ''}")
    out.append("")

    # Cover points of the test plan, counted by the top-level harness, and
    # the cover statements of the checkers, counted per instance
    points = table(args.points, "cover point")
    waived = table(args.points_waived, "waived point")
    hits = defaultdict(int)
    for name, path in covers:
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                words = text.split()
                if not words or words[0].startswith("#"):
                    continue
                if len(words) != 2 or not words[1].isdigit():
                    raise SystemExit(f"coverage: {path}:{number}: unparsed line: {text.strip()[:80]}")
                hits[words[0]] += int(words[1])
    for name in sorted(set(hits) | set(waived)):
        if name not in points:
            problems.append(f"cover point {name} is not in the point table")
    for name in points:
        if hits[name] and name in waived:
            problems.append(f"cover point {name} is hit but waived")
        elif not hits[name] and name not in waived:
            problems.append(f"cover point {name} was never hit")
    for (path, line, hierarchy), count in sorted(user.items()):
        if not count:
            problems.append(f"cover statement {path}:{line} in {hierarchy} was never hit")
    out.append(f"Cover points: {sum(1 for n in points if hits[n])} of {len(points)} hit, "
               f"{sum(1 for n in points if n in waived)} waived, from {len(covers)} top-level tests; "
               f"{sum(1 for c in user.values() if c)} of {len(user)} cover statements of the checkers hit")
    out.append(f"Exclusions: {len(exclusions)}, matching "
               f"{sum(e['points'] for e in exclusions)} points that no test reached")
    out.append("")
    for problem in problems:
        out.append(f"FAIL {problem}")
    shown = out[:len(out) - len(problems) + 40]
    if len(shown) < len(out):
        shown.append(f"... {len(out) - len(shown)} more, every one in {os.path.join(args.out, 'summary.txt')}")
    if not problems:
        out.append(f"PASS every unit has {args.line_min:.0f}% of its lines and {args.branch_min:.0f}% of its "
                   f"branches, every cover point is hit or waived and every exclusion matches")
    text = "\n".join(out) + "\n"
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    sys.stdout.write("\n".join(shown if problems else out) + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
