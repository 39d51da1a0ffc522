// Scheduler, collectors, bank arbiter and dispatch: the collector caps hold
// on the collectors themselves, and the scheduler's counts follow them

module cws_caps_props
  import cws_pkg::*;
(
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
  logic         [         NUM_COLLECTORS-1:0]                                reuse_valid;
  logic         [         NUM_COLLECTORS-1:0][        WARP_W-1:0]            reuse_warp;
  logic         [         NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]            older;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            req;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0][ROW_W-1:0] req_row;
  reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0]                                read_release;
  issue_t       [         NUM_COLLECTORS-1:0]                                uop;
  logic         [         NUM_COLLECTORS-1:0]                                ready;
  operands_t    [         NUM_COLLECTORS-1:0]                                operands;

  // Arbiter outputs
  logic         [              NUM_BANKS-1:0]                                read_valid;
  logic         [              NUM_BANKS-1:0][         ROW_W-1:0]            read_row;
  logic         [              NUM_BANKS-1:0][        COLL_W-1:0]            read_coll;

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

  cws_scheduler u_scheduler (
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
      .i_read_valid    (read_valid),
      .i_read_row      (read_row),
      .i_read_coll     (read_coll),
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
      .i_older       (older),
      .i_drain_urgent(i_drain_urgent),
      .o_read_valid  (read_valid),
      .o_read_row    (read_row),
      .o_read_coll   (read_coll)
  );

  cws_dispatch u_dispatch (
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

endmodule
