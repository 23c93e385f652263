#!/usr/bin/env python3

import argparse
import sys
from pathlib import Path

COLUMNS = ["id", "draw", "unit", "file", "line", "class", "operator", "target", "old", "new", "disposition"]


def find_row(table, row_id):
    for line in Path(table).read_text().splitlines():
        fields = line.split("\t")
        if line and not line.startswith("#") and fields[0] == row_id:
            return dict(zip(COLUMNS, fields + [""]))
    sys.exit(f"plant: no row {row_id} in {table}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--row", required=True)
    parser.add_argument("directory", help="copy of rtl/ that takes the row")
    args = parser.parse_args()

    row = find_row(args.table, args.row)
    path = Path(args.directory) / Path(row["file"]).name
    lines = path.read_text().splitlines(keepends=True)

    # Same rule as the mutant runs: the line number, or else the only line with the old text
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(moved) != 1:
            sys.exit(f"plant: line of {row['id']} is gone from {row['file']}")
        number = moved[0]

    line = lines[number - 1]
    if row["new"] == row["old"]:
        sys.exit(f"plant: row {row['id']} leaves its line unchanged")
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))
    print(f"plant: {row['id']} at {path}:{number}: {row['new']}")


if __name__ == "__main__":
    main()
