#!/usr/bin/env python3
import argparse
import math
import sys

from scipy import optimize, stats

BER_POINT = 1e-3
BER_LIMIT_DB = {"bpsk": 1.0, "qpsk": 1.0, "oqpsk": 1.5}
QUICK_BER_CEILING = 1.6e-3  # BER allowed at the limit point in the short run, for its fewer bits
ACQUISITION_TARGET = 0.99
FREQ_TARGET = 2.0
PHASE_TARGET = 1.5
FREQ_WINDOW = 32
TRACKING_BNT = {4800: 0.01, 2400: 0.02}
TRACKING_GAINS = {4800: (274, 59), 2400: (542, 231)}  # Kp and Ki reset values
MODES = ("bpsk", "qpsk", "oqpsk")
RATES = (4800, 2400)
FIELDS = {
    "run": {"kind"},
    "ber": {"mode", "rate", "ebn0", "bursts", "bits", "errors", "locked_bits", "locked_errors", "hard_bits",
            "hard_errors", "undetected", "missed", "lost", "slips"},
    "acq": {"rate", "ebn0", "bursts", "undetected", "locked", "correct", "amplitude_mean", "amplitude_sd",
            "amplitude_missed"},
    "freq": {"rate", "esn0", "estimates", "mean", "var", "gain", "var_after_gain", "outliers"},
    "phase": {"mode", "rate", "esn0", "bursts", "used", "samples", "var"},
    "esn0": {"mode", "rate", "esn0", "bursts", "mean_error", "sd_error"},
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
            fields = {}
            if kind == "run" and words[1:] == ["end"]:
                records.append((kind, {"kind": "end"}))
                continue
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


def crossing(points):
    """Eb/N0 where the measured BER falls through BER_POINT, log-linear between points."""
    points = sorted(points)
    for (db_low, ber_low), (db_high, ber_high) in zip(points, points[1:]):
        if ber_low >= BER_POINT > ber_high:
            if ber_high <= 0:
                return db_high
            slope = (math.log10(ber_high) - math.log10(ber_low)) / (db_high - db_low)
            return db_low + (math.log10(BER_POINT) - math.log10(ber_low)) / slope
    if points and points[0][1] < BER_POINT:
        return points[0][0]
    return None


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


def ber_section(records, quick, report):
    theory_db = ebn0_at(BER_POINT)
    report.note(f"theory: BER = Q(sqrt(2 Eb/N0)) reaches {BER_POINT:g} at Eb/N0 {theory_db:.2f} dB")
    for mode in MODES:
        for rate in RATES:
            rows = [f for k, f in records if k == "ber" and f["mode"] == mode and f["rate"] == rate]
            name = f"BER {mode.upper()} {rate} Bd"
            if not rows:
                report.check(name, "no measurement", "present", False)
                continue
            for row in rows:
                ber = row["errors"] / row["bits"]
                locked = row["locked_errors"] / row["locked_bits"] if row["locked_bits"] else float("nan")
                hard = row["hard_errors"] / row["hard_bits"] if row["hard_bits"] else float("nan")
                report.note(f"{name} Eb/N0 {row['ebn0']:.2f} dB: BER {ber:.3e} over {row['bits']} bits "
                            f"(theory {ber_theory(row['ebn0']):.3e}), locked bursts {locked:.3e}, "
                            f"hard decisions {hard:.3e}, undetected {row['undetected']}, missed {row['missed']}, "
                            f"lost {row['lost']} "
                            f"of {row['bursts']}, slips {row['slips']}")
            limit = BER_LIMIT_DB[mode]
            if quick:
                row = rows[0]
                ber = row["errors"] / row["bits"]
                report.check(f"{name} at Eb/N0 {row['ebn0']:.2f} dB (theory + {limit} dB)", f"BER {ber:.3e}",
                             f"<= {QUICK_BER_CEILING:g}", ber <= QUICK_BER_CEILING)
            else:
                measured = crossing([(r["ebn0"], r["errors"] / r["bits"]) for r in rows])
                if measured is None:
                    report.check(f"{name} loss at BER {BER_POINT:g}",
                                 f"not reached by {max(r['ebn0'] for r in rows):.1f} dB", f"<= {limit} dB", False)
                else:
                    loss = measured - theory_db
                    report.check(f"{name} loss at BER {BER_POINT:g}",
                                 f"{loss:.2f} dB (Eb/N0 {measured:.2f} dB)", f"<= {limit} dB", loss <= limit)


def acquisition_section(records, report):
    for rate in RATES:
        rows = [f for k, f in records if k == "acq" and f["rate"] == rate]
        name = f"UW lock BPSK {rate} Bd at Eb/N0 6 dB"
        if len(rows) != 1:
            report.check(name, "no measurement", "present", False)
            continue
        row = rows[0]
        fraction = row["correct"] / row["bursts"]
        report.check(name, f"{fraction:.4f} ({row['correct']} of {row['bursts']}, {row['locked']} locked at all, "
                     f"{row['undetected']} not detected)",
                     f">= {ACQUISITION_TARGET}", fraction >= ACQUISITION_TARGET)
        report.note(f"  amplitude after G over nominal: mean {row['amplitude_mean']:.3f}, sd "
                    f"{row['amplitude_sd']:.3f}, mean over missed bursts {row['amplitude_missed']:.3f}")


def frequency_section(records, report):
    report.note("bound: var(f) = 3 Rs^2 / (2 pi^2 N (N^2 - 1) Es/N0), N = 32 symbols")
    for rate in RATES:
        rows = [f for k, f in records if k == "freq" and f["rate"] == rate]
        name = f"frequency estimate BPSK {rate} Bd at Es/N0 6 dB, variance over bound"
        if len(rows) != 1 or rows[0]["estimates"] == 0:
            report.check(name, "no measurement", "present", False)
            continue
        row = rows[0]
        esn0 = 10 ** (row["esn0"] / 10)
        bound = 3 * rate**2 / (2 * math.pi**2 * FREQ_WINDOW * (FREQ_WINDOW**2 - 1) * esn0)
        ratio = row["var"] / bound
        report.check(name, f"{ratio:.2f} (var {row['var']:.2f} Hz^2, bound {bound:.2f} Hz^2, "
                     f"{row['estimates']} estimates)", f"<= {FREQ_TARGET}", ratio <= FREQ_TARGET)
        report.note(f"  correction over coarse error (ideal 1): {row['gain']:.4f}; variance left after that gain "
                    f"{row['var_after_gain']:.2f} Hz^2 = {row['var_after_gain'] / bound:.2f} x bound; "
                    f"mean {row['mean']:.2f} Hz; errors above 50 Hz {row['outliers']}")


def phase_section(records, report):
    for mode in MODES:
        for rate in RATES:
            rows = [f for k, f in records if k == "phase" and f["mode"] == mode and f["rate"] == rate]
            name = f"tracking phase variance {mode.upper()} {rate} Bd over Bn T / (Es/N0)"
            if len(rows) != 1 or rows[0]["samples"] == 0:
                used = rows[0]["used"] if rows else 0
                report.check(name, f"no steady-state samples ({used} bursts usable)", f"<= {PHASE_TARGET}", False)
                continue
            row = rows[0]
            esn0 = 10 ** (row["esn0"] / 10)
            figure = TRACKING_BNT[rate] / esn0
            ratio = row["var"] / figure
            report.check(name, f"{ratio:.2f} (var {row['var']:.3e} rad^2, figure {figure:.3e} rad^2 at Es/N0 "
                         f"{row['esn0']:.2f} dB, {row['samples']} steps of {row['used']} bursts)",
                         f"<= {PHASE_TARGET}", ratio <= PHASE_TARGET)
            kp, ki = TRACKING_GAINS[rate]
            gain = loop_noise_gain(kp, ki)
            report.note(f"  linear loop from the register gains: var = {gain:.4f} / (2 Es/N0) = "
                        f"{gain / (2 * esn0):.3e} rad^2, that is Bn T = {gain / 2:.4f} in Bn T / (Es/N0)")
    for kind, row in records:
        if kind == "esn0":
            report.note(f"Es/N0 field at {row['esn0']:.2f} dB, {row['mode'].upper()} {row['rate']} Bd: mean error "
                        f"{row['mean_error']:+.2f} dB, sd {row['sd_error']:.2f} dB over {row['bursts']} bursts")


def main():
    parser = argparse.ArgumentParser(description="Compare the model's curves with theory and the targets.")
    parser.add_argument("results", help="output of cbd_curves quick or full")
    parser.add_argument("--make-target", required=True)
    args = parser.parse_args()

    records = parse(args.results)
    runs = [f["kind"] for k, f in records if k == "run"]
    if len(runs) != 2 or runs[0] not in ("quick", "full") or runs[1] != "end":
        raise SystemExit(f"{args.results}: incomplete run {runs}")
    quick = runs[0] == "quick"

    report = Report(args.make_target)
    ber_section(records, quick, report)
    acquisition_section(records, report)
    frequency_section(records, report)
    phase_section(records, report)
    report.show()
    checks = sum(1 for row in report.rows if row[3])
    print(f"{report.failures} of {checks} targets missed")
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
