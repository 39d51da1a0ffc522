Load-store unit verification
============================

The standalone testbench ``tb_lsu`` drives ``cws_lsu`` through its ports
only. A request driver offers micro-ops, a result port model takes results
with random backpressure, a memory-side model answers line reads and writes,
and an APB4 driver reaches the registers. Every transaction is checked
against a reference model of the unit. The model and the tests are written
from the load-store unit section of the interface specification, without
reference to the RTL. Where the two disagree, the specification decides.

Testbench structure
-------------------

``tb_lsu`` builds at the full size by default and at the proof size with
``CWS_SIZE_PROOF``. All inputs are driven at the falling clock edge and all
outputs are sampled at the rising edge, as in the issue stage's testbench.
Every model draws from its own xorshift generator seeded from ``+seed``, and
the run options randomize the unit's initial state.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - Reference model
     - ``cws_lsu_ref_model_pkg`` performs every micro-op whole at its
       acceptance, in acceptance order, on a flat global memory and a flat
       shared memory, as the Memory order rule of the specification states.
       It predicts every result lane, the error record and event of every
       micro-op, the line writes of every store with their byte enables and
       data, and the counters that follow from the micro-ops alone. Shared
       bytes count as known only once written since reset.
   * - Memory side
     - Takes requests with random ready, performs each one when it takes it
       (so requests to one line are performed in the order taken), and
       answers after a random latency in random order. Lines listed as
       failing are answered with the error flag, and a failed write is not
       performed. Tests can hold reads, writes or every answer until a
       given cycle, or release a given number of reads.
   * - Request driver
     - Offers micro-ops from a queue with random gaps, or from a given
       cycle on. It gives each micro-op a ``dst`` that no micro-op of its
       warp in flight uses, so that every result names one micro-op, and a
       pc that counts up.
   * - Result port
     - Random ready, held low for a time, or released in a given cycle.
   * - APB driver
     - One setup cycle and access cycles until PREADY. The register model
       follows the writes it sees at the port, in the order that the
       specification gives for events in the same cycle.

The checks run in every test:

* Every result matches exactly one micro-op in flight by warp, ``dst_en``,
  ``dst`` and mask, and every lane of its row equals the model's, 0 included
  for lanes outside the mask, faulted lanes, failed reads and stores.
* ``o_error_valid`` is high exactly in the cycles in which a result with an
  error is taken, with the micro-op's warp, pc and first cause.
* Memory requests come in acceptance order, and a micro-op's own in the
  order of its line accesses. Each write is the next line write of the
  stores, with its byte enables and data. Each read serves a later line
  access of a load in flight and never passes an older store's write.
* Read ids stay below ``NUM_MSHRS`` and are never reused before their
  answer is taken. Writes of one store share one id below ``PMT_ENTRIES``,
  which no other store takes while acknowledges are owed.
* A global store's result is not offered before all its writes are
  acknowledged.
* A result or memory request stays unchanged until it is taken.
  ``o_req_ready`` and ``o_mem_resp_ready`` do not move between the falling
  edge, where the inputs change, and the rising edge.
* At most ``PMT_ENTRIES`` micro-ops are in flight, and a memory response
  waits at most 64 cycles to be taken. The 64 is the testbench's own bound.
* During reset every ready output and ``o_error_valid`` are low, and the
  result and memory request valids are low from the second edge. In the
  first cycle after reset ``o_req_ready`` and ``o_mem_resp_ready`` are high.
  At a reset, every byte that a store in flight changed must hold its old
  value or one that a store in flight wrote.
* At the end the memory side's contents equal the model's, every line write
  was sent, ``UOPS``, ``LINE_ACCESSES`` and ``SHARED_REPLAY`` equal the
  model's counts, ``HITS`` + ``MISSES`` + ``MERGES`` equals the global load
  line accesses, ``MISSES`` equals the read requests made, ``MSHR_FULL`` +
  ``MEM_STALL`` does not exceed the cycles since the clear, and the error
  registers hold the first error event with the count of the later ones.

Tests
-----

``dv/lsu/tests.txt`` lists the full-size runs and ``dv/lsu/tests_proof.txt``
the proof-size runs, one ``NAME SEED`` a line.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it covers
   * - ``lsu_model_selftest``
     - The model alone against values worked out by hand: every size and
       sign at every byte offset, overlapping store lanes, line order,
       conflict degrees, fault priority, error records and counters
   * - ``lsu_smoke``, ``lsu_coalesced``
     - Fully coalesced loads and stores, exact hit and miss counts
   * - ``lsu_strides``, ``lsu_same_address``, ``lsu_scatter``
     - Strides of 2, 4 and 32 words, every lane on one address, random
       scatter
   * - ``lsu_subword_sizes``, ``lsu_store_byte_overlap``
     - Every sub-word size and sign at every byte offset in both spaces, two
       lanes of one store on one byte
   * - ``lsu_lane_faults``
     - Misaligned lanes, shared lanes out of range, both in one lane, ten
       unknown opcodes, an unknown opcode with an empty mask, every lane
       faulted, ``ERR_COUNT`` and its clear
   * - ``lsu_hit_under_miss``
     - Hit after miss, and hits of another warp and of the same warp
       returning while a miss is held
   * - ``lsu_merge_limit``, ``lsu_mshr_limit``
     - One to four targets on one line and a fifth that waits, a
       seventeenth line that waits for an MSHR, ``MSHR_FULL``
   * - ``lsu_eviction``
     - Free ways filled first, a further line of the set replacing one
   * - ``lsu_store_fill_in_flight``, ``lsu_load_after_store``
     - A store to a line whose fill is in flight, then a load of it from
       another warp; a load right behind a store of the same warp
   * - ``lsu_store_completion``
     - Finding L7: a store right behind a miss to its line, with the memory
       side holding requests and then the write acknowledge
   * - ``lsu_bypass_load``
     - LD.CG never hits, never merges and installs nothing
   * - ``lsu_invalidate_mid_traffic``, ``lsu_l1_disable_mid_traffic``,
       ``lsu_invalidate_other_agent``
     - ``INVALIDATE`` and ``L1_ENABLE`` in mid-traffic and with fills in
       flight, a line kept across a disable, a fill replacing a valid copy,
       and writes of another agent seen after ``INVALIDATE`` and by LD.CG
   * - ``lsu_store_l1_disabled``
     - Finding L6: a store with the L1 disabled, then a load after the L1 is
       enabled again must read the line anew
   * - ``lsu_invalidate_fill_sweep``
     - Finding L8: ``INVALIDATE`` swept from 4 cycles before to 8 cycles
       after a fill's answer, with another agent writing the line after the
       fill's read, so a fill left valid returns old data
   * - ``lsu_shared_conflicts``, ``lsu_shared_subword_stores``
     - Shared accesses without conflict, with 2- to 32-way conflicts and
       broadcast, and back-to-back sub-word stores to one word from one and
       two warps followed by a word load
   * - ``lsu_merge_after_fill``
     - Finding L1 of the design review: with the L1 disabled, after a bypass
       load and after a failed read, a load of the line offered from 4
       cycles before to 8 cycles after the fill's answer
   * - ``lsu_error_events``
     - Finding L4: a misaligned micro-op swept around a failed fill, a
       micro-op with two failed lines, failed reads merged by several
       micro-ops, one event each
   * - ``lsu_error_clear_same_cycle``
     - An error event swept around the cycle of an ``ERR_STATUS`` clear
   * - ``lsu_result_port_held``, ``lsu_response_independence``
     - The result port held until the table is full; memory answers taken
       while the result port and the request channel are held,
       ``MEM_STALL``
   * - ``lsu_mem_errors``
     - Failed reads and writes, alone and in mid-traffic
   * - ``lsu_reset_in_flight``
     - Reset with misses and stores in flight, then a micro-op and an APB
       read in the first cycle after it
   * - ``lsu_apb_regs``, ``lsu_apb_conventions``
     - Reset values, read-only and unmapped addresses, ``CONFIG`` fields,
       counter enable and clear, misaligned addresses and partial strobes
   * - ``lsu_random``, ``lsu_random_reset``
     - Random mixes of every opcode, fault and failed line under random
       backpressure, latency and immediates, with ``INVALIDATE`` and
       ``L1_ENABLE`` writes in mid-traffic, and with resets in the second

Each directed test of the protocol models' findings runs in one of the
tests above.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Protocol model case
     - Test
   * - Store with the L1 disabled
     - ``lsu_store_l1_disabled``
   * - Store completion waits for its write, store waits for its
       acknowledge
     - ``lsu_store_completion``, and the completion check of every test
   * - Invalidate in the fill's A3 cycle
     - ``lsu_invalidate_fill_sweep``
   * - Merge into a closed MSHR
     - ``lsu_merge_after_fill``
   * - Store marks the MSHR stale
     - ``lsu_store_fill_in_flight``
   * - Invalidate marks the MSHR stale
     - ``lsu_invalidate_mid_traffic``
   * - One open MSHR per line, fill ahead of a stalled access
     - ``lsu_merge_limit``

Rates and latency
-----------------

Each figure is measured from the ports, printed on a ``PERF`` line and
failed when it misses the specification's target.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Measures
   * - ``lsu_perf_rate``
     - Micro-ops accepted and results taken over 20,000 cycles of LD.32 hits,
       one line each, and the latency of every hit in the stream
   * - ``lsu_perf_shared_loads``, ``lsu_perf_shared_stores``
     - Micro-ops accepted over 20,000 cycles without conflict
   * - ``lsu_perf_split_lines``, ``lsu_perf_split_conflicts``
     - Cycles per micro-op for 2 to 32 lines and 2- to 32-way conflicts
   * - ``lsu_perf_memory_requests``
     - The writes of a store on 2 to 32 lines, in consecutive cycles
   * - ``lsu_perf_miss_requests``
     - The reads of a load missing 2 to 16 lines, in consecutive cycles while
       the memory side holds every answer. A fill takes the lookup ahead of
       the next access, so with quick answers the reads spread out.
   * - ``lsu_perf_hit_latency``
     - Accept to result valid of single load hits into an idle unit
   * - ``lsu_perf_misses_outstanding``
     - Reads outstanding with every response held, and four micro-ops
       merged on each line

Cover points
------------

Each cover point is a ``cover property`` at the end of ``tb_lsu``. Points
raised by the testbench's own state are sampled one cycle after the event.

* ``c_pmt_full``: micro-ops in flight reach ``PMT_ENTRIES``.
* ``c_mshr_full``: reads owed by the memory side reach ``NUM_MSHRS``.
* ``c_request_held``, ``c_result_held``, ``c_mem_request_held``,
  ``c_mem_response_held``, ``c_response_while_result_held``: backpressure
  on every port.
* ``c_error_misaligned``, ``c_error_range``, ``c_error_opcode``,
  ``c_error_mem_read``, ``c_error_mem_write``: every cause at the error port.
* ``c_mem_read_error_answer``, ``c_mem_write_error_answer``,
  ``c_all_lanes_faulted``, ``c_two_error_lines``, ``c_error_count_several``.
* ``g_conflict[k].c_conflict`` for ``k`` from 1 to ``NUM_LANES``: a shared
  micro-op with ``k`` accesses accepted.
* ``g_targets[k].c_targets`` for ``k`` from 1 to ``MSHR_TARGETS``: ``MERGES``
  shows ``k`` micro-ops on one line in ``lsu_merge_limit``.
* ``c_bypass_load``, ``c_reset_with_misses``,
  ``c_request_first_cycle_after_reset``.

These points need the unit's internal state and are left to the RTL's own
cover properties: the memory request queue, the fill buffer, the two skid
buffers and the completion FIFO full; an MSHR with each number of targets;
a fill of a stale MSHR reaching the lookup; a fill taking the lookup while
an access waits; a shared access forwarded from the sub-word write-back
register; and a fill replacing a valid copy.

Proofs
------

The proofs run under SymbiYosys at the proof size (4 lanes, 16-byte lines,
2 sets of 2 ways, 2 MSHRs of 2 targets, 2 table entries, a memory request
queue of 2 and shared memory of 4 banks of 4 words). Each one is a property
module in ``formal/`` that instantiates the units under proof, constrains
their free inputs to the rules of the interface specification and asserts
the property. ``make formal`` runs them together with the issue stage's
proofs and prints one line per proof with its result, its kind and its run
time. The run times below come from single ``make`` runs of each proof on a
loaded machine (``lsu_split.prove`` takes 23 s on an idle one).

Every property is also a concurrent assertion in a checker bound into the
unit. ``cws_lsu_split_sva_bind.sv`` (listed in
``formal/cws_lsu_split_sva.f``) binds ``cws_lsu_split_sva`` into
``cws_lsu_shared`` and ``cws_lsu_stall_sva`` into ``cws_lsu``, so every
``tb_lsu`` run that reads the list checks them at its size. The proofs read
the same file, so ``lsu_split.prove`` proves the split checker's
assertions themselves. The stall checker cannot use the proof's fixed
bound, because the testbench's memory side has random latency, so it
measures the memory side's delays and checks the bound derived below from
them. ``lsu_stall.bound`` checks that assertion as well.

.. list-table::
   :header-rows: 1
   :widths: 11 21 11 10 20 17 10

   * - Proof
     - Property
     - Units
     - Kind
     - Assumptions on the inputs
     - Left out
     - Run time
   * - ``lsu_split.prove``
     - Each access of a shared micro-op serves exactly the unserved lanes
       whose row is the row of the lowest unserved lane on their bank, so
       no lane is served twice. The micro-op leaves with every accessing
       lane served, after as many accesses as its conflict degree (the
       most distinct rows its lanes use in one bank), and its last access
       carries the last flag. Only a micro-op without lanes leaves without
       an access. Each access enables exactly the banks its lanes use, with
       one row per bank that every served lane on the bank uses, and writes
       the bytes of its lanes with the highest lane's byte on a common byte.
       The registered replay mask always equals the unserved lanes.
     - ``cws_lsu_shared`` with its banks and write-back register
     - induction
     - Reset in the first cycle only. Only shared micro-ops are offered,
       an unknown opcode with no lanes, and a micro-op is held unchanged
       until released. Lanes, lane addresses, byte enables and data are
       free, so sub-word stores hold the split at any point.
     - A1 and the range check (address bits above the shared size are
       free and unused), the data read from the banks, the PMT.
     - 95 s
   * - ``lsu_split.cover``
     - Reachability under the same assumptions: a micro-op released after
       four accesses, and a conflict replay held by a sub-word merge.
     - as ``lsu_split.prove``
     - covered within depth 12
     - as ``lsu_split.prove``
     - Only shows the scenarios are reachable.
     - 5 s
   * - ``lsu_stall.bound``
     - A line access waiting at A3 passes within B = 9 cycles, whatever
       the result port does. The wait also stays within the bound that the
       stall checker computes from the measured delays.
     - ``cws_lsu_l1`` and ``cws_lsu_memq``
     - bounded, depth 22. Every wait that starts by cycle 12 is covered,
       and the longest wait found starts in cycle 5.
     - Reset in the first cycle only. The access is a valid global access
       with lanes, held unchanged until taken. ``L1_ENABLE`` and the
       invalidate are free. The memory side takes a request within M = 2
       cycles of offering it (it refuses at most one cycle in a row). It
       offers a read's answer within N = 4 cycles of taking the read, or
       right after an answer it holds is taken, and then answers overdue
       reads first. An answer is held until taken and answers only a read
       in flight. Write acknowledges come at any time.
     - The PMT and the result port, since nothing from them reaches A3.
       A0 to A2, whose access the input stands for. Induction: PDR did not
       finish within 10 minutes, nor with the lines narrowed to eight.
     - 135 s
   * - ``lsu_stall.cover``
     - Reachability: an access passes A3 after waiting exactly B = 9
       cycles, so the bound is tight.
     - as ``lsu_stall.bound``
     - covered within depth 16
     - as ``lsu_stall.bound``
     - Only shows the bound is reached.
     - 9 s

A3 holds an access for three reasons: a fill takes the lookup, the access
needs an MSHR while none is free (or its line's open MSHR has all its
targets), or it needs a queue entry while the request queue is full. No
access passes A3 while one waits, so no read is added during a wait and
every fill that takes the lookup belongs to an MSHR that was live when the
wait began. The longest wait at the proof size goes as follows. The access
arrives in cycle 0 right behind the access that allocated the second MSHR,
with both reads in the queue and neither MSHR open for its line. The first
read was already refused in cycle -1, so it is taken in cycle 0 and
answered in cycle N = 4. Its fill takes the lookup in cycles 5 and 6 (two
targets), its last target frees the MSHR from A5 in cycle 8, and the access
allocates in cycle 9, so B = 9 for M = 2 and N = 4 at the proof size. The
second fill can take the lookup only after the first, so it never delays
the freed MSHR. With B = 8 the proof fails with this trace at step 15.

For any size, we bound the wait with the memory side's measured delays
instead. Let M be one more than the longest run of refused request cycles
and N the longest time from taking a read to taking its answer. Every
request queued at the start of a wait is taken by cycle
``MEMQ_ENTRIES`` x M - 1 and answered N cycles later at the latest. The
fill buffer then holds at most ``FILL_ENTRIES`` fills of at most
``MSHR_TARGETS`` lookup cycles each, and an MSHR is free three cycles after
its last target passes the lookup, so

   wait <= ``MEMQ_ENTRIES`` x M + N + ``FILL_ENTRIES`` x ``MSHR_TARGETS`` + 2

which is 4M + N + 10 at full size and 2M + N + 6 at the proof size. The
checker ``cws_lsu_stall_sva`` checks this relation in every cycle with M
and N measured so far, a read still waiting for its answer counting with
its age plus one. Note that this N includes the cycles an answer waits for
room in the fill buffer, while the proof's N ends when the answer is
offered. The relation is proved only at the proof size, to depth 22 and
under the proof's memory side, and is checked in simulation at every size.

Attached build
--------------

A second build of the issue stage's ``tb_top`` puts the real unit on the
issue stage's LSU port, with the memory-side model behind it. The define
``CWS_TB_LSU_ATTACHED`` makes the LSU port model a subclass that offers the
unit's ready and results on the port instead of its own. The unit's outputs
come from registered state, so the copy taken just after the rising edge
holds for the cycle. The issue stage's testbench addresses whole words with
two LSU opcodes of its own, so a thin adapter turns its word address ``a``
into byte address ``4a`` and its load and store into LD.32 and ST.32, and the
memory side starts from the issue stage's memory image. The issue stage's
reference model checks every load through the operands of later micro-ops,
the port model compares every load lane with the model's value when the
result is taken, and the final memory check reads the memory side.
``dv/lsu/tests_attached.txt`` and ``dv/lsu/tests_attached_barrier.txt`` list
the issue stage's tests that use the port, for the stack and the barrier
build. A known issue of this build is listed as ``attached/NAME``.

The port model's ready settings hold back a dispatch by gating the issue
stage's valid toward the unit and the ready toward the issue stage in the
same cycle. A micro-op that the unit has seen offered stays offered until it
is taken. The port model's latency settings steer the memory side. Tests that hold
one warp's LSU results, or keep more LSU micro-ops outstanding than the
unit's table holds, are left out, because the unit cannot be made to do
either.

Running
-------

``dv/lsu/run_tests.sh`` builds ``tb_lsu`` at both sizes against
``rtl/cws_lsu.f`` and runs both lists, with the same environment as
``dv/run_tests.sh`` (``VERILATOR_BUILD``, ``VERILATOR_RUN``, ``SIM_TEST``,
``BUILD_DIR``, ``JOBS``), and builds and runs the attached build in both
divergence builds. The first test of each standalone list runs again under
the simulator. A failing test listed in ``dv/tests/known_issues.txt`` does
not fail the run.
