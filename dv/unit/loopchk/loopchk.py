#!/usr/bin/env python3
import argparse
import math
import sys

import numpy as np

FULL_MW = 65535.0  # 0xFFFF000 in units of 2^-12 mW
SRC_TELEM, SRC_EST, SRC_NONE = 0, 1, 2
MODE_BUDGET, MODE_BWCAP, MODE_PWRCAP, MODE_THERMAL = 0, 1, 2, 3
STEP_CYCLES = 6  # a step is in progress in cycles s+1 to s+6
SUM_MAX = (1 << 36) - 1
COUNT_MAX = (1 << 24) - 1
REFILL_MAX = (1 << 22) - 1
REFILL_FULL = 3276750  # refill of A = 0xFFFF000
MEAN_READY = 5  # MP and V are loaded at the end of cycle m+5
RATE_CEILING = 512
THERM_STEPS = 4

# Model variants that must make the check fail
VARIANTS = {
    "freeze_lone": "freeze when WC is at most 1 instead of 0",
    "freeze_none": "no freeze",
    "freeze_both": "freeze drops a falling integral term as well",
    "freeze_running": "freeze on the counts of the running period",
    "integrate_again": "a switch step adds the integral term on a period already stepped on",
    "conversion_eager": "refill conversion issued over the controller's passes",
    "conversion_round": "refill rounded to nearest instead of floor",
    "conversion_scale": "refill of A * 25 / 2^12 instead of 2^11",
    "peak_unclamped": "in-force peak not limited to the full-scale refill",
    "ramp_half": "ramp step of BUDGET_STEP << 11",
    "ramp_every": "ramp in every cycle, not only at bucket_end",
    "limit_clamp_early": "emergency clamp on the limits in the cycle of the level",
    "entry_keeps_setpoint": "the entry cycle does not track PWR_LIMIT, a step in it ramps from the old one",
    "rejoin_writes_sp1": "a step that starts while the setpoint tracks a rejoin writes its SP1",
    "offset_none": "no estimator offset, a step on the estimate takes est_mw as it is",
}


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

    def passes(self, t):
        """The two multiplier passes of a whole period go in m+1 and m+2."""
        return self.pending is not None and 1 <= t - self.pending[0] <= 2

    def clock(self, t, raw, end, switch, recip):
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
                self.pending = (t, min(0xFFFF, (total * recip) >> 32))
                self.quiet = True
            self.total = 0
            self.whole = True
        else:
            self.total = min(SUM_MAX, self.total + raw)
            if switch:
                self.whole = False


class Step:
    def __init__(self, start, src, measured, setpoint, freeze, on_mean, fresh, rejoin, bound):
        self.start = start
        self.rejoin = rejoin  # started while the setpoint tracked a rejoin
        self.bound = bound  # WC != 0, the pool's K
        self.fresh = fresh  # first step on a source since the estimator's pulse
        self.src = src
        self.measured = measured
        self.setpoint = setpoint  # SP1
        self.error = float(setpoint - measured)
        self.freeze = freeze
        self.on_mean = on_mean
        self.kp = self.ki = 0.0
        self.prop = 0.0
        self.integral_term = 0.0
        self.integ = 0.0
        self.dropped_rise = False


def clip(x, lo, hi):
    return lo if x < lo else hi if x > hi else x


class Model:
    """Double-precision model of the controller and the applied budget, in mW."""

    def __init__(self, variant):
        self.variant = variant
        self.applied = FULL_MW  # A
        self.output = FULL_MW  # U
        self.prop_last = 0.0  # P'
        self.setpoint = 20000.0  # SP
        self.offset = 0  # O, MP - est_mw of the last step on the mean
        self.rejoin_last = 0
        self.limit_last = 20000  # PWR_LIMIT of the previous cycle
        self.meas = (0, 0, 0)  # the pool's M, V and K
        self.src_last = SRC_NONE
        self.fallback_ends = None  # period ends since the source left SRC_TELEM
        self.converted = FULL_MW  # AC
        self.refill = self.conversion(FULL_MW)
        self.refill_due = {}
        self.in_force = 0
        self.safe = 0
        self.mode2_last = 0
        self.credit_sum = 0  # CH
        self.credit_count = 0  # WC
        self.pending = False
        self.fresh = True  # an estimator pulse that no step on a source has taken
        self.step = None
        self.mean = PeriodMean()
        self.expected_updates = {}
        self.stats = dict(entries=0, entries_on_estimate=0, entries_on_applied=0, entries_clipped=0,
                          frozen_rises=0, frozen_falls=0, unfrozen_rises=0, lone_counts=0,
                          repeat_steps=0, repeat_terms=0, handed_on=0,
                          conversions=0, deferred=0, clipped_low=0, clipped_high=0, inverted_limits=0,
                          dropped_by_switch=0, dropped_by_exit=0, ramp_cycles=0, force_after_exit=0,
                          force_left_at_full_scale=0, limit_entries=0, entry_steps=0,
                          entry_limit_steps=0, rejoin_steps=0, rejoin_late_steps=0, rejoin_moved=0,
                          offset_steps=0, offset_clips=0, quick_returns=0)

    def conversion(self, applied):
        units = applied * 4096.0  # exact, a 28-bit integer
        if self.variant == "conversion_round":
            return min(REFILL_MAX, math.floor(units * 25.0 / 2048.0 + 0.5))
        if self.variant == "conversion_scale":
            return min(REFILL_MAX, math.floor(units * 25.0 / 4096.0))
        return min(REFILL_MAX, math.floor(units * 25.0 / 2048.0))

    def frozen(self):
        if self.variant == "freeze_none":
            return False
        if self.variant == "freeze_running":
            return self.credit_sum == 0
        if self.variant == "freeze_lone":
            return self.credit_count <= 1
        return self.credit_count == 0

    def start_step(self, t, c, i, dropping, entry, tracking):
        src = c["src"][i]
        handed = dropping and self.step.fresh
        fresh = bool(c["est_valid"][i]) or self.fresh or handed
        if handed and not (c["est_valid"][i] or self.fresh):
            self.stats["handed_on"] += 1
        if not fresh and src != SRC_NONE:
            self.stats["repeat_steps"] += 1
        self.fresh = src == SRC_NONE and fresh
        switch = c["src_switch"][i]
        est = c["est_mw"][i]
        use_mean = src == SRC_TELEM and self.mean.valid and not switch
        # M is the mean, or the estimate with the offset of the last step on the mean
        if use_mean:
            measured = self.mean.mean
            self.offset = self.mean.mean - est
        elif self.variant == "offset_none":
            measured = est
        else:
            measured = clip(est + self.offset, 0, 65535)
            if self.offset != 0:
                self.stats["offset_steps"] += 1
            if measured != est + self.offset:
                self.stats["offset_clips"] += 1
        # SP of the cycle: the limit while tracking a rejoin, PWR_LIMIT in an entry cycle
        limit, rise = float(c["pool_limit"][i]), float(c["sp_step"][i])
        if tracking:
            setpoint = limit
            self.stats["rejoin_steps"] += 1
        elif entry and self.variant != "entry_keeps_setpoint":
            setpoint = float(c["limit"][i])
        else:
            setpoint = self.setpoint
        if entry:
            self.stats["entry_steps"] += 1
            if self.setpoint != c["limit"][i]:
                self.stats["entry_limit_steps"] += 1
        if setpoint < limit:
            sp1 = min(limit, setpoint + rise)
        elif setpoint > limit and c["in_use"][i]:
            sp1 = limit
        elif setpoint > limit:
            sp1 = max(limit, setpoint - rise)
        else:
            sp1 = setpoint
        if self.credit_count == 1:
            self.stats["lone_counts"] += 1
        self.step = Step(t, src, measured, sp1, self.frozen(), use_mean, fresh, tracking,
                         self.credit_count != 0)

    def finish_setpoint(self, step, c, i, tracking):
        """SP written in s+6: SP1, or the limit of s+6 for a step that started in a rejoin."""
        if step.rejoin and self.variant != "rejoin_writes_sp1":
            written = float(c["pool_limit"][i])
        else:
            written = step.setpoint
        if step.rejoin and not tracking:
            self.stats["rejoin_late_steps"] += 1
            if float(c["pool_limit"][i]) != step.setpoint:
                self.stats["rejoin_moved"] += 1
        return written

    def cycle(self, t, c, i):
        """Returns the model outputs of cycle t and advances to t+1 on the inputs of cycle t."""
        if t in self.refill_due:
            self.refill = self.refill_due.pop(t)
        outputs = (self.applied, self.refill, self.in_force, self.safe) + self.meas

        mode = c["mode"][i]
        mode2 = (mode >> MODE_PWRCAP) & 1
        src = c["src"][i]
        switch = c["src_switch"][i]
        entry = mode2 and not self.mode2_last
        # the setpoint tracks a rejoin while the pool rejoins and in the cycle it leaves rejoin
        tracking = bool(c["rejoin"][i] or self.rejoin_last)
        if entry and c["limit"][i] != self.limit_last and not tracking:
            self.stats["limit_entries"] += 1
        if switch and self.src_last == SRC_TELEM and src != SRC_TELEM:
            self.fallback_ends = 0
        elif switch and src == SRC_TELEM:
            if mode2 and self.fallback_ends is not None and self.fallback_ends <= 1 and self.offset != 0:
                self.stats["quick_returns"] += 1
            self.fallback_ends = None

        # TRIGGER
        in_progress = self.step is not None and t <= self.step.start + STEP_CYCLES
        if mode2:
            if switch:
                if in_progress:
                    self.stats["dropped_by_switch"] += 1
                self.pending = False
                self.start_step(t, c, i, in_progress, entry, tracking)
            elif (c["est_valid"][i] or self.pending) and not in_progress:
                self.pending = False
                self.start_step(t, c, i, False, entry, tracking)
            else:
                self.pending = self.pending or bool(c["est_valid"][i])
                self.fresh = self.fresh or bool(c["est_valid"][i])
        else:
            if in_progress:
                self.stats["dropped_by_exit"] += 1
            self.step = None
            self.pending = False
            self.fresh = True

        # STEP PIPELINE
        new_output = None
        new_setpoint = None
        gain_pass = False
        step = self.step
        if step is not None:
            age = t - step.start
            sign = 1.0 if step.error >= 0 else -1.0
            if step.src != SRC_NONE:
                if age == 2:
                    step.kp = float(c["kp"][i])
                    gain_pass = True
                if age == 3:
                    step.ki = float(c["ki"][i])
                    gain_pass = True
                if age == 4:
                    step.prop = sign * step.kp * abs(step.error) / 4096.0
                if age == 5:
                    term = sign * step.ki * abs(step.error) / 4096.0
                    if not step.fresh and self.variant != "integrate_again":
                        if term != 0:
                            self.stats["repeat_terms"] += 1
                        term = 0.0
                    elif step.freeze and (term > 0 or (self.variant == "freeze_both" and term < 0)):
                        step.dropped_rise = term > 0
                        self.stats["frozen_rises" if term > 0 else "frozen_falls"] += 1
                        term = 0.0
                    elif step.freeze and term < 0:
                        self.stats["frozen_falls"] += 1
                    elif term > 0:
                        self.stats["unfrozen_rises"] += 1
                    step.integral_term = term
                    step.integ = self.applied - self.prop_last + term
                if age == 6:
                    lo, hi = float(c["budget_min"][i]), float(c["budget_max"][i])
                    raw = step.integ + step.prop
                    new_output = clip(raw, lo, hi)
                    if lo > hi:
                        self.stats["inverted_limits"] += 1
                    if raw < lo:
                        self.stats["clipped_low"] += 1
                    elif raw > hi:
                        self.stats["clipped_high"] += 1
                    self.meas = (step.measured, 1, int(step.bound))
                    new_setpoint = self.finish_setpoint(step, c, i, tracking)
                    self.expected_updates[step.start + 8] = step
            elif age == 6:
                new_setpoint = self.finish_setpoint(step, c, i, tracking)
                self.expected_updates[step.start + 8] = step
            if age >= STEP_CYCLES:
                self.step = None

        # REFILL CONVERSION, after the controller on the shared multiplier
        if self.applied != self.converted:
            if (gain_pass or self.mean.passes(t)) and self.variant != "conversion_eager":
                self.stats["deferred"] += 1
            else:
                self.converted = self.applied
                self.refill_due[t + 3] = self.conversion(self.applied)
                self.stats["conversions"] += 1

        # REQUEST AND APPLIED BUDGET
        if not mode2:
            request = FULL_MW
        elif src == SRC_NONE:
            request = float(c["safe_budget"][i])
        else:
            request = self.output
        step_mw = float(c["budget_step"][i])
        if self.variant == "ramp_half":
            step_mw /= 2.0
        if entry:
            lo, hi = float(c["budget_min"][i]), float(c["budget_max"][i])
            entry_budget = clip(float(c["est_cmd_mw"][i]), lo, hi)
            next_applied = min(self.applied, entry_budget)
            self.stats["entries"] += 1
            self.stats["entries_on_estimate" if entry_budget < self.applied else "entries_on_applied"] += 1
            if entry_budget != c["est_cmd_mw"][i]:
                self.stats["entries_clipped"] += 1
        elif request <= self.applied:
            next_applied = request
        elif c["bucket_end"][i] or self.variant == "ramp_every":
            next_applied = min(request, self.applied + step_mw)
            self.stats["ramp_cycles"] += 1
        else:
            next_applied = self.applied

        # OUTPUT REGISTER: a finished step, or tracking of the applied budget
        if not mode2 or src == SRC_NONE or entry:
            self.output = next_applied
            self.prop_last = 0.0
        elif new_output is not None:
            self.output = new_output
            self.prop_last = step.prop
        if tracking:
            self.setpoint = float(c["pool_limit"][i])
        elif not mode2 or (entry and self.variant != "entry_keeps_setpoint"):
            self.setpoint = float(c["limit"][i])
        elif new_setpoint is not None:
            self.setpoint = new_setpoint
        self.applied = next_applied
        self.rejoin_last = c["rejoin"][i]
        self.limit_last = c["limit"][i]
        self.src_last = src
        if c["period_end"][i] and self.fallback_ends is not None:
            self.fallback_ends += 1
        # the offset and the pool's V are 0 in every cycle after one with MODE bit 2 clear
        if not mode2:
            self.offset = 0
            self.meas = (self.meas[0], 0, self.meas[2])

        # IN FORCE AND SAFE LEVEL
        heaviest = 64 * max(c["ew_act"][i], c["ew_rd"][i], c["ew_wr"][i])
        peak = heaviest if self.variant == "peak_unclamped" else min(REFILL_FULL, heaviest)
        if not mode2 and self.in_force and self.refill < peak:
            self.stats["force_after_exit"] += 1
        if not mode2 and self.in_force and self.refill == REFILL_FULL and heaviest > REFILL_FULL:
            self.stats["force_left_at_full_scale"] += 1
        self.in_force = int(mode2 or (self.in_force and self.refill < peak))
        self.safe = int(mode2 and src == SRC_NONE)
        self.mode2_last = mode2

        # WITHHOLD COUNTS
        if c["period_end"][i]:
            self.credit_count = min(COUNT_MAX, self.credit_sum + c["credit_held"][i])
            self.credit_sum = 0
        else:
            self.credit_sum = min(COUNT_MAX, self.credit_sum + c["credit_held"][i])

        self.mean.clock(t, c["pwr_raw"][i], c["period_end"][i], switch, c["est_recip"][i])
        return outputs


class Combiner:
    """Integer model of the limit targets, the ramp and the emergency clamp."""

    def __init__(self, ranks, subchannels, variant):
        self.variant = variant
        self.stats = dict(limit_below_ceiling=0, limit_rises=0, emergency_clamps=0)
        self.ranks = ranks
        self.subchannels = subchannels
        window = 16 * 64
        self.ceiling_of = lambda w: [w] * (subchannels * ranks) + [2 * w] * subchannels + [4 * w] + \
            [RATE_CEILING] * (2 * subchannels)
        self.limits = self.ceiling_of(window)
        self.targets = list(self.limits)

    def therm(self, table, step):
        step = min(step, THERM_STEPS)
        return None if step == 0 else table[step - 1]

    def cycle(self, c, i):
        outputs = list(self.limits)
        n = self.subchannels * self.ranks
        mode = c["mode"][i]
        window = 16 * c["bucket_len"][i]
        ceilings = self.ceiling_of(window)
        emergency = c["emergency"][i]
        steps = [c["step0"][i], c["step1"][i]]

        sources = [[] for _ in ceilings]
        if (mode >> MODE_BUDGET) & 1:
            for k in range(n):
                sources[k].append(c[f"cfg_rank{k}"][i])
            for s in range(self.subchannels):
                sources[n + s].append(c[f"cfg_subch{s}"][i])
            sources[n + self.subchannels].append(c["cfg_chan"][i])
        base = n + self.subchannels + 1
        if (mode >> MODE_BWCAP) & 1:
            for s in range(self.subchannels):
                sources[base + 2 * s].append(c[f"cfg_rd{s}"][i])
                sources[base + 2 * s + 1].append(c[f"cfg_wr{s}"][i])
        if (mode >> MODE_THERMAL) & 1:
            act = [c[f"therm_act{k}"][i] for k in range(THERM_STEPS)]
            rd = [c[f"therm_rd{k}"][i] for k in range(THERM_STEPS)]
            wr = [c[f"therm_wr{k}"][i] for k in range(THERM_STEPS)]
            for k in range(n):
                value = self.therm(act, steps[(k % self.ranks) // 2])
                if value is not None:
                    sources[k].append(value)
            for table, offset in ((rd, 0), (wr, 1)):
                values = [v for v in (self.therm(table, d) for d in steps) if v is not None]
                if values:
                    for s in range(self.subchannels):
                        sources[base + 2 * s + offset].append(min(values))

        emer_act = c["emer_act"][i]
        emer = [emer_act] * n + [4 * emer_act] * self.subchannels + [8 * emer_act] + \
            [c["emer_rd"][i], c["emer_wr"][i]] * self.subchannels
        steps_up = [c["ramp_act"][i]] * base + [c["ramp_rate"][i]] * (2 * self.subchannels)

        next_limits = []
        for k, (target, limit) in enumerate(zip(self.targets, self.limits)):
            if target <= limit:
                value = target
            elif c["bucket_end"][i]:
                value = min(target, limit + steps_up[k])
            else:
                value = limit
            value = min(value, ceilings[k])
            if emergency:
                if value > emer[k]:
                    self.stats["emergency_clamps"] += 1
                value = min(value, emer[k])
            if value > limit:
                self.stats["limit_rises"] += 1
            if value < ceilings[k]:
                self.stats["limit_below_ceiling"] += 1
            next_limits.append(value)
        if self.variant == "limit_clamp_early" and emergency:
            outputs = [min(v, e) for v, e in zip(outputs, emer)]
        self.targets = [min([ceilings[k]] + sources[k]) for k in range(len(ceilings))]
        self.limits = next_limits
        return outputs


def check(log, variant, quiet=False):
    """Replays the log through the model; the combiner runs only where the variant can change it."""
    names = log.dtype.names
    c = {name: log[name].tolist() for name in names}
    cycles = c["cycle"]
    ranks = sum(1 for name in names if name.startswith("rank"))
    subchannels = sum(1 for name in names if name.startswith("subch"))
    ranks //= subchannels
    limit_names = [f"rank{k}" for k in range(ranks * subchannels)] + \
        [f"subch{s}" for s in range(subchannels)] + ["chan"] + \
        [n for s in range(subchannels) for n in (f"rd{s}", f"wr{s}")]

    model = Model(variant)
    combiner = Combiner(ranks, subchannels, variant)
    with_limits = variant is None or variant.startswith("limit_")
    errors = 0
    counts = dict(budget=0, refill=0, in_force=0, safe=0, pool=0, limits=0, updates=0)
    first_off = {}
    seen_updates = set()
    say = (lambda text: None) if quiet else print

    model_budget = np.zeros(len(cycles))
    for i, t in enumerate(cycles):
        applied, refill, in_force, safe, meas_mw, meas_valid, meas_bound = model.cycle(t, c, i)
        model_budget[i] = applied
        limits = combiner.cycle(c, i) if with_limits else None

        # applied budget within the stated 1 LSB, which for an integer output is floor(model_A)
        budget = c["budget"][i]
        if not applied - 1.0 < budget <= applied:
            counts["budget"] += 1
            first_off.setdefault("budget", (t, f"{applied:.6f}", budget))
        if c["refill"][i] != refill:
            counts["refill"] += 1
            first_off.setdefault("refill", (t, refill, c["refill"][i]))
        if c["in_force"][i] != in_force or c["loop_in_force"][i] != in_force:
            counts["in_force"] += 1
            first_off.setdefault("in_force", (t, in_force, (c["in_force"][i], c["loop_in_force"][i])))
        if c["safe"][i] != safe:
            counts["safe"] += 1
            first_off.setdefault("safe", (t, safe, c["safe"][i]))
        # the pool's measurement: M, V and K of the last step on a source
        pool = (meas_mw, meas_valid, meas_bound)
        seen_pool = (c["meas_mw"][i], c["meas_valid"][i], c["meas_bound"][i])
        if seen_pool != pool:
            counts["pool"] += 1
            first_off.setdefault("pool", (t, pool, seen_pool))
        # the targets of cycle 1 are the unit's reset values, so limits count from cycle 3
        if with_limits and t >= 3:
            seen = [c[n][i] for n in limit_names]
            if seen != limits:
                counts["limits"] += 1
                if "limits" not in first_off:
                    diff = [(n, e, s) for n, e, s in zip(limit_names, limits, seen) if e != s]
                    first_off["limits"] = (t, diff[:3], "")
        if c["update"][i]:
            seen_updates.add(t)

    # the budget at every update, and the update pulses themselves
    index = {t: i for i, t in enumerate(cycles)}
    expected = {t: s for t, s in model.expected_updates.items() if t in index}
    at_updates = [index[t] for t in sorted(expected)]
    differences = model_budget[at_updates] - np.array(c["budget"], dtype=float)[at_updates]
    worst = float(np.max(np.abs(differences))) if differences.size else 0.0
    off = int(np.count_nonzero(~((differences < 1.0) & (differences >= 0.0))))
    if off:
        k = int(np.flatnonzero(~((differences < 1.0) & (differences >= 0.0)))[0])
        t = cycles[at_updates[k]]
        step = expected[t]
        say(f"ERROR budget at {off} updates off by 1 LSB or more, first in cycle {t}: step of cycle "
            f"{step.start} src={step.src} M={step.measured} SP1={step.setpoint:.0f} F={int(step.freeze)} "
            f"model_A={model_budget[at_updates[k]]:.6f} budget={c['budget'][at_updates[k]]}")
    counts["updates"] = off
    for name, (t, want, got) in first_off.items():
        say(f"ERROR {name}: {counts[name]} cycles differ, first in cycle {t}: model {want} design {got}")
    errors += sum(counts.values())

    missing = sorted(t for t in expected if t not in seen_updates)
    extra = sorted(t for t in seen_updates if t not in expected)
    for t in missing[:5]:
        say(f"ERROR no update pulse in cycle {t} (step of cycle {expected[t].start})")
    for t in extra[:5]:
        say(f"ERROR update pulse in cycle {t} with no step")
    errors += len(missing) + len(extra)
    model.stats.update(combiner.stats)
    return model, expected, errors, counts, worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--variant", choices=sorted(VARIANTS))
    parser.add_argument("--variants", action="store_true",
                        help="also replay the log through every model variant, each of which must fail")
    args = parser.parse_args()
    try:
        log = load(args.log)
    except (OSError, ValueError) as exc:
        print(f"FAIL loopchk: cannot read {args.log}: {exc}")
        return 1

    model, expected, errors, counts, worst = check(log, args.variant)
    stats = model.stats
    on_mean = sum(1 for s in expected.values() if s.on_mean)
    print(f"MEASURED loopchk updates={len(expected)} on_period_mean={on_mean} "
          f"period_means={model.mean.means} worst_update_diff_lsb={worst:.4f} cycles={log.size} " +
          " ".join(f"{k}={v}" for k, v in stats.items()))

    # reach of the stimulus
    needs = [
        (len(expected) >= 40, f"only {len(expected)} updates were checked"),
        (on_mean >= 20, f"only {on_mean} updates stepped on a period mean"),
        (stats["frozen_rises"] >= 3, "fewer than 3 steps had a rise dropped by the freeze"),
        (stats["frozen_falls"] >= 1, "no frozen step kept a falling integral term"),
        (stats["unfrozen_rises"] >= 3, "fewer than 3 steps rose unfrozen"),
        (stats["lone_counts"] >= 1, "no step saw a period with a single leave-out of the credit alone"),
        (stats["entries"] >= 3, "fewer than 3 entries"),
        (stats["force_after_exit"] >= 1, "the credit never stayed in force after an exit"),
        (stats["force_left_at_full_scale"] >= 1, "the credit never left force at the full-scale refill"),
        (stats["dropped_by_switch"] >= 1, "no step was dropped by a source switch"),
        (stats["repeat_terms"] >= 1, "no switch step dropped the integral term of a period already stepped on"),
        (stats["dropped_by_exit"] >= 1, "no step was dropped by an exit"),
        (stats["deferred"] >= 1, "no refill conversion waited for the controller"),
        (stats["emergency_clamps"] >= 1, "the emergency clamp never cut a limit"),
        (stats["limit_rises"] >= 20, "fewer than 20 limit ramp steps"),
        (stats["ramp_cycles"] >= 20, "fewer than 20 ramp steps of the budget"),
        (stats["conversions"] >= 40, "fewer than 40 refill conversions"),
        (stats["limit_entries"] >= 2, "fewer than 2 entries changed PWR_LIMIT in the same commit"),
        (stats["entry_limit_steps"] >= 2,
         "fewer than 2 steps started in an entry cycle whose commit changed PWR_LIMIT"),
        (stats["rejoin_moved"] >= 2,
         "fewer than 2 steps started while the setpoint tracked a rejoin and wrote a limit other "
         "than their SP1"),
        (stats["offset_steps"] >= 5, "fewer than 5 steps on the estimate had a non-zero offset"),
        (stats["quick_returns"] >= 1,
         "no return to telemetry within a period of its fallback had a non-zero offset"),
    ]
    for ok, text in needs:
        if not ok:
            print(f"ERROR {text}")
            errors += 1

    if args.variants and args.variant is None:
        for name, text in VARIANTS.items():
            _, _, variant_errors, variant_counts, _ = check(log, name, quiet=True)
            fired = variant_errors > 0
            errors += 0 if fired else 1
            print(f"{'INFO' if fired else 'ERROR'} model variant {name} ({text}): "
                  f"{'fails' if fired else 'passes'}, " +
                  " ".join(f"{k}={v}" for k, v in variant_counts.items() if v))
    result = "PASS" if errors == 0 else "FAIL"
    print(f"{result} loopchk {args.log} variant={args.variant or 'spec'} errors={errors}")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
