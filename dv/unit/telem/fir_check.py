#!/usr/bin/env python3
import re
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import scipy
from scipy.signal import lfilter, lfilter_zi

TAPS = [6, 17, 49, 100, 152, 188, 188, 152, 100, 49, 17, 6]
FRAC_BITS = 10
STREAMS = {"0": "DIMM 0", "1": "DIMM 1", "2": "power"}
SIGNED = {"0": True, "1": True, "2": False}
SHOWN_MISMATCHES = 5


def table_taps(package):
    text = Path(package).read_text()
    frac = int(re.search(r"FIR_FRAC_W\s*=\s*(\d+)", text).group(1))
    match = re.search(r"FIR_COEF\[FIR_DISTINCT\]\s*=\s*'\{([^}]*)\}", text)
    half = [int(value) for value in match.group(1).split(",")]
    return half + half[::-1], frac


def read_log(log):
    inputs = {key: [] for key in STREAMS}
    restarts = {key: [] for key in STREAMS}
    outputs = {key: [] for key in STREAMS}
    for number, line in enumerate(Path(log).read_text().splitlines(), 1):
        fields = line.split()
        if (len(fields) != 3 or fields[0] not in ("in", "seed", "out") or fields[1] not in STREAMS
                or not re.fullmatch(r"-?\d+", fields[2])):
            sys.exit(f"FAIL: {log}:{number}: unexpected line '{line}'")
        if fields[0] == "out":
            outputs[fields[1]].append(int(fields[2]))
        else:
            # A "seed" line is an input that restarts its stream
            if fields[0] == "seed":
                restarts[fields[1]].append(len(inputs[fields[1]]))
            inputs[fields[1]].append(int(fields[2]))
    return inputs, restarts, outputs


def runs(samples, restarts):
    bounds = restarts + [len(samples)]
    return [samples[start:stop] for start, stop in zip(bounds[:-1], bounds[1:])]


# Each restart begins a run from the state of a constant input equal to its first sample
def scipy_totals(samples, restarts):
    taps = np.array(TAPS, dtype=np.float64)
    unit_state = lfilter_zi(taps, [1.0])
    totals = []
    for run in runs(samples, restarts):
        run = np.array(run, dtype=np.float64)
        run_totals, _ = lfilter(taps, [1.0], run, zi=unit_state * run[0])
        totals.extend(float(total) for total in run_totals)
    return totals


def integer_totals(samples, restarts):
    totals = []
    for run in runs(samples, restarts):
        history = [run[0]] * (len(TAPS) - 1) + run
        for n in range(len(run)):
            window = history[n:n + len(TAPS)]
            totals.append(sum(tap * value for tap, value in zip(TAPS, reversed(window))))
    return totals


def check_stream(key, name, inputs, restarts, seen):
    if len(inputs) == 0 or len(seen) != len(inputs):
        print(f"FAIL: {name}: {len(inputs)} inputs, {len(seen)} outputs")
        return False
    if restarts[:1] != [0]:
        print(f"FAIL: {name}: the first input after reset is not logged as a restart")
        return False

    # The SciPy sums are taken only where they are exact integers equal to an integer convolution
    reference = scipy_totals(inputs, restarts)
    totals = integer_totals(inputs, restarts)
    for index, (scipy_total, total) in enumerate(zip(reference, totals)):
        if not scipy_total.is_integer() or int(scipy_total) != total:
            print(f"FAIL: {name}: SciPy sum {scipy_total!r} at output {index} is not the exact "
                  f"sum {total}")
            return False

    # Python rounds a Fraction half to even, with no float in between
    scale = 1 << FRAC_BITS
    expected = [round(Fraction(total, scale)) for total in totals]
    errors = [abs(value - want) for value, want in zip(seen, expected)]
    mismatches = [index for index, error in enumerate(errors) if error != 0]

    # Ties whose lower neighbour is even round down, the others up
    tie_totals = [total for total in totals if total % scale == scale // 2]
    ties_down = sum(1 for total in tie_totals if (total // scale) % 2 == 0)
    ties_up = len(tie_totals) - ties_down
    ties_negative = sum(1 for total in tie_totals if total < 0)
    print(f"{name}: {len(seen)} outputs, {len(restarts)} restarts, "
          f"{len(seen) - len(mismatches)} exact, worst {max(errors)} LSB, {len(tie_totals)} ties "
          f"({ties_down} rounded down, {ties_up} up, {ties_negative} below zero), "
          f"range {min(seen)} to {max(seen)}")

    passed = True
    for index in mismatches[:SHOWN_MISMATCHES]:
        print(f"FAIL: {name}: output {index} is {seen[index]}, sum {totals[index]} / {scale} "
              f"rounds to {expected[index]}")
        passed = False
    if len(mismatches) > SHOWN_MISMATCHES:
        print(f"FAIL: {name}: {len(mismatches)} outputs differ in all")

    # Without ties of both parities the stimulus cannot tell half to even from half up or down
    if ties_down == 0 or ties_up == 0:
        print(f"FAIL: {name}: the stimulus needs ties that round down and ties that round up")
        passed = False
    if SIGNED[key] and (ties_negative == 0 or ties_negative == len(tie_totals)):
        print(f"FAIL: {name}: the stimulus needs ties below and above zero")
        passed = False
    return passed


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: fir_check.py LOG COEF_PACKAGE")
    log, package = sys.argv[1:]

    # The coefficient table must be the one in the specification
    taps, frac = table_taps(package)
    if taps != TAPS or frac != FRAC_BITS or sum(TAPS) != 1 << FRAC_BITS:
        sys.exit(f"FAIL: coefficient table {taps} / 2^{frac} is not the specified one")

    inputs, restarts, outputs = read_log(log)
    passed = True
    for key, name in STREAMS.items():
        passed &= check_stream(key, name, inputs[key], restarts[key], outputs[key])

    print(f"scipy {scipy.__version__}")
    if not passed:
        sys.exit(1)
    print("fir_check PASS")


if __name__ == "__main__":
    main()
