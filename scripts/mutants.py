#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# UNITS

# RTL files of each unit and the make target of its own tests
UNITS = {
    "ring": ("mutant-test-ring", ["cbd_sample_ring"]),
    "scanner": ("mutant-test-scanner", ["cbd_scanner", "cbd_scanner_fft", "cbd_scanner_bins", "cbd_divider"]),
    "allocator": ("test-allocator", ["cbd_allocator"]),
    "regs": ("test-regs", ["cbd_regs"]),
    "scheduler": ("test-scheduler", ["cbd_scheduler"]),
    "front": ("mutant-test-front", ["cbd_front", "cbd_front_lane"]),
    "back": ("mutant-test-back", ["cbd_back", "cbd_back_datapath", "cbd_matched_filter", "cbd_timing", "cbd_carrier",
                                  "cbd_carrier_estimate", "cbd_cordic"]),
    "frame_sync": ("test-frame-sync", ["cbd_frame_sync", "cbd_sync_correlator", "cbd_esn0", "cbd_log2"]),
    "record": ("test-record", ["cbd_record_out"]),
    "idle": ("test-scheduler", ["cbd_idle_ctrl"]),
}
COLUMNS = ["id", "draw", "unit", "file", "line", "class", "operator", "target", "old", "new", "disposition"]
HEADER = """\
# Deliberate test bugs. Each row is planted in a copy of the repository under build/mutants,
# never in the product RTL. Rows are only appended, and a row is removed only when it no longer
# builds or its line is gone. Disposition is empty, "waived: reason" (two rows at most) or
# "equivalent: proof".
"""
COPIED = ["Makefile", "rtl", "dv", "tools", "scripts", "include", "formal", "syn"]
DEFINE_SETS = [[], ["+define+CBD_NO_QPSK"], ["+define+CBD_NO_ESN0"], ["+define+CBD_NO_QPSK", "+define+CBD_NO_ESN0"]]

# OPERATORS

# The first operator of this list found on a line is applied, at its first occurrence.
OPERATORS = [
    ("==", "!=", r"(?<![=!<>])==(?!=)"), ("!=", "==", r"!=(?!=)"),
    ("&&", "||", r"&&"), ("||", "&&", r"\|\|"),
    ("<=", "<", r"(?<!<)<=(?!=)"), (">=", ">", r"(?<![>=])>=(?!=)"),
    ("<", "<=", r"(?<!<)<(?![<=])"), (">", ">=", r"(?<![>\-=])>(?![>=])"),
    (" + ", " - ", r" \+ "), (" - ", " + ", r" - "),
    (">>>", ">>", r">>>"), ("<<", ">>", r"<<(?!=)"),
    ("1'b1", "1'b0", r"(?<![\w'])1'b1(?!\w)"), ("1'b0", "1'b1", r"(?<![\w'])1'b0(?!\w)"),
    ("~", "", r"~"), ("!", "", r"!(?!=)"),
]
LOGICAL = {"==", "!=", "&&", "||", "<=", ">=", "<", ">", "!"}

# CANDIDATE LINES

# Declarations and instances run to their semicolon. Loops, generate blocks, port connections,
# reset conditions, comments and `ifdef blocks (the assertions) hold no candidates either.
KEYWORDS = r"(?!(assign|return|else|end|begin|if|case|unique|for)\b)"
DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|import|"
    r"function|task|genvar|" + KEYWORDS + r"[A-Za-z_][\w:]*\s+(#\(|[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;=(]))")
SKIPPED = re.compile(r"^(endfunction|endtask|for\s*\(|\.|\)|if\s*\(\s*!rst_ni\s*\))|begin\s*:\s*g_")
CAST = re.compile(r"\([^()]*\)'")
LVALUE = re.compile(r"^(?:(?:end|else|begin)\s+)*[A-Za-z_]\w*(\[[^\]]*\]|\.\w+)*\s*$")

# Class rule: a line is control when it is an if or case condition, when the operator applied
# is a comparison or logical one, or when it assigns a signal whose own name (the last field of
# a struct) says valid, ready, state, count, flag, busy, done, enable, fire or pending.
# Everything else is datapath.
CONDITION = re.compile(r"^(end\s+)?(else\s+)?(if|case|casez|unique\s+case)\b")
CONTROL_NAME = re.compile(r"valid|ready|state|count|flag|busy|done|enable|fire|pending", re.I)


def code_part(text):
    text = re.sub(r'"[^"]*"', lambda m: '"' + " " * (len(m.group()) - 2) + '"', text)
    return text.split("//", 1)[0].rstrip()


def nonblocking(code, position):
    before = code[:position].strip()
    return bool(LVALUE.match(before) or LVALUE.match(before.rsplit(": ", 1)[-1]))


def first_change(code):
    casts = [m.span() for m in CAST.finditer(code)]
    for old, new, pattern in OPERATORS:
        for match in re.finditer(pattern, code):
            inside_cast = any(start < match.start() < end for start, end in casts)
            if not inside_cast and not (old == "<=" and nonblocking(code, match.start())):
                return old, new, match.start(), match.end()
    return None


def classify(code, operator):
    target = re.split(r"(?<![<>=!])<=|(?<![<>=!])=(?!=)", code, maxsplit=1)
    name = re.sub(r"\[[^\]]*\]", "", target[0]).strip().split(".")[-1]
    control = CONDITION.match(code) or operator in LOGICAL or (len(target) > 1 and CONTROL_NAME.search(name))
    return "control" if control else "datapath"


def candidates():
    found = []
    for unit, (target, modules) in UNITS.items():
        for module in modules:
            path = f"rtl/{module}.sv"
            depth, in_header, in_comment, in_declaration = 0, False, False, False
            for number, text in enumerate(Path(path).read_text().splitlines(), 1):
                stripped = text.strip()
                if in_comment or stripped.startswith("/*"):
                    in_comment = "*/" not in stripped
                    continue
                depth += bool(re.match(r"`(ifdef|ifndef)\b", stripped)) - stripped.startswith("`endif")
                in_header = in_header or stripped.startswith("module ")
                if in_header:
                    in_header = not stripped.startswith(");")
                    continue
                code = code_part(stripped)
                if in_declaration or DECLARATION.match(code):
                    in_declaration = not code.endswith(";")
                    continue
                if depth or not code or code.startswith("`") or SKIPPED.search(code) or "\t" in stripped:
                    continue
                change = first_change(code)
                if change:
                    operator, replacement, begin, end = change
                    found.append({"unit": unit, "file": path, "line": str(number), "old": stripped,
                                  "new": stripped[:begin] + replacement + stripped[end:], "operator": operator,
                                  "class": classify(code, operator), "target": target})
    return found


# TABLE

def read_table(path):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t") + [""])) for line in lines
            if line and not line.startswith("#") and not line.startswith("id\t")]


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    if any(row["draw"] == args.source for row in rows):
        sys.exit(f"mutants: draw {args.source} is already in {table}, a later draw needs a new source")
    taken = {(row["file"], row["old"]) for row in rows}
    pool = {f"{c['file']}:{c['line']}": c for c in candidates() if (c["file"], c["old"]) not in taken}
    picked = []
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        keys = "".join(f"{key}\n" for key, c in pool.items() if c["class"] == kind)
        shuffle = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source=<(yes {args.source})"],
                                 input=keys, capture_output=True, text=True, check=True)
        chosen = shuffle.stdout.split()
        if len(chosen) < count:
            sys.exit(f"mutants: only {len(chosen)} {kind} lines to draw from")
        picked += [pool[key] for key in chosen]
    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    text = "" if table.exists() else HEADER + "\t".join(COLUMNS) + "\n"
    for offset, row in enumerate(picked):
        row.update(id=f"m{first + offset:02d}", draw=args.source, disposition="")
        text += "\t".join(row[c] for c in COLUMNS) + "\n"
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("a") as out:
        out.write(text)
    print(f"mutants: {len(picked)} rows of draw {args.source} added to {table}")


# RUN

REPORT_CALL = re.compile(r'\$(?:error|fatal)\s*\((?:\s*\d+\s*,)?\s*"((?:[^"\\]|\\.)*)"')


def failure_messages(work):
    patterns = set()
    for source in list((work / "dv").rglob("*.sv")) + list((work / "rtl").glob("*.sv")):
        for text in REPORT_CALL.findall(source.read_text(errors="replace")):
            parts = re.split(r"%-?\d*\.?\d*[a-zA-Z]", text)
            # Skip a bare "name: %s", which would also match the testbench's progress lines.
            words = re.sub(r"^(tb_)?cbd_\w+:", "", "".join(parts))
            if len(re.sub(r"[\s:,.]", "", words)) >= 6:
                patterns.add(".*?".join(re.escape(part) for part in parts))
    return re.compile("|".join(sorted(patterns)))


def run_row(row, out, timeout):
    work = out / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for name in COPIED:
        if Path(name).is_dir():
            shutil.copytree(name, work / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif Path(name).exists():
            shutil.copy2(name, work / name)

    # A line that has only moved is found by its text, as long as that text is unique in the file.
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(moved) != 1:
            return "line gone"
        number = moved[0]
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"] + "\n"
    path.write_text("".join(lines))

    # build check, every shipped build
    with (work / "lint.log").open("w") as log:
        for defines in DEFINE_SETS:
            command = ["verilator", "--lint-only", "-Wno-fatal", *defines, "rtl/lint_waivers.vlt",
                       "-f", "rtl/cbd.f", "--top-module", Path(row["file"]).stem]
            if subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode:
                return "does not build"

    # The target runs in its own process group, so that a time-out also ends the simulator.
    with (work / "run.log").open("w") as log:
        process = subprocess.Popen(["make", "--no-print-directory", "BUILD=build", row["target"]], cwd=work,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "time-out, no kill"
    if status == 0:
        return "survived"

    # A failing exit is a kill only with a check, assertion or watchdog message of our own sources.
    if failure_messages(work).search((work / "run.log").read_text(errors="replace")):
        return "killed"
    return "failed without a check message, no kill"


def run(args):
    rows = read_table(Path(args.table))
    waived = [row for row in rows if row["disposition"].startswith("waived:")]
    if not rows or len(waived) > 2 or any(row["disposition"] and not row["disposition"].split(":", 1)[-1].strip()
                                          for row in rows):
        sys.exit(f"mutants: {args.table} is empty, has more than two waivers or a disposition without reason")
    units = args.units.split()
    if set(units) - set(UNITS):
        sys.exit(f"mutants: unknown units {' '.join(sorted(set(units) - set(UNITS)))}")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    chosen = [row for row in rows if row["unit"] in units]

    def timed(row):
        start = time.time()
        result = run_row(row, out, args.timeout)
        print(f"{row['id']}\t{row['unit']}\t{result}", flush=True)
        return result, time.time() - start

    # Rows run side by side, each in its own copy, and are reported in table order.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        results = list(pool.map(timed, chosen))

    report, failures = [], 0
    for row, (result, seconds) in zip(chosen, results):
        if result != "killed" and row["disposition"]:
            result += f", {row['disposition']}"
        elif result != "killed":
            failures += 1
        report.append(f"{row['id']}\t{row['unit']}\t{result}\t{seconds:.0f} s")
    print("".join(f"{line}\n" for line in report), end="")
    (out / "report.txt").write_text("".join(f"{line}\n" for line in report))
    print(f"mutants: {len(report)} rows of {' '.join(units)}, {failures} not killed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("command", choices=["draw", "candidates", "run"])
    parser.add_argument("--source", help="draw: text that yes repeats as the random source of shuf")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--units", default=" ".join(UNITS))
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=600, help="run: wall-clock seconds for each row")
    parser.add_argument("--jobs", type=int, default=1, help="run: rows run side by side")
    args = parser.parse_args()
    if args.command == "draw" and args.source:
        draw(args)
    elif args.command == "draw":
        sys.exit("mutants: a draw needs --source")
    elif args.command == "candidates":
        for c in candidates():
            print("\t".join(c[k] for k in ("unit", "file", "line", "class", "operator", "old", "new")))
    else:
        sys.exit(run(args))


if __name__ == "__main__":
    main()
