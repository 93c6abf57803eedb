Turquino-DPC interface specification
====================================

Turquino-DPC sits in one DDR5 channel controller, between the command schedulers of the two
subchannels and the PHY command path. Every controller cycle each scheduler offers up to four
candidate commands, each placed in one of the eight DRAM-clock slots of the cycle. The block passes up
to two of them per subchannel to the PHY, in the slots offered, and tells the scheduler which ones it
took. It never reorders, duplicates or invents a command. Everything else in the block computes the
permits that this decision needs: activate timing, activate budgets, read and write credits, refresh
state, and the limits set by the power and thermal loops.

This document is the contract at the ports and registers. The testbench and its reference model are
written from it. Where the architecture plan and this document differ, this document holds, and the
differences are listed under `Changes from the plan`_.

Clocking and reset
------------------

There is one clock, ``clk``, the 320 MHz controller clock, and one synchronous active-low reset,
``rst_n``. One controller cycle carries eight DRAM clocks (DDR5-5120). The APB port runs on the same
clock. The emergency input is the only asynchronous input. Because ``rst_n`` gates outputs without
a flop, it must come from the flop of a reset synchronizer and arrive within a tenth of the cycle
(312 ps), which ``syn/tq.sdc`` gives as its input delay.

While ``rst_n`` is low the block accepts nothing: every ``sched_accept_o`` bit, every
``phy_valid_o`` bit and every hint is 0, ``PREADY`` is 0 and ``irq_o`` is 0, in every cycle with
``rst_n`` low. The output flops are gated with ``rst_n`` to give this in the first reset cycle too. Offers made while
``rst_n`` is low are never seen by the gate, and their responses, which fall in the first three
cycles after reset, are 0. Offers still in flight when reset begins are lost the same way, and the
scheduler treats every one of them as left out. Registers return to their reset values. Statistics return to zero.

The DRAM keeps its state across a reset of this block, so the state that protects the DRAM resets to
its worst case:

- Offers 1 to 3 after reset (see `Numbering of offers`_) are left out whole, with outcome
  ``RESET``, and each of their candidates arms a hold like any other leave-out. A command offered in
  the last reset cycles can therefore never be overtaken by a newer command to its bank.
- Activate timing behaves as if, in every rank, four activates and a last activate in every bank
  group had been issued with tFAW, tRRD_S and tRRD_L all equal to 255 DRAM clocks, at slot 0 of
  offer 1. An activate at slot ``k`` of offer ``n`` is therefore timing-legal against the reset
  state only when ``8*(n-1) + k >= 255``, so the first legal activate is in offer 32, slot 7.
- Refresh debt resets to the postponement limit, so every rank is urgent until its first refresh.
  Every RAA counter resets to RAAMMT, so activates to a bank are blocked until that rank's first
  refresh or refresh management (see `Refresh guard`_).

Nothing passes during reset, so a long reset can break the DRAM's refresh limit. A reset is safe
only when it is shorter than one tREFI less 8 cycles (1,240 cycles at the reset value of TREFI) and
the rank's refresh debt was below the postponement limit when it began. The block cannot know the
debt, which is why it assumes the worst afterwards.

Ports
-----

Per-subchannel and per-candidate signals are packed arrays indexed ``[subchannel][candidate]`` or
``[subchannel][lane]``, and per-rank signals ``[subchannel][rank]``. Every output comes from a flop,
gated only with ``rst_n``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 12 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Controller clock, 320 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``sched_valid_i``
     - in
     - 2x4
     - Candidate present. Candidate 0 has the highest priority.
   * - ``sched_ca0_i``, ``sched_ca1_i``
     - in
     - 2x4x14
     - First and second CA word. ``sched_ca1_i`` is ignored for a one-cycle command.
   * - ``sched_cs_i``
     - in
     - 2x4x2
     - Chip select as a rank number, 0 to 3.
   * - ``sched_slot_i``
     - in
     - 2x4x3
     - DRAM-clock slot of the first CA word, 0 to 7.
   * - ``sched_class_i``
     - in
     - 2x4x4
     - Request class of the request the command serves, 0 to 15. Read for activates only (see
       `Tenant activate budgets (tq_tenant)`_).
   * - ``sched_accept_o``
     - out
     - 2x4
     - 1 when the candidate of the same position in the offer made 3 cycles earlier passed.
   * - ``hint_pullin_o``
     - out
     - 2x4
     - The rank owes refresh and is stalled by a throttle, so refresh may be pulled in.
   * - ``hint_urgent_o``
     - out
     - 2x4
     - The rank's refresh debt is at the postponement limit.
   * - ``hint_rfm_o``
     - out
     - 2x4
     - A bank of the rank has reached RAAIMT and needs refresh management.
   * - ``hint_powerdown_o``
     - out
     - 2x4
     - Under a power or thermal cap the rank has been idle for PD_IDLE cycles.
   * - ``hint_rh_hot_o``
     - out
     - 2x4x32
     - Hot-bank mask, bit ``4*BG + BA`` of each rank: the bank's RAA count is at or above RH_HOT in
       force (see `Row-hammer steering (tq_rh_steer)`_). Driven in every mode.
   * - ``phy_valid_o``
     - out
     - 2x2
     - Command on the lane. Lane 0 carries the first passed candidate in offer order.
   * - ``phy_ca0_o``, ``phy_ca1_o``, ``phy_cs_o``, ``phy_slot_o``
     - out
     - as input
     - The passed candidate exactly as offered.
   * - ``pwr_valid_i``
     - in
     - 1
     - One-cycle strobe of a board power sample.
   * - ``pwr_sample_i``
     - in
     - 16
     - Channel DIMM power in milliwatts, unsigned.
   * - ``pwr_status_i``
     - in
     - 16
     - Status word of the sample. A bit set in PT_STATUS_MASK marks the sample bad.
   * - ``temp_valid_i``
     - in
     - 1
     - One-cycle strobe of a temperature sample.
   * - ``temp_dimm_i``
     - in
     - 1
     - DIMM of the sample. `Refresh guard`_ gives the ranks of each DIMM.
   * - ``temp_sample_i``
     - in
     - 16
     - Temperature in units of 1/16 degree Celsius, two's complement.
   * - ``temp_status_i``
     - in
     - 16
     - Status word of the sample, masked by TT_STATUS_MASK.
   * - ``emergency_i``
     - in
     - 1
     - Board emergency throttle, asynchronous, active high.
   * - ``PSEL``, ``PENABLE``, ``PWRITE``
     - in
     - 1
     - APB4 control.
   * - ``PADDR``
     - in
     - 12
     - Byte address. Bits 1:0 must be 0.
   * - ``PWDATA``, ``PSTRB``, ``PPROT``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes and protection.
   * - ``PRDATA``, ``PREADY``, ``PSLVERR``
     - out
     - 32, 1, 1
     - APB4 response.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of INT_STATUS and INT_ENABLE.
   * - ``pool_valid_i``, ``pool_data_i``
     - in
     - 1, 32
     - Budget pooling ring input from the upstream instance, registered (see `Budget pooling`_).
   * - ``pool_valid_o``, ``pool_data_o``
     - out
     - 1, 32
     - Budget pooling ring output to the downstream instance, registered.

Command path timing
-------------------

The path has a fixed latency of three cycles (L = 3) and takes a new offer every cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - C0
     - Candidates on the input ports. The tap registers them at the end of the cycle.
   * - C1
     - Decode, class, bank scope and DRAM-clock stamp. Registered.
   * - C2
     - Gate decision from registered permits. PHY lanes and responses registered. The decision also
       drives the issue bus to every state unit.
   * - C3
     - PHY lanes and responses at the ports.

The permits that the gate uses in C2 are registered at the end of the previous cycle from that
cycle's issue bus, so checks stay exact across back-to-back offers. The loop from decision to the
next decision closes in one cycle.

Numbering of offers
~~~~~~~~~~~~~~~~~~~

The offer of cycle ``t`` is the set of candidates on the input ports in cycle ``t``. Its responses
and PHY lanes appear in cycle ``t+3``. After reset, offer 1 is the one made in the first cycle with
``rst_n`` high. A scheduler that registers the response uses it for its offer in cycle ``t+4``, so
offers ``t+1`` to ``t+3`` are made without knowing the outcome of offer ``t``.

DRAM-clock time
~~~~~~~~~~~~~~~

The block keeps a free-running 32-bit DRAM-clock time. Slot ``k`` of offer ``n`` (``n >= 1``) is
at time ``8*(n-1) + k``. The time wraps at 2^32 and serves the event log and the checkers only. No
decision compares two absolute times: activate timing is kept as saturating distances.

Command decode
--------------

The tap decodes the DDR5 command encoding of the DDR5 SDRAM standard (JESD79-5, section 4.1,
Command Truth Table). Only the fields below are used. ``CA[n]`` is bit ``n`` of the first word, and
H is 1. Commands with CA1 low take two CA words, and commands with CA1 high take one.

.. list-table::
   :header-rows: 1

   * - CA0 CA1 CA2 CA3 CA4
     - Further bits
     - Command
     - Class
   * - L L x x x
     -
     - ACT
     - ``ACT``
   * - H L H H H
     -
     - RD
     - ``RD``
   * - H L H H L
     -
     - WR
     - ``WR``
   * - H L L H H
     -
     - WRP (write pattern)
     - ``WR``
   * - H L H L L, H L H L H
     -
     - MRW, MRR
     - ``MODE``
   * - H H L L H
     - CA9 H, CA10 L
     - REFab
     - ``REF_AB``
   * - H H L L H
     - CA9 H, CA10 H
     - REFsb
     - ``REF_SB``
   * - H H L L H
     - CA9 L, CA10 L
     - RFMab
     - ``RFM_AB``
   * - H H L L H
     - CA9 L, CA10 H
     - RFMsb
     - ``RFM_SB``
   * - H H L H H
     -
     - PREpb
     - ``PRE_PB``
   * - H H L H L
     - CA10 L
     - PREab
     - ``PRE_AB``
   * - H H L H L
     - CA10 H
     - PREsb
     - ``PRE_SB``
   * - H H H L H
     - CA9 H
     - SRE
     - ``SRE``
   * - H H H L H
     - CA9 L
     - PDE
     - ``PDE``
   * - H H H H L, H H L L L
     -
     - MPC, VrefCA and VrefCS
     - ``MODE``
   * - H H H H H
     -
     - NOP, used for power-down and self-refresh exit
     - ``EXIT``
   * - any other
     -
     - reserved
     - ``UNKNOWN``

The bank address is BA = CA[7:6] and the bank group BG = CA[10:8]. Bank ``4*BG + BA`` of the rank
is bit ``4*BG + BA`` of the 32-bit bank scope. ACT, RD, WR (WRP included) and PREpb touch one bank.
REFsb, RFMsb and PREsb touch bank BA in all eight bank groups. Every other class, ``UNKNOWN``
included, touches all 32 banks of the rank. The rank is ``sched_cs_i``. An ``UNKNOWN`` command is
passed unchanged like an exempt command and counted.

A two-cycle command in slot ``k`` occupies slots ``k`` and ``k+1``. In slot 7 its second word falls
in slot 0 of the next cycle.

Offer, response and replay
--------------------------

The gate passes, in offer order, the first candidates that are eligible, at most two per subchannel.
When no limit binds every candidate is eligible, so the output equals the scheduler's own first two
candidates, cycle for cycle, at the offered slots. A command is counted as delayed when this rule
with no throttles would have passed it in that cycle and the gate did not.

Scheduler obligations
~~~~~~~~~~~~~~~~~~~~~

The scheduler learns an outcome three cycles after the offer. It is bound to these rules, and the
input checker in the testbench and the bound checker of the gate assert them:

1. The candidates of one offer touch distinct banks (their scopes do not overlap per rank), do not
   overlap on the CA bus, and are timing-legal as a set against every command issued or still in
   flight. Any subset that the gate passes is then legal.
2. A candidate is in flight from its offer until its response. It is never offered again while in
   flight.
3. It may offer a command to a bank that has a command in flight. The hold rule keeps such commands
   in order.
4. Once it learns that a candidate was left out, it offers nothing that overlaps the candidate's
   scope until every candidate it has in flight on an overlapping scope has responded. It then
   re-offers the left-out candidates of that scope in their original order, before any newer command
   to an overlapping scope.
5. A left-out activate is returned to the scheduler's queue, and is no longer ordered against
   refresh. The scheduler may offer a refresh or refresh management to the rank before it offers the
   activate again, and it must do so when the rank is urgent or its refresh management is requested.
   The commands queued behind the activate on its bank go behind the refresh with it.
6. An offer never holds an activate to a bank to which an activate passed in the offer before. tRC
   forbids it, and the RAA flags rely on it (see `RAA counts`_).

Rule 1 reaches across the offer boundary. A two-cycle candidate in slot 7 is still in flight when
the next offer is made, and its second word takes slot 0 of that offer, so the next offer of the
subchannel leaves slot 0 empty whether or not the candidate passes. The bound checker of the gate
asserts this on the offers, and asserts on the PHY lanes that a two-cycle command in slot 7 is
never followed by a command in slot 0 in the next cycle.

Rule 5 is needed because an activate to a bank at RAAMMT can only pass after the refresh or refresh
management that lowers the count, and a budget-throttled activate would otherwise hold an urgent
refresh behind it. A refresh needs all banks closed, and a left-out activate has not opened its
bank, so the refresh is legal before it.

Rule 5 never asks the scheduler to break the DRAM's own pull-in limit. After a reset of this block
the refresh guard takes every rank as urgent whatever the DRAM owes, so a scheduler that keeps its
own refresh count skips a refresh that would pull in past the limit. The rank then stays urgent,
and its reads and writes stay exempt, until the DRAM's next refresh interval makes the refresh
legal again.

Holds
~~~~~

Every candidate that is left out, for any reason, holds its bank scope for the next three offers of
its subchannel. A candidate of those offers whose scope overlaps a held bank is left out with
outcome ``HELD``, and it renews the hold on its own scope. A scheduler that keeps rule 4 therefore
replays a scope four cycles after it learns of the leave-out at the earliest, and finds the hold
expired.

The hold state is per subchannel, rank and bank. A leave-out in offer ``t`` makes the bank held for
offers ``t+1``, ``t+2`` and ``t+3``.

Eligibility
~~~~~~~~~~~

Each candidate gets exactly one outcome. The checks are taken in this order, and the first that
fails gives the outcome. A candidate is eligible when it passes all of them.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Outcome
     - Condition
   * - ``RESET``
     - The offer is one of offers 1 to 3 after reset.
   * - ``HELD``
     - A bank of its scope is held.
   * - ``ORDER``
     - An earlier candidate of the same offer and rank with an overlapping scope was left out.
   * - ``WIDTH``
     - Two earlier candidates of the offer passed.
   * - ``TIMING``
     - An activate whose slot is before the first legal slot for its rank and bank group (tFAW,
       tRRD_S, tRRD_L), or an activate to a rank that already passed an activate in this offer.
   * - ``RAA``
     - An activate to a bank at RAAMMT.
   * - ``THROTTLE``
     - A throttled candidate (see below) that a throttle does not permit, unless the starvation guard
       forces it. The throttles are the activate budget, the tenant budget, row-hammer steering, the
       read and write credits, the energy credit and, while the qualified emergency level is high,
       the emergency permits.
   * - ``PASS``, ``PASS_FORCED``
     - Passed. ``PASS_FORCED`` marks a pass that only the starvation guard allowed.

Legality (``TIMING`` and ``RAA``) is never overridden, by the starvation guard or anything else.

Exempt and throttled classes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only activates, reads and writes are ever throttled. Refresh (all-bank and same-bank), refresh
management, precharge of every kind, ``MODE``, ``PDE``, ``SRE``, ``EXIT`` and ``UNKNOWN`` are exempt.
While a rank is urgent (``ref_if.col_exempt``, the same flop as ``hint_urgent_o``), its reads and
writes are exempt too. The pull-in request exempts nothing. Exempt, forced and minimum-share
commands are still charged to the budgets and credits. A credit goes into debt for them and repays
it at its rate, and an activate window keeps every activate until its bucket drops out. The energy
credit is charged with the weight of every pass, whatever its class (see `Energy credit
(tq_energy_credit)`_).

The throttle permits are registered in the cycle before the decision. ``n`` below counts the
activates (or reads, or writes) of the subchannel that passed earlier in the same offer, exempt and
forced ones included, plus one for the candidate itself.

- An activate of tenant ``u`` is permitted when ``min_share_ok`` of its rank is set, or when
  ``rank_ok`` of its rank is set, ``subch_allow >= n``, ``chan_allow >= n``,
  ``tenant_if.allow[s][u] >= m``, the steering permit ``rh_if.permit`` of its rank is 1 or its
  bank is not hot (``ref_if.hot``), and the energy credit permit ``ecredit_if.permit`` is 1. ``m``
  counts the activates of tenant ``u`` of the subchannel that passed earlier in the same offer, forced
  ones included, plus one for the candidate itself.
- A read is permitted when ``rd_allow >= n`` and the energy credit permit is 1, and a write when
  ``wr_allow >= n`` and the energy credit permit is 1.
- While the qualified emergency level is high, the emergency permits must also hold:
  ``emer_rank_ok`` for an activate (even under the minimum share), ``emer_rd_allow >= n`` for a read
  and ``emer_wr_allow >= n`` for a write. Emergency therefore only tightens, and it acts from the
  first decision after qualification.

The energy credit permit is one bit for the whole channel. An activate under its minimum share
ignores it, as it ignores the subchannel and channel headroom, and exempt and forced candidates pass
over it as over any other throttle. A leave-out for a closed energy credit is an ordinary throttle
leave-out: it gets ``THROTTLE``, is counted in WITHHELD and in the throttled cycles, stalls its rank
for the refresh guard, starts the starvation age of its bank and is logged like any other.

For the anti-windup of the power loop the gate sorts its throttle leave-outs on ``issue_if``. Both
bits can be set for one candidate.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Output
     - Set for candidate ``c`` of subchannel ``s`` when
   * - ``credit_out[s][c]``
     - The outcome is ``THROTTLE``, the energy credit permit is 0 and the credit applies to the
       candidate (a read, a write, or an activate whose rank has ``min_share_ok`` clear).
   * - ``other_out[s][c]``
     - The outcome is ``THROTTLE`` and the candidate would still be refused with the energy credit
       permit at 1. That is, the activate budget, the tenant budget, steering, the read or write
       credit or, in emergency, an emergency permit refuses it on its own, with the same ``n`` and
       ``m``.
   * - ``tenant_out[s][c]``
     - The outcome is ``THROTTLE``, the candidate is an activate whose rank has ``min_share_ok``
       clear, and ``tenant_if.allow[s][u] < m`` for its tenant ``u``.
   * - ``split_out[s][c]``
     - The outcome is ``THROTTLE``, the candidate is an activate whose rank has ``min_share_ok``
       clear, ``chan_allow < n`` or ``tenant_if.allow[s][u] < m``, and no throttle other than these
       two and the energy credit refuses it (``rank_ok`` set, ``subch_allow >= n``, steering
       permits it, and the emergency permit holds while the level is high). This is a withhold on a
       channel-wide headroom alone, which sets the subchannel's split flag.
   * - ``split_clear[s][c]``
     - The candidate is an activate with outcome ``TIMING`` or ``RAA``, or with outcome ``THROTTLE``
       and refused by the rank budget (``rank_ok`` clear), the subchannel budget
       (``subch_allow < n``), steering or an emergency permit, with ``min_share_ok`` of its rank
       clear for the first three. No channel-wide headroom would let it pass.
   * - ``hot_pass[s][r]``
     - An activate to a bank of rank ``r`` that is hot in this cycle passes, forced and minimum-share
       passes included.
   * - ``steered[s][r]``
     - An activate of rank ``r`` has outcome ``THROTTLE``, its bank is hot, the steering permit of
       the rank is 0 and ``min_share_ok`` of the rank is clear.

Passes beyond the caps
~~~~~~~~~~~~~~~~~~~~~~

A throttle holds its kind of pass to its limit except for three classes of pass, which the
testbench can tell apart at the ports. The energy credit also charges the exempt classes, which no
throttle holds back, so its bound has a fourth class. A pass leaves the decision in cycle ``u`` and
is on the PHY lanes (and its ``sched_accept_o`` bit is set) in cycle ``u + 1``.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Class
     - Pass
     - Bound
   * - Urgent ``U``
     - A read or write to rank ``r`` on the PHY lanes in cycle ``u + 1`` with ``hint_urgent_o`` of
       ``r`` high in cycle ``u``.
     - At most 2 per subchannel per cycle in which a rank of it is urgent. A scheduler that keeps
       rule 5 sends the refresh once the rank is urgent, and that ends the urgent cycles.
   * - Forced ``F``
     - A pass with outcome ``PASS_FORCED`` (counted by FORCED_PASSES).
     - Two forced passes to one bank are at least ``2E + 3`` cycles apart (``E`` of the starvation
       guard, unchanged between them), so a bank gets at most ``ceil(T / (2E + 3))`` in ``T`` cycles.
   * - Minimum share ``M``
     - An activate of rank ``r`` that is one of the first MIN_SHARE activates of ``r`` in the window.
     - At most MIN_SHARE per rank per window (the largest MIN_SHARE in force during it).
   * - Exempt class ``X``
     - A pass of any class other than ``ACT``, ``RD`` and ``WR``. Of these only ``REF_AB`` and
       ``REF_SB`` have an energy weight.
     - Set by the scheduler and the refresh guard, not by a throttle.

Every other pass of a throttled class is one the throttle permitted, and a charge is dropped only at
a credit's saturation value (below).
The following then holds for every interval and every throttle. An interval ends after cycle ``b``,
and its count includes the passes of cycles ``a`` to ``b``.

- Reads (or writes) of subchannel ``s`` over ``T = b - a + 1`` cycles, with ``R`` the largest rate
  and ``D`` the largest depth in force from ``a - 1`` to ``b``, are at most
  ``R * T / 256 + D + U + F``. ``U`` and ``F`` count the reads (or writes) of ``s`` in the
  interval. The emergency credits obey the same bound at the emergency rate over every interval
  in which the qualified emergency level is high in each cycle from ``a`` to ``b``. An emergency
  credit carries at most ``D`` commands of debt into the rise, which can only lower the count.
- Activates of a rank, a subchannel or the channel in a window of 16 buckets (as the budget counts
  it) are at most ``L + M + F``. ``L`` is the largest limit of that scope in force during the
  window, ``M`` and ``F`` count the activates of the scope in the window, and ``M`` is the sum over
  its ranks. A rank's own count also obeys ``max(L, MIN_SHARE) + F``.
- The energy of the passes of cycles ``a`` to ``b``, when ``ecredit_if.in_force`` is 1 in every
  cycle from ``a`` to ``b - 1``, is at most

  .. math::

     E \le D + \frac{1}{16} \sum_{t=a}^{b-1} \mathrm{refill}(t) + 8 W + E_U + E_F + E_M + E_X

  in pJ. The energy of a pass is the weight of its class (see `Energy credit
  (tq_energy_credit)`_) in force in the cycle of its decision. ``D`` is the cap ``K(a - 1)`` of the
  credit in pJ, the larger of CREDIT_CFG.DEPTH in force in cycle ``a - 1`` and 16 times
  ``refill(a - 1)``, ``refill(t)`` is ``ecredit_if.refill`` in cycle ``t`` (1/16 pJ, from a flop
  of tq_cap_loop), ``W`` is the largest of EW_CMD0.ACT, EW_CMD0.RD and EW_CMD1.WR in force from
  ``a`` to ``b``, and ``E_U``, ``E_F``, ``E_M`` and ``E_X`` are the energies of the passes of each
  class in the interval, all four subchannel lanes together.

The energy bound follows from the update of the credit. Let ``v`` be the last cycle of the interval
in which the permit is 1. The credit is at most ``16 D`` in cycle ``a``, every update from ``a`` to
``v - 1`` adds the refill and takes 16 times the energy of the cycle before it, and the permit of
cycle ``v`` is 1 only if the credit is not negative in cycle ``v``. So the energy of cycles ``a - 1``
to ``v - 2`` is at most ``D`` plus the refills of cycles ``a`` to ``v - 1`` over 16. Cycles
``v - 1`` and ``v`` add at most four passes each of a throttled class outside ``U``, ``F`` and ``M``,
which is the ``8 W`` term (the charge arrives one cycle late and the permit is registered). Every pass
after ``v`` went through a closed permit, so it belongs to ``U``, ``F``, ``M`` or ``X``. When no
cycle of the interval has the permit at 1, every pass belongs to one of them.

Both bounds also hold over intervals in which a credit is at its saturation value (``-2^23`` for a
read or write credit, ``-2^27`` for the energy credit): a credit drops charges only that far below
zero, where its permit is 0, so every dropped charge is of a ``U``, ``F``, ``M`` or ``X`` pass,
which the bounds count outside the refill. The bound checkers count the cycles at saturation, report
them at the end of the run and check both bounds over every interval, saturated ones included.
The first three offers after reset are left out whole, so the reset value of a credit never lets a
command through before the first update.

Starvation guard
~~~~~~~~~~~~~~~~

The gate keeps an age for every bank of every rank, in epochs. An epoch lasts
``E = max(1, STARVE_BOUND >> 2)`` cycles. Ticks fall in cycles ``j = k*E`` (``k >= 1``), where
cycle 1 is the first with ``rst_n`` high. After a commit that lowers E below the count already
reached, the next tick falls at once.

- A bank's age starts at 1 when an activate, read or write to it gets outcome ``THROTTLE`` and the
  age is 0. A tick in the same cycle leaves it at 1.
- At each tick every age from 1 to 3 rises by one. Age 4 means expired.
- An activate, read or write to an expired bank that would get ``THROTTLE`` passes instead, with
  outcome ``PASS_FORCED``.
- The age returns to 0 when an activate, read or write to the bank passes, forced or not.
- At a tick in cycle ``j``, an age from 1 to 4 returns to 0 instead when no candidate whose scope
  covers the bank was decided by the gate (stage C2) in cycles after the previous tick up to and
  including ``j`` (after reset, from cycle 1). A candidate counts whatever its outcome.

The guard thus bounds the wait of a command that the scheduler keeps offering, at least once every
E cycles. A scheduler that follows the hot mask and defers a hot bank's activate for longer finds
the age started again when it offers the activate anew, so the activate is not forced past
steering.

A bank whose first throttle leave-out is in cycle ``j`` is therefore expired from a cycle between
``j + 2E + 2`` and ``j + 3E + 1``, which is at most STARVE_BOUND cycles later. A command
that is the oldest of its bank passes at most STARVE_BOUND cycles plus one replay (8 cycles) plus
its activate timing after its first throttle leave-out, provided no two earlier candidates of its
offers pass (a ``WIDTH`` leave-out is not a throttle). A command queued behind others of its bank
waits for them first, so its bound is the sum over the commands ahead of it, counting a refresh
that rule 5 put ahead of it as one of them. Passes of the exempt classes (refresh, precharge and
the rest) and passes to other banks never reset a bank's age. A read or write that passes because
its rank is urgent does reset it.

A forced pass clears the age, and a leave-out in the next offer starts it again, so the next forced
pass to the same bank comes ``2E + 3`` cycles after the last one at the earliest, provided E is not
changed in between. The sanitizer keeps STARVE_BOUND long enough for the programmed read and
write caps (see `Registers`_).

Refresh and activate state at the gate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tq_ref_guard raises a rank's pull-in request when the rank owes refresh and was stalled by a throttle,
and its urgent flag when the debt reaches the postponement limit. The pull-in request is only a hint
to the scheduler. The urgent flag exempts the rank's reads and writes with no time-out, until the
refresh that brings the debt below POSTPONE passes. A precharge that an urgent refresh needs
therefore waits behind a throttled read for at most one replay.

Activate timing
---------------

For every rank the tracker applies, in DRAM clocks, across cycle boundaries:

- tFAW: a fifth activate is legal only tFAW clocks or more after the fourth-latest.
- tRRD_S: an activate is legal only tRRD_S clocks or more after the rank's latest activate.
- tRRD_L: an activate is legal only tRRD_L clocks or more after the latest activate in its bank group.

The tracker's state is the remaining distance of each of these, saturating at 0, so a rank that
leaves self-refresh after any time finds its old entries expired. TRRD_S is at least 8, so a rank
passes at most one activate per offer. Ranks are independent. The values come from TIMING. A commit
that changes TIMING applies to activates that pass after it, and distances already running keep the
values they started with.

Refresh guard
-------------

tq_ref_guard keeps the refresh debt of every rank and a rolling activate count (RAA) for every bank,
and turns them into the refresh exemption and the RAAMMT block that the gate uses, and into the
three refresh hints for the scheduler. It watches the issue bus and never withholds a command. A
refresh, a refresh management or a precharge is never blocked by it.

There are 2 subchannels of ``TQ_RANKS_PER_SUBCH`` ranks each. Rank ``r`` of either subchannel
sits on DIMM ``r / (TQ_RANKS_PER_SUBCH / 2)``: ranks 0 and 1 on DIMM 0 and ranks 2 and 3 on DIMM 1
with 4 ranks, rank ``r`` on DIMM ``r`` with 2. Bank ``b = 4*BG + BA`` of a rank is bit ``b``
of its 32-bit bank vector, as in the gate.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Signal
     - Dir
     - Width
     - Use
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Controller clock and synchronous active-low reset.
   * - ``cfg_if.cfg``
     - in
     - record
     - TREFI, POSTPONE, PULLIN, PULLIN_TIMEOUT, RAAIMT, RAAMMT, REF_DEC and TEMP_HIGH.
   * - ``issue_if.lane``
     - in
     - 2x2
     - Commands that passed this cycle (class, rank, BG, BA).
   * - ``issue_if.stalled``
     - in
     - 2x4
     - The rank had an activate, read or write left out by a throttle this cycle.
   * - ``telem_if.temp_lost``
     - in
     - 2
     - Temperature source of the DIMM is lost.
   * - ``telem_if.temp_raw``
     - in
     - 2x16
     - Last validated unfiltered temperature of the DIMM, two's complement.
   * - ``ref_if.col_exempt``
     - out
     - 2x4
     - ``urgent`` of the rank. Its reads and writes pass unthrottled.
   * - ``ref_if.act_block``
     - out
     - 2x4x32
     - The bank's RAA count is at or above RAAMMT. An activate to it gets ``RAA``.
   * - ``ref_if.urgent``
     - out
     - 2x4
     - Debt at or above POSTPONE. Drives ``hint_urgent_o``.
   * - ``ref_if.pullin``
     - out
     - 2x4
     - Pull-in request. Drives ``hint_pullin_o``.
   * - ``ref_if.rfm_req``
     - out
     - 2x4
     - Some bank of the rank is at or above RAAIMT. Drives ``hint_rfm_o``.

The other members of the three input interfaces are not used. Every output comes from a flop and is
forced to 0 while ``rst_n`` is low.

Timing of outputs
~~~~~~~~~~~~~~~~~

Cycle ``t`` is one controller cycle. Everything the guard computes at the end of cycle ``t`` uses
its state in cycle ``t``, the issue bus, ``stalled`` and telemetry of cycle ``t``, and the value of
``cfg_if.cfg`` in cycle ``t``. The result is visible on ``ref_if`` in cycle ``t+1``, which is the
cycle in which the gate uses it. ``cfg_if.commit`` is not used, so a configuration change takes
effect from the cycle after the one in which it first appears on ``cfg_if.cfg``. Nothing already
running is rescaled by it: debt, RAA counts, timers and pull-in ages keep their values and are
compared with the new limits from then on.

In the rules below ``X(t)`` is the value of state ``X`` in cycle ``t`` and ``X(t+1)`` the value
after the update at the end of cycle ``t``. The outputs in cycle ``t+1`` are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output in ``t+1``
     - Value
   * - ``urgent``
     - ``debt(t+1) >= POSTPONE``, compared as signed numbers.
   * - ``pullin``
     - ``req(t+1)``, the pull-in request below.
   * - ``col_exempt``
     - ``urgent`` of the same cycle. The pull-in request plays no part in it.
   * - ``act_block[b]``
     - ``raa[b](t) >= RAAMMT``.
   * - ``rfm_req``
     - 1 when ``raa[b](t) >= RAAIMT`` for any of the 32 banks of the rank.
   * - ``hot[b]``
     - ``raa[b](t) >= H(t)``, RH_HOT in force from tq_rh_steer (``rh_if.hot_level``).
   * - ``mmt_reach``, ``mmt_bank``
     - ``mmt_reach`` is 1 when ``act_block[b]`` is 1 in ``t+1`` and was 0 in ``t`` for some bank
       ``b``, and ``mmt_bank`` is the lowest such ``b`` (0 when there is none).

POSTPONE, RAAMMT, RAAIMT and ``H`` are the values in cycle ``t``. The three RAA flags are formed
from the count of cycle ``t``, which holds the passes up to cycle ``t - 1``, so they are one cycle
late (see `RAA counts`_).

State per rank
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 18 66

   * - State
     - Reset value
     - Meaning
   * - ``debt``
     - POSTPONE reset value (4)
     - Refreshes owed, signed. Kept between ``-PULLIN`` and 15, the saturation value.
   * - ``timer``
     - 0
     - Cycles since the last tREFI tick, 16 bits.
   * - ``in_sr``
     - 0
     - The rank is in self-refresh.
   * - ``set``
     - 0
     - Bank addresses BA 0 to 3 covered by same-bank refreshes since the last completed set or REFab,
       one bit each.
   * - ``req``
     - 0
     - Pull-in request.
   * - ``age``
     - 0
     - Cycles the pull-in request has been raised, 16 bits.
   * - ``lockout``
     - 0
     - A pull-in request timed out and may not be raised again yet.
   * - ``raa[b]``
     - RAAMMT reset value (96)
     - Rolling activate count of bank ``b``, 9 bits, 0 to 511.

The reset values are those of the register reset (POSTPONE 4, RAAMMT 96), not the live active
registers, which are in reset themselves.

Refresh debt
~~~~~~~~~~~~

Every rank has a tREFI timer. The DIMM of the rank is hot in cycle ``t`` when
``temp_lost[d]`` is 1 or when ``temp_raw[d] > TEMP_HIGH`` as signed 16-bit numbers. The interval is
``I = TREFI >> 1`` while the DIMM is hot and ``I = TREFI`` otherwise, taken in cycle ``t``. The
timer ticks in cycle ``t`` when the rank is not in self-refresh and ``timer(t) + 1 >= I``.

- A tick adds one refresh to the debt.
- ``timer(t+1)`` is 0 after a tick, while the rank is in self-refresh (``in_sr(t)`` is 1) and in
  the cycle in which an SRE to the rank passes. Otherwise it is ``timer(t) + 1``.

Starting from 0, the timer therefore ticks every ``I`` cycles. A shorter interval that appears while
the timer is already past it (the DIMM turns hot, or TREFI is lowered) ticks at once, in the first
cycle it is seen. Until the telemetry unit drives ``telem_if``, ``temp_lost`` reads 1, so the halved
interval applies.

Refresh passes pay the debt:

- An REFab to the rank pays one refresh and clears ``set``.
- An REFsb to the rank sets bit BA of ``set``. When all four bits are set, the set is complete, it
  pays one refresh and ``set`` returns to 0. A second REFsb to a BA already in ``set`` changes
  nothing.
- RFMab and RFMsb pay nothing and leave ``set`` alone.

Both lanes of the rank's subchannel are taken in lane order, lane 0 first, so an REFsb in lane 1
that completes a set after an REFab in lane 0 starts from an empty set. A rank pays at most one
refresh per cycle with a legal offer, and two only when a scheduler offers two REFab to one rank.

With ``up`` equal to 1 on a tick and ``pay`` the refreshes paid in the cycle, the new debt is
``raw = debt + up - pay``, limited as follows:

- ``raw > 15`` gives 15.
- ``raw < -PULLIN`` together with ``pay > up`` gives ``min(debt, -PULLIN)``. A payment is dropped
  at the floor, and a debt that already sits below a newly lowered floor stays where it is.
- Any other ``raw`` is taken as it is.

A rank that is urgent stays urgent until enough refreshes are paid to bring its debt below
POSTPONE, or until POSTPONE is raised above the debt. With a debt at POSTPONE and no tick in the
same cycle, the refresh that passes in cycle ``t`` clears ``urgent`` and ``col_exempt`` in cycle
``t+1``. A debt above POSTPONE shows that a refresh is late, and it needs more than one refresh to
clear.

Pull-in request
~~~~~~~~~~~~~~~

The pull-in request of a rank is raised when the rank owes refresh and a throttle held it back. It
tells the scheduler that a refresh pulled in now costs little, and it exempts nothing. A request
that stays raised for PULLIN_TIMEOUT cycles without a refresh drops and waits for the next tREFI
tick. It is decided at the end of cycle ``t`` in this order, the first matching row giving the
result:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Condition in cycle ``t``
     - ``req(t+1)``
     - ``age(t+1)``
     - ``lockout(t+1)``
   * - A refresh is paid (``pay >= 1``)
     - 0
     - 0
     - 0
   * - ``req`` is 1 and ``age >= PULLIN_TIMEOUT``
     - 0
     - 0
     - 1
   * - ``req`` is 1
     - 1
     - ``age + 1``
     - 0
   * - ``stalled``, ``debt >= 1`` and ``lockout`` is 0
     - 1
     - 1
     - 0
   * - ``lockout`` is 1 and there is a tick
     - 0
     - 0
     - 0
   * - otherwise
     - 0
     - 0
     - ``lockout``

``debt`` in the fourth row is the value in cycle ``t``, before the update. A request raised in
cycle ``t`` therefore reads 1 from cycle ``t+1`` for exactly PULLIN_TIMEOUT cycles, unless a
refresh pays debt first. The refresh that passes in cycle ``t`` drops the request in cycle ``t+1``.

After a time-out the request stays down until the rank's timer ticks or a refresh of the rank is
paid. A stall in the cycle after that tick or payment can raise it again. ``urgent`` follows the
debt alone and has no time-out, so a rank at POSTPONE keeps ``col_exempt`` until its refresh is
paid, whatever the pull-in request does.

RAA counts
~~~~~~~~~~

Each bank has its own count. In each cycle at most one update is applied to a bank:

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Pass in the cycle
     - Banks updated
     - New count
   * - ACT
     - bank ``4*BG + BA``
     - ``min(raa + 1, 511)``
   * - RFMab
     - all 32 banks of the rank
     - ``max(raa - RAAIMT, 0)``
   * - RFMsb
     - bank BA of all 8 bank groups
     - ``max(raa - RAAIMT, 0)``
   * - REFab
     - all 32 banks of the rank
     - ``max(raa - REF_DEC, 0)``
   * - REFsb
     - bank BA of all 8 bank groups
     - ``max(raa - REF_DEC, 0)``

Every other class leaves the counts alone. The scheduler never places two commands with
overlapping scopes in one offer, so with legal traffic a bank sees at most one of these per cycle.
If it sees more than one, the update highest in the table is applied and the others are dropped.

The flags are formed once per bank from the registered count of cycle ``t``, so an activate that
passes in cycle ``t`` to a bank at RAAMMT - 1 blocks the bank from cycle ``t+2``. Two activates to
one bank are at least tRC apart, many cycles, so the block stays exact for legal offers (scheduler
rule 6), and a refresh that lowers a count unblocks the bank one cycle later, which is the safe
direction. A blocked bank stays blocked until a refresh or refresh management that covers it passes
(or RAAMMT is raised).

After reset every count is 96, so every bank is blocked and every rank requests refresh management
(with RAAIMT and RAAMMT at their reset values) until a refresh or refresh management lowers it.

Self-refresh
~~~~~~~~~~~~

An SRE that passes to a rank sets ``in_sr``. An EXIT (the NOP encoding) that passes to a rank
clears it, and an EXIT to a rank that is not in self-refresh (a power-down exit) changes nothing.
Lanes are taken in order, so the later of two such commands in one cycle wins.

- The tick of the cycle in which SRE passes still counts. The timer is 0 from the next cycle and
  stays 0 while ``in_sr`` is 1.
- The timer counts again from the cycle after the EXIT passes, so the first tick after an exit in
  cycle ``t`` falls in cycle ``t + I``.
- Debt and RAA counts are kept through self-refresh. The block cannot know what the DRAM did
  internally, so it keeps the state from before entry, which is the safe choice. A rank that enters
  self-refresh while urgent is still urgent after it leaves.

Commands that pass while ``in_sr`` is 1 are counted like any other. The guard does not check the
DRAM's command rules.

Reset
~~~~~

While ``rst_n`` is low every output reads 0, the issue bus is ignored and the state takes its reset
value. In the first cycle with ``rst_n`` high the outputs show the reset state with the reset
register values (POSTPONE 4, RAAIMT 32, RAAMMT 96):

.. list-table::
   :header-rows: 1

   * - Output
     - First cycle after reset
   * - ``urgent``, ``col_exempt``, ``rfm_req``
     - 1 for every rank (debt 4 at POSTPONE 4)
   * - ``act_block``
     - 1 for every bank
   * - ``pullin``
     - 0

From the end of that cycle on, the live configuration is used. A reset is therefore the worst case:
every rank is urgent, its reads and writes are exempt until its first refresh passes, and no
activate passes to a bank before a refresh or refresh management covers it.

Events in one cycle
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events on one rank
     - Outcome
   * - Tick and a refresh paid
     - They cancel, ``raw = debt``.
   * - Tick at a debt of POSTPONE - 1 and a refresh paid
     - The debt is unchanged and ``urgent`` stays 0.
   * - Refresh paid and a stall
     - The request drops (first row of the pull-in table).
   * - Refresh paid at a debt of POSTPONE, no tick
     - ``urgent`` and ``col_exempt`` drop in the next cycle.
   * - Pull-in time-out while urgent
     - The request drops and ``lockout`` is set. ``col_exempt`` stays 1.
   * - Time-out and a tick
     - The request drops and ``lockout`` is set. The next tick or payment clears it.
   * - Two REFsb completing a set
     - One refresh paid.
   * - Activate and a refresh on different banks
     - Each bank takes its own update.
   * - SRE and a tick
     - The tick counts, the timer is 0 from the next cycle.

Limits
~~~~~~

The guard accepts any value on ``cfg_if.cfg``, and the rules above hold for all of them. The
register sanitizer keeps TREFI at 64 or more, POSTPONE 1 to 8, PULLIN 0 to 8, PULLIN_TIMEOUT 1 or
more and RAAIMT <= RAAMMT.

Structure
~~~~~~~~~

The guard contains one ``tq_ref_rank`` and one ``tq_ref_raa`` per rank. Every next value is
formed from state before the issue bus settles, so the lanes only select among results:

- ``tq_ref_rank`` forms the debt and ``urgent`` for 0, 1 and 2 payments, and the pull-in state for
  a cycle with no payment. The lane decode picks one. ``col_exempt`` is the ``urgent`` flop itself.
- ``tq_ref_raa`` registers the step of each bank (an activate or a decrement) and applies it in
  the next cycle from registers. ``act_block``, ``rfm_req`` and ``hot`` are compared on the count
  of the cycle, before its own passes, so no compare follows the issue bus.

Activate budget (tq_act_budget)
-------------------------------

tq_act_budget counts the activates that pass in a rolling window of 16 buckets and gives the gate
the permits of the next cycle. It keeps one window per rank, per subchannel and for the channel.
Each window holds the count of the current bucket, the 15 finished buckets and a running sum, so
no cycle adds up more than one bucket.

Inputs
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Use
   * - ``cfg_if.bucket_end``, ``cfg_if.bucket``
     - Bucket timebase from tq_csr
   * - ``cfg_if.cfg.min_share``, ``cfg_if.cfg.emer_act_limit``
     - MIN_SHARE and EMER_ACT_LIMIT of the active configuration
   * - ``limit_if.rank_act_limit``, ``subch_act_limit``, ``chan_act_limit``
     - Ramped activate limits per window
   * - ``issue_if.lane``
     - Activates passed in this cycle
   * - ``issue_if.withheld``
     - Throttle leave-outs, of which only kind ``KIND_ACT`` is used

Counting
~~~~~~~~

An activate is counted when it is on a lane of the issue bus (``valid`` set, class ``ACT``). Exempt,
forced and minimum-share passes are counted like any other. The gate passes at most one activate per
rank per cycle, and the unit relies on that. Counting does not depend on MODE, so the sums are
current in monitor-only mode and a mode change loses nothing. A commit changes only the limits and
the bucket length, and an emergency changes only the permits, so an activate leaves a window only
when its bucket drops out or at reset.

Number the buckets since reset: bucket 0 starts in the first cycle with ``rst_n`` high, and bucket
``k + 1`` starts in the cycle after the ``k``-th ``bucket_end`` cycle. The ``bucket`` input must be
this number modulo 16, as tq_timebase gives it. The window sum after cycle ``t`` is the number of
activates passed in cycles ``u <= t`` since reset whose bucket is one of the 16 buckets that end
with the bucket of cycle ``t + 1``:

.. math::

   S(t) = \#\{\text{activates in cycle } u \le t : k(u) \ge k(t+1) - 15\}

In a cycle that is not a bucket end this is the current bucket, cycle ``t`` included, and the 15
buckets before it. At a bucket end the oldest of those buckets drops out, so the next bucket starts
with the 15 completed buckets and an empty bucket of its own. Buckets before reset count as empty.
The subchannel sum is the sum of its rank sums, and the channel sum the sum over every rank of the
build.

In the hardware the bucket that drops out is the one at index ``bucket + 1``, which is cleared in
the same cycle and reused by the next bucket. A BUCKET_LEN change does not change the counts, so the
window briefly holds buckets of two lengths.

Permits
~~~~~~~

Every permit is registered at the end of cycle ``t`` and used by the gate in cycle ``t + 1``. It is
computed from ``S(t)``, which includes the activates on the issue bus in cycle ``t``, and from the
limits as they are in cycle ``t``: ``rank_act_limit``, ``subch_act_limit`` and ``chan_act_limit`` of
``limit_if``, and MIN_SHARE and EMER_ACT_LIMIT of ``cfg_if.cfg``. All comparisons are unsigned and
all differences signed, clamped as shown.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Value in cycle ``t + 1``
   * - ``rank_ok[s][r]``
     - ``S_rank(t) < rank_act_limit[s][r]``
   * - ``min_share_ok[s][r]``
     - ``S_rank(t) < MIN_SHARE``
   * - ``emer_rank_ok[s][r]``
     - ``S_rank(t) < EMER_ACT_LIMIT``
   * - ``subch_allow[s]``
     - ``min(2, max(0, subch_act_limit[s] - S_subch(t)))``
   * - ``chan_allow[s]``
     - The share of subchannel ``s`` of the channel headroom, below.

``emer_rank_ok`` is kept in every mode, so the gate can switch to it in the first decision after the
emergency level rises. A limit lowered in the middle of a window (1 is what a budget written as zero
becomes) keeps the counts already in the window. The sums may then be above a limit, and the permits
stay closed until enough buckets drop out.

Channel split
~~~~~~~~~~~~~

The channel headroom is ``h = min(4, max(0, chan_act_limit - S_chan(t)))``, and the demand ``d[s]`` is
``cand_if.demand_act[s]`` of cycle ``t``, the activates of the offer that the gate decides in cycle
``t + 1``, raised to 1 while subchannel ``s`` holds a reservation (below). One subchannel ``p`` has
priority and the other is ``o``. The share of ``o`` is:

- ``d[o]`` when ``d[0] + d[1] <= h``;
- 0 when ``d[p] >= h``;
- ``h - d[p]`` otherwise.

The share of ``p`` is ``min(2, h - share of o)``. When the headroom covers both demands each
subchannel gets at least its demand, so the split never delays an activate that the channel limit
allows. Only when the demand exceeds the headroom does the priority decide. The two shares never add
up to more than ``h``, so the activates that the budget permits never take the channel over its
limit. The tenant permits use the same rule on each tenant's headroom and demand, with the same
priority.

A subchannel that was withheld on a channel-wide headroom has an activate waiting for its replay,
which the offer in C1 may not hold yet. So the flag below doubles as a reservation. Subchannel ``s``
holds a reservation in cycle ``t`` when its flag was set at the end of cycle ``t - 1``. The
reservation raises ``d[s]`` of the channel split to at least 1, and the demand of subchannel ``s``
for one tenant, the reserved tenant, to at least 1. The reserved tenant is the tenant of the first
candidate in offer order with ``split_out`` set in the cycle the flag was set, and it is kept while
the flag stays set. Without the reservation the other subchannel would take a freed unit in every
cycle in which the flagged one has nothing in C1, and a replay every four cycles could lose it for
good.

Priority follows one withheld flag per subchannel, shared by the channel split and every tenant
split, so a subchannel which replays on a fixed period cannot keep losing the last unit of a
channel-wide headroom to the other one, and the last units of the channel and of a tenant in one
cycle go to the same subchannel:

- The flag of subchannel ``s`` is set in cycle ``t`` when ``issue_if.split_out[s][c]`` is set for
  some candidate ``c``, that is when an activate of ``s`` is withheld on the channel headroom or on
  its tenant's headroom and on nothing else. The flag remembers the rank and bank of its activate,
  the first such candidate in offer order.
- It is cleared in cycle ``t`` when an activate of ``s`` passes. A pass wins over a withhold in the
  same cycle.
- It is cleared in cycle ``t`` when its activate is left out by a rule that no headroom frees, that
  is when ``issue_if.split_clear[s][c]`` is set for a candidate ``c`` to the remembered rank and
  bank, unless some candidate has ``split_out`` set in the same cycle. In that case the flag stays
  set, keeps its age for the older-flag rule below, and remembers the rank, bank and tenant of the
  first candidate with ``split_out``. A unit is
  thus never reserved for an activate that steering, a rank or subchannel budget, emergency,
  ``TIMING`` or ``RAA`` holds.
- A flag is older when it was set in an earlier cycle than the other subchannel's flag and has been
  held since.

The priority used for the permits registered at the end of cycle ``t`` comes from the flags after
the update of cycle ``t``:

1. The subchannel that holds its flag alone has priority.
2. When both hold their flags, the subchannel with the older flag has priority.
3. Otherwise (neither flag, or both set in the same cycle) priority alternates every cycle. Number
   the cycles from 1, the first with ``rst_n`` high. The permits in force in cycle ``c`` then give
   this priority to subchannel ``c mod 2``, so the first permits after reset (cycle 2) favour
   subchannel 0.

tq_act_budget keeps the flags and gives the priority to tq_tenant as ``tenant_if.split_priority``,
and the reservations as ``tenant_if.reserve[s]`` (the flag at the end of the previous cycle) and
``tenant_if.reserve_tenant[s]``.

Rule 2 is needed because the other subchannel sets its own flag as soon as it is held back for the
flagged one. With plain alternation under both flags, a subchannel that replays every 4 cycles then
meets the same parity at nearly every replay and keeps losing.

A withhold by a rank limit, a subchannel limit or the emergency limit sets no flag, because the
headroom it lacks is not shared with the other subchannel.

Reset
~~~~~

Reset is synchronous. Every bucket count, every sum and both flags return to 0. The output flops
reset to 0, so every permit reads 0 in the cycle after a cycle with ``rst_n`` low, the first cycle
with ``rst_n`` high included. The gate leaves out offers 1 to 3 after reset, so these zeros never
throttle a command.

Ranges
~~~~~~

.. list-table::
   :header-rows: 1

   * - Count
     - Bucket
     - Window
   * - Rank
     - 0 to 256
     - 0 to 4096
   * - Subchannel
     - 0 to 512
     - 0 to 8192
   * - Channel
     - 0 to 1024
     - 0 to 16384

The bounds follow from at most one activate per rank and two per subchannel per cycle over buckets
of at most 256 cycles, so nothing wraps.

Timing
~~~~~~

The sums less the dropping bucket are formed from registered state. For each possible number of
passes in the cycle (0 or 1 per rank, 0 to 2 per subchannel, 0 to 4 for the channel) the next sum,
its comparisons with the limits and the split for either priority are computed ahead. The issue bus
then only selects among them before the output flops.

Tenant activate budgets (tq_tenant)
-----------------------------------

A channel is shared by tenants, and each tenant gets its own activate budget over the same rolling
window as the rank budgets, so one tenant's row misses cannot take the activate rate that the others
were promised. The scheduler gives every candidate the request class of the request it serves
(``sched_class_i``). The block reads the class of activates only and passes no class to the PHY.

Tenant of a command
~~~~~~~~~~~~~~~~~~~

The class is registered with the offer at the end of C0. In C1 the tap turns it into a tenant
through TENANT_MAP of the active configuration in that cycle (``cand.tenant``). The issue bus
carries the tenant of every lane. A commit that changes the map moves only later charges: an
activate stays in the window of the tenant that it was charged to until its bucket drops out.

In the same cycle the tap gives the demand of the offer in C1, which is the offer that the gate
decides in the next cycle:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Value
   * - ``cand_if.demand_act[s]``
     - ``min(2, number of valid ACT candidates of subchannel s)``
   * - ``cand_if.demand_tenant[s][t]``
     - ``min(2, number of valid ACT candidates of subchannel s whose tenant is t)``

The demand fields are read only by tq_act_budget and tq_tenant, inside tq_decide. The decision
partition forwards the candidates and the time to tq_stats through the modports ``fwd`` (its output
``cand_out``) and ``stats`` of ``tq_cand_if``, which carry ``cand`` and ``now`` alone, so no port of
the partition carries the demand.

Windows
~~~~~~~

tq_tenant keeps one window per tenant, with 16 bucket counts on the bucket timebase of the rank
budgets and a running sum. An activate on a lane of the issue bus is charged to the lane's tenant,
whatever its rank, forced and minimum-share passes included. Up to
four activates of one tenant pass in a cycle, so a bucket holds up to 1024 and a window up to
16384. The window sum ``S_t(t)`` follows the definition of ``S(t)`` in `Counting`_ with the
activates of tenant ``t``. Counting does not depend on MODE, so enabling the tenant budget finds
the windows full.

Ramped limit
~~~~~~~~~~~~

Each tenant has a ramped limit ``L_t``, which follows a target through the ramp rule of every other
limit. The target is TENANT_ACT_LIMIT\ *t* while MODE.TENANT is set, and the channel ceiling
``4W`` while it is clear.

- A target at or below ``L_t`` applies within two cycles: the target is registered, and the next
  cycle sets ``L_t`` to it.
- A target above ``L_t`` raises ``L_t`` by RAMP.ACT_STEP at each bucket end, never past the target.
- A commit in which tenant ``t`` gains a class (some class maps to ``t`` in the new map and did not
  in the old one) while MODE.TENANT is set in the new configuration is a loosening: in the cycle
  after the commit ``L_t`` becomes the smaller of its ramped value and ``S_t`` of the commit cycle,
  and it ramps up from there. A class moved from a held tenant to an idle one therefore releases no
  burst of its backlog.
- Emergency does not clamp ``L_t``. The emergency activate limit is per rank and applies on top.

While MODE.TENANT is clear and ``L_t`` has reached ``4W``, tenant ``t`` is unbound and its permits
are 2 whatever its window holds, so no tenant budget binds in any other mode.

Reset sets every ``L_t`` and its registered target to the ceiling of the reset window (4096) and
every count to 0.

Permits
~~~~~~~

Every permit is registered at the end of cycle ``t`` and used by the gate in cycle ``t + 1``, as in
the activate budget (see `Activate budget (tq_act_budget)`_). The headroom of tenant ``u`` is
``h_u = min(4, max(0, L_u(t) - S_u(t)))``, with ``S_u(t)`` including the activates of tenant
``u`` on the issue bus in cycle ``t``. ``allow[s][u]`` is subchannel ``s``'s part of ``h_u`` under the split rule of `Channel split`_, with
the demand ``demand_tenant[.][u]`` of cycle ``t`` and the priority shared with the channel split,
or 2 for both subchannels while tenant ``u`` is unbound. Apart from minimum-share and forced passes,
the activates of tenant ``u`` that pass in cycle ``t + 1`` therefore never take ``S_u`` above
``L_u(t)``, and over any window the passes of a tenant never exceed its limit by more than its
minimum-share and forced passes (plus what was in the window when the limit was lowered).

At the gate the ``m``-th activate of tenant ``u`` in one subchannel's offer, counting the earlier
activates of ``u`` in the offer that pass and the candidate itself, is permitted by the tenant
budget only when ``allow[s][u] >= m`` (see `Exempt and throttled classes`_). A tenant withhold is a
throttle leave-out like any other: outcome ``THROTTLE``, a root withhold that holds the bank scope,
counted in WITHHELD, stalls its rank, starts the starvation age of its bank. A rank under its
minimum share and the starvation guard pass the activate anyway, and it is charged to its tenant.
Commands of other tenants to the same bank wait behind the withheld activate for its replay, so
isolation between tenants holds per bank only as far as the scheduler's own bank queues allow.

Readouts and events
~~~~~~~~~~~~~~~~~~~

``tenant_if.sum[u]`` in cycle ``t + 1`` is ``S_u(t)``, the registered window sum, so in the cycle
of a pulse it is the sum that reached the limit. A tenant is at its limit in cycle ``t`` when
MODE.TENANT is set and ``S_u(t) >= TENANT_ACT_LIMIT``\ *u* of the active configuration.
``tenant_if.reached[u]`` is a one-cycle pulse in cycle ``t + 1`` after a cycle ``t`` in which the
tenant is at its limit and was not in cycle ``t - 1`` (the cycle before the first with ``rst_n``
high counts as not at its limit). The statistics unit turns each pulse into the TENANT_AT_LIMIT flag, the TENANT_LIMIT interrupt
cause and an event-log entry (see `Statistics and event log`_).

Timing
~~~~~~

The window sums less the dropping bucket and the ramped limits are registered state. For each
possible number of passes of a tenant in the cycle (0 to 4) the next sum, its headroom and the split
for either priority are formed ahead, and the demand comes from the tap's C1 decode, which does not
depend on the decision. The issue bus then only counts each tenant's lanes and selects among the
results before the output flops.

Row-hammer steering (tq_rh_steer)
---------------------------------

A bank that takes activates faster than refresh lowers its RAA count reaches RAAIMT, asks for
refresh management, and at RAAMMT blocks every activate until that refresh management passes. A
request stream that hammers one bank therefore drives it into the block, and the bank's queue
stalls there. Steering limits the rate of activates into banks whose count is already high, so a
hammered bank approaches RAAMMT slowly enough for the scheduler's refresh management to catch up,
and it tells the scheduler which banks are hot. Nothing tracks rows: the RAA count of
`RAA counts`_ is the measure.

Hot banks
~~~~~~~~~

Bank ``b`` of rank ``r`` of subchannel ``s`` is hot in cycle ``t + 1`` when ``raa[b](t) >= H(t)``,
where ``raa[b](t)`` is the count in cycle ``t`` (after the updates of the passes up to cycle
``t - 1``) and ``H`` is RH_HOT in force (below). The hot mask is registered and drives
``hint_rh_hot_o`` and ``ref_if.hot`` in every mode, monitor only included. After reset every count
is RAAMMT, so every bank is hot (and blocked) until its first refresh or refresh management. While
``rst_n`` is low the mask reads 0.

The mask is one cycle late, like the RAAMMT block and the refresh-management request (see
`RAA counts`_). A legal scheduler never activates one bank twice within tRC, which is many cycles,
so no second activate to a bank can meet a mask that misses the first.

Settings in force
~~~~~~~~~~~~~~~~~

Steering is enabled by MODE bit 5 and set by RH_HOT, RH_GAP and RH_BURST. Three registers hold the
settings in force: the mode ``M``, the hot threshold ``H`` and the gap ``G``. RH_BURST applies as
it stands in the active registers. Tighter settings apply within two cycles, and looser ones ramp
through the gap, so neither a commit nor leaving the mode releases a burst of hot activates.

In the rules below ``Mc``, ``Hc`` and ``Gc`` are MODE bit 5, RH_HOT and RH_GAP on ``cfg_if.cfg`` in
cycle ``t``, and a release is pending in cycle ``t`` when ``M(t) = 1`` and either ``Mc = 0`` or
``Hc > H(t)``. The registers are updated at the end of cycle ``t`` by the first row that applies:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Condition in cycle ``t``
     - Values in cycle ``t + 1``
   * - ``M(t) = 0``
     - ``M = Mc``, ``H = Hc``, ``G = Gc``. Out of force every setting applies at once, because
       nothing is held by steering.
   * - a release is pending and ``G(t) = 1``
     - ``M = Mc``, ``H = Hc``, ``G`` unchanged. The release completes.
   * - a release is pending
     - ``M = 1``, ``H = min(H(t), Hc)``, and at a bucket end (``cfg_if.bucket_end``)
       ``G = max(1, G(t) >> 1)``, otherwise ``G`` unchanged.
   * - otherwise
     - ``M = 1``, ``H = min(H(t), Hc)``, and ``G = Gc`` when ``Gc >= G(t)``, else at a bucket end
       ``G = max(Gc, G(t) >> 1)``, otherwise ``G`` unchanged.

So a longer RH_GAP, a lower RH_HOT and entry into the mode apply at once, and a shorter RH_GAP
halves the gap per bucket down to its new value. Leaving the mode and raising RH_HOT first halve
the gap per bucket down to one cycle with the old threshold still in force, and only then stop
steering or apply the new threshold. A gap of one cycle allows an activate per rank per cycle,
which tRRD_S allows anyway, so the last step releases nothing. After a completed release the gap
goes back to RH_GAP by the last row, which is a tightening. Reset sets ``M = 0`` and ``H``, ``G`` to
the reset values of RH_HOT and RH_GAP.

Hot-activate buckets
~~~~~~~~~~~~~~~~~~~~

Every rank has a signed token bucket ``T``, reset to 0. One refill timer serves every rank: a count
``Q`` that is 0 after reset, and a refill falls in cycle ``t`` when ``Q(t) + 1 >= G(t)``, after which
``Q`` returns to 0, and otherwise ``Q`` rises by one. A rank is charged in cycle ``t`` when
``issue_if.hot_pass[s][r]`` is set, that is when an activate to a bank of the rank that is hot in
cycle ``t`` passes, whatever let it pass (minimum share and forcing included). At most one activate
per rank passes in a cycle. With ``B`` the value of RH_BURST in cycle ``t``, the floor is ``-B``
while ``M(t) = 1`` and 0 otherwise, and with ``a = T(t) + 1`` on a refill and ``a = T(t)`` otherwise:

- a charge with ``a - 1`` at or above the floor gives ``T(t + 1) = min(a - 1, B)``;
- a charge with ``a - 1`` below the floor is dropped and gives ``T(t + 1) = min(a, B)``;
- no charge gives ``T(t + 1) = min(a, B)``.

A dropped charge while ``M(t) = 1`` raises ``rh_if.dropped[s][r]`` in cycle ``t + 1`` and counts in
RH_DROPPED. A smaller RH_BURST therefore clamps the tokens in the next cycle, and a larger one adds
none. Out of force the bucket is still refilled and charged, so entering the mode finds the recent
hot rate.

The permit of rank ``r`` in cycle ``t + 1`` is ``rh_if.permit[s][r] = (M(t + 1) = 0) or
(T(t + 1) > 0)``, registered. It is 1 in the first cycle after reset.

At the gate
~~~~~~~~~~~

An activate to a bank that is hot in cycle ``t`` is refused by steering when the permit of its rank
is 0 in cycle ``t``. This is one more throttle on activates (see `Exempt and throttled classes`_):
the minimum share of the rank and the starvation guard pass the activate anyway, and its pass is
charged. A refused activate gets ``THROTTLE`` and is a root withhold like any other, so it holds its
bank scope, is counted in WITHHELD and in the throttled cycles, stalls its rank and starts the
starvation age of its bank. Activates to cold banks and every other class are never refused by
steering.

Bound
~~~~~

With ``M = 1`` in every cycle of an interval of ``t`` cycles, the activates that pass to hot banks
of one rank, apart from minimum-share and forced passes, are at most
``RH_BURST + ceil((t - 1) / G)``. Here ``G`` is the smallest gap in force in the interval, and
RH_BURST is its largest value in the interval or in the cycle before it. The bucket holds at most
the RH_BURST of the cycle before when the interval starts, because a smaller RH_BURST clamps the
bucket one cycle later, and only the refills of the first ``t - 1`` cycles can serve a pass inside
it. For example, when RH_BURST falls from 4 to 1 in the first cycle of the interval, a full bucket
can pass three activates in 20 cycles at a gap of 64, where the new RH_BURST alone would allow two.
While a bank stays hot its count therefore rises by at most that many above RH_HOT in force, plus
its minimum-share and forced passes.

Minimum share is not on the issue bus, so the bound checker of tq_rh_steer and ``make formal`` hold
every charge of a cycle in which the rank's permit is 1 to the bound. This covers the passes above.
The checker also asserts the floor, the cap, the permit and the ramp of the settings. The hot mask
is formed in tq_ref_guard and is checked against the counts there.

Statistics and events
~~~~~~~~~~~~~~~~~~~~~

tq_stats counts, per subchannel and rank, the cycles in which an activate of the rank was left out
by steering (RH_WITHHELD), the dropped charges (RH_DROPPED), and per subchannel the activates left
out with outcome ``RAA`` (RAA_LEFT_OUT). RH_HOT_BANKS gives the number of hot banks of each rank and
RH_FORCE the settings in force. When a bank's RAAMMT block rises while ``M = 1`` (steering did not
keep it below RAAMMT), RH_STATUS.MMT_REACHED is set, the RH_MMT interrupt cause is raised and the
event log records code 10 with the rank and bank. tq_ref_guard gives the rise as a one-cycle pulse
of ``ref_if.mmt_reach[s][r]`` in the cycle in which the block flag of some bank of the rank rises,
with the lowest such bank in ``ref_if.mmt_bank[s][r]``, and the event counts when
``rh_if.in_force`` (``M``) is 1 in that cycle. A lower RAAMMT can raise many flags at once, and the
record then names the lowest bank.

Read and write credits (tq_cas_limit)
-------------------------------------

tq_cas_limit keeps a read credit and a write credit for each subchannel and gives the gate the
number of reads and writes that each may pass in the next cycle. A second pair of credits per
subchannel runs at the emergency rates and gives the emergency permits.

Credits
~~~~~~~

A credit is a signed number with 8 fraction bits, so 256 is one command. Each credit has a rate
``R`` in tokens per cycle (512 is two commands per cycle) and a depth ``D`` in commands, which sets
its cap ``D * 256``. Below zero the credit is a debt, which is repaid at the rate. The normal
credits keep a debt in full in every mode. The emergency credits keep it in full only while the
qualified emergency level is high.

.. list-table::
   :header-rows: 1

   * - Credit
     - Rate
     - Depth
   * - Read of subchannel ``s``
     - ``limit_if.rd_rate[s]``
     - ``cfg.rd_depth[s]``
   * - Write of subchannel ``s``
     - ``limit_if.wr_rate[s]``
     - ``cfg.wr_depth[s]``
   * - Emergency read of subchannel ``s``
     - ``cfg.emer_rd_rate``
     - ``cfg.rd_depth[s]``
   * - Emergency write of subchannel ``s``
     - ``cfg.emer_wr_rate``
     - ``cfg.wr_depth[s]``

Reads and writes are counted from ``issue_if.lane`` (``valid`` set, class ``RD`` or ``WR``). No
other input of the issue bus is used, and MODE is not read. The qualified emergency level
``therm_if.emergency`` is the registered level that the gate uses in the same cycle, and it selects
the lower limit of the emergency credits.

The credit ``C`` always holds what is available to the decisions of the next cycle. In cycle ``t``,
with ``p`` the number of reads (or writes) of the subchannel on the issue bus, the credit is charged,
refilled and then limited:

.. math::

   C(t+1) = \min\left(D \cdot 256,\ \max(F(t),\ C(t) - 256 p + R)\right)

``R``, ``D`` and the lower limit ``F`` are the values in cycle ``t``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Credit
     - ``F(t)``
   * - Normal read or write
     - ``-2^23``
   * - Emergency, ``therm_if.emergency`` high in cycle ``t``
     - ``-2^23``
   * - Emergency, ``therm_if.emergency`` low in cycle ``t``
     - ``R - D * 256``

Every read or write on a lane of the issue bus is charged, exempt and forced ones included, so ``p``
is 0, 1 or 2. The normal and the emergency credit of a kind are charged by the same passes. Both
run in every mode, so the emergency permits are current when the emergency level rises.

A credit that owes ``k`` tokens after its last charge permits a command again after
``ceil((k + 256) / R)`` cycles. Exempt and forced passes therefore delay later permitted passes by
as much as they took. The bound of `Passes beyond the caps`_ holds over any interval for the normal
credits, and over any interval in emergency for the emergency credits.

Outside emergency the gate does not use the emergency permits, but reads and writes pass at the
normal rate, far above the emergency rate. A kept debt would grow without limit there and, at the
rise, hold the emergency permits at 0 for as many cycles as it takes to repay. The floor
``R - D * 256`` keeps the same update as ``max(-D * 256, C(t) - 256 p) + R``, so the credit holds
at most the last ``D`` commands of debt. At a rise the first emergency decision therefore sees a
credit of at least ``R - D * 256``, and with no passes a permit of 1 follows after at most
``ceil(256 (D + 1) / R) - 1`` cycles. From the first update in emergency the debt is kept in full
again. A fall of the level brings the debt down to the floor in the first update outside
emergency.

The lower limit ``-2^23`` (a debt of 32,768 commands) is a saturation value, not a floor that the
bound relies on. A normal credit reaches it only when exempt and forced passes have outrun its
refill by that much since it was last positive, and an emergency credit only when this happens in
emergency. The bounds above do not rule this out, because forced passes to many starving banks can
outrun a slow rate for as long as the starvation lasts. Should it happen, the credit stays at the
limit and the charges beyond it are lost. The bound still holds, because the limit acts only on a
credit below ``-2^23 + 512``, whose permit is 0, so the lost charges are of exempt and forced
passes. The bound checker counts the cycles each credit spends at the limit, reports them at the end
of the run and checks the bound over every interval.

Permits
~~~~~~~

The permits are registered at the end of cycle ``t`` from ``C(t+1)`` and used by the gate in cycle
``t + 1``:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Value in cycle ``t + 1``
   * - ``rd_allow[s]``, ``wr_allow[s]``
     - ``min(2, max(0, floor(C(t+1) / 256)))`` of the normal credit
   * - ``emer_rd_allow[s]``, ``emer_wr_allow[s]``
     - The same of the emergency credit

With ``R = 512`` and ``D >= 2`` a credit of at least 512 stays at least 512, whatever passes, so the
permit is 2 in every cycle and the limit is transparent. This holds from reset, because the credit
starts full.

Depth changes
~~~~~~~~~~~~~

A commit that lowers a depth acts in the first update after the active registers change. A credit
above the new cap comes down to the cap in that update. A debt is kept whatever the depth. A raised
depth lets the credit fill at the rate, and nothing is added at once. A commit or a mode change
never clears a debt. Outside emergency the floor of an emergency credit follows the depth and
rate of each update, so a lowered depth also cuts its debt.

Reset
~~~~~

Reset is synchronous. Every credit, emergency credits included, resets full at the reset depth of 64
commands (16384), whatever the depths on ``cfg_if`` are. The first update after reset applies the
cap of the active depth. The permit flops reset to 0, so every permit reads 0 in the cycle after a
cycle with ``rst_n`` low, the first cycle with ``rst_n`` high included.

Ranges
~~~~~~

A credit is 24 signed bits, from ``-2^23`` to the largest cap of 261,888 (depth 1023). The update
is formed in 25 bits, so ``C(t) - 256 p + R`` never wraps before it is limited. Rates above 512 are
not produced by the limit combiner or the sanitizer. The unit adds whatever rate it is given, and
the permit is still at most 2.

Timing
~~~~~~

For each possible charge (0, 1 or 2 commands) the next credit and its permit are computed from the
registered credit, the rate, the depth and the lower limit. The lower limit is selected by the
registered emergency level ahead of the compare. The issue bus only selects one of the three, so
neither the wider credit nor the emergency floor adds to the decision loop.

Energy credit (tq_energy_credit)
--------------------------------

tq_energy_credit keeps one energy credit for the channel. Every pass is charged with the energy
weight of its class, the power loop refills the credit every cycle by its applied budget, and the
gate may pass activates, reads and writes over a throttle only while the credit is not negative.
The unit is placed in tq_decide next to the other permit units.

Energies are in pJ. The credit and its refill are in units of 1/16 pJ (4 fraction bits). One cycle
is 3.125 ns, so a refill of 50 per cycle (3.125 pJ) is 1 mW.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Use
   * - ``issue_if.lane``
     - in
     - Passes of the cycle (``valid`` and ``cls`` of the four lanes)
   * - ``issue_if.credit_out``, ``issue_if.other_out``
     - in
     - Throttle leave-outs of the cycle, sorted by the gate (see `Exempt and throttled classes`_)
   * - ``ecredit_if.in_force``
     - in
     - 1 while the credit applies, from a flop of tq_cap_loop (see `Credit in force`_).
       STATUS.CREDIT_IN_FORCE.
   * - ``ecredit_if.refill``
     - in
     - Refill per cycle, 22 bits unsigned, 1/16 pJ, from a flop of tq_cap_loop (see `Refill
       conversion`_)
   * - ``ecredit_if.permit``
     - out
     - Credit permit of the gate, a flop
   * - ``ecredit_if.level``
     - out
     - The credit ``C``, 28 bits signed, 1/16 pJ, a flop. CREDIT_LEVEL reads ``level >>> 4``.
   * - ``ecredit_if.credit_held``
     - out
     - Number of candidates of the cycle before with ``credit_out`` set and ``other_out`` clear, 0
       to 8, a flop

The unit reads CREDIT_CFG.DEPTH and the weights from the active registers in the cycle they are
used. MODE is not read.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Class on a lane
     - Weight in pJ
   * - ``ACT``
     - EW_CMD0.ACT
   * - ``RD``
     - EW_CMD0.RD
   * - ``WR``
     - EW_CMD1.WR
   * - ``REF_AB``
     - EW_REF.AB
   * - ``REF_SB``
     - EW_REF.SB
   * - any other class
     - 0

These are the command weights of the energy estimator.

Credit
~~~~~~

At the end of cycle ``t`` the unit registers the weight of each of the four lanes of the issue bus
in cycle ``t``, 0 for a lane that is not valid. ``Q`` in cycle ``t + 1`` is the sum of the four, the
energy of the passes of cycle ``t``. Every pass counts, exempt, forced, urgent and minimum-share
passes included, and a charge is dropped only at the saturation value of ``C`` (below).

The credit ``C`` is updated from ``Q``, the refill, the depth ``D`` (CREDIT_CFG.DEPTH) and
``in_force``, all as they are in cycle ``t``. Its cap ``K`` is the larger of the depth and 256
cycles of the refill, in 1/16 pJ:

.. math::

   K(t) = \max\left(16 D,\ \min\left(2^{27} - 1,\ 256\,\mathrm{refill}(t)\right)\right)

.. math::

   C(t+1) = \begin{cases}
     0 & \text{if } \mathrm{in\_force}(t) = 0 \\
     \min\left(K(t),\ \max\left(-2^{27},\ C(t) + \mathrm{refill}(t) - 16\,Q(t)\right)\right)
       & \text{otherwise}
   \end{cases}

The charge of the passes of cycle ``t`` thus enters the credit at the end of cycle ``t + 1``. A debt
is kept in full. A lower cap, from a lowered depth or a lowered refill, brings the credit down to
it in the first update that sees it, and a higher cap lets it fill at the refill, with nothing
added at once. While the credit is not in force it is held at zero, so the first update after
``in_force`` rises starts from zero.

The credit banks up to 256 cycles of its refill because traffic under a power cap falls below the
budget for stretches of a few hundred cycles (a scheduler whose requests go to one or two ranks, a
lull). With a cap of a few cycles of refill the credit dropped that refill, and the command energy
of an estimation period fell short of the budget by an amount that changed from period to period
(see `Gain rule`_). A bank of 256 cycles spends that refill later in the period. It is a fixed
number of cycles, so the burst it allows is the same share of the budget at every budget.

The lower limit ``-2^27`` (a debt of 8,388,608 pJ) is a saturation value, not a floor the bound of
`Passes beyond the caps`_ relies on. It is reached only when exempt, forced, urgent and
minimum-share passes outrun the refill by that much. Charges beyond it are lost, and the bound still
holds, because the limit acts only more than two cycles of the heaviest charge below zero, so the
permit was 0 for every pass whose charge it drops. The bound checker counts the cycles at the limit,
reports them at the end of the run and checks the bound over every interval.

Permit
~~~~~~

The permit is registered at the end of cycle ``t`` and used by the gate in cycle ``t + 1``:

.. math::

   \mathrm{permit}(t+1) = \lnot\,\mathrm{in\_force}(t) \lor C(t+1) \ge 0

The passes of cycle ``t`` are first seen by the permit of cycle ``t + 2``. One permit of 1 lets the
gate pass up to four throttled commands, so the credit can fall below zero by up to two cycles of
the heaviest passes beyond what the exempt and forced passes take.

Withhold count
~~~~~~~~~~~~~~

``credit_held`` in cycle ``t + 1`` is the number of candidates of cycle ``t``, over both
subchannels, for which ``issue_if.credit_out`` is set and ``issue_if.other_out`` is clear. These are
the throttle leave-outs that the credit alone made, so more budget would have passed them. A
candidate that another throttle also refused is not counted. The power loop sums the count over
each estimation period.

Reset
~~~~~

Reset is synchronous. The credit, the lane weight registers and the count reset to 0. The permit
flop resets to 0 too, so the permit reads 0 in the first cycle with ``rst_n`` high. The gate leaves
out offers 1 to 3 after reset, so this never throttles a command. ``in_force`` also resets to 0 in
the loop, so the permit is 1 from the second cycle until the credit is put in force.

Ranges
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Value
     - Width
     - Range
   * - Lane weight
     - 16 bits, pJ
     - 0 to 65,535
   * - ``Q``
     - 18 bits, pJ
     - 0 to 262,140
   * - ``refill``
     - 22 bits, 1/16 pJ
     - 0 to 4,194,303
   * - ``C``
     - 28 bits signed, 1/16 pJ
     - ``-2^27`` to ``K``, at most ``2^27 - 1``
   * - ``credit_held``
     - 4 bits
     - 0 to 8

The update is formed in 30 signed bits, so ``C(t) + refill(t) - 16 Q(t)`` never wraps before it is
limited. ``256 refill(t)`` is formed in 30 unsigned bits and limited before the compare with
``16 D``.

Timing
~~~~~~

Only the weight select of each lane follows the issue bus before the lane weight flops, so the
energy credit adds no adder to the decision-to-permit loop. The four weights are added in the next
cycle, where they start from flops and the refill arrives later from the loop partition. The update
reads only flops (``C``, the lane weights, the refill, ``in_force`` and the registers). The cap is
one compare and a multiplexer on the refill flop and the depth register, ahead of the update. The
sum and the same sum less the cap are formed side by side, so the cap compare needs no second
carry chain after the first. The price is one cycle of charge delay, which the ``8 W`` term of the bound
covers.

Power loop and limit combiner (tq_cap_loop)
--------------------------------------------

tq_cap_loop holds the power cap and the limits of the other sources. The power cap is a budget of
command power in milliwatts, which the unit converts into the refill of the channel energy credit
in tq_decide. Every activate, read and write is charged to that credit, so command power follows
the budget at about one milliwatt per milliwatt whatever the traffic mix.
The unit contains these parts:

- the PI controller (tq_cap_pi), which steps once per estimation period on the mean power of the
  period and produces the requested budget;
- the period mean (tq_cap_mean), which adds up the accepted telemetry power over each estimation
  period and converts the total into milliwatts;
- the applied budget (tq_cap_budget), which ramps the request into the applied budget, converts
  it into the credit refill and decides whether the credit is in force;
- the limit combiner (tq_cap_combine), which takes the minimum over the static, bandwidth and
  thermal sources, ramps every limit and applies the emergency clamp;
- one shared tq_mult, used by the controller, the period mean and the refill conversion.

Cycles are numbered as in the rest of the specification. A value "in cycle ``t``" is the value a
flop holds during cycle ``t``, and ``X(t+1) = f(...(t))`` means the flop is loaded at the end of
cycle ``t``. The budget is kept with 12 extra fraction bits, in units of 2^-12 mW, so 0xFFFF000 is
65535 mW. ``MODE2`` below is MODE bit 2 of the active set. ``clip(x, lo, hi)`` is ``lo`` when
``x < lo``, otherwise ``hi`` when ``x > hi``, otherwise ``x``.

Every output of the unit comes straight from a flop.

Interfaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Dir
     - Use
   * - ``cfg_if.cfg``, ``cfg_if.commit``, ``cfg_if.bucket_end``, ``cfg_if.period_end``
     - in
     - Active registers, commit pulse, and the last cycle of every bucket and of every estimation
       period.
   * - ``telem_if.pwr_src``, ``telem_if.pwr_raw``, ``telem_if.src_switch``
     - in
     - Selected power source, last accepted unfiltered telemetry power (held between samples) and
       the source change pulse. The smoothed ``pwr_mw`` is not used by the loop.
   * - ``energy_if.est_valid``, ``energy_if.est_mw``
     - in
     - Period estimate pulse and the estimated power of the last completed period.
   * - ``energy_if.est_cmd_mw``
     - in
     - Command part of the estimate, used at entry only.
   * - ``therm_if.emergency``, ``therm_if.step``
     - in
     - Qualified emergency level and the thermal step of each DIMM.
   * - ``ecredit_if.credit_held``
     - in
     - Throttle leave-outs of one cycle that the credit alone made (0 to 8).
   * - ``limit_if.*``
     - out
     - Ramped limits, one activate limit per rank of the build, 2 subchannel and 1 channel
       activate limits, 2 read and 2 write rates.
   * - ``ecredit_if.refill``
     - out
     - Credit refill per cycle in 1/16 pJ, 22 bits (see `Refill conversion`_).
   * - ``ecredit_if.in_force``
     - out
     - The credit applies (see `Credit in force`_).
   * - ``loop_if.budget``
     - out
     - Applied budget in mW, ``A >> 12``. LOOP_BUDGET.
   * - ``loop_if.in_force``
     - out
     - The same flop as ``ecredit_if.in_force``. STATUS.CREDIT_IN_FORCE.
   * - ``loop_if.safe``
     - out
     - 1 while MODE bit 2 is set and ``pwr_src`` is ``SRC_NONE``. STATUS.LOOP_SAFE.
   * - ``loop_if.update``
     - out
     - One-cycle pulse, 8 cycles after a controller step starts.

Register fields read by the unit are MODE, BUCKET_LEN, the rank, subchannel and channel activate
limits, RD_CAP and WR_CAP rates, RAMP, EMER_ACT_LIMIT, EMER_COL_RATE, THERM_ACT_LIMIT,
THERM_COL_RATE, PWR_LIMIT, PI_GAIN, PI_CFG, PI_LIMITS, CREDIT_CFG.BUDGET_STEP, EW_CMD0.ACT,
EW_CMD0.RD, EW_CMD1.WR and EST_RECIP. All of them are taken from the active set in the cycle they
are used.

Ceilings
~~~~~~~~

With ``W = 16 * BUCKET_LEN`` the ceilings are ``W`` for a rank, ``2W`` for a subchannel, ``4W`` for
the channel and 512 for every rate. They are what the ports can physically issue (tRRD_S is at
least one controller cycle), so a limit at its ceiling never throttles. They are computed from the
active BUCKET_LEN in every cycle, with no multiply.

Limit sources
~~~~~~~~~~~~~

Every limit is the minimum of its ceiling and the values of the enabled sources. A source that is
not enabled contributes nothing, so with MODE at 0 every target equals its ceiling. The power cap
(MODE bit 2) sets no limit. It acts only through the energy credit.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - MODE bit
     - Rank limit ``[s][r]``
     - Subchannel and channel limits
     - Read and write rates ``[s]``
   * - 0 static budget
     - ``rank_act_limit[s][r]``
     - ``subch_act_limit[s]``, ``chan_act_limit``
     - none
   * - 1 bandwidth cap
     - none
     - none
     - ``rd_rate[s]``, ``wr_rate[s]``
   * - 3 thermal
     - ``TA(d)``, ``d`` the DIMM of rank ``r`` (see `Refresh guard`_)
     - none
     - ``min(TR(0), TR(1))`` for reads, the same with the write rates

``TA(d)`` is THERM_ACT_LIMIT[k-1] when the step ``k`` of DIMM ``d`` is 1 or more, and no limit when
it is 0. A step above 4 is taken as 4. ``TR(d)`` is the read (or write) rate of THERM_COL_RATE[k-1]
under the same rule. The rate of a subchannel takes both DIMMs because a subchannel holds ranks of
both. The target of cycle ``t`` is registered:

.. math::

   T_i(t+1) = \min(\mathrm{ceiling}_i(t),\ \text{enabled sources of } i \text{ in cycle } t)

Ramp and emergency clamp
~~~~~~~~~~~~~~~~~~~~~~~~

Each limit ``L_i`` is a flop and is ``limit_if`` directly. In cycle ``t``:

- if ``T_i(t) <= L_i(t)``, the next value is ``T_i(t)``;
- otherwise, in a ``bucket_end`` cycle, it is ``min(T_i(t), L_i(t) + step)``, with ``step``
  RAMP.ACT_STEP for the activate limits and RAMP.RATE_STEP for the rates;
- otherwise it is ``L_i(t)``.

That value is then limited to ``ceiling_i(t)``, and while ``therm_if.emergency`` is 1 in cycle
``t`` also to the emergency value of the limit. ``L_i(t+1)`` is the result.

.. list-table::
   :header-rows: 1

   * - Limit
     - Emergency value
   * - Rank
     - EMER_ACT_LIMIT
   * - Subchannel
     - 4 x EMER_ACT_LIMIT
   * - Channel
     - 8 x EMER_ACT_LIMIT
   * - Read rate, write rate
     - EMER_COL_RATE.RD_RATE, EMER_COL_RATE.WR_RATE

A limit therefore rises by at most one step per bucket and only in a ``bucket_end`` cycle. A
tightening source input that is visible in cycle ``t`` (a new thermal step, or an active register
after a commit) is in ``T`` in cycle ``t+1`` and on ``limit_if`` in cycle ``t+2``. A commit pulse in
cycle ``c`` makes the new active values visible in ``c+1``, so its tightening reaches ``limit_if``
in cycle ``c+3``. The emergency clamp acts one cycle after the level, so a release ramps up from the
emergency values. The gate's own emergency permits act on the level directly and are not delayed by
this. The budget has no emergency value.

Note that a commit that raises BUCKET_LEN raises the ceilings, and limits sitting at the old ceiling
then ramp to the new one like any other loosening limit.

After reset every limit is at its ceiling for the reset BUCKET_LEN (1024, 2048 and 4096 activates,
and 512 for the rates).

Applied budget
~~~~~~~~~~~~~~

The applied budget ``A`` is a 28-bit flop in units of 2^-12 mW, and ``loop_if.budget = A >> 12``.
It follows the request ``R`` of cycle ``t``:

- ``R = 0xFFFF000`` (full scale) while ``MODE2`` is 0;
- ``R = SAFE_BUDGET << 12`` while ``MODE2`` is 1 and ``pwr_src`` is ``SRC_NONE``;
- otherwise ``R`` is the controller output ``U`` (see `PI controller`_).

In cycle ``t``:

- in an entry cycle (see `Entry, safe level and reset`_), ``A(t+1) = min(A(t), B_E(t) << 12)``;
- otherwise, if ``R(t) <= A(t)``, then ``A(t+1) = R(t)``;
- otherwise, in a ``bucket_end`` cycle, ``A(t+1) = min(R(t), A(t) + (BUDGET_STEP << 12))``, with
  CREDIT_CFG.BUDGET_STEP of cycle ``t``;
- otherwise ``A`` holds.

So the budget falls at once and rises by at most BUDGET_STEP mW per bucket. ``A`` never exceeds
0xFFFF000. It resets to 0xFFFF000.

Refill conversion
~~~~~~~~~~~~~~~~~

The credit is refilled in every cycle by the budget's energy per cycle. One milliwatt is 3.125 pJ
per controller cycle, and the refill is counted in 1/16 pJ, so

.. math::

   \mathit{refill} = \min(2^{22} - 1,\ \lfloor A \cdot 25 / 2^{11} \rfloor)

which is at most 3,276,750 for ``A = 0xFFFF000``, so the saturation never acts. The product is
formed on the shared multiplier. The unit remembers ``AC``, the ``A`` of its last conversion. A
conversion is issued in cycle ``t`` when ``A(t)`` differs from ``AC(t)`` and the controller issues
no gain pass and no mean pass in cycle ``t`` (the controller has priority). Then ``AC(t+1) = A(t)``
and the refill register takes the conversion of ``A(t)`` at the end of cycle ``t+2``, so
``ecredit_if.refill`` shows it from ``t+3``. The refill register changes in no other cycle.

A budget change visible in cycle ``a`` therefore reaches ``ecredit_if.refill`` in ``a+3``, or up to
four cycles later when the controller holds the multiplier (two mean passes followed by the two
gain passes of a step that a source switch started). Conversions run only when ``A`` changes, that
is at a loop update, at entry, at the safe level and once per bucket while ``A`` ramps. After reset ``AC`` is 0xFFFF000
and the refill is 3,276,750, so no conversion is issued until ``A`` changes.

Credit in force
~~~~~~~~~~~~~~~

The credit applies while the power cap is on, and after the cap is left until the ramped refill
reaches the physical peak of command energy. With

.. math::

   \mathit{PEAK}(t) = \min(3276750,\ 64 \cdot \max(\mathrm{EW\_CMD0.ACT}, \mathrm{EW\_CMD0.RD},
   \mathrm{EW\_CMD1.WR}))

in 1/16 pJ (four passes of the heaviest throttled class per cycle, at most the full-scale refill),
the flop is

.. math::

   \mathit{in\_force}(t+1) = \mathit{MODE2}(t) \lor (\mathit{in\_force}(t) \land
   \mathit{refill}(t) < \mathit{PEAK}(t))

and it resets to 0. It drives ``ecredit_if.in_force`` and ``loop_if.in_force``. After an exit the
backlog of withheld commands is therefore released at the budget ramp, never at once. With a
weight of 51,200 pJ or more the credit leaves force only when the applied budget reaches full
scale.

Period mean
~~~~~~~~~~~

The controller measures power as the mean over each estimation period, so a measurement is never
a single sample of bursty power. The periods are those of the energy estimator: a period runs from
the cycle after the previous ``cfg_if.period_end``, or from cycle 1, up to and including the next
``period_end`` cycle. Every cycle contributes ``telem_if.pwr_raw``, the last accepted telemetry
sample, which tq_telem holds between samples. A period that ends in cycle ``m`` is converted as
follows:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Value
     - Rule
   * - ``S``
     - 36-bit sum. ``S(t+1) = 0`` when ``period_end`` is 1 in cycle ``t``, otherwise
       ``S(t+1) = min(2^36 - 1, S(t) + pwr_raw(t))``. ``S`` resets to 0.
   * - ``T``
     - Period total, ``min(2^36 - 1, S(m) + pwr_raw(m))``, registered at the end of cycle ``m``.
   * - ``R``
     - EST_RECIP in cycle ``m``, ``floor(2^32 / EST_PERIOD)``, registered with ``T``.
   * - ``Q``
     - ``floor(T * R / 2^32)``, registered at the end of cycle ``m+4``.
   * - ``MP``
     - Period mean, ``min(Q, 0xFFFF)`` milliwatts, registered at the end of cycle ``m+5``. It
       resets to 0.

The conversion is that of the energy estimator. ``T`` goes through the shared multiplier twice, with
the low half ``R[15:0]`` issued in cycle ``m+1`` and the high half ``R[31:16]`` in cycle ``m+2``.
With ``LO`` and ``HI`` the two products, back in ``m+3`` and ``m+4``, ``Q = (HI + (LO >> 16)) >> 16``,
which equals the formula above exactly. Both passes are issued when the period is whole (below),
in every mode and for every source, and in no other case. The longest period (0xFFFFF cycles at
0xFFFF mW) stays below the saturation of ``S``, which only acts on a period that a commit
stretches. Such a period, or one that a commit shortens, reads off in proportion, like the
estimate.

A period is whole when ``src_switch`` is 0 in every one of its cycles and it is not the first
period after reset. A flag ``W`` keeps this: ``W(t+1) = 1`` when ``period_end(t)`` is 1, otherwise
``W(t+1) = 0`` when ``src_switch(t)`` is 1, otherwise ``W(t+1) = W(t)``, and ``W`` resets to 0. The
period ending in ``m`` is whole when ``W(m)`` is 1 and ``src_switch(m)`` is 0. A switch, a fallback
included, therefore restarts the mean: the period it falls in gives no mean, and the next period
is the first one measured on the new source.

A flag ``V`` says that ``MP`` may be used:

- ``V(t+1) = 0`` when ``src_switch(t)`` or ``period_end(t)`` is 1;
- otherwise ``V(t+1) = 1`` when ``t = m+5`` for a whole period ending in ``m`` and ``src_switch``
  was 0 in cycles ``m+1`` to ``m+4``;
- otherwise ``V(t+1) = V(t)``.

``V`` resets to 0. With the estimator's ``est_valid`` in ``m+11``, the step of a whole period with
no switch after it finds ``MP`` and ``V = 1`` five cycles before it starts.

Withhold count
~~~~~~~~~~~~~~

Over every estimation period the unit adds up ``ecredit_if.credit_held``, in the same periods as
the mean. With ``CH`` a 24-bit sum that saturates at 2^24 - 1, in cycle ``t``:

- when ``period_end(t)`` is 1, ``WC(t+1) = min(2^24 - 1, CH(t) + credit_held(t))`` and
  ``CH(t+1) = 0``;
- otherwise ``CH(t+1) = min(2^24 - 1, CH(t) + credit_held(t))`` and ``WC`` holds.

Both reset to 0. ``WC`` is the count of the last completed period. It runs in every mode and is
not cleared by a source switch or a commit.

PI controller
~~~~~~~~~~~~~

The controller keeps a setpoint ``SP`` (16 bits, milliwatts), an output ``U`` (28 bits, the same
units as ``A``) and the last proportional term ``P'``. All arithmetic is exact integer arithmetic in
units of 2^-12 mW, so no rounding takes place before ``loop_if.budget`` takes ``A >> 12``.

Trigger
^^^^^^^

A step starts in cycle ``s`` when ``MODE2`` is 1 and one of these holds:

- ``telem_if.src_switch`` is 1. Any step in progress is dropped, its products are ignored and it
  gives no update pulse.
- ``energy_if.est_valid`` is 1, or an earlier ``est_valid`` is pending, and no step is in progress.
  An ``est_valid`` that arrives during a step is kept pending until a step starts, and a pulse in
  the cycle a step starts is taken by that step. Several pending pulses give one step, and pulses
  while ``MODE2`` is 0 are dropped.

A step is in progress in cycles ``s+1`` to ``s+6``, so the next step can start in ``s+7``. A step
in progress is also dropped, with no update pulse, in a cycle in which ``MODE2`` is 0.

Step
^^^^

The source ``pwr_src``, the measurement ``M``, the freeze flag ``F`` and the new-period flag ``N``
are sampled in cycle ``s``. ``M`` is the period mean ``MP`` when ``pwr_src`` is ``SRC_TELEM``, ``V``
is 1 and ``src_switch`` is 0, all in cycle ``s``. In every other case ``M`` is the estimate with its
offset, ``clip(est_mw + O, 0, 65535)``, where ``est_mw`` is ``energy_if.est_mw``, the estimator's
last completed period. ``F`` is 1 when ``WC(s) = 0``, and ``N`` is given in `Repeated period`_.
``SP`` in cycle ``s`` is the setpoint of the cycle: the limit while the setpoint tracks a rejoin
(see `Pool reset`_), PWR_LIMIT while ``MODE2`` is 0 and in an entry cycle, and the register ``SP``
otherwise. ``L`` is the loop's limit in cycle ``s``, the pool's ``clip(E, 0, 65535)`` of cycle
``s-1`` (see `Instance state`_ and `Loop setpoint`_). With pooling never enabled and the pool out of
rejoin in cycle ``s-1``, ``L`` is PWR_LIMIT of cycle ``s-1``. Then, with ``D`` SETPOINT_STEP in
cycle ``s``:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - ``s``
     - ``SP1 = min(L, SP + D)`` when ``SP < L``, ``max(L, SP - D)`` when ``SP > L``, else ``SP``.
   * - ``s+1``
     - ``E = SP1 - M``, a signed number from -65535 to 65535.
   * - ``s+2``, ``s+3``
     - Multiplies ``KP * |E|`` and ``KI * |E|`` issued, with PI_GAIN of the issue cycle. No issue
       takes place in a cycle in which the step is dropped.
   * - ``s+4``
     - ``P = sign(E) * KP * |E|``.
   * - ``s+5``
     - ``K = sign(E) * KI * |E|``, replaced by 0 when ``N`` is 0, or when ``F`` is 1 and
       ``K > 0``.
       ``I = A(s+5) - P' + K``.
   * - ``s+6``
     - ``U = clip(I + P, BUDGET_MIN << 12, BUDGET_MAX << 12)``, ``P' = P`` and ``SP = SP1``. A
       step that started while the setpoint tracked a rejoin writes the limit of ``s+6`` as ``SP``.
   * - ``s+8``
     - ``loop_if.update`` is 1. ``R = U`` from ``s+7``, so a step that lowers the budget shows in
       ``loop_if.budget`` in this cycle.

For a step whose source is ``SRC_NONE`` nothing is multiplied and only ``SP`` is written
in ``s+6``. Every intermediate fits without saturation: ``|P|`` and ``|K|`` are below 2^32, and
``I + P`` below 2^34. BUDGET_MIN and BUDGET_MAX are the values in cycle ``s+6``.

The estimator offset ``O`` (17 bits, signed) is ``MP - est_mw`` of the start cycle of the last step
whose ``M`` is ``MP``, written in that start cycle even when a switch then drops the step. Both measure the same period, so ``O`` is the error of the estimate on that
period's traffic. A step on the estimate, a switch step included, adds it back, so a fallback and a
return within a period or two do not move the budget by the error of the energy weights. During a
fallback of any length the estimator still sets how ``M`` moves. ``O`` resets to 0 and is 0 in every
cycle after one with ``MODE2`` at 0, so after entry the estimate is taken as it is until the first
step on a period mean.

In real numbers, with ``a`` the applied budget and ``e`` the error in mW, the step is a positional
PI whose integrator is rebased on the applied budget (back-calculation with unit tracking gain):

.. math::

   I_n = a_n - p_{n-1} + k_I e_n,\qquad
   p_n = k_P e_n,\qquad
   u_n = \mathrm{clip}(I_n + p_n,\ \mathrm{BUDGET\_MIN},\ \mathrm{BUDGET\_MAX}),\qquad
   k_I = \frac{K_I}{4096},\ k_P = \frac{K_P}{4096}

When the previous output was applied in full (``a_n = u_{n-1}``, not limited by the clip or the
ramp), this is ``I_n = I_{n-1} + k_I e_n``, the plain integrator. Otherwise the integrator is
corrected by ``a_n - u_{n-1}``, so neither the ramp nor the saturation winds it up.

Freeze
^^^^^^

The integrator must not rise while more budget would pass nothing more. ``F`` says so for the
period that the step's count comes from: in no throttle leave-out of that period was the credit the
only throttle that failed (``WC = 0``). Either the traffic stayed below the budget, or every
candidate the credit held back was also refused by another throttle (a tighter limit, the
emergency permits or the thermal steps). A frozen step keeps a falling integral term and drops a
rising one.

A single leave-out of the credit alone in the period lets the integrator rise. Another throttle
that holds part of the traffic, such as a static rank budget or an activate budget far below its
demand, therefore does not freeze the loop while the credit still holds the rest, however many
leave-outs it makes. A lull that fills the credit does not freeze the step either, as long as the
credit alone withheld something elsewhere in the period.

A step takes ``WC`` as it is in its start cycle ``s``, that is the count of the last period that
ended before ``s``. A step that a source switch starts therefore uses the count of the last
completed period, like the one that ``est_valid`` starts, and the count is not cleared by the
switch. A step that starts in a ``period_end`` cycle uses the period before it.

Repeated period
^^^^^^^^^^^^^^^

Each period adds its integral term once. A source switch starts a step on ``est_mw``, which the
step at the last ``est_valid`` has already measured, and a fallback and its return within one
period start two such steps. With an integral term on each of them a large error, such as the one
after a step in the limit, moved the budget two or three times over and the next period fell well
below the limit. A repeated step therefore adds no integral term. It still replaces ``P'`` with the
proportional term of its own measurement, so the new source is used at once.

The unit keeps a flag ``G``, set while an ``est_valid`` pulse has not yet been taken by a step on a
source. With ``H(s)`` 1 when ``est_valid(s)`` or ``G(s)`` is 1, or when a step is in progress in
``s`` and its ``N`` is 1:

- while ``MODE2`` is 0, ``G(t+1) = 1``;
- when a step starts in ``s``, ``N = H(s)``, and ``G(s+1) = H(s)`` if ``pwr_src`` is ``SRC_NONE``
  in ``s``, otherwise 0;
- in every other cycle ``G(t+1) = G(t) or est_valid(t)``.

``G`` resets to 1. A step that a switch drops has added nothing, so it hands its period on to the
switch step. A step on ``SRC_NONE`` multiplies nothing and leaves the period to the next step on a
source.

Entry, safe level and reset
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Cycle ``t`` is an entry cycle when ``MODE2`` is 1 in ``t`` and 0 in ``t-1``. The unit keeps
``MODE2`` of the previous cycle in a flop that resets to 0, so a ``MODE2`` of 1 in cycle 1 is an
entry too. In an entry cycle, with

.. math::

   B_E(t) = \mathrm{clip}(\mathit{est\_cmd\_mw}(t),\ \mathrm{BUDGET\_MIN},\ \mathrm{BUDGET\_MAX})

the budget takes ``A(t+1) = min(A(t), B_E(t) << 12)`` (see `Applied budget`_), so the loop starts
from the command power of the last completed period, or from where the ramp of an earlier exit has
got to if that is lower. ``SP`` takes PWR_LIMIT of the entry cycle, so a commit that turns the cap
on and changes PWR_LIMIT starts the setpoint at the new limit. A step that starts in the entry cycle
moves it from there towards ``L``, which is still the limit of the cycle before. With pooling never
enabled and the pool out of rejoin, as in `Step`_, that step ends at most SETPOINT_STEP from the new
limit and the next step reaches it. The credit starts at zero, because it is held at zero while it
is not in force. If it is still in force from an earlier exit it keeps its level.

While ``MODE2`` is 0, or ``pwr_src`` is ``SRC_NONE``, and in an entry cycle, the controller tracks:
``U(t+1) = A(t+1)`` and ``P'(t+1) = 0``. While ``MODE2`` is 0, and in an entry cycle, ``SP`` also
takes PWR_LIMIT in every cycle, and while ``MODE2`` is 0 no step runs (a step in progress is
dropped). So at entry, and on leaving the safe level,
the output equals the applied budget and the integrator starts from it (``I = A``, ``P' = 0``).
Entry therefore gives no bump, and from the safe level the loop starts at SAFE_BUDGET.

``loop_if.safe`` in cycle ``t+1`` is ``MODE2`` and ``pwr_src == SRC_NONE`` of cycle ``t``. The safe
level itself enters ``R`` in cycle ``t``, so with a lower SAFE_BUDGET ``loop_if.budget`` shows it in
cycle ``t+1`` too.

After reset ``A``, ``U`` and ``AC`` are 0xFFFF000, the refill is 3,276,750, ``in_force`` is 0,
``P'`` is 0, ``SP`` is 20000 (the reset PWR_LIMIT), ``CH`` and ``WC`` are 0 and no step is
pending or in progress.

Source switch
^^^^^^^^^^^^^

A switch in cycle ``s`` starts a step in ``s`` on the new source with ``M`` the estimate and its
offset ``O``, for a switch
to ``SRC_TELEM`` as well as for a fallback, and ``loop_if.update`` follows in ``s+8``. The step
adds an integral term only when no step on a source has taken the period yet (see `Repeated
period`_). The mean
restarts with the switch, so after a switch to ``SRC_TELEM`` the step at the next ``est_valid``
also takes the estimate, and the first step on a period mean comes at the ``est_valid`` after that.
When the switch step lowers the budget, ``loop_if.budget`` changes in ``s+8``, the conversion is
issued in ``s+8`` (the controller does not issue then) and ``ecredit_if.refill`` changes in
``s+11``. With the telemetry drop of PT_TIMING.STALE + 2 cycles after the last strobe, the
estimator is in control of the refill within STALE + 13 cycles.

The mean passes and the gain passes never meet on the multiplier. A gain pass in ``m+1`` or ``m+2``
needs a step start in ``m-2`` to ``m``. With period ends at least 64 cycles apart only a source
switch in that period can start a step there, directly or by holding an ``est_valid`` pending, and
the switch makes the period ending in ``m`` not whole, so no mean pass is issued. The bound checker
asserts it.

Gain rule
^^^^^^^^^

While the credit binds, command power over a period equals the budget, and the rest of the DRAM
power (background, refresh within the budget, power-down) does not depend on it. The plant gain is
therefore 1 mW of measured power per mW of budget, whatever the traffic mix. ``U`` is counted in
units of 2^-12 mW, so an error of ``e`` mW moves the integral by ``KI * e`` of those units, and the
loop gains per period are

.. math::

   k_I = \frac{K_I}{4096},\qquad k_P = \frac{K_P}{4096}

A step measures the period that ended 11 cycles earlier, and its budget reaches
``ecredit_if.refill`` 22 cycles after that period end. The credit can then pass up to its cap of
stored energy beyond the new budget, at most 256 cycles of the refill or DEPTH, which is small
against the energy of a period. With ``N``
the estimation period, a share ``a = 1 - 22 / N`` of the next period runs at the new budget, and the
error of the period means follows

.. math::

   e_{n+1} = e_n - a\,(k_I e_n + k_P (e_n - e_{n-1}))
             - (1 - a)\,(k_I e_{n-1} + k_P (e_{n-1} - e_{n-2}))

With ``a`` near 1 and ``k_P = 0`` the error falls by ``1 - k_I`` per period, without overshoot up to
``k_I = 1``. The proportional term only adds a root near ``-k_P``, so it rings and does not speed
anything up. Noise in the period mean reaches the power scaled by about ``sqrt(k_I / (2 - k_I))``.

The loop cannot correct a disturbance that changes from one period to the next. It answers the
shortfall of a period in the next one, where the shortfall may be gone, so an uncorrelated
disturbance ``d_n`` of the period means leaves an error of
``d_n - k_I \sum_{j \ge 1} (1 - k_I)^{j-1} d_{n-j}``, whose spread is ``sqrt(2 / (2 - k_I))``
times that of ``d``. The largest such disturbance was the refill that the credit dropped at its cap
while the traffic stayed below the budget for part of a period. The cap of 256 cycles of the
refill keeps that energy in the credit and spends it later in the period (see `Credit`_), so the
period's command energy stays at the budget. What the credit holds at a period end moves to the
next period, at most 256 / ``N`` of the budget.

We set the gains as follows, for every traffic mix:

- ``N`` is at least five times the loop delay (about 110 cycles) and a whole number of windows;
- ``KI = 0x0800``, so ``k_I = 0.5``;
- ``KP = KI / 8 = 0x0100``, so ``k_P = 0.0625`` and the ring stays below 2 % of the error;
- after the setpoint ramp (``ceil(|ΔL| / SETPOINT_STEP)`` steps) an error ``e_0`` falls below 3 %
  of the limit ``L`` within ``log(0.03 L / e_0) / log(1 - k_I)`` periods.

These are the reset values of PI_GAIN. While the credit does not bind the plant gain is 0, and the
freeze keeps the integrator from rising meanwhile.

Checking against a model
~~~~~~~~~~~~~~~~~~~~~~~~

Every value of the unit is an integer, and a model written from the rules above in integer
arithmetic matches ``loop_if.budget``, ``ecredit_if.refill``, ``in_force``, ``loop_if.safe``,
``loop_if.update`` and ``limit_if`` exactly in every cycle. It is fed the same ``bucket_end``, ``period_end``, MODE,
sources, estimates, withhold count and register values, and it places the refill conversions in
the cycles in which the controller leaves the multiplier free.

A model in double precision that works in milliwatts (``A / 4096``) also computes every value
without rounding, since every product is below 2^32 units of 2^-12 mW. We state the model check
tolerance as 1 LSB of ``loop_if.budget`` at every ``loop_if.update``:
``model_A - 1 < loop_if.budget <= model_A``, which a model without rounding meets with
``loop_if.budget = floor(model_A)``. The refill is checked exactly against
``floor(A_c * 25 / 2^11)``, with ``A_c`` the budget of the last conversion.

The period mean model is integer and cycle exact from the rules for ``S``, ``T``, ``Q``, ``MP``,
``W`` and ``V``, and it gives the ``M`` that the controller model takes. The combiner model is
integer and cycle exact from the equations for ``T`` and ``L``.

Bound checker
~~~~~~~~~~~~~

tq_cap_loop_chk asserts, with ``t`` any cycle after the first after reset unless said otherwise:

- every limit is at least 1 and at most its ceiling of cycle ``t-1``;
- a limit that rises from ``t-1`` to ``t`` does so in a ``bucket_end`` cycle ``t-1``, by at most
  its step of cycle ``t-1``;
- while the emergency level was 1 in ``t-1`` no limit is above its emergency value of ``t-1``;
- at an update with no commit or source switch in the 8 cycles before it, while ``MODE2`` is 1 and
  ``pwr_src`` is usable, the output ``U`` is within BUDGET_MIN to BUDGET_MAX;
- in every cycle ``A`` is at most 0xFFFF000 and ``loop_if.budget`` is ``A >> 12``;
- after an entry cycle ``t-1``, ``A(t) = min(A(t-1), B_E(t-1) << 12)``;
- ``A`` rises from ``t-1`` to ``t`` only after a ``bucket_end`` cycle ``t-1`` that is not an entry
  cycle, by at most BUDGET_STEP of ``t-1`` and to at most ``R(t-1)``, and it falls only after an
  entry cycle or to ``R(t-1)``;
- a refill conversion is issued in exactly the cycles in which ``A`` differs from ``AC`` and the
  controller issues nothing, with ``AC`` kept by the checker on its own;
- the refill is 3,276,750 in the first cycle after reset, and from the fourth cycle on it is the
  conversion of ``A(t-3)`` when a conversion was issued in ``t-3``, and ``refill(t-1)`` otherwise.
  Every refill product fits the refill after the shift (its bits 33 and up are 0);
- ``in_force`` is 0 in the first cycle after reset and then follows its equation, with ``PEAK`` of
  cycle ``t-1``;
- the multiplier answers every issue two cycles later with the same tag and the exact product, and
  no two of the gain passes, the mean passes and the refill conversion issue in the same cycle;
- a new ``MP`` of a period that ran exactly EST_PERIOD cycles with no commit in it lies between the
  smallest ``pwr_raw`` of the period less 16 and the largest.

Telemetry
---------

tq_telem checks every power and temperature sample from the board, picks the power source that the
cap loop uses, and smooths both kinds of sample with fixed low-pass FIR filters. Power is one
stream. Temperature is two streams, one per DIMM, which are checked separately and share one filter
graph.

The unit registers its inputs in the cycle after the strobe and checks the sample in that cycle.
Below, a sample strobed at the ports in cycle ``t`` is checked in cycle ``t+1``, and every result of
the check (reject pulses, ``temp_raw``, ``temp_lost``, ``pwr_src``, ``src_switch`` and ``fallback``)
is seen on ``telem_if`` in cycle ``t+2``. The check uses the active register fields as they are in
cycle ``t+1``.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 12 54

   * - Signal
     - Dir
     - Width
     - Use
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Controller clock and synchronous active-low reset.
   * - ``cfg_if.cfg``
     - in
     - record
     - The PT_* and TT_* fields (status mask, range, slew, stale, stuck, bad run, good run).
   * - ``energy_if.est_valid``
     - in
     - 1
     - The estimator completed a period. Only its first pulse after reset matters here.
   * - ``pwr_valid``, ``pwr_sample``, ``pwr_status``
     - in
     - 1, 16, 16
     - Power sample strobe, value in mW (unsigned) and status word.
   * - ``temp_valid``, ``temp_dimm``, ``temp_sample``, ``temp_status``
     - in
     - 1, 1, 16, 16
     - Temperature sample strobe, DIMM, value in 1/16 C (two's complement) and status word.
   * - ``telem_if.pwr_valid``, ``telem_if.pwr_mw``
     - out
     - 1, 16
     - New smoothed power. ``pwr_mw`` holds its value between pulses.
   * - ``telem_if.temp_valid``, ``telem_if.temp``
     - out
     - 2, 2x16
     - New smoothed temperature of a DIMM. ``temp`` holds between pulses.
   * - ``telem_if.temp_raw``
     - out
     - 2x16
     - Last used temperature sample of the DIMM, after the slew clamp.
   * - ``telem_if.temp_lost``
     - out
     - 2
     - The DIMM's temperature source is lost.
   * - ``telem_if.pwr_src``
     - out
     - 2
     - ``SRC_TELEM``, ``SRC_EST`` or ``SRC_NONE``. STATUS.PWR_SRC.
   * - ``telem_if.src_switch``
     - out
     - 1
     - ``pwr_src`` differs from its value in the previous cycle.
   * - ``telem_if.fallback``
     - out
     - 1
     - ``pwr_src`` left ``SRC_TELEM`` this cycle.
   * - ``telem_if.pt_reject``, ``telem_if.tt_reject``
     - out
     - 5, 5
     - Rejection and clamp pulses, indexed by ``reject_e``.

Validation
~~~~~~~~~~

Each stream (power, DIMM 0, DIMM 1) has its own checker state. A temperature sample goes to the
stream of ``temp_dimm``, and the two DIMM streams share only the TT_* fields. Temperatures and the
TT_RANGE limits compare as signed numbers, power as unsigned. TT_SLEW and PT_SLEW are unsigned.

Sample checks
^^^^^^^^^^^^^

The checks below are taken in order, and the first one that fails decides the fate of the sample and
gives its single reject pulse.

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Reason
     - Condition
     - Fate
   * - ``STATUS``
     - ``status & MASK`` is not zero.
     - Rejected.
   * - ``RANGE``
     - The value is below MIN or above MAX.
     - Rejected.
   * - ``STUCK``
     - The stuck run, counting this sample, is STUCK or longer.
     - Rejected.
   * - ``SLEW``
     - The reference is valid and the value differs from it by more than SLEW.
     - Clamped to reference plus or minus SLEW, and used.
   * - none
     - All checks passed.
     - Used as it is.

A sample that is used, clamped or not, becomes the new reference and the new ``temp_raw`` of its
DIMM, and is the next input of the filter. Because the clamped value lies between the old reference
and the sample, it stays within MIN and MAX. A rejected sample changes neither the reference nor the
filter.

Stuck samples
^^^^^^^^^^^^^

The stuck run counts samples that passed the status and range checks. Such a sample extends the run
by one when it equals the previous such sample, and starts a new run of length 1 otherwise. Samples
rejected for status or range neither extend nor break the run. The run saturates at 255 and is
cleared only by reset, never by a stale timeout.

With STUCK = N, samples 1 to N-1 of an identical run are checked further, and sample N and every
later sample of the run are rejected as ``STUCK`` until the value changes. STUCK = 1 therefore
rejects every sample that passes the status and range checks.

Bad and good runs
^^^^^^^^^^^^^^^^^

Each stream counts rejected samples in a row (bad count) and used samples in a row (good count),
both saturating at 255. A used sample clears the bad count and a rejected sample clears the good
count.

- A rejection that brings the bad count to BAD_RUN or more starts a bad run. The stream becomes
  unhealthy and its reference becomes invalid.
- A used sample that brings the good count to GOOD_RUN or more makes the stream healthy.
- Clamped samples count as used. The stale pulse is not a sample and changes neither count, except
  that a stale timeout clears the good count.

Stale timeout
^^^^^^^^^^^^^

A stream is armed by its first sample after reset, good or bad. From then on a quiet counter counts
the cycles without a sample of the stream and restarts at every sample. When the stream has been
sampled in cycle ``s`` and not again in cycles ``s+1`` to ``s+STALE``, the stream expires. ``STALE``
pulses once in cycle ``s+STALE+2``, the stream becomes unhealthy, its reference becomes invalid and
its good count is cleared. It does not pulse again until it has had a new sample and then a new
quiet period. The compare is "STALE or more", so a commit that lowers STALE below the count expires
the stream at once. A stream that has had no sample since reset never expires.

A temperature sample resets only the quiet counter of its own DIMM. Because both DIMMs report on one
``tt_reject``, two expiries in the same cycle (possible only after a commit lowers TT_TIMING.STALE)
give one ``STALE`` pulse. Any other coincidence involves different reasons, for example a ``RANGE``
rejection of one DIMM and the expiry of the other, and both bits are asserted in that cycle.

Reference
^^^^^^^^^

The reference is the last used value. It is invalid after reset, after a stale expiry and from the
start of a bad run. While it is invalid the slew check is skipped, so the first sample that passes
the status, range and stuck checks is used as it is and seeds the reference again. A source that
comes back at a new level is therefore followed at once and is not clamped for ever.

Temperature loss
^^^^^^^^^^^^^^^^

``temp_lost[d]`` is 1 while the stream of DIMM ``d`` is unhealthy. Both bits reset to 1 (never
seen). A DIMM is lost after a stale expiry or at the start of a bad run, and recovers after GOOD_RUN
used samples in a row. The thermal and refresh units apply SAFE_STEP and the halved refresh interval
while it is set.

Power source
~~~~~~~~~~~~

The power stream uses the same health rule as a DIMM. The estimate becomes usable at the first
``energy_if.est_valid`` pulse after reset and stays usable until the next reset. In every cycle:

- ``pwr_src`` is ``SRC_TELEM`` when the power stream is healthy,
- otherwise ``SRC_EST`` when the estimate is usable,
- otherwise ``SRC_NONE``.

``src_switch`` is asserted in every cycle in which ``pwr_src`` differs from the previous cycle, and
``fallback`` in every cycle in which ``pwr_src`` changes from ``SRC_TELEM`` to anything else, so
``fallback`` always comes with ``src_switch``. An ``est_valid`` pulse in cycle ``t`` is seen by the
source selection in cycle ``t+2``, like a sample.

After reset ``pwr_src`` is ``SRC_NONE``. It leaves ``SRC_NONE`` two cycles after the first
``est_valid`` pulse (to ``SRC_EST``) or two cycles after the strobe of the GOOD_RUN-th used power
sample in a row (to ``SRC_TELEM``), whichever comes first. These first switches pulse ``src_switch``
and not ``fallback``. Telemetry that goes silent is dropped within PT_TIMING.STALE + 2 cycles of its
last strobe.

Smoothing filters
~~~~~~~~~~~~~~~~~

Each used sample goes into a 12-tap symmetric FIR low-pass filter in transposed form. The
coefficients are integers with 10 fraction bits and sum to 1024, so the DC gain is exactly 1. All of
them are positive, so every output lies between the smallest and the largest of the last 12 inputs
and needs no saturation.

.. list-table::
   :header-rows: 1

   * - Tap
     - 0, 11
     - 1, 10
     - 2, 9
     - 3, 8
     - 4, 7
     - 5, 6
   * - Coefficient
     - 6
     - 17
     - 49
     - 100
     - 152
     - 188

These are a Hamming-windowed sinc with cutoff 0.06 of the sample rate, quantized and nudged so that
no coefficient needs more than three nonzero signed digits. The gain is -3 dB at about 0.064 of the
sample rate and stays below -35 dB from 0.2 and below -41 dB from 0.22. The sample rate is that of
the used samples of the stream, not of the clock.

The filter output is ``y[n] = round(sum(h[k] * x[n-k]) / 1024)``, where ``x[n]`` is the ``n``-th
used sample of the stream and ``round`` is round to nearest, ties to even.

A used sample that finds the reference of its stream invalid restarts the filter. That is the first
used sample after reset, after a stale expiry and after the start of a bad run, so a DIMM that
returns from the lost state and the power stream after a fallback both restart with their first
used sample. The restart sample ``x[r]`` stands for every earlier input of the run, ``x[n] = x[r]``
for ``n < r``, so its own output is ``x[r]`` exactly and no output mixes samples from before the
restart. Each stream restarts alone, and a restart of one DIMM leaves the other DIMM's delay line
as it was.

In the transposed form the restart loads delay ``k`` (k = 0 to 10) with ``x[r]`` times the sum of
taps ``k+1`` to 11, which is the state after a constant input. These partial sums come from the
products of the graph with at most three adders and a multiplexer in front of the delay registers.
``make test_fir`` compares every output with the exactly rounded sum, which is itself checked
against SciPy ``lfilter`` run from the initial state ``lfilter_zi`` times the restart sample. It
found no difference over 20,000 samples per stream and 2 seeds, with about 150 restarts and 164 to
207 ties per stream.

Shift-and-add graph
^^^^^^^^^^^^^^^^^^^

Each filter multiplies its input by the six distinct coefficients in one pipelined adder graph, as
in "Reduced Complexity Single and Multiple Constant Multiplication in Floating Point Precision",
section 3.1 (pipelined adder graphs and minimal adder depth). A constant with ``k`` nonzero digits
in canonical signed digit form is computed at adder depth ``ceil(log2(k))``, and a register follows
each depth.

.. list-table::
   :header-rows: 1

   * - Node
     - Signed digits
     - Depth
     - Computed as
   * - 3x
     - 2
     - 1
     - x + 2x
   * - 17x
     - 2
     - 1
     - x + 16x
   * - 6x
     - 2
     - 1
     - 2 (3x), a shift of the depth 1 node
   * - 49x
     - 3
     - 2
     - 16 (3x) + x
   * - 100x
     - 3
     - 2
     - 32 (3x) + 4x
   * - 152x
     - 3
     - 2
     - 8 (3x) + 128x
   * - 188x
     - 3
     - 2
     - 64 (3x) - 4x

The graph uses six adders for six constants. 6x and 17x are carried through a register to depth 2 so
that every product leaves the graph in the same cycle. Power has its own graph. The two DIMMs share
one graph, which takes a new sample of either DIMM in every cycle and carries the DIMM with it, and
each DIMM has its own transposed delay line.

Data path widths
^^^^^^^^^^^^^^^^

The input is extended to 17 bits signed (zero-extended for power, sign-extended for temperature).
Products and partial sums are 28 bits signed. The rescale shifts right by 10 with round half to
even, and the 16-bit result is unsigned mW for power and two's complement 1/16 C for temperature.

Latency
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - ``t``
     - Strobe at the ports.
   * - ``t+1``
     - Inputs registered, sample checked.
   * - ``t+2``
     - Check results on ``telem_if``. Graph depth 1.
   * - ``t+3``
     - Graph depth 2.
   * - ``t+4``
     - Delay line and unrounded output updated.
   * - ``t+5``
     - Rounding.
   * - ``t+6``
     - ``pwr_valid`` or ``temp_valid[d]`` asserted with the new value.

A used sample strobed in cycle ``t`` therefore gives its smoothed output in cycle ``t+6``. Rejected
samples give no output.

Reset
~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Reset value
   * - ``pwr_src``
     - ``SRC_NONE``
   * - ``temp_lost``
     - 1 for both DIMMs
   * - ``pwr_mw``, ``temp``, ``temp_raw``
     - 0
   * - Strobes and pulses (``pwr_valid``, ``temp_valid``, reject, ``src_switch``, ``fallback``)
     - 0
   * - Every stream
     - Unhealthy, not armed, reference invalid, counts and stuck run cleared
   * - Estimate usable
     - No
   * - Filter delay lines
     - Not reset. The first used sample of each stream restarts its filter.

Strobes in the reset cycles are ignored, and samples in the unit's pipeline when reset begins are
lost.

Energy estimator
----------------

tq_energy_est estimates DIMM power from the commands on the issue bus and the power state of every
rank. It adds up energy over each estimation period and converts the total into milliwatts once per
period, together with its command part. The power loop uses the estimate when telemetry is lost, and
EST_POWER shows it. The loop takes the command part as the starting budget when the power cap is
entered.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Output (``tq_energy_if``)
     - Width
     - Meaning
   * - ``est_valid``
     - 1
     - One-cycle pulse when the estimate of a period is ready.
   * - ``est_mw``
     - 16
     - Estimated power of the last completed period in milliwatts, EST_POWER. It changes only in
       the cycle ``est_valid`` is 1.
   * - ``est_cmd_mw``
     - 16
     - Command part of the same estimate in milliwatts. It changes only two cycles after
       ``est_valid``.

Energy per cycle
~~~~~~~~~~~~~~~~

Cycles are numbered from 1, the first cycle with ``rst_n`` high. The energy of cycle ``n`` in
picojoules is the sum of a command part and a background part:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Term
     - Energy
   * - ACT on a lane
     - EW_CMD0.ACT, which covers the activate and its later precharge
   * - RD on a lane
     - EW_CMD0.RD
   * - WR on a lane (WRP included)
     - EW_CMD1.WR
   * - REF_AB on a lane
     - EW_REF.AB
   * - REF_SB on a lane
     - EW_REF.SB
   * - any other class on a lane
     - 0
   * - each rank of the build in active standby
     - EW_BG0.ACTIVE
   * - each rank in power-down
     - EW_BG0.PD
   * - each rank in self-refresh
     - EW_BG1.SR

Every valid lane of cycle ``n`` counts, four at most. The weights are the active values in cycle
``n``, so a commit applies from the cycle its values appear.

Every rank starts in active standby in cycle 1. A PDE that passes to the rank moves it to power-down,
an SRE to self-refresh and an EXIT back to active standby. The new state applies from the next cycle,
so the cycle in which the command passes is charged at the old state. When two lanes of a subchannel
carry such commands for the same rank, lane 1 wins.

The largest energy of one cycle is 12 x 65535 pJ, which fits in 20 bits.

Periods and conversion
~~~~~~~~~~~~~~~~~~~~~~

``cfg_if.period_end`` marks the last cycle of a period. A period runs from the cycle after the
previous ``period_end``, or from cycle 1, up to and including the next ``period_end`` cycle. Cycles
with ``rst_n`` low add nothing. For the period ending in cycle ``m``:

- ``E`` is the sum of the energies of its cycles, saturating at 2^40 − 1. The largest period,
  0xFFFFF cycles, stays below that. ``E_cmd`` is the sum of the command parts alone, saturating the
  same way.
- ``R`` is EST_RECIP in cycle ``m``, which is ``floor(2^32 / EST_PERIOD)``.
- The mean energy per cycle is ``A = floor(E * R / 2^32)`` picojoules.
- The power is ``P = floor(A * 20972 / 2^16)`` milliwatts. One cycle is 3.125 ns, so 1 pJ per cycle is
  0.32 mW, and 20972 is 0.32 x 2^16 rounded up. The factor reads 0.0023% high before the
  truncations.
- ``est_mw`` is ``P``, or 0xFFFF when ``P`` is larger.
- ``est_cmd_mw`` is computed from ``E_cmd`` with the same ``R`` and the same two steps, so it is
  never above ``est_mw`` of its period.

When a commit changes EST_PERIOD within a period, that period can be longer or shorter than the
period ``R`` belongs to, and its estimate is off in proportion for that one period.

The conversion runs six passes through one two-stage tq_mult of 40 by 16 bits. Two multiply ``E``
by the low and the high half of ``R``, and ``A`` is formed from them as
``(high + (low >> 16)) >> 16``, which equals the formula above exactly. A third multiplies ``A`` by
20972. ``E_cmd`` takes the same three passes. ``est_valid`` is 1 in cycle ``m + 11`` and only then,
and ``est_mw`` takes the new value in the same cycle. ``est_cmd_mw`` takes its new value in cycle
``m + 13``.

The timebase ends periods at least 64 cycles apart. The unit needs period ends at least 7 cycles
apart, because closer ones would overwrite the held EST_RECIP before the last pass that reads it or
need the multiplier twice in one cycle. The bound checker flags them.

Pipeline
~~~~~~~~

The sum of four command terms and one background term per rank of the build does not fit one 320 MHz cycle together
with a 40-bit add, so we register it in steps:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - End of cycle
     - Registered
   * - ``n``
     - The weight of each lane, and the background weights of the ranks summed in pairs.
   * - ``n+1``
     - The command sum and the background sum.
   * - ``n+2``
     - The energy of cycle ``n`` and its command part, with the ``period_end`` flag of cycle ``n``.
   * - ``n+3``
     - The two accumulators. When the flag is set, the period totals are held and the accumulators
       restart from 0.
   * - ``n+4`` to ``n+12``
     - Only when cycle ``n`` ends a period. The passes on ``E`` with the low and high halves of
       ``R`` start in cycles ``n+4`` and ``n+5``, those on ``E_cmd`` in ``n+6`` and ``n+7``. ``A``
       is registered at the end of cycle ``n+7`` and its pass starts in ``n+8``, and the mean
       command energy is registered at the end of ``n+9`` and its pass starts in ``n+10``. The
       saturated results are registered at the end of cycles ``n+10`` and ``n+12``.

Reset
~~~~~

While ``rst_n`` is low ``est_valid``, ``est_mw`` and ``est_cmd_mw`` are 0. The flops reset to every
rank in active standby, an empty pipeline, accumulators of 0 and both estimates 0, so EST_POWER
reads 0 until the first period completes. A reset drops the period in progress and any estimate still in the pipeline.

Thermal unit
------------

tq_thermal qualifies the board emergency input, keeps a thermal step for each DIMM and raises the
power-down hints. Its outputs come from flops and are 0 in any cycle with ``rst_n`` low.

As elsewhere in this document, cycle 1 is the first cycle with ``rst_n`` high. A value "in cycle
n+1" is the flop loaded at the rising edge that ends cycle n.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Output (``tq_therm_if``)
     - Width
     - Meaning
   * - ``emergency``
     - 1
     - Qualified emergency level. It selects the emergency permits in the gate and is STATUS.EMERGENCY.
   * - ``emergency_rise``
     - 1
     - One-cycle pulse in the first cycle that ``emergency`` is 1.
   * - ``step``
     - 2x3
     - Thermal step of each DIMM, 0 to 4. It is STATUS.STEP0 and STATUS.STEP1.
   * - ``step_change``
     - 2
     - One-cycle pulse in the first cycle that ``step`` of the DIMM shows a new value.
   * - ``pd_req``
     - 2x4
     - Power-down request per subchannel and rank, the ``hint_powerdown_o`` port.

Emergency qualification
~~~~~~~~~~~~~~~~~~~~~~~

The pin goes through the two-flop synchronizer and then a glitch filter of F = EMER_CFG.FILTER + 1
cycles (1 to 4). We write ``p(n)`` for the pin level sampled at the edge that ends cycle ``n``,
``y(n)`` for the synchronized level and ``Q(n)`` for the qualified level, which is ``emergency``.

- ``y(n) = p(n-2)``, and ``y`` is 0 in cycles 1 and 2 and in every cycle before reset ended.
- ``Q(n+1)`` is 1 when ``y(n-F+1)`` to ``y(n)`` are all 1, 0 when they are all 0, and ``Q(n)``
  otherwise. ``Q(1)`` is 0.
- ``emergency_rise(n+1) = Q(n+1) and not Q(n)``.
- F is taken from the active EMER_CFG in cycle ``n``, so a commit that changes it acts at once.

The qualified flop drives the gate's emergency select with no further register, so the gate applies
the emergency permits to its decision in the first cycle with ``Q`` high. When the edge that ends
cycle ``n`` is the first to sample the pin high, and the pin stays high, ``Q`` is 1 from cycle
``n+F+2`` and that cycle's decision is the first to withhold. The pin can rise just after the edge
that starts cycle ``n`` and the synchronizer can lose one more edge to metastability, so the gate
acts at most F + 4 cycles (8 at F = 4) after the pin rises. Release takes the same number of cycles.

A pulse sampled high at fewer than F consecutive edges is never qualified. In time, a pulse shorter
than F − 1 cycles never qualifies and one of F + 1 cycles or longer always does. A pin held high
through reset gives ``Q`` high from cycle F + 3.

Thermal steps
~~~~~~~~~~~~~

Each DIMM ``d`` has a step ``k`` from 0 to 4. It is evaluated from the smoothed temperature
``telem_if.temp[d]`` in every cycle with ``telem_if.temp_valid[d]`` high and ``telem_if.temp_lost[d]``
low. Temperatures and thresholds are signed 1/16 C. We write ``U[j]`` for THERM_UP(j-1), so
``U[1]`` to ``U[4]`` are the rising thresholds into steps 1 to 4, and H for THERM_CFG.HYST, which
is unsigned. For a sample ``T``:

- ``up`` is the highest ``j`` from 1 to 4 with ``T >= U[j]``, or 0 when there is none.
- ``down`` is the highest ``j`` from 1 to 4 with ``T >= U[j] - H``, or 0 when there is none.
  ``U[j] - H`` is computed in 18 bits, so it never wraps.
- The new step is ``max(up, min(k, down))``.

The step therefore rises at once to the highest threshold reached, several steps in one sample if
needed. Note that ``down`` is never below ``up``. With the rising thresholds that the sanitizer
ensures, the step falls only when ``T < U[k] - H`` for the current step ``k``, and then falls to
``down``, which can also be several steps at once.

While ``telem_if.temp_lost[d]`` is 1 the step is SAFE_STEP (above 4 is taken as 4), and samples are
ignored. On recovery the step stays at SAFE_STEP until the first ``temp_valid[d]`` with
``temp_lost[d]`` low. That sample is judged with the rule above from SAFE_STEP as the current step, so
it can rise further or fall several steps.

In cycle terms, with ``k(n)`` the step in cycle ``n``:

- ``k(n+1) = SAFE_STEP`` when ``temp_lost[d]`` is 1 in cycle ``n``,
- ``k(n+1) = max(up, min(k(n), down))`` from the sample of cycle ``n`` when ``temp_valid[d]`` is 1,
- ``k(n+1) = k(n)`` otherwise,
- ``step_change[d](n+1) = (k(n+1) != k(n))``.

The thresholds, H and SAFE_STEP are those of cycle ``n``. A commit that moves a threshold changes no
step until the next sample.

Power-down requests
~~~~~~~~~~~~~~~~~~~

Under a power or thermal cap (MODE bit 2 or 3) the unit asks the scheduler to put idle ranks into
power-down. Each rank keeps a sleep flag and a 16-bit idle count, both updated at the end of every
cycle ``n`` from that cycle's issue bus:

- The sleep flag is set by a PDE or SRE that passes to the rank and cleared by an EXIT. When two
  lanes of a subchannel carry such commands for the same rank, lane 1 wins.
- The idle count goes to 0 when ``issue_if.offered`` of the rank is 1, when neither cap bit is set,
  or when the sleep flag after this cycle is set. Otherwise it counts up by one and stops at 0xFFFF.
- ``pd_req(n+1)`` is 1 when the new idle count is at least PD_IDLE and not 0.

A rank that is offered nothing for PD_IDLE cycles in a row under a cap therefore gets ``pd_req`` in
the next cycle. The request falls in the cycle after the rank is offered a candidate, the cap bits
clear, or a PDE or SRE to the rank passes. A rank that leaves power-down or self-refresh starts its
count from 0. PD_IDLE and MODE are taken from cycle ``n``.

Reset
~~~~~

While ``rst_n`` is low every output but ``emergency`` is 0. The emergency level comes straight
from its qualifier flop, so in the first cycle of a reset it can still show the level from before,
and it reads 0 from the second. Every unit that reads it is in reset in that cycle. The flops reset to no emergency, every filter history
bit 0, every step 0, no sleep flag and every idle count 0. STATUS.STEP0 and STEP1 read 0 in cycle 1.
Telemetry reports every DIMM lost after reset, so both steps read SAFE_STEP from cycle 2 until the
first good sample, and ``step_change`` pulses in cycle 2 for a DIMM whose SAFE_STEP is not 0. An
enabled THERM_STEP interrupt therefore fires after every reset.

Concurrent events
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - Two activates to one rank in one offer
     - The later one in offer order gets ``TIMING``. A legal scheduler never offers this.
   * - Two candidates of one offer with overlapping scopes
     - The later one gets ``ORDER`` if the earlier was left out, and is judged normally otherwise. A
       legal scheduler never offers this.
   * - Activate in slot 7 of one offer and slot 1 of the next, same rank
     - They are two DRAM clocks apart, so the second gets ``TIMING`` (tRRD_S is at least 8). An
       activate takes two CA words, so one in slot 7 also fills slot 0 of the next offer, and the
       scheduler places nothing there while it is in flight.
   * - APB write to a shadow register in the cycle the commit copies the set
     - The write lands in the shadow. The active set receives the snapshot taken when the commit was
       requested, and the new value waits for the next commit.
   * - Commit requested while one is pending
     - Ignored. CTRL.COMMIT still reads 1 until the pending commit completes.
   * - Counter written in the cycle it increments
     - The counter holds the written value plus the increment. No event is lost.
   * - INT_STATUS bit written 1 in the cycle its cause fires
     - The bit stays set.
   * - Clamp flag written 1 in the commit cycle that sets it
     - The flag stays set.
   * - Emergency edge during a commit
     - The emergency acts at once, on its own permits, and the commit completes normally.
   * - Budget written to zero
     - Clamped to 1 and flagged at commit. Counts already in the window are kept.

Budget pooling
--------------

The twelve instances of one CPU can pool their power budgets over a one-way sideband ring. Software
gives each instance a base limit (PWR_LIMIT), and the sum of the bases is the socket's memory power
limit. An instance whose channel draws less than its limit lends the surplus to the ring, and a
capped channel borrows it, so the socket's memory power can follow the load while every loop still
holds its own limit. One token circulates and carries the free budget. Every change of budget is
a move between the token and the one instance that holds it, so this sum holds in every cycle:

.. math::

   \sum_i E_i \;+\; \sum_{\text{tokens in flight}} F \;\le\; \sum_i \mathrm{PWR\_LIMIT}_i

``E`` is an instance's effective limit and ``F`` the token's free budget. It holds with hop delays
of any length, lost flits and resets of any instance, as long as POOL_ROUND bounds the time a flit
takes to go round the ring once (four cycles through every instance and every hop stage included),
exactly one instance is the master, and the bases and pool registers do not change through a reset
(see `Pool reset`_).

The unit is ``tq_pool``, beside the power loop. Its effective limit is the limit of the loop, in
place of PWR_LIMIT. With pooling never enabled and no reset in the last POOL_LEASE + 2 x POOL_ROUND
cycles, the effective limit is PWR_LIMIT and the block behaves as it would without the unit.

Ring ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 12 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``pool_valid_i``
     - in
     - 1
     - A flit from the upstream instance is on ``pool_data_i`` in this cycle.
   * - ``pool_data_i``
     - in
     - 32
     - Flit from the upstream instance.
   * - ``pool_valid_o``
     - out
     - 1
     - A flit for the downstream instance is on ``pool_data_o``. Registered, 0 while ``rst_n`` is low.
   * - ``pool_data_o``
     - out
     - 32
     - Flit for the downstream instance. Registered.

The ring carries at most one flit per cycle per hop and has no backpressure. The integration may
put any number of register stages in a hop. An instance registers every flit at its input, so a
hop without stages runs from the output register of one instance to the input register of the
next. It decides on a flit in the cycle after it arrives and passes every flit it forwards or
changes four cycles after it arrives: a flit on ``pool_data_i`` in cycle ``t`` is decided on in
``t+1`` and leaves on ``pool_data_o`` in cycle ``t+4``. While ``rst_n`` is low the instance drops
every flit that arrives and drives none, and the flits inside it when reset begins, the one in its
input register included, are lost. A standalone channel ties ``pool_valid_i`` to 0.

Flit format
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 31:30
     - TYPE
     - ``01`` token. Every other value is a flit of another type, which every instance forwards
       unchanged and counts in POOL_UNKNOWN.
   * - 29:26
     - EPOCH
     - Epoch of the token, set by the master when it issues the token. Wraps.
   * - 25:13
     - FREE
     - Free budget ``F`` in milliwatts, 0 to 8191.
   * - 12:0
     - RECALL
     - Recall amount ``R`` in milliwatts, 0 to 8191. The part of ``F`` up to ``R`` is kept for the
       instances that recall their loans. Only ``max(0, F - R)`` can be borrowed.

Instance state
~~~~~~~~~~~~~~

Each instance keeps the budget it borrowed ``B`` (0 to 8191), the budget it lent ``Lt`` (0 to
65535), the part of ``Lt`` it has asked back ``C`` (its claim on the token's recall amount,
``C <= Lt``), the epoch of the last token it visited or issued, and an idle counter ``Q`` of cycles
since it last took a token. An instance never holds ``B > 0`` and ``Lt > 0`` together, because it
returns borrowed budget before it lends its own and borrows only with nothing lent. Its effective
limit is

.. math::

   E = \mathrm{PWR\_LIMIT} + B - Lt

a signed number, and ``E = min(POOL_FLOOR, PWR_LIMIT)`` while the instance rejoins after a reset.
The loop takes ``clip(E, 0, 65535)`` as its limit, one cycle after the state changes. ``E`` can be
negative only after PWR_LIMIT is written below what the instance has lent (see `Recall`_).

An instance is in one of these states:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Behaviour
   * - Rejoin
     - After every reset until it rejoins (see `Pool reset`_). ``E`` is the floor. It takes no part
       in pooling, and it drops tokens as that section gives.
   * - Disabled
     - POOL_CTRL.ENABLE is 0 and ``B = Lt = 0``. It forwards every flit unchanged and ``E`` is
       PWR_LIMIT.
   * - Drain
     - POOL_CTRL.ENABLE is 0 and ``B > 0`` or ``Lt > 0``. It keeps ``E`` and visits tokens only to
       hand back what it borrowed and take back what it lent, and becomes disabled when both are 0.
   * - Enabled
     - POOL_CTRL.ENABLE is 1. It visits every token it takes.

Measurement
~~~~~~~~~~~

The loop gives the pool its measurement of the last completed period. At the end of every
controller step whose source is not ``SRC_NONE`` (cycle ``s+6`` of `Step`_) the pool's ``M`` takes
that step's measurement and ``K`` takes ``WC(s) != 0``, the credit withheld something in the period.
``V`` is 1 from that cycle until ``MODE2`` is 0 or reset. ``M`` and ``K`` hold between steps. From
them the visit derives, with ``E`` as at the visit:

- the instance *wants* budget when ``V``, ``K`` and ``M + POOL_MARGIN >= E``;
- it has a *surplus* when ``V`` and ``M + 2 x POOL_MARGIN < E``, of ``S = E - 2 x POOL_MARGIN - M``;
- it is *short* when ``E < POOL_FLOOR``.

Between a want and a surplus lies a dead band one margin wide. A surplus lends or returns down to
the top of the band, so the next measurement, which moves by less than a margin from one period to
the next under steady traffic, finds the instance in the band and it makes no move. Without the
band a borrower that returned down to ``M + POOL_MARGIN`` wanted the same budget back at its next
visit.

Visit
~~~~~

A token that arrives in cycle ``t`` is decided on in ``t+1``, and one that is taken is visited in
cycles ``t+2`` and ``t+3``. The visit reads the instance's state and the pool registers in cycle
``t+2``, writes the new state at the end of cycle ``t+3`` and sends the token on in ``t+4`` with
EPOCH unchanged. Each visit does at most one
of the moves below, chosen in this order from the state at its start. A case whose condition
holds makes no move when its amount is 0, and the visit ends there. ``D`` is POOL_STEP, ``G``
POOL_FLOOR, ``X`` POOL_MAX_BORROW and ``min`` takes the least of its arguments. ``H = 8191 - D``
is the level up to which an instance lends its own budget into the token, so that a token always
has room for a step handed back by a borrower, unless the hand-backs themselves filled it. With
POOL_STEP above 8190 ``H`` is 0 and only borrowed budget goes back into the token. With POOL_MARGIN
0 there is no dead band (see `Measurement`_).

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Case
     - Condition
     - Move
   * - Drain, borrowed
     - Drain, ``B > 0``
     - Hand back ``p = min(D, B, 8191 - F)``: ``B -= p``, ``F += p``.
   * - Drain, lent
     - Drain, ``Lt > 0``
     - Take back and recall with target ``T = Lt`` (below).
   * - Pay a recall
     - ``B > 0``, ``R > F``
     - Hand back ``p = min(D, B, R - F)``: ``B -= p``, ``F += p``.
   * - Return and lend
     - ``Lt = 0``, surplus
     - ``x = min(D, S, E - G, U - F)`` when positive, with ``U = min(8191, max(H, F + B))``:
       ``F += x``, ``B`` falls by ``min(x, B)`` and ``Lt`` rises by the rest. Counts as a lend.
       The whole of ``B`` can be returned up to 8191, and the instance's own budget only up to
       ``H``.
   * - Borrow
     - ``Lt = 0``, wants, ``R <= F``
     - ``y = min(D, F - R, X - B)`` when positive: ``B += y``, ``F -= y``. Counts as a borrow.
   * - Keep
     - ``Lt > 0``, not wanting, not short
     - The claim is dropped: ``R -= min(C, R)``, ``C = 0``. Then, with ``R`` as the drop left it,
       when ``F > max(H, R)`` the instance takes back ``w = min(D, Lt, F - max(H, R))``: ``Lt -= w``, ``F -= w``. Otherwise,
       with a surplus, it lends ``x = min(D, S, E - G, H - F)`` when positive: ``Lt += x``, ``F +=
       x``, which counts as a lend.
   * - Recall
     - ``Lt > 0``, wants or short
     - Take back and recall with target ``T = Lt`` when it wants, else ``T = min(Lt, G - E)``.

*Take back and recall* with target ``T``: first ``y = min(D, T, F)``, ``Lt -= y``, ``F -= y``, and
the claim shrinks by ``c = min(C, y)`` with ``C -= c`` and ``R -= min(c, R)``. Then the claim grows
toward what is still missing: ``z = min(T - y - C, 8191 - R)`` when positive, ``C += z``,
``R += z``. A visit with ``z > 0`` counts as a recall.

A visit of a token taken while enabled, in which POOL_CTRL.ENABLE is 0 in cycle ``t+2`` and
nothing is lent or borrowed, makes no move, and the token leaves unchanged.

The take-back of the Keep case empties a token that lenders filled while no instance borrowed. A
full token would otherwise hold back every hand-back of a draining or paying borrower, which then
kept its borrowed budget for as long as the lenders kept their surplus. Lenders only take back what
is above both ``H`` and ``R``, so they never take free budget kept for a recall.

Free budget paid toward a recall stays in ``F`` and is covered by ``R``, so only the recalling
instances can take it. An instance that recalls takes ``F`` whoever paid it in, and its claim falls
by what it took.

Tokens and the master
~~~~~~~~~~~~~~~~~~~~~

For a token that arrives in cycle ``t`` the instance decides in ``t+1``, from its state in ``t+1``:

- As the active master (POOL_CTRL.ENABLE and MASTER both 1) it drops the token unless it has
  issued a token since it last left reset or became the active master, and EPOCH equals its epoch.
- In rejoin, and not the active master, it drops the token or leaves rejoin as `Pool reset`_ gives.
- It drops a token that it decides on while it is visiting another (cycles ``d+1`` and ``d+2`` of
  a visit taken in cycle ``d``). Only a ring with two tokens can do this.
- Enabled or in drain, and not in rejoin, it takes the token and visits it.
- Disabled, it forwards the token unchanged. A disabled instance is never the active master.

A dropped token leaves the ring, and its free budget is lost, which only lowers the sum. Every
arriving token counts in POOL_TOKENS and every dropped one in POOL_DROPPED.

The idle counter ``Q`` (21 bits, saturating) is 0 in the cycle after the instance takes a token,
issues one, drops its first token in rejoin while it is not the active master, becomes the active
master, or has POOL_CTRL.ENABLE set by a commit while it holds no loan, and after reset. For a
commit in cycle ``c`` the new POOL_CTRL value is active from ``c+1``, and ``Q`` is 0 in ``c+2``. In
every other cycle it counts up. An instance in drain keeps ``Q`` when POOL_CTRL.ENABLE is set again, so
that its lease still runs from its last token, as its lender's restore does. An instance that
becomes the active master drops what it borrowed in the same cycle (``B = 0``, no lease expiry is
raised), because its lease starts again with ``Q``. When its lease runs out in that same cycle, the
expiry is raised with the ``B`` it drops. A visit in whose first cycle the instance becomes the
active master reads no loan, and a visit in whose first or second cycle it does ends with ``B = 0``.
What such a visit borrows leaves the ring, and what it hands back from the dropped loan goes into
the token. A token that comes back after exactly
POOL_ROUND cycles finds ``Q = POOL_ROUND - 1``, so a lease of POOL_ROUND does not end on a ring that
keeps its bound. With ``Lease`` POOL_LEASE and ``Round``
POOL_ROUND, an instance that is enabled or in drain and not in rejoin:

- in the first cycle with ``Q >= Lease`` since ``Q`` was last cleared, sets ``B = 0``, and raises
  a lease expiry (POOL_EXPIRIES, event code 7, INT_STATUS.POOL_LEASE) when ``B`` was not 0. An
  instance without a loan raises none, so neither the start of pooling nor a master change raises
  one;
- in the first cycle with ``Q >= Lease + Round`` since then, sets ``Lt = 0`` and ``C = 0``.

The borrower drops its loan first. A lender lets a round more pass, because a borrower downstream
may have seen the token up to a round later and holds the loan until its own lease ends.

The active master issues a new token in the first cycle with ``Q >= Lease + 2 x Round`` in which it
decides on no flit (none arrived in the cycle before). It takes its epoch plus one as the token's
EPOCH, with ``F = R = 0``, and visits it as if it had decided on it in that cycle, so it leaves the
master three cycles later. Each
issue counts in POOL_REGENS and raises event code 8 and INT_STATUS.POOL_REGEN. By the time a new
token can reach any instance, every loan of the old token has ended: every borrower last saw the
old token at most a round after the master did, dropped its loan ``Lease`` later, and every lender
restored its budget a round after that.

Pool reset
~~~~~~~~~~

An instance leaving reset does not know what it lent or borrowed, so it enters rejoin with
``B = Lt = C = 0``, epoch 0 and ``E = min(POOL_FLOOR, PWR_LIMIT)``, which no loan of its own
can have taken it below. It leaves rejoin, and ``E`` becomes PWR_LIMIT, at the first of:

- the second token that arrives after reset. It drops the first one, so that the master issues a
  new token only after every loan of the old one has ended, and the second one can only be that new
  token. An enabled instance then visits it with ``B = Lt = 0``, and a disabled one forwards it;
- ``Q >= Lease + 2 x Round``, with ``Q`` cleared at reset and at the drop. By then every loan of a
  token that has not come back has ended;
- for the active master, its first issue. The master drops every token until then, so the first
  issue comes ``Lease + 2 x Round`` cycles after reset. A token that was on the ring at the reset
  reaches the master within a round and is dropped there.

The first applies only to an instance that is not the active master.

A reset also returns PWR_LIMIT and the pool registers to their reset values, so the sum holds
through a reset of an instance only when its base and pool registers are the same after it (as in
the ring testbench, which resets ``tq_pool`` alone) and ``E`` was at least the floor before it. An
instance that is short after a base write below its loan forgets its recall at a reset, and the sum
can then be over by at most its shortfall ``G - E`` until the borrowers' leases end, which the drop
of the first token brings about. A base written while the instance rejoins has the same effect: the
sum can be over by at most ``G`` less the new PWR_LIMIT plus what the instance had lent before its
reset, and the excess ends the same way. At the top level POOL_FLOOR is 0 after reset. With pooling never
enabled, an instance is held at ``min(POOL_FLOOR, PWR_LIMIT)`` for ``Lease + 2 x Round`` cycles after
reset (rejoin ends with cycle 1,281 after reset at the reset values, and the limit shows the base
two cycles later). While it rejoins, and in the cycle it leaves rejoin, the
loop's setpoint follows the limit in every cycle, so leaving rejoin does not start a setpoint ramp.
A step that starts in one of those cycles takes ``SP1`` as that limit and writes ``SP`` as the limit
of its cycle ``s+6``, so it does not put the setpoint back to the floor after the rejoin.

Recall
~~~~~~

A lender that is bound, or short, or draining, asks for its budget back through the token's recall
amount, and borrowers pay toward it before anything else: a borrower that sees ``R > F`` hands back
up to a step per visit even while it is bound, and no instance borrows while ``R > F``. A write of
PWR_LIMIT below what is lent leaves ``E`` short, possibly negative, and the instance recalls
``G - E`` (at most ``Lt``) rather than clamp the write. The loop's limit is ``max(E, 0)`` until the
recall is paid.

Loop setpoint
~~~~~~~~~~~~~

``L`` of `Step`_ is the pool's limit. While the pool is in rejoin, enabled or in drain, a step with
``SP > L`` takes ``SP1 = L`` at once, so a lend, a lease expiry or a recall lowers the setpoint at
the next step. A step with ``SP < L`` ramps by SETPOINT_STEP as before, so borrowed budget is taken
up gradually. With the pool disabled, the setpoint moves as `Step`_ gives.

Disabling and enabling
~~~~~~~~~~~~~~~~~~~~~~

Disabling is a drain. The instance keeps ``E``, hands back its borrowed budget at its visits, asks
for its lent budget through the recall amount and takes it back only from the token. It reaches
PWR_LIMIT when both are 0, or through its lease when the token stops coming. Enabling a disabled
instance clears ``Q``, and enabling an instance in drain keeps it. An instance that becomes the
active master drops what it borrowed, clears ``Q`` and drops every token until it issues its own,
``Lease + 2 x Round`` cycles after ``Q`` was last cleared.

Statistics and events
~~~~~~~~~~~~~~~~~~~~~

The statistics unit counts POOL_TOKENS, POOL_LENDS, POOL_BORROWS, POOL_RECALLS, POOL_EXPIRIES,
POOL_REGENS, POOL_DROPPED and POOL_UNKNOWN (see `Statistics and event log`_). The pool registers
its events at its boundary, so each reaches the statistics one cycle after it happens: a visit's
lend, borrow or recall counts in cycle ``t+4`` (its state is written at the end of ``t+3``), a
token, a dropped token or an unknown flit in the cycle after its decision, two after it arrives,
and an expiry or an issue in the cycle after its own. The two events go to the event log (code 7, lease expiry, with the
dropped ``B`` as value; code 8, token issued, with the new EPOCH as value) and to INT_STATUS.POOL_LEASE
and POOL_REGEN two cycles after the statistics see them, three after the event.

Unit ports
~~~~~~~~~~

The ring testbench drives ``tq_pool`` on its own, so its ports are part of this contract.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset.
   * - ``cfg_if``
     - ``tq_cfg_if.unit``
     - Active registers: ``pwr_limit`` and the ``pool_*`` fields. Only these are read.
   * - ``pool_if``
     - ``tq_pool_if.pool``
     - ``meas_mw``, ``meas_valid`` and ``bound`` in (``M``, ``V``, ``K``); ``limit`` (16 bits,
       ``clip(E, 0, 65535)`` one cycle after the state) and ``in_use`` (rejoin, enabled or drain)
       out; ``events`` and ``state`` out to the statistics (``tq_pkg::pool_event_t`` and
       ``pool_state_t``).
   * - ``ring_valid_i``, ``ring_data_i``
     - in, 1 and 32
     - Flit in, registered.
   * - ``ring_valid_o``, ``ring_data_o``
     - out, 1 and 32
     - Flit out, registered.

``state`` and ``events`` leave the unit from registers. ``state`` gives ``B``, ``Lt``, ``C``,
``E``, the epoch and the rejoin and drain flags as they were in the previous cycle, so the readouts
of the statistics block show the state one cycle late. ``events`` carries one-cycle pulses one
cycle after their events: ``token``, ``dropped`` and ``unknown`` in the cycle after the decision,
``lend``, ``borrow`` and ``recall`` in cycle ``t+4`` of the visit, and ``expiry`` (with the dropped
``B``) and ``issue`` (with the new epoch) in the cycle after theirs. The registers keep every path
from the partition's inputs (the active registers and the ring) off its event and state outputs.

Registers
---------

Software writes shadow registers, then writes 1 to CTRL.COMMIT. The sanitizer takes a snapshot of
the whole shadow set in the cycle after the request, clamps every field that is zero, beyond what the
DRAM can physically issue, or inconsistent with another field, and computes EST_RECIP. The result is
copied into the active registers in one cycle, the first ``bucket_end`` cycle at or after the
request cycle (the access cycle of the write to CTRL) plus 52. In that cycle CTRL.COMMIT clears,
the clamp flags of every clamped field are set, CLAMP_COUNT rises by the number of clamped fields,
and INT_STATUS.COMMIT_DONE is set, together with INT_STATUS.CLAMP when a field was clamped. Active
copies are read-only at the shadow's offset plus 0x400. The shadow keeps what software wrote, never
the clamped value.

A commit completes within 64 + BUCKET_LEN cycles (sanitizing takes at most 64 cycles).

APB behaviour
~~~~~~~~~~~~~

- Accesses outside the statistics block complete with no wait state, and a read there returns the
  register's value in the setup cycle. Accesses to the statistics block (0x800 to 0xCFC) wait one
  or more cycles for the statistics unit, except an unprivileged write, which is refused at once.
- A write changes only the bytes whose PSTRB bit is set. A WC write clears the strobed bytes of the
  register, and a W1C or W1S write acts on the strobed bytes only.
- Writes need privileged access (PPROT[0] = 1). An unprivileged write changes nothing and gets
  PSLVERR. Reads are allowed at any PPROT.
- PSLVERR is also returned, with nothing changed, for an address that is unmapped or not
  word-aligned, and for a write to a read-only register. Reads of unmapped addresses return 0.
- Bits not defined below read 0 and ignore writes.

Register map
~~~~~~~~~~~~

Access types: RW read-write, RO read-only, W1S write 1 to set, W1C write 1 to clear, WC any write
clears. Temperatures are in 1/16 degree Celsius, power in milliwatts, energies in picojoules and
rates in tokens per cycle with 8 fraction bits (256 is one per cycle). W is the window,
16 x BUCKET_LEN cycles, and C is the physical activate ceiling of one rank per window,
``min(W, 4 * ceil(8 * W / TFAW))`` with the sanitized values. The software header ``sw/tq_regs.h``
is generated from this table by ``scripts/gen_regs_h.py``.

.. csv-table::
   :header: Offset,Register,Field,Bits,Access,Reset,Sanitizing rule and meaning
   :widths: 7, 16, 16, 6, 6, 9, 40

   0x000,ID,ID,31:0,RO,0x54510100,Block identifier and version
   0x004,CTRL,COMMIT,0,W1S,0,Request a commit. Reads 1 while the commit is pending
   0x008,STATUS,COMMIT_PENDING,0,RO,0,Commit requested and not yet copied
   0x008,STATUS,EMERGENCY,1,RO,0,Qualified emergency level
   0x008,STATUS,PWR_SRC,3:2,RO,2,Power source: 0 telemetry; 1 estimator; 2 none
   0x008,STATUS,TEMP_LOST,5:4,RO,3,Temperature source lost; one bit per DIMM
   0x008,STATUS,STEP0,10:8,RO,0,Thermal step of DIMM 0
   0x008,STATUS,STEP1,14:12,RO,0,Thermal step of DIMM 1
   0x008,STATUS,LOOP_SAFE,15,RO,0,Power loop at its safe level
   0x008,STATUS,CREDIT_IN_FORCE,16,RO,0,The energy credit of the power cap applies
   0x00C,CLAMP_FLAGS0,FLAGS,31:0,W1C,0,Clamp flags 0 to 31 (see the clamp flag table)
   0x010,CLAMP_FLAGS1,FLAGS,31:0,W1C,0,Clamp flags 32 to 63
   0x014,CLAMP_COUNT,COUNT,31:0,WC,0,Fields clamped over all commits; wraps. A write in the copy cycle of a commit leaves that commit's count
   0x018,INT_STATUS,CAUSE,13:0,W1C,0,Interrupt causes (see the interrupt table)
   0x01C,INT_ENABLE,ENABLE,13:0,RW,0,Interrupt enables
   0x020,EST_RECIP,RECIP,31:0,RO,262144,floor(2^32 / active EST_PERIOD); computed by the sanitizer
   0x024,TENANT_INT_ENABLE,ENABLE,7:0,RW,0,Tenants whose TENANT_AT_LIMIT flag raises the TENANT_LIMIT cause; one bit per tenant
   0x028,CLAMP_FLAGS2,FLAGS,2:0,W1C,0,Clamp flags 64 to 66
   0x100,MODE,MODE,5:0,RW,0,Bit 0 static budget; bit 1 bandwidth cap; bit 2 power cap; bit 3 thermal; bit 4 tenant budget; bit 5 row-hammer steering. None set is monitor only
   0x104,WINDOW,BUCKET_LEN,8:0,RW,64,Bucket length in cycles. Below 4 becomes 4 and above 256 becomes 256
   0x108,EST_PERIOD,PERIOD,19:0,RW,16384,Estimation period in cycles. Rounded up to a multiple of W; zero becomes W; above 0xFFFFF the largest multiple of W that fits
   0x10C,TIMING,TFAW,7:0,RW,32,tFAW in DRAM clocks. Below TRRD_L becomes TRRD_L
   0x10C,TIMING,TRRD_S,15:8,RW,8,tRRD_S in DRAM clocks. Below 8 becomes 8
   0x10C,TIMING,TRRD_L,23:16,RW,13,tRRD_L in DRAM clocks. Below TRRD_S becomes TRRD_S
   0x110,RANK_ACT_LIMIT0..7,LIMIT,15:0,RW,1024,Activates per window of rank (register index subchannel*4+rank). Zero becomes 1; above C becomes C; above its subchannel limit becomes that limit
   0x130,SUBCH_ACT_LIMIT0..1,LIMIT,15:0,RW,2048,Activates per window of a subchannel. Zero becomes 1; above 2C becomes 2C; above the channel limit becomes the channel limit
   0x138,CHAN_ACT_LIMIT,LIMIT,15:0,RW,4096,Activates per window of the channel. Zero becomes 1; above 4C becomes 4C
   0x13C,MIN_SHARE,SHARE,15:0,RW,8,Activates per window always permitted to a rank with work. Zero becomes 1; above the smallest rank limit becomes that limit; 4 x SHARE above the smaller subchannel limit becomes that limit / 4 rounded down and at least 1; 8 x SHARE above the channel limit becomes the channel limit / 8 the same way
   0x140,RD_CAP0..1,RATE,9:0,RW,512,Read credit per cycle of a subchannel. Zero becomes 1; above 512 becomes 512
   0x140,RD_CAP0..1,DEPTH,25:16,RW,64,Read credit bucket depth in commands. Below 2 becomes 2
   0x148,WR_CAP0..1,RATE,9:0,RW,512,Write credit per cycle. Zero becomes 1; above 512 becomes 512
   0x148,WR_CAP0..1,DEPTH,25:16,RW,64,Write credit bucket depth. Below 2 becomes 2
   0x150,RAMP,ACT_STEP,15:0,RW,64,Rise of a loosening activate limit per bucket. Zero becomes 1
   0x150,RAMP,RATE_STEP,25:16,RW,32,Rise of a loosening credit rate per bucket. Zero becomes 1
   0x154,EMER_CFG,FILTER,1:0,RW,1,Emergency glitch filter length minus one (1 to 4 cycles)
   0x158,EMER_ACT_LIMIT,LIMIT,15:0,RW,16,Activates per window of each rank under emergency. Zero becomes 1; above C becomes C
   0x15C,EMER_COL_RATE,RD_RATE,9:0,RW,64,Read credit per cycle under emergency. Zero becomes 1; above 512 becomes 512
   0x15C,EMER_COL_RATE,WR_RATE,25:16,RW,64,Write credit per cycle under emergency. Same rule
   0x160,STARVE_BOUND,BOUND,15:0,RW,1024,Starvation bound in cycles. Below 16 becomes 16; below ceil(1024 / the smallest RD_CAP or WR_CAP rate) becomes that value
   0x164,REF_CFG0,TREFI,15:0,RW,1248,Refresh interval in cycles. Below 64 becomes 64
   0x164,REF_CFG0,POSTPONE,19:16,RW,4,Postponement limit in refreshes. Zero becomes 1; above 8 becomes 8
   0x164,REF_CFG0,PULLIN,23:20,RW,4,Pull-in limit in refreshes. Above 8 becomes 8
   0x168,REF_CFG1,PULLIN_TIMEOUT,15:0,RW,256,Cycles a pull-in request stays raised without a refresh. Zero becomes 1
   0x16C,RAA_CFG0,RAAIMT,8:0,RW,32,Refresh management threshold. Zero becomes 1
   0x16C,RAA_CFG0,RAAMMT,24:16,RW,96,Activate block threshold. Below RAAIMT becomes RAAIMT
   0x170,RAA_CFG1,REF_DEC,8:0,RW,32,RAA decrement per refresh. Above RAAMMT becomes RAAMMT
   0x174,TEMP_HIGH,TEMP,15:0,RW,0x0550,Temperature above which tREFI halves (85 C)
   0x178,THERM_UP0..3,TEMP,15:0,RW,0x0500 0x0550 0x05A0 0x05F0,Rising threshold into step k+1 (80 85 90 95 C). Not above the previous threshold becomes the previous plus 1
   0x188,THERM_CFG,HYST,15:0,RW,0x0020,Hysteresis below a threshold before a step falls (2 C)
   0x188,THERM_CFG,SAFE_STEP,18:16,RW,4,Step applied while the DIMM's temperature source is lost. Above 4 becomes 4
   0x18C,THERM_ACT_LIMIT0..3,LIMIT,15:0,RW,512 256 128 64,Activates per window of each rank at step k+1. Zero becomes 1; above C becomes C
   0x19C,THERM_COL_RATE0..3,RD_RATE,9:0,RW,384 256 128 64,Read credit per cycle at step k+1. Zero becomes 1; above 512 becomes 512
   0x19C,THERM_COL_RATE0..3,WR_RATE,25:16,RW,384 256 128 64,Write credit per cycle at step k+1. Same rule
   0x1AC,PWR_LIMIT,LIMIT,15:0,RW,20000,Power limit of the closed loop. Zero becomes 1
   0x1B0,PI_GAIN,KP,15:0,RW,0x0100,Proportional gain (4 integer and 12 fraction bits)
   0x1B0,PI_GAIN,KI,31:16,RW,0x0800,Integral gain (4 integer and 12 fraction bits)
   0x1B4,PI_CFG,SETPOINT_STEP,15:0,RW,500,Setpoint change per loop update. Zero becomes 1
   0x1B4,PI_CFG,SAFE_BUDGET,31:16,RW,4096,Command-power budget with no usable power source. Outside BUDGET_MIN to BUDGET_MAX is clamped into it
   0x1B8,PI_LIMITS,BUDGET_MIN,15:0,RW,256,Lowest command-power budget of the loop. Above BUDGET_MAX becomes BUDGET_MAX
   0x1B8,PI_LIMITS,BUDGET_MAX,31:16,RW,65535,Highest command-power budget of the loop. Zero becomes 1
   0x1BC,PT_STATUS_MASK,MASK,15:0,RW,0xFFFF,Power status bits that mark a sample bad
   0x1C0,PT_RANGE,MIN,15:0,RW,0,Lowest valid power sample. Above MAX becomes MAX
   0x1C0,PT_RANGE,MAX,31:16,RW,60000,Highest valid power sample
   0x1C4,PT_SLEW,SLEW,15:0,RW,4000,Largest change between accepted power samples; larger changes are clamped. Zero becomes 1
   0x1C8,PT_TIMING,STALE,15:0,RW,2048,Cycles without a power sample before the source is stale. Zero becomes 1
   0x1C8,PT_TIMING,STUCK,23:16,RW,16,Identical power samples in a row that mark the source stuck. Zero becomes 1
   0x1CC,PT_RUNS,BAD_RUN,7:0,RW,4,Bad power samples in a row that switch to the estimator. Zero becomes 1
   0x1CC,PT_RUNS,GOOD_RUN,15:8,RW,8,Good power samples in a row that switch back. Zero becomes 1
   0x1D0,TT_STATUS_MASK,MASK,15:0,RW,0xFFFF,Temperature status bits that mark a sample bad
   0x1D4,TT_RANGE,MIN,15:0,RW,0xFD80,Lowest valid temperature (-40 C). Above MAX becomes MAX
   0x1D4,TT_RANGE,MAX,31:16,RW,0x07D0,Highest valid temperature (125 C)
   0x1D8,TT_SLEW,SLEW,15:0,RW,0x0050,Largest change between accepted temperature samples (5 C). Zero becomes 1
   0x1DC,TT_TIMING,STALE,15:0,RW,32768,Cycles without a sample of a DIMM before it is stale. Zero becomes 1
   0x1DC,TT_TIMING,STUCK,23:16,RW,255,Identical temperature samples in a row that mark it stuck. Zero becomes 1
   0x1E0,TT_RUNS,BAD_RUN,7:0,RW,4,Bad temperature samples in a row that mark the DIMM lost. Zero becomes 1
   0x1E0,TT_RUNS,GOOD_RUN,15:8,RW,8,Good samples in a row that recover it. Zero becomes 1
   0x1E4,EW_CMD0,ACT,15:0,RW,2000,Energy of an activate and its precharge
   0x1E4,EW_CMD0,RD,31:16,RW,1200,Energy of a read
   0x1E8,EW_CMD1,WR,15:0,RW,1400,Energy of a write
   0x1EC,EW_REF,AB,15:0,RW,40000,Energy of an all-bank refresh
   0x1EC,EW_REF,SB,31:16,RW,6000,Energy of a same-bank refresh
   0x1F0,EW_BG0,ACTIVE,15:0,RW,600,Background energy per cycle of a rank in active standby
   0x1F0,EW_BG0,PD,31:16,RW,250,Background energy per cycle of a rank in power-down
   0x1F4,EW_BG1,SR,15:0,RW,60,Background energy per cycle of a rank in self-refresh
   0x1F8,PD_IDLE,CYCLES,15:0,RW,512,Idle cycles before a power-down request under a cap. Zero becomes 1
   0x1FC,CREDIT_CFG,DEPTH,19:0,RW,16384,Depth of the energy credit in picojoules. Below 4 x the largest of EW_CMD0.ACT and EW_CMD0.RD and EW_CMD1.WR becomes that value
   0x1FC,CREDIT_CFG,BUDGET_STEP,31:20,RW,16,Rise of a loosening budget per bucket in milliwatts. Zero becomes 1
   0x200,POOL_CTRL,ENABLE,0,RW,0,Budget pooling enabled. Cleared while a loan is held starts a drain
   0x200,POOL_CTRL,MASTER,1,RW,0,This instance issues the token. Exactly one instance of a ring sets it
   0x204,POOL_STEP,STEP,12:0,RW,250,Largest move of budget per visit in milliwatts. Zero becomes 1
   0x204,POOL_STEP,MARGIN,31:16,RW,500,Margin between the period mean and the effective limit in milliwatts
   0x208,POOL_BOUNDS,FLOOR,15:0,RW,0,Lowest effective limit a lend may leave in milliwatts. Above PWR_LIMIT becomes PWR_LIMIT
   0x208,POOL_BOUNDS,MAX_BORROW,28:16,RW,4000,Largest borrowed budget in milliwatts. Zero becomes 1
   0x20C,POOL_LEASE,LEASE,19:0,RW,1024,Cycles without a token before borrowed budget is dropped. Below POOL_ROUND becomes POOL_ROUND
   0x210,POOL_ROUND,ROUND,15:0,RW,128,Bound in cycles on one trip of a flit round the ring. Below 8 becomes 8
   0x214,TENANT_MAP0..1,CLASS,31:0,RW,0,Tenant of each request class; class 8i+k of register i in bits 4k+2:4k; the other bits read 0
   0x21C,TENANT_ACT_LIMIT0..7,LIMIT,15:0,RW,4096,Activates per window of a tenant (register index tenant). Zero becomes 1; above 4C becomes 4C; while MODE bit 0 is set above CHAN_ACT_LIMIT becomes CHAN_ACT_LIMIT
   0x23C,RH_HOT,HOT,8:0,RW,64,RAA count at which a bank is hot. Zero becomes 1; at or above RAAMMT becomes RAAMMT - 1 (at least 1)
   0x240,RH_GAP,GAP,15:0,RW,64,Cycles per hot-activate token of a rank. Zero becomes 1
   0x244,RH_BURST,BURST,7:0,RW,4,Largest hot-activate token count of a rank; its debt floor is minus this value. Zero becomes 1
   0x800,THROTTLED_CYCLES,COUNT,31:0,RW,0,Cycles with at least one throttle leave-out
   0x804,FORCED_PASSES,COUNT,31:0,RW,0,Passes forced by the starvation guard
   0x808,UNRECOGNIZED,COUNT,31:0,RW,0,Passed commands of class UNKNOWN
   0x80C,FALLBACK_EVENTS,COUNT,31:0,RW,0,Switches of the power source away from telemetry
   0x810,EMERGENCY_EVENTS,COUNT,31:0,RW,0,Rising edges of the qualified emergency level
   0x820,WITHHELD0..23,COUNT,31:0,RW,0,Throttle leave-outs; register index kind*8+subchannel*4+rank with kind 0 activate; 1 read; 2 write
   0x880,PT_REJECT0..4,COUNT,31:0,RW,0,Power samples rejected or clamped; index 0 status; 1 range; 2 slew; 3 stuck; 4 stale
   0x8A0,TT_REJECT0..4,COUNT,31:0,RW,0,Temperature samples rejected or clamped; same index
   0x8C0,EST_POWER,MW,15:0,RO,0,Estimated power of the last completed period
   0x8C4,TELEM_POWER,MW,15:0,RO,0,Smoothed telemetry power
   0x8C8,LOOP_BUDGET,BUDGET,15:0,RO,65535,Applied command-power budget of the loop
   0x8CC,TEMP_FILT,DIMM0,15:0,RO,0,Smoothed temperature of DIMM 0
   0x8CC,TEMP_FILT,DIMM1,31:16,RO,0,Smoothed temperature of DIMM 1
   0x8D0,CREDIT_LEVEL,LEVEL,31:0,RO,0,Energy credit in whole picojoules; two's complement; rounded toward minus infinity
   0x8D4,POOL_LOAN,BORROWED,12:0,RO,0,Budget borrowed from the ring in milliwatts
   0x8D4,POOL_LOAN,LENT,31:16,RO,0,Budget lent to the ring in milliwatts
   0x8D8,POOL_LIMIT,LIMIT,17:0,RO,0,Effective limit in milliwatts; two's complement
   0x8DC,POOL_STATUS,EPOCH,3:0,RO,0,Epoch of the last token visited or issued
   0x8DC,POOL_STATUS,REJOIN,4,RO,1,Rejoining after reset
   0x8DC,POOL_STATUS,DRAIN,5,RO,0,Disabled with a loan still held
   0x8DC,POOL_STATUS,CLAIM,28:16,RO,0,Part of the lent budget asked back through the recall amount
   0x8E0,POOL_TOKENS,COUNT,31:0,RW,0,Tokens that arrived
   0x8E4,POOL_LENDS,COUNT,31:0,RW,0,Visits that lent or returned budget
   0x8E8,POOL_BORROWS,COUNT,31:0,RW,0,Visits that borrowed budget
   0x8EC,POOL_RECALLS,COUNT,31:0,RW,0,Visits that raised the recall amount
   0x8F0,POOL_EXPIRIES,COUNT,31:0,RW,0,Lease expiries
   0x8F4,POOL_REGENS,COUNT,31:0,RW,0,Tokens issued by this instance as master
   0x8F8,POOL_DROPPED,COUNT,31:0,RW,0,Tokens dropped
   0x8FC,POOL_UNKNOWN,COUNT,31:0,RW,0,Flits of another type forwarded
   0x900,TENANT_WITHHELD0..7,COUNT,31:0,RW,0,Activates of a tenant left out by its tenant budget (register index tenant)
   0x920,TENANT_SUM0..7,SUM,14:0,RO,0,Window sum of a tenant's activates
   0x940,TENANT_AT_LIMIT,FLAGS,7:0,W1C,0,Tenant reached its limit since the flag was cleared; one bit per tenant
   0x960,RH_WITHHELD0..7,COUNT,31:0,RW,0,Cycles in which an activate of a rank was left out by steering (register index subchannel*4+rank)
   0x980,RH_DROPPED,COUNT,31:0,RW,0,Hot-activate charges dropped below the floor while steering was in force
   0x984,RAA_LEFT_OUT0..1,COUNT,31:0,RW,0,Activates left out with outcome RAA (register index subchannel)
   0x98C,RH_HOT_BANKS0..1,RANKS,29:0,RO,0,Hot banks of rank r of the subchannel (register index) in bits 8r+5:8r; 0 to 32 each. The counts are registered as the mask arrives. A read gives the mask of access cycle a and not of a + 1 as for the other readouts
   0x994,RH_STATUS,MMT_REACHED,0,W1C,0,A bank reached RAAMMT while steering was in force since the flag was cleared
   0x998,RH_FORCE,GAP,15:0,RO,64,RH_GAP in force
   0x998,RH_FORCE,HOT,24:16,RO,64,RH_HOT in force
   0x998,RH_FORCE,MODE,31,RO,0,Steering in force
   0xC00,LOG_STATUS,COUNT,6:0,WC,0,Entries in the event log (0 to 64). A write with any byte strobe set empties the log
   0xC00,LOG_STATUS,OVERFLOW,8,WC,0,An event was lost since the log was last emptied
   0xC04,LOG_INDEX,INDEX,5:0,RW,0,Entry selected for reading; 0 is the oldest
   0xC08,LOG_DATA_LO,DATA,31:0,RO,0,Bits 31:0 of the selected entry; 0 past the last entry
   0xC0C,LOG_DATA_HI,DATA,31:0,RO,0,Bits 63:32 of the selected entry

Where a row names a range (for example RANK_ACT_LIMIT0..7) the registers follow at 4-byte steps, and
a reset column with several values gives them in register order. The sanitizer applies the rules in
this order: BUCKET_LEN, TIMING (TRRD_S, then TRRD_L, then TFAW), EST_PERIOD, the channel, subchannel
and rank limits in that order, MIN_SHARE, and then the rest. Every rule that changes a value sets the
field's clamp flag. Within the rest, a rule that names another field uses that field's sanitized
value: BUDGET_MAX is taken before BUDGET_MIN and SAFE_BUDGET, RAAIMT before RAAMMT and REF_DEC,
RAAMMT before RH_HOT, and
each THERM_UP after the one below it. The energy weights have no rule, so the DEPTH rule of
CREDIT_CFG takes them as written. MIN_SHARE is compared with the smallest rank limit of the ranks
present (all eight at the full size). Temperatures, and so THERM_UP, TEMP_HIGH and TT_RANGE, are compared as signed numbers. The "previous
plus 1" of THERM_UP wraps in 16 bits, so software must keep the thresholds below 0x7FFF.

Rank ``r`` of subchannel ``s`` has the index ``4s + r`` in every build: RANK_ACT_LIMIT\ *4s+r*, clamp
flag ``5 + 4s + r``, WITHHELD\ *8k+4s+r* and the rank argument of the event log. A build with fewer
ranks per subchannel (the define ``TQ_RANKS_PER_SUBCH`` below 4, as in the layout's reduced build)
keeps the map and ``sw/tq_regs.h`` unchanged. The registers of an absent rank
(``r >= TQ_RANKS_PER_SUBCH``), shadow, active and WITHHELD alike, read 0 and ignore writes without
PSLVERR, and its clamp flag is never set. The rules that count ranks take only the ranks present:
MIN_SHARE is compared with the smallest present rank limit, and with ``R`` ranks per subchannel the
consistency rules below use ``floor(S / R)``, ``floor(CHAN_ACT_LIMIT / 2R)`` and
``ceil(256 R / Rmin)``, which the table gives for ``R = 4``.

Tenant ``u`` has the index ``u`` in every build: TENANT_ACT_LIMIT\ *u*, clamp flag ``55 + u``,
TENANT_WITHHELD\ *u*, TENANT_SUM\ *u*, bit ``u`` of TENANT_AT_LIMIT and TENANT_INT_ENABLE and the
argument of event-log code 9. A build with fewer tenants (the define ``TQ_TENANTS`` below 8, 4 in
the layout's reduced build) keeps the map. The registers and bits of an absent tenant read 0 and
ignore writes without PSLVERR, its clamp flag is never set, and a TENANT_MAP field keeps only the
low ``log2(TQ_TENANTS)`` bits, the others reading 0. The TENANT_ACT_LIMIT rule uses the channel's
``4C`` whatever the build, so the limits of a reduced build may stay above what its ranks can
issue.

Consistency rules
~~~~~~~~~~~~~~~~~

Three rules check MIN_SHARE and STARVE_BOUND against the budgets and caps they must fit, on values
already sanitized by the rules of their own rows. Each has its own clamp flag.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Flag
     - Clamp
     - Reason
   * - 45
     - MIN_SHARE above ``floor(S / 4)`` becomes ``max(1, floor(S / 4))``, with ``S`` the smaller of
       the two sanitized subchannel limits.
     - The four minimum shares of a subchannel pass whatever the subchannel permit says, so they
       must fit in its limit.
   * - 46
     - Then MIN_SHARE above ``floor(CHAN_ACT_LIMIT / 8)`` becomes ``max(1, floor(CHAN_ACT_LIMIT /
       8))``.
     - The same for the eight ranks of the channel, whose subchannel limits can add up to more than
       the channel limit.
   * - 47
     - STARVE_BOUND below ``ceil(1024 / Rmin)`` becomes that value, with ``Rmin`` the smallest of the
       four sanitized RD_CAP and WR_CAP rates.
     - At rate ``Rmin`` a credit serves one command every ``256 / Rmin`` cycles, so a shorter bound
       forces passes as soon as each of the four ranks of a subchannel has one read or write waiting.

The rules are applied in the order of the table, after the MIN_SHARE rule of its row, and the rule
of flag 47 after the STARVE_BOUND rule of its row. A subchannel limit below 4 leaves MIN_SHARE at
1, which still lets the four ranks exceed that limit by up to 3 per window. The rule of flag 47 uses
the programmed caps, whatever MODE is. The thermal, power and emergency rates can be lower, and then
forced passes take the column bandwidth that the bound allows. Activates are left out of it, because
a throttled activate waits for its bucket to drop out, which takes up to one window whatever the
limit is.

Clamp flags
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Field
   * - 0
     - BUCKET_LEN
   * - 1
     - EST_PERIOD
   * - 2, 3, 4
     - TRRD_S, TRRD_L, TFAW
   * - 5 to 12
     - RANK_ACT_LIMIT0 to 7
   * - 13, 14
     - SUBCH_ACT_LIMIT0, 1
   * - 15
     - CHAN_ACT_LIMIT
   * - 16
     - MIN_SHARE
   * - 17, 18
     - RD_CAP0, RD_CAP1 rate
   * - 19, 20
     - WR_CAP0, WR_CAP1 rate
   * - 21
     - any credit DEPTH
   * - 22
     - RAMP (either step)
   * - 23
     - EMER_ACT_LIMIT
   * - 24
     - EMER_COL_RATE (either rate)
   * - 25
     - STARVE_BOUND
   * - 26, 27, 28
     - TREFI, POSTPONE, PULLIN
   * - 29
     - PULLIN_TIMEOUT
   * - 30, 31, 32
     - RAAIMT, RAAMMT, REF_DEC
   * - 33
     - any THERM_UP
   * - 34
     - any THERM_ACT_LIMIT
   * - 35
     - any THERM_COL_RATE
   * - 36
     - SAFE_STEP
   * - 37
     - PWR_LIMIT
   * - 38
     - SETPOINT_STEP
   * - 39
     - SAFE_BUDGET, BUDGET_MIN or BUDGET_MAX
   * - 40
     - PT_RANGE MIN or PT_SLEW
   * - 41
     - PT_TIMING or PT_RUNS
   * - 42
     - TT_RANGE MIN or TT_SLEW
   * - 43
     - TT_TIMING or TT_RUNS
   * - 44
     - PD_IDLE
   * - 45, 46
     - MIN_SHARE against the subchannel and the channel limits
   * - 47
     - STARVE_BOUND against the read and write caps
   * - 48
     - CREDIT_CFG DEPTH
   * - 49
     - CREDIT_CFG BUDGET_STEP
   * - 50
     - POOL_STEP STEP
   * - 51
     - POOL_BOUNDS FLOOR
   * - 52
     - POOL_BOUNDS MAX_BORROW
   * - 53
     - POOL_ROUND
   * - 54
     - POOL_LEASE
   * - 55 to 62
     - TENANT_ACT_LIMIT0 to 7
   * - 63, 64, 65
     - RH_HOT, RH_GAP, RH_BURST written as zero
   * - 66
     - RH_HOT at or above RAAMMT

CLAMP_COUNT counts fields, so a commit that clamps three rank limits adds 3 even though the flags
of a shared bit are set once. A field changed by the rule of its own row and by a consistency rule
counts once for each, so MIN_SHARE can add up to 3 and STARVE_BOUND up to 2. The parts of one
row's rule count once: a TENANT_ACT_LIMIT cut to ``4C`` and then to CHAN_ACT_LIMIT adds 1, as does
a RANK_ACT_LIMIT cut to C and then to its subchannel limit.

RH_HOT has a flag for each of its two rules and counts once for each that changes it, as MIN_SHARE
does. A zero RH_HOT becomes 1, and the RAAMMT rule never lowers 1 because RAAMMT is at least 1, so
flags 63 and 66 are never set by one commit and RH_HOT adds at most 1 to CLAMP_COUNT.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - CLAMP: a commit clamped a field
   * - 1
     - COMMIT_DONE: a commit reached the active registers
   * - 2
     - FALLBACK: the power source switched away from telemetry
   * - 3
     - EMERGENCY: the qualified emergency level rose
   * - 4
     - TELEM_REJECT: a sample was rejected or clamped
   * - 5
     - THERM_STEP: a thermal step changed
   * - 6
     - REF_URGENT: a rank became urgent
   * - 7
     - STARVE: the starvation guard forced a pass
   * - 8
     - COUNTER_WRAP: a statistics counter wrapped
   * - 9
     - LOG_OVERFLOW: the event log dropped an event
   * - 10
     - POOL_LEASE: the pool's lease ran out
   * - 11
     - POOL_REGEN: the pool issued a token as master
   * - 12
     - TENANT_LIMIT: a tenant enabled in TENANT_INT_ENABLE reached its limit
   * - 13
     - RH_MMT: a bank reached RAAMMT while steering was in force

Timebase
~~~~~~~~

A bucket lasts BUCKET_LEN active cycles and the window is 16 buckets. The bucket index runs 0 to 15
from reset and never restarts. A new BUCKET_LEN applies from the bucket that starts after the commit.
An estimation period is a whole number ``K = EST_PERIOD / W`` of windows and ends at the end of a
window. When a commit lowers ``K`` below the number of windows already counted, the period ends at
the next window end.

Statistics and event log
------------------------

The statistics block (0x800 to 0xCFC) holds the event counters, the read-only readouts of the power
and thermal units and the event log. Every counter is 32 bits wide and wraps.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Adds one for
   * - THROTTLED_CYCLES
     - every gate decision cycle in which some activate, read or write got outcome ``THROTTLE``
   * - FORCED_PASSES
     - every ``PASS_FORCED`` candidate, so up to four in one cycle
   * - UNRECOGNIZED
     - every passed candidate of class ``UNKNOWN``, up to four in one cycle
   * - FALLBACK_EVENTS
     - every switch of the power source away from telemetry (the FALLBACK cause)
   * - EMERGENCY_EVENTS
     - every rising edge of the qualified emergency level
   * - WITHHELD\ *i*
     - every cycle in which rank ``r`` of subchannel ``s`` had a candidate of kind ``k`` with outcome
       ``THROTTLE``, with ``i = 8k + 4s + r`` (kind 0 activate, 1 read, 2 write)
   * - TENANT_WITHHELD\ *u*
     - every candidate of tenant ``u`` with ``issue_if.tenant_out`` set. Every candidate of both
       subchannels can be such an activate, one to each rank, so up to eight in one cycle
   * - RH_WITHHELD\ *i*
     - every cycle in which ``issue_if.steered[s][r]`` is set, with ``i = 4s + r``
   * - RH_DROPPED
     - every ``rh_if.dropped[s][r]`` pulse, so up to eight in one cycle
   * - RAA_LEFT_OUT\ *s*
     - every candidate of subchannel ``s`` with outcome ``RAA``, up to four in one cycle
   * - PT_REJECT\ *j*, TT_REJECT\ *j*
     - every power (temperature) sample rejected or clamped for reason ``j``, and every stale
       time-out, as the telemetry unit reports them

A counter counts the events of a gate decision cycle at the end of that cycle. Software may write
a counter. The write loads the bytes whose PSTRB bit is set, and an event in the cycle of the load
is added to the loaded value, so no event is lost. Loading a value just below 2^32 is the way to
test a wrap. When a counter rolls over from 0xFFFFFFFF to 0, INT_STATUS.COUNTER_WRAP is set.

Tenant flags
~~~~~~~~~~~~

A pulse of ``tenant_if.reached[u]`` sets bit ``u`` of TENANT_AT_LIMIT two cycles after the pulse,
in the cycle in which it sets INT_STATUS.TENANT_LIMIT when TENANT_INT_ENABLE bit ``u`` is set. The
flag is set whatever the enable. A write of 1 clears the flag at the end of cycle ``a + 1`` (see
below), and a flag set in that cycle stays set. TENANT_SUM\ *u* reads ``tenant_if.sum[u]`` in cycle
``a + 1`` like the other readouts.

Access timing
~~~~~~~~~~~~~

An access to the block is forwarded to the statistics unit in its first access cycle (the first
cycle with PSEL and PENABLE high) and PREADY rises in the fourth access cycle, so each access has
three wait states. Call the first access cycle ``a``.

- A read returns the counts of every decision cycle up to and including ``a``.
- A write loads the counter at the end of cycle ``a + 1``, together with the events of that cycle.
- A read of EST_POWER, TELEM_POWER, LOOP_BUDGET, TEMP_FILT or CREDIT_LEVEL returns the unit's
  value in cycle ``a + 1``.
- A write to a read-only register of the block, or any access to an address of the block that
  the register table does not list, gets PSLVERR and changes nothing. A read of such an address
  returns 0.

Interrupt causes
~~~~~~~~~~~~~~~~

The statistics unit raises FALLBACK, EMERGENCY, TELEM_REJECT, THERM_STEP, REF_URGENT, STARVE,
COUNTER_WRAP, LOG_OVERFLOW, POOL_LEASE, POOL_REGEN, TENANT_LIMIT and RH_MMT. Each sets its INT_STATUS bit two cycles after the event
(``irq_o`` follows in the same cycle when enabled), except COUNTER_WRAP, which takes three. For the
two pool causes the event is the pulse on the pool's ``events`` record, one cycle after the pool's
own event (see `Statistics and events`_).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cause
     - Event
   * - FALLBACK
     - the telemetry unit's FALLBACK strobe
   * - EMERGENCY
     - a rising edge of the qualified emergency level
   * - TELEM_REJECT
     - any power or temperature rejection, clamp or stale time-out
   * - THERM_STEP
     - a thermal step of either DIMM changed
   * - REF_URGENT
     - some rank's urgent flag (``hint_urgent_o``) rose
   * - STARVE
     - a ``PASS_FORCED`` candidate
   * - COUNTER_WRAP
     - a counter rolled over
   * - LOG_OVERFLOW
     - an event was lost by the log
   * - POOL_LEASE
     - a lease expiry of the pool
   * - POOL_REGEN
     - the pool issued a token as master
   * - TENANT_LIMIT
     - a pulse of ``tenant_if.reached[u]`` for a tenant ``u`` whose TENANT_INT_ENABLE bit is set.
       The event is the pulse, one cycle after the decision cycle in which the tenant reached its
       limit
   * - RH_MMT
     - a pulse of ``ref_if.mmt_reach[s][r]`` for some rank in a cycle with ``rh_if.in_force`` set.
       The same event sets RH_STATUS.MMT_REACHED in the cycle in which it sets the cause, whatever
       the enable. A write of 1 clears the flag at the end of cycle ``a + 1``, and a flag set in that
       cycle stays set

Event log
~~~~~~~~~

The log holds up to 64 entries of 64 bits in arrival order. LOG_STATUS.COUNT gives the number of
entries, LOG_INDEX selects one (0 is the oldest), and LOG_DATA_LO and LOG_DATA_HI read it. An index
at or past COUNT reads 0. A write to LOG_STATUS with any byte strobe set empties the log and clears
OVERFLOW. A clear drops the written entries only, and events still pending are written after it
with their own time. When the log holds 64 entries, further events are lost and OVERFLOW is set.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31:0
     - Time: the DRAM-clock time of slot 0 of the offer that the gate decides (stage C2) in the
       cycle the event reached the statistics unit. For a commit, the offer decided in the
       ``bucket_end`` cycle of the copy. Events of one cycle carry the same time. Until offer 1
       reaches the gate the time is that of offer 0, 0xFFFFFFF8.
   * - 39:32
     - Code (table below)
   * - 47:40
     - Argument
   * - 63:48
     - Value

.. list-table::
   :header-rows: 1
   :widths: 10 20 35 35

   * - Code
     - Event
     - Argument
     - Value
   * - 1
     - Commit
     - 0
     - 0
   * - 2
     - Every change of ``pwr_src``, the first after reset included
     - 0
     - the new source (0 telemetry, 1 estimator, 2 none)
   * - 3
     - Emergency level change
     - 0
     - the new level
   * - 4
     - Thermal step change
     - DIMM
     - the new step
   * - 5
     - Rank became urgent
     - ``4s + r``
     - 1
   * - 6
     - Pass forced by the starvation guard
     - ``4s + r``
     - the command class: 1 ACT, 2 RD, 3 WR
   * - 7
     - Pool lease expiry
     - 0
     - the borrowed budget dropped, in milliwatts
   * - 8
     - Pool token issued
     - 0
     - the new epoch
   * - 9
     - Tenant reached its limit
     - tenant ``u``
     - ``tenant_if.sum[u]`` in the cycle of the pulse
   * - 10
     - Bank reached RAAMMT with steering in force
     - ``4s + r``
     - the bank, ``ref_if.mmt_bank[s][r]``

Several events can arrive in one cycle. Each source (commit, power source, emergency, each DIMM's
step, each rank's urgent flag, each of the four PHY lanes' forced pass, the pool's lease expiry and
its token issue, each tenant's limit, each rank's RAAMMT event) keeps one pending event,
and one pending event is written per cycle in round-robin order, so entries of one cycle may be
written over several cycles and keep their time. A second event of a source that arrives before
its pending one is written is lost, and sets OVERFLOW.

Two forced passes to one rank in the same cycle, one on each lane of the subchannel, come from two
sources. Their entries have the same time, code and argument and can be written in either order,
and the loss of one says nothing about the other.

Changes from the plan
---------------------

- Row-hammer steering: out of force, every steering setting applies at once, since nothing is held
  by steering, and the ramp through the gap applies only while steering is in force. A release
  completes in the cycle after the gap in force reaches one cycle.
- The split flag remembers the rank and bank of the activate that set it, so a leave-out of that
  activate by steering, a rank or subchannel budget, emergency, ``TIMING`` or ``RAA`` clears it
  (design-review case H1). ``split_out`` is set only when a channel-wide headroom alone refuses
  the activate, so a steered activate never sets the flag.
- A starvation age restarts at a tick without an offer to its bank, expired ages included (case
  H4).
- RH_WITHHELD counts cycles per rank, as WITHHELD does, not activates.

- The channel headroom split and every tenant split follow the demand of the next offer, so a
  subchannel whose demand the headroom covers is never held back by the split. A subchannel that
  holds its flag counts one activate of demand on the channel and on the reserved tenant, because
  the demand rule alone let the other subchannel take each freed unit while a replay was on its way
  (3 of 58 replays passed in the unit bench). The flag that gives
  priority is shared by all the splits and is set only by a withhold on a channel-wide headroom, so
  the last units of the channel and of a tenant go to the same subchannel (design-review cases T1
  and T4).
- A tenant that gains a class in a remap restarts its ramped limit at no more than its window sum
  (case T3), and a tenant is unbound while the tenant mode is clear and its ramp has reached the
  channel ceiling.

- Every left-out candidate renews the hold on its scope, including one left out by a hold. In the
  plan a held candidate armed no hold, so a command offered just after the hold expired could pass an
  older command that was still in flight and would be held (see the review table).
- Scheduler rules 4 and 5 are added. Rule 5 lets refresh and refresh management overtake a left-out
  activate, which the plan's strict order rule forbade.
- Offers 1 to 3 after reset are left out whole.
- The starvation guard keeps an age per bank rather than per rank, so a pass of another bank of the
  rank no longer resets the age of a starving command.
- Only an urgent rank's reads and writes are exempt, until its refresh passes and with no time-out.
  The pull-in request is a hint and exempts nothing. In a bandwidth-cap run with the halved tREFI of
  a lost temperature source, the pull-in exemption of the plan let most capped reads through. The
  plan's EXEMPT_TIMEOUT is PULLIN_TIMEOUT, the time a pull-in request stays raised.
- Exempt, forced and minimum-share passes leave a debt in a read or write credit, which is repaid at
  the rate. The plan's floor at minus the depth forgot the rest.
- The sanitizer checks MIN_SHARE against the subchannel and channel limits and STARVE_BOUND against
  the read and write caps (clamp flags 45 to 47).
- The reciprocal of the estimation period is computed by the sanitizer from the sanitized period and
  committed with it. Software does not program it.
- The channel headroom split gives the last unit to the subchannel whose withheld flag is older when
  both hold one. With plain alternation under two flags, a subchannel that replays every four cycles
  met the same parity at every replay and lost each time (design-review case R4).
- With no mode bit set every limit is its ceiling (W, 2W and 4W activates and two commands per
  cycle, which need no divide), so nothing is throttled.
- The power cap acts through one energy credit for the channel, refilled by the loop's budget, and
  no longer scales the activate and column ceilings. The credit's charge reaches its permit one
  cycle late, and the specification bounds the overrun.
- The estimator also gives the command part of its estimate, two cycles after the total, so entry
  into the power cap starts from the command power just measured.
- The emergency level leaves the thermal unit straight from its qualifier flop, without the reset
  gate that the other outputs have, to keep the reset off its path into the gate decision.
- The refresh guard takes the hot and lost state of a DIMM from the telemetry unit directly.
- Statistics counters can be loaded by software, so a wrap can be tested, and a write to LOG_STATUS
  empties the event log.
- Budget pooling: an instance that dropped its first token after reset takes its base with the
  next token whatever its epoch, because only a token issued after every loan ended can follow the
  drop, and a master reset restarts the epochs, which could leave an epoch compare waiting for good.
  It also leaves rejoin after POOL_LEASE + 2 x POOL_ROUND cycles without a token, so a channel with
  no ring or no token does not stay at its floor. The master waits POOL_LEASE + 2 x POOL_ROUND after
  reset, not POOL_LEASE + POOL_ROUND, because a lender may see the old token up to a round after
  the master's reset and restores its budget POOL_LEASE + POOL_ROUND after that. A new token that
  reached it sooner would find it still lending budget that no borrower holds, with a claim the new
  token does not carry, and that budget would be lost. The protocol model gives the trace.
- Enabling an instance in drain keeps its idle counter, and an instance that becomes the master
  drops its borrowed budget. In the plan a re-enable restarted the lease of a borrower whose lender
  restores on the old one, which breaks the sum (protocol model, run pool_enable_spec).
- Budget paid toward a recall stays in the token's free budget, covered by the recall amount, so
  only the part above the recall amount can be borrowed and a recalling instance takes the rest.
  A lender that no longer wants budget, and is not short, drops its claim.
- A surplus starts a margin above a want, so a borrower does not return budget at one visit and
  borrow it back at the next. Lenders fill the token only to 8191 less a step and take back what is
  above that level, so a full token does not hold back a borrower's hand-back.
- A lease expiry is raised only when a loan is dropped, and the pool's events and state leave the
  unit from registers, one cycle after they happen, to keep the partition's inputs off its outputs.
- While pooling is in use a step lowers the setpoint to the limit at once, and the setpoint follows
  the limit in every cycle of a rejoin.

Known issues
------------

The known-issues list is kept in the README.
