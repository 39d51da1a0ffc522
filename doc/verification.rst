Cuyuni-WS verification
======================

The top-level testbench drives the issue stage through its ports. The only
internal signals it reads are one handshake, for two figures of
``perf_divergent`` that have no target. A front-end model fills each warp's
micro-ops, five port models play the execution units over one memory, an APB4 driver launches warps and reads the
registers, and every transaction that leaves the block is checked against a
transaction-level SIMT reference model. The model and the tests are written
from the Cuyuni-WS interface specification, without reference to the RTL.
Where the two disagree, the specification decides.

Testbench structure
-------------------

``tb_top`` instantiates ``cws_top`` at full size. It builds the barrier build
when the define ``CWS_DIV_BARRIER`` is set and the stack build otherwise, and
it sets the reference model to the same build. All inputs are driven at the
falling clock edge and all outputs are sampled at the rising edge, so both
simulators see the same cycle-accurate behaviour.
Every model draws random numbers from its own xorshift generator seeded from
``+seed``, and no model depends on initial values of the design.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - Reference model
     - ``cws_ref_model_pkg`` holds the register values of every warp and
       lane, the active and live masks, the CTA state and a memory. In the
       stack build it holds the 8-entry reconvergence stack. In the barrier
       build it holds every thread's pc and state, the 16 convergence
       barriers, the elected thread and the slot count, and runs the
       regroup steps. It steps a warp each time the issue trace shows it,
       so it checks the pc and mask of every issued micro-op and predicts
       the operand values, the load values and the events of the warp.
   * - Front end
     - Sends each warp's program from the LAUNCH or RESUME pc, stops after a
       control micro-op, and stops for good at EXIT or FAULT. It refills the
       warp with the fewest buffered micro-ops first and can add random gaps.
   * - ALU and FMA ports
     - Return exactly one result 4 (ALU) or 6 (FMA) cycles after each
       dispatch with a destination. Lanes outside the dispatch mask carry
       random data, so a write outside the mask shows up at the next read.
       The two latencies are those of the interface specification, section
       Execution ports, kept in the testbench package and not taken from
       the RTL package, so a wrong package value cannot move the block and
       the models together.
   * - SFU port
     - Randomized ready and latency, results returned in any order.
   * - LSU port
     - Randomized ready and latency. It performs and returns each warp's
       requests in order and lets warps overtake each other. A hold can
       delay one warp by a fixed number of cycles. Each load is compared at
       the moment it is performed with the value the model predicts.
   * - MMA port
     - Randomized ready and latency, results returned in any order, like
       the SFU port. Each result row is computed from the three whole rows
       the port received with the MMA unit's reference arithmetic
       (``cws_mma_ref_pkg``), so every lane holds its element of D, inside
       the mask or not.
   * - APB driver
     - One setup cycle and access cycles until PREADY, with PSLVERR checked
       on every access.
   * - Checkers
     - Listed below. A watchdog fails any test that runs past 400,000 cycles
       or waits too long for the warps to finish.

The checks run in every test:

* Every traced micro-op matches the model's next (pc, mask) for its warp, so
  the per-warp issue count and (pc, mask) sequence equal the model's exactly.
* Every dispatch matches one issued micro-op of its warp and pc (exactly
  once), comes on the right port, and carries the expected opcode, immediate,
  destination and mask. Every source is compared in every lane, inactive
  lanes included, because every port gets whole register rows, and a
  disabled source and R255 must be zero in every lane.
* LSU micro-ops of one warp are dispatched in program order, at most one
  dispatch starts per cycle, and an SFU, LSU or MMA dispatch stays unchanged
  until it is taken.
* The SFU, LSU and MMA micro-ops that hold collectors, counted from the
  cycle after the trace shows them to the cycle before their port first
  offers them, are at most 4 of each unit and at most 6 together.
* The three result readies are, in every cycle, the first F ports from the
  result queue's priority pointer in the order SFU, LSU, MMA, for some F.
  The testbench follows the pointer from the readies and valids it sees.
  Every result offered is taken by the third cycle of its offer in which
  some ready is high, with at most three results of the other two ports
  taken before it.
* Every event matches the head of the model's expected events for its warp.
* At the end the model must have seen every warp finish, no issued micro-op
  may be left undispatched, every port must be empty, WARP_STATUS must show
  every warp idle, the memory must equal the model's, and the counters must
  satisfy the sum rule (read while idle, so only STALL_COUNT[0] moves between
  the first and last read).
* During reset every ready output is low, and from the second edge in reset
  every valid output is low.

Register values reach the checkers through the operands of later micro-ops.
Most kernels end with a store of every register, which puts each final value
on the LSU port where it is compared lane by lane.

Testbench unit semantics
------------------------

The block passes ALU, FMA, SFU and LSU opcodes through unchanged. The
testbench gives them the following meaning. Operands are a, b and c (sources
0 to 2), imm is the immediate and lane is the lane number.

.. list-table::
   :header-rows: 1
   :widths: 12 10 18 60

   * - Unit
     - Opcode
     - Name
     - Result per lane
   * - ALU
     - 0
     - ADD
     - a + b
   * - ALU
     - 1
     - SUB
     - a - b
   * - ALU
     - 2, 3, 4
     - AND, OR, XOR
     - a & b, a | b, a ^ b
   * - ALU
     - 5
     - MOVI
     - imm
   * - ALU
     - 6, 7
     - SHL, SHR
     - a shifted left or right (logical) by b[4:0]
   * - ALU
     - 8
     - SLT
     - 1 if a < b as signed numbers, else 0
   * - ALU
     - 9
     - LANE
     - lane
   * - ALU
     - 10
     - ADDI
     - a + imm
   * - ALU
     - 11
     - MOV
     - a
   * - ALU
     - 12
     - SEL
     - a if c is non-zero, else b
   * - ALU
     - others
     -
     - a ^ b ^ c ^ imm
   * - FMA
     - 0
     - MAD
     - a * b + c (low 32 bits)
   * - FMA
     - 1
     - MSB
     - a * b - c
   * - FMA
     - others
     -
     - a * b + c + imm
   * - SFU
     - 0
     - MIX
     - a rotated left by 7, XOR 0x9E3779B9
   * - SFU
     - 1
     - POPC
     - number of ones in a
   * - SFU
     - 2
     - REV
     - a with its bits reversed
   * - SFU
     - others
     -
     - a ^ imm
   * - LSU
     - 0
     - LD
     - memory word at a + imm
   * - LSU
     - 1
     - ST
     - writes b to the word at a + imm, returns a completion
   * - LSU
     - others
     -
     - no memory access, returns a completion

MMA opcodes keep the meaning of the specification's MMA opcodes, and both
the MMA port model and the reference model compute D with the MMA unit's
reference arithmetic. An opcode with an error returns a row of zeros.

Memory is word addressed. A word never written reads as
``(address * 0x9E3779B1) ^ 0x5BD1E995``. Within one store the lanes are
written in increasing order. The tests keep every warp in its own address
range, except where warps exchange data across a CTA barrier.

Reference model rules
---------------------

The model follows the divergence, CTA barrier, launch and fault rules of the
interface specification. A few points the specification leaves to the reader
are settled as follows, and the tests avoid the cases where another reading
would give a different result.

* A fault at issue (bad unit, bad control opcode, register out of range) is
  not traced. A stack fault (overflow, underflow, orphan SYNC) is found when
  the control micro-op resolves, so that micro-op is traced. The same holds
  for a barrier clash and a deadlock in the barrier build.
* In the barrier build the model resolves a control micro-op, with its
  regroup, when the micro-op is traced. The RESUME, EXIT or FAULT it expects
  for the warp therefore follows the order of the warp's micro-ops, and a
  warp that arrives at its CTA barrier has its next group elected at that
  moment.
* EXIT that leaves live threads pops as SYNC does but without the orphan
  check. In every test an EXIT inside a divergent region has a
  reconvergence entry below it, so both readings agree.
* Register contents are unknown after launch. The model tracks which lanes
  of which registers are known and compares only those. Every kernel writes
  its registers before it reads them.
* An MMA reads every lane of its three rows when it issues. A lane of D is
  known only when every lane it reads (four of A, four of B and its own
  lane of C) is known. The random tests draw MMAs only for warps launched
  with every lane, so that a branch condition never depends on a lane the
  model does not know.
* The model applies a store to its memory when the store issues. This gives
  the right order because warps share data only across a CTA barrier, and
  the groups of one warp share it through the LSU, which performs one warp's
  requests in issue order.
* A reset drops the model's in-flight work and takes the memory from the LSU
  model, because stores that were never performed are lost.
* The first cycle after reset is the cycle at whose end the block first sees
  ``i_rst_n`` high. CYCLE_COUNT reads n in the n-th cycle after that one.
* The pick in a cycle is the micro-op traced in that cycle. A POLICY write
  whose access phase is cycle A therefore decides the micro-op traced in
  cycle A + 1, and the one traced in cycle A still follows the old policy.

Tests
-----

Each test is selected with ``+test=NAME`` and ``+seed=N`` and ends with one
``PASS: NAME`` or ``FAIL: NAME (<n> errors)`` line. The stack build's list,
one ``NAME SEED`` a line, is in ``dv/tests/tests.txt`` and the barrier
build's in ``dv/tests/tests_barrier.txt``. Findings in the last column refer
to the rows of the Cuyuni-WS design review.

Every test runs in both builds, except ``stack_overflow_fault`` (stack build)
and the ``barrier_`` tests (barrier build). Tests with divergence build their
regions with builder helpers that emit an if/else or loop region as SSY, BRA
and SYNC in the stack build, and as BSSY ``n``, BRA and BSYNC ``n`` in the
barrier build, where the not-taken path branches over the taken one to the
BSYNC. Regions that can be live together get different barrier numbers.
Where a test needs another program in the barrier build, the table says so.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - Test
     - What it covers
     - Finding
   * - ``smoke``
     - One warp, a few ALU operations, register dump, EXIT.
     -
   * - ``fma_three_sources_one_bank``
     - Chains of three-source FMAs whose operands and destination all sit in
       one bank, on six warps.
     -
   * - ``war_stalled_collector``
     - A younger short-latency write to a register that an older SFU, LSU or
       one-bank FMA micro-op still has to read, with SFU and LSU ready low
       85% of the time.
     -
   * - ``nested_divergence_full_depth``
     - Four nested if-else levels (SSY plus divergent BRA each) reach 8 stack
       entries, with uniformly taken, never taken and unconditional branches
       at the innermost level, under four launch masks. In the barrier build
       the 15 regions use barriers 0 to 14 inside a region on barrier 15, and
       every barrier must be used under the first three masks.
     -
   * - ``partial_exit_divergent``
     - Threads exit on one path of nested divergent regions, the rest
       reconverge and finish.
     - 4
   * - ``cta_barrier_diverged``
     - Four warps reach BAR on one path while the other path waits on the
       stack, exchanging stored data across the barrier. In the barrier build
       each warp splits into three groups by two nested regions, and each
       group stores and reaches its own BAR in turn. The warp must arrive
       with three groups, then once more with one after the regions.
     -
   * - ``gto_back_to_back_issue``
     - One warp issues on consecutive cycles under greedy-then-oldest, and
       four warps finish in launch order.
     - listed
   * - ``rr_issue_bound``
     - 16 ready warps under round-robin. The longest run of issue cycles
       between two issues of one warp must be at most 16.
     -
   * - ``policy_switch``
     - POLICY written while 16 warps issue, then the round-robin bound is
       measured and the policy written back.
     -
   * - ``policy_switch_timing``
     - Two warps issue ALU producers back to back, so their dependents can
       issue in cycles T and T + 1 (result cycle plus 2). At T + 1 both
       warps are ready and the one that issued at T is the last issuer, so
       the two policies pick different warps. POLICY is written with its
       access phase in T and then in T + 1, in both directions. The pick at
       T + 1 must follow the new policy in the first case and the old one in
       the second.
     -
   * - ``launch_refusals``
     - Busy, allocation (past the file and over 32 steps), CTA count (0 and
       17) and CTA full refusals with LAUNCH_ERR cause and warp, the first
       cause kept until cleared, descriptor registers kept, a zero-size
       allocation accepted and then faulting.
     -
   * - ``launch_err_first_cause``
     - Busy, allocation and CTA count refusals and an accepted launch in a
       row keep the first cause and warp in LAUNCH_ERR. A write with bit 0
       low does not clear it. After a clear, a CTA-full refusal is the new
       first cause.
     -
   * - ``launch_burst``
     - 16 launches with only the CTA field and allocation rewritten between
       them, LAUNCH events still pending while the next launch is written.
     -
   * - ``fault_full_buffer_relaunch``
     - A bad-unit fault with both buffer entries full, the fault registers,
       then a relaunch of the slot at other pcs (a leftover micro-op would
       show as a wrong pc).
     - listed
   * - ``cta_release_with_fault_and_branch``
     - A CTA of 15 warps released by a faulting warp, next to a warp that
       resolves branches every few cycles, so that 16 events are pending at
       once.
     - listed
   * - ``cta_partial_launch``
     - Two warps of a CTA of four wait at BAR while the others are not yet
       launched (WARP_STATUS checked), the release comes with the last launch.
     -
   * - ``read_after_writeback_busy_bank``
     - Dependent chains in one warp while seven warps read and write the same
       bank.
     - listed
   * - ``fma_result_latency``
     - One warp alone runs a chain of 16 dependent FMAs, each reading the
       previous result in the next source position, with results in every
       bank. An ALU micro-op then reads the last result, an FMA reads one
       with an independent micro-op between them, and a MOVI overwrites an
       FMA result still to come. Every FMA result must come from the port
       model 6 cycles after its dispatch. A micro-op that reads or
       overwrites a result of cycle R must issue no earlier than R + 2, and
       a reader must receive the returned data as its operand. An ALU or
       FMA micro-op must issue exactly in R + 2 when it was buffered by R,
       its result slot is free of older results, the micro-op
       before it issued by R, every older micro-op was dispatched by R - 1
       and at most four results were in flight. An ALU or FMA micro-op must
       be dispatched exactly in issue + 3 when no other result is due in
       its own result cycle, it reads no bank twice, every older micro-op
       was dispatched by issue + 2 and none that reads one of its banks
       after its issue, at most four results are in flight in issue + 3,
       and at most two older results to its destination's bank came after
       issue - 8 or are still to come. The interface specification gives
       neither the write buffer's depth nor its drain, so these last two
       bounds are the test's own, chosen so that a write-buffer entry is
       free. While no result is due, the ALU and FMA result ports carry
       random warp, register and data, so a block that takes a result in
       the wrong cycle writes noise.
     -
   * - ``alu_result_latency``
     - The same with a chain of 16 ALU micro-ops, 4 cycles from dispatch to
       result, and an FMA reading the last result.
     -
   * - ``alu_fma_result_interleave``
     - One warp alone runs 48 groups, each an FMA and an ALU micro-op in
       either order, with destinations in one bank or in two, zero to two
       free micro-ops before them and zero to three between them, then a
       micro-op without a destination that reads both results. The checks
       are those of ``fma_result_latency``. The FMA reads three banks and
       the ALU micro-op the fourth. Some ALU micro-ops dispatched one and
       three cycles after an FMA, whose results come one cycle before and
       one cycle after the FMA's, must be timed exactly. These are the
       cases in which a block that expects either result one cycle off
       finds the two results in one cycle.
     -
   * - ``lsu_order_bank_conflict``
     - A store held by a bank conflict followed by a load of the same address
       from the same warp.
     - 1
   * - ``bar_store_visibility``
     - Warp 0 stores and reaches BAR, warp 1 passes BAR and loads. The LSU
       holds warp 0's requests 300 cycles and lets warp 1 overtake.
     - 16
   * - ``bar_after_store_lsu_stalled``
     - The same with the LSU ready only 10% of the time.
     - 1
   * - ``reuse_stale_after_write``
     - A reuse-flagged load waits on a stalled LSU while a younger write to
       the reused register issues, and reuse chains over a rewritten
       register.
     - 3
   * - ``reuse_after_relaunch``
     - A warp ends on a reuse-flagged micro-op and the slot is relaunched
       three times with new values in the reused register.
     - 3
   * - ``r255_sources_and_destination``
     - 2,100 micro-ops with R255 as every source and as destination on every
       port, followed by normal work, and a zero-size warp running R255-only
       code.
     - listed
   * - ``load_under_alu_stream_one_bank``
     - 15 warps stream ALU results into bank 0 while loads of warp 0 wait for
       writeback. Each load result must be used within 64 cycles of its
       return.
     - listed
   * - ``bank_one_bank_all_collectors``
     - All 16 warps read two or three rows of one bank in every micro-op,
       so all eight collectors wait on that bank. In a second phase
       micro-ops that read only the other banks or R255 are mixed in, and
       they should leave at issue + 3 while the readers of the busy bank
       wait. The run must have a cycle with every collector on one bank, an
       issue into a collector freed in that cycle and a dispatch at
       issue + 3.

       In this test and the next three every warp has 32 registers, so
       every bank holds eight rows of it, and every dispatch is checked
       against an oldest-first bound. A micro-op leaves no earlier than
       issue + 2 plus its reads of one bank, and no later than issue + 2
       plus the reads of older micro-ops still in collectors on its banks,
       its own reads and the cycles in which a bank's drain may be urgent,
       with one more cycle for each older dispatch, writeback slot taken
       ahead of it, short write credit or busy port. Dispatches within 128
       cycles of a variable-latency result write into a bank they use are
       not timed, because that write's cycle cannot be seen at the ports.
       At the end READ_COUNT must lie between the reads with every reuse
       copy lost and with every possible one used. Each test prints a
       dispatch signature, a hash of the cycle, unit, warp and pc of every
       dispatch, so that runs on two trees can be compared.
     - 57, 58
   * - ``bank_two_rows_one_collector``
     - Warps 0 to 5 read two rows of the busy bank and one register of
       another bank in every micro-op, with the pair in every pair of source
       positions. Warps 6 to 15 read one or two rows of the busy bank. Some
       micro-op's second read of the bank must have a younger reader of
       that bank waiting behind it.
     - 57, 58
   * - ``bank_urgent_drain_reads``
     - Warps 0 to 5 run if/else regions whose paths write every row of the
       busy bank with half the lanes and then read the merged rows back.
       Warps 6 to 15 keep the bank's RAM busy with reads, so the partial
       writes drain only once the drain is urgent. Some read of the busy
       bank must be held past its bound by a drain.
     - 54, 57
   * - ``bank_pressure_random``
     - Seeded programs on 16 warps, with three quarters of the sources and
       half the results in one or two banks drawn by the seed, reuse flags,
       R255 sources, loads, stores, SFU work and short divergent regions.
       SFU and LSU readiness and latency, fill gaps and the policy are
       drawn by the seed too. Seeds 1 and 2.
     - 57
   * - ``lsu_long_backpressure``
     - LSU ready held low for 3,000 cycles with loads, stores, ALU and FMA
       work on eight warps.
     -
   * - ``divergent_loads_and_sfu``
     - Nested divergence with loads, stores and SFU operations on both paths,
       eight warps.
     - 2
   * - ``waw_variable_latency``
     - Back-to-back writes of one register from SFU, LSU, ALU and FMA with
       latencies up to 80 cycles.
     -
   * - ``stack_overflow_fault``
     - The ninth push by SSY and by a divergent BRA faults with cause 4 at its
       pc. A full stack without a further push unwinds cleanly.
     -
   * - ``loop_varying_trip_counts``
     - A loop whose threads leave after 1 to 32 iterations (backward-branch
       rule) with loads, stores and SFU work inside, must not fault.
     - listed
   * - ``fault_with_work_in_flight``
     - A register fault while loads, stores, FMA and SFU work of the warp are
       in flight. WARP_STATUS must show draining, then idle, then the slot is
       relaunched.
     -
   * - ``fault_causes_and_status``
     - Register out of range (source, third source, destination, zero-size
       allocation), bad unit 6 and 7 over a register fault, bad control
       opcodes (BSSY, BSYNC, 9, 255), SYNC on an empty stack and an orphan
       SYNC, each with FAULT_STATUS, FAULT_PC, FAULT_COUNT and their clear.
       The barrier build takes SSY and SYNC as the bad opcodes, and a barrier
       clash and a deadlock in place of the two stack faults.
     -
   * - ``other_build_ctrl_faults``
     - The two reconvergence opcodes of the other build (BSSY and BSYNC in
       the stack build, SSY and SYNC in the barrier build) fault at issue
       with cause 3, on a warp of their own and on the taken path of a
       divergent region.
     -
   * - ``fault_count_and_clear``
     - Five faults of different causes on five warps, one after another.
       FAULT_COUNT counts each while FAULT_STATUS and FAULT_PC keep the
       first. A write with bit 0 low changes nothing, a write of 1 clears
       all three, and the next two faults count from 1 with the first of
       them kept. The barrier build takes a barrier clash and a deadlock
       in place of the two stack faults.
     -
   * - ``warp_status_states``
     - One WARP_STATUS read shows all four states at once: a warp active with
       its micro-ops withheld by the front end, a warp waiting at BAR, a warp
       draining after EXIT and one draining after a fault, each with a load
       held in the LSU. The two draining warps go idle once their loads
       return. In the barrier build an EXIT waits for the warp's loads, so
       there the warp that drains after EXIT holds an SFU result instead.
     -
   * - ``cta_barrier_after_fault``
     - A warp faults with loads held in the LSU. The three other warps of its
       CTA wait at BAR and must be released only after its last load result.
     - 20
   * - ``reset_with_loads_in_flight``
     - Reset alone for four cycles in the middle of random traffic, a fill
       and an APB read of ID in the first cycle after it, then a new workload.
     - 21
   * - ``apb_regs``
     - Reset values, read-only and write-only behaviour, PSLVERR for unmapped,
       unaligned, read-only and partial-strobe writes with no effect, field
       read-back, STALL_COUNT[1] at a barrier, counter clear timing and the
       sum rule.
     -
   * - ``apb_back_to_back``
     - Transfers with PSEL held high from each access phase into the next
       setup phase, over every register class: read-only and unmapped words,
       unaligned addresses and partial strobes, refused launches and
       LAUNCH_ERR, the fault registers and their clear, and counter reads
       and clears. Then 600 random transfers, and launches into held warps,
       each checked by the transfers right behind it. Every transfer must
       end without wait states, with PSLVERR where the register image
       expects it and the value the image gives. Seeds 1 and 2.
     - 57
   * - ``apb_idle_address_noise``
     - One plan of transfers (every writable register written and read
       back, the word after it read, and 400 random transfers with one to
       four idle cycles between them) runs first over a quiet bus and then
       with PSEL low and the other pins changing at random in every idle
       cycle, the address often next to the coming or the last one or on a
       register with side effects. Launches into held warps follow with the
       same noise. Both runs are checked against the register image. Seeds
       1 and 2.
     - 56, 57
   * - ``apb_setup_in_last_reset_cycle``
     - Transfers whose first setup phase falls in the last cycle of a reset
       of one to four cycles, on an idle block and in the middle of traffic:
       reads of the reset values (CYCLE_COUNT reads 0 in the first cycle
       after reset), writes read back, a counter clear and a write that
       ends in PSLVERR. Then access phases that a reset of one to three
       cycles holds to its end (a LAUNCH_CMD write with a launchable
       descriptor, a POLICY write and a counter read). PREADY must stay low
       in them, and afterwards no warp may be launched and no register
       written.
     - 55, 57
   * - ``apb_counter_clear_timing``
     - Counter reads and clears checked against their access cycle. On an
       idle block every counter must read exactly, across back-to-back
       clears, clears with partial strobes or an unaligned address (which
       end in PSLVERR and clear nothing) and a write of 0. With two warps
       issuing, ISSUE_COUNT must read exactly and READ_COUNT within the
       reads that can fall between clear and read, and at least one clear
       and one ISSUE_COUNT read must fall in a cycle with an issue. Then
       accepted and refused launches and LAUNCH_ERR clears, each read by
       the next transfer.
     - 57
   * - ``stall_causes``
     - Stall-cause attribution. In each phase one cause holds in every
       cycle, the counters are cleared and all eight are read, so the
       charged cause must count every cycle since the clear and every other
       counter must read 0. Phases: no warp launched (0), one warp with its
       micro-ops withheld (2), a head waiting on an SFU result held for a
       long time (3), a warp alone at BAR (1), then BAR and withheld
       micro-ops (2), then those two and the SFU dependency (3), then the
       SFU port refusing while ten warps offer 30 SFU micro-ops, so exactly
       five issue (one offered and four at the SFU cap) and the ready heads
       left are over the cap (4). A busy phase with
       ALU, FMA, SFU and LSU work checks the sum rule, ISSUE_COUNT against
       the trace, cause 1 at 0 and cause 5 at most ISSUE_COUNT.
     -
   * - ``random`` and ``random_long``
     - Random structured programs on 16 warps in CTAs of one to four:
       ALU, FMA, SFU and LSU operations on random registers, random reuse
       flags, MMAs after about one operation in ten in warps launched with
       every lane (some with an erroring opcode, no destination or C
       disabled), nested if-else, divergent loops, BAR, about one warp in ten
       ending in a fault, random launch masks, fill gaps, SFU and LSU
       backpressure and latency, LSU holds, random policy writes, two waves
       of launches. In the barrier build the regions of one block share a
       convergence barrier and nested blocks get others, starting from a
       random number. The barrier build also draws uniformly taken, never
       taken, R255 and unconditional branches over a few operations, and one
       region per program whose taken lanes (those below a random count up
       to 8) exit.
     -
   * - ``perf_alu``
     - Issue rate over 20,000 cycles, 16 warps, independent two-source ALU
       work, target at least 0.92.
     -
   * - ``perf_fma``
     - The same with three-source FMA work, target at least 0.80.
     -
   * - ``perf_latency``
     - Issue-to-dispatch latency of isolated micro-ops on all four ports over
       20,000 cycles, target 3 cycles for every one.
     -
   * - ``perf_mixed_alu_fma``
     - Issue rate of alternating ALU and FMA work over 5,000 cycles, reported
       without a target.
     - 15
   * - ``perf_divergent``
     - Issue rate of divergent code on 16 warps over 20,000 cycles, with a
       target of at least 0.90 in the barrier build and none in the stack
       build. Each warp runs five rounds of a loop whose lanes
       leave after 4 to 19 iterations, with two short if/else regions in its
       body, and the model checks every micro-op as usual. No warp may finish
       inside the window. The barrier build also reports the fraction of
       cycles in which the divergence unit is busy (``ctrl_ready`` of
       ``cws_top`` low) and the fraction in which a control micro-op waits
       for it (``ctrl_valid`` high and ``ctrl_ready`` low). This handshake
       between dispatch and the divergence unit is the only internal signal
       that the testbench reads. A gate-level netlist has no such names, so
       gate-level runs leave the probe out and the test then fails in the
       barrier build.
     -
   * - ``sfu_lsu_outstanding_limit``
     - Warp 0 has 64 SFU micro-ops and warp 1 64 LSU micro-ops without a
       destination, behind units that take them and return none of theirs,
       while warps 2 and 3 work through both units. Each held warp must
       offer exactly 63 and issue neither its 64th nor the EXIT behind it.
       One result taken in cycle T must then let the 64th issue in T + 3
       and be offered in T + 6.
     -
   * - ``lsu_limit_held_at_issue``
     - Warp 0 has 87 LSU micro-ops without a destination, with an ALU
       micro-op behind every fourth one, behind an LSU that takes them and
       returns none of them, while warps 1 to 15 run ALU work under loose
       round-robin. For 2,000
       cycles from the cycle after its 63rd is offered, warp 0 must have no
       micro-op in a collector (issued and not yet offered on a port) and
       must not issue its 64th, no cycle may count as cause 4, and every
       other warp must issue. Once the others have finished, every cycle
       must count as cause 3. One completion taken in cycle T must let the
       64th issue in T + 3 and be offered in T + 6, with one cause 5 cycle,
       and the ALU micro-op behind it issues before the next LSU micro-op
       waits again.
     -
   * - ``mma_pair_reuse``
     - One warp alone runs MMA pairs with reuse on A and B, the two slices
       of one MMA. With the second of each pair held in the front end until
       the first is offered, READ_COUNT must rise by exactly 4 a pair. The
       pairs are then sent freely, with the C of every other pair in the
       bank of its B, so that some seconds issue before their first's
       dispatch cycle. Such a pair must read 6 rows and every other pair 4,
       and at least one pair must read 6. ISSUE_COUNT must rise by 2 a pair
       in both runs.
     - X4
   * - ``mma_chain``
     - Four warps each run six MMAs a slice, every D the next C, over the
       sign and wrap or saturate variants.
     -
   * - ``mma_partial_mask``
     - MMAs in nested divergent regions, written into registers that hold
       known values in every lane, then one MMA with the full mask reading
       the mixed rows. The dispatch check sees whole rows, and the final
       register dump sees that only active lanes were written.
     -
   * - ``mma_no_dst``
     - 24 MMAs without a destination, with R255 as destination and with
       ``dst_en`` low over a register number that a later micro-op reads.
       Then a warp exits with six completions held in the MMA port and must
       read as draining in WARP_STATUS until they return.
     - X4
   * - ``mma_x1_disabled_source``
     - An FMA, an SFU micro-op, a store and an MMA, each with reuse on all
       three sources, each followed by an MMA of the same warp whose third
       source names the same register but is disabled, or is R255. The MMA
       port must get zeros as C, and D must equal A x B. One warp runs at a
       time.
     - X1
   * - ``mma_outstanding_limit``
     - Warp 0 has 63 MMAs without a destination behind a port that takes
       them and returns none, then three more whose enabled sources are in
       three banks, in two (one extra read) and in one (two extra reads),
       while warps 1 and 2 run MMA and ALU work. Warp 0 must offer exactly
       63 and issue nothing behind them, then charge every cycle to cause 3
       once alone. Each completion taken in cycle T must let the next held
       MMA issue in T + 3 and be offered in T + 6, T + 7 and T + 8.
     - X4
   * - ``var_ports_stalled_caps``
     - Three phases in which two of the SFU, LSU and MMA ports refuse their
       dispatches under round-robin. Two warps bring the first unit to its
       cap of 4 collectors, two more bring the three units together to
       their cap of 6, and warps 4 to 15 run ALU work. The ports then keep
       refusing for 2,000 cycles (SFU and LSU), then 600 cycles (LSU and
       MMA, and MMA and SFU).
       Every ALU warp must issue, ALU micro-ops must issue in every block of
       100 cycles, and the ALU issue rate is printed without a target.
     - X5
   * - ``caps_ctrl_behind_refused_lsu``
     - The LSU holds its ready low throughout. Warps 0 to 4, each in its own
       CTA of one warp, run a store without destination or sources and
       EXIT. Warp 0's store is offered on the port and the other four wait
       in collectors at the LSU's cap of 4, so their EXITs must wait at
       issue. In the stack build warp 0's EXIT issues and the warp drains,
       and in the barrier build it waits for the store's completion.
       WARP_STATUS must show this, and with the store warps alone every
       cycle must count as cause 3. Warps 5 to 15 then each get 40 ALU
       micro-ops without sources or destination (the first sets R0), a BRA
       on R0 to the next pc after every tenth, taken by every active
       thread, and EXIT. They must issue at least 200 of their 440 ALU
       micro-ops and some BRAs in the 400 cycles from their first launch,
       while the store warps issue nothing. Once they have finished, cause 3
       is checked again. The LSU then takes the stores and every warp must
       exit once.

       In this test and the next two, every control micro-op must issue
       from D + 1, D being the dispatch cycle of its warp's last older SFU,
       LSU or MMA micro-op, and never in the cycle after an SFU, LSU or MMA
       micro-op of its warp. A BAR, or an EXIT in the barrier build, must
       issue from T + 3, T being the cycle in which its warp's last LSU
       result was taken. Every result in these tests is a completion
       without a destination, so it leaves the result queue in T + 1 and
       T + 3 is Q + 2. While no ALU warp runs, a store warp's control head
       that can issue by these rules must not leave a cycle without issue,
       so the head issues at D + 1 or Q + 2 unless another warp issues.
     - 41, 42, 43, 44, 52
   * - ``caps_bar_behind_slow_stores``
     - The LSU takes every dispatch and holds every completion. Warps 0 to
       7, each in its own CTA of one warp, run a store, BAR and EXIT, so
       each BAR waits at issue for its store's completion and holds no
       collector. Every cycle must count as cause 3 with the store warps
       alone, and again after warps 8 to 15 have run the branching ALU work
       of ``caps_ctrl_behind_refused_lsu``, which must issue at least 200
       of its 320 ALU micro-ops in the 400 cycles from the first launch. The
       completions then return and every warp must exit once. The issue
       cycles are checked as in ``caps_ctrl_behind_refused_lsu``.
     - 41, 42, 43, 52
   * - ``caps_exit_behind_slow_stores``
     - ``caps_bar_behind_slow_stores`` without the BAR. In the barrier build
       each EXIT waits at issue for its store's completion and the checks
       are the same. In the stack build each EXIT issues after its store's
       dispatch cycle, WARP_STATUS must show warps 0 to 7 draining while
       their completions are held, and with no warp active every cycle must
       count as cause 0.
     - 41, 42, 43, 47
   * - ``mma_result_queue_fairness``
     - SFU, LSU and MMA results of twelve warps are held in the port models
       and released together while four warps run ALU and FMA work, so all
       three result ports offer for at least 200 cycles. The result queue
       checker bounds every wait, and the longest waits are printed.
     -
   * - ``barrier_election_lock_holder``
     - Threads 0 and 31 spin on a flag at one pc, threads 1 and 30 at
       another, and thread 15 holds the flag in a loop of 160 slots at a
       third. After each yield of the holder the groups must run in the
       order that the election rule gives (1 and 30, 0 and 31, 1 and 30,
       then 15), and no more than 31 spinning groups may run between two
       runs of the holder.
     -
   * - ``barrier_bssy_clash``
     - An outer if/else under barrier 0 whose arms both run BSSY 1. The
       first arm yields after 64 slots inside its region, and the second
       BSSY 1 faults with cause 8 at its pc with nothing issued after it.
       BSSY again on a barrier whose live members are all in the group (a
       loop top), and after the other members exited, must not fault.
     -
   * - ``barrier_exit_completes_bsync``
     - One group parks at BSYNC 0 and the other members exit afterwards, so
       the EXIT releases the barrier (two warps, one with a partial launch
       mask). In a third warp the members exit first and the BSYNC releases
       without them.
     -
   * - ``barrier_deadlock_fault``
     - The example of the specification (threads 0 to 3 parked at B0,
       threads 4 to 7 at B1) and a warp with some threads at BSYNC and the
       rest at BAR fault with cause 7 at the pc of the micro-op that ended
       the last group. The other warp of the second CTA, waiting at BAR, is
       released once the faulted warp has drained.
     -
   * - ``barrier_spin_lock``
     - An intra-warp spin lock on four warps. A turn word in memory names
       the lane that may enter, each lane adds its number to a sum, holds
       the lock for 1 to 37 loop iterations and passes the turn on. A holder
       that runs past 64 slots yields to the spinners, which see no change
       of the turn until they yield back, so the test completes only under
       the 64-slot rotation. Each sum must be 496.
     -
   * - ``barrier_empty_launch_mask``
     - Three warps launched with an empty mask run a few operations and send
       EXIT at their first control micro-op (BSSY, BAR, BRA). The one at BAR
       is in a CTA of two, whose other warp waits at BAR until it has exited.
     -
   * - ``barrier_exit_completes_arrival_store``
     - A warp of a CTA of two splits: its odd lanes wait at BAR, then its
       even lanes store to shared words and exit, which completes the warp's
       arrival. The store is held 300 cycles in the LSU. The other warp
       waits at BAR and then loads the shared words, so it reads the stored
       values only if the EXIT waited for the store's completion. The
       release must come after that completion, and the first warp must
       resume at the pc after its BAR.
     -
   * - ``barrier_overlap_16_warps``
     - The 16 warps of one CTA wait at a BAR whose next micro-op is a
       divergent BRA, so all 16 regroup within a few cycles of the release.
       Each warp then runs if/else regions two levels deep inside an outer
       region, BSYNC releases, a spin lock (one thread holds a flag in a loop
       of 90 slots while the others load it until it is set, so the two take
       turns through the 64-slot rotation), a second BAR and a loop whose
       lanes leave after 1 to 8 iterations. The seed draws the split lanes,
       the holder, about one partial launch mask in four, fill gaps and SFU
       and LSU latency and backpressure. Besides the model's check of every
       micro-op, each warp's issue count must equal that of a second model
       that runs the same kernels alone, stepping the warps in turn. The
       first micro-op after each release must be filled into all 16 warps
       within 32 cycles, and every warp must yield and release at least four
       barriers by BSYNC. How soon the BRAs issue depends on the divergence
       unit, so that spread is only reported.
     -
   * - ``barrier_reset_mid_regroup``
     - The kernels of ``barrier_overlap_16_warps`` on 16 warps, with a reset
       once three to six warps (drawn by the seed) have had a divergent BRA
       of the first or the second burst issued at least 3 cycles earlier
       and not yet answered. The first cycle after reset carries a fill
       offer and the setup phase of a ``LAUNCH_PC`` write, and the fill must
       not be taken. WARP_STATUS and FAULT_STATUS must read 0, and 16 new
       kernels then run to the end with the issue counts checked as above.
     -
   * - ``barrier_cross_cta_arrival``
     - Two CTAs of two warps meet at CTA barriers in 12 rounds under
       round-robin, while 12 other warps run a round of the
       ``perf_divergent`` kernel. A round stores a word per lane, waits at a
       BAR, runs 0 to 2 micro-ops, waits at a second BAR and loads the other
       warp's word. Every third round each warp reaches the second BAR in two
       groups. At least one round must have the two warps' last BARs issued
       in consecutive cycles.
     -
   * - ``barrier_cross_deadlock``
     - After the release of a BAR of all 16 warps, one warp drawn by the
       seed runs the deadlock example of the specification while the others
       run the regions of ``barrier_overlap_16_warps``. FAULT_STATUS,
       FAULT_PC and FAULT_COUNT must show one cause 7 fault at the pc of the
       BSYNC, another warp must issue a control micro-op within 8 cycles of
       it, and the others' second BAR must release once the faulted warp has
       drained.
     -
   * - ``barrier_cross_exit``
     - After the release of a BAR of all 16 warps, the odd warps exit the
       taken lanes of their split at once, and in every warp the lanes of a
       nested region exit while the rest of the region parks or has parked
       at its BSYNC. Each EXIT must issue once, and some EXIT must release a
       barrier.
     -
   * - ``barrier_cross_relaunch``
     - Warp 0 runs seven short kernels that split their lanes at once (every
       other one exits a part of them), while warps 4 to 15 run two rounds
       of the ``perf_divergent`` kernel. After each EXIT event the test polls
       WARP_STATUS and writes ``LAUNCH_CMD`` as soon as warp 0 shows idle,
       with the descriptor written before. At least four other warps must be
       active at every relaunch.
     -
   * - ``barrier_cross_bssy_bsync``
     - Warps 2p and 2p + 1 use one barrier number per round in 12 rounds
       after a BAR of all 16 warps. The even warp splits under its BSSY and
       its second group's BSYNC releases the barrier, while the odd warp runs
       (8r + p) / 3 ALU micro-ops in round r and then its own BSSY, split and
       BSYNC on the same number. At least one odd warp's BSSY must issue
       within 3 cycles of its partner's releasing BSYNC.
     -

Cover points
------------

Each cover point is a ``cover property`` at the end of ``tb_top``, sampled at
the rising clock edge and disabled in reset. Most of them watch the block's
ports. The ones that need to know what a micro-op did (branch kinds, stack
depth, barrier releases, causes present) are computed by the monitor from the
reference model, the front end and the port models, which raise a one-cycle
pulse that the property counts one cycle later. Every test therefore runs two
more cycles before it ends. The coverage run counts every cover point with
Verilator over the whole list, and its report prints the hit count of each one
and fails when one is never hit. The simulator evaluates the same properties.
The tests named below are the ones that hit each point at the listed seeds.

* ``c_event_launch``, ``c_event_resume``, ``c_event_exit`` and
  ``c_event_fault`` count the events of each kind. LAUNCH and EXIT come from
  nearly every test, RESUME from every test with a branch or a barrier, and
  FAULT from the fault tests, ``launch_refusals``, ``stack_overflow_fault``,
  ``warp_status_states`` and every random seed.
* ``c_event_burst`` counts events in 14 consecutive cycles (``NUM_WARPS`` -
  2), as when one barrier releases many warps. Only
  ``cta_release_with_fault_and_branch`` hits it, with 15 events back to back.
* ``c_fault_reg_range``, ``c_fault_bad_unit``, ``c_fault_bad_ctrl``,
  ``c_fault_stack_over``, ``c_fault_stack_under`` and
  ``c_fault_orphan_sync`` count FAULT events with each cause of the stack
  build. The first three come from ``fault_causes_and_status``,
  ``fault_count_and_clear``, the random tests and the other tests that end a
  warp with a fault, stack overflow only from ``stack_overflow_fault``, and
  the last two only from ``fault_causes_and_status`` and
  ``fault_count_and_clear``.
* ``c_branch_divergent_forward`` and ``c_branch_divergent_backward`` count
  divergent BRAs by the direction of their target, ``c_branch_uniform_taken``
  and ``c_branch_uniform_not_taken`` conditional BRAs taken by every active
  lane or by none, ``c_branch_unconditional`` BRAs with source 0 disabled and
  ``c_branch_r255`` BRAs on R255. The kind comes from the model's lane values
  before the BRA steps it. The random programs (``random``, ``random_long``
  and the traffic of ``reset_with_loads_in_flight``) hit the first four.
  Forward divergence also comes from the divergence and fault tests, backward
  divergence from ``loop_varying_trip_counts``, uniform branches from
  ``nested_divergence_full_depth``, ``loop_varying_trip_counts`` and
  ``cta_release_with_fault_and_branch``, and unconditional and R255 branches
  only from ``nested_divergence_full_depth`` and ``stack_overflow_fault``.
* ``c_stack_full`` counts a push that fills a warp's stack to 8 entries in the
  model (``nested_divergence_full_depth``, ``stack_overflow_fault``). The
  ninth push is ``c_fault_stack_over``.
* ``c_exit_partial`` counts an EXIT that leaves live threads
  (``partial_exit_divergent``). EXIT of the last threads is
  ``c_event_exit``.
* ``c_release_by_arrival``, ``c_release_by_exit`` and ``c_release_by_fault``
  count CTA barrier releases in the model by what released them, a BAR that
  completes the count, an EXIT or a fault of a warp of the CTA. The model
  counts a faulted warp as exited at once, while the block waits until it has
  drained, which ``cta_barrier_after_fault`` checks. Release by arrival comes
  from the barrier tests, the other tests with a BAR and the random tests,
  release by an exit only from the random tests, and release by a fault from
  ``cta_barrier_after_fault``, ``cta_release_with_fault_and_branch``,
  ``random`` at seed 58 and ``random_long`` at seed 89.
* ``c_bar_before_cta_launched`` counts a BAR issued while the CTA has fewer
  warps launched than its count (``cta_partial_launch``,
  ``cta_release_with_fault_and_branch``, ``cta_barrier_after_fault`` and the
  tests that launch a CTA of two one warp at a time).
* ``c_launch_refused_busy``, ``c_launch_refused_alloc``,
  ``c_launch_refused_cta_count`` and ``c_launch_refused_cta_full`` count
  LAUNCH_CMD writes that the model refuses with each cause
  (``launch_refusals``, ``launch_err_first_cause``).
* ``c_pslverr_unmapped``, ``c_pslverr_unaligned``, ``c_pslverr_read_only``
  and ``c_pslverr_partial_strobe`` count accesses that end with PSLVERR, for
  an unmapped word, an unaligned address, a write to a read-only register and
  a write to a writable register with partial strobes (``apb_regs``).
* ``c_sfu_dispatch_held`` and ``c_lsu_dispatch_held`` count dispatches that
  wait at least one cycle for ready and are then taken.
  ``c_sfu_dispatch_held_long`` and ``c_lsu_dispatch_held_long`` count holds
  that reach 100 cycles. Short holds come from the random tests,
  ``war_stalled_collector``, ``waw_variable_latency``, ``stall_causes`` and
  ``reset_with_loads_in_flight``, and on the LSU also from
  ``lsu_long_backpressure``, ``bar_after_store_lsu_stalled``,
  ``reuse_stale_after_write`` and ``divergent_loads_and_sfu``. The long SFU
  hold comes from ``stall_causes`` and the long LSU hold from
  ``lsu_long_backpressure``.
* ``c_sfu_result_out_of_order`` counts an SFU result returned while an older
  SFU dispatch is still out, and ``c_lsu_result_across_warps`` an LSU result
  returned while an older LSU dispatch of another warp is still out. Both are
  hit by the random tests, ``war_stalled_collector``,
  ``waw_variable_latency``, ``stall_causes`` and ``divergent_loads_and_sfu``,
  the LSU one also by the LSU and barrier tests.
* ``c_mma_dispatch_held`` counts an MMA dispatch that waits at least one
  cycle for ready and is then taken, and ``c_mma_dispatch_held_long`` one
  that waits 100 cycles. Short holds come from the random tests, long ones
  from ``var_ports_stalled_caps``. ``c_mma_result_out_of_order`` counts an
  MMA result returned while an older MMA dispatch is still out (random
  tests, ``mma_result_queue_fairness``).
* ``c_three_results_valid`` counts a cycle in which the SFU, LSU and MMA
  ports all offer a result (``mma_result_queue_fairness``).
* ``c_sfu_outstanding_limit``, ``c_lsu_outstanding_limit`` and
  ``c_mma_outstanding_limit`` count cycles in which a warp has 63
  dispatches of the unit offered and their results not taken
  (``sfu_lsu_outstanding_limit``, ``lsu_limit_held_at_issue`` and
  ``mma_outstanding_limit``).
* ``c_sfu_collector_cap``, ``c_lsu_collector_cap`` and
  ``c_mma_collector_cap`` count cycles in which the unit's micro-ops hold 4
  collectors, and ``c_var_collector_cap`` cycles in which the three units'
  micro-ops hold 6 together, counted as in the cap check above. Each phase
  of ``var_ports_stalled_caps`` brings one unit to its cap and the three
  together to theirs.
* ``c_back_to_back_issue`` counts one warp traced in two consecutive cycles.
  Every test hits it, ``perf_alu`` most often.
* ``c_all_warps_issue_gto`` and ``c_all_warps_issue_rr`` count rounds in
  which all 16 warps have issued since the last POLICY write or the last
  round, under each policy. The testbench follows the policy from the POLICY
  writes on the bus. Greedy-then-oldest rounds come from the performance
  tests, ``launch_burst``, ``policy_switch``,
  ``load_under_alu_stream_one_bank``, ``cta_release_with_fault_and_branch``
  and the random tests, and round-robin rounds from ``rr_issue_bound``,
  ``policy_switch`` and the random tests.
* ``c_policy_to_rr_on_split``, ``c_policy_to_rr_before_split``,
  ``c_policy_to_gto_on_split`` and ``c_policy_to_gto_before_split`` count
  POLICY writes that change the policy, with the access phase in the cycle in
  which the two policies pick different warps, or in the cycle before it.
  ``policy_switch_timing`` records that cycle and hits each point once.
* ``c_stall_idle_counts``, ``c_stall_wait_counts``, ``c_stall_empty_counts``,
  ``c_stall_scoreboard_counts``, ``c_stall_collector_counts`` and
  ``c_stall_pipeline_counts`` count reads of STALL_COUNT[0] to [5] that are
  not zero. Causes 0, 2, 3 and 5 are hit by the counter check at the end of
  nearly every test, cause 1 by the barrier tests, and cause 4 by the busy
  tests (performance, random, LSU and bank tests, ``stall_causes``).
* ``c_stall_idle_alone``, ``c_stall_wait_alone``, ``c_stall_empty_alone``,
  ``c_stall_scoreboard_alone`` and ``c_stall_collector_alone`` count
  phases in which, after a COUNTER_CTRL clear, the reads of all six
  STALL_COUNT registers show that cause as the only one counted
  (``stall_causes``, and for cause 0 also ``apb_regs``).
* ``c_stall_empty_over_lower``, ``c_stall_scoreboard_over_lower`` and
  ``c_stall_collector_over_lower`` count such phases for causes 2, 3 and 4
  in which every lower cause from 1 up was present in every cycle from the
  clear to the last read (``stall_causes``). The testbench takes cause 1 as
  present when a model warp waits at BAR, cause 2 when an active warp has no
  micro-op buffered, and cause 3 when an active warp has micro-ops buffered
  while one of its SFU or LSU results is out.
* ``c_warp_status_all_states`` counts a WARP_STATUS read that shows idle,
  active, waiting and draining warps (``warp_status_states``).
* ``c_fault_count_several`` counts a FAULT_STATUS clear after FAULT_COUNT has
  read 2 or more since the last clear (``fault_count_and_clear``,
  ``stack_overflow_fault``).

The bank checks of the four ``bank_`` tests raise five more points, which
run in both builds and are hit only by those tests. The hit counts are those
of the last coverage run.

.. list-table::
   :header-rows: 1
   :widths: 30 36 12 22

   * - Cover point
     - Counts
     - Hits (stack, barrier)
     - Tests
   * - ``c_bank_every_collector_one_bank``
     - A cycle in which all eight collectors hold micro-ops that read one
       bank
     - 3,613 and 3,382
     - all four
   * - ``c_bank_issue_into_freed_collector``
     - An issue into a collector freed by a dispatch in the same cycle,
       after a cycle with every collector busy
     - 3,654 and 3,460
     - all four
   * - ``c_bank_exact_beside_conflicts``
     - A dispatch at issue + 3 while at least four older collectors read
       other banks
     - 37 and 35
     - ``bank_one_bank_all_collectors``, ``bank_urgent_drain_reads``,
       ``bank_pressure_random``
   * - ``c_bank_second_row_younger_behind``
     - A micro-op's second read of one bank with a younger reader of that
       bank waiting behind it
     - 6,005 and 6,039
     - all four
   * - ``c_bank_read_held_by_drain``
     - A dispatch later than its bound counted without urgent drains, so a
       drain must have refused its reads
     - 75 and 117
     - all four, most of them (70 and 111) ``bank_urgent_drain_reads``

The points above are those of the stack build. The barrier build has the
same points except the four of the reconvergence stack
(``c_fault_stack_over``, ``c_fault_stack_under``, ``c_fault_orphan_sync``
and ``c_stack_full``), and it adds the points below, which exist only in the
barrier build, so each build's coverage run expects only its own points. The
regroup points come from the model's record of the control micro-op that the
trace shows. In the barrier build the shared points are hit by the same
tests as above, apart from the stack tests, except that
``c_branch_divergent_backward`` also comes from ``barrier_spin_lock`` and
``c_exit_partial`` also from ``barrier_bssy_clash`` and
``barrier_exit_completes_bsync``.

* ``c_fault_deadlock`` and ``c_fault_barrier_clash`` count FAULT events with
  causes 7 and 8 (``barrier_deadlock_fault``, ``barrier_bssy_clash``,
  ``fault_causes_and_status`` and ``fault_count_and_clear``).
* ``c_barrier_split`` counts a divergent BRA that splits a group. Every test
  with a divergent region and the random tests hit it.
* ``c_barrier_release_by_bsync`` and ``c_barrier_release_by_exit`` count
  regroups after a BSYNC or an EXIT that release a convergence barrier.
  Release by BSYNC comes from every test with a region that reconverges,
  release by EXIT from ``barrier_exit_completes_bsync``,
  ``partial_exit_divergent``, ``reset_with_loads_in_flight`` and the random
  tests.
* ``c_barrier_yield`` counts a group that yields at the 64-slot limit
  (``barrier_election_lock_holder``, ``barrier_spin_lock``,
  ``barrier_bssy_clash``, the loop of ``cta_release_with_fault_and_branch``,
  ``reset_with_loads_in_flight`` and most random seeds).
  ``c_barrier_yield_same_pc`` counts a yield after which no ready thread is
  at another pc, so the yielding pc is elected again
  (``cta_release_with_fault_and_branch``, ``barrier_spin_lock``, the same
  random seeds).
* ``c_barrier_election_wrap`` counts an election whose search passes the last
  thread and goes on from thread 0, or comes back to the previously elected
  thread. The lock, spin-lock, exit, loop, nesting and random tests hit it.
* ``c_barrier_arrival_groups`` counts a warp that arrives at its CTA barrier
  with threads that reached BAR in more than one group
  (``cta_barrier_diverged``).

With these, the stack build has 78 cover points in all and the barrier
build 83.

The specification gives the cycles that count as cause 5 (pipeline).
``stall_causes`` checks it only as bounded (0 in every steady phase and at
most ISSUE_COUNT in its busy phase, with the sum rule around it), and
``stall_pipeline_exact`` checks exact counts for single fills, a run of
back-to-back fills and a head freed by an ALU result.

Results
-------

The whole list was run with both simulators on the same tree, at the seeds in
``dv/tests/tests.txt``. Every test passed. The measured figures were:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - ALU issue rate, 16 warps
     - 1.000
     - at least 0.92
   * - FMA issue rate, 16 warps
     - 0.995
     - at least 0.80
   * - Issue to dispatch, no conflict
     - 3 cycles for every dispatch
     - 3 cycles
   * - Longest round-robin gap
     - 16 issue cycles
     - at most 16
   * - Load result to first use under an ALU stream
     - 3 cycles
     - at most 64
   * - Mixed ALU and FMA issue rate
     - 0.898
     - none
   * - Divergent-code issue rate, 16 warps
     - 0.990
     - none

Besides the listed seeds, ``random`` passed on seeds 1, 2, 4 to 7 and 10 to
40, and ``random_long`` on seeds 3, 8 and 41 to 43, under Verilator only.
The Verilator build of the testbench with the design takes about 3 minutes
with 8 compile jobs and about 12 minutes with one, most of it in the design's
sequential logic. The whole list then runs in about 20 seconds on 6 cores.
A single warp alone issues at most two micro-ops in three cycles, because
its buffer does not take a fill in a cycle in which both entries are full.
The specification states this, and with two or more warps the rate is not
limited by it.

The five tests ``stall_causes``, ``policy_switch_timing``,
``warp_status_states``, ``fault_count_and_clear`` and
``launch_err_first_cause`` were added later and passed with both simulators
at seed 1. In the busy phase of ``stall_causes`` cause 5 counted 232 cycles
against 680 issues, and cause 4 none.

``make coverage`` measures each build over its own list and the unit
testbenches that belong to it. The last run gave 99.6% of lines and 99.8% of
branches in the stack build and 100.0% of both in the barrier build, and
every cover point of each build was hit. The stack build's only miss is a
stack pop that runs past the bottom, which the stack proof shows to be
unreachable for EXIT.

The barrier build's list was run under Verilator only, at the seeds in
``dv/tests/tests_barrier.txt``, and every test passed. The figures were an ALU issue rate of 1.000, an FMA issue rate of
0.993, 3 cycles for every one of 1,816 dispatches, a longest round-robin gap
of 16 issue cycles, 26 cycles from a load result to its first use under the
ALU stream (3 in the stack build), a mixed rate of 0.938 and a divergent-code
rate of 0.642.
Besides the listed seeds, ``random`` passed on seeds 1 to 10 and 12 to 21,
and ``random_long`` on seeds 3, 8, 41 and 42. In
``barrier_election_lock_holder`` at most 3 spinning groups ran between two
runs of the holder, and each warp of ``barrier_spin_lock`` yielded 62 times
in 5,209 micro-ops. A Verilator run of the whole barrier list with
``--coverage-user`` hit every cover point of the barrier build.

The seven tests of overlapping regroups and cross-warp cases
(``barrier_overlap_16_warps``, ``barrier_reset_mid_regroup`` and the
``barrier_cross_`` tests) were added later. They were run against two
divergence units, the one that resolves one regroup at a time and the
pipelined one whose regroups of different warps overlap.

With the first unit each of them passed under the simulator at seeds 1, 2
and 3 and under Verilator at the seeds of the list, where
``barrier_cross_relaunch`` still gave the other warps one round of the
kernel in place of two. The 16 BRAs after the
first release issued over 129 to 789 cycles, because their control
micro-ops waited in the collectors for the unit, while the loop after the
second release issued over 15. ``perf_divergent`` fails its target there at
0.642 (busy 0.764, waiting 0.761) and is listed in
``dv/tests/known_issues.txt``.

With the pipelined unit each of them passed under the simulator at seeds 1
to 3, ``barrier_overlap_16_warps`` and ``barrier_reset_mid_regroup`` also at
seeds 4 to 8 and the other four ``barrier_cross_`` tests at seeds 4 and 5.
The 16 BRAs after the first release issued over 15 cycles, the resets came
with three to six warps waiting for a regroup, and ``perf_divergent`` reached
0.993, with the unit busy in 0.037 of the cycles and a control micro-op
waiting for it in 0.016. In both units ``barrier_cross_bssy_bsync`` had four
BSSYs issued 1 cycle after the partner's releasing BSYNC, and
``barrier_cross_cta_arrival`` had the two last BARs of a round in
consecutive cycles in 5 to 8 of the 24 rounds.

The MMA port, the collector caps and the result queue's rotating priority
came with the tests ``mma_pair_reuse``, ``mma_chain``,
``mma_partial_mask``, ``mma_no_dst``, ``mma_x1_disabled_source``,
``mma_outstanding_limit``, ``var_ports_stalled_caps`` and
``mma_result_queue_fairness``, and with MMA micro-ops in the random tests.
Both lists then ran under Verilator at their seeds in one ``make test``
with the pipelined barrier unit, and every test passed. The ALU and FMA
issue rates were 1.000 and 0.989 in the stack build and 1.000 and 0.983 in
the barrier build, the mixed rate 0.909 and 0.908, and the divergent-code
rate 0.990 and 0.993. The FMA rate fell from 0.995 because each warp of
``perf_fma`` stores its 24 registers at its end, and those stores reach the
LSU cap while the warps finish. In ``var_ports_stalled_caps`` the ALU warps
issued at about 0.63 micro-ops per cycle while the SFU and LSU held their
readies low, a figure the specification does not bound.

The tests ``stall_pipeline_exact``, ``two_faults_one_cycle`` and
``sfu_lsu_outstanding_limit`` and the unit testbench ``tb_apb_regs`` cover a
deterministic cause 5 phase, two faults raised in one cycle, the outstanding
limits and, at an 8-bit counter width, FAULT_COUNT saturation and counter
wrap. In every cycle of the two limit tests, each warp's SFU and LSU
micro-ops issued, and its dispatches offered, less its results taken, must
be at most 63.

The unit testbench ``tb_apb_regs`` gained cases with the APB select
registers. It runs back-to-back transfers with PSEL held high between them,
resets of one and three cycles inside a transfer, a setup phase in the last
reset cycle, and a reset of both the requester and the block that drops a
write. Access phases without a setup phase (a COUNTER_CTRL write, an
unmapped read and an ID read) must end in PSLVERR and have no effect, and
PENABLE held high for extra cycles repeats the read and then the write. Its
model counts READ_COUNT from random bank reads, and the count is read across
its wrap.

``perf_divergent`` and ``lsu_limit_held_at_issue`` were added, and
``sfu_lsu_outstanding_limit`` rewritten, when the outstanding limit moved to
issue. Both lists were then run under Verilator at their seeds and every test
passed. The three tests also passed at seeds 2 to 4 in both builds, and at
seed 1 under the simulator. In ``perf_divergent`` the barrier build's
divergence unit was busy in 76.4% of the window's cycles and a control
micro-op waited for it in 76.1%, so on this kernel the unit sets the barrier
build's rate. Greedy-then-oldest gives the youngest warps few turns. In the
window the stack build's warps issued from 2,050 micro-ops (warp 0) down to
none (warps 14 and 15), and the barrier build's from 1,126 down to none
(warp 15). In ``lsu_limit_held_at_issue`` no cycle of the 2,000-cycle hold
was charged to cause 4, and in both builds the 64th LSU micro-op issued 3
cycles and was offered 6 cycles after the completion that freed it. Under the
simulator a long test such as ``perf_alu`` or ``perf_divergent`` takes about
12 GB of memory. The barrier build's top-level list has been run under the simulator
only for its first test.

The ``apb_`` and ``bank_`` tests came with the registered bank compare and
the APB select registers. On the present tree ``make test`` passed 359 runs
with two known issues, and each of the new tests passed in both builds at
the seeds of the lists.

The tests ``fma_result_latency``, ``alu_result_latency`` and
``alu_fma_result_interleave`` pass under Verilator in both builds at seeds
1 and 2, in under a second of wall time each, and under the simulator in
both builds at seed 1. Each of four changes of the
RTL package in a copy of ``rtl/`` (``FMA_LATENCY`` 6 to 5 or 7,
``ALU_LATENCY`` 4 to 3 or 5) fails all three tests in the stack build at
seed 1. With assertions on, the writeback's own assertions
(``a_fma_booked``, ``a_fma_unbooked``, ``a_alu_booked`` and
``a_alu_unbooked``) stop most of these runs first. With assertions off
(``+verilator+noassert``), the first error of every run comes from the
tests' own checks: a dependent micro-op issued one cycle before or after its
result cycle plus 2, an operand that differs from the returned result, or a
dispatch one cycle late. Mutants m110 and m111 keep two of the four changes
in ``make mutants``. With the port models at the specification's latencies
and without the three tests, the FMA changes fail 29 of the 77 runs of the
stack list and 38 of the 93 of the barrier list, and the ALU changes fail
every run, each first on one of the four writeback assertions.

Formal proofs
-------------

The proofs run under SymbiYosys, most of them at the proof size (4 warps,
4 lanes, 2 banks, 2 collectors, 16 bank rows) and those of the bank arbiter
alone and of the matrix-multiply-accumulate unit at the layout size. Each one is a property module in ``formal/``
that instantiates the units under proof, constrains their free inputs to the
rules of the interface specification and asserts the property. Every
property is also written as a concurrent assertion in a checker that is bound
into the design (``cws_sva_bind.sv``) or in the RTL itself, so every
top-level test checks it at full size. ``make formal`` runs all 48 proof
tasks, the load-store unit's included, in parallel and prints one line per
proof with its result, its kind and its run time. A proof that fails, runs
out of time or ends undecided fails the target.

The block's properties and the proofs that cover them are:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Proofs
   * - (1) Every operand read returns the latest earlier write of its warp
       in program order.
     - ``read_order.step``, ``read_order.eligible`` and ``read_order.reads``
       over the operand path, ``rf_bank`` for one bank
   * - (2) Each issued micro-op is dispatched exactly once, to the port of
       its unit, and each result is written exactly once. This holds on all
       five ports.
     - ``collector``, ``writeback.no_mma``, ``writeback.no_lsu``,
       ``writeback.no_sfu`` and ``result_queue.order``
   * - (3) No bank is booked twice in a cycle.
     - ``collector`` and ``bank_arbiter.prove`` for the bank reads and the
       three ``writeback`` tasks for
       the register-file writes and the write-buffer credits
   * - (4) A ready warp issues within ``NUM_WARPS`` issue cycles under
       round-robin.
     - ``scheduler.stack`` and ``scheduler.barrier``
   * - (6) Micro-ops of one of the SFU, LSU and MMA ports hold at most
       ``UNIT_COLL_CAP`` collectors, and those of all three at most
       ``VAR_COLL_CAP``.
     - ``caps.stack`` and ``caps.barrier``
   * - (7) A result offered on the SFU, LSU or MMA port is taken at the
       latest in the third cycle of its offer that begins with a free
       result-queue entry.
     - ``result_queue.fair``
   * - (8) A control micro-op never holds a collector while an SFU, LSU or
       MMA micro-op of its warp holds one, and a BAR (or an EXIT in the
       barrier build) holds one only once its warp's LSU results have left
       the result queue.
     - ``scheduler.stack`` and ``scheduler.barrier`` at issue,
       ``caps.stack`` and ``caps.barrier`` on the collectors and dispatch's
       LSU count
   * - (5) The active threads plus the stacked or barrier-held threads always
       equal the warp's live threads.
     - ``div_stack.warp0`` to ``div_stack.warp3`` (stack build) and
       ``div_barrier.accounting`` (barrier build). The barrier build's
       rotation bound (a ready thread at another pc is elected within
       ``NUM_LANES`` - 1 elections while another group spins) is covered by
       ``div_barrier.yield``, ``div_barrier.election`` and
       ``div_barrier.pc_row``.

The run times below come from ``make formal`` runs in which all 48 tasks
passed: those of the ``writeback`` and ``read_order`` tasks from a run on
the present tree, the others from an earlier run. Those of ``read_order.trace`` come from
``make proof-strength``, which alone runs that task.

.. list-table::
   :header-rows: 1
   :widths: 11 19 13 10 19 18 10

   * - Proof
     - Property
     - Units
     - Kind
     - Assumptions on the inputs
     - Left out
     - Run time
   * - ``read_order.step``, ``read_order.eligible`` and ``read_order.reads``
     - (1) Every operand of a tracked register, delivered on the ALU, FMA,
       SFU, LSU or MMA port, equals the latest earlier write of the tracked
       warp in program order, in every lane written since reset. The warp
       also issues its micro-ops in the order of their fills.
     - micro-op buffers, scheduler, scoreboard, collectors with reuse, bank
       arbiter, both banks with their write buffers, dispatch, writeback
     - induction, in three parts. With p01 the shortest run found that
       shows a wrong operand has 23 cycles (described below).
     - Reset in the first cycle only. Every warp is active from reset with 8
       registers at allocation base of its own number. Fills go to warps 0
       and 1, with units ALU, FMA, SFU, LSU and MMA and registers R0 to R6
       and R255. Active mask and policy are free in every cycle. ALU and FMA
       return exactly one result 4 or 6 cycles after each dispatch with a
       destination. The SFU, LSU and MMA each hold up to two dispatches and
       return each exactly once, in any order, with its header, holding a
       result until it is taken.
     - The APB registers, the warp table, launch, exit, faults and flushes,
       the divergence unit and control micro-ops, warps 2 and 3, and lanes
       not yet written (their launch value is not checked). Data bits 1 to
       31 of every lane, which no check reads, drop out of the model.
     - 106 s, 54 s and 38 s
   * - ``read_order.trace``
     - Every check of the three parts above, from reset, in cycles 10 to
       12. It adds nothing to the proof and is run by ``make
       proof-strength`` only, so that a planted bug ends with a trace.
     - as ``read_order.step``
     - bounded, depth 13
     - as ``read_order.step``
     - Cycles 0 to 9, which the induction covers. On the unchanged design
       the solver does not finish cycle 10 within the 900 s limit, which is
       why ``make formal`` leaves the task out.
     - 58 s with p01, 447 s with p02
   * - ``read_order.cover``
     - Reachability under the assumptions of ``read_order.step``: one trace
       fills a write buffer, drains it empty, and writes a fixed-latency
       result while an older variable-latency result is still out.
     - as ``read_order.step``
     - covered within depth 24
     - as ``read_order.step``
     - Only shows the scenario is reachable, proves nothing about it. With
       the caps at the proof size one variable-latency micro-op at a time
       holds a collector, and the trace needs depth 24 where 22 did before.
     - 41 s
   * - ``rf_bank``
     - (1) for one bank: a read returns the latest earlier write of every
       lane of a tracked row.
     - one bank with its RAM and write buffer
     - bounded, depth 11
     - Reset in the first cycle only. Used plus booked entries never exceed
       four, a write comes only with a free entry, no read while the drain
       is urgent.
     - The arbiter, the credits and the rest of the path.
     - 45 s
   * - ``collector``
     - (2) and (3): only a held micro-op is dispatched, unchanged since
       issue and to the port of its unit (the MMA port only for an MMA
       micro-op), and a collector is busy exactly while it holds one. A bank
       grants at most one collector, reads exactly when it grants, grants
       none while its drain is urgent, and every grant serves a collector
       that requests that row. The arbiter's registered bits equal the
       compare of the present requests and ages, each slot's grant equals
       the read of its bank for its collector and row, and a refused
       request is kept and registered again in the next cycle.
     - collectors, bank arbiter, dispatch
     - induction
     - Reset in the first cycle only. Issue only into a free collector, with
       a known unit (the MMA included). Bank data, write releases, flushes,
       unit readies and writeback signals are free.
     - Operand values, scoreboard, writeback, the collector caps.
     - 6 s
   * - ``bank_arbiter.prove``
     - The arbiter's registered bits equal the compare of the present
       requests and ages, and the ages stay a total order. A bank reads
       exactly when some collector requests it and its drain is not urgent,
       it grants exactly one collector then, and that collector is the
       oldest requester and gives the row read.
     - bank arbiter alone, at the layout size (eight collectors, four
       banks)
     - induction, depth 2
     - Reset in the first cycle only. The harness keeps its own requests and
       ages as the collectors keep them. Issue goes only into a collector
       without requests, which becomes the youngest, and a collector keeps
       only requests it has and every request not granted. Issue, rows and
       urgent drains are free.
     - The collectors and their slots, which ``collector`` covers at the
       proof size.
     - 10 s
   * - ``bank_arbiter.cover``
     - Reachability under the assumptions of ``bank_arbiter.prove``: a bank
       whose drain is urgent with two requesters, an issue that reads a
       bank in a cycle in which another collector is granted it, and an
       issue that reads a bank while three collectors request it.
     - as ``bank_arbiter.prove``
     - covered within depth 8
     - as ``bank_arbiter.prove``
     - Only shows the cases are reachable.
     - 3 s
   * - ``bank_arbiter.collector_cover``
     - The first two cases of ``bank_arbiter.cover`` with the real
       collectors.
     - as ``collector``
     - covered within depth 8
     - as ``collector``
     - Only shows the cases are reachable.
     - 2 s
   * - ``writeback.no_mma``, ``writeback.no_lsu`` and ``writeback.no_sfu``
     - (2) and (3): one register-file write per cycle, no writeback slot
       booked twice, every fixed and variable result written exactly once in
       its slot or in queue order with its mask, used plus booked
       write-buffer entries at most four.
     - dispatch, writeback, both banks
     - bounded, depth 11
     - Reset in the first cycle only. Collector age is a strict order of the
       busy collectors, a busy collector holds a known unit, no read on a
       bank whose drain is urgent, variable results held until taken. ALU and
       FMA return exactly one result 4 or 6 cycles after each dispatch with a
       destination, the interface specification's latencies, not the
       package's. Each task holds one of the SFU, LSU and MMA result ports
       idle, so every pair of them meets.
     - Collectors and issue, whose outputs are free inputs here. All three
       result ports active at once: that run passed once in 743 s, and
       ``result_queue.order`` covers the three together at the queue.
     - 12 s (``no_mma``), 15 s (``no_sfu``) and 17 s (``no_lsu``), against
       a limit of 900 s.
   * - ``scheduler.stack`` and ``scheduler.barrier``
     - (4) A warp that stays ready issues within ``NUM_WARPS`` issue cycles
       under round-robin, and a ready warp with a free collector never sees
       an idle issue slot. A ready warp is one whose head is also over no
       collector cap and is no control head that waits for its warp. No
       SFU, LSU or MMA micro-op issues at its warp's limit, and the
       scheduler's cap counts stay within the caps. (8) at issue: no
       control micro-op issues while an SFU, LSU or MMA micro-op of its
       warp holds a collector, nor a BAR (in ``barrier`` also an EXIT)
       while its warp's LSU count is not zero.
     - scheduler, in each divergence build
     - induction
     - Reset in the first cycle only, round-robin policy throughout, the
       tracked warp stays ready until it issues. A result comes only for a
       counted micro-op, and a dispatch of a variable-latency unit only
       while a collector of that unit is counted. A head keeps its unit and
       opcode until it issues, and the entry behind an issued head becomes
       the next head. A collector holds an SFU, LSU or MMA micro-op of a
       warp only if it held it in the cycle before or such a micro-op of
       that warp issued into it then.
     - Greedy-then-oldest, and the scoreboard and buffers behind the
       eligibility inputs.
     - 3 s (``stack``) and 4 s (``barrier``)
   * - ``caps.stack`` and ``caps.barrier``
     - (6) on the collectors themselves, and the scheduler's counts equal
       the collectors of each unit. (8) on the collectors: a collector
       with a control micro-op shares its warp with no collector that holds
       an SFU, LSU or MMA micro-op, and for a BAR (in ``barrier`` also an
       EXIT) dispatch counts no LSU micro-op of the warp. The scheduler's
       LSU count of a warp equals its LSU micro-ops in collectors plus
       dispatch's count, which the induction needs.
     - scheduler, collectors, bank arbiter, dispatch, in each divergence
       build
     - induction
     - Reset in the first cycle only. Heads and second entries of known
       units. A head keeps its unit and opcode until it issues, the entry
       behind an issued head becomes the next head, and a warp with a
       control micro-op in a collector has no head. An LSU result comes only
       for a warp with an LSU micro-op counted in dispatch. Every other
       scheduler input, bank data, write releases, flushes and unit readies
       are free.
     - Operand values, scoreboard, writeback.
     - 86 s (``stack``) and 92 s (``barrier``)
   * - ``result_queue.fair``
     - (7), and no cycle takes more results than the queue has free
       entries.
     - writeback
     - induction
     - Reset in the first cycle only. A result stays offered until it is
       taken. Bookings, fixed results, bank room and every header are free,
       so the queue drains in any pattern.
     - The rest of the block.
     - 1 s
   * - ``result_queue.order``
     - (2) for variable results with all three result ports active: every
       result taken with a destination is written once, in queue order
       (results taken together queued SFU, LSU, MMA), with its mask.
     - writeback
     - bounded, depth 8, which takes results on all three ports in one
       cycle and drains a full queue
     - As ``result_queue.fair``, with no booked fixed-latency write.
     - Fixed-latency writes, which the ``writeback`` tasks cover. At depth 11
       the run did not finish within the 240 s limit.
     - 5 s
   * - ``div_stack.warp0`` to ``div_stack.warp3``
     - (5) In the stack build the active threads, together with the stacked
       threads ANDed with the live mask, equal the live threads.
     - divergence unit of the stack build with its stack RAM
     - induction, one task per warp
     - Reset in the first cycle only. A request is held until taken, only an
       idle warp is launched, and a request carries its warp's active mask.
     - The barrier build.
     - 33 to 44 s each
   * - ``div_barrier.accounting``
     - (5) In the barrier build the active, ready, parked and CTA-waiting
       threads of every warp are disjoint and together equal its live
       threads, at every cycle.
     - divergence unit of the barrier build with its release stage and
       election, the pcs and barrier masks in flops
     - induction
     - Reset in the first cycle only. A request is held while not ready.
       Requests of different warps may be in flight together, never two of
       one warp. The request mask is the warp's active mask, and there is
       no launch and no issue pulse for a warp whose request is in flight.
       The same tasks also prove the answer latency (at most 6 cycles), the
       longest run of ready low (4 cycles) and the answer of a quick request
       in the next cycle.
     - Which threads move, the masks read, the answers.
     - 8 s
   * - ``div_barrier.yield``
     - The slot count equals the warp's issue pulses since its group was
       elected (saturating at 64), and a non-divergent BRA or a BSSY
       resolved at 64 or more yields, below 64 it continues.
     - as ``div_barrier.accounting``
     - induction, depth 3
     - as ``div_barrier.accounting``
     - The resume pc of a continuing group, and L itself.
     - 2 s
   * - ``div_barrier.election``
     - After a yield with a ready thread at another pc, the new group's pc
       differs from the yield pc. The elected thread is the first candidate
       after the previously elected one, the group is every ready thread at
       its pc, and a candidate is passed over at most ``NUM_LANES`` - 2
       times.
     - as ``div_barrier.accounting``
     - induction, depth 6
     - as ``div_barrier.accounting``
     - The release and arrival steps, and whether the pc values are right.
     - 6 s
   * - ``div_barrier.pc_row``
     - The pc row read for an election holds, for every candidate, the pc
       written when the thread left its group since the warp's launch.
     - as ``div_barrier.accounting``
     - induction, depth 6
     - as ``div_barrier.accounting``
     - Whether the written pc is the right one (simulation checks it).
     - 7 s
   * - ``mma_order.prove``
     - Every micro-op that the matrix-multiply-accumulate unit accepts
       returns exactly one result, in acceptance order, and no result is
       taken without an accepted micro-op out. While micro-ops are out and
       the result port stays ready, a result is taken at least every sixth
       cycle, so none is left without one.
     - ``cws_mma`` at the layout size (16 lanes)
     - induction, depth 8
     - Reset in the first cycle only. An offered micro-op stays offered with
       the same header until taken, and it carries its acceptance number in
       its mask. Opcode, warp, destination, pc, operands and the result
       port's ready are free.
     - The dot-product lanes, the result rows, the clamp counts, the error
       event and the APB registers. No check reads them, so they drop out of
       the bit-blasted model.
     - 54 s
   * - ``mma_credits.prove``
     - The result credit count equals the micro-ops from pass 1 in M1 to M4
       plus the result FIFO's entries and stays at most four, so a row never
       enters a full FIFO.
     - as ``mma_order.prove``
     - induction, depth 3
     - as ``mma_order.prove``
     - as ``mma_order.prove``
     - 14 s
   * - ``mma_credits.trace``
     - The checks of ``mma_credits.prove`` from reset. It adds nothing to the
       proof and is there so that a planted bug ends with a trace.
     - as ``mma_order.prove``
     - bounded, depth 14
     - as ``mma_order.prove``
     - as ``mma_order.prove``
     - 18 s
   * - ``mma_stall.prove``
     - Every pass in M1 is in M2 on the next cycle and in M3 on the one
       after, with its pass bit and micro-op, and the row of a pass 1 in M3
       is in M4 on the next cycle, where the result FIFO takes it. Nothing
       after M1 ever waits.
     - as ``mma_order.prove``
     - induction, depth 3
     - as ``mma_order.prove``
     - as ``mma_order.prove``
     - 21 s
   * - ``mma_passes.prove``
     - Pass 1 of a micro-op runs exactly in the cycle after its pass 0, on
       the same skid buffer head, and the head leaves the buffer in that
       cycle. The two half rows reach M3 on consecutive cycles with the same
       micro-op.
     - as ``mma_order.prove``
     - induction, depth 3
     - as ``mma_order.prove``
     - as ``mma_order.prove``
     - 23 s
   * - ``mma_passes.trace``
     - The checks of ``mma_passes.prove`` from reset, for the planted bug.
     - as ``mma_order.prove``
     - bounded, depth 14
     - as ``mma_order.prove``
     - as ``mma_order.prove``
     - 19 s
   * - ``mma_order.cover``, ``mma_credits.cover``, ``mma_stall.cover`` and
       ``mma_passes.cover``
     - Reachability under each proof's checks: the result FIFO full, a
       result taken while another micro-op is out, and a micro-op whose
       pass 0 follows the pass 1 of the one before it. ``mma_order.cover``
       also reaches the longest wait for a result (five cycles), so the
       bound of ``mma_order.prove`` is tight.
     - as ``mma_order.prove``
     - covered within depth 16
     - as ``mma_order.prove``
     - Only shows the scenarios are reachable. They are reached at steps 5
       (back to back), 8 (taken with another out, and the longest wait) and
       14 (FIFO full).
     - 60 s (``mma_order``), 22 to 32 s (the others)

Property (8) is proved twice. The ``scheduler`` tasks take the collector
flags as free inputs, so they show the issue rule on its own, and the
``caps`` tasks drive the scheduler from the real collectors and read
dispatch's own LSU count, so they show what a control micro-op finds in
the collectors. On copies of the scheduler we dropped the collector term
from the head's wait, then the term for a second entry behind an SFU, LSU
or MMA head, then the LSU term. Each copy failed both proofs, the first two
on the collector check and the third on the LSU check. With the LSU term
narrowed to BAR, ``scheduler.barrier`` and ``caps.barrier`` failed on an
EXIT and ``scheduler.stack`` passed. With waiting control heads counted as
ready, the round-robin checks of ``scheduler.stack`` fail.

Together the four barrier proofs give the rotation bound. A group yields
after at least 64 and at most 63 + L issue slots (``yield``, L the longest
run of micro-ops up to and including a control micro-op), a yielding group
is not elected again while a thread at another pc is ready (``election``),
the election reaches every candidate within ``NUM_LANES`` - 1 elections
(``election``), and the pcs it compares are the threads' own
(``pc_row``). A ready thread at another pc therefore runs within
(``NUM_LANES`` - 1)(63 + L) issue slots of its warp, 204 at the proof size
with L = 5. A thread that becomes ready while it is itself the previously
elected thread comes last at the next election and can take ``NUM_LANES``
elections. Planted bugs on copies of the unit (a release that does not
clear the parked mask, the yield exclusion removed, the yield compare
changed from >= to >, a pc row write that loses the lanes outside the
group) each made the matching proof fail.

The tracked warp and register of the read-order proof are free inputs held
constant from reset. Of that warp's writes to that register the front end
marks at most one, in bit 0 of the immediate, which the block only passes to
the port. The units return bit 0 of every lane as 1 for the marked write and
0 for every other result. A read that returns any write but the expected
one, or a value of another register, then shows the wrong bit for some
choice of the mark. The proof drives the issue stage below the warp table, so
launch, exit and fault, and the reuse invalidation they cause, are left to
the tests. Since no check reads any data bit but bit 0 of a lane, the model
is bit-blasted before the proof and the other 31 bits of every lane drop out
of it. This narrowing is exact and leaves the control logic whole.

The property alone is not inductive, so the harness adds invariants that tie
the scoreboard, the collectors, the write buffers and the writeback path to
the tracked register. It keeps two shadows for this: the tracked write in
flight (there is at most one, since the scoreboard holds back a second
write of the register) with its issue mask and mark, and the landed value,
which follows the register-file writes of the tracked register. The checks
are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Check
     - Holds in every cycle after reset
   * - ``a_sched``
     - The last issuer is at most one warp, and the warp age keeps its reset
       order (there are no launches).
   * - ``a_order``
     - A second buffer entry never stands alone, and the tracked warp's two
       entries match the harness's mirror of its fills.
   * - ``a_placed``
     - Every operand in the buffers, collectors, booked slots, the
       fixed-result stage and the writeback queue names the bank and row of
       its warp and register, and every destination on a variable-latency
       port or in a unit slot is below R8.
   * - ``a_slots``
     - A slot is pending, arriving or a reuse hit only in a busy collector
       and only when it reads a register, and at most one of the three. A
       reuse copy reads a register and a zero slot does not.
   * - ``a_expect``
     - The expectation kept with a busy collector belongs to its micro-op.
   * - ``a_flight``
     - The tracked write in flight sits in exactly one place (a collector,
       a port, an ALU or FMA stage, an SFU or LSU slot, the writeback queue
       or the fixed-result stage), with its issue mask and mark, and its
       booked slot has the same mask.
   * - ``a_written``
     - The program-order shadow equals the landed value with the write in
       flight applied.
   * - ``a_sb_write``
     - The scoreboard holds a pending write of the tracked register exactly
       while a tracked write is in flight.
   * - ``a_sb_unique``
     - No register of the tracked warp has two valid scoreboard entries.
   * - ``a_sb_reads``
     - The pending-read count of the tracked register equals its live slots
       in the collectors plus the reads released in the cycle before, and
       its release count equals those released reads.
   * - ``a_eligible``
     - An eligible head of the tracked warp is not blocked, and it neither
       writes the tracked register while a read or write of it is pending
       nor reads it while a write is pending.
   * - ``a_exclusive``
     - While a tracked slot waits for its read, no tracked write is in
       flight except one held in the same collector.
   * - ``a_data``
     - A waiting or arriving tracked slot expects the landed value, the
       bank read bus carries that value in the arriving cycle, a captured
       slot holds its expectation, and a reuse copy of the tracked register
       holds the landed value.
   * - ``a_bookings``
     - Every booked writeback slot matches the ALU or FMA result that will
       arrive in it.
   * - ``a_credits``
     - Each bank's booked count matches its booked slots, its used count
       matches its valid write-buffer entries, and the two add up to at most
       four.
   * - ``a_wbuf``
     - The tracked row has at most one write-buffer entry. An entry of it
       that waits for its fill holds the RAM row in the RAM output register
       for its uncovered lanes.
   * - ``a_rf``
     - The tracked row in the register file (write buffer over RAM) holds
       the landed value in every landed lane.
   * - ``a_queue``
     - The writeback queue's count and pointers agree.
   * - ``a_arbiter``
     - The bank arbiter's registered bits equal the compare of the
       collectors' present requests and ages. A stale bit could grant one
       bank to two collectors.

One induction step over all checks and the two properties ran for more than
half an hour on a loaded machine without an answer, so the step is split.
``read_order.eligible`` proves ``a_eligible``, ``read_order.reads`` proves
``a_sb_reads`` and ``read_order.step`` proves all other checks and the two
properties. Each part assumes that every check held in the cycle before the
one it checks. The first cycle in which any check could fail follows a cycle
in which all of them held, so the part that owns that check would fail
there, and the three passes together prove every check in every cycle.
Every part proves its checks by one step of induction (``smtbmc`` with
depth 1). The step starts from any state, the reset state included, so it
also covers the first cycle after reset.

With the scoreboard's pending-read check dropped (planted bug p01 below),
``a_eligible`` fails at step 6, as soon as the write behind a waiting read
becomes eligible. A wrong operand on a port takes much longer, because the
write has to land while the older read still waits, and with two
collectors only an urgent drain of the read's bank can keep the read
waiting. The shortest such run we found has 23 cycles, at the proof size,
with warp 0 and R0 tracked:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Event
   * - 4 to 12
     - Warp 1 issues writes of R1, R3 and R5 at cycles 4, 7 and 10, and
       warp 0 a write of R6 at 8. All four rows are in bank 0 and all four
       are FMA or ALU micro-ops that book a writeback slot when picked (at
       6, 9, 10 and 12). The first one has a partial mask.
   * - 5, 10
     - Warp 0 issues the marked SFU write E of R0 with every lane active.
       It is written at cycle 10.
   * - 11, 12
     - Warp 0 issues R, which reads R2, R4 and R0, all in bank 0. At 12
       bank 0 has three bookings and no used entry, so R reads R2.
   * - 13 to 17
     - The fourth booking makes used plus booked entries four, so bank 0
       grants no read. Without the check, warp 0's SFU write W of R0, with
       lane 1 active, issues at 13 behind R and is picked at 15.
   * - 18
     - The first landed booking has drained and bank 0 takes a read again.
       W is written to bank 0 and R reads R4 in the same cycle.
   * - 20 to 22
     - R reads R0 at 20 and gets W's lane 1. R is picked at 21, and at 22
       the ALU port shows lane 1 as 0 where E wrote 1.

An unrestricted bounded search on the p01 copy, with only the read-order
property asserted, found no wrong operand up to step 13 before it was
stopped. It ran on the scheduler from before the outstanding limit moved
to issue, a limit that cannot bind this early. A search over these seven micro-ops, with their fill times, the
units of the four bookings, the masks, the policy and the unit timing
left free, found none up to step 21. The run is therefore the shortest
among runs of these micro-ops, and a shorter run with other micro-ops is
not excluded. It is long because the bank has to stay at four used plus
booked entries for the five cycles from W's issue to its write, and only
bookings made before R starts reading can hold it there, since a used
entry drains within three cycles.

The simulation checker of the same property, ``cws_read_order_sva``, follows
every warp and register at full size with real values. It numbers the
micro-ops in issue order, records the latest write of every lane, takes the
value each write's unit returns, and compares every operand of a written
lane on every port in its dispatch cycle.

The matrix-multiply-accumulate unit is defined at 32 and 16 lanes only, so
its proofs run at the layout size. The harness ``cws_mma_env_props`` puts
the whole unit on free inputs under the rules in the table and instantiates
``cws_mma_props``, whose checks for each proof are picked by a define and
reach the unit's state by hierarchical reference. The unit carries no tag
of its own, so the harness counts the accepted micro-ops and makes every
offer carry its number in the mask, which the unit only copies. The numbers
wrap at 2^16, far beyond the six micro-ops that the skid buffer and the
credits allow. ``mma_order.prove`` then shows that every place that can hold
a micro-op (the two skid buffer entries, pass 1 in M2 and M3, the join
register and the FIFO entries) holds the next number after the places ahead
of it, and that they hold exactly the micro-ops accepted and not yet taken.
Its progress check counts the cycles in which micro-ops are out, the result
port is ready and nothing is taken. The slowest case is a micro-op accepted
into an idle unit, which is offered five cycles after it starts.
Every proof also asserts the shape of the pipeline (a pass 0 one stage
ahead of its pass 1, with the same micro-op, and a gap behind every pass 1
in M3), and all but ``mma_passes`` assert the credit count.

No check reads a data bit, so the model is flattened and bit-blasted before
the proof and the dot-product lanes, the row data and the clamp counts drop
out of it. Without the bit-blasting they would stay, because the FIFO
entries hold each row's clamp count in the same register as its header.
After an induction failure on the bit-blasted model the SMT back end's
witness writer fails, so such a run ends in ERROR with only a VCD trace. The
trace tasks check the same properties from reset and end with a
counterexample.

Every check is also a concurrent assertion in ``cws_mma_sva_bind.sv``,
listed in ``formal/cws_mma_sva.f``, which binds four checkers into
``cws_mma``. There the order checker keeps the headers of the accepted
micro-ops in a queue and compares every taken result with the oldest, so it
needs no numbers in the mask. Until the unit's own testbench reads the
list, we ran the checkers under a scratch random testbench, three seeds of
20,000 cycles with a reset every 3,000, at both sizes. They stayed quiet on
the unit as it is and, at the layout size, stopped on both planted bugs
below.

Proof strength
~~~~~~~~~~~~~~

``make proof-strength`` applies each planted bug of
``mutants/proof_strength.tsv`` to a copy of ``rtl/`` and runs the named
proof on it. It passes only when every proof fails with a counterexample.
These are deliberate test bugs and never part of the design.

.. list-table::
   :header-rows: 1
   :widths: 8 42 20 30

   * - Bug
     - Change
     - Proof
     - Result
   * - p01
     - The scoreboard drops its pending-read check, so a write may issue
       while an older read of the register waits in a collector.
     - ``read_order.trace``
     - Caught. ``a_eligible`` fails at step 10: the head that writes the
       tracked register is eligible while an older read of it is still
       pending. From reset the same check first fails at step 6.
       The induction of ``read_order.eligible`` fails on the same check. A
       wrong operand itself first reaches a port at step 22, in the run
       described above.
   * - p02
     - A write release no longer clears a matching reuse copy in the
       collector.
     - ``read_order.trace``
     - Caught. ``a_data`` fails at step 10: a reuse copy of the tracked
       register outlives the write that changed it. The induction of
       ``read_order.step`` fails on the same check.
   * - p05
     - A taken result returns two credits in the matrix-multiply-accumulate
       unit's sequencer.
     - ``mma_credits.trace``
     - Caught. ``p_credits`` fails at step 9: the first result is taken in
       the cycle in which the second micro-op starts, and the count then
       reads 0 with that micro-op in pass 1.
   * - p06
     - The skid buffer head leaves with pass 0 instead of pass 1, so pass 1
       runs on the next micro-op's head, or on an empty buffer.
     - ``mma_passes.trace``
     - Caught. ``p_pop_with_second`` fails at step 3: the only micro-op
       leaves the buffer with its pass 0, and its pass 1 runs on an empty
       buffer.
   * - p07
     - The package gives the FMA a latency of 5 cycles, so dispatch books
       its writeback slot one cycle before the unit's result arrives.
     - ``writeback.no_mma``
     - Caught. ``p_slot_single`` fails: a booking comes due in a cycle
       with no FMA result.
   * - p08
     - The package gives the ALU a latency of 3 cycles, with the same
       effect for ALU results.
     - ``writeback.no_mma``
     - Caught. ``p_slot_single`` fails as for p07.

Mutants
~~~~~~~

``make mutants`` applies each row of ``mutants/mutants.tsv`` to a copy of
``rtl/`` and runs the test that the row names, at seed 1 under the
simulator. A row names a top-level test, a test of a companion unit's list
or a unit testbench. A mutant is killed when its test fails, by a check, an
assertion or the watchdog. A row whose line no longer holds the old text, a
build error or a time-out counts as not run, and fails the target, as does
a survivor that ``mutants/waivers.txt`` does not waive with a reason. When
code moves, the rows follow their lines.

The table has 102 rows. In the last run 101 were killed and m73 survived. It
is waived, because the line it changes writes the upper half of the MMA
unit's join register in pass 0 and in reset, and pass 1 overwrites it before
it is used. This is argued from the sequencer's pass proof, not shown by an
equivalence run.

The rows on the bank arbiter, the collectors' grants and the APB block's
select registers and counter read values are:

.. list-table::
   :header-rows: 1
   :widths: 8 42 20 30

   * - Mutant
     - Change
     - Test
     - Result
   * - m99
     - The collector written at issue takes the compare of older kept
       requests in place of every other kept request, so the collectors
       that already request a bank do not block it.
     - ``lsu_order_bank_conflict``
     - Killed
   * - m100
     - The grant leaves out the urgent term, so a bank whose drain is
       urgent still grants its oldest reader.
     - ``load_under_alu_stream_one_bank``
     - Killed
   * - m101
     - A slot's grant no longer compares the row that its collector
       requests in the bank with the slot's own row.
     - ``fma_three_sources_one_bank``
     - Killed
   * - m102
     - The kept requests include slots that were granted in the cycle.
     - ``smoke``
     - Killed
   * - m103
     - The select registers load the select of no register in reset
       instead of the decode of the pins.
     - ``tb_apb_regs``
     - Killed
   * - m104
     - The select registers load the decode while PSEL is low too.
     - ``tb_apb_regs``
     - Killed
   * - m105
     - The error select leaves out PSEL, so an access phase without a
       setup phase does not end in PSLVERR.
     - ``tb_apb_regs``
     - Killed
   * - m106
     - A stall count's read value takes the count when its cause was
       charged and the count plus one when it was not.
     - ``tb_apb_regs``
     - Killed
   * - m107
     - A stall count's plus-one register loads the value without the one.
     - ``tb_apb_regs``
     - Killed
   * - m108
     - The high bits of READ_COUNT ignore the carry from the low bits.
     - ``tb_apb_regs``
     - Killed
   * - m109
     - The low bits of READ_COUNT are ORed with the cycle's bank reads in
       place of adding them.
     - ``tb_apb_regs``
     - Killed

Two rows give the RTL package a wrong ALU or FMA latency, which the port
models, at the specification's latencies, must expose:

.. list-table::
   :header-rows: 1
   :widths: 8 42 20 30

   * - Mutant
     - Change
     - Test
     - Result
   * - m110
     - ``FMA_LATENCY`` is 5, so dispatch books an FMA's writeback slot one
       cycle before its result arrives.
     - ``fma_result_latency``
     - Killed
   * - m111
     - ``ALU_LATENCY`` is 3, with the same effect for ALU results.
     - ``alu_result_latency``
     - Killed

Matrix-multiply-accumulate unit
-------------------------------

The standalone testbench ``tb_mma`` drives ``cws_mma`` through its ports
only. A request driver offers micro-ops with random gaps and holds each one
until it is taken, a result port model takes results with random
backpressure, and an APB4 driver reaches the registers. All inputs change at
the falling clock edge and all outputs are sampled at the rising edge. The
testbench builds at the full size and, with ``CWS_SIZE_LAYOUT``, at the
layout size. Its lists are ``dv/mma/tests.txt`` and
``dv/mma/tests_layout.txt``.

Two units run side by side on the same inputs, one with the default
``COUNTER_W`` of 32 and one with ``COUNTER_W`` = 4. Both are checked on every
port in every cycle. The narrow one reaches counter wrap and the saturating
``ERR_COUNT`` within a short test.

Reference model
~~~~~~~~~~~~~~~

``cws_mma_ref_pkg`` computes the result row of one micro-op from the
arithmetic of the specification's Operand layout and Arithmetic sections. It
reads A[q][k] and B[k][n] out of the rows element by element and forms every
element of D as a plain sum over ``k`` in 64-bit integers, then wraps or
clamps it. It knows nothing of passes, halves or lanes of an array, and it
was written without reading the unit's RTL. The same package serves the
issue stage's SIMT model. ``mma_model_selftest`` checks it against the
worked example of the specification, the identity matrix as A, hand-worked
values at both ends of the signed range, and a second form of the arithmetic
in the testbench that takes each lane as a dot product of two quads.

The monitor also follows the timing rules under MMA results, so it knows in
every cycle whether ``o_req_ready`` must be high, when each micro-op starts
its first pass, and the cycle from which each result must be offered. It
checks these exactly, together with the result header and row, the error
event in the cycle its result is taken, and every APB read against a model
of the error registers and counters. This model takes each cycle's events
with the rules for clear and enable changes in the same cycle. In reset it
checks that ``o_req_ready``, ``o_pready`` and ``o_error_valid`` are low and
that ``o_result_valid`` is low after the first edge.

Tests
~~~~~

Every test runs at both sizes except ``mma_slices`` and ``mma_perf_rate``
(full size only). Each ends by draining the unit and reading every register.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``mma_model_selftest``
     - The model against hand-worked elements and the lane form, then a
       few micro-ops through the unit
   * - ``mma_smoke``
     - Random micro-ops of valid opcodes
   * - ``mma_opcodes``
     - Every sign and wrap or saturate variant at every valid slice, with
       random and extreme operands
   * - ``mma_extremes``
     - Uniform A and B bytes of -128, 0, 127 and 255 in every pair, with C
       at 0, -1 and both limits, for every opcode, and rows of mixed
       extreme bytes
   * - ``mma_c_limits``
     - C at 0x7FFFFFFF and 0x80000000 in whole rows and mixed per lane
   * - ``mma_wrap_sat``
     - Sums above and below the signed range with wrap and with saturate,
       and sums that land exactly on either limit
   * - ``mma_slices``
     - Both slices of one MMA on the same A and B, back to back
   * - ``mma_src2_disabled``
     - C rows of zeros, each after a micro-op with a C
   * - ``mma_masks``
     - Empty, single-lane, partial and full masks, with clamping lanes in
       and out of the mask, so ``SATURATED`` counts only lanes inside it
   * - ``mma_no_dst``
     - Completions with ``dst_en`` = 0, errors among them
   * - ``mma_bad_opcode``, ``mma_bad_slice``
     - Zero rows and one error event per erroring micro-op, every reserved
       value and every slice past the last, with the error registers read
       and cleared while the stream runs
   * - ``mma_fifo_full_stall``
     - The result port held low for several hundred cycles behind a stream.
       Six micro-ops must be held (four started and two in the skid
       buffer), the request ready low, and every result taken afterwards
       in order
   * - ``mma_reset_mid_traffic``
     - Resets at random points of a stream, one of them with the result
       FIFO full. A micro-op is offered through each reset and must be
       taken in the first cycle after it, together with an APB read of
       ``ID``. Nothing from before the reset may come out, and every
       register must read its reset value
   * - ``mma_regs``
     - ``ID``, every PSLVERR case, ``ERR_STATUS`` clear by writing 1 (a 0
       clears nothing), ``ERR_PC``, ``ERR_COUNT`` saturating in the narrow
       unit, counter enable and clear while traffic runs, an error event in
       the cycle of an ``ERR_STATUS`` clear and in the cycle of a counter
       clear
   * - ``mma_random``
     - Random streams on four seeds (two at the layout size), with random
       register reads, clears and enable changes alongside
   * - ``mma_perf_rate``
     - Back-to-back micro-ops with the result port always ready over 20,000
       cycles. Checks at least one micro-op accepted every two cycles and
       ``BUSY_CYCLES`` equal to the window, and prints both
   * - ``mma_perf_latency``
     - Accept to result valid of every micro-op, at most 6 cycles from an
       idle array and at most 7 in a stream, and prints the largest seen

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` at the end of ``tb_mma``, raised by
the monitor and counted one cycle later.

* ``g_opcode[k].c_opcode``: a result of valid opcode ``k`` taken, for each
  of the 16 (full size) or 8 (layout size) valid opcodes.
* ``g_slice[s].c_slice``: a result of slice ``s`` taken.
* ``c_err_opcode``, ``c_err_slice``: an error event of each cause.
* ``c_clamp_high``, ``c_clamp_low``: a saturating micro-op taken with a lane
  clamped at each end of the range.
* ``c_fifo_full``: four micro-ops started with their results not taken.
* ``c_skid_full``: the request ready low because two micro-ops wait for
  their second pass.
* ``c_reset_in_flight``: a reset with micro-ops in flight.
* ``c_req_first_cycle``: a micro-op taken in the first cycle after reset.
* ``c_result_stalled``, ``c_empty_mask``, ``c_no_dst``,
  ``c_err_count_saturated``: backpressure on the result port, an empty mask,
  a completion without a destination, and more errors than the narrow
  ``ERR_COUNT`` can hold.

Attached build
--------------

The attached build of ``tb_top`` (define ``CWS_TB_ATTACHED``) puts the real
load-store unit on the issue stage's LSU port and the real
matrix-multiply-accumulate unit on its MMA port, in both divergence builds.
Everything else in the testbench stays as in the builds above, so the SIMT
model checks every dispatch and every register value, and the port models
of both units are subclasses that offer the units' readies and results on
the ports in place of their own. The proofs' checkers of both units
(``formal/cws_lsu_sva.f``, ``formal/cws_lsu_split_sva.f`` and
``formal/cws_mma_sva.f``) are bound into the units, as in their standalone
builds. Neither unit's APB4 slave is driven.

The LSU side works as the load-store unit's verification plan describes.
The issue stage's testbench addresses whole words with two LSU opcodes of
its own, so a thin adapter turns word address ``a`` into byte address
``4a`` and the two opcodes into LD.32 and ST.32, and the memory-side model
behind the unit starts from the issue stage's memory image. The port
model's ready settings gate the issue stage's valid toward the unit and the
unit's ready toward the issue stage in the same cycle.

The MMA unit takes the issue stage's dispatch header and operands as they
are, because the two ports have the same types. The port model gates the
request in the same way as for the LSU. The unit returns its results in
acceptance order, and each one is checked when it leaves the unit: its
header against the oldest micro-op accepted, every lane of its row against
the reference arithmetic applied to the rows the unit received, and the
error event against the reference cause. An error event must come exactly
with the result of a micro-op whose opcode is invalid, so a test that sends
only valid opcodes fails on any error event. A result whose micro-op has
reached its ready cycle passes straight to the issue stage, and the issue
stage's result ready goes back to the unit. A result that the port model's
latency or hold settings keep back is taken from the unit at once and
offered to the issue stage when it is due, in any order among the results
taken this way. The unit itself holds at most six micro-ops, so this is how
a test keeps more MMA micro-ops of a warp outstanding than the unit holds.

``dv/attach/tests_stack.txt`` and ``dv/attach/tests_barrier.txt`` list the
tests of the two builds: the issue stage's tests that use the LSU port, the
MMA tests, ``random`` (whose warps launched with every lane get MMA
micro-ops) and two rate tests. Tests that hold one warp's LSU results, or
keep more LSU micro-ops outstanding than the unit's table holds, are left
out, because the load-store unit cannot be made to do either. A known issue
of the attached build is listed as ``attached/NAME``.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - What it measures
     - Target
   * - ``perf_mma_pairs``
     - 16 warps of independent MMA pairs over 20,000 cycles, MMA micro-ops
       taken by the unit per cycle. The first micro-op of each pair keeps A
       and B with its reuse bits for the second, which then reads only its
       C if it issues at or after the first's dispatch cycle.
     - at least 0.45
   * - ``perf_mma_alu_mix``
     - 16 warps, each repeating one MMA pair and two independent
       two-source ALU micro-ops, over 20,000 cycles, micro-ops issued per
       cycle
     - at least 0.85

Register ``r`` of warp ``w`` sits in bank ``(r + w) mod 4``, so both kernels
place their registers by ``r mod 4``. In ``perf_mma_pairs`` A, B and the
two C slices are R4 to R7, one in each bank, and the D slices rotate over
R8 to R31. In ``perf_mma_alu_mix`` each group of four micro-ops reads two
rows from every bank (the pair's R4 to R7 and the ALU micro-ops' R8 to R11)
and writes one row into every bank.

Both rate tests were run in both attached builds under Verilator, built
and run as ``make test`` does it. ``perf_mma_pairs`` measured 0.497 MMA
micro-ops a cycle in the stack build and 0.498 in the barrier build, close
to the unit's one micro-op every two cycles. Its window in the stack build
read 30,299 register rows for 9,948 MMA micro-ops, so under
greedy-then-oldest most pairs issued back to back, the second micro-op
took another collector, and a pair read six rows. The banks still did not
limit the rate. ``perf_mma_alu_mix`` measured 0.995
micro-ops a cycle in both builds, 0.488 of them MMA micro-ops. In the same
builds every other test of both lists passed, except
``mma_pair_reuse``, whose free-running phase then expected a fixed count of
register reads. That phase was rewritten to take its count from the issue
and dispatch cycles it sees, and it then passed under the simulator. Under
the simulator both lists passed, except the rate tests, which were not run
there, and two runs that raise assertions on four-state values.
``lsu_order_bank_conflict`` fires ``cws_rf_bank_sva`` (a read that does not
return the latest write) 1,280 times, in the builds without the units too
and on the tree before the MMA port, while the test itself passes.
``mma_outstanding_limit`` reads registers that its program never wrote,
whose X lanes make the MMA unit's assertion ``a_saturated_range`` fire.
``make test`` runs no attached test under the simulator.
