#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
PLATFORM = "ihp-sg13g2"

# A clock port that reaches more registers than this with no buffer has no tree. The tree builder
# may leave a clock of ten registers or fewer unbuffered.
TREE_MIN_SINKS = 10
# Loads on one net of a clock tree. A built tree drives tens of sinks from each buffer, and a net
# left to placement alone drives hundreds.
TREE_MAX_LOADS = 100


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return {key: metrics[key] for key in keys}


# CORNER REPORT OF THE FINAL STAGE


def parse_corners(path):
    result = {"corners": {}, "unrouted_names": [], "clock_ports": {}, "unknown_checks": []}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if re.fullmatch(r"corner \S+ setup_ws \S+ hold_ws \S+", line):
            result["corners"][words[1]] = (float(words[3]), float(words[5]))
        elif re.fullmatch(r"unrouted \S+", line):
            result["unrouted_names"].append(words[1])
        elif re.fullmatch(r"nets signal \d+ unrouted \d+", line):
            result["signal_nets"] = int(words[2])
            result["unrouted"] = int(words[4])
        elif re.fullmatch(r"cells \d+ macros \d+ area_um2 \S+", line):
            result["cells"] = int(words[1])
            result["macros"] = int(words[3])
            result["area"] = float(words[5])
        elif re.fullmatch(r"check_setup unclocked_registers \d+ unconstrained_endpoints \d+ clean [01]",
                          line):
            result["unclocked"] = int(words[2])
            result["unconstrained"] = int(words[4])
            result["check_clean"] = words[6] == "1"
        elif re.fullmatch(r"registers \d+ unclocked \d+", line):
            result["registers"] = int(words[1])
            result["registers_unclocked"] = int(words[3])
        elif re.fullmatch(r"timing_check_unknown .+", line):
            result["unknown_checks"].append(line.split(None, 1)[1])
        elif re.fullmatch(r"clock_port \S+ clock \S+ unconnected", line):
            if words[1] in result["clock_ports"]:
                raise ReportError(f"{path}:{number}: clock port {words[1]} given twice")
            result["clock_ports"][words[1]] = None
        elif re.fullmatch(r"clock_port \S+ clock \S+ sinks \d+ buffers \d+ gates \d+ "
                          r"others \d+ widest \d+ nets \d+ clock_nets \d+", line):
            if words[1] in result["clock_ports"]:
                raise ReportError(f"{path}:{number}: clock port {words[1]} given twice")
            result["clock_ports"][words[1]] = {
                "clocks": [] if words[3] == "none" else words[3].split(","),
                "sinks": int(words[5]),
                "buffers": int(words[7]),
                "gates": int(words[9]),
                "others": int(words[11]),
                "widest": int(words[13]),
                "nets": int(words[15]),
                "clock_nets": int(words[17]),
            }
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for corner in CORNERS:
        if corner not in result["corners"]:
            raise ReportError(f"{path}: no corner {corner}")
    for key in ("signal_nets", "cells", "unclocked", "registers"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    if not result["clock_ports"].get("clk_i"):
        raise ReportError(f"{path}: no clock tree line for clk_i")
    if len(result["unrouted_names"]) != result["unrouted"]:
        raise ReportError(f"{path}: unrouted nets listed and counted differ")
    return result


# ROUTER DRC REPORT


def count_drc(path):
    count = 0
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return count


# PATH REPORTS


def parse_paths(path):
    paths = []
    current = {}
    for line in read_text(path).splitlines():
        match = re.match(r"(Startpoint|Endpoint): (\S+)", line)
        if match:
            current[match.group(1)] = match.group(2)
            continue
        match = re.match(r"\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
        if match:
            if "Startpoint" not in current or "Endpoint" not in current:
                raise ReportError(f"{path}: slack without start or end point")
            paths.append((current["Startpoint"], current["Endpoint"], float(match.group(1))))
            current = {}
    if current:
        raise ReportError(f"{path}: a path without slack")
    if not paths:
        raise ReportError(f"{path}: no paths")
    return paths


# ONE UNIT


def unit_summary(root, unit):
    flow = root / unit / "flow"
    reports = flow / "reports" / PLATFORM / unit / "base"
    logs = flow / "logs" / PLATFORM / unit / "base"

    summary = parse_corners(reports / "6_corners.rpt")
    route = read_metrics(logs / "5_2_route.json",
                         ["detailedroute__route__drc_errors", "detailedroute__route__net"])
    finish = read_metrics(logs / "6_report.json",
                          ["finish__design__instance__count__stdcell",
                           "finish__design__instance__area__stdcell",
                           "finish__design__instance__area__macros",
                           "finish__design__core__area"])
    summary["drc"] = route["detailedroute__route__drc_errors"]
    summary["drc_listed"] = count_drc(reports / "5_route_drc.rpt")
    summary["routed_nets"] = route["detailedroute__route__net"]
    summary["stdcells"] = finish["finish__design__instance__count__stdcell"]
    summary["stdcell_area"] = finish["finish__design__instance__area__stdcell"]
    summary["macro_area"] = finish["finish__design__instance__area__macros"]
    summary["core_area"] = finish["finish__design__core__area"]

    summary["failing"] = []
    for corner in CORNERS:
        for delay, check in (("max", "setup"), ("min", "hold")):
            for start, end, slack in parse_paths(reports / f"6_paths_{corner}_{delay}.rpt"):
                if slack < 0:
                    summary["failing"].append((corner, check, start, end, slack))

    time_text = read_text(flow / "time.txt").split()
    if len(time_text) != 2 or time_text[0] != "wall_s":
        raise ReportError(f"{flow / 'time.txt'}: unparsed")
    summary["wall_s"] = int(time_text[1])

    return summary


def read_verdict(root, unit):
    path = root / unit / "eq" / "verdict.txt"
    verdict = read_text(path).split()
    if len(verdict) != 4 or verdict[:3] != [unit, "equivalence", "exit"]:
        raise ReportError(f"{path}: unparsed")
    return int(verdict[3])


def unit_faults(summary):
    faults = []
    if summary["unrouted"]:
        faults.append(f"{summary['unrouted']} nets unrouted")
    if summary["drc"] or summary["drc_listed"]:
        faults.append(f"{summary['drc']} router DRC violations")
    for corner in CORNERS:
        setup, hold = summary["corners"][corner]
        if setup < 0:
            faults.append(f"setup slack {setup:.3f} ns at {corner}")
        if hold < 0:
            faults.append(f"hold slack {hold:.3f} ns at {corner}")

    # Paths that are never timed
    if summary["unclocked"]:
        faults.append(f"{summary['unclocked']} unclocked registers")
    if summary["unconstrained"]:
        faults.append(f"{summary['unconstrained']} unconstrained endpoints")
    if summary["check_clean"] != (not summary["unclocked"] and not summary["unconstrained"]):
        faults.append("the result of check_setup does not fit its counts")
    if summary["registers_unclocked"] != summary["unclocked"]:
        faults.append(f"{summary['registers_unclocked']} register clock pins without a clock "
                      f"against {summary['unclocked']} unclocked registers of the timing check")
    if not summary["registers"]:
        faults.append("no registers found")
    for message in summary["unknown_checks"]:
        faults.append(f"timing check not known to the summary: {message}")

    # Clock trees
    for port, tree in summary["clock_ports"].items():
        if tree is None:
            continue
        if not tree["clocks"]:
            faults.append(f"no clock on {port}")
        if tree["sinks"] > TREE_MIN_SINKS and not tree["buffers"]:
            faults.append(f"no clock tree on {port} ({tree['sinks']} sinks, no buffer)")
        if tree["widest"] > TREE_MAX_LOADS:
            faults.append(f"a net of the clock tree on {port} has {tree['widest']} loads")
        if tree["sinks"] > TREE_MIN_SINKS and tree["clock_nets"] != tree["nets"]:
            faults.append(f"{tree['nets'] - tree['clock_nets']} of {tree['nets']} nets from {port} "
                          f"to its sinks were not built by the clock tree step")
    return faults


def main():
    parser = argparse.ArgumentParser(description="Summary of the unit layouts")
    parser.add_argument("root", type=Path)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--output", type=Path)
    args = parser.parse_args()

    lines = [
        f"{'unit':<16} {'nets':>6} {'unrouted':>8} {'drc':>4} "
        f"{'setup slow':>10} {'hold slow':>9} {'setup fast':>10} {'hold fast':>9} "
        f"{'cells':>6} {'regs':>5} {'unclk':>5} {'uncon':>5} "
        f"{'cell um2':>9} {'macro um2':>10} {'core um2':>10} {'wall s':>6} {'equiv':>5}"
    ]
    trees = []
    failing_paths = []
    problems = []
    for unit in args.units:
        try:
            equivalence = read_verdict(args.root, unit)
            if equivalence != 0:
                problems.append(f"{unit}: equivalence not proved (exit {equivalence})")
        except ReportError as error:
            equivalence = None
            problems.append(f"{unit}: {error}")
        try:
            summary = unit_summary(args.root, unit)
        except ReportError as error:
            problems.append(f"{unit}: {error}")
            lines.append(f"{unit:<16} layout report missing or unparsed")
            continue
        slow, fast = summary["corners"]["slow"], summary["corners"]["fast"]
        lines.append(
            f"{unit:<16} {summary['signal_nets']:>6} {summary['unrouted']:>8} {summary['drc']:>4} "
            f"{slow[0]:>10.3f} {slow[1]:>9.3f} {fast[0]:>10.3f} {fast[1]:>9.3f} "
            f"{summary['stdcells']:>6} {summary['registers']:>5} {summary['unclocked']:>5} "
            f"{summary['unconstrained']:>5} "
            f"{summary['stdcell_area']:>9.0f} {summary['macro_area']:>10.0f} "
            f"{summary['core_area']:>10.0f} {summary['wall_s']:>6} "
            f"{'none' if equivalence is None else 'pass' if equivalence == 0 else 'fail':>5}")
        problems.extend(f"{unit}: {fault}" for fault in unit_faults(summary))
        for port, tree in summary["clock_ports"].items():
            if tree is None:
                trees.append(f"  {unit} {port}: unconnected")
                continue
            trees.append(f"  {unit} {port}: clock {','.join(tree['clocks']) or 'none'}, "
                         f"{tree['sinks']} sinks, {tree['buffers']} buffers, {tree['gates']} gates, "
                         f"{tree['others']} other loads, widest net {tree['widest']} loads, "
                         f"{tree['clock_nets']} of {tree['nets']} nets built as clock nets")
        failing_paths.extend((unit, *path) for path in summary["failing"])

    lines.append("")
    lines.append("Clock trees:")
    lines.extend(trees or ["  none read"])
    lines.append("")
    lines.append("Failing paths (worst 20 per path group, corner and check):")
    if not failing_paths:
        lines.append("  none")
    for unit, corner, check, start, end, slack in failing_paths:
        lines.append(f"  {unit} {corner} {check} {slack:.3f} ns from {start} to {end}")
    lines.append("")
    lines.append("Result: " + ("FAIL" if problems else "PASS"))
    lines.extend(f"  {problem}" for problem in problems)

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if args.output:
        args.output.write_text(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
