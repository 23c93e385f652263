#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

# A point is declared in the model's start-up code and counted where its block runs. Verilator
# drops the count of some blocks, such as one that leaves a function by return, and counts others
# only in the start-up code, such as some functions called from continuous assignments. Neither
# kind tells whether the tests ran the block.
DECLARED = re.compile(r'__vlCoverInsert\(vlSelf->__Vcoverage \+ (\d+), first, true, '
                      r'"([^"]*)", (\d+), (\d+), "\.?([^"]*)", "([^"]*)", "([^"]*)"')
COUNTED = re.compile(r'\+\+\(vlSelf->__Vcoverage\[(\d+)\]\)')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model", help="folder of the Verilator model")
    parser.add_argument("--prefix", default="rtl/", help="sources that count")
    args = parser.parse_args()

    sources = sorted(Path(args.model).glob("V*___024root__*.cpp"))
    if not sources:
        sys.exit(f"coverage: no model sources in {args.model}")

    declared = {}
    counted = set()
    counted_at_start = set()
    for source in sources:
        text = source.read_text(errors="replace")
        for match in DECLARED.finditer(text):
            index, path, line, column, hier, page, comment = match.groups()
            declared[int(index)] = (path, line, column, page, comment, hier)
        found = {int(index) for index in COUNTED.findall(text)}
        (counted_at_start if source.name.endswith("__Slow.cpp") else counted).update(found)

    if not declared or not counted:
        sys.exit(f"coverage: no coverage points found in {args.model}")

    for index in sorted(declared):
        if index in counted or not declared[index][0].startswith(args.prefix):
            continue
        kind = "start-up only" if index in counted_at_start else "never counted"
        print("\t".join(declared[index] + (kind,)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
