// Top-level testbench of the issue stage

module tb_top;
  import cws_pkg::*;
  import cws_ref_model_pkg::*;
  import cws_tb_pkg::*;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Block ports
  logic                       uop_valid;
  logic      [    WARP_W-1:0] uop_warp;
  uop_t                       uop;
  logic      [ NUM_WARPS-1:0] uop_ready;
  logic                       event_valid;
  event_t                     event_out;
  logic                       alu_valid;
  disp_t                      alu_disp;
  operands_t                  alu_operands;
  logic                       alu_result_valid;
  logic      [    WARP_W-1:0] alu_result_warp;
  logic      [     REG_W-1:0] alu_result_dst;
  row_data_t                  alu_result_data;
  logic                       fma_valid;
  disp_t                      fma_disp;
  operands_t                  fma_operands;
  logic                       fma_result_valid;
  logic      [    WARP_W-1:0] fma_result_warp;
  logic      [     REG_W-1:0] fma_result_dst;
  row_data_t                  fma_result_data;
  logic                       sfu_valid;
  logic                       sfu_ready;
  disp_t                      sfu_disp;
  operands_t                  sfu_operands;
  logic                       sfu_result_valid;
  logic                       sfu_result_ready;
  vres_t                      sfu_result;
  row_data_t                  sfu_result_data;
  logic                       lsu_valid;
  logic                       lsu_ready;
  disp_t                      lsu_disp;
  operands_t                  lsu_operands;
  logic                       lsu_result_valid;
  logic                       lsu_result_ready;
  vres_t                      lsu_result;
  row_data_t                  lsu_result_data;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic      [APB_ADDR_W-1:0] paddr;
  logic      [APB_DATA_W-1:0] pwdata;
  logic      [           3:0] pstrb;
  logic      [           2:0] pprot;
  logic                       pready;
  logic      [APB_DATA_W-1:0] prdata;
  logic                       pslverr;
  logic                       trace_valid;
  trace_t                     trace;

  cws_top #(
      .DIVERGENCE(DIV_STACK)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_uop_valid       (uop_valid),
      .i_uop_warp        (uop_warp),
      .i_uop             (uop),
      .o_uop_ready       (uop_ready),
      .o_event_valid     (event_valid),
      .o_event           (event_out),
      .o_alu_valid       (alu_valid),
      .o_alu             (alu_disp),
      .o_alu_operands    (alu_operands),
      .i_alu_result_valid(alu_result_valid),
      .i_alu_result_warp (alu_result_warp),
      .i_alu_result_dst  (alu_result_dst),
      .i_alu_result_data (alu_result_data),
      .o_fma_valid       (fma_valid),
      .o_fma             (fma_disp),
      .o_fma_operands    (fma_operands),
      .i_fma_result_valid(fma_result_valid),
      .i_fma_result_warp (fma_result_warp),
      .i_fma_result_dst  (fma_result_dst),
      .i_fma_result_data (fma_result_data),
      .o_sfu_valid       (sfu_valid),
      .i_sfu_ready       (sfu_ready),
      .o_sfu             (sfu_disp),
      .o_sfu_operands    (sfu_operands),
      .i_sfu_result_valid(sfu_result_valid),
      .o_sfu_result_ready(sfu_result_ready),
      .i_sfu_result      (sfu_result),
      .i_sfu_result_data (sfu_result_data),
      .o_lsu_valid       (lsu_valid),
      .i_lsu_ready       (lsu_ready),
      .o_lsu             (lsu_disp),
      .o_lsu_operands    (lsu_operands),
      .i_lsu_result_valid(lsu_result_valid),
      .o_lsu_result_ready(lsu_result_ready),
      .i_lsu_result      (lsu_result),
      .i_lsu_result_data (lsu_result_data),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .o_trace_valid     (trace_valid),
      .o_trace           (trace)
  );

  // Environment
  cws_rng        rng;
  cws_ref_model  model;
  cws_frontend   fe;
  cws_fixed_port alu_port;
  cws_fixed_port fma_port;
  cws_var_port   sfu_port;
  cws_var_port   lsu_port;

  string         test_name;
  int unsigned   seed;
  longint        cycle;
  longint        reset_end_cycle;
  int            error_count;
  longint        watchdog_limit;
  bit            env_ready;
  bit            rst_prev;
  bit            force_fill;
  bit            tests_started;
  bit            verbose;

  // Issue statistics
  longint        trace_count;
  longint        trace_count_warp  [NUM_WARPS];
  longint        last_issue_index  [NUM_WARPS];
  longint        max_issue_gap     [NUM_WARPS];
  longint        last_trace_cycle;
  int            last_trace_warp;
  longint        back_to_back;
  bit            gap_window;
  longint        latency_sum;
  longint        latency_count;
  int            latency_max;
  int            latency_min;
  longint        latency_pc_limit;
  string         latency_worst;

  // SFU and LSU hold checks
  bit            sfu_wait;
  disp_t         sfu_wait_disp;
  bit            lsu_wait;
  disp_t         lsu_wait_disp;

  // Events seen, for tests that watch them
  event_t        event_log         [        $];
  longint        event_cycle_log   [        $];

  // Launch error bookkeeping
  bit            launch_err_sticky;
  int            launch_err_cause;
  int            launch_err_warp;

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= 30) $display("ERROR: [%0d] %s", cycle, msg);
  endfunction

  // Checks of one dispatch against the model record
  function automatic cws_ref_op check_dispatch(int unit, disp_t d, operands_t ops);
    cws_ref_op op;
    bit lsu_order_ok;
    int w = int'(d.warp);
    op = model.take_dispatch(w, d.pc, lsu_order_ok);
    if (op == null) begin
      fail($sformatf("dispatch: unit %0d warp %0d pc %0d matches no issued micro-op", unit, w, d.pc
           ));
      return null;
    end
    if (d.pc < latency_pc_limit) begin
      latency_sum += cycle - op.issue_cycle;
      latency_count++;
      if (cycle - op.issue_cycle > latency_max) begin
        latency_max = int'(cycle - op.issue_cycle);
        latency_worst = $sformatf(
            "warp %0d pc %0d unit %0d issued %0d dispatched %0d",
            w,
            d.pc,
            unit,
            op.issue_cycle,
            cycle
        );
      end
      if (cycle - op.issue_cycle < latency_min) latency_min = int'(cycle - op.issue_cycle);
    end
    if (!lsu_order_ok)
      fail($sformatf("dispatch: warp %0d LSU pc %0d sent before an older LSU micro-op", w, d.pc));
    if (int'(op.uop.unit) != unit)
      fail($sformatf(
           "dispatch: warp %0d pc %0d on unit %0d, micro-op is for unit %0d",
           w,
           d.pc,
           unit,
           op.uop.unit
           ));
    if (d.opcode != op.uop.opcode || d.imm != op.uop.imm || d.mask != op.mask
        || d.dst_en != op.dst_write || (op.dst_write && d.dst != op.uop.dst))
      fail($sformatf(
           "dispatch: warp %0d pc %0d header op %0h imm %08h dst %0d/%0d mask %08h, expected op %0h imm %08h dst %0d/%0d mask %08h",
           w,
           d.pc,
           d.opcode,
           d.imm,
           d.dst_en,
           d.dst,
           d.mask,
           op.uop.opcode,
           op.uop.imm,
           op.dst_write,
           op.uop.dst,
           op.mask
           ));
    for (int i = 0; i < NUM_SRCS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (op.mask[l] && op.opknown[i][l] && ops[i][l] !== op.opval[i][l]) begin
          fail($sformatf(
               "dispatch: warp %0d pc %0d source %0d (R%0d) lane %0d is %08h, expected %08h",
               w,
               d.pc,
               i,
               op.uop.src[i],
               l,
               ops[i][l],
               op.opval[i][l]
               ));
          break;
        end
      end
    end
    return op;
  endfunction

  // Sampling at the clock edge
  always @(posedge clk) begin
    if (env_ready) monitor();
  end

  task automatic monitor();
    int dispatches = 0;
    cws_ref_op op;
    if (!rst_n) begin
      if (uop_ready !== '0 || sfu_result_ready !== 1'b0 || lsu_result_ready !== 1'b0
          || pready !== 1'b0)
        fail("reset: a ready output is high during reset");
      if (!rst_prev && (alu_valid !== 1'b0 || fma_valid !== 1'b0 || sfu_valid !== 1'b0
          || lsu_valid !== 1'b0 || event_valid !== 1'b0 || trace_valid !== 1'b0))
        fail("reset: a valid output is high after the first edge in reset");
      rst_prev = 1'b0;
      cycle++;
      return;
    end
    rst_prev = 1'b1;

    if (verbose)
      $display(
          "CYCLE %0d trace %b w%0d pc %0d fill %b w%0d pc %0d ready %04h event %b",
          cycle,
          trace_valid,
          trace.warp,
          trace.pc,
          uop_valid,
          uop_warp,
          uop.pc,
          uop_ready,
          event_valid
      );

    // Issue trace
    if (trace_valid === 1'b1) begin
      int w = int'(trace.warp);
      op = model.step_issue(w, trace.pc, trace.mask, cycle);
      fe.on_issue(w);
      if (last_trace_cycle == cycle - 1 && last_trace_warp == w) back_to_back++;
      if (gap_window && last_issue_index[w] >= 0
          && trace_count - last_issue_index[w] > max_issue_gap[w])
        max_issue_gap[w] = trace_count - last_issue_index[w];
      last_issue_index[w] = trace_count;
      last_trace_cycle = cycle;
      last_trace_warp = w;
      trace_count++;
      trace_count_warp[w]++;
    end else if (trace_valid !== 1'b0) fail("trace: o_trace_valid is unknown");

    // Dispatch ports
    if (alu_valid === 1'b1) begin
      dispatches++;
      void'(check_dispatch(UNIT_ALU, alu_disp, alu_operands));
      alu_port.dispatch(cycle, alu_disp, alu_operands);
    end
    if (fma_valid === 1'b1) begin
      dispatches++;
      void'(check_dispatch(UNIT_FMA, fma_disp, fma_operands));
      fma_port.dispatch(cycle, fma_disp, fma_operands);
    end
    if (sfu_valid === 1'b1) begin
      if (sfu_wait && sfu_disp !== sfu_wait_disp) fail("sfu: dispatch changed before it was taken");
      if (!sfu_wait) dispatches++;
      if (sfu_ready) begin
        op = check_dispatch(UNIT_SFU, sfu_disp, sfu_operands);
        sfu_port.accept(cycle, sfu_disp, sfu_operands, op);
        sfu_wait = 1'b0;
      end else begin
        sfu_wait = 1'b1;
        sfu_wait_disp = sfu_disp;
      end
    end else if (sfu_wait) fail("sfu: dispatch withdrawn before it was taken");
    if (lsu_valid === 1'b1) begin
      if (lsu_wait && lsu_disp !== lsu_wait_disp) fail("lsu: dispatch changed before it was taken");
      if (!lsu_wait) dispatches++;
      if (lsu_ready) begin
        op = check_dispatch(UNIT_LSU, lsu_disp, lsu_operands);
        lsu_port.accept(cycle, lsu_disp, lsu_operands, op);
        lsu_wait = 1'b0;
      end else begin
        lsu_wait = 1'b1;
        lsu_wait_disp = lsu_disp;
      end
    end else if (lsu_wait) fail("lsu: dispatch withdrawn before it was taken");
    if (dispatches > 1) fail($sformatf("dispatch: %0d dispatches in one cycle", dispatches));

    // Variable-latency results
    if (sfu_result_valid && sfu_result_ready === 1'b1) sfu_port.result_taken();
    if (lsu_result_valid && lsu_result_ready === 1'b1) lsu_port.result_taken();

    // Fill
    if (uop_valid && uop_ready[uop_warp] === 1'b1) fe.on_taken(int'(uop_warp), uop);

    // Events
    if (event_valid === 1'b1) begin
      string msg = model.check_event(event_out);
      if (msg != "") fail(msg);
      fe.on_event(event_out);
      event_log.push_back(event_out);
      event_cycle_log.push_back(cycle);
    end else if (event_valid !== 1'b0) fail("event: o_event_valid is unknown");

    while (model.errors.size() > 0) fail(model.errors.pop_front());
    while (lsu_port.errors.size() > 0) fail(lsu_port.errors.pop_front());
    cycle++;
  endtask

  // Driving in the middle of the cycle
  always @(negedge clk) begin
    if (env_ready) drive();
  end

  task automatic drive();
    fixed_result_t r;
    if (!rst_n) begin
      uop_valid <= 1'b0;
      alu_result_valid <= 1'b0;
      fma_result_valid <= 1'b0;
      sfu_result_valid <= 1'b0;
      lsu_result_valid <= 1'b0;
      sfu_ready <= 1'b0;
      lsu_ready <= 1'b0;
      return;
    end

    fe.choose(uop_ready);
    if (force_fill && !fe.drive_valid) begin
      uop_valid <= 1'b1;
      uop_warp <= '0;
      uop <= uop_blank();
    end else begin
      uop_valid <= fe.drive_valid;
      uop_warp <= WARP_W'(fe.drive_warp);
      uop <= fe.drive_uop;
    end

    alu_result_valid <= 1'b0;
    if (alu_port.due(cycle, r)) begin
      alu_result_valid <= 1'b1;
      alu_result_warp  <= WARP_W'(r.warp);
      alu_result_dst   <= REG_W'(r.dst);
      for (int l = 0; l < NUM_LANES; l++) alu_result_data[l] <= r.data[l];
    end
    fma_result_valid <= 1'b0;
    if (fma_port.due(cycle, r)) begin
      fma_result_valid <= 1'b1;
      fma_result_warp  <= WARP_W'(r.warp);
      fma_result_dst   <= REG_W'(r.dst);
      for (int l = 0; l < NUM_LANES; l++) fma_result_data[l] <= r.data[l];
    end

    sfu_port.tick(cycle);
    sfu_ready <= sfu_port.drive_ready;
    sfu_result_valid <= sfu_port.drive_result_valid;
    sfu_result <= sfu_port.drive_result;
    sfu_result_data <= sfu_port.drive_data;
    lsu_port.tick(cycle);
    lsu_ready <= lsu_port.drive_ready;
    lsu_result_valid <= lsu_port.drive_result_valid;
    lsu_result <= lsu_port.drive_result;
    lsu_result_data <= lsu_port.drive_data;
  endtask

  // Reset of the block and every model with it
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(negedge clk);
    model.reset();
    fe.reset();
    alu_port.reset();
    fma_port.reset();
    sfu_port.reset();
    lsu_port.reset();
    sfu_wait = 1'b0;
    lsu_wait = 1'b0;
    launch_err_sticky = 0;
    rst_n <= 1'b1;
    reset_end_cycle = cycle;
  endtask

  // APB access (one setup cycle, then access cycles until PREADY)
  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                            logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output longint access_cycle);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'b0000;
    @(negedge clk);
    penable <= 1'b1;
    forever begin
      #1;
      if (pready === 1'b1) break;
      @(negedge clk);
    end
    rdata = prdata;
    err = pslverr;
    access_cycle = cycle;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    longint c;
    apb_access(1, addr, data, strb, rdata, err, c);
    if (err !== expect_err)
      fail($sformatf("apb: write %03h PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    bit err;
    longint c;
    apb_access(0, addr, 0, 4'h0, data, err, c);
    if (err !== expect_err)
      fail($sformatf("apb: read %03h PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic apb_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] value,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf(
           "apb: register %03h reads %08h, expected %08h (mask %08h)", addr, data, value, mask));
  endtask

  // Launch through the registers, checked against the model
  task automatic launch(int w, cws_program p, lanes_t mask = '1, int cta = -1, int cta_warps = 1,
                        int base = -1, int size = 4, int unsigned pc = 0);
    logic [31:0] data;
    bit err;
    longint c;
    int cause;
    if (cta < 0) cta = w;
    if (base < 0) base = w * 4;
    fe.set_program(w, p);
    apb_write(ADDR_LAUNCH_PC, pc);
    apb_write(ADDR_LAUNCH_MASK, mask);
    apb_write(ADDR_LAUNCH_CFG, (cta_warps << 16) | (cta << 8) | w);
    apb_write(ADDR_LAUNCH_ALLOC, (size << 16) | base);
    cause = model.launch_check(w, cta, cta_warps, base, size);
    @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= ADDR_LAUNCH_CMD;
    pwdata <= 32'h1;
    pstrb <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    #1;
    if (pready !== 1'b1 || pslverr !== 1'b0) fail("apb: LAUNCH_CMD write not accepted cleanly");
    if (cause == LERR_NONE) void'(model.launch(w, pc, mask, cta, cta_warps, base, size, p));
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    if (cause != LERR_NONE && !launch_err_sticky) begin
      launch_err_sticky = 1;
      launch_err_cause  = cause;
      launch_err_warp   = w;
    end
    apb_read(ADDR_LAUNCH_ERR, data);
    if (data[0] !== launch_err_sticky
        || (launch_err_sticky && (data[6:4] != launch_err_cause || data[11:8] != launch_err_warp)))
      fail($sformatf(
           "launch: warp %0d LAUNCH_ERR reads %08h, expected valid %0b cause %0d warp %0d",
           w,
           data,
           launch_err_sticky,
           launch_err_cause,
           launch_err_warp
           ));
  endtask

  task automatic clear_launch_err();
    apb_write(ADDR_LAUNCH_ERR, 32'h1);
    launch_err_sticky = 0;
    apb_expect(ADDR_LAUNCH_ERR, 0, 32'h0000_0FF1);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait until the model has seen every warp finish and the ports are empty
  task automatic wait_finished(int limit = 200000);
    longint start = cycle;
    while (!(model.all_finished() && model.pending_dispatches() == 0 && sfu_port.idle()
             && lsu_port.idle())) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail("watchdog: warps did not finish");
        report_hang();
        end_test();
      end
    end
  endtask

  task automatic report_hang();
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (!model.warp_finished(w) || model.warps[w].pending.size() > 0)
        $display(
            "  warp %0d model state %s pc %0d active %08h events pending %0d undispatched %0d",
            w,
            model.warps[w].state.name(),
            model.warps[w].pc,
            model.warps[w].active,
            model.warps[w].expected.size(),
            model.warps[w].pending.size()
        );
    end
  endtask

  // Poll WARP_STATUS until the given warps are idle, then tell the model
  task automatic wait_idle(logic [NUM_WARPS-1:0] warps = '1, int limit = 5000);
    logic [31:0] data;
    longint start = cycle;
    forever begin
      bit all_idle = 1;
      apb_read(ADDR_WARP_STATUS, data);
      for (int w = 0; w < NUM_WARPS; w++) if (warps[w] && data[2*w+:2] != WARP_IDLE) all_idle = 0;
      if (all_idle) break;
      if (cycle - start > limit) begin
        fail($sformatf("watchdog: WARP_STATUS %08h never shows the warps idle", data));
        end_test();
      end
      wait_cycles(8);
    end
    for (int w = 0; w < NUM_WARPS; w++) if (warps[w] && model.warp_finished(w)) model.set_idle(w);
  endtask

  // Counter sum rule, read while every warp is idle
  task automatic check_counters();
    logic [31:0] cycles_a, issues, stalls[NUM_STALL_CAUSES];
    longint ca, cb;
    bit err;
    logic [31:0] sum;
    apb_access(0, ADDR_CYCLE_COUNT, 0, 0, cycles_a, err, ca);
    apb_read(ADDR_ISSUE_COUNT, issues);
    for (int k = 1; k < NUM_STALL_CAUSES; k++) apb_read(ADDR_STALL_BASE + 12'(4 * k), stalls[k]);
    apb_access(0, ADDR_STALL_BASE, 0, 0, stalls[0], err, cb);
    sum = issues + stalls[0];
    for (int k = 1; k < NUM_STALL_CAUSES; k++) sum += stalls[k];
    if (32'(cycles_a + (cb - ca)) !== sum)
      fail($sformatf(
           "counters: CYCLE_COUNT %0d (+%0d) but ISSUE %0d + stalls %0d %0d %0d %0d %0d %0d",
           cycles_a,
           cb - ca,
           issues,
           stalls[0],
           stalls[1],
           stalls[2],
           stalls[3],
           stalls[4],
           stalls[5]
           ));
  endtask

  // End-of-test checks shared by every test
  task automatic final_checks();
    wait_finished();
    wait_idle();
    foreach (model.mem[a]) begin
      if (!model.mem_unknown.exists(a) && lsu_port.mem_read(a) !== model.mem[a]) begin
        fail($sformatf(
             "memory: word %08h holds %08h, model expects %08h",
             a,
             lsu_port.mem_read(
                 a
             ),
             model.mem[a]
             ));
        break;
      end
    end
    for (int w = 0; w < NUM_WARPS; w++)
      if (model.warps[w].pending.size() != 0) fail($sformatf("warp %0d has undispatched work", w));
    check_counters();
  endtask

  task automatic end_test();
    while (model.errors.size() > 0) fail(model.errors.pop_front());
    while (lsu_port.errors.size() > 0) fail(lsu_port.errors.pop_front());
    $display("INFO cycles %0d issued %0d faults %0d fills %0d", cycle, model.total_issue,
             model.fault_count, fe.fills);
    if (error_count == 0) begin
      $display("PASS: %s", test_name);
      $finish;
    end else begin
      $display("FAIL: %s (%0d errors)", test_name, error_count);
      $fatal(1);
    end
  endtask

  // Watchdog
  initial begin
    watchdog_limit = 400000;
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) begin
        fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
        report_hang();
        end_test();
      end
    end
  end

  task automatic reset_stats();
    trace_count = 0;
    back_to_back = 0;
    last_trace_cycle = -10;
    last_trace_warp = -1;
    gap_window = 0;
    latency_sum = 0;
    latency_count = 0;
    latency_max = 0;
    latency_min = 1000;
    latency_pc_limit = 64'h7FFF_FFFF_FFFF_FFFF;
    for (int w = 0; w < NUM_WARPS; w++) begin
      trace_count_warp[w] = 0;
      last_issue_index[w] = -1;
      max_issue_gap[w] = 0;
    end
  endtask

  `include "cws_tb_tests.svh"

  // Test selection
  initial begin
    rst_n = 1'b0;
    uop_valid = 1'b0;
    uop_warp = '0;
    uop = '0;
    alu_result_valid = 1'b0;
    alu_result_warp = '0;
    alu_result_dst = '0;
    alu_result_data = '0;
    fma_result_valid = 1'b0;
    fma_result_warp = '0;
    fma_result_dst = '0;
    fma_result_data = '0;
    sfu_ready = 1'b0;
    sfu_result_valid = 1'b0;
    sfu_result = '0;
    sfu_result_data = '0;
    lsu_ready = 1'b0;
    lsu_result_valid = 1'b0;
    lsu_result = '0;
    lsu_result_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    error_count = 0;
    rst_prev = 1'b1;
    force_fill = 1'b0;
    tests_started = 1'b0;
    sfu_wait = 1'b0;
    lsu_wait = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(seed);
    model = new();
    fe = new(rng.next());
    alu_port = new(ALU_LATENCY, 0, rng.next());
    fma_port = new(FMA_LATENCY, 1, rng.next());
    sfu_port = new(0, rng.next());
    lsu_port = new(1, rng.next());
    reset_stats();
    env_ready = 1'b1;
    do_reset(5);
    if (!(test_name inside {test_names})) begin
      fail($sformatf("unknown test %s", test_name));
      end_test();
    end
    tests_started = 1'b1;
  end

endmodule
