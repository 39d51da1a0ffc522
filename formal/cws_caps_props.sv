// Scheduler, collectors, bank arbiter and dispatch: the collector caps hold
// on the collectors themselves, the scheduler's counts follow them, and a
// control micro-op never waits in a collector for an SFU, LSU or MMA
// micro-op of its warp or for its warp's LSU results

module cws_caps_props
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_policy,
    input logic                                        i_launch_valid,
    input logic         [   WARP_W-1:0]                i_launch_warp,
    input logic         [NUM_WARPS-1:0]                i_can_issue,
    input logic         [NUM_WARPS-1:0]                i_waiting,
    input logic         [NUM_WARPS-1:0]                i_head_valid,
    input ibuf_entry_t  [NUM_WARPS-1:0]                i_head,
    input logic         [NUM_WARPS-1:0]                i_second_valid,
    input ibuf_entry_t  [NUM_WARPS-1:0]                i_second,
    input logic         [NUM_WARPS-1:0]                i_head_blocked,
    input logic         [NUM_WARPS-1:0]                i_second_blocked,
    input logic         [NUM_WARPS-1:0][NUM_LANES-1:0] i_active_mask,
    input row_data_t    [NUM_BANKS-1:0]                i_bank_data,
    input logic         [NUM_BANKS-1:0]                i_drain_urgent,
    input reg_release_t                                i_write_release,
    input logic         [NUM_WARPS-1:0]                i_warp_flush,
    input logic                                        i_sfu_ready,
    input logic                                        i_lsu_ready,
    input logic                                        i_mma_ready,
    input logic                                        i_ctrl_ready,
    input logic         [NUM_BANKS-1:0][          2:0] i_bank_used,
    input logic                                        i_booked_write_valid,
    input logic         [   BANK_W-1:0]                i_booked_write_bank,
    input logic                                        i_var_write_valid,
    input logic         [   BANK_W-1:0]                i_var_write_bank,
    input logic                                        i_starve_valid,
    input logic         [   BANK_W-1:0]                i_starve_bank,
    input logic                                        i_sfu_done_valid,
    input logic         [   WARP_W-1:0]                i_sfu_done_warp,
    input logic                                        i_lsu_done_valid,
    input logic         [   WARP_W-1:0]                i_lsu_done_warp,
    input logic                                        i_mma_done_valid,
    input logic         [   WARP_W-1:0]                i_mma_done_warp
);

  localparam int HELD_W = $clog2(NUM_COLLECTORS + 1);

  // Scheduler outputs
  logic                                                                      issue_valid;
  logic         [                 COLL_W-1:0]                                issue_coll;
  issue_t                                                                    issue;
  logic                                                                      fault_valid;
  logic         [                 WARP_W-1:0]                                fault_warp;
  logic         [                   PC_W-1:0]                                fault_pc;
  logic         [                        3:0]                                fault_cause;
  logic                                                                      stall_valid;
  logic         [                        2:0]                                stall_cause;

  // Collector outputs
  logic         [         NUM_COLLECTORS-1:0]                                busy;
  logic         [         NUM_COLLECTORS-1:0][        WARP_W-1:0]            coll_warp;
  logic         [         NUM_COLLECTORS-1:0]                                coll_var;
  logic         [         NUM_COLLECTORS-1:0]                                reuse_valid;
  logic         [         NUM_COLLECTORS-1:0][        WARP_W-1:0]            reuse_warp;
  logic         [         NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]            older;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            req;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0][ROW_W-1:0] req_row;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            req_keep;
  reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0]                                read_release;
  issue_t       [         NUM_COLLECTORS-1:0]                                uop;
  logic         [         NUM_COLLECTORS-1:0]                                ready;
  operands_t    [         NUM_COLLECTORS-1:0]                                operands;

  // Arbiter outputs
  logic         [              NUM_BANKS-1:0]                                read_valid;
  logic         [              NUM_BANKS-1:0][         ROW_W-1:0]            read_row;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            read_grant;

  // Dispatch outputs
  logic                                                                      dispatch_valid;
  logic         [                 COLL_W-1:0]                                dispatch_coll;
  logic         [                        2:0]                                dispatch_unit;
  logic                                                                      alu_valid;
  disp_t                                                                     alu;
  operands_t                                                                 alu_operands;
  logic                                                                      fma_valid;
  disp_t                                                                     fma;
  operands_t                                                                 fma_operands;
  logic                                                                      sfu_valid;
  disp_t                                                                     sfu;
  operands_t                                                                 sfu_operands;
  logic                                                                      lsu_valid;
  disp_t                                                                     lsu;
  operands_t                                                                 lsu_operands;
  logic                                                                      mma_valid;
  disp_t                                                                     mma;
  operands_t                                                                 mma_operands;
  logic                                                                      ctrl_valid;
  ctrl_req_t                                                                 ctrl;
  booking_t                                                                  booking;
  logic         [              NUM_BANKS-1:0][               2:0]            booked;
  logic                                                                      retire_valid;
  logic         [                 WARP_W-1:0]                                retire_warp;

  cws_scheduler #(
      .DIVERGENCE(DIVERGENCE)
  ) u_scheduler (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_policy          (i_policy),
      .i_launch_valid    (i_launch_valid),
      .i_launch_warp     (i_launch_warp),
      .i_can_issue       (i_can_issue),
      .i_waiting         (i_waiting),
      .i_head_valid      (i_head_valid),
      .i_head            (i_head),
      .i_second_valid    (i_second_valid),
      .i_second          (i_second),
      .i_head_blocked    (i_head_blocked),
      .i_second_blocked  (i_second_blocked),
      .i_active_mask     (i_active_mask),
      .i_coll_busy       (busy),
      .i_coll_warp       (coll_warp),
      .i_coll_var        (coll_var),
      .i_coll_reuse_valid(reuse_valid),
      .i_coll_reuse_warp (reuse_warp),
      .i_sfu_done_valid  (i_sfu_done_valid),
      .i_sfu_done_warp   (i_sfu_done_warp),
      .i_lsu_done_valid  (i_lsu_done_valid),
      .i_lsu_done_warp   (i_lsu_done_warp),
      .i_mma_done_valid  (i_mma_done_valid),
      .i_mma_done_warp   (i_mma_done_warp),
      .i_dispatch_valid  (dispatch_valid),
      .i_dispatch_unit   (dispatch_unit),
      .o_issue_valid     (issue_valid),
      .o_issue_coll      (issue_coll),
      .o_issue           (issue),
      .o_fault_valid     (fault_valid),
      .o_fault_warp      (fault_warp),
      .o_fault_pc        (fault_pc),
      .o_fault_cause     (fault_cause),
      .o_stall_valid     (stall_valid),
      .o_stall_cause     (stall_cause)
  );

  cws_collector u_collector (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue_valid   (issue_valid),
      .i_issue_coll    (issue_coll),
      .i_issue         (issue),
      .o_busy          (busy),
      .o_reuse_valid   (reuse_valid),
      .o_reuse_warp    (reuse_warp),
      .o_older         (older),
      .o_req           (req),
      .o_req_row       (req_row),
      .o_req_keep      (req_keep),
      .i_read_grant    (read_grant),
      .i_bank_data     (i_bank_data),
      .i_write_release (i_write_release),
      .i_warp_flush    (i_warp_flush),
      .o_read_release  (read_release),
      .o_uop           (uop),
      .o_ready         (ready),
      .o_operands      (operands),
      .i_dispatch_valid(dispatch_valid),
      .i_dispatch_coll (dispatch_coll)
  );

  cws_bank_arbiter u_bank_arbiter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (req),
      .i_req_row     (req_row),
      .i_req_keep    (req_keep),
      .i_older       (older),
      .i_issue_valid (issue_valid),
      .i_issue_coll  (issue_coll),
      .i_drain_urgent(i_drain_urgent),
      .o_read_grant  (read_grant),
      .o_read_valid  (read_valid),
      .o_read_row    (read_row)
  );

  cws_dispatch #(
      .DIVERGENCE(DIVERGENCE)
  ) u_dispatch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_coll_busy         (busy),
      .i_coll_ready        (ready),
      .i_coll_uop          (uop),
      .i_coll_operands     (operands),
      .i_coll_older        (older),
      .o_dispatch_valid    (dispatch_valid),
      .o_dispatch_coll     (dispatch_coll),
      .o_dispatch_unit     (dispatch_unit),
      .o_alu_valid         (alu_valid),
      .o_alu               (alu),
      .o_alu_operands      (alu_operands),
      .o_fma_valid         (fma_valid),
      .o_fma               (fma),
      .o_fma_operands      (fma_operands),
      .o_sfu_valid         (sfu_valid),
      .i_sfu_ready         (i_sfu_ready),
      .o_sfu               (sfu),
      .o_sfu_operands      (sfu_operands),
      .o_lsu_valid         (lsu_valid),
      .i_lsu_ready         (i_lsu_ready),
      .o_lsu               (lsu),
      .o_lsu_operands      (lsu_operands),
      .o_mma_valid         (mma_valid),
      .i_mma_ready         (i_mma_ready),
      .o_mma               (mma),
      .o_mma_operands      (mma_operands),
      .o_ctrl_valid        (ctrl_valid),
      .i_ctrl_ready        (i_ctrl_ready),
      .o_ctrl              (ctrl),
      .o_booking           (booking),
      .o_booked            (booked),
      .i_bank_used         (i_bank_used),
      .i_booked_write_valid(i_booked_write_valid),
      .i_booked_write_bank (i_booked_write_bank),
      .i_var_write_valid   (i_var_write_valid),
      .i_var_write_bank    (i_var_write_bank),
      .i_starve_valid      (i_starve_valid),
      .i_starve_bank       (i_starve_bank),
      .i_lsu_done_valid    (i_lsu_done_valid),
      .i_lsu_done_warp     (i_lsu_done_warp),
      .i_sfu_done_valid    (i_sfu_done_valid),
      .i_sfu_done_warp     (i_sfu_done_warp),
      .i_mma_done_valid    (i_mma_done_valid),
      .i_mma_done_warp     (i_mma_done_warp),
      .o_retire_valid      (retire_valid),
      .o_retire_warp       (retire_warp)
  );

  // Collector warps and SFU, LSU or MMA micro-ops, as the top level decodes them
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      coll_warp[c] = uop[c].warp;
      coll_var[c]  = (uop[c].entry.unit == UNIT_SFU) || (uop[c].entry.unit == UNIT_LSU)
          || (uop[c].entry.unit == UNIT_MMA);
    end
  end

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Input rules
  // The buffer holds micro-ops of known units only, since any other unit
  // faults at fill.
  always_comb begin
    assume (i_rst_n == !init_r);
    for (int w = 0; w < NUM_WARPS; w++) begin
      assume (i_head[w].unit <= UNIT_MMA);
      assume (i_second[w].unit <= UNIT_MMA);
    end
  end

  // The buffer keeps a valid head until the warp issues it, and the entry
  // behind an issued head becomes the next head. A flush only empties it.
  // The buffer takes no fill behind a control micro-op until the divergence
  // unit has answered it, so a warp whose control micro-op is in a
  // collector has no head.
  logic [NUM_WARPS-1:0]               head_valid_r;
  logic [NUM_WARPS-1:0][         2:0] head_unit_r;
  logic [NUM_WARPS-1:0][OPCODE_W-1:0] head_opcode_r;
  logic [NUM_WARPS-1:0]               second_valid_r;
  logic [NUM_WARPS-1:0][         2:0] second_unit_r;
  logic [NUM_WARPS-1:0][OPCODE_W-1:0] second_opcode_r;
  logic [NUM_WARPS-1:0]               issued_r;
  logic [NUM_WARPS-1:0]               ctrl_held;

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      head_valid_r[w]    <= i_head_valid[w];
      head_unit_r[w]     <= i_head[w].unit;
      head_opcode_r[w]   <= i_head[w].opcode;
      second_valid_r[w]  <= i_second_valid[w];
      second_unit_r[w]   <= i_second[w].unit;
      second_opcode_r[w] <= i_second[w].opcode;
      issued_r[w]        <= issue_valid && (issue.warp == WARP_W'(w));
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      ctrl_held[w] = 1'b0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (busy[c] && (uop[c].entry.unit == UNIT_CTRL) && (uop[c].warp == WARP_W'(w))) begin
          ctrl_held[w] = 1'b1;
        end
      end
      if (!init_r && i_head_valid[w]) begin
        assume (!head_valid_r[w] || issued_r[w] || ((i_head[w].unit == head_unit_r[w])
            && (i_head[w].opcode == head_opcode_r[w])));
        assume (!issued_r[w] || !second_valid_r[w] || ((i_head[w].unit == second_unit_r[w])
            && (i_head[w].opcode == second_opcode_r[w])));
        assume (!ctrl_held[w]);
      end
    end
  end

  // An LSU result comes only for a micro-op that dispatch counts
  always_comb begin
    if (!init_r && i_lsu_done_valid) begin
      assume (u_dispatch.lsu_out_r[i_lsu_done_warp] != '0);
    end
  end

  // Collectors held per variable-latency unit
  logic [HELD_W-1:0] sfu_held;
  logic [HELD_W-1:0] lsu_held;
  logic [HELD_W-1:0] mma_held;
  logic [HELD_W+1:0] var_held;

  always_comb begin
    sfu_held = '0;
    lsu_held = '0;
    mma_held = '0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      sfu_held = sfu_held + HELD_W'(busy[c] && (uop[c].entry.unit == UNIT_SFU));
      lsu_held = lsu_held + HELD_W'(busy[c] && (uop[c].entry.unit == UNIT_LSU));
      mma_held = mma_held + HELD_W'(busy[c] && (uop[c].entry.unit == UNIT_MMA));
    end
    var_held = (HELD_W + 2)'(sfu_held) + (HELD_W + 2)'(lsu_held) + (HELD_W + 2)'(mma_held);
  end

  // Both caps hold on the collectors
  p_unit_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sfu_held <= HELD_W'(UNIT_COLL_CAP)) && (lsu_held <= HELD_W'(UNIT_COLL_CAP))
      && (mma_held <= HELD_W'(UNIT_COLL_CAP)));

  p_var_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_held <= (HELD_W + 2)'(VAR_COLL_CAP));

  // The scheduler's counts are the collectors' own
  p_counts_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_scheduler.held_r[0] == sfu_held) && (u_scheduler.held_r[1] == lsu_held)
      && (u_scheduler.held_r[2] == mma_held)
      && ((HELD_W + 2)'(u_scheduler.var_held_r) == var_held));

  // Control micro-ops in collectors
  // A collector that holds a control micro-op shares its warp with no
  // collector that holds an SFU, LSU or MMA micro-op, and for a BAR (or an
  // EXIT in the barrier build) dispatch counts no LSU micro-op of the warp.
  localparam int LSU_SUM_W = VAR_OUT_W + 1;
  logic [NUM_COLLECTORS-1:0] is_ctrl;
  logic [NUM_COLLECTORS-1:0] shares_var;
  logic [NUM_COLLECTORS-1:0] waits_for_lsu;

  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      is_ctrl[c] = busy[c] && (uop[c].entry.unit == UNIT_CTRL);
      waits_for_lsu[c] = ctrl_waits_for_lsu(DIVERGENCE, uop[c].entry.opcode);
      shares_var[c] = 1'b0;
      for (int d = 0; d < NUM_COLLECTORS; d++) begin
        if ((d != c) && busy[d] && coll_var[d] && (uop[d].warp == uop[c].warp)) begin
          shares_var[c] = 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
    p_ctrl_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !is_ctrl[c] || !shares_var[c]);

    p_ctrl_lsu_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(is_ctrl[c] && waits_for_lsu[c]) || (u_dispatch.lsu_out_r[uop[c].warp] == '0));
  end

  // The scheduler's LSU count of a warp is the warp's LSU micro-ops in
  // collectors plus those that dispatch counts
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    logic [LSU_SUM_W-1:0] lsu_waiting;

    always_comb begin
      lsu_waiting = '0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        lsu_waiting = lsu_waiting + LSU_SUM_W'(busy[c] && (uop[c].entry.unit == UNIT_LSU)
            && (uop[c].warp == WARP_W'(w)));
      end
    end

    p_lsu_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        LSU_SUM_W'(u_scheduler.lsu_count_r[w])
        == lsu_waiting + LSU_SUM_W'(u_dispatch.lsu_out_r[w]));
  end

endmodule
