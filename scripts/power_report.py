#!/usr/bin/env python3
"""Summarize the OpenSTA power reports of the 32-burst load and the empty band."""

import argparse
import re
import sys

GROUPS = ("Clock", "Sequential", "Combinational", "Macro", "Total")
CLASSES = ("clock", "sequential", "combinational", "macro")


class ReportError(Exception):
    pass


def parse(path):
    text = open(path).read()
    report = {"groups": {}, "units": {}, "annotation": [], "path": path}

    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in GROUPS and len(words) >= 5 and re.match(r"^[-+.\deE]+$", words[4]):
            report["groups"][words[0]] = [float(value) for value in words[1:5]]
        elif words[0] == "POWER" and len(words) >= 3:
            key = words[1]
            if key == "unit":
                if len(words) != 3 + len(CLASSES):
                    raise ReportError(f"{path}: unit line not understood: {line}")
                report["units"][words[2]] = [float(value) for value in words[3:]]
            elif key in ("window_s", "missing_pins", "capped_pins", "macro_outputs_without_activity",
                         "cells", "cells_without_unit"):
                report[key] = float(words[2])
        elif words[0] == "POWER" and words[1:] == ["end"]:
            report["end"] = True

    annotation = re.search(r"POWER annotation begin\n(.*?)POWER annotation end", text, re.S)
    if not annotation:
        raise ReportError(f"{path}: no activity annotation section")
    for line in annotation.group(1).splitlines():
        found = re.match(r"^\s*([A-Za-z][\w ]*?)\s+(\d+)\s*$", line)
        if found:
            report["annotation"].append((found.group(1), int(found.group(2))))
        elif line.strip():
            raise ReportError(f"{path}: annotation line not understood: {line}")

    for group in GROUPS:
        if group not in report["groups"]:
            raise ReportError(f"{path}: no {group} row in the power report")
    for key in ("window_s", "missing_pins", "capped_pins", "macro_outputs_without_activity",
                "cells", "cells_without_unit", "end"):
        if key not in report:
            raise ReportError(f"{path}: no {key} in the report")
    if not report["units"]:
        raise ReportError(f"{path}: no breakdown by unit")
    if report["missing_pins"] != 0:
        raise ReportError(f"{path}: {int(report['missing_pins'])} annotated pins not in the netlist")
    if report["capped_pins"] != 0:
        raise ReportError(f"{path}: {int(report['capped_pins'])} pins hold less activity than the dump")
    if report["cells_without_unit"] != 0:
        raise ReportError(f"{path}: {int(report['cells_without_unit'])} cells without a unit")

    unit_sum = sum(sum(values) for values in report["units"].values())
    total = report["groups"]["Total"][3]
    if total <= 0 or abs(unit_sum - total) > 0.01 * total:
        raise ReportError(f"{path}: units add up to {unit_sum:.4e} W, report total {total:.4e} W")
    return report


def mw(watts):
    return f"{watts * 1e3:.3f}"


def table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)), rule]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--load", required=True)
    parser.add_argument("--idle", required=True)
    parser.add_argument("--quiet", help="the empty band at the nominal rate, reported only")
    parser.add_argument("--ratio-max", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    try:
        load = parse(args.load)
        idle = parse(args.idle)
        quiet = parse(args.quiet) if args.quiet else None
    except (OSError, ReportError, ValueError) as error:
        print(f"power: {error}", file=sys.stderr)
        return 1

    ratio = idle["groups"]["Total"][3] / load["groups"]["Total"][3]
    met = ratio <= args.ratio_max

    cases = [("32-burst load", load), ("empty band", idle)]
    if quiet:
        cases.append(("empty band, nominal rate", quiet))

    group_rows = []
    for name, report in cases:
        groups = report["groups"]
        group_rows.append([name, f"{report['window_s'] * 1e3:.3f}"]
                          + [mw(groups[group][3]) for group in GROUPS])

    unit_rows = []
    zero = [0.0] * len(CLASSES)
    for unit in sorted(set().union(*(report["units"] for _, report in cases))):
        idle_values = idle["units"].get(unit, zero)
        row = [unit] + [mw(sum(report["units"].get(unit, zero))) for _, report in cases]
        unit_rows.append(row + [mw(value) for value in idle_values])

    annotation_rows = []
    for name, report in cases:
        for origin, count in report["annotation"]:
            annotation_rows.append([name, origin, count])
        annotation_rows.append([name, "macro outputs without activity",
                                int(report["macro_outputs_without_activity"])])

    lines = [
        "Power at the typical corner",
        "===========================",
        "",
        table(["Case", "Window (ms)", "Clock (mW)", "Sequential", "Combinational", "Macro",
               "Total"], group_rows),
        "",
        f"The empty band draws {100 * ratio:.1f}% of the 32-burst load "
        f"(requirement {100 * args.ratio_max:.0f}%, {'met' if met else 'not met'}).",
        "",
    ]
    if quiet:
        quiet_ratio = quiet["groups"]["Total"][3] / load["groups"]["Total"][3]
        lines += [
            f"At the nominal sample rate the empty band draws {100 * quiet_ratio:.1f}% of the load.",
            "",
        ]
    lines += [
        "By unit in mW, the last four columns for the empty band:",
        "",
        table(["Unit", "Load", "Empty band"] + (["Nominal rate"] if quiet else [])
              + ["Clock", "Sequential", "Combinational", "Macro"], unit_rows),
        "",
        "Pins by origin of their activity:",
        "",
        table(["Case", "Origin", "Pins"], annotation_rows) if annotation_rows else "(none reported)",
        "",
    ]
    text = "\n".join(lines)
    with open(args.out, "w") as out:
        out.write(text)
    print(text)
    if not met:
        print(f"power: the empty band draws {100 * ratio:.1f}% of the load, above "
              f"{100 * args.ratio_max:.0f}%", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
