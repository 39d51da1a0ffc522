// Collectors, bank arbiter and dispatch: every issued micro-op is
// dispatched exactly once, every bank serves one read per cycle, and the
// arbiter's registered compare and the slot grants match the compare and
// the bank read of the present cycle

module cws_collector_props
  import cws_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_issue_valid,
    input logic         [   COLL_W-1:0]      i_issue_coll,
    input issue_t                            i_issue,
    input row_data_t    [NUM_BANKS-1:0]      i_bank_data,
    input logic         [NUM_BANKS-1:0]      i_drain_urgent,
    input reg_release_t                      i_write_release,
    input logic         [NUM_WARPS-1:0]      i_warp_flush,
    input logic                              i_sfu_ready,
    input logic                              i_lsu_ready,
    input logic                              i_mma_ready,
    input logic                              i_ctrl_ready,
    input logic         [NUM_BANKS-1:0][2:0] i_bank_used,
    input logic                              i_booked_write_valid,
    input logic         [   BANK_W-1:0]      i_booked_write_bank,
    input logic                              i_var_write_valid,
    input logic         [   BANK_W-1:0]      i_var_write_bank,
    input logic                              i_starve_valid,
    input logic         [   BANK_W-1:0]      i_starve_bank,
    input logic                              i_lsu_done_valid,
    input logic         [   WARP_W-1:0]      i_lsu_done_warp,
    input logic                              i_sfu_done_valid,
    input logic         [   WARP_W-1:0]      i_sfu_done_warp,
    input logic                              i_mma_done_valid,
    input logic         [   WARP_W-1:0]      i_mma_done_warp
);

  // Collector outputs
  logic         [         NUM_COLLECTORS-1:0]                                busy;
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
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            read_grant;
  logic         [              NUM_BANKS-1:0]                                read_valid;
  logic         [              NUM_BANKS-1:0][         ROW_W-1:0]            read_row;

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

  cws_collector u_collector (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue_valid   (i_issue_valid),
      .i_issue_coll    (i_issue_coll),
      .i_issue         (i_issue),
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
      .i_issue_valid (i_issue_valid),
      .i_issue_coll  (i_issue_coll),
      .i_drain_urgent(i_drain_urgent),
      .o_read_grant  (read_grant),
      .o_read_valid  (read_valid),
      .o_read_row    (read_row)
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
  // The scheduler issues only into a free collector and only a micro-op of
  // a known unit.
  always_comb begin
    assume (i_rst_n == !init_r);
    if (i_issue_valid) begin
      assume (!busy[i_issue_coll]);
      assume (i_issue.entry.unit <= UNIT_MMA);
    end
  end

  // Shadow of every collector
  // holds_r marks a collector with an issued micro-op not yet dispatched,
  // and shadow_r keeps that micro-op as it was issued.
  logic   [NUM_COLLECTORS-1:0] holds_r;
  issue_t [NUM_COLLECTORS-1:0] shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holds_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (i_issue_valid && (i_issue_coll == COLL_W'(c))) begin
          holds_r[c] <= 1'b1;
        end else if (dispatch_valid && (dispatch_coll == COLL_W'(c))) begin
          holds_r[c] <= 1'b0;
        end
      end
    end
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (i_issue_valid && (i_issue_coll == COLL_W'(c))) begin
        shadow_r[c] <= i_issue;
      end
    end
  end

  // Dispatched once: only a held micro-op is dispatched, which ends the hold
  p_dispatch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dispatch_valid || holds_r[dispatch_coll]);

  // Dispatched as issued, to the port of its unit
  p_dispatch_intact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dispatch_valid || ((uop[dispatch_coll] == shadow_r[dispatch_coll])
                          && (dispatch_unit == shadow_r[dispatch_coll].entry.unit)));

  // Each dispatch loads exactly the port of its unit, and the MMA port
  // only with an MMA micro-op
  p_mma_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !dispatch_valid || ((dispatch_unit == UNIT_MMA) == (u_dispatch.load_mma
                          && !u_dispatch.load_alu && !u_dispatch.load_fma && !u_dispatch.load_sfu
                          && !u_dispatch.load_lsu && !u_dispatch.load_ctrl)));

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
    // Never lost: a collector stays busy exactly while it holds its micro-op
    p_busy_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy[c] == holds_r[c]);
  end

  // Present compare of requests and ages, and the bank reads it gives
  logic [NUM_BANKS-1:0][NUM_COLLECTORS-1:0] older_request;
  logic [NUM_BANKS-1:0][        COLL_W-1:0] read_coll;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_coll[b] = '0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        older_request[b][c] = 1'b0;
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if (d != c) begin
            older_request[b][c] = older_request[b][c] | (req[d][b] & older[d][c]);
          end
        end
        if (read_grant[c][b]) begin
          read_coll[b] = read_coll[b] | COLL_W'(c);
        end
      end
    end
  end

  // Registered compare equals the present one
  p_blocked_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_bank_arbiter.blocked_r == older_request);

  // Slot grants by the bank's read, its collector and its row
  logic [NUM_COLLECTORS-1:0][NUM_SRCS-1:0] bank_read;

  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        bank_read[c][k] = u_collector.pending_r[c][k]
            && read_valid[uop[c].entry.src[k].bank]
            && (read_coll[uop[c].entry.src[k].bank] == COLL_W'(c))
            && (read_row[uop[c].entry.src[k].bank] == uop[c].entry.src[k].row);
      end
    end
  end

  p_slot_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_collector.grant == bank_read);

  // A request that is refused is registered again in the next cycle
  logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0] refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= '0;
    end else begin
      refused_r <= req & ~read_grant;
    end
  end

  p_refused_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req & ~read_grant & ~req_keep) == '0);

  p_refused_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (refused_r & ~req) == '0);

  // One read per bank, for a slot that asks for that row, and none while
  // the bank's drain is urgent
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_COLLECTORS-1:0] bank_grant;

    always_comb begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        bank_grant[c] = read_grant[c][b];
      end
    end

    p_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((bank_grant & (bank_grant - 1'b1)) == '0) && (read_valid[b] == (bank_grant != '0)));

    p_urgent_no_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_drain_urgent[b] || (bank_grant == '0));

    for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
      p_read_requested :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !read_grant[c][b] || (req[c][b] && (req_row[c][b] == read_row[b])));
    end

`ifdef CWS_PROOF_COVER
    // Hard cases for the registered compare
    logic issue_reads_bank;
    logic issue_beside_grant;

    always_comb begin
      issue_reads_bank   = 1'b0;
      issue_beside_grant = 1'b0;
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (i_issue.entry.src[k].read && (i_issue.entry.src[k].bank == BANK_W'(b))) begin
          issue_reads_bank = 1'b1;
        end
      end
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (read_grant[c][b] && i_issue_valid && issue_reads_bank
            && (i_issue_coll != COLL_W'(c))) begin
          issue_beside_grant = 1'b1;
        end
      end
    end

    c_urgent_two_requesters :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_drain_urgent[b] && req[0][b] && req[1][b]);

    c_issue_beside_grant :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) issue_beside_grant);
`endif
  end

endmodule
