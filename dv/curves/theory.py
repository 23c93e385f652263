#!/usr/bin/env python3
import argparse
import collections
import math
import sys

from scipy import optimize, stats

BER_POINT = 1e-3
BER_LIMIT_DB = {"bpsk": 1.0, "qpsk": 1.0, "oqpsk": 1.5}
NEAR_BELOW_DB = 1.0  # region that decides the BER targets, from this far below theory
NEAR_ABOVE_DB = 1.0  # to this far above theory plus the limit
NEAR_BURSTS = 200
CORRUPT_FRACTION = 0.1
NOISE_CHANCE = 1e-6  # error counts less likely than this at theory plus the BER limit are not put down to noise
ACQUISITION_TARGET = 0.99
FREQ_TARGET = 2.0
PHASE_TARGET = 1.5
FREQ_WINDOW = 32
TRACKING_BNT = {4800: 0.01, 2400: 0.02}
TRACKING_GAINS = {4800: (274, 59), 2400: (542, 231)}  # Kp and Ki reset values
MODES = ("bpsk", "qpsk", "oqpsk")
RATES = (4800, 2400)
CLASSES = ("not-detected", "missed-lock", "wrong-position", "wrong-rotation", "timestamp-error", "timing-slip",
           "carrier-slip", "pilot-loss", "unexplained")
WRONG_PAYLOAD = ("wrong-position", "wrong-rotation", "timing-slip", "carrier-slip", "unexplained")
FIELDS = {
    "run": {"kind"},
    "plan": {"run", "mode", "rate", "ebn0", "payload", "bursts"},
    "ber": {"mode", "rate", "ebn0", "burst", "bits", "errors", "bit_errors", "locked", "right", "hard_valid",
            "hard_errors", "detected", "status", "slips", "failed", "corrupt", "class", "cause"},
    "acq": {"rate", "ebn0", "burst", "detected", "status", "locked", "right", "ts_error", "amplitude", "estimate",
            "error", "residual", "correction", "class", "cause"},
    "phase": {"mode", "rate", "ebn0", "burst", "locked", "status", "esn0_error", "samples", "sum", "sumsq", "bits",
              "bit_errors", "failed", "corrupt", "class", "cause"},
    "short": {"mode", "rate", "ebn0", "payload", "burst", "bits", "bit_errors", "detected", "status", "locked", "right",
              "failed", "corrupt", "class", "cause"},
    "fail": {"run", "mode", "rate", "ebn0", "id", "class", "cause", "onset", "evidence"},
}


def value(text):
    try:
        return int(text)
    except ValueError:
        try:
            return float(text)
        except ValueError:
            return text


def parse(path):
    records = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            kind = words[0]
            if kind not in FIELDS:
                raise SystemExit(f"{path}:{number}: unknown line: {line.strip()}")
            if kind == "run" and words[1:] == ["end"]:
                records.append((kind, {"kind": "end"}))
                continue
            fields = {}
            head, sep, evidence = line.rstrip("\n").partition(" evidence=")
            if kind == "fail":
                if not sep or not evidence:
                    raise SystemExit(f"{path}:{number}: failure without evidence")
                fields["evidence"] = evidence
                words = head.split()
            for word in words[1:]:
                key, sep, text = word.partition("=")
                if not sep:
                    raise SystemExit(f"{path}:{number}: unparsed field {word!r}")
                fields[key] = value(text)
            if set(fields) != FIELDS[kind]:
                raise SystemExit(f"{path}:{number}: fields {sorted(fields)} differ from {sorted(FIELDS[kind])}")
            records.append((kind, fields))
    return records


def ber_theory(ebn0_db):
    return stats.norm.sf(math.sqrt(2 * 10 ** (ebn0_db / 10)))


def ebn0_at(ber):
    return optimize.brentq(lambda db: math.log(ber_theory(db)) - math.log(ber), -5.0, 20.0)


def near_region():
    """Eb/N0 range per mode in which the BER targets are decided."""
    theory_db = ebn0_at(BER_POINT)
    low = {mode: theory_db - NEAR_BELOW_DB for mode in MODES}
    high = {mode: theory_db + BER_LIMIT_DB[mode] + NEAR_ABOVE_DB for mode in MODES}
    return low, high


def last_crossing(points):
    """Eb/N0 where the measured BER falls through BER_POINT for the last time, log-linear between points."""
    points = sorted(points)
    if not points or points[-1][1] >= BER_POINT:
        return None
    for (db_low, ber_low), (db_high, ber_high) in reversed(list(zip(points, points[1:]))):
        if ber_low >= BER_POINT > ber_high:
            if ber_high <= 0:
                return db_high
            slope = (math.log10(ber_high) - math.log10(ber_low)) / (db_high - db_low)
            return db_low + (math.log10(BER_POINT) - math.log10(ber_low)) / slope
    return points[0][0]


def loop_noise_gain(kp_reg, ki_reg):
    """Sum of the squared impulse response from detector noise (rad) to theta, carrier loop as specified."""
    proportional = kp_reg * 16 * 4096 * 2 * math.pi / 2**32
    integral = ki_reg * 4096 * 2 * math.pi / 2**32
    theta = nu = 0.0
    total = 0.0
    noise = 1.0
    for _ in range(200000):
        error = noise - theta
        noise = 0.0
        nu += integral * error
        theta += nu + proportional * error
        total += theta * theta
    return total


class Report:
    def __init__(self, make_target):
        self.make_target = make_target
        self.rows = []
        self.failures = 0

    def check(self, name, measured, target, passed):
        self.rows.append((name, measured, target, "PASS" if passed else "FAIL"))
        self.failures += not passed

    def note(self, text):
        self.rows.append((text, "", "", ""))

    def show(self):
        print(f"Results of make {self.make_target}")
        for name, measured, target, verdict in self.rows:
            if verdict:
                print(f"  {verdict}  {name}: {measured} (target {target})")
            else:
                print(f"        {name}")


def check_plan(records):
    """Every planned burst is present once, and every failed burst has its line."""
    planned = {}
    for kind, f in records:
        if kind == "plan":
            planned[(f["run"], f["mode"], f["rate"], f["ebn0"], f["payload"])] = f["bursts"]
    seen = {}
    failed = 0
    payload = {"ber": 2048, "acq": 16, "phase": 2048}
    for kind, f in records:
        if kind in ("ber", "acq", "phase", "short"):
            key = (kind, f.get("mode", "bpsk"), f["rate"], f["ebn0"], f.get("payload", payload.get(kind)))
            if key not in planned:
                raise SystemExit(f"burst outside the plan: {kind} {f}")
            seen.setdefault(key, set()).add(f["burst"])
            failed += f["class"] != "none"
    for key, bursts in planned.items():
        if seen.get(key, set()) != set(range(bursts)):
            raise SystemExit(f"{key}: {len(seen.get(key, ()))} of {bursts} planned bursts in the output")
    for kind, f in records:
        if kind in ("ber", "phase") and f["corrupt"] and not f["failed"]:
            raise SystemExit(f"record with status OK and {f['bit_errors']} bit errors left unclassified: {f}")
    lines = sum(1 for kind, _ in records if kind == "fail")
    if lines != failed:
        raise SystemExit(f"{failed} bursts marked failed but {lines} failure lines")
    if sum(len(v) for v in seen.values()) != sum(1 for kind, _ in records if kind in ("ber", "acq", "phase", "short")):
        raise SystemExit("a burst appears twice in the output")


def class_counts(rows):
    counts = collections.Counter(r["class"] for r in rows if r["class"] != "none")
    causes = collections.Counter(r["cause"] for r in rows if r["class"] == "pilot-loss")
    unknown = (set(counts) | set(causes)) - set(CLASSES) - {"none"}
    if unknown:
        raise SystemExit(f"unknown failure classes {sorted(unknown)}")
    text = []
    for name in CLASSES:
        if counts[name]:
            text.append(f"{name} {counts[name]}")
            if name == "pilot-loss":
                text[-1] += " after " + " ".join(f"{cause} {causes[cause]}" for cause in CLASSES + ("none",)
                                                 if causes[cause])
    return ", ".join(text) or "none"


def ber_section(records, quick, report):
    theory_db = ebn0_at(BER_POINT)
    near_low, near_high = near_region()
    report.note(f"theory: BER = Q(sqrt(2 Eb/N0)) reaches {BER_POINT:g} at Eb/N0 {theory_db:.2f} dB")
    for mode in MODES:
        for rate in RATES:
            bursts = [f for k, f in records if k == "ber" and f["mode"] == mode and f["rate"] == rate]
            name = f"BER {mode.upper()} {rate} Bd"
            if not bursts:
                report.check(name, "no measurement", "present", False)
                continue
            curve = []
            for ebn0 in sorted({f["ebn0"] for f in bursts}):
                rows = [f for f in bursts if f["ebn0"] == ebn0]
                bits = sum(r["bits"] for r in rows)
                ber = sum(r["errors"] for r in rows) / bits
                right_bits = sum(r["bits"] for r in rows if r["right"])
                right = sum(r["errors"] for r in rows if r["right"]) / right_bits if right_bits else float("nan")
                hard_bits = sum(r["bits"] for r in rows if r["hard_valid"])
                hard = sum(r["hard_errors"] for r in rows if r["hard_valid"]) / hard_bits if hard_bits else float("nan")
                failed = sum(r["failed"] for r in rows)
                curve.append((ebn0, ber, len(rows)))
                report.note(f"{name} Eb/N0 {ebn0:.2f} dB: BER {ber:.3e} over {bits} bits (theory "
                            f"{ber_theory(ebn0):.3e}), {len(rows)} bursts, {failed} failed ({class_counts(rows)}), "
                            f"bursts locked right {right:.3e}, hard decisions {hard:.3e}")

            limit = BER_LIMIT_DB[mode]
            measured = last_crossing([(db, ber) for db, ber, _ in curve])
            if measured is None:
                report.check(f"{name} loss at BER {BER_POINT:g}, last crossing",
                             f"BER {curve[-1][1]:.3e} at the last point {curve[-1][0]:.2f} dB", f"<= {limit} dB",
                             False)
            else:
                loss = measured - theory_db
                report.check(f"{name} loss at BER {BER_POINT:g}, last crossing",
                             f"{loss:.2f} dB (Eb/N0 {measured:.2f} dB)", f"<= {limit} dB", loss <= limit)

            above = [(db, ber) for db, ber, _ in curve if db > theory_db + limit]
            if not above:
                report.check(f"{name} above Eb/N0 {theory_db + limit:.2f} dB", "no point", f"< {BER_POINT:g}",
                             False)
            else:
                worst_db, worst = max(above, key=lambda point: point[1])
                misses = sum(1 for _, ber in above if ber >= BER_POINT)
                report.check(f"{name} above Eb/N0 {theory_db + limit:.2f} dB",
                             f"worst BER {worst:.3e} at {worst_db:.2f} dB, {misses} of {len(above)} points at or "
                             f"above {BER_POINT:g}", f"every point < {BER_POINT:g}", misses == 0)

            if not quick:
                near = [(db, n) for db, _, n in curve if near_low[mode] <= db <= near_high[mode]]
                fewest = min(n for _, n in near) if near else 0
                report.check(f"{name} bursts per point from {near_low[mode]:.2f} to {near_high[mode]:.2f} dB",
                             f"at least {fewest} at {len(near)} points", f">= {NEAR_BURSTS}",
                             bool(near) and fewest >= NEAR_BURSTS)

            others = [f for k, f in records if k == "phase" and f["mode"] == mode and f["rate"] == rate]
            corrupt = sum(r["corrupt"] for r in bursts + others)
            report.check(f"{name} records with status OK and more than {CORRUPT_FRACTION:.0%} of bits wrong",
                         f"{corrupt} of {len(bursts) + len(others)} bursts (BER and phase runs)", "0",
                         corrupt == 0)
            report.note(f"  {name} failed bursts over all points: {class_counts(bursts)}")


def acquisition_section(records, report):
    for rate in RATES:
        rows = [f for k, f in records if k == "acq" and f["rate"] == rate]
        ebn0 = {f["ebn0"] for f in rows}
        name = f"UW lock BPSK {rate} Bd at Eb/N0 6 dB, at the right place"
        if not rows or ebn0 != {6.0}:
            report.check(name, "no measurement", "present", False)
            continue
        right = sum(r["right"] for r in rows)
        locked = sum(r["locked"] for r in rows)
        within = sum(1 for r in rows if r["locked"] and abs(r["ts_error"]) < 1.0)
        detected = sum(r["detected"] for r in rows)
        fraction = right / len(rows)
        report.check(name, f"{fraction:.4f} ({right} of {len(rows)}; {locked} locked at all, {within} within one "
                     f"symbol, {len(rows) - detected} not detected)", f">= {ACQUISITION_TARGET}",
                     fraction >= ACQUISITION_TARGET)
        wrong_ok = sum(1 for r in rows if r["status"] == 0 and r["detected"] and r["class"] in WRONG_PAYLOAD)
        report.note(f"  failed: {class_counts(rows)}")
        report.check(f"acquisition BPSK {rate} Bd, records with status OK and a wrong payload (class "
                     f"{', '.join(WRONG_PAYLOAD)})", f"{wrong_ok} of {len(rows)} bursts", "0", wrong_ok == 0)
        amplitudes = [r["amplitude"] for r in rows]
        missed = [r["amplitude"] for r in rows if not r["right"]]
        mean = sum(amplitudes) / len(amplitudes)
        sd = math.sqrt(max(0.0, sum(a * a for a in amplitudes) / len(amplitudes) - mean * mean))
        report.note(f"  amplitude after G over nominal: mean {mean:.3f}, sd {sd:.3f}, mean over bursts not at the "
                    f"right place {sum(missed) / len(missed) if missed else 0.0:.3f}")


def frequency_section(records, report):
    report.note("bound: var(f) = 3 Rs^2 / (2 pi^2 N (N^2 - 1) Es/N0), N = 32 symbols")
    for rate in RATES:
        rows = [f for k, f in records if k == "acq" and f["rate"] == rate and f["estimate"]]
        name = f"frequency estimate BPSK {rate} Bd at Es/N0 6 dB, variance over bound"
        if not rows:
            report.check(name, "no measurement", "present", False)
            continue
        errors = [r["error"] for r in rows]
        mean = sum(errors) / len(errors)
        var = sum(e * e for e in errors) / len(errors) - mean * mean
        coarse_sq = sum(r["residual"] ** 2 for r in rows)
        gain = sum(r["correction"] * r["residual"] for r in rows) / coarse_sq if coarse_sq > 0 else 0.0
        left = [r["error"] - (gain - 1.0) * r["residual"] for r in rows]
        left_mean = sum(left) / len(left)
        left_var = sum(e * e for e in left) / len(left) - left_mean * left_mean
        outliers = sum(1 for e in errors if abs(e) > 50.0)
        esn0 = 10 ** (6.0 / 10)
        bound = 3 * rate**2 / (2 * math.pi**2 * FREQ_WINDOW * (FREQ_WINDOW**2 - 1) * esn0)
        ratio = var / bound
        report.check(name, f"{ratio:.2f} (var {var:.2f} Hz^2, bound {bound:.2f} Hz^2, {len(rows)} estimates)",
                     f"<= {FREQ_TARGET}", ratio <= FREQ_TARGET)
        report.note(f"  correction over coarse error (ideal 1): {gain:.4f}; variance left after that gain "
                    f"{left_var:.2f} Hz^2 = {left_var / bound:.2f} x bound; mean {mean:.2f} Hz; errors above 50 Hz "
                    f"{outliers}")


def phase_section(records, report):
    for mode in MODES:
        for rate in RATES:
            rows = [f for k, f in records if k == "phase" and f["mode"] == mode and f["rate"] == rate]
            name = f"tracking phase variance {mode.upper()} {rate} Bd over Bn T / (Es/N0)"
            used = [r for r in rows if r["samples"] > 0]
            samples = sum(r["samples"] for r in used)
            if not samples:
                report.check(name, f"no steady-state samples ({len(used)} bursts usable)", f"<= {PHASE_TARGET}",
                             False)
                continue
            mean = sum(r["sum"] for r in used) / samples
            var = sum(r["sumsq"] for r in used) / samples - mean * mean
            esn0_db = rows[0]["ebn0"] + 10 * math.log10(1 if mode == "bpsk" else 2)
            esn0 = 10 ** (esn0_db / 10)
            figure = TRACKING_BNT[rate] / esn0
            ratio = var / figure
            report.check(name, f"{ratio:.2f} (var {var:.3e} rad^2, figure {figure:.3e} rad^2 at Es/N0 "
                         f"{esn0_db:.2f} dB, {samples} steps of {len(used)} bursts)", f"<= {PHASE_TARGET}",
                         ratio <= PHASE_TARGET)
            kp, ki = TRACKING_GAINS[rate]
            gain = loop_noise_gain(kp, ki)
            report.note(f"  linear loop from the register gains: var = {gain:.4f} / (2 Es/N0) = "
                        f"{gain / (2 * esn0):.3e} rad^2, that is Bn T = {gain / 2:.4f} in Bn T / (Es/N0)")
            locked = [r["esn0_error"] for r in rows if r["locked"]]
            if locked:
                error_mean = sum(locked) / len(locked)
                sd = math.sqrt(max(0.0, sum(e * e for e in locked) / len(locked) - error_mean * error_mean))
                report.note(f"  Es/N0 field at {esn0_db:.2f} dB: mean error {error_mean:+.2f} dB, sd {sd:.2f} dB over "
                            f"{len(locked)} bursts")


def wrong_payload(record, mode):
    """Status OK with a payload that a wrong lock or a slip explains, or with more bits wrong than noise explains."""
    if record["status"] != 0 or not record["detected"]:
        return False
    if record["class"] in WRONG_PAYLOAD:
        return True
    if not record["corrupt"]:
        return False
    chance = stats.binom.sf(record["bit_errors"] - 1, record["bits"],
                            ber_theory(record["ebn0"] - BER_LIMIT_DB[mode]))
    return chance < NOISE_CHANCE


SHORT_CORRUPTION_DB = 6.0
SHORT_BURSTS_MIN = 2000


def short_section(records, report):
    report.note(f"counted: status OK with a wrong payload, that is class {', '.join(WRONG_PAYLOAD)}, or more than "
                f"{CORRUPT_FRACTION:.0%} of bits wrong at a chance below {NOISE_CHANCE:g} at theory plus the BER limit")
    for mode in MODES:
        for rate in RATES:
            for payload in sorted({f["payload"] for k, f in records if k == "short"}):
                rows = [f for k, f in records if k == "short" and f["mode"] == mode and f["rate"] == rate and
                        f["payload"] == payload]
                name = f"short payload {mode.upper()} {rate} Bd {payload} symbols, status OK with a wrong payload"
                if not rows:
                    report.check(name, "no measurement", "present", False)
                    continue
                for ebn0 in sorted({f["ebn0"] for f in rows}):
                    point = [f for f in rows if f["ebn0"] == ebn0]
                    ok = sum(1 for f in point if f["status"] == 0 and f["detected"])
                    wrong = sum(wrong_payload(f, mode) for f in point)
                    corrupt = sum(f["corrupt"] for f in point)
                    errors = sum(f["bit_errors"] for f in point if f["status"] == 0 and f["detected"])
                    bits = sum(f["bits"] for f in point if f["status"] == 0 and f["detected"])
                    report.note(f"  {mode.upper()} {rate} Bd {payload} symbols Eb/N0 {ebn0:.2f} dB: {len(point)} "
                                f"bursts, {ok} OK, {wrong} OK with a wrong payload, {corrupt} OK with more than "
                                f"{CORRUPT_FRACTION:.0%} of bits wrong, BER of OK records "
                                f"{errors / bits if bits else float('nan'):.3e} (theory {ber_theory(ebn0):.3e}), "
                                f"failed {class_counts(point)}")
            # Data corruption from 6 dB up; below, the rate is the block's stated limit
            rows = [f for k, f in records if k == "short" and f["mode"] == mode and f["rate"] == rate]
            for ebn0 in sorted({f["ebn0"] for f in rows}):
                point = [f for f in rows if f["ebn0"] == ebn0]
                wrong = sum(wrong_payload(f, mode) for f in point)
                name = (f"short payloads {mode.upper()} {rate} Bd Eb/N0 {ebn0:.2f} dB, status OK with a wrong "
                        f"payload")
                if ebn0 >= SHORT_CORRUPTION_DB:
                    report.check(name, f"{wrong} of {len(point)} bursts", f"0 of at least {SHORT_BURSTS_MIN}",
                                 wrong == 0 and len(point) >= SHORT_BURSTS_MIN)
                else:
                    report.note(f"  {name}: {wrong} of {len(point)} bursts ({wrong / len(point):.2e}), "
                                f"the stated rate below {SHORT_CORRUPTION_DB:g} dB")


def failure_section(records, report):
    failures = sorted((f for k, f in records if k == "fail"),
                      key=lambda f: (f["run"], MODES.index(f["mode"]), -f["rate"], f["ebn0"], f["id"]))
    report.note(f"failed bursts: {len(failures)}")
    for f in failures:
        cause = "" if f["cause"] == "none" else f" after {f['cause']}"
        report.note(f"  {f['run']} {f['mode'].upper()} {f['rate']} Bd Eb/N0 {f['ebn0']:.2f} dB {f['id']}: "
                    f"{f['class']}{cause}: {f['evidence']}")


def main():
    parser = argparse.ArgumentParser(description="Compare the model's curves with theory and the targets.")
    parser.add_argument("results", help="merged output of run_curves.py")
    parser.add_argument("--make-target", required=True)
    args = parser.parse_args()

    records = parse(args.results)
    runs = [f["kind"] for k, f in records if k == "run"]
    if len(runs) != 2 or runs[0] not in ("quick", "full", "short") or runs[1] != "end" or records[-1][0] != "run":
        raise SystemExit(f"{args.results}: incomplete run {runs}")
    quick = runs[0] == "quick"
    check_plan(records)

    report = Report(args.make_target)
    if runs[0] == "short":
        short_section(records, report)
    else:
        ber_section(records, quick, report)
        acquisition_section(records, report)
        frequency_section(records, report)
        phase_section(records, report)
    failure_section(records, report)
    report.show()
    checks = sum(1 for row in report.rows if row[3])
    print(f"{report.failures} of {checks} targets missed")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
