#!/usr/bin/env python3
import re
import sys
from pathlib import Path

import numpy as np
import scipy
from scipy.signal import lfilter, lfilter_zi

TAPS = [6, 17, 49, 100, 152, 188, 188, 152, 100, 49, 17, 6]
FRAC_BITS = 10
STREAMS = {"0": "DIMM 0", "1": "DIMM 1", "2": "power"}
TOLERANCE = 1  # LSB


def table_taps(package):
    text = Path(package).read_text()
    frac = int(re.search(r"FIR_FRAC_W\s*=\s*(\d+)", text).group(1))
    match = re.search(r"FIR_COEF\[FIR_DISTINCT\]\s*=\s*'\{([^}]*)\}", text)
    half = [int(value) for value in match.group(1).split(",")]
    return half + half[::-1], frac


def round_half_even(total, frac_bits):
    whole = total >> frac_bits
    fraction = total - (whole << frac_bits)
    half = 1 << (frac_bits - 1)
    if fraction > half or (fraction == half and whole & 1):
        whole += 1
    return whole


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: fir_check.py LOG COEF_PACKAGE")
    log, package = sys.argv[1:]

    # The coefficient table must be the one in the specification
    taps, frac = table_taps(package)
    if taps != TAPS or frac != FRAC_BITS or sum(TAPS) != 1 << FRAC_BITS:
        sys.exit(f"FAIL: coefficient table {taps} / 2^{frac} is not the specified one")

    # A "seed" line is an input that restarts its stream
    inputs = {key: [] for key in STREAMS}
    restarts = {key: [] for key in STREAMS}
    outputs = {key: [] for key in STREAMS}
    for number, line in enumerate(Path(log).read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 3 or fields[0] not in ("in", "seed", "out") or fields[1] not in STREAMS:
            sys.exit(f"FAIL: {log}:{number}: unexpected line '{line}'")
        if fields[0] == "out":
            outputs[fields[1]].append(int(fields[2]))
        else:
            if fields[0] == "seed":
                restarts[fields[1]].append(len(inputs[fields[1]]))
            inputs[fields[1]].append(int(fields[2]))

    failed = False
    for key, name in STREAMS.items():
        samples = np.array(inputs[key], dtype=np.float64)
        seen = outputs[key]
        if len(samples) == 0 or len(seen) != len(samples):
            print(f"FAIL: {name}: {len(samples)} inputs, {len(seen)} outputs")
            failed = True
            continue
        if restarts[key][:1] != [0]:
            print(f"FAIL: {name}: the first input after reset is not logged as a restart")
            failed = True
            continue

        # Each restart begins a run from the state of a constant input equal to its first sample.
        # Sums stay far below 2^53, so the float results are exact integers.
        b = np.array(TAPS, dtype=np.float64)
        unit_state = lfilter_zi(b, [1.0])
        totals = []
        bounds = restarts[key] + [len(samples)]
        for start, stop in zip(bounds[:-1], bounds[1:]):
            run = samples[start:stop]
            run_totals, _ = lfilter(b, [1.0], run, zi=unit_state * run[0])
            totals.extend(run_totals)
        expected = [round_half_even(int(round(total)), FRAC_BITS) for total in totals]
        half = 1 << (FRAC_BITS - 1)
        ties = sum(1 for total in totals if int(round(total)) % (1 << FRAC_BITS) == half)
        errors = [abs(a - b) for a, b in zip(expected, seen)]
        worst = max(errors)
        exact = errors.count(0)
        print(f"{name}: {len(seen)} outputs, {len(restarts[key])} restarts, {exact} exact, "
              f"worst {worst} LSB, {ties} ties, range {min(seen)} to {max(seen)}")
        if worst > TOLERANCE:
            index = errors.index(worst)
            print(f"FAIL: {name}: output {index} is {seen[index]}, SciPy gives {expected[index]}")
            failed = True

    print(f"scipy {scipy.__version__}")
    if failed:
        sys.exit(1)
    print("fir_check PASS")


if __name__ == "__main__":
    main()
