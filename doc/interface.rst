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
clock. The emergency input is the only asynchronous input.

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
  refresh or refresh management (this part is carried by tq_ref_guard, see `Known issues`_).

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
     - DIMM of the sample. DIMM ``d`` holds ranks ``2d`` and ``2d+1`` of both subchannels.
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

Rule 5 is needed because an activate to a bank at RAAMMT can only pass after the refresh or refresh
management that lowers the count, and a budget-throttled activate would otherwise hold an urgent
refresh behind it. A refresh needs all banks closed, and a left-out activate has not opened its
bank, so the refresh is legal before it.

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
       forces it.
   * - ``PASS``, ``PASS_FORCED``
     - Passed. ``PASS_FORCED`` marks a pass that only the starvation guard allowed.

Legality (``TIMING`` and ``RAA``) is never overridden, by the starvation guard or anything else.

Exempt and throttled classes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only activates, reads and writes are ever throttled. Refresh (all-bank and same-bank), refresh
management, precharge of every kind, ``MODE``, ``PDE``, ``SRE``, ``EXIT`` and ``UNKNOWN`` are exempt.
While a rank's refresh request is raised (pull-in or urgent), its reads and writes are exempt too.
Exempt, forced and minimum-share commands are still charged to the budgets and credits, which may go
negative and are repaid.

The throttle permits are registered in the cycle before the decision. ``n`` below counts the
activates (or reads, or writes) of the subchannel that passed earlier in the same offer, exempt and
forced ones included, plus one for the candidate itself.

- An activate is permitted when ``min_share_ok`` of its rank is set, or when ``rank_ok`` of its
  rank is set, ``subch_allow >= n`` and ``chan_allow >= n``.
- A read is permitted when ``rd_allow >= n``, and a write when ``wr_allow >= n``.
- While the qualified emergency level is high, the emergency permits must also hold:
  ``emer_rank_ok`` for an activate (even under the minimum share), ``emer_rd_allow >= n`` for a read
  and ``emer_wr_allow >= n`` for a write. Emergency therefore only tightens, and it acts from the
  first decision after qualification.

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

A bank therefore expires between ``3E`` and ``4E`` cycles, at most STARVE_BOUND cycles, after its
first throttle leave-out. A command that is the oldest of its bank passes at most STARVE_BOUND
cycles plus one replay (8 cycles) plus its activate timing after its first throttle leave-out. A
command queued behind others of its bank waits for them first, so its bound is the sum over the
commands ahead of it, counting a refresh that rule 5 put ahead of it as one of them. Passes of the exempt classes (refresh, precharge and the rest) and passes
to other banks never reset a bank's age. A read or write that passes because of the refresh
exemption does reset it.

Refresh and activate state at the gate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tq_ref_guard raises a rank's pull-in request when the rank owes refresh and was stalled by a throttle,
and its urgent flag when the debt reaches the postponement limit. Either exempts the rank's reads and
writes. A pull-in exemption ends when the refresh passes or after EXEMPT_TIMEOUT cycles. An urgent
exemption has no time-out and lasts until the refresh passes, so a precharge that a pending refresh
needs waits behind a throttled read for at most one replay.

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

Registers
---------

Software writes shadow registers, then writes 1 to CTRL.COMMIT. The sanitizer takes a snapshot of
the whole shadow set in the cycle after the request, clamps every field that is zero, beyond what the
DRAM can physically issue, or inconsistent with another field, and computes EST_RECIP. The result is
copied into the active registers in one cycle, at the end of the first bucket after sanitizing
finishes (the ``bucket_end`` cycle). In that cycle CTRL.COMMIT clears, the clamp flags of every
clamped field are set, CLAMP_COUNT rises by the number of clamped fields, and INT_STATUS.COMMIT_DONE
is set, together with INT_STATUS.CLAMP when a field was clamped. Active copies are read-only at the
shadow's offset plus 0x400. The shadow keeps what software wrote, never the clamped value.

A commit completes within 64 + BUCKET_LEN cycles (sanitizing takes at most 64 cycles).

APB behaviour
~~~~~~~~~~~~~

- Accesses outside the statistics block complete with no wait state. Accesses to the statistics
  block (0x800 to 0xCFC) wait one or more cycles for the statistics unit, except an unprivileged
  write, which is refused at once.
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
   0x00C,CLAMP_FLAGS0,FLAGS,31:0,W1C,0,Clamp flags 0 to 31 (see the clamp flag table)
   0x010,CLAMP_FLAGS1,FLAGS,12:0,W1C,0,Clamp flags 32 to 44
   0x014,CLAMP_COUNT,COUNT,31:0,WC,0,Fields clamped over all commits; wraps
   0x018,INT_STATUS,CAUSE,9:0,W1C,0,Interrupt causes (see the interrupt table)
   0x01C,INT_ENABLE,ENABLE,9:0,RW,0,Interrupt enables
   0x100,MODE,MODE,3:0,RW,0,Bit 0 static budget; bit 1 bandwidth cap; bit 2 power cap; bit 3 thermal. None set is monitor only
   0x104,WINDOW,BUCKET_LEN,8:0,RW,64,Bucket length in cycles. Below 4 becomes 4 and above 256 becomes 256
   0x108,EST_PERIOD,PERIOD,19:0,RW,16384,Estimation period in cycles. Rounded up to a multiple of W; zero becomes W; above 0xFFFFF the largest multiple of W that fits
   0x10C,TIMING,TFAW,7:0,RW,32,tFAW in DRAM clocks. Below TRRD_L becomes TRRD_L
   0x10C,TIMING,TRRD_S,15:8,RW,8,tRRD_S in DRAM clocks. Below 8 becomes 8
   0x10C,TIMING,TRRD_L,23:16,RW,13,tRRD_L in DRAM clocks. Below TRRD_S becomes TRRD_S
   0x110,RANK_ACT_LIMIT0..7,LIMIT,15:0,RW,1024,Activates per window of rank (register index subchannel*4+rank). Zero becomes 1; above C becomes C; above its subchannel limit becomes that limit
   0x130,SUBCH_ACT_LIMIT0..1,LIMIT,15:0,RW,2048,Activates per window of a subchannel. Zero becomes 1; above 2C becomes 2C; above the channel limit becomes the channel limit
   0x138,CHAN_ACT_LIMIT,LIMIT,15:0,RW,4096,Activates per window of the channel. Zero becomes 1; above 4C becomes 4C
   0x13C,MIN_SHARE,SHARE,15:0,RW,8,Activates per window always permitted to a rank with work. Zero becomes 1; above the smallest rank limit becomes that limit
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
   0x160,STARVE_BOUND,BOUND,15:0,RW,1024,Starvation bound in cycles. Below 16 becomes 16
   0x164,REF_CFG0,TREFI,15:0,RW,1248,Refresh interval in cycles. Below 64 becomes 64
   0x164,REF_CFG0,POSTPONE,19:16,RW,4,Postponement limit in refreshes. Zero becomes 1; above 8 becomes 8
   0x164,REF_CFG0,PULLIN,23:20,RW,4,Pull-in limit in refreshes. Above 8 becomes 8
   0x168,REF_CFG1,EXEMPT_TIMEOUT,15:0,RW,256,Cycles a pull-in exemption lasts. Zero becomes 1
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
   0x1B0,PI_GAIN,KP,15:0,RW,0x0400,Proportional gain (4 integer and 12 fraction bits)
   0x1B0,PI_GAIN,KI,31:16,RW,0x0100,Integral gain (4 integer and 12 fraction bits)
   0x1B4,PI_CFG,SETPOINT_STEP,15:0,RW,500,Setpoint change per loop update. Zero becomes 1
   0x1B4,PI_CFG,SAFE_FRAC,31:16,RW,0x4000,Loop fraction with no usable power source (0xFFFF is full). Outside FRAC_MIN to FRAC_MAX is clamped into it
   0x1B8,PI_LIMITS,FRAC_MIN,15:0,RW,0x0800,Lowest loop fraction. Above FRAC_MAX becomes FRAC_MAX
   0x1B8,PI_LIMITS,FRAC_MAX,31:16,RW,0xFFFF,Highest loop fraction. Zero becomes 1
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
   0x5FC,EST_RECIP,RECIP,31:0,RO,262144,floor(2^32 / active EST_PERIOD); computed by the sanitizer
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
   0x8C8,LOOP_FRAC,FRAC,15:0,RO,0xFFFF,Applied loop fraction
   0x8CC,TEMP_FILT,DIMM0,15:0,RO,0,Smoothed temperature of DIMM 0
   0x8CC,TEMP_FILT,DIMM1,31:16,RO,0,Smoothed temperature of DIMM 1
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
value: FRAC_MAX is taken before FRAC_MIN and SAFE_FRAC, RAAIMT before RAAMMT and REF_DEC, and each
THERM_UP after the one below it. MIN_SHARE is compared with the smallest of the eight rank limits.
Temperatures, and so THERM_UP, TEMP_HIGH and TT_RANGE, are compared as signed numbers. The "previous
plus 1" of THERM_UP wraps in 16 bits, so software must keep the thresholds below 0x7FFF.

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
     - EXEMPT_TIMEOUT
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
     - SAFE_FRAC, FRAC_MIN or FRAC_MAX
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

CLAMP_COUNT counts fields, so a commit that clamps three rank limits adds 3 even though the flags
of a shared bit are set once.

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
   * - PT_REJECT\ *j*, TT_REJECT\ *j*
     - every power (temperature) sample rejected or clamped for reason ``j``, and every stale
       time-out, as the telemetry unit reports them

A counter counts the events of a gate decision cycle at the end of that cycle. Software may write
a counter. The write loads the bytes whose PSTRB bit is set, and an event in the cycle of the load
is added to the loaded value, so no event is lost. Loading a value just below 2^32 is the way to
test a wrap. When a counter rolls over from 0xFFFFFFFF to 0, INT_STATUS.COUNTER_WRAP is set.

Access timing
~~~~~~~~~~~~~

An access to the block is forwarded to the statistics unit in its first access cycle (the first
cycle with PSEL and PENABLE high) and PREADY rises in the fourth access cycle, so each access has
three wait states. Call the first access cycle ``a``.

- A read returns the counts of every decision cycle up to and including ``a``.
- A write loads the counter at the end of cycle ``a + 1``, together with the events of that cycle.
- A read of EST_POWER, TELEM_POWER, LOOP_FRAC or TEMP_FILT returns the unit's value in cycle
  ``a + 1``.
- A write to a read-only register of the block, or any access to an address of the block that
  the register table does not list, gets PSLVERR and changes nothing. A read of such an address
  returns 0.

Interrupt causes
~~~~~~~~~~~~~~~~

The statistics unit raises FALLBACK, EMERGENCY, TELEM_REJECT, THERM_STEP, REF_URGENT, STARVE,
COUNTER_WRAP and LOG_OVERFLOW. Each sets its INT_STATUS bit two cycles after the event
(``irq_o`` follows in the same cycle when enabled), except COUNTER_WRAP, which takes three.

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

Event log
~~~~~~~~~

The log holds up to 64 entries of 64 bits in arrival order. LOG_STATUS.COUNT gives the number of
entries, LOG_INDEX selects one (0 is the oldest), and LOG_DATA_LO and LOG_DATA_HI read it. An index
at or past COUNT reads 0. A write to LOG_STATUS with any byte strobe set empties the log and clears
OVERFLOW. When the log holds 64 entries, further events are lost and OVERFLOW is set.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 31:0
     - Time: the DRAM-clock time of slot 0 of the offer in stage C1 in the cycle the event reached
       the statistics unit. Events of one cycle carry the same time.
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
     - Power source change (fallback or return)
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
     - the command class (``cmd_class_e``)

Several events can arrive in one cycle. Each source (commit, power source, emergency, each DIMM's
step, each rank's urgent flag and each of the four PHY lanes' forced pass) keeps one pending event,
and one pending event is written per cycle in round-robin order, so entries of one cycle may be
written over several cycles and keep their time. A second event of a source that arrives before
its pending one is written is lost, and sets OVERFLOW.

Changes from the plan
---------------------

- Every left-out candidate renews the hold on its scope, including one left out by a hold. In the
  plan a held candidate armed no hold, so a command offered just after the hold expired could pass an
  older command that was still in flight and would be held (see the review table).
- Scheduler rules 4 and 5 are added. Rule 5 lets refresh and refresh management overtake a left-out
  activate, which the plan's strict order rule forbade.
- Offers 1 to 3 after reset are left out whole.
- The starvation guard keeps an age per bank rather than per rank, so a pass of another bank of the
  rank no longer resets the age of a starving command.
- An urgent refresh exemption has no time-out. Only the pull-in exemption times out.
- The reciprocal of the estimation period is computed by the sanitizer from the sanitized period and
  committed with it. Software does not program it.

Known issues
------------

The known-issues list is kept in the README.
