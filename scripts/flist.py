#!/usr/bin/env python3
# =============================================================================
# flist.py : expand .f file lists under an RTL root
# =============================================================================
"""Print the files named by one or more .f lists, one per line.

Paths in a list are relative to the repository root. A path that starts with
rtl/ is taken from --root instead, so a mutated copy of the RTL can stand in
for rtl/. A '-f LIST' line includes another list. Comments start with '#' or
'//'. A missing list or source file is an error.
"""

import argparse
import os
import sys

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def resolve(path, root):
    if path.startswith("rtl/"):
        return os.path.join(root, path[len("rtl/"):])
    return os.path.join(REPO, path)


def expand(list_path, root, seen, out):
    real = resolve(list_path, root)
    if not os.path.isfile(real):
        raise FileNotFoundError(f"file list {list_path} not found ({real})")
    if real in seen:
        raise ValueError(f"file list {list_path} is included twice")
    seen.add(real)
    with open(real, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("//")[0].split("#")[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] == "-f" and len(words) == 2:
                expand(words[1], root, seen, out)
            elif words[0].startswith("+incdir+") and len(words) == 1:
                out.append("+incdir+" + resolve(words[0][len("+incdir+"):], root))
            elif len(words) == 1 and not words[0].startswith(("-", "+")):
                source = resolve(words[0], root)
                if not os.path.isfile(source):
                    raise FileNotFoundError(f"{list_path}:{number}: {words[0]} not found ({source})")
                out.append(source)
            else:
                raise ValueError(f"{list_path}:{number}: cannot parse '{line}'")


def files(lists, root):
    out = []
    seen = set()
    for list_path in lists:
        expand(list_path, os.path.abspath(root), seen, out)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=os.path.join(REPO, "rtl"), help="directory that stands for rtl/")
    parser.add_argument("lists", nargs="+", help=".f lists, relative to the repository root")
    args = parser.parse_args()
    try:
        print("\n".join(files(args.lists, args.root)))
    except (OSError, ValueError) as error:
        print(f"flist: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
