// MMA port, result queue and collector cap tests of tb_top

string mma_test_names[] = '{
    "mma_pair_reuse",
    "mma_chain",
    "mma_partial_mask",
    "mma_no_dst",
    "mma_x1_disabled_source",
    "mma_outstanding_limit",
    "var_ports_stalled_caps",
    "mma_result_queue_fairness"
};

initial begin
  automatic int first = test_names.size();
  test_names = new[first + mma_test_names.size()] (test_names);
  foreach (mma_test_names[i]) test_names[first+i] = mma_test_names[i];
end

// MMA opcode from its fields
function automatic int mma_op(int slice, bit saturate = 0, bit b_signed = 0, bit a_signed = 0);
  return (slice << 3) | (int'(saturate) << 2) | (int'(b_signed) << 1) | int'(a_signed);
endfunction

// Rows R(first) to R(first + count - 1) with scrambled bytes in every lane
function automatic void mma_rows(cws_builder b, int first, int count, int salt, int tmp);
  for (int r = first; r < first + count; r++) begin
    void'(b.alu(ALU_ADDI, tmp, 0, -1, -1, 32'h0101_0101 * (salt + r) + 32'h9E37 * r));
    void'(b.sfu(SFU_MIX, r, tmp));
    if (r % 3 == 0) void'(b.sfu(SFU_REV, r, r));
  end
endfunction

// A straight-line warp issues each of its micro-ops exactly once
function automatic void expect_issued(int w, int count);
  if (trace_count_warp[w] != count || model.warps[w].issue_count != count)
    fail($sformatf(
         "mma: warp %0d issued %0d micro-ops (model %0d), its program has %0d",
         w,
         trace_count_warp[w],
         model.warps[w].issue_count,
         count
         ));
endfunction

// Chains of MMAs, each D the next C, over every sign and wrap or saturate variant
task automatic test_mma_chain();
  int length[4];
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    mma_rows(b, 8, 8, w, 7);
    // C starts near both ends of the signed range, so sums wrap or clamp
    void'(b.movi(16, 32'h7FFF_F000 + w));
    void'(b.movi(17, 32'h8000_0F00 + w));
    for (int i = 0; i < 6; i++) begin
      for (int s = 0; s < MMA_SLICE_COUNT; s++) begin
        int c = (i == 0) ? 16 + s : 18 + 2 * (i - 1) + s;
        int v = i + w;
        void'(b.mma(mma_op(s, v / 4 % 2, v % 2, v / 2 % 2), 18 + 2 * i + s, 8 + v % 4,
                    12 + (i + 2 * w) % 4, c));
      end
    end
    b.dump_and_exit(1, 0, 30);
    length[w] = int'(b.pc);
    launch(w, b.prog);
  end
  final_checks();
  for (int w = 0; w < 4; w++) expect_issued(w, length[w]);
endtask

// MMAs under divergent masks read whole rows and write only their active lanes
task automatic test_mma_partial_mask();
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    cws_region outer, inner;
    prologue(b, w, 8);
    mma_rows(b, 8, 8, w + 11, 7);
    void'(b.movi(20, 32'h5A5A_0000 + w));
    void'(b.movi(21, 32'hA5A5_0000 + w));
    void'(b.movi(22, 32'h0F0F_0000 + w));
    lane_bit(b, 16, w, 17);
    lane_bit(b, 18, (w + 2) % 5, 17);
    outer = b.if_begin(16, 0);
    void'(b.mma(mma_op(0, 0, 1, 1), 20, 8, 9, 10));
    inner = b.if_begin(18, 1);
    void'(b.mma(mma_op(MMA_SLICE_COUNT - 1, 1, 0, 1), 21, 11, 12, 20));
    b.if_else(inner);
    void'(b.mma(mma_op(0), 22, 13, 14, -1));
    b.if_end(inner);
    b.if_else(outer);
    void'(b.mma(mma_op(MMA_SLICE_COUNT - 1, 0, 1, 0), 20, 10, 15, 21));
    b.if_end(outer);
    void'(b.mma(mma_op(0, 1, 1, 1), 23, 20, 21, 22));
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog);
  end
  final_checks();
endtask

// MMAs without a destination return a completion and write nothing, and a
// warp that has exited drains only once every completion is back
task automatic test_mma_no_dst();
  cws_builder b = new();
  logic [31:0] data;
  int count;
  longint start;
  mma_port.lat_min = 1;
  mma_port.lat_max = 12;
  start_clean();
  prologue(b, 0, 8);
  mma_rows(b, 8, 6, 3, 7);
  void'(b.movi(20, 32'h1357_9BDF));
  for (int i = 0; i < 24; i++) begin
    uop_t u = make_op(UNIT_MMA, mma_op(i % MMA_SLICE_COUNT, i % 3 == 0, i % 2, 1), -1, 8 + i % 6,
                      9 + i % 5, 20);
    // No destination, or R255 as destination, and the same register number with dst_en low
    if (i % 3 == 1) u = make_op(UNIT_MMA, u.opcode, ZERO_REG, 8 + i % 6, 9 + i % 5, 20);
    if (i % 3 == 2) u.dst = 8'd20;
    void'(b.emit(u));
    void'(b.alu(ALU_ADD, 21, 20, 8 + i % 6));
  end
  void'(b.mma(mma_op(0), 22, 20, 21, -1));
  b.dump_and_exit(1, 0, 24);
  count = int'(b.pc);
  launch(0, b.prog);
  wait_finished();
  wait_idle();
  expect_issued(0, count);

  // Held completions keep an exited warp draining
  b = new();
  prologue(b, 1, 8);
  mma_rows(b, 8, 3, 9, 7);
  for (int i = 0; i < 6; i++) void'(b.mma(mma_op(0), -1, 8, 9, 10));
  void'(b.exit_op());
  mma_port.hold_warp = 1;
  mma_port.hold_cycles = HOLD;
  launch(1, b.prog);
  start = cycle;
  while (!(model.warps[1].state == MW_DONE && model.warps[1].expected.size() == 0
           && mma_port.inflight[1].size() == 6))
    wait_limit(start, 3000, "warp 1 never exited with its MMA completions held");
  wait_cycles(50);
  apb_read(ADDR_WARP_STATUS, data);
  if (data[3:2] != WARP_DRAINING)
    fail($sformatf("mma: warp 1 reads %0d in WARP_STATUS with 6 completions out, expected draining",
                   data[3:2]));
  release_port(mma_port);
  final_checks();
endtask

// Design review X1: an MMA whose third source is disabled lands in the
// collector whose third slot holds a reused row of the warp's previous
// micro-op, and must still see zeros there
function automatic void x1_case(cws_builder b, int unit, int dst, bit r255);
  uop_t u;
  case (unit)
    UNIT_FMA: u = make_op(UNIT_FMA, FMA_MAD, 16, 8, 9, 10);
    UNIT_SFU: u = make_op(UNIT_SFU, SFU_MIX, 16, 8, 9, 10);
    UNIT_LSU: u = make_op(UNIT_LSU, LSU_ST, -1, 1, 9, 10, 32'h40);
    default: u = make_op(UNIT_MMA, mma_op(0), 16, 8, 9, 10);
  endcase
  u.reuse = 3'b111;
  void'(b.emit(u));
  // Same register numbers, third source off (or R255)
  u = make_op(UNIT_MMA, mma_op(MMA_SLICE_COUNT - 1, 0, 1, 1), dst, 11, 9, r255 ? ZERO_REG : 10);
  if (!r255) u.src_en[2] = 1'b0;
  void'(b.emit(u));
endfunction

task automatic test_mma_x1();
  int units[4] = '{UNIT_FMA, UNIT_SFU, UNIT_LSU, UNIT_MMA};
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    int count;
    prologue(b, w, 8);
    mma_rows(b, 8, 4, w + 21, 7);
    for (int k = 0; k < 4; k++) begin
      x1_case(b, units[(w + k) % 4], 17 + 2 * k, 0);
      x1_case(b, units[(w + k) % 4], 18 + 2 * k, 1);
    end
    b.dump_and_exit(1, 0, 26);
    count = int'(b.pc);
    // One warp at a time, so the MMA follows its warp's previous micro-op into its collector
    launch(w, b.prog);
    wait_finished();
    wait_idle();
    expect_issued(w, count);
  end
  final_checks();
endtask

// Wait for the first offer of a warp's micro-op on the MMA port
task automatic wait_mma_offer(int w, int unsigned pc, output longint at);
  longint start = cycle;
  while (mark_cycle(mma_offer_marks, w, pc) < 0) begin
    wait_limit(start, 2000, $sformatf("warp %0d MMA at pc %0d was never offered", w, pc));
  end
  at = mark_cycle(mma_offer_marks, w, pc);
endtask

// Register rows read for operands over one run of MMA pairs
// The first of a pair reads its three rows. The second reads only its C
// when it issues at or after the first's dispatch cycle, and all three when
// it issues before and so takes another collector. The gated run holds the
// second in the front end until the first is offered, so every pair must
// read four rows. The other run sends the pairs freely, and the expected
// count follows from the issue and dispatch cycles seen.
task automatic pair_reads(cws_program full, int unsigned first_pc, int pairs, bit gated,
                          string phase);
  logic [31:0] reads, issues;
  longint at, first_offer, second_issue;
  int expected = 0;
  int split = 0;
  apb_write(ADDR_COUNTER_CTRL, 1);
  for (int k = 0; k < pairs; k++) begin
    int unsigned pc = first_pc + 2 * k;
    if (gated) begin
      fe.set_program(0, program_head(full, 0, pc + 1));
      wait_mma_offer(0, pc, at);
    end
    fe.set_program(0, program_head(full, 0, pc + 2));
    if (gated) wait_traced(0, pc + 1);
  end
  wait_mma_offer(0, first_pc + 2 * pairs - 1, at);
  wait_quiet();
  apb_read(ADDR_READ_COUNT, reads);
  apb_read(ADDR_ISSUE_COUNT, issues);
  for (int k = 0; k < pairs; k++) begin
    int unsigned pc = first_pc + 2 * k;
    first_offer  = mark_cycle(mma_offer_marks, 0, pc);
    second_issue = mark_cycle(trace_marks, 0, pc + 1);
    if (second_issue >= first_offer) expected += 4;
    else begin
      expected += 6;
      split++;
    end
    $display("INFO mma pairs, %s: first issued in %0d and offered in %0d, second issued in %0d",
             phase, mark_cycle(trace_marks, 0, pc), first_offer, second_issue);
  end
  $display("INFO mma pairs, %s: READ_COUNT %0d ISSUE_COUNT %0d for %0d pairs, %0d of them in two collectors",
           phase, reads, issues, pairs, split);
  if (reads !== 32'(expected) || issues !== 32'(2 * pairs))
    fail($sformatf(
         "mma pairs, %s: READ_COUNT %0d and ISSUE_COUNT %0d for %0d pairs, expected %0d and %0d",
         phase,
         reads,
         issues,
         pairs,
         expected,
         2 * pairs
         ));
  if (gated && split > 0)
    fail($sformatf("mma pairs, %s: %0d second MMAs issued before the first's dispatch", phase, split));
  if (!gated && split == 0)
    fail($sformatf("mma pairs, %s: every second MMA issued after the first's dispatch, test meant some before",
                   phase));
endtask

// MMA pairs with reuse on A and B, first held apart so that every pair
// reads four rows, then sent freely. In the free run the C of the first and
// third pairs sits in the bank of their B (R8), so their first MMA is
// dispatched a cycle late and the second issues before it.
localparam int REUSE_PAIRS = 4;

task automatic test_mma_pair_reuse();
  cws_builder b = new();
  cws_program full;
  int unsigned setup_end, gated, free_run;
  int count;
  status_watch = 1'b1;
  start_clean();
  prologue(b, 0, 8);
  mma_rows(b, 8, 4, 7, 7);
  setup_end = b.pc;
  gated = b.pc;
  for (int k = 0; k < REUSE_PAIRS; k++) begin
    void'(b.mma(mma_op(0, k % 2, 1, k / 2 % 2), 12 + 2 * k, 8, 9, 10, 3'b011));
    void'(b.mma(mma_op(MMA_SLICE_COUNT - 1, k % 2, 1, k / 2 % 2), 13 + 2 * k, 8, 9, 11));
  end
  free_run = b.pc;
  for (int k = 0; k < REUSE_PAIRS; k++) begin
    void'(b.mma(mma_op(0, 1, k % 2, 1), 20 + 2 * k, 9, 8, 12 + 2 * k, 3'b011));
    void'(b.mma(mma_op(MMA_SLICE_COUNT - 1, 1, k % 2, 1), 21 + 2 * k, 9, 8, 13 + 2 * k));
  end
  b.dump_and_exit(1, 0, 28);
  count = int'(b.pc);
  full = b.prog;
  fe.gap[0] = HOLD;
  launch(0, full);
  fe.set_program(0, program_head(full, 0, setup_end));
  fe.gap[0] = 0;
  wait_launch_sent(0);
  wait_traced(0, setup_end - 1);
  wait_quiet();
  pair_reads(full, gated, REUSE_PAIRS, 1, "second held until the first's dispatch");
  pair_reads(full, free_run, REUSE_PAIRS, 0, "pairs sent freely");
  fe.set_program(0, full);
  final_checks();
  expect_issued(0, count);
  status_watch = 1'b0;
endtask

// A warp at its MMA limit. Warp 0 has 63 MMAs without a destination behind
// a port that takes them and returns none, then three more whose sources
// hit one, two and three banks. Registers r, r + 1 and r + 2 are in three
// banks and r and r + 4 in one. Each completion taken in cycle T lets the
// next issue in T + 3 and be offered in T + 6, one cycle later for each
// further source in a bank already read.
task automatic test_mma_outstanding_limit();
  cws_builder b;
  int unsigned held_pc[3];
  int extra[3] = '{0, 1, 2};
  int held_ops;
  longint start, taken, issued, offered;
  status_watch = 1'b1;
  limit_watch = 1'b1;
  mma_port.lat_min = 1;
  mma_port.lat_max = 6;
  mma_port.hold_warp = 0;
  mma_port.hold_cycles = HOLD;
  start_clean();

  b = new();
  prologue(b, 0, 8);
  mma_rows(b, 8, 10, 1, 7);
  for (int i = 0; i < VAR_LIMIT; i++) begin
    uop_t u = make_op(UNIT_MMA, i % 32, -1, 8 + i % 5, 9 + i % 3, 10 + i % 4);
    if (i % 4 == 1) u.dst = ZERO_REG;
    if (i % 4 == 1) u.dst_en = 1'b1;
    if (i % 7 == 3) u.src_en[2] = 1'b0;
    void'(b.emit(u));
  end
  held_pc[0] = b.mma(mma_op(0), -1, 8, 9, 10);
  held_pc[1] = b.mma(mma_op(0, 1), -1, 8, 12, 10);
  held_pc[2] = b.mma(mma_op(0, 0, 1), -1, 9, 13, 17);
  void'(b.exit_op());
  held_ops = int'(b.pc);
  launch(0, b.prog);

  for (int w = 1; w < 3; w++) begin
    b = new();
    prologue(b, w, 8);
    mma_rows(b, 8, 8, w, 7);
    for (int i = 0; i < 10; i++) begin
      void'(b.mma(mma_op(i % MMA_SLICE_COUNT, i % 2), 16 + i % 4, 8 + i % 4, 12 + i % 4, 16 + i % 4));
      void'(b.alu(ALU_ADD, 20 + i % 4, 16 + i % 4, 3));
    end
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog);
  end

  // Warp 0 stops at the limit, the others finish
  start = cycle;
  while (!(var_offered[VAR_MMA][0] >= VAR_LIMIT && model.warp_finished(1) && model.warp_finished(2)))
  begin
    wait_limit(start, 20000, "warp 0 never reached the MMA limit, or the others never finished");
  end
  wait_cycles(300);
  if (var_offered[VAR_MMA][0] != VAR_LIMIT || var_returned[VAR_MMA][0] != 0)
    fail($sformatf("mma: warp 0 offered %0d with %0d results taken, expected %0d and none",
                   var_offered[VAR_MMA][0], var_returned[VAR_MMA][0], VAR_LIMIT));
  if (model.warps[0].issue_count != held_ops - 4 || model.warps[0].pc != held_pc[0])
    fail($sformatf(
         "mma: warp 0 issued %0d of its %0d micro-ops up to pc %0d while held, expected all but the last three MMAs and the EXIT, at pc %0d",
         model.warps[0].issue_count,
         held_ops,
         model.warps[0].pc,
         held_pc[0]
         ));
  wait_idle(~NUM_WARPS'(1));
  wait_quiet();
  expect_stall_phase("warp alone at its MMA limit", STALL_SCOREBOARD);

  // One completion at a time frees the next held MMA
  for (int k = 0; k < 3; k++) begin
    int returned = var_returned[VAR_MMA][0];
    mma_port.inflight[0][0].ready_at = cycle;
    start = cycle;
    while (var_offered[VAR_MMA][0] < VAR_LIMIT + k + 1 && cycle - start < 100) @(negedge clk);
    wait_cycles(20);
    taken   = var_last_return[VAR_MMA][0];
    issued  = mark_cycle(trace_marks, 0, held_pc[k]);
    offered = mark_cycle(mma_offer_marks, 0, held_pc[k]);
    $display("INFO mma limit: completion taken in cycle %0d, held MMA %0d issued in %0d and offered in %0d",
             taken, k, issued, offered);
    if (var_returned[VAR_MMA][0] != returned + 1 || issued != taken + 3
        || offered != taken + 6 + extra[k])
      fail($sformatf(
           "mma: held MMA %0d (pc %0d) issued in %0d and offered in %0d after %0d completions, the last taken in %0d, expected T + 3 and T + %0d",
           k,
           held_pc[k],
           issued,
           offered,
           var_returned[VAR_MMA][0] - returned,
           taken,
           6 + extra[k]
           ));
  end
  release_port(mma_port);
  final_checks();
  limit_watch  = 1'b0;
  status_watch = 1'b0;
endtask

// Work for one variable-latency unit, no destinations, so only the limit and the caps hold it
function automatic cws_program var_unit_work(int w, int unit, int count);
  cws_builder b = new();
  prologue(b, w, 8);
  for (int i = 0; i < count; i++) begin
    case (unit)
      VAR_SFU: void'(b.emit(make_op(UNIT_SFU, SFU_MIX, -1, 2 + i % 6)));
      VAR_LSU: void'(b.store(1, 2 + i % 6, 32 * (i % 8)));
      default: void'(b.mma(mma_op(i % MMA_SLICE_COUNT, i % 2, 1, 0), -1, 2 + i % 6, 3 + i % 5, 4 + i % 4));
    endcase
  end
  b.dump_and_exit(1, 0, 8);
  return b.prog;
endfunction

function automatic void stall_unit(int unit, longint stall_end);
  case (unit)
    VAR_SFU: sfu_port.stall_until = stall_end;
    VAR_LSU: lsu_port.stall_until = stall_end;
    default: mma_port.stall_until = stall_end;
  endcase
endfunction

localparam int CAP_BLOCK = 100;

// Two units refuse their dispatches for a while. Warps 0 and 1 fill the
// first unit's cap, then warps 2 and 3 bring the second unit up to the
// cap of all three together, while warps 4 to 15 run ALU work, which must
// keep issuing through the two collectors left.
task automatic cap_phase(int first, int second, int cycles, int alu_ops);
  longint start, stall_end, window, alu_issued, block_issued;
  longint issued_before[NUM_WARPS];
  int empty_blocks = 0;
  stall_unit(first, HOLD);
  stall_unit(second, HOLD);
  launch(0, var_unit_work(0, first, 30));
  launch(1, var_unit_work(1, first, 30));
  start = cycle;
  while (coll_held[first] < UNIT_COLL_CAP)
    wait_limit(start, 3000, $sformatf("%s micro-ops never reached their cap", VAR_NAME[first]));
  launch(2, var_unit_work(2, second, 30));
  launch(3, var_unit_work(3, second, 30));
  for (int w = 4; w < NUM_WARPS; w++) launch(w, perf_kernel(w, 0, alu_ops));
  while (coll_held_sum < VAR_COLL_CAP)
    wait_limit(start, 3000, "SFU, LSU and MMA micro-ops never reached the cap of all three");

  // The two ports refuse for the given number of cycles from here
  stall_end = cycle + cycles;
  stall_unit(first, stall_end);
  stall_unit(second, stall_end);
  $display("INFO caps, %s then %s: collectors held %0d %0d %0d from cycle %0d", VAR_NAME[first],
           VAR_NAME[second], coll_held[VAR_SFU], coll_held[VAR_LSU], coll_held[VAR_MMA], cycle);

  // ALU issue while the caps are full, in blocks of 100 cycles
  window = cycle;
  for (int w = 4; w < NUM_WARPS; w++) issued_before[w] = trace_count_warp[w];
  alu_issued = 0;
  while (cycle + CAP_BLOCK <= stall_end) begin
    block_issued = 0;
    for (int w = 4; w < NUM_WARPS; w++) block_issued -= trace_count_warp[w];
    wait_cycles(CAP_BLOCK);
    for (int w = 4; w < NUM_WARPS; w++) block_issued += trace_count_warp[w];
    alu_issued += block_issued;
    if (block_issued == 0) empty_blocks++;
  end
  $display("PERF caps_alu_issue_rate_%s_%s %0.3f over %0d cycles (no target)", VAR_NAME[first],
           VAR_NAME[second], real'(alu_issued) / real'(cycle - window), cycle - window);
  if (empty_blocks > 0)
    fail($sformatf("caps: ALU warps issued nothing in %0d blocks of %0d cycles under the caps",
                   empty_blocks, CAP_BLOCK));
  for (int w = 4; w < NUM_WARPS; w++) begin
    if (trace_count_warp[w] == issued_before[w])
      fail($sformatf("caps: ALU warp %0d issued nothing while the caps were full", w));
  end
  if (coll_peak[first] != UNIT_COLL_CAP || coll_sum_peak != VAR_COLL_CAP)
    fail($sformatf("caps: peaks %0d %s micro-ops and %0d in all, test meant %0d and %0d",
                   coll_peak[first], VAR_NAME[first], coll_sum_peak, UNIT_COLL_CAP, VAR_COLL_CAP));
  wait_finished();
  wait_idle();
endtask

task automatic test_caps();
  sfu_port.lat_max = 10;
  lsu_port.lat_max = 10;
  mma_port.lat_max = 10;
  start_clean();
  // Round-robin, so the youngest ALU warps get turns too
  apb_write(ADDR_POLICY, 1);
  cap_phase(VAR_SFU, VAR_LSU, 2000, 300);
  cap_phase(VAR_LSU, VAR_MMA, 600, 120);
  cap_phase(VAR_MMA, VAR_SFU, 600, 120);
  final_checks();
endtask

// SFU, LSU and MMA results held back, then released together, so all
// three ports offer results for a long stretch while ALU and FMA writes
// compete for the banks. The result queue checker bounds every wait.
task automatic test_result_fairness();
  longint start, together;
  int last_accepted;
  sfu_port.lat_min = HOLD;
  sfu_port.lat_max = HOLD;
  lsu_port.lat_min = HOLD;
  lsu_port.lat_max = HOLD;
  mma_port.lat_min = HOLD;
  mma_port.lat_max = HOLD;
  start_clean();
  for (int w = 0; w < 12; w++) begin
    cws_builder b = new();
    // No SFU in the set-up, because SFU results are held
    prologue(b, w, 8);
    for (int i = 0; i < 48; i++) begin
      int dst = (i % 6 == 5) ? 12 + i % 4 : -1;
      case (w % 3)
        0: void'(b.emit(make_op(UNIT_SFU, SFU_MIX, dst, 2 + i % 6)));
        1: begin
          if (dst >= 0) void'(b.load(dst, 1, 32 * (i % 8)));
          else void'(b.store(1, 2 + i % 6, 32 * (i % 8)));
        end
        default: void'(b.mma(mma_op(i % MMA_SLICE_COUNT), dst, 2 + i % 4, 3 + i % 3, 7));
      endcase
    end
    b.dump_and_exit(1, 0, 16);
    launch(w, b.prog);
  end

  // Everything that can be dispatched before a result returns
  start = cycle;
  last_accepted = -1;
  while (sfu_port.accepted + lsu_port.accepted + mma_port.accepted != last_accepted) begin
    last_accepted = sfu_port.accepted + lsu_port.accepted + mma_port.accepted;
    wait_limit(start, 20000, "dispatches never settled");
    wait_cycles(100);
  end
  $display("INFO fairness: %0d SFU, %0d LSU and %0d MMA results held", sfu_port.accepted,
           lsu_port.accepted, mma_port.accepted);
  for (int w = 12; w < NUM_WARPS; w++) launch(w, perf_kernel(w, w % 2, 400));
  together = 0;
  release_port(sfu_port);
  release_port(lsu_port);
  release_port(mma_port);
  start = cycle;
  while (!(sfu_port.idle() && lsu_port.idle() && mma_port.idle()) || cycle - start < 50) begin
    wait_limit(start, 20000, "results never drained");
    if (sfu_result_valid && lsu_result_valid && mma_result_valid) together++;
  end
  for (int u = 0; u < NUM_VAR; u++)
    $display("INFO fairness: %s longest wait %0d cycles, %0d of them with a free entry, at most %0d other results taken before it",
             VAR_NAME[u], rq_worst_wait[u], rq_worst_free_cycles[u], rq_worst_others[u]);
  $display("INFO fairness: all three results offered in %0d cycles", together);
  if (together < 200)
    fail($sformatf("fairness: all three results offered together in only %0d cycles, test meant at least 200",
                   together));
  final_checks();
endtask

initial begin
  wait (tests_started);
  if (test_name == "mma_chain") begin
    test_mma_chain();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "mma_partial_mask") begin
    test_mma_partial_mask();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "mma_no_dst") begin
    test_mma_no_dst();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "mma_x1_disabled_source") begin
    test_mma_x1();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "mma_pair_reuse") begin
    test_mma_pair_reuse();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "mma_outstanding_limit") begin
    test_mma_outstanding_limit();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "var_ports_stalled_caps") begin
    test_caps();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "mma_result_queue_fairness") begin
    test_result_fairness();
    end_test();
  end
end
