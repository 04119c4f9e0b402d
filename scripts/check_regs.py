#!/usr/bin/env python3
# =============================================================================
# check_regs.py : compare include/dgn_regs.h with the RTL packages
# =============================================================================
"""Check that the C register header matches the RTL packages.

Every constant of dgn_reg_pkg, the SH_* shadow indices and a few sizes of
dgn_pkg, and the members of the software-visible enums of dgn_pkg must have a
DGN_ macro of equal value in include/dgn_regs.h. A constant NAME is compared
with DGN_NAME_SHIFT when the header defines it, otherwise with DGN_NAME, and
HEADER_NAMES gives the header's spelling where it differs from the package's.
The values are compared by the C compiler through static assertions, so any
macro expression is evaluated as software sees it.
"""

import argparse
import os
import re
import subprocess
import sys

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
REG_PKG = os.path.join(REPO, "rtl/common/dgn_reg_pkg.sv")
PKG = os.path.join(REPO, "rtl/common/dgn_pkg.sv")
HEADER = os.path.join(REPO, "include/dgn_regs.h")

PKG_NAMES = re.compile(r"SH_\w+|SHADOW_WORDS|CMDQ_DEPTH|REC_BYTES")
PKG_ENUMS = ("cmd_op_e", "rec_type_e", "err_code_e", "ring_e")
# Package names that the header spells differently
HEADER_NAMES = {"CMD_NOP": "CMD_INVALID"}


def sv_value(text):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(f"cannot read the value '{text}'")


def strip_comments(source):
    return re.sub(r"//[^\n]*", "", source)


def localparams(path, keep):
    source = strip_comments(open(path, encoding="utf-8").read())
    found = {}
    for match in re.finditer(r"localparam\s+(?:int|logic\s*\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);", source):
        name, value = match.groups()
        if keep(name):
            found[name] = sv_value(value)
    return found


def enum_members(path, names):
    source = strip_comments(open(path, encoding="utf-8").read())
    found = {}
    for match in re.finditer(r"typedef\s+enum\b[^{]*\{([^}]*)\}\s*(\w+)\s*;", source):
        body, enum_name = match.groups()
        if enum_name not in names:
            continue
        for member in body.split(","):
            name, value = (part.strip() for part in member.split("="))
            found[name] = sv_value(value)
    missing = set(names) - {m.group(1) for m in re.finditer(r"\}\s*(\w+)\s*;", source)}
    if missing:
        raise ValueError(f"enums not found in dgn_pkg: {', '.join(sorted(missing))}")
    return found


def header_macros(compiler):
    result = subprocess.run([compiler, "-dM", "-E", "-x", "c", HEADER],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(result.stderr.strip() or "preprocessor failed")
    return {line.split()[1].split("(")[0] for line in result.stdout.splitlines()
            if line.startswith("#define ")}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="build/lint", help="folder for the generated C file")
    parser.add_argument("--cc", default=os.environ.get("CC", "cc"))
    args = parser.parse_args()

    try:
        expected = localparams(REG_PKG, lambda name: True)
        expected.update(localparams(PKG, PKG_NAMES.fullmatch))
        expected.update(enum_members(PKG, PKG_ENUMS))
        macros = header_macros(args.cc)
    except (OSError, ValueError, RuntimeError) as error:
        print(f"check_regs: FAIL, {error}")
        return 1

    missing = []
    checks = []
    for name, value in sorted(expected.items()):
        name = HEADER_NAMES.get(name, name)
        macro = f"DGN_{name}_SHIFT" if f"DGN_{name}_SHIFT" in macros else f"DGN_{name}"
        if macro not in macros:
            missing.append(macro)
            continue
        checks.append(f'_Static_assert(({macro}) == {value}ull, "{macro} is not {value:#x}");')

    os.makedirs(args.out, exist_ok=True)
    test_path = os.path.join(args.out, "check_regs.c")
    with open(test_path, "w", encoding="utf-8") as handle:
        handle.write("/* Written by scripts/check_regs.py from the RTL packages */\n")
        handle.write('#include "dgn_regs.h"\n')
        handle.write("\n".join(checks) + "\n")
    result = subprocess.run([args.cc, "-std=c11", "-Wall", "-Werror", "-fsyntax-only",
                             "-I", os.path.dirname(HEADER), test_path],
                            capture_output=True, text=True, check=False)

    for macro in missing:
        print(f"check_regs: {macro} is missing from include/dgn_regs.h")
    if result.returncode != 0:
        print(result.stderr.strip())
    if missing or result.returncode != 0 or not checks:
        print(f"check_regs: FAIL, {len(missing)} missing, compile exit {result.returncode}")
        return 1
    print(f"check_regs: PASS, {len(checks)} header values equal the package constants")
    return 0


if __name__ == "__main__":
    sys.exit(main())
