// Directed, random and performance tests of tb_top

localparam logic [31:0] DATA_REGION = 32'h0001_0000;
localparam int WARP_STRIDE = 32'h1000;

// Common start of a kernel: R0 lane id, R1 private address, R2..R(count-1) seeded
function automatic void prologue(cws_builder b, int w, int count = 8);
  void'(b.lane(0));
  void'(b.alu(ALU_ADDI, 1, 0, -1, -1, DATA_REGION + w * WARP_STRIDE));
  for (int r = 2; r < count; r++) begin
    if (r % 2 == 0) void'(b.alu(ALU_ADDI, r, 0, -1, -1, 32'h100 * r + w));
    else void'(b.movi(r, 32'h1234_0000 + (r << 8) + w));
  end
endfunction

// Lane condition: R(dst) = (lane >> bit) & 1, using R(tmp)
function automatic void lane_bit(cws_builder b, int dst, int bit_index, int tmp);
  void'(b.movi(tmp, bit_index));
  void'(b.alu(ALU_SHR, dst, 0, tmp));
  void'(b.movi(tmp, 1));
  void'(b.alu(ALU_AND, dst, dst, tmp));
endfunction

task automatic start_clean();
  apb_write(ADDR_COUNTER_CTRL, 1);
  reset_stats();
endtask

// Divergent kernel with loads and SFU work on both paths
task automatic test_div_mem();
  sfu_port.lat_max   = 20;
  lsu_port.lat_max   = 40;
  lsu_port.ready_pct = 70;
  start_clean();
  for (int w = 0; w < 8; w++) begin
    cws_builder b = new();
    cws_region outer, inner;
    prologue(b, w, 12);
    for (int i = 0; i < 8; i++) void'(b.store(1, 2 + i, 32 * i));
    lane_bit(b, 12, w % 5, 13);
    lane_bit(b, 14, (w + 2) % 5, 13);
    outer = b.if_begin(12, 0);
    void'(b.load(15, 1, 32 * 2));
    void'(b.sfu(SFU_MIX, 16, 15));
    void'(b.store(1, 16, 32 * 3));
    inner = b.if_begin(14, 1);
    void'(b.load(17, 1, 32 * 3));
    void'(b.sfu(SFU_POPC, 18, 17));
    b.if_else(inner);
    void'(b.sfu(SFU_REV, 18, 16));
    void'(b.store(1, 18, 32 * 4));
    b.if_end(inner);
    b.if_else(outer);
    void'(b.load(15, 1, 32 * 5));
    void'(b.sfu(SFU_REV, 16, 15));
    void'(b.fma(17, 16, 15, 2));
    void'(b.store(1, 17, 32 * 2));
    void'(b.load(18, 1, 32 * 4));
    b.if_end(outer);
    void'(b.alu(ALU_ADD, 19, 15, 16));
    void'(b.load(20, 1, 32 * 2));
    b.dump_and_exit(1, 0, 21);
    launch(w, b.prog);
  end
  final_checks();
endtask

// Smoke: one warp, a few ALU operations
task automatic test_smoke();
  cws_builder b = new();
  prologue(b, 0, 6);
  void'(b.alu(ALU_ADD, 6, 2, 3));
  void'(b.alu(ALU_XOR, 7, 6, 4));
  void'(b.alu(ALU_SUB, 8, 7, 0));
  void'(b.alu(ALU_SEL, 9, 6, 7, 0));
  b.dump_and_exit(1, 0, 10);
  start_clean();
  launch(0, b.prog);
  final_checks();
endtask

// Three-source FMA with every operand in one bank
task automatic test_fma_one_bank();
  start_clean();
  for (int w = 0; w < 6; w++) begin
    cws_builder b = new();
    prologue(b, w, 4);
    void'(b.alu(ALU_ADDI, 4, 0, -1, -1, 3 + w));
    void'(b.alu(ALU_SHL, 8, 0, 0));
    void'(b.movi(12, 32'h55 + w));
    for (int i = 0; i < 12; i++) begin
      void'(b.fma(16, 4, 8, 12));
      void'(b.fma(20, 16, 4, 8));
      void'(b.fma(12, 20, 16, 4, FMA_MSB));
      void'(b.fma(8, 12, 12, 12));
      void'(b.fma(4, 8, 16, 20));
    end
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog);
  end
  final_checks();
endtask

// Write after read with the reading collector held back
task automatic test_war_stalled();
  sfu_port.ready_pct = 15;
  lsu_port.ready_pct = 15;
  sfu_port.lat_min   = 1;
  sfu_port.lat_max   = 12;
  lsu_port.lat_min   = 2;
  lsu_port.lat_max   = 20;
  start_clean();
  for (int w = 0; w < 8; w++) begin
    cws_builder b = new();
    prologue(b, w, 14);
    for (int i = 0; i < 6; i++) begin
      void'(b.sfu(SFU_MIX, 6, 5));
      void'(b.movi(5, 32'hAAAA_0000 + i));
      void'(b.store(1, 5, 32'h200 + i * 32));
      void'(b.movi(5, 32'hBBBB_0000 + i));
      void'(b.fma(13, 4, 8, 12));
      void'(b.movi(8, 32'h7 + i));
      void'(b.alu(ALU_SEL, 9, 4, 8, 12));
      void'(b.movi(12, i));
      void'(b.alu(ALU_ADD, 5, 5, 6));
      void'(b.load(10, 1, 32'h200 + i * 32));
      void'(b.movi(1, DATA_REGION + w * WARP_STRIDE + i));
      void'(b.alu(ALU_ADDI, 1, 0, -1, -1, DATA_REGION + w * WARP_STRIDE));
    end
    b.dump_and_exit(1, 0, 16);
    launch(w, b.prog);
  end
  final_checks();
endtask

// Nested forward divergence, two entries per level, with uniform branches
// Region node k (the root is 1, the children of k are 2k and 2k + 1) uses
// convergence barrier k - 1, so sibling regions never share a barrier.
function automatic void nest_level(cws_builder b, int level, int levels, int node = 1);
  cws_region   r;
  int unsigned skip_at;
  if (level == levels) begin
    void'(b.alu(ALU_ADD, 20, 20, 0));
    // Uniform taken, uniform not taken and unconditional branches
    skip_at = b.bra(30, 0);
    void'(b.movi(21, 32'hDEAD));
    b.patch(skip_at, b.pc);
    void'(b.bra(ZERO_REG, b.pc + 2));
    void'(b.alu(ALU_ADDI, 21, 21, -1, -1, level));
    skip_at = b.bra(-1, 0);
    void'(b.movi(21, 32'hBEEF));
    b.patch(skip_at, b.pc);
    void'(b.alu(ALU_XOR, 22, 20, 21));
    return;
  end
  r = b.if_begin(10 + level, node - 1);
  void'(b.alu(ALU_ADDI, 20, 20, -1, -1, 32'h10 << level));
  nest_level(b, level + 1, levels, 2 * node);
  b.if_else(r);
  void'(b.alu(ALU_ADDI, 20, 20, -1, -1, 32'h1000 << level));
  nest_level(b, level + 1, levels, 2 * node + 1);
  b.if_end(r);
  void'(b.alu(ALU_ADDI, 23, 20, -1, -1, level));
endfunction

task automatic test_nested_div();
  lanes_t masks[4] = '{32'hFFFF_FFFF, 32'h0000_FFFF, 32'hA5A5_5A5A, 32'h8000_0001};
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    prologue(b, w, 10);
    for (int k = 0; k < 4; k++) lane_bit(b, 10 + k, k, 14);
    void'(b.movi(30, 1));
    void'(b.movi(20, 0));
    void'(b.movi(21, 0));
    void'(b.movi(22, 0));
    void'(b.movi(23, 0));
    // The barrier build wraps the regions in barrier 15, so all 16 are used
    if (BUILD == DIV_BARRIER) void'(b.bssy(NUM_CBARRIERS - 1));
    nest_level(b, 0, 4);
    if (BUILD == DIV_BARRIER) void'(b.bsync(NUM_CBARRIERS - 1));
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog, masks[w]);
  end
  final_checks();
  // The last mask has two threads, which stop diverging below the first level
  if (BUILD == DIV_BARRIER) begin
    for (int w = 0; w < 4; w++) begin
      $display("INFO warp %0d used barriers %04h, at most %0d valid at once", w,
               model.warps[w].bar_used, model.warps[w].max_valid);
      if (w < 3 && model.warps[w].bar_used != '1)
        fail($sformatf(
             "nested: warp %0d used barriers %04h, test meant all %0d",
             w,
             model.warps[w].bar_used,
             NUM_CBARRIERS
             ));
    end
  end else if (model.warps[0].max_depth != STACK_DEPTH)
    fail($sformatf(
         "nested: stack reached %0d entries, test meant %0d", model.warps[0].max_depth, STACK_DEPTH
         ));
endtask

// Part of a warp exits inside a divergent region, the rest reconverges
task automatic test_partial_exit();
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    cws_region outer, inner;
    prologue(b, w, 10);
    lane_bit(b, 10, w, 14);
    lane_bit(b, 11, (w + 1) % 5, 14);
    outer = b.if_begin(10, 0);
    // Not taken: nested region whose taken lanes exit
    void'(b.alu(ALU_ADDI, 12, 0, -1, -1, 32'h300));
    inner = b.if_begin(11, 1);
    void'(b.alu(ALU_ADDI, 13, 12, -1, -1, 5));
    b.if_else(inner);
    void'(b.store(1, 12, 32'h400));
    void'(b.exit_op());
    b.if_end(inner, 1);
    void'(b.alu(ALU_ADD, 13, 13, 12));
    // Taken lanes exit at once when w is odd
    b.if_else(outer);
    void'(b.alu(ALU_ADDI, 12, 0, -1, -1, 32'h700));
    if (w % 2 == 1) void'(b.exit_op());
    b.if_end(outer);
    void'(b.alu(ALU_ADD, 14, 12, 0));
    b.dump_and_exit(1, 0, 16);
    launch(w, b.prog);
  end
  final_checks();
endtask

// Barrier build: three groups of one warp reach three different BARs one after another
function automatic cws_program bar_diverged_groups(int w);
  cws_builder b = new();
  cws_region outer, inner;
  prologue(b, w, 10);
  lane_bit(b, 10, 1, 14);
  lane_bit(b, 17, 3, 14);
  void'(b.alu(ALU_ADDI, 3, 0, -1, -1, DATA_REGION + ((w + 1) % 4) * WARP_STRIDE));
  outer = b.if_begin(10, 0);
  void'(b.alu(ALU_ADDI, 11, 0, -1, -1, 32'h900));
  inner = b.if_begin(17, 1);
  void'(b.alu(ALU_ADDI, 12, 0, -1, -1, 32'h6000 + w));
  void'(b.store(1, 12, 32'h300));
  void'(b.bar());
  void'(b.load(13, 3, 32'h300));
  b.if_else(inner);
  void'(b.alu(ALU_ADDI, 12, 0, -1, -1, 32'h7000 + w));
  void'(b.sfu(SFU_MIX, 12, 12));
  void'(b.store(1, 12, 32'h300));
  void'(b.bar());
  void'(b.load(13, 3, 32'h300));
  void'(b.alu(ALU_ADD, 15, 13, 12));
  b.if_end(inner);
  b.if_else(outer);
  void'(b.alu(ALU_ADDI, 12, 0, -1, -1, 32'h5000 + w));
  void'(b.store(1, 12, 32'h300));
  void'(b.bar());
  void'(b.load(13, 3, 32'h300));
  void'(b.sfu(SFU_POPC, 15, 13));
  b.if_end(outer);
  void'(b.alu(ALU_ADD, 16, 13, 11));
  void'(b.bar());
  b.dump_and_exit(1, 0, 18);
  return b.prog;
endfunction

// CTA barrier reached on one path of diverged warps, data exchanged across it
// In the barrier build every group must reach a BAR before the warp arrives,
// so there each path of the divergent regions has its own BAR.
task automatic test_bar_diverged();
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    int unsigned ssy_at, bra_at;
    if (BUILD == DIV_BARRIER) begin
      launch(w, bar_diverged_groups(w), w == 3 ? 32'h7FFF_FFFE : '1, 0, 4);
      continue;
    end
    prologue(b, w, 10);
    lane_bit(b, 10, 1, 14);
    void'(b.alu(ALU_ADDI, 3, 0, -1, -1, DATA_REGION + ((w + 1) % 4) * WARP_STRIDE));
    ssy_at = b.ssy(0);
    bra_at = b.bra(10, 0);
    void'(b.alu(ALU_ADDI, 11, 0, -1, -1, 32'h900));
    void'(b.sync());
    b.patch(bra_at, b.pc);
    void'(b.alu(ALU_ADDI, 12, 0, -1, -1, 32'h5000 + w));
    void'(b.store(1, 12, 32'h300));
    void'(b.bar());
    void'(b.load(13, 3, 32'h300));
    void'(b.sfu(SFU_POPC, 15, 13));
    void'(b.sync());
    b.patch(ssy_at, b.pc);
    void'(b.alu(ALU_ADD, 16, 13, 11));
    void'(b.bar());
    b.dump_and_exit(1, 0, 18);
    launch(w, b.prog, '1, 0, 4);
  end
  final_checks();
  if (BUILD == DIV_BARRIER) begin
    for (int w = 0; w < 4; w++) begin
      int groups[$] = model.warps[w].arrival_groups;
      $display("INFO warp %0d: groups at each arrival %p", w, groups);
      if (groups.size() != 2 || groups[0] != 3)
        fail($sformatf("cta: warp %0d arrived with groups %p, test meant 3 then 1", w, groups));
    end
  end
endtask

// Throughput kernels: independent two-source ALU or three-source FMA work
function automatic cws_program perf_kernel(int w, bit fma, int count);
  cws_builder b = new();
  cws_rng r = new(w + 77);
  int ops[5] = '{ALU_ADD, ALU_SUB, ALU_XOR, ALU_AND, ALU_OR};
  prologue(b, w, 8);
  for (int i = 0; i < count; i++) begin
    int dst = 8 + (i % 24);
    if (fma) void'(b.fma(dst, i % 8, (i + 3) % 8, (i + 5) % 8));
    else void'(b.alu(ops[r.range(0, 4)], dst, i % 8, (i + 3) % 8));
  end
  b.dump_and_exit(1, 8, 32);
  return b.prog;
endfunction

task automatic perf_report(string name, real value, string relation, real target);
  bit ok = (relation == ">=") ? (value >= target) : (value <= target);
  $display("PERF %s %0.3f target%s%0.2f %s", name, value, relation, target, ok ? "PASS" : "FAIL");
  if (!ok) fail($sformatf("performance: %s %0.3f misses its target", name, value));
endtask

task automatic test_perf_rate(bit fma);
  longint start, issued;
  start_clean();
  for (int w = 0; w < NUM_WARPS; w++) launch(w, perf_kernel(w, fma, 1500));
  wait_cycles(50);
  issued = trace_count;
  start  = cycle;
  wait_cycles(20000);
  issued = trace_count - issued;
  perf_report(fma ? "fma_issue_rate" : "alu_issue_rate", real'(issued) / 20000.0, ">=",
              fma ? 0.80 : 0.92);
  final_checks();
endtask

// Issue-to-dispatch latency of isolated micro-ops
task automatic test_perf_latency();
  cws_builder b = new();
  fe.gap_pct = 100;
  fe.gap_min = 10;
  fe.gap_max = 12;
  start_clean();
  prologue(b, 0, 8);
  for (int i = 0; i < 1900; i++) begin
    case (i % 4)
      0: void'(b.alu(ALU_ADD, 8 + i % 16, i % 8, (i + 1) % 8));
      1: void'(b.fma(8 + i % 16, i % 8, (i + 2) % 8, (i + 5) % 8));
      2: void'(b.sfu(SFU_MIX, 8 + i % 16, i % 8));
      default: void'(b.store(1, i % 8, 32'h800));
    endcase
  end
  b.dump_and_exit(1, 8, 24);
  launch(0, b.prog);
  wait_cycles(200);
  // The register dump at the end reads two registers of one bank, so it is left out
  latency_pc_limit = 8 + 1900;
  latency_sum = 0;
  latency_count = 0;
  latency_max = 0;
  latency_min = 1000;
  wait_cycles(20000);
  $display("PERF issue_to_dispatch_mean %0.3f over %0d dispatches",
           real'(latency_sum) / real'(latency_count > 0 ? latency_count : 1), latency_count);
  if (latency_count < 1000) fail("performance: too few dispatches measured");
  perf_report("issue_to_dispatch", real'(latency_max), "<=", 3.0);
  if (latency_max > 3) $display("INFO slowest dispatch: %s", latency_worst);
  if (latency_min != 3)
    fail($sformatf("performance: fastest dispatch took %0d cycles", latency_min));
  final_checks();
endtask


// Greedy-then-oldest keeps the issuing warp while it can issue
task automatic test_gto_back_to_back();
  start_clean();
  launch(0, perf_kernel(0, 0, 200));
  final_checks();
  $display("INFO back-to-back issue pairs with one warp: %0d of %0d", back_to_back, trace_count);
  if (back_to_back == 0) fail("gto: one warp alone never issued on consecutive cycles");
  // The eldest warp keeps priority, so the warps finish in launch order
  reset_stats();
  for (int w = 1; w < 5; w++) launch(w, perf_kernel(w, 0, 200));
  event_log.delete();
  final_checks();
  $display("INFO back-to-back issue pairs with four warps: %0d of %0d", back_to_back, trace_count);
  if (back_to_back == 0) fail("gto: no warp issued on consecutive cycles");
  begin
    int order[$];
    foreach (event_log[i]) if (event_log[i].kind == EVT_EXIT) order.push_back(event_log[i].warp);
    if (order.size() != 4 || order[0] != 1 || order[1] != 2 || order[2] != 3 || order[3] != 4)
      fail($sformatf("gto: warps finished in order %p, launch order was 1 2 3 4", order));
  end
endtask

// Round-robin bound, measured as issue cycles between two issues of one warp
task automatic measure_rr_gap(int cycles);
  longint worst = 0;
  int worst_warp = 0;
  for (int w = 0; w < NUM_WARPS; w++) begin
    last_issue_index[w] = -1;
    max_issue_gap[w] = 0;
  end
  gap_window = 1;
  wait_cycles(cycles);
  gap_window = 0;
  for (int w = 0; w < NUM_WARPS; w++)
    if (max_issue_gap[w] > worst) begin
      worst = max_issue_gap[w];
      worst_warp = w;
    end
  $display("PERF rr_longest_gap %0d target<=%0d %s (warp %0d)", worst, NUM_WARPS,
           worst <= NUM_WARPS ? "PASS" : "FAIL", worst_warp);
  if (worst > NUM_WARPS)
    fail($sformatf("round-robin: warp %0d waited %0d issue cycles", worst_warp, worst));
endtask

task automatic test_rr_bound();
  start_clean();
  apb_write(ADDR_POLICY, 1);
  apb_expect(ADDR_POLICY, 1, 32'h1);
  for (int w = 0; w < NUM_WARPS; w++) launch(w, perf_kernel(w, 0, 300));
  wait_cycles(30);
  measure_rr_gap(2500);
  final_checks();
endtask

// Policy written while warps issue
task automatic test_policy_switch();
  start_clean();
  for (int w = 0; w < NUM_WARPS; w++) launch(w, perf_kernel(w, 0, 400));
  wait_cycles(600);
  if (back_to_back == 0) fail("policy: no back-to-back issue under greedy-then-oldest");
  apb_write(ADDR_POLICY, 1);
  apb_expect(ADDR_POLICY, 1, 32'h1);
  wait_cycles(20);
  measure_rr_gap(1500);
  apb_write(ADDR_POLICY, 0);
  apb_expect(ADDR_POLICY, 0, 32'h1);
  final_checks();
endtask

// Launch refusals and LAUNCH_ERR
function automatic cws_program bar_then_work(int w, int work);
  cws_builder b = new();
  prologue(b, w, 8);
  void'(b.bar());
  for (int i = 0; i < work; i++) void'(b.alu(ALU_ADD, 8 + i % 8, i % 8, (i + 1) % 8));
  b.dump_and_exit(1, 0, 16);
  return b.prog;
endfunction

task automatic test_launch_refusal();
  cws_program p0 = bar_then_work(0, 400);
  logic [31:0] data;
  start_clean();
  launch(0, p0, '1, 0, 2);
  wait_cycles(60);
  // Busy
  launch(0, p0, '1, 0, 2);
  clear_launch_err();
  // Allocation: past the register file, and over 32 steps
  launch(3, p0, '1, 3, 1, 60, 8);
  clear_launch_err();
  launch(3, p0, '1, 3, 1, 0, 33);
  // A second refusal keeps the first cause
  launch(4, p0, '1, 4, 0);
  clear_launch_err();
  // CTA count
  launch(4, p0, '1, 4, 0);
  clear_launch_err();
  launch(4, p0, '1, 4, NUM_WARPS + 1);
  clear_launch_err();
  // Descriptor registers keep their values
  apb_expect(ADDR_LAUNCH_PC, 0);
  apb_expect(ADDR_LAUNCH_MASK, 32'hFFFF_FFFF);
  apb_expect(ADDR_LAUNCH_CFG, ((NUM_WARPS + 1) << 16) | (4 << 8) | 4, 32'h001F_0F0F);
  apb_expect(ADDR_LAUNCH_ALLOC, (4 << 16) | 16, 32'h007F_007F);
  // CTA full: the second warp completes the CTA, a third is refused
  launch(1, bar_then_work(1, 400), '1, 0, 2);
  launch(2, bar_then_work(2, 10), '1, 0, 2);
  clear_launch_err();
  // A count of zero registers is accepted
  launch(5, p0, '1, 5, 1, 40, 0);
  final_checks();
  apb_read(ADDR_FAULT_COUNT, data);
  if (data != 1) fail($sformatf("launch: FAULT_COUNT %0d after the zero-size warp", data));
endtask

// Fault at issue with a full buffer, then relaunch of the slot
task automatic test_fault_relaunch();
  cws_builder b = new();
  cws_builder c = new(32'h500);
  uop_t bad;
  logic [31:0] data;
  int unsigned fault_pc;
  sfu_port.lat_min = 60;
  sfu_port.lat_max = 60;
  start_clean();
  prologue(b, 0, 8);
  void'(b.sfu(SFU_MIX, 9, 2));
  void'(b.alu(ALU_ADD, 10, 9, 3));
  bad = make_op(UNIT_ALU, ALU_ADD, 11, 2, 3);
  bad.unit = 3'd6;
  fault_pc = b.emit(bad);
  for (int i = 0; i < 20; i++) void'(b.alu(ALU_ADD, 12, 2, 3));
  b.dump_and_exit(1, 0, 13);
  launch(0, b.prog);
  wait_finished();
  wait_idle();
  apb_expect(ADDR_FAULT_STATUS, (FAULT_BAD_UNIT << 8) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, fault_pc);
  apb_expect(ADDR_FAULT_COUNT, 1);
  // Same slot again, the program now lives at other pcs
  prologue(c, 0, 8);
  for (int i = 0; i < 30; i++) void'(c.alu(ALU_XOR, 8 + i % 8, i % 8, (i + 2) % 8));
  c.dump_and_exit(1, 0, 16);
  launch(0, c.prog, '1, 0, 1, 0, 4, 32'h500);
  final_checks();
  apb_write(ADDR_FAULT_STATUS, 1);
  apb_expect(ADDR_FAULT_STATUS, 0);
  apb_expect(ADDR_FAULT_PC, 0);
  apb_expect(ADDR_FAULT_COUNT, 0);
endtask

// Many events at once: a CTA of 15 released by a fault, next to a branching warp
task automatic test_events16();
  longint first_resume = -1, last_resume = -1;
  int resumes = 0;
  sfu_port.lat_min = 400;
  sfu_port.lat_max = 400;
  start_clean();
  for (int w = 0; w < 14; w++) launch(w, bar_then_work(w, 20), '1, 0, 15);
  begin
    cws_builder b = new();
    uop_t bad = make_op(UNIT_CTRL, 9, -1);
    prologue(b, 14, 8);
    void'(b.sfu(SFU_MIX, 9, 2));
    void'(b.alu(ALU_ADD, 10, 9, 3));
    void'(b.emit(bad));
    void'(b.exit_op());
    launch(14, b.prog, '1, 0, 15);
  end
  begin
    cws_builder  b = new();
    int unsigned top;
    prologue(b, 15, 8);
    void'(b.movi(8, 0));
    void'(b.movi(9, 600));
    top = b.pc;
    void'(b.alu(ALU_ADDI, 8, 8, -1, -1, 1));
    void'(b.alu(ALU_SLT, 10, 8, 9));
    void'(b.bra(10, top));
    b.dump_and_exit(1, 0, 12);
    launch(15, b.prog, '1, 15, 1);
  end
  event_log.delete();
  event_cycle_log.delete();
  final_checks();
  foreach (event_log[i]) begin
    if (event_log[i].kind == EVT_RESUME && event_log[i].warp < 14) begin
      if (first_resume < 0) first_resume = event_cycle_log[i];
      last_resume = event_cycle_log[i];
      resumes++;
    end
  end
  $display("INFO %0d barrier releases sent over cycles %0d..%0d", resumes, first_resume,
           last_resume);
  if (resumes != 14) fail($sformatf("events: %0d barrier releases, expected 14", resumes));
endtask

// A CTA whose last warps are launched after the first reach BAR
task automatic test_cta_partial_launch();
  logic [31:0] data;
  start_clean();
  launch(4, bar_then_work(4, 30), '1, 3, 4);
  launch(5, bar_then_work(5, 30), '1, 3, 4);
  wait_cycles(300);
  apb_read(ADDR_WARP_STATUS, data);
  if (data[9:8] != WARP_WAITING || data[11:10] != WARP_WAITING)
    fail($sformatf("cta: WARP_STATUS %08h, warps 4 and 5 should wait", data));
  launch(6, bar_then_work(6, 30), '1, 3, 4);
  wait_cycles(200);
  apb_read(ADDR_WARP_STATUS, data);
  if (data[13:12] != WARP_WAITING)
    fail($sformatf("cta: WARP_STATUS %08h, warp 6 should wait", data));
  launch(7, bar_then_work(7, 30), '1, 3, 4);
  final_checks();
endtask

// Dependent read right after writeback while other warps keep the bank busy
task automatic test_dep_after_wb();
  start_clean();
  for (int w = 1; w < 8; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    // Registers (4 - w) mod 4 + 4k share the bank of warp 0 registers 4k
    for (int i = 0; i < 300; i++) begin
      void'(b.alu(ALU_ADD, 8 + ((4 - w % 4) % 4) + 4 * (i % 4), (4 - w % 4) % 4 + 4 * (i % 2), 1));
    end
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog);
  end
  begin
    cws_builder b = new();
    prologue(b, 0, 8);
    for (int i = 0; i < 60; i++) begin
      void'(b.alu(ALU_ADDI, 8, 4, -1, -1, i));
      void'(b.alu(ALU_ADD, 12, 8, 4));
      void'(b.fma(16, 12, 8, 4));
      void'(b.alu(ALU_SUB, 4, 16, 12));
    end
    b.dump_and_exit(1, 0, 20);
    launch(0, b.prog);
  end
  final_checks();
endtask

// Store held by a bank conflict, younger load of the same address
task automatic test_store_load_conflict();
  lsu_port.lat_min = 1;
  lsu_port.lat_max = 8;
  start_clean();
  for (int w = 1; w < 6; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 200; i++) begin
      void'(b.alu(ALU_ADD, 8 + ((4 - w % 4) % 4) + 4 * (i % 4), (4 - w % 4) % 4, 4));
    end
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog);
  end
  begin
    cws_builder b = new();
    prologue(b, 0, 8);
    for (int i = 0; i < 40; i++) begin
      void'(b.alu(ALU_ADDI, 8, 4, -1, -1, 32'h100 * i));
      void'(b.store(1, 8, 32'h40 + 4 * (i % 3)));
      void'(b.load(9, 1, 32'h40 + 4 * (i % 3)));
      void'(b.alu(ALU_ADD, 10, 9, 10));
    end
    b.dump_and_exit(1, 0, 12);
    launch(0, b.prog);
  end
  final_checks();
endtask

// Cross-warp memory order through the CTA barrier
task automatic run_mem_order(int lsu_ready_pct);
  lsu_port.hold_warp = 0;
  lsu_port.hold_cycles = 300;
  lsu_port.ready_pct = lsu_ready_pct;
  lsu_port.lat_min = 1;
  lsu_port.lat_max = 10;
  start_clean();
  for (int w = 0; w < 2; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    // Shared words at DATA_REGION + 0x800 + lane
    void'(b.alu(ALU_ADDI, 3, 0, -1, -1, DATA_REGION + 32'h800));
    for (int round = 0; round < 3; round++) begin
      if (w == 0) begin
        void'(b.alu(ALU_ADDI, 8, 0, -1, -1, 32'h7700 + 32'h100 * round));
        void'(b.store(3, 8, 32 * round));
        void'(b.bar());
      end else begin
        void'(b.bar());
        void'(b.load(9, 3, 32 * round));
        void'(b.alu(ALU_ADD, 10, 9, 0));
        void'(b.store(1, 10, 32 * round));
      end
    end
    b.dump_and_exit(1, 0, 12);
    launch(w, b.prog, '1, 0, 2);
  end
  final_checks();
endtask

// Reuse-flagged operand kept while the register is rewritten
task automatic test_reuse_war();
  lsu_port.ready_pct = 10;
  lsu_port.lat_min   = 5;
  lsu_port.lat_max   = 40;
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder  b = new();
    int unsigned at;
    prologue(b, w, 8);
    for (int i = 0; i < 20; i++) begin
      at = b.load(9, 1, 32'h40);
      b.set_reuse(at, 3'b001);
      void'(b.movi(1, DATA_REGION + w * WARP_STRIDE + 4 * i));
      at = b.alu(ALU_ADD, 10, 1, 2);
      b.set_reuse(at, 3'b011);
      at = b.alu(ALU_SUB, 11, 1, 2);
      b.set_reuse(at, 3'b011);
      void'(b.alu(ALU_ADDI, 2, 2, -1, -1, 1));
      at = b.alu(ALU_ADD, 12, 1, 2);
      b.set_reuse(at, 3'b010);
      void'(b.store(1, 12, 32'h80));
      void'(b.alu(ALU_ADDI, 1, 0, -1, -1, DATA_REGION + w * WARP_STRIDE));
    end
    b.dump_and_exit(1, 0, 13);
    launch(w, b.prog);
  end
  final_checks();
endtask

// Relaunch of a slot whose last micro-op kept a reused operand
task automatic test_reuse_relaunch();
  for (int round = 0; round < 3; round++) begin
    cws_builder  b = new(32'h100 * round);
    int unsigned at;
    start_clean();
    prologue(b, 0, 8);
    void'(b.movi(4, 32'hC0DE_0000 + round));
    at = b.alu(ALU_ADD, 5, 4, 2);
    b.set_reuse(at, 3'b011);
    at = b.alu(ALU_ADD, 6, 4, 2);
    b.set_reuse(at, 3'b011);
    b.dump_and_exit(1, 0, 8);
    launch(0, b.prog, '1, 0, 1, round, 4, 32'h100 * round);
    final_checks();
  end
endtask

// R255 everywhere: no destination and zero sources, for long enough to leak credits
task automatic test_r255();
  start_clean();
  for (int w = 0; w < 3; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 700; i++) begin
      case (i % 5)
        0: void'(b.alu(ALU_ADD, ZERO_REG, ZERO_REG, ZERO_REG, ZERO_REG));
        1: void'(b.fma(ZERO_REG, ZERO_REG, ZERO_REG, ZERO_REG));
        2: void'(b.sfu(SFU_MIX, ZERO_REG, ZERO_REG));
        3: void'(b.alu(ALU_OR, 8 + i % 8, ZERO_REG, 2 + i % 6));
        default: void'(b.store(ZERO_REG, ZERO_REG, 32'h0020_0000 + 64 * w + i % 32));
      endcase
    end
    for (int i = 0; i < 40; i++) void'(b.alu(ALU_ADD, 16 + i % 8, i % 8, 8 + i % 8));
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog);
  end
  // Size 0 allocation runs R255-only code
  begin
    cws_builder b = new();
    for (int i = 0; i < 50; i++) void'(b.alu(ALU_ADD, ZERO_REG, ZERO_REG, ZERO_REG));
    void'(b.exit_op());
    launch(3, b.prog, '1, 3, 1, 20, 0);
  end
  final_checks();
endtask

// ALU results streamed into one bank while a load waits to be written
task automatic test_load_bound();
  longint worst = 0;
  lsu_port.lat_min = 20;
  lsu_port.lat_max = 20;
  start_clean();
  for (int w = 1; w < NUM_WARPS; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    // Every destination in bank 0: register number + warp = 0 mod 4
    for (int i = 0; i < 600; i++) begin
      void'(b.alu(ALU_ADD, 8 + ((4 - w % 4) % 4) + 4 * (i % 4), i % 8, (i + 1) % 8));
    end
    b.dump_and_exit(1, 8, 24);
    launch(w, b.prog);
  end
  begin
    cws_builder b = new();
    prologue(b, 0, 8);
    void'(b.movi(9, 0));
    for (int i = 0; i < 10; i++) begin
      void'(b.load(8, 1, 32'h10 * i));
      void'(b.alu(ALU_ADD, 9, 9, 8));
    end
    b.dump_and_exit(1, 0, 10);
    wait_cycles(200);
    launch(0, b.prog, '1, 0, 1, 0, 4);
  end
  fork
    begin
      longint taken_at = -1;
      int seen = 0;
      while (seen < 10) begin
        @(posedge clk);
        if (lsu_result_valid && lsu_result_ready === 1'b1 && lsu_result.warp == 0) taken_at = cycle;
        if (trace_valid === 1'b1 && trace.warp == 0 && taken_at >= 0) begin
          if (cycle - taken_at > worst) worst = cycle - taken_at;
          taken_at = -1;
          seen++;
        end
      end
    end
  join_none
  final_checks();
  $display("PERF load_writeback_wait %0d target<=64 %s", worst, worst <= 64 ? "PASS" : "FAIL");
  if (worst > 64) fail($sformatf("load result waited %0d cycles behind the ALU stream", worst));
endtask

// Long LSU backpressure with the other ports busy
task automatic test_lsu_backpressure();
  lsu_port.lat_min = 1;
  lsu_port.lat_max = 30;
  start_clean();
  lsu_port.stall_until = cycle + 3000;
  for (int w = 0; w < 8; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 40; i++) begin
      void'(b.store(1, 2 + i % 6, 32'h20 * (i % 4)));
      void'(b.alu(ALU_ADD, 8 + i % 8, i % 8, 2));
      void'(b.load(16 + i % 4, 1, 32'h20 * ((i + 1) % 4)));
      void'(b.fma(20 + i % 4, 16 + i % 4, 2, 3));
    end
    b.dump_and_exit(1, 0, 24);
    launch(w, b.prog);
  end
  final_checks();
  if (cycle < lsu_port.stall_until) fail("lsu: test ended before the backpressure did");
endtask

// Stack overflow by SSY and by a divergent branch
task automatic test_div_overflow();
  int unsigned fault_pc[2];
  logic [31:0] data;
  start_clean();
  for (int w = 0; w < 2; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    lane_bit(b, 8, 2, 9);
    for (int k = 0; k < STACK_DEPTH; k++) void'(b.ssy(b.pc + 40));
    void'(b.bra(ZERO_REG, 0));
    void'(b.bra(-1, b.pc + 1));
    if (w == 0) fault_pc[w] = b.ssy(b.pc + 5);
    else fault_pc[w] = b.bra(8, b.pc + 3);
    b.dump_and_exit(1, 0, 10);
    launch(w, b.prog);
    wait_finished();
    wait_idle();
    apb_expect(ADDR_FAULT_STATUS, (FAULT_STACK_OVER << 8) | 1, 32'h0000_0FF1);
    apb_expect(ADDR_FAULT_PC, fault_pc[0]);
    apb_expect(ADDR_FAULT_COUNT, w + 1);
  end
  // Full depth without a further push is fine, then unwinds by SYNC
  begin
    cws_builder  b = new();
    int unsigned first;
    prologue(b, 2, 8);
    first = b.pc;
    for (int k = 0; k < STACK_DEPTH; k++) void'(b.ssy(first + STACK_DEPTH + 1 + (STACK_DEPTH - k)));
    void'(b.bra(-1, b.pc + 1));
    for (int k = 0; k < STACK_DEPTH; k++) void'(b.sync());
    b.dump_and_exit(1, 0, 8);
    launch(2, b.prog);
  end
  final_checks();
  apb_expect(ADDR_FAULT_COUNT, 2);
  apb_write(ADDR_FAULT_STATUS, 1);
  apb_expect(ADDR_FAULT_STATUS, 0);
  apb_expect(ADDR_FAULT_COUNT, 0);
endtask

// Loop whose threads leave after 1..32 iterations
task automatic test_loop_exit();
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    cws_region  loop;
    prologue(b, w, 8);
    void'(b.movi(5, 0));
    void'(b.alu(ALU_ADDI, 8, 0, -1, -1, 1 + w % 2));
    loop = b.loop_begin(0);
    void'(b.alu(ALU_ADDI, 5, 5, -1, -1, 1));
    void'(b.sfu(SFU_MIX, 6, 6));
    void'(b.load(9, 1, 32'h20));
    void'(b.alu(ALU_ADD, 9, 9, 6));
    void'(b.store(1, 9, 32'h20));
    void'(b.alu(ALU_SLT, 7, 5, 8));
    b.loop_end(loop, 7);
    b.dump_and_exit(1, 0, 10);
    launch(w, b.prog);
  end
  final_checks();
  apb_expect(ADDR_FAULT_COUNT, 0);
endtask

// Fault with work in the collectors, write buffers and LSU, then relaunch
task automatic test_fault_inflight();
  cws_builder b = new();
  cws_builder c = new(32'h300);
  logic [31:0] data;
  lsu_port.lat_min = 150;
  lsu_port.lat_max = 200;
  start_clean();
  prologue(b, 0, 8);
  for (int i = 0; i < 6; i++) begin
    void'(b.load(8 + i, 1, 32'h40 * i));
    void'(b.store(1, 2 + i, 32'h400 + 32'h40 * i));
    void'(b.fma(16 + i, 2, 3, 4));
    void'(b.alu(ALU_ADD, 24 + i, 5, 6));
    void'(b.sfu(SFU_REV, 14, 7));
  end
  void'(b.alu(ALU_ADD, 31, 40, 2));
  b.dump_and_exit(1, 0, 8);
  launch(0, b.prog);
  while (model.warps[0].expected.size() > 0 || model.warps[0].state != MW_DONE) @(negedge clk);
  apb_read(ADDR_WARP_STATUS, data);
  if (!lsu_port.idle() && data[1:0] != WARP_DRAINING)
    fail($sformatf("fault: WARP_STATUS %08h while loads are out, warp 0 should be draining", data));
  apb_expect(ADDR_FAULT_STATUS, (FAULT_REG_RANGE << 8) | 1, 32'h0000_0FF1);
  wait_finished();
  wait_idle();
  prologue(c, 0, 8);
  for (int i = 0; i < 8; i++) void'(c.alu(ALU_ADD, 8 + i, i, 2));
  c.dump_and_exit(1, 0, 16);
  launch(0, c.prog, '1, 0, 1, 0, 4, 32'h300);
  final_checks();
endtask

// Faults at issue and at control resolution, with the fault registers
task automatic expect_fault(int w, cws_program p, int cause, int unsigned pc, int count,
                            int size = 4);
  launch(w, p, '1, w, 1, w * 4, size);
  wait_finished();
  wait_idle();
  apb_expect(ADDR_FAULT_STATUS, (cause << 8) | (w << 4) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, pc);
  apb_expect(ADDR_FAULT_COUNT, count);
  apb_write(ADDR_FAULT_STATUS, 1);
  apb_expect(ADDR_FAULT_STATUS, 0, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_COUNT, 0);
endtask

// Barrier build: the odd lanes, elected first, run BSSY 0 again while the even lanes are ready
function automatic int unsigned clash_code(cws_builder b);
  int unsigned at;
  lane_bit(b, 8, 0, 9);
  void'(b.bssy(0));
  at = b.bra(8, 0);
  void'(b.exit_op());
  b.patch(at, b.pc);
  return b.bssy(0);
endfunction

// Barrier build: the odd lanes park at BSYNC 0, then the even lanes at BSYNC 1
function automatic int unsigned deadlock_code(cws_builder b);
  int unsigned at, fault_pc;
  lane_bit(b, 8, 0, 9);
  void'(b.bssy(0));
  void'(b.bssy(1));
  at = b.bra(8, 0);
  fault_pc = b.bsync(1);
  void'(b.exit_op());
  b.patch(at, b.pc);
  void'(b.bsync(0));
  return fault_pc;
endfunction

task automatic test_fault_causes();
  cws_builder b;
  uop_t u;
  int unsigned at;
  start_clean();
  // Source past the allocation
  b = new();
  prologue(b, 0, 8);
  at = b.alu(ALU_ADD, 8, 2, 16);
  void'(b.exit_op());
  expect_fault(0, b.prog, FAULT_REG_RANGE, at, 1, 2);
  // Destination past the allocation, third source
  b = new();
  prologue(b, 1, 8);
  at = b.alu(ALU_SEL, 3, 2, 4, 9);
  at = b.fma(16, 2, 3, 4);
  void'(b.exit_op());
  expect_fault(1, b.prog, FAULT_REG_RANGE, at, 1, 2);
  // Bad unit wins over a register fault
  for (int unit = UNIT_MMA + 1; unit < 8; unit++) begin
    b = new();
    prologue(b, 2, 8);
    u = make_op(UNIT_ALU, ALU_ADD, 200, 2, 3);
    u.unit = 3'(unit);
    at = b.emit(u);
    void'(b.exit_op());
    expect_fault(2, b.prog, FAULT_BAD_UNIT, at, 1);
  end
  // Unknown control opcodes, including those of the other build
  for (int k = 0; k < 4; k++) begin
    logic [7:0] ops[4] = '{CTRL_BSSY, CTRL_BSYNC, 8'd9, 8'd255};
    if (BUILD == DIV_BARRIER) begin
      ops[0] = CTRL_SSY;
      ops[1] = CTRL_SYNC;
    end
    b = new();
    prologue(b, 3, 8);
    u  = make_op(UNIT_CTRL, ops[k], -1, 100);
    at = b.emit(u);
    void'(b.exit_op());
    expect_fault(3, b.prog, FAULT_BAD_CTRL, at, 1);
  end
  // Zero registers: R255 is fine, R0 faults
  b = new();
  void'(b.alu(ALU_ADD, ZERO_REG, ZERO_REG, ZERO_REG));
  at = b.lane(0);
  void'(b.exit_op());
  expect_fault(4, b.prog, FAULT_REG_RANGE, at, 1, 0);
  if (BUILD == DIV_BARRIER) begin
    b = new();
    prologue(b, 5, 8);
    at = clash_code(b);
    void'(b.exit_op());
    expect_fault(5, b.prog, FAULT_BARRIER_CLASH, at, 1);
    b = new();
    prologue(b, 6, 8);
    at = deadlock_code(b);
    void'(b.exit_op());
    expect_fault(6, b.prog, FAULT_DEADLOCK, at, 1);
    final_checks();
    return;
  end
  // SYNC on an empty stack
  b = new();
  prologue(b, 5, 8);
  void'(b.ssy(b.pc + 2));
  void'(b.sync());
  at = b.sync();
  void'(b.exit_op());
  expect_fault(5, b.prog, FAULT_STACK_UNDER, at, 1);
  // SYNC on a divergent entry with no reconvergence entry below
  b = new();
  prologue(b, 6, 8);
  lane_bit(b, 8, 0, 9);
  void'(b.bra(8, b.pc + 2));
  void'(b.exit_op());
  at = b.sync();
  void'(b.exit_op());
  expect_fault(6, b.prog, FAULT_ORPHAN_SYNC, at, 1);
  final_checks();
endtask

// A faulted warp releases the rest of its CTA once it has drained
task automatic test_fault_in_cta();
  longint last_result = -1;
  cws_builder b = new();
  lsu_port.hold_warp   = 3;
  lsu_port.hold_cycles = 500;
  start_clean();
  for (int w = 0; w < 3; w++) launch(w, bar_then_work(w, 20), '1, 0, 4);
  prologue(b, 3, 8);
  for (int i = 0; i < 4; i++) void'(b.load(8 + i, 1, 32'h20 * i));
  void'(b.emit(make_op(UNIT_CTRL, 7, -1)));
  void'(b.exit_op());
  launch(3, b.prog, '1, 0, 4);
  fork
    forever begin
      @(posedge clk);
      if (lsu_result_valid && lsu_result_ready === 1'b1 && lsu_result.warp == 3)
        last_result = cycle;
    end
  join_none
  event_log.delete();
  event_cycle_log.delete();
  final_checks();
  foreach (event_log[i])
    if (event_log[i].kind == EVT_RESUME && event_log[i].warp < 3
          && event_cycle_log[i] <= last_result)
      fail($sformatf(
           "cta: warp %0d released in cycle %0d, before the faulted warp drained (%0d)",
           event_log[i].warp,
           event_cycle_log[i],
           last_result
           ));
endtask

// Reset alone in mid-traffic, then a fill and an APB access in the first cycle after it
task automatic test_reset_mid();
  logic [31:0] data;
  sfu_port.ready_pct = 60;
  lsu_port.ready_pct = 60;
  sfu_port.lat_max = 10;
  lsu_port.lat_max = 20;
  fe.gap_pct = 20;
  fe.gap_max = 3;
  start_clean();
  for (int w = 0; w < 8; w++) launch(w, rand_program(w, 60, 4, 0));
  wait_cycles(300);
  // Reset, with the models, in the middle of the traffic
  force_fill = 1'b1;
  do_reset(4);
  model.mem = lsu_port.mem;
  model.mem_unknown.delete();
  #1;
  uop_valid = 1'b1;
  uop_warp = '0;
  uop = uop_blank();
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = ADDR_ID;
  if (uop_ready !== '0) fail("reset: o_uop_ready high in the first cycle after reset");
  @(negedge clk);
  force_fill = 1'b0;
  penable <= 1'b1;
  #1;
  if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== SPEC_BLOCK_ID)
    fail($sformatf(
         "reset: APB read of ID right after reset gave %08h ready %b error %b",
         prdata,
         pready,
         pslverr
         ));
  @(negedge clk);
  psel <= 1'b0;
  penable <= 1'b0;
  apb_expect(ADDR_WARP_STATUS, 0);
  apb_expect(ADDR_POLICY, 0);
  apb_expect(ADDR_ISSUE_COUNT, 0);
  reset_stats();
  for (int w = 0; w < 8; w++) launch(w, rand_program(w + 8, 60, 4, 0));
  final_checks();
endtask

// Register map
task automatic test_apb_regs();
  logic [31:0] data;
  longint c0, c1;
  bit err;
  logic [APB_ADDR_W-1:0] ro[] = '{
      ADDR_ID,
      ADDR_CONFIG,
      ADDR_WARP_STATUS,
      ADDR_FAULT_PC,
      ADDR_FAULT_COUNT,
      ADDR_CYCLE_COUNT,
      ADDR_ISSUE_COUNT,
      ADDR_READ_COUNT,
      12'h050,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064
  };
  logic [APB_ADDR_W-1:0] unmapped[] = '{
      12'h00C,
      12'h02C,
      12'h03C,
      12'h068,
      12'h100,
      12'hFFC
  };
  // Reset values
  apb_access(0, ADDR_CYCLE_COUNT, 0, 0, data, err, c0);
  if (data !== 32'(c0 - reset_end_cycle))
    fail($sformatf("apb: CYCLE_COUNT %0d in cycle %0d after reset", data, c0 - reset_end_cycle));
  apb_expect(ADDR_ID, BLOCK_ID);
  apb_expect(ADDR_CONFIG,
             NUM_WARPS | (NUM_LANES << 8) | (NUM_BANKS << 16) | (NUM_COLLECTORS << 20)
             | (int'(BUILD) << 24),
             32'h01FF_FFFF);
  apb_expect(ADDR_POLICY, 0, 32'h1);
  apb_expect(ADDR_LAUNCH_ERR, 0, 32'h0000_0FF1);
  apb_expect(ADDR_WARP_STATUS, 0);
  apb_expect(ADDR_FAULT_STATUS, 0, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, 0);
  apb_expect(ADDR_FAULT_COUNT, 0);
  apb_expect(ADDR_ISSUE_COUNT, 0);
  apb_expect(ADDR_READ_COUNT, 0);
  for (int k = 1; k < NUM_STALL_CAUSES; k++) apb_expect(ADDR_STALL_BASE + 12'(4 * k), 0);
  // Read-only registers refuse writes and keep their values
  foreach (ro[i]) apb_write(ro[i], 32'hFFFF_FFFF, 4'hF, 1);
  apb_expect(ADDR_ID, BLOCK_ID);
  apb_expect(ADDR_FAULT_COUNT, 0);
  apb_expect(ADDR_ISSUE_COUNT, 0);
  apb_expect(ADDR_READ_COUNT, 0);
  // Write-only registers read as zero
  apb_expect(ADDR_LAUNCH_CMD, 0);
  apb_expect(ADDR_COUNTER_CTRL, 0);
  // Unmapped and unaligned addresses
  foreach (unmapped[i]) begin
    apb_read(unmapped[i], data, 1);
    apb_write(unmapped[i], 32'h1, 4'hF, 1);
  end
  apb_read(12'h009, data, 1);
  apb_write(12'h009, 32'h1, 4'hF, 1);
  apb_write(12'h00A, 32'h1, 4'hF, 1);
  apb_expect(ADDR_POLICY, 0, 32'h1);
  // Partial strobes
  apb_write(ADDR_POLICY, 32'h1, 4'b0001, 1);
  apb_expect(ADDR_POLICY, 0, 32'h1);
  apb_write(ADDR_LAUNCH_PC, 32'h1234_5678);
  apb_write(ADDR_LAUNCH_PC, 32'hFFFF_FFFF, 4'b0011, 1);
  apb_expect(ADDR_LAUNCH_PC, 32'h1234_5678);
  // Read-write registers
  apb_write(ADDR_POLICY, 1);
  apb_expect(ADDR_POLICY, 1, 32'h1);
  apb_write(ADDR_POLICY, 0);
  apb_expect(ADDR_POLICY, 0, 32'h1);
  apb_write(ADDR_LAUNCH_PC, 32'hA5A5_0F0F);
  apb_expect(ADDR_LAUNCH_PC, 32'hA5A5_0F0F);
  apb_write(ADDR_LAUNCH_MASK, 32'h8000_0001);
  apb_expect(ADDR_LAUNCH_MASK, 32'h8000_0001);
  apb_write(ADDR_LAUNCH_CFG, 32'hFFFF_FFFF);
  apb_expect(ADDR_LAUNCH_CFG, 32'h001F_0F0F, 32'h001F_0F0F);
  apb_write(ADDR_LAUNCH_CFG, 32'h0005_0302);
  apb_expect(ADDR_LAUNCH_CFG, 32'h0005_0302, 32'h001F_0F0F);
  apb_write(ADDR_LAUNCH_ALLOC, 32'h0012_0034);
  apb_expect(ADDR_LAUNCH_ALLOC, 32'h0012_0034, 32'h007F_007F);
  // Writing 0 to a write-one-to-clear register changes nothing
  apb_write(ADDR_LAUNCH_ERR, 0);
  apb_write(ADDR_FAULT_STATUS, 0);
  // Stall cause 1 counts every cycle while the only warp waits at its CTA barrier
  start_clean();
  launch(0, bar_then_work(0, 10), '1, 0, 2);
  wait_cycles(100);
  apb_access(0, ADDR_STALL_BASE + 12'(4 * STALL_WAIT), 0, 0, data, err, c0);
  begin
    logic [31:0] later;
    wait_cycles(50);
    apb_access(0, ADDR_STALL_BASE + 12'(4 * STALL_WAIT), 0, 0, later, err, c1);
    if (later - data != 32'(c1 - c0))
      fail($sformatf(
           "apb: STALL_COUNT[1] grew by %0d over %0d cycles at the barrier", later - data, c1 - c0
           ));
  end
  apb_expect(ADDR_WARP_STATUS, WARP_WAITING, 32'h3);
  launch(1, bar_then_work(1, 10), '1, 0, 2);
  final_checks();
  // Counter clear takes effect in the access cycle
  apb_access(1, ADDR_COUNTER_CTRL, 1, 4'hF, data, err, c0);
  apb_access(0, ADDR_CYCLE_COUNT, 0, 0, data, err, c1);
  if (data !== 32'(c1 - c0 - 1))
    fail($sformatf("apb: CYCLE_COUNT %0d, %0d cycles after the clear", data, c1 - c0));
  apb_expect(ADDR_ISSUE_COUNT, 0);
  check_counters();
endtask

// Random structured programs
// R0 lane id, R1 private address, R2 branch condition, R3 and R4 loop
// counter and limit; random destinations start at R5.
// MMAs come from a generator of their own, so the rest of a program stays
// as it was without them. They are drawn only for warps launched with every
// lane, whose registers the model knows in every lane, because an MMA reads
// inactive lanes too.
cws_rng rand_mma_rng;
bit     rand_mma_on;

function automatic void rand_mma(cws_builder b, int regs);
  cws_rng r = rand_mma_rng;
  int opcode = r.range(0, 8 * MMA_SLICE_COUNT - 1);
  int dst = r.range(5, regs - 1);
  int c = r.range(0, regs - 1);
  if (r.percent(8)) opcode = r.percent(50) ? r.range(8 * MMA_SLICE_COUNT, 31) : r.range(32, 255);
  if (r.percent(15)) dst = r.percent(50) ? -1 : int'(ZERO_REG);
  if (r.percent(20)) c = -1;
  void'(b.mma(opcode, dst, r.range(0, regs - 1), r.range(0, regs - 1), c,
              r.percent(15) ? 3'(r.range(1, 7)) : 3'b000));
endfunction

function automatic void rand_ops(cws_builder b, cws_rng r, int count, int regs);
  for (int i = 0; i < count; i++) begin
    int dst = r.range(5, regs - 1);
    int a = r.range(0, regs - 1);
    int c2 = r.range(0, regs - 1);
    int c3 = r.range(0, regs - 1);
    int unsigned at;
    if (r.percent(5)) a = ZERO_REG;
    case (r.range(
        0, 19
    ))
      0, 1, 2, 3, 4, 5, 6, 7, 8: at = b.alu(r.range(0, NUM_ALU_OPS - 1), dst, a, c2, c3, r.next());
      9, 10, 11, 12: at = b.fma(dst, a, c2, c3, r.range(0, 2));
      13, 14, 15: at = b.sfu(r.range(0, 3), dst, a, r.next());
      16, 17: at = b.load(dst, 1, 32 * r.range(0, 7));
      default: at = b.store(1, a, 32 * r.range(0, 7));
    endcase
    if (r.percent(15)) b.set_reuse(at, 3'(r.range(1, 7)));
    if (rand_mma_on && rand_mma_rng.percent(10)) rand_mma(b, regs);
  end
endfunction

// Regions of the block at node k (the top block is 1, the blocks inside a
// region of block k are 2k and 2k + 1) use one convergence barrier. Regions
// that can be live together are then on different barriers, and regions
// that follow each other in one block are released before the next begins.
int rand_barrier_base;
int rand_exits_left;

function automatic int rand_barrier(int node);
  return (rand_barrier_base + node - 1) % NUM_CBARRIERS;
endfunction

function automatic void rand_block(cws_builder b, cws_rng r, int depth, int budget, int regs,
                                   bit in_loop, int node = 1);
  while (budget > 0) begin
    int pick = r.range(0, 99);
    if (pick < 12 && depth < 3) begin
      cws_region region;
      if (r.percent(50)) lane_bit(b, 2, r.range(0, 4), 2);
      else void'(b.alu(ALU_SLT, 2, r.range(0, regs - 1), r.range(0, regs - 1)));
      region = b.if_begin(2, rand_barrier(node));
      rand_block(b, r, depth + 1, r.range(1, 8), regs, in_loop, 2 * node);
      b.if_else(region);
      rand_block(b, r, depth + 1, r.range(1, 8), regs, in_loop, 2 * node + 1);
      b.if_end(region);
      budget -= 6;
    end else if (pick < 17 && depth < 3 && !in_loop) begin
      cws_region loop;
      void'(b.movi(3, 0));
      void'(b.alu(ALU_ADDI, 4, 0, -1, -1, 1));
      void'(b.movi(2, 3));
      void'(b.alu(ALU_AND, 4, 4, 2));
      void'(b.alu(ALU_ADDI, 4, 4, -1, -1, 1));
      loop = b.loop_begin(rand_barrier(node));
      rand_block(b, r, depth + 1, r.range(1, 6), regs, 1, 2 * node);
      void'(b.alu(ALU_ADDI, 3, 3, -1, -1, 1));
      void'(b.alu(ALU_SLT, 2, 3, 4));
      b.loop_end(loop, 2);
      budget -= 8;
    end else if (pick < 19 && depth == 0) begin
      void'(b.bar());
      budget--;
    end else if (cws_builder::build == DIV_BARRIER && pick >= 96 && depth < 3
                 && rand_exits_left > 0) begin
      // Lanes below a random count exit inside a region of their own
      cws_region region;
      rand_exits_left--;
      void'(b.movi(2, r.range(1, 8)));
      void'(b.alu(ALU_SLT, 2, 0, 2));
      region = b.if_begin(2, rand_barrier(node));
      rand_ops(b, r, r.range(1, 3), regs);
      b.if_else(region);
      void'(b.exit_op());
      b.if_end(region, 1);
      budget -= 6;
    end else if (cws_builder::build == DIV_BARRIER && pick >= 91) begin
      // Uniform branch over a few operations: taken, not taken, R255 or unconditional
      int kind = r.range(0, 3);
      int n = r.range(1, 3);
      int unsigned at;
      if (kind < 2) begin
        void'(b.movi(2, 1 - kind));
        at = b.bra(2, 0);
      end else at = b.bra(kind == 2 ? int'(ZERO_REG) : -1, 0);
      rand_ops(b, r, n, regs);
      b.patch(at, b.pc);
      budget -= n + 2;
    end else begin
      int n = r.range(1, 4);
      rand_ops(b, r, n, regs);
      budget -= n;
    end
  end
endfunction

function automatic cws_program rand_program(int w, int length, int size_steps, int fault_pct,
                                            int unsigned start = 0, bit with_mma = 0);
  cws_builder b = new(start);
  cws_rng r = new(seed * 7919 + w * 104729 + start);
  int regs = size_steps * ALLOC_STEP;
  rand_mma_rng = new(seed * 6151 + w * 3571 + start);
  rand_mma_on  = with_mma;
  if (cws_builder::build == DIV_BARRIER) begin
    rand_barrier_base = r.range(0, NUM_CBARRIERS - 1);
    rand_exits_left   = 1;
  end else begin
    rand_barrier_base = 0;
    rand_exits_left   = 0;
  end
  void'(b.lane(0));
  void'(b.alu(ALU_ADDI, 1, 0, -1, -1, DATA_REGION + w * WARP_STRIDE));
  for (int i = 2; i < regs; i++) void'(b.movi(i, r.next()));
  rand_block(b, r, 0, length, regs, 0);
  if (r.percent(fault_pct)) begin
    uop_t u = make_op(UNIT_ALU, ALU_ADD, 5, 2, 3);
    case (r.range(
        0, 2
    ))
      0: u.unit = 3'(r.range(UNIT_MMA + 1, 7));
      1: u.src[1] = 8'(regs + r.range(0, 20));
      default: begin
        u.unit   = UNIT_CTRL;
        u.opcode = 8'(r.range(5, 255));
        // BSSY and BSYNC are valid in the barrier build, SSY and SYNC are not
        if (cws_builder::build == DIV_BARRIER && u.opcode == CTRL_BSSY) u.opcode = CTRL_SSY;
        if (cws_builder::build == DIV_BARRIER && u.opcode == CTRL_BSYNC) u.opcode = CTRL_SYNC;
      end
    endcase
    void'(b.emit(u));
  end
  b.dump_and_exit(1, 0, regs, 32'h0010_0000);
  return b.prog;
endfunction

// Random traffic over two waves of launches
task automatic test_random(int length);
  int cta_of  [NUM_WARPS];
  int cta_size[NUM_WARPS];
  // The MMA port draws from its own generator, so the other draws stay as they were
  cws_rng mma_rng = new(seed * 7127 + 5);
  mma_port.ready_pct = mma_rng.range(30, 100);
  mma_port.lat_min = 1;
  mma_port.lat_max = mma_rng.range(1, 40);
  fe.gap_pct = rng.range(0, 40);
  fe.gap_max = rng.range(1, 6);
  sfu_port.ready_pct = rng.range(30, 100);
  lsu_port.ready_pct = rng.range(30, 100);
  sfu_port.lat_min = 1;
  sfu_port.lat_max = rng.range(1, 30);
  lsu_port.lat_min = 1;
  lsu_port.lat_max = rng.range(1, 60);
  if (rng.percent(30)) begin
    lsu_port.hold_warp   = rng.range(0, NUM_WARPS - 1);
    lsu_port.hold_cycles = rng.range(50, 300);
  end
  start_clean();
  if (rng.percent(50)) apb_write(ADDR_POLICY, 1);
  // CTAs of up to four consecutive warps
  for (int w = 0; w < NUM_WARPS;) begin
    int n = rng.range(1, 4);
    if (w + n > NUM_WARPS) n = NUM_WARPS - w;
    for (int k = 0; k < n; k++) begin
      cta_of[w+k]   = w;
      cta_size[w+k] = n;
    end
    w += n;
  end
  for (int wave = 0; wave < 2; wave++) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      int size = rng.range(2, 4);
      lanes_t mask = rng.percent(70) ? '1 : lanes_t'(rng.next() | 1);
      launch(w, rand_program(w, length, size, 10, wave * 32'h4000, mask == '1), mask, cta_of[w],
             cta_size[w], w * 4, size, wave * 32'h4000);
      if (rng.percent(10)) apb_write(ADDR_POLICY, rng.range(0, 1));
    end
    wait_finished();
    wait_idle();
  end
  final_checks();
  $display("INFO random: %0d MMA micro-ops dispatched", mma_port.accepted);
endtask
// Launches written back to back, only the warp field changing between them
task automatic test_launch_burst();
  cws_program p = perf_kernel(0, 0, 40);
  logic [31:0] data;
  start_clean();
  apb_write(ADDR_LAUNCH_PC, 0);
  apb_write(ADDR_LAUNCH_MASK, 32'hFFFF_FFFF);
  for (int w = 0; w < NUM_WARPS; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 40; i++) void'(b.alu(ALU_ADD, 8 + i % 8, i % 8, (i + 1) % 8));
    b.dump_and_exit(1, 0, 16);
    fe.set_program(w, b.prog);
    apb_write(ADDR_LAUNCH_CFG, (NUM_WARPS << 16) | w);
    apb_write(ADDR_LAUNCH_ALLOC, (2 << 16) | (w * 2));
    apb_write(ADDR_LAUNCH_CMD, 1);
    void'(model.launch(w, 0, '1, 0, NUM_WARPS, w * 2, 2, b.prog));
    if (w == 3) begin
      apb_read(ADDR_WARP_STATUS, data);
      if (data[1:0] != WARP_ACTIVE)
        fail($sformatf("launch: WARP_STATUS %08h, warp 0 should be active", data));
    end
  end
  apb_expect(ADDR_LAUNCH_ERR, 0, 32'h1);
  final_checks();
endtask

// Write after write through the variable-latency ports
task automatic test_waw_var();
  sfu_port.lat_min   = 1;
  sfu_port.lat_max   = 80;
  lsu_port.lat_min   = 1;
  lsu_port.lat_max   = 80;
  sfu_port.ready_pct = 70;
  lsu_port.ready_pct = 70;
  start_clean();
  for (int w = 0; w < 6; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 30; i++) begin
      void'(b.sfu(SFU_MIX, 8, 2 + i % 6));
      void'(b.sfu(SFU_REV, 8, 3));
      void'(b.load(8, 1, 32 * (i % 4)));
      void'(b.sfu(SFU_POPC, 9, 8));
      void'(b.alu(ALU_ADDI, 8, 8, -1, -1, i));
      void'(b.store(1, 8, 32 * ((i + 1) % 4)));
      void'(b.fma(8, 8, 9, 2));
    end
    b.dump_and_exit(1, 0, 10);
    launch(w, b.prog);
  end
  final_checks();
endtask

// Alternating ALU and FMA work; the specification sets no target for it
task automatic test_perf_mixed();
  longint issued;
  start_clean();
  for (int w = 0; w < NUM_WARPS; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 500; i++) begin
      if (i % 2 == 0) void'(b.alu(ALU_ADD, 8 + (i % 24), i % 8, (i + 3) % 8));
      else void'(b.fma(8 + (i % 24), i % 8, (i + 3) % 8, (i + 5) % 8));
    end
    b.dump_and_exit(1, 8, 32);
    launch(w, b.prog);
  end
  wait_cycles(50);
  issued = trace_count;
  wait_cycles(5000);
  $display("PERF mixed_issue_rate %0.3f (no target)", real'(trace_count - issued) / 5000.0);
  final_checks();
endtask

// Divergent kernel: rounds of a loop whose lanes leave after 4 to 19
// iterations, with two short if/else regions in its body
function automatic cws_program divergent_kernel(int w, int rounds);
  cws_builder b = new();
  prologue(b, w, 8);
  for (int k = 0; k < rounds; k++) begin
    cws_region loop, first, second;

    // R8 trip count of the lane, R10 iteration
    void'(b.alu(ALU_ADDI, 8, 0, -1, -1, w + 3 * k));
    void'(b.movi(9, 15));
    void'(b.alu(ALU_AND, 8, 8, 9));
    void'(b.alu(ALU_ADDI, 8, 8, -1, -1, 4));
    void'(b.movi(10, 0));
    loop = b.loop_begin(0);
    void'(b.alu(ALU_ADD, 11, 2, 10));
    void'(b.fma(12, 3, 4, 11));
    void'(b.alu(ALU_XOR, 13, 5, 10));

    // Odd lanes, then even lanes, take the first region
    void'(b.alu(ALU_ADD, 14, 0, 10));
    void'(b.movi(15, 1));
    void'(b.alu(ALU_AND, 14, 14, 15));
    first = b.if_begin(14, 1);
    void'(b.alu(ALU_SUB, 11, 11, 6));
    void'(b.alu(ALU_OR, 13, 13, 7));
    b.if_else(first);
    void'(b.alu(ALU_ADD, 11, 11, 7));
    void'(b.fma(13, 13, 6, 2));
    b.if_end(first);
    void'(b.alu(ALU_ADD, 2, 2, 11));
    void'(b.alu(ALU_XOR, 3, 3, 13));
    void'(b.alu(ALU_ADD, 4, 4, 12));

    // Lanes below twice the iteration take the second, all of them from iteration 16
    void'(b.alu(ALU_ADD, 15, 10, 10));
    void'(b.alu(ALU_SLT, 14, 0, 15));
    second = b.if_begin(14, 2);
    void'(b.alu(ALU_SHL, 5, 5, 14));
    b.if_else(second);
    void'(b.alu(ALU_ADD, 5, 5, 3));
    void'(b.alu(ALU_XOR, 6, 6, 4));
    b.if_end(second);

    void'(b.alu(ALU_ADDI, 10, 10, -1, -1, 1));
    void'(b.alu(ALU_SLT, 14, 10, 8));
    b.loop_end(loop, 14);
    void'(b.store(1, 2, 32 * k));
  end
  b.dump_and_exit(1, 0, 16);
  return b.prog;
endfunction

localparam int DIVERGENT_ROUNDS = 5;
localparam int DIVERGENT_WINDOW = 20000;

// Divergence unit handshake, the one internal probe of the testbench
// The netlist of a gate-level run has no internal names, so the probe is
// left out there and the test that needs it fails.
bit     divergence_window;
longint divergence_cycles;
longint divergence_busy;
longint divergence_waits;

initial begin
  divergence_window = 1'b0;
  divergence_cycles = 0;
  divergence_busy   = 0;
  divergence_waits  = 0;
end

`ifdef CWS_DIV_BARRIER
`ifndef CWS_NETLIST_DIVERGENCE
localparam bit DIVERGENCE_PROBE = 1'b1;

always @(posedge clk) begin
  if (divergence_window) begin
    divergence_cycles++;
    if (!u_dut.ctrl_ready) divergence_busy++;
    if (u_dut.ctrl_valid && !u_dut.ctrl_ready) divergence_waits++;
  end
end
`else
localparam bit DIVERGENCE_PROBE = 1'b0;
`endif
`else
localparam bit DIVERGENCE_PROBE = 1'b0;
`endif

// Issue rate of divergent code on 16 warps, with a target in the barrier build only
task automatic test_perf_divergent();
  longint issued, warp_issued[NUM_WARPS];
  real rate, target = 0.90;
  string counts = "";
  start_clean();
  for (int w = 0; w < NUM_WARPS; w++) launch(w, divergent_kernel(w, DIVERGENT_ROUNDS));
  wait_cycles(50);
  issued = trace_count;
  foreach (warp_issued[w]) warp_issued[w] = trace_count_warp[w];
  divergence_window = 1'b1;
  wait_cycles(DIVERGENT_WINDOW);
  divergence_window = 1'b0;
  issued = trace_count - issued;
  for (int w = 0; w < NUM_WARPS; w++) begin
    warp_issued[w] = trace_count_warp[w] - warp_issued[w];
    counts = {counts, $sformatf(" %0d", warp_issued[w])};
    if (model.warps[w].state != MW_ACTIVE && model.warps[w].state != MW_WAITING)
      fail($sformatf("performance: warp %0d finished before the window ended", w));
  end
  $display("INFO divergent: micro-ops issued in the window by warps 0 to %0d:%s", NUM_WARPS - 1,
           counts);
  rate = real'(issued) / real'(DIVERGENT_WINDOW);
  if (BUILD == DIV_BARRIER) begin
    $display("PERF divergent_issue_rate %0.3f (target %0.2f)", rate, target);
    if (rate < target)
      fail($sformatf("performance: divergent_issue_rate %0.3f is below %0.2f", rate, target));
    if (!DIVERGENCE_PROBE || divergence_cycles != DIVERGENT_WINDOW)
      fail($sformatf(
           "performance: the divergence unit probe counted %0d of %0d cycles",
           divergence_cycles,
           DIVERGENT_WINDOW
           ));
    $display("PERF divergence_unit_busy %0.3f (no target)",
             real'(divergence_busy) / real'(DIVERGENT_WINDOW));
    $display("PERF control_waits_on_busy_unit %0.3f (no target)",
             real'(divergence_waits) / real'(DIVERGENT_WINDOW));
  end else $display("PERF divergent_issue_rate %0.3f (no target)", rate);
  final_checks();
endtask

// Stall causes, policy timing, warp states, fault and launch status

localparam int HOLD = 1_000_000;
localparam int CNT_ISSUE = NUM_STALL_CAUSES;
localparam int CNT_CYCLE = NUM_STALL_CAUSES + 1;
localparam int NUM_CNT = NUM_STALL_CAUSES + 2;

// Requests held by a long latency or a stall go ahead from the next cycle
function automatic void release_port(cws_var_port p);
  p.lat_min = 1;
  p.lat_max = 1;
  p.stall_until = 0;
  p.hold_warp = -1;
  for (int w = 0; w < NUM_WARPS; w++) begin
    for (int i = 0; i < p.inflight[w].size(); i++) p.inflight[w][i].ready_at = cycle;
  end
endfunction

// Front-end copy of a program that stops before pc end
function automatic cws_program program_head(cws_program p, int unsigned first, int unsigned last);
  cws_program h = new();
  for (int unsigned pc = first; pc < last; pc++) h.put(p.get(pc));
  return h;
endfunction

// Wait until nothing has issued for n cycles
task automatic wait_quiet(int n = 40, int limit = 5000);
  longint start = cycle;
  while (cycle - last_trace_cycle < n) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      fail("watchdog: issue never stopped");
      end_test();
    end
  end
endtask

task automatic wait_limit(longint start, int limit, string what);
  @(negedge clk);
  if (cycle - start > limit) begin
    fail($sformatf("watchdog: %s", what));
    report_hang();
    end_test();
  end
endtask

function automatic logic [APB_ADDR_W-1:0] counter_addr(int k);
  if (k == CNT_ISSUE) return ADDR_ISSUE_COUNT;
  if (k == CNT_CYCLE) return ADDR_CYCLE_COUNT;
  return ADDR_STALL_BASE + 12'(4 * k);
endfunction

function automatic string counter_name(int k);
  if (k == CNT_ISSUE) return "ISSUE_COUNT";
  if (k == CNT_CYCLE) return "CYCLE_COUNT";
  return $sformatf("STALL_COUNT[%0d]", k);
endfunction

// Every counter with the access cycle of its read
task automatic read_counters(output logic [31:0] value[NUM_CNT], output longint at[NUM_CNT]);
  logic [31:0] data;
  bit err;
  longint c;
  for (int i = 0; i < NUM_CNT; i++) begin
    int k;
    k = (i == 0) ? CNT_CYCLE : i - 1;
    apb_access(0, counter_addr(k), 0, 4'h0, data, err, c);
    if (err !== 1'b0) fail($sformatf("counters: read of %s gave PSLVERR", counter_name(k)));
    value[k] = data;
    at[k] = c;
  end
endtask

// Sum rule over reads taken in different cycles, while only counter moving advances
function automatic void check_sum(string phase, logic [31:0] value[NUM_CNT], longint at[NUM_CNT],
                                  int moving);
  logic [31:0] sum = 0;
  for (int k = 0; k <= CNT_ISSUE; k++) begin
    sum += value[k];
    if (k == moving) sum -= 32'(at[k] - at[CNT_CYCLE]);
  end
  if (sum !== value[CNT_CYCLE])
    fail($sformatf(
         "counters, %s: ISSUE + STALL sum to %0d at CYCLE_COUNT %0d (issue %0d stalls %0d %0d %0d %0d %0d %0d)",
         phase,
         sum,
         value[CNT_CYCLE],
         value[CNT_ISSUE],
         value[0],
         value[1],
         value[2],
         value[3],
         value[4],
         value[5]
         ));
endfunction

// Clear, then read every counter while one known cause holds
task automatic expect_stall_phase(string phase, int cause, int settle = 16);
  logic [31:0] data, value[NUM_CNT];
  longint at[NUM_CNT], cleared;
  bit err;
  apb_access(1, ADDR_COUNTER_CTRL, 1, 4'hF, data, err, cleared);
  wait_cycles(settle);
  read_counters(value, at);
  for (int k = 0; k < NUM_CNT; k++) begin
    logic [31:0] expected;
    expected = 0;
    if (k == cause || k == CNT_CYCLE) expected = 32'(at[k] - cleared - 1);
    if (value[k] !== expected)
      fail($sformatf(
           "stall, %s: %s reads %0d, %0d cycles after the clear, expected %0d",
           phase,
           counter_name(
               k
           ),
           value[k],
           at[k] - cleared,
           expected
           ));
  end
  check_sum(phase, value, at, cause);
  $display("INFO stall phase '%s': cause %0d counted %0d cycles", phase, cause, value[cause]);
endtask

// SFU result that a dependent ALU micro-op waits on
function automatic cws_program sfu_chain(int w);
  cws_builder b = new();
  prologue(b, w, 8);
  void'(b.sfu(SFU_MIX, 9, 2));
  void'(b.alu(ALU_ADD, 10, 9, 3));
  void'(b.alu(ALU_XOR, 11, 4, 5));
  b.dump_and_exit(1, 0, 12);
  return b.prog;
endfunction

// SFU micro-ops with no register read, so they wait only for the port
function automatic cws_program sfu_only(int count);
  cws_builder b = new();
  for (int i = 0; i < count; i++) void'(b.sfu(SFU_MIX, 8 + i, ZERO_REG, i));
  void'(b.exit_op());
  return b.prog;
endfunction

task automatic wait_sfu_taken(int count);
  longint start = cycle;
  while (sfu_port.accepted < count) wait_limit(start, 2000, "SFU dispatch never taken");
  wait_quiet();
endtask

task automatic wait_waiting(int w);
  longint start = cycle;
  while (model.warps[w].state != MW_WAITING) wait_limit(start, 2000, "warp never reached BAR");
  wait_quiet();
endtask

// Stall-cause attribution, one cause at a time and then stacked
task automatic test_stall_causes();
  logic [31:0] value[NUM_CNT];
  longint at[NUM_CNT];
  int issued;
  sfu_port.lat_min = HOLD;
  sfu_port.lat_max = HOLD;
  start_clean();
  expect_stall_phase("no warp launched", STALL_IDLE);

  // Single causes
  fe.gap[1] = HOLD;
  launch(1, perf_kernel(1, 0, 20));
  wait_cycles(20);
  apb_expect(ADDR_WARP_STATUS, 32'(WARP_ACTIVE) << 2);
  expect_stall_phase("front end withholds micro-ops", STALL_EMPTY);
  fe.gap[1] = 0;
  wait_finished();
  wait_idle();
  launch(2, sfu_chain(2));
  wait_sfu_taken(1);
  expect_stall_phase("head waits on an SFU result", STALL_SCOREBOARD);
  release_port(sfu_port);
  wait_finished();
  wait_idle();
  expect_stall_phase("every warp idle again", STALL_IDLE);

  // Stacked causes, the highest counts
  sfu_port.lat_min = HOLD;
  sfu_port.lat_max = HOLD;
  launch(0, bar_then_work(0, 10), '1, 0, 2);
  wait_waiting(0);
  apb_expect(ADDR_WARP_STATUS, WARP_WAITING);
  expect_stall_phase("only warp waits at BAR", STALL_WAIT);
  fe.gap[1] = HOLD;
  launch(1, perf_kernel(1, 0, 20));
  wait_cycles(20);
  apb_expect(ADDR_WARP_STATUS, (32'(WARP_ACTIVE) << 2) | WARP_WAITING);
  expect_stall_phase("BAR and withheld micro-ops", STALL_EMPTY);
  launch(2, sfu_chain(2));
  wait_sfu_taken(2);
  expect_stall_phase("BAR, withheld micro-ops and SFU dependency", STALL_SCOREBOARD);

  // SFU micro-ops that the port refuses: one offered, the cap in collectors, the rest held at issue
  sfu_port.stall_until = cycle + HOLD;
  issued = trace_count;
  for (int w = 3; w < 13; w++) launch(w, sfu_only(3));
  wait_quiet();
  // A warp whose three SFU micro-ops all issued has issued its EXIT too
  issued = trace_count - issued;
  for (int w = 3; w < 13; w++) if (model.warps[w].state == MW_DONE) issued--;
  $display("INFO %0d of 30 SFU micro-ops issued with the SFU port refusing", issued);
  if (issued != UNIT_COLL_CAP + 1)
    fail($sformatf(
         "stall: %0d SFU micro-ops issued while the port refused, expected %0d in collectors and one offered",
         issued,
         UNIT_COLL_CAP
         ));
  expect_stall_phase("SFU micro-ops over the cap of refused SFU micro-ops", STALL_COLLECTOR);

  release_port(sfu_port);
  fe.gap[1] = 0;
  launch(13, bar_then_work(13, 10), '1, 0, 2);
  wait_finished();
  wait_idle();

  // Busy phase: causes 4 and 5 are only bounded here
  sfu_port.lat_max   = 20;
  lsu_port.lat_max   = 30;
  lsu_port.ready_pct = 60;
  start_clean();
  for (int w = 0; w < 4; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 30; i++) begin
      void'(b.alu(ALU_ADD, 8, 2 + i % 6, 3));
      void'(b.fma(9, 8, 4, 5));
      void'(b.sfu(SFU_MIX, 10, 9));
      void'(b.load(11, 1, 32 * (i % 4)));
      void'(b.store(1, 10, 32 * (i % 4)));
    end
    b.dump_and_exit(1, 0, 12);
    launch(w, b.prog);
  end
  wait_finished();
  wait_idle();
  read_counters(value, at);
  check_sum("busy phase", value, at, STALL_IDLE);
  $display("INFO busy phase: cycles %0d issue %0d stalls %0d %0d %0d %0d %0d %0d", value[CNT_CYCLE],
           value[CNT_ISSUE], value[0], value[1], value[2], value[3], value[4], value[5]);
  if (value[CNT_ISSUE] != 32'(trace_count))
    fail($sformatf("stall: ISSUE_COUNT %0d, %0d micro-ops traced", value[CNT_ISSUE], trace_count));
  if (value[STALL_WAIT] != 0) fail("stall: cause 1 counted with no warp at a barrier");
  // Every lag cycle holds back a micro-op that issues later
  if (value[STALL_PIPELINE] > value[CNT_ISSUE])
    fail($sformatf(
         "stall: cause 5 counted %0d cycles for %0d issues", value[STALL_PIPELINE], value[CNT_ISSUE]
         ));
  final_checks();
endtask

// POLICY write placed around a pick where both policies differ
// Warps 0 and 1 each issue an ALU producer, back to back, then a micro-op
// that depends on it and independent work. The first dependent (warp X) can
// issue at its result cycle plus 2 (cycle T) and the other (warp Y) at T + 1.
// At T + 1 both are ready and X issued last, so greedy-then-oldest keeps X
// and round-robin picks Y.
task automatic policy_round(int old_policy, int new_policy, int offset);
  cws_program full[2];
  int unsigned producer_pc;
  int disp_warp[$];
  longint disp_cycle[$];
  int trace_warp[$];
  int unsigned trace_pc[$];
  longint trace_cycle[$];
  longint start, target, access, t;
  logic [31:0] data;
  bit err, stop;
  int expected_warp, seen_at_t, seen_after;
  int unsigned seen_pc_t, seen_pc_after;
  apb_write(ADDR_POLICY, old_policy);
  for (int w = 0; w < 2; w++) begin
    cws_builder b = new();
    prologue(b, w, 8);
    producer_pc = b.pc;
    void'(b.alu(ALU_ADDI, 8, 2, -1, -1, 32'h11 + w));
    void'(b.alu(ALU_ADD, 9, 8, 3));
    for (int i = 0; i < 8; i++) void'(b.alu(ALU_ADD, 10 + i % 6, 4 + i % 4, 5));
    b.dump_and_exit(1, 0, 16);
    full[w]   = b.prog;
    fe.gap[w] = HOLD;
    launch(w, full[w], '1, w, 1, w * 4, 2);
    fe.set_program(w, program_head(full[w], 0, producer_pc));
    fe.gap[w] = 0;
  end
  wait_quiet();

  // Trace recorder
  stop = 0;
  fork
    while (!stop) begin
      @(negedge clk);
      #1;
      if (trace_valid === 1'b1) begin
        trace_warp.push_back(int'(trace.warp));
        trace_pc.push_back(trace.pc);
        trace_cycle.push_back(cycle);
      end
    end
  join_none

  // Both producers go out, then the write is placed on T or T + 1
  fe.set_program(0, full[0]);
  fe.set_program(1, full[1]);
  start = cycle;
  while (disp_warp.size() < 2) begin
    @(negedge clk);
    #1;
    if (alu_valid === 1'b1 && alu_disp.pc == producer_pc) begin
      disp_warp.push_back(int'(alu_disp.warp));
      disp_cycle.push_back(cycle);
    end
    if (cycle - start > 500) begin
      fail("policy: producers never dispatched");
      end_test();
    end
  end
  if (disp_cycle[1] != disp_cycle[0] + 1)
    fail($sformatf(
         "policy: producers dispatched in cycles %0d and %0d, the test needs them back to back",
         disp_cycle[0],
         disp_cycle[1]
         ));
  t = disp_cycle[0] + SPEC_ALU_LATENCY + 2;
  policy_split_cycle = t + 1;
  target = t + offset;
  wait_cycles(int'(target - cycle - 2));
  apb_access(1, ADDR_POLICY, new_policy, 4'hF, data, err, access);
  if (err !== 1'b0 || access != target)
    fail($sformatf("policy: POLICY write in cycle %0d error %0b, meant for %0d", access, err, target
         ));
  wait_cycles(4);
  stop = 1;

  // Picks at T and T + 1
  seen_at_t = -1;
  seen_after = -1;
  foreach (trace_cycle[i]) begin
    if (trace_cycle[i] == t) begin
      seen_at_t = trace_warp[i];
      seen_pc_t = trace_pc[i];
    end
    if (trace_cycle[i] == t + 1) begin
      seen_after = trace_warp[i];
      seen_pc_after = trace_pc[i];
    end
    if (trace_cycle[i] > disp_cycle[0] - 2 && trace_cycle[i] < t)
      fail($sformatf(
           "policy: warp %0d issued pc %0d in cycle %0d, between the producers and T",
           trace_warp[i],
           trace_pc[i],
           trace_cycle[i]
           ));
  end
  if (seen_at_t != disp_warp[0] || seen_pc_t != producer_pc + 1)
    fail($sformatf(
         "policy: cycle %0d issued warp %0d pc %0d, expected the dependent of warp %0d (pc %0d)",
         t,
         seen_at_t,
         seen_pc_t,
         disp_warp[0],
         producer_pc + 1
         ));
  // The pick in the access cycle keeps the old policy
  expected_warp = ((offset == 0 ? new_policy : old_policy) == POLICY_GTO) ? disp_warp[0] : disp_warp[1];
  $display(
      "INFO policy %0d to %0d written in cycle %0d: cycle %0d issued warp %0d, cycle %0d warp %0d",
      old_policy, new_policy, access, t, seen_at_t, t + 1, seen_after);
  if (seen_after != expected_warp
      || seen_pc_after != (expected_warp == disp_warp[0] ? producer_pc + 2 : producer_pc + 1))
    fail($sformatf(
         "policy: %0d to %0d written in cycle %0d, cycle %0d issued warp %0d pc %0d, expected warp %0d",
         old_policy,
         new_policy,
         access,
         t + 1,
         seen_after,
         seen_pc_after,
         expected_warp
         ));
  apb_expect(ADDR_POLICY, new_policy, 32'h1);
  wait_finished();
  wait_idle();
endtask

task automatic test_policy_timing();
  start_clean();
  for (int old_policy = 0; old_policy < 2; old_policy++) begin
    for (int offset = 0; offset < 2; offset++) policy_round(old_policy, 1 - old_policy, offset);
  end
  final_checks();
endtask

// WARP_STATUS with warps active, waiting, draining after EXIT and after a fault
// In the barrier build an EXIT is dispatched only after the warp's loads
// have returned, so the warp that drains after EXIT holds an SFU result
// there instead of a load.
task automatic test_warp_status();
  cws_builder b;
  uop_t bad;
  int unsigned fault_pc;
  longint start;
  lsu_port.lat_min = HOLD;
  lsu_port.lat_max = HOLD;
  sfu_port.lat_min = HOLD;
  sfu_port.lat_max = HOLD;
  start_clean();
  fe.gap[0] = HOLD;
  launch(0, perf_kernel(0, 0, 20));
  launch(1, bar_then_work(1, 10), '1, 1, 2);
  b = new();
  prologue(b, 2, 8);
  if (BUILD == DIV_BARRIER) void'(b.sfu(SFU_MIX, 8, 2));
  else void'(b.load(8, 1, 0));
  void'(b.exit_op());
  launch(2, b.prog);
  b = new();
  prologue(b, 3, 8);
  void'(b.load(8, 1, 0));
  bad = make_op(UNIT_ALU, ALU_ADD, 9, 2, 3);
  bad.unit = 3'd7;
  fault_pc = b.emit(bad);
  void'(b.exit_op());
  launch(3, b.prog);
  start = cycle;
  while (lsu_port.accepted + sfu_port.accepted < 2 || model.warps[1].state != MW_WAITING
         || model.warps[2].state != MW_DONE || model.warps[3].state != MW_DONE
         || model.warps[2].expected.size() > 0 || model.warps[3].expected.size() > 0)
    wait_limit(start, 3000, "warps never reached their states");
  wait_quiet();
  apb_expect(ADDR_WARP_STATUS,
             (32'(WARP_DRAINING) << 6) | (32'(WARP_DRAINING) << 4)
             | (32'(WARP_WAITING) << 2) | WARP_ACTIVE);
  apb_expect(ADDR_FAULT_STATUS, (FAULT_BAD_UNIT << 8) | (3 << 4) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, fault_pc);
  // The results return, the two draining warps go idle
  release_port(lsu_port);
  release_port(sfu_port);
  wait_idle(4'b1100);
  apb_expect(ADDR_WARP_STATUS, (32'(WARP_WAITING) << 2) | WARP_ACTIVE);
  fe.gap[0] = 0;
  launch(4, bar_then_work(4, 10), '1, 1, 2);
  final_checks();
endtask

// FAULT_COUNT over several faults, first fault kept, clear of all three registers
function automatic cws_program faulting(int w, int kind, output int unsigned pc, output int cause);
  cws_builder b = new();
  uop_t u;
  prologue(b, w, 8);
  case (kind)
    0: begin
      u = make_op(UNIT_ALU, ALU_ADD, 9, 2, 3);
      u.unit = 3'd6;
      pc = b.emit(u);
      cause = FAULT_BAD_UNIT;
    end
    1: begin
      pc = b.emit(make_op(UNIT_CTRL, 9, -1));
      cause = FAULT_BAD_CTRL;
    end
    2: begin
      pc = b.alu(ALU_ADD, 9, 2, 40);
      cause = FAULT_REG_RANGE;
    end
    3: begin
      if (BUILD == DIV_BARRIER) begin
        pc = clash_code(b);
        cause = FAULT_BARRIER_CLASH;
      end else begin
        pc = b.sync();
        cause = FAULT_STACK_UNDER;
      end
    end
    default: begin
      if (BUILD == DIV_BARRIER) begin
        pc = deadlock_code(b);
        void'(b.exit_op());
        cause = FAULT_DEADLOCK;
        return b.prog;
      end
      lane_bit(b, 8, 0, 9);
      void'(b.bra(8, b.pc + 2));
      void'(b.exit_op());
      pc = b.sync();
      cause = FAULT_ORPHAN_SYNC;
    end
  endcase
  void'(b.exit_op());
  return b.prog;
endfunction

task automatic test_fault_count();
  int unsigned pc, first_pc;
  int cause, first_cause;
  start_clean();
  for (int k = 0; k < 5; k++) begin
    launch(4 + k, faulting(4 + k, k, pc, cause));
    if (k == 0) begin
      first_pc = pc;
      first_cause = cause;
    end
    wait_finished();
    wait_idle();
    apb_expect(ADDR_FAULT_STATUS, (first_cause << 8) | (4 << 4) | 1, 32'h0000_0FF1);
    apb_expect(ADDR_FAULT_PC, first_pc);
    apb_expect(ADDR_FAULT_COUNT, k + 1);
  end
  // Writing 0 leaves the status, writing 1 clears all three
  apb_write(ADDR_FAULT_STATUS, 32'hFFFF_FFFE);
  apb_expect(ADDR_FAULT_STATUS, (first_cause << 8) | (4 << 4) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_COUNT, 5);
  apb_write(ADDR_FAULT_STATUS, 1);
  apb_expect(ADDR_FAULT_STATUS, 0);
  apb_expect(ADDR_FAULT_PC, 0);
  apb_expect(ADDR_FAULT_COUNT, 0);
  // Counting starts again with the next fault as the first
  for (int k = 0; k < 2; k++) begin
    launch(10 + k, faulting(10 + k, 2 - 2 * k, pc, cause));
    if (k == 0) begin
      first_pc = pc;
      first_cause = cause;
    end
    wait_finished();
    wait_idle();
  end
  apb_expect(ADDR_FAULT_STATUS, (first_cause << 8) | (10 << 4) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, first_pc);
  apb_expect(ADDR_FAULT_COUNT, 2);
  apb_write(ADDR_FAULT_STATUS, 1);
  apb_expect(ADDR_FAULT_COUNT, 0);
  final_checks();
endtask

// LAUNCH_ERR keeps the first refusal over later refusals and accepted launches
task automatic test_launch_err_first();
  cws_program p0 = perf_kernel(0, 0, 20);
  start_clean();
  fe.gap[0] = HOLD;
  launch(0, p0, '1, 0, 1);
  launch(0, p0, '1, 0, 1);
  launch(3, perf_kernel(3, 0, 20), '1, 3, 1, 60, 8);
  launch(4, perf_kernel(4, 0, 20), '1, 4, 1);
  launch(5, perf_kernel(5, 0, 20), '1, 5, 0);
  apb_write(ADDR_LAUNCH_ERR, 32'hFFFF_FFFE);
  apb_expect(ADDR_LAUNCH_ERR, (32'(LERR_BUSY) << 4) | 1, 32'h0000_0FF1);
  clear_launch_err();
  launch(6, perf_kernel(6, 0, 20), '1, 0, 1);
  launch(0, p0, '1, 0, 1);
  launch(7, perf_kernel(7, 0, 20), '1, 7, 1, 0, 33);
  apb_expect(ADDR_LAUNCH_ERR, (6 << 8) | (32'(LERR_CTA_FULL) << 4) | 1, 32'h0000_0FF1);
  clear_launch_err();
  fe.gap[0] = 0;
  final_checks();
endtask

// Control opcodes of the other build fault at issue, alone and on one path of a region
task automatic test_other_build_ctrl();
  logic [7:0] ops[2] = '{CTRL_BSSY, CTRL_BSYNC};
  cws_builder b;
  cws_region region;
  int unsigned at;
  if (BUILD == DIV_BARRIER) begin
    ops[0] = CTRL_SSY;
    ops[1] = CTRL_SYNC;
  end
  start_clean();
  for (int k = 0; k < 2; k++) begin
    b = new();
    prologue(b, k, 8);
    void'(b.alu(ALU_ADD, 8, 2, 3));
    at = b.emit(make_op(UNIT_CTRL, ops[k], -1));
    void'(b.exit_op());
    expect_fault(k, b.prog, FAULT_BAD_CTRL, at, 1);
  end
  // The odd lanes take the branch and run first in both builds
  for (int k = 0; k < 2; k++) begin
    b = new();
    prologue(b, 2 + k, 8);
    lane_bit(b, 8, 0, 9);
    region = b.if_begin(8, 0);
    void'(b.alu(ALU_ADD, 10, 2, 3));
    b.if_else(region);
    void'(b.alu(ALU_ADD, 11, 2, 3));
    at = b.emit(make_op(UNIT_CTRL, ops[k], -1));
    b.if_end(region);
    b.dump_and_exit(1, 0, 12);
    expect_fault(2 + k, b.prog, FAULT_BAD_CTRL, at, 1);
  end
  final_checks();
endtask

// One process per test keeps each simulator function small
string test_names[] = '{
    "smoke",
    "fma_three_sources_one_bank",
    "war_stalled_collector",
    "nested_divergence_full_depth",
    "partial_exit_divergent",
    "cta_barrier_diverged",
    "perf_alu",
    "perf_fma",
    "perf_latency",
    "gto_back_to_back_issue",
    "rr_issue_bound",
    "policy_switch",
    "launch_refusals",
    "fault_full_buffer_relaunch",
    "cta_release_with_fault_and_branch",
    "cta_partial_launch",
    "read_after_writeback_busy_bank",
    "lsu_order_bank_conflict",
    "bar_store_visibility",
    "bar_after_store_lsu_stalled",
    "reuse_stale_after_write",
    "reuse_after_relaunch",
    "r255_sources_and_destination",
    "load_under_alu_stream_one_bank",
    "lsu_long_backpressure",
    "stack_overflow_fault",
    "loop_varying_trip_counts",
    "fault_with_work_in_flight",
    "fault_causes_and_status",
    "cta_barrier_after_fault",
    "reset_with_loads_in_flight",
    "apb_regs",
    "divergent_loads_and_sfu",
    "random",
    "random_long",
    "launch_burst",
    "waw_variable_latency",
    "perf_mixed_alu_fma",
    "perf_divergent",
    "stall_causes",
    "policy_switch_timing",
    "warp_status_states",
    "fault_count_and_clear",
    "launch_err_first_cause",
    "other_build_ctrl_faults"
};

initial begin
  wait (tests_started);
  if (test_name == "smoke") begin
    test_smoke();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "fma_three_sources_one_bank") begin
    test_fma_one_bank();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "war_stalled_collector") begin
    test_war_stalled();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "nested_divergence_full_depth") begin
    test_nested_div();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "partial_exit_divergent") begin
    test_partial_exit();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "cta_barrier_diverged") begin
    test_bar_diverged();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "perf_alu") begin
    test_perf_rate(0);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "perf_fma") begin
    test_perf_rate(1);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "perf_latency") begin
    test_perf_latency();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "gto_back_to_back_issue") begin
    test_gto_back_to_back();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "rr_issue_bound") begin
    test_rr_bound();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "policy_switch") begin
    test_policy_switch();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "launch_refusals") begin
    test_launch_refusal();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "fault_full_buffer_relaunch") begin
    test_fault_relaunch();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "cta_release_with_fault_and_branch") begin
    test_events16();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "cta_partial_launch") begin
    test_cta_partial_launch();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "read_after_writeback_busy_bank") begin
    test_dep_after_wb();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "lsu_order_bank_conflict") begin
    test_store_load_conflict();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "bar_store_visibility") begin
    run_mem_order(100);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "bar_after_store_lsu_stalled") begin
    run_mem_order(10);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "reuse_stale_after_write") begin
    test_reuse_war();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "reuse_after_relaunch") begin
    test_reuse_relaunch();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "r255_sources_and_destination") begin
    test_r255();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "load_under_alu_stream_one_bank") begin
    test_load_bound();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "lsu_long_backpressure") begin
    test_lsu_backpressure();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "stack_overflow_fault") begin
    test_div_overflow();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "loop_varying_trip_counts") begin
    test_loop_exit();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "fault_with_work_in_flight") begin
    test_fault_inflight();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "fault_causes_and_status") begin
    test_fault_causes();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "cta_barrier_after_fault") begin
    test_fault_in_cta();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "reset_with_loads_in_flight") begin
    test_reset_mid();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "apb_regs") begin
    test_apb_regs();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "divergent_loads_and_sfu") begin
    test_div_mem();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "random") begin
    test_random(120);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "random_long") begin
    test_random(400);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "launch_burst") begin
    test_launch_burst();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "waw_variable_latency") begin
    test_waw_var();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "perf_mixed_alu_fma") begin
    test_perf_mixed();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "perf_divergent") begin
    test_perf_divergent();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "stall_causes") begin
    test_stall_causes();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "policy_switch_timing") begin
    test_policy_timing();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "warp_status_states") begin
    test_warp_status();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "fault_count_and_clear") begin
    test_fault_count();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "launch_err_first_cause") begin
    test_launch_err_first();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "other_build_ctrl_faults") begin
    test_other_build_ctrl();
    end_test();
  end
end
