#!/usr/bin/env python3
"""Summarize gatesyn's reports of one synthesis run by unit.

Every line of the reports read here must match a known form. A missing report, a missing
section or an unknown line ends the run with exit code 1.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path


class ReportError(Exception):
    pass


def unit_of_module(module):
    # Kept modules may be written in variants: name$1, name__hash
    return re.split(r"\$|__", module, maxsplit=1)[0]


def unit_of_path(path, top):
    return path.split("/", 1)[0] if "/" in path else top


# LIBERTY

def sequential_cells(liberty_files):
    """Cell names with an ff or latch group, from the Liberty text."""
    flops, latches = set(), set()
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)")
    for path in liberty_files:
        cell = None
        for line in Path(path).read_text(errors="replace").splitlines():
            match = cell_re.match(line)
            if match:
                cell = match.group(1)
            elif cell and re.match(r"^\s*ff\s*\(", line):
                flops.add(cell)
            elif cell and re.match(r"^\s*latch\s*\(", line):
                latches.add(cell)
    if not flops:
        raise ReportError("no flip-flop cell found in the Liberty files")
    return flops, latches


# RESULTS

RESULT_FORMS = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "worst_slack": re.compile(r"^worst slack (-?[0-9.]+|none)$"),
    "total_negative_slack": re.compile(r"^total negative slack (-?[0-9.]+)$"),
    "cpu": re.compile(r"^cpu ([0-9.]+) s$"),
    "memory": re.compile(r"^peak memory (\d+) MB$"),
}
RESULT_NOTES = (
    re.compile(r"^# generated-by: "),
    re.compile(r"^slacks are by ideal clocks"),
)


def parse_results(path):
    found = {}
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or any(note.match(line) for note in RESULT_NOTES):
            continue
        for key, form in RESULT_FORMS.items():
            match = form.match(line)
            if match:
                found[key] = match.group(1)
                break
        else:
            raise ReportError(f"{path}:{number}: unknown line: {line}")
    missing = [key for key in RESULT_FORMS if key not in found]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    if found["worst_slack"] == "none":
        raise ReportError(f"{path}: no timed path")
    return found


# CELL USAGE

def parse_cells(path, top):
    """Cells of each module, as {module: {cell: (count, area)}}, and the design totals."""
    modules = {}
    module = None
    header_re = re.compile(r"^=== (.+) ===$")
    row_re = re.compile(r"^\s+(\d+)\s+([0-9.]+|-)\s+(\S.*)$")
    chip_re = re.compile(r"^\s+Chip area for (?:top )?module '\\?(.+)': ([0-9.]+)$")
    seq_re = re.compile(r"^\s+of which used for sequential elements: ")
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or seq_re.match(line):
            continue
        match = header_re.match(line)
        if match:
            module = match.group(1)
            modules[module] = {"cells": {}, "total": None, "chip": None, "submodules": []}
            continue
        if module is None:
            raise ReportError(f"{path}:{number}: line before any module: {line}")
        entry = modules[module]
        match = chip_re.match(line)
        if match:
            entry["chip"] = float(match.group(2))
            continue
        match = row_re.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unknown line: {line}")
        count, area, name = int(match.group(1)), match.group(2), match.group(3).strip()
        if name in ("ports", "port bits", "submodules"):
            continue
        if name == "cells":
            entry["total"] = (count, float(area))
        elif area == "-":
            # Instances of kept modules, listed below the submodule count
            entry["submodules"].append(name)
        else:
            entry["cells"][name] = (count, float(area))
    hierarchy = modules.pop("design hierarchy", None)
    if top not in modules and hierarchy is None:
        raise ReportError(f"{path}: no block for the top module {top}")
    for name, entry in modules.items():
        if entry["total"] is None or entry["chip"] is None:
            raise ReportError(f"{path}: module {name} lacks its cell count or chip area")
    return modules, hierarchy


# ENDPOINTS

def parse_endpoints(path, top):
    form = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
    endpoints = []
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        match = form.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unknown line: {line}")
        endpoint, slack, start = match.groups()
        endpoints.append((unit_of_path(endpoint, top), float(slack), endpoint, start))
    return endpoints


# FAILING PATHS

def parse_paths(path, top, flops):
    """Worst path of each failing endpoint, with its start and its levels of logic."""
    endpoint_re = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
    start_re = re.compile(r"^Startpoint (\S+)(?:, (?:rising|falling) edge of \S+)?$")
    row_re = re.compile(r"^\s+-?[0-9.]+\s+-?[0-9.]+ [v^]\s+\d+\s+[0-9.]+\s+[0-9.]+\s+(.+)$")
    cell_re = re.compile(r"\((\S+)\)")
    closing_re = re.compile(r"^\s+-?[0-9.]+\s+(arrival at .+|required|slack \((?:violated|met)\))$")
    header_re = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
    port_delay_re = re.compile(r"^\s+-?[0-9.]+\s+-?[0-9.]+\s+input delay and latency$")
    paths = []
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or any(form.match(line) for form in (header_re, port_delay_re, closing_re)):
            continue
        match = endpoint_re.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None, "levels": 0}
            current["unit"] = unit_of_path(current["end"], top)
            paths.append(current)
            continue
        if current is None:
            raise ReportError(f"{path}:{number}: line before any endpoint: {line}")
        match = start_re.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        match = row_re.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unknown line: {line}")
        cell = cell_re.search(match.group(1))
        if cell and cell.group(1) not in flops and not cell.group(1).startswith("RM_"):
            current["levels"] += 1
    for entry in paths:
        if entry["start"] is None:
            raise ReportError(f"{path}: endpoint {entry['end']} has no startpoint")
    return paths


# MEMORIES

def parse_memories(path, top):
    form = re.compile(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits, (.+) ports$")
    memories = []
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or line.startswith("# generated-by: "):
            continue
        match = form.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unknown line: {line}")
        module, name, depth, width, bits, ports = match.groups()
        unit = top if module == top else unit_of_module(module)
        if module == top and "/" in name:
            unit = name.split("/", 1)[0]
        memories.append((unit, name, int(depth), int(width), int(bits), ports))
    return memories


# REGISTER RECORD

def parse_registers(path, top):
    """Flop bits of each register of the source, as {(unit, register): bits}."""
    fates = {"kept", "merged", "copied", "removed", "moved", "made", "unknown"}
    registers = defaultdict(int)
    header_seen = False
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or line.startswith("# generated-by: "):
            continue
        fields = line.split("\t")
        if not header_seen:
            header_seen = True
            if fields[0].lower().startswith(("source", "name", "#")):
                continue
        if len(fields) < 5 or fields[1] not in fates:
            raise ReportError(f"{path}:{number}: unknown line: {line}")
        name, fate, instance = fields[0], fields[1], fields[2]
        if fate in ("merged", "removed") or instance == "-":
            continue
        base = re.sub(r"(\[[^\]]*\])+$", "", name)
        unit = unit_of_path(base, top)
        registers[(unit, base)] += 1
    if not header_seen:
        raise ReportError(f"{path}: empty register record")
    return registers


# ESTIMATE OF THE LAYOUT

def parse_estimate(log_path):
    form = re.compile(
        r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); the clock of "
        r"([0-9.]+) ns is (met with|missed by) ([0-9.]+) ns"
    )
    for line in read_lines(log_path):
        match = form.search(line)
        if match:
            slack = float(match.group(6))
            return {
                "period": float(match.group(4)),
                "slack": slack if match.group(5) == "met with" else -slack,
            }
    raise ReportError(f"{log_path}: no FLOW-040 note")


def parse_clocks(path):
    lines = [line for line in read_lines(path) if line.strip()]
    if len(lines) != 1 or not re.fullmatch(r"registers \d+ unclocked \d+ tied \d+", lines[0]):
        raise ReportError(f"{path}: unparsed: {lines}")
    words = lines[0].split()
    registers, unclocked, tied = int(words[1]), int(words[3]), int(words[5])
    if unclocked:
        raise ReportError(f"{path}: {unclocked} of {registers} registers have no clock and are not timed")
    return registers - tied, tied


def read_lines(path):
    path = Path(path)
    if not path.is_file():
        raise ReportError(f"{path}: missing report")
    return path.read_text().splitlines()


# SUMMARY

def summarize(args):
    out = Path(args.dir)
    flops, latches = sequential_cells(args.liberty)
    results = parse_results(out / "results.rpt")
    modules, hierarchy = parse_cells(out / "cells.rpt", args.top)
    endpoints = parse_endpoints(out / "endpoints.rpt", args.top)
    memories = parse_memories(out / "memories.rpt", args.top)
    estimate = parse_estimate(args.log)
    paths = parse_paths(out / "paths.rpt", args.top, flops)
    registers = parse_registers(out / "registers.tsv", args.top)
    clocked, tied = parse_clocks(out / "clocks.rpt")

    worst = float(results["worst_slack"])
    if (worst < 0) != bool(endpoints):
        raise ReportError(f"worst slack {worst} does not fit {len(endpoints)} failing endpoints")
    if len(paths) != len(endpoints):
        raise ReportError(f"{len(paths)} failing paths against {len(endpoints)} failing endpoints")

    units = defaultdict(lambda: {"cells": 0, "area": 0.0, "flops": 0, "latches": 0})
    macros = []
    for module, entry in modules.items():
        unit = unit_of_module(module)
        record = units[unit]
        for cell, (count, area) in entry["cells"].items():
            record["cells"] += count
            record["area"] += area
            if cell in flops:
                record["flops"] += count
            elif cell in latches:
                record["latches"] += count
            if cell.startswith(args.macro_prefix):
                macros.append((unit, cell, count, area))

    total_cells = sum(record["cells"] for record in units.values())
    total_area = sum(record["area"] for record in units.values())
    if total_cells != int(results["cells"]):
        raise ReportError(f"cells by unit add up to {total_cells}, results give {results['cells']}")
    if abs(total_area - float(results["area"])) > 1e-6 * float(results["area"]) + 1.0:
        raise ReportError(f"area by unit adds up to {total_area:.1f}, results give {results['area']}")
    total_flops = sum(record["flops"] for record in units.values())
    if total_flops != int(results["registers"]):
        raise ReportError(f"flops by unit add up to {total_flops}, results give {results['registers']}")
    if clocked < total_flops:
        raise ReportError(f"{clocked} register clock pins in clocks.rpt, the cells give {total_flops} flops")
    if sum(registers.values()) != total_flops:
        raise ReportError(f"the register record holds {sum(registers.values())} flops, "
                          f"the cells give {total_flops}")

    lines = []
    lines.append(f"Synthesis of {args.top}, corner {args.corner}")
    lines.append("")
    lines.append("TIMING")
    lines.append(f"worst setup slack (netlist as written, ideal clock)  {worst:9.3f} ns")
    lines.append(f"total negative slack                                 {float(results['total_negative_slack']):9.3f} ns")
    lines.append(f"failing endpoints                                    {len(endpoints):9d}")
    lines.append(f"clock pins of registers and macros with a clock      {clocked:9d} (none without, {tied} tied off)")
    lines.append(f"slack by the estimate of the layout                  {estimate['slack']:9.3f} ns"
                 f" (period {estimate['period']} ns)")
    lines.append("")
    lines.append("AREA, CELLS AND FLOPS BY UNIT")
    lines.append(f"{'unit':<18} {'cells':>8} {'area um2':>12} {'flops':>8} {'latches':>8}")
    for unit in sorted(units, key=lambda name: -units[name]["area"]):
        record = units[unit]
        lines.append(f"{unit:<18} {record['cells']:8d} {record['area']:12.1f} "
                     f"{record['flops']:8d} {record['latches']:8d}")
    lines.append(f"{'total':<18} {total_cells:8d} {total_area:12.1f} {total_flops:8d} "
                 f"{sum(record['latches'] for record in units.values()):8d}")
    lines.append("")
    lines.append("MACROS")
    lines.append(f"{'unit':<18} {'macro':<36} {'count':>6} {'area um2':>12}")
    for unit, cell, count, area in sorted(macros):
        lines.append(f"{unit:<18} {cell:<36} {count:6d} {area:12.1f}")
    lines.append(f"{'total':<18} {'':<36} {sum(m[2] for m in macros):6d} {sum(m[3] for m in macros):12.1f}")
    lines.append("")
    lines.append(f"WIDEST REGISTERS BY UNIT (flop bits, {args.registers_per_unit} a unit)")
    lines.append(f"{'unit':<18} {'bits':>6}  register")
    by_unit = defaultdict(list)
    for (unit, name), bits in registers.items():
        by_unit[unit].append((bits, name))
    for unit in sorted(by_unit):
        for bits, name in sorted(by_unit[unit], reverse=True)[:args.registers_per_unit]:
            lines.append(f"{unit:<18} {bits:6d}  {name}")
    lines.append("")
    lines.append("ARRAYS IN FLOPS")
    lines.append(f"{'unit':<18} {'array':<48} {'words':>6} {'bits':>5} {'total':>7}")
    for unit, name, depth, width, bits, _ in sorted(memories):
        lines.append(f"{unit:<18} {name:<48} {depth:6d} {width:5d} {bits:7d}")
    lines.append("")
    lines.append("FAILING ENDPOINTS BY UNIT")
    lines.append(f"{'unit':<18} {'count':>6} {'worst ns':>9}  worst endpoint")
    by_unit = defaultdict(list)
    for endpoint in endpoints:
        by_unit[endpoint[0]].append(endpoint)
    for unit in sorted(by_unit, key=lambda name: min(e[1] for e in by_unit[name])):
        worst_end = min(by_unit[unit], key=lambda e: e[1])
        lines.append(f"{unit:<18} {len(by_unit[unit]):6d} {worst_end[1]:9.3f}  {worst_end[2]} from {worst_end[3]}")
    lines.append("")
    lines.append("WORST PATHS BY UNIT")
    lines.append(f"{'unit':<18} {'slack ns':>9} {'levels':>6}  endpoint, startpoint")
    by_unit = defaultdict(list)
    for entry in paths:
        by_unit[entry["unit"]].append(entry)
    for unit in sorted(by_unit, key=lambda name: min(e["slack"] for e in by_unit[name])):
        for entry in sorted(by_unit[unit], key=lambda e: e["slack"])[:args.paths_per_unit]:
            lines.append(f"{unit:<18} {entry['slack']:9.3f} {entry['levels']:6d}  {entry['end']}, {entry['start']}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dir", help="folder of the reports")
    parser.add_argument("--top", required=True)
    parser.add_argument("--log", required=True, help="log of the run, for the FLOW-040 note")
    parser.add_argument("--liberty", nargs="+", required=True, help="cell libraries, for flops")
    parser.add_argument("--corner", required=True)
    parser.add_argument("--macro-prefix", default="RM_IHPSG13_")
    parser.add_argument("--paths-per-unit", type=int, default=5)
    parser.add_argument("--registers-per-unit", type=int, default=8)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    try:
        text = summarize(args)
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1
    Path(args.output).write_text(text)
    sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
