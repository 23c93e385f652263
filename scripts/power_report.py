#!/usr/bin/env python3
"""Summarize the OpenSTA power reports of the 32-burst load, the empty band and the stress case."""

import argparse
import re
import sys

GROUPS = ("Clock", "Sequential", "Combinational", "Macro", "Total")
CLASSES = ("clock", "sequential", "combinational", "macro")
CLOCK_PERIOD_NS = 15.625

OPENS = re.compile(r"activity dump opens at sample (\d+), cycle (\d+)")
CLOSES = re.compile(r"activity dump closes at sample (\d+), cycle (\d+), (\d+) records matched in it")
STOPS = re.compile(r"stopped after the activity dump at sample (\d+), cycle (\d+): (\d+) records, "
                   r"(\d+) matched with the model \((\d+) since the dump opened\), (\d+) model records "
                   r"pending, (\d+) errors")


class ReportError(Exception):
    pass


def parse_power(path):
    text = open(path).read()
    report = {"groups": {}, "units": {}, "annotation": []}

    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in GROUPS and len(words) >= 5 and re.match(r"^[-+.\deE]+$", words[4]):
            report["groups"][words[0]] = [float(value) for value in words[1:5]]
        elif words[0] == "POWER" and len(words) >= 3:
            if words[1] == "unit":
                if len(words) != 3 + len(CLASSES):
                    raise ReportError(f"{path}: unit line not understood: {line}")
                report["units"][words[2]] = [float(value) for value in words[3:]]
            elif words[1] in ("capped_pins", "cells"):
                report[words[1]] = int(words[2])
        elif words == ["POWER", "end"]:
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
    for key in ("capped_pins", "cells", "end"):
        if key not in report:
            raise ReportError(f"{path}: no {key} in the report")
    if not report["units"]:
        raise ReportError(f"{path}: no breakdown by unit")
    origins = dict(report["annotation"])
    if origins.get("vcd", 0) == 0:
        raise ReportError(f"{path}: no pin has activity from the dump")
    others = {origin: count for origin, count in origins.items() if origin != "vcd" and count}
    if others:
        raise ReportError(f"{path}: pins without activity from the dump: {others}")
    if report["capped_pins"] != 0:
        raise ReportError(f"{path}: {report['capped_pins']} pins held at the cap of their transition")

    unit_sum = sum(sum(values) for values in report["units"].values())
    total = report["groups"]["Total"][3]
    if total <= 0 or abs(unit_sum - total) > 0.01 * total:
        raise ReportError(f"{path}: units add up to {unit_sum:.4e} W, report total {total:.4e} W")
    return report


def parse_log(path):
    text = open(path).read()
    opens, closes, stops = OPENS.search(text), CLOSES.search(text), STOPS.search(text)
    if not (opens and closes and stops):
        raise ReportError(f"{path}: no opening, closing or stop line of the activity dump")
    run = {
        "first_sample": int(opens.group(1)),
        "last_sample": int(closes.group(1)) - 1,
        "cycles": int(closes.group(2)) - int(opens.group(2)),
        "in_window": int(closes.group(3)),
        "stop_sample": int(stops.group(1)),
        "matched_since": int(stops.group(5)),
        "errors": int(stops.group(7)),
    }
    if run["errors"] != 0:
        raise ReportError(f"{path}: {run['errors']} errors before the stop")
    if run["matched_since"] == 0:
        raise ReportError(f"{path}: no record matched the model after the dump opened")
    return run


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
    for case in ("load", "empty", "stress"):
        parser.add_argument(f"--{case}", nargs=2, metavar=("POWER", "LOG"), required=True)
    parser.add_argument("--ratio-max", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    names = {"load": "32-burst load", "empty": "empty band", "stress": "empty band, scanner rate"}
    cases = []
    try:
        for case in ("load", "empty", "stress"):
            power_path, log_path = getattr(args, case)
            cases.append((case, names[case], parse_power(power_path), parse_log(log_path)))
    except (OSError, ReportError, ValueError) as error:
        print(f"power: {error}", file=sys.stderr)
        return 1
    reports = {case: report for case, _, report, _ in cases}

    load_total = reports["load"]["groups"]["Total"][3]
    ratio = reports["empty"]["groups"]["Total"][3] / load_total
    stress_ratio = reports["stress"]["groups"]["Total"][3] / load_total
    met = ratio <= args.ratio_max

    window_rows = []
    for _, name, report, run in cases:
        window_rows.append([name, f"{run['first_sample']} to {run['last_sample']}", run["cycles"],
                            f"{run['cycles'] * CLOCK_PERIOD_NS * 1e-6:.3f}", run["in_window"],
                            run["stop_sample"]])

    group_rows = []
    for _, name, report, _ in cases:
        group_rows.append([name] + [mw(report["groups"][group][3]) for group in GROUPS])

    unit_rows = []
    zero = [0.0] * len(CLASSES)
    empty_units = reports["empty"]["units"]
    for unit in sorted(set().union(*(report["units"] for report in reports.values()))):
        row = [unit] + [mw(sum(reports[case]["units"].get(unit, zero))) for case in reports]
        unit_rows.append(row + [mw(value) for value in empty_units.get(unit, zero)])

    annotation_rows = []
    for _, name, report, _ in cases:
        for origin, count in report["annotation"]:
            annotation_rows.append([name, origin, count])

    lines = [
        "Power at the typical corner",
        "===========================",
        "",
        table(["Case", "Samples", "Cycles", "Window (ms)", "Records matched in it",
               "Stopped at sample"], window_rows),
        "",
        table(["Case", "Clock (mW)", "Sequential", "Combinational", "Macro", "Total"], group_rows),
        "",
        f"The empty band at the nominal sample rate draws {100 * ratio:.1f}% of the 32-burst load "
        f"(requirement {100 * args.ratio_max:.0f}%, {'met' if met else 'not met'}).",
        "",
        f"Near the scanner rate the empty band draws {100 * stress_ratio:.1f}% of the load "
        "(stress case, not held to the requirement).",
        "",
        "By unit in mW, the last four columns for the empty band:",
        "",
        table(["Unit", "Load", "Empty band", "Scanner rate"] + [c.capitalize() for c in CLASSES],
              unit_rows),
        "",
        "Pins by origin of their activity:",
        "",
        table(["Case", "Origin", "Pins"], annotation_rows),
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
