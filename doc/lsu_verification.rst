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
* At most ``PMT_ENTRIES`` micro-ops are in flight, and out of reset
  ``o_mem_resp_ready`` stays low for at most ``MSHR_TARGETS`` - 1 cycles in
  a row, the specification's bound.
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
       seventeenth line that waits for an MSHR, ``MSHR_FULL``. At the proof
       size the table holds two micro-ops, so the merge test stops at two
       targets.
   * - ``lsu_eviction``
     - Free ways filled first. After a hit on one line of a full set and a
       miss on one more, a single micro-op looks up every line of the set
       with the reads held and must miss exactly one, which is neither the
       new line nor the line hit last (no pseudo-LRU replaces the line used
       last). Every way is the hit line in turn.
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
     - Shared accesses without conflict, with every degree from 1 to
       ``NUM_LANES`` (``k`` lanes on ``k`` rows of one bank in a random lane
       order, alone and with the other lanes broadcast on those words),
       power-of-two conflicts and broadcast, and back-to-back sub-word stores
       to one word from one and two warps followed by a word load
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
   * - ``lsu_mem_resp_ready_bound``
     - Every MSHR holding all its targets, answered back to back while the
       result port is held, so that ``o_mem_resp_ready`` stays low for
       exactly the bound. The test fails if it never reaches the bound.
   * - ``lsu_mem_errors``
     - Failed reads and writes, alone and in mid-traffic
   * - ``lsu_reset_in_flight``
     - Reset with misses and stores in flight, then a micro-op and an APB
       read in the first cycle after it
   * - ``lsu_apb_regs``, ``lsu_apb_conventions``
     - Reset values, read-only and unmapped addresses, ``CONFIG`` fields,
       counter enable and clear, misaligned addresses and partial strobes
   * - ``lsu_fault_record``
     - The first-fault record with its lowest faulted lane at every lane
       position: misaligned loads and stores of 16 and 32 bits in both
       spaces, shared lanes out of range, both in one lane, unknown opcodes
       with lower lanes masked off and with an empty mask, and lanes of
       other causes above the faulted one. The immediates carry across
       every byte and out of bit 31, and some lanes are in range only once
       that carry is dropped. The event, ``ERR_STATUS``, ``ERR_PC``,
       ``ERR_ADDR`` and ``ERR_COUNT`` are compared with values worked out
       from the specification, not with the model's.
   * - ``lsu_fault_sequences``
     - Faulting micro-ops back to back, with results taken one per cycle,
       held and released, and under random ready. Error events in cycles
       C - 2 to C + 2 of an ``ERR_STATUS`` clear whose access phase is in
       cycle C, and faulting micro-ops accepted from C - 1 to C + 1.
   * - ``lsu_apb_reset_reads``
     - Each mapped register read in the first transfer after a reset that
       follows changed ``CONFIG``, ``COUNTER_CTRL``, error and counter
       values, then every mapped register back to back from the first cycle
       with unmapped words between.
   * - ``lsu_apb_back_to_back``
     - Reads with no idle cycle and a new ``PADDR`` on every transfer, with
       distinct values in every register: in address order, reversed,
       among misaligned words, unmapped neighbours and aliases in the upper
       address bits, and at random. Refused and accepted writes each read
       back in the next transfer. The pins carry noise while ``PSEL`` is
       low.
   * - ``lsu_apb_reads_in_traffic``
     - Register reads while micro-ops, faults and results flow, with
       counter disables, clears and ``ERR_STATUS`` clears among them.
       ``UOPS``, ``COUNTER_CTRL`` and the error registers must equal the
       events before the cycle of each read's access phase. The other
       counters count events inside the unit, so they are only checked
       for 0 after a clear that also disables and for holding their value
       while disabled.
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
* ``c_targets_full``: in ``lsu_merge_limit``, one read serves
  ``MSHR_TARGETS`` loads of a line and one more load waits, counted in
  ``MSHR_FULL``.
* ``c_mshr_wait``, ``c_mem_queue_full``: ``MSHR_FULL`` or ``MEM_STALL``
  reads above 0 at a counter check, so an access waited for an MSHR or a
  target, or found the memory request queue full.
* ``c_request_held``, ``c_result_held``, ``c_mem_request_held``,
  ``c_mem_response_held``, ``c_response_while_result_held``: backpressure
  on every port.
* ``c_error_misaligned``, ``c_error_range``, ``c_error_opcode``,
  ``c_error_mem_read``, ``c_error_mem_write``: every cause at the error port.
* ``c_mem_read_error_answer``, ``c_mem_write_error_answer``,
  ``c_all_lanes_faulted``, ``c_two_error_lines``, ``c_error_count_several``.
* ``c_conflict_k`` for ``k`` from 1 to ``NUM_LANES``: a shared micro-op
  with ``k`` accesses accepted. ``lsu_shared_conflicts`` accepts every
  degree at both sizes.
* ``c_targets_k`` for ``k`` from 1 to ``MSHR_TARGETS``: ``MERGES`` shows
  ``k`` micro-ops on one line in ``lsu_merge_limit``.

* ``c_bypass_load``, ``c_reset_with_misses``,
  ``c_request_first_cycle_after_reset``.

Each of the numbered points sits on a line of its own, because the coverage
data adds up the points of one source line over generate instances. At the
proof size ``c_targets_full`` cannot be hit, because the table holds only
``PMT_ENTRIES`` (2) micro-ops, no more than one line's targets. With both
lists run, every point is hit at the full size, and every point but
``c_targets_full`` and ``c_mem_response_held`` at the proof size, where the
unit took every memory response in the cycle it was offered.

These points need the unit's internal state and are left to the RTL's own
cover properties: the memory request queue full in the cycle it fills (the
testbench sees it only through ``MEM_STALL``), the fill buffer, the two skid
buffers and the completion FIFO full; an MSHR with each number of targets;
a fill of a stale MSHR reaching the lookup; a fill taking the lookup while
an access waits; a shared access forwarded from the sub-word write-back
register; and a fill replacing a valid copy.

Proofs
------

The unit's proofs run under SymbiYosys at the proof size (4 lanes, 16-byte
lines, 2 sets of 2 ways, 2 MSHRs of 2 targets, 2 PMT entries, a memory queue
of 2). One harness, ``cws_lsu_env_props``, puts the whole of ``cws_lsu`` on
free inputs, constrains them to the input rules below and instantiates the
checks of one proof, picked by a define. The checks reach the unit's state by
hierarchical reference. The model is flattened before the proof, so the load
and store data, which no check reads, drop out of it. The L1 data array is
therefore left at its proof-size width rather than narrowed. ``make formal``
runs each row below as one task and prints its result, kind and run time.
The run times below come from one ``make formal`` run of every proof of the
block, three at a time, on a machine loaded about five times over.

Every check is also written as a concurrent assertion in
``formal/cws_lsu_sva_bind.sv``. The file list ``formal/cws_lsu_sva.f`` binds
them into ``cws_lsu`` in the testbench builds, where they follow every micro-op
and every MSHR at the build's size instead of one tracked pair.

The harness constrains the inputs as follows. The one further assumption of
``lsu_results.prove`` is given in its row.

* Reset is asserted in the first cycle only.
* A micro-op offered and not taken stays offered, with the same header and
  operands. Opcode (valid or not), mask, addresses, immediate, warp and
  destination are free.
* ``i_result_ready`` and ``i_mem_req_ready`` are free outside reset.
* The memory side offers a response only for a request it took in an
  earlier cycle and has not answered, a read by its MSHR number and a write
  by its PMT entry. It answers in any order, with or without ``error``, and
  keeps an offered response until it is taken.
* An APB access is a setup phase followed by one access phase with the same
  address, direction, data and strobes. Accesses come in any cycle, so
  ``CONFIG`` and ``INVALIDATE`` change in mid-traffic.

.. list-table::
   :header-rows: 1
   :widths: 15 38 13 26 8

   * - Proof
     - Property
     - Kind
     - Left out
     - Run time
   * - ``lsu_results.prove``
     - A result is taken only while a micro-op is in flight, and the
       micro-ops in flight are exactly the busy PMT entries. A tracked warp
       and destination, free inputs held for the run, are returned once for
       each micro-op accepted with them, with the dispatched ``dst_en`` and
       mask. The completion FIFO holds every queued entry once and nothing
       else.
     - induction, depth 3
     - The issue stage is assumed not to offer the tracked pair again while
       a micro-op with it is in flight. The unit only copies warp and
       destination, so this loses no case. That a result comes at all is a
       liveness property, which this proof does not show.
     - 14 s
   * - ``lsu_results.cover``
     - The table holds two micro-ops, and the tracked micro-op's result is
       taken while another micro-op is in flight.
     - covered within depth 13
     - Shows reachability only. The points are reached at cycles 4 and 6.
     - 16 s
   * - ``lsu_mshr.prove``
     - A target recorded at allocation or merge is handed to the PMT at A5
       once, in merge order, with its entry and lanes. An MSHR is allocated
       only with every earlier target served, frees only after its last
       target, and takes merges only before its fill reaches the lookup and
       while a target is free. At most one MSHR of a line is open to merges.
       The target that the fill reads at A3 equals a copy of the targets
       that the checks keep and read with constant indices only.
     - induction, depth 3
     - The check that a served target's lanes are still pending in the PMT,
       which needs invariants over the split and the shared path.
     - 20 s
   * - ``lsu_mshr.trace``
     - Every check of ``lsu_mshr.prove``, and that a served target's lanes
       are still pending in its PMT entry
     - bounded, depth 11
     - Runs past cycle 10. Both planted bugs below fail by cycle 9.
     - 26 s
   * - ``lsu_mshr.cover``
     - Both MSHRs hold two targets at once, and an MSHR is allocated again
       after all four were served.
     - covered within depth 13
     - Shows reachability only. The two points are reached at cycles 9 and
       12.
     - 19 s
   * - ``lsu_fill.prove``
     - A line becomes valid only through the first lookup cycle of a fill
       whose MSHR is not stale (no store to its line and no invalidate since
       allocation), not a bypass and not answered with an error, while the
       L1 is enabled and no invalidate comes in that cycle, and it is that
       MSHR's line. A valid line was never read before a store to it that
       passed the lookup.
     - induction, depth 3, with the invariants of ``lsu_mshr.prove``
     - Data written into the L1 array, which no check reads.
     - 16 s
   * - ``lsu_fill.trace``
     - Every check of ``lsu_fill.prove``
     - bounded, depth 11
     - Runs past cycle 10.
     - 55 s
   * - ``lsu_fill.cover``
     - A stale fill, a bypass fill, a failed fill and a fill with the L1
       disabled each reach the lookup, an install lands beside a valid line
       of its set, and a store clears a valid line.
     - covered within depth 13
     - Shows reachability only. The points are reached by cycle 10. An
       install that replaces a line of a full set is not reached within
       this depth.
     - 37 s

The history of each MSHR (its line, and whether a store, an invalidate, a
bypass or an error response has touched it) is kept by the checks from the
A3 outcome and the response port, independently of the MSHR's own flags.
The strengthening invariants place every live MSHR's read in exactly one
spot (the request queue, the memory side or the fill buffer) until its fill
reaches the lookup, count its targets past the lookup, in A4, in A5 and
served, tie the MSHR's flags and the fill buffer to that history and keep
every line at most once in its set. They are checked as properties
themselves.

``make proof-strength`` runs two planted bugs against the unit's traces.

.. list-table::
   :header-rows: 1
   :widths: 8 42 20 30

   * - Bug
     - Change
     - Proof
     - Result
   * - p03
     - An MSHR whose fill has reached the lookup still takes merges.
     - ``lsu_mshr.trace``
     - Caught. ``p_merge_open`` fails at step 9: a load merges into an MSHR
       whose fill has already passed the lookup.
   * - p04
     - A store no longer marks the MSHRs of its line stale.
     - ``lsu_fill.trace``
     - Caught. ``p_mshr_record`` fails at step 7: the MSHR of a load
       accepted before the store is not stale after the store passed the
       lookup. Run without the invariants, ``p_install`` and ``p_fresh``
       fail at step 9, when that load's fill installs the line.

The copy with constant indices is there because the proof tool's reader
once got a struct field of an array element at a computed index wrong, and
the L1 reads its targets that way. With the read changed by hand to always
take the first target, ``p_target_read`` fails at step 9 of
``lsu_mshr.trace``.

The simulation checkers catch p04 too. With it applied, ``a_fresh`` of
``cws_lsu_fill_sva`` stops ``lsu_store_fill_in_flight`` at the proof size at
simulation time 285.

Shared split and stall bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
issue stage's LSU port, with the memory-side model behind it, and the
matrix-multiply-accumulate unit on the MMA port. The define
``CWS_TB_ATTACHED`` makes the LSU port model a subclass that offers the
unit's ready and results on the port instead of its own. The unit's outputs
come from registered state, so the copy taken just after the rising edge
holds for the cycle. The issue stage's testbench addresses whole words with
two LSU opcodes of its own, so a thin adapter turns its word address ``a``
into byte address ``4a`` and its load and store into LD.32 and ST.32, and the
memory side starts from the issue stage's memory image. The issue stage's
reference model checks every load through the operands of later micro-ops,
the port model compares every load lane with the model's value when the
result is taken, and the final memory check reads the memory side.
``dv/attach/tests_stack.txt`` and ``dv/attach/tests_barrier.txt`` list
the issue stage's tests that use the port, and the MMA tests, for the stack
and the barrier build. A known issue of this build is listed as ``attached/NAME``.

The port model's ready settings hold back a dispatch by gating the issue
stage's valid toward the unit and the ready toward the issue stage in the
same cycle. A micro-op that the unit has seen offered stays offered until it
is taken. The port model's latency settings steer the memory side. Tests that hold
one warp's LSU results, or keep more LSU micro-ops outstanding than the
unit's table holds, are left out, because the unit cannot be made to do
either.

Running
-------

``make test`` runs ``dv/run_tests.sh``, whose build table holds the
issue stage's builds, ``tb_lsu`` at both sizes against ``rtl/cws_lsu.f``
and the attached build in both divergence builds. The proofs' checkers
(``formal/cws_lsu_sva.f`` and ``formal/cws_lsu_split_sva.f``) are bound
into both ``tb_lsu`` builds and both attached builds. The first test of each standalone list runs
again under the simulator. A failing test listed in
``dv/tests/known_issues.txt`` does not fail the run.

Planted bugs
------------

``make mutants`` applies each row of ``mutants/mutants.tsv`` to a copy of
``rtl/`` and runs the one test that the row names, at seed 1 under the
simulator. A row names either a unit testbench (``tb_lsu_agu`` and so on) or
a test of ``dv/lsu/tests.txt``, which then runs in ``tb_lsu`` at the full
size. A bug is caught when the test fails on a check, an assertion or a
cycle watchdog. A build error, a line that has moved away or a wall-clock
time-out is never counted as caught. These are deliberate test bugs and are
never part of the design.

The rows were drawn by ``mutants/draw.sh`` from the unit's files, and half
of each draw is control logic by the script's own classes. The rows m40 to
m52 were drawn with the front units, at most three a unit. The rows m53 to
m66 were drawn once the standalone tests they name passed, at most four a
unit for the L1 and the PMT and at most three for the memory request queue,
the unit's top and the skid buffer, which gave the skid buffer its second
row. The results below come from one run of m40 to m66, and every named test
passed on the unchanged RTL under the simulator in the same tree.

.. list-table::
   :header-rows: 1
   :widths: 7 15 38 18 22

   * - Bug
     - Unit
     - Change
     - Test
     - Result
   * - m40
     - shared
     - The replay flag is raised on a micro-op's first access too, and
       while a started micro-op is held.
     - ``tb_lsu_shared``
     - Caught, replay expected low
   * - m41
     - shared
     - A bank takes the bytes of lanes that it does not serve in this pass.
     - ``tb_lsu_shared``
     - Caught, wrong load bytes
   * - m43
     - apb_regs
     - A write to a read-only register or with partial strobes raises
       PSLVERR only when its address is also unaligned.
     - ``tb_lsu_apb_regs``
     - Caught, PSLVERR missing on a write to ``ID``
   * - m44
     - apb_regs
     - Every mapped register decodes as read-only.
     - ``tb_lsu_apb_regs``
     - Caught, PSLVERR on ``INVALIDATE``
   * - m45
     - coalesce
     - The line of the lowest remaining lane always comes out as 0.
     - ``tb_lsu_coalesce``
     - Caught, wrong release
   * - m46
     - apb_regs
     - A first error no longer sets ``ERR_STATUS.VALID``.
     - ``tb_lsu_apb_regs``
     - Caught, ``ERR_COUNT`` and ``ERR_STATUS`` reads
   * - m47
     - coalesce
     - The access buffer pops whenever an access is offered.
     - ``tb_lsu_coalesce``
     - Caught, buffered access not offered
   * - m48
     - agu
     - An unknown opcode with an empty mask records no cause.
     - ``tb_lsu_agu``
     - Caught, fault record
   * - m49
     - agu
     - Every micro-op with a known opcode is recorded as faulted.
     - ``tb_lsu_agu``
     - Caught, PMT record
   * - m50
     - agu
     - Cause OPCODE is given to known opcodes, and unknown ones get the
       address causes.
     - ``tb_lsu_agu``
     - Caught, fault cause
   * - m51
     - skid
     - Ready stays high with both entries full.
     - ``tb_lsu_agu``
     - Caught, ready with two buffered
   * - m52
     - shared
     - The started flag is inverted after each access.
     - ``tb_lsu_shared``
     - Caught, done expected low
   * - m53
     - l1
     - An allocated MSHR never becomes live, so MSHR 0 is reused.
     - ``lsu_mshr_limit``
     - Caught, read id reused before its answer
   * - m54
     - l1
     - A hit is accepted only when it also merges, so hits never leave A3.
     - ``lsu_hit_under_miss``
     - Caught by the idle watchdog
   * - m55
     - l1
     - A fill never closes its MSHR, so a load can merge into it after the
       fill has passed.
     - ``lsu_merge_after_fill``
     - Caught by the idle watchdog, the merged load never returns
   * - m56
     - l1
     - Every lookup allocates an MSHR and pushes a read.
     - ``lsu_coalesced``
     - Caught, memory request with no micro-op in flight
   * - m57
     - pmt
     - Every line at A5 writes cause MEM_READ and its own line into the
       error record of every entry that holds no error yet.
     - ``lsu_mem_errors``
     - Caught, cause MEM_READ on a store whose write failed
   * - m58
     - pmt
     - Every result taken frees every entry, and the entry named by the
       completion FIFO's head is freed in every cycle.
     - ``lsu_result_port_held``
     - Caught, result changed before it was taken
   * - m59
     - pmt
     - The completion FIFO pushes when no entry is complete.
     - ``lsu_smoke``
     - Caught, result that matches no micro-op
   * - m60
     - pmt
     - A new entry starts as if its last access had left A2.
     - ``lsu_store_completion``
     - Caught by the idle watchdog
   * - m61
     - memq
     - The request queue reports room only when it is full.
     - ``lsu_response_independence``
     - Caught by the read watchdog, no read is ever sent
   * - m62
     - memq
     - The tail pointer stays on entry 0.
     - ``lsu_response_independence``
     - Caught, read of a line that no load needs
   * - m63
     - skid
     - The buffer offers an entry only when it is empty.
     - ``tb_lsu_agu``
     - Caught, PMT record and micro-op valid
   * - m64
     - memq
     - The head pointer stays on entry 0.
     - ``lsu_perf_memory_requests``
     - Caught, the first write sent again
   * - m65
     - top
     - The shared split also takes global micro-ops, and a stale shared
       one while none is offered.
     - ``lsu_smoke``
     - Caught, unknown value in a load lane
   * - m66
     - top
     - The global split also takes shared micro-ops, and a stale global
       one while none is offered.
     - ``lsu_coalesced``
     - Caught by the idle watchdog

In m54, m55, m60, m61 and m66 the testbench's own checks see only the hang.
In m54, m55 and m66 the RTL's assertions name the fault first (for m55, an
MSHR freed while it was not closed), and in m60 and m61 no assertion fires.
In m57 the run showed the fault only on stores whose write failed, with
cause MEM_READ and the wrong ``ERR_ADDR``. The unit testbench
``tb_lsu_l1`` is named by no row, because the L1's rows each name the test
of the standalone list that aims at the changed behaviour.
