#!/usr/bin/env python3
import sys

import numpy as np

FULL = 0xFFFF
SRC_TELEM, SRC_EST, SRC_NONE = 0, 1, 2
STEP_CYCLES = 6  # a step is in progress in cycles s+1 to s+6
SUM_MAX = (1 << 36) - 1
MEAN_READY = 5  # MP and V are loaded at the end of cycle m+5


def load(path):
    data = np.genfromtxt(path, delimiter=",", names=True, dtype=np.int64)
    if data.size == 0:
        raise ValueError("empty log")
    return data


class PeriodMean:
    """Telemetry power summed over each estimation period and scaled by EST_RECIP."""

    def __init__(self):
        self.total = 0  # S
        self.whole = False  # W
        self.valid = False  # V
        self.mean = 0  # MP
        self.pending = None  # (end cycle, converted mean) of a whole period
        self.quiet = True  # no switch since that period end
        self.means = 0

    def clock(self, t, row):
        """Advances from cycle t to t+1 on the inputs of cycle t."""
        raw = int(row["pwr_raw"])
        end = bool(row["period_end"])
        switch = bool(row["src_switch"])

        if self.pending is not None:
            m, value = self.pending
            if t > m and switch:
                self.quiet = False
            if t == m + MEAN_READY:
                self.mean = value
                self.pending = None
                if self.quiet and not switch and not end:
                    self.valid = True
                    self.means += 1
        if switch or end:
            self.valid = False

        if end:
            if self.whole and not switch:
                total = min(SUM_MAX, self.total + raw)
                recip = int(row["est_recip"])
                self.pending = (t, min(FULL, (total * recip) >> 32))
                self.quiet = True
            self.total = 0
            self.whole = True
        else:
            self.total = min(SUM_MAX, self.total + raw)
            if switch:
                self.whole = False


class Step:
    def __init__(self, start, src, measured, setpoint):
        self.start = start
        self.src = src
        self.measured = measured
        self.setpoint = setpoint  # SP1
        self.error = float(setpoint - measured)
        self.prop = 0.0
        self.integ = 0.0


def run(log):
    # All values in fraction LSB; 2^-12 steps stay exact in double precision
    applied = float(FULL)
    output = float(FULL)
    prop_last = 0.0
    setpoint = 20000.0
    pending = False
    step = None
    mean = PeriodMean()
    expected_updates = {}
    none_updates = set()
    frac_model = np.zeros(log.size)

    for i, row in enumerate(log):
        t = int(row["cycle"])
        mode = int(row["mode"])
        src = int(row["src"])
        frac_model[i] = applied

        # TRIGGER
        if mode:
            if row["src_switch"]:
                pending = False
                step = start_step(t, row, setpoint, mean)
            elif row["est_valid"] or pending:
                if step is None or t > step.start + STEP_CYCLES:
                    pending = False
                    step = start_step(t, row, setpoint, mean)
                else:
                    pending = True
        else:
            step = None
            pending = False

        # STEP PIPELINE
        new_output = None
        if step is not None:
            age = t - step.start
            sign = 1.0 if step.error >= 0 else -1.0
            if step.src != SRC_NONE:
                if age == 2:
                    step.kp = float(row["kp"])
                if age == 3:
                    step.ki = float(row["ki"])
                if age == 4:
                    step.prop = sign * step.kp * abs(step.error) / 4096.0
                if age == 5:
                    step.integ = applied - prop_last + sign * step.ki * abs(step.error) / 4096.0
                if age == 6:
                    lo, hi = float(row["frac_min"]), float(row["frac_max"])
                    new_output = min(hi, max(lo, step.integ + step.prop))
                    prop_last = step.prop
                    setpoint = float(step.setpoint)
                    expected_updates[step.start + 8] = step
            elif age == 6:
                setpoint = float(step.setpoint)
                none_updates.add(step.start + 8)
            if age >= 6:
                step = None

        # REQUEST AND APPLIED FRACTION
        if not mode:
            request = float(FULL)
        elif src == SRC_NONE:
            request = float(row["safe_frac"])
        else:
            request = output
        if request <= applied:
            next_applied = request
        elif row["bucket_end"]:
            next_applied = min(request, applied + float(row["rate_step"]) * 128.0)
        else:
            next_applied = applied

        # OUTPUT REGISTER: a finished step, or tracking of the applied fraction
        if not mode or src == SRC_NONE:
            output = next_applied
            prop_last = 0.0
            if not mode:
                setpoint = float(row["limit"])
        elif new_output is not None:
            output = new_output
        applied = next_applied
        mean.clock(t, row)

    return frac_model, expected_updates, none_updates, mean


def start_step(t, row, setpoint, mean):
    src = int(row["src"])
    use_mean = src == SRC_TELEM and mean.valid and not row["src_switch"]
    measured = mean.mean if use_mean else int(row["est_mw"])
    limit, rise = float(row["limit"]), float(row["sp_step"])
    if setpoint < limit:
        sp1 = min(limit, setpoint + rise)
    elif setpoint > limit:
        sp1 = max(limit, setpoint - rise)
    else:
        sp1 = setpoint
    step = Step(t, src, measured, sp1)
    step.on_mean = use_mean
    return step


def main():
    if len(sys.argv) != 2:
        print("usage: loopchk.py LOG")
        return 2
    path = sys.argv[1]
    try:
        log = load(path)
    except (OSError, ValueError) as exc:
        print(f"FAIL loopchk: cannot read {path}: {exc}")
        return 1

    frac_model, expected, none_steps, mean = run(log)
    cycles = log["cycle"]
    frac = log["frac"].astype(float)
    seen = set(int(c) for c in cycles[log["update"] == 1])
    index = {int(c): i for i, c in enumerate(cycles)}
    errors = 0

    # every update within one LSB below the model
    worst = 0.0
    for c in sorted(expected):
        if c not in index:
            continue
        i = index[c]
        step = expected[c]
        diff = frac_model[i] - frac[i]
        worst = max(worst, abs(diff))
        ok = frac_model[i] - 1.0 < frac[i] <= frac_model[i]
        if not ok:
            errors += 1
            if errors <= 10:
                print(f"ERROR update cycle={c} step={step.start} src={step.src} M={step.measured} "
                      f"SP1={step.setpoint} model_A={frac_model[i]:.4f} frac={int(frac[i])}")
    missing = sorted(c for c in expected if c in index and c not in seen)
    extra = sorted(c for c in seen if c not in expected and c not in none_steps)
    for c in missing[:5]:
        print(f"ERROR no update pulse in cycle {c}")
    for c in extra[:5]:
        print(f"ERROR update pulse in cycle {c} with no step")
    errors += len(missing) + len(extra)

    # the applied fraction in every cycle
    off = np.flatnonzero(~((frac_model - 1.0 < frac) & (frac <= frac_model)))
    for i in off[:5]:
        print(f"ERROR cycle={int(cycles[i])} model_A={frac_model[i]:.4f} frac={int(frac[i])}")
    errors += off.size

    checked = sum(1 for c in expected if c in index)
    on_mean = sum(1 for c in expected if c in index and expected[c].on_mean)
    print(f"MEASURED loopchk updates={checked} on_period_mean={on_mean} period_means={mean.means} "
          f"safe_steps={len(none_steps)} worst_update_diff_lsb={worst:.4f} cycles={cycles.size} cycles_off={off.size}")
    if checked < 40:
        print(f"ERROR only {checked} updates were checked")
        errors += 1
    if on_mean < 20:
        print(f"ERROR only {on_mean} updates stepped on a period mean")
        errors += 1
    print(("PASS" if errors == 0 else "FAIL") + f" loopchk {path} errors={errors}")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
