Turquino-DPC micro-architecture
===============================

The block is one clock domain. Every unit registers its outputs, and the units talk through
SystemVerilog interfaces declared in ``rtl/if`` with records from ``tq_pkg``. The top level has flat
ports and instantiates one copy of each unit. The tap, the gate, the activate tracker and the
permit units (refresh guard, activate and tenant budgets, column credits, energy credit) sit one
level down in ``tq_decide``, so the decision-to-permit loop is one module and one layout partition.

Command path
------------

An offer takes three cycles from the scheduler's ports to the PHY lanes.

- tq_cmd_tap registers the raw candidates at the end of C0. In C1 it decodes the first CA word into
  a class and a 32-bit bank scope, and registers them together with the raw words, the rank, the
  slot and the DRAM-clock stamp. The stamp is a 29-bit offer counter next to the 3-bit slot, so no
  adder sits on it.
- The request class is registered with the offer as well. In C1 it selects the tenant from
  TENANT_MAP of the active configuration, a 16-way multiplexer of 3-bit fields, and the tenant is
  registered with the candidate. In the same stage the tap counts the activates of each subchannel,
  in total and per tenant, and clips each count to two. These demands leave the tap without a
  register, because tq_act_budget and tq_tenant register their permits from them. Their path is
  the decode of CA0 and CA1, the map and a four-input count, all from C1 flops and the active
  registers. The demands stay inside ``tq_decide``. Its output ``cand_out`` takes the ``fwd``
  modport of ``tq_cand_if`` and tq_stats the ``stats`` modport, which both carry the candidates
  and the time without the demand fields.
- tq_gate decides in C2 from the decoded candidates and from permits that every constraint unit
  registered in the previous cycle. Its outputs are registered and reach the ports in C3.
- The decision also drives the issue bus, which every state unit reads in the same cycle to compute
  the next cycle's permits. This is the loop from decision to decision.

Gate
~~~~

For each subchannel ``tq_gate_pick`` computes, in parallel for all four candidates, every check that
does not depend on the other candidates: held scope, activate timing against the tracker's first
legal slot, the RAA block, the exempt class, the expired starvation age and the throttle permits for
``n = 1`` and ``n = 2``. An activate also gets the tenant permit for ``m = 2`` on top of
``n = 2``, since an earlier activate of its tenant is also an earlier activate. The relations of
the six pairs of candidates (scope overlap, same kind, two activates to one rank, two activates of
one tenant, the last a 3-bit compare) are formed in parallel too. From them each pair of candidates gets the
permit that the later one needs after a pass of the earlier one. A later candidate with two
earlier passes fails on width, so one earlier pass is all a permit has to account for. Only the
four pass bits then ripple through the priority chain, which picks the first two eligible
candidates and selects each permit with the pass bits before it. Lane 0 carries the first pass in
offer order.

The tenant permit did not lengthen the chain. We compared the pick before and after the change
with Yosys, each output on its own, mapped to generic two-input gates by ABC, and counted the
longest path with ``ltp``. ``split_out`` is on the loop too, because it sets the split flags in
tq_act_budget that give the priority of the next permits.

.. list-table::
   :header-rows: 1

   * - Output of ``tq_gate_pick``
     - Gate levels before
     - Gate levels after
   * - ``pass``
     - 32
     - 26
   * - ``lane``
     - 37
     - 34
   * - ``outcome``
     - 37
     - 37
   * - ``other_out``
     - 29
     - 26
   * - ``split_out``
     - none
     - 28

These counts move by a few levels with the way ABC restructures the logic, so we read them only as
showing that nothing got deeper. ``make synth`` gives the timed figures.

Activate tracker
~~~~~~~~~~~~~~~~

``tq_faw_track`` keeps for every rank the remaining distance of its last four activates (tFAW), of
its latest activate (tRRD_S) and of the latest activate in each bank group (tRRD_L). Distances are
9-bit values measured from slot 0 of the next decision. They drop by 8 every cycle and saturate at
0, so nothing wraps. Tables of ``max(0, k + t - 8)`` for the eight slots are built from the active
TIMING registers away from the loop, so the issue bus only selects table entries and takes two
small maxima before the first-slot flops. Nine bits are needed because the reset value is 271: the
reset state stands for four activates 255 clocks wide at slot 0 of offer 1, which is decided two
cycles after reset ends.

Register block
--------------

``tq_csr`` decodes APB in the setup phase and answers in the first access cycle, so local accesses
have no wait state. Shadow and active registers are held as ``cfg_t`` records, and reads and writes
go through one pair of pack and unpack functions. Statistics accesses are forwarded on the register
bus and complete one cycle after its acknowledge. TENANT_INT_ENABLE is the one enable that a unit
reads and that is not shadowed. It is kept apart from the active set and joins ``cfg_if.cfg`` as the
field ``tenant_int_enable`` at the output, so it follows every write while the active set changes
only at a commit.

``tq_csr_sanitize`` takes a snapshot of the shadow set one cycle after a commit request. Three chains
run side by side, each stage holding at most one add:

- the estimation period is divided by the window (14 steps) and rounded, then 2^32 is divided by the
  sanitized period for EST_RECIP (27 steps);
- the activate ceiling C comes from ``8 * W / TFAW`` (13 steps) and bounds the channel, subchannel and
  rank limits in that order, with the tenant limits in the rank step, then MIN_SHARE;
- the remaining rules run in the order of their dependencies.

The result is ready 52 cycles after the request. It is copied to the active set at the first bucket
end after that. ``tq_csr_divide`` is the shared restoring divider, one quotient bit per cycle.

``tq_timebase`` counts buckets of BUCKET_LEN cycles, bucket indices 0 to 15, and windows per
estimation period. The sanitizer hands it the number of windows per period, so it needs no divider.

Refresh guard
-------------

``tq_ref_guard`` holds one ``tq_ref_rank`` per rank (debt, tREFI timer, self-refresh flag, same-bank
set and pull-in age) and one ``tq_ref_raa`` per rank with its 32 RAA counts. Each bank keeps a base
count and two flags for an activate or a decrement in the last cycle, and one adder per bank applies
that step in the next cycle from registers. The block, request and hot flags are compared once per
bank on the count of the cycle, before the cycle's own passes, and registered, so they trail the
passes by one cycle and the issue bus reaches only the step flags. Two activates to one bank are at
least tRC apart, so the late block is exact for legal offers, and the gate's checker asserts the
scheduler rule that keeps it so. This replaced the per-outcome compares against shared thresholds
(RAAMMT - 1, RAAMMT + REF_DEC and the rest), and the eight ``tq_ref_raa`` went from 56,408 to
36,128 cells in the hierarchical run of ``make synth``. The same stage gives each rank a pulse
when a bank's block rises, with the lowest such bank, for the statistics. Debt is kept for 0, 1
and 2 payments as before.

Budgets and credits
-------------------

``tq_act_window`` keeps 16 bucket counts and a running sum. It is used per rank, per subchannel and
for the channel, with the pass count of the cycle as the select of precomputed sums. The bucket
that the next bucket reuses is subtracted at the bucket end, so no cycle adds more than one bucket.
``tq_act_split`` divides the channel headroom by the demand of the next offer, with the older-flag
priority deciding only when the demand exceeds the headroom. A subchannel whose flag register is
set counts at least one activate of demand, so a unit freed while its replay is on the way is kept
for it. The raise is made on the flag register and the C1 demand before the shares are formed, so
the issue bus still only selects a share. With each flag the unit registers the tenant of the first
``split_out`` candidate that raised it, a four-way select after the issue bus that feeds only that
flop. The priority, the flag registers and those tenants go to ``tq_tenant``. ``tq_cas_credit``
keeps one signed credit with 8 fraction bits and its permits for 0, 1 and 2 charges.

The replay case of the unit bench holds the channel at its limit with 4-cycle buckets, so one unit
is freed per bucket. Subchannel 0 asks every cycle and subchannel 1 replays every 4 cycles:

.. list-table::
   :header-rows: 1

   * - Replay cycle in the bucket
     - Replays passed, demand rule alone
     - Replays passed, with the reservation
   * - 0
     - 27 of 58
     - 27 of 58
   * - 1, 2 or 3
     - 3 of 58
     - 19 of 58

With the reservation a replay still loses one bucket in three at cycles 1 to 3. Subchannel 0 is
withheld in the same cycle as the replay, so both flags rise together, and the tie goes by the
cycle parity, which is the same in cycle 0 of every bucket. The tenant bench gives the same figures
for the last unit of a tenant.

``tq_energy_credit`` is the actuator of the power cap. It registers the EW weight of each of the
four lanes right after the issue bus, so the only logic the decision feeds is a weight select. In
the next cycle the credit adds the refill from the loop less the four weights, and the same sum
less the cap is formed beside it, so the cap needs no second carry chain after the first. The permit is the sign of the new credit, registered. The charge of a cycle therefore
reaches the permit two cycles later, which the overrun bound of the specification counts.

The cap is the larger of the depth and 256 cycles of the refill, a compare on the refill flop shifted
by eight. With a cap of DEPTH alone (16,384 pJ, three cycles of the budget in the power-cap
tests) the credit dropped 85 to 217 mW of refill per estimation period in the activate-heavy run,
while the scheduler's requests went to one or two ranks, and the period's power swung by that much
from one period to the next. The loop answers such a swing a period late and doubles it. The
background (384.0 mW in every period), the activate share of the command energy (0.584 to 0.594)
and the telemetry mean (within 14 mW of the model) did not move. A NumPy model of the loop on a
scheduler of the same kind (``dv/unit/loopchk/loop_plant.py``) weighed the cap against a shorter
estimation period, a lower integral gain and the background fed forward. Over 12 runs each, the
spread of the period means after a step was 2.73 % of the limit with the old cap, 2.28 % with a
period of 2048 cycles and 3.33 % with half the gains, and the background fed forward changed
nothing because the background did not move. A cap of 256 cycles of the refill gave 1.48 %, as
good as a fixed 1,048,575 pJ at that budget (1.50 %), and it keeps the carried energy the same
share of every budget.

Tenant budgets
--------------

``tq_tenant`` sits next to ``tq_act_budget`` in ``tq_decide`` and reuses its parts. Each tenant has
a ``tq_act_window`` with 11-bit bucket counts and a 15-bit sum, sized for four activates a cycle.
The lanes of the issue bus are compared with every tenant index and counted, and that count (0 to
4) is the select of the window and of the permits.

The ramped limit is a 16-bit flop per tenant behind a registered target, the same rule as in
``tq_cap_combine`` but without the ceiling and emergency clamps. A class gain is found by
comparing the active map with a copy of the map from the cycle before, in the cycle after a commit
pulse. In that cycle the limit in force is the smaller of the ramp flop and the window sum flop,
which is the sum of the commit cycle, and the ramp continues from it. The extra compare sits on
register outputs only.

Both the headroom and the at-limit compare start from the window sum less the dropping bucket,
which comes from flops and the bucket end. One subtraction per tenant against the limit (and one
against TENANT_ACT_LIMIT) is clipped to 0..8, so the results for 0 to 4 passes need only 4-bit
logic. ``split_allow()`` then runs for every pass count and both priorities, 10 copies per tenant,
on the demand from the tap's C1 decode, raised to 1 on a subchannel whose flag register is set when
its registered tenant is this one. The decision reaches the permit flops through the lane
count and a 10-way select per tenant and subchannel, and the shared priority from
``tq_act_split`` is one of the select bits. That priority is a few gates after ``split_out``, so
it arrives with the lanes.

The reached pulse comes from a flop, and so does the sum readout, which is the window's own
sum flop.

A flat synthesis of ``tq_tenant`` alone with the steps of ``syn/synth.tcl`` (eight tenants, ports
made flat by a wrapper) gives 17,938 cells, 1,881 of them flops. The eight windows hold 1,528 of
the flops. With the shift-register windows noted under `Area`_ the unit came to 14,281 cells in
the hierarchical run. The checker ``tq_tenant_chk`` is bound at ``tq_decide`` rather than at the unit,
because excusing minimum-share passes needs ``budget_if.min_share_ok``. The unit bench
instantiates it directly.

Row-hammer steering
-------------------

``tq_rh_steer`` sits in the decision partition beside the budgets. It holds the settings in force
(mode, RH_HOT and the gap), one refill timer for all ranks and a signed bucket per rank. The ramp
table is a priority mux on registered state and the active registers, and the halving is a shift.
For every rank both outcomes of the cycle (a hot pass or none) are formed from registered state,
clamped to RH_BURST and checked against the floor before the issue bus arrives, so the bus only
selects the next bucket and the registered permit. The gate selects the hot bit of a candidate from
the registered mask by rank and scope, as it does for the RAAMMT block, and ANDs it with the rank's
permit inside the precomputed activate permits, so the priority chain is unchanged. The unit is
1,926 cells in a flat synthesis of its own (138 flops).

The split flag of ``tq_act_split`` remembers the rank and bank of the activate that set it. The
gate gives a ``split_clear`` bit per candidate for an activate that no channel-wide headroom can
free (TIMING, RAA, a rank or subchannel budget, steering, emergency), and ``tq_act_split``
compares the candidates' rank and bank against the remembered one from C1 state, next to the flag,
so only one AND per candidate joins the flag update. ``split_out`` now also needs every other activate throttle
to permit, through two more precomputed terms per candidate. ``tq_gate_starve`` keeps one
``offered`` bit per bank (256 flops), set by any candidate whose scope covers the bank and cleared
at every tick, and an age whose bank saw no offer since the last tick restarts there.

Power loop and limit combiner
-----------------------------

``tq_cap_combine`` keeps every limit in one flat list of 15 entries (8 rank, 2 subchannel and 1
channel activate limits, 2 read and 2 write rates) so that the minimum, the ramp and the emergency
clamp are one piece of logic. The target is registered before the ramp, so the minimum over the
sources is off the loop. The power cap is no longer one of its sources.

``tq_cap_pi`` is a small sequencer that runs a controller step in seven cycles. Its output is a
command-power budget in milliwatts with 12 guard bits. ``tq_cap_budget`` ramps that request into the
applied budget, converts the applied budget into the credit's refill, and keeps the in-force flag
that holds the credit after the cap is left until the ramped refill reaches the peak command
energy. The controller, the period mean and the refill conversion share one ``tq_mult`` (two
stages), and the controller has priority on it. A conversion is issued only when the applied
budget changes, at most once per loop update plus once per bucket while it ramps.

A source switch starts a step at once on the estimator's last period, which the step at its
``est_valid`` has usually measured already, and a fallback and its return can fall in the same
period. Only the first step on a source after each ``est_valid`` adds the integral term, and a
repeated step renews the proportional term alone. With the integral term on every step, a fallback
just after a step down in the limit moved the budget twice for one error and the next period read
14 to 19 % below the limit in the corrupted-telemetry runs. The credit's cap did not cause it. With
the cap back at DEPTH the same double step was there (1658 to 1226 mW on one estimate of 2316 mW)
and the period fell 4.99 % short, just inside the target. In the loop model, two switch steps
after a step with the integral term on each took the worst period 23 % past the limit with the old
cap and 28 % with the new one, and without the repeated term the switches changed nothing.

We moved the power cap from the ceilings to an energy credit because scaling the physical activate
and column ceilings by one fraction made the plant's gain depend on the traffic mix. With reads, a
mix and an activate-heavy stream the slope of power against the fraction differed by a factor of
about two, and near the bottom of the fraction a single activate per window was a step of several
percent. With the credit binding, command power follows the budget at one milliwatt per milliwatt,
so one gain rule serves every mix.

Telemetry
---------

``tq_telem_check`` validates one stream and is used three times (power and each DIMM). The filters
follow "Reduced-complexity single and multiple constant multiplication in floating point" (section
3.1, the pipelined adder graph with minimal adder depth): ``tq_fir_graph`` forms the six distinct coefficient products in two
adder stages, each constant at the depth of its signed-digit count, and ``tq_fir_filter`` holds the
transposed delay lines and rounds half to even. The two temperature streams share one graph and
carry the DIMM through it as a tag.

Energy estimator and thermal unit
---------------------------------

``tq_energy_sum`` registers the command and background energy of each cycle before the wide
accumulator, so no cycle holds more than one 40-bit add. ``tq_energy_conv`` turns the period total
into milliwatts with three passes over one 40 x 16 ``tq_mult``. ``tq_therm_emer`` is the synchronizer
wrapper followed by a 3-bit history of the synchronized level and the qualified flop, which is set
when the last F samples are all high, cleared when they are all low, and goes to the gate with no
further logic. ``tq_therm_step`` and ``tq_therm_pd`` hold the step of one DIMM and the
power-down requests.

Statistics
----------

``tq_stats`` keeps 39 counters of 32 bits, each with its own incrementer, and answers register reads
from flops two cycles after the request. ``tq_stats_log`` registers every event source once, keeps
one pending event per source with its time, and writes one per cycle, in round-robin order, into a
64 x 64 ``tq_ram_2p``.

The log's RAM is the platform's register-file macro ``fakeregfile_64x64``: 64 words of 64 bits,
one write port with a bit write mask and one read port with registered read data.
``tq_ram_2p`` instantiates the cell by name at that size and builds every other size from flops.
The platform's Verilog model of the cell has a single address, so
``rtl/lib/tq_regfile_64x64_model.sv`` models it from the pins of its liberty view for simulation.
Enables and mask bits are taken as active high, the read data changes only at a clock edge with
the read enable and holds otherwise, and a read of the word written at the same edge returns X.
The log never relies on that read, because an entry at or past the count reads 0. The synthesis
flows read the liberty view in place and name its cells black boxes, so the model among the
sources is never synthesized: ``syn/synth.tcl`` does it for the cells of ``MACRO_LIBS`` in
``syn/flow.mk``, and the stock flow for those of ``ADDITIONAL_LIBS``, which ``syn/config.mk``
sets with the abstract for ``tq_stats`` and the whole block only. The netlist simulations of
``dv/gate`` take the model in place of the black box. In the hierarchical run of ``make synth``
the macro took ``tq_stats`` from 39,442 to 18,424 cells: the RAM went from 21,009 cells
(3,050 µm²) to the macro and one tie cell (229 µm²).

The one-port wrapper ``tq_ram_1p`` writes at the clock edge when ``en`` and ``we`` are high. A read
(``en`` high, ``we`` low) gives ``rdata`` in the next cycle, which holds until the next read. No unit
of this release instantiates it, and the library bench ``test_lib`` checks it.

Budget pooling
--------------

``tq_pool`` sits beside the power loop and gives it its limit. The ring input is registered as it
enters, so a hop runs from register to register and the ring ports take the ordinary input delay
of the block instead of a tenth of the cycle. The token decision looks at the type and epoch of
the registered flit and at the unit's rejoin and master state in the cycle after the arrival, and
puts the flit, or a token that the master issues, into the first of three pipeline registers.
Unknown flits and forwarded tokens go through the same registers, so every flit leaves exactly four
cycles after it arrives and there is never a collision at the output. The input register clears
in reset, which drops a flit that arrives then. A visit is split over the two cycles after the
decision (``tq_pool_visit``):

- In the first cycle every difference that the case table needs is formed from registered operands
  in parallel (surplus, the gaps to the floor, ``R - F``, ``F - R``, the room under the maximum
  borrow and each comparison against the three terms of a take-back), the case is chosen, and the
  terms of the minimum are clamped to 0..8191 and registered. It holds about two dozen adders of at
  most 20 bits, none behind another.
- In the second cycle a four-input minimum of 13-bit terms selects the amount, and one add or
  subtract per field writes ``B``, ``Lt``, ``C`` and the outgoing token together.

Only one visit can be in progress, because a token that meets a visit is dropped, so no state
bypass is needed. The idle counter and its three thresholds are compared by subtraction in the
decision cycle. The limit, ``in_use`` and ``rejoin`` are registered one cycle after the state and
reach the loop together. The event and state records for the statistics leave from registers of
their own, so no path runs from the partition's inputs (the active registers and the ring) to its
outputs. The first layout of the partition, with those records combinational, missed setup by
−1043.9 ps at the slow corner from ``cfg_if.cfg`` to ``pool_if.events``, because such a path has
only the part of the cycle that the constraints give neither side. The dead band and the room in
the token add four sums to the first cycle of a visit (the want level beside the surplus, ``H - F``,
``H - F - B`` and ``F + B - 8191``), whose signs pick the cap of a return without a compare after
them. In the loop, ``tq_cap_pi`` takes the pool's limit as the setpoint target,
steps straight down to it while pooling is in use, and follows it in every cycle of a rejoin.
``tq_csr`` holds the five pool registers after CREDIT_CFG in the shadow range, and ``tq_stats``
has the readouts, the eight counters and two more pending-event sources for the log.

Timing
------

``make synth`` maps the whole block to the ASAP7 RVT cells at the slow corner with a 3125 ps clock
and times it before placement on data pins. The README gives the latest figures. The decision loop
runs from the tap's C1 flops through the gate's priority chain and the issue bus into the tracker's
first-slot flops, and is reported on its own.

The ten worst setup paths of the ``make synth`` run with steering (commit 48c0396) all meet
3125 ps. Six run from the APB address port, which carries a 35% input delay, through the register
decode into six flops (slack +244.7 ps to +463.5 ps), and the other four start at
one register and end in four others (+478.3 ps to +490.7 ps). The mapped netlist names neither,
so we have not placed them in a unit. None of the ten is on the decision-to-permit loop, which had
+1223.9 ps in that run.

Area
----

``make synth`` also synthesizes the full-size block with the unit boundaries kept
(``read_slang --best-effort-hierarchy``) and sums the ``stat -top`` report of that run per unit
with ``scripts/unit_cells.py``. The flat run stays the one that is timed and whose cell count we
quote (204,260 cells with steering, 238,159 before the area changes and steering). The
hierarchical total is higher because no logic is merged across unit boundaries.

Every unit comes out of the hierarchical run as a module of its own, so a unit's row holds the
cells of the unit and of every module below it. A submodule that yosys inlines into its parent
would be counted with the parent unit, but in these runs every submodule kept a module of its
own. The cells left in ``tq_top`` and in ``tq_decide``, which only holds units, are listed as
glue. The RAA counters (the eight ``tq_ref_raa``) are listed apart from the rest of the refresh
guard.

The table gives each unit before steering, on main with the event-log macro and the lean
activate windows (commit 303995f, ``make synth_units``), and with steering and the late RAA flags
(commit 48c0396, the hierarchical part of ``make synth``). The RTL of every unit outside the
steering change is the same in both runs, so their differences of up to 517 cells
(``tq_faw_track``) are the spread of the synthesis itself.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Before steering
     - With steering
     - Share
   * - ``tq_csr``
     - 29,812
     - 30,447
     - 13.9 %
   * - ``tq_cmd_tap``
     - 3,800
     - 3,798
     - 1.7 %
   * - ``tq_faw_track``
     - 17,171
     - 16,654
     - 7.6 %
   * - ``tq_gate``
     - 22,275
     - 28,481
     - 13.0 %
   * - ``tq_ref_guard`` without the RAA counters
     - 4,170
     - 4,320
     - 2.0 %
   * - RAA counters (8 ``tq_ref_raa``)
     - 56,408
     - 36,336
     - 16.5 %
   * - ``tq_rh_steer``
     - --
     - 1,815
     - 0.8 %
   * - ``tq_act_budget``
     - 8,707
     - 8,966
     - 4.1 %
   * - ``tq_tenant``
     - 14,281
     - 14,288
     - 6.5 %
   * - ``tq_cas_limit``
     - 6,788
     - 6,788
     - 3.1 %
   * - ``tq_energy_credit``
     - 1,004
     - 1,004
     - 0.5 %
   * - ``tq_cap_loop``
     - 15,159
     - 15,176
     - 6.9 %
   * - ``tq_pool``
     - 5,965
     - 5,973
     - 2.7 %
   * - ``tq_telem``
     - 12,403
     - 12,350
     - 5.6 %
   * - ``tq_energy_est``
     - 7,074
     - 7,074
     - 3.2 %
   * - ``tq_thermal``
     - 2,373
     - 2,373
     - 1.1 %
   * - ``tq_stats``
     - 18,353
     - 23,737
     - 10.8 %
   * - Glue (``tq_top`` and ``tq_decide`` themselves)
     - 124
     - 124
     - 0.1 %
   * - Total
     - 225,867
     - 219,704
     - 100 %

Steering costs 14,456 cells in the hierarchical run: 6,206 in ``tq_gate`` (the steering term in the
precomputed activate permits, ``split_clear``, ``hot_pass``, ``steered`` and the 256 offered bits
of the age restart), 5,384 in ``tq_stats`` (eight withheld counters, the dropped and RAA
leave-out counters, the hot-bank counts and the log source), 1,815 in ``tq_rh_steer``, 635 in
``tq_csr``, 259 in ``tq_act_budget`` with the remembered rank and bank of the split flags, and 157
in the refresh guard and ``tq_tenant``. The late RAA flags took the counters from 56,408 to 36,336
cells in the same change, so the block came out 6,163 cells smaller.

The repairs of the power loop and the pool (commit f35856d) were synthesized in the same way, with
219,641 cells in all. ``tq_cap_loop`` grew by 253 cells to 15,429 (the estimator offset, its clip
and the setpoint select of the entry cycle) and ``tq_pool`` by 14 to 5,987 (the visit's loan input
and the registered master rise). ``tq_act_budget`` went from 8,966 to 8,849 with the split release
compare moved into ``tq_act_split``, which eqy proved equivalent. The other units did not change
and moved by up to 213 cells (``tq_stats``), the spread of the synthesis.

We cut the RAA counters twice. First each count's step was applied one cycle late: a bank keeps
a base count and two flags for an activate or a decrement in the last cycle, and the decrement of
each BA is registered with them. One adder per bank then adds the step from registers alone. This
replaced the incrementer, the two saturating subtracts and the 9-bit outcome select of every
bank, and took the eight ``tq_ref_raa`` from 77,272 to 56,416 cells. Then the RAAMMT block, the
refresh-management request and the hot flag were compared once per bank on the count of the
cycle and registered, one cycle late, in place of the four outcome compares that the lanes
selected from.

The candidates below were measured as noted. The figures for a single module come from a flat
synthesis of that module alone with the steps of ``syn/synth.tcl``, which has no make target.

- ``tq_act_window`` read its 16 bucket counts at ``bucket`` and ``bucket + 1`` through two 16:1
  multiplexers. It now keeps a count of the current bucket and a shift register of 15 finished
  buckets, which is the same window because ``bucket`` only advances at a bucket end (proved
  cycle-equivalent on a scratch build, not in ``make formal``). In single-window runs a rank
  window went from 1,002 to 475 cells, a subchannel window from 1,189 to 607 and the channel
  window from 1,385 to 790. In the hierarchical run ``tq_act_budget`` went from 14,701 to 8,707
  cells and ``tq_tenant`` from 19,124 to 14,281.
- The event log moved onto the platform's 64 x 64 register file (see `Statistics`_ above), which
  took ``tq_stats`` from 39,442 to 18,424 cells in the hierarchical run.
- The 55 statistics counters of ``tq_stats`` each carry a 32-bit incrementer. On a copy of the
  unit, an 8-bit low part per counter with a pending carry and one 24-bit incrementer that serves
  the pending carries in round-robin order (a read or a load adds the carry on the way out) took
  a flat synthesis of ``tq_stats`` with the macro from 18,690 to 18,539 cells, but its area from
  2,928 to 2,944 µm², with 61 more flops. Serving the counters in a fixed rotation gave
  18,555 cells. The incrementers saved are paid back by the 55-way select of the upper parts
  into the shared incrementer and a hold select on every upper bit. A counter that adds up to
  eight a cycle carries out of its low byte every 32 cycles, while a carry can wait for the other
  54, so it would need a second pending bit as well. We left the counters as they are.

Layout
------

``make pnr`` runs the stock OpenROAD flow on the reduced build (two ranks per subchannel, two bank
groups), partition by partition. The whole reduced block is 121,801 cells after the flow's
synthesis, and a first attempt on an earlier version of it was stopped in detailed routing after
nearly four hours. ``tq_decide`` holds the tap, the gate, the activate tracker and the five
permit units, so the decision-to-permit loop is placed and timed whole. Every other unit is a
partition of its own.

A partition port that joins two partitions is named through its interface (``cfg_if.cfg``,
``issue_out.lane``), and ``syn/tq.sdc`` splits the cycle at such a port. The sending side must
deliver the signal by the split point and the receiving side has the rest, so two partitions
that each meet their constraints meet the cycle together. The split points come from the
synthesized partitions:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Ports
     - Split
     - Reason
   * - ``issue_out``, ``issue_if``, ``ref_out``, ``ref_if``, ``stats_bus``
     - 64 %
     - The issue bus leaves the gate's priority chain in the cycle it is used (about 1,180 ps
       after the clock before placement), the refresh hints are gated with ``rst_n``, and the
       statistics bus carries the APB address. The statistics counters need about 620 ps after
       the bus.
   * - ``therm_if.emergency``
     - 10 %
     - The qualified emergency level enters the gate decision, about 1,000 ps before the issue
       bus. It leaves tq_thermal straight from its qualifier flop, with no reset gate.
   * - Every other interface
     - 30 %
     - Registered unit outputs, at most about 310 ps after the clock before placement.

Every port delay is counted from the clock arrival at one register of the partition
(``-reference_pin``), because the flops on both sides of a boundary sit on the same clock tree.
With the delays counted from the bare clock edge, a propagated clock tree made every input path a
hold violation of about the insertion delay: the second attempt left ``tq_decide`` at −209 ps
after hold repair with 2,201 endpoints to fix. Referred to the tree, a boundary output must not
change before the clock reaches the register, and an input is timed from that arrival, so setup and
hold across a boundary are split as they will be once the partitions join. OpenSTA keeps one
reference pin per port, so the maximum delays are counted from it too, which moves the clock
latency from the receiving side's budget to the sending side's. The reset arrives within a tenth of
the cycle. The routed partitions are timed at both corners against ``syn/tq.sdc`` as it is now
(``syn/pnr_sta.tcl``).

The third attempt ran on the RTL of the energy credit, at most two partitions at a time, with each
flow's run time and the peak memory of its largest process in the report:

- ``tq_decide`` (43,003 cells after synthesis) had 19 hold endpoints after the clock tree, which
  18 buffers fixed, and after global routing +147.2 ps setup and +23.8 ps hold at the slow corner.
  Its detailed router needed up to 12.7 GB and brought the violations from 12,553 after the first
  pass to 0. It passed every criterion: +198.6 ps setup and +17.1 ps hold at WC, +817.4 ps and
  +3.6 ps at BC, 41,393 cells, 3.3 h.
- ``tq_energy_est`` passed every criterion: +312.5 ps and +36.5 ps at WC, +471.8 ps and +12.9 ps
  at BC, 7,470 cells, 0.73 h, 3.5 GB.
- ``tq_thermal`` first failed setup by −119.5 ps at WC, from ``rst_n`` through the reset gate of
  its outputs to ``therm_if.pd_req``, when every thermal output split at a tenth of the cycle. The
  emergency level now leaves without the reset gate and only that port splits early. Laid out
  again on that RTL, it passed every criterion: +167.0 ps and +47.1 ps at WC, +246.4 ps and
  +22.1 ps at BC, 2,476 cells, 0.25 h, 2.4 GB.
- ``tq_telem`` passed every criterion: +743.6 ps and +14.2 ps at WC, +852.5 ps and +6.1 ps at BC,
  13,264 cells, 0.94 h, 5.0 GB.
- ``tq_cap_loop`` passed every criterion: +563.3 ps and +20.5 ps at WC, +840.8 ps and +9.5 ps at
  BC, 15,371 cells, 3.2 h, 6.0 GB. Its detailed router took four passes and three tile passes from
  3,611 violations to 0 on a machine that the other layouts and the test runs shared.
- ``tq_csr`` (27,792 cells after synthesis) and ``tq_stats`` (27,255) did not finish when they were
  started again with up to three layouts and the test runs at a time. Their global routing alone
  took about an hour each. The detailed router of ``tq_stats`` was killed by the kernel for lack of
  memory at 9.5 GB in its second pass, and the one of ``tq_csr`` was stopped at 90 % of its first
  pass because it could not finish in the time left. We then continued both flows from their
  global routing, on the same RTL and flow settings, with the two routers and no other layout of
  that size on the machine. Both passed every criterion:

  - ``tq_csr``: +515.3 ps setup and +24.7 ps hold at WC, +730.2 ps and +10.5 ps at BC, 27,441
    cells, 0 DRC violations. The router took seven passes from 8,992 violations to 0 in 2.1 h, and
    the flow steps from synthesis to the report took 4.3 h in all, with 9.5 GB at most.
  - ``tq_stats``: +399.8 ps and +13.3 ps at WC, +776.6 ps and +2.7 ps at BC, 25,789 cells,
    0 DRC violations. Seven router passes from 7,284 violations to 0 in 2.6 h, 3.7 h of flow steps
    in all, 10.1 GB at most.

  With that, every partition of the release RTL has passed ``make pnr``'s criteria.

The fourth attempt ran on the RTL with the tenant budgets, the credit cap, the loop rules of
review finding T2 and the registered ring input, two partitions at a time:

- ``tq_pool``: +125.9 ps and +36.7 ps at WC, +869.7 ps and +13.4 ps at BC, 7,447 cells, 0 DRC
  violations, 1.16 h, 2.9 GB at most.
- ``tq_cap_loop``: +397.2 ps and +18.8 ps at WC, +840.7 ps and +7.2 ps at BC, 15,232 cells,
  0 DRC violations, 1.05 h, 5.6 GB at most.
- ``tq_decide``: routed with 0 DRC violations and hold met (+16.4 ps at WC, +7.1 ps at BC), but
  setup missed by −502.8 ps at WC and −241.4 ps at BC, 53,454 cells, 3.56 h, 15.4 GB at most. All
  16 failing endpoints at both corners are the ``cand_out.demand_act`` and
  ``cand_out.demand_tenant`` ports, fed from ``cfg_if.cfg`` (the tenant map) through the tap's C1
  demand decode. A path from an input port straight to an output port gets no time at all under
  the 30 % split. The partition exported the whole candidate interface, but nothing outside it
  read the demand fields (``tq_stats`` took ``tq_cand_if.unit`` and never used them), so the
  whole block drops them and ``make synth`` meets timing. The partition's output and tq_stats now
  take the modports ``fwd`` and ``stats``, which leave the demand fields out, and ``tq_decide``
  needs a new layout on that RTL. Every other endpoint met setup, the worst at +57.3 ps at WC.

``tq_csr`` and ``tq_stats`` were not laid out on this RTL.

The fifth attempt ran on main with the ``fwd`` and ``stats`` modports (commit 81ebb2e), two
partitions at a time on an otherwise lightly loaded machine:

- ``tq_decide``: +90.5 ps setup and +23.8 ps hold at WC, +797.6 ps and +7.5 ps at BC, 54,053
  cells, 0 DRC violations. The router brought 14,826 violations after its first pass to 0 in four
  passes (56 minutes), and the flow took 1.44 h with 14.1 GB at most. No port of the partition
  carries the demand any more. The worst setup path at WC runs from ``rst_n`` to the issue bus
  output ``issue_out.charged``.
- ``tq_stats``: +276.0 ps and +6.3 ps at WC, +730.7 ps and +0.9 ps at BC, 34,914 cells, 0 DRC
  violations. Four router passes from 8,535 violations to 0 (64 minutes), 1.38 h of flow and
  10.1 GB at most.
- ``tq_csr`` (commit 52d8930, whose RTL is that of 81ebb2e): +533.6 ps and +23.1 ps at WC,
  +754.6 ps and +8.4 ps at BC, 31,588 cells, 0 DRC violations. Four router passes from 10,119
  violations to 0 (45 minutes), 0.96 h of flow and 10.5 GB at most.
- ``tq_thermal`` stopped at pin placement at 20 % utilization. The tenant map and limits widen the
  configuration bus, so the partition has 1,688 pins against 1,668 places on the die's edge. At
  15 % it passed: +163.6 ps and +43.3 ps at WC, +244.3 ps and +23.4 ps at BC, 2,474 cells.
- ``tq_telem`` (+747.2 ps and +13.0 ps at WC, +856.0 ps and +5.0 ps at BC, 13,250 cells),
  ``tq_energy_est`` (+348.8 and +37.2 ps, +486.0 and +14.1 ps, 7,499 cells), ``tq_cap_loop``
  (+397.2 and +18.8 ps, +840.7 and +7.2 ps, 15,232 cells) and ``tq_pool`` (+125.9 and +36.7 ps,
  +869.7 and +13.4 ps, 7,447 cells) passed as well. The last two give the same figures as in the
  fourth attempt, because their RTL and the flow are unchanged.

With that, every partition passes on main's RTL, and the README has the table.

The sixth attempt ran on main with row-hammer steering, the event-log macro and the lean
activate windows (commit 48c0396, and 674a60a for ``tq_stats``, whose files are the same), one
detailed router at a time:

- ``tq_stats`` with the macro passed every criterion: +178.8 ps setup and +14.2 ps hold at WC,
  +674.9 ps and +5.6 ps at BC, 20,884 cells, 1.68 h, 8.6 GB.
- ``tq_decide``: +58.7 ps setup and +16.1 ps hold at WC, +800.3 ps and +4.5 ps at BC, 48,549 cells,
  0 DRC violations. The router brought 9,692 violations after its first pass to 0 in four passes
  (53 minutes, 16.8 GB at most), and the flow took 2.39 h on a machine that the synthesis runs and
  the tests shared. The worst setup path at WC runs from ``therm_if.emergency`` to the issue bus
  output ``issue_out.lane``, a path from an input port straight to an output port. The split
  release compare moved into ``tq_act_split`` after this layout started, and eqy proved
  ``tq_act_budget`` equivalent before and after, so the layout stands for the RTL on main.
- ``tq_csr``: +531.8 ps setup and +13.9 ps hold at WC, +752.6 ps and +4.8 ps at BC, 31,655 cells,
  0 DRC violations. It ran in two parts, because its detailed router (12.0 GB at most) could not
  run beside the one of ``tq_decide``: the flow up to global routing first
  (``PNR_STOP=grt``), then ``make pnr_csr`` again from there once ``tq_decide`` had finished, where
  the router brought 8,355 violations after its first pass to 0 in four passes and the second
  part took 0.87 h. The worst setup path at WC runs from the sanitizer's state to
  ``cfg_if.commit``.

With that, the three partitions that steering changed passed. The other five kept the layouts of
the fifth attempt, although steering had changed their ports: the configuration record gained the
steering fields and a MODE bit, and the issue bus gained ``split_clear``, ``hot_pass`` and
``steered``.

The seventh attempt laid out all eight partitions with ``make -j2 pnr`` on commit f35856d, the
repairs of the power loop and the pool. In the first invocation the kernel ended the detailed router
of ``tq_csr`` for lack of memory, while the flow of ``tq_stats`` and the test runs of the repairs
shared the machine. Make then let ``tq_stats`` finish and started no other partition, so
``tq_decide`` ran whole in the second invocation. That second ``make -j2 pnr``, in the same build
folder, took up the stages that the first had completed. When the router of ``tq_decide`` started
before that of ``tq_csr`` had finished, we held it stopped for about 55 minutes so the two never ran
together, and we held the router of ``tq_cap_loop`` stopped while the one of ``tq_decide`` stood at
16 GB. Every partition passed, with the figures of the README's table:

- ``tq_decide``: +140.4 ps setup and +8.7 ps hold at WC, +777.7 ps and +3.9 ps at BC, 47,951
  cells, 15.6 GB at most.
- ``tq_stats`` and ``tq_csr`` gave the figures of the sixth attempt again, because neither their
  RTL nor the flow changed.
- ``tq_cap_loop`` (+442.0 and +19.1 ps at WC, 15,592 cells) and ``tq_pool`` (+190.6 and +68.6 ps,
  7,827 cells) carry the repairs. ``tq_telem``, ``tq_energy_est`` and ``tq_thermal`` have the
  steering ports, ``tq_thermal`` 1,737 of them at 15 % utilization.

The second layout attempt, on the RTL before the energy credit, ran every partition at once on a
machine that the other builds and a full ``.ci/run`` shared, so the routers ran far slower than on
an idle machine. The figures come from ``make pnr``'s report script on each finished partition:

.. list-table::
   :header-rows: 1
   :widths: 20 12 14 14 14 14 12

   * - Partition
     - Cells
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
   * - ``tq_energy_est``
     - 7,812
     - +448.1
     - +52.9
     - +524.3
     - +13.7
     - 0
   * - ``tq_thermal``
     - 2,272
     - +112.1
     - +8.2
     - +216.6
     - +2.3
     - 0
   * - ``tq_telem``
     - 14,005
     - +563.2
     - +44.7
     - +751.8
     - +32.3
     - 0
   * - ``tq_cap_loop``
     - 17,367
     - +562.7
     - +69.8
     - +742.2
     - +17.6
     - 0

Every net of these four is routed and every port has a minimum and a maximum delay.
``tq_energy_est``, ``tq_telem`` and ``tq_cap_loop`` were laid out under the first budgets (half the cycle on each
side of a partition port) and pass the present ones. The other three did not finish:

- ``tq_decide`` (41,867 cells after synthesis) placed with a worst setup slack of −96.9 ps at the
  slow corner, from the emergency input to the issue bus, which the repair after the clock tree
  took to +17.5 ps. Hold repair then found 2,201 endpoints with data from a partition input that
  changes at the clock edge against a clock delayed by the tree. It took the worst hold slack from
  −254 ps to −209 ps (into the activate budget's rank permit) and the total from −164 ns to
  −33 ns, and was stopped there.
- The detailed router of ``tq_csr`` was stopped by the machine running out of memory.
- ``tq_stats`` was still in detailed routing.
