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
    mma_rows(b, 16, MMA_SLICE_COUNT, w + 5, 7);
    for (int i = 0; i < 6; i++) begin
      for (int s = 0; s < MMA_SLICE_COUNT; s++) begin
        int c = (i == 0) ? 16 + s : 18 + 2 * (i - 1) + s;
        void'(b.mma(mma_op(s, (i + w) % 4 == 3, (i + w) % 2, (i + w) / 2 % 2), 18 + 2 * i + s,
                    8 + (i + w) % 4, 12 + (i + 2 * w) % 4, c));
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
