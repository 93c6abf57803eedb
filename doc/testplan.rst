Turquino-DPC top-level test plan
================================

The top-level testbench drives tq_top through its flat ports and checks the command path end to
end: every offer, every response and every PHY lane, every cycle. It is written from the
interface specification and the top-level ports only. The bound checkers of rtl/tq_chk.f are
compiled in for every test.

Environment
-----------

The environment lives in the package tq_cmd_env_pkg (dv/env/cmd) and runs as one process at the
falling clock edge. There the registered outputs are stable, and the inputs driven there are
taken at the next rising edge.

- The scheduler model (one per subchannel) keeps per-bank request queues and a plan of DDR5
  commands in program order. It offers up to four candidates a cycle, oldest first, closed loop
  on ``sched_accept_o``. It registers the response, so an outcome of offer ``t`` is used from offer
  ``t+4``. It keeps obligations 1 to 5: distinct banks and a free CA bus in each offer, timing
  legality against everything accepted or in flight, no re-offer in flight, replay after the
  scope drains and in the original order, and refresh overtaking a left-out activate (which goes
  back to its bank queue together with the commands behind it that were never offered). It
  issues reads and writes to random rows with auto-precharge, all-bank and same-bank refresh
  against its own debt, refresh management, power-down, self-refresh (40 to 140 cycles, 33 to
  400 in self_refresh_exit, always longer than the 255-clock activate state), MRW, MRR, MPC,
  VrefCA, NOP and reserved encodings.
- The obligation checker watches the offer stream and flags any breach of rules 1, 2, 4 and 5 by
  the scheduler, so that a scheduler fault is never taken for a design fault.
- The DRAM model decodes the PHY lanes itself and checks per-bank legality and order, tFAW,
  tRRD_S, tRRD_L, tRCD, tRP, tRAS, tRC, tRTP, tWR, tCCD_S, tRFC, power-down and self-refresh
  entry and exit, the CA bus, and the refresh debt of each bank address against its
  postponement limit. It tallies commands per class, which is where the energy estimate hooks
  in.
- The reference model predicts every accept bit and every PHY lane three cycles after each
  offer: the reset rules, holds and their renewal, ORDER, WIDTH, activate timing from the
  block's TIMING values (each distance keeps the value it started with), and the
  throttle permits of the specification with the starvation guard. In this build the top holds
  every permit open, and the model is given open permits.
- The scoreboard compares the accept bits and the PHY lanes exactly every cycle (the second CA
  word only for two-cycle commands) and counts delayed commands: those a gate with no throttles
  would have passed in that cycle but the block did not. The end-to-end checker matches each lane
  to its offer, and checks that every accepted command reaches the PHY exactly once, that every
  PHY command was offered and accepted, and that no command overtakes an older one of its bank.
- A watchdog fails the test when no command passes for 3,000 cycles while work is pending, and
  every test has a cycle budget.

Candidates offered in reset carry random valid bits and words, and refresh boundaries start at
a random phase per rank. Outputs in the first cycle of a reset are taken either as predicted or
as all zero (see `Readings of the specification`_). Hints, ``irq_o`` and ``PREADY`` must be 0 in the
cycle after any cycle with ``rst_n`` low.

Scheduler and DRAM timing
-------------------------

We use DDR5-5120 (tCK 0.390625 ns) with a 16 Gb device and a 1 KB page. Values are in DRAM clocks.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Parameter
     - Value
   * - CL / CWL / burst
     - 42 / 40 / 8
     - tRCD / tRP / tRAS / tRC
     - 42 / 42 / 82 / 124
   * - tRRD_S / tRRD_L / tFAW
     - 8 / 13 / 32
     - tCCD_S / tCCD_L / tCCD_L_WR
     - 8 / 13 / 52
   * - column to column, other rank
     - 10
     - tRTP / tWR
     - 20 / 77
   * - tWTR_S / tWTR_L
     - 7 / 26
     - read to write
     - 12
   * - tRFC1 / tRFCsb (RFM the same)
     - 756 / 333
     - tREFI
     - 9,984 (1,248 cycles)
   * - tMRD (all MODE commands)
     - 36
     - tXP / tPD
     - 20 / 20
   * - tCKESR / tXS
     - 24 / 782
     - refresh postponement / pull-in
     - 4 / 4

The refresh debt of a bank address rises at every tREFI boundary of its rank, except in
self-refresh, and falls with each all-bank refresh or same-bank refresh of that address. The
boundaries of each rank are staggered. The scheduler refreshes an idle rank as soon as it owes a
refresh and a busy one when the debt reaches 3 (4 in the lazy profile). The DRAM model fails a
debt above 4 or below -4.

In the looser mode the scheduler uses tFAW 16, tRRD_S 8 and tRRD_L 8, so the block's tracker
binds, and the DRAM model checks the block's TIMING values. The strict profile of transparency
uses tFAW 40, tRRD_S 10 and tRRD_L 16.

Tests
-----

Every test ends with a line ``PASS <test> seed=<n>`` or ``FAIL <test> seed=<n>``, and a failing run
exits non-zero. Make runs each seed through scripts/run_test.sh as ``top_<test>_<seed>``, so a
known failure can be listed in dv/known_issues.txt under that name. Directed cases are cycle tables in dv/tests/cases with an expected outcome per
candidate, derived by hand from the specification; the reference model must give the same
outcome.

.. list-table::
   :header-rows: 1
   :widths: 16 8 46 30

   * - Test
     - Seeds
     - What it checks
     - Cover points
   * - path_random
     - 1-6
     - The whole path with six traffic profiles: full and sparse density, one to four
       candidates, write-heavy, row-miss heavy, lazy refresh up to the postponement limit,
       power-down and self-refresh heavy, rare classes; seeds divisible by 3 commit a random
       MODE first.
     - class x slot x rank, outcomes by position, exempt classes, replays by class
   * - faw_boundary
     - 1-2
     - Reset rule at clocks 254 and 255, offers 1 to 3, tRRD_S and tRRD_L met exactly and missed
       by one, slot 7 then slot 0, two activates to a rank in one offer, tFAW met exactly; TIMING
       clamped to 8/8/8 and read back; tFAW 48, tRRD_S 10, tRRD_L 20 with a fifth activate at 40
       and 48 clocks; random traffic with the looser scheduler before and after programming, and
       with TIMING values drawn by the seed (clamped by the sanitizer where inconsistent).
     - activate pairs across the cycle boundary, TIMING by position
   * - width_hold_replay
     - 1-2
     - Alternates passing beside held primaries, width drops, hold renewal by held candidates,
       reads in flight to one bank, ORDER (with the assertions off, see below), every
       protocol_*.txt case, and dense random traffic with fillers and shuffled priority
       (looser scheduler on even seeds).
     - held fresh and renewed, width drops per offer, pass pattern of full offers
   * - reset_mid_traffic
     - 1-2
     - A read offered in the last reset cycle and the precharge of its bank offered just after
       reset, which must not overtake it; eight resets of 1 to 20 cycles with commands in flight,
       each followed at once by an offer and by an APB read of ID that must start in the first
       cycle after reset.
     - commands in flight at reset, reset length, offer at release
   * - self_refresh_exit
     - 1
     - Activates after self-refresh exit at distances of 2,050 and 2,561 clocks from the
       activates before entry (2 and 1 past a multiple of 256); random traffic with frequent
       self-refresh and the looser scheduler.
     - SRE and EXIT passes
   * - decode_classes
     - 1
     - Every class and every reserved first word (L H with any CA2 to CA4, H L L L L, H L L L H,
       H L L H L, H H H L L) passed unchanged with random don't-care bits, then random traffic
       rich in rare classes; every class must reach the DRAM.
     - exempt classes, class x slot x rank
   * - transparency
     - 1-3
     - MODE 0 committed, default limits, scheduler timing equal (odd seeds) or stricter (even
       seeds). With at most two candidates and no activate in the first 255 clocks, nothing may
       be left out after offer 3; at full density the number of delayed commands, printed as
       ``delayed=``, must be 0.
     - outcomes by position
   * - throughput
     - 1
     - Four candidates every cycle, none overlapping a command in flight: at least 75 % of the
       offers carry four candidates and every one of them passes exactly two, at the fixed
       latency of three cycles. The figures are printed. With no temperature source the refresh
       interval halves, which takes ranks away from the scheduler, so fewer offers are full.
     - pass pattern of full offers
   * - act_limits
     - 1-2
     - Rank, subchannel and channel activate limits binding in turn under saturating traffic;
       activates per window counted on the PHY must reach the limit and never pass it (plus one
       per rank for minimum-share passes above the rank level). After the mixed traffic of the
       rank phase, each rank in turn gets twice its drawn limit in row misses with nothing else
       queued, because ranks with low limits fill the scheduler model's queue.
     - outcomes by position
   * - min_share
     - 1-2
     - A minimum share of 3 to 6 with a channel limit of 8 shares plus 0 to 8, which the sanitizer
       keeps: no activate throttled while its rank holds fewer than the share in its window.
     -
   * - split_r4
     - 1-2
     - Design-review case R4: one busy and one lightly loaded subchannel; the withheld flag and the
       older-flag rule give the replaying subchannel the last unit of headroom.
     -
   * - zero_budget
     - 1-2
     - A rank limit written as 0 in the middle of a window: clamped to 1 and flagged, counts kept,
       nothing passes until the older activates leave the window.
     -
   * - bw_cap
     - 1-2
     - Read, then write, caps at random rates and depths at the reset PULLIN_TIMEOUT: every pass on
       the PHY lanes counted, and over every interval the passes stay within ``R * T / 256 + D + U +
       F``, the measured rate reaches 85 % of the cap, and a burst reaches the depth.
     -
   * - mode_change
     - 1
     - All 20 ordered pairs of budget, bandwidth cap, power cap, thermal and emergency under
       saturating traffic: no window after a change holds more than the old limit plus one ramp
       step per bucket (design-review case R7 included).
     -
   * - starve
     - 1-2
     - Each throttle in turn with STARVE_BOUND 48 to 128 and caps of 24 and 22 that the bound fits:
       no command throttled again once the bound has passed since its first throttle leave-out,
       and forced passes occur.
     -
   * - transparency_modes
     - 1-2
     - MODE 0xF with no limit binding: 0 delayed and 0 throttled.
     -
   * - ref_throttle_modes, ref_pullin, ref_urgent_exempt, ref_raa, ref_watchdog, ref_temperature,
       ref_reset
     - 1-2
     - The refresh guard at the ports: refresh and precharge never withheld under every throttle,
       pull-in into stalls and its time-out, a read or write never throttled while its rank is
       urgent, and a precharge held behind a throttled read offered at most twice while its rank
       is urgent (R2, S4), RAAMMT blocks after reset and in traffic (S1), the watchdog catching a
       scheduler that ignores urgent, the halved interval while a DIMM is hot or lost (R9), resets
       of the block in traffic; the three refresh hints compared with a model every cycle.
     -
   * - ref_bound_bw, ref_bound_bw_hot, ref_bound_act, ref_bound_act_hot
     - 1, 2, 1, 2
     - 24,000 cycles of saturating traffic under the bandwidth cap or the static budget at the
       reset PULLIN_TIMEOUT, with no temperature source or with both DIMMs at 88 C. Every pass on
       the PHY lanes is counted, with the urgent (U), forced (F) and minimum-share (M) passes
       apart, against ``R * T / 256 + D + U + F`` over every interval and ``L + M + F`` over every
       window. U stays within 2 per urgent cycle, forced passes to a bank are ``2E + 3`` cycles
       apart, and FORCED_PASSES agrees with the forced passes seen.
     -
   * - pwr_cap_reads_clean, pwr_cap_reads_corrupt, pwr_cap_mixed_clean, pwr_cap_mixed_corrupt,
       pwr_cap_acts_clean, pwr_cap_acts_corrupt
     - 1-3
     - A step of PWR_LIMIT down and one up on the energy credit, with reads at a high row-hit rate,
       the mixed stream (each kind at least 10 % of the activates, reads and writes of each
       subchannel) or an activate-heavy stream with writes at a low row-hit rate, on both
       subchannels. The DRAM power model draws ACT 2,200 pJ, RD 1,300, WR 1,500, REF_AB 42,000,
       REF_SB 6,500 and per rank and cycle 650 pJ active, 270 in power-down and 65 in self-refresh,
       5 % to 10 % above the reset EW weights, which the test reads back. The clean runs have good
       telemetry with 1 % noise. The corrupt runs corrupt 10 % of the samples: 3 % with status bit
       0, 2 % above PT_RANGE, 3 % at 1.4 times the power, 1.8 % at half, and runs of 9 repeated
       values starting at 0.2 % of the samples, which reach BAD_RUN, so the source falls back and
       returns. They must see at least one return within an estimation period of its fallback, and
       FALLBACK_EVENTS must agree with the switches seen. The loop runs with EST_PERIOD 6,144 (24
       windows of 256 cycles), SETPOINT_STEP 900 mW, PT_SLEW 400 mW, PT_RANGE 300 to 50,000 mW,
       PT_TIMING.STUCK 4 and STALE 2,048, a sample every 56 to 72 cycles and the rule's gains for
       every mix (KI 0x0800, KP 0x0100). Power is the mean of the testbench's DRAM power model over
       period-long blocks from the commit. Each step must settle within 3 % of the limit by the
       end of a block no later than 64,000 cycles and stay there, and no block may pass the limit
       in the direction of the step by 5 % or more. The reference model runs on the credit
       (``credit_only``) and fails on a leave-out the credit may not make, a pass it cannot
       explain, an activate withheld from a rank under its minimum share, and a command throttled
       again 1,024 cycles or more after its first throttle leave-out. Each run prints one
       ``SUMMARY pwr_cap_figures`` line.
     -
   * - pwr_cap_entry_limit
     - 1, 2
     - Full-load mixed traffic with MODE 0 and the uncapped power measured over two periods, then
       PWR_LIMIT at 0.8 of it and MODE 4 committed by one write of CTRL.COMMIT. Every loop step
       from the commit must take the new limit as SP1, and the power must settle within 3 % of it
       within 64,000 cycles with an overshoot under 5 %.
     -
   * - pwr_rejoin_step
     - 1, 2
     - MODE 4, BUCKET_LEN 6 and EST_PERIOD 96 committed in one commit after reset, so that a loop
       step starts in cycle 1,279 and spans the end of the rejoin in cycle 1,281 (pooling never
       enabled). The test fails if it misses that alignment. Every later step must take PWR_LIMIT
       as SP1, LOOP_BUDGET must leave BUDGET_MIN within two periods of the rejoin's end, and no
       command first throttled from seven periods after it may wait more than 64 cycles.
     -
   * - pwr_cap_lull
     - 1-3
     - A step up with a 1,024-cycle lull (no offers) in every estimation period, otherwise as the
       mixed clean run. It must settle as above (review finding E3), and CREDIT_LEVEL must read the
       depth in the lulls.
     -
   * - credit_burst
     - 1, 2
     - Saturating demand with the budget pinned (BUDGET_MIN = BUDGET_MAX) at a known depth: the
       power cap entered, left and entered again, and an emergency raised and released while the
       credit is full. A monitor rebuilds the refill from the ports and checks every interval with
       the credit in force against the specification's energy bound, term by term, and checks
       CREDIT_LEVEL, LOOP_BUDGET and STATUS.CREDIT_IN_FORCE at every read.
     -
   * - credit_e1
     - 1, 2
     - Read weight 100 pJ and a refill of 25 pJ per cycle, so the permit opens two cycles in eight.
       Reads left out in the phase that replays into closed cycles, while younger reads to other
       banks of the rank pass, must be forced within STARVE_BOUND plus one replay (review finding
       E1).
     -
   * - credit_e2
     - 1
     - Leaving the power cap under a full backlog, and losing the power source with SAFE_BUDGET
       above the budget. The energy of the passes of every bucket must stay within the ramped
       refill and the depth (review finding E2).
     -
   * - credit_saturate
     - 1, 2
     - Seed 1 keeps every rank urgent (TREFI 65535) with MODE 6, RD_CAP and WR_CAP at rate 1 and
       depth 2, BUDGET_MAX 1 and PWR_LIMIT 1, and sends two urgent reads a cycle on subchannel 0
       and two writes on subchannel 1, until CREDIT_LEVEL reads the energy credit's saturation
       value and the column credits reach theirs. Seed 2 runs the power cap at budgets of 0, 300
       and 3,000 mW with STARVE_BOUND 64 and MIN_SHARE 4 under full traffic, so intervals from a
       saturated credit to permitted passes are checked. No assertion may fire, and the bound
       checkers and the test's monitor check the column and energy bounds over every interval.
     -
   * - pool_master_rise
     - 1, 2
     - The block's ring output goes back to its input through four stages, so one token
       circulates. After the block has borrowed, POOL_CTRL 3 is committed at a random point of the
       round, until the master rise has met every cycle of the round. F + B - Lt, from the ring and
       POOL_LOAN, must never rise across a visit, a visit met by the rise in its first cycle must
       work from no loan, and after the rise POOL_LOAN must read B = 0 and POOL_LIMIT the base
       less Lt.
     -
   * - throttle_caps, throttle_credit
     - 1, 2
     - The static budget and the bandwidth cap binding at once under saturating traffic, at least
       500 throttle leave-outs of each kind, cycle exact, and each candidate judged on the model's
       permits. throttle_credit adds the power cap with the budget pinned at 200 mW, runs the model
       on the credit and must see leave-outs beyond the model's throttles. ``gate_top`` runs both on
       the netlist.
     -
   * - pwr_corner_stuck
     - 1-3
     - Telemetry stuck at full scale until the loop falls back to the estimator, then good again,
       with the loop configured as in pwr_cap. The event starts 36 periods after the cap is
       switched on, past the settling target. After STATUS shows telemetry again, no estimation
       period of the next twelve has a mean power on the DRAM power model 5 % or more above the
       limit. The figure is judged against the limit alone, whatever the loop did before the
       event.
     -
   * - pwr_fallback, pwr_emergency, pwr_thermal, pwr_corner_ref, pwr_pd_hint
     - 1-2 (pwr_corner_ref 1)
     - Fallback after a dropout and a bad run, emergency latency over random pin phases, thermal
       steps with hysteresis and loss, power cap to emergency with refresh at its limit, and
       idle-rank power-down hints.
     -
   * - stats_counters, stats_access, stats_wrap, stats_telem, stats_log, stats_irq, stats_reset
     - 1-2 (stats_counters 1-3)
     - Every counter against its real source, access timing and wait states, the wrap of every
       counter, the event log with its codes, overflow and emptying, every interrupt cause at
       ``irq_o``, and reset of the block while counting.
     -
   * - therm_reset_step, therm_lost_step
     - 1-2
     - Both DIMMs come back from the lost state at a temperature the filters have not seen, after
       GOOD_RUN 8 on odd seeds and 3 on even seeds. In therm_reset_step the first samples after
       reset put both DIMMs above a threshold. In therm_lost_step DIMM 0 is lost by a bad status
       run and DIMM 1 by silence, and both come back warmer. Every STATUS read shows SAFE_STEP
       while the DIMM is lost and then the step of the new temperature, and every TEMP_FILT read
       shows the old smoothed value until it shows the new one, with nothing in between.
     -
   * - tenant_window
     - 1-4
     - One tenant far over its tenant budget and the others under theirs. Over every rolling
       window each tenant's activates, counted on the PHY with the tenant of each offer, stay
       within its limit plus its minimum-share and forced passes. Seed 2 adds a short
       STARVE_BOUND and seed 3 a MIN_SHARE of 4, so those terms are not empty. ``gate_top`` runs
       seed 1 on the netlist.
     - tenant permit by demand, tenant at its limit
   * - tenant_isolation
     - 1-2
     - Tenants held at their budgets beside tenants under theirs (odd tenants held on odd seeds,
       even tenants on even seeds). A tenant under its budget is never withheld by a tenant
       budget, by the reference model's cause of every leave-out.
     - tenant permit by demand, tenant at its limit
   * - tenant_path_random
     - 1-6
     - path_random with request classes and the tenant mode on, every tenant limit above what the
       traffic reaches: no command delayed and no tenant withhold.
     - tenant permit by demand
   * - tenant_zero_limit
     - 1-2
     - A tenant limit written as 0 in the middle of a window becomes 1 and keeps the counts, so the
       tenant's passes stop within two cycles and resume only as its window drains.
     - tenant permit 0, tenant at its limit
   * - tenant_mode_clear
     - 1-2
     - A tenant held at its limit, then MODE.TENANT cleared under saturating demand: the window
       grows by at most RAMP.ACT_STEP per bucket.
     - ramp rising
   * - tenant_remap
     - 1-2
     - Design-review case T3: a class of a held tenant moved to an idle tenant restarts the idle
       tenant's limit at its window sum, so the backlog leaves at the ramp and not at full width.
     - gained class, ramp rising after the gain
   * - tenant_last_unit
     - 1-2
     - Design-review case T1: the channel limit and one tenant's limit bind together with replays
       on both subchannels. The last units go to one subchannel, no unit is wasted and both
       subchannels make progress. After a first part with the tenant limit at the channel limit,
       48 rounds step the tenant limit one or two below it and back. A unit is wasted when the
       channel and the tenant both have room, both subchannels offer free activates and none
       passes, below the channel limit as well as at it.
     - withheld flags (one, both, older)
   * - tenant_split_demand
     - 1-2
     - Design-review case T4: a tenant with both activates on subchannel 0 and a headroom of 2
       passes both in that cycle.
     - tenant permit 2 with demand 2 and 0
   * - tenant_rank_limits, tenant_emergency, tenant_credit
     - 1-2
     - Tenant limits binding together with the rank limits, the emergency limit and the energy
       credit. Every leave-out is put down to the throttles that refused it, and each scope keeps
       its own bound.
     -
   * - tenant_starve
     - 1-2
     - Tenant 1 at limit 1 with a short STARVE_BOUND: the guard forces the oldest activate within
       the bound and the forced pass is charged to the tenant.
     -
   * - tenant_reserve_wait
     - 1-2
     - A subchannel that holds its split flag and cannot pass keeps a unit of the channel and
       tenant headroom: subchannel 0 serves one rank with a rank limit of 2, then its scheduler
       stops for 2 x STARVE_BOUND + 200 cycles, four times, each stop starting with its flag set.
       Subchannel 1 saturates the channel. Under the rank limit the owner's activate clears its
       flag through ``split_clear`` (case H1), so the units kept there are only printed. With the
       scheduler stopped, activates of subchannel 1 must be left out on the kept unit. In both
       parts those that the scheduler offered again within a replay must pass within
       STARVE_BOUND + 8 cycles + tFAW of their first throttle leave-out. No command is throttled
       STARVE_BOUND cycles or more after its first throttle leave-out or the latest restart of its
       bank's age.
     -
   * - tenant_pwr_step
     - 1
     - Design-review case T2: a power-cap step up while one tenant replays at its limit. Every
       estimation period within 3 % of the new limit within 64,000 cycles, overshoot under 5 %.
     -
   * - tenant_pwr_windup
     - 1-2
     - Design-review case T2 with the held tenant's refusals above the leave-outs with the credit
       closed in every period: the held classes on one subchannel, TENANT_ACT_LIMIT 1, MIN_SHARE 1,
       EST_PERIOD 12,288. The case must form in every period after the step, and the step up must
       settle as in the power-cap target.
     -
   * - stats_tenant
     - 1-2
     - TENANT_WITHHELD, TENANT_SUM and TENANT_AT_LIMIT against the tenant budget, the TENANT_LIMIT
       cause with its enables clear and set, and event-log code 9.
     - tenant at its limit
   * - rh_bound
     - 1-3
     - A hammer of two banks of one rank (and one bank of another subchannel on seeds 2 and 3)
       beside ordinary traffic, with steering the only throttle. Over every interval of decision
       cycles with steering in force, the plain hot passes of every rank (neither minimum share
       nor forced, counted on the PHY against the model's hot mask) stay within
       ``RH_BURST + ceil((t - 1) / G)``. No activate to a cold bank is refused, and no command
       other than a hot activate refused by steering is left out where a gate without throttles
       would pass it. Seed 2 runs the scheduler with looser activate timing, so TIMING leave-outs
       occur.
     - hot and cold activates by outcome, permit, floor
   * - rh_settings
     - 1-2
     - Under a hammer: steering entered, RH_HOT lowered, RH_GAP shortened and lengthened, RH_HOT
       raised and the mode left, each by a commit. The bound holds with the gap in force as the
       ramp gives it, the gap halves at least six times, and steering is out of force at the end.
     - every ramp step
   * - rh_combined
     - 1-2
     - Steering with the static budget, tenant budgets, the power cap (budget pinned at full
       scale, so the run stays cycle exact) and an emergency of 3,000 cycles. Every leave-out is
       put down to its throttles, and steering is seen alone and together with a budget and with
       the emergency.
     - activates left out by other throttles, flag cleared by a pass and by split_clear
   * - rh_reset
     - 1-2
     - A reset of the block in the middle of a hammer with steering in force. After it the mode is
       out of force, every bank is hot and blocked, and steering acts again once committed.
     -
   * - rh_transparency
     - 1-3
     - path_random with MODE bit 5 set and RH_HOT 95: no bank is hot once the counts of reset
       are lowered, nothing is delayed and nothing is throttled.
     -
   * - rh_h1_split
     - 1-2
     - Design-review case H1: the static budget with the channel at its last units, subchannel 0
       offering only a hammer of one hot bank with one token per 256 cycles, subchannel 1 cold
       activates. A steered activate sets no split flag, so subchannel 1 takes the channel's
       units. An emergency raised while subchannel 0 holds its flag clears the flag through
       ``split_clear``.
     - flag cleared by split_clear
   * - rh_h2_floor
     - 1-2
     - Design-review case H2: a two-bank hammer on rank 0 with RH_GAP 512, RH_BURST 2 and
       MIN_SHARE 8. The debt never goes below -2 and charges are dropped (RH_DROPPED read through
       APB). After the hammer, with cold activates keeping the rank above its minimum share,
       sparse activates to the hammered banks pass on tokens.
     - debt at the floor, dropped charges
   * - rh_h3_release
     - 1-2
     - Design-review case H3: RH_HOT raised from 32 to 96 (clamped to 95) under a hammer of eight
       banks whose counts lie between the two. The old threshold stays in force for at least five
       buckets while the gap halves, and the bound holds with the ramped gap.
     - gap halved, release completed
   * - rh_h4_defer
     - 1-2
     - Design-review case H4: STARVE_BOUND 1,024 and RH_HOT 24. The scheduler puts bank 5 aside
       for 1,500 cycles after an activate is left out while the bank is hot, and a second bank
       keeps the bucket empty. Every activate to bank 5 offered again after a deferral must not
       be forced, and FORCED_PASSES must match the model.
     - forced hot activate
   * - rh_h5_bound
     - 1
     - Design-review case H5: RH_BURST 1 and RH_GAP 16. Two hot activates are placed from the
       refill timer so that the first takes a full bucket's token in a refill cycle, and the
       second passes in the next cycle. Such pairs must occur and stay within the bound.
     -
   * - rh_figure
     - 1
     - The largest count of the DRAM model's own RAA counters on two hammered banks, with
       steering off and on, at refresh-management delays of 200 and 800 cycles. The four figures
       are printed as ``MEASURED rh_figure``. Steering on must keep the banks below RAAMMT.
     -
   * - rh_stats
     - 1-2
     - RH_WITHHELD, RH_DROPPED and RAA_LEFT_OUT against the model after a hammer, RH_HOT_BANKS and
       RH_FORCE in a quiet spell, then RAAMMT lowered under the hammered counts in force:
       RH_STATUS.MMT_REACHED, INT_STATUS.RH_MMT with its enable clear (odd seeds) and set (even
       seeds, checked on ``irq_o``), and one event-log entry of code 10 per rank naming the lowest
       bank whose block rose.
     - hot activates with RAA
   * - top_delayed
     - all runs
     - Depends on every other ``test_top_*`` target and reads the log of each of their runs by
       name. Each log must hold exactly one summary line with ``delayed=<n>`` or
       ``delayed=unchecked`` for its test and seed, except a known failure that stopped before its
       summary, which is left out and counted. A missing or unparsable log fails the check, and so
       does a total above 0 or no cycle-exact run at all. The PASS or FAIL line gives the total and
       the number of runs summed, not cycle-exact and left out.
     -

Cases that break the scheduler obligations on purpose (candidates of one offer with
overlapping scopes, needed for ORDER) are marked ``illegal`` and run with ``$assertoff``, because
the bound checker of the gate asserts those obligations. Every other case runs with the
assertions on.

Unit and register testbenches
-----------------------------

Each unit testbench drives one unit (or two that share an interface) through its interfaces and
compares its outputs with a reference model written from the specification, every cycle unless
the table says otherwise. Most of them compile the unit's bound checker in and count its
assertion failures themselves, so a failing run still reaches its summary line. Every run goes
through scripts/run_test.sh under its own name (for example ``test_faw_seed1_inject`` or
``reg_access_2``), which is the name a line of dv/known_issues.txt gives. ``make test`` runs
every target below except ``test_tap_wrap`` and ``test_reg_stats``.

.. list-table::
   :header-rows: 1
   :widths: 16 22 44 10 8

   * - Make target
     - Testbench
     - What it checks
     - Runs
     - In CI
   * - ``test_tap``
     - dv/unit/tap/tb_tap.sv (tq_cmd_tap)
     - Class, scope and stamp of every candidate against a decode reference taken from the
       command truth table: every opcode with every CA9 and CA10, every bank of every rank,
       two-cycle commands in slot 7, random traffic with resets of one cycle and longer. The
       inject run forces faults onto the candidate records and passes only when the checker
       reports each of them.
     - seeds 1-3, seed 1 inject
     - yes
   * - ``test_tap_wrap``
     - as ``test_tap``
     - A run across the wrap of the 32-bit DRAM-clock time, after 2^29 cycles (about 24 CPU minutes).
     - seed 4
     - no
   * - ``test_lib``
     - dv/unit/tap/tb_lib.sv (tq_sync, tq_ram_1p, tq_ram_2p)
     - The synchronizers and both RAM wrappers against behavioural references, including a read of
       the word being written.
     - seeds 1-2
     - yes
   * - ``test_faw``
     - dv/unit/faw/tb_faw.sv (tq_faw_track)
     - First legal slots from the issue bus against faw_ref_pkg: the reset rule, slot 7 then slot
       0, the tFAW boundary, tRRD_S against tRRD_L, two activates per subchannel, TIMING changed
       while distances run, random TIMING and traffic with a reset in the middle. Some values are
       worked out by hand. In the inject run each fault must raise exactly its own checker flag.
     - seeds 1-3, seed 1 inject
     - yes
   * - ``test_gate``
     - dv/unit/gate/tb_gate.sv (tq_gate)
     - Responses and PHY lanes against the model of tb_gate_pkg: width, holds and their renewal,
       replay, first legal slot, two activates to one rank, RAA blocks, activate and column
       permits, the column exemption, exempt classes under a closed throttle, the starvation guard
       and a STARVE_BOUND change, reset in traffic, a scheduler that keeps rules 2 to 4, random
       traffic. The fourth run allows illegal offers. It adds same-offer order over overlapping
       scopes and the slot 7 spill, which the bound checker must flag exactly as expected, and
       replays protocol_*.txt and five top-level cases.
     - seeds 1-3, seed 4 illegal
     - yes
   * - ``test_csr``
     - dv/unit/csr/tb_csr.sv (tq_csr)
     - Reset values and masks of every register against sw/tq_regs.h (``scripts/gen_regs_h.py
       --check`` first fails if the header differs from the specification's table), APB
       access types, PPROT, PSLVERR, the first access after reset, the statistics bus with wait
       states, the sanitizer rules worked out by hand and random commits against tb_csr_ref.sv,
       commit and cause-clear races, the timebase, interrupts.
     - seeds 1-3
     - yes
   * - ``test_csr_reduced``
     - dv/unit/csr/tb_csr.sv at the reduced sizes
     - The same checks with two ranks per subchannel, with the registers of absent ranks read as
       zero and the rank-count rules taken over the ranks present.
     - seeds 1-3
     - yes
   * - ``test_ref``
     - dv/unit/ref/tb_ref.sv (tq_ref_guard)
     - Every output against ref_guard_model_pkg: the reset state, same-bank set completion, the
       pull-in time-out, urgent with no time-out, self-refresh, RAA counts with an activate and a
       refresh on one bank in one cycle, RAAMMT lowered and raised, RAA saturation, the halved
       interval while hot or lost, random traffic under random sanitized configurations.
     - seeds 1-4
     - yes
   * - ``test_budget``
     - dv/unit/budget/tb_budget.sv (tq_act_budget, tq_cas_limit)
     - Permits against budget_ref_pkg with a small gate model: window rollover, a limit of one,
       the split with a replaying subchannel, the minimum share, emergency permits with their
       floor and debt, credit debt and saturation, transparent mode, random traffic. The run fails
       when a listed event was not reached.
     - seeds 1-3
     - yes
   * - ``test_credit``
     - dv/unit/credit (tq_energy_credit)
     - The credit, its permit and the withhold counts in every cycle against a cycle-exact
       reference from the update equation: random lanes, refills, depths and in-force changes, a
       short sequence worked out by hand, and a run to the saturation value.
     - seeds 1-3
     - yes
   * - ``test_loop``
     - dv/unit/loop/tb_cap_loop.sv (tq_cap_loop)
     - Limits, budget, refill, in-force flag and update strobe at every edge against
       tb_cap_loop_pkg: reset and monitor mode, a static budget tightened and released, entry
       clipped to the budget bounds, exit with the credit in force until the refill reaches the
       peak, re-entry in force, the freeze rule, the safe level, source switch timing, conversions
       that wait for the mean passes, thermal steps and emergency, a random mix.
     - seeds 1-3
     - yes
   * - ``test_loopchk``
     - dv/unit/loopchk/tb_loopchk.sv (tq_cap_loop)
     - The loop against a NumPy model, see below.
     - seeds 1-6
     - yes
   * - ``test_telem``
     - dv/unit/telem/tb_telem.sv (tq_telem)
     - Accepted samples, reasons, source and fallback against telem_ref_pkg, over random phases of
       bad, stuck and full-scale samples and random configurations with resets, two DIMMs going
       stale in one cycle, and a fallback to no source.
     - seeds 1-4
     - yes
   * - ``test_fir``
     - dv/unit/telem/tb_fir.sv (tq_fir_filter)
     - Every filter output of both configurations against SciPy ``lfilter`` with seeded restarts,
       rounded to nearest with ties to even and compared exactly (fir_check.py). The stimulus must
       give ties that round down and up, and ties below and above zero.
     - seeds 1-2
     - yes
   * - ``test_therm``
     - dv/unit/therm/tb_therm.sv (tq_thermal, tq_energy_est)
     - Every output against therm_ref_pkg: the emergency pin through reset and pulses around each
       filter length, thermal steps with hysteresis, power-down requests, background energy,
       random traffic with a reset in the middle. The fourth run drives the energy accumulator
       into saturation.
     - seeds 1-3, seed 4 saturate
     - yes
   * - ``test_reg``
     - dv/tb_reg/tb_reg_top.sv (tq_top)
     - The register map through APB on the whole block with idle telemetry: reg_reset,
       reg_access (strobes, PPROT, read-only, unmapped, W1S, W1C and WC fields), reg_sanitize,
       reg_commit (timing of the copy, races with APB writes), reg_reset_mid (reset during a
       transfer and a commit), reg_stats (statistics block), reg_credit (CREDIT_CFG, CREDIT_LEVEL,
       LOOP_BUDGET and STATUS.CREDIT_IN_FORCE through the power cap's entry with no power source) and
       reg_pool (the pool registers, readouts and ring output of one instance).
     - 8 tests, seeds 1-3
     - yes
   * - ``test_reg_stats``
     - as ``test_reg``
     - reg_stats alone, logged as ``reg_stats_only_<seed>``. It is the target of the statistics
       rows of the mutant table.
     - seeds 1-3
     - in ``make mutants-ci`` only

The top-level thermal recovery tests of dv/tb/therm.mk run on tb_top and are listed with the
other top-level tests above. The netlist tests ``gate_x`` and ``gate_top`` (dv/gate/gate.mk) need
a synthesized netlist and are outside CI.

Power loop against NumPy
~~~~~~~~~~~~~~~~~~~~~~~~

``test_loopchk`` (dv/unit/loopchk) drives tq_cap_loop alone through every interface, with the
withhold counts on ``ecredit_if`` and the estimator's command power drawn by the bench. The
testbench logs the inputs and outputs of every cycle, and loopchk.py replays the log through a
NumPy model written from the specification: the PI step, the freeze, entry and the applied
budget's ramp in double precision, and the period mean, the withhold counts, the refill
conversion with the controller's priority on the multiplier, the in-force flag, the safe level and
the limit combiner as exact integers.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Passes when
   * - Budget
     - In every cycle ``loop_if.budget`` is ``floor`` of the model's applied budget, which is the
       specification's 1 LSB.
   * - Every cycle
     - The refill, both in-force outputs, ``safe``, the update pulses and all 15 limits equal the
       model's.
   * - Reach
     - The stimulus reached each of 19 listed situations (a frozen rise, equal withhold counts, an
       exit that drops a step, a deferred conversion, leaving force at full scale and the rest).
   * - Variants
     - Each of 11 deliberately wrong model variants (freeze rule, conversion, ramp, in-force peak,
       emergency clamp) fails on the same log.

Seeds 1 to 6 run 90,000 cycles each, with the rule's gains on odd seeds and others on even seeds,
random limit steps, withhold patterns drawn per period, source switches, the safe level, a
BUDGET_MIN set above BUDGET_MAX, and four entries, one with a weight above 51,200 pJ.

Case files
----------

A case is a cycle table. Cycle 0 is offer 1 after the reset that starts the case, and a negative
cycle falls in that reset. Each line holds the cycle, subchannel, candidate position, command,
rank, bank group, bank, slot and expected outcome, with an optional row. Commands are the DDR5
mnemonics (ACT, RD, RDA, WR, WRA, WRP, MRW, MRR, MPC, VREF, REFAB, REFSB, RFMAB, RFMSB, PREPB,
PREAB, PRESB, SRE, PDE, NOP, RSV1, RSV2) or ``RAW:<ca0>:<ca1>`` in hexadecimal. Outcomes are those of
the specification, plus LOST for a candidate offered in reset or answered in reset. ``reset <cycle>
<length>`` adds a reset and ``end <cycle>`` closes the case. The protocol counterexamples
(protocol_*.txt) are read in the same format.

Cover points
------------

The covergroups are in tq_cmd_cov.svh. ``make coverage`` reads them from the merged data of the
top-level runs and checks every bin (see `Coverage`_).

- cg_pass: class x slot x rank of every command on the PHY.
- cg_outcome: outcome by candidate position, possible pairs only.
- cg_act_pair: an activate in slot 1 after one in slot 7 of the previous offer on the same
  subchannel (same rank after a pass or a leave-out, same bank while held, other rank), and in
  slot 0 after one in slot 7 of the other subchannel.
- cg_hold: fresh and renewed holds, width drops per offer, pass pattern of offers of four.
- cg_exempt: every exempt class passed.
- cg_reset: commands in flight at reset, reset length, offer in the first cycle after.
- cg_sched: outcome by position as the scheduler sees it, and offers per command by class.
- cg_tenant_permit: the permit of a tenant in each subchannel (0, 1, 2) against that tenant's
  demand in the offer it was given for (0, 1, 2), while the tenant mode is set, with the cross.
- cg_tenant_flag: the withheld flags of the two subchannels after each update, as the
  specification sets and clears them from the issue bus: neither, one (either subchannel), both
  set in the same cycle, and both with either one older.
- cg_tenant_event: a commit in which a tenant gains a class with the tenant mode set, a tenant
  reaching its limit (the ``reached`` pulse), a ramped limit rising, and a ramped limit rising
  for a tenant that gained a class at the latest commit.

- cg_rh_act: every activate by the hot mask of its bank and its outcome. Cold: pass,
  minimum-share pass, THROTTLE by other throttles, TIMING. Hot: pass, minimum-share pass, forced
  pass, THROTTLE with steering among its causes, THROTTLE by other throttles only, RAA, TIMING.
- cg_rh_bucket: for every rank while steering is in force, the permit closed and open, the
  bucket at its floor of -RH_BURST, and a dropped charge.
- cg_rh_ramp: the steps of the settings in force, the gap halved with a release pending, a
  release completed, a tightening applied at once, and a shorter RH_GAP halved toward.
- cg_rh_flag: a split flag cleared by a pass of its subchannel and by ``split_clear`` on its own
  activate.

The steering groups are sampled by the reference model, not inside the design. Its hot mask is
compared with ``hint_rh_hot_o`` in every cycle and its outcomes with the responses, so the states
it samples are those of the block.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bins
     - Hit by
   * - cg_rh_act cold_pass, cold_share, hot_pass, hot_share, hot_steered
     - rh_bound
   * - cg_rh_act cold_throttle, hot_throttle
     - rh_combined
   * - cg_rh_act cold_timing, hot_timing
     - rh_bound seed 2
   * - cg_rh_act hot_forced
     - rh_h4_defer, rh_h3_release
   * - cg_rh_act hot_raa
     - rh_stats, rh_settings seed 2
   * - cg_rh_bucket closed, open, at_floor, dropped
     - rh_bound, rh_h2_floor
   * - cg_rh_ramp halve, release_done, tighten, shorten
     - rh_settings, rh_h3_release
   * - cg_rh_flag pass
     - rh_combined, rh_h1_split
   * - cg_rh_flag split_clear
     - rh_h1_split, rh_combined

The tenant groups sample signals that never reach the ports (``tenant_if.allow``,
``cand_if.demand_tenant``, ``issue_if.split_out`` and the ramped limits of tq_tenant), so a probe
module, tq_tenant_cov_probe in dv/cov, is bound into tq_decide and samples them into
tq_tenant_cov. dv/cov/coverage.mk adds it to the RTL builds of tb_top only, and the netlist build
leaves it out.

Readings of the specification
-----------------------------

- All outputs are registered and the reset is synchronous, so in the first cycle with ``rst_n``
  low the outputs may still show the response to the offer three cycles earlier. We accept that
  or all zero in that cycle only. The design shows the registered response.
- ``sched_ca1_i`` is ignored for a one-cycle command, so the second word of its lane is not
  compared. The design carries it through unchanged.
- Under rule 5 a left-out activate goes back to its queue together with the commands of its bank
  behind it that were never offered. Commands of that bank that were left out are never dropped.
- An activate is a two-cycle command, so an activate in slot 0 after an activate in slot 7 of the
  same subchannel always overlaps on the CA bus, and scheduler obligation 1 forbids that offer.
  The requirement's pair of activates in the last slot of one cycle and the first slot of the next
  is therefore tested as slot 7 and slot 1 of one subchannel (tRRD across the boundary) and as
  slot 7 and slot 0 across the two subchannels. The forbidden offer itself is driven only by
  ``test_gate``'s ``test_slot7_spill``, which expects the bound checker to fire.
- With the reset values of TIMING, tFAW (32) is four times tRRD_S (8) and never binds on its
  own, so the tFAW leave-out is tested with programmed values.
- After a reset every bank is at RAAMMT, so the older case files that expected activates to pass
  just after reset are kept for the gate's unit testbench, and the top-level tests play their
  ``thr_*`` versions, which refresh the rank first.

- Steering restarts a starvation age at a tick when no candidate covered the bank "in cycles
  after the previous tick". The age lives in the gate, which sees a candidate in its decision
  cycle (C2), so the model counts the candidates decided in those cycles, that is the offers made
  two cycles earlier.
- A split flag kept through a ``split_clear`` by a ``split_out`` of the same cycle keeps the cycle
  it was first set in for the older-flag rule, since it has been held since.
- The interrupt table stops at bit 12. RH_MMT is taken as bit 13, the highest bit of INT_STATUS,
  as ``INT_RH_MMT`` of tq_pkg gives it.
- RH_HOT_BANKS and RH_FORCE give no access timing, so they are read only in a quiet spell, with
  the schedulers stopped and nothing in flight.

Formal proofs
-------------

We prove three properties of the command path with SymbiYosys: no activate breaks tFAW, tRRD_S or
tRRD_L, the gate keeps every bank's commands in order and passes exactly what it decides, and an
urgent refresh is never held back. Each proof wraps one unit (tq_faw_track, tq_gate or
tq_ref_guard) in a harness under ``dv/formal``. The harness instantiates the unit's interfaces,
drives their members from its own ports, which the solver treats as free inputs, and states the
property as immediate assertions over history registers of its own. ``make formal`` runs every
proof through ``scripts/run_test.sh``, which prints its PASS or FAIL line, and then
``dv/formal/formal_result.sh`` prints one line per proof with the result, the method and depth,
and the wall time that sby reports (for example ``formal_order: proved, unbounded (k-induction,
depth 1), 30 s``). The second script fails the target when it finds no result to read.

Every proof is unbounded. It is done by k-induction with the smtbmc engine and bitwuzla, and the
depth in the table below is the induction depth, which also bounds the base case. With yices or
boolector in place of bitwuzla, the induction step of ``formal_faw`` did not finish within 180 s
(the two were run side by side). A proof that fails, times out or ends undecided is reported as a
failure. The time-out is 1200 s, because ``formal_faw`` took 60 s alone but did not finish in
180 s inside a CI run with eight make jobs on eight cores.

Configuration
~~~~~~~~~~~~~

The proofs are built with two ranks per subchannel (``read_slang -D TQ_RANKS_PER_SUBCH=2`` in the
.sby scripts), so there are two subchannels of two ranks, eight bank groups and 32 banks per rank.
Every rank, bank group and bank of that build is driven. The four-rank build differs only in the
rank field width and the number of generated rank slices.

Each harness takes its ``cfg_if`` from ``tq_formal_cfg``, which stands in for the active-register
copy of tq_csr:

- The active registers reset to the register reset values.
- ``bucket_end`` is a free strobe, low in reset, so it covers every BUCKET_LEN. ``window_end`` and
  ``period_end`` are free but only with a bucket end, and ``bucket`` counts the bucket ends.
- A commit is a free request in a ``bucket_end`` cycle. The free fields below then take any value
  the sanitizer can produce, from the next cycle on, and keep it until the next commit.
- The sanitized ranges are assumed on the active registers themselves, so the induction never
  starts from a value out of range. Fields outside the table keep their reset values. None of the
  units under proof reads them.
- The first cycle is in reset. ``tq_formal_cfg`` assumes it and gives the harness a ``started``
  flag for the cycles after it.
- The free values of a commit come in one ``cfg_t`` input, of which only the fields of the table
  are taken. The tenant harnesses set ``BUDGET`` to take the budget fields as well (see
  `Tenant windows`_) and ``MAX_BUCKET_LEN`` to bound the length of a bucket.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Field
     - Range assumed
     - Read by
   * - TRRD_S, TRRD_L, TFAW
     - ``8 <= TRRD_S <= TRRD_L <= TFAW <= 255``
     - tq_faw_track
   * - TREFI
     - 64 to 65535
     - tq_ref_guard
   * - POSTPONE
     - 1 to 8
     - tq_ref_guard
   * - PULLIN
     - 0 to 8
     - tq_ref_guard
   * - PULLIN_TIMEOUT
     - 1 to 65535
     - tq_ref_guard
   * - RAAIMT, RAAMMT, REF_DEC
     - ``1 <= RAAIMT <= RAAMMT <= 511``, ``REF_DEC <= RAAMMT``
     - tq_ref_guard
   * - TEMP_HIGH
     - any
     - tq_ref_guard
   * - STARVE_BOUND
     - 16 to 65535
     - tq_gate

The sanitizer also raises STARVE_BOUND to ``ceil(1024 / Rmin)`` of the credit rates. The gate does
not read the rates, so we allow every value from 16 up, which includes those.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Proof
     - Harness
     - Scope
   * - ``formal_faw``
     - ``tq_formal_faw``
     - Both subchannels, both ranks, all eight bank groups. TIMING free with commits.
   * - ``formal_order``
     - ``tq_formal_gate``
     - Both subchannels, both ranks, candidate scopes over all 32 banks. STARVE_BOUND free with
       commits.
   * - ``formal_refresh_guard``
     - ``tq_formal_ref``
     - Both subchannels, both ranks, every bank group and bank address. REF_CFG0, REF_CFG1,
       RAA_CFG0, RAA_CFG1 and TEMP_HIGH free with commits.
   * - ``formal_refresh_gate``
     - ``tq_formal_gate``
     - As ``formal_order``, with the refresh assertions selected (``PROOF=1``).

Each harness drives the whole free set, and the table names the fields its unit reads.

What each harness assumes
~~~~~~~~~~~~~~~~~~~~~~~~~

Every harness holds ``rst_n`` low in the first cycle and leaves it free afterwards, so resets in
the middle of traffic are covered.

- ``tq_formal_faw`` stands in for the gate. Any lane may carry any command, and an activate may go
  in any slot at or after the ``first_slot`` that the tracker gave for its rank and bank group, at
  most one per rank and cycle.
- ``tq_formal_gate`` drives every candidate field freely (class, rank, scope, bank group, slot,
  CA words) and every permit freely: budget, credit and emergency permits, ``first_slot``,
  ``col_exempt``, ``act_block`` and the emergency level. It does not assume scheduler obligation
  1, so candidates of one offer may share banks. The proofs hold for any offer, and a legal
  scheduler is a special case.
- ``tq_formal_ref`` drives the issue-bus lanes with any class, rank, bank group and bank address,
  the ``stalled`` flags, and the temperature of both DIMMs (so the refresh interval may halve at
  any time).

Properties
~~~~~~~~~~

tFAW and tRRD (``formal_faw``). For every rank the harness keeps the last four activates, the
latest one and the latest one of every bank group, each as an age in DRAM clocks to slot 0 of the
present decision and the gap in force when it passed (TFAW, TRRD_S or TRRD_L). A commit therefore
never rescales a distance already running. The reset state enters as activates of age 0 with a gap
of 255 + 16, because offer 1 is decided two cycles after reset. For every activate on the issue bus
it asserts that the distance left of each gap is at most its slot, that is:

- the activate is at least tFAW after the fourth-latest one of its rank,
- it is at least tRRD_S after the latest one of its rank,
- it is at least tRRD_L after the latest one of its bank group.

Order and lanes (``formal_order``). The harness records the scopes left out in each of the last
three offers and asserts that:

- no candidate passes whose scope overlaps a leave-out of the last three offers,
- no candidate passes while an earlier candidate of its offer with an overlapping scope was left
  out,
- at most two candidates of a subchannel pass, and each is a valid candidate,
- nothing passes in reset or in offers 1 to 3,
- in the next cycle ``sched_accept`` equals the passes, and the PHY lanes carry exactly the passed
  candidates in offer order (CA words, rank and slot), lane 0 first, with no other lane valid.

Refresh never held (``formal_refresh_guard`` and ``formal_refresh_gate``). The guard harness
counts the refresh debt of every rank itself, from the rules of the interface specification,
section "Refresh debt", with the TREFI, PULLIN and TEMP_HIGH in force in each cycle. A tick every
tREFI (halved while the DIMM is hot, none in self-refresh) adds one, an REFab or the REFsb that
completes the set of four bank addresses pays one, and the debt is held between ``-PULLIN`` and 15.
In tq_ref_guard we assert that:

- the guard's debt equals the harness's count,
- a debt at or above the POSTPONE of the cycle before gives ``urgent``,
- ``col_exempt`` equals ``urgent``, so reads and writes are exempt exactly while the rank is urgent,
- once a rank is urgent it stays urgent until a refresh is paid, unless a commit raised POSTPONE.
  There is no time-out.

In tq_gate we assert that a refresh, refresh management or precharge candidate passes whenever it
is valid, is past the reset offers, is not held, has no earlier overlapping leave-out in its offer
and finds fewer than two earlier passes, whatever the permits are.

Together, and with scheduler rule 5 putting the refresh ahead of a left-out activate, a refresh
owed at the limit can be left out only by the reset offers, a hold, an earlier leave-out of its
scope or the width, never by a throttle.

Induction lemmas
^^^^^^^^^^^^^^^^

Each harness asserts extra facts about the unit's internal state, reached by hierarchical names,
so that the induction closes at depth 1 or 2. They are proved like every other assertion.

- ``tq_formal_faw`` asserts that each tracker distance (``faw_q``, ``rrds_q``, ``rrdl_q``) equals
  the distance its history leaves. The first slots are formed from these in one cycle, so they need
  no lemma of their own.
- ``tq_formal_ref`` asserts that the guard's tREFI timer, self-refresh flag and set of same-bank
  refreshes equal its own.
- ``tq_formal_gate`` asserts that the gate's reset window (``reset_phase`` and its count) is exactly
  offers 1 to 3 after reset, and that the hold countdown of every bank follows the latest of its
  leave-outs in the last three offers.

The history of the faw harness is written with constant indices only. Indexing it by the lane's
rank and bank group made the solvers stall on the induction step.

Results
~~~~~~~

Times are the wall-clock seconds that sby reports in one run of
``taskset -c 4,5 make BUILD=build_formal formal``, held to two cores of the shared machine. Each
proof runs its base case and its induction step as two processes, and the whole target took
129 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Method
     - Depth
     - Time (s)
     - Result
   * - ``formal_faw``
     - k-induction
     - 1
     - 60
     - proved
   * - ``formal_order``
     - k-induction
     - 1
     - 31
     - proved
   * - ``formal_refresh_guard``
     - k-induction
     - 2
     - 7
     - proved
   * - ``formal_refresh_gate``
     - k-induction
     - 1
     - 25
     - proved

We checked that each proof fails on a broken copy of the RTL or of the harness. The RTL copies were
run with the proof's own script, and each failed its induction step, so ``make formal`` would report
it. That shows the proof cannot pass with the fault, not that a trace from reset reaches it. The
harness copy was run as a bounded check and gave a counterexample from reset, which also shows
that commits happen in the proofs.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Broken copy
     - Proof
     - Failing assertion
   * - tq_faw_rank starts a new tFAW entry with the tRRD_S distance
     - ``formal_faw``
     - tFAW distance equals its history (induction)
   * - tq_gate_hold holds for 2 offers instead of 3
     - ``formal_order``
     - hold countdown follows the leave-outs (induction)
   * - tq_gate_pick counts PREpb with the throttled kinds
     - ``formal_refresh_gate``
     - refresh-class candidate passes (induction)
   * - tq_ref_rank compares the debt with ``>`` POSTPONE
     - ``formal_refresh_guard``
     - urgent at POSTPONE (induction)
   * - harness without the raised-POSTPONE condition, bounded to 8 steps
     - ``formal_refresh_guard``
     - urgent until paid, at step 3: a commit raises POSTPONE above the reset debt

Simulation
~~~~~~~~~~

Each property is also written as concurrent SVA in a bound checker, so it runs in every
simulation with assertions on:

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - Assertions
   * - ``tq_formal_props_faw``
     - tq_faw_track
     - fifth activate after tFAW, tRRD_S, tRRD_L (each from the values in force when the
       earlier activate passed, and from the reset state), one activate per rank and cycle
   * - ``tq_formal_props_gate``
     - tq_gate
     - no pass over a hold or an earlier leave-out, two passes at most, a pass is a candidate,
       no pass in offers 1 to 3, responses and PHY lanes are the passes in offer order, quiet
       ports in reset, refresh-class passes
   * - ``tq_formal_props_ref``
     - tq_ref_guard
     - urgent at POSTPONE, ``col_exempt`` equals ``urgent``, urgent stays until a refresh is paid
   * - ``tq_formal_props_tenant``
     - tq_decide
     - for every tenant: the two permits within the headroom, both 2 while unbound, plain passes
       of a cycle within ``max(0, L(t) - S(t))``, plain passes of the window within the limit
       behind the latest one (see `Tenant windows`_)

The gate's properties and the order and refresh harnesses take the expected responses, PHY lanes
and leave-out history from one reference module, ``tq_gate_model``, so the simulation checker and
the proofs state the order rule once. The tFAW, refresh, steering and tenant-window harnesses drive
the issue bus from one module of free lanes, ``tq_formal_issue``.

The checkers run in the four-rank build that the testbenches use, with whatever the tests commit.
The first cycle after reset shows the reset configuration, so the refresh checks start one cycle
later, and a commit that raises POSTPONE may end ``urgent`` without a payment, as in the proof.

Limits
~~~~~~

- The proofs use the two-rank build. The four-rank build generates the same rank slices with a
  wider rank field, so we expect no difference, but it is not proved.
- Register fields other than those in the configuration table keep their reset values. The units
  under proof do not read them.
- The broken RTL copies above fail the induction step. We have not shown with these harnesses
  that a fifth activate at exactly tFAW is reachable. The reset distance puts it some 38 steps
  deep, beyond a bounded check of reasonable length.
- Per-bank order across a replay also needs scheduler obligations 2 and 4. The proof covers the
  gate's part, the hold and the in-offer order, and the protocol model covers the rest.

Budget pooling
~~~~~~~~~~~~~~

The pool proof (``make formal_pool``, also part of ``make formal``) shows the conservation sum of
the interface specification, section "Budget pooling", on a ring of three tq_pool instances.
The harness ``tq_formal_pool`` connects the three units through hops of its own and drives every
other input freely. The sum is taken as the sum of ``E - PWR_LIMIT`` over the instances plus the
free budget of every token in a unit's input register or pipeline, on a unit output or in a hop
stage, and it must never be above 0.

The harness assumes:

- PWR_LIMIT and the pool registers of each instance take any value at the start and are held for
  the whole trace. POOL_STEP is at least 1, POOL_ROUND at least 15 and POOL_LEASE at least
  POOL_ROUND, as the sanitizer gives them. POOL_ENABLE is free per instance and exactly one
  instance has POOL_CTRL.MASTER set.
- A hop passes a flit on in the cycle it leaves the unit or one cycle later, keeps the order of
  flits and may lose any flit. A flit of another type may take an idle slot. A unit decides on a
  flit in the cycle after it arrives and sends it on three cycles after that, so a trip round the
  ring takes at most 15 cycles, which is why POOL_ROUND starts at 15.
- Each tq_pool is in reset in the first cycle and may be reset alone in any later cycle. The
  measurement, valid and bound inputs are free in every cycle.

The proof is split into tasks of ``dv/formal/pool.sby``. Each task takes the assertions of the
tasks above it in the table as assumptions, so none of them is assumed without being proved.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Task
     - Proves
   * - ``unit``
     - For one tq_pool with free flits at its input (``tq_formal_pool_alone``), the state lemmas
       of ``tq_formal_pool_unit`` and the port checks of ``tq_formal_pool_ports``. The lemmas
       give ``E - PWR_LIMIT`` as ``B - Lt`` or the floor in rejoin, the bounds on B, Lt and C,
       that B is 0 after POOL_LEASE idle cycles and Lt after POOL_LEASE + POOL_ROUND, that a
       visit holds the token in the pipeline and never raises ``E - PWR_LIMIT`` plus the token's
       F. The port checks cover the input register, the three cycles from the decision to the
       ring output, the limit, and the events and state one cycle late.
   * - ``track``
     - On the ring, that at most one token exists, that only the units which took the token
       issued last (the current units) hold borrowed budget, that while the token lives every
       current unit sees it again within 15 cycles, and that every current unit has taken the
       token at most 14 cycles before every current borrower. From these, lent budget returns
       and rejoin ends only when no token lives and no current unit has borrowed.
   * - ``share``
     - That each current unit holds a share of the budget (``tq_formal_pool_share``) of at least
       its ``E - PWR_LIMIT``, and every other unit a share of 0. A visit sets the unit's share to
       its new ``E - PWR_LIMIT`` and moves the difference to the token's share.
   * - ``balance``
     - That the token's share is at least its F and that the shares add up to 0 or less
       (``tq_formal_pool_balance``).
   * - ``lemma``
     - For any values, that shares bounded as above give a sum over the current units and the
       token of 0 or less (``tq_formal_pool_sum``).
   * - ``sum``
     - The sum over the current units and the token, and the sum over all three units and every
       token, are never above 0.
   * - ``reach``
     - A bounded run from reset that must fail its one assertion. It finds a trace in which a
       lend, a borrow, a recall and a lease expiry happen, the token is lost on a hop while budget
       is borrowed, the master issues a new token, and an instance is reset in the middle of a
       visit.

In the track, share, balance and sum tasks the arithmetic of the visit is cut (``cutpoint`` on the
visit's new B, Lt, C, F and R). The state lemmas of the unit task, taken as assumptions, then stand
for the visit. We split the sum in this way because bitwuzla did not finish the induction step on
the sum itself within 15 minutes, nor yices, boolector or z3 within 3 minutes. The sum counts the
free budget of the token once, which is exact because the track task proves that at most one token
exists. The reach run keeps the real visit and takes none of the lemmas of the other tasks as
assumptions. It narrows the search to POOL_LEASE = POOL_ROUND = 15, one register setting (base
10 W, floor 2 W, step 250 mW, margin 500 mW, borrow limit 4 W), unit 0 as the master and hops
without a stage. After the first cycle a unit is reset only in a visit of a token issued after the
loss. Measurements and losses stay free. The run uses smtbmc with yices and checks steps 105 to 109,
because with free resets and ABC's bmc3 from step 100 it took up to ten minutes.

Results
^^^^^^^

Times are the wall-clock seconds that sby reports in one run of ``make formal_pool`` on the shared
machine while other jobs kept its load between 11 and 17 on eight cores. Every task ran on the RTL
with the registered ring input. The whole target took 964 s of wall time and 621 s of CPU time.

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Depth
     - Time (s)
     - Result
   * - ``formal_pool_unit``
     - k-induction
     - 3
     - 203
     - proved
   * - ``formal_pool_track``
     - k-induction
     - 1
     - 23
     - proved
   * - ``formal_pool_share``
     - k-induction
     - 1
     - 16
     - proved
   * - ``formal_pool_balance``
     - k-induction
     - 1
     - 211
     - proved
   * - ``formal_pool_lemma``
     - k-induction (no state)
     - 1
     - 17
     - proved
   * - ``formal_pool_sum``
     - k-induction
     - 1
     - 18
     - proved
   * - ``formal_pool_reach``
     - bounded, expected to fail
     - 110, from step 105
     - 19
     - trace found at step 106

In the trace of the reach run the master issues the token at step 46 and lends at step 48. Unit 1
lends at step 52, unit 2 borrows at step 56, and the master recalls at step 60. Unit 1 lends again
at step 64 and unit 2 borrows again at step 68. The token is lost on the hop after unit 2 at step
69 while unit 2 holds its loan, and unit 2's lease expires at step 82. The master issues a new
token at step 104 and is reset in the visit of that token at step 105. The run checks steps 105 to
109 only. The flags it asserts on stay set once reached, so a trace found earlier also shows at
step 105. The reach time in the table is from a later run of the task alone, at a load of about 13
on eight cores. No shorter trace exists, because the master cannot issue again until 45 idle
cycles (POOL_LEASE plus twice POOL_ROUND) after its last take.

Fault injection
^^^^^^^^^^^^^^^

Each fault was put into a copy of the RTL, or of the harness for the last three rows, and run with
the proof's own script. Every RTL fault fails the unit task, so ``make formal_pool`` fails on it.
The RTL faults were run before the ring input was registered, and the steps given for them are
from that RTL. The trip bound was run again on the present harness.
For the first two we also ran a bounded check from reset of the sum alone on the ring, with the real
visit and the narrowed search of the reach run, to show that the fault breaks the sum itself.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Broken copy
     - Task
     - Failing assertion
   * - tq_pool restores Lt at ``Q >= POOL_LEASE`` instead of ``POOL_LEASE + POOL_ROUND``
     - ``unit``
     - restore flag set exactly above ``POOL_LEASE + POOL_ROUND`` (induction). From reset the
       sum is above 0 at step 54, after the token is lost with budget borrowed.
   * - tq_pool_visit borrows without taking the amount from F
     - ``unit``
     - a visit never raises ``E - PWR_LIMIT`` plus F (induction). From reset the sum is above 0
       at step 43.
   * - tq_pool issues a token at ``Q >= POOL_LEASE + POOL_ROUND``
     - ``unit``
     - issue only at ``Q >= POOL_LEASE + 2 x POOL_ROUND`` (induction)
   * - tq_pool drops B at ``Q >= POOL_LEASE + POOL_ROUND``
     - ``unit``
     - lease flag set exactly above POOL_LEASE (induction)
   * - tq_pool leaves rejoin at the first token after reset
     - ``unit``
     - rejoin ends only as the specification gives, from reset at step 2
   * - harness with a trip bound of 14 cycles (and POOL_ROUND from 14)
     - ``track``
     - a current unit sees the token again within the trip (induction)
   * - harness whose visit leaves the unit's old share out of the token's share
     - ``balance``
     - the shares add up to 0 or less (induction)
   * - lemma that allows each current ``E - PWR_LIMIT`` 1 mW above its share
     - ``lemma``
     - the sum over the current units and the token is 0 or less (counterexample)

Limits
^^^^^^

- The registers never change. Register writes, enabling and disabling (drain) and the exception
  of the specification for a base written below the loan are not covered.
- The ring has three instances and hops of at most one stage, so POOL_ROUND values of 8 to 14,
  which the register allows, are not covered. Longer hops need a larger POOL_ROUND and change
  only the constants of the track lemmas, but that is not proved.
- Free budget lost when the token is dropped only lowers the sum. The proof does not show that
  the budget is ever given back to the instances, or that a new token ever comes, except in the
  one trace of the reach run.

Tenant windows
~~~~~~~~~~~~~~

The tenant proof (``make formal_tenant``, also part of ``make formal``) shows the permit rule of
the interface specification, section "Tenant activate budgets (tq_tenant)", on the units that
hold it together: tq_cmd_tap, tq_act_budget, tq_tenant and tq_gate. The harness
``tq_formal_tenant`` instantiates tq_decide itself, and tenant.sby cuts the outputs of its tFAW
tracker, refresh guard, CAS limiter and energy credit (``cutpoint``), so the gate takes
``first_slot``, the read and write credits, the energy credit, ``col_exempt`` and ``act_block``
freely in every cycle. The script asserts that exactly eight wires are cut, so a rename inside
tq_decide stops the proof build. The harness drives the scheduler offers at the tap, request
classes included, the emergency level and the ramped rank, subchannel and channel limits of the
loop, all freely. Every rule is proved on two builds with two ranks per subchannel: four tenants
(``-D TQ_TENANTS=4``, as in the reduced layout build) and eight, the default. Each proof is for a
tenant chosen freely in the first cycle and then held, so it covers every tenant of its build.

The active registers come from ``tq_formal_cfg`` as in the other proofs, with ``BUDGET`` set, so
a commit at any bucket end may also bring any of the budget fields:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Field
     - Range assumed
     - Read by
   * - MODE
     - any of the five bits
     - tq_tenant
   * - BUCKET_LEN
     - 4 to 256
     - tq_tenant (the ceiling ``4W``)
   * - RAMP.ACT_STEP
     - 1 to 65535
     - tq_tenant
   * - TENANT_MAP
     - any
     - tq_cmd_tap, tq_tenant
   * - TENANT_ACT_LIMIT0 to 3, or 0 to 7
     - 1 to 16384, which holds every sanitized value (at most ``4C``)
     - tq_tenant
   * - MIN_SHARE, EMER_ACT_LIMIT
     - any
     - tq_act_budget
   * - STARVE_BOUND
     - 16 to 65535
     - tq_gate

Bucket ends stay free strobes, independent of BUCKET_LEN, except that no bucket lasts longer
than 256 cycles (the size of the unit's bucket counts), so every BUCKET_LEN and every change of
it is covered.

A plain pass is an activate on the issue bus that is neither forced (``forced`` clear on its
lane) nor under its rank's minimum share (``min_share_ok`` of its rank set in the cycle of the
decision). ``L(t)`` is the ramped limit of the tenant in force in cycle ``t`` (``limit`` of
tq_tenant, which includes the restart on a gained class), ``S(t)`` the window sum after cycle
``t``, which ``tenant_if.sum`` shows in cycle ``t + 1``, and the tenant is bound in cycle ``t``
unless MODE.TENANT is clear and ``L(t) >= 4W``. The harnesses share the tenant under proof,
its limit and its headroom through ``tq_formal_tenant_room``. The tasks of dv/formal/tenant.sby
are below. ``step_eight``, ``window_eight`` and ``reach_eight`` are the same on the eight-tenant
build.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Task
     - Method
     - Property
   * - ``step``
     - k-induction, depth 1
     - For every cycle ``t`` in which the tenant is bound, ``allow[0][u] + allow[1][u] <=
       min(4, max(0, L(t) - S(t)))`` in cycle ``t + 1``, and the plain passes of tenant ``u`` in
       cycle ``t + 1`` are at most ``max(0, L(t) - S(t))``. In a cycle after one in which it is
       unbound, both permits are 2.
   * - ``window``
     - k-induction, depth 1, buckets of 1 to 256 cycles
     - On tq_tenant alone (harness ``tq_formal_tenant_window``), with a free issue bus and the
       step property assumed: ``tenant_if.sum`` equals the harness's own window sum of the
       tenant's activates, and the plain passes of the tenant in the window never exceed
       ``L(t)`` of the cycle ``t`` before its latest plain pass.
   * - ``reach``
     - bounded, 16 steps, buckets of 1 to 4 cycles, must fail
     - Fails once a plain pass takes the window sum exactly to the limit, which shows on a trace
       from reset that the bound of ``step`` is met with equality.

Over a window the step property gives the bound of the specification: the plain passes of a
tenant in the window never exceed the limit behind the permits of its latest plain pass. If that
pass is in cycle ``t + 1``, the plain passes of the window after it are at most the plain part of
``S(t)`` plus those of cycle ``t + 1``, so at most ``L(t)``, and the count only falls until the
next plain pass. The ``window`` task proves this on the unit itself. The harness keeps its own
counts by age, newest bucket first, and registered sums of the counts younger than each age. A
bucket end shifts both by one place and only adds, so each helper invariant follows from its own
value in the cycle before. The helpers, all proved as assertions, are: every count equals the
unit's count of the bucket that many back, a plain count never exceeds its count, every prefix is
the one before plus its count, a plain prefix never exceeds its prefix, and no prefix can wrap. A
sum over the unit's circular buffer did not close in ten minutes with any solver here. Properties
read through one adder chain over the counts closed in 167 s, so they read the last prefix
instead. The step property needs no such lemma, because it takes the headroom from the unit's own
readout.

Results
^^^^^^^

Times are the CPU seconds of one run of ``make formal`` (``build/logs/*.time``) on the shared
machine, with two layouts running on its eight cores.

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Depth
     - Time (s)
     - Result
   * - ``formal_tenant_step``
     - k-induction
     - 1
     - 8
     - proved
   * - ``formal_tenant_window``
     - k-induction
     - 1
     - 13
     - proved
   * - ``formal_tenant_reach``
     - bounded, must fail
     - 16
     - 24
     - failed at step 6, as required
   * - ``formal_tenant_step_eight``
     - k-induction
     - 1
     - 11
     - proved
   * - ``formal_tenant_window_eight``
     - k-induction
     - 1
     - 30
     - proved
   * - ``formal_tenant_reach_eight``
     - bounded, must fail
     - 16
     - 28
     - failed at step 6, as required

Each broken copy below failed the task that its row names: the first three in the induction step
of ``step``, the next two in that of ``window``, and the last in a bounded run of ``window``. The
first was also run as a bounded check from reset and failed at step 3: a commit in step 1 gives the
tenant a class with the tenant mode set, its limit restarts at its window sum (0) in step 2, and
the permits of step 3 still come from the old limit. These copies were run on the four-tenant
build, before the harness was built on tq_decide, and have not been run again since.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Broken copy
     - Failing assertion
   * - tq_tenant forms the headroom from the ramp register ``limit_q`` and misses the restart on
       a gained class (the plan's rule before case T3)
     - the two permits within the headroom, and the plain passes within it
   * - tq_gate_pick checks the second activate of a tenant against ``allow >= 1``
     - the plain passes within the headroom
   * - tq_tenant lets tenant 3's permits ignore the headroom (the harness before the free tenant
       proved this copy)
     - the permit and plain-pass assertions of ``step``, with tenant 3 in the trace
   * - tq_act_window never subtracts the oldest bucket
     - the window sum readout of ``window``
   * - tenant 3's window never counts
     - the per-age count helper and the readout of ``window``, with tenant 3 in the trace
   * - the harness assumes the step rule with one activate of slack
     - the plain-pass bound of ``window``, run bounded to 8 steps, at step 4 from reset

Limits
^^^^^^

- The proof covers every tenant of the four-tenant and eight-tenant builds with two ranks per
  subchannel. Builds of other tenant counts are not proved.
- ``L(t)`` is the unit's own ramped limit. The proof shows that the permits and the passes
  respect it, not that the ramp follows the specification. The ramp is checked in simulation by
  tq_tenant_chk, the unit bench test_tenant and the directed top-level tests.
- The checker tq_formal_props_tenant also asserts the window property in every top-level run
  (see `Simulation`_).

Coverage
--------

We measure code coverage of the RTL on the top-level testbench (tb_top), because only there do
all units run together against their models. The top-level simulation of dv/tb/top.mk is built
with ``--coverage-line`` on top of the usual ``--coverage-user`` and with the bound checkers of
rtl/tq_chk.f, so the runs of ``make test`` give the data and no run is made for coverage alone.
Toggle coverage is not collected.

Runs
~~~~

- Every run of every ``test_top_*`` target except ``test_top_delayed`` writes
  ``$(BUILD)/top/cov/<test>_<seed>.dat`` when it ends. A failing run stops before it writes
  its file.
- dv/cov/coverage.mk gives each of these targets an order-only prerequisite
  ``cov_clear_<test>`` that removes the test's data files before its runs start. A file left
  from an earlier make therefore never reaches the merge, also under ``make -j``.
- ``make coverage`` depends on every top-level test and merges exactly the data files of their
  runs, with the names taken from the seed lists. Inside ``make ci`` it uses the runs of
  ``make test``. Called on its own, it runs every top-level test first.
- The runs listed in dv/known_issues.txt (pwr_cap_acts_clean and pwr_cap_lull) fail, write no
  data file and are left out. Every other run must have left its data file.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Passes when
   * - coverage_runs
     - Every run that is not a known failure left its data file, and at least one file is
       merged. The line gives the number of runs merged and of known failures left out.
   * - coverage_lines
     - At least 90 % of the RTL lines are hit.
   * - coverage_branches
     - At least 90 % of the RTL branch arms are hit.
   * - coverage_points
     - Every bin of the test-plan covergroups is hit.

Each check prints ``PASS: name (figure)`` or ``FAIL: name (figure)``, and the target fails if any
of them fails. When a data file is missing, the figures of the other runs are still merged and
printed. A missing tool, an unreadable data file or a malformed exclusion is reported as a FAIL
line and fails the target as well.

How the figures are counted
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only files under rtl/ count, less rtl/chk/. The testbench, the checkers and the Verilator
standard library are measured but ignored. Points of one source location are added up over
every instance of the module, so a line of tq_faw_rank counts once, not once per rank.

- Lines are taken from the line range of every statement block and every if or else arm.
  A line is hit only when every block that reaches it was hit at least once. A one-line
  ``if (c) x = y;`` therefore counts as missed while its arm has never been taken.
- Branches are the if and else arms, including the implicit else of an if without one, the
  two arms of every ``?:``, every case item and every elsif arm. Verilator files case items
  and elsif arms as line points, so the script counts them as branches as well.

dv/cov/cov_check.py reads the merged file, prints a table per file and the totals, and writes
the same table to ``$(BUILD)/cov/report.txt`` together with every point that was not hit.
``$(BUILD)/cov/annotate`` holds the sources annotated by ``verilator_coverage``.

Exclusions
~~~~~~~~~~

dv/cov/exclusions.txt holds one exclusion per line as ``file<TAB>place<TAB>reason``. The
place is a line, a line range or a text fragment between slashes that must be found on exactly
one line of the file. A suffix such as ``:cond_then`` narrows it to one kind of point on that
line. We anchor by text so that an edit above the code does not move the exclusion.

We exclude only code that the design cannot reach. The script fails the checks when an
exclusion has no reason, matches no point, or matches a point that was hit, so a wrong reason
shows up as soon as a test reaches the code.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - File
     - Point
     - Reason
   * - rtl/csr/tq_csr.sv
     - default arm of the control-page read
     - A control-page read reaches the case only for index 0 to 7, and every one of them has
       its own arm.
   * - rtl/csr/tq_csr_sanitize.sv
     - default arm of the state register
     - state_e has eight values in three bits, and every one has its own arm.
   * - rtl/cas/tq_cas_credit.sv
     - clamp of ``charge`` to MAX_CHARGE
     - The charge counts reads or writes among the two lanes of one subchannel, so it never
       exceeds MAX_CHARGE (NUM_PASS).
   * - rtl/loop/tq_cap_combine.sv
     - step above THERM_STEPS
     - tq_therm_step never gives a step above 4, because the highest threshold met is at most
       4 and the safe step is clamped to 4.
   * - rtl/gate/tq_gate.sv
     - epoch length of 1
     - starve_bound resets to 1024 and the sanitizer raises every committed value to at least
       16, so the bound divided by 4 is never 0.

Results
~~~~~~~

The measured figures are in the README, section "Measured results". ``make coverage`` writes the
table of every file and the list of points not hit to ``$(BUILD)/cov/report.txt``.

In our run of ``make BUILD=build_flow coverage`` the points not hit fell into these groups:

- Early ``return`` arms. Verilator 5.052 does not count an if arm whose statement is a
  ``return``, so the early returns of the allow functions of tq_act_budget and tq_act_split and
  of ceiling_at_reset in tq_cap_combine read 0 whether they were taken or not. We count them as
  missed all the same, because the figures are never corrected by hand.
- Register paths that no top-level test uses: reads of CLAMP_FLAGS1, CLAMP_COUNT and the
  reciprocal word and writes of CLAMP_FLAGS1 and CLAMP_COUNT (tq_csr), and the telemetry power
  readout of tq_stats.
- The ``level == 0`` arms of both level functions of tq_ref_guard.
- Saturations and clamps that no test drives to the limit: the refresh debt at DEBT_MAX and the
  pull-in floor (tq_ref_rank), the energy accumulator and the mW clamp (tq_energy_conv), the
  period sum and mean clamps (tq_cap_mean), the setpoint clamp (tq_cap_pi), a limit of zero
  raised to one (tq_cap_combine), the quiet timer (tq_telem_check), the idle count
  (tq_therm_pd) and the upper clamp of the sanitizer.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are the bins of the covergroups in tq_cmd_cov.svh, listed in
dv/cov/cover_points.txt. The script reads them from the same merged file. The covergroups of
the register model (cg_access and the others) also appear in the data, but they belong to the
register testbench and are not checked here. Cross bins count like any other bin.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Covergroup
     - Bins
     - Test-plan entry
   * - cg_pass
     - 507
     - class x slot x rank of every command on the PHY, with the cross
   * - cg_outcome
     - 21
     - outcome by candidate position
   * - cg_act_pair
     - 5
     - activate pairs across the offer boundary
   * - cg_hold
     - 17
     - fresh and renewed holds, width drops, pass pattern of full offers
   * - cg_exempt
     - 12
     - every exempt class passed
   * - cg_reset
     - 9
     - commands in flight at reset, reset length, offer at release
   * - cg_sched
     - 77
     - outcomes and replays as the scheduler sees them
   * - cg_tenant_permit
     - 26
     - tenant permit 0, 1, 2 against the tenant's demand 0, 1, 2, per subchannel, with the cross
   * - cg_tenant_flag
     - 6
     - withheld flags of the split: neither, either one, both set in one cycle, either one older
   * - cg_tenant_event
     - 4
     - gained class, tenant at its limit, ramp rising, ramp rising after a gained class

The tenant groups are sampled by the probe bound into tq_decide, described with the cover point
list near the start of this plan. In our runs of tenant_window (seeds 1 to 4) every bin of
cg_tenant_permit and cg_tenant_flag and the bin ``at_limit`` were hit. ``gained_class``,
``ramp_rise`` and ``ramp_after_gain`` are meant for tenant_remap and tenant_mode_clear, which
commit a class to a new tenant and clear the tenant mode, and were not yet run with the probe.

The bin ``cg_reset.cp_in_flight.many`` (5 to 8 commands in flight at reset) is hit by few runs.
In our run these were reset_mid_traffic, ref_reset and ref_watchdog with seed 2 and both seeds of
stats_reset, so a change to those seeds can leave it unhit. An exclusion line of the form
``cover<TAB>regex<TAB>reason`` can waive a bin that the design cannot produce. There is none
today, and a waived bin that is hit fails the check.

Limits
~~~~~~

- The register testbench (dv/tb_reg) and the unit testbenches are not part of the figures.
  Register paths that only they reach show up as missed here.
- Line numbers in the data are those of the sources at build time. The model is rebuilt when
  any source changes, but an edit during the runs will make the annotation drift.
- The model starts from random values (``--x-initial unique``), so combinational code can be
  hit once before the first reset. The clamp of the safe step in tq_therm_step shows as hit
  for that reason only, and it is not excluded.
- Expression coverage (``--coverage-expr``) and toggle coverage are not collected, so a term of
  a logic expression that never decided its result is not seen.
