#!/usr/bin/env python3
import argparse
import math

import numpy as np

PJ_PER_MW_CYCLE = 3.125  # one milliwatt for one 320 MHz cycle
LOOP_DELAY = 22  # period end to the new refill
BUDGET_STEP_PER_CYCLE = 1.0  # BUDGET_STEP 16 mW per bucket of 16 cycles


def capacity_trace(rng, cycles, per_rank_mw, jitter_mw):
    """Command power the scheduler could issue in each cycle, in mW.

    As in the testbench's scheduler, each subchannel sends its requests to a random set of hot
    ranks for 200 to 800 cycles at a time, and to all four ranks in 40 % of those phases.
    """
    capacity = np.zeros(cycles)
    for _ in range(2):
        t = 0
        while t < cycles:
            length = int(rng.integers(200, 801))
            if rng.random() < 0.4:
                hot = 4
            else:
                hot = bin(int(rng.integers(1, 16))).count("1")
            capacity[t:t + length] += per_rank_mw * hot
            t += length
    capacity += rng.normal(0.0, jitter_mw, cycles)
    return np.maximum(capacity, 0.0)


class Loop:
    def __init__(self, args, depth_pj, period, ki, kp, feed_bg=False, depth_cycles=0, switches=()):
        self.args = args
        self.switches = switches  # cycles of the source-switch steps
        self.depth = depth_pj
        self.depth_cycles = depth_cycles
        self.period = period
        self.ki = ki
        self.kp = kp
        self.feed_bg = feed_bg

    def run(self, rng, limits, step_at, cycles):
        a = self.args
        capacity = capacity_trace(rng, cycles, a.per_rank_mw, a.jitter_mw)
        bg = np.full(cycles, a.bg_mw)
        if a.bg_swing_mw > 0:
            t = 0
            while t < cycles:
                length = int(rng.integers(2000, 12000))
                bg[t:t + length] += rng.uniform(-a.bg_swing_mw, a.bg_swing_mw)
                t += length
        power = np.zeros(cycles)
        limit = limits[0]
        setpoint = limit
        applied = limit - a.bg_mw  # settled start
        output = applied
        prop_last = 0.0
        credit = 0.0
        pending = None
        period_sum = 0.0
        period_bg = 0.0
        held = 0
        last_bg = a.bg_mw
        lost = 0.0
        measured = limit
        for t in range(cycles):
            if t == step_at:
                limit = limits[1]
            # a switch step takes the last period again, with the integral term only if so asked
            if t in self.switches:
                if setpoint < limit:
                    setpoint = min(limit, setpoint + a.setpoint_step)
                elif setpoint > limit:
                    setpoint = max(limit, setpoint - a.setpoint_step)
                error = setpoint - measured
                p = self.kp * error
                k = self.ki * error if a.repeat_integral else 0.0
                u = min(max(applied - prop_last + k + p, a.budget_min), 65535.0)
                prop_last = p
                pending = (t + LOOP_DELAY, u)
            # applied budget: falls at once, rises by the ramp
            if pending is not None and t >= pending[0]:
                output = pending[1]
                pending = None
            request = output
            if request <= applied:
                applied = request
            else:
                applied = min(request, applied + BUDGET_STEP_PER_CYCLE)
            refill = applied * PJ_PER_MW_CYCLE
            offer = capacity[t] * PJ_PER_MW_CYCLE
            if credit >= 0.0:
                served = offer
                if offer > refill:
                    held += 1
            else:
                served = 0.0
                if offer > 0.0:
                    held += 1
            nxt = credit + refill - served
            depth = max(self.depth, refill * self.depth_cycles)
            if nxt > depth:
                lost += nxt - depth
                nxt = depth
            credit = nxt
            power[t] = served / PJ_PER_MW_CYCLE + bg[t]
            period_sum += power[t]
            period_bg += bg[t]
            if (t + 1) % self.period == 0:
                measured = period_sum / self.period + rng.normal(0.0, a.noise_mw)
                bg_mean = period_bg / self.period
                period_sum = 0.0
                period_bg = 0.0
                if setpoint < limit:
                    setpoint = min(limit, setpoint + a.setpoint_step)
                elif setpoint > limit:
                    setpoint = max(limit, setpoint - a.setpoint_step)
                error = setpoint - measured
                p = self.kp * error
                k = self.ki * error
                if held == 0 and k > 0.0:
                    k = 0.0
                held = 0
                base = applied
                if self.feed_bg:
                    base += last_bg - bg_mean
                    last_bg = bg_mean
                u = base - prop_last + k + p
                u = min(max(u, a.budget_min), 65535.0)
                prop_last = p
                pending = (t + LOOP_DELAY, u)
        return power, lost


def judge(power, limit, step_at, block, settle_limit, tail, direction):
    blocks = (settle_limit + tail) // block
    means = [power[step_at + k * block:step_at + (k + 1) * block].mean() for k in range(blocks)]
    settled = -1
    for k in range(blocks - 1, -1, -1):
        if abs(means[k] - limit) > 0.03 * limit:
            break
        settled = k
    over = max(0.0, max(direction * (m - limit) / limit for m in means))
    worst = max(abs(m - limit) / limit for m in means[settled:]) if settled >= 0 else float("nan")
    cycles = (settled + 1) * block if settled >= 0 else -1
    met = settled >= 0 and cycles <= settle_limit and over < 0.05
    swing = float(np.std(np.array(means[blocks // 2:]) - limit) / limit)
    return met, cycles, over, worst, swing


def main():
    parser = argparse.ArgumentParser(description="Closed-loop model of the power cap on a phase-"
                                     "varying command capacity, for weighing loop and credit settings")
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--per-rank-mw", type=float, default=385.0,
                        help="command power one hot rank of a subchannel can take")
    parser.add_argument("--jitter-mw", type=float, default=150.0)
    parser.add_argument("--bg-mw", type=float, default=384.0)
    parser.add_argument("--bg-swing-mw", type=float, default=0.0,
                        help="background steps of power-down and rank states, uniform +-")
    parser.add_argument("--noise-mw", type=float, default=1.0)
    parser.add_argument("--setpoint-step", type=float, default=900.0)
    parser.add_argument("--budget-min", type=float, default=256.0)
    parser.add_argument("--low", type=float, default=1462.0)
    parser.add_argument("--high", type=float, default=2015.0)
    parser.add_argument("--switches", type=int, nargs="*", default=[],
                        help="cycles after the first step past the limit change at which a source "
                        "switch starts a step on the period already measured")
    parser.add_argument("--repeat-integral", action="store_true",
                        help="a switch step adds the integral term again")
    parser.add_argument("--candidates", nargs="*", default=None,
                        help="name=depth_pj:period:ki:kp[:bg] entries")
    args = parser.parse_args()

    # name: depth in pJ, or xN for N cycles of the refill, period, KI and KP as fractions, and bg
    # for the background fed forward
    texts = args.candidates or [
        "now=16384:6144:0.5:0.0625", "depth_256k=262144:6144:0.5:0.0625",
        "depth_1M=1048575:6144:0.5:0.0625", "depth_4M=4194304:6144:0.5:0.0625",
        "depth_x128=x128:6144:0.5:0.0625", "depth_x256=x256:6144:0.5:0.0625",
        "depth_x512=x512:6144:0.5:0.0625", "period_3072=16384:3072:0.5:0.0625",
        "period_2048=16384:2048:0.5:0.0625", "ki_0.25=16384:6144:0.25:0.03125",
        "bg_feed=16384:6144:0.5:0.0625:bg"]
    candidates = {}
    for text in texts:
        name, spec = text.split("=")
        fields = spec.split(":")
        candidates[name] = (fields[0], int(fields[1]), float(fields[2]), float(fields[3]),
                            len(fields) > 4 and fields[4] == "bg")

    block = 6144
    settle_limit, tail = 64000, 16384
    step_at = 12 * block
    cycles = step_at + settle_limit + tail + block
    print(f"model per_rank_mw={args.per_rank_mw} jitter_mw={args.jitter_mw} bg_mw={args.bg_mw} "
          f"bg_swing_mw={args.bg_swing_mw} limits {args.low:.0f} and {args.high:.0f}, {args.seeds} seeds, "
          f"switch steps at {args.switches} with{'' if args.repeat_integral else 'out'} the integral term")
    for name, (depth, period, ki, kp, feed_bg) in candidates.items():
        rows = []
        for direction, limits in ((1, (args.low, args.high)), (-1, (args.high, args.low))):
            for seed in range(args.seeds):
                rng = np.random.default_rng(1000 * seed + (direction > 0))
                first = (step_at // period + 1) * period - 1 + LOOP_DELAY
                switches = {first + k for k in args.switches}
                if depth.startswith("x"):
                    loop = Loop(args, 16384.0, period, ki, kp, feed_bg, float(depth[1:]), switches)
                else:
                    loop = Loop(args, float(depth), period, ki, kp, feed_bg, 0, switches)
                power, lost = loop.run(rng, limits, step_at, cycles)
                met, settle, over, worst, swing = judge(power, limits[1], step_at, block, settle_limit,
                                                       tail, direction)
                rows.append((met, settle, over, worst, swing, lost / (cycles * PJ_PER_MW_CYCLE)))
        met = sum(r[0] for r in rows)
        settles = [r[1] for r in rows if r[1] > 0]
        print(f"{name:14s} depth={depth} period={period} "
              f"ki={ki} kp={kp} bg_feed={int(feed_bg)}: met {met}/{len(rows)}, "
              f"settling {min(settles) if settles else -1}..{max(settles) if settles else -1}, "
              f"overshoot max {100 * max(r[2] for r in rows):.2f} %, "
              f"tail swing {100 * np.mean([r[4] for r in rows]):.2f} %, "
              f"refill lost at depth {np.mean([r[5] for r in rows]):.1f} mW")


if __name__ == "__main__":
    main()
