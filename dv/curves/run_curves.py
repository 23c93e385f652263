#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import subprocess
import sys

import theory

RATES = (4800, 2400)

# Bursts per point in the region that decides the targets, and elsewhere
PLANS = {
    "full": {"step": 0.25, "low": 5.0, "high": {"bpsk": 9.0, "qpsk": 9.0, "oqpsk": 9.5}, "near": 400, "far": 100,
             "acq": 2000, "phase": 20},
    "quick": {"step": 0.5, "low": 6.0, "high": {"bpsk": 8.5, "qpsk": 8.5, "oqpsk": 9.0}, "near": 80, "far": 80,
              "acq": 1000, "phase": 10},
    "short": {"step": 1.0, "low": 4.0, "high": {"bpsk": 10.0, "qpsk": 10.0, "oqpsk": 10.0}, "short": 700},
}
ACQ_EBN0 = 6.0
PHASE_EBN0 = 10.0
SHORT_PAYLOADS = (16, 64, 256)
PAYLOAD = {"ber": 2048, "acq": 16, "phase": 2048}
CHUNK = {"ber": {4800: 100, 2400: 50}, "acq": 500, "phase": 20, "short": 200}


def points(plan, mode):
    count = round((plan["high"][mode] - plan["low"]) / plan["step"])
    return [plan["low"] + n * plan["step"] for n in range(count + 1)]


def make_plan(kind):
    plan = PLANS[kind]
    rows = []
    if kind == "short":
        for mode in theory.MODES:
            for rate in RATES:
                for payload in SHORT_PAYLOADS:
                    for ebn0 in points(plan, mode):
                        rows.append(("short", mode, rate, ebn0, plan["short"], payload))
        return rows
    near_low, near_high = theory.near_region()
    for mode in theory.MODES:
        for rate in RATES:
            for ebn0 in points(plan, mode):
                near = near_low[mode] <= ebn0 <= near_high[mode]
                rows.append(("ber", mode, rate, ebn0, plan["near"] if near else plan["far"], PAYLOAD["ber"]))
    for rate in RATES:
        rows.append(("acq", "bpsk", rate, ACQ_EBN0, plan["acq"], PAYLOAD["acq"]))
    for mode in theory.MODES:
        for rate in RATES:
            rows.append(("phase", mode, rate, PHASE_EBN0, plan["phase"], PAYLOAD["phase"]))
    return rows


def jobs_of(rows):
    jobs = []
    for run, mode, rate, ebn0, bursts, payload in rows:
        chunk = CHUNK[run][rate] if run == "ber" else CHUNK[run]
        for first in range(0, bursts, chunk):
            count = min(chunk, bursts - first)
            if run == "acq":
                args = [run, rate, f"{ebn0:.2f}", first, count]
            elif run == "short":
                args = [run, mode, rate, f"{ebn0:.2f}", payload, first, count]
            else:
                args = [run, mode, rate, f"{ebn0:.2f}", first, count]
            weight = count * (2 if rate == 2400 else 1) * (0.3 if run in ("acq", "short") else 1)
            jobs.append(([str(a) for a in args], weight))
    return jobs


def run_job(driver, args, path):
    with open(path, "w", encoding="ascii") as handle:
        result = subprocess.run([driver] + args, stdout=handle, stderr=subprocess.PIPE, text=True, check=False)
    with open(path, encoding="ascii") as handle:
        lines = handle.read().splitlines()
    if result.returncode != 0 or not lines or lines[-1] != "job end":
        raise RuntimeError(f"{' '.join([driver] + args)} failed (exit {result.returncode}): {result.stderr.strip()}")
    return lines[:-1]


def main():
    parser = argparse.ArgumentParser(description="Run the curve jobs on the model in parallel and merge them.")
    parser.add_argument("kind", choices=sorted(PLANS))
    parser.add_argument("--driver", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rows = make_plan(args.kind)
    jobs = jobs_of(rows)
    parts = args.out + ".parts"
    os.makedirs(parts, exist_ok=True)
    for name in os.listdir(parts):
        os.remove(os.path.join(parts, name))

    # longest jobs first, merged in plan order so the output does not depend on the split
    order = sorted(range(len(jobs)), key=lambda n: -jobs[n][1])
    outputs = [None] * len(jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_job, args.driver, jobs[n][0], os.path.join(parts, f"{n:04d}.txt")): n
                   for n in order}
        try:
            for future in concurrent.futures.as_completed(futures):
                outputs[futures[future]] = future.result()
        except RuntimeError as error:
            for pending in futures:
                pending.cancel()
            print(f"run_curves: {error}", file=sys.stderr)
            return 1

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"run kind={args.kind}\n")
        for run, mode, rate, ebn0, bursts, payload in rows:
            handle.write(f"plan run={run} mode={mode} rate={rate} ebn0={ebn0:.2f} payload={payload} "
                         f"bursts={bursts}\n")
        for lines in outputs:
            handle.write("".join(line + "\n" for line in lines))
        handle.write("run end\n")
    print(f"run_curves: {len(jobs)} jobs of {args.kind} run on {args.jobs} processes into {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
