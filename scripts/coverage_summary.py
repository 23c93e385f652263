#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged lcov file of the simulator runs."""
import collections
import sys

totals = collections.defaultdict(lambda: [0, 0, 0, 0])
current = None
with open(sys.argv[1]) as info:
    for line in info:
        line = line.strip()
        if line.startswith("SF:"):
            current = line[3:]
        elif line.startswith("DA:"):
            count = int(line[3:].split(",")[1])
            totals[current][0] += 1
            totals[current][1] += count > 0
        elif line.startswith("BRDA:"):
            taken = line[5:].split(",")[3]
            totals[current][2] += 1
            totals[current][3] += taken not in ("-", "0")

rtl = [0, 0, 0, 0]
for path, (lines, hit, branches, taken) in sorted(totals.items()):
    if "rtl/" not in path:
        continue
    print(f"{path.split('/')[-1]:28s} lines {hit}/{lines}  branches {taken}/{branches}")
    for n, value in enumerate((lines, hit, branches, taken)):
        rtl[n] += value
if rtl[0] == 0:
    sys.exit("coverage: no RTL lines in " + sys.argv[1])
print(f"RTL lines {rtl[1]}/{rtl[0]} ({100 * rtl[1] / rtl[0]:.1f}%), "
      f"branches {rtl[3]}/{rtl[2]} ({100 * rtl[3] / max(rtl[2], 1):.1f}%)")
