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
       per rank for minimum-share passes above the rank level).
     - outcomes by position
   * - min_share
     - 1-2
     - A channel limit of 8 to 16 with a minimum share of 3 to 6: no activate throttled while its
       rank holds fewer than the share in its window.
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
     - Read, then write, caps at random rates and depths: passes never run more than the depth
       ahead of the rate, the measured rate reaches 85 % of the cap, and a burst reaches the depth.
     -
   * - mode_change
     - 1
     - All 20 ordered pairs of budget, bandwidth cap, power cap, thermal and emergency under
       saturating traffic: no window after a change holds more than the old limit plus one ramp
       step per bucket (design-review case R7 included).
     -
   * - starve
     - 1-2
     - Each throttle in turn with STARVE_BOUND 64 or 80: no command throttled again once the
       bound has passed since its first throttle leave-out, and forced passes occur.
     -
   * - transparency_modes
     - 1-2
     - MODE 0xF with no limit binding: 0 delayed and 0 throttled.
     -
   * - ref_throttle_modes, ref_pullin, ref_urgent_exempt, ref_raa, ref_watchdog, ref_temperature,
       ref_reset
     - 1-2
     - The refresh guard at the ports: refresh and precharge never withheld under every throttle,
       pull-in into stalls and its time-out, urgent with no time-out (S4), RAAMMT blocks after
       reset and in traffic (S1), the watchdog catching a scheduler that ignores urgent, the
       halved interval while a DIMM is hot or lost (R9), resets of the block in traffic; the three
       refresh hints compared with a model every cycle.
     -
   * - pwr_cap
     - 1-2
     - Steps of PWR_LIMIT down and up, clean telemetry (seed 1) and 10 % corrupted samples
       (seed 2): settling within 3 % in 64,000 cycles and overshoot under 5 %, on the
       testbench's DRAM power model.
     -
   * - pwr_fallback, pwr_emergency, pwr_thermal, pwr_corner_ref, pwr_corner_stuck, pwr_pd_hint
     - 1-2
     - Fallback after a dropout and a bad run, emergency latency over random pin phases, thermal
       steps with hysteresis and loss, power cap to emergency with refresh at its limit, telemetry
       stuck at full scale and recovering, and idle-rank power-down hints.
     -
   * - stats_counters, stats_access, stats_wrap, stats_telem, stats_log, stats_irq, stats_reset
     - 1-3
     - Every counter against its real source, access timing and wait states, the wrap of every
       counter, the event log with its codes, overflow and emptying, every interrupt cause at
       ``irq_o``, and reset of the block while counting.
     -
   * - top_delayed
     - all runs
     - Sums the delayed count of every run of the suite; the total must be 0.
     -

Cases that break the scheduler obligations on purpose (candidates of one offer with
overlapping scopes, needed for ORDER) are marked ``illegal`` and run with ``$assertoff``, because
the bound checker of the gate asserts those obligations. Every other case runs with the
assertions on.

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

The covergroups are in tq_cmd_cov.svh and are read from the coverage files with
``make top_cov``.

- cg_pass: class x slot x rank of every command on the PHY.
- cg_outcome: outcome by candidate position, possible pairs only.
- cg_act_pair: an activate in slot 0 after one in slot 7 of the previous offer, same rank after a
  pass or a leave-out, same bank while held, other rank, other subchannel.
- cg_hold: fresh and renewed holds, width drops per offer, pass pattern of offers of four.
- cg_exempt: every exempt class passed.
- cg_reset: commands in flight at reset, reset length, offer in the first cycle after.
- cg_sched: outcome by position as the scheduler sees it, and offers per command by class.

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
  same subchannel always overlaps on the CA bus. The pair is offered only in directed cases, where
  the second is left out.
- With the reset values of TIMING, tFAW (32) is four times tRRD_S (8) and never binds on its
  own, so the tFAW leave-out is tested with programmed values.
- After a reset every bank is at RAAMMT, so the older case files that expected activates to pass
  just after reset are kept for the gate's unit testbench, and the top-level tests play their
  ``thr_*`` versions, which refresh the rank first.

Formal proofs
-------------

We prove three properties of the command path with SymbiYosys: no activate breaks tFAW, tRRD_S or
tRRD_L, the gate keeps every bank's commands in order and passes exactly what it decides, and an
urgent refresh is never held back. Each proof wraps one unit (tq_faw_track, tq_gate or
tq_ref_guard) in a harness under ``dv/formal``. The harness instantiates the unit's interfaces,
drives their members from its own ports, which the solver treats as free inputs, and states the
property as immediate assertions over history registers of its own. ``make formal`` runs every
proof and reports each through ``scripts/run_test.sh``.

Every proof is unbounded. It is done by k-induction with the smtbmc engine and yices, and the
depth in the table below is the induction depth, which also bounds the base case. A proof that
fails, times out (300 s) or ends undecided is reported as a failure.

Configuration
~~~~~~~~~~~~~

The package sizes are kept (two subchannels of four ranks, 32 banks), but the harnesses drive only
ranks 0 and 1 of each subchannel. The other two ranks see no command at all. The register values
are constants of each harness's ``cfg_if``, so no commit happens during a proof.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Proof
     - Harness
     - Configuration and cut
   * - ``formal_faw``
     - ``tq_formal_faw``
     - TFAW 40, TRRD_S 8, TRRD_L 12 DRAM clocks. Both subchannels, all eight bank groups.
   * - ``formal_order``
     - ``tq_formal_gate``
     - Candidate scopes limited to banks 0 to 3. STARVE_BOUND 16. Both subchannels.
   * - ``formal_refresh_guard``
     - ``tq_formal_ref``
     - TREFI 8 cycles, POSTPONE 2, PULLIN 2, EXEMPT_TIMEOUT 3. Both subchannels.
   * - ``formal_refresh_gate``
     - ``tq_formal_gate``
     - As ``formal_order``, with the refresh assertions selected (``PROOF=1``).

TFAW is set above four times TRRD_S, because otherwise tRRD_S alone keeps a fifth activate out of
the window and the tFAW check would never bind.

What each harness assumes
~~~~~~~~~~~~~~~~~~~~~~~~~

Every harness holds ``rst_n`` low in the first cycle and leaves it free afterwards, so resets in
the middle of traffic are covered.

- ``tq_formal_faw`` stands in for the gate. Any lane may carry any command, and an activate to
  rank 0 or 1 may go in any slot at or after the ``first_slot`` that the tracker gave for its rank
  and bank group, at most one per rank and cycle.
- ``tq_formal_gate`` drives every candidate field freely (class, rank 0 or 1, scope, bank group,
  slot, CA words) and every permit freely: budget, credit and emergency permits, ``first_slot``,
  ``col_exempt``, ``act_block`` and the emergency level. It does not assume scheduler obligation
  1, so candidates of one offer may share banks. The proofs hold for any offer, and a legal
  scheduler is a special case.
- ``tq_formal_ref`` drives the issue-bus lanes of ranks 0 and 1 with any class, bank group and
  bank address, the ``stalled`` flags, and the temperature of both DIMMs (so the refresh interval
  may halve at any time).

Properties
~~~~~~~~~~

tFAW and tRRD (``formal_faw``). The harness keeps, for every rank, the ages of the last four
activates and of the latest activate of every bank group, in DRAM clocks and saturating at 63.
For every activate on the issue bus it asserts that:

- the activate is at least tFAW after the fourth-latest one of its rank,
- it is at least tRRD_S after the latest one of its rank,
- it is at least tRRD_L after the latest one of its bank group,
- its time ``8*(n-1) + k`` is at least 255, so the reset state is kept.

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
counts the refresh debt of every rank itself, from the rules in the refresh guard document,
section "Refresh debt". A tick every tREFI (halved while the DIMM is hot, none in self-refresh)
adds one, an REFab or the REFsb that completes the set of four bank addresses pays one, and the
debt is held between ``-PULLIN`` and 15. In tq_ref_guard we assert that:

- the guard's debt equals the harness's count,
- a debt at or above POSTPONE gives ``urgent``, and ``urgent`` gives ``col_exempt``,
- once a rank is urgent, both stay set until a refresh is paid. There is no time-out for them.

In tq_gate we assert that a refresh, refresh management or precharge candidate passes whenever it
is valid, is past the reset offers, is not held, has no earlier overlapping leave-out in its offer
and finds fewer than two earlier passes, whatever the permits are.

Together, and with scheduler rule 5 putting the refresh ahead of a left-out activate, a refresh
owed at the limit can be left out only by the reset offers, a hold, an earlier leave-out of its
scope or the width, never by a throttle.

Induction lemmas
^^^^^^^^^^^^^^^^

Each harness asserts extra facts about the unit's internal state, reached by hierarchical names,
so that the induction closes at a small depth. They are proved like every other assertion.

- ``tq_formal_faw`` asserts that each tracker distance (``faw_q``, ``rrds_q``, ``rrdl_q``) and
  each registered ``first_slot`` is never shorter than the history asks for. Without them the
  induction has to run past the 34 cycles of the reset distance.
- ``tq_formal_ref`` asserts that the guard's tREFI timer, self-refresh flag and set of same-bank
  refreshes equal its own.
- ``tq_formal_gate`` asserts that the gate's reset window (``reset_phase``) is exactly offers 1 to
  3 after reset.

Results
~~~~~~~

Times are wall-clock seconds of one run of ``make formal`` held to two cores of a shared machine.
Each proof runs its base case and its induction step as two processes, and the whole target took
79 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Method
     - Depth
     - Time (s)
     - Result
   * - ``formal_faw``
     - k-induction
     - 4
     - 27
     - proved
   * - ``formal_order``
     - k-induction
     - 6
     - 23
     - proved
   * - ``formal_refresh_guard``
     - k-induction
     - 4
     - 5
     - proved
   * - ``formal_refresh_gate``
     - k-induction
     - 6
     - 20
     - proved

We checked that each proof can fail by breaking a copy of the RTL or of the harness and running it
as a bounded check. Each broken copy gave a counterexample. No activate is legal before offer 32
after reset, so a tFAW counterexample needs about 38 steps, which took abc bmc3 several minutes.
The lemmas were removed for those runs, since they only serve the induction and slow a deep
bounded check.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Broken copy
     - Failing assertion
     - Step
   * - tq_gate_hold holds for 2 offers instead of 3
     - pass over a leave-out of the last three offers
     - 6
   * - tq_gate_pick puts CA word 0 on ``lane_ca1``
     - PHY lane CA word 1
     - 7
   * - tq_gate_pick throttles PREpb like an activate
     - refresh-class candidate passes
     - 6
   * - tq_ref_rank compares the debt with ``>`` POSTPONE
     - urgent at POSTPONE
     - 2
   * - tq_ref_rank drops ``col_exempt`` after a pull-in time-out
     - urgent gives ``col_exempt``, and it stays until paid
     - 5
   * - tq_ref_rank ticks one cycle late (``>`` in place of ``>=``)
     - debt equals the count
     - 5
   * - tq_faw_rank starts a new tFAW entry with the tRRD_S distance, lemmas removed
     - fifth activate after tFAW
     - 38
   * - the same, with the reset distance cut to 0 and the reset check removed
     - fifth activate after tFAW
     - 6
   * - harness tFAW check made strict (``>`` tFAW), lemmas removed
     - fifth activate after tFAW, at exactly tFAW
     - 39

The last row also shows that a fifth activate at exactly tFAW is reachable, so the tFAW
assertion is not vacuous.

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
     - urgent at POSTPONE, urgent gives ``col_exempt``, both stay until a refresh is paid

Unlike the harnesses, the checkers cover all four ranks, any bank and any register value. The
first cycle after reset shows the reset configuration, so the refresh checks start one cycle later,
and a commit that raises POSTPONE may end ``urgent`` without a payment.

Limits
~~~~~~

- Ranks 2 and 3 are idle in every proof, and the gate proofs use banks 0 to 3 only. The units
  handle each rank and bank with the same generated logic, so we expect no difference, but it is
  not proved.
- Each proof uses one fixed configuration. Commits, and other values of tFAW, tRRD, TREFI and
  POSTPONE, are left to simulation.
- Per-bank order across a replay also needs scheduler obligations 2 and 4. The proof covers the
  gate's part, the hold and the in-offer order, and the protocol model covers the rest.

Coverage
--------

We measure code coverage of the RTL on the top-level testbench (tb_top), because only there do
all units run together against their models. ``make coverage`` builds its own Verilator model of
tb_top in ``$(BUILD)/cov`` from the same sources as the top-level simulation, with the bound
checkers of rtl/tq_chk.f. The build adds ``--coverage-line`` to the usual ``--coverage-user``.
Toggle coverage is not collected.

The target runs a subset of the top-level tests on that model, merges the data files with
``verilator_coverage`` and checks three figures:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Passes when
   * - coverage_lines
     - At least 90 % of the RTL lines are hit.
   * - coverage_branches
     - At least 90 % of the RTL branch arms are hit.
   * - coverage_points
     - Every bin of the test-plan covergroups is hit.

Each check prints ``PASS: name (figure)`` or ``FAIL: name (figure)``, and the target fails if any
of them fails. A run that fails leaves no data file, so it is reported as ``FAIL:
coverage_runs`` and the target fails, although the figures from the other runs are still
printed. A missing tool, an unreadable data file or a malformed exclusion is reported as a
FAIL line and fails the target as well.

Runs
~~~~

The top-level simulation of dv/tb/top.mk is itself built with ``--coverage-line``, so every run of
every top-level test writes its data file to ``$(BUILD)/top/cov`` as part of ``make test``, and
``make coverage`` merges those files. No run is made twice. A failing run writes no data, and the
known failures of dv/known_issues.txt (pwr_cap) leave their runs out.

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

The figures below come from ``make coverage`` inside a full ``.ci/run`` on six cores, when the
coverage set was still a separate build with 40 runs of its own (one seed of every test), before
it was taken from the runs of ``make test``. pwr_cap seed 2 gave no data in that run, so the
figures come from the other 39.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Check
     - Hit / total
     - Figure
     - Result
   * - coverage_lines
     - 1660 / 1675
     - 99.1 %
     - PASS
   * - coverage_branches
     - 670 / 697
     - 96.1 %
     - PASS
   * - coverage_points
     - 648 / 648 bins
     - 100 %
     - PASS

The least covered files are these:

.. list-table::
   :header-rows: 1
   :widths: 34 18 18 30

   * - File
     - Lines
     - Branches
     - Missed
   * - rtl/budget/tq_act_budget.sv
     - 42 / 44
     - 6 / 8
     - Both early returns of allow_of (see below).
   * - rtl/ref/tq_ref_guard.sv
     - 22 / 22
     - 14 / 16
     - The ``level == 0`` arms of both level functions.
   * - rtl/csr/tq_csr.sv
     - 110 / 114
     - 44 / 49
     - Reads of CLAMP_FLAGS1, CLAMP_COUNT and the reciprocal word, and the CLAMP_COUNT write.
       No top-level test reads or writes them.
   * - rtl/budget/tq_act_split.sv
     - 38 / 40
     - 21 / 23
     - Both early returns of its allow function (see below).
   * - rtl/stats/tq_stats.sv
     - 94 / 97
     - 36 / 39
     - A few readout words.

The other missed points are saturations that no test drives to the limit: the refresh debt
clamp at DEBT_MAX and the RAA count at COUNT_MAX (tq_ref_rank, tq_ref_raa), the energy
accumulator and the mW clamp (tq_energy_conv), the idle count of tq_therm_pd, the quiet timer
of tq_telem_check, the setpoint clamp of tq_cap_pi and the upper clamp of the sanitizer.

Note that Verilator 5.052 does not count an if arm whose statement is a ``return``. Seven such
arms read 0 (tq_act_budget lines 32 and 33, tq_act_split lines 29 and 30, ceiling_at_reset of
tq_cap_combine). Four of them were certainly taken, because fewer calls leave that if through
its else than reach it through the else of the if above. We count them as missed all the same,
because the figures are never corrected by hand.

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
     - Bins hit
     - Test-plan entry
   * - cg_pass
     - 507 / 507
     - class x slot x rank of every command on the PHY, with the cross
   * - cg_outcome
     - 21 / 21
     - outcome by candidate position
   * - cg_act_pair
     - 5 / 5
     - activate pairs across the offer boundary
   * - cg_hold
     - 17 / 17
     - fresh and renewed holds, width drops, pass pattern of full offers
   * - cg_exempt
     - 12 / 12
     - every exempt class passed
   * - cg_reset
     - 9 / 9
     - commands in flight at reset, reset length, offer at release
   * - cg_sched
     - 77 / 77
     - outcomes and replays as the scheduler sees them

The bin ``cg_reset.cp_in_flight.many`` (5 to 8 commands in flight at reset) is hit only by
reset_mid_traffic seed 2, which is why that seed is in the set. An exclusion line of the form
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
