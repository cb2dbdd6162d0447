#!/usr/bin/env python3
"""Prints the fast C++ groups of a Verilator build that hold only initial-block code."""
import os
import re
import sys

DEFINITION = re.compile(r"^[A-Za-z_][\w:<>*& ]*?\b(\w+)\(.*\)\s*\{\s*$")


def initial_only(path):
    names = []
    with open(path, encoding="utf-8", errors="replace") as f:
        for text in f:
            match = DEFINITION.match(text)
            if match:
                names.append(match.group(1))
    return bool(names) and all("___eval_initial__" in name for name in names)


def main():
    prefix = sys.argv[1]
    if not os.path.exists(prefix + "_classes.mk"):
        return
    with open(prefix + "_classes.mk", encoding="utf-8") as f:
        listing = f.read()
    fast = re.search(r"^VM_CLASSES_FAST \+= \\\n((?:  \S+ \\\n)*)", listing, re.M)
    groups = fast.group(1).split() if fast else []
    picked = []
    for group in [g for g in groups if g != "\\"]:
        with open(group + ".cpp", encoding="utf-8", errors="replace") as f:
            text = f.read()
        # a group file includes its members, and a build without groups lists the files themselves
        members = re.findall(r'^#include "(\w+\.cpp)"', text, re.M) or [group + ".cpp"]
        if all(os.path.exists(m) and initial_only(m) for m in members):
            picked.append(group)
    print(" ".join(picked))


if __name__ == "__main__":
    main()
