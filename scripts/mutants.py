#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Draw one-line RTL mutants and run them against their tests.

run     Copies rtl/ to build/mutants/<id>/rtl for every row of the mutant
        table, applies the row's substitution there and runs the row's test
        on the copy (make build.<test> and test.<test> with RTL_ROOT set). A
        failing test or watchdog kills the mutant. A build error, a time-out,
        a test that fails on the unmutated RTL and a row that cannot be
        placed decide nothing and are reported as such. With --ci only the
        rows listed in dv/mutants/ci_rows.txt run. Each row's result, the
        commit it ran on and its processor seconds go to
        dv/mutants/results.tsv. Every file of the copy
        starts with a `line directive naming the original file, so the
        generated C++ of every unmutated module is the same as in the
        unmutated build, and with ccache (OBJCACHE) a mutant compiles only
        the files of the module it changes. The unmutated builds go to
        --baseline-build with the same flags (no module inlining, no DFG
        pass), each test runs there first and must pass. A pass of make
        test on that build (--test-logs) stands for this run when it is
        newer than every file of rtl/, dv/ and scripts/. Rows run in
        parallel, each compiling on one core. Once a row is decided its copy
        and build are deleted and its log is kept, unless --keep is given.

reline  Places every row on its line. A row whose old text has moved is found
        by the line's history in git and by its old text and context, and its
        line number is rewritten in the table. A row that cannot be placed
        exactly once is reported as stale and the command fails. run places
        rows the same way without writing the table.

draw    Lists the mutable lines of rtl/<unit>/*.sv, draws --count of them once
        with shuf fed by a stream seeded from --seed, picks each line's
        operator from the fixed list below and prints the new rows. Lines
        already in the table are never drawn again, and --append adds the
        rows to the table. Generated tables are left out of the draw. Ids
        start at --first-id and skip ids in use.

place   Builds one row for a line chosen by hand, with the named operator of
        the fixed list, and prints it (--append adds it to the table).
"""

import argparse
import concurrent.futures
import difflib
import functools
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(REPO, "dv/mutants/table.tsv")
CI_ROWS = os.path.join(REPO, "dv/mutants/ci_rows.txt")
RESULTS = os.path.join(REPO, "dv/mutants/results.tsv")
RESULTS_NAME = "dv/mutants/results.tsv"
WORK = os.path.join(REPO, "build/mutants")
BASELINE = None
RUNTIME = None
OBJCACHE = None
CCACHE_DIR = None
COLUMNS = ["id", "unit", "file", "line", "operator", "old", "new", "test"]

# -----------------------------------------------------------------------------
# Operators, in the fixed order used by draw
# -----------------------------------------------------------------------------


def _close_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def _depths(text):
    depth = 0
    result = []
    for char in text:
        if char == ")":
            depth -= 1
        result.append(depth)
        if char == "(":
            depth += 1
    return result


def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    open_at = match.end() - 1
    close_at = _close_paren(text, open_at)
    if close_at < 0:
        return None
    return f"{text[:open_at + 1]}!({text[open_at + 1:close_at]}){text[close_at:]}"


def swap_equality(text):
    match = re.search(r"(==|!=)(?!=)", text)
    if not match or text[match.start() - 1:match.start()] in "<>=!":
        return None
    other = "!=" if match.group(1) == "==" else "=="
    return text[:match.start()] + other + text[match.end():]


def constant_off_by_one(text):
    brackets = 0
    for index, char in enumerate(text):
        brackets += char == "["
        brackets -= char == "]"
        if brackets or not char.isdigit() or (index and (text[index - 1].isalnum() or text[index - 1] in "_'$")):
            continue
        match = re.match(r"(\d+)'([dh])([0-9a-fA-F_]+)|(\d+)(?![\w'.])", text[index:])
        if not match:
            continue
        if match.group(4) is not None:
            value = int(match.group(4)) + 1
            return text[:index] + str(value) + text[index + match.end():]
        size, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
        radix = 10 if base == "d" else 16
        value = (int(digits, radix) + 1) % (1 << int(size))
        shown = str(value) if base == "d" else f"{value:0{len(digits)}X}"
        return f"{text[:index]}{size}'{base}{shown}{text[index + match.end():]}"
    return None


def swap_plus_minus(text):
    match = re.search(r" ([+-]) ", text)
    if not match:
        return None
    other = "-" if match.group(1) == "+" else "+"
    return f"{text[:match.start()]} {other} {text[match.end():]}"


def drop_term(text):
    match = re.search(r"\s*(&&|\|\|)\s*", text)
    if not match:
        return None
    depth = 0
    end = match.end()
    while end < len(text):
        char = text[end]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (text.startswith("&&", end) or text.startswith("||", end) or char in ";?,"):
            break
        end += 1
    left = text[:match.start()].rstrip()
    rest = text[end:].lstrip()
    joiner = "" if not rest or rest[0] in ");,?]}" else " "
    result = left + joiner + rest
    return result if result != text else None


def stuck_reset_value(text):
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1)\s*;", text)
    if not match:
        return None
    flipped = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}[match.group(1)]
    return text[:match.start(1)] + flipped + text[match.end(1):]


def swap_less_equal(text):
    depths = _depths(text)
    for match in re.finditer(r"(<=|>=|<(?![<=])|>(?![>=]))", text):
        if depths[match.start()] < 1 or text[match.start() - 1:match.start()] in "<>=":
            continue
        other = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return text[:match.start()] + other + text[match.end():]
    return None


OPERATORS = [
    ("invert-condition", invert_condition),
    ("swap-eq-ne", swap_equality),
    ("constant-off-by-one", constant_off_by_one),
    ("swap-plus-minus", swap_plus_minus),
    ("drop-term", drop_term),
    ("stuck-reset-value", stuck_reset_value),
    ("swap-lt-le", swap_less_equal),
]
OPERATOR_BY_NAME = dict(OPERATORS)

# Declarations, enum items, assertions and comments carry no logic to mutate
SKIP_LINE = re.compile(r"^\s*(//|/\*|\*|`|input\b|output\b|inout\b|logic\b|wire\b|reg\b|"
                       r"localparam\b|parameter\b|typedef\b|module\b|endmodule\b|import\b|"
                       r"package\b|function\b|task\b|assert\b|assume\b|cover\b|else\s+\$|\$|"
                       r"[A-Z][A-Z0-9_]*\s*=[^=;]*,?\s*$)")

# Generated constant tables are checked against their generator, not drawn
GENERATED = re.compile(r"^// Generated by ", re.MULTILINE)

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------


def read_accepted():
    """Survivors named in the table header as waived or proved equivalent."""
    accepted = set()
    with open(TABLE, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"#\s+(m\d+)\s\s", line)
            if match:
                accepted.add(match.group(1))
    return accepted


def read_table():
    rows = []
    if not os.path.isfile(TABLE):
        raise FileNotFoundError(f"mutant table {os.path.relpath(TABLE, REPO)} is missing")
    with open(TABLE, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                raise ValueError(f"table line {number} has {len(fields)} columns, not {len(COLUMNS)}")
            row = dict(zip(COLUMNS, fields))
            row["line"] = int(row["line"])
            rows.append(row)
    return rows


def read_list(path):
    if not os.path.isfile(path):
        return []
    with open(path, encoding="utf-8") as handle:
        return [line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()]


# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# A row is keyed by file and line, so an edit above it moves its line. The
# version of the file that the row was written against is the newest one, at
# or before the commit that last changed the row, whose row line holds the old
# text. Its line is followed into the current file through the unchanged
# blocks of a line diff. A line that was itself edited, or a row without
# history, is found by its old text on a new or edited line. Where the text
# is on several such lines, the one whose neighbours match the old version
# best is taken, if at least half of its eight neighbours match.

CONTEXT = 4


def _git(*args):
    try:
        result = subprocess.run(["git", "-C", REPO, *args], capture_output=True, text=True, check=False)
    except OSError:
        return None
    return result.stdout if result.returncode == 0 else None


def table_commits():
    """Commit that last changed each row of the table, by git blame."""
    relative = os.path.relpath(TABLE, REPO)
    if relative.startswith(".."):
        return {}
    output = _git("blame", "--line-porcelain", "--", relative)
    commits = {}
    commit = None
    for line in (output or "").splitlines():
        header = re.match(r"([0-9a-f]{40}) \d+ \d+", line)
        if header:
            commit = header.group(1)
        elif line.startswith("\t") and commit and not line.startswith("\t#"):
            commits[line[1:].split("\t")[0]] = None if set(commit) == {"0"} else commit
    return commits


_VERSIONS = {}


def _version(commit, file):
    if (commit, file) not in _VERSIONS:
        text = _git("show", f"{commit}:{file}")
        _VERSIONS[(commit, file)] = None if text is None else text.splitlines()
    return _VERSIONS[(commit, file)]


def base_lines(row, commit):
    """Lines of the row's file as the row was written, or None."""
    if not commit:
        return None
    history = _git("log", "--format=%H", "-n", "40", commit, "--", row["file"]) or ""
    for version in history.split():
        lines = _version(version, row["file"])
        if lines and row["line"] <= len(lines) and lines[row["line"] - 1].count(row["old"]) == 1:
            return lines
    return None


def _context_score(base, index, current, candidate):
    score = 0
    for offset in range(-CONTEXT, CONTEXT + 1):
        if offset == 0:
            continue
        here, there = index + offset, candidate + offset
        if 0 <= here < len(base) and 0 <= there < len(current) and base[here].strip() == current[there].strip():
            score += 1
    return score


def place_row(row, commits):
    """Return (line, None) for the row's current line, or (None, reason)."""
    path = os.path.join(REPO, row["file"])
    if not row["file"].startswith("rtl/") or not os.path.isfile(path):
        return None, f"file {row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        current = handle.read().splitlines()
    holds = [number for number, text in enumerate(current) if text.count(row["old"]) == 1]
    base = base_lines(row, commits.get(row["id"]))
    if base is None:
        if row["line"] - 1 in holds:
            return row["line"], None
        if len(holds) == 1:
            return holds[0] + 1, None
        return None, (f"old text is on no line of {row['file']}" if not holds else
                      f"old text is on {len(holds)} lines of {row['file']} and the row has no history")
    index = row["line"] - 1
    matcher = difflib.SequenceMatcher(None, base, current, autojunk=False)
    unchanged = set()
    for tag, base_start, base_end, start, end in matcher.get_opcodes():
        if tag == "equal" and base_start <= index < base_end:
            return start + index - base_start + 1, None
        if tag == "equal":
            unchanged.update(range(start, end))
    holds = [number for number in holds if number not in unchanged]
    if not holds:
        return None, f"the line was edited or removed, and no new or edited line of {row['file']} holds its old text"
    scores = sorted(((_context_score(base, index, current, c), c) for c in holds), reverse=True)
    if scores[0][0] < CONTEXT or (len(scores) > 1 and scores[1][0] == scores[0][0]):
        return None, f"the line was edited and its old text is on {len(holds)} lines that its context does not tell apart"
    return scores[0][1] + 1, None


def place_rows(rows):
    """Place every row, returning placed rows and a note per row."""
    commits = table_commits()
    placed = []
    for row in rows:
        line, problem = place_row(row, commits)
        if problem:
            placed.append((row, f"stale, {problem}"))
        elif line != row["line"]:
            placed.append((dict(row, line=line), f"moved from line {row['line']} to {line}"))
        else:
            placed.append((row, None))
    return placed


def command_reline(args):
    rows = read_table()
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    moves = {}
    stale = 0
    for row, note in place_rows(rows):
        if note and note.startswith("stale"):
            stale += 1
            print(f"{row['id']:6} {row['file']}:{row['line']} {note}")
        elif note:
            moves[row["id"]] = row["line"]
            print(f"{row['id']:6} {row['file']} {note}")
    if moves and not args.dry_run:
        with open(TABLE, encoding="utf-8") as handle:
            lines = handle.readlines()
        for number, line in enumerate(lines):
            fields = line.rstrip("\n").split("\t")
            if not line.startswith("#") and len(fields) == len(COLUMNS) and fields[0] in moves:
                fields[3] = str(moves[fields[0]])
                lines[number] = "\t".join(fields) + "\n"
        with open(TABLE, "w", encoding="utf-8") as handle:
            handle.writelines(lines)
    verb = "would move" if args.dry_run else "moved"
    print(f"mutants reline: {len(rows)} rows, {verb} {len(moves)}, {stale} stale")
    return 1 if stale else 0


# -----------------------------------------------------------------------------
# run
# -----------------------------------------------------------------------------


# Every build of a mutant run, the unmutated ones included, uses the same
# flags. The Makefile builds the models of the CI rows without module
# inlining or the DFG pass, so Verilator writes each module's code to files
# of its own, and at -O1. The top level of the top-level rows is not
# optimized, since their tests stop at the first failure.
MUTANT_MAKE_VARS = ["VERILATOR_CXXOPT=-O0", "VERILATOR_CXXOPT_QUICK=-O0"]
# The Makefile builds the models of the rows of dv/mutants/ci_rows.txt with
# the mutant flags. A run of other rows builds those of every row that way.
MUTANT_SCOPE = "ci"
CCACHE_SLOPPINESS = "pch_defines,pch_external_checksum,time_macros,include_file_mtime,include_file_ctime"


def make(target, rtl_root, test_build, timeout, extra=()):
    """Exit code or 'timeout', output and processor seconds of one make step."""
    # Each row compiles on one core, since the rows themselves run in parallel
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    command = ["timeout", "-k", "10", str(timeout), "make", "-s", "--no-print-directory", "-C", REPO, target,
               "JOBS=1", f"RTL_ROOT={rtl_root}", f"TEST_BUILD={test_build}", f"MUTANT_SCOPE={MUTANT_SCOPE}",
               *MUTANT_MAKE_VARS, *extra]
    if RUNTIME:
        command.append(f"VERILATOR_RUNTIME={RUNTIME}")
    if OBJCACHE:
        command.append(f"OBJCACHE={OBJCACHE}")
        env.update(CCACHE_DIR=CCACHE_DIR, CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS=CCACHE_SLOPPINESS)
        env.pop("CCACHE_BASEDIR", None)
    # wait4 gives the processor time of the step and of every process it waited for
    with tempfile.TemporaryFile() as output:
        process = subprocess.Popen(command, env=env, stdout=output, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        text = output.read().decode(errors="replace")
    code = "timeout" if process.returncode in (124, 137) else process.returncode
    return code, text, usage.ru_utime + usage.ru_stime


def run_test(name, rtl_root, test_build, timeout, log_path):
    """Outcome, and processor seconds of the build and of the run of one test."""
    outcome = None
    cpu = [0.0, 0.0]
    with open(log_path, "w", encoding="utf-8") as log:
        # The test step leaves out the unit model build, which the build
        # step has just made
        for index, (step, extra) in enumerate((("build", ()), ("test", ("RUN_ONLY=1",)))):
            status, output, cpu[index] = make(f"{step}.{name}", rtl_root, test_build, timeout, extra)
            log.write(f"=== make {step}.{name}: {status}, {cpu[index]:.0f} s of processor time\n{output}\n")
            if status == "timeout":
                outcome = f"{step} timeout"
                break
            if status != 0 and step == "build" and f"No rule to make target '{step}.{name}'" in output:
                outcome = f"no build.{name} target, so a build error cannot be told from a kill"
                break
            if status != 0:
                outcome = "build error" if step == "build" else "failed"
                break
        else:
            outcome = "passed"
    return outcome, cpu


def apply_row(row, copy_root):
    path = os.path.join(copy_root, row["file"][len("rtl/"):])
    if not row["file"].startswith("rtl/") or not os.path.isfile(path):
        return f"file {row['file']} is gone"
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = row["line"] - 1
    if index >= len(lines) or lines[index].count(row["old"]) != 1:
        return f"old text no longer matches {row['file']}:{row['line']}"
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return None


def name_originals(copy_root):
    # The directive keeps the copy's path out of the generated C++, where
    # assertions carry their file name, so unchanged files hit the cache.
    source = os.path.join(REPO, "rtl")
    for folder, _, names in os.walk(copy_root):
        for name in names:
            if not name.endswith((".sv", ".svh", ".v", ".vh")):
                continue
            path = os.path.join(folder, name)
            with open(path, encoding="utf-8") as handle:
                text = handle.read()
            original = os.path.join(source, os.path.relpath(path, copy_root))
            with open(path, "w", encoding="utf-8") as handle:
                handle.write(f'`line 1 "{original}" 0\n{text}')


@functools.lru_cache(maxsize=None)
def newest_source():
    newest = os.path.getmtime(os.path.join(REPO, "Makefile"))
    for top in ("rtl", "dv", "scripts"):
        for folder, _, names in os.walk(os.path.join(REPO, top)):
            for name in names:
                newest = max(newest, os.path.getmtime(os.path.join(folder, name)))
    return newest


def passed_in_test_run(name, test_logs):
    # make test writes the exit code, wall and processor seconds of each run
    # to <test>.rc. Its pass stands for the unmutated run only when it is
    # newer than every source, so an edit since then runs the test again.
    if not test_logs or not BASELINE:
        return False
    path = os.path.join(test_logs, f"{name}.rc")
    try:
        with open(path, encoding="utf-8") as handle:
            fields = handle.read().split()
        written = os.path.getmtime(path)
    except OSError:
        return False
    return bool(fields) and fields[0] == "0" and written > newest_source()


def run_baseline(name, timeout, test_logs):
    log_path = os.path.join(WORK, f"baseline.{name}.log")
    if passed_in_test_run(name, test_logs):
        with open(log_path, "w", encoding="utf-8") as log:
            log.write(f"=== passed in make test on the same build, log {os.path.join(test_logs, name + '.log')}\n")
        return "passed", [0.0, 0.0]
    return run_test(name, os.path.join(REPO, "rtl"), BASELINE or os.path.join(WORK, "baseline", "test"),
                    timeout, log_path)


def run_row(row, timeout, baseline, keep):
    folder = os.path.join(WORK, row["id"])
    try:
        return decide_row(row, folder, timeout, baseline)
    finally:
        # A model of a mutant is hundreds of megabytes, so only its log stays
        if not keep:
            shutil.rmtree(os.path.join(folder, "rtl"), ignore_errors=True)
            shutil.rmtree(os.path.join(folder, "test"), ignore_errors=True)


def decide_row(row, folder, timeout, baseline):
    """Result of one row, and processor seconds of its build and run."""
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    if row["test"] in ("", "-"):
        return "no test", [0.0, 0.0]
    if baseline.get(row["test"]) != "passed":
        return f"undecided, test fails without the mutant ({baseline.get(row['test'])})", [0.0, 0.0]
    copy_root = os.path.join(folder, "rtl")
    shutil.copytree(os.path.join(REPO, "rtl"), copy_root)
    problem = apply_row(row, copy_root)
    if problem:
        return f"stale, {problem}", [0.0, 0.0]
    name_originals(copy_root)
    outcome, cpu = run_test(row["test"], copy_root, os.path.join(folder, "test"), timeout,
                            os.path.join(folder, "run.log"))
    if outcome == "failed":
        return "killed", cpu
    if outcome == "passed":
        return "survived", cpu
    return f"undecided, {outcome}", cpu


def source_commit():
    """Commit of the run, with '+' when rtl/, dv/, scripts/ or the Makefile differ from it."""
    commit = (_git("rev-parse", "--short=7", "HEAD") or "unknown").strip()
    changed = _git("status", "--porcelain", "--", "rtl", "dv", "scripts", "Makefile")
    changed = "\n".join(line for line in (changed or "").splitlines() if not line.endswith(RESULTS_NAME))
    return commit + ("+" if changed else "")


def write_results(results, cpu):
    """Keep each row's last result, commit and processor seconds beside the table."""
    kept = {}
    if os.path.isfile(RESULTS):
        with open(RESULTS, encoding="utf-8") as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if not line.startswith("#") and len(fields) == 5:
                    kept[fields[0]] = fields
    commit = source_commit()
    day = time.strftime("%Y-%m-%d")
    for row_id, result in results.items():
        kept[row_id] = [row_id, result, commit, day, f"{sum(cpu.get(row_id, [0])):.0f}"]
    order = [row["id"] for row in read_table()]
    with open(RESULTS, "w", encoding="utf-8") as handle:
        handle.write("# Written by scripts/mutants.py run: the last result of every row, the commit it ran\n"
                     "# on ('+' when rtl/, dv/, scripts/ or the Makefile differed from it), the day and\n"
                     "# the processor seconds of the row's build and run. Columns, tab-separated:\n"
                     "# id, result, commit, day, processor seconds\n")
        for row_id in order + sorted(set(kept) - set(order)):
            if row_id in kept:
                handle.write("\t".join(kept[row_id]) + "\n")


def command_run(args):
    global MUTANT_SCOPE  # pylint: disable=global-statement
    rows = read_table()
    if args.ci:
        listed = read_list(CI_ROWS)
        unknown = sorted(set(listed) - {row["id"] for row in rows})
        if unknown:
            print(f"mutants: FAIL, {os.path.relpath(CI_ROWS, REPO)} names rows not in the table: {' '.join(unknown)}")
            return 1
        rows = [row for row in rows if row["id"] in listed]
    else:
        MUTANT_SCOPE = "all"
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("mutants: FAIL, the mutant table has no rows to run")
        return 1
    if not OBJCACHE:
        print("mutants: ccache not found, every mutant compiles in full")

    placed = place_rows(rows)
    for row, note in placed:
        if note and not note.startswith("stale"):
            print(f"{row['id']:6} {note} of {row['file']}, run 'scripts/mutants.py reline' to update the table")
    runnable = [row for row, note in placed if not (note and note.startswith("stale"))]

    os.makedirs(WORK, exist_ok=True)
    tests = sorted({row["test"] for row in runnable if row["test"] not in ("", "-")})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            test: pool.submit(run_baseline, test, args.timeout, args.test_logs)
            for test in tests
        }
        unmutated = {test: future.result() for test, future in futures.items()}
        baseline = {test: outcome for test, (outcome, _) in unmutated.items()}
        decided = dict(zip([row["id"] for row in runnable],
                           pool.map(lambda row: run_row(row, args.timeout, baseline, args.keep), runnable)))
    results = {row_id: result for row_id, (result, _) in decided.items()}
    cpu = {row_id: seconds for row_id, (_, seconds) in decided.items()}

    accepted = read_accepted()
    killed = 0
    survived = 0
    excused = 0
    for row, note in placed:
        result = note if note and note.startswith("stale") else results[row["id"]]
        if result == "survived" and row["id"] in accepted:
            result = "survived, waived or proved equivalent in the table"
            excused += 1
        killed += result == "killed"
        survived += result == "survived"
        where = f"{row['file']}:{row['line']}"
        seconds = sum(cpu.get(row["id"], [0]))
        print(f"{row['id']:6} {row['unit']:9} {where:36} {row['operator']:20} "
              f"{row['test']:30} {seconds:5.0f} s  {result.upper() if result in ('killed', 'survived') else result}")
        results[row["id"]] = result
    write_results(results, cpu)
    undecided = len(rows) - killed - survived - excused
    print(f"mutants: {killed} killed, {survived} survived, {excused} waived or proved equivalent, "
          f"{undecided} undecided or stale")
    print(f"mutants: processor time: rows {sum(c[0] for c in cpu.values()):.0f} s building and "
          f"{sum(c[1] for c in cpu.values()):.0f} s running, unmutated runs "
          f"{sum(sum(c) for _, c in unmutated.values()):.0f} s")
    return 0 if killed + excused == len(rows) else 1


# -----------------------------------------------------------------------------
# draw
# -----------------------------------------------------------------------------


def seeded_stream(seed, size=1 << 20):
    path = os.path.join(WORK, f"random-{seed}.bin")
    os.makedirs(WORK, exist_ok=True)
    with open(path, "wb") as handle:
        for counter in range(size // 32):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def mutable_lines(unit):
    candidates = []
    for path in sorted(glob.glob(os.path.join(REPO, "rtl", unit, "*.sv"))):
        if path.endswith("_pkg.sv"):
            continue
        relative = os.path.relpath(path, REPO)
        in_assertions = False
        with open(path, encoding="utf-8") as handle:
            if GENERATED.search(handle.read(1000)):
                continue
            handle.seek(0)
            for number, raw in enumerate(handle, 1):
                text = raw.rstrip("\n")
                if re.match(r"\s*`ifndef\s+SYNTHESIS", text):
                    in_assertions = True
                if in_assertions:
                    in_assertions = not re.match(r"\s*`endif", text)
                    continue
                code = text.split("//")[0]
                if not code.strip() or "\t" in text or SKIP_LINE.match(code):
                    continue
                if any(apply(code.strip()) for _, apply in OPERATORS):
                    candidates.append((relative, number, code.strip()))
    return candidates


def next_ids(rows, first):
    used = {row["id"] for row in rows}
    number = first
    while True:
        if f"m{number:03d}" not in used:
            yield f"m{number:03d}"
        number += 1


def write_rows(new_rows, append):
    print("\n".join(new_rows))
    if append:
        with open(TABLE, "a", encoding="utf-8") as handle:
            handle.write("\n".join(new_rows) + "\n")


def command_draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    candidates = [c for c in mutable_lines(args.unit) if (c[0], c[1]) not in taken]
    if args.file:
        candidates = [c for c in candidates if os.path.basename(c[0]) in args.file]
    if len(candidates) < args.count:
        print(f"mutants: rtl/{args.unit} has {len(candidates)} undrawn mutable lines, "
              f"fewer than {args.count}", file=sys.stderr)
        return 1
    keys = "\n".join(f"{file}:{line}" for file, line, _ in candidates) + "\n"
    drawn = subprocess.run(["shuf", "-n", str(args.count), f"--random-source={seeded_stream(args.seed)}"],
                           input=keys, capture_output=True, text=True, check=True).stdout.split()
    by_key = {f"{file}:{line}": text for file, line, text in candidates}

    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"m\d+", row["id"])]
    ids = next_ids(rows, args.first_id if args.first_id is not None else max(numbers, default=0) + 1)
    new_rows = []
    for key in drawn:
        file, line = key.rsplit(":", 1)
        old = by_key[key]
        usable = [(name, apply) for name, apply in OPERATORS if apply(old)]
        digest = hashlib.sha256(f"{args.seed}:{key}".encode()).hexdigest()
        name, apply = usable[int(digest, 16) % len(usable)]
        new_rows.append("\t".join([next(ids), args.unit, file, line, name, old, apply(old), args.test]))
    write_rows(new_rows, args.append)
    return 0


def command_place(args):
    rows = read_table()
    path = os.path.join(REPO, args.file)
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    if not 1 <= args.line <= len(lines):
        raise ValueError(f"{args.file} has no line {args.line}")
    old = args.text or lines[args.line - 1].split("//")[0].strip()
    if lines[args.line - 1].count(old) != 1:
        raise ValueError(f"'{old}' is not on {args.file}:{args.line} exactly once")
    if (args.file, args.line) in {(row["file"], row["line"]) for row in rows}:
        raise ValueError(f"{args.file}:{args.line} is already in the table")
    new = OPERATOR_BY_NAME[args.operator](old)
    if not new:
        raise ValueError(f"{args.operator} does not apply to '{old}'")
    row_id = next(next_ids(rows, args.first_id))
    write_rows(["\t".join([row_id, args.unit, args.file, str(args.line), args.operator, old, new, args.test])],
               args.append)
    return 0


def main():
    global WORK, TABLE, BASELINE, RUNTIME, OBJCACHE, CCACHE_DIR  # pylint: disable=global-statement
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0],
                                     formatter_class=argparse.RawDescriptionHelpFormatter,
                                     epilog=__doc__.split("\n", 2)[2])
    parser.add_argument("--work", default=WORK, help="folder for copies and builds")
    parser.add_argument("--table", default=TABLE, help="mutant table")
    parser.add_argument("--baseline-build", help="test build folder of the unmutated RTL, built with the mutant flags")
    parser.add_argument("--runtime", help="folder of Verilator run-time objects shared by every build")
    parser.add_argument("--objcache", default="ccache",
                        help="compiler launcher; 'none' compiles every file")
    parser.add_argument("--ccache-dir", help="cache folder (default <work>/ccache)")
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run")
    run.add_argument("--ci", action="store_true", help="only the rows in dv/mutants/ci_rows.txt")
    run.add_argument("--jobs", type=int, default=os.cpu_count())
    run.add_argument("--timeout", type=int, default=600, help="seconds per make step")
    run.add_argument("--unit", nargs="*", help="units")
    run.add_argument("--only", nargs="*", help="row ids")
    run.add_argument("--keep", action="store_true", help="keep each row's RTL copy and build")
    run.add_argument("--test-logs", help="logs of make test on --baseline-build, whose passes stand for "
                                         "the unmutated runs when newer than every source")
    reline = commands.add_parser("reline")
    reline.add_argument("--only", nargs="*", help="row ids")
    reline.add_argument("--dry-run", action="store_true", help="report moves without writing the table")
    draw = commands.add_parser("draw")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--seed", type=int, required=True)
    draw.add_argument("--file", nargs="*", help="draw only from these files of the unit (base names)")
    draw.add_argument("--first-id", type=int, help="number of the first new id (default: after the last)")
    draw.add_argument("--test", default="-", help="test that should kill the mutants")
    draw.add_argument("--append", action="store_true", help="append the rows to the table")
    place = commands.add_parser("place")
    place.add_argument("--unit", required=True)
    place.add_argument("--file", required=True, help="path from the repository root")
    place.add_argument("--line", type=int, required=True)
    place.add_argument("--operator", required=True, choices=[name for name, _ in OPERATORS])
    place.add_argument("--text", help="part of the line to mutate (default: its code)")
    place.add_argument("--first-id", type=int, required=True, help="lowest id number to use")
    place.add_argument("--test", default="-", help="test that should kill the mutant")
    place.add_argument("--append", action="store_true", help="append the row to the table")
    args = parser.parse_args()
    WORK = os.path.abspath(args.work)
    TABLE = os.path.abspath(args.table)
    BASELINE = args.baseline_build and os.path.abspath(args.baseline_build)
    RUNTIME = args.runtime and os.path.abspath(args.runtime)
    OBJCACHE = None if args.objcache == "none" else shutil.which(args.objcache) and args.objcache
    CCACHE_DIR = os.path.abspath(args.ccache_dir or os.path.join(WORK, "ccache"))
    commands = {"run": command_run, "reline": command_reline, "draw": command_draw, "place": command_place}
    try:
        return commands[args.command](args)
    except (OSError, ValueError, subprocess.CalledProcessError) as error:
        print(f"mutants: FAIL, {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
