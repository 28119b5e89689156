#!/usr/bin/env python3
# =============================================================================
# flist.py : flatten a file list, optionally onto another rtl folder
# =============================================================================
"""Print the words of a file list with nested lists expanded.

Paths under rtl/ are moved to --rtl, so that a test can run against a
mutated copy of the RTL without editing any list.
"""

import argparse
import shlex
import sys


def expand(path, rtl, out, seen):
    if path in seen:
        sys.exit(f"flist: {path} is included twice")
    seen.add(path)
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].split("#")[0].strip()
            words.extend(shlex.split(line))
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            expand(words[index + 1], rtl, out, seen)
            index += 2
            continue
        out.append(relocate(word, rtl))
        index += 1


def relocate(word, rtl):
    for prefix in ("+incdir+", "-I", ""):
        if word.startswith(prefix + "rtl/"):
            return prefix + rtl + word[len(prefix) + 3:]
        if word == prefix + "rtl":
            return prefix + rtl
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl", help="folder that replaces rtl/")
    parser.add_argument("lists", nargs="+")
    args = parser.parse_args()
    out = []
    seen = set()
    for path in args.lists:
        expand(path, args.rtl.rstrip("/"), out, seen)
    print("\n".join(out))


if __name__ == "__main__":
    main()
