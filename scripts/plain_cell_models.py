#!/usr/bin/env python3
"""Write a copy of the PDK's cell models without their specify blocks, for simulation at RTL.

Each timing check of a cell drives the delayed copies of its pins (delayed_CLK and the like),
which the cell's function reads. With the specify block gone, every delayed copy is tied to its
pin, as a simulator does when timing checks are off, so the cell computes the same function.
The copy is written into the build folder and never committed.
"""

import argparse
import re
import sys

MODULE_RE = re.compile(r"^\s*module\s+(\w+)")
DELAYED_RE = re.compile(r"\bdelayed_(\w+)")
SPECIFY_RE = re.compile(r"^\s*specify\b")
ENDSPECIFY_RE = re.compile(r"^\s*endspecify\b")
ENDMODULE_RE = re.compile(r"^\s*endmodule\b")


def plain_models(lines):
    """Return the lines without specify blocks and the number of cells and ties written."""
    out = []
    module = None
    delayed = []
    in_specify = False
    cells = 0
    ties = 0
    for number, line in enumerate(lines, 1):
        if in_specify:
            if ENDSPECIFY_RE.match(line):
                in_specify = False
            continue
        if SPECIFY_RE.match(line):
            if module is None:
                raise ValueError(f"line {number}: specify block outside a module")
            in_specify = True
            continue
        start = MODULE_RE.match(line)
        if start:
            if module is not None:
                raise ValueError(f"line {number}: module {start.group(1)} inside {module}")
            module = start.group(1)
            delayed = []
        elif module is not None and re.match(r"^\s*wire\b", line):
            for pin in DELAYED_RE.findall(line):
                if pin not in delayed:
                    delayed.append(pin)
        if ENDMODULE_RE.match(line):
            if module is None:
                raise ValueError(f"line {number}: endmodule without a module")
            for pin in delayed:
                out.append(f"\tassign delayed_{pin} = {pin};\n")
                ties += 1
            cells += 1
            module = None
        out.append(line)
    if in_specify or module is not None:
        raise ValueError("file ends inside a module or specify block")
    return out, cells, ties


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("source", help="cell models of the PDK")
    parser.add_argument("--out", required=True, help="copy to write")
    parser.add_argument("--require", action="append", default=[],
                        help="cell that must be in the copy (repeatable)")
    args = parser.parse_args()

    with open(args.source) as handle:
        lines = handle.readlines()
    try:
        out, cells, ties = plain_models(lines)
    except ValueError as error:
        sys.exit(f"plain_cell_models: {args.source}: {error}")

    text = "".join(out)
    if re.search(r"\bspecify\b", text):
        sys.exit(f"plain_cell_models: {args.source}: a specify block is left in the copy")
    for cell in args.require:
        if not re.search(rf"^\s*module\s+{re.escape(cell)}\b", text, re.MULTILINE):
            sys.exit(f"plain_cell_models: {args.source}: no cell {cell}")

    with open(args.out, "w") as handle:
        handle.write(text)
    print(f"plain_cell_models: {cells} cells, {ties} delayed pins tied, written to {args.out}")


if __name__ == "__main__":
    main()
