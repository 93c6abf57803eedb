# Turquino-DPC

Turquino-DPC is a DRAM power-capping and command-throttling block for one DDR5 RDIMM channel of a
server memory controller. It sits between the command schedulers of the two 32-bit subchannels and
the PHY command path. Every 320 MHz controller cycle each scheduler offers up to four candidate
commands in the eight DRAM-clock slots of the cycle, and the block passes up to two of them per
subchannel, in order, three cycles later. The contract at the ports and registers is
`doc/interface.rst`, and the micro-architecture is described in `doc/architecture.rst`.

```
                 +---------------------------------------------------------------+
  scheduler A/B  |  tq_cmd_tap  --C1-->  tq_gate  --C2 regs-->  PHY lanes A/B     |--> PHY
  4 candidates ->|  (decode,            (issue rule, holds,     accept bits       |--> scheduler
                 |   scope, stamp)       starvation guard)                        |
                 |                        |  issue bus   ^ permits (registered)   |
                 |                        v              |                        |
                 |   tq_faw_track   tq_act_budget  tq_cas_limit  tq_ref_guard     |--> hints
                 |                        ^ limits                                |
  telemetry ---->|   tq_telem -> tq_cap_loop (PI, combiner) <- tq_energy_est      |
  emergency ---->|   tq_thermal (emergency qualifier, steps, power-down hints)    |
  APB4 <-------->|   tq_csr (shadow/active registers, sanitizer, timebase)        |
                 |   tq_stats (counters, event log, interrupt causes)            |--> irq
                 +---------------------------------------------------------------+
```

## Features

- The command path from the scheduler ports through the tap, the activate tracker and the gate to
  the PHY lanes, with a fixed three-cycle latency and four candidates in and two out per
  subchannel every cycle. Decode of every DDR5 command class, with reserved encodings passed
  unchanged.
- Exact tFAW, tRRD_S and tRRD_L per rank at DRAM-clock resolution across cycle boundaries, kept as
  saturating distances, with a worst-case state after reset.
- The offer, response and replay rule: holds renewed by every leave-out, same-offer order, the
  two-pass width, offers 1 to 3 after reset left out, and the per-bank starvation guard.
- Refresh guard: refresh debt per rank with the postponement and pull-in limits, pull-in requests
  into throttle stalls, an urgent exemption with no time-out, the halved refresh interval while a
  DIMM is hot or its temperature source is lost, same-bank refresh sets, self-refresh tracking,
  256 RAA counters with refresh management requests at RAAIMT and activate blocks at RAAMMT, and
  the worst case after a reset of the block.
- Activate budgets per rank, subchannel and channel over a 16-bucket rolling window of 64 to 4,096
  cycles, a minimum share per rank, the channel headroom split with withheld flags, and emergency
  permits kept current in every mode. Read and write credit buckets per subchannel with separate
  emergency credits.
- Modes (monitor only, static budget, bandwidth cap, power cap, thermal throttle) committed
  atomically at a bucket end, combined by a minimum every cycle. Tighter limits apply within two
  cycles, looser ones ramp by a step per bucket, and emergency clamps every ramped limit so its
  release ramps too.
- Telemetry validation (status mask, range, stuck, slew clamp, stale timeout), counted by reason,
  with fallback to the energy estimate after a bad run or a stale timeout, return after a good run,
  and a safe fraction with no usable source. Smoothing filters are 12-tap FIR low-pass filters
  built as pipelined shift-and-add graphs that share partial products among the taps, after
  "Reduced-complexity single and multiple constant multiplication in floating point" (section
  3.1), with round to nearest, ties to even.
- Energy estimator from command energies and per-rank background residency, converted to
  milliwatts per estimation period on one shared multiplier.
- PI power controller once per estimation period with a ramped setpoint, output saturation,
  bumpless entry and back-calculation on the applied fraction, stepping at once on a source switch.
- Emergency input through the synchronizer wrapper and a glitch filter of 1 to 4 cycles, whose
  qualified flop selects the emergency permits in the gate directly. Thermal steps per DIMM with
  hysteresis, and idle-rank power-down requests under a power or thermal cap.
- The APB4 register block with every register of the map, shadow and active copies, the sanitizer,
  clamp flags and count, EST_RECIP computed from the sanitized period, interrupts, and the bucket
  and estimation-period timebase. Statistics counters that software can load (so a wrap can be
  tested), read-only readouts, a 64-entry event log and every interrupt cause.
- A C register header, `sw/tq_regs.h`, generated from the register table in the specification by
  `scripts/gen_regs_h.py` and checked against the RTL by `test_csr`.

## Building and testing

The test command is `make ci`, which runs `lint`, `elab`, `test`, `formal`, `coverage` and
`mutants-ci`. `.ci/run` installs the apt packages it needs (make, g++, ccache, python3,
python3-venv), checks the tools, and calls it with one make job per core.

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the design, with and without the bound checkers | yes |
| `make elab` | Yosys `read_slang`, fails on a latch, logic loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches (`test_tap`, `test_lib`, `test_faw`, `test_gate`, `test_csr`, `test_ref`, `test_budget`, `test_loop`, `test_loopchk`, `test_telem`, `test_fir`, `test_therm`), top-level tests (`test_top_*`, 74 runs of the command, refresh, throttle, power and statistics tests) and the register tests (`test_reg`) | yes |
| `make formal` | SymbiYosys proofs of tFAW and tRRD, order within a bank, and refresh never held | yes |
| `make coverage` | merges the line and cover-point data of every top-level run of `make test` (the top-level simulation is built with line coverage) and checks 90 % of RTL lines and branches and every test-plan bin | yes |
| `make mutants-ci` | every row of `dv/mutants/table.tsv` for the units in `dv/mutants/ci_units.txt`, which lists all of them | yes |
| `make synth` | Yosys to ASAP7 RVT cells, then OpenSTA at the slow corner, 3125 ps | no |
| `make model` | rumur model check of the offer and replay rule | no |
| `make pnr` | the stock OpenROAD flow from `syn/config.mk` and `syn/tq.sdc` | no |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and eqy with yices, OpenSTA,
Python 3 with NumPy, SciPy 1.18.1 from PyPI (installed by `test_fir` into a virtual environment of
the first Python 3.12 or later on the path, because that SciPy release needs it), rumur (Debian
package) for `make model`, and the OpenROAD flow scripts in `$FLOW_HOME` for `make pnr`. Verilator
compiles through ccache where it is installed. A test listed in `dv/known_issues.txt` reports
KNOWN-FAIL instead of failing, and fails if it starts to pass.

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Commands delayed with no limit binding | 0 | 0 over the 62 top-level runs with a cycle-exact prediction, MODE 0xF not binding included | `make test` (`test_top_delayed`, `test_top_transparency_modes`) |
| Passes per full offer, four candidates every cycle | 2 per subchannel | every full offer passed exactly two (6,145 of 6,145), 1.568 per offer overall because only 78 % of the offers were full while ranks refresh at the halved interval | `make test` (`test_top_throughput`) |
| Latency from offer to PHY and response | 3 cycles | 3 cycles | `make test` (`test_top_throughput`) |
| Emergency, qualified input to first withheld activate | at most 8 cycles | 0 cycles (the decision in the first cycle with the qualified level high withholds), pin to withhold 3 to 6 cycles for filters of 1 to 4 | `make test` (`test_top_pwr_emergency`, `test_therm`) |
| Fallback, telemetry loss to estimator in control | timeout plus 16 cycles | source switch 2 cycles after the stale timeout or after the sample that completes a bad run, loop update 8 and limits 13 cycles after the switch, so within STALE + 15 | `make test` (`test_top_pwr_fallback`, `test_loop`) |
| Power cap settling and overshoot | within 3 % in 64,000 cycles, under 5 % | missed, see known issues | `make test` (`test_top_pwr_cap`) |
| Loop against a floating-point NumPy model | within the stated 1 LSB | within 1 LSB at every update and every cycle, 4 seeds | `make test` (`test_loopchk`) |
| Filters against SciPy `lfilter` | within 1 LSB | 0 LSB over 20,000 samples per stream, 2 seeds | `make test` (`test_fir`) |
| Worst setup slack, slow corner, before placement | 0 ps or more at 3125 ps | +318.9 ps | `make synth` |
| Decision-to-permit loop slack, slow corner, before placement | 0 ps or more | +1187.8 ps | `make synth` |
| Worst hold slack, slow corner, before placement | 0 ps or more | +73.8 ps | `make synth` |
| Cells, whole block | guide: 60,000 to 100,000 | 212,387 | `make synth` |
| Line and branch coverage of the RTL | 90 % each | 99.1 % lines, 96.1 % branches, all 648 test-plan bins, from the 71 passing top-level runs | `make coverage` |
| Formal proofs | proved | 4 of 4 proved unbounded by k-induction (depth 4 to 6), 79 s on two cores | `make formal` |
| Mutants (deliberate test bugs, applied to copies) | every row killed, at most two waived | 30 rows: 28 killed, 1 survivor proved equivalent by eqy (M019), 1 waived with its reason (M030) | `make mutants-ci` |
| Protocol model, offer and replay rule | no order, loss, duplication or deadlock error | none found in 3 runs, and each of the plan's 3 old rules gives its counterexample | `make model` |
| `.ci/run` time | under 60 minutes on two cores | 26.4 minutes on six cores (taskset, make -j6, 173 passed, 0 failed, 3 known failures) beside a two-core run; 67 minutes on two cores (taskset, make -j2, the same result), a miss | `.ci/run` |

## Known issues

- The power-cap target is missed. In the configuration of `test_top_pwr_cap` (window 256 cycles,
  estimation period 2,048 cycles, KP 0x2000, KI 0x4000, setpoint step 300 mW, reads only), the
  best figures are: with clean telemetry the step down never settles within 3 % (it holds at
  +3.2 %) with 5.68 % overshoot, and the step up settles in 79,872 cycles with 6.20 % overshoot;
  with 10 % corrupted samples the steps settle in 77,824 and 71,680 cycles with 4.22 % and 5.90 %
  overshoot. A second round of 15 configurations (sample rates, slew, credit depth, window and
  period, gains) was no better across the board. Both runs are listed in `dv/known_issues.txt`.
  The diagnosis of that round: the controller steps on one smoothed telemetry sample per period,
  which differs from the period mean by 5 to 9 % because the 12-tap filter spans about half a
  period of bursty power, and a small PT_SLEW clips the short refresh peaks, which biases the
  reading low by about 3 %. The fix we expect to work, not yet built, is to average the held
  telemetry value over the estimation period and convert it with EST_RECIP on the shared
  multiplier, as the estimator does, so the controller regulates the period mean.
- The whole block is 212,387 cells, twice the size of the guide. The RAA counters with their
  precomputed outcomes, the rolling-window buckets and the statistics counters are the largest
  parts by their unit synthesis, but a per-unit breakdown of the whole block has not been made,
  because the synthesis flattens the design.
- `make pnr` has not been run on this block. Past 40,000 cells the layout must run at reduced
  sizes or unit by unit, and neither configuration is set up yet. A run on an earlier state of the
  command path reached detailed routing and was stopped, so there is no routed result, no
  fast-corner figure and no gate-level test.
- After reset the smoothing filters start from zero, so the first 11 smoothed values of each
  stream are pulled towards 0. A DIMM can leave the lost state after GOOD_RUN samples while its
  smoothed temperature still reads low, so its thermal step can be low for a few samples.
- The pull-in exemption can defeat the column caps when ranks owe refresh often. With no
  temperature source the refresh interval halves, and at the reset EXEMPT_TIMEOUT of 256 about
  85 % of capped reads passed exempt in a bandwidth-cap run. The bandwidth-cap and power-cap tests
  set EXEMPT_TIMEOUT low or drive temperatures.
- A reset of the block sets every rank's debt to the postponement limit. Repeated resets can bring
  the DRAM to its pull-in limit, after which the scheduler must skip refreshes and the rank stays
  urgent, with its reads and writes exempt, until the DRAM's next refresh interval. The
  specification states this.
- `top_stats_log_1` fails: one forced-pass log entry written while the log overflows is not
  predicted by the test's monitor. It is not yet known whether the monitor or the log is wrong.
- `test_top_pwr_corner_stuck` judges the return from stuck telemetry against the excursion before
  the event. Per-period power after the return still ran 9.57 % above the limit.
- The starvation bound holds for the oldest command of a bank and assumes the scheduler offers it
  again promptly. Waits of up to 285 cycles at a bound of 80 were measured when the scheduler did
  not offer a command again, although the block never throttled a command past the bound. A
  command queued behind others of its bank waits for them first.
- The formal proofs drive ranks 0 and 1 only, banks 0 to 3 in the gate proofs, with one fixed
  configuration and no commit.
- The emergency bound of F + 4 cycles with a metastable synchronizer is argued in the
  specification. The testbench drives the pin at random phases but models no metastability.
- Most top-level tests let the scheduler model answer the refresh hints from its own copy of the
  refresh-guard model, and the reference model's copy treats both DIMMs as hot unless a test feeds
  it temperatures. The refresh, power and statistics tests that drive temperatures feed both.
- Verilator 5.052 does not count an `if` arm whose only statement is `return`, so seven such arms
  count as missed in `make coverage`.
- The crossing of the 32-bit DRAM-clock stamp wrap is tested only by `test_tap_wrap`, which takes
  about 16 minutes and is outside `make test`.
- The gate's bound checker checks CA-bus overlap within one offer only, not a two-cycle command in
  slot 7 against slot 0 of the next offer.
- The Murphi model was written after the gate RTL, not before it.
- `.ci/run` misses its two-core aim: 67 minutes (4,017 s) on two cores, against 60. Two rounds
  went into it: one make job and one mutant copy per core with Verilator compiling through ccache,
  then coverage taken from the runs of `make test` instead of 40 runs of its own, and mutant
  targets that stop at their first failing run. In the two-core run the last 25 minutes ran
  mutant rows alone, each of which rebuilds its target in a copy of the tree.
