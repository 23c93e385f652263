#!/usr/bin/env python3
"""Map the switching activity of an RTL simulation dump onto a synthesized netlist.

The netlist keeps the RTL names of register outputs, of the RAM macros and clock gates that the
RTL instantiates, and of the ports. Every such net or pin that has a signal of the same name in
the dump gets that signal's transition density and duty cycle, which OpenSTA then propagates
through the unnamed logic. The script writes the annotations as Tcl for the power script, the
unit of every leaf cell for the breakdown, and a summary, and fails when more than the given
share of the state nets found no signal.
"""

import argparse
import gzip
import re
import sys
from collections import defaultdict

SEQUENTIAL_PREFIXES = ("sg13g2_df", "sg13g2_sdf", "sg13g2_dl")
GATE_PREFIXES = ("sg13g2_slgcp", "sg13g2_lgcp")
MACRO_PREFIXES = ("RM_IHPSG13",)


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


# DUMP

class Activity:
    """Transition counts and high time per bit, keyed by the bit's RTL name."""

    def __init__(self):
        self.start = None
        self.stop = None
        self.timescale_s = 1e-12
        self.transitions = {}
        self.high = {}


def parse_timescale(text):
    match = re.match(r"\s*(\d+)\s*([munpf]?s)", text)
    if not match:
        raise ValueError(f"timescale not understood: {text!r}")
    scale = {"s": 1.0, "ms": 1e-3, "us": 1e-6, "ns": 1e-9, "ps": 1e-12, "fs": 1e-15}
    return int(match.group(1)) * scale[match.group(2)]


def bit_names(path, name, width, index_range):
    """RTL names of the bits of one dump variable, most significant first."""
    base = f"{path}.{name}" if path else name
    if index_range is None:
        if width == 1:
            return [base]
        return [f"{base}[{bit}]" for bit in range(width - 1, -1, -1)]
    match = re.match(r"\[(-?\d+):(-?\d+)\]", index_range)
    if not match:
        match = re.match(r"\[(-?\d+)\]", index_range)
        if not match:
            raise ValueError(f"range not understood: {name} {index_range}")
        return [f"{base}[{match.group(1)}]"]
    left, right = int(match.group(1)), int(match.group(2))
    step = -1 if left >= right else 1
    return [f"{base}[{bit}]" for bit in range(left, right + step, step)]


def read_dump(path, scope):
    """Counts every bit of the dump below scope, from its first time to $dumpoff or its end.

    Values are kept as integers, with a second integer for the x and z bits, so a change costs
    time only for the bits that toggle. A transition to or from x or z counts one half, as in
    OpenSTA's own reader."""
    activity = Activity()
    scopes = []
    signals = defaultdict(list)  # id -> list of bit-name lists, most significant first
    widths = {}
    scope_parts = scope.split(".")
    state = {}  # id -> [value, unknown, ones, counts, rises, highs]
    time = 0
    in_header = True
    stopped = False
    unknown_chars = str.maketrans("01xzXZ", "001111")
    value_chars = str.maketrans("01xzXZ", "010000")

    def apply(ident, text, now):
        width = widths[ident]
        if len(text) < width:
            pad = text[0] if text[0] in "xzXZ" else "0"
            text = pad * (width - len(text)) + text
        value = int(text.translate(value_chars), 2)
        unknown = int(text.translate(unknown_chars), 2)
        ones = value & ~unknown
        entry = state.get(ident)
        if entry is None:
            rises = {}
            bits = ones
            while bits:
                low = bits & -bits
                rises[low.bit_length() - 1] = now
                bits ^= low
            state[ident] = [value, unknown, ones, defaultdict(float), rises, defaultdict(int)]
            return
        old_value, old_unknown, old_ones, counts, rises, highs = entry
        changed = (old_value ^ value) | (old_unknown ^ unknown)
        if not changed:
            return
        partial = old_unknown | unknown
        while changed:
            low = changed & -changed
            counts[low.bit_length() - 1] += 0.5 if partial & low else 1.0
            changed ^= low
        flips = old_ones ^ ones
        while flips:
            low = flips & -flips
            bit = low.bit_length() - 1
            if ones & low:
                rises[bit] = now
            else:
                highs[bit] += now - rises.pop(bit)
            flips ^= low
        entry[0], entry[1], entry[2] = value, unknown, ones

    with open_text(path) as stream:
        for line in stream:
            if in_header:
                words = line.split()
                if not words:
                    continue
                keyword = words[0]
                if keyword == "$timescale":
                    text = " ".join(words[1:])
                    while "$end" not in text:
                        text += " " + stream.readline().strip()
                    activity.timescale_s = parse_timescale(text.replace("$end", ""))
                elif keyword == "$scope":
                    scopes.append(words[2])
                elif keyword == "$upscope":
                    scopes.pop()
                elif keyword == "$var":
                    var_type, width, ident, name = words[1], int(words[2]), words[3], words[4]
                    index_range = words[5] if words[5] != "$end" else None
                    if var_type in ("parameter", "real", "realtime", "event", "string"):
                        continue
                    if scopes[: len(scope_parts)] != scope_parts:
                        continue
                    path_name = ".".join(scopes[len(scope_parts):])
                    signals[ident].append(bit_names(path_name, name, width, index_range))
                    widths[ident] = width
                elif keyword == "$enddefinitions":
                    in_header = False
                continue

            head = line[:1]
            if head == "#":
                time = int(line[1:])
                if activity.start is None:
                    activity.start = time
            elif head == "$":
                if line.startswith("$dumpoff"):
                    activity.stop = time
                    stopped = True
                    break
            elif head in ("b", "B"):
                text, ident = line[1:].split()
                if ident in widths:
                    apply(ident, text, time)
            elif head in ("0", "1", "x", "z", "X", "Z"):
                ident = line[1:].strip()
                if ident in widths:
                    apply(ident, head, time)

    if activity.start is None:
        raise ValueError(f"{path}: no value changes")
    if not stopped:
        activity.stop = time
    span = activity.stop - activity.start
    if span <= 0:
        raise ValueError(f"{path}: empty window")

    # Close the window and turn counts into density and duty
    for ident, names_list in signals.items():
        entry = state.get(ident)
        if entry is None:
            continue
        counts, rises, highs = entry[3], entry[4], entry[5]
        for bit, rise in rises.items():
            highs[bit] += activity.stop - rise
        width = widths[ident]
        for names in names_list:
            for position, name in enumerate(names):
                bit = width - 1 - position
                activity.transitions[name] = counts.get(bit, 0.0)
                activity.high[name] = highs.get(bit, 0) / span
    activity.seconds = span * activity.timescale_s
    return activity


# LIBERTY

def read_directions(paths):
    """Direction of every pin bit of every cell: {cell: {pin: direction}} and bus widths."""
    directions = {}
    cell = None
    bus = None
    pin = None
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
    bus_re = re.compile(r"^\s*bus\s*\(\s*\"?(\w+)\"?\s*\)")
    pin_re = re.compile(r"^\s*pin\s*\(\s*\"?([\w\[\]]+)\"?\s*\)")
    dir_re = re.compile(r"^\s*direction\s*:\s*\"?(\w+)\"?")
    for path in paths:
        with open_text(path) as stream:
            for line in stream:
                match = cell_re.match(line)
                if match:
                    cell = match.group(1)
                    directions.setdefault(cell, {})
                    bus = None
                    pin = None
                    continue
                match = bus_re.match(line)
                if match and cell:
                    bus = match.group(1)
                    pin = None
                    continue
                match = pin_re.match(line)
                if match and cell:
                    pin = match.group(1)
                    continue
                match = dir_re.match(line)
                if match and cell:
                    name = pin if pin is not None else bus
                    if name is not None:
                        base = name.split("[")[0]
                        directions[cell].setdefault(base, match.group(1))
                        if bus is not None:
                            directions[cell].setdefault(bus, match.group(1))
    return directions


# NETLIST

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)(?:\s*\[\d+\])?"


def clean(name):
    """A netlist identifier as OpenSTA prints it: escapes removed, a bit select joined."""
    name = name.strip()
    if name.startswith("\\"):
        match = re.match(r"\\(\S+)\s*(\[\d+\])?$", name)
        if match:
            return match.group(1) + (match.group(2) or "")
    return re.sub(r"\s+", "", name)


def split_connection(text, declared):
    """Bits of one port connection, most significant first."""
    text = text.strip()
    if not text:
        return []
    if text.startswith("{"):
        inner = text[1:-1]
        bits = []
        for part in re.findall(NAME + r"|\d+'[bhd][0-9a-fA-FxXzZ]+", inner):
            bits.extend(split_connection(part, declared))
        return bits
    if re.match(r"\d+'", text):
        return [None] * int(text.split("'")[0])
    name = clean(text)
    if "[" not in name and name in declared and declared[name] > 1:
        width = declared[name]
        return [f"{name}[{bit}]" for bit in range(width - 1, -1, -1)]
    return [name]


class Netlist:
    def __init__(self):
        self.ports = {}  # name -> (direction, width)
        self.instances = {}  # name -> cell
        self.pins = defaultdict(list)  # instance -> [(pin bit name, net)]


def read_netlist(path, top):
    netlist = Netlist()
    declared = {}
    text = open_text(path).read()
    match = re.search(r"\bmodule\s+" + re.escape(top) + r"\b(.*?)\bendmodule\b", text, re.S)
    if not match:
        raise ValueError(f"{path}: no module {top}")
    body = match.group(1)
    statements = body.split(";")
    decl_re = re.compile(r"^\s*(input|output|inout|wire)\s*(\[(\d+):(\d+)\])?\s*(.*)$", re.S)
    inst_re = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(" + NAME + r")\s*\((.*)\)\s*$", re.S)
    for statement in statements:
        decl = decl_re.match(statement)
        if decl:
            kind = decl.group(1)
            width = abs(int(decl.group(3)) - int(decl.group(4))) + 1 if decl.group(2) else 1
            for name in re.findall(r"\\\S+|[A-Za-z_][\w$]*", decl.group(5)):
                name = clean(name)
                declared[name] = width
                if kind != "wire":
                    netlist.ports[name] = (kind, width)
            continue
        inst = inst_re.match(statement)
        if not inst or inst.group(1) in ("module", "assign"):
            continue
        cell, name = inst.group(1), clean(inst.group(2))
        netlist.instances[name] = cell
        for pin, connection in re.findall(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", inst.group(3)):
            bits = split_connection(connection, declared)
            if len(bits) == 1:
                netlist.pins[name].append((pin, bits[0], pin))
            else:
                for index, net in enumerate(bits):
                    netlist.pins[name].append((f"{pin}[{len(bits) - 1 - index}]", net, pin))
    return netlist


# UNITS

def unit_of(name):
    match = re.match(r"^([^./]+)[./]", name)
    return match.group(1) if match else "top"


def rtl_name(name):
    """The dump name of a netlist name whose kept levels are joined by slashes."""
    return name.replace("/", ".")


def sta_name(name):
    """A flat netlist name as OpenSTA takes it in a path, with its slashes escaped."""
    return name.replace("/", "\\/")


def is_generated(name):
    return re.match(r"^_\d+_$", name) is not None or name.startswith("$")


def assign_units(netlist, directions):
    """Unit of every leaf cell. A cell without a hierarchical name takes the unit of the first
    named cell its outputs reach, or failing that of the first named cell that drives it."""
    loads = defaultdict(list)
    drivers = {}
    outputs = defaultdict(list)
    inputs = defaultdict(list)
    for inst, pins in netlist.pins.items():
        cell_dirs = directions.get(netlist.instances[inst], {})
        for pin, net, base in pins:
            if net is None:
                continue
            if cell_dirs.get(base) == "output":
                drivers[net] = inst
                outputs[inst].append(net)
            else:
                loads[net].append(inst)
                inputs[inst].append(net)

    units = {}
    for inst in netlist.instances:
        if unit_of(inst) != "top":
            units[inst] = unit_of(inst)
    for inst in netlist.instances:
        if inst in units:
            continue
        for net in outputs[inst]:
            if not is_generated(net) and unit_of(net) != "top":
                units[inst] = unit_of(net)
                break

    # Forward search through unnamed cells, then backward for what is left
    for graph_out, graph_next in ((outputs, loads), (inputs, None)):
        pending = [inst for inst in netlist.instances if inst not in units]
        for start in pending:
            if start in units:
                continue
            seen = {start}
            frontier = [start]
            found = None
            while frontier and found is None:
                following = []
                for inst in frontier:
                    for net in graph_out[inst]:
                        if graph_next is None:
                            nexts = [drivers[net]] if net in drivers else []
                        else:
                            nexts = graph_next[net]
                        for other in nexts:
                            if other in units:
                                found = units[other]
                                break
                            if other not in seen:
                                seen.add(other)
                                following.append(other)
                        if found:
                            break
                    if found:
                        break
                frontier = following
            if found:
                units[start] = found
    for inst in netlist.instances:
        units.setdefault(inst, "top")
    return units, drivers


# MAPPING

def tcl_quote(text):
    return "{" + text + "}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--vcd", required=True)
    parser.add_argument("--scope", required=True, help="dump scope of the top module, dotted")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", default="cbd_top")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--out", required=True, help="Tcl annotations")
    parser.add_argument("--units", required=True, help="Tcl list of cell and unit")
    parser.add_argument("--summary", required=True)
    parser.add_argument("--unmapped-max", type=float, required=True)
    args = parser.parse_args()

    activity = read_dump(args.vcd, args.scope)
    directions = read_directions(args.liberty)
    netlist = read_netlist(args.netlist, args.top)
    missing_cells = sorted({cell for cell in netlist.instances.values() if cell not in directions})
    if missing_cells:
        print(f"power_map: cells without Liberty: {' '.join(missing_cells[:10])}", file=sys.stderr)
        return 1
    units, drivers = assign_units(netlist, directions)

    seconds = activity.seconds
    annotated_pins = {}
    state_total = 0
    state_mapped = 0
    unmapped_examples = []
    clock_port = "clk_i"

    # A one-bit vector such as logic [0:0] is dumped with its index and named without it
    def lookup(name):
        name = rtl_name(name)
        for key in (name, f"{name}[0]"):
            if key in activity.transitions:
                return activity.transitions[key] / seconds, activity.high[key]
        return None

    # A register whose output net lost its RTL name, such as a set flop built from a reset flop
    # and inverters, is found by its instance name. It holds the complement where the RTL net is
    # driven by an inverter from its output.
    def register_by_instance(inst, net):
        key = inst.split("$")[0]
        found = lookup(key)
        if found is None:
            return None
        driver = drivers.get(key)
        if driver is not None and netlist.instances[driver].startswith("sg13g2_inv"):
            if any(other == net for _, other, _ in netlist.pins[driver]):
                return found[0], 1.0 - found[1]
        return found

    def note_state(found, label):
        nonlocal state_total, state_mapped
        state_total += 1
        if found:
            state_mapped += 1
        elif len(unmapped_examples) < 40:
            unmapped_examples.append(label)

    # Register outputs, clock gates and macros
    for inst, cell in netlist.instances.items():
        cell_dirs = directions[cell]
        sequential = cell.startswith(SEQUENTIAL_PREFIXES)
        instantiated = cell.startswith(GATE_PREFIXES + MACRO_PREFIXES)
        if not (sequential or instantiated):
            continue
        for pin, net, base in netlist.pins[inst]:
            direction = cell_dirs.get(base)
            if sequential:
                if direction != "output" or net is None:
                    continue
                found = lookup(net)
                if found is None:
                    found = register_by_instance(inst, net)
                note_state(found is not None, f"{inst}/{pin} net {net}")
                if found:
                    annotated_pins[f"{sta_name(inst)}/{pin}"] = found
                continue
            found = lookup(f"{inst}.{pin}")
            if net is None or net == clock_port:
                continue
            note_state(found is not None, f"{inst}/{pin}")
            if not found:
                continue
            if direction == "output":
                annotated_pins[f"{sta_name(inst)}/{pin}"] = found
            elif net in drivers and f"{drivers[net]}" in netlist.instances:
                driver = drivers[net]
                for other_pin, other_net, _ in netlist.pins[driver]:
                    if other_net == net:
                        annotated_pins.setdefault(f"{sta_name(driver)}/{other_pin}", found)

    # Named nets of the logic
    named_logic = 0
    for inst, cell in netlist.instances.items():
        if cell.startswith(SEQUENTIAL_PREFIXES + GATE_PREFIXES + MACRO_PREFIXES):
            continue
        cell_dirs = directions[cell]
        for pin, net, base in netlist.pins[inst]:
            if net is None or cell_dirs.get(base) != "output" or is_generated(net):
                continue
            found = lookup(net)
            if found and f"{sta_name(inst)}/{pin}" not in annotated_pins:
                annotated_pins[f"{sta_name(inst)}/{pin}"] = found
                named_logic += 1

    # Ports
    port_lines = []
    for port, (direction, width) in netlist.ports.items():
        bits = [port] if width == 1 else [f"{port}[{bit}]" for bit in range(width)]
        for bit in bits:
            if bit == clock_port:
                continue
            found = lookup(bit)
            note_state(found is not None, f"port {bit}")
            if found and direction == "input":
                port_lines.append((bit, found))

    with open(args.out, "w") as out:
        out.write(f"set power_window_seconds {seconds:.9e}\n")
        for bit, (density, duty) in port_lines:
            out.write(f"power_port {tcl_quote(bit)} {density:.6e} {duty:.6f}\n")
        for pin, (density, duty) in sorted(annotated_pins.items()):
            out.write(f"power_pin {tcl_quote(pin)} {density:.6e} {duty:.6f}\n")

    with open(args.units, "w") as out:
        for inst in sorted(netlist.instances):
            out.write(f"{tcl_quote(inst)} {units[inst]}\n")

    share = 1.0 - state_mapped / state_total if state_total else 1.0
    lines = [
        f"dump window: {seconds * 1e3:.4f} ms from {activity.start} to {activity.stop} "
        f"(x {activity.timescale_s:g} s)",
        f"state nets (register outputs, clock gate and macro pins, ports): {state_total}",
        f"state nets with dump activity: {state_mapped}",
        f"state nets without dump activity: {state_total - state_mapped} "
        f"({100 * share:.3f}%, bound {100 * args.unmapped_max:.3f}%)",
        f"named logic outputs annotated: {named_logic}",
        f"pins annotated in all: {len(annotated_pins) + len(port_lines)}",
    ]
    if unmapped_examples:
        lines.append("first state nets without activity:")
        lines.extend(f"  {example}" for example in unmapped_examples)
    with open(args.summary, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines[:6]))
    if state_total == 0:
        print("power_map: no state nets found", file=sys.stderr)
        return 1
    if share > args.unmapped_max:
        print(f"power_map: {100 * share:.3f}% of the state nets have no activity", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
