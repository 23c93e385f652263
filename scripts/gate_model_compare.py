#!/usr/bin/env python3
"""Compare the clock gate cell pins of two netlist dumps of the same window, cycle by cycle."""

import argparse
import bisect
import sys

PINS = ("CLK", "GATE", "SCE", "GCLK")


class DumpError(Exception):
    pass


def read_dump(path, clock):
    """Return the change lists of every clock gate pin and the rising edges of the clock."""
    gates = {}
    scope = []
    scope_vars = {}
    clock_id = None
    with open(path) as stream:
        for line in stream:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
                scope_vars = {}
            elif words[0] == "$var":
                scope_vars[words[4]] = words[3]
                if "/".join(scope[1:] + [words[4]]) == clock:
                    clock_id = words[3]
            elif words[0] == "$upscope":
                if all(pin in scope_vars for pin in PINS):
                    gates["/".join(scope[2:])] = {pin: scope_vars[pin] for pin in PINS}
                scope.pop()
                scope_vars = {}
            elif words[0] == "$enddefinitions":
                break
        if clock_id is None:
            raise DumpError(f"{path}: no clock {clock}")
        if not gates:
            raise DumpError(f"{path}: no clock gate cells")

        wanted = {code for pins in gates.values() for code in pins.values()} | {clock_id}
        changes = {code: [] for code in wanted}
        time = 0
        for line in stream:
            if line[0] == "#":
                time = int(line[1:])
            elif line[0] in "01xzXZ":
                code = line[1:].strip()
                if code in changes:
                    changes[code].append((time, line[0].lower()))
            elif line[0] in "bB" and line.split()[-1] in changes:
                raise DumpError(f"{path}: a clock gate pin as a vector: {line.strip()}")
    edges = [time for (time, value), previous in zip(changes[clock_id][1:], changes[clock_id])
             if value == "1" and previous[1] == "0"]
    pins = {gate: {pin: changes[code] for pin, code in codes.items()} for gate, codes in gates.items()}
    return pins, edges


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reference", help="dump with the PDK's cell model")
    parser.add_argument("candidate", help="dump with the functional model")
    parser.add_argument("--clock", default="u_dut/clk_i", help="clock below the testbench scope")
    parser.add_argument("--show", default="scanner", help="gates named with this word are listed")
    args = parser.parse_args()

    try:
        reference, edges = read_dump(args.reference, args.clock)
        candidate, candidate_edges = read_dump(args.candidate, args.clock)
    except (OSError, DumpError, ValueError, IndexError) as error:
        print(f"gate_model_compare: {error}", file=sys.stderr)
        return 1
    if edges != candidate_edges or len(edges) < 2:
        print("gate_model_compare: the two dumps do not cover the same clock edges", file=sys.stderr)
        return 1
    if set(reference) != set(candidate):
        print(f"gate_model_compare: {len(set(reference) ^ set(candidate))} gates in one dump only",
              file=sys.stderr)
        return 1

    # A pin differs in a cycle when its waveforms differ anywhere from that rising edge to the next
    differing = set()
    for gate in sorted(reference):
        for pin in PINS:
            ours, theirs = reference[gate][pin], candidate[gate][pin]
            if ours == theirs:
                continue
            for time, _ in set(ours) ^ set(theirs):
                differing.add((gate, pin, max(0, bisect.bisect_right(edges, time) - 1)))

    cycles = len(edges) - 1
    print(f"{len(reference)} clock gate cells, pins {', '.join(PINS)}, {cycles} cycles from "
          f"{edges[0]} to {edges[-1]} ps")
    for gate in sorted(reference):
        if args.show in gate:
            pulses = sum(1 for time, value in reference[gate]["GCLK"] if value == "1")
            print(f"  {gate}: {pulses} GCLK pulses")
    active = sum(1 for gate in reference if any(value == "1" for _, value in reference[gate]["GCLK"]))
    print(f"{active} gates pass at least one clock edge")
    print(f"{len(differing)} pin cycles differ")
    for gate, pin, cycle in sorted(differing)[:20]:
        print(f"  {gate}/{pin} in cycle {cycle}")
    return 1 if differing else 0


if __name__ == "__main__":
    sys.exit(main())
