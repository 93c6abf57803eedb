Protocol model of offer, response and replay
============================================

We check the offer, response and replay rule of the interface specification (sections "Offer,
response and replay" and "Clocking and reset") with one Murphi model, ``dv/model/gate_replay.m``,
run by rumur. The model holds a scheduler, the three-offer command path, the leave-out rule of
the gate and a DRAM that checks order. ``make model`` builds each run from the same file with a
few constants changed, compiles the C output of rumur with ``cc -O2 -mcx16`` into
``build/model`` and runs it. The verifier log of every run, with any error trace, is left in
``build/model/<run>.log``.

The model was written and run after the gate RTL, not before it. It found no case in which the
rule that the gate implements is wrong, and its two counterexamples of the plan's rules are
replayed against the gate by ``test_gate`` and ``test_top_width_hold_replay``.

The model
---------

The scheduler serves one subchannel with one rank. Each bank has a queue of commands in arrival
order. Work arrives between cycles as pages (activate, read, precharge). A refresh request can be
raised at any time, standing for the refresh timer, and is raised by the hint that comes back with
a response (urgent, or a bank at RAAMMT). The scheduler keeps the five obligations as follows:

- An offer holds at most one command per bank and at most one activate, and a refresh goes alone.
- A command is offered again only after its response has come back 0.
- The next command of a bank may be offered while the earlier ones are still in flight.
- After a learned leave-out, nothing overlapping its scope is offered until that scope has
  nothing in flight. The oldest left-out command of the bank is then offered first.
- Activates wait while a refresh is owed and not yet in flight, and the refresh may be offered
  ahead of a left-out activate.

A response is visible three cycles after its offer and used from the fourth. The gate takes the
checks of the eligibility table in their order (RESET, HELD, ORDER, WIDTH, a second activate of
the offer as TIMING, RAA and THROTTLE). Every leave-out sets the hold counter of each bank in its
scope to 3, and every offer counts the other counters down. Reset clears the holds, puts every
bank at RAAMMT, makes the rank urgent and leaves out offers 1 to 3. Offers made in reset, and
offers whose responses fall in reset or in the three cycles after it, get a 0 response and never
reach the DRAM. A passing refresh takes every bank below RAAMMT.

The environment decides, per candidate and cycle, whether a throttle permits an activate or a
read. It also decides whether a passing activate brings its bank to RAAMMT, and when reset falls
and rises (1 to 3 cycles, once after the first reset). The DRAM keeps, per bank, the queue
position it expects next and whether the bank is open.

The model checks these properties:

- Every bank command that reaches the DRAM is the next one in the queue of its bank, so nothing is
  reordered, duplicated or lost once it has issued.
- No bank command passes a refresh placed before it, and a refresh finds every command placed
  ahead of it issued and every bank closed.
- Activates go to closed banks, reads and precharges to open ones.
- Every response belongs to a command in flight.
- No state is a deadlock (rumur's default stuttering check).
- No loss is checked as a bounded-progress property in the progress run. There the scheduler
  offers everything it may, and a throttle may leave a bank out only in the first 3 cycles of a
  stall, in place of the starvation guard. A bank with work must then never go more than 20
  cycles without a command reaching the DRAM, counted from the end of the last reset. 20 is the
  smallest bound that holds.
- In the replay run, rumur's liveness check shows that every state can reach one with empty
  queues and no refresh owed.
- Covers show that held candidates, held refreshes, RAAMMT and reset leave-outs, a full queue in
  flight, a reset with an open bank and a refresh moved ahead of a left-out activate are reached
  in the replay run, and width leave-outs in the width run.

.. list-table:: Runs
   :header-rows: 1

   * - Run
     - Banks
     - Queue depth
     - Scheduler
     - Throttling
     - Resets after the first
   * - replay
     - 2
     - 3
     - may leave any bank idle in any cycle
     - free
     - 1
   * - progress
     - 2
     - 3
     - offers everything it may
     - first 3 cycles of a stall
     - 1
   * - width
     - 3
     - 2
     - offers everything it may, in 3 candidate orders
     - free
     - 0

Every run has four candidate positions, a width of two and L = 3.

Decisions
---------

- Obligation 1 lets two banks fill only two candidate positions, so the width never binds there.
  The width run uses three banks, the smallest size at which it does.
- The model has no DRAM timing beyond the bank state. The scheduler may offer a command in the
  cycle after one it depends on (an activate right after a refresh), which is the most general
  case for the hold rule.
- A refresh takes its place in each bank's queue when it is first offered, after everything in
  flight and before everything not yet offered. Under rule 5 it moves ahead of a left-out
  activate together with the read and precharge of the page of that activate, because they
  depend on the activate. The order check uses this place.
- A left-out refresh makes every bank wait under rule 4, because its scope covers the rank.
- The refresh hint travels with the response, so the scheduler sees it three cycles after the
  decision.
- The model decides an offer when it is made, not in C2. The state of the gate changes only with
  its decisions, which are taken in offer order, so the outcomes are the same.
- Activate timing leave-outs are not modelled apart, because the gate treats every leave-out
  alike and the permit choice of the environment already covers them.

We did not write a second, cycle-by-cycle pipeline model. The gate reads its hold state in C2
and writes it at the end of C2, and every permit it uses in C2 was registered at the end of the
previous cycle from that cycle's issue bus. No state is read a stage before it is written, so
deciding each offer when it is made gives the same outcomes. tq_gate_hold keeps its counters
this way. The one alignment to keep is that the RESET window counts the offers reaching C2
(offers 1 to 3), not the first cycles after reset, and tq_gate counts it so.

Results
-------

The three variants put a rule of the plan back, and ``make model`` passes only if each still
gives its counterexample. The variants stop at the first error, so their state counts change from
run to run. Times are wall-clock on eight threads of a shared machine.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time (s)
     - Result
   * - replay
     - 237,120
     - 824,691
     - 34
     - no error, liveness holds
   * - progress
     - 357,727
     - 785,716
     - 4
     - no error, stall at most 20 cycles
   * - width
     - 705,634
     - 1,526,347
     - 46
     - no error
   * - hold_plan (a held candidate arms no hold)
     - 88,211
     - 227,185
     - 2
     - bank command overtook a refresh
   * - reset_plan (offers 1 to 3 after reset not left out)
     - 4,173
     - 6,719
     - 0
     - bank command out of order
   * - rule5_plan (refresh may not overtake a left-out activate)
     - 3,092
     - 4,543
     - 0
     - bank stalled past the progress bound

The longest stall of the progress run is a bank 1 activate that is throttled once and then waits
behind a refresh that rule 5 puts ahead of it, while the refresh is itself held once behind a
throttled read of bank 0. Two replays in series therefore sit inside the bound.

Counterexamples
---------------

The traces below are from one run each, with the cycles of each trace numbered from 1. Their
lead-in differs between runs because the search uses several threads.

Held candidate arms no hold (hold_plan):

- Cycle 11: the bank 1 activate is throttled, and bank 1 is held for cycles 12 to 14.
- Cycle 14: the bank 0 read is throttled, and bank 0 is held for cycles 15 to 17.
- Cycle 15: the bank 0 precharge is held and arms nothing.
- Cycle 17: the refresh, placed ahead of the left-out bank 1 activate, is held by bank 0 and arms
  nothing.
- Cycle 18: the bank 1 activate is offered again behind the refresh and passes, since bank 1 is
  no longer held.
- Cycle 21: the activate reaches the DRAM while the refresh is still owed.

With every leave-out renewing the hold on its scope, the refresh of cycle 17 holds bank 1 for
cycles 18 to 20 and the activate is HELD. ``dv/tests/cases/protocol_hold_renewal.txt`` replays
the same pattern, with a width leave-out of a bank 0 precharge as the first leave-out.

No reset rule (reset_plan):

- Cycle 1, ``rst_n`` low: the bank 0 activate is offered and the gate never sees it.
- Cycle 2, offer 1: the bank 0 read, offered while the activate is in flight, passes because no
  hold survives reset.
- Cycle 4: the response of the activate is 0.
- Cycle 5: the read reaches the DRAM before its activate.

Leaving out offers 1 to 3 with RESET, each arming its holds, fixes it.
``dv/tests/cases/protocol_reset_offers.txt`` replays it.

No rule 5 (rule5_plan): after reset every bank is at RAAMMT. Both activates were offered before
the refresh was requested, so without rule 5 each must be replayed before the refresh. Every
replay is left out with RAA, the refresh is never offered, and both banks stall past 20 cycles.
Rule 5 fixes it. The decisions of the gate are the same with and without rule 5, so this
variant has no case file.

What the models leave out
-------------------------

- Only one subchannel and one rank are modelled, with no same-bank scopes (REFsb, PREsb, RFMsb).
  Refresh management is folded into refresh, and reads stand for every column command.
- There is no DRAM timing, no CA bus, no two-cycle command and no activate timing, so the
  TIMING leave-outs of the first 31 offers after reset are not forced.
- The starvation guard, the exemptions, the budgets and the credits are not modelled. A throttle
  is a free choice per candidate, limited in the progress run as described above.
- The width run has a queue depth of 2, a scheduler that offers everything it may, no reset after
  the first, and no progress bound or liveness check. Three-bank progress runs were stopped
  unfinished after five minutes with over six million states, and the liveness proof of the width
  run did not finish in five minutes.

Protocol model of budget pooling
================================

We check the token protocol of the interface specification (section "Budget pooling") with a
second Murphi model, ``dv/model/pool.m``, at three instances on one ring. ``make model`` builds
and runs it in the same way as the gate model, with the runs and variants listed below. Every
counterexample of the model is also a case file, ``dv/tests/cases/pool_<name>.txt``, which the
ring testbench replays against ``tq_pool``.

The model follows the visit rules with the dead band, the Keep row and the room kept in the token
below 8191 (``H = 8191 - D``). A return is capped at ``U = min(8191, max(H, F + B))``, so an
instance can hand back all it borrowed but puts its own budget into the token only up to ``H``.
Two other changes of the same revision have nothing to act on in the model. It has no events, so
a lease expiry raised only with a loan changes nothing in it, and ``B`` is still set to 0 at every
expiry. The registers on ``events`` and ``state`` at the boundary of ``tq_pool`` delay what the
statistics see by a cycle, but nothing in the pool reads them, and the ring output and ``limit``
keep their timing, so the protocol is the same with them. The register at the ring input adds a
cycle to every instance. A hop of the model takes any number of ticks up to the round, so it
covers that cycle as well, and the model is unchanged by it.

Case files
----------

A case file is a script of events, one per line, for a ring of ``tq_pool`` instances. Lines that
begin with ``#`` are comments. The first line is ``# expect: <outcome>``: the result on a
``tq_pool`` that follows the specification, then what the rule that the case was written against
does. ``ring <n>`` gives the number of instances. Instance 0 sends to instance 1, and the last
instance sends to instance 0. Every other line is

::

   <cycle> <instance> <action> [<argument>...]

with the instance a number or ``*`` for every instance, in rising cycle order, and the file ends
with ``end <cycle>``. Cycle 0 is the first cycle with ``rst_n`` high after the reset of the whole
ring. Events at cycle 0 are in place before that reset is released, and every other event takes
effect in its cycle. Events of one cycle apply in file order, so a line for one instance can
override a line for ``*``. Amounts are in milliwatts and times in cycles.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Action
     - Meaning
   * - ``base <mW>``
     - The active PWR_LIMIT.
   * - ``floor``, ``step``, ``margin``, ``max_borrow`` ``<mW>``
     - The active POOL_BOUNDS.FLOOR, POOL_STEP.STEP, POOL_STEP.MARGIN and POOL_BOUNDS.MAX_BORROW.
   * - ``lease``, ``round`` ``<cycles>``
     - The active POOL_LEASE and POOL_ROUND.
   * - ``master``
     - Sets POOL_CTRL.MASTER.
   * - ``enable``, ``disable``
     - Sets or clears POOL_CTRL.ENABLE.
   * - ``hop <stages>``
     - Register stages on the hop from the instance to the next one, for every flit that enters
       the hop from this cycle on. A flit already on the hop keeps its delay.
   * - ``demand idle``
     - ``meas_valid`` is 0.
   * - ``demand surplus``
     - ``meas_valid`` 1, ``meas_mw`` 0 and ``bound`` 0.
   * - ``demand want``
     - ``meas_valid`` 1, ``meas_mw`` 65535 and ``bound`` 1.
   * - ``reset <cycles>``
     - Holds ``rst_n`` of the instance's ``tq_pool`` low for that many cycles. Its registers keep
       their values.
   * - ``drop_next_token``
     - Removes from the ring the next token that the instance sends.
   * - ``allow <mW>``
     - From this cycle on, the conservation check accepts an excess of up to this amount. 0 ends it.
   * - ``check <field> <value>``
     - In this cycle the instance's ``state`` has this value. The fields are ``borrowed``,
       ``lent``, ``claim`` and ``limit`` (``E``, signed) in milliwatts, and ``rejoin`` and
       ``drain`` as 0 or 1.

The testbench checks the conservation sum in every cycle, with a token inside an instance counted
with the FREE it arrived with, and it checks every ``check`` line. Since ``state`` leaves
``tq_pool`` from registers, a check sees the state of the cycle before. The cases use POOL_LEASE
and POOL_ROUND of 32 cycles, no margin, a step of 250 mW, a maximum borrow of 500 mW, bases of
750, 500 and 750 mW, and instance 0 as the master, so the master issues its first token in
cycle 96. Three cases need other amounts:

- ``pool_drain_full.txt`` fills the token, with a step and a maximum borrow of 2000 mW and bases
  of 10000, 5000 and 10000 mW.
- ``pool_return_above_h.txt`` fills it to ``H`` with a step of 2000 mW, a maximum borrow of
  100 mW and bases of 10000, 500 and 5000 mW.
- ``pool_dead_band.txt`` has a margin of 100 mW and a base of 65535 mW at instance 1, because a
  case can only hold a measurement of 0 or 65535 mW.

The cycles given in the comments of a case come from this timing and may be off by a cycle or two
in the RTL. Every check falls at least ten cycles away from the event it depends on.
``pool_enable_drain.txt``, ``pool_rejoin_base_write.txt``, ``pool_lease_round.txt`` and
``pool_return_above_h.txt`` expect the readings given under `Spec findings`_ and at the end of
the counterexamples below. With the cap of the earlier specification (``U = 8191`` whenever
``B > 0``) ``pool_return_above_h.txt`` fails its checks of instance 2's ``lent`` and ``limit`` in
cycles 230 and 270 and of the master's ``lent`` in cycles 240 and 270.

With no margin and a token far below ``H``, the dead band, the Keep row and the caps at ``H`` make
the same moves as the rules before them. The Keep row also drops the claim of an idle lender, and
no case has an idle lender with a claim. The ten cases written before these rules therefore hold
unchanged.

The model
---------

Each instance has the state of the specification: ``B``, ``Lt``, ``C``, the enable bit, rejoin
with whether it has dropped its first token, its base and its idle counter. The master is
instance 0 and keeps its epoch and whether it has issued since its reset or activation. At most
one token is on the ring. It carries FREE, RECALL and EPOCH, and the hop it is on.

- Amounts are in units of POOL_STEP. POOL_STEP is 1 and POOL_MAX_BORROW is 2. The bases start at
  3, 2 and 3, the floors are 0, 1 and 0, and a base write sets a base of 1 to 3, with the floor
  clamped to the base as the sanitizer does.
- FREE and RECALL go up to 4, which stands for 8191, so ``H`` is 3. Two lenders can fill the token
  to ``H``, a hand-back can take it to the top, and a recall can be clipped there.
- Time runs in ticks of a global clock. POOL_ROUND and POOL_LEASE are both 4, or 5 and 6 in one
  run. A hop takes at least one tick, and every three hops in a row take at most POOL_ROUND, so
  the ring keeps the bound of the specification whatever the delay of each hop.
- A visit takes place when the token arrives. In most runs the measurement is a free choice at
  every visit: idle, a surplus of at least a step, or wanting budget. A free choice stands for
  any measurement, so the dead band cannot change what these runs reach. Short follows from ``E``
  and the floor.
- In the ``pool_band`` and ``pool_band_write`` runs each instance holds a measurement ``M`` of 0 to
  5, chosen at the start and never changed, and POOL_MARGIN is 1. The choice at a visit then gives
  only ``V`` and ``K``, and the visit derives want, surplus and ``S`` from ``M`` and ``E`` as the
  specification does.
- The idle counter ``q`` of the model counts the ticks since the event that cleared it, so it is
  ``Q + 1`` and the rule ``Q >= X`` of the specification is ``q > X``. A counter that nothing can
  use (no loan, not in rejoin, not the active master) is undefined, which keeps the state space
  small.
- Lease expiry, the lender's restore and the rejoin timeout act on the tick. The master issues as
  soon as its wait is over, before the next tick.

The environment loses the token on any hop, resets any instance (with the token lost when it is in
or entering that instance), clears and sets POOL_CTRL.ENABLE, and writes a base. Each run gives a
budget for each kind of event, and enabling is always allowed while an instance is disabled.

The model checks these properties:

- The conservation sum, in every state. While an instance rejoins, it may be short of budget that
  it lent before its reset, and the sum may then be over by ``G - (base - forgotten loan)`` where
  that is positive. The forgotten loan is kept until no token is on the ring and nothing is
  borrowed anywhere.
- At most one token. The master must never issue while a token is on the ring, and an active
  master that has issued must never see a token of another epoch.
- ``C <= Lt``, never ``B > 0`` and ``Lt > 0`` together, and ``E`` never above the base plus
  POOL_MAX_BORROW. A token that visits an instance must carry its claim (``C <= R``).
- FREE and RECALL never above 8191. A visit that raises ``Lt`` never leaves FREE above ``H``.
  With whole steps a return that lends any own budget has ``B = 0``, where both caps are ``H``, so
  only ``pool_return`` and ``pool_return_spec``, with half-step units, can break this.
- Return to the base. After the token leaves the ring or an instance resets, every instance must
  have been at its base (out of rejoin, nothing borrowed or lent) within POOL_LEASE + 2 x
  POOL_ROUND + 1 ticks, counted again from every later loss, reset or enable write. This is the
  smallest bound that holds. Without resets POOL_LEASE + POOL_ROUND + 1 is enough.
- Repayment. A lender that asks for its budget back (bound, short or draining) at six visits in a
  row must have it all back by then. Six is the smallest bound that holds with a base write, and
  five without one.
- Drain. A borrower in drain must hand back budget at every visit. We check this with a counter of
  the drain visits in a row at which it hands back nothing, not with the liveness check of
  rumur. That check only asks that a state with the drain complete can be reached, and with a free
  measurement a lender that wants budget can always take room in the token. A liveness property
  of a complete drain, run on the rule without the take-back, found no error. A bound of 0 holds
  in every run.
- Dead band, in the two band runs. An instance that returned budget at a visit must not want budget
  at its next visit, unless a lease expiry, a base write or a reset came in between.
- No deadlock, with rumur's default stuttering check.
- Covers show that a recall is raised and partly paid, that a lender is short and a limit
  negative after a base write, that the token is full, above ``H`` with a lender, and full while a
  borrower drains, and that a trip takes exactly POOL_ROUND. They also show a drain with a loan, a
  loan held with no token on the ring, a lender still lending after every lease has ended, the
  master waiting for its first issue, a dropped first token with the next token on the ring, a
  rejoin timeout, and the sum over the bases while an instance rejoins. In the band runs a cover
  shows an instance that has just returned budget.

Decisions
---------

The specification is silent on these points, and the model takes the reading that an integrator
of twelve instances would expect:

- A visit is taken whole at the decision, one cycle after the arrival. The state it reads in
  cycle ``t+2`` differs from the state at the decision only by register writes, which may as well
  fall before it, since ``Q`` is cleared and no lease acts in those cycles. A reset in any cycle
  from ``t`` to ``t+4`` loses the token, which the model covers as a reset with a loss.
- A case of the visit table whose condition holds but whose amount is 0 does nothing. It does not
  pass the visit to a later case.
- The take-back of the Keep case compares FREE with ``max(H, R)`` after the claim is dropped,
  since the table drops the claim first. Comparing with ``R`` before the drop never takes back
  more, and is as safe.
- The active master's drops do not clear ``Q``, in rejoin included. The list of events that clear
  ``Q`` names "drops a token in rejoin", which would otherwise delay the master's first issue after
  its reset by up to a round, against "the first issue comes Lease + 2 x Round cycles after reset".
- The rejoin timeout does not apply to the active master, whose rejoin ends with its first issue.
- A disabled instance in rejoin drops its first token like an enabled one.
- A reset of any length is a reset of one tick followed by the loss of a token that reached the
  instance in reset.
- For the plan's rejoin rule, a newer epoch is any epoch other than that of the dropped token, a
  token of that epoch is passed on, and there is no timeout, as in the plan.

The model found one rule of the specification wrong, one case that its exception misses, and a
return that lent an instance's own budget above ``H`` (see `Spec findings`_). The model keeps the
corrected rule, allows the second case in the sum, and follows the specification's present cap
for the return.

Results
-------

``make model`` passes only if each run finds no error and hits every cover, and each variant gives
its counterexample. A variant puts back one rule of the plan or of an earlier version of the
specification. The variants use one thread, so that each gives the same trace in every run. Times
are wall-clock for the search alone, on eight threads of a shared machine. Building a run with rumur
and the C compiler takes about ten seconds more.

.. list-table:: Runs
   :header-rows: 1

   * - Run
     - Losses
     - Resets
     - Disables
     - Base writes
     - States
     - Rules fired
     - Time (s)
   * - pool_recall
     - 0
     - 0
     - 1
     - 1
     - 298,696
     - 1,006,663
     - 18
   * - pool_loss
     - 1
     - 0
     - 1
     - 0
     - 194,478
     - 438,405
     - 7
   * - pool_reset
     - 0
     - 2
     - 0
     - 0
     - 358,245
     - 907,601
     - 14
   * - pool_reset_loss
     - 1
     - 1
     - 0
     - 0
     - 246,852
     - 502,398
     - 10
   * - pool_reset_write
     - 0
     - 1
     - 0
     - 1
     - 602,379
     - 1,679,147
     - 35
   * - pool_reset_enable
     - 0
     - 1
     - 1
     - 0
     - 857,463
     - 2,105,150
     - 47
   * - pool_round5
     - 1
     - 1
     - 0
     - 0
     - 674,387
     - 1,376,211
     - 40
   * - pool_band
     - 1
     - 0
     - 1
     - 0
     - 492,511
     - 1,223,273
     - 27
   * - pool_band_write
     - 0
     - 0
     - 1
     - 1
     - 966,583
     - 3,324,847
     - 48
   * - pool_return
     - 0
     - 0
     - 1
     - 1
     - 303,779
     - 1,015,294
     - 10

Every run has POOL_ROUND = POOL_LEASE = 4, except ``pool_round5`` with a POOL_ROUND of 5 and a
POOL_LEASE of 6. ``pool_band`` and ``pool_band_write`` hold a measurement per instance.
``pool_return`` counts in half steps (POOL_STEP 2, so ``H`` is 2 of 4) with a POOL_MAX_BORROW of 4,
which lets a draining borrower still hold budget when the token is full. The variants
run with the events they need only. The epoch variant has two resets and a return bound of 24 ticks,
the time that the plan's rule needs with one reset, and the Keep variant lets a draining borrower
hand back nothing at two visits in a row, so that its trace shows the drain held for three trips.

.. list-table:: Variants
   :header-rows: 1

   * - Variant
     - States
     - Rules fired
     - Time (s)
     - Error
   * - pool_lease_plan (lender restores at POOL_LEASE)
     - 428
     - 583
     - 0
     - conservation sum exceeded
   * - pool_disable_plan (disable goes straight to the base)
     - 19
     - 24
     - 0
     - conservation sum exceeded
   * - pool_master_reset_plan (master waits POOL_LEASE + POOL_ROUND after its reset)
     - 32,967
     - 59,631
     - 2
     - claim not carried by the token
   * - pool_regen_plan (master regenerates after POOL_LEASE + POOL_ROUND)
     - 7,181
     - 10,239
     - 0
     - claim not carried by the token
   * - pool_recall_plan (no recall amount)
     - 9,895
     - 21,606
     - 0
     - lender asking for its budget is never repaid
   * - pool_epoch_plan (rejoin waits for a newer epoch, no timeout)
     - 282,799
     - 708,738
     - 13
     - instance not back at its base in time
   * - pool_rejoin_plan (reset instance takes its base at once)
     - 19
     - 28
     - 0
     - conservation sum exceeded
   * - pool_enable_spec (enable in drain clears Q)
     - 19,244
     - 37,774
     - 0
     - conservation sum exceeded
   * - pool_keep_plan (Lend more in place of Keep, lenders fill to 8191)
     - 45,673
     - 120,147
     - 2
     - draining borrower never hands back
   * - pool_band_plan (surplus at M + POOL_MARGIN < E)
     - 35,776
     - 70,493
     - 1
     - instance wants back what it returned
   * - pool_return_spec (half-step units, return capped at 8191 whenever ``B > 0``)
     - 286
     - 415
     - 0
     - own budget lent past H

Counterexamples
---------------

Ticks count from the start state, in which the master has just issued epoch 1 with nothing lent
or borrowed.

Lender restores at POOL_LEASE (``pool_lease_plan``). Instance 1 lends a unit at tick 1 and
instance 2 borrows it at tick 2, and the token is lost. At tick 6 the lender's counter passes
POOL_LEASE and it restores, while the borrower keeps its loan until tick 7. The sum is one unit
over. ``pool_lease_restore.txt`` replays it.

Disable goes straight to the base (``pool_disable_plan``). Instance 1 lends a unit, which is
still in FREE, and is disabled. Its limit returns to the base at once, and the sum is over by the
unit in the token. ``pool_disable_drain.txt`` replays it with the unit borrowed by instance 2.

Master waits POOL_LEASE + POOL_ROUND after its reset (``pool_master_reset_plan``). Instance 1
lends a unit at tick 1, the master borrows it at tick 3 and resets just after. Instance 1 asks for
the unit back at tick 5, and the master drops that token at tick 7. The master issues POOL_LEASE +
POOL_ROUND after its reset, at tick 12, and the new token reaches instance 1 at tick 13, a tick
before its restore. Instance 1 is still lending a unit that nobody holds, with a claim that the
new token does not carry, so no visit will pay it back. ``pool_master_reset_wait.txt`` replays the
pattern with instance 2 as the lender and instance 1 as the borrower.

Master regenerates after POOL_LEASE + POOL_ROUND (``pool_regen_plan``). Instance 1 lends a unit
at tick 1, the master borrows it at tick 3, instance 1 asks for it back at tick 5, and the token
is lost just after instance 1. The master's lease ends at tick 8. It issues POOL_LEASE +
POOL_ROUND after its last visit, at tick 12, and the new token reaches instance 1 at tick 13, a
tick before its restore, with the same result. ``pool_regen_wait.txt`` replays it.

No recall (``pool_recall_plan``, B2). Instance 1 lends a unit at tick 1 and the master borrows
it at tick 3. From tick 4 on, instance 1 wants budget at every visit, but nothing asks the master
to pay, and at its seventh such visit instance 1 is still a unit below its base.
``pool_recall_bound.txt`` replays it with instance 2 as the borrower.

Rejoin that waits for a newer epoch (``pool_epoch_plan``). The master and instance 1 reset.
Instance 1 drops the old token of epoch 1, and the master, whose epochs restart at 0, issues epoch
1 again. Instance 1 takes it for the old epoch, passes it on at every trip, and stays at its floor
for good. With one reset only, the plan's rule holds within 24 ticks, the bound of this variant.
``pool_rejoin_epoch.txt`` replays it.

Reset instance takes its base at once (``pool_rejoin_plan``). Instance 1 lends a unit and resets.
Its limit returns to its base while the unit is still in FREE. ``pool_reset_rejoin.txt`` replays
it with the unit borrowed by instance 2.

Enable in drain clears the idle counter (``pool_enable_spec``). Instance 1 lends a unit, instance
2 borrows it, and the token is lost. Instance 2 is disabled and enabled again before its lease
ends, which clears its counter. Instance 1 restores POOL_LEASE + POOL_ROUND after its visit, while
instance 2 keeps the unit for POOL_LEASE after the enable. ``pool_enable_drain.txt`` replays it.

Lend more with no take-back (``pool_keep_plan``). The master and instance 2 lend a unit at each
visit from tick 3, and instance 1 borrows one at tick 7. Lenders fill the token to its top, so at
tick 9 it holds 4 units. Instance 1 is disabled at tick 10 and can hand back nothing at its visits
of ticks 10, 13 and 16. No lender takes budget out of the token unless it wants budget, so the
drain lasts as long as the lenders have a surplus or are idle. ``pool_drain_full.txt`` replays it
with steps of 2000 mW and lenders that keep their surplus. By the specification the lenders stop
at ``H``, instance 1 hands its step back at its first drain visit and a lender takes back the
step above ``H`` at the visit after.

Surplus without the dead band (``pool_band_plan``). Instance 2 has a base of 3 and a measurement
of 2. Instance 1 lends a unit at tick 1, and instance 2, bound with ``E = M + POOL_MARGIN``,
borrows it at tick 2. At ``E = 4`` the rule without the band gives it a surplus of a unit, which it
returns at tick 5, and at tick 8 it wants the unit again with nothing changed. With the band
``E = 4`` is inside it and instance 2 keeps the unit. A case can only hold a measurement of 0 or
65535 mW, so ``pool_dead_band.txt`` gives instance 1 a base of 65535 mW and the measurement of a
bound channel, with a margin of 100 mW. Instance 1 borrows a step, returns 50 mW at its next visit
and then holds 200 mW for good. Without the band it returns 150 mW and then borrows and returns
250 mW at alternate visits.

Two more case files come from the model without a variant. ``pool_rejoin_base_write.txt`` is the
first counterexample of the specification as written (see `Spec findings`_).
``pool_lease_round.txt`` keeps a loan over trips of exactly POOL_ROUND with POOL_LEASE equal to
POOL_ROUND. A first version of the model cleared its counter in the arrival tick, and then lost
the loan at every trip, so an RTL that clears ``Q`` in the cycle of the decision fails it.

Spec findings
-------------

- Enabling an instance in drain must not clear ``Q`` (trace above). The model keeps ``Q`` when
  POOL_CTRL.ENABLE is set during a drain, for the master too, and no run finds an error with that
  rule. A master that becomes active from a drain then drops tokens until ``Q`` passes POOL_LEASE
  + 2 x POOL_ROUND, counted from its last visit, which is as safe as a regeneration.
- A base written while an instance rejoins can leave the sum over, like a short instance's reset.
  Instance 1 (base 2, floor 1) lends a unit that instance 2 borrows, resets at its floor, and then
  has its base written to 1. Its limit stays at the floor while the sum of the bases falls by a
  unit, so the sum is over by a unit until instance 2's lease ends. The excess is at most ``G -
  (base - forgotten loan)`` and ends the same way as that of a short instance's reset.
- A return by an instance that holds less than a step lent its own budget above ``H`` under the
  earlier cap of ``8191 - F`` whenever ``B > 0``, because the part of ``x`` above ``B`` is the
  instance's own. In ``pool_return_spec``, which puts that cap back, a unit is half a step
  (POOL_STEP 2, ``H`` = 2 of 4). Instance 1 lends a unit and instance 2 borrows it, the master
  lends a step and fills the token to ``H``, and instance 2, with a surplus and ``B`` of one unit,
  returns a whole step. It hands back its unit, lends one of its own, and the token is full. In
  milliwatts, with a step of 250 mW and FREE at ``H`` = 7941 mW, a borrower holding 100 mW
  returned 250 mW, lent 150 mW of its own, and left FREE at 8191 mW. The sum held and the next
  lender took the excess back, but until then a draining borrower could hand back nothing. The
  specification now takes the cap at ``max(H, F + B)`` given above, which keeps own budget at or
  below ``H`` and still lets every hand-back in. ``pool_return`` finds no error with it.
  ``pool_return_above_h.txt`` has a step of 2000 mW and 100 mW borrowed, and expects instance 2 to
  hand back its 100 mW, lend nothing, and leave FREE at 6291 mW, which the master then takes back
  to ``H``.
- With POOL_MARGIN 0 the dead band is empty, and a borrower again returns at one visit and wants the
  same budget back at the next. A run of ``pool_band_plan`` with the band kept and ``MARGIN=0``
  shows it: instance 2 (base 3, measurement 3) borrows a unit at tick 2, returns it at tick 5 and
  wants it at tick 8. POOL_STEP.MARGIN takes 0, and most case files use it. Any margin of 1 mW or
  more removes the alternation under a steady measurement, so only 0 is affected, and the
  specification does not say that it turns the band off.
- The master's wait of POOL_LEASE + 2 x POOL_ROUND is needed for the lenders, not the borrowers. A
  borrower's lease always ends before a token issued POOL_LEASE + POOL_ROUND after the master's
  reset or last visit can reach it. A lender that saw the old token up to a round after the master
  restores POOL_LEASE + POOL_ROUND after that, and a new token that reaches it first leaves its loan
  and its claim stranded. The sum still holds, but the lender stays below its base.
- In no run does an active master that has issued see a token of another epoch. Under the trip
  bound and one master, the epoch compare of the master only guards against a broken bound.
- A rejoin timeout of POOL_LEASE + POOL_ROUND gave no error in the ``pool_reset``,
  ``pool_reset_loss`` and ``pool_reset_write`` runs, where it only misses the cover of a token on
  the ring after a drop, and one of POOL_LEASE broke the sum. The specification's POOL_LEASE + 2 x
  POOL_ROUND leaves a round of margin.
- Budget paid toward a recall that anyone may borrow gives no counterexample. It only slows
  repayment, to at most 8 visits (9 with a base write) against 5 (6), because borrowers upstream
  of the lender take the payments first. It has no variant in the table.

What the model leaves out
-------------------------

- Three instances and one master, which never moves. Unknown flits, a second token and a
  misprogrammed POOL_ROUND are not modelled.
- With three instances no second borrower sits between the lenders and a draining borrower, so
  the take-back always empties the token above ``H`` before the drain visit. On a longer ring a
  borrower that returns budget can fill the token again in between, and a drain can then wait a
  trip for each step so returned. The drain bound of 0 is checked for three instances only, and a
  longer ring needs a larger one.
- Amounts are whole steps except in ``pool_return`` and ``pool_return_spec``, so a move of less
  than a step is checked only in a run with a disable and a base write. The margin and a held
  measurement appear only in ``pool_band`` and ``pool_band_write``, which have one disable and
  either a loss or a base write, and no reset. A held measurement with a reset and a disable took
  292 s for five million states, too near the limit of five minutes to keep, and with a loss as
  well it did not finish in five minutes.
- A held measurement never moves, so a load that drifts by less than a margin per period is not
  modelled apart.
- The loop, its setpoint and the one-cycle delay of the limit, the statistics, the events and the
  registers at the boundary of ``tq_pool``.
- Writes of the pool registers other than the enable bit, and of MASTER.
- The visit pipeline is not modelled cycle by cycle, as the decisions above give.
- The runs split the events, because a run with one loss, one reset and one disable did not
  finish in five minutes. Each run has at most two kinds of event, and a base write appears only
  with a disable or a reset.
