Cuyuni-WS interface specification
=================================

Cuyuni-WS is the issue stage of one GPU shader-core sub-partition. The front
end fills decoded micro-ops into two buffer entries per warp. The block issues
at most one warp micro-op per cycle, reads its operands from the register file
and dispatches it with 32 lanes of operands to the ALU, FMA, SFU or LSU port.
Results come back on the same ports and are written into the register file.
Control micro-ops (branches, reconvergence, exit and the CTA barrier) are
resolved inside the block, which tells the front end where each warp fetches
next through an event channel. Configuration, launch, fault status and
counters sit behind an APB4 slave.

Everything below is seen at the ports of ``cws_top``, with the types of the
package ``cws_pkg``. The RTL is not needed to verify the block.

Clock, reset and sizes
----------------------

The block has one clock ``i_clk`` (400 MHz) and one synchronous active-low
reset ``i_rst_n``. The APB4 slave runs on the same clock and reset, so there
is no reset of one part of the block alone. A define selects the size of the
whole block.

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
   * - ``NUM_LANES`` (threads per warp)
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

The top parameter ``DIVERGENCE`` selects the divergence build. ``DIV_STACK``
(0, the default) is the stack build. ``DIV_BARRIER`` (1) is the barrier build.
The two builds differ only in the divergence rules and in when a warp
arrives at its CTA barrier.

Widths below are given at full size. ``WARP_W`` is ``$clog2(NUM_WARPS)``
(4), ``REG_W`` and ``OPCODE_W`` are 8, ``PC_W`` and ``DATA_W`` are 32, and
``CBAR_W`` is 4. In every packed struct the first field listed is the most
significant.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type or width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset
   * - ``i_uop_valid``
     - in
     - 1
     - A micro-op fill is offered this cycle
   * - ``i_uop_warp``
     - in
     - ``WARP_W``
     - Warp of the fill
   * - ``i_uop``
     - in
     - ``uop_t``
     - The micro-op
   * - ``o_uop_ready``
     - out
     - ``NUM_WARPS``
     - Bit ``w`` is high when warp ``w`` takes a fill
   * - ``o_event_valid``
     - out
     - 1
     - A front-end event this cycle
   * - ``o_event``
     - out
     - ``event_t``
     - The event
   * - ``o_alu_valid``, ``o_fma_valid``
     - out
     - 1
     - A dispatch to the ALU or FMA port this cycle
   * - ``o_alu``, ``o_fma``
     - out
     - ``disp_t``
     - Dispatch header
   * - ``o_alu_operands``, ``o_fma_operands``
     - out
     - ``operands_t``
     - Three source operands of ``NUM_LANES`` x 32 bits
   * - ``i_alu_result_valid``, ``i_fma_result_valid``
     - in
     - 1
     - A fixed-latency result this cycle
   * - ``i_alu_result_warp``, ``i_fma_result_warp``
     - in
     - ``WARP_W``
     - Warp of the result
   * - ``i_alu_result_dst``, ``i_fma_result_dst``
     - in
     - ``REG_W``
     - Destination register of the result
   * - ``i_alu_result_data``, ``i_fma_result_data``
     - in
     - ``row_data_t``
     - ``NUM_LANES`` x 32 bits of result data
   * - ``o_sfu_valid``, ``o_lsu_valid``
     - out
     - 1
     - A dispatch to the SFU or LSU port is offered
   * - ``i_sfu_ready``, ``i_lsu_ready``
     - in
     - 1
     - The unit takes the dispatch
   * - ``o_sfu``, ``o_lsu``
     - out
     - ``disp_t``
     - Dispatch header
   * - ``o_sfu_operands``, ``o_lsu_operands``
     - out
     - ``operands_t``
     - Three source operands
   * - ``i_sfu_result_valid``, ``i_lsu_result_valid``
     - in
     - 1
     - A variable-latency result is offered
   * - ``o_sfu_result_ready``, ``o_lsu_result_ready``
     - out
     - 1
     - The block takes the result
   * - ``i_sfu_result``, ``i_lsu_result``
     - in
     - ``vres_t``
     - Result header
   * - ``i_sfu_result_data``, ``i_lsu_result_data``
     - in
     - ``row_data_t``
     - Result data
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_trace_valid``
     - out
     - 1
     - A micro-op issued this cycle
   * - ``o_trace``
     - out
     - ``trace_t``
     - Issue record

A handshake transfers in a cycle in which valid and ready are both high.
Signals with no ready (events, ALU and FMA dispatch and results, trace) carry
one transfer in every cycle in which valid is high.

Micro-op format
---------------

The front end delivers each micro-op as a ``uop_t`` (150 bits at full size).

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``pc``
     - 32
     - Program counter, counted in micro-ops. The next micro-op is at
       ``pc + 1``.
   * - ``unit``
     - 3
     - ``UNIT_ALU`` 0, ``UNIT_FMA`` 1, ``UNIT_SFU`` 2, ``UNIT_LSU`` 3,
       ``UNIT_CTRL`` 4. Values 5 to 7 fault at issue with
       ``FAULT_BAD_UNIT``.
   * - ``opcode``
     - 8
     - Passed unchanged to the ALU, FMA, SFU and LSU ports, where the unit
       gives it its meaning. For ``UNIT_CTRL`` it selects the control
       operation (see below).
   * - ``dst_en``
     - 1
     - The micro-op writes ``dst``.
   * - ``dst``
     - 8
     - Destination register. R255 means no destination.
   * - ``src_en``
     - 3
     - Bit ``i`` enables source ``i``. A disabled source gives zero on the
       port.
   * - ``reuse``
     - 3
     - Bit ``i`` keeps source ``i`` in its collector for the warp's next
       micro-op. It is a performance hint and never changes a result.
   * - ``src``
     - 3 x 8
     - Source registers. A source of R255 reads as zero in every lane.
   * - ``imm``
     - 32
     - Immediate, passed to the port.
   * - ``target``
     - 32
     - Branch target of a BRA, or the reconvergence pc of an SSY.
   * - ``barrier``
     - 4
     - Convergence barrier number (barrier build).

Control opcodes on ``UNIT_CTRL``:

.. list-table::
   :header-rows: 1

   * - Opcode
     - Value
     - Build
   * - ``CTRL_BRA``
     - 0
     - both
   * - ``CTRL_SSY``
     - 1
     - stack
   * - ``CTRL_SYNC``
     - 2
     - stack
   * - ``CTRL_EXIT``
     - 3
     - both
   * - ``CTRL_BAR``
     - 4
     - both
   * - ``CTRL_BSSY``
     - 5
     - barrier
   * - ``CTRL_BSYNC``
     - 6
     - barrier

Any other control opcode, and an opcode of the other build, faults at issue
with ``FAULT_BAD_CTRL``.

Registers and faults at issue
-----------------------------

Each warp owns registers R0 to R(size - 1) from its launch allocation. A
source or destination that is present and is at or above the size, other than
R255, faults at issue with ``FAULT_REG_RANGE``. A faulting micro-op is not
issued and not traced. When several faults apply, ``FAULT_BAD_UNIT`` comes
first, then ``FAULT_BAD_CTRL``, then ``FAULT_REG_RANGE``. Register contents
are undefined after reset and after a launch, and software writes a register
before it reads it.

For example, a warp launched with 16 registers can use R0 to R15 and R255. A
micro-op reading R16 faults and the warp drains.

Lane masks
----------

Every micro-op issues with its warp's current active mask. ALU and FMA results
are written only into the lanes of the dispatched mask. SFU and LSU results
are written into the lanes of the mask that the unit returns, which must be
the dispatched mask. Every other lane of the register keeps its value.

Micro-op fill
-------------

A fill is taken when ``i_uop_valid`` and ``o_uop_ready[i_uop_warp]`` are both
high. At most one fill is offered per cycle, and each warp has two buffer
entries. ``o_uop_ready[w]`` is low in each of these cases:

* warp ``w`` is idle or draining, or its LAUNCH event has not been sent yet,
* from the cycle after a control micro-op of ``w`` is taken until the cycle
  after the RESUME event of ``w`` is sent (after EXIT and FAULT it stays low),
* both buffer entries of ``w`` are full,
* ``i_rst_n`` is low.

The front end must stop sending a warp's micro-ops after a control micro-op
and restart at the pc of the RESUME event. A fill to a warp in the cycle in
which the warp is flushed by a fault or an exit is dropped.

Execution ports
---------------

Each dispatch carries a ``disp_t`` header and an ``operands_t`` payload.

.. list-table::
   :header-rows: 1

   * - ``disp_t`` field
     - Width
     - Meaning
   * - ``warp``
     - ``WARP_W``
     - Warp number
   * - ``opcode``
     - 8
     - Opcode of the micro-op
   * - ``imm``
     - 32
     - Immediate
   * - ``dst_en``
     - 1
     - The dispatch returns a register value. It is 0 when the micro-op has
       no destination or its destination is R255.
   * - ``dst``
     - 8
     - Destination register
   * - ``mask``
     - ``NUM_LANES``
     - Active mask
   * - ``pc``
     - 32
     - pc of the micro-op

``operands_t`` is indexed ``[source][lane][bit]`` with 3 sources of
``NUM_LANES`` x 32 bits. A disabled source and a source of R255 are zero.

The ALU and FMA ports have no ready, and the unit takes every dispatch. Valid
is high for one cycle per dispatch. For every dispatch with ``dst_en`` = 1 the
unit returns exactly one result, exactly 4 cycles (ALU) or 6 cycles (FMA)
after the dispatch cycle. A dispatch in cycle D thus has its ALU result valid
in cycle D + 4 with the dispatch's warp and ``dst``. A dispatch with
``dst_en`` = 0 returns nothing. The lane mask of the write comes from the
block's own record of the dispatch.

The SFU and LSU ports use valid and ready, and a dispatch stays on the port
until it is taken. Every SFU and LSU dispatch returns exactly one result on
``i_sfu_result_valid`` and ``o_sfu_result_ready`` (the LSU likewise), whether
it has a destination or not. A store and any other micro-op with ``dst_en`` =
0 returns a completion with ``dst_en`` = 0, whose data is ignored. Results
return in any order.

.. list-table::
   :header-rows: 1

   * - ``vres_t`` field
     - Width
     - Meaning
   * - ``warp``
     - ``WARP_W``
     - Warp of the dispatch
   * - ``dst_en``
     - 1
     - Echo of the dispatch
   * - ``dst``
     - 8
     - Echo of the dispatch
   * - ``mask``
     - ``NUM_LANES``
     - Echo of the dispatched mask, the lanes that are written

The LSU must perform one warp's requests in the order in which it receives
them. A store is complete, and visible to every later load of any warp, when
its completion is returned.

Micro-ops may be dispatched out of program order, across warps and within a
warp, with three exceptions:

* a warp's LSU micro-ops are dispatched in program order,
* a control micro-op is dispatched only after every older micro-op of its warp,
* a BAR is dispatched only after every LSU micro-op of its warp has returned
  its result, and in the barrier build an EXIT too, because an EXIT can
  complete its warp's arrival at the CTA barrier.

Execution units must share the block's reset and must never return a result
for a dispatch made before a reset, because the block cannot tell such a
result from a new one.

Outstanding limit
~~~~~~~~~~~~~~~~~

A warp can have at most 63 SFU micro-ops and at most 63 LSU micro-ops in the
block. Each unit has its own count per warp, and every micro-op of the unit
is counted, with a destination or without. A micro-op counts from the cycle
after its issue cycle up to and including the cycle in which its result or
completion leaves the block's result queue. A result taken in cycle T leaves
the queue in T + 1 at the earliest. A completion without a destination
leaves in T + 1 when no older result waits in the queue, and a result with a
destination waits further for a cycle with no ALU or FMA write and a free
write-buffer entry in its bank.

The limit holds the micro-op at issue, so it waits in its warp's buffer and
takes no collector. A warp's SFU micro-op can issue in cycle t + 1 only if
the warp's SFU count in cycle t, plus one when the warp issues an SFU
micro-op in cycle t, is below 63, and the same holds for the LSU. A warp
whose head is held shows cause 3 (scoreboard) in the stall counters. The
micro-ops of other warps issue and dispatch as usual, and so do the warp's
own micro-ops that issued before the held one. Because a warp issues in
program order, nothing behind the held micro-op issues either.

As a result, the following bounds hold at every cycle, for each warp and
for the SFU and the LSU alike.

* The warp's micro-ops of the unit issued so far (``o_trace_valid``), less
  the warp's results of the unit taken so far, are at most 63.
* The warp's dispatches offered on the unit's port, less its results taken,
  are at most 63.
* The warp's micro-ops of the unit that wait in collectors (issued and not
  yet offered on the port) number at most 63 less the warp's micro-ops of
  the unit that have been offered and whose results have not yet left the
  result queue. A warp with 63 offered and no result taken therefore has
  none of them in a collector.

Dispatch checks the same limit again and holds a warp's micro-op in its
collector while the warp has 63 of that unit outstanding from dispatch,
which the issue rule never lets happen.

For example, take an SFU that keeps ``i_sfu_ready`` high and returns no
result, and a warp with 64 SFU micro-ops without a destination (micro-ops
with a destination are held earlier by the scoreboard's eight entries). The
first 63 issue and are dispatched. The 64th stays in the warp's buffer as
its head, and from the cycle after the 63rd is offered none of the warp's
micro-ops sits in a collector. Other warps keep issuing and dispatching
through all eight collectors. When the SFU returns one result of the warp in
cycle T, with no other result in the block, the result leaves the queue in
T + 1, the count is 62 in T + 2, the 64th issues in T + 3 and it is offered
on the port in T + 6 when nothing else conflicts. Cycle T + 2 is charged to
cause 5 when no other warp issues.

The limit does not stop micro-ops for a port that refuses its dispatches
from waiting in collectors. While the unit keeps its ready low, such
micro-ops of one warp or of several can fill every collector.

Front-end events
----------------

``o_event_valid`` is high for one cycle per event, and there is no ready.

.. list-table::
   :header-rows: 1

   * - ``event_t`` field
     - Width
     - Meaning
   * - ``kind``
     - 2
     - Event kind
   * - ``warp``
     - ``WARP_W``
     - Warp
   * - ``pc``
     - 32
     - pc, as in the table below
   * - ``cause``
     - 4
     - Fault cause (``fault_e``), 0 for other kinds

.. list-table::
   :header-rows: 1

   * - Kind
     - Sent when
     - ``pc``
     - ``cause``
   * - ``EVT_LAUNCH`` 0
     - A launch was accepted.
     - Launch pc
     - 0
   * - ``EVT_RESUME`` 1
     - A control micro-op was resolved and the warp goes on (in the stack
       build any but BAR, in the barrier build also a BAR after which other
       threads go on, with the next group), or a CTA barrier released the
       warp.
     - Next fetch pc
     - 0
   * - ``EVT_EXIT`` 2
     - The warp's last live threads executed EXIT.
     - 0
     - 0
   * - ``EVT_FAULT`` 3
     - A fault.
     - pc of the faulting micro-op
     - Fault cause

Each warp has one pending-event register. Events are sent one per cycle,
round-robin over the warps with a pending event, so several events raised in
one cycle are all sent in later cycles. The order among warps is free. The
events of one warp come in the order of its micro-ops, and a warp never has
two events pending. After EXIT or FAULT no further event comes for the warp
until it is launched again.

.. list-table::
   :header-rows: 1

   * - Fault cause
     - Value
     - Raised by
   * - ``FAULT_REG_RANGE``
     - 1
     - A register outside the warp's allocation, at issue
   * - ``FAULT_BAD_UNIT``
     - 2
     - Unit 5 to 7, at issue
   * - ``FAULT_BAD_CTRL``
     - 3
     - An unknown control opcode, at issue
   * - ``FAULT_STACK_OVER``
     - 4
     - A push onto a full reconvergence stack (stack build)
   * - ``FAULT_STACK_UNDER``
     - 5
     - A pop of an empty stack (stack build)
   * - ``FAULT_ORPHAN_SYNC``
     - 6
     - A SYNC that would orphan threads (stack build)
   * - ``FAULT_DEADLOCK``
     - 7
     - No runnable thread (barrier build)
   * - ``FAULT_BARRIER_CLASH``
     - 8
     - A BSSY on a barrier still in use (barrier build)

Issue trace and timing
----------------------

``o_trace_valid`` is high with ``o_trace`` (``warp``, ``pc``, ``mask``) in the
issue cycle of every issued micro-op, control micro-ops included. The issue
cycle is the cycle in which ``o_trace_valid`` is high for the micro-op. Its
dispatch cycle is the first cycle in which the port's valid is high for it.
With no conflict (a free collector, no bank conflict, a free writeback slot
and write credit, and a free port) the dispatch cycle is the issue cycle plus
3.

At most one micro-op issues and at most one is dispatched per cycle. One warp
can issue on consecutive cycles when its second micro-op does not depend on
its first (no RAW, WAW or WAR between them). A micro-op that depends on a
fixed-latency result can issue in the cycle after the result's writeback,
which is the result cycle plus 2. For example, an ALU result valid in cycle R
lets a dependent micro-op issue in cycle R + 2.

Scheduling
----------

``POLICY`` selects the pick. Greedy-then-oldest (0, the reset value) keeps
the last issuing warp while it can issue and otherwise picks the eldest warp
by launch order. Loose round-robin (1) picks the first ready warp after the
last issuer in warp-number order. A write to ``POLICY`` takes effect from the
pick in the cycle after the APB access phase. Under round-robin a warp that
is ready continuously issues within ``NUM_WARPS`` issue cycles.

Warp life
---------

A launch makes the warp active, with the active mask and the live mask both
equal to the launch thread mask, and a LAUNCH event follows. The warp becomes
draining when EXIT leaves no live thread or when it faults. It becomes idle
when everything it issued has completed (every result written and every SFU
and LSU result returned) and its last event has been sent. An idle warp can
be launched again.

Divergence in the stack build
-----------------------------

Each warp holds an active mask, a live mask and a stack of 8 entries of
``{pc, mask, kind}``, where the kind is divergent or reconvergence. In the
rules below T is the set of taken lanes among the active lanes. Lane ``i`` of
a BRA is taken when source 0 of lane ``i`` is non-zero. A BRA with
``src_en[0]`` = 0 is taken by every active lane, and a BRA whose source 0 is
R255 is taken by none.

.. list-table::
   :header-rows: 1

   * - Micro-op
     - Effect
     - RESUME pc
   * - BRA, T equal to the active mask
     - No change
     - ``target``
   * - BRA, T empty
     - No change
     - pc + 1
   * - BRA, divergent, forward (``target`` > pc)
     - Push ``{pc + 1, active & ~T, divergent}``, then active = T
     - ``target``
   * - BRA, divergent, backward (``target`` <= pc)
     - Push ``{target, T, divergent}``, then active = active & ~T
     - pc + 1
   * - SSY
     - Push ``{target, active, reconvergence}``
     - pc + 1
   * - SYNC
     - Pop and set active = entry mask & live. While that is empty, pop
       again.
     - pc of the last popped entry
   * - EXIT
     - live = live & ~active. With no live thread left the warp sends EXIT
       and drains. Otherwise it pops as SYNC does.
     - pc of the last popped entry
   * - BAR
     - The warp arrives at its CTA barrier. The masks do not change.
     - pc + 1, when the barrier releases

A backward divergent branch stacks the taken path and runs the fall-through
path first, so a loop whose threads leave after different trip counts does
not deepen the stack with every iteration.

Faults are precise. The faulting control micro-op changes no state, and the
warp gets a FAULT event with the micro-op's pc and drains.

.. list-table::
   :header-rows: 1

   * - Case
     - Cause
   * - Push onto a full stack (8 entries)
     - ``FAULT_STACK_OVER``
   * - SYNC on an empty stack, or a pop that runs the stack empty with no
       active thread
     - ``FAULT_STACK_UNDER``
   * - SYNC whose top entry is divergent with no reconvergence entry below it
     - ``FAULT_ORPHAN_SYNC``

At every cycle the active threads, together with the stacked threads ANDed
with the live mask, equal the live threads.

Divergence in the barrier build
-------------------------------

The barrier build gives every thread its own pc and runs one thread group of
a warp at a time. A group is a set of threads at one pc. The group's threads
are the warp's active mask, every micro-op issues with that mask, and the
front end fetches at the group's pc. When the group cannot go on as one (it
diverges, waits at a barrier, exits or yields), the block elects the next
group from the threads that are ready and sends its pc as a RESUME event.
Reconvergence is explicit: software marks a region with BSSY ``n``, which
records the threads that enter it in convergence barrier ``n``, and BSYNC
``n`` at the region's end, where those threads wait for each other.

Warp state
~~~~~~~~~~

Each warp holds a live mask, and for every thread a pc and one of five
states.

.. list-table::
   :header-rows: 1

   * - Thread state
     - Meaning
   * - active
     - In the running group
   * - ready
     - Can run, waits to be elected, at its own pc
   * - parked at ``n``
     - Waits at BSYNC ``n`` for the other members of barrier ``n``
   * - waiting at the CTA barrier
     - Executed BAR, waits for its warp's CTA barrier
   * - exited
     - Executed EXIT, or was not in the launch mask (not live)

At every cycle the active, ready, parked and CTA-waiting threads are disjoint
and together equal the live threads. A control micro-op changes the states
of its warp all at once, when its answer is sent. A thread's pc is kept only
while it is not active. An active thread is at the group's pc, which is the pc of the
micro-op the group issues next.

Each warp also holds 16 convergence barriers, each a valid bit and a thread
mask, the elected thread (the thread whose number started the running group)
and a slot count (micro-ops issued since the group was elected, counting up
to 64).

A launch makes every thread of the launch mask active and every other thread
exited, clears every barrier's valid bit and the slot count, and makes the
lowest-numbered thread of the launch mask the elected thread (thread 0 for an
empty mask). A warp with no live thread, which only a launch with an empty
mask gives, sends EXIT at its first control micro-op (an unknown opcode
faults at issue before it gets there).

Control micro-ops
~~~~~~~~~~~~~~~~~

In the table A is the active mask, P the micro-op's pc and T the taken lanes,
as in the stack build (lane ``i`` is taken when it is active and source 0 of
lane ``i`` is non-zero, every active lane for ``src_en[0]`` = 0, none for
source R255). "Continues" means the group stays as it is and the warp gets
RESUME at the given pc. "Regroup" means the group ends and the next group is
elected as described below.

.. list-table::
   :header-rows: 1

   * - Micro-op
     - Effect
   * - BRA, T equal to A (uniform taken or unconditional)
     - Continues at ``target``
   * - BRA, T empty (uniform not taken)
     - Continues at P + 1
   * - BRA, divergent
     - Threads of T become ready at ``target``, threads of A & ~T ready at
       P + 1. Regroup. This holds for forward and backward branches alike.
   * - BSSY ``n``
     - Barrier ``n`` becomes valid with mask A. Continues at P + 1.
   * - BSYNC ``n``
     - The threads of A are parked at ``n`` with pc P + 1. Regroup.
   * - BAR
     - The threads of A wait at the CTA barrier with pc P + 1. Regroup.
   * - EXIT
     - The threads of A exit and leave the live mask. With no live thread
       left the warp sends EXIT and drains. Otherwise regroup.

The ``barrier`` field of the micro-op names ``n``. BSSY and BSYNC ignore the
branch condition. SSY and SYNC do not exist in this build and fault at issue
with ``FAULT_BAD_CTRL``, as BSSY and BSYNC do in the stack build.

Paths that can be live together must use different barrier numbers. A BSSY
``n`` while barrier ``n`` is valid and has a live member outside A faults
with ``FAULT_BARRIER_CLASH`` and changes nothing. A BSSY on a valid barrier
whose live members are all in A (a loop that enters the region again) simply
sets the new mask. Note that this holds only when every live member enters
again: a loop that some members leave before the next BSSY faults. Nested
regions must use different numbers even when all members are active, because
the inner BSYNC would clear the outer barrier.

Groups reach the code after a divergent loop one after another. A region
there that one group can still be inside when the next group enters it (for
example a region after a lock hand-off, entered by the old holder after it
passed the lock) faults with ``FAULT_BARRIER_CLASH``. Software closes such a
region before it passes the lock, or uses one barrier number per group.

Rotation
~~~~~~~~

Every issued micro-op of the warp adds one to its slot count. When the count
has reached 64 at the resolution of a control micro-op (the count includes
that micro-op), the group yields at that micro-op if it would otherwise
continue: a BRA that is not divergent, or a BSSY that does not fault, first
takes its effect, then every active thread becomes ready at the pc at which
the group would have continued (the yield pc), and the warp regroups. A
micro-op that regroups anyway does not yield. The slot count restarts at 0
whenever a group is elected, and it is not reset while a group continues.

Regroup
~~~~~~~

A regroup runs three steps on the warp.

1. Release. Every barrier ``n`` at which some thread is parked is checked.
   It releases when it is not valid, or when every live member of its mask
   is parked at ``n``. A release makes every thread parked at ``n`` ready,
   at its own pc (its BSYNC's pc + 1), and clears the valid bit of ``n``.
   An exited member no longer counts, so an EXIT can complete a barrier.
   A release makes no thread parked, so one pass over the barriers is enough.
2. CTA arrival. If no thread is ready and every live thread waits at the CTA
   barrier, the warp arrives at its CTA barrier. Its waiting threads are made
   ready at their own pcs, the next group is elected from them at once as in
   step 3, and the warp waits. When the CTA barrier releases, the warp gets
   RESUME with that group's pc. If no thread is ready and the warp does not
   arrive, the warp faults with ``FAULT_DEADLOCK`` at P.
3. Election. The candidates are the ready threads. After a yield, if some
   ready thread has a pc other than the yield pc, the candidates are only
   the ready threads at other pcs. The elected thread is the first candidate
   after the previously elected thread in thread order, wrapping around, so
   the previously elected thread itself comes last. The new group is every
   ready thread at the elected thread's pc, and the warp gets RESUME at that
   pc. The elected thread is stored for the next election, and the slot
   count restarts.

A group reaches a BAR in part or in whole. The threads that reach it wait,
and the warp goes on with other ready threads (a RESUME at the next group's
pc) until none is left. Threads
that reach different BAR micro-ops all wait for the same CTA barrier.

A yielding group is elected again only when no thread at another pc is
ready, so a spin lock whose holder is ready always makes progress. Because
the election starts after the previously elected thread and never passes a
candidate, a ready thread at another pc is elected within ``NUM_LANES`` - 1
elections. A group runs at least 64 issue slots before it yields, and at
most 63 + L, where L is the longest run of micro-ops up to and including a
control micro-op. A holder that parks at a BSYNC before it releases the
lock, while the other members of that barrier spin on the lock, never runs
again. The warp then spins without end and no fault is raised, because the
block cannot tell this from a long wait, so software places no BSYNC between
a lock's acquire and its release.

Example
~~~~~~~

A warp of 8 threads runs this code, with R1 non-zero in threads 0 to 3.

.. code-block:: none

   10  BSSY   B0
   11  BRA    R1, 14
   12  (else path)
   13  BRA    15          (unconditional)
   14  (then path)
   15  BSYNC  B0
   16  (after the region)

The launch at pc 10 makes threads 0 to 7 active with thread 0 elected. BSSY
sets B0 to 0xFF and the warp resumes at 11. The BRA diverges: threads 0 to 3
become ready at 14 and threads 4 to 7 at 12. The first ready thread after
thread 0 is thread 1, so threads 0 to 3 run at 14 with thread 1 elected. At
15 they park at B0, which still waits for threads 4 to 7. The first ready
thread after thread 1 is thread 4, so threads 4 to 7 run at 12, branch
uniformly to 15 and park. Now B0 releases all 8 threads at 16, and the
first ready thread after thread 4 is thread 5, so the whole warp runs on at
16 with thread 5 elected. The issue trace shows (10, 0xFF), (11, 0xFF),
(14, 0x0F), (15, 0x0F), (12, 0xF0), (13, 0xF0), (15, 0xF0), (16, 0xFF).

Faults
~~~~~~

Control faults are precise. The faulting micro-op changes no state, and the
warp gets a FAULT event with the micro-op's pc and drains.

.. list-table::
   :header-rows: 1

   * - Case
     - Cause
   * - BSSY on a valid barrier with a live member outside the group
     - ``FAULT_BARRIER_CLASH``
   * - A regroup that finds no ready thread while the warp does not arrive
       at its CTA barrier
     - ``FAULT_DEADLOCK``, with the pc of the micro-op that ended the group

For example, threads 0 to 3 park at BSYNC B0 while threads 4 to 7, members
of B0 too, park at BSYNC B1 whose members include threads 0 to 3. Neither
barrier can release, and the warp faults with ``FAULT_DEADLOCK``. A warp
whose threads all wait at BSYNC or BAR with at least one at BSYNC faults the
same way, because it can never arrive at its CTA barrier.

Meeting on one warp
~~~~~~~~~~~~~~~~~~~

A regroup runs over a few cycles and handles one warp at a time. Control
micro-ops of other warps wait in their collectors until it ends, and the
front end sees only the later RESUME. A regroup cannot meet a launch of its
own warp, because the warp is active and the launch is refused as busy. It
cannot meet a fault at issue of its own warp, because the control micro-op is
the warp's youngest and nothing else of the warp is in its buffer. A CTA
release never finds the warp in a regroup, because a warp arrives only at the
end of its regroup. A fault of another warp, a launch of another warp and a
CTA release of other warps in the cycle of a regroup's answer each take
effect, and their events are sent one per cycle. A reset ends every regroup
and clears every warp's state, barriers included.

CTA barrier
-----------

A launch assigns the warp to a CTA (id 0 to ``NUM_WARPS`` - 1) and gives the
CTA's warp count. The first launch into an inactive CTA opens it with
expected = the warp count, and the CTA closes when as many warps as expected
have exited. In the stack build a warp arrives when it executes BAR, on any
of its paths. In the barrier build a warp arrives when every live thread
waits at a BAR, reached by one group or by several at different times. The
barrier releases when arrived = expected - exited and arrived > 0, and every
waiting warp then gets RESUME, at pc + 1 of its BAR in the stack build and at
the pc of the group elected at its arrival in the barrier build. Because the
expected count includes warps not yet launched, a barrier cannot release
before the whole CTA has been launched. A warp that faults counts as exited
from its CTA once it has drained, and the barrier is evaluated again then, so
a fault never leaves the rest of the CTA waiting.

APB4 registers
--------------

The APB4 slave has a 12-bit byte address and 32-bit data and runs with zero
wait states. ``o_pready`` is 1 outside reset and 0 while ``i_rst_n`` is low.
``PPROT`` is ignored. ``o_pslverr`` is raised, and the access has no effect,
for an unmapped address, an address that is not word aligned, a write to a
read-only register, and a write with ``PSTRB`` other than ``4'b1111``. A read
of a write-only register returns 0 without error.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - [31:8] block code 0x435753 (``CWS`` in ASCII), [7:4] major release,
       [3:0] minor release. Release 1.0 reads 0x43575310.
   * - 0x004
     - ``CONFIG``
     - RO
     - [7:0] ``NUM_WARPS``, [15:8] ``NUM_LANES``, [19:16] ``NUM_BANKS``,
       [23:20] ``NUM_COLLECTORS``, [24] ``DIVERGENCE`` (0 stack, 1 barrier)
   * - 0x008
     - ``POLICY``
     - RW
     - [0] 0 greedy-then-oldest (reset value), 1 loose round-robin
   * - 0x010
     - ``LAUNCH_PC``
     - RW
     - [31:0] launch pc
   * - 0x014
     - ``LAUNCH_MASK``
     - RW
     - [``NUM_LANES`` - 1:0] thread mask
   * - 0x018
     - ``LAUNCH_CFG``
     - RW
     - [3:0] warp, [11:8] CTA id, [20:16] CTA warp count
   * - 0x01C
     - ``LAUNCH_ALLOC``
     - RW
     - [6:0] register base and [22:16] register count, both in steps of 8
       registers
   * - 0x020
     - ``LAUNCH_CMD``
     - WO
     - [0] write 1 to launch with the descriptor above
   * - 0x024
     - ``LAUNCH_ERR``
     - RW1C
     - [0] sticky launch error, [6:4] cause of the first refused launch,
       [11:8] its warp. Writing 1 to [0] clears the register.
   * - 0x028
     - ``WARP_STATUS``
     - RO
     - [2w+1:2w] state of warp w: 0 idle, 1 active, 2 waiting at a CTA
       barrier, 3 draining
   * - 0x030
     - ``FAULT_STATUS``
     - RW1C
     - [0] valid, [7:4] warp, [11:8] cause of the first fault since clear.
       Writing 1 to [0] clears ``FAULT_STATUS``, ``FAULT_PC`` and
       ``FAULT_COUNT``.
   * - 0x034
     - ``FAULT_PC``
     - RO
     - [31:0] pc of the first fault
   * - 0x038
     - ``FAULT_COUNT``
     - RO
     - [31:0] faults since clear, the first included, saturating
   * - 0x040
     - ``COUNTER_CTRL``
     - WO
     - [0] write 1 to clear ``CYCLE_COUNT``, ``ISSUE_COUNT`` and every
       ``STALL_COUNT``
   * - 0x044
     - ``CYCLE_COUNT``
     - RO
     - [31:0] cycles since reset or clear, wrapping
   * - 0x048
     - ``ISSUE_COUNT``
     - RO
     - [31:0] issued micro-ops, wrapping
   * - 0x050 + 4k
     - ``STALL_COUNT[k]``
     - RO
     - [31:0] cycles without issue charged to cause k, for k = 0 to 5

Launch
~~~~~~

A write of 1 to ``LAUNCH_CMD[0]`` launches the warp described by
``LAUNCH_PC``, ``LAUNCH_MASK``, ``LAUNCH_CFG`` and ``LAUNCH_ALLOC``. The launch
is checked in this order, and the first check that fails gives the cause in
``LAUNCH_ERR``:

.. list-table::
   :header-rows: 1

   * - Cause
     - Value
     - Refused when
   * - busy
     - 1
     - The warp is not idle.
   * - allocation
     - 2
     - base + count is more than 64 steps, or count is more than 32 steps.
   * - CTA count
     - 3
     - The CTA warp count is 0 or more than ``NUM_WARPS``.
   * - CTA full
     - 4
     - The CTA is open and already has its warp count launched.

The launch is checked and takes effect in the cycle after the access
phase of the write, and ``LAUNCH_ERR`` shows a refusal from the cycle after
that, so a read that follows the write as the next APB transfer sees it.
A refused launch sets ``LAUNCH_ERR`` and changes nothing else. The descriptor
registers keep their values after a launch, accepted or refused. A register
count of 0 is allowed, and every access of that warp to a register other
than R255 then faults.
Overlap between the allocations of two warps is not checked.

Counters
~~~~~~~~

Every cycle after reset or clear adds one to ``CYCLE_COUNT`` and one either to
``ISSUE_COUNT`` (a micro-op issued) or to exactly one ``STALL_COUNT``. A clear
written in the access phase takes effect in that cycle, and the next cycle
counts from zero. A cycle without issue is charged to the highest cause that
any warp shows. ``CYCLE_COUNT``, ``ISSUE_COUNT`` and every ``STALL_COUNT``
wrap from 0xFFFFFFFF to 0, and ``FAULT_COUNT`` stays at 0xFFFFFFFF.

.. list-table::
   :header-rows: 1

   * - k
     - Cause
     - Shown when
   * - 0
     - idle
     - No warp is active.
   * - 1
     - waiting
     - A warp waits at a CTA barrier.
   * - 2
     - buffer empty
     - An active warp has no micro-op, including one waiting for a control
       resolution.
   * - 3
     - scoreboard
     - A warp's head is blocked by a dependency, by a full scoreboard, by
       its unit's outstanding limit or by a fault at issue.
   * - 4
     - collector
     - A head could issue but no collector is free.
   * - 5
     - pipeline
     - A head could issue and a collector is free, but the one-cycle
       eligibility lag held it.

Cause 5 comes from the scheduler deciding one cycle ahead which warps may
issue. A warp may issue in cycle t only if in cycle t - 1 it was active and
either

* it did not issue, and its head was ready, or
* it issued, and the micro-op behind the head was already in its buffer, was
  ready counting the scoreboard entries that both need and counting the
  issuing micro-op toward the outstanding limit, and had no RAW, WAW or WAR
  with the issuing micro-op.

A head is ready when its warp is active and the head has no dependency on
the scoreboard, finds enough free scoreboard entries, is not held by the
outstanding limit (see Outstanding limit) and has no fault at issue. A head that is ready in cycle t without meeting either rule in cycle
t - 1 can issue in t + 1 at the earliest. In a cycle t with a collector free
and some head ready, no micro-op issues, and the cycle is charged to cause 5,
exactly when no ready head met either rule in cycle t - 1. These are the
usual ways a head becomes ready, each with the cycle it is charged when no
other warp issues:

.. list-table::
   :header-rows: 1

   * - The head becomes ready through
     - Charged cycle
     - Issue at the earliest
   * - A fill into an empty buffer, taken in cycle F
     - F + 1
     - F + 2
   * - A fill taken in cycle I, in which the warp issues its only buffered
       micro-op
     - I + 1
     - I + 2
   * - An ALU or FMA result valid in cycle R that clears the head's last
       dependency
     - R + 1
     - R + 2
   * - An SFU or LSU result that leaves the result queue in cycle Q and
       brings the warp's count for the head's unit below 63
     - Q + 1
     - Q + 2

A RESUME event and a barrier release leave the buffer empty, so the warp's
next head comes through the first row.

For example, launch one warp and, once its LAUNCH event has been sent and
with no other warp active, fill one ALU micro-op with no destination and no
sources. The fill is taken in cycle F, which counts as cause 2 (buffer
empty). Cycle F + 1 counts as cause 5, the micro-op issues in F + 2, and the
cycles after it count as cause 2 again. ``STALL_COUNT[5]`` thus rises by
exactly one. A warp alone that is offered an independent micro-op in every
cycle issues in a repeating pattern of two issue cycles and one cause 5
cycle, because its buffer takes no fill while both entries are full.

Fault status
~~~~~~~~~~~~

``FAULT_STATUS`` and ``FAULT_PC`` hold the first fault after reset or clear.
``FAULT_COUNT`` counts every fault. A fault is recorded when its FAULT event
is sent, and a FAULT event on ``o_event`` in cycle E shows in the registers
from cycle E + 1. The first fault is thus the one whose event is sent first,
which is not always the one raised first, because the event channel sends
pending events round-robin over the warps.

Faults of different warps can be raised in one cycle, for example a fault at
issue of one warp and a fault of another warp's control micro-op in the
divergence unit. Each warp then gets its own FAULT event, the events are sent
one per cycle, both warps drain and become idle, ``FAULT_STATUS`` and
``FAULT_PC`` hold the fault whose event is sent first, and ``FAULT_COUNT``
rises by two. Two faults of one warp in one cycle cannot happen. A control
micro-op is always the youngest micro-op of its warp, because the warp takes
no fill after it until its RESUME event. While the divergence unit resolves
it, the warp therefore has nothing left to issue, and nothing that could
fault at issue.

Reset
-----

While ``i_rst_n`` is low every ready output (``o_uop_ready``,
``o_sfu_result_ready``, ``o_lsu_result_ready`` and ``o_pready``) is low, every
valid output is low from the first clock edge in reset, and arriving results
are ignored. Reset ends every warp, so all warps are idle, and drops every
micro-op in flight. It clears the counters, the fault and launch status and
the policy, and leaves register contents undefined. A reset can come in any
cycle, in the middle of traffic included.

In the first cycle after reset an APB access is accepted. A fill is not taken
in that cycle, because no warp is active and every ``o_uop_ready`` bit is
low. The result inputs must be idle.

Requests meeting on one resource
--------------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two events in one cycle
     - Both are held and sent in later cycles, one per cycle.
   * - A launch and an exit of the same warp
     - The launch is refused as busy until the warp is idle, which happens
       only after its EXIT event has been sent.
   * - A write and a read of one register-file row in one cycle
     - The read returns the value before the write. The scoreboard never lets
       a warp depend on this.
   * - A result and a write-buffer drain on one bank
     - The write buffer takes the result and the drain uses the RAM, so both
       go ahead.
   * - An APB write to ``POLICY`` during issue
     - The pick in the cycle of the access phase uses the old policy, and the
       next pick uses the new one.
   * - A CTA release and a fault in the same CTA in one cycle
     - The faulted warp is not counted as exited until it has drained. The
       release happens when arrived = expected - exited holds.
   * - A fault and a branch resolution of different warps in one cycle
     - Both events are sent.
   * - A fault at issue and a divergence-unit fault of different warps in one
       cycle
     - Both warps get a FAULT event, one per cycle in the event channel's
       round-robin order, and both drain and become idle. ``FAULT_STATUS``
       and ``FAULT_PC`` hold the fault whose event is sent first, and
       ``FAULT_COUNT`` counts both.
   * - A fault at issue and a divergence-unit fault of the same warp in one
       cycle
     - Cannot happen, because the warp has nothing to issue while its
       control micro-op is being resolved (see Fault status).
   * - A ``LAUNCH_CMD`` write while the LAUNCH event of an earlier launch is
       still pending for another warp
     - The launch is accepted.
   * - A fill to a warp in the cycle in which it is flushed by a fault or an
       exit
     - The fill is dropped.
