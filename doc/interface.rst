Cuyuni-WS interface specification
=================================

Cuyuni-WS is the issue stage of one GPU shader-core sub-partition. The front
end fills decoded micro-ops into two buffer entries per warp. The block issues
at most one warp micro-op per cycle, reads its operands from the register file
and dispatches it with 32 lanes of operands to the ALU, FMA, SFU, LSU or MMA
(matrix-multiply-accumulate) port.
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
   * - ``o_sfu_valid``, ``o_lsu_valid``, ``o_mma_valid``
     - out
     - 1
     - A dispatch to the SFU, LSU or MMA port is offered
   * - ``i_sfu_ready``, ``i_lsu_ready``, ``i_mma_ready``
     - in
     - 1
     - The unit takes the dispatch
   * - ``o_sfu``, ``o_lsu``, ``o_mma``
     - out
     - ``disp_t``
     - Dispatch header
   * - ``o_sfu_operands``, ``o_lsu_operands``, ``o_mma_operands``
     - out
     - ``operands_t``
     - Three source operands
   * - ``i_sfu_result_valid``, ``i_lsu_result_valid``,
       ``i_mma_result_valid``
     - in
     - 1
     - A variable-latency result is offered
   * - ``o_sfu_result_ready``, ``o_lsu_result_ready``,
       ``o_mma_result_ready``
     - out
     - 1
     - The block takes the result
   * - ``i_sfu_result``, ``i_lsu_result``, ``i_mma_result``
     - in
     - ``vres_t``
     - Result header
   * - ``i_sfu_result_data``, ``i_lsu_result_data``, ``i_mma_result_data``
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
       ``UNIT_CTRL`` 4, ``UNIT_MMA`` 5. Values 6 and 7 fault at issue with
       ``FAULT_BAD_UNIT``.
   * - ``opcode``
     - 8
     - Passed unchanged to the ALU, FMA, SFU, LSU and MMA ports, where the unit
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

Register ``r`` of warp ``w`` sits in bank ``(r + w) mod NUM_BANKS``. The bank
matters only for timing: sources in one bank are read in different cycles.

For example, a warp launched with 16 registers can use R0 to R15 and R255. A
micro-op reading R16 faults and the warp drains.

Lane masks
----------

Every micro-op issues with its warp's current active mask. ALU and FMA results
are written only into the lanes of the dispatched mask. SFU, LSU and MMA results
are written into the lanes of the mask that the unit returns, which must be
the dispatched mask. Every other lane of the register keeps its value.

Micro-op fill
-------------

A fill is taken when ``i_uop_valid`` and ``o_uop_ready[i_uop_warp]`` are both
high. At most one fill is offered per cycle, and each warp has two buffer
entries. ``o_uop_ready[w]`` is low in each of these cases:

* warp ``w`` is idle or draining,
* from the launch of ``w`` up to and including the cycle in which its LAUNCH
  event is on ``o_event``,
* from the cycle after a control micro-op of ``w`` is taken up to and
  including the cycle in which the RESUME event of ``w`` is on ``o_event``
  (after EXIT and FAULT it stays low),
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
``NUM_LANES`` x 32 bits. The same two rules hold on all five ports.

* An enabled source other than R255 arrives as the whole register row,
  lanes 0 to ``NUM_LANES`` - 1, whatever the dispatch mask holds. A lane
  outside the mask carries that lane of the register just as an active lane
  does, which is the value of the warp's latest earlier write to the lane in
  program order (undefined if the lane was never written since the launch).
* A disabled source (its ``src_en`` bit low) and a source of R255 arrive as
  zeros in every lane.

The second rule also holds when the micro-op takes a collector whose slot
still holds a row that the warp's previous micro-op kept with its reuse bit.
A kept row serves only an enabled source of the same register in the same
source position, and every other slot is read from its bank or cleared. For
example, an FMA with reuse set on all three sources, followed by an MMA of
the same warp with ``src2`` disabled, gives the MMA port zeros in every lane
of source 2, although the collector's third slot held the FMA's third
source.

The ALU and FMA ports have no ready, and the unit takes every dispatch. Valid
is high for one cycle per dispatch. For every dispatch with ``dst_en`` = 1 the
unit returns exactly one result, exactly 4 cycles (ALU) or 6 cycles (FMA)
after the dispatch cycle. A dispatch in cycle D thus has its ALU result valid
in cycle D + 4 with the dispatch's warp and ``dst``. A dispatch with
``dst_en`` = 0 returns nothing. The lane mask of the write comes from the
block's own record of the dispatch.

The SFU, LSU and MMA ports use valid and ready, and a dispatch stays on the
port until it is taken. Every SFU, LSU and MMA dispatch returns exactly one
result on ``i_sfu_result_valid`` and ``o_sfu_result_ready`` (the LSU and MMA
likewise), whether it has a destination or not. A store and any other
micro-op with ``dst_en`` = 0 returns a completion with ``dst_en`` = 0, whose
data is ignored. Results return in any order.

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

A warp can have at most 63 SFU micro-ops, at most 63 LSU micro-ops and at
most 63 MMA micro-ops in the block. Each of the three units has its own
count per warp, and every micro-op of the unit is counted, with a
destination or without. A micro-op counts from the cycle after its issue
cycle up to and including the cycle in which its result or completion
leaves the block's result queue. A result taken in cycle T leaves the queue
in T + 1 at the earliest. A completion without a destination leaves in
T + 1 when no older result waits in the queue, and a result with a
destination waits further for a cycle with no ALU or FMA write and a free
write-buffer entry in its bank.

The limit holds the micro-op at issue, so it waits in its warp's buffer and
takes no collector. A warp's micro-op of one of the three units can issue in
cycle t + 1 only if the warp's count for that unit in cycle t, plus one when
the warp issues a micro-op of the same unit in cycle t, is below 63. A warp
whose head is held shows cause 3 (scoreboard) in the stall counters. The
micro-ops of other warps issue and dispatch as usual, and so do the warp's
own micro-ops that issued before the held one. Because a warp issues in
program order, nothing behind the held micro-op issues either.

As a result, the following bounds hold at every cycle, for each warp and
for the SFU, the LSU and the MMA alike.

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
through the collectors that the caps leave them (see Collector caps). When
the SFU returns one result of the warp in cycle T, with no other result in
the block, the result leaves the queue in T + 1, the count is 62 in T + 2,
the 64th issues in T + 3 and it is offered on the port in T + 6 when nothing
else conflicts. Cycle T + 2 is charged to cause 5 when no other warp issues.

The MMA follows the same rule with the same cycles. An MMA micro-op reads
up to three sources, and "nothing else conflicts" includes its own reads,
which must fall in different banks to be made in one cycle. The 64th MMA of
a warp at its limit, with a completion taken in cycle T as above and its
enabled sources in three different banks (or disabled, R255 or served from
a reuse copy), issues in T + 3 and is offered on the MMA port in T + 6.
Each further source in a bank already read for it, other than the same
register, delays the offer by one cycle.

The limit does not stop micro-ops for a port that refuses its dispatches
from waiting in collectors, up to the collector caps. While the SFU keeps
its ready low, SFU micro-ops of one warp or of several hold up to
``UNIT_COLL_CAP`` collectors, and the collectors that the caps keep free go
to the other units.

Result queue
~~~~~~~~~~~~

SFU, LSU and MMA results enter one result queue of four entries, and the
queue writes them into the register file one at a time in queue order. The
three result readies depend only on the number of results the queue holds
and on a priority pointer, both registered, and never on a result valid in
the same cycle. The pointer names the SFU, LSU or MMA port and is SFU after
reset. With F free entries at the start of a cycle (four less the results
held), the ports are ready as follows, counting in the circular order SFU,
LSU, MMA from the pointer:

* the port the pointer names is ready when F is at least 1,
* the port after it is ready when F is at least 2,
* the third port is ready when F is at least 3.

The pointer moves to the next port in that order at the end of every cycle,
except a cycle in which the port it names offers a result and F is 0, when
it stays. Results taken in one cycle enter the queue in the order SFU, LSU,
MMA, whatever the pointer names, and are written in that order.

So no port waits for ever. In every cycle with F at least 1, the pointer
either moves one port closer to a waiting result or names its port, which
is then ready. A result offered on a port is therefore taken at the latest
in the third cycle of its offer in which F is at least 1, and at most three
results of the other two ports are taken while it waits. F does not stay 0
for ever, because once the queue's head has waited 16 cycles the block
dispatches no ALU or FMA micro-op with a destination until the head is
written, so the head's bank soon has a free write-buffer entry.

.. list-table::
   :header-rows: 1

   * - Results offered in one cycle, pointer at SFU
     - F
     - Taken in that cycle
   * - SFU, LSU and MMA
     - 3 or 4
     - All three, queued SFU, LSU, MMA
   * - SFU, LSU and MMA
     - 2
     - SFU and LSU. The pointer moves to LSU and the MMA waits.
   * - LSU and MMA
     - 2
     - LSU. The pointer moves to LSU.
   * - SFU, LSU and MMA
     - 1
     - SFU. The pointer moves to LSU.
   * - SFU and MMA
     - 0
     - None. The pointer stays at SFU.
   * - LSU and MMA
     - 0
     - None. The pointer moves to LSU.

With the pointer at another port the table holds with the ports renamed in
circular order. For example, with the pointer at MMA and F = 2, results on
all three ports take the MMA and the SFU, queued SFU then MMA, and the LSU
waits.

Collector caps
~~~~~~~~~~~~~~

An SFU, LSU or MMA micro-op can wait in its collector for as long as its
unit keeps ready low. Two caps keep collectors for the ALU, FMA and control
micro-ops. ALU and FMA micro-ops wait in a collector only for their
operands and a writeback slot, and a control micro-op only for its operands,
older ALU and FMA micro-ops of its warp and the divergence unit, because it
sits out longer waits at issue (see Control micro-ops at issue).

.. list-table::
   :header-rows: 1

   * - Cap
     - Bounds
     - Full and layout size
     - Proof size
   * - ``UNIT_COLL_CAP``
     - Collectors held by the micro-ops of one of the SFU, LSU and MMA ports
       (``NUM_COLLECTORS`` / 2, and 1 at the proof size)
     - 4
     - 1
   * - ``VAR_COLL_CAP``
     - Collectors held by SFU, LSU and MMA micro-ops together
       (``NUM_COLLECTORS`` - 2, and 1 at the proof size, where two
       collectors leave no room for that rule)
     - 6
     - 1

In every cycle at least ``NUM_COLLECTORS`` - ``VAR_COLL_CAP`` collectors, 2
at the full and layout sizes and 1 at the proof size, hold no SFU, LSU or
MMA micro-op.

A micro-op holds its collector from the cycle after its issue cycle up to
and including the cycle before its dispatch cycle. An SFU micro-op can issue
in cycle t only if in cycle t fewer than ``UNIT_COLL_CAP`` SFU micro-ops
hold a collector and fewer than ``VAR_COLL_CAP`` SFU, LSU and MMA micro-ops
together hold one, and the same holds for LSU and MMA micro-ops. The counts
cover the micro-ops issued before cycle t, so the check has no lag. A
micro-op over a cap waits at issue as its warp's head and never takes a
collector. Its warp shows cause 4 (collector) in the stall counters when the
head is otherwise ready, and cause 3 when the head is also blocked by the
scoreboard or the outstanding limit. A head with a fault at issue is never
over a cap, and it is reported as any faulting head is. The caps never hold
ALU, FMA or control micro-ops.

A micro-op no longer counts in its dispatch cycle D, and its collector is
free from D, so a capped head that is otherwise ready can issue in cycle D.

For example, at full size with ``i_sfu_ready`` held low, warps 0 to 5 each
have one SFU micro-op ready and no other work. The first to reach dispatch
is offered on the SFU port, where it stays. The next four wait in
collectors, and the last is over the SFU cap and stays in its buffer. The
cycles in which nothing issues are charged to cause 4. When the SFU takes
the offered micro-op in cycle T, the oldest waiting one is offered in
T + 1, and the capped micro-op issues in T + 1. With four LSU micro-ops and
two SFU micro-ops waiting, an MMA micro-op is over ``VAR_COLL_CAP`` and
waits, while ALU and FMA micro-ops of every warp go on through the two
collectors that are left.

Control micro-ops at issue
~~~~~~~~~~~~~~~~~~~~~~~~~~

A control micro-op is dispatched only after every older micro-op of its
warp, and a BAR, or an EXIT in the barrier build, only once its warp's LSU
micro-ops have completed. The waits that a port or memory can stretch
without bound happen at issue, with the control micro-op as its warp's
head, so it never holds a collector while its warp's stores sit behind a
refusing port or slow memory:

* A control head can issue in cycle t only if in cycle t - 1 no SFU, LSU or
  MMA micro-op of its warp held a collector, that is from the cycle after
  the dispatch cycle D of the warp's last such micro-op.
* A BAR, or an EXIT in the barrier build, can issue in cycle t only if in
  addition its warp's LSU count (see Outstanding limit) was zero in cycle
  t - 1. When the warp's last LSU result leaves the result queue in cycle Q,
  the count is zero from Q + 1 and the control micro-op can issue from
  Q + 2.
* A control micro-op right behind an SFU, LSU or MMA micro-op of its warp
  is never the second of two micro-ops that the warp issues on consecutive
  cycles.

While a control head waits for either, its warp shows cause 3. Behind ALU
and FMA micro-ops of its warp a control micro-op issues as any micro-op
does and waits for them in its collector.

For example, with ``i_lsu_ready`` held low, take warps 0 to 4 each with a
store followed by EXIT, and warps 5 to 15 with ALU work and branches. One
store is offered on the LSU port and four wait in collectors, the LSU's
``UNIT_COLL_CAP``. The EXITs of the four warps whose stores wait in
collectors wait in their buffers. In the stack build the EXIT of the warp
whose store is on the port issues and its warp drains, and in the barrier
build that EXIT waits for the store's completion. The ALU and control
micro-ops of warps 5 to 15 go on through the four collectors that are left.
With stores that are taken but whose completions are slow, BARs behind
them wait in the same way and hold no collector.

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
     - Unit 6 or 7, at issue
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
3. The collector caps act before issue (see Collector caps), so they never
delay a dispatch after its issue.

At most one micro-op issues and at most one is dispatched per cycle. One warp
can issue on consecutive cycles when its second micro-op does not depend on
its first (no RAW, WAW or WAR between them) and is not a control micro-op
behind an SFU, LSU or MMA micro-op (see Control micro-ops at issue). A micro-op that depends on a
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
is ready continuously, and whose head is over no collector cap, issues within
``NUM_WARPS`` issue cycles.

Warp life
---------

A launch makes the warp active, with the active mask and the live mask both
equal to the launch thread mask, and a LAUNCH event follows. The warp becomes
draining when EXIT leaves no live thread or when it faults. A warp with no
live thread, which only a launch with an empty mask gives, sends EXIT at its
first control micro-op that does not fault at issue. A warp becomes idle
when everything it issued has completed (every result written and every
SFU, LSU and MMA result returned) and its last event has been sent. An idle
warp can be launched again.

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
       and drains. Otherwise it pops as SYNC does. EXIT does not check the
       orphan rule (``FAULT_ORPHAN_SYNC``).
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
of its warp all at once, at the latest in the cycle in which its answer is
sent, and the warp issues nothing between the control micro-op and its
answer. A thread's pc is kept only
while it is not active. An active thread is at the group's pc, which is the pc of the
micro-op the group issues next.

Each warp also holds 16 convergence barriers, each a valid bit and a thread
mask, the elected thread (the thread whose number started the running group)
and a slot count (micro-ops issued since the group was elected, counting up
to 64).

A launch makes every thread of the launch mask active and every other thread
exited, clears every barrier's valid bit and the slot count, and makes the
lowest-numbered thread of the launch mask the elected thread (thread 0 for an
empty mask).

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

Regroups of different warps overlap, and each works only on its own warp, so
no warp's outcome depends on the timing of another warp's control micro-ops.
The order in which two warps get their answers is free. A uniform BRA, a
BSSY on a barrier that is not valid and does not yield, and an EXIT of the
last live threads are answered in the cycle after the divergence unit takes
them, and a regroup a few cycles later. A regroup cannot meet a launch of
its own warp, because the warp is active and the launch is refused as busy.
It cannot meet a fault at issue of its own warp, because the control
micro-op is the warp's youngest and nothing else of the warp is in its
buffer. A CTA release never finds the warp in a regroup, because a warp
arrives only at the end of its regroup. A fault of another warp, a launch of
another warp and a CTA release of other warps in the cycle of a regroup's
answer each take effect, and their events are sent one per cycle. Two warps
of one CTA whose regroups overlap arrive in the order of their answers, and
the barrier releases once the last of them has arrived. A reset ends every
regroup and clears every warp's state, barriers included.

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
read-only register, and a write with ``PSTRB`` other than ``4'b1111``. An
access phase with ``PSEL`` low in the cycle before it breaks the protocol, and
it ends with ``o_pslverr`` and has no effect. A read of a write-only register
returns 0 without error. Fields not listed read 0 and ignore writes.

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
       [3:0] minor release. Release 1.1 reads 0x43575311.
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
     - [0] write 1 to clear ``CYCLE_COUNT``, ``ISSUE_COUNT``,
       ``READ_COUNT`` and every ``STALL_COUNT``
   * - 0x044
     - ``CYCLE_COUNT``
     - RO
     - [31:0] cycles since reset or clear, wrapping
   * - 0x048
     - ``ISSUE_COUNT``
     - RO
     - [31:0] issued micro-ops, wrapping
   * - 0x04C
     - ``READ_COUNT``
     - RO
     - [31:0] register rows read from the banks for operands, wrapping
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

The launch is checked in the cycle after the access phase of the write, and
the warp is active from the cycle after that, when ``LAUNCH_ERR`` shows a
refusal. A read that follows the write as the next APB transfer therefore
sees the outcome. A refused launch sets ``LAUNCH_ERR`` and changes nothing
else. In a launch into an open CTA the warp count is checked as above and
otherwise ignored. The descriptor registers keep their values after a
launch, accepted or refused. A register count of 0 is allowed, and every
access of that warp to a register other than R255 then faults.
Overlap between the allocations of two warps is not checked.

Counters
~~~~~~~~

Every cycle after reset or clear adds one to ``CYCLE_COUNT`` and one either to
``ISSUE_COUNT`` (a micro-op issued) or to exactly one ``STALL_COUNT``. A read
whose access phase is in cycle C counts the cycles, issues and stalls before
C. A clear written in the access phase takes effect in that cycle, and the
next cycle counts from zero. A cycle without issue is charged to the highest
cause that any warp shows. ``CYCLE_COUNT``, ``ISSUE_COUNT``, ``READ_COUNT``
and every ``STALL_COUNT`` wrap from 0xFFFFFFFF to 0, and ``FAULT_COUNT``
stays at 0xFFFFFFFF.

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
       its unit's outstanding limit or by a fault at issue, or it is a
       control micro-op that waits for its warp (see Control micro-ops at
       issue).
   * - 4
     - collector
     - A head could issue but no collector is free, or its micro-op is over
       a collector cap (see Collector caps).
   * - 5
     - pipeline
     - A head could issue, is over no collector cap and a collector is
       free, but the one-cycle eligibility lag held it.

Cause 5 comes from the scheduler deciding one cycle ahead which warps may
issue. A warp may issue in cycle t only if in cycle t - 1 it was active and
either

* it did not issue, and its head was ready, or
* it issued, and the micro-op behind the head was already in its buffer, was
  ready counting the scoreboard entries that both need and counting the
  issuing micro-op toward the outstanding limit, had no RAW, WAW or WAR
  with the issuing micro-op, and was not a control micro-op behind an SFU,
  LSU or MMA micro-op.

A head is ready when its warp is active and the head has no dependency on
the scoreboard, finds enough free scoreboard entries, is not held by the
outstanding limit (see Outstanding limit), has no fault at issue and, as a
control micro-op, does not wait for its warp (see Control micro-ops at
issue). A head that is ready in cycle t without meeting either rule in cycle
t - 1 can issue in t + 1 at the earliest. In a cycle t with a collector free
and some head ready, no micro-op issues, and the cycle is charged to cause 5,
exactly when some ready head is over no collector cap and no such head met
either rule in cycle t - 1. The caps are checked in cycle t itself and
play no part in the rules above. These are the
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
   * - An SFU, LSU or MMA result that leaves the result queue in cycle Q
       and brings the warp's count for the head's unit below 63
     - Q + 1
     - Q + 2
   * - For a control head, the dispatch in cycle D of the last SFU, LSU or
       MMA micro-op of its warp in a collector
     - D
     - D + 1
   * - For a BAR, or an EXIT in the barrier build, the warp's last LSU
       result leaving the result queue in cycle Q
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

``READ_COUNT`` adds one for every register row read from a bank for the
operands of a micro-op, control micro-ops included. A source takes a read
when it is enabled, is not R255 and is not served from a reuse copy, and
sources of one micro-op that name the same register share one read, which
counts once. A micro-op's reads are made after its issue cycle and before
its dispatch cycle, so a read of ``READ_COUNT`` whose access phase is in
cycle C counts the reads of every micro-op dispatched at or before C and of
no micro-op issued after C. ``COUNTER_CTRL`` clears it with the other
counters.

A source is served from a reuse copy when the warp's micro-op issued just
before it named the same register in the same source position with that
reuse bit set, and the earlier micro-op was dispatched at or before the
later one's issue cycle, so the later one takes the collector the earlier
one left. The copy is lost when the warp is launched, exits or faults, when
the warp writes that register, and when another warp's micro-op takes the
collector. Another warp takes a collector that holds reuse copies only when
no other collector is free.

For example, a warp issues an MMA with A, B and C in R0, R1 and R2 and
reuse set on sources 0 and 1, and once the MMA has been dispatched, a
second MMA with A, B and C in R0, R1 and R3. ``READ_COUNT`` rises by four:
three reads for the first micro-op and one (R3) for the second. Had the
second issued before the first's dispatch cycle, it would have taken
another collector and read all three sources, and the count would rise by
six.

Fault status
~~~~~~~~~~~~

``FAULT_STATUS`` and ``FAULT_PC`` hold the first fault after reset or clear.
``FAULT_COUNT`` counts every fault. A fault is recorded when its FAULT event
is sent, and a FAULT event on ``o_event`` in cycle E shows in the registers
from cycle E + 1. The first fault is thus the one whose event is sent first,
which is not always the one raised first, because the event channel sends
pending events round-robin over the warps. A clear whose access phase is in
the cycle of a FAULT event starts the new record with that fault.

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
``o_sfu_result_ready``, ``o_lsu_result_ready``, ``o_mma_result_ready`` and
``o_pready``) is low, every
valid output is low from the first clock edge in reset, and arriving results
are ignored. Reset ends every warp, so all warps are idle, and drops every
micro-op in flight. It clears the counters, the fault and launch status and
the policy, and leaves register contents undefined. A reset can come in any
cycle, in the middle of traffic included.

In the first cycle after reset an APB access is accepted, also when its
setup phase fell in reset, and a transfer whose access phase reset held with
``o_pready`` low completes there with the outcome of its own address. A fill is not taken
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
   * - SFU, LSU and MMA results offered in one cycle
     - The ports are ready as the result queue's free entries and priority
       pointer allow (see Result queue). Results taken in one cycle enter
       the queue in the order SFU, LSU, MMA, and no port waits past the
       third cycle of its offer with a free entry.
   * - Variable-latency micro-ops of several warps and units meeting on the
       collectors while their ports refuse them
     - At most ``UNIT_COLL_CAP`` collectors hold micro-ops of one of the
       SFU, LSU and MMA ports and at most ``VAR_COLL_CAP`` hold them all
       together. A micro-op over a cap waits at issue (cause 4, or cause 3
       when it is also blocked by the scoreboard or the limit).
   * - The dispatch of an SFU, LSU or MMA micro-op in cycle D and a head
       held by a collector cap that the micro-op counted toward
     - The head can issue in cycle D.
   * - A control head and older SFU, LSU or MMA micro-ops of its warp in
       collectors, or LSU micro-ops of its warp counted (BAR, and EXIT in
       the barrier build)
     - The control head waits at issue (cause 3). It can issue from D + 1,
       where D is the dispatch cycle of the last of those micro-ops, and a
       BAR (or barrier-build EXIT) not before Q + 2, where Q is the cycle in
       which the warp's last LSU result leaves the result queue.

Load-store unit
---------------

The load-store unit (``cws_lsu``) sits on the issue stage's LSU port. It
takes one warp micro-op at a time with ``NUM_LANES`` lane addresses, serves
global accesses through an L1 data cache with miss tracking and shared
accesses from a banked scratchpad (shared memory) with bank-conflict replay,
and returns exactly one result for every micro-op. Global lines are read from
and written to the memory side (L2 and interconnect), which is a testbench
model. Configuration, L1 control, error status and counters sit behind the
unit's own APB4 slave.

The unit builds and runs without the issue stage. Everything in this section
is seen at the ports of ``cws_lsu``, with the types of ``cws_pkg`` and
``cws_lsu_pkg``, and the RTL is not needed to verify the unit.

Clock, reset and sizes
~~~~~~~~~~~~~~~~~~~~~~

The unit has one clock ``i_clk`` and one synchronous active-low reset
``i_rst_n``, both shared with the issue stage and the memory side. The define
that sizes the issue stage sizes the unit too.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Layout (``CWS_SIZE_LAYOUT``)
     - Proofs (``CWS_SIZE_PROOF``)
   * - ``NUM_LANES``
     - 32
     - 16
     - 4
   * - ``WARP_W`` (warp number width)
     - 4
     - 3
     - 2
   * - ``LINE_BYTES``
     - 128
     - 128
     - 16
   * - ``L1_WAYS`` x ``L1_SETS``
     - 4 x 64 (32 KB)
     - 4 x 64 (32 KB)
     - 2 x 2 (64 bytes)
   * - ``NUM_MSHRS`` x ``MSHR_TARGETS``
     - 16 x 4
     - 16 x 4
     - 2 x 2
   * - ``PMT_ENTRIES`` (micro-ops held)
     - 16
     - 16
     - 2
   * - ``MEMQ_ENTRIES`` (memory request queue)
     - 4
     - 4
     - 2
   * - ``SHARED_BANKS`` x ``SHARED_ROWS`` (32-bit words)
     - 32 x 256
     - 16 x 256
     - 4 x 4
   * - ``SHARED_BYTES``
     - 32,768
     - 16,384
     - 64

Widths below are given at full size. Addresses are 32 bits.
``LINE_OFFSET_W`` is log2 ``LINE_BYTES`` (7), ``LINE_ADDR_W`` is 32 -
``LINE_OFFSET_W`` (25), ``MEM_ID_W`` is the larger of log2 ``NUM_MSHRS`` and
log2 ``PMT_ENTRIES`` (4), and ``LANE_W`` is log2 ``NUM_LANES`` (5). As in the
issue stage, the first field listed in a packed struct is the most
significant.

The top parameter ``COUNTER_W`` (``LSU_COUNTER_W``, 32 by default) sets the
width of the event counters and of ``ERR_COUNT``, which read zero-extended.

Ports
~~~~~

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
   * - ``i_req_valid``
     - in
     - 1
     - A micro-op is offered (the issue stage's ``o_lsu_valid``)
   * - ``o_req_ready``
     - out
     - 1
     - The unit takes the micro-op (the issue stage's ``i_lsu_ready``)
   * - ``i_req``
     - in
     - ``cws_pkg::disp_t``
     - Dispatch header (the issue stage's ``o_lsu``)
   * - ``i_req_operands``
     - in
     - ``cws_pkg::operands_t``
     - Source 0 is the lane address base, source 1 the store data, source 2
       is ignored (the issue stage's ``o_lsu_operands``)
   * - ``o_result_valid``
     - out
     - 1
     - A result is offered (the issue stage's ``i_lsu_result_valid``)
   * - ``i_result_ready``
     - in
     - 1
     - The result is taken (the issue stage's ``o_lsu_result_ready``)
   * - ``o_result``
     - out
     - ``cws_pkg::vres_t``
     - Result header (the issue stage's ``i_lsu_result``)
   * - ``o_result_data``
     - out
     - ``cws_pkg::row_data_t``
     - Load data, lane ``l`` in row lane ``l`` (the issue stage's
       ``i_lsu_result_data``)
   * - ``o_mem_req_valid``
     - out
     - 1
     - A memory request is offered
   * - ``i_mem_req_ready``
     - in
     - 1
     - The memory side takes the request
   * - ``o_mem_req``
     - out
     - ``mem_req_t``
     - Line read or line write
   * - ``i_mem_resp_valid``
     - in
     - 1
     - A memory response is offered
   * - ``o_mem_resp_ready``
     - out
     - 1
     - The unit takes the response
   * - ``i_mem_resp``
     - in
     - ``mem_resp_t``
     - Read data or write acknowledge
   * - ``o_error_valid``
     - out
     - 1
     - An error event this cycle
   * - ``o_error``
     - out
     - ``lsu_error_t``
     - The error event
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

The request and result ports have the types of the issue stage's LSU port,
so the unit connects to ``cws_top`` signal for signal.

A handshake transfers in a cycle in which valid and ready are both high. Once
the unit raises ``o_result_valid`` or ``o_mem_req_valid`` it keeps the valid
and the payload unchanged until the transfer or a reset. The issue stage does the same
on the request port and the memory side on the response port. The unit's
``o_req_ready`` and ``o_mem_resp_ready`` depend only on registered state and
``i_rst_n``, never on another input in the same cycle. The error event has no
ready and carries one event in every cycle in which ``o_error_valid`` is
high.

Micro-op fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Use in the unit
   * - ``i_req.warp``
     - Returned in the result and in the error event
   * - ``i_req.opcode``
     - Operation, from the opcode table below
   * - ``i_req.imm``
     - Added to every lane's address base
   * - ``i_req.dst_en``, ``i_req.dst``
     - Returned unchanged in the result
   * - ``i_req.mask``
     - Active lanes. Only these lanes access memory. Returned unchanged in
       the result.
   * - ``i_req.pc``
     - Returned in the error event and ``ERR_PC``
   * - ``i_req_operands[0][l]``
     - Address base of lane ``l``
   * - ``i_req_operands[1][l]``
     - Store data of lane ``l``
   * - ``i_req_operands[2]``
     - Ignored

Opcodes
~~~~~~~

The opcode's bits [1:0] give the access size (0 for 8 bits, 1 for 16, 2 for
32), bit 2 asks for sign extension, bit 3 marks a store, bit 4 the shared
space and bit 5 a bypass load (LD.CG). Only the 21 values below are valid.
Every other value is an unknown opcode.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Value
     - Operation
     - Space
     - Size
   * - ``LSU_LD_U8``
     - 0x00
     - LD.U8, zero-extended load
     - global
     - 8
   * - ``LSU_LD_U16``
     - 0x01
     - LD.U16, zero-extended load
     - global
     - 16
   * - ``LSU_LD_32``
     - 0x02
     - LD.32
     - global
     - 32
   * - ``LSU_LD_S8``
     - 0x04
     - LD.S8, sign-extended load
     - global
     - 8
   * - ``LSU_LD_S16``
     - 0x05
     - LD.S16, sign-extended load
     - global
     - 16
   * - ``LSU_ST_8``
     - 0x08
     - ST.8
     - global
     - 8
   * - ``LSU_ST_16``
     - 0x09
     - ST.16
     - global
     - 16
   * - ``LSU_ST_32``
     - 0x0A
     - ST.32
     - global
     - 32
   * - ``LSU_LDS_U8``
     - 0x10
     - LD.U8
     - shared
     - 8
   * - ``LSU_LDS_U16``
     - 0x11
     - LD.U16
     - shared
     - 16
   * - ``LSU_LDS_32``
     - 0x12
     - LD.32
     - shared
     - 32
   * - ``LSU_LDS_S8``
     - 0x14
     - LD.S8
     - shared
     - 8
   * - ``LSU_LDS_S16``
     - 0x15
     - LD.S16
     - shared
     - 16
   * - ``LSU_STS_8``
     - 0x18
     - ST.8
     - shared
     - 8
   * - ``LSU_STS_16``
     - 0x19
     - ST.16
     - shared
     - 16
   * - ``LSU_STS_32``
     - 0x1A
     - ST.32
     - shared
     - 32
   * - ``LSU_LDCG_U8``
     - 0x20
     - LD.CG.U8, bypass load
     - global
     - 8
   * - ``LSU_LDCG_U16``
     - 0x21
     - LD.CG.U16, bypass load
     - global
     - 16
   * - ``LSU_LDCG_32``
     - 0x22
     - LD.CG.32, bypass load
     - global
     - 32
   * - ``LSU_LDCG_S8``
     - 0x24
     - LD.CG.S8, bypass load
     - global
     - 8
   * - ``LSU_LDCG_S16``
     - 0x25
     - LD.CG.S16, bypass load
     - global
     - 16

Memory port types
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``mem_req_t`` field
     - Width
     - Meaning
   * - ``write``
     - 1
     - 0 for a line read, 1 for a line write
   * - ``id``
     - ``MEM_ID_W``
     - A read's MSHR number, or a write's PMT entry
   * - ``line``
     - ``LINE_ADDR_W``
     - Line address, byte address bits [31:``LINE_OFFSET_W``]
   * - ``byte_en``
     - ``LINE_BYTES``
     - Write: bit ``b`` enables byte ``b`` of the line. Read: ignored.
   * - ``data``
     - 8 x ``LINE_BYTES``
     - Write: byte ``b`` of the line in bits [8b+7:8b]. Read: ignored.

.. list-table::
   :header-rows: 1

   * - ``mem_resp_t`` field
     - Width
     - Meaning
   * - ``write``
     - 1
     - 0 for read data, 1 for a write acknowledge
   * - ``id``
     - ``MEM_ID_W``
     - The id of the request answered
   * - ``error``
     - 1
     - The request failed
   * - ``data``
     - 8 x ``LINE_BYTES``
     - Read data, byte ``b`` of the line in bits [8b+7:8b]. Ignored for a
       write acknowledge and for an error.

Error event
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``lsu_error_t`` field
     - Width
     - Meaning
   * - ``warp``
     - ``WARP_W``
     - Warp of the micro-op
   * - ``pc``
     - 32
     - pc of the micro-op
   * - ``cause``
     - 3
     - First error cause of the micro-op (``lsu_err_e``)

.. list-table::
   :header-rows: 1

   * - Cause
     - Value
     - Raised by
   * - ``LSU_ERR_NONE``
     - 0
     - Never sent
   * - ``LSU_ERR_MISALIGNED``
     - 1
     - A lane address that is not a multiple of the access size
   * - ``LSU_ERR_RANGE``
     - 2
     - A shared lane address at or above ``SHARED_BYTES``
   * - ``LSU_ERR_OPCODE``
     - 3
     - An unknown opcode
   * - ``LSU_ERR_MEM_READ``
     - 4
     - A read response with its error flag set
   * - ``LSU_ERR_MEM_WRITE``
     - 5
     - A write acknowledge with its error flag set

LSU APB4 registers
~~~~~~~~~~~~~~~~~~

The unit's APB4 slave has its own 12-bit address space and follows the
conventions of the issue stage's slave. It runs with zero wait states,
``o_pready`` is 1 outside reset and 0 while ``i_rst_n`` is low, and ``PPROT``
is ignored. ``o_pslverr`` is raised, and the access has no effect, for an
unmapped address, an address that is not word aligned, a write to a
read-only register, and a write with ``PSTRB`` other than ``4'b1111``. A read
of a write-only register returns 0 without error. Fields not listed read 0
and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - [31:0] 0x43574C11 (block code 0x43574C, release 1.1)
   * - 0x004
     - ``CONFIG``
     - RW
     - [0] ``L1_ENABLE`` (reset value 1)
   * - 0x008
     - ``INVALIDATE``
     - WO
     - [0] write 1 to invalidate the whole L1
   * - 0x010
     - ``ERR_STATUS``
     - RW1C
     - [0] ``VALID``, a first error is held. [3:1] its cause, [11:8] its
       warp, [20:16] its lane. Writing 1 to [0] clears ``ERR_STATUS``,
       ``ERR_PC``, ``ERR_ADDR`` and ``ERR_COUNT``.
   * - 0x014
     - ``ERR_PC``
     - RO
     - [31:0] pc of the first error
   * - 0x018
     - ``ERR_ADDR``
     - RO
     - [31:0] byte address of the first error
   * - 0x01C
     - ``ERR_COUNT``
     - RO
     - Errors after the first, saturating
   * - 0x020
     - ``COUNTER_CTRL``
     - RW
     - [0] ``ENABLE`` (reset value 1). [1] ``CLEAR``, write 1 to clear every
       counter, reads 0.
   * - 0x030
     - ``UOPS``
     - RO
     - Micro-ops accepted
   * - 0x034
     - ``LINE_ACCESSES``
     - RO
     - Global line accesses, loads and stores
   * - 0x038
     - ``HITS``
     - RO
     - Global load line accesses that hit the L1
   * - 0x03C
     - ``MISSES``
     - RO
     - Global load line accesses that allocated an MSHR
   * - 0x040
     - ``MERGES``
     - RO
     - Global load line accesses merged into a live MSHR
   * - 0x044
     - ``MSHR_FULL``
     - RO
     - Cycles in which a load line access waited for an MSHR or a target
   * - 0x048
     - ``MEM_STALL``
     - RO
     - Cycles in which a global line access waited for room in the memory
       request queue
   * - 0x04C
     - ``SHARED_REPLAY``
     - RO
     - Shared conflict replay cycles

The warp and lane fields of ``ERR_STATUS`` hold ``WARP_W`` and ``LANE_W``
bits, zero-extended. The counters from ``UOPS`` to ``SHARED_REPLAY`` and
``ERR_COUNT`` are ``COUNTER_W`` bits wide. What each counter counts, and when
the registers change, is given under Errors and Counters below.

Addresses and data
~~~~~~~~~~~~~~~~~~

Lane ``l``'s byte address is ``src0[l] + imm``, a 32-bit sum that wraps. Only
the lanes of ``i_req.mask`` access memory. An access of ``s`` bytes at
address ``a`` covers bytes ``a`` to ``a + s - 1`` and is little-endian, so
byte ``a + i`` holds bits [8i+7:8i] of the value. A store writes the low
``s`` bytes of ``src1[l]``. A load returns the value in lane ``l`` of the
result row, zero-extended for LD.U8, LD.U16 and LD.32, and sign-extended from
bit 7 or bit 15 for LD.S8 and LD.S16.

A global address is a plain byte address. Its line is
``a[31:LINE_OFFSET_W]`` (the ``line`` field of a memory request) and its byte
within the line is the rest, so at full size the line is ``a[31:7]`` and the
byte ``a[6:0]``, and at the proof size ``a[31:4]`` and ``a[3:0]``. Because
every access is aligned, no access crosses a line.

Shared memory is a separate space of ``SHARED_BYTES`` bytes, so shared
address 0x40 and global address 0x40 are different bytes. A shared address
must be below ``SHARED_BYTES``. Word ``a[31:2]`` lives in bank
``a[6:2]`` at row ``a[14:7]`` at full size (bank ``a[5:2]`` and row
``a[13:6]`` at the layout size, bank ``a[3:2]`` and row ``a[5:4]`` at the
proof size). Its contents are undefined after reset, and software writes a
shared word before it reads it.

Two active lanes of one store that write the same byte leave the byte of the
higher-numbered lane, in both spaces. Lanes of one load that read the same
byte all get it.

A lane faults, does no access and returns 0 in its result lane in the cases
below. When several apply to a lane, the first in the table is its cause.

.. list-table::
   :header-rows: 1

   * - Priority
     - Lane fault
     - Cause
   * - 1
     - The opcode is unknown. Every lane of the mask faults.
     - ``LSU_ERR_OPCODE``
   * - 2
     - A shared address at or above ``SHARED_BYTES``
     - ``LSU_ERR_RANGE``
   * - 3
     - An address that is not a multiple of the access size (2 for 16-bit
       and 4 for 32-bit accesses)
     - ``LSU_ERR_MISALIGNED``

The other lanes of the micro-op go ahead, so a store with a faulted lane
writes the bytes of its other lanes. For example, an LDS.32 with lane 2 at
0x8002 at full size faults lane 2 with ``LSU_ERR_RANGE``, and an LD.32 with
``imm`` = 0 and lane 3's base at 0x1006 faults lane 3 with
``LSU_ERR_MISALIGNED`` while the other lanes load.

Results
~~~~~~~

Every micro-op the unit takes returns exactly one result, whatever its
opcode, mask or errors. The header echoes the dispatch: ``warp``, ``dst_en``,
``dst`` and ``mask`` are returned unchanged, so a store dispatched with
``dst_en`` = 1 returns ``dst_en`` = 1 too. Lane ``l`` of ``o_result_data``
holds the loaded value for an active lane of a load that did not fault and
whose line read did not fail. Every other lane is 0. This covers lanes
outside the mask, faulted lanes, lanes of a failed line read, and every lane
of a store or of an unknown opcode. A load with ``dst_en`` = 0 still reads
memory.

A micro-op completes when all its accesses are done.

* A load completes when each of its lanes has its data or has faulted.
* A global store completes when every line write of it has been
  acknowledged by the memory side, and a shared store when its words have
  been written.
* A micro-op with no lane to access (an empty mask, every lane faulted or an
  unknown opcode) completes with no access.

Results are offered in the order in which micro-ops complete, which differs
from the order of acceptance across warps and within one warp. A hit can
return ahead of an older miss of the same warp, for example.

The unit holds at most ``PMT_ENTRIES`` micro-ops, each from its acceptance
until its result is taken. ``o_req_ready`` is low while that many are held,
and it can also be low while the pipeline behind the port is held.

Memory order
~~~~~~~~~~~~

The unit performs micro-ops in the order in which it accepts them, across
warps and within a warp. Every load lane returns what it would return if each
micro-op were performed whole at its acceptance, one after the other, on a
flat global memory and a flat shared memory, as long as no other agent writes
global memory. A store lane writes its bytes in lane order within the
micro-op, so the higher lane wins on a common byte. This holds whatever the
L1 holds, whether it is enabled, and in whatever order the memory side
answers, provided the memory side keeps the per-line order of its contract.

This is the rule the reference model implements, and the usual guarantees
follow from it.

* A warp's micro-ops are performed in the order received. A load right
  behind a store of the same warp to the same address returns the stored
  value, even before the store has completed, and a load ahead of a store
  returns the old value, even when its result comes later.
* Across warps, micro-ops meet in acceptance order at every address.
* A load never returns data older than a store whose completion was returned
  before the load was offered, because that load is accepted after the
  store.

Two exceptions apply. A failed line read returns 0 in its lanes and changes
nothing. A failed write may or may not have changed the bytes it enabled,
and the memory side decides which.

The L1 is not kept coherent with writes made at the memory side by other
agents. A load sees such a write for sure only when it is a bypass load
(LD.CG) accepted after the write was performed, or when it is accepted after
an ``INVALIDATE`` written after the write (see L1 control below). A normal
load after an LD.CG of the same line can still hit an older copy in the L1.

Global accesses and the L1
~~~~~~~~~~~~~~~~~~~~~~~~~~

A global micro-op is split into line accesses, one for each distinct line
among its accessing lanes (active and not faulted), in the order of the
lowest lane on each line. For example, an LD.32 with lane ``l`` at
``0x1000 + 4l`` at full size touches one line, with lane ``l`` at
``0x1000 + 8l`` it touches two, and with the same address in every lane it
touches one.

Every load line access does exactly one of the following.

* It hits a valid line of the L1 and makes no request. A bypass load never
  hits, and no load hits while the L1 is disabled.
* It merges into a live miss (MSHR) of its line and makes no request. A
  bypass load never merges, and no load merges into a bypass miss, a miss
  marked stale, or a miss whose fill has already passed the lookup.
* It allocates an MSHR and makes one read request with that MSHR's number
  as its id. Every bypass load line access does this.

The L1 holds ``L1_WAYS`` lines of each set, a line's set being its line
address modulo ``L1_SETS`` (``a[12:7]`` at full size). An installed fill
takes a free way of its set if there is one and otherwise replaces a line
chosen by pseudo-LRU, so up to ``L1_WAYS`` lines of one set stay in the L1
together. Which line pseudo-LRU replaces is free.

Each MSHR serves up to ``MSHR_TARGETS`` line accesses (its targets), each of
a different micro-op, of any warp. The returning read data (the fill) gives
every target its lanes. It is installed in the L1 unless the MSHR was marked
stale, was a bypass, got an error response, or the L1 is disabled when the
fill passes the lookup.

A store line access makes one write request with the micro-op's PMT entry
as its id, the byte enables of every byte written on that line, and the data
of those bytes. It invalidates the line in the L1 if it is valid there,
whether the L1 is enabled or not, and marks every live MSHR of the line
stale. The L1 is write-through with no allocation on a store, so a store
never makes a read request.

The unit offers memory requests in the order in which their micro-ops were
accepted, and a micro-op's own requests in the order of its line accesses.
Counted from a reset, or from a counter clear on an idle unit, with the
counters enabled throughout, the requests and the counters therefore
satisfy these relations.

* Read requests equal ``MISSES``, and write requests equal the store line
  accesses.
* ``LINE_ACCESSES`` equals ``HITS`` + ``MISSES`` + ``MERGES`` + write
  requests.

Shared accesses
~~~~~~~~~~~~~~~

A shared micro-op is served in one or more accesses, one per cycle. In each
access, every bank serves the word (row) of its lowest-numbered remaining
lane, together with every other remaining lane on that bank and row. The
remaining lanes of the bank wait for a later access. The micro-op therefore
takes ``k`` accesses, where ``k`` is the largest number of distinct rows
that its accessing lanes use in one bank, and none when no lane accesses
memory.

For example, 32 lanes that read one word are served in one access
(broadcast). Lanes reading the addresses ``128 * l`` all use bank 0 in 32
distinct rows and take 32 accesses. Lanes 0 and 2 reading 0x0 and lane 1
reading 0x80 take two accesses, the first for lanes 0 and 2 and every other
bank, the second for lane 1.

Lanes of one store that write one word are written in the same access, with
the higher lane's byte on a common byte. A shared store of 8 or 16 bits is a
read-modify-write of its words, which holds the pipeline one more cycle per
access. A following access to the same word, of any warp, sees the written
word.

Memory side
~~~~~~~~~~~

The memory side is a testbench model, and it must keep this contract.

* It may hold ``i_mem_req_ready`` low in any cycle.
* It performs the requests to one line in the order in which it takes them.
  Requests to different lines may be performed in any order.
* It answers every request it takes exactly once, no earlier than the cycle
  after it took it, and in any order. A read is answered with ``write`` = 0
  and a write with ``write`` = 1, each with the request's ``id``.
* A read response carries the whole line. A write acknowledge means that the
  write has been performed for every agent of the memory side.
* It sets ``error`` on a response when the request failed. A failed read
  returns no data.
* It shares the unit's reset. While ``i_rst_n`` is low it takes no request
  and offers no response, and it never answers a request taken before a
  reset.

The unit keeps these rules on ids.

* A read's id is its MSHR number, from 0 to ``NUM_MSHRS`` - 1. The unit
  never reuses it before the read's response has been taken, so at most one
  read per id is outstanding. Two reads of one line can be outstanding under
  different ids.
* A write's id is its micro-op's PMT entry, from 0 to ``PMT_ENTRIES`` - 1. A
  store micro-op makes one write per line, so several writes with one id can
  be outstanding, and their acknowledges need not be told apart. The id is
  reused only after every acknowledge of the earlier micro-op has been taken.

The unit takes every response within a bounded time whatever its other ports
do. ``o_mem_resp_ready`` is low only while the fill buffer holds two read
responses. The buffer passes one target of its oldest line to the lookup in
every cycle, and it only becomes full in a cycle in which that line passes a
target. Out of reset, ``o_mem_resp_ready`` therefore stays low for at most
``MSHR_TARGETS`` - 1 cycles in a row (3 at the full size), and a response
offered while it is low waits at most that long. The bound holds with
``i_mem_req_ready`` and ``i_result_ready`` held low, because a line that
has passed the lookup goes on to the PMT without waiting for results to be
taken.

A response whose id and kind match no outstanding request breaks the
contract, and the unit's behaviour is then undefined.

Errors
~~~~~~

An error never stops a micro-op, which still returns exactly one result.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Unknown opcode, shared address out of range, misaligned address
     - The lane faults as described under Addresses and data.
   * - A read response with ``error`` set
     - Every lane of every micro-op waiting for that read (all its MSHR
       targets) returns 0. The line is not installed. Each of those
       micro-ops records ``LSU_ERR_MEM_READ``.
   * - A write acknowledge with ``error`` set
     - The micro-op records ``LSU_ERR_MEM_WRITE``. The store completes as
       usual, and the unit does nothing else.

Each micro-op keeps one error record (cause, lane and address), written by
its first error.

* If any lane faulted, the record holds the lowest faulted lane, its cause
  and its address. A lane fault is always first, because it is found before
  any access.
* Otherwise the first failed read holds the record, in the order in which
  the unit took the responses. The lane is the micro-op's lowest lane on
  that line and the address is the line's first byte.
* For a failed write, the lane is the micro-op's lowest accessing lane and
  the address is the first byte of that lane's line, which is the
  micro-op's first line write. The acknowledge does not say which line
  failed.
* An unknown opcode with an empty mask is still an error, recorded with
  lane 0 and lane 0's address.

A micro-op with an error raises exactly one error event, in the cycle in
which its result is taken. ``o_error_valid`` is then high for that one
cycle, and ``o_error`` holds the micro-op's warp, pc and recorded cause.
``o_error`` has no meaning while ``o_error_valid`` is low.
Because one result is taken per cycle at most, error events never meet, and
a micro-op with errors in several lanes or lines still raises one event.
The issue stage has no input for LSU errors, so the integrator decides what
an error does to the warp.

The error registers record events. An event in cycle ``E`` shows in the
registers from cycle ``E + 1``. If ``ERR_STATUS.VALID`` is 0, the event
becomes the first error, and ``ERR_STATUS`` (cause, warp, lane),
``ERR_PC`` and ``ERR_ADDR`` take the micro-op's record while ``ERR_COUNT``
stays 0. Otherwise only ``ERR_COUNT`` rises by one, and it stays at all
ones once there. Writing 1 to ``ERR_STATUS[0]`` clears all
four registers to 0 from the cycle after the access phase. An event in the
cycle of that access phase becomes the first error of the new record.

L1 control
~~~~~~~~~~

A write to ``CONFIG`` or ``INVALIDATE`` takes effect in the cycle after its
access phase. Micro-ops accepted in or before the access-phase cycle can
see the L1 either way, and micro-ops accepted later see the new state.

Writing 1 to ``INVALIDATE[0]`` clears every valid bit of the L1 and marks
every live MSHR stale, so that no later load merges into it and its data is
not installed. The MSHR's own targets still get its data. Every load
accepted after the access-phase cycle therefore returns data that the memory
side read after that cycle. A fill that would be installed in the cycle of
the invalidate is not left valid.

Writing 0 to ``CONFIG.L1_ENABLE`` disables the L1. From then on no load
hits and no line is installed, while loads still merge into live MSHRs and
allocate new ones. The lines already held stay valid, stores keep
invalidating them, and they hit again once the L1 is enabled. Because a load
can merge into a miss made before the disable, disabling alone does not
make loads see writes of other agents. ``INVALIDATE`` does. A fill whose
line is already valid in the L1 (after a disable and enable) replaces that
copy, so a line is never held twice.

The L1 is enabled and empty after reset.

Counters
~~~~~~~~

While ``COUNTER_CTRL.ENABLE`` is 1 every counter counts the events below,
and while it is 0 every counter holds. Writing 1 to ``COUNTER_CTRL[1]``
clears every counter. A clear takes effect in the cycle of its access
phase, so the counters read 0 from the next cycle and events in that cycle
are not counted. A change of ``ENABLE`` takes effect from the cycle after
the access phase. The counters wrap from all ones to 0. ``ERR_COUNT`` is not
an event counter, and ``COUNTER_CTRL`` does not affect it.

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds one for
   * - ``UOPS``
     - Every micro-op accepted, in its accept cycle, whatever its opcode,
       mask or errors
   * - ``LINE_ACCESSES``
     - Every global line access, load (bypass included) or store, once, when
       it passes the L1 lookup
   * - ``HITS``
     - Every global load line access that hits the L1
   * - ``MISSES``
     - Every global load line access that allocates an MSHR, bypass loads
       included
   * - ``MERGES``
     - Every global load line access that merges into a live MSHR
   * - ``MSHR_FULL``
     - Every cycle in which a load line access waits at the L1 lookup for
       an MSHR, either because the live MSHR of its line has no free target
       or because it needs a new MSHR and none is free
   * - ``MEM_STALL``
     - Every cycle in which a global line access waits at the L1 lookup for
       room in the memory request queue, and not for an MSHR
   * - ``SHARED_REPLAY``
     - Every shared access after the first of its micro-op, so a micro-op
       with ``k`` accesses adds ``k`` - 1

Each cycle adds at most one to ``MSHR_FULL`` and ``MEM_STALL`` together. A
cycle in which an access waits only because a fill takes its slot at the
lookup counts in neither. Once every result has been taken, the counters
include every access of every micro-op accepted before. ``UOPS``,
``LINE_ACCESSES`` and ``SHARED_REPLAY`` follow from the micro-ops alone.
``HITS``, ``MISSES`` and ``MERGES`` also depend on what the L1 holds and on
when responses come, and ``MSHR_FULL`` and ``MEM_STALL`` on timing.

LSU reset
~~~~~~~~~

The unit has one clock domain, shared with the issue stage and the memory
side, and one reset, which all three must share. The unit is never reset
alone, because the issue stage would wait for ever for the results that the
reset drops.

While ``i_rst_n`` is low, ``o_req_ready``, ``o_mem_resp_ready`` and
``o_pready`` are low and ``o_error_valid`` is low. ``o_result_valid`` and
``o_mem_req_valid`` are low from the first clock edge in reset. The issue
stage holds ``i_result_ready`` low and the memory side holds
``i_mem_req_ready`` low during reset, so no transfer happens on any port. A
reset can come in any cycle, in the middle of traffic included.

A reset drops every micro-op, access, miss, fill and result in flight, and
no result is ever returned for a micro-op accepted before it. Every L1 line
becomes invalid and every MSHR and PMT entry free. ``CONFIG.L1_ENABLE`` and
``COUNTER_CTRL.ENABLE`` return to 1, and the error registers and counters to
0. The contents of the L1 data array and of shared memory are undefined. A
write that the memory side took before the reset may or may not have been
performed.

In the first cycle after reset, ``o_req_ready``, ``o_mem_resp_ready`` and
``o_pready`` are high. A micro-op offered in that cycle is taken, and an APB
access is accepted.

Rates and latency
~~~~~~~~~~~~~~~~~

The tests measure these figures at full size with ``i_result_ready`` and
``i_mem_req_ready`` held high. An idle unit holds no micro-op.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
   * - Global LD.32 micro-ops whose lanes lie in one line held in the L1,
       offered back to back
     - One micro-op per cycle sustained. ``o_req_ready`` stays high and the
       results come one per cycle.
   * - Shared loads, and shared ST.32, with at most one row per bank,
       offered back to back
     - One micro-op per cycle sustained
   * - A global micro-op touching ``n`` lines, or a shared micro-op with
       ``k`` accesses, offered back to back
     - One micro-op every ``n`` or ``k`` cycles, or every ``2k`` cycles for
       a shared store of 8 or 16 bits
   * - A global load touching one line held in the L1, accepted in cycle
       ``t`` into an idle unit
     - ``o_result_valid`` in cycle ``t + 7`` at the latest
   * - Line reads outstanding
     - With the memory side holding every response, ``NUM_MSHRS`` (16)
       read requests are offered before any response. A
       micro-op touching 17 distinct lines makes 16 reads and waits, counting
       ``MSHR_FULL``.
   * - Load micro-ops merged into one line read
     - ``MSHR_TARGETS`` (4). Four load micro-ops to one line make one read,
       and a fifth waits until that read's fill has passed, counting
       ``MSHR_FULL``.
   * - Memory requests
     - One per cycle. A store micro-op touching ``n`` lines offers its ``n``
       writes in ``n`` consecutive cycles.

Protocol decisions
~~~~~~~~~~~~~~~~~~

The table gives the outcome wherever requests meet on one address or
resource, or says that the order is free. Every outcome keeps the memory
order rule above.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two lanes of one store on one byte
     - The higher-numbered lane's byte is written, in both spaces. Lanes of
       one store on one line go in one write request with their byte
       enables merged.
   * - Two lanes of one load on one byte
     - Both lanes get the byte. In shared memory they are served in the same
       access (broadcast).
   * - A store and a load of one warp to one address, back to back
     - Performed in acceptance order. The load returns the stored value if
       it came second and the old value if it came first, whatever order
       the results come back in.
   * - Two warps on one line
     - Performed in acceptance order. Loads merge into one MSHR, up to
       ``MSHR_TARGETS`` micro-ops, and a further load waits until the read
       fill has passed and then hits or reads again.
   * - A store and a read in flight on one line
     - The store marks the read's MSHR stale. The fill answers only the
       loads accepted before the store and is not installed. Loads accepted
       after the store read the line again, and the memory side performs
       that read after the store's write.
   * - A store on a line whose fill passes the lookup first
     - The line is installed, if it may be, and the store then invalidates
       it.
   * - A load arriving as its line's fill passes
     - Free. The load merges if it reaches the lookup first. Otherwise it
       hits the installed line, or allocates a new MSHR when the fill was
       not installed. An MSHR takes no merge once its fill has passed, and
       its number stays reserved until its last target has its data.
   * - A bypass load and a load of the same line
     - The bypass load has its own MSHR and read, which no load merges into
       and whose data is not installed. The other load hits, merges or
       misses as usual.
   * - Two reads of one line outstanding (a stale or bypass MSHR and a new
       one)
     - Allowed. The memory side answers each by its own id, and only a fill
       that may be installed is installed.
   * - A read response with error and merged loads
     - Every target micro-op gets 0 in its lanes of that line and records
       ``LSU_ERR_MEM_READ`` unless it has an earlier error. Each raises its
       own event when its result is taken.
   * - A lane fault found in one micro-op and a failed read of another in
       one cycle
     - Each is kept in its own micro-op's record, and each micro-op raises
       its event when its result is taken, in different cycles.
   * - A micro-op with two failed lines, or a lane fault and a failed line
     - One event. The record holds the lane fault if any, otherwise the
       failed read taken first.
   * - ``INVALIDATE`` in mid-traffic
     - Micro-ops accepted in or before the access-phase cycle may still hit
       or merge. Later loads see only data read after that cycle. Fills in
       flight still answer their own targets and are not installed.
   * - ``CONFIG.L1_ENABLE`` cleared in mid-traffic
     - Micro-ops accepted in or before the access-phase cycle may still hit.
       Later loads never hit, and no fill is installed while the L1 is
       disabled. Loads may still merge into MSHRs made before.
   * - ``INVALIDATE`` and an install in one cycle
     - The line is not valid afterwards.
   * - A fill of a line already valid in the L1
     - The fill replaces that copy. This happens only when the L1 was
       disabled while the load missed.
   * - A shared micro-op with lanes on different rows of one bank
     - A conflict, served in ``k`` accesses as described under Shared
       accesses. Broadcast lanes are served together.
   * - Sub-word shared stores to one word in one micro-op
     - Written in one access, the higher lane's byte on a common byte.
   * - Sub-word shared stores to one word in back-to-back micro-ops, of one
       warp or two
     - Performed in acceptance order, and each keeps the bytes of the other.
       A word load right behind them returns both.
   * - An error event and an ``ERR_STATUS`` clear in one cycle
     - The event becomes the first error of the new record.
   * - A counter event and a counter clear in one cycle
     - The event is not counted.
   * - A write to ``CONFIG`` or ``INVALIDATE`` and micro-ops in flight
     - As in the two ``INVALIDATE`` and ``L1_ENABLE`` rows. Which of the
       micro-ops accepted up to the access phase see the change is free.
   * - A memory response offered in a reset cycle
     - Not taken. The memory side must not offer it.
   * - A micro-op offered in the first cycle after reset
     - Taken.

The miss-handling rules above were settled with two Murphi models, which
``make model`` runs (see ``model/README.rst`` for their sizes and what they
leave out). Three rules of the first plan failed there and were changed.

* A store with the L1 disabled once left a valid line in place, so a load
  hit old data after the L1 was enabled again. A store now invalidates a
  valid line of its address whatever ``L1_ENABLE`` holds.
* A store waiting between the split and the lookup had no pending lane and
  no write outstanding yet, so it could complete before its write was
  queued. A micro-op now completes only after its last access has passed
  the lookup (or when it has none), with no lane pending and no write
  acknowledge outstanding.
* An install and an ``INVALIDATE`` in the same cycle left the line valid
  with data read before the invalidate. The invalidate now wins.

The models also fixed these choices. A load that finds its line's open MSHR
with every target taken waits at the lookup and is counted in
``MSHR_FULL``. It never opens a second MSHR for the line. An MSHR takes
merges until its fill passes the lookup, also while the fill waits in the
fill buffer, and a fill's targets take their data from the fill itself. A
write acknowledge with an error keeps its place in the line's order, and the
unit only records it. A response whose id has nothing outstanding is outside
the memory side's contract. Each failing case of the models is a directed
test of the unit's testbench, listed in ``model/findings.rst``.

Matrix-multiply-accumulate unit
-------------------------------

The matrix-multiply-accumulate unit (``cws_mma``) sits on the issue stage's
MMA port. Each micro-op brings three register rows, an A fragment, a B
fragment and an accumulator slice C, and the unit returns one result row,
the slice D of D = A x B + C, computed on 8-bit integers with 32-bit
accumulation. A dot-product array half as wide as the row runs every
micro-op in two passes, so the unit takes one micro-op every two cycles.
Error status and counters sit behind the unit's own APB4 slave.

The unit builds and runs without the issue stage. Everything in this section
is seen at the ports of ``cws_mma``, with the types of ``cws_pkg`` and
``cws_mma_pkg``, and the RTL is not needed to verify the unit.

MMA clock, reset and sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit has one clock ``i_clk`` and one synchronous active-low reset
``i_rst_n``, both shared with the issue stage. The define that sizes the
issue stage sizes the unit too, but the unit is defined only at 32 and 16
lanes. Elaboration fails at any other ``NUM_LANES``, so the unit has no
proof-size build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Layout (``CWS_SIZE_LAYOUT``)
   * - ``NUM_LANES`` (``L``)
     - 32
     - 16
   * - ``WARP_W`` (warp number width)
     - 4
     - 3
   * - ``MMA_QUADS`` (``G`` = ``L`` / 4, rows of A and columns of B)
     - 8
     - 4
   * - ``MMA_SLICES`` (``S`` = ``L`` / 16, micro-ops per MMA)
     - 2
     - 1
   * - ``MMA_K`` (products per element of D)
     - 16
     - 16

The top parameter ``COUNTER_W`` (``MMA_COUNTER_W``, 32 by default) sets the
width of the event counters and of ``ERR_COUNT``, which read zero-extended.

MMA ports
~~~~~~~~~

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
   * - ``i_req_valid``
     - in
     - 1
     - A micro-op is offered
   * - ``o_req_ready``
     - out
     - 1
     - The unit takes the micro-op
   * - ``i_req``
     - in
     - ``cws_pkg::disp_t``
     - Dispatch header
   * - ``i_req_operands``
     - in
     - ``cws_pkg::operands_t``
     - Source 0 is A, source 1 is B and source 2 is C
   * - ``o_result_valid``
     - out
     - 1
     - A result is offered
   * - ``i_result_ready``
     - in
     - 1
     - The result is taken
   * - ``o_result``
     - out
     - ``cws_pkg::vres_t``
     - Result header
   * - ``o_result_data``
     - out
     - ``cws_pkg::row_data_t``
     - The D slice, lane ``l`` in row lane ``l``
   * - ``o_error_valid``
     - out
     - 1
     - An error event this cycle
   * - ``o_error``
     - out
     - ``mma_error_t``
     - The error event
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

The request and result ports have the types of the issue stage's SFU and
LSU ports and the same handshake rules as the load-store unit's. A transfer
happens in a cycle in which valid and ready are both high. Once the unit
raises ``o_result_valid`` it keeps the valid and the payload unchanged until
the transfer or a reset, and the issue stage does the same on the request
port. ``o_req_ready`` depends only on registered state and ``i_rst_n``. The
error event has no ready and carries one event in every cycle in which
``o_error_valid`` is high.

.. list-table::
   :header-rows: 1

   * - Field
     - Use in the unit
   * - ``i_req.warp``
     - Returned in the result and in the error event
   * - ``i_req.opcode``
     - Operation, from the opcode encoding below
   * - ``i_req.imm``
     - Ignored
   * - ``i_req.dst_en``, ``i_req.dst``
     - Returned unchanged in the result
   * - ``i_req.mask``
     - Returned unchanged in the result. It selects nothing in the
       arithmetic.
   * - ``i_req.pc``
     - Returned in the error event and ``ERR_PC``
   * - ``i_req_operands[0]``, ``[1]``, ``[2]``
     - A, B and C, every lane (see Operand layout)

MMA opcodes
~~~~~~~~~~~

The opcode is the packed struct ``mma_op_t``. A micro-op computes one slice
of D, and the other fields choose how the bytes are read and how the sum is
returned.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [7:5]
     - ``reserved``
     - 0 in every known opcode
   * - [4:3]
     - ``slice``
     - Slice ``s`` of D to compute, 0 to ``S`` - 1
   * - [2]
     - ``saturate``
     - 0: the result is the low 32 bits of the sum (wrap). 1: the sum
       clamped to the signed 32-bit range.
   * - [1]
     - ``b_signed``
     - 1: the bytes of B are signed (-128 to 127). 0: unsigned (0 to 255).
   * - [0]
     - ``a_signed``
     - The same for A

Any opcode with ``reserved`` = 0 and ``slice`` below ``S`` is valid, so
0x00 to 0x0F are the 16 valid opcodes at full size and 0x00 to 0x07 the 8
valid ones at the layout size. Every other value is an error (see MMA
errors).

Operand layout
~~~~~~~~~~~~~~

One MMA of the warp multiplies a ``G`` x 16 matrix A by a 16 x ``G`` matrix
B of 8-bit integers and adds a ``G`` x ``G`` matrix C of 32-bit integers.
The lanes form ``G`` quads, and lane ``t`` = 4q + j is lane ``j`` (0 to 3)
of quad ``q``. Byte ``i`` of a lane is bits [8i+7:8i]. C and D are split
into ``S`` slices by column, one register row and one micro-op each.

.. list-table::
   :header-rows: 1

   * - Operand
     - Row
     - Lane 4q + j holds
   * - A
     - ``src0``
     - Byte ``i`` is A[q][4j + i]
   * - B
     - ``src1``
     - Byte ``i`` is B[4j + i][q]
   * - C, slice ``s``
     - ``src2``
     - C[q][S j + s], 32 bits
   * - D, slice ``s``
     - result
     - D[q][S j + s], 32 bits

So quad ``q`` holds row ``q`` of A and column ``q`` of B. Lane 4q + j of
slice ``s`` computes column ``n`` = S j + s of row ``q``, which takes A
from its own quad ``q`` and B from quad ``n``. The full size is the m8n8k16
fragment layout, with the even columns of C and D in slice 0 and the odd
columns in slice 1, and a whole MMA is two micro-ops. At the layout size one
micro-op is the whole MMA.

.. list-table::
   :header-rows: 1

   * - Lane of C and D
     - Full size, slice 0
     - Full size, slice 1
     - Layout size
   * - 4q + 0
     - D[q][0], B from lanes 0 to 3
     - D[q][1], B from lanes 4 to 7
     - D[q][0], B from lanes 0 to 3
   * - 4q + 1
     - D[q][2], B from lanes 8 to 11
     - D[q][3], B from lanes 12 to 15
     - D[q][1], B from lanes 4 to 7
   * - 4q + 2
     - D[q][4], B from lanes 16 to 19
     - D[q][5], B from lanes 20 to 23
     - D[q][2], B from lanes 8 to 11
   * - 4q + 3
     - D[q][6], B from lanes 24 to 27
     - D[q][7], B from lanes 28 to 31
     - D[q][3], B from lanes 12 to 15

Every lane takes A from lanes 4q to 4q + 3. ``q`` runs from 0 to 7 at full
size and from 0 to 3 at the layout size.

For example, lane 6 (q = 1, j = 2) of a slice 1 micro-op at full size
returns

  D[1][5] = A[1][0] B[0][5] + A[1][1] B[1][5] + ... + A[1][15] B[15][5] + C[1][5]

where A[1][k] is byte k mod 4 of ``src0`` lane 4 + k div 4, B[k][5] is byte
k mod 4 of ``src1`` lane 20 + k div 4, and C[1][5] is ``src2`` lane 6. With
every byte of ``src0`` lanes 4 to 7 at 0x80, every byte of ``src1`` lanes 20
to 23 at 0x7F and ``src2`` lane 6 at 0x7FFFFFFF, the sum is 2,147,223,551
and lane 6 returns 0x7FFC07FF when A is signed (each product is -128 x
127), wrapping or saturating alike. With A unsigned each product is 128 x
127, the sum is 2,147,743,743, and lane 6 returns 0x8003F7FF with wrap and
0x7FFFFFFF with saturate.

Arithmetic
~~~~~~~~~~

Each byte is extended to 9 bits, with its sign when its operand is signed
and with zero otherwise, and each of the 16 products is the exact product
of two such values. The sum of the 16 products and C, with C read as a
signed 32-bit integer, is exact. With ``saturate`` = 0 the result is its
low 32 bits. With ``saturate`` = 1 it is the sum clamped to -2^31 to
2^31 - 1, and a lane whose sum lies outside that range is clamped.

The unit reads every lane of the three rows, whatever ``i_req.mask`` holds,
and returns ``i_req.mask`` unchanged, so the issue stage writes only the
active lanes. Every lane of ``o_result_data`` holds its element of D,
inside the mask or not. The issue stage delivers whole register rows on
this port, inactive lanes included, and a source that the micro-op does not
read arrives as zeros, so an MMA dispatched with ``src2`` disabled adds a C
of zero. The unit adds ``src2`` whatever it holds.

MMA results
~~~~~~~~~~~

Every micro-op the unit takes returns exactly one result, whatever its
opcode, mask or errors, and results are offered in the order in which the
micro-ops were accepted. The header echoes the dispatch, as ``warp``,
``dst_en``, ``dst`` and ``mask`` unchanged. A micro-op with ``dst_en`` = 0
still computes and returns a completion with ``dst_en`` = 0. An empty mask
changes nothing either.

Each micro-op goes through the array in two passes on consecutive cycles,
the first for lanes 0 to L/2 - 1 and the second for the rest. The unit
holds at most two micro-ops that have not finished their second pass, and
at most four that have started their first pass and whose results have not
been taken. These rules give every cycle exactly, counting the accept cycle
(``i_req_valid`` and ``o_req_ready`` both high) of a micro-op as its cycle
``t``.

* ``o_req_ready`` is high in cycle ``c``, outside reset, when fewer than two
  micro-ops accepted before ``c`` have their second pass in ``c`` or later.
* A micro-op starts (its first pass) in the earliest cycle ``p`` that is at
  least ``t`` + 1 and at least two cycles after the start of the micro-op
  accepted before it, and in which fewer than four micro-ops started before
  ``p`` have results not taken before ``p``. Its second pass is ``p`` + 1.
* Its result is offered from cycle ``p`` + 5, or from the cycle after the
  previous result is taken if that is later.

Every micro-op takes these two passes, including one with an error.

MMA errors
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``mma_error_t`` field
     - Width
     - Meaning
   * - ``warp``
     - ``WARP_W``
     - Warp of the micro-op
   * - ``pc``
     - 32
     - pc of the micro-op
   * - ``cause``
     - 2
     - Error cause (``mma_err_e``)

.. list-table::
   :header-rows: 1

   * - Cause
     - Value
     - Raised by
   * - ``MMA_ERR_NONE``
     - 0
     - Never sent
   * - ``MMA_ERR_OPCODE``
     - 1
     - An opcode with ``reserved`` not 0, whatever its slice
   * - ``MMA_ERR_SLICE``
     - 2
     - An opcode with ``reserved`` = 0 and ``slice`` at or above ``S``

A micro-op with an error returns a result row of zeros with the dispatched
header, and it raises exactly one error event, in the cycle in which its
result is taken. ``o_error_valid`` is then high for that one cycle, and
``o_error`` holds the micro-op's warp, pc and cause. ``o_error`` has no
meaning while ``o_error_valid`` is low. One result is taken per cycle at
most, so events never meet. Saturation is not an error, and it is only
counted in ``SATURATED``. The issue stage has no input for MMA errors, so
the integrator decides what an error does to the warp.

The error registers record events as in the load-store unit. An event in
cycle ``E`` shows in the registers from cycle ``E`` + 1. If
``ERR_STATUS.VALID`` is 0, the event becomes the first error, and
``ERR_STATUS`` (cause, warp) and ``ERR_PC`` take it while ``ERR_COUNT``
stays 0. Otherwise only ``ERR_COUNT`` rises by one, and it stays at all
ones once there. Writing 1 to ``ERR_STATUS[0]`` clears all three registers
to 0 from the cycle after the access phase, and an event in the cycle of
that access phase becomes the first error of the new record.

MMA APB4 registers
~~~~~~~~~~~~~~~~~~

The unit's APB4 slave has its own 12-bit address space and the conventions
of the load-store unit's slave. It runs with zero wait states, ``o_pready``
is 1 outside reset and 0 while ``i_rst_n`` is low, and ``PPROT`` is
ignored. ``o_pslverr`` is raised, and the access has no effect, for an
unmapped address, an address that is not word aligned, a write to a
read-only register, and a write with ``PSTRB`` other than ``4'b1111``.
Fields not listed read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - [31:0] 0x43574D11 (block code 0x43574D, release 1.1)
   * - 0x010
     - ``ERR_STATUS``
     - RW1C
     - [0] ``VALID``, a first error is held. [2:1] its cause, [11:8] its
       warp. Writing 1 to [0] clears ``ERR_STATUS``, ``ERR_PC`` and
       ``ERR_COUNT``.
   * - 0x014
     - ``ERR_PC``
     - RO
     - [31:0] pc of the first error
   * - 0x01C
     - ``ERR_COUNT``
     - RO
     - Errors after the first, saturating
   * - 0x020
     - ``COUNTER_CTRL``
     - RW
     - [0] ``ENABLE`` (reset value 1). [1] ``CLEAR``, write 1 to clear every
       counter, reads 0.
   * - 0x030
     - ``UOPS``
     - RO
     - Micro-ops accepted
   * - 0x034
     - ``BUSY_CYCLES``
     - RO
     - Cycles in which the array runs a pass
   * - 0x038
     - ``RESULT_STALL``
     - RO
     - Cycles in which a result is offered and not taken
   * - 0x03C
     - ``SATURATED``
     - RO
     - Clamped lanes
   * - 0x040
     - ``ERRORS``
     - RO
     - Error events

Every other offset, 0x004, 0x008, 0x018 and 0x024 to 0x02C included, is
unmapped. The warp field of ``ERR_STATUS`` holds ``WARP_W`` bits,
zero-extended. The counters from ``UOPS`` to ``ERRORS`` and ``ERR_COUNT``
are ``COUNTER_W`` bits wide.

While ``COUNTER_CTRL.ENABLE`` is 1 every counter counts the events below,
and while it is 0 every counter holds. Writing 1 to ``COUNTER_CTRL[1]``
clears every counter. A clear takes effect in the cycle of its access
phase, so the counters read 0 from the next cycle and events in that cycle
are not counted. A change of ``ENABLE`` takes effect from the cycle after
the access phase. An event in cycle ``E`` shows in a read from cycle ``E``
+ 1. The counters wrap from all ones to 0. ``ERR_COUNT`` is not an event
counter, and ``COUNTER_CTRL`` does not affect it.

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds
   * - ``UOPS``
     - One for every micro-op accepted, in its accept cycle, whatever its
       opcode, mask or errors
   * - ``BUSY_CYCLES``
     - One for every cycle in which a pass runs, so two for every micro-op,
       in cycles ``p`` and ``p`` + 1
   * - ``RESULT_STALL``
     - One for every cycle in which ``o_result_valid`` is high and
       ``i_result_ready`` is low
   * - ``SATURATED``
     - For a micro-op with ``saturate`` = 1 and no error, the number of
       lanes inside the dispatched mask whose sum was clamped, in the cycle
       in which its result is taken. Lanes outside the mask, wrapping
       micro-ops and micro-ops with an error add nothing.
   * - ``ERRORS``
     - One for every error event, in its cycle

MMA reset
~~~~~~~~~

The unit has one clock domain, shared with the issue stage, and one reset,
which both must share. The unit is never reset alone, because the issue
stage would wait for ever for the results that the reset drops.

While ``i_rst_n`` is low, ``o_req_ready``, ``o_pready`` and
``o_error_valid`` are low, and ``o_result_valid`` is low from the first
clock edge in reset. The issue stage holds ``i_result_ready`` low during
reset, so no transfer happens on any port, and nothing offered during reset
is acted on. A reset can come in any cycle, in the middle of traffic
included.

A reset drops every micro-op and result in flight, and no result or error
event is ever returned for a micro-op accepted before it.
``COUNTER_CTRL.ENABLE`` returns to 1, and the error registers and counters
to 0. In the first cycle after reset, ``o_req_ready`` and ``o_pready`` are
high. A micro-op offered in that cycle is taken, and an APB access is
accepted.

MMA rates and latency
~~~~~~~~~~~~~~~~~~~~~

The figures below follow from the rules under MMA results. The tests
measure them at full size with ``i_result_ready`` held high throughout. A
micro-op accepted in cycle ``t`` finds the array idle when every micro-op
accepted before it has its second pass in cycle ``t`` or earlier.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
   * - Micro-ops offered back to back
     - One micro-op every two cycles sustained, with a pass in the array in
       every cycle, and one result every two cycles
   * - A micro-op accepted in cycle ``t`` while the array is idle
     - ``o_result_valid`` in cycle ``t`` + 6 at the latest
   * - A micro-op accepted in cycle ``t`` in a back-to-back stream
     - ``o_result_valid`` in cycle ``t`` + 7 at the latest

In a stream the skid buffer holds the next micro-op while the array runs
the current one, and each micro-op waits one cycle for the second pass of
the one before it. For example, micro-ops offered from cycle 0 on are
accepted in cycles 0, 1, 3, 5 and so on, start in cycles 1, 3, 5, 7, and
offer their results in cycles 6, 8, 10, 12.

MMA protocol decisions
~~~~~~~~~~~~~~~~~~~~~~

The unit holds no state shared between micro-ops except the error
registers and the counters, so requests meet only there and at the ports.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two micro-ops of one warp, or of two warps
     - Results in acceptance order. A micro-op never reads the result of
       another, because chained MMAs pass D to the next C through the
       register file and the issue stage's scoreboard orders them.
   * - An error event and an ``ERR_STATUS`` clear in one cycle
     - The event becomes the first error of the new record.
   * - A counter event and a counter clear in one cycle
     - The event is not counted.
   * - A micro-op offered in the first cycle after reset
     - Taken.
