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
                 |   tq_faw_track  tq_act_budget  tq_cas_limit  tq_energy_credit  |--> hints
                 |   tq_ref_guard  tq_tenant  ^ limits          ^ refill          |
  telemetry ---->|   tq_telem -> tq_cap_loop (PI, budget, combiner) <- energy_est |
  emergency ---->|   tq_thermal (emergency qualifier, steps, power-down hints)    |
  APB4 <-------->|   tq_csr (shadow/active registers, sanitizer, timebase)        |
                 |   tq_stats (counters, event log, interrupt causes)            |--> irq
  pool ring ---->|   tq_pool (token visits, lease, rejoin) -> limit of the loop  |--> pool ring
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
  into throttle stalls (a hint to the scheduler), a column exemption only while a rank is urgent
  and with no time-out, the halved refresh interval while a DIMM is hot or its temperature source
  is lost, same-bank refresh sets, self-refresh tracking, 256 RAA counters with refresh management
  requests at RAAIMT and activate blocks at RAAMMT, and the worst case after a reset of the block.
- Activate budgets per rank, subchannel and channel over a 16-bucket rolling window of 64 to 4,096
  cycles, a minimum share per rank, the channel headroom split with withheld flags, and emergency
  permits kept current in every mode. Read and write credit buckets per subchannel that keep the
  debt of exempt, forced and minimum-share passes and repay it, so every cap holds over any
  interval within the bound the specification states. Emergency credits keep their debt only
  while the emergency level is high.
- Modes (monitor only, static budget, bandwidth cap, power cap, thermal throttle) committed
  atomically at a bucket end, combined by a minimum every cycle. Tighter limits apply within two
  cycles, looser ones ramp by a step per bucket, and emergency clamps every ramped limit so its
  release ramps too.
- Telemetry validation (status mask, range, stuck, slew clamp, stale timeout), counted by reason,
  with fallback to the energy estimate after a bad run or a stale timeout, return after a good run,
  and a safe fraction with no usable source. Smoothing filters are 12-tap FIR low-pass filters
  built as pipelined shift-and-add graphs that share partial products among the taps, after
  "Reduced-complexity single and multiple constant multiplication in floating point" (section
  3.1), with round to nearest, ties to even. Each stream's filter state is seeded from its first
  accepted sample after reset, a stale timeout or a bad run.
- Energy estimator from command energies and per-rank background residency, converted to
  milliwatts per estimation period on one shared multiplier.
- The power cap acts through one energy credit for the channel. Every pass on either subchannel is
  charged its EW weight, and activates, reads and writes pass only while the credit is not
  negative (minimum-share activates, urgent, forced and exempt passes go through and are charged).
  The credit is refilled every cycle by the loop's budget and capped at the larger of a programmed
  depth and 256 cycles of the refill, so a short lull is banked within the period and command
  power follows the budget at one milliwatt per milliwatt whatever the traffic mix.
- PI power controller once per estimation period on the period mean of the accepted power (held
  between samples and converted with EST_RECIP on the shared multiplier). Its output is a
  command-power budget between programmed bounds, which ramps up by a programmed step per bucket
  and down at once, and whose refill keeps the credit in force after the cap is left until it
  reaches the peak command energy, so no mode change releases the backlog. Entry starts from the
  estimator's command power of the last period, and the integrator's rise is frozen only in a
  period with no leave-out for which the credit was the only throttle that failed. A step on a
  power-source switch adds no integral term for a period that an earlier step already used. A
  step on the estimate adds the offset between the last period mean and the estimate of that
  period, so a brief fallback does not move the budget by the error of the energy weights. The
  setpoint takes PWR_LIMIT while the cap is off and in its entry cycle, so a commit that turns the
  cap on with a new limit controls to that limit from the first step after the entry cycle. A step
  that starts in the entry cycle moves the setpoint from the new limit towards the limit of the
  cycle before. One gain rule serves every mix, and the specification gives it.
- Emergency input through the synchronizer wrapper and a glitch filter of 1 to 4 cycles, whose
  qualified flop selects the emergency permits in the gate directly. Thermal steps per DIMM with
  hysteresis, and idle-rank power-down requests under a power or thermal cap.
- The APB4 register block with every register of the map, shadow and active copies, the sanitizer
  (including MIN_SHARE and STARVE_BOUND against the programmed caps), clamp flags and count,
  EST_RECIP computed from the sanitized period, interrupts, and the bucket and estimation-period
  timebase. Statistics counters that software can load (so a wrap can be tested), read-only
  readouts, a 64-entry event log and every interrupt cause.
- Budget pooling with the other channel instances of a CPU over a one-way sideband ring
  (`tq_pool`), whose input every instance registers, so a hop runs from register to register.
  One token carries the free budget and a recall amount; each instance lends measured surplus
  less two margins down to its floor, returns borrowed budget first, borrows a step per
  visit while its energy credit bound in the last period and its mean sat within a margin of its
  limit, and pays recalls before anyone borrows again. The margin between a want and a surplus is a
  dead band, and lenders fill the token only to a step below its full scale and take back what is
  above it, so a borrower can always hand back.
  Its effective limit (base plus borrowed less lent) is the limit of its power loop. Leases drop a
  loan when the token stops coming, lent budget is restored a round later, the master issues a new
  token of the next epoch after POOL_LEASE plus two rounds, an instance leaving reset holds its
  floor until it rejoins, and disabling is a drain. The sum of every instance's effective limit and
  the budget in flight never exceeds the sum of the bases. Registers on the shadow and commit
  rules with five sanitizer flags, readouts, eight counters, two event-log codes and two interrupt
  causes.
- Per-tenant activate budgets (`tq_tenant`, in the decision partition). Every candidate carries a
  4-bit request class (`sched_class_i`), and a committed map turns the class of each activate into
  one of eight tenants in the tap's C1 stage. Each tenant has a 16-bucket window on the rank
  budgets' timebase, counted in every mode, and an activate limit per window (MODE bit 4) that
  ramps like every other limit: tighter within two cycles, looser by RAMP.ACT_STEP per bucket, and
  restarted at no more than the window sum when a remap gives the tenant a class. The channel
  split and every tenant split follow the demand of the next offer, share one withheld flag and
  alternation per subchannel, and a flagged subchannel reserves one unit for its replay. A tenant
  withhold is an ordinary throttle leave-out, and minimum-share and forced passes go through and
  are charged. Registers: TENANT_MAP, TENANT_ACT_LIMIT with three sanitizer rules and clamp flags
  55 to 62, TENANT_INT_ENABLE, TENANT_WITHHELD counters, TENANT_SUM readouts, TENANT_AT_LIMIT
  flags, interrupt cause 12 and event-log code 9.
- Row-hammer-aware per-bank activate steering (`tq_rh_steer`, in the decision partition). A bank
  is hot while its RAA count is at or above RH_HOT in force, and the registered hot mask of every
  rank is the hint port `hint_rh_hot_o` in every mode. With MODE bit 5 in force an activate to a
  hot bank needs a token of its rank's bucket, which gains one every RH_GAP cycles up to RH_BURST,
  is charged by every hot pass (minimum-share and forced ones included) and is floored at
  -RH_BURST, with the charges below the floor dropped and counted. Tighter settings apply within
  two cycles, and leaving the mode, a shorter gap or a higher RH_HOT first halve the gap in force
  per bucket. The RAAMMT block, the refresh-management request and the hot flag are formed once per
  bank from the count of the cycle, one cycle late. A subchannel keeps its split flag only while
  its activate waits for a channel-wide headroom alone, and a starvation age restarts at a tick
  without an offer to its bank. Registers: RH_HOT, RH_GAP and RH_BURST with four sanitizer rules
  and clamp flags 63 to 66 (CLAMP_FLAGS2), RH_WITHHELD, RH_DROPPED and RAA_LEFT_OUT counters,
  RH_HOT_BANKS, RH_STATUS and RH_FORCE, interrupt cause 13 and event-log code 10.
- The event log on the platform's 64 x 64 register-file macro behind `tq_ram_2p`, with a
  simulation model of the macro written from its liberty pins.
- A C register header, `sw/tq_regs.h`, generated from the register table in the specification by
  `scripts/gen_regs_h.py` and checked against the RTL by `test_csr`.
- Sizes for the layout: the defines `TQ_RANKS_PER_SUBCH`, `TQ_BANK_GROUPS` and `TQ_TENANTS` (default 4, 8 and 8)
  set a reduced build, which `syn/reduced.mk` names for `make synth` and `make pnr`. The layout
  runs in partitions: `tq_decide` (tap, gate, activate tracker, refresh guard, activate and tenant
  budgets, steering and column credits, so the decision-to-permit loop is laid out whole) and each of the other
  units alone, `tq_pool` included. A partition port that joins two partitions splits the period between the sending
  and the receiving side, early for registered unit outputs and late for the issue bus
  (`syn/tq.sdc`).

## Building and testing

The test command is `make ci`, which runs `lint`, `elab`, `test`, `formal`, `coverage` and
`mutants-ci`. `.ci/run` installs the apt packages it needs (make, g++, ccache, python3,
python3-venv, coreutils, gawk, time), checks the tools, and calls it with one make job per core.
Every check keeps its wall-clock and CPU seconds beside its log (`build/logs/<name>.time`), and
`.ci/run` ends with the sum and the longest runs (`scripts/ci_times.py`).

| Target | What it does | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on the design, with and without the bound checkers | yes |
| `make elab` | Yosys `read_slang`, fails on a latch, logic loop, undriven or multiply driven net | yes |
| `make test` | unit testbenches (`test_tap`, `test_lib`, `test_faw`, `test_gate`, `test_csr`, `test_csr_reduced`, `test_ref`, `test_budget`, `test_tenant`, `test_rh`, `test_stats`, `test_credit`, `test_loop`, `test_loopchk`, `test_telem`, `test_fir`, `test_therm`, `test_pool`), the ring testbench of twelve `tq_pool` units (`ring_*`, 28 random and directed runs and a replay of each of the 13 protocol-model cases), top-level tests (`test_top_*`, the command, refresh, throttle, cap-bound, power, thermal, statistics, tenant and steering tests (24 runs of `test_top_rh_*`) and of the pooling tests against a model of the eleven other instances) and the register tests (`test_reg`) | yes |
| `make formal` | SymbiYosys proofs of tFAW and tRRD, order within a bank, refresh never held, the RAA flags per rank, the pooling sum, the tenant budget's step rule and the hot-activate bound of steering, with the timing, refresh and RAA registers free in their sanitized ranges and commits at any bucket end | yes |
| `make coverage` | merges the line and cover-point data of every top-level run of `make test` (the top-level simulation is built with line coverage) and checks 90 % of RTL lines and branches and every test-plan bin | yes |
| `make mutants-ci` | every row of `dv/mutants/table.tsv` (deliberate test bugs, each applied to a copy of the tree) for the units in `dv/mutants/ci_units.txt`, which lists all of them. The target of every row first runs in the tree without the known-issue list and is the baseline of its mutants, so no unmodified copy is run (`make mutants` still runs one per target) | yes |
| `make test_top_reduced` | the top-level testbench built at the reduced sizes, one seed of every top-level test that can run there, the tenant tests included, and `tenant_absent`, which needs a build with fewer tenants (`dv/tb/reduced.mk` gives the reasons for the five left out) | no |
| `make synth` | Yosys to ASAP7 RVT cells and OpenSTA at the slow corner, 3125 ps, for the full-size block and the reduced build, and a hierarchical run that `scripts/unit_cells.py` turns into cells per unit (`make synth_units` runs that part alone). The event log's register-file macro is a black box with its liberty timing | no |
| `make model` | rumur model checks of the offer and replay rule and of the pooling token protocol (`doc/protocol_model.rst`), each with the plan's old rules as variants that must give their counterexamples | no |
| `make pnr` | the stock OpenROAD flow on each layout partition (`tq_decide`, which holds the decision-to-permit units, and every other unit on its own) at the reduced sizes from `syn/config.mk` and `syn/tq.sdc`, then `syn/pnr_sta.tcl` for setup and hold at each corner and `scripts/pnr_report.py`, which fails on a missing report, an unparsed line or a missed criterion. `make -j2 pnr` runs two partitions at a time, and its order starts `tq_decide` only when `tq_csr` or `tq_stats` has finished, but make does not keep the routers apart. Where the router of `tq_decide` (about 16 GB) meets that of `tq_csr` (12 GB) or `tq_stats` (9 GB), the two need 25 to 28 GB, so on a machine with less memory run `make pnr` with one job. `make pnr_<partition> PNR_STOP=<stage>` stops the flow after a stage and skips the corner timing | no |
| `make gate_netlist` | the stock flow's synthesis step alone on the whole block at the reduced sizes, with the layout's `syn/config.mk` (about 20 minutes on one core) | no |
| `make gate_x`, `make gate_top` | after `make gate_netlist`: the netlist from X in Icarus with the ASAP7 cell models, every control output known after reset and an APB access in the first cycle; five top-level tests on the netlist at the reduced sizes: `path_random` (nothing throttled), `throttle_caps` (static budget and bandwidth cap binding), `throttle_credit` (the energy credit binding on top) and `tenant_window` (one tenant far over its tenant budget, the others under theirs), seed 1 each, and `rh_bound` seed 3 (a hammered bank in each subchannel with steering in force, the hot-activate bound and the hot mask in every cycle); `make gate_top_rtl` runs the same on the RTL | no |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and eqy with yices and
bitwuzla, OpenSTA, Icarus Verilog for `gate_x`, Python 3 with NumPy, SciPy 1.18.1 from PyPI
(installed by `test_fir` into a virtual environment of the first Python 3.12 or later on the path,
because that SciPy release needs it), rumur (Debian package) for `make model`, and the OpenROAD
flow scripts in `$FLOW_HOME` for `make pnr`. Verilator compiles through ccache where it is
installed. A test listed in `dv/known_issues.txt` reports KNOWN-FAIL instead of failing, and fails
if it starts to pass.

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Commands delayed with no limit binding | 0 | 0 over the 68 top-level runs with a cycle-exact prediction, MODE 0xF not binding included | `make test` (`test_top_delayed`, `test_top_transparency_modes`) |
| Passes per full offer, four candidates every cycle | 2 per subchannel | every full offer passed exactly two (6,145 of 6,145), 1.568 per offer overall because only 78 % of the offers were full while ranks refresh at the halved interval | `make test` (`test_top_throughput`) |
| Latency from offer to PHY and response | 3 cycles | 3 cycles, compared by the scoreboard in every cycle of the cycle-exact runs | `make test` (every exact `test_top_*` run) |
| Emergency, qualified input to first withheld activate | at most 8 cycles | 0 cycles (the decision in the first cycle with the qualified level high withholds). The test asserts that no forbidden activate passes from F + 2 cycles after the first clock edge that samples the pin high, for filters F of 1 to 4 | `make test` (`test_top_pwr_emergency`, `test_therm`) |
| Fallback, telemetry loss to estimator in control | timeout plus 16 cycles | source switch 2 cycles after the stale timeout, seen at `irq_o` (`test_top_pwr_fallback`), loop update 8 and limits 13 cycles after a switch (`test_loop`), so within STALE + 15 | `make test` (`test_top_pwr_fallback`, `test_loop`) |
| Power cap after a step in the limit (window 256, EST_PERIOD 6144, KI 0x0800, KP 0x0100 for every mix) on a DRAM model drawing 5 % to 10 % above the EW weights, three seeds per case: reads at a high row-hit rate, the mixed stream, and activates with writes at a low row-hit rate, each with clean telemetry and with 10 % corrupted samples whose repeated runs reach BAD_RUN | within 3 % in 64,000 cycles, overshoot under 5 %, with clean and with 10 % corrupted telemetry | met by 18 of 18 runs: every step down settled in 24,576 cycles and every step up in 12,288 to 18,432 cycles; overshoot at most 1.31 %, and the worst period after settling 2.81 % from the limit. The corrupted runs fell back and returned 5 to 12 times under the cap, each return within one estimation period of its fallback. On the RTL before the estimator offset all nine corrupted runs miss the target (overshoot up to 6.87 %) | `make test` (`test_top_pwr_cap`) |
| Power cap, step up with a 1,024-cycle lull in every period (review finding E3) | the same | met by 3 of 3 seeds, settled in 30,720 cycles, overshoot 0.98 % to 1.41 % | `make test` (`test_top_pwr_cap_lull`) |
| Power cap with a rank budget withholding beside the credit, and with one tenant held at 4 activates a window (review finding T2) | the same | met by `pwr_cap_rank` on seed 1 of 3 (seed 2 meets the figures but not the test's own check on the rank budget, seed 3 misses them, see the known issues) and by `tenant_pwr_step` (step to 1,131 mW settled in 24,576 cycles, overshoot 1.77 %), and `tenant_pwr_windup` on 2 of 2 seeds, with the held tenant's refusals above the leave-outs with the credit closed in every period (settled in 49,152 cycles, worst error 1.81 % and 1.14 %, no overshoot). On a scratch copy with the plan's earlier anti-windup rule `tenant_pwr_windup` stays 12 % short on both seeds (`doc/design_review.rst`) | `make test` (`test_top_pwr_cap_rank`, `test_top_tenant_pwr_step`, `test_top_tenant_pwr_windup`) |
| Stuck telemetry at full scale, then recovering | every period after the return under 5 % above the limit | worst period 0.69 % to 0.76 % above over 3 seeds | `make test` (`test_top_pwr_corner_stuck`) |
| Passes beyond a cap, counted by term | within the specification's bound | the overrun left after the urgent and forced terms is at most the depth in every measurement (3.91 at depth 4, 10.80 at depth 11); with no temperature source 18 of 2,025 capped reads of subchannel 0 passed urgent (`test_top_ref_bound_bw`), and 141 of 790 in the 6,001 cycles after a reset, when every rank starts urgent (`test_top_bw_cap`) | `make test` (`test_top_ref_bound_*`, `test_top_bw_cap`) |
| Energy of passes beyond the credit, counted by term | within the specification's bound | within it over every interval with the credit in force: the worst interval ran 28.7 nJ over the refills and the urgent, minimum-share and exempt terms against an allowance of 32.4 nJ (depth and two late cycles), and 20.5 nJ after an emergency release; leaving the cap (120 buckets) and losing the power source (73 buckets) stayed within the ramped refill and the depth | `make test` (`test_top_credit_burst`, `test_top_credit_e2`) |
| A replayed read in step with the credit's open cycles (review finding E1) | forced within the starvation bound | forced every time: 575 and 837 such reads, the longest wait 99 cycles against a bound of 136 and 52 against 72 | `make test` (`test_top_credit_e1`) |
| Loop against a floating-point NumPy model | within the stated 1 LSB | within 1 LSB of `LOOP_BUDGET` at every update (worst 0.978 LSB), and the refill, in-force flag, safe flag, update pulses and all 15 limits equal to the model in every cycle, 6 seeds; 11 deliberately wrong model variants each fail | `make test` (`test_loopchk`) |
| Filters against SciPy `lfilter` | within 1 LSB | 0 LSB with exact rounding (every output against the integer sum rounded half to even, the sum checked against `lfilter`) over 20,000 samples per stream with 146 to 172 seeded restarts and 164 to 207 ties each, 61 to 86 of them rounded down to even, 2 seeds | `make test` (`test_fir`) |
| Budget pooling, conservation sum | the sum of every effective limit and the budget in flight never above the sum of the bases | never above it, checked every cycle from the testbench's own model in 28 ring runs (8 random runs of 200,000 cycles with hop delays of 1 to 8 stages, lost and delayed flits, resets in mid-visit, base writes and disables) and in the 13 protocol-model cases; the one exception the specification allows (a reset of an instance short after a base write) stayed within its shortfall. No conservation excess and no readout mismatch in the 13 top-level runs, `pool_master_rise` with a master rise in every cycle of a token round among them. Proved unbounded on a ring of three units with the registers held (see the formal row) | `make test` (`ring_*`, `test_top_pool_*`), `make formal` |
| Rounds for a capped channel to take its maximum borrow from eleven idle peers | measured | 16 rounds (1,750 and 1,605 cycles) for 4,000 mW at a step of 250 mW in the ring of twelve units; 3 rounds (136 and 138 cycles) at the top level, where the margin of 500 mW covers the 521 to 548 mW borrowed | `make test` (`ring_master_reset`, `test_top_pool_borrow`) |
| Cycles for every instance to reach its base after a token loss | within POOL_LEASE + POOL_ROUND (608 at POOL_LEASE 456, POOL_ROUND 152) | 607 cycles with the lender last to see the token and 549 and 557 with the borrower last; the new token 675 to 736 cycles after the loss. At the top level the block's limit was at its base 973 to 1,151 cycles after the loss against 1,152 | `make test` (`ring_b1_loss`, `test_top_pool_loss`) |
| Cycles for a recall to be paid | measured | a disabled lender's 5 W in 2,254 and 2,066 cycles (15 and 14 rounds), 6 x 5 W with all twelve bound in 2,354 and 2,176 (16 and 15 rounds), a short lender from -2 W to its 2 W floor in 1,887 and 1,734; at the top level every recall paid 2,884 and 2,204 cycles after the peers' load rose. With the token filled to `H`, a draining borrower handed back 5,000 mW in 15 and 14 rounds, and paid a recall of it in 17 and 15 (`ring_full_token`) | `make test` (`ring_b1_disable`, `ring_b2_move`, `ring_b2_base`, `ring_full_token`, `test_top_pool_recall`) |
| Power of a borrowing channel, a recall and a token loss | within 3 % of base plus borrowed (or of the base) within 64,000 cycles of the last borrow | met by every seed: the borrow, the recall and the loss each on 3 of 3 seeds (the borrow settled in 24,576 cycles, overshoot 0.79 %) | `make test` (`test_top_pool_*`) |
| Tenant activates per rolling window, one tenant far over its budget | its limit plus its counted minimum-share and forced passes | never above it in 858 windows on each of 4 seeds (limits 29 to 46, worst margin 0 to 3); the other seven tenants were never withheld by a tenant budget | `make test` (`test_top_tenant_window`) |
| Delay by a tenant budget of a tenant under its budget, and transparency with tenant mode on and limits above demand | 0 | 0 tenant withholds of a free tenant (`tenant_isolation`, 2 seeds), and 0 commands delayed over 6 seeds of `tenant_path_random`, compared cycle for cycle | `make test` (`test_top_tenant_isolation`, `test_top_tenant_path_random`, `test_top_delayed`) |
| Review findings T1, T3 and T4 at the top | no unit wasted, no burst, both activates pass | the last unit of a tenant and of the channel, at the channel limit and in 48 rounds with the tenant limit one or two below it: no unit wasted (48 + 209 and 28 + 180 judged decisions on seeds 1 and 2), at least 41 and 34 passes per subchannel in any three windows; a remap onto an idle tenant stays on the ramp bound; headroom 2 with both activates on one subchannel: no miss in 14 such decisions. On scratch copies with the plan's earlier rules the T3 and T4 tests fail on both seeds through their own checks (5 and 10 activates of the remapped tenant in its first bucket against a bound of 0; 67 and 74 misses), and the T1 test fails on both seeds with the tenant split's alternation in phase with the channel split (4 and 8 wasted units) and in the opposite phase (214 + 474 and 90 + 456), `doc/design_review.rst` | `make test` (`test_top_tenant_last_unit`, `test_top_tenant_remap`, `test_top_tenant_split_demand`) |
| Wait of the other subchannel while a flagged subchannel keeps a unit it cannot use | within STARVE_BOUND, one replay and tFAW (204 cycles at STARVE_BOUND 192) | unit kept up to 334 and 300 cycles under a rank limit and 804 and 858 with the owner's scheduler stopped; activates offered again within a replay passed within 148 and 146 cycles of their first throttle leave-out, those offered later within 200 and 182; none throttled past STARVE_BOUND (seeds 1 and 2) | `make test` (`test_top_tenant_reserve_wait`) |
| Hot activates per rank over any interval with steering in force (review finding H5) | at most RH_BURST + ceil((t - 1) / G), minimum-share and forced passes apart | never above it: the checker of `tq_rh_steer` over every interval of up to 48 cycles and over every interval with constant settings in all top-level runs, the unit bench over 6.3 to 12.9 million intervals per seed (met exactly in intervals of up to 511 cycles), and `rh_h5_bound` with 24 pairs of hot passes in consecutive cycles in 40 rounds. Proved unbounded by k-induction at full ranges (10 s) and in the stated form with RH_GAP up to 15 and RH_BURST up to 7 (146 s) | `make test` (`test_rh`, `test_top_rh_bound`, `test_top_rh_h5_bound`), `make formal` (`formal_rh`) |
| Largest RAA count of a hammered bank, RAAMMT 96, RAAIMT 32, REF_DEC 8, RH_HOT 40, RH_GAP 64, RH_BURST 2 | measured | 39 with steering off and 41 on at a refresh-management delay of 200 cycles (the peak barely passes RH_HOT), 53 off and 44 on at 800 cycles, as the DRAM model counts them | `make test` (`test_top_rh_figure`) |
| Steering findings H1 to H4 at the top | as the review table states | H2: the debt never below -2 with 46 and 49 dropped charges, and every later sparse activate passed on a token; H3: a raised RH_HOT in force 377 cycles after its commit; H4: 7 deferred hot activates per seed offered again after 1,500 cycles, none forced; H1: `tenant_last_unit` wasted no unit on either seed, and under a rank limit the flag of `tenant_reserve_wait` now clears, with reservations of at most 119 and 80 cycles (334 and 300 before) | `make test` (`test_top_rh_h*`, `test_top_tenant_last_unit`, `test_top_tenant_reserve_wait`) |
| Worst setup slack, slow corner, before placement | 0 ps or more at 3125 ps | +328.1 ps on main with the loop and pool repairs (commit f35856d), from the APB address port, and +270.0 ps in the reduced build | `make synth` |
| Decision-to-permit loop slack, slow corner, before placement | 0 ps or more | +1275.8 ps into the permit flops and +1294.8 ps into the energy credit (commit f35856d), +1521.2 and +1598.0 ps in the reduced build | `make synth` |
| Worst hold slack, slow corner, before placement | 0 ps or more | +48.3 ps (commit f35856d), +48.3 ps in the reduced build | `make synth` |
| Cells, whole block | guide: 60,000 to 100,000 | 204,837 in the flat run (commit f35856d), 114,789 in the reduced build. Hierarchical run: 219,641, of which the loop and pool repairs add 253 cells to `tq_cap_loop` (15,429) and 14 to `tq_pool` (5,987). Cells per unit in `doc/architecture.rst` | `make synth`, `make synth_units` |
| Layout at the reduced sizes, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | every partition passes on commit f35856d in two invocations of `make -j2 pnr` in one build folder: worst setup +140.4 ps (`tq_decide`, WC), worst hold +3.9 ps (`tq_decide`, BC), 147,144 cells in the eight partitions. Per partition below | `make pnr` |
| Netlist from X, control outputs known after reset | every control output known, the hot-bank mask included | passed on the flow's synthesized netlist of the whole block at the reduced sizes (commit f35856d, 138,911 cells in the flow's synthesis report, 20 minutes and 1.2 GB for the synthesis), 8 reset cycles and 207 cycles after reset checked, `hint_rh_hot_o` 0 in reset and known after it. A copy of the bench that forces one mask bit high in reset and one bit to X after it fails with three errors | `make gate_netlist`, `make gate_x` |
| Top-level tests on the netlist | pass | on the same netlist: `path_random` seed 1 passed with 12,387 cycles compared and nothing throttled; `throttle_caps` seed 1 passed with 11,145 cycles compared cycle for cycle, 15,214 throttle leave-outs (8,246 activates, 3,991 reads, 2,977 writes) and 158 forced passes; `throttle_credit` seed 1 passed with 19,545 throttle leave-outs, 14,532 of them by the energy credit, all of them leave-outs the credit may make, and no pass the model could not explain (compared end to end, because the model does not hold the credit); `tenant_window` seed 1 passed with 16,095 cycles compared cycle for cycle; `rh_bound` seed 3 passed with 14,590 cycles compared cycle for cycle, 950 hot passes (918 on a token), 17,610 hot activates refused by steering, 77,285 intervals within the bound and no hot-mask error | `make gate_top` |
| Line and branch coverage of the RTL | 90 % each | 98.6 % of lines and 96.6 % of branches, and all 705 test-plan bins, merged from 195 top-level runs (the two known failures left out) in the last `.ci/run` | `make coverage` |
| Formal proofs | proved | 4 of 4 proved unbounded by k-induction with the energy credit's permit, the tenant permits and every candidate's tenant free inputs of the gate proofs (faw 35 s, order 14 s, refresh guard 3 s, refresh gate 12 s on a loaded machine), with the registers free in their sanitized ranges and commits at any bucket end, on the two-rank build with all 32 banks. The pooling sum on a ring of three `tq_pool` units, with lost flits, hops of 0 or 1 stage, resets of any unit and free measurements, proved unbounded in six k-induction tasks that each assume the ones before (one unit's checks 203 s, token tracking 23 s, shares 16 s, balance 211 s, an arithmetic lemma 17 s, the sum 18 s, on a loaded machine), with the registers held and POOL_ROUND at least 15 (known issues). A reach run finds a lend, a borrow, a recall, an expiry, a token lost with a loan held, a new token and a reset in mid-visit in one trace of 106 steps (19 s). The tenant budget's step rule (the activates of a tenant that pass in a cycle outside the minimum share and forcing never take its window sum above its ramped limit of the cycle before) is proved unbounded for a tenant chosen freely and then held, so for every tenant of the four-tenant build and of the default eight-tenant build, on `tq_decide` with its tFAW tracker, refresh guard, CAS limiter and energy credit cut to free permits, with offers, classes, the map, the limits, MODE, BUCKET_LEN and RAMP free. Its window form (the plain passes of a tenant in any window never exceed the limit behind its latest plain pass) is proved unbounded on `tq_tenant` with buckets of 1 to 256 cycles, and a reach task shows a pass meeting the limit exactly (CPU seconds beside two layouts: four tenants step 11 s, window 15 s, reach 26 s; eight tenants step 11 s, window 31 s, reach 32 s) On the steering RTL every earlier task proved again (order 12 s, refresh guard 4 s, refresh gate 11 s, tenant step 17 and 19 s, tenant window 21 and 24 s), with the steering permit and the hot mask free inputs of the gate proofs. New: the RAA flags of each rank (the count, the one-cycle-late block, request and hot flags, the reach pulse, and an activate let through by the block finding its bank below RAAMMT, for offers that keep scheduler rule 6) proved unbounded in four tasks of 27 to 33 s; a hot activate passing a closed steering permit only under the minimum share or forced, in the order proof; and the hot-activate bound of `tq_rh_steer` (`formal_rh`, 10 s at full ranges and 146 s in the stated form at reduced ranges, with a reach task that meets the bound exactly) | `make formal` (`formal_pool_*`, `formal_tenant_*`) |
| Mutants (deliberate test bugs, applied to copies) | every row killed, at most two waived | 60 rows. The 14 rows drawn for steering (M053 to M066 on `tq_rh_steer`, the late RAA flags, the split-flag release and the age restart) are all killed by `test_rh`, `test_ref`, `test_budget` and `test_gate`; M064 (the reset of the hot mask) survived until `test_ref` compared the outputs just after reset. In the last two `.ci/run`s (commits c5c80cb and fed8c23) 57 rows are killed, M019 is proved equivalent by eqy and M030 and M036 are waived with their reasons. M032 and M033 left the table with their lines (the per-outcome RAA thresholds). No row was drawn for the loop, pool and checker repairs; the loop and pool rows (M036, M037, M042 to M047, M052) run on the repaired RTL | `make mutants-ci` |
| Protocol model, offer and replay rule | no order, loss, duplication or deadlock error | none found in 3 runs, and each of the plan's 3 old rules gives its counterexample (not rerun this time, the gate is unchanged) | `make model` |
| Protocol model, pooling token protocol, three instances | no conservation, ownership or progress error | none in 10 runs (up to 966,583 states and 48 s each), two of them with a fixed measurement per instance for the dead band and one with half steps for the room in the token, and 11 variants with a rule of the plan or of an earlier specification put back each give their counterexample; 13 case files replay such traces against the unit (`ring_case`) | `make model` |
| `.ci/run` time | about half an hour on this machine, well inside two hours on two cores | missed on two cores. A clean clone with an empty HOME, on all eight cores of this machine (commit c5c80cb): 38 minutes, 416 checks passed and 0 failed with 2 known failures, 6,646 CPU seconds in the runs and 7,334 in the 60 mutant rows with their builds (model builds not counted), 16,879 CPU seconds for the whole run. Pinned to two cores (`taskset -c 0,1`, so `nproc` gives 2) on commit fed8c23, whose later changes are to documents only: 2 hours 2 minutes, 416 passed and 0 failed, 6,482 and 5,356 CPU seconds, 14,291 for the whole run. See the known issues | `.ci/run` |

### Layout by partition

All eight partitions were laid out on commit f35856d, which carries the repairs of the power loop
and the pool, by two invocations of `make -j2 pnr` in one build folder. The architecture notes
(Layout) give the course of the run. Of the files of the layout's source lists, the later commits
change only a comment of `rtl/pool/tq_pool.sv`. `scripts/pnr_report.py` passed on all eight, and
slack is from `syn/pnr_sta.tcl` on the routed design. The run time and memory are those of the
second invocation and its largest process, so `tq_stats` shows only its corner timing, `tq_csr` the
part from detailed routing on, and `tq_decide` includes the time its router was held stopped.

| Partition | WC setup / hold (ps) | BC setup / hold (ps) | Cells | Flow (h) | Memory (GB) |
|---|---|---|---|---|---|
| `tq_decide` | +140.4 / +8.7 | +777.7 / +3.9 | 47,951 | 2.02 | 15.6 |
| `tq_stats` | +178.8 / +14.2 | +674.9 / +5.6 | 20,884 | first run | first run |
| `tq_csr` | +531.8 / +13.9 | +752.6 / +4.8 | 31,655 | 1.12 | 11.9 |
| `tq_cap_loop` | +442.0 / +19.1 | +839.1 / +6.9 | 15,592 | 0.95 | 6.7 |
| `tq_telem` | +740.7 / +13.8 | +850.3 / +5.3 | 13,260 | 0.79 | 6.1 |
| `tq_pool` | +190.6 / +68.6 | +870.3 / +33.0 | 7,827 | 0.29 | 4.6 |
| `tq_energy_est` | +348.8 / +37.2 | +486.0 / +14.1 | 7,499 | 0.67 | 4.9 |
| `tq_thermal` | +167.6 / +46.6 | +246.0 / +21.7 | 2,476 | 0.17 | 3.4 |

Every partition has 0 unrouted nets and 0 router DRC violations, and every port has its minimum and
maximum delay (1,616 to 3,282 ports a partition). The eight hold 147,144 cells. `tq_thermal` runs at
15 % utilization, because at 20 % its die has fewer pin places than the 1,737 ports of the
partition.

## Known issues

- The SymbiYosys proof of the pooling sum (`make formal_pool`) holds the registers for the whole
  trace, so register writes, a drain, a master change and the specification's exception for a base
  written below a loan are covered only by the ring testbench and the protocol model. Its ring has
  three units and hops of at most one stage, so it needs POOL_ROUND of at least 15, and POOL_ROUND 8
  to 14 is not proved. The sum itself is proved through shares that the units hold, in four tasks,
  because no solver here finished the induction step of the sum on the units directly. The reach
  task is one trace from reset, at step 106, with one register setting, hops without a stage and
  resets only in a visit of the token issued after the loss.
- With POOL_MARGIN at 0 there is no dead band, and a borrower can again return budget at one visit
  and borrow it back at the next. With POOL_STEP above 8190 a lender puts none of its own budget
  into the token. Neither value is clamped.
- The protocol model shows that a draining borrower hands back at every visit with three instances.
  On a longer ring a second borrower's return can fill the token above `H` between the lenders and
  a draining borrower, which costs that borrower a round per step. This is not modelled, and
  `ring_full_token` measured 14 and 15 rounds for a drain of 20 steps.
- The specification does not give the pool's state and event records in the first cycle after a
  reset cycle, and the ring scoreboard skips them there. The top-level tests check counts,
  log entries and readouts within windows of two cycles, so the one-cycle move of the registered
  boundary is checked exactly only by `reg_pool` and the unit bench. The top-level pooling tests keep
  POOL_LEASE and POOL_ROUND at their reset values and do not reset the block in mid-run or make it
  rejoin by a dropped first token; the ring testbench covers those. The unit bench has no directed
  case for a re-enable in drain or a new master dropping its loan; `ring_lease_restart` and
  `ring_case_pool_enable_drain` cover both. The cycles of the protocol model's case files were laid
  out by hand from the specification's timing, so each check sits at least 10 cycles from the
  event it depends on.
- The power cap misses its target under a rank budget when the demand swings from period to
  period. `test_top_pwr_cap_rank` now runs seeds 1 to 3. Seed 1 passes (settled in 30,720
  cycles, overshoot 1.79 %), seed 3 settles in 73,728 cycles with an overshoot of 5.46 %, and
  seed 2 meets both figures but not the test's own check that the rank budget withholds more
  than the credit in 4 of 13 blocks. A run of seed 4 by hand never settled (overshoot 8.64 %), and
  at the reduced sizes seeds 1 to 3 overshoot by 6.3 %, 10.3 % and 17.2 %. Seeds 2 and 3 and
  reduced seed 1 are in `dv/known_issues.txt`. The scheduler model's requests swing between the
  limited and the free rank, so the uncapped power moves by up to 140 mW between periods, and
  some light periods stay more than 3 % below the limit with budget unused, which no controller
  can mend. The overshoots come from a gap in the anti-windup rule, which the RTL builds as
  specified: the integrator is frozen only in a period in which the credit alone withheld
  nothing, so a light period with a few hundred such leave-outs (266 to 1,626 in blocks 6 to 11
  of seed 4, against 3,000 to 11,000 in a binding period) lets the whole rising term in. The
  budget then climbs by about 30 mW a period while it goes unused, and the next heavy period
  overshoots. A rule that scales the rising integral term by the share of the period in which
  the credit alone held something back would close the gap, with a period of no such cycle
  giving today's freeze. It is not specified, built or tested. The levels of the test cannot
  simply be moved: at 75 % of the power above the floor seeds 2 to 4 meet the figures, but the
  rank budget then withholds more than the credit in 0 to 2 blocks only.
- `make test_top_reduced` ran on main with the tenant tests in its list, before steering: 71
  runs passed and two failed. `act_limits` now reaches every limit at the reduced sizes (seeds 1
  to 6 by hand), and `pwr_cap_rank` is described above. `tenant_pwr_windup`, added after that
  run, passed at the reduced sizes in a run of its own, and the other reduced power-cap runs
  passed again with the power floor scaled to the ranks of the build.
- The lull test meets the target with the credit cap, so it would now catch a freeze at the
  credit's depth (the plan's first rule of review finding E3), but no mutant or scratch copy has
  shown that. `test_top_tenant_pwr_step` passes on the anti-windup rule before review finding T2,
  because while power rises the credit is closed most of the time and every leave-out then counts
  for it. `test_top_tenant_pwr_windup` builds the case and fails on that rule on both seeds, but
  on main it settles only one period inside the bound (49,152 cycles against 64,000, with periods
  of 12,288 cycles).
- A subchannel that holds its split flag reserves one unit of the channel headroom and of one
  tenant's headroom until it passes an activate. If a rank, subchannel or emergency limit then
  holds it, or its scheduler stops offering, the unit stays reserved and the other subchannel's
  activates wait for that pass or for the starvation guard. `test_top_tenant_reserve_wait` builds
  both cases while the other subchannel saturates the channel. On seeds 1 and 2 (STARVE_BOUND 192)
  the unit stayed reserved for up to 334 and 300 cycles under a rank limit and 804 and 858 cycles
  with the owner's scheduler stopped for 584 cycles. The other subchannel's activates that the
  scheduler offered again within a replay passed at most 148 and 146 cycles after their first
  throttle leave-out, inside the specification's bound of STARVE_BOUND, one replay and tFAW (204
  cycles). Activates offered again later waited up to 200 and 182 cycles, and on seed 6 of a run
  outside `make ci` three of them passed later than the bound of 108, the latest after 120 cycles,
  as in `test_top_starve` below. Only the guard bounds these waits.
- The tenant proof (`make formal_tenant`) proves the step rule and its window form unbounded for
  every tenant of the four-tenant and the eight-tenant build, on the block's own ramped limit, so
  the ramp itself is proved only by the unit bench and the bound checker. The step proof runs on
  `tq_decide` with four of its units cut by wire name in `dv/formal/tenant.sby`, so a rename there
  stops the proof build. The checker and the coverage probe read `u_tenant.limit` by its
  hierarchical name.
- On scratch copies with the plan's earlier rules, `test_top_tenant_remap` (T3) and
  `test_top_tenant_split_demand` (T4) fail on both seeds through their own checks.
  `test_top_tenant_last_unit` (T1) fails on both seeds whether the tenant split alternates in
  phase with the channel split or in the opposite phase. In phase it fails only in its rounds that
  step the tenant limit below the channel limit and back, because with one tenant at the channel
  limit both splits see the same headroom and demand, and the margin is small: 4 and 8 wasted
  units, and 3 to 139 over seeds 1 to 8. T5 is caught at the top level only by the bound checkers
  and the reference model. `test_top_tenant_isolation` cannot fail while a free tenant keeps a headroom of
  4, which it checks, so it only counts withholds by cause.
- `make test_top_reduced` runs every tenant test at two ranks, two bank groups and four tenants,
  with `tenant_absent`, which checks the registers, flags, clamp flags and map fields of the absent
  tenants 4 to 7 under traffic. `tenant_rank_limits` and `tenant_credit` scale their tenant limits
  and power budget with the ranks of the build. The reduced runs are not part of `make ci`.
- `make test_top_reduced` has not run as a whole since steering. `rh_bound` ran at the reduced
  sizes in `make gate_top_rtl` and on the netlist.
- `.ci/run` misses its two-hour limit on two cores (the `.ci/run` time row above), so on a two-core
  machine it would not land. The mutant builds and the longest power runs are the next things to
  trim.
- Twelve mutant rows still rebuild their whole bench, because their mutant removes or adds a signal of
  the model's shared header (M005, M016, M018, M020, M026, M028, M031, M034, M035, M037, M049 and
  M052), and M031 rebuilds the whole block.
- With the age restart of review finding H4, the starvation bound holds for a command that the
  scheduler offers again at least once every E cycles (STARVE_BOUND / 4). A scheduler that waits
  longer before a replay finds the age started again, as the specification states. In the random
  runs of the gate's unit bench forced passes fell from 55,667 to 2,668 on seed 1 for that reason.
- Under a rank limit `test_top_tenant_reserve_wait` now finds the owner's flag cleared by
  `split_clear` (finding H1), so that part of the test prints its figures and no longer requires
  refusals on a kept unit. The part with the owner's scheduler stopped keeps its check.
- The checker of `tq_rh_steer` counts every charge made with the rank's permit at 1, which is
  stricter than the bound because it assumes the gate refuses every other hot activate that is
  neither forced nor under the minimum share (the order proof checks that assumption on the gate).
  Its interval history is 48 cycles, so longer intervals that cross a change of the settings are
  covered only by the proof.
- The register tests predict RH_HOT_BANKS from the design's own `hint_rh_hot_o`, so they check the
  counting and packing only. The hot mask itself is checked by the top-level reference model and
  the refresh guard's checker and unit bench.
- `make test_top_reduced` was not run with the steering tests or after the steering RTL.
- The estimator offset is the error of the estimate in the last period measured on telemetry. In a
  long fallback during which the traffic mix or the power level moves far, the error of the
  weights changes with it, and the offset no longer cancels it. The power-cap cases cover brief
  fallbacks at a steady mix, and `test_top_pwr_corner_stuck` one fallback of a few periods.
  `test_top_pwr_cap_entry_limit` and `test_top_pwr_rejoin_step` ran once by hand at the reduced
  sizes (both passed) and are not in `make test_top_reduced`.
- The unit case of a master rise in a visit (`test_pool`) only has a borrowing visit. A rise in
  the second cycle of a visit that hands budget back is covered by `test_top_pool_master_rise`
  alone.
- The whole block is more than twice the guide. `doc/architecture.rst` has the cells per unit.
  The statistics counters were tried with an 8-bit low part and one shared upper incrementer on a
  copy, which saved 151 cells and cost area, so they stay as they are.
- A credit saturates after a debt of 32,768 commands. Forced passes to many starving banks can
  outrun a slow rate, because STARVE_BOUND is sanitized per rank while the ages are per bank. The
  energy credit saturates at a debt of 8,388,608 pJ (about 7,000 reads at the reset weight), which
  the same forced passes could reach under a very low budget, and CREDIT_LEVEL shows it. No
  register shows a saturated column credit. The bounds hold at saturation, and the bound checkers
  count the saturated cycles and check the bounds over every interval (`test_top_credit_saturate`
  reaches both saturation values), but at the top level a column credit at its saturation value
  with rate 1 never recovers within the run, so intervals from a saturated column credit to
  permitted passes are checked only in the unit benches.
- MIN_SHARE is clamped to at least 1, so with a subchannel limit below 4 the minimum share can
  still exceed that limit by up to 3 per window. Urgent passes are bounded only by the scheduler
  sending the refresh, and the specification gives no cycle figure for how long a rank may stay
  urgent.
- Under the power cap the reference model takes the block's accepts, because it does not model the
  energy credit. It puts every leave-out it cannot explain down to the credit and counts one as
  an error when the credit may not make it (exempt, urgent, forced, minimum-share or an expired
  bank), so the credit itself is checked against the specification's bound only by
  `test_top_credit_burst` and `test_top_credit_e2`, and cycle by cycle only in the unit bench
  `test_credit`.
- Nothing passes during a reset of the block. A reset must be shorter than one tREFI less 8
  cycles (1,240 cycles at the reset TREFI), or the DRAM can miss refreshes, as the specification
  states.
- A reset of the block sets every rank's debt to the postponement limit. Repeated resets can bring
  the DRAM to its pull-in limit, after which the scheduler must skip refreshes and the rank stays
  urgent, with its reads and writes exempt, until the DRAM's next refresh interval. The
  specification states this.
- The starvation bound holds for the oldest command of a bank and assumes the scheduler offers it
  again promptly. `test_top_starve` measured waits from the first throttle leave-out of up to 287
  cycles at a bound of 80 and 310 at a bound of 64 when the scheduler did not offer a command
  again, although the block never throttled a command past the bound. A command queued behind
  others of its bank waits for them first.
- The formal proofs run on the two-rank build only. Register fields other than the timing,
  refresh, RAA, TEMP_HIGH and STARVE_BOUND fields stay at their reset values, and the induction
  lemmas name unit internals, so a rename there breaks the proof build. An activate at exactly
  tFAW is about 38 steps from reset, and no bounded run shows it reachable.
- The register map is the same in every build, and the reduced runs check that the registers of
  absent ranks read zero.
- The emergency bound of F + 4 cycles with a metastable synchronizer is argued in the
  specification. The testbench drives the pin at random phases but models no metastability.
- Most top-level tests let the scheduler model answer the refresh hints from its own copy of the
  refresh-guard model, and the reference model's copy treats both DIMMs as hot unless a test feeds
  it temperatures. The refresh, power and statistics tests that drive temperatures feed both.
- The refresh-management request is checked against RAAIMT by the testbench's model in every
  cycle of every top-level run, but it is not in the formal proofs.
- The thermal step tests poll STATUS every few cycles, so a wrong step shorter than that could be
  missed.
- Verilator 5.052 does not count an `if` arm whose only statement is `return`, so seven such arms
  count as missed in `make coverage`.
- The crossing of the 32-bit DRAM-clock stamp wrap is tested only by `test_tap_wrap`, which is
  outside `make test` because it simulates 537 million cycles (24 CPU minutes). It passed once on
  this release's RTL.
- The Murphi model was written after the gate RTL, not before it.
