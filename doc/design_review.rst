Design review
=============

The architecture plan was reviewed before design work by reviewers who had only the requirements and
the plan. A second set of cases was found later by reading the plan and the requirements. Each
finding below gives the failing case, its severity, the fix now in the specification or the reason
for none, and the test or run that covers it.

Severity is high for a case that corrupts or hangs the DRAM stream or breaks a DRAM limit, and medium
for one that misses a stated target.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - c1 is throttled, so c2 and c3 pass. The scheduler learns only three cycles later that c3
       passed and c1 did not, so it duplicates or reorders.
     - high
     - Scheduler obligations 1 and 2. Every left-out candidate, the width included, holds its scope.
     - ``make model``; ``test_gate``; ``test_top_width_hold_replay``
   * - R2
     - A rank owes refresh and its read cap is empty. A read is throttled, the precharge the refresh
       needs is held behind it, and this repeats until the rank is urgent.
     - high
     - Reads and writes of an urgent rank are exempt and charged, and the debt is repaid. A pull-in
       request exempts nothing (see C1).
     - ``test_gate`` (col_exempt honoured); ``test_ref``; ``test_top_ref_urgent_exempt`` (a
       precharge of an urgent rank offered at most twice); ``test_top_ref_bound_bw``,
       ``test_top_ref_bound_bw_hot``
   * - R3
     - A rank sleeps in self-refresh past 2^31 clocks and a 32-bit stamp compare blocks or wrongly
       passes its activates.
     - high
     - Activate timing is kept as saturating distances. The stamp serves logs and checkers only.
     - ``test_faw`` long idle gap; ``test_top_self_refresh_exit``
   * - R4
     - One activate of channel headroom is left and subchannel B replays every 4 cycles, always
       losing the alternating split to A.
     - medium
     - Withheld flags decide the last unit, and the older flag wins when both are set (plain
       alternation under two flags still lost every replay).
     - ``test_budget`` R4 cases at all four phases; ``test_top_split_r4``
   * - R5
     - The PI output rises faster than the ramp lets the applied fraction rise, so the integrator
       winds up and power overshoots.
     - medium
     - The PI integrates against the applied budget (back-calculation on the applied value).
     - ``test_loop``; ``test_loopchk`` (NumPy model at every update)
   * - R6
     - A reset of the block alone forgets refresh debt and RAA counts that the DRAM still holds.
     - high
     - Reset assumes the worst: debt at the limit, RAA at RAAMMT, activate distances at 255 clocks.
       The specification states the longest safe reset.
     - ``test_faw`` reset cases; ``test_ref`` reset state; ``test_top_reset_mid_traffic``;
       ``test_top_ref_reset``; ``test_top_ref_raa``
   * - R7
     - A 190-cycle emergency inside one bucket, then release restores hundreds of activates at once.
     - medium
     - Ramped limits are clamped to the emergency values while it lasts.
     - ``test_loop`` emergency clamp; ``test_top_mode_change`` (emergency release)
   * - R8
     - The starvation counter advances only on offers and is cleared by an exempt pass, so a read
       waits far past the bound.
     - high
     - Age counts every cycle and clears only on a pass of an activate, read or write. Now kept per
       bank (see S5).
     - ``test_gate`` starvation cases
   * - R9
     - The temperature source goes bad at 83 C while the DIMM heats to 88 C, and tREFI stays at the
       cool rate.
     - high
     - tREFI halves while the source is stale, bad or lost, judged on the unfiltered sample.
     - ``test_ref`` hot interval; ``test_top_ref_temperature``
   * - R10
     - The emergency path is 5 + F cycles, 9 at F = 4.
     - medium
     - The qualified flop selects the emergency permits in the gate directly.
     - ``test_gate`` emergency permits; ``test_therm`` (F + 2 cycles from the first sampling
       edge); ``test_top_pwr_emergency`` (0 cycles from the qualified level, 3 to 6 from the pin)
   * - R11
     - The loop steps on stale data and steps again only a period after the switch.
     - medium
     - On a source switch the loop steps at once on the new source.
     - ``test_loop`` (update 8 and limits 13 cycles after the switch); ``test_top_pwr_fallback``
   * - R12
     - 23 multiplies on one two-stage multiplier cannot finish in a 4-cycle bucket.
     - medium
     - Only the applied budget is multiplied, into the credit's refill, once per change. Thermal
       steps carry absolute limits.
     - ``test_loop`` (one multiplier, refill conversion only on a change); ``make synth``
   * - R13
     - Under saturating demand a rolling window repeats its fill pattern, so per-period power swings
       when the period is a quarter window.
     - medium
     - EST_PERIOD is sanitized to a whole number of windows, aligned to window ends.
     - ``test_csr``; ``test_reg`` (reg_sanitize)
   * - R14
     - The permit loop holds a 32-bit compare and add and is never timed whole.
     - high
     - Small saturating distances, permits precomputed per outcome, the loop timed whole.
     - ``make synth`` (decision-to-permit slack)

Second set of cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - After reset every RAA count is at RAAMMT. An activate to bank 3 is left out, and the refresh
       that would lower the count must queue behind it, so the rank hangs.
     - high
     - Scheduler obligation 5: a left-out activate is returned to the queue, and refresh or refresh
       management may (and when requested must) go first.
     - ``make model`` (refresh variant); ``test_top_ref_raa``; ``test_top_faw_boundary``
       (``thr_faw_reset`` case)
   * - S2
     - A read offered in the last reset cycle is never seen, and the precharge of its bank offered
       two cycles later passes ahead of it.
     - high
     - Offers 1 to 3 after reset are left out whole, and each renews its holds.
     - ``make model`` (reset variant); ``test_gate`` reset cases; ``test_top_reset_mid_traffic``
   * - S3
     - R1 is left out, R2 is held and arms nothing, R1's replay passes, and R3, offered once the hold
       has expired but while R2 is still in flight, passes ahead of R2.
     - high
     - Every left-out candidate renews the hold on its scope, and scheduler obligation 4 drains a
       scope before replaying it.
     - ``make model`` (plan variant gives the counterexample); ``test_gate`` hold renewal;
       ``test_top_width_hold_replay``
   * - S4
     - The exemption time-out expires while a rank is urgent, so a throttled read holds the
       precharge that the refresh needs until the starvation bound.
     - high
     - An urgent exemption has no time-out and lasts until the refresh passes. The pull-in request,
       which still times out, no longer exempts anything.
     - ``test_ref`` urgent with no time-out; ``test_top_ref_urgent_exempt``; ``make formal``
       (``formal_refresh_guard``, exemption equal to urgent)
   * - S5
     - Rank 1's write is throttled while its reads pass, and each read clears the per-rank age, so
       the write never reaches the bound.
     - high
     - The age is kept per bank and cleared only by a pass to that bank.
     - ``test_gate`` starvation cases
   * - S6
     - The sanitizer rounds the period to a whole number of windows, but the software reciprocal
       still belongs to the old period, so the estimate reads 18% low.
     - medium
     - The sanitizer computes EST_RECIP from the sanitized period and commits both together.
     - ``test_csr``; ``test_reg`` (reg_sanitize)

Found while writing the specification
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - "Timing distances reset to their maximum" read as distance since the last activate lets an
       activate pass in offer 1 although the DRAM may have seen four activates just before the reset.
     - high
     - The reset state behaves as four activates 255 clocks wide at slot 0 of offer 1.
     - ``test_faw`` reset cases; ``test_top_reset_mid_traffic``
   * - F2
     - One activate of subchannel headroom is left. A minimum-share activate passes first, and a
       second activate judged against the same permit of 1 passes too.
     - medium
     - The count ``n`` for the allow permits includes every activate passed earlier in the offer.
     - ``test_gate`` permit cases with n = 2
   * - F3
     - A two-cycle command offered in slot 7 takes slot 0 of the next offer on the CA bus, and a
       command that the next offer puts in slot 0 collides with it, whether or not the first passed.
     - high
     - Scheduler obligation 1 covers the boundary: after a two-cycle candidate in slot 7 the next
       offer leaves slot 0 empty. The gate's bound checker asserts it on the offers and on the PHY
       lanes. The closest pair of activates across a cycle boundary on one subchannel is therefore
       slot 7 and slot 1.
     - ``test_gate`` (``test_slot7_spill``, both properties must fire); ``test_top_faw_boundary``

Changes after the build
-----------------------

These were found by reading the first complete RTL and its measured results.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - With no temperature source tREFI halves and ranks owe refresh often. Each pull-in exempted
       the rank's reads for EXEMPT_TIMEOUT cycles and credit debt below the floor was forgotten, so
       about 85 % of capped reads passed exempt.
     - high
     - Only the urgent state exempts reads and writes. Exempt, forced and minimum-share passes are
       charged and the debt is repaid in full, and the specification bounds the overrun over any
       interval. The emergency credits keep their debt only while the emergency level is high. The
       sanitizer clamps a minimum share or starvation bound that contradicts the caps.
     - ``test_top_ref_bound_bw``, ``test_top_ref_bound_bw_hot``, ``test_top_ref_bound_act``,
       ``test_top_ref_bound_act_hot`` (every term of the bound counted); ``test_top_bw_cap``;
       ``test_budget`` (debt repaid, emergency floor); ``test_csr``; ``test_reg``
   * - C2
     - The 12-tap filter spans about half an estimation period of bursty power, so the one smoothed
       sample the PI stepped on was 5 to 9 % off the period mean and the loop never settled within
       3 %.
     - medium
     - The controller steps on the period mean of the accepted power, held between samples and
       converted with EST_RECIP on the shared multiplier like the estimate.
     - ``test_loopchk`` (NumPy model of the mean and the step); ``test_loop``;
       ``test_top_pwr_cap`` (all six cases, the mixed stream included)
   * - C3
     - The filters started from zero, so after reset or when a DIMM left the lost state the first
       eleven smoothed temperatures read low and the thermal step was too low for a few samples.
     - medium
     - A stream's filter state is seeded from its first accepted sample after reset, a stale
       timeout or a bad run, so the first smoothed value equals that sample.
     - ``test_fir`` (SciPy ``lfilter`` with seeded initial conditions, 0 LSB);
       ``test_top_therm_reset_step``, ``test_top_therm_lost_step``

Review of the energy credit
---------------------------

One reviewer read the requirements and the change of the power cap to a channel energy credit. Each
case below has a test that fails on the plan as first written.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Reads of 100 pJ and a refill of 25 pJ per cycle, with the charge one cycle late: the permit
       is open 2 cycles in 8. A read first left out in phase 2 is replayed in phases 2 and 6 only,
       while younger reads to other banks of its rank pass in phases 0 and 1 and clear a per-rank
       age, so the read never passes.
     - high
     - A leave-out for a closed credit is an ordinary throttle leave-out and starts its bank's age.
       Ages are kept per bank and cleared only by a pass to that bank, so the read is forced within
       the starvation bound.
     - ``test_top_credit_e1``
   * - E2
     - Demand of 20 W held to 12 W by the credit with the queues full. A commit to monitor only takes
       the credit out of force at once and nothing ramps, so every held command passes in the next
       cycles. The loss of every power source, which raises the request to SAFE_BUDGET, releases
       the backlog in the same way.
     - medium
     - The refill follows the applied budget, which falls at once and rises by BUDGET_STEP per
       bucket. After the power cap is left the credit stays in force until the ramped refill reaches
       the peak command energy.
     - ``test_top_credit_e2``; ``test_top_credit_burst`` (exit phase)
   * - E3
     - Anti-windup on "the credit reached its cap" freezes the integrator in any period with a lull.
       Depth 4,000 pJ, budget 400 pJ per cycle and a 100-cycle lull every 1,000 cycles: on a step
       up only the proportional term acts and power settles 11 % under the limit.
     - medium
     - The loop counts credit withholds and other-source withholds over each period and freezes the
       rise of the integrator only when the credit withheld nothing or the others withheld more.
     - ``test_top_pwr_cap_lull``

How the tests fail on the plan as first written:

- ``test_top_credit_e1`` drives reads of rank 0 on one subchannel, one per offer, so the permit
  rhythm of E1 forms and reads replayed every 4 cycles fall into fixed phases. With a per-rank age
  the younger passes clear the age every 8 cycles, and a read stuck in the closed phases waits until
  its rank turns urgent, hundreds of cycles later. The test follows every read from its first
  throttle leave-out and fails when one waits longer than STARVE_BOUND plus 8 cycles. It also fails
  when no read was left out at least twice, every time with the permit 0, while a younger read to
  another bank of its rank passed, or when none of those reads was forced.
- ``test_top_credit_e2`` measures the uncapped command power (about 1,100 mW), then holds the
  queues full under a BUDGET_MIN of a quarter of it, loses the telemetry with no estimate
  (SAFE_BUDGET at 60 %), and leaves the power cap. With the refill following the request at once,
  the budget jumps by about 390 mW at the loss of the source, which over the 24 buckets the ramp
  takes is about 1 uJ above the ramped refill. With the credit leaving force at the exit, the
  backlog and the demand pass at once, again about 1 uJ above the ramp before it reaches the
  demand. Both are far above D + 8W of 32 nJ, and the test holds every bucket and every interval to
  the energy bound of the specification.
- ``test_top_credit_burst`` leaves the power cap twice and fails in the same way in the cycles after
  each exit, since its monitor keeps the credit in force until the ramped refill reaches the peak.
  Its emergency phase checks the depth term, which the first plan already had.

Review of budget pooling
------------------------

The same reviewer read the pooling plan with the requirements (findings B1 and B2). The Murphi model
and the ring testbench then found four more cases in the plan and in our first specification (P1 to
P4), and the top-level tests, the protocol model and the ring testbench three more in our second
(P5 to P7). The tests named below run each case against ``tq_pool`` and also run the plan's rule in the
ring testbench's own reference model, which must break the sum or stay stuck where the unit does
not.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Twelve 10 W bases. Channel 0 lends 5 W to channel 6, then software disables pooling on
       channel 0, which returns to its base while channel 6 keeps the loan: 125 W of limits
       against 120 W for good. Or the token is lost just after a lender, whose lease ends a round
       before the borrower's.
     - high
     - Disabling is a drain. On a lease expiry the borrower drops its loan at once and the lender
       restores only POOL_ROUND later, and the master waits POOL_LEASE plus twice POOL_ROUND.
     - ``ring_b1_disable``; ``ring_b1_loss``; model variants ``pool_disable_plan`` and
       ``pool_lease_plan``; ``ring_case_pool_disable_drain``; ``ring_case_pool_lease_restore``
   * - B2
     - Channels 0 to 5 lend 5 W each to 6 to 11, then the load moves. All twelve are bound, the
       token is empty, and 0 to 5 stay at half their base for good. A base written below what is
       lent drives the effective limit negative.
     - medium
     - The token carries a recall amount. A bound or short lender adds to it and borrowers pay from
       their loan, a step per visit, before anyone borrows again. A base written below the loan
       raises a recall instead of a clamp.
     - ``ring_b2_move``; ``ring_b2_base``; model variant ``pool_recall_plan``;
       ``ring_case_pool_recall_bound``
   * - P1
     - Re-enabling a borrower in drain, or making it the master, cleared its idle counter while the
       token was lost. Its lease started again, while its lender restored on the old one: 5 W over
       for 76 cycles in the ring testbench.
     - high
     - An instance in drain keeps its idle counter when it is enabled again, and a new master
       drops its borrowed budget.
     - ``ring_lease_restart``; model variant ``pool_enable_spec``; ``ring_case_pool_enable_drain``
   * - P2
     - The master waited POOL_LEASE plus one POOL_ROUND after its reset, or for regeneration. A
       lender that saw the old token after the master meets the new token before its restore, and
       its loan is stranded with a claim that the new token does not carry.
     - medium
     - The master waits POOL_LEASE plus twice POOL_ROUND in both cases.
     - model variants ``pool_master_reset_plan`` and ``pool_regen_plan``;
       ``ring_case_pool_master_reset_wait``; ``ring_case_pool_regen_wait``; ``ring_master_reset``
   * - P3
     - An instance leaving reset waited for a token of a newer epoch. A master reset restarts the
       epochs, so after a reset of both the master and a lender the lender forwards the new token
       for good and stays at its floor.
     - medium
     - After dropping its first token an instance rejoins at the next token whatever its epoch, or
       after POOL_LEASE plus twice POOL_ROUND without one.
     - model variant ``pool_epoch_plan``; ``ring_case_pool_rejoin_epoch``; ``ring_unit_reset``
   * - P4
     - A reset instance that takes its base at once. Its lent budget is still held downstream, so
       the sum is over by the loan until the borrower's lease ends.
     - high
     - An instance leaving reset holds its floor and drops the first token it sees.
     - model variant ``pool_rejoin_plan``; ``ring_case_pool_reset_rejoin``; ``ring_unit_reset``
   * - P5
     - A borrower whose limit ran more than a margin above its measurement returned the excess, and
       at its next visit wanted it back: 55 lends and 55 borrows in one period of
       ``test_top_pool_borrow`` seed 1.
     - low
     - A surplus starts two margins above the measurement and a return stops at that level, so
       a margin-wide dead band lies between a surplus and a want.
     - ``ring_dead_band``; ``test_top_pool_borrow``; model variant ``pool_band_plan``;
       ``ring_case_pool_dead_band``
   * - P6
     - Lenders filled the token to 8191 while nobody borrowed. A borrower that was then disabled, or
       asked to pay a recall, could hand back nothing and kept its loan for as long as the lenders
       kept their surplus.
     - medium
     - Lenders fill the token only to ``H = 8191 - POOL_STEP`` and take back what is above ``H``
       and the recall amount. A return may fill the token to 8191 with borrowed budget only.
     - ``ring_full_token``; ``ring_keep_claim``; model variants ``pool_keep_plan`` and
       ``pool_return_spec``; ``ring_case_pool_drain_full``; ``ring_case_pool_return_above_h``
   * - P7
     - Every instance raised a lease expiry when pooling started and after a master change, with
       nothing borrowed, so the count, the log and the interrupt said nothing about lost loans.
     - low
     - An expiry is raised only when it drops borrowed budget.
     - ``ring_expiry_quiet``; ``test_top_pool_regs``; ``test_top_pool_loss``; ``reg_pool``

How the ring tests fail on the plan as first written, from the runs of the ring testbench's
reference model with the plan's rule switched on (seed 1):

- ``ring_b1_disable``: the disable returns unit 0 to its base at once while unit 6 keeps its 5 W,
  and the sum is 125 W against 120 W from cycle 3,757.
- ``ring_b1_loss``: with the lender restoring at the lease, the sum is 125 W for 44 cycles from
  cycle 6,885. The test runs both loss positions, because a loss just after the lender does not
  break the plan read literally, and a loss just after the borrower does.
- ``ring_b2_move``: without a recall, units 0 to 5 stay at 5 W for good. The unit brings all of them
  back to 10 W.
- ``ring_b2_base``: without a recall, unit 0 stays at -2 W. The unit brings it to its 2 W floor. The
  same test resets the short unit and checks that the sum is over by at most its shortfall, as the
  specification allows.

For P5 to P7 the earlier rule was put back in a scratch copy of the ring reference model or run
on the RTL before the change, and not kept as a switch:

- ``ring_dead_band``: with the surplus at one margin, 62 and 63 alternations of a lend and a borrow
  at consecutive visits on seeds 1 and 2, and 8 and 15 periods over the bound of one move. The
  RTL before the change failed the same checks.
- ``ring_full_token``: on the RTL before the change the lenders filled the token to 8,191, a unit
  lent its own budget above ``H``, and the draining unit 6 still held 5,000 mW after the bound of
  24 rounds.
- ``ring_expiry_quiet``: on the RTL before the change all twelve units raised an expiry with
  nothing borrowed.
- With a return capped at 8191 whatever it lends of its own (our first form of P6), the check that
  no unit lends its own budget into a token above ``H`` failed on seeds 1, 2, 4, 7 and 8 of
  ``ring_random`` and in ``ring_case_pool_return_above_h``.
- ``test_top_pool_borrow`` seed 1 counted 83 lends and borrows in one period on the RTL before the
  change, against its bound of 2.

The case that a base written while an instance rejoins can leave the sum over, by at most the
floor less the new base plus the forgotten loan, until the leases end, is stated in the
specification and replayed by ``ring_case_pool_rejoin_base_write``. It has no fix, because the
instance no longer knows its loan.

Review of tenant budgets
------------------------

One reviewer read the requirements and the plan with the per-tenant activate budgets added,
looking for faults between the tenant budget and the rest of the block (T1 to T4). T5 was found in
the build, in the replay case of the ``tq_act_split`` unit bench.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Static budget and tenant mode, tenant 0 alone with its limit clamped to the channel limit. The
       channel split gives its last unit to subchannel A and tenant 0's split gives its own to B,
       so each activate fails the other permit and the unit is wasted. The flags then swap and the
       replays lock the same way every window.
     - medium
     - One withheld flag and one alternation per subchannel, set by a withhold on any channel-wide
       headroom (``split_out``) and shared by the channel split and every tenant split.
     - ``test_top_tenant_last_unit``; ``test_tenant`` (shared priority)
   * - T2
     - Power cap and tenant mode, tenant 7 replaying at its limit twice a cycle while the credit
       withholds the others once in four cycles. The tenant's withholds outnumber the credit's, the
       anti-windup of E3 freezes the integrator, and after a step from 8 W to 10 W only the
       proportional term acts, so power settles short of the limit.
     - medium
     - The credit counts the leave-outs for which it was the only throttle that failed
       (``credit_out`` set, ``other_out`` clear), and the integrator's rise is frozen only in a
       period with none.
     - ``test_top_tenant_pwr_windup``; ``test_top_tenant_pwr_step`` (does not fail on the earlier
       rule, see below); ``test_credit``; ``test_loop``; ``test_loopchk``
   * - T3
     - Classes 0 to 3 on tenant 0 at its limit, with class 3 replaying on 16 banks. A commit moves
       class 3 to the idle tenant 7 (limit 512), and its backlog leaves at full width.
     - medium
     - A tenant that gains a class restarts its ramped limit at no more than its window sum of the
       commit cycle, and ramps up from there by RAMP.ACT_STEP per bucket.
     - ``test_top_tenant_remap``; ``test_tenant`` (remap with a gain)
   * - T4
     - Tenant 2 with a headroom of 2 and both of its activates on subchannel A. A 1/1 split withholds
       one although the budget allows both, so a tenant under its budget is delayed.
     - medium
     - Each split follows the demand of the next offer per subchannel, and per tenant, from the
       tap's C1 decode. The priority decides only when the demand exceeds the headroom. The channel
       split uses the same rule.
     - ``test_top_tenant_split_demand``; ``test_budget`` (demand on one subchannel);
       ``test_tenant``
   * - T5
     - With the demand rule alone a subchannel whose withheld activate is on its way back shows no
       demand in C1, and the other subchannel takes every unit freed in those cycles. In the replay
       case of the unit bench a replay in cycle 1, 2 or 3 of a bucket passed 3 times in 58.
     - medium
     - A subchannel whose flag is set counts one activate of demand on the channel and on its
       reserved tenant (the tenant of the withhold that set the flag) until it passes an activate.
     - ``test_budget`` replay case (19 of 58 with the reservation); ``test_tenant`` (last unit of a
       tenant); the bound checkers of ``tq_act_budget`` and ``tq_tenant``

For T1 to T5 we put the earlier rule back in a scratch copy of the RTL, not kept as a switch, and
ran the named test on the seeds of its list in ``dv/tb/tenant_directed.mk``. Main ran the same
seeds for comparison. The bound checkers and the reference model state the new rules, so a run as
``make test`` starts it stops at the first checker assertion. We ran each such seed again with
``+verilator+error+limit+1000000`` so that the test reached its own checks.

How the tests fail on the plan as first written, from those second runs:

- ``test_top_tenant_last_unit`` (T1), read as a flag of its own for every split and every tenant,
  each set by its own split's withholds (``split_out`` set for a channel withhold only) and cleared
  by a pass of the subchannel, with the tenant's alternation in the same phase as the channel's and
  in the opposite phase. With tenant 0 alone and its limit equal to the channel limit both splits
  see the same headroom and demand, so in phase their flags rise and fall together and the fault
  cannot form. The first version of the test had only that case and ran cycle for cycle as on main
  in phase, with no unit wasted. The test now goes on with 48 rounds that step the tenant limit one
  or two below the channel limit for a short time and then back. Below the limit the tenant split
  withholds at every replay and the channel split only when both subchannels offer at once, so the
  flags part, and back at the limit the two splits give their last units to different
  subchannels until both subchannels pass in one cycle. A unit counts as wasted whenever the channel
  and the tenant both have room, both subchannels offer free activates and none passes.

  - In phase, the gate checker (``a_split_out``, which holds the shared definition) stops seeds 1
    and 2 in cycles 6955 and 6953, in the first round. Run on, the test counts 4 and 8 wasted
    units, all in the rounds, and the scoreboard 21 and 85 mismatches. Seeds 3 to 8 of the same
    copy waste 4, 4, 3, 139, 5 and 12 units, so every seed fails, though with a small margin on
    most.
  - In the opposite phase the tenant checker (``a_split_contest``) stops seeds 1 and 2 in cycles
    607 and 604. The test counts 214 and 90 wasted units at the channel limit and 474 and 456 in
    the rounds.
  - On main no unit is wasted in 48 and 28 judged decisions at the channel limit and 209 and 180 in
    the rounds, and both subchannels pass at least 41 and 34 activates beyond their shares in every
    three windows.

- ``test_top_tenant_pwr_step`` (T2), with the E3 rule (freeze when the credit withheld nothing or
  the other throttles withheld more): the run passes. The step from 935 to 1,131 mW settled in
  24,576 cycles with an overshoot of 0.90 % and a worst error after settling of 2.24 %, against
  24,576 cycles, 1.77 % and 2.19 % on main. The rule froze the rise in 6 of the 12 periods after the
  step, never in the first, and in each of them the period mean was already within 7 % of the limit.
  While power rises the credit is closed most of the time, and every leave-out then counts for the
  credit, the held tenant's included, so the credit's count stays above the others'. Runs with 8 and
  12 held classes (the second with the lower limit at 30 %) met the target on both rules as well.
- ``test_top_tenant_pwr_windup`` (T2) builds the case that ``test_top_tenant_pwr_step`` misses.
  Subchannel 0 carries only the eight classes of tenant 7, with its limit at 1 and MIN_SHARE at 1,
  and subchannel 1 carries the other tenants, which only the credit holds back. The estimation
  period is 12,288 cycles. In every period after the step the other throttles refused 26,000 to
  32,000 candidates against 16,000 to 23,000 leave-outs with the credit closed, while the credit
  alone withheld 7,000 to 10,000. On the E3 rule the integrator froze in all 7 steps, and after the
  steps from 1,185 to 1,406 mW and from 1,192 to 1,416 mW the power stayed at 1,230 and 1,249 mW,
  so the test fails its target check on both seeds. On main no step froze, and both seeds settled
  in 49,152 cycles with worst errors of 1.81 % and 1.14 % and no overshoot.
- ``test_top_tenant_remap`` (T3), with no restart on a gained class: the tenant checker
  (``a_ramp_restart``) stops seeds 1 and 2 in cycles 134 and 132, at the setup commit, in which
  tenant 1 gains classes 4 to 15 with its limit at 4,096 and its sum at 0. The test then finds 5
  and 10 activates of tenant 7 in the first bucket after the remap against a ramp bound of 0, and
  only 0 and 2 of its activates withheld in the first four buckets. On main 16 and 31 were withheld
  and the first activate passed in the second bucket.
- ``test_top_tenant_split_demand`` (T4), with the 1/1 split that ignores the demand for the channel
  and every tenant: the tenant checker (``a_split_demand``) stops seeds 1 and 2 in cycles 552 and
  542. The test then counts 67 and 74 misses among 810 and 618 decisions whose headroom covered
  tenant 2's free activates, the first at decisions 783 and 541, where two activates had a headroom
  of 2 or 3 and one passed. Main had no miss in 746 and 640 such decisions.
- T5, with the demand rule alone (run on the first version of ``test_top_tenant_last_unit``): the
  checkers stop ``test_top_tenant_last_unit`` in cycles 1350 and 1348 (``a_split_demand`` of
  ``tq_tenant``) and ``test_top_split_r4`` in cycles 1286 and 1284 (``a_split_demand`` of
  ``tq_act_budget``). Run on, ``test_top_tenant_last_unit`` is cycle for cycle the same as on
  main. ``test_top_split_r4`` passes its own checks (7,894 and 6,744 splits to
  the light subchannel by its flag, no forced activate), while the scoreboard counts 97 and 120
  mismatches from cycles 4523 and 2729. At the top level only the checkers and the reference model
  catch T5.

Review of row-hammer steering
-----------------------------

One reviewer read the requirements and the plan with row-hammer steering added, looking for faults
between steering and the rest of the block: the RAA block, refresh management, the replay rule, the
splits, the starvation guard and the statistics.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Static budget and steering, channel headroom 1. Subchannel 0's only activate goes to hot
       bank 5 with an empty bucket, loses one split and sets its flag. Every replay then gets the
       reserved unit and is refused by steering, so the flag never clears, and subchannel 1's cold
       activates pass only by minimum share or forcing until a token arrives.
     - high
     - The flag remembers the rank and bank of its activate, and a leave-out of that activate by
       steering, a rank or subchannel budget, emergency, ``TIMING`` or ``RAA`` (``split_clear``)
       clears it. ``split_out`` is set only when a channel-wide headroom alone refuses.
     - ``test_top_rh_h1_split``; ``test_budget`` (release and takeover cases); ``test_gate``; the
       flag assertions of ``tq_act_budget_chk``
   * - H2
     - Rank 0 runs only a two-bank hammer, RH_GAP 512, RH_BURST 2, MIN_SHARE 8 in a 1,024-cycle
       window. About 8 charged minimum-share passes meet 2 tokens per window, the debt falls by 6
       a window without end, and long after the hammer every hot activate of the rank passes only
       by minimum share.
     - medium
     - The bucket is floored at -RH_BURST while steering is in force (at 0 out of force). A charge
       below the floor is dropped and counted in RH_DROPPED.
     - ``test_top_rh_h2_floor``; ``test_rh``; the floor assertion of ``tq_rh_steer_chk``
   * - H3
     - RH_HOT raised from 32 to 96 under a hammer with many banks between 32 and 95 replaying. At
       the next bucket end they are all cold and pass at issue width.
     - medium
     - A higher RH_HOT, like leaving the mode, first halves the gap in force per bucket down to one
       cycle with the old threshold kept, and only then applies.
     - ``test_top_rh_h3_release``; ``test_top_rh_settings``; ``test_rh``
   * - H4
     - STARVE_BOUND 1,024, RH_HOT 24. An activate to hot bank 5 is refused, the scheduler defers
       bank 5 as the hint asks and offers it again 1,500 cycles later, when its age has run out,
       so it passes forced past steering with a STARVE interrupt and a log record.
     - medium
     - A bank's age restarts at a tick when no candidate to the bank was offered since the
       previous tick.
     - ``test_top_rh_h4_defer``; ``test_gate`` (restart cases)
   * - H5
     - RH_BURST 1, RH_GAP 16, bucket full. A hot activate in cycle 15 takes the token, the refill
       lands at the end of cycle 15 and another passes in cycle 16: two in an interval of 2 cycles
       against the plan's bound of ``RH_BURST + floor(t / G) = 1``.
     - low
     - The bound is ``RH_BURST + ceil((t - 1) / G)``, with RH_BURST taken over the interval and the
       cycle before it (a lower RH_BURST clamps the tokens one cycle late).
     - ``test_top_rh_h5_bound``; ``test_rh``; ``make formal_rh``

Found while building: the plan's bound took RH_BURST within the interval alone, and the unit
bench of ``tq_rh_steer`` found intervals that start in the cycle of a lower RH_BURST with three
passes in 20 cycles against a bound of 2. The specification now takes RH_BURST of the cycle
before the interval as well.

For H1 to H4 we put the earlier rule back in a scratch copy of the RTL, one copy per finding and
not kept as a switch. H1 had ``split_out`` set by any withhold on a channel-wide headroom and a flag
cleared only by a pass of the subchannel, H2 a bucket with no floor, H3 a higher RH_HOT that
applies at once, and H4 a starvation age with no restart. H5 has no rule in the RTL, so its copy
checked the earlier bound ``RH_BURST + floor(t / G)`` in the reference model against the RTL of
main. Each test ran on the seeds of its list in ``dv/tb/rh.mk``, and a seed that a checker stopped
ran again with ``+verilator+error+limit+1000000``. Several of the tests' own checks read the
reference model, which states the new rules, so on a scratch copy only what reaches the PHY or the
registers can fail them.

How the tests fail on the plan as first written, from those second runs:

- ``test_top_rh_h1_split`` (H1): the gate checker (``a_split_out``) stops seeds 1 and 2 in cycles
  2646 and 2050. Run on, the checkers fire 2,859 and 2,243 times (``a_split_out``, and
  ``a_split_flags`` and ``a_remembered_activate`` of ``tq_act_budget_chk``), the scoreboard counts
  202 and 112 mismatches, and the hint and hot mask checks count 117 and 87 and 1,865 and 2,300
  errors. The test's own checks pass. They read the flag of the reference model, and the PHY shows
  41 to 44 and 26 to 52 activates of subchannel 1 per window, against 41 to 45 and 30 to 53 on
  main, because the channel limit still sets that count. In this test only the checkers and the
  scoreboard catch H1. On main the flag was never kept on a steered activate, ``split_clear``
  cleared it 6 times on each seed, and the scoreboard found no mismatch.
- ``test_top_tenant_last_unit`` (H1): both seeds pass with no checker firing and no mismatch, with
  the same figures as main (no wasted unit). No other throttle refuses an activate there, so this
  test does not exercise H1.
- ``test_top_tenant_reserve_wait`` (H1): ``a_split_out`` stops both seeds in cycle 604. Run on, the
  scoreboard counts 22 and 42 mismatches, while the test's own checks pass with no wait beyond the
  bound. With the scheduler stopped the kept unit was refused 1,067 and 1,903 times, against 1,326
  and 1,371 on main.
- ``test_top_rh_h2_floor`` (H2): the steering checker (``a_dropped``) stops seeds 1 and 2 in
  cycles 2378 and 2502. Run on, the bucket of rank 0 of subchannel 0 falls to -57 and -59,
  RH_DROPPED reads 0 against 82 and 68 in the model, and none of the 6 sparse hot activates to
  rank 0 after the hammer passes on a token. On main the debt stops at -2, RH_DROPPED reads 75 and
  73 as the model, and all 6 pass on a token. The first version of the test counted the sparse
  token passes of every rank and found 6 of 6 on the earlier rule as well, from hot banks of other
  ranks. It now counts the plain hot passes of rank 0 seen on the PHY.
- ``test_top_rh_h3_release`` (H3): the steering checker (``a_ramp``) stops seeds 1 and 2 in cycles
  5447 and 5637. Run on, the bound check fails on all five ranks with plain hot passes. The worst
  intervals hold 70 passes in cycles 5445 to 5579 (59 over the bound) and 64 in cycles 5764 to 5890
  (46 over), the scoreboard counts 226 and 180 mismatches, and the hot mask differs in 2,922 and
  3,061 cycles. On main the bound held in all 3,772 and 5,545 intervals, and the new threshold
  applied 377 cycles after the commit.
- ``test_top_rh_h4_defer`` (H4): no checker fires. The test fails its read of FORCED_PASSES (246
  and 206 against 68 and 69 in the model) and its bound check on the four ranks of subchannel 1,
  where forced passes that the model does not expect count as plain (worst 248 passes in cycles
  1285 to 13326, 58 over, and 117 in cycles 741 to 7432, 11 over). The scoreboard counts 266 and
  210 mismatches. The check of the 7 returns of bank 5 still finds none forced, because it takes
  the outcome from the model. On main FORCED_PASSES reads 66 and 75 as the model and the bound
  holds.
- ``test_top_rh_h5_bound`` (H5): no checker fires, and the bound check fails. Each of the 24 pairs
  of plain hot passes in consecutive cycles over the 40 rounds holds 2 passes where the earlier
  bound allows 1, the first in cycles 980 and 981. With the bound of the specification all 3,321
  intervals are within it.

Found in top-level runs after steering
--------------------------------------

These were found by driving the block at the top level with inputs chosen against the
specification, and each was reproduced on the RTL before its fix. Each test below fails on that RTL
through its own checks or a bound checker and passes on the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - PWR_LIMIT and MODE 4 committed together. The setpoint stopped tracking PWR_LIMIT in the
       entry cycle, which is the first cycle with the new limit, so it kept the old limit and fell
       by SETPOINT_STEP per period. Power stayed about 25 % above the new limit for over 200,000
       cycles.
     - medium
     - The setpoint takes PWR_LIMIT in the entry cycle too, and a step that starts there ramps from
       it. The other places where state follows a register only while its mode is off take the
       register in the entry cycle already.
     - ``test_top_pwr_cap_entry_limit``; ``test_loop``, ``test_loopchk`` (variant
       ``entry_keeps_setpoint``)
   * - D2
     - A fallback and a return within one estimation period. Every period a switch touches was
       controlled on the estimate, so with DRAM energies about 8 % above the weights each glitch
       added 77 to 100 mW to the budget, and the next periods ran 4 % to 7 % above the limit.
     - medium
     - The estimator offset: a step on a period mean keeps the mean less the estimate of that
       period, and a step on the estimate adds it back.
     - ``test_top_pwr_cap`` (the three corrupted cases, whose DRAM model draws 5 % to 10 % above
       the weights and whose telemetry runs reach BAD_RUN); ``test_loop``, ``test_loopchk``
       (variant ``offset_none``)
   * - D3
     - A loop step that starts in the last cycles of a rejoin took the floor as SP1 and wrote it
       back after the rejoin had ended, so the setpoint ramped up from the floor again and the
       budget sat at BUDGET_MIN for several periods.
     - medium
     - A step that starts while the setpoint tracks a rejoin writes the limit of its cycle
       ``s+6``.
     - ``test_top_pwr_rejoin_step``; ``test_loop``, ``test_loopchk`` (variant
       ``rejoin_writes_sp1``)
   * - D4
     - POOL_CTRL.MASTER becomes active in the first cycle of a token visit. The visit had read the
       loan before the drop of that cycle and wrote it back with its new borrow, raising
       F + B - Lt.
     - medium
     - A visit met by the rise in its first cycle reads no loan, and one met in either cycle ends
       with ``B = 0``. The pool checker decides a visit's case on the loan the visit reads.
     - ``test_top_pool_master_rise`` (a rise in every cycle of the round); ``test_pool``
       (``test_master_rise``)
   * - D5
     - Urgent reads and writes outrun tiny caps and a 1 mW power limit until the credits reach
       their saturation values. The bound checkers failed there, although every charge the
       saturation drops is of an urgent, forced, minimum-share or exempt pass, which the bounds
       count outside the refill.
     - medium
     - The checkers count the saturated cycles and check the bounds over every interval,
       saturated ones included. The specification states that the bounds hold at saturation.
     - ``test_top_credit_saturate``; ``test_credit``; ``test_budget``

Open findings
-------------

These were found in measured results and are not fixed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Proposed fix
     - Covered by
   * - W1
     - The integrator is frozen only in a period in which the credit alone withheld nothing. A
       light period under a rank budget still has a few hundred credit-alone leave-outs (266 to
       1,626 against 3,000 to 11,000 in a binding period), so the whole rising term goes in and
       the budget climbs by about 30 mW a period while it goes unused. The next heavy period
       overshoots by 5.5 % to 8.6 % at the full sizes and by up to 17.2 % at the reduced sizes.
     - medium
     - Scale the rising integral term by the share of the period in which the credit alone held
       something back, through EST_RECIP on the shared multiplier. A period with no such cycle
       gives the present freeze, and a falling term stays whole. Not specified or built.
     - ``test_top_pwr_cap_rank`` seed 3 and ``reduced_pwr_cap_rank`` seed 1, listed as known
       failures, and seed 4 of the same test run by hand
