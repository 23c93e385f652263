#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import re
import sys
from pathlib import Path

# COVERAGE FILE

# A point of a Verilator coverage file is one line of the form C '<key/value pairs>' <count>,
# with \x01 before each key and \x02 between key and value.
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    with open(path, errors="replace") as data:
        first = data.readline()
        if not first.startswith("# SystemC::Coverage"):
            sys.exit(f"coverage: {path} is not a Verilator coverage file")
        for number, line in enumerate(data, 2):
            line = line.rstrip("\n")
            match = POINT.match(line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: line not understood: {line[:80]}")
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
            for key in ("f", "l", "t"):
                if key not in fields:
                    sys.exit(f"coverage: {path}:{number}: point without '{key}'")
            points.append((fields, int(match.group(2))))
    return points


# EXCLUSIONS

def read_exclusions(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 4 or not parts[1] or not parts[3].strip():
            sys.exit(f"coverage: {path}:{number}: want file, first line, last line and reason")
        last = re.compile(parts[2]) if parts[2] else None
        rules.append((parts[0], re.compile(parts[1]), last, number))
    return rules


def excluded_lines(source, rules):
    """Lines of a source file inside a region of an exclusion rule, with the rule that took them.
    A rule without a last line takes each line that matches its first line, alone."""
    taken = {}
    text = Path(source).read_text(errors="replace").splitlines()
    for pattern, first, last, rule in rules:
        if not fnmatch.fnmatch(source, pattern):
            continue
        if last is None:
            taken.update({number: rule for number, line in enumerate(text, 1) if first.search(line)})
            continue
        inside = False
        for number, line in enumerate(text, 1):
            if not inside and first.search(line):
                inside = True
            if inside:
                taken[number] = rule
                if last.search(line) and not first.search(line):
                    inside = False
        if inside:
            sys.exit(f"coverage: exclusion rule {rule} opens a region in {source} that never closes")
    return taken


# POINTS THE MODEL DOES NOT MEASURE

def read_unmeasured(path):
    keys = set()
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        parts = line.split("\t")
        if len(parts) != 7:
            sys.exit(f"coverage: {path}:{number}: want seven fields")
        keys.add(tuple(parts[:6]))
    return keys


# COVER POINTS LEFT UNHIT

# A cover point may stay unhit only with a line in this list: "unreachable" with the reason no
# input reaches it, "awaited" with the top-level test that is to hit it, or "untested" with the
# input that would reach it.
STATES = ("unreachable", "awaited", "untested")
AWAITED_TEST = re.compile(r"^test-top-[a-z0-9-]+$")


def read_unhit(path, named):
    if not Path(path).is_file():
        sys.exit(f"coverage: no list of unhit cover points at {path}")
    listed = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 3 or not parts[2].strip():
            sys.exit(f"coverage: {path}:{number}: want point, state and reason or test")
        point, state, detail = parts
        if state not in STATES:
            sys.exit(f"coverage: {path}:{number}: state '{state}' is not one of {', '.join(STATES)}")
        if state == "awaited" and not AWAITED_TEST.match(detail):
            sys.exit(f"coverage: {path}:{number}: '{detail}' is not a top-level test target")
        if point not in named:
            sys.exit(f"coverage: {path}:{number}: no cover point {point}")
        if point in listed:
            sys.exit(f"coverage: {path}:{number}: {point} is listed twice")
        listed[point] = (state, detail)
    return listed


# UNCOVERED POINTS

def write_uncovered(path, lines, branches):
    with open(path, "w") as listing:
        for source in sorted(set(lines) | set(branches)):
            text = Path(source).read_text(errors="replace").splitlines()
            missed = collections.defaultdict(list)
            for number, count in lines[source].items():
                if count == 0:
                    missed[number].append("line")
            for (number, _, comment), count in branches[source].items():
                if count == 0:
                    missed[number].append(f"branch {comment}".strip())
            for number in sorted(missed):
                kinds = ", ".join(sorted(set(missed[number])))
                listing.write(f"{source}:{number}: {kinds}: {text[number - 1].strip()}\n")

# SUMMARY

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged Verilator coverage file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover", required=True, help="source of the cover properties")
    parser.add_argument("--unhit", required=True, help="cover points that may stay unhit, with their reason")
    parser.add_argument("--tests", required=True, help="top-level test targets of the coverage runs")
    parser.add_argument("--minimum", type=float, required=True, help="percent of lines and of branches")
    parser.add_argument("--prefix", default="rtl/", help="sources that count")
    parser.add_argument("--uncovered", help="file to list every line and branch that no test reached")
    parser.add_argument("--unmeasured", help="points that the model never counts or counts only at start-up, "
                        "from coverage_uncounted.py")
    args = parser.parse_args()

    points = read_points(args.data)
    rules = read_exclusions(args.exclusions)
    unmeasured = read_unmeasured(args.unmeasured) if args.unmeasured else set()
    unmeasured_seen = collections.Counter()
    used_rules = collections.Counter()
    exclusions = {}

    # Lines take the largest count of the blocks that hold them, over every instance. Branches
    # are counted once per branch point and summed over the instances.
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    covers = {}
    for fields, count in points:
        source, kind = fields["f"], fields["t"]
        if kind == "user":
            name = fields.get("o", "")
            covers[name] = covers.get(name, 0) + count
            continue
        if not source.startswith(args.prefix):
            continue
        key = (source, fields["l"], fields.get("n", ""), fields.get("page", ""), fields.get("o", ""),
               fields.get("h", ""))
        if key in unmeasured:
            unmeasured_seen[kind] += 1
            continue
        if source not in exclusions:
            exclusions[source] = excluded_lines(source, rules)
        span = fields.get("S", fields["l"])
        numbers = []
        for part in span.split(","):
            low, _, high = part.partition("-")
            numbers += range(int(low), int(high or low) + 1)
        if kind == "line":
            for number in numbers:
                if number in exclusions[source]:
                    used_rules[exclusions[source][number]] += 1
                    continue
                lines[source][number] = max(lines[source].get(number, 0), count)
        elif kind == "branch":
            number = int(fields["l"])
            if number in exclusions[source]:
                used_rules[exclusions[source][number]] += 1
                continue
            branches[source][(number, fields.get("n", ""), fields.get("o", ""))] += count
        else:
            sys.exit(f"coverage: point of unknown type '{kind}' in {source}")

    if not lines:
        sys.exit(f"coverage: no line of {args.prefix} in {args.data}")

    # Per file and total
    failed = []
    total = [0, 0, 0, 0]
    print(f"{'file':32s} {'lines':>15s} {'branches':>15s}")
    for source in sorted(set(lines) | set(branches)):
        figures = [len(lines[source]), sum(c > 0 for c in lines[source].values()),
                   len(branches[source]), sum(c > 0 for c in branches[source].values())]
        total = [a + b for a, b in zip(total, figures)]
        line_share = 100.0 * figures[1] / figures[0] if figures[0] else 100.0
        branch_share = 100.0 * figures[3] / figures[2] if figures[2] else 100.0
        low = " below" if line_share < args.minimum or branch_share < args.minimum else ""
        line_text = f"{line_share:5.1f}%" if figures[0] else "     -"
        branch_text = f"{branch_share:5.1f}%" if figures[2] else "     -"
        print(f"{Path(source).name:32s} {figures[1]:5d}/{figures[0]:<5d}{line_text} "
              f"{figures[3]:5d}/{figures[2]:<5d}{branch_text}{low}")
    line_share = 100.0 * total[1] / total[0]
    branch_share = 100.0 * total[3] / max(total[2], 1)
    print(f"{'total':32s} {total[1]:5d}/{total[0]:<5d}{line_share:5.1f}% "
          f"{total[3]:5d}/{total[2]:<5d}{branch_share:5.1f}%")
    if total[2] == 0:
        failed.append("no branch points")
    if line_share < args.minimum:
        failed.append(f"lines {line_share:.1f}% below {args.minimum:g}%")
    if branch_share < args.minimum:
        failed.append(f"branches {branch_share:.1f}% below {args.minimum:g}%")

    if args.uncovered:
        write_uncovered(args.uncovered, lines, branches)

    # Exclusions
    print()
    for pattern, _, _, rule in rules:
        print(f"exclusion rule {rule} ({pattern}): {used_rules[rule]} points")
    if args.unmeasured:
        print(f"not measured by the model: {unmeasured_seen['line']} line points, "
              f"{unmeasured_seen['branch']} branch points")
        if sum(unmeasured_seen.values()) != len(unmeasured):
            failed.append(f"{len(unmeasured)} points in {args.unmeasured}, "
                          f"{sum(unmeasured_seen.values())} of them in {args.data}")

    # Cover points named in the testbench source
    named = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", Path(args.cover).read_text(), re.M)
    if not named:
        failed.append(f"no cover property in {args.cover}")
    unhit = read_unhit(args.unhit, named)
    tests = set(args.tests.split())
    print()
    hit = [name for name in named if covers.get(name, 0) > 0]
    for name in named:
        state, detail = unhit.get(name, ("", ""))
        if name not in covers:
            failed.append(f"cover point {name} missing from {args.data}")
            print(f"cover {name:32s} missing")
            continue
        if covers[name]:
            note = ""
            if state:
                failed.append(f"cover point {name} is hit but listed as {state} in {args.unhit}")
                note = f" (listed as {state})"
            print(f"cover {name:32s} {'hit':8s} {covers[name]}{note}")
            continue
        if not state:
            failed.append(f"cover point {name} not hit")
            print(f"cover {name:32s} not hit")
        elif state == "awaited" and detail in tests:
            failed.append(f"cover point {name} not hit by {detail}")
            print(f"cover {name:32s} not hit, {detail} ran")
        elif state == "awaited":
            print(f"cover {name:32s} not hit, awaits {detail}")
        else:
            print(f"cover {name:32s} not hit, {state}")
    states = collections.Counter(state for state, _ in unhit.values())
    print(f"cover points: {len(hit)} of {len(named)} hit, " +
          ", ".join(f"{states[state]} {state}" for state in STATES))

    if failed:
        print("\ncoverage: FAILED: " + "; ".join(failed))
        return 1
    print(f"\ncoverage: passed, lines and branches at or above {args.minimum:g}%, "
          f"every cover point hit or listed in {args.unhit}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
