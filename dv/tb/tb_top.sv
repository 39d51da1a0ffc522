// Top-level testbench of the issue stage

module tb_top;
  import cws_pkg::*;
  import cws_ref_model_pkg::*;
  import cws_tb_pkg::*;

  // Divergence build under test
`ifdef CWS_DIV_BARRIER
  localparam div_build_e BUILD = DIV_BARRIER;
`else
  localparam div_build_e BUILD = DIV_STACK;
`endif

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
  logic                       mma_valid;
  logic                       mma_ready;
  disp_t                      mma_disp;
  operands_t                  mma_operands;
  logic                       mma_result_valid;
  logic                       mma_result_ready;
  vres_t                      mma_result;
  row_data_t                  mma_result_data;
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
      .DIVERGENCE(BUILD)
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
      .o_mma_valid       (mma_valid),
      .i_mma_ready       (mma_ready),
      .o_mma             (mma_disp),
      .o_mma_operands    (mma_operands),
      .i_mma_result_valid(mma_result_valid),
      .o_mma_result_ready(mma_result_ready),
      .i_mma_result      (mma_result),
      .i_mma_result_data (mma_result_data),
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

  // Real load-store and MMA units in the attached build
`ifdef CWS_TB_ATTACHED
  `include "cws_tb_attach.svh"
  typedef cws_lsu_attached_port lsu_port_t;
`else
  typedef cws_var_port lsu_port_t;
`endif

  // MMA port model: the real matrix-multiply-accumulate unit in the attached build
`ifdef CWS_TB_ATTACHED
  typedef cws_mma_attached_port mma_port_t;
`else
  typedef cws_mma_model_port mma_port_t;
`endif

  // Environment
  cws_rng        rng;
  cws_ref_model  model;
  cws_frontend   fe;
  cws_fixed_port alu_port;
  cws_fixed_port fma_port;
  cws_var_port   sfu_port;
  lsu_port_t     lsu_port;
  mma_port_t     mma_port;
  cws_rng        noise_rng;
  bit            result_noise;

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
  bit            mma_wait;
  disp_t         mma_wait_disp;

  // Events seen, for tests that watch them
  event_t        event_log         [        $];
  longint        event_cycle_log   [        $];

  // Launch error bookkeeping
  bit            launch_err_sticky;
  int            launch_err_cause;
  int            launch_err_warp;

  // Cover point state
  // Pulses that come from the model are built in cover_next while the
  // monitor runs and reach the cover properties through cover_pulse, one
  // cycle later.
  typedef struct packed {
    logic                        branch_divergent_forward;
    logic                        branch_divergent_backward;
    logic                        branch_uniform_taken;
    logic                        branch_uniform_not_taken;
    logic                        branch_unconditional;
    logic                        branch_r255;
    logic                        stack_full;
    logic                        exit_partial;
    logic                        bar_before_cta_launched;
    logic                        release_by_arrival;
    logic                        release_by_exit;
    logic                        release_by_fault;
    logic                        sfu_result_overtakes;
    logic                        lsu_result_overtakes;
    logic                        sfu_held_long;
    logic                        lsu_held_long;
    logic                        mma_result_overtakes;
    logic                        mma_held_long;
    logic                        all_warps_issued_gto;
    logic                        all_warps_issued_rr;
    logic                        policy_write_on_split;
    logic                        policy_write_before_split;
    logic [NUM_STALL_CAUSES-1:0] stall_alone;
    logic [NUM_STALL_CAUSES-1:0] stall_over_lower;
    logic                        fault_clear_after_several;
    logic                        barrier_split;
    logic                        barrier_release_by_bsync;
    logic                        barrier_release_by_exit;
    logic                        barrier_yield;
    logic                        barrier_yield_same_pc;
    logic                        barrier_election_wrap;
    logic                        barrier_arrival_groups;
  } cover_pulse_t;

  // Held dispatch runs and event runs that count as long
  localparam int LONG_HOLD = 100;
  localparam int EVENT_BURST = NUM_WARPS - 2;

  cover_pulse_t                        cover_next;
  cover_pulse_t                        cover_pulse;
  cws_var_req                          sfu_outstanding    [$];
  cws_var_req                          lsu_outstanding    [$];
  cws_var_req                          mma_outstanding    [$];
  int                                  sfu_held_run;
  int                                  lsu_held_run;
  int                                  mma_held_run;
  policy_e                             policy_now;
  logic         [       NUM_WARPS-1:0] issuers;
  longint                              policy_split_cycle;
  bit                                  stall_phase_open;
  logic         [NUM_STALL_CAUSES-1:0] stall_read;
  logic         [NUM_STALL_CAUSES-1:0] stall_counted;
  logic         [NUM_STALL_CAUSES-1:0] stall_lower_held;
  logic         [                31:0] fault_count_seen;
  launch_err_e                         launch_refusal;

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
    // Every port gets whole rows, inactive lanes included
    for (int i = 0; i < NUM_SRCS; i++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (op.opknown[i][l] && ops[i][l] !== op.opval[i][l]) begin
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

  // Model view of a warp just before its traced micro-op steps the model
  typedef struct {
    bit     in_program;
    uop_t   uop;
    lanes_t active;
    lanes_t live;
    lanes_t taken;
    int     depth;
    int     cta;
    int     arrived;
    bit     cta_partial;
    bit     faulted;
  } issue_view_t;

  function automatic issue_view_t view_issue(int w, int unsigned pc);
    issue_view_t v;
    cws_ref_warp m = model.warps[w];
    v.in_program = m.state == MW_ACTIVE && m.prog != null && m.prog.has(pc);
    v.uop = v.in_program ? m.prog.get(pc) : uop_blank();
    v.active = m.active;
    v.live = m.live;
    v.taken = '0;
    if (v.uop.src_en[0] && v.uop.src[0] != ZERO_REG)
      for (int l = 0; l < NUM_LANES; l++) v.taken[l] = m.regs[v.uop.src[0]][l] != 0;
    v.taken &= v.active;
    v.depth = m.stack.size();
    v.cta = m.cta;
    v.arrived = model.ctas[m.cta].arrived;
    v.cta_partial = model.ctas[m.cta].launched < model.ctas[m.cta].expected;
    v.faulted = m.faulted;
    return v;
  endfunction

  // Branch kind, stack depth, partial EXIT and barrier release of one issue
  function automatic void cover_issue(int w, issue_view_t v);
    cws_ref_warp m = model.warps[w];
    bit is_ctrl = v.in_program && v.uop.unit == UNIT_CTRL;
    bit is_bar = is_ctrl && v.uop.opcode == CTRL_BAR;
    bit is_exit = is_ctrl && v.uop.opcode == CTRL_EXIT;
    // In the barrier build only the last group to reach BAR makes the warp arrive
    bit arrives = model.barrier ? m.note.arrival : is_bar;
    if (is_ctrl && v.uop.opcode == CTRL_BRA) begin
      if (!v.uop.src_en[0]) cover_next.branch_unconditional = 1'b1;
      else if (v.uop.src[0] == ZERO_REG) cover_next.branch_r255 = 1'b1;
      else if (v.taken == v.active) cover_next.branch_uniform_taken = 1'b1;
      else if (v.taken == '0) cover_next.branch_uniform_not_taken = 1'b1;
      else if (v.uop.target > v.uop.pc) cover_next.branch_divergent_forward = 1'b1;
      else cover_next.branch_divergent_backward = 1'b1;
    end
    if (v.depth < STACK_DEPTH && m.stack.size() == STACK_DEPTH) cover_next.stack_full = 1'b1;
    if (is_exit && (v.live & ~v.active) != '0) cover_next.exit_partial = 1'b1;
    if (is_bar && v.cta_partial) cover_next.bar_before_cta_launched = 1'b1;

    // A release clears the arrival count of the warp's CTA
    if (model.ctas[v.cta].arrived == 0 && (v.arrived > 0 || arrives)) begin
      if (arrives) cover_next.release_by_arrival = 1'b1;
      else if (m.faulted && !v.faulted) cover_next.release_by_fault = 1'b1;
      else if (is_exit) cover_next.release_by_exit = 1'b1;
    end

    // Regroups of the barrier build
    if (model.barrier) begin
      cover_next.barrier_split = m.note.split;
      cover_next.barrier_release_by_bsync = m.note.release_by_bsync;
      cover_next.barrier_release_by_exit = m.note.release_by_exit;
      cover_next.barrier_yield = m.note.yield;
      cover_next.barrier_yield_same_pc = m.note.yield_same_pc;
      cover_next.barrier_election_wrap = m.note.election_wrap;
      cover_next.barrier_arrival_groups = m.note.arrival_groups;
    end

    // Every warp issued since the last POLICY write or the last such round
    issuers[w] = 1'b1;
    if (&issuers) begin
      if (policy_now == POLICY_GTO) cover_next.all_warps_issued_gto = 1'b1;
      else cover_next.all_warps_issued_rr = 1'b1;
      issuers = '0;
    end
  endfunction

  // Retire a returned request and tell whether an older one is still out
  function automatic bit retire_sfu(cws_var_req req);
    foreach (sfu_outstanding[i]) begin
      if (sfu_outstanding[i] == req) begin
        sfu_outstanding.delete(i);
        return i > 0;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit retire_lsu(cws_var_req req);
    foreach (lsu_outstanding[i]) begin
      if (lsu_outstanding[i] == req) begin
        lsu_outstanding.delete(i);
        return i > 0;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit retire_mma(cws_var_req req);
    foreach (mma_outstanding[i]) begin
      if (mma_outstanding[i] == req) begin
        mma_outstanding.delete(i);
        return i > 0;
      end
    end
    return 1'b0;
  endfunction

  // Stall causes that the testbench sees present in this cycle
  // Bit 1 is a warp at a barrier, bit 2 an active warp with no micro-op
  // buffered, and bit 3 an active warp with micro-ops buffered while one of
  // its SFU or LSU results is still out.
  function automatic logic [NUM_STALL_CAUSES-1:0] stall_present();
    logic [NUM_STALL_CAUSES-1:0] present = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      bit result_out = 1'b0;
      foreach (sfu_outstanding[i]) if (int'(sfu_outstanding[i].disp.warp) == w) result_out = 1'b1;
      foreach (lsu_outstanding[i]) if (int'(lsu_outstanding[i].disp.warp) == w) result_out = 1'b1;
      foreach (mma_outstanding[i]) if (int'(mma_outstanding[i].disp.warp) == w) result_out = 1'b1;
      if (model.warps[w].state == MW_WAITING) present[STALL_WAIT] = 1'b1;
      if (model.warps[w].state == MW_ACTIVE) begin
        if (fe.buffered[w] == 0) present[STALL_EMPTY] = 1'b1;
        else if (result_out) present[STALL_SCOREBOARD] = 1'b1;
      end
    end
    return present;
  endfunction

  // Register accesses seen at the APB port
  function automatic void cover_apb();
    int k;
    if (!(psel && penable && pready === 1'b1) || pslverr !== 1'b0) return;
    if (pwrite) begin
      case (paddr)
        ADDR_POLICY: begin
          if (pwdata[0] != policy_now && cycle == policy_split_cycle)
            cover_next.policy_write_on_split = 1'b1;
          if (pwdata[0] != policy_now && cycle + 1 == policy_split_cycle)
            cover_next.policy_write_before_split = 1'b1;
          policy_now = policy_e'(pwdata[0]);
          issuers = '0;
        end
        ADDR_COUNTER_CTRL: begin
          if (pwdata[0]) begin
            stall_phase_open = 1'b1;
            stall_read = '0;
            stall_counted = '0;
            stall_lower_held = '1;
          end
        end
        ADDR_FAULT_STATUS: begin
          if (pwdata[0]) begin
            if (fault_count_seen >= 2) cover_next.fault_clear_after_several = 1'b1;
            fault_count_seen = 0;
          end
        end
        default: ;
      endcase
    end else if (paddr == ADDR_FAULT_COUNT) begin
      if (prdata > fault_count_seen) fault_count_seen = prdata;
    end else if (paddr >= ADDR_STALL_BASE && paddr < ADDR_STALL_BASE + 12'(4 * NUM_STALL_CAUSES)
                 && stall_phase_open) begin
      k = int'(paddr[APB_ADDR_W-1:2] - ADDR_STALL_BASE[APB_ADDR_W-1:2]);
      stall_read[k] = 1'b1;
      stall_counted[k] = prdata != 0;
      // Once all six are read, a cause that counted alone
      if (&stall_read) begin
        for (int c = 0; c < NUM_STALL_CAUSES; c++) begin
          logic [NUM_STALL_CAUSES-1:0] lower = NUM_STALL_CAUSES'((1 << c) - 2);
          if (stall_counted == NUM_STALL_CAUSES'(1 << c)) begin
            cover_next.stall_alone[c] = 1'b1;
            if (c >= STALL_EMPTY && (stall_lower_held & lower) == lower)
              cover_next.stall_over_lower[c] = 1'b1;
          end
        end
        stall_phase_open = 1'b0;
      end
    end
  endfunction

  function automatic void cover_reset();
    sfu_outstanding.delete();
    lsu_outstanding.delete();
    mma_outstanding.delete();
    sfu_held_run = 0;
    lsu_held_run = 0;
    mma_held_run = 0;
    policy_now = POLICY_GTO;
    issuers = '0;
    stall_phase_open = 1'b0;
    stall_read = '0;
    stall_counted = '0;
    stall_lower_held = '0;
    fault_count_seen = 0;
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
          || mma_result_ready !== 1'b0 || pready !== 1'b0)
        fail("reset: a ready output is high during reset");
      if (!rst_prev && (alu_valid !== 1'b0 || fma_valid !== 1'b0 || sfu_valid !== 1'b0
          || lsu_valid !== 1'b0 || mma_valid !== 1'b0 || event_valid !== 1'b0
          || trace_valid !== 1'b0))
        fail("reset: a valid output is high after the first edge in reset");
      rst_prev = 1'b0;
      cover_pulse <= '0;
      cycle++;
      return;
    end
    rst_prev   = 1'b1;
    cover_next = '0;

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
      issue_view_t view = view_issue(w, trace.pc);
      op = model.step_issue(w, trace.pc, trace.mask, cycle);
      cover_issue(w, view);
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
        sfu_outstanding.push_back(sfu_port.inflight[int'(sfu_disp.warp)][$]);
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
        lsu_outstanding.push_back(lsu_port.inflight[int'(lsu_disp.warp)][$]);
        lsu_wait = 1'b0;
      end else begin
        lsu_wait = 1'b1;
        lsu_wait_disp = lsu_disp;
      end
    end else if (lsu_wait) fail("lsu: dispatch withdrawn before it was taken");
    if (mma_valid === 1'b1) begin
      if (mma_wait && mma_disp !== mma_wait_disp) fail("mma: dispatch changed before it was taken");
      if (!mma_wait) dispatches++;
      if (mma_ready) begin
        op = check_dispatch(UNIT_MMA, mma_disp, mma_operands);
        mma_port.accept(cycle, mma_disp, mma_operands, op);
        mma_outstanding.push_back(mma_port.inflight[int'(mma_disp.warp)][$]);
        mma_wait = 1'b0;
      end else begin
        mma_wait = 1'b1;
        mma_wait_disp = mma_disp;
      end
    end else if (mma_wait) fail("mma: dispatch withdrawn before it was taken");
    if (dispatches > 1) fail($sformatf("dispatch: %0d dispatches in one cycle", dispatches));
    sfu_held_run = (sfu_valid === 1'b1 && sfu_ready !== 1'b1) ? sfu_held_run + 1 : 0;
    lsu_held_run = (lsu_valid === 1'b1 && lsu_ready !== 1'b1) ? lsu_held_run + 1 : 0;
    mma_held_run = (mma_valid === 1'b1 && mma_ready !== 1'b1) ? mma_held_run + 1 : 0;
    cover_next.sfu_held_long = sfu_held_run == LONG_HOLD;
    cover_next.lsu_held_long = lsu_held_run == LONG_HOLD;
    cover_next.mma_held_long = mma_held_run == LONG_HOLD;

    // Variable-latency results
    if (sfu_result_valid && sfu_result_ready === 1'b1) begin
      cover_next.sfu_result_overtakes = retire_sfu(sfu_port.presenting);
      sfu_port.result_taken();
    end
    if (lsu_result_valid && lsu_result_ready === 1'b1) begin
      cover_next.lsu_result_overtakes = retire_lsu(lsu_port.presenting);
      lsu_port.result_taken();
    end
    if (mma_result_valid && mma_result_ready === 1'b1) begin
      cover_next.mma_result_overtakes = retire_mma(mma_port.presenting);
      mma_port.result_taken();
    end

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
    while (mma_port.errors.size() > 0) fail(mma_port.errors.pop_front());

    if (stall_phase_open) stall_lower_held &= stall_present();
    cover_apb();
    cover_pulse <= cover_next;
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
      mma_result_valid <= 1'b0;
      sfu_ready <= 1'b0;
      lsu_ready <= 1'b0;
      mma_ready <= 1'b0;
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

    // With result_noise set, an idle result port carries random warp, register and data
    alu_result_valid <= 1'b0;
    if (alu_port.due(cycle, r)) begin
      alu_result_valid <= 1'b1;
      alu_result_warp  <= WARP_W'(r.warp);
      alu_result_dst   <= REG_W'(r.dst);
      for (int l = 0; l < NUM_LANES; l++) alu_result_data[l] <= r.data[l];
    end else if (result_noise) begin
      alu_result_warp <= WARP_W'(noise_rng.next());
      alu_result_dst  <= REG_W'(noise_rng.next());
      for (int l = 0; l < NUM_LANES; l++) alu_result_data[l] <= noise_rng.next();
    end
    fma_result_valid <= 1'b0;
    if (fma_port.due(cycle, r)) begin
      fma_result_valid <= 1'b1;
      fma_result_warp  <= WARP_W'(r.warp);
      fma_result_dst   <= REG_W'(r.dst);
      for (int l = 0; l < NUM_LANES; l++) fma_result_data[l] <= r.data[l];
    end else if (result_noise) begin
      fma_result_warp <= WARP_W'(noise_rng.next());
      fma_result_dst  <= REG_W'(noise_rng.next());
      for (int l = 0; l < NUM_LANES; l++) fma_result_data[l] <= noise_rng.next();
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
    mma_port.tick(cycle);
    mma_ready <= mma_port.drive_ready;
    mma_result_valid <= mma_port.drive_result_valid;
    mma_result <= mma_port.drive_result;
    mma_result_data <= mma_port.drive_data;
  endtask

  // Reset of the block and every model with it
  // With keep_bus set the APB pins are left to a driver running alongside.
  task automatic do_reset(int cycles, bit keep_bus = 0);
    @(negedge clk);
    rst_n <= 1'b0;
    if (!keep_bus) begin
      psel <= 1'b0;
      penable <= 1'b0;
    end
    repeat (cycles) @(negedge clk);
    model.reset();
    fe.reset();
    alu_port.reset();
    fma_port.reset();
    sfu_port.reset();
    lsu_port.reset();
    mma_port.reset();
    sfu_wait = 1'b0;
    lsu_wait = 1'b0;
    mma_wait = 1'b0;
    launch_err_sticky = 0;
    cover_reset();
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

  // APB sequence with PSEL held high from one transfer to the next
  // A transfer returns PSEL low for its idle cycles before the setup phase.
  // With a generator given, the other pins change in every idle cycle.
  localparam int APB_WAIT_LIMIT = 16;
  int apb_sequence_done;

  task automatic apb_sequence(ref apb_transfer_t seq[$], input cws_rng noise = null);
    apb_sequence_done = 0;
    foreach (seq[i]) begin
      for (int k = 0; k < seq[i].idle; k++) begin
        @(negedge clk);
        psel <= 1'b0;
        penable <= 1'b0;
        if (noise != null) apb_noise(noise, seq[i].addr, (i > 0) ? seq[i-1].addr : seq[i].addr);
      end
      @(negedge clk);
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= seq[i].write;
      paddr <= seq[i].addr;
      pwdata <= seq[i].wdata;
      pstrb <= seq[i].strb;
      pprot <= seq[i].prot;
      @(negedge clk);
      penable <= 1'b1;
      seq[i].waits = 0;
      forever begin
        #1;
        if (pready === 1'b1 || seq[i].waits >= APB_WAIT_LIMIT) break;
        seq[i].waits++;
        @(negedge clk);
      end
      seq[i].rdata = prdata;
      seq[i].err = pslverr;
      seq[i].access_cycle = cycle;
      apb_sequence_done = i + 1;
    end
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Pins of one idle cycle: a neighbour of the next or the last address, a
  // register with side effects, or any address
  task automatic apb_noise(cws_rng r, logic [APB_ADDR_W-1:0] next, logic [APB_ADDR_W-1:0] last);
    logic [APB_ADDR_W-1:0] side_effects[5] = '{
        ADDR_LAUNCH_CMD,
        ADDR_COUNTER_CTRL,
        ADDR_FAULT_STATUS,
        ADDR_LAUNCH_ERR,
        ADDR_POLICY
    };
    logic [APB_ADDR_W-1:0] pick;
    case (r.range(0, 6))
      0: pick = next + 12'd4;
      1: pick = next - 12'd4;
      2: pick = next ^ APB_ADDR_W'(r.range(1, 3));
      3: pick = next;
      4: pick = last;
      5: pick = side_effects[r.range(0, 4)];
      default: pick = APB_ADDR_W'(r.next());
    endcase
    paddr <= pick;
    pwrite <= r.percent(60);
    pstrb <= r.percent(50) ? 4'hF : 4'(r.next());
    pwdata <= r.percent(40) ? 32'h1 : r.next();
    pprot <= 3'(r.next());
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
    launch_refusal = launch_err_e'(cause);
    @(negedge clk);
    launch_refusal = LERR_NONE;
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
             && lsu_port.idle() && mma_port.idle())) begin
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
    // Cover pulses are counted one edge after they are raised
    wait_cycles(2);
    while (model.errors.size() > 0) fail(model.errors.pop_front());
    while (lsu_port.errors.size() > 0) fail(lsu_port.errors.pop_front());
    while (mma_port.errors.size() > 0) fail(mma_port.errors.pop_front());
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
  `include "cws_tb_barrier_tests.svh"
  `include "cws_tb_status_tests.svh"
  `include "cws_tb_mma_tests.svh"
  `include "cws_tb_caps_tests.svh"
  `include "cws_tb_apb_tests.svh"
  `include "cws_tb_bank_tests.svh"
  `include "cws_tb_latency_tests.svh"
`ifdef CWS_TB_ATTACHED
  `include "cws_tb_attach_tests.svh"
`endif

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
    mma_ready = 1'b0;
    mma_result_valid = 1'b0;
    mma_result = '0;
    mma_result_data = '0;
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
    mma_wait = 1'b0;
    cover_next = '0;
    cover_pulse = '0;
    policy_split_cycle = -1;
    launch_refusal = LERR_NONE;
    cover_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(seed);
    model = new();
    model.barrier = BUILD == DIV_BARRIER;
    cws_builder::build = BUILD;
    fe = new(rng.next());
    alu_port = new(SPEC_ALU_LATENCY, 0, rng.next());
    fma_port = new(SPEC_FMA_LATENCY, 1, rng.next());
    sfu_port = new(0, rng.next());
    lsu_port = new(1, rng.next());
    mma_port = new(rng.next());
    // Seeded apart from rng so the other models keep their streams
    noise_rng = new(longint'(seed) ^ 64'h4E01_5E00_0000_0000);
    result_noise = 1'b0;
    reset_stats();
    env_ready = 1'b1;
    do_reset(5);
    if (!(test_name inside {test_names, barrier_test_names})) begin
      fail($sformatf("unknown test %s", test_name));
      end_test();
    end
    tests_started = 1'b1;
  end

  // APB accesses at the port, for the cover points
  logic       apb_done;
  logic       apb_read_done;
  logic       apb_write_done;
  logic       apb_aligned;
  logic       apb_mapped;
  logic       apb_read_only;
  logic [3:0] status_states;

  assign apb_done = psel && penable && pready;
  assign apb_read_done = apb_done && !pwrite;
  assign apb_write_done = apb_done && pwrite;
  assign apb_aligned = paddr[1:0] == 2'b00;

  always_comb begin
    apb_mapped = 1'b1;
    apb_read_only = 1'b0;
    case ({
      paddr[APB_ADDR_W-1:2], 2'b00
    })
      ADDR_ID, ADDR_CONFIG, ADDR_WARP_STATUS, ADDR_FAULT_PC, ADDR_FAULT_COUNT, ADDR_CYCLE_COUNT,
          ADDR_ISSUE_COUNT, ADDR_READ_COUNT:
      apb_read_only = 1'b1;
      ADDR_POLICY, ADDR_LAUNCH_PC, ADDR_LAUNCH_MASK, ADDR_LAUNCH_CFG, ADDR_LAUNCH_ALLOC,
          ADDR_LAUNCH_CMD, ADDR_LAUNCH_ERR, ADDR_FAULT_STATUS, ADDR_COUNTER_CTRL:
      ;
      default: begin
        if (paddr >= ADDR_STALL_BASE && paddr < ADDR_STALL_BASE + 12'(4 * NUM_STALL_CAUSES))
          apb_read_only = 1'b1;
        else apb_mapped = 1'b0;
      end
    endcase
  end

  // Warp states present in the WARP_STATUS value on the bus
  always_comb begin
    status_states = '0;
    for (int w = 0; w < NUM_WARPS; w++) status_states[prdata[2*w+:2]] = 1'b1;
  end

  // Cover points
  // Events and fault causes
  c_event_launch :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.kind == EVT_LAUNCH);
  c_event_resume :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.kind == EVT_RESUME);
  c_event_exit :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.kind == EVT_EXIT);
  c_event_fault :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid && event_out.kind == EVT_FAULT);
  c_event_burst :
  cover property (@(posedge clk) disable iff (!rst_n) event_valid [* EVENT_BURST]);
  c_fault_reg_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_REG_RANGE);
  c_fault_bad_unit :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_BAD_UNIT);
  c_fault_bad_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_BAD_CTRL);

  // Divergence and barriers, from the model
  c_branch_divergent_forward :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.branch_divergent_forward);
  c_branch_divergent_backward :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.branch_divergent_backward);
  c_branch_uniform_taken :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.branch_uniform_taken);
  c_branch_uniform_not_taken :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.branch_uniform_not_taken);
  c_branch_unconditional :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.branch_unconditional);
  c_branch_r255 :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.branch_r255);
  c_exit_partial :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.exit_partial);
  c_bar_before_cta_launched :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.bar_before_cta_launched);
  c_release_by_arrival :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.release_by_arrival);
  c_release_by_exit :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.release_by_exit);
  c_release_by_fault :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.release_by_fault);

  // Stack build only
`ifndef CWS_DIV_BARRIER
  c_fault_stack_over :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_STACK_OVER);
  c_fault_stack_under :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_STACK_UNDER);
  c_fault_orphan_sync :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_ORPHAN_SYNC);
  c_stack_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.stack_full);
`endif

  // Barrier build only, regroups from the model
`ifdef CWS_DIV_BARRIER
  c_fault_deadlock :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_DEADLOCK);
  c_fault_barrier_clash :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_out.kind == EVT_FAULT && event_out.cause == FAULT_BARRIER_CLASH);
  c_barrier_split :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.barrier_split);
  c_barrier_release_by_bsync :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.barrier_release_by_bsync);
  c_barrier_release_by_exit :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.barrier_release_by_exit);
  c_barrier_yield :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.barrier_yield);
  c_barrier_yield_same_pc :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.barrier_yield_same_pc);
  c_barrier_election_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.barrier_election_wrap);
  c_barrier_arrival_groups :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.barrier_arrival_groups);
`endif

  // Launch refusals and APB errors
  c_launch_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_write_done && paddr == ADDR_LAUNCH_CMD && launch_refusal == LERR_BUSY);
  c_launch_refused_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_write_done && paddr == ADDR_LAUNCH_CMD && launch_refusal == LERR_ALLOC);
  c_launch_refused_cta_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_write_done && paddr == ADDR_LAUNCH_CMD && launch_refusal == LERR_CTA_COUNT);
  c_launch_refused_cta_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_write_done && paddr == ADDR_LAUNCH_CMD && launch_refusal == LERR_CTA_FULL);
  c_pslverr_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_done && pslverr && apb_aligned && !apb_mapped);
  c_pslverr_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done && pslverr && !apb_aligned);
  c_pslverr_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_write_done && pslverr && apb_aligned && apb_read_only);
  c_pslverr_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_write_done && pslverr && apb_aligned && apb_mapped && !apb_read_only
      && pstrb != 4'b1111);

  // SFU and LSU ports
  c_sfu_dispatch_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfu_valid && !sfu_ready ##1 sfu_valid && sfu_ready);
  c_lsu_dispatch_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      lsu_valid && !lsu_ready ##1 lsu_valid && lsu_ready);
  c_sfu_dispatch_held_long :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.sfu_held_long);
  c_lsu_dispatch_held_long :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.lsu_held_long);
  c_sfu_result_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.sfu_result_overtakes);
  c_lsu_result_across_warps :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.lsu_result_overtakes);

  // MMA port and the result queue
  c_mma_dispatch_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      mma_valid && !mma_ready ##1 mma_valid && mma_ready);
  c_mma_dispatch_held_long :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.mma_held_long);
  c_mma_result_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.mma_result_overtakes);
  c_three_results_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
      sfu_result_valid && lsu_result_valid && mma_result_valid);

  // Issue and policy
  c_back_to_back_issue :
  cover property (@(posedge clk) disable iff (!rst_n)
      trace_valid ##1 trace_valid && trace.warp == $past(
      trace.warp
  ));
  c_all_warps_issue_gto :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.all_warps_issued_gto);
  c_all_warps_issue_rr :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.all_warps_issued_rr);
  c_policy_to_rr_on_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_pulse.policy_write_on_split && policy_now == POLICY_LRR);
  c_policy_to_rr_before_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_pulse.policy_write_before_split && policy_now == POLICY_LRR);
  c_policy_to_gto_on_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_pulse.policy_write_on_split && policy_now == POLICY_GTO);
  c_policy_to_gto_before_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_pulse.policy_write_before_split && policy_now == POLICY_GTO);

  // Stall counters
  c_stall_idle_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read_done && paddr == ADDR_STALL_BASE + 12'(4 * STALL_IDLE) && prdata != 0);
  c_stall_wait_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read_done && paddr == ADDR_STALL_BASE + 12'(4 * STALL_WAIT) && prdata != 0);
  c_stall_empty_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read_done && paddr == ADDR_STALL_BASE + 12'(4 * STALL_EMPTY) && prdata != 0);
  c_stall_scoreboard_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read_done && paddr == ADDR_STALL_BASE + 12'(4 * STALL_SCOREBOARD) && prdata != 0);
  c_stall_collector_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read_done && paddr == ADDR_STALL_BASE + 12'(4 * STALL_COLLECTOR) && prdata != 0);
  c_stall_pipeline_counts :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read_done && paddr == ADDR_STALL_BASE + 12'(4 * STALL_PIPELINE) && prdata != 0);
  c_stall_idle_alone :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.stall_alone[STALL_IDLE]);
  c_stall_wait_alone :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.stall_alone[STALL_WAIT]);
  c_stall_empty_alone :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.stall_alone[STALL_EMPTY]);
  c_stall_scoreboard_alone :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.stall_alone[STALL_SCOREBOARD]);
  c_stall_collector_alone :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.stall_alone[STALL_COLLECTOR]);
  c_stall_empty_over_lower :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.stall_over_lower[STALL_EMPTY]);
  c_stall_scoreboard_over_lower :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_pulse.stall_over_lower[STALL_SCOREBOARD]);
  c_stall_collector_over_lower :
  cover property (@(posedge clk) disable iff (!rst_n)
      cover_pulse.stall_over_lower[STALL_COLLECTOR]);

  // Status registers
  c_warp_status_all_states :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_read_done && !pslverr && paddr == ADDR_WARP_STATUS && status_states == 4'b1111);
  c_fault_count_several :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.fault_clear_after_several);

endmodule
