Cuyuni-WS design review
=======================

Before design work started, reviewers who had no part in the architecture
worked concrete cases through it: operations that meet on the same state,
full queues, and errors and resets in mid-operation. They also recomputed its
budgets. Each finding below comes with its failing case, and the architecture
was fixed where the table says so. A second review found rows 16 to 21. A
third review worked cases through the barrier build's detailed rules before
its RTL was written and found rows 22 to 32. A fourth review worked cases
where two warps' regroups meet through the barrier build's pipelined
divergence unit before its RTL was written and found rows 33 to 40. Row 41
was found in the released block. Reviews of its first fix, which counted
control micro-ops toward the shared collector cap, found rows 42 to 49, and
the fix that was built holds control micro-ops at issue instead. A review of
that fix, which then held a control micro-op behind any older micro-op of
its warp, found rows 50 to 53. The wait at issue was then narrowed to SFU,
LSU and MMA micro-ops, so that code without them keeps its timing. A review
of two timing repairs, the bank arbiter's compare a cycle early and the APB
address decode into registers, found rows 54 to 59 before their RTL was
written.

The last column names the test or run that covers each case. A row marked
not tested has no test of its own.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - Out-of-order dispatch reorders one warp's memory operations. A store
       waits on a bank conflict while a younger load of the same address is
       ready and dispatches first. A BAR with no operands dispatches ahead of
       an older store still in a collector.
     - high
     - An LSU micro-op dispatches only when no older LSU micro-op of its warp
       is in a collector. A control micro-op dispatches only when no other
       micro-op of its warp is in a collector. The LSU keeps one warp's
       requests in order.
     - ``lsu_order_bank_conflict`` and ``bar_after_store_lsu_stalled``
   * - 2
     - SFU and LSU results carried no lane mask. A load issued with lanes 0
       to 15 active returns 32 lanes and overwrites the values of the stacked
       threads.
     - high
     - SFU and LSU results carry the dispatched mask back. ALU and FMA writes
       take the mask from the booked slot.
     - ``divergent_loads_and_sfu``
   * - 3
     - A reuse copy survives a younger write. A load with reuse on R2 waits
       in its collector while a younger IADD to R2 issues elsewhere and
       writes back. The load then dispatches and its stale R2 becomes the
       reuse copy. A relaunched warp can also hit an old tag.
     - high
     - Each slot has a reuse-valid bit, cleared by any write to the tagged
       register, when the warp issues into another collector, and at launch,
       exit and fault.
     - ``reuse_stale_after_write`` and ``reuse_after_relaunch``
   * - 4
     - A partial EXIT in the stack build had no defined outcome. Lanes 0 to
       15 exit on one path while lanes 16 to 31 wait on the stack, and the
       warp either runs with an empty mask or stops with live threads.
     - high
     - An EXIT that leaves live threads pops as SYNC does and resumes at the
       popped pc.
     - ``partial_exit_divergent`` in both builds
   * - 5
     - Barrier build. An EXIT that completes a convergence barrier or a CTA
       arrival is never noticed. One group parks at BSYNC B0, the other group
       exits, and the warp hangs.
     - high
     - Whenever the group cannot continue, the barriers named by parked
       threads and the CTA arrival are checked again. No runnable thread
       outside a CTA barrier is a deadlock fault.
     - ``barrier_exit_completes_bsync`` and ``barrier_deadlock_fault``
   * - 6
     - Barrier build. The 64-slot yield elects the spinning group again.
       Thread 1 holds a lock, the others spin at one pc, and the rotation
       wraps back to a spinner, so the holder never runs.
     - high
     - A yielding group is elected again only when no thread at another pc
       is ready.
     - ``barrier_spin_lock`` and the ``div_barrier`` yield and election
       proofs
   * - 7
     - R255 failed the allocation check and leaked a write credit.
       ``MOV R1, RZ`` faults under the default allocation, and a write to
       R255 books a credit that is never returned, which hangs the bank.
     - high
     - At fill R255 becomes a zero source or no destination, and it takes no
       scoreboard entry, booking or credit.
     - ``r255_sources_and_destination``, long enough to use every
       credit many times
   * - 8
     - A full-mask write-buffer hit can lose its data to a drain in the same
       cycle, because the hit was looked up again one stage after the entry
       drained.
     - medium
     - The buffered data is captured when the read is granted.
     - ``read_after_writeback_busy_bank``
   * - 9
     - A write that merges into a partial entry between the read and the
       write of its read-modify-write drain is lost when the drain writes the
       older data.
     - medium
     - The RAM data fills only lanes that no write has covered.
     - ``tb_rf_bank``, with back-to-back partial writes to one row during a
       drain, and the bank proof of ``make formal``
   * - 10
     - The 16-cycle anti-starvation rule frees a writeback slot but not a
       write-buffer entry, so a load whose bank is kept full by ALU bookings
       still starves.
     - medium
     - After 16 cycles dispatch stops booking both slots and entries in the
       bank of the waiting result until it is written.
     - ``load_under_alu_stream_one_bank`` and an assertion on the
       bound
   * - 11
     - A faulted warp's second buffer entry was not flushed and idle warps
       did not hold ready low, so a relaunched warp can issue a leftover
       micro-op.
     - medium
     - Buffers are flushed at launch, exit and fault, and ready is low for
       idle and draining warps.
     - ``fault_full_buffer_relaunch``
   * - 12
     - The issue pick does not fit in 2.5 ns. Scoreboard compare, entry
       counting, the pick over 16 warps and the micro-op multiplexer are
       about 26 logic levels.
     - medium
     - Eligibility is registered one cycle ahead from both buffer entries,
       and the issuing warp's second entry is checked against its first.
     - ``make synth`` timing of the issue path (met at 2.5 ns) and
       ``gto_back_to_back_issue``
   * - 13
     - The event channel has no ready and no priority, so a FAULT and a
       RESUME in one cycle lose one event and hang a warp.
     - medium
     - One pending-event register per warp, sent round-robin.
     - ``cta_release_with_fault_and_branch``. From the ports the test gets
       14 barrier releases, a fault and a branch resolution pending
       together, but it cannot force them into one cycle. The warp table's
       own assertions check that no event is lost.
   * - 14
     - The layout at 8 warps and 16 lanes is about 110,000 cells, above the
       40,000 cells at which a block may be split.
     - medium
     - No split. The layout size is fixed at 8 warps and 16 lanes, and the
       router takes a block of this size whole. The architecture states the
       estimate.
     - ``make pnr``. Synthesis at the layout size gives about 227,000
       cells, twice the estimate. The whole block routes with no DRC
       violation and meets setup, and misses hold, which is a known issue.
   * - 15
     - Mixed ALU and FMA code loses writeback slots when a 6-cycle booking
       blocks a later 4-cycle one.
     - low
     - None. Neither throughput target mixes the two, and dispatch takes
       another ready collector. The loss is a known limitation.
     - Mixed-work throughput in ``perf_mixed_alu_fma``
   * - 16
     - A CTA barrier did not make one warp's stores visible to another
       warp's loads. A warp stores, reaches BAR and is released while its
       store is still in the LSU, and a load of another warp reads the old
       value.
     - high
     - Stores return a completion on the LSU result port. A BAR dispatches
       only when its warp has no LSU micro-op outstanding.
     - ``bar_store_visibility``
   * - 17
     - A loop with varying trip counts overflowed the reconvergence stack,
       because each divergent backward branch pushed another entry.
     - high
     - A divergent backward branch pushes the taken path and runs the
       fall-through path.
     - ``loop_varying_trip_counts`` and ``tb_div_stack``
   * - 18
     - Barrier build. The thread-group election rule was ambiguous, and one
       reading of it starves a lock holder.
     - high
     - The next search starts after the previously elected thread, which is
       stored per warp.
     - ``barrier_election_lock_holder``
   * - 19
     - Barrier build. BSSY could overwrite a convergence barrier that
       another group still uses.
     - medium
     - Software rule that paths live at the same time use different barrier
       numbers, and a precise fault ``FAULT_BARRIER_CLASH`` when they do not.
     - ``barrier_bssy_clash``
   * - 20
     - A faulted warp left the rest of its CTA waiting at the barrier.
     - high
     - A faulted warp counts as exited once it has drained, and the barrier
       is evaluated again then.
     - ``cta_barrier_after_fault``
   * - 21
     - A load result from before a reset could be written into a relaunched
       warp.
     - high
     - The specification requires execution units to share the block's reset
       and never to return a result for a dispatch made before it. The
       testbench resets its units with the block.
     - ``reset_with_loads_in_flight``
   * - 22
     - Barrier build. Groups leave a spin loop at different times, so two
       groups can be inside one region after a lock hand-off. The old holder
       is still in a BSSY B1 region when the new holder runs the same BSSY
       B1, and whether it faults depends on the 64-slot timing.
     - high
     - No change to the fault, which the specification requires for a
       barrier still in use. The specification now states the case and the
       software rule: close such a region before passing the lock, or use
       one barrier number per group.
     - ``barrier_bssy_clash``, and ``barrier_spin_lock`` written to the rule
   * - 23
     - Barrier build. A lock holder that parks at a BSYNC before releasing
       the lock, while the barrier's other members spin on the lock, never
       runs again. The warp spins without end and no fault is raised.
     - high
     - No hardware check, because a livelock cannot be told from a long
       wait. The progress rule is stated for a ready holder, and the
       software rule (no BSYNC between a lock's acquire and release) is in
       the specification.
     - ``barrier_spin_lock`` and the progress proof, both with a ready
       holder
   * - 24
     - Barrier build. A BAR that leaves other ready threads had no event in
       the event table, so the warp would hang with ready threads.
     - medium
     - The RESUME row now names it. The warp goes on with the next group.
     - ``cta_barrier_diverged``
   * - 25
     - Barrier build. The election case can take three yields, not two,
       depending on the previously elected thread.
     - low
     - The bound is stated as ``NUM_LANES`` - 1 elections.
     - ``barrier_election_lock_holder``
   * - 26
     - Barrier build. A group can run more than 64 slots before yielding,
       because it yields only at a control micro-op.
     - low
     - The bound is stated as at most 63 + L slots, L the longest run up to
       a control micro-op.
     - ``barrier_spin_lock``
   * - 27
     - Barrier build. The rotation text said the slot count does not change
       while a group continues.
     - low
     - Reworded: the count is not reset while a group continues.
     - ``barrier_spin_lock``
   * - 28
     - Barrier build. A BSSY in a loop that some members leave faults, and a
       nested region that reuses its outer barrier number clears the outer
       barrier early.
     - low
     - Both are stated in the specification as software rules.
     - ``barrier_bssy_clash``
   * - 29
     - Barrier build. A clash test whose first region releases before the
       second BSSY runs does not fault.
     - low
     - The test forces a regroup inside the first region.
     - ``barrier_bssy_clash``
   * - 30
     - Barrier build. A launch with an empty mask had no defined outcome at
       its first control micro-op.
     - low
     - Its first control micro-op sends EXIT, as in the stack build.
     - ``barrier_empty_launch_mask``
   * - 31
     - Barrier build. The proof property "active plus barrier-held equals
       live" leaves out the ready threads.
     - low
     - Ready threads are held by the divergence unit, and the property and
       the specification name all four states. States change all at once
       when the answer is sent.
     - ``div_barrier`` proof
   * - 32
     - Barrier build. An EXIT can complete a warp's CTA arrival while its
       store is still in the LSU, so another warp can load the old value.
     - low
     - In the barrier build an EXIT is dispatched only after the warp's LSU
       micro-ops have returned, as a BAR is.
     - ``barrier_exit_completes_arrival_store``
   * - 33
     - Barrier build, pipelined unit. The plan elected only from the ready
       threads. At a CTA arrival no thread is ready, so a BAR of thread 1
       with thread 0 already waiting would have elected from an empty pool
       and written an empty active mask.
     - low
     - At an arrival the pool is the CTA-waiting threads, and the group
       stage writes active as the group, ready as the rest of the pool and
       no thread waiting at the CTA barrier. The group's pc goes out with
       the arrival answer.
     - ``tb_div_barrier`` (the nested program on every warp at once, and
       random traffic) and ``cta_barrier_diverged``
   * - 34
     - Barrier build, pipelined unit. A BSSY on a barrier that is not valid
       with the slot count at 64 fell both among the quick requests and
       among the yields. As a quick request it would not yield, and as a
       yield it would not set the barrier.
     - low
     - Quick requests are a uniform BRA or a BSSY on a barrier that is not
       valid with the count below 64. The yielding BSSY sets valid and the
       mask at the accept and enters the pipeline.
     - ``tb_div_barrier`` (its latency check of every request against the
       quick rule, and random yields)
   * - 35
     - Barrier build, pipelined unit. The interface specification still
       says that a regroup handles one warp at a time and that a control
       micro-op changes its warp's state when its answer is sent.
     - low
     - Both sections now say that regroups of different warps overlap,
       that the order of answers between warps is free, and that a warp's
       state changes at the latest in the cycle of its answer, with nothing
       of the warp issued in between.
     - ``barrier_overlap_16_warps``, ``barrier_cross_cta_arrival``
   * - 36
     - Barrier build, pipelined unit. The plan's area counted bare flops
       only. The library has no enable flop, and the 16:1 read
       multiplexers of 1,536 bits were left out, about 5,200 um² in all.
     - medium
     - The area table now counts hold multiplexers and read multiplexers,
       about 14,200 um² against 6,414 um² of macros. The single-port
       macros still rule out a RAM at one regroup per cycle.
     - ``make synth DIVERGENCE=barrier``
   * - 37
     - Barrier build, pipelined unit. The release stage read the pc row and
       masks through a 16:1 multiplexer and then ran the barrier
       reductions, about 18 levels with the select's fanout.
     - low
     - The row and the masks are read in the accept cycle through the
       request's warp number, which comes from a register, and enter stage
       1 in registers. The release stage starts from registers.
     - ``make synth DIVERGENCE=barrier``
   * - 38
     - Barrier build, pipelined unit. The reset list left out the answer
       register. Loaded from stage 4 at the reset edge, it would send an
       arrival for an idle warp in the first cycle after reset.
     - low
     - The answer register is reset with the stages and the hold register,
       and the ready-low assertion does not count reset cycles.
     - ``tb_div_barrier`` (reset with four regroups in flight, and random
       resets, where any answer after reset without a request fails)
   * - 39
     - Barrier build, pipelined unit. The planned drop of a stale request
       at a launch of its warp could never be reached, and it missed the
       answer register.
     - low
     - No drop. Assertions check that no launch and no accepted request
       names a warp in a stage, the hold register or the answer register.
     - ``div_barrier`` proofs and ``tb_div_barrier``
   * - 40
     - Barrier build, pipelined unit. The budget said one request per cycle
       and four cycles more for a regroup. Four regroups, a quick request
       and four cycles of ready low give 5 accepts in 9 cycles, and a held
       answer costs five cycles more.
     - low
     - The accept interval now reads one a cycle except while an answer is
       held and at least 5 in any 9 cycles, with 6 cycles from the accept
       and 10 from valid at worst.
     - ``tb_div_barrier`` (ready-low run and latency checks) and
       ``perf_divergent``
   * - 41
     - Found in the released block. Control micro-ops waiting in collectors
       defeat the collector caps. With ``i_lsu_ready`` low, four warps' stores
       hold four collectors and their EXITs the other four, because a
       control micro-op waits for every older micro-op of its warp. Eight
       BARs behind slow stores, or in the barrier build eight EXITs, hold
       all eight while they wait for LSU results. No warp of the block
       issues until the port or memory answers.
     - high
     - A control micro-op waits at issue, in its warp's buffer, while an
       SFU, LSU or MMA micro-op of its warp holds a collector and, for a BAR
       or a barrier-build EXIT, until its warp's LSU count is zero. Once
       issued it waits only for its operands, older ALU and FMA micro-ops
       of its warp and the divergence unit, and the caps keep two
       collectors free of SFU, LSU and MMA micro-ops.
     - ``caps_ctrl_behind_refused_lsu``, ``caps_bar_behind_slow_stores`` and
       ``caps_exit_behind_slow_stores`` in both builds, and the assertions
       that a control micro-op never issues or sits in a collector while
       its warp has an SFU, LSU or MMA micro-op in a collector or, for a
       BAR, an LSU result outstanding, proved in the ``scheduler`` and
       ``caps`` proofs of both builds
   * - 42
     - The first fix counted control micro-ops toward ``VAR_COLL_CAP``. Under
       round-robin a capped control head then had no bound. Warp 0 streams
       SFU micro-ops, warp 1's head is a BAR and warp 3 streams ALU work, and
       at the proof size each place the cap frees goes to warp 0. A test of
       that fix also showed every warp's BRAs stopping at the shared cap
       while six variable-latency micro-ops waited, so kernels with branches
       stalled with them.
     - high
     - Control micro-ops do not count toward the caps. They wait at issue
       (row 41), are never over a cap, and keep the round-robin bound.
     - ``scheduler`` proof (round-robin bound) and the ``caps_*`` tests,
       whose ALU warps branch
   * - 43
     - With control micro-ops counted toward the cap, a control micro-op's
       dispatch cycle is not seen at the ports, so no test could check when
       it stops counting.
     - medium
     - The wait at issue shows at the ports. A control micro-op issues only
       after the dispatch cycle of each older SFU, LSU and MMA micro-op of
       its warp, and a BAR after its warp's LSU results.
     - ``caps_*`` tests (issue order against dispatch and completions)
   * - 44
     - The specification's example of stores and EXITs behind a refusing
       LSU gave counts that held only under round-robin and in the stack
       build, and said the same of BARs, which wait for completions.
     - medium
     - The example gives what holds under both policies and builds.
     - ``caps_ctrl_behind_refused_lsu`` in both builds
   * - 45
     - Stall causes with a capped head. A capped head that met the
       eligibility rule in the cycle before made the cause 5 rule and the
       cause table disagree, and a capped head blocked by a dependency had
       two readings.
     - medium
     - Cause 5 is charged when some ready head is over no cap and no such
       head met the rule in the cycle before. A capped head blocked by the
       scoreboard or the limit shows cause 3.
     - ``stall_pipeline_exact`` and ``var_ports_stalled_caps``
   * - 46
     - A head with a fault at issue while a cap is reached could read as
       held until the cap frees.
     - medium
     - A faulting head is never over a cap. It is reported at once, as the
       block already does.
     - Not tested with a cap reached. The fault report does not read the
       caps.
   * - 47
     - The architecture's dispatch rule left out that the barrier build's
       EXIT waits for its warp's LSU completions like a BAR.
     - medium
     - Stated in the architecture, with the reason.
     - ``caps_exit_behind_slow_stores`` in the barrier build
   * - 48
     - The caps table gave ``NUM_COLLECTORS`` - 2 and ``NUM_COLLECTORS`` / 2
       for the proof size, where both caps are 1.
     - low
     - The table gives the proof size's values with the reason.
     - Not tested. Wording only.
   * - 49
     - The first fix's round-robin turn for heads under the shared cap. A
       place freed under a unit cap could still go to the same warp each
       time, the stated bound of ``NUM_WARPS`` issue cycles no longer held
       for those heads, the pick was stated two ways, and the turn pointer's
       reset and movement were not given.
     - high
     - The turn was dropped with row 42's change. A head over its unit cap
       still has no bound under either policy, as listed in Known issues.
     - Not tested
   * - 50
     - A head over ``VAR_COLL_CAP`` alone has no round-robin bound. Warp 0
       streams SFU micro-ops behind a slow SFU, two MMA micro-ops wait at a
       refusing MMA port, and each place that an SFU dispatch frees goes to
       warp 0 before warp 1's store, because ALU issues of warps 2 to 7 leave
       the pointer behind warp 0.
     - medium
     - No fix. It holds since the caps were added, and a turn for these
       heads would put a priority pick in front of the issue pick, where
       the barrier build has no slack. Listed in Known issues, and the
       round-robin bound is stated for heads over no cap.
     - Not tested
   * - 51
     - Stack build. A warp's EXIT can complete a CTA arrival before its
       stores complete, because in the stack build EXIT waits only for their
       dispatch. Warp 1 waits at BAR, warp 0 runs a store and EXIT, and warp
       1's load after the release can reach memory before the store's
       completion.
     - medium
     - No fix in this change. It predates it, and the load-store unit takes
       micro-ops in order across warps, which hides it in the attached
       build. Listed in Known issues.
     - Not tested
   * - 52
     - The new row of "Requests meeting on one resource" read as if either
       wait were enough, and gave the LSU count's cycle one later than the
       rule. The table of how a head becomes ready had no rows for control
       heads.
     - medium
     - The row gives D + 1 and Q + 2, and the table has both rows with
       their charged cycles.
     - ``caps_bar_behind_slow_stores`` and ``caps_ctrl_behind_refused_lsu``
       (issue cycles against dispatch and completions)
   * - 53
     - The text on consecutive issue still allowed a control micro-op right
       behind an SFU, LSU or MMA one, the architecture's reason for the
       second entry's rule pointed at collector flags that do not yet show
       the head, and the example's EXITs all waited in the stack build.
     - low
     - Both places name the exception, the architecture names the second
       entry's own term, and the example gives each build's EXIT.
     - The scheduler's assertion on control issue
   * - 54
     - The early compare's grant had no urgent term. Taken literally, a bank
       whose drain is urgent still grants its oldest reader, so a stream of
       reads can keep the buffer from draining. With the urgent gate but
       the kept requests taken before it, a refused older reader stops
       blocking, and the next cycle grants one bank to two collectors.
     - high
     - A grant is the request without the registered bit, in a bank whose
       drain is not urgent, and the kept requests follow the real grants,
       so a refused request keeps blocking the younger ones. Assertions in
       the arbiter: no grant while urgent, a refused request stays kept and
       registered, and the registered bits equal the compare of the
       registered requests and ages.
     - ``bank_urgent_drain_reads`` and ``load_under_alu_stream_one_bank``,
       both builds, and the proofs ``collector`` and ``bank_arbiter.prove``
       (the equality by induction), with ``bank_arbiter.cover`` reaching an
       urgent cycle with two requesters
   * - 55
     - A plan that loaded the APB select only in setup phases, and the
       error select in reset, ended a transfer in ``PSLVERR`` when a reset
       held its access phase or when its setup phase fell in reset before
       the last reset cycle, though the specification allows the error for
       four cases only.
     - medium
     - The select registers load the decode of the pins in every cycle with
       ``PSEL`` high, in reset as well, and the select of no register
       otherwise. The interface specification's Reset section states that
       a transfer set up or held in reset completes in the first cycle
       after reset.
     - ``apb_setup_in_last_reset_cycle``, both builds, and the APB unit
       testbench's cases of a one-cycle and a three-cycle reset in a
       transfer, a setup in the last reset cycle and a reset of both sides
   * - 56
     - The outcome of an access phase with no setup phase before it was not
       stated, and with a select loaded only in setup phases it would act
       on the last transfer's address.
     - low
     - The interface specification states that such an access ends in
       ``PSLVERR`` with no effect, and the select of no register is loaded
       in every cycle with ``PSEL`` low.
     - The APB unit testbench's accesses without a setup phase (a
       ``COUNTER_CTRL`` write, an unmapped read and an ID read) and
       ``PENABLE`` held for extra cycles
   * - 57
     - Nothing checked that the two repairs change nothing at the ports.
       The specification fixes the dispatch cycle only with no conflict, so
       a one-cycle slip under bank conflicts would pass the model checks.
     - low
     - The arbiter asserts that its registered bits equal the compare they
       replace, and a checker bound into the top asserts that each slot's
       grant equals the one of the old row and collector number. The APB
       block asserts in every access phase that its registered selects
       equal the decode of the present pins. A proof that the old and new
       collectors and arbiter have equal outputs at the proof size was run
       once and passed. It is not kept, because it needs the old RTL.
     - The proof ``collector`` carries both arbiter equalities by
       induction, and ``read_order`` the registered bits' equality. The APB assertion runs in every top-level
       test. The five ``bank_*`` runs of each build print the same dispatch
       signatures before and after the repairs, and the ``apb_*`` tests
       pass on both.
   * - 58
     - The proof size has two collectors, so it never reaches three readers
       of one bank or an issue that meets two older readers.
     - low
     - A proof of the arbiter alone at the layout size (eight collectors,
       four banks) keeps its own consistent requests and ages, and cover
       points ask for the hard cases in simulation.
     - ``bank_arbiter.prove`` and ``bank_arbiter.cover``, and
       ``bank_one_bank_all_collectors`` and ``bank_two_rows_one_collector``,
       both builds
   * - 59
     - "An assertion checks in every cycle" fails from a random initial
       state before the first reset edge.
     - low
     - Every new assertion is disabled in reset.
     - Every top-level test, which starts from a random initial state

Load-store unit
---------------

A reviewer who had no part in the load-store unit's architecture worked
cases through it before its design started. Each finding below was checked
against the architecture, which was fixed as the table says. The rows are
numbered apart from the issue stage's.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - L1
     - A load merges into an MSHR whose fill has already passed A3, and is
       lost. With the L1 disabled, or for a bypass or error fill, the fill
       of MSHR 3 passes A3 and installs nothing. A load to the same line
       then misses and merges into MSHR 3, which frees after its first
       target, so the new target is never served and the micro-op never
       returns.
     - high
     - From the cycle its fill takes A3 the MSHR takes no merge, and its
       number stays reserved until its last target has left A5.
     - ``lsu_merge_after_fill``, with the L1 disabled, a bypass load and an
       error fill, each followed by a load to the same line that reaches
       A3 one and two cycles after the fill, and the MSHR proof of
       ``make formal`` (every target served exactly once)
   * - L2
     - Sub-word shared stores lose bytes. ST.8 to byte 0 and ST.8 to byte 1
       of one word in back-to-back cycles both read the old word, and the
       second write drops the first byte. An LD.32 right behind them reads
       the old word.
     - high
     - A one-entry write-back register on the bank path. A3 holds for one
       cycle while it writes the bank, and an access to that row in the
       meantime takes its data.
     - ``lsu_shared_subword_stores``, with back-to-back sub-word stores to
       every byte of one word from one warp and from two, each followed at
       once by a word load
   * - L3
     - The request port's ready and the A1 and A2 enables waited on A2's
       remaining-lane loop and A3's hit and MSHR decision in the same
       cycle, about 2.0 ns after the clock edge, which leaves the issue
       stage no time to use ready.
     - medium
     - Two-entry skid buffers at the port and between A2 and A3, with ready
       and every stage enable taken from registered fill levels.
     - ``make synth`` timing of the port and the A2 and A3 paths of the
       load-store unit, and ``lsu_perf_rate``
   * - L4
     - Error events can meet. A misaligned micro-op at A1 and an error fill
       at A5 raise events in one cycle on a port with no ready, and a
       micro-op with two failed lines raises two.
     - low
     - Each PMT entry keeps an error flag and its first cause, and the event
       is raised once per micro-op, when its result is taken.
     - ``lsu_error_events``, with a misaligned micro-op and an error fill in
       one cycle and a micro-op with two failed lines
   * - L5
     - The flop budget left out the PMT's lane offsets, sizes, pending
       bits, headers and acknowledge counts.
     - low
     - The budget is raised to about 46 k flops at full size.
     - ``make synth`` cell and flop counts of the load-store unit
   * - L6
     - Found by the protocol models. A store with the L1 disabled sees no
       hit and leaves its line valid. Once the L1 is enabled again, a load
       hits the data from before the store.
     - high
     - A store invalidates a valid line of its address whatever
       ``L1_ENABLE`` holds. Only a load's hit depends on the enable.
     - ``make model`` (message model), and the store-with-L1-disabled test
       of the unit's testbench
   * - L7
     - Found by the protocol models. A store held in the A2/A3 skid buffer
       has left A2 with no pending lane and no write outstanding, so it
       completes and returns its result before its write is queued.
     - high
     - A PMT entry completes only once its last access has passed A3 (or it
       has none), no lane is pending and no write acknowledge is
       outstanding.
     - ``make model`` (both models), and the store-completion test of the
       unit's testbench
   * - L8
     - Found by the pipeline model. A fill installs its line in the cycle
       of an APB invalidate, and the line stays valid with data read before
       the invalidate.
     - high
     - In the cycle of an invalidate every valid bit is cleared and a fill
       at A3 installs nothing.
     - ``make model`` (pipeline model), and the invalidate sweep around a
       fill of the unit's testbench

Matrix-multiply-accumulate unit
-------------------------------

Reviewers who had no part in the matrix-multiply-accumulate unit's
architecture worked cases through it, and through the changes it brings to
the issue stage, before its design started. The architecture was fixed as
the table says. The rows are numbered apart from the others.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 32 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - X1
     - An MMA without C adds a stale row. A warp's FMA sets reuse on its
       third source, and its next micro-op, an MMA with ``src2`` disabled,
       lands in the same collector, whose third slot still holds that row.
       Unless the disabled source is forced to zero, D gets the old row
       added.
     - high
     - Every port gets a disabled source as zeros, as the issue stage's
       interface specification states, also from a collector whose slot
       holds a reused row. The MMA architecture now says so.
     - ``mma_x1_disabled_source`` in the issue stage's testbench, both
       builds: a micro-op with reuse on its third source and then an MMA of
       the same warp with ``src2`` disabled in the same collector, checked
       against the model. The read-order checker bound into every top-level
       test also requires zeros on any port for every source that is not
       read.
   * - X2
     - The mixed target could not be met. Reading "MMA pairs and ALU
       micro-ops in equal numbers" as one ALU micro-op per pair makes two
       thirds of the work MMA, and at 0.5 MMA micro-ops per cycle the total
       cannot pass 0.75, below the 0.85 asked for.
     - medium
     - The mix is one MMA pair for every two ALU micro-ops. It needs 0.425
       MMA micro-ops per cycle, 2.55 of 4 bank cycles and 0.85 register
       writes per cycle.
     - ``perf_mma_alu_mix`` in the attached builds of the issue stage's
       testbench
   * - X3
     - The latency figure failed in a stream, and the result credit loop had
       no slack. A micro-op accepted while the array runs the previous one
       waits a cycle, so a stream sees 7 cycles. Taking the FIFO slot at
       accept made the loop 8 cycles, which uses all four entries at one
       micro-op every two cycles, and one more register would drop the rate
       to 0.44.
     - low
     - The latency is stated as 6 cycles from an idle array and 7 in a
       stream. The FIFO slot is taken at entry to M1, the skid buffer's
       ready comes from its fill level only, and the loop is six cycles with
       one entry of slack.
     - ``mma_perf_rate`` and ``mma_perf_latency`` in the unit's testbench,
       and the unit's assertion that M1 to M4 never stall
   * - X4
     - The architecture leaned on an outstanding limit and a result
       ``dst_en`` that the issue stage's architecture did not describe.
     - low
     - Both exist in the issue stage as built (its interface specification,
       execution ports). The MMA architecture now names them as the
       mechanisms the MMA port shares, with MMA micro-ops counted toward the
       limit and toward the drain at exit.
     - ``mma_no_dst`` and ``mma_outstanding_limit`` in the issue stage's
       testbench, both builds, and the issue stage's assertions on the MMA
       counts in the scheduler and dispatch
   * - X5
     - A cap per port does not keep collectors for the ALU and FMA. With
       the SFU and LSU readies both low, four SFU and four LSU micro-ops
       take all eight collectors.
     - low
     - A second cap: the variable-latency micro-ops together hold at most
       ``NUM_COLLECTORS`` - 2 collectors (6 of 8, and 1 of 2 at the proof
       size).
     - ``var_ports_stalled_caps`` in the issue stage's testbench, both
       builds, with the SFU and LSU readies low for a long time while other
       warps run ALU work, the issue stage's assertions on both caps in
       dispatch and the scheduler, and the proof ``caps`` at the proof size
