Cuyuni-WS microarchitecture
===========================

Cuyuni-WS is the issue stage of one shader-core sub-partition. Decoded
micro-ops wait in per-warp buffers, the scheduler issues one warp per cycle
into an operand collector, the collector reads its sources from four
single-port register-file banks, and dispatch sends the micro-op with 32
lanes of operands to the ALU, FMA, SFU, LSU or MMA port. Results come back through
writeback into the banks and release the scoreboard. Control micro-ops
(branch, reconvergence, exit, CTA barrier) never leave the block. The
divergence unit resolves them and tells the front end where each warp fetches
next.

This document explains how the block works inside. What is seen at the ports
and registers is specified in the interface specification (``interface.rst``),
and the findings of the design review are in ``design_review.rst``.

Sizes
-----

Every unit reads its sizes from ``cws_pkg``. One define selects the size for
the whole block.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Layout (``CWS_SIZE_LAYOUT``)
     - Proofs (``CWS_SIZE_PROOF``)
   * - ``NUM_WARPS``
     - 16
     - 8
     - 4
   * - ``NUM_LANES``
     - 32
     - 16
     - 4
   * - ``NUM_BANKS``
     - 4
     - 4
     - 2
   * - ``NUM_COLLECTORS``
     - 8
     - 8
     - 2
   * - ``BANK_ROWS``
     - 128
     - 128
     - 16

Three sources per micro-op, eight scoreboard entries per warp, four
write-buffer entries per bank, an ALU latency of 4 and an FMA latency of 6 are
fixed. The collector caps follow the collector count: ``UNIT_COLL_CAP`` is
``NUM_COLLECTORS`` / 2 and ``VAR_COLL_CAP`` is ``NUM_COLLECTORS`` - 2, which
gives 4 and 6 at eight collectors. Two collectors leave no room for that
rule, so the proof size uses 1 and 1. The top parameter ``DIVERGENCE``
selects the stack build or the barrier build.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``cws_pkg``
     - Sizes, the micro-op and port structs, and the enums for units,
       opcodes, events, fault causes and stall causes.
   * - ``cws_uop_buffer``
     - Two entries per warp. At fill it turns R255 into a zero source or no
       destination, precomputes each operand's bank and row, and flags
       register-range, unit and opcode faults.
   * - ``cws_warp_table``
     - Warp states, launch checks, register allocation, CTA records and the
       CTA barrier, drain after exit and fault, and the event channel.
   * - ``cws_scheduler``
     - Registered eligibility, the per-warp SFU, LSU and MMA counts of the
       outstanding limit, the collector caps, the greedy-then-oldest and
       loose round-robin pick, collector choice, issue faults and the stall
       cause.
   * - ``cws_scoreboard``
     - Eight entries per warp with a pending-write flag and a pending-read
       count.
   * - ``cws_collector``
     - Eight collectors of three operand slots, the bank-to-slot crossbar,
       collector ages and the reuse copies.
   * - ``cws_bank_arbiter``
     - One read grant per bank per cycle, oldest collector first.
   * - ``cws_rf_bank``
     - One bank: the RAM, its four-entry write buffer, forwarding and
       read-modify-write drains.
   * - ``cws_dispatch``
     - Oldest-ready dispatch with the memory and control ordering rules, the
       five port registers, the reservation shift register and the
       write-buffer credits.
   * - ``cws_writeback``
     - Fixed-latency result capture, the variable-latency result queue for
       the SFU, LSU and MMA with its rotating priority, the single
       register-file write per cycle, and per-warp in-flight counts.
   * - ``cws_div_stack``
     - The stack build's divergence unit.
   * - ``cws_div_barrier``
     - The barrier build's divergence unit: per-thread states, pcs and
       convergence barriers, the accept, the answer port and the slot
       count.
   * - ``cws_div_barrier_release``
     - The barrier build's release stage: pc merge and the check of every
       named barrier.
   * - ``cws_div_barrier_elect``
     - The barrier build's arrival and group election in three pipelined
       stages.
   * - ``cws_apb_regs``
     - The APB4 register block. Its parameter ``COUNTER_W`` (32 by default)
       sets the width of the fault, cycle, issue, read and stall counters, which
       read zero-extended, so a unit testbench can reach their wrap and
       saturation at 8 bits.
   * - ``cws_sram_1rw``
     - The RAM wrapper. Arrays over 4,096 bits become ASAP7 macros
       (``fakeram7_128x64`` for 128 rows, ``fakeram7_256x32`` for 256 rows,
       ``fakeram7_64x256`` for 64 rows or fewer), smaller ones flops.

Pipeline
--------

An issued micro-op with no conflict moves through these stages. Cycle ``t``
is the issue cycle, and ``L`` is 4 for the ALU and 6 for the FMA.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Cycle
     - Stage
     - Work
   * - t
     - IS
     - The scheduler picks a warp from its registered eligibility. The buffer
       pops the head, the scoreboard allocates entries and the micro-op is
       written into a free collector with its precomputed banks and rows.
   * - t+1
     - RA
     - The bank arbiters grant one access per bank. A granted read addresses
       the RAM, and any buffered lanes of that row are captured.
   * - t+2
     - RD
     - RAM data merged with the captured lanes crosses into the collector
       slots. Dispatch picks the oldest collector whose operands are present
       or arriving and loads the port register straight from the bank buses.
   * - t+3
     - DS
     - Port valid is high. This is the dispatch cycle.
   * - t+3+L
     - WB0
     - A fixed-latency result arrives and is registered with its booked
       slot.
   * - t+4+L
     - WB1
     - The result enters its bank's write buffer, the scoreboard entry is
       released and matching reuse copies are invalidated.

A micro-op that depends on the result can issue at ``t+5+L``, because the
scoreboard treats an entry released in the current cycle as already free when
it computes the next cycle's eligibility.

Issue
-----

Checking a warp's head against its scoreboard, counting free entries, picking
among 16 warps and steering the micro-op does not fit in one 2.5 ns cycle. We
therefore compute each warp's eligibility one cycle ahead and register it.
For the warp that issues in the current cycle the next head is the buffer's
second entry, so the second entry is checked against the scoreboard and
against the first entry (no read of the first entry's destination, no write
to the same register, no write to one of the first entry's sources). One warp
can therefore issue on consecutive cycles when its micro-ops are independent,
unless the second is a control micro-op behind an SFU, LSU or MMA one.

Greedy-then-oldest keeps the last issuing warp while it stays eligible and
otherwise takes the eldest warp by launch order. Loose round-robin takes the
first eligible warp after the last issuer. The policy register is read by
every pick, so a write takes effect from the next pick.

Each warp also has a six-bit count of its SFU micro-ops, one of its LSU
micro-ops and one of its MMA micro-ops, raised at issue and lowered when the
result leaves the writeback queue. A head for a unit whose count is 63 is not
eligible, so it waits in its buffer and never takes a collector. For the warp that issues now the
check applies to the second entry and adds the head when both are for the
same unit, so a count of 62 holds that second entry as well. Only the
registered counts are compared. A result that leaves the queue in the
current cycle is seen by the next cycle's check, which keeps the queue's pop
off the eligibility path and costs a freed warp one cycle. A held head shows
as a scoreboard stall.

The collector caps are not part of the eligibility. The scheduler counts the
collectors that SFU, LSU and MMA micro-ops hold, raising a count at issue
and lowering it at the dispatch pick, and registers one flag per unit and
one for all three that says the cap is reached. The pick masks a candidate
whose head is for a capped unit, which costs two gates after flops and the
head's unit decode. Because the flags come from the next counts, a pick in
cycle D - 1 frees its place for cycle D, the cycle in which the collector
itself is free, and a freed place is never lost to the eligibility lag. A
capped head shows as a collector stall. ALU, FMA and control micro-ops never
see the caps, so the FMA and ALU issue rates do not depend on them. A head
with a fault flag is reported whether or not it is capped.

A control head waits in its buffer while an SFU, LSU or MMA micro-op of its
warp holds a collector, and a BAR, or an EXIT in the barrier build, also
while the warp's LSU count is not zero. The scheduler reads each
collector's busy flag, warp and whether it holds an SFU, LSU or MMA
micro-op, all flops, so the check costs a compare per collector and warp
ahead of the eligibility register, and such a head issues in the cycle
after the dispatch cycle of the warp's last SFU, LSU or MMA micro-op at the
earliest. The collector flags do not yet show a head that issues in the
current cycle, so the second entry's eligibility has its own term: a
control micro-op behind an SFU, LSU or MMA head is not eligible in the next
cycle. Behind ALU and FMA micro-ops a control micro-op issues as before and
waits for them in its collector, which takes a few cycles at most.

Dispatch orders a control micro-op after its warp's other work in any case.
If it waited for that work in a collector, four stores held by a refusing
LSU port and the EXITs behind them would fill all eight collectors, and
eight BARs behind slow stores would do the same, so no warp of the block
would issue until memory answered. We keep the wait at issue instead of
counting control micro-ops toward the caps, because a counted BRA of any
warp would then stop at the shared cap while six variable-latency
micro-ops wait, and every kernel with a branch would stall with them. The
wait at issue only covers waits behind SFU, LSU and MMA micro-ops, so code
without them keeps its timing.

A head with a fault flag never issues. The scheduler reports it to the warp
table, which flushes the warp's buffer and drains the warp.

Register file
-------------

The register file has ``NUM_BANKS`` single-port banks of ``BANK_ROWS`` rows,
and each row is one register of one warp (``NUM_LANES`` x 32 bits). A warp
``w`` owns the physical registers ``base .. base+size-1``, where base and size
are multiples of eight. Register ``r`` lives in bank ``(r + w) mod NUM_BANKS``
at row ``(base + r) / NUM_BANKS``. Because base is a multiple of the bank
count, each group of four physical registers belongs to one warp, and the
rotation by ``w`` keeps the mapping one to one. With the default allocation
of 32 registers for each of 16 warps, consecutive registers of a warp sit in
consecutive banks, and the same register of neighbouring warps also sits in
different banks.

Write buffer
~~~~~~~~~~~~

The RAM has no write mask, so a write with a partial lane mask needs a
read-modify-write. Each bank therefore has a four-entry write buffer holding
row, lane mask and data. A write to a row that is already buffered merges
into that entry, so a row is buffered at most once.

A read of a row whose entry has a full mask is served from the buffer and
leaves the RAM free to drain in the same cycle. The buffered data is captured
at RA, so a drain of that very entry cannot lose it. A read of a partly
buffered row reads the RAM and merges the captured lanes at the bank's
output. Drains use cycles in which no read needs the RAM. When entries plus
bookings reach four the drain becomes urgent and the arbiter grants no read
to that bank.

A partial entry drains in two steps. The first reads the RAM, and the next
cycle fills only the lanes that no write has covered, after which the entry
is full. The second step writes the full entry. A write that merges into the
entry between the steps is kept, and a write that merges in the very cycle
of the RAM write keeps the entry for another drain.

Write credits
~~~~~~~~~~~~~

Fixed-latency results cannot wait. When dispatch sends an ALU or FMA micro-op
with a destination it books the writeback slot ``L`` cycles ahead in the
reservation shift register and one entry in the destination bank's write
buffer. A micro-op that cannot book both stays in its collector. The
variable-latency queue writes only in a cycle with no fixed-latency write and
only into a bank with a free, unbooked entry. A booking and a variable write
into one bank in the same cycle are both counted, so a bank never holds more
than four.

When the queue's head has waited 16 cycles, dispatch stops booking until the
head has been written. The head then needs at most the 7 cycles for the
bookings in flight to retire and the urgent drains to free an entry.

Operand collectors and crossbar
-------------------------------

A collector holds one micro-op and three operand slots. Each slot knows its
bank from the fill-time decode and loads from that bank's read bus, so every
slot has one 4:1 multiplexer and a collector can receive all three operands
in one cycle. A source of R255 clears the slot instead of reading it. One
grant serves every slot of the collector that waits for the same bank and
row.

We sized the crossbar with the cost model for multiplexer networks in
"A Hybrid Transport/Control Operation Triggered Architecture" (section 3,
Network and Operations). The cost of a network input grows with
``2^ceil(log2 m + 1)`` for ``m`` sources, and section 6 (Results) finds that
connectivity costs more than parallelism. The read crossbar has 24 slot
inputs with ``m = 4``, which is 24 x 8 = 192 cost units per bit. Adding
forwarding or a zero source at each slot would make ``m = 5`` and double it
to 384, so forwarding is merged once per bank and R255 clears the slot. The
dispatch multiplexer is one 8:1 network shared by the four port registers, at
3 x 16 = 48 units per bit, where one per port would cost 192. Eight
collectors are about twice the Little's-law need of 0.8 FMA micro-ops per
cycle held about five cycles, and sixteen would double the read crossbar.

A micro-op for a port whose unit refuses it stays in its collector, and
before the MMA port arrived four SFU and four LSU micro-ops could take all
eight. Two caps, checked at issue, now keep collectors for the ALU, FMA and
control work, and a control micro-op waits for its warp's SFU, LSU and MMA
work at issue rather than in a collector. Micro-ops of one variable-latency port hold at most four
collectors, and those of the SFU, LSU and MMA together at most six, so two
are always left for the rest. At its full rate of one micro-op every two
cycles, held three to four cycles each, the MMA needs about two collectors,
so the cap of four leaves it room.

Bank arbitration
~~~~~~~~~~~~~~~~

Each bank grants its read to the oldest collector that requests it, unless
its drain is urgent. The collectors register their requests, worked out
from the next slot state, and keep the age order as one bit for each pair
of collectors. If the arbiter compared requests and ages in the RA cycle,
the compare, the row multiplexer, the write-buffer lookup and the RAM
address multiplexer would all sit in series in front of the macros'
address pins, and the 16 macros of a bank load each address bit heavily.
So the arbiter does the compare a cycle early. For every bank and
collector it keeps a registered bit that says whether an older collector
requests that bank in the present cycle. A grant is the collector's
request without that bit, in a bank whose drain is not urgent.

The bit for the next cycle comes from the requests that the collectors
keep after this cycle's grants, and from the age order after this cycle's
issue. A request refused because the drain is urgent is kept, so it keeps
blocking the younger ones. A collector written at issue becomes younger
than every other one, so it blocks no other collector, and every other
collector that still requests a bank blocks it there. A collector that
was free before the issue has no pending slot and requests nothing, so its
stale age bits play no part. The issue choice enters each bit as its last
select only, which keeps the issue pick's path to the request registers
as long as it was. The bits reset to zero with the requests. Out of reset
an assertion checks in every cycle that they equal the compare of the
registered requests and ages, and the collector proof carries that
equality by induction.

The collectors take the grant of each bank as one bit per collector, and a
slot arrives when its collector holds the bank's grant and the slot's row
is the row that its collector requested on that bank. So the granted row
drives only the bank's RAM address and write-buffer lookup.

Reuse
~~~~~

The reuse flag keeps an operand in its slot after dispatch, tagged with warp
and register, for the warp's next micro-op. This is the hold mode of an input
register in the same paper (section 2.2.4, Hold Mode), applied to a
collector slot. The scheduler sends the warp's next micro-op to the
collector holding its reuse copies when that collector is free. A source
that matches the tag in the same slot position then needs no read.

Each slot has a reuse-valid bit apart from its operand. A write to the tagged
register clears the bit even while the operand is still held for the waiting
micro-op, which keeps it. The bit also clears when the warp issues into
another collector and when the warp launches, exits or faults, so a stale
copy never reaches a later micro-op or a relaunched warp.

Dispatch
--------

Dispatch picks the oldest collector whose operands are present or arriving
in the cycle, one per cycle for the whole block, so dispatch across
collectors is out of order. Memory order needs two more rules. An LSU
micro-op dispatches only when no older LSU micro-op of its warp is still in a
collector. A control micro-op dispatches only when no other micro-op of its
warp is in a collector, and a BAR, or an EXIT in the barrier build, also
waits until every LSU micro-op of its warp has returned its completion, so
another warp released by the barrier cannot read memory ahead of this warp's
stores. In the barrier build an EXIT can complete its warp's arrival at a
CTA barrier, because the threads left may all wait there. The scheduler
issues a control micro-op only when its warp has no SFU, LSU or MMA
micro-op in a collector and, for a BAR, no LSU result outstanding, so here
a control micro-op waits only for older ALU and FMA micro-ops, and an
assertion checks that.

Dispatch keeps its own count of each warp's SFU and LSU micro-ops from the
pick until the result leaves the writeback queue, and holds a micro-op in its
collector while 63 of that unit are outstanding. The issue counts include the
collectors, so this hold never takes effect. We keep it as a second guard,
because SFU micro-ops without a destination take no scoreboard entry and the
limit is their only bound, and the in-flight count in writeback relies on it.
An assertion in dispatch checks that a warp's micro-ops of one unit in
collectors, plus those it counts, stay at or below 63.

Dispatch counts each warp's MMA micro-ops in the same way, with its own
limit of 63.

The ALU and FMA port registers pulse valid for one cycle and have no ready.
The SFU, LSU and MMA port registers hold the micro-op until the unit takes
it. Every port register loads the whole operand bus of the picked collector,
so every port gets whole register rows, inactive lanes included, and a
disabled source or R255 arrives as the zeros its slot was cleared to. A slot
that keeps a reuse copy from the warp's previous micro-op serves only a
source that names the same register in the same position, and every other
slot of the new micro-op is read or cleared at issue.
Control micro-ops go to the divergence unit through an internal valid/ready
port, with the branch condition of each lane taken from source 0.

Scoreboard
----------

Each warp has eight entries. At issue the destination gets an entry with its
pending-write flag set, and each source read from a bank gets an entry with
its pending-read count raised, both sharing an entry that already holds the
same register. A source's count drops when its data is captured in the
collector, and the pending-write flag clears at WB1. An entry is free when
both are clear.

A head is blocked by a read of a register with a pending write, a write to a
register with a pending write, or a write to a register with pending reads.
The last rule keeps a short-latency write from overtaking an older
micro-op whose operand is still waiting in a collector. The free-entry check
counts one entry for the destination and each source, without looking for
entries to share, so it is conservative by at most a few entries.

Writeback
---------

Writeback registers each fixed-latency result with its booked slot and checks
that the warp and destination returned by the unit match the booking. The
result is written under the booked lane mask. SFU, LSU and MMA results
enter one four-entry queue with ready, carrying the lane mask that the unit
echoes, and are written under that mask. Stores and MMA micro-ops without a
destination return a completion, which leaves the queue without a write.
There is one register-file write per cycle.

The three readies come from the queue's fill level and a one-hot priority
pointer, both flops, so no unit's valid reaches another unit's ready. The
port under the pointer needs one free entry, the next one in the order SFU,
LSU, MMA two and the last three. The pointer steps on every cycle except
when its own port offers a result into a full queue. A waiting port thus
comes under the pointer within two cycles with a free entry and is taken in
the third, and an idle port costs the others at most one cycle of its turn.
Results taken together are queued SFU, LSU, MMA. The pointer holds at a
port that waits on a full queue, rather than alternating every cycle as the
two-port queue did, because an alternation gives no bound when the queue
drains in step with it.

Writeback also counts each warp's micro-ops in flight, from issue to their
write, completion or resolution. A draining warp becomes idle when its count
reaches zero, so a warp that exits waits for its MMA results as for its SFU
and LSU ones. The count has 8 bits and stays at or below 206 at full size:
eight in collectors, eight between pick and a fixed-latency write, 63 SFU,
63 LSU and 63 MMA micro-ops, and one control micro-op.

Warp table and events
---------------------

A warp is idle, active, waiting at a CTA barrier, or draining. A launch from
the APB block is checked (busy warp, allocation past the register file, CTA
warp count of zero or above ``NUM_WARPS``, a CTA whose warps are all
launched already) and either
refused with a sticky error or accepted. Each CTA record holds its expected
warp count, the launched, exited and arrived counts. The barrier releases
when the arrived count equals the expected count less the exited count, so
it cannot release before the whole CTA has been launched. A warp that faults
counts as exited once it has drained, and the barrier is checked again then.

Each warp has one pending-event register, because a warp waits for at most
one event at a time. The registers drain round-robin at one event per cycle,
so a barrier release of 16 warps in the same cycle as a fault loses nothing.

APB registers
-------------

The register block completes every transfer in its access phase with no
wait state. It decodes the address into a registered select of one
register, with the alignment, mapping, read-only and strobe checks, and
the access phase uses only that select with the write flag and the data.
The select register loads the decode of the pins in every cycle in which
``PSEL`` is high, in reset as well, and the select of no register in
every other cycle. The protocol keeps the address, direction and strobes
stable from the setup phase to the end of the access phase, so the select
always belongs to the transfer in its access phase, also when a reset
holds the access phase for some cycles or the setup phase fell in reset.
No path then runs from those pins to a register or to the read data in
the access phase. An access phase with ``PSEL`` low in the cycle before
it breaks the protocol, and it ends with ``PSLVERR`` and no effect. The
read data, the error and every write enable are gated by the access
phase, which needs the block out of reset.

A counter's read value is its count plus the charge of the cycle before.
To keep that add off the read path, the counters keep their possible read
values in registers, so the read only picks one.

Divergence, stack build
-----------------------

Each warp has an active mask and a live mask in flops and an eight-entry
stack of ``{pc, mask}`` entries in one RAM shared by all warps, with each
entry's kind (reconvergence or divergent path) in flops.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Micro-op
     - Effect
   * - SSY
     - Pushes a reconvergence entry with the immediate post-dominator pc and
       the active mask.
   * - BRA
     - A uniform branch pushes nothing. A divergent forward branch pushes the
       not-taken path and runs the taken path. A divergent backward branch
       pushes the taken path and runs the fall-through path.
   * - SYNC
     - Pops. The new active mask is the entry's mask ANDed with the live
       mask, and an empty result pops again, one entry per cycle.
   * - EXIT
     - Removes the active threads from the live mask. With live threads left
       it pops like SYNC, otherwise the warp drains and exits.
   * - BAR
     - The warp arrives at its CTA barrier.

The backward-branch rule matters for loops. With ``SSY X; L: body; BRA p, L;
SYNC; X`` and threads that leave after different trip counts, pushing the
not-taken path would leave one entry for each exit and overflow after seven.
Pushing the loop path instead lets the leaving threads reach SYNC at once and
pop back into the loop, so the depth stays at two.

A push onto a full stack, a pop of an empty stack, and a SYNC whose top entry
is a divergent path with no reconvergence entry below it are precise faults.
The faulting micro-op changes nothing.

Divergence, barrier build
-------------------------

Every thread of a warp has its own pc and state. We keep the states as one
mask per state, the thread pcs and the barrier masks all in flops, so a
state change is a few mask operations and every warp's row can be read in
any cycle. The masks of one warp are disjoint and together equal its live
mask, and an exited thread is simply not live.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Register
     - Bits per warp
     - Contents
   * - ``live_r``
     - ``NUM_LANES``
     - Threads that have not exited
   * - ``active_r``
     - ``NUM_LANES``
     - The running group, which is the active mask seen by the scheduler
   * - ``ready_r``
     - ``NUM_LANES``
     - Threads waiting to be elected
   * - ``parked_r``
     - ``NUM_LANES``
     - Threads waiting at a BSYNC
   * - ``park_bar_r``
     - 4 x ``NUM_LANES``
     - The barrier number of each parked thread
   * - ``cta_r``
     - ``NUM_LANES``
     - Threads waiting at the CTA barrier
   * - ``bar_valid_r``
     - 16
     - Valid bit of each convergence barrier
   * - ``elected_r``
     - log2 ``NUM_LANES``
     - The thread that started the running group
   * - ``slots_r``
     - 7
     - Issue slots since the election, saturating at 64
   * - ``bar_mask_r``
     - 16 x ``NUM_LANES``
     - The mask of each convergence barrier
   * - ``pc_r``
     - 32 x ``NUM_LANES``
     - The pc of each thread that is not active

The thread pcs and barrier masks are not reset. We read a barrier mask only
while its valid bit is set and use a pc only for a thread that is not
active. A pc is written whenever its thread leaves the running group and a
mask at every BSSY, so both values were written since the launch.

Requests and answers
~~~~~~~~~~~~~~~~~~~~

A warp has at most one control micro-op in the unit, because dispatch sends
a control micro-op only when nothing else of its warp is in a collector and
the front end fetches nothing of the warp until the answer. The unit
therefore works on many warps at once without any hazard between them. A
request reads only its own warp's state, a later request of another warp
never reads it, and the warp's own next request comes only after the
answer. So no warp's outcome depends on another warp's timing. Assertions
check that a request is never accepted while its warp is in a stage or the
hold register, and that a warp is never launched while it is there or in
the answer register.

A quick request is decided in the cycle of the accept and answered in the
next cycle. The quick requests are a uniform BRA and a BSSY on a barrier
that is not valid, both with a slot count below 64, an EXIT of the last
live threads, an unknown opcode and the first control micro-op of an empty
launch. A BSSY on a barrier that is not valid sets the valid bit and writes
the mask in the accept cycle whether or not it yields, and the last EXIT
clears the warp's live and active masks. Every other request enters the
regroup pipeline: a divergent BRA, BSYNC, BAR, an EXIT that leaves live
threads, a BRA or BSSY that yields, and a BSSY on a valid barrier, which
needs the barrier's mask for the clash check. A yield is never a quick
request, because it elects a new group.

The pcs and barrier masks of a warp can change before its answer is sent
(a BSSY's mask at the accept or in stage 1, the ending group's pcs in stage
1), and its state masks change one cycle before a held answer. None of
this is visible, because nothing of the warp issues until the answer and
only its own requests read these values.

Regroup pipeline
~~~~~~~~~~~~~~~~

The pipeline has four stages of one cycle after the accept, and each stage
holds one request. Every request passes all four and is answered five
cycles after its accept, one more when its answer is held at the port as
described below. The warp's new state is written in the cycle in which
stage 4 registers the answer.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 0, accept
     - The request's effect on the warp is applied to a copy of the warp's
       state, which enters the first stage: the group's threads become
       ready, parked or CTA-waiting, or leave the live mask. The copy also
       holds the previously elected thread, the yield flag, and which lanes
       get a new pc and which pc. The warp's pc row and its 16 barrier
       masks are read through the request's warp number into stage 1.
   * - 1, release
     - Lanes of the ending group get their new pcs, the merged row is
       written back and registered, and the lanes of the merged row away
       from the yield pc are marked. Every barrier with a parked thread is
       checked at once: it releases when it is not valid or when no live
       member of its mask is away from it. A BSSY on a valid barrier does
       its clash check here and writes its mask when there is no clash.
   * - 2, select
     - With no ready thread, the warp arrives at its CTA barrier if every
       live thread waits there, and otherwise the request ends in
       ``FAULT_DEADLOCK``. The pool of the election is the ready threads,
       or at an arrival the CTA-waiting threads. The election's candidate
       step runs on the pool.
   * - 3, pick
     - The first candidate is found with a log-depth priority encoder and
       its pc is taken out of the merged row.
   * - 4, group
     - Every lane of the pool is compared with that pc. The warp's state is
       written (active is the group, ready the rest of the pool, and at an
       arrival no thread waits at the CTA barrier any more) and the answer
       is registered.

At an arrival the answer is ``DIV_BAR`` with the new group's pc, which the
warp table keeps in the warp's pending event until the CTA barrier
releases. For example, with thread 0 of a two-thread warp waiting at the
CTA barrier at pc 21 and thread 0 elected last, a BAR of thread 1 at pc 30
makes the pool threads 0 and 1, elects thread 1, and writes active {1} at
pc 31 and ready {0}, and the warp resumes at 31 when the barrier releases.

A request that does not regroup (a BSSY on a valid barrier that does not
yield, or one that clashes) and a deadlock pass the later stages without
an election and write no state, so a fault changes nothing. The pcs written
in the release stage belong to the ending group's threads, which stay
active after a fault, and the pc of an active thread is not kept.

A release can only follow a BSYNC, which adds parked threads, or an EXIT,
which removes live members. A divergent BRA, BAR and a yield leave every
barrier blocked, because their threads stay live and do not park. We check
all 16 barriers in every release stage anyway, because with the masks in
flops the check costs 16 reductions of ``NUM_LANES`` bits and a single path
for every request keeps the latency fixed. The checks are independent of
each other, since a release makes no thread parked.

The election reads the row from its stage register, so the row passes
through stages 2 to 4 with its request. The candidate step keeps only the
ready threads away from the yield pc when there are any, and then only the
candidates after the previously elected thread when there are any. Two
priority levels in place of a rotator give the wrap-around order. For
example, with ready threads 2, 9 and 20 and thread 9 elected last, thread
20 is elected, and with thread 20 elected last, thread 2 is.

The slot count of a warp counts its issued micro-ops and restarts at each
election. A non-divergent BRA or a BSSY that does not fault yields when the
count has reached 64, which sends the group through the pipeline with the
yield pc.

Answer port
~~~~~~~~~~~

There is one answer per cycle. An answer decided at the accept and the
answer of a request leaving stage 4 can fall in the same cycle, when the
quick request was accepted four cycles after the regroup. The quick answer
then goes out, because its timing is fixed by the specification, and the
regroup's answer waits one cycle in a hold register. While the hold
register is full the port's ready is low, so no quick answer can arrive,
and the held answer goes out first. A regroup answer that leaves stage 4
in that cycle takes the hold register in its turn.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Accept interval
     - One request in every cycle in which no answer is held, and at
       least 5 in any 9 cycles with a request waiting
   * - Answer latency from the accept, quick request
     - 1 cycle
   * - Answer latency from the accept, regroup pipeline
     - 5 cycles, or 6 when held, so 6 at worst
   * - Ready low in a row, out of reset
     - At most 4 cycles, after an answer was held
   * - From valid to answer
     - 10 cycles at worst (4 of ready low and 6)

Ready is low only while an answer is held. The hold register fills only
when a quick request is accepted exactly four cycles after a regroup, and
it stays full while regroups accepted back to back keep arriving from
stage 4. No request is accepted while it is full, so it empties within four
cycles. Assertions check the latency of every request against 6 cycles and
that ready is never low for more than 4 cycles in a row, and the
``div_barrier.accounting`` proof proves both at the proof size, together
with the one-cycle answer of every quick request. The warp's state
is written when its request leaves stage 4, so when its answer is held the
active mask changes one cycle before the answer. The warp has nothing to
issue in that cycle.

Cross-warp cases
~~~~~~~~~~~~~~~~

Per-warp state is written by the accept (a quick BSSY, a last EXIT), by the
release stage (barrier masks, pcs), by stage 4 (the new state), by a
launch and by the issue count. Each writes only its own warp's rows, and by
the rules above these are different warps in any one cycle, so all of them
can write together.

* Two requests are never accepted in one cycle, and the stages hold
  requests of different warps. A BSSY of one warp that writes its barrier
  mask while another warp's release stage reads masks touches a different
  row.
* Two warps of one CTA that arrive at the CTA barrier send their answers
  in different cycles, in the order they leave stage 4, and the warp table
  counts each arrival as its answer comes.
* A launch never finds its warp in the pipeline, because the warp table
  launches only an idle warp and a warp stays busy until its control
  micro-op is resolved. Assertions check this for every stage, the hold
  register and the answer register.
* A reset clears every stage, the hold register, the answer register and
  every warp's state. Ready is low in reset and high in the first cycle
  after it. The assertion on the ready-low run does not count reset
  cycles.

Area and timing
~~~~~~~~~~~~~~~

The thread pcs were in a single-port RAM read twice and written once per
regroup, and the masks in another. One regroup per cycle needs one read
and one write of a pc row in every cycle, and the platform offers only
single-port macros, so we moved both into flops. With a RAM we would also
have to share its one port between the quick BSSY writes, the clash reads
and up to 16 mask reads of an EXIT, with arbitration and a latency that
depends on other warps' traffic. The flops buy the check of every barrier
in one stage and a fixed latency, and they cost area.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Part, full size
     - Bits
     - Area
   * - Thread pcs, replacing four ``fakeram7_64x256`` with 16 of 64 rows
       in use (6,070 um²)
     - 16,384
     - 4,780 um² of flops
   * - Barrier masks, replacing one ``fakeram7_256x32`` (344 um²)
     - 8,192
     - 2,390 um² of flops
   * - Load enables of those flops (the library has no enable flop, so
       each gets a hold multiplexer)
     - 24,576
     - about 3,200 um²
   * - Read multiplexers, 16:1 of 1,024 pc and 512 mask bits
     - 1,536
     - about 2,000 um²
   * - Stage registers (row and masks in stage 1, three row copies, the
       warp copies), loaded every cycle
     - about 6,300
     - about 1,840 um²
   * - In all, against 6,414 um² of macros
     -
     - about 14,200 um²

So the unit grows by about 7,800 um² net, before buffering. The numbers
are estimates from the library's cell areas, and the README gives the
block's measured area.

Each stage keeps to the logic depth of one of the old election steps. The
accept cycle reads the warp's state, pc row and masks through the
request's warp number, which comes straight from dispatch's control
register, so the 16:1 multiplexers and their select buffering start at the
beginning of the cycle. The release stage starts from registers and holds
the barrier reductions (a 4-to-16 decode, a 32-bit reduction and a 16:1
select a lane, about 12 levels) side by side with the merge and a 32-bit
compare. The select stage has the arrival check and the candidate step,
the pick stage the priority encoder and the pc multiplexer, and the group
stage the compares and the write enables of the warp's state.

The unit's worst path runs from the request's warp number in dispatch's
control register through the warp's state to the answer register, which
is the quick answer. The block's worst paths lie outside the unit.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Budget
   * - Bank accesses
     - ALU work uses two reads and one write per micro-op, 2.8 of 4 bank
       cycles at 0.92 issue per cycle. FMA work uses three reads and one
       write, 3.2 of 4 at 0.80.
   * - Collectors
     - Three cycles of occupancy with no conflict, so about three of eight
       are busy at 0.92.
   * - Scoreboard
     - One micro-op needs at most four entries, so two always fit.
   * - Writeback
     - One register-file write per cycle matches one issue per cycle.
   * - Clock
     - Each stage is one 2.5 ns cycle. The longest paths are expected in the
       IS pick and in the RD path (RAM output, merge, crossbar, dispatch
       multiplexer). In the barrier build's divergence unit they are the
       accept cycle's 16:1 reads and the release stage.
   * - Flops at full size
     - About 25 k in collector slots, 17 k in write buffers, 12 k in port
       registers, 6 k in micro-op buffers and 5 k in result capture and
       queues. The barrier build's divergence unit adds about 31 k for the
       thread pcs, the barrier masks and its stage registers.
   * - Divergence, barrier build
     - The divergent kernel of ``perf_divergent`` has about eleven control
       micro-ops in each loop iteration of about 31 issue slots, and about
       seven of them regroup. At 0.90 issue per cycle that is about 0.3
       requests and 0.2 regroups per cycle. The unit takes one request per
       cycle except while an answer is held, and at least 5 in any 9
       cycles. A regroup keeps its warp waiting four or five cycles longer
       than a quick answer, which the other 15 warps cover.
   * - Writeback slots
     - ALU and FMA bookings can collide in mixed code. Dispatch then takes
       another ready collector. Neither performance target mixes the two.

Load-store unit
---------------

The load-store unit (``cws_lsu``) is the first companion block of the issue
stage and plugs onto its LSU port. It takes one warp micro-op at a time,
splits a global micro-op into line accesses against a 32 KB L1 with miss
tracking and a shared micro-op into conflict-free bank accesses, and returns
one result per micro-op. Behind it sits the memory side (L2 and
interconnect), which the testbench models. The unit has its own file list
(``rtl/cws_lsu.f``) with only the common package, the RAM wrapper and its own
units, so it is built, tested and laid out without the issue stage. What is
seen at its ports is in the Load-store unit section of the interface
specification.

LSU units
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``cws_lsu_pkg``
     - Sizes, opcodes and their decode, error causes, the memory port and
       error event structs, the internal records passed between stages and
       the register map.
   * - ``cws_lsu_agu``
     - The accept register, PMT allocation, the per-lane address add, the
       opcode, range and alignment checks, line and bank decode, and store
       byte placement.
   * - ``cws_lsu_coalesce``
     - The global split. Each cycle it takes the lowest remaining lane,
       matches every remaining lane on the same line and emits one line
       access.
   * - ``cws_lsu_shared``
     - The shared split, the banks and the sub-word store
       read-modify-write.
   * - ``cws_lsu_l1``
     - Tags, valid bits, pseudo-LRU, the MSHR file with targets and stale
       flags, the fill buffer, the data array, and store write-through with
       invalidate on hit.
   * - ``cws_lsu_memq``
     - The memory request queue, which holds reads and writes in one order,
       and the response decode into fills and write acknowledges.
   * - ``cws_lsu_pmt``
     - The pending micro-op table: headers, per-lane pending bits, lane
       offsets, load data, write-acknowledge counts, error records, the
       completion FIFO and the result port.
   * - ``cws_lsu_apb_regs``
     - The APB4 registers: configuration, L1 invalidate, error status and
       counters.
   * - ``cws_lsu``
     - Wiring and the stall network.

LSU pipeline
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - A0
     - Accept when a PMT entry is free and the port's skid buffer has room.
       The header goes into the PMT and the operands on to A1.
   * - A1
     - Address add, the checks, the per-lane line number or bank and row,
       and store data placed at its byte position. The lane offsets and the
       first lane fault go into the PMT.
   * - A2
     - The split emits one access per cycle, a line for global micro-ops and
       a conflict-free set of lanes for shared ones, and holds the micro-op
       until its last access leaves. A micro-op with no accessing lane
       emits none.
   * - A3
     - Global load: tag and MSHR lookup, then hit, merge into the live MSHR
       of the line, allocate an MSHR and queue a read, or wait. A bypass
       load always allocates its own MSHR, marked stale. Global store: queue
       one write, invalidate the line on a hit, mark every MSHR of the line
       stale. Shared: bank read or write.
   * - A4
     - L1 data read of the hit row or the fill's data write. Shared bank
       data out.
   * - A5
     - Extract. Each lane takes its word or sub-word from the line or its
       bank, extends it and writes it into its PMT lane, clearing its
       pending bit.

A hit load accepted into an idle unit passes A0 to A5 in six cycles and is
offered on the result port by the seventh.

Accesses pass A3 in acceptance order, and misses and store writes enter the
memory queue in that order, so the memory side sees one order per line for
every warp. This one in-order pipeline is what gives the specification's
memory order. A load behind a store to the same line misses, because the
store invalidated the line, or merges into an MSHR allocated after the
store, because a stale MSHR takes no merge and installs nothing. A fill
already in flight when a store passes therefore answers only older loads.

LSU stall network
~~~~~~~~~~~~~~~~~

The request port's ready and every stage enable come from registered fill
levels. Deciding them from A2's remaining-lane loop and A3's hit and MSHR
decision in the same cycle would leave the issue stage no time to use
ready. Two-entry skid buffers therefore sit at the port and between A2 and
A3. They pass straight through when empty, so they cost no latency, and
their second entry catches the access that was already on its way when the
stage behind it stopped.

A3 is the only stage that waits on a resource. A load access waits for an
MSHR or a target, a miss or a store waits for room in the memory queue, any
access waits while a fill takes the A3 slot, and a shared access
waits one cycle behind a sub-word store's bank write. A4 and A5 never stall,
and the PMT always takes A5's writes. The result port reaches the request
port only through the PMT, whose entries stay allocated until their results
are taken.

A fill waits in a two-entry fill buffer and takes the A3 slot ahead of the
next access, also while that access is waiting. Response ready depends only
on the fill buffer, which never waits on the request queue or the result
port, so the memory side is never blocked by its own backpressure.

L1 and miss handling
~~~~~~~~~~~~~~~~~~~~

Tags, valid bits and pseudo-LRU state are in flops. The data array holds one
line per row (row = set x 4 + way), read at A4 for a hit and written at A4
for a fill. A fill uses A3 in the cycle before, so the two never meet on the
single-port array.

Each MSHR holds its line, up to ``MSHR_TARGETS`` targets (a PMT entry and
the lanes it waits for), and flags for stale, bypass and filled. A load at
A3 merges only into a live MSHR of its line that is neither stale, bypass
nor filled. When the MSHR's fill takes A3 it is marked filled and takes no
more merges, so a later load hits the installed line or allocates a new
MSHR. The fill writes the tag and data row unless the MSHR is stale, a
bypass or an error, or the L1 is disabled. Its targets then pass A5 one per
cycle, each extracting the lanes its PMT entry recorded, since the lane
offsets, sizes and signs sit in the PMT. The MSHR number stays reserved
until its last target has left A5 and frees only then.

We pick the victim way from the invalid ways of the set first and use
pseudo-LRU only when all are valid. A fill whose line is already valid in
its set replaces that way. This can happen only after the L1 was disabled
and enabled again while the line was valid, because a disabled L1 lets a
load miss on a valid line. Without it the set would hold the line twice,
and a later store would invalidate only one copy.

An APB invalidate clears every valid bit and marks every live MSHR stale in
one cycle. An install in that cycle is dropped. With the L1 disabled every
load misses and no fill installs, while merges into live MSHRs continue.
Stores invalidate on a hit and mark MSHRs stale whether the L1 is enabled
or not, so lines kept through a disable stay correct.

Pending micro-op table
~~~~~~~~~~~~~~~~~~~~~~

Each micro-op owns one PMT entry from A0 until its result is taken. The
entry holds the header (warp, pc, destination, mask, decoded opcode), a
pending bit, line or bank offset and size for each lane, the load data row,
the count of write acknowledges outstanding and the error record. A store's
entry counts one write for each line access that leaves A3 and one down for
each acknowledge.

An entry completes when its micro-op has left A2, no lane is pending and no
write acknowledge is outstanding. It then enters the completion FIFO, and the
result port returns completions in that order. The error event is raised
from the entry's record in the cycle its result is taken, and the entry
frees at the same time. The PMT keeps the first error of its micro-op only,
so several errors of one micro-op raise one event.

The PMT's load data (16 entries of ``NUM_LANES`` x 32 bits) is written one
lane group at a time with per-lane write enables, so it is in flops rather
than a RAM.

Shared memory
~~~~~~~~~~~~~

Shared memory has one bank per lane, each 256 words of 32 bits. The split
takes, for each bank, the word of the first remaining lane and serves every
lane on that word, while the others replay in the next cycle. A broadcast
costs nothing and a ``k``-way conflict costs ``k`` cycles of A2.

A sub-word store reads its word at A3, merges its bytes into a one-entry
write-back register, and holds A3 for one cycle while the register writes
the bank. An access to that bank and row in the meantime takes its data
from the register. Without the register, two back-to-back byte stores to
one word would both read the old word, and the second write would drop the
first byte.

LSU RAMs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows x bits
     - Full size
     - Layout size
   * - L1 data, row ``set x 4 + way``
     - 256 x 1,024
     - Four ``fakeram7_256x256`` side by side, each a quarter of the line
     - As full size
   * - Shared memory, one per bank
     - 256 x 32
     - 32 ``fakeram7_256x32``
     - 16 ``fakeram7_256x32``

At the proof size both arrays are below the wrapper's macro threshold and
become flops. Tags, valid bits, replacement state, MSHRs, the PMT and the
memory queue are flops at every size. The L1 data array is not reset, and a
row is read only through a valid tag. Shared memory is not reset either,
and its contents are undefined after reset.

LSU budgets
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Budget
   * - Clock
     - 2.5 ns. The long paths are A1's add and checks, A2's lowest-lane
       pick with the line compare over all lanes and the remaining-mask
       update (a loop that must close in one cycle), A3's four tag compares
       and 16-entry MSHR match, and A5's line-to-lane select.
   * - Flops at full size
     - About 46 k. PMT data 16 k, PMT lane offsets, sizes, pending bits,
       headers and acknowledge counts about 5.5 k, memory queue 4.7 k, MSHRs
       about 3 k, tags about 5 k, pipeline and skid registers about 12 k.
       The front units (A0 to A2, with the port and A2/A3 skid buffers) hold
       about 16,400 flops on their own, above the 12 k for all pipeline and
       skid registers, and this is accepted.
   * - Macros
     - Four for the L1 data and one per shared bank.
   * - Memory port
     - One request per cycle, 128 bytes wide.
   * - Throughput
     - One micro-op per cycle for all-hit 32-bit global loads on one line
       each, and for conflict-free shared loads and 32-bit shared stores.
   * - Misses
     - 16 lines outstanding, with up to four micro-ops merged on each.

Matrix-multiply-accumulate unit
-------------------------------

The matrix-multiply-accumulate unit (``cws_mma``) is the second companion
block of the issue stage and plugs onto its MMA port. Each micro-op brings
an A fragment, a B fragment and a C slice as three register rows and gets
back one D slice. The array has ``L`` / 2 dot-product lanes of 16 products
each, and we run every micro-op through it in two passes on back-to-back
cycles, lanes 0 to ``L`` / 2 - 1 first and the upper half second. That is
256 products per cycle at full size and 128 at the layout size. The unit
has its own file list (``rtl/cws_mma.f``) with only the common package and
its own units, so it is built and tested without the issue stage. What is
seen at its ports is in the Matrix-multiply-accumulate unit section of the
interface specification.

MMA units
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``cws_mma_pkg``
     - Sizes, the opcode record and its decode, error causes, the register
       map, and the internal records passed between units.
   * - ``cws_mma_accept``
     - The request port and its two-entry skid buffer, with ready taken from
       the buffer's registered fill level, and the opcode decode on the way
       in.
   * - ``cws_mma_seq``
     - The pass sequencer. It runs the head of the skid buffer through the
       array in two passes, gathers each dot-product lane's operands, sends
       the pass and micro-op tags down the pipeline and keeps the result
       credit count.
   * - ``cws_mma_dot``
     - One dot-product lane: 16 products of 9 x 9 bits, their compression,
       the add of C and the wrap or clamp. It is instanced ``L`` / 2 times.
   * - ``cws_mma_result``
     - The join register that collects the two halves of a row, the
       four-entry result FIFO whose head is the result port, and the error
       event.
   * - ``cws_mma_apb_regs``
     - The APB4 registers: ID, error status and counters.
   * - ``cws_mma``
     - Wiring.

MMA pipeline
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - M0
     - Accept into the skid buffer when it holds fewer than two micro-ops.
       The opcode is decoded into its fields and an error cause.
   * - M1
     - Pass 0 in one cycle, pass 1 in the next, both read from the head of
       the skid buffer. Operand gather, and the partial products of each
       lane's 16 products compressed into two carry-save rows.
   * - M2
     - The two rows and C are added into an exact 33-bit sum.
   * - M3
     - Wrap or clamp, and the half row with its clamp flags is written into
       the join register. An error micro-op writes zeros.
   * - M4
     - The whole row enters the result FIFO with its header and its count of
       clamped lanes. The FIFO head is the result port.

A micro-op accepted into an idle unit in cycle ``t`` runs its passes in
``t`` + 1 and ``t`` + 2, its second half reaches the join register at the
end of ``t`` + 4, the row enters the FIFO in ``t`` + 5 and it is offered in
``t`` + 6. The skid buffer keeps the micro-op as its head until the second
pass has read it, so the operands are never copied into a pipeline
register.

Operand gather
~~~~~~~~~~~~~~

The gather is fixed wiring plus two small multiplexers. Dot-product lane
``d`` computes output lane ``d`` in pass 0 and ``d + L/2`` in pass 1. Both
lanes have the same ``j`` = ``d`` mod 4, because ``L`` / 2 is a multiple of
four, and they lie in quads ``q`` and ``q + G/2``. The lane therefore takes
its A row (the 16 bytes of its own quad) and its C word through a two-way
multiplexer on the pass. Its B column comes from quad ``S j + s``, which
depends only on the slice, so at full size it is a two-way multiplexer on
the head's slice field and at the layout size it is plain wiring. Every
select comes from a flop (the pass bit and the head's decoded slice), so M1
starts with the select already settled and spends its time on the
products.

Pass sequencer and result credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer has one state bit, set while the second pass is due. When it
is clear and the skid buffer has a head, the head enters M1 as pass 0 if a
result credit is free, and the bit is set. In the next cycle pass 1 runs
unconditionally, the head is popped and the bit clears, so the next head
can start its pass 0 right behind it. The array never idles between two
micro-ops while the result port keeps up.

The credit count is the number of micro-ops in M1 to M4 plus the entries of
the result FIFO. A micro-op takes its credit when it enters M1, tested
against the registered count, and the credit returns in the cycle after its
result is taken. Since every micro-op that holds a credit has a FIFO entry
waiting for it, nothing after M1 ever waits, and the only place a micro-op
waits is the skid buffer. A full skid buffer then holds the request port's
ready low.

The loop from a credit taken at M1 entry to the cycle in which it can be
used again is six cycles (M1 to M4, the FIFO head, and the count update).
At one micro-op every two cycles that is three credits in use, so the
four-entry FIFO keeps one entry of slack. Taking the credit at accept
instead would add the two cycles spent in the skid buffer and use all four
entries, and any further register in the loop would cut the rate.

Dot-product lane
~~~~~~~~~~~~~~~~

Each byte is extended to 9 bits, and the 16 products of a lane are entered
as Baugh-Wooley partial products, 144 rows with the bits of the two sign
rows inverted and one constant row that corrects for the inversion. Twelve
levels of 3:2 counters take them to two rows at the end of M1, and M2 adds
those two rows and C in one 33-bit add. All rows are 33 bits wide and every
carry out of the top bit is dropped, which is exact because the true sum
fits in 33 bits. We keep M1 free of any carry-propagate add on purpose.
Synthesis trades spare time for area down to ripple-carry adders, so a
product written with a multiplier ends M1 in a long ripple chain, while the
counter tree has no slower form.

MMA flops and timing
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Budget
   * - Clock
     - 2.5 ns, with 250 ps of setup margin at full size. M1 holds the
       gather multiplexers and the compression of the 9 x 9 products, M2
       one carry-propagate add, M3 the clamp and the join write, M4 the
       FIFO write.
   * - APB4 read
     - The address, direction and strobes are decoded in the setup phase
       into a one-hot read select and the error and write flags (13 flops).
       The access phase only picks the read value, so no path runs from the
       address to the read data. A counter read still adds the counter's
       pending charge in the access phase.
   * - Array
     - 256 products per cycle at full size and 128 at the layout size.
   * - Flops at full size
     - About 15 k. Skid buffer 2 x 3 x ``L`` x 32 bits (6 k) with its
       headers, pipeline registers about 4 k, join register ``L`` x 32
       bits (1 k) and result FIFO 4 x ``L`` x 32 bits (4 k) with headers.
   * - Macros
     - None.
   * - Issue stage banks
     - An MMA pair reads four registers (A and B once, with reuse, and two
       C slices) and writes two. At 0.45 micro-ops per cycle that is 1.35
       of 4 bank cycles.
