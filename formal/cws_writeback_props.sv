// Dispatch, writeback and register-file banks: write-buffer credits, one
// register-file write per cycle, and every result written once

module cws_writeback_props
  import cws_pkg::*;
(
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic      [NUM_COLLECTORS-1:0]                     i_coll_busy,
    input logic      [NUM_COLLECTORS-1:0]                     i_coll_ready,
    input issue_t    [NUM_COLLECTORS-1:0]                     i_coll_uop,
    input operands_t [NUM_COLLECTORS-1:0]                     i_coll_operands,
    input logic      [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] i_coll_older,
    input logic                                               i_sfu_ready,
    input logic                                               i_lsu_ready,
    input logic                                               i_mma_ready,
    input logic                                               i_ctrl_ready,
    input row_data_t                                          i_alu_result_data,
    input row_data_t                                          i_fma_result_data,
    input logic                                               i_sfu_result_valid,
    input vres_t                                              i_sfu_result,
    input row_data_t                                          i_sfu_result_data,
    input logic                                               i_lsu_result_valid,
    input vres_t                                              i_lsu_result,
    input row_data_t                                          i_lsu_result_data,
    input logic                                               i_mma_result_valid,
    input vres_t                                              i_mma_result,
    input row_data_t                                          i_mma_result_data,
    input logic      [     NUM_WARPS-1:0][       ALLOC_W-1:0] i_alloc_base,
    input logic      [     NUM_BANKS-1:0]                     i_read_valid,
    input logic      [     NUM_BANKS-1:0][         ROW_W-1:0] i_read_row,
    input logic                                               i_issue_valid,
    input logic      [        WARP_W-1:0]                     i_issue_warp,
    input logic                                               i_ctrl_retire_valid,
    input logic      [        WARP_W-1:0]                     i_ctrl_retire_warp
);

  // Dispatch outputs
  logic                              dispatch_valid;
  logic         [   COLL_W-1:0]      dispatch_coll;
  logic         [          2:0]      dispatch_unit;
  logic                              alu_valid;
  disp_t                             alu;
  operands_t                         alu_operands;
  logic                              fma_valid;
  disp_t                             fma;
  operands_t                         fma_operands;
  logic                              sfu_valid;
  disp_t                             sfu;
  operands_t                         sfu_operands;
  logic                              lsu_valid;
  disp_t                             lsu;
  operands_t                         lsu_operands;
  logic                              mma_valid;
  disp_t                             mma;
  operands_t                         mma_operands;
  logic                              ctrl_valid;
  ctrl_req_t                         ctrl;
  booking_t                          booking;
  logic         [NUM_BANKS-1:0][2:0] booked;
  logic                              retire_valid;
  logic         [   WARP_W-1:0]      retire_warp;

  // Writeback outputs
  logic                              sfu_result_ready;
  logic                              lsu_result_ready;
  logic                              mma_result_ready;
  bank_write_t  [NUM_BANKS-1:0]      bank_write;
  row_data_t                         bank_write_data;
  reg_release_t                      release_reg;
  logic                              booked_write_valid;
  logic         [   BANK_W-1:0]      booked_write_bank;
  logic                              var_write_valid;
  logic         [   BANK_W-1:0]      var_write_bank;
  logic                              starve_valid;
  logic         [   BANK_W-1:0]      starve_bank;
  logic                              lsu_done_valid;
  logic         [   WARP_W-1:0]      lsu_done_warp;
  logic                              sfu_done_valid;
  logic         [   WARP_W-1:0]      sfu_done_warp;
  logic                              mma_done_valid;
  logic         [   WARP_W-1:0]      mma_done_warp;
  logic         [NUM_WARPS-1:0]      warp_quiet;

  // Bank outputs
  row_data_t    [NUM_BANKS-1:0]      bank_data;
  logic         [NUM_BANKS-1:0][2:0] bank_used;
  logic         [NUM_BANKS-1:0]      drain_urgent;

  // Fixed-latency units
  logic                              alu_result_valid;
  logic         [   WARP_W-1:0]      alu_result_warp;
  logic         [    REG_W-1:0]      alu_result_dst;
  logic                              fma_result_valid;
  logic         [   WARP_W-1:0]      fma_result_warp;
  logic         [    REG_W-1:0]      fma_result_dst;

  cws_dispatch u_dispatch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_coll_busy         (i_coll_busy),
      .i_coll_ready        (i_coll_ready),
      .i_coll_uop          (i_coll_uop),
      .i_coll_operands     (i_coll_operands),
      .i_coll_older        (i_coll_older),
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
      .i_bank_used         (bank_used),
      .i_booked_write_valid(booked_write_valid),
      .i_booked_write_bank (booked_write_bank),
      .i_var_write_valid   (var_write_valid),
      .i_var_write_bank    (var_write_bank),
      .i_starve_valid      (starve_valid),
      .i_starve_bank       (starve_bank),
      .i_lsu_done_valid    (lsu_done_valid),
      .i_lsu_done_warp     (lsu_done_warp),
      .i_sfu_done_valid    (sfu_done_valid),
      .i_sfu_done_warp     (sfu_done_warp),
      .i_mma_done_valid    (mma_done_valid),
      .i_mma_done_warp     (mma_done_warp),
      .o_retire_valid      (retire_valid),
      .o_retire_warp       (retire_warp)
  );

  cws_writeback u_writeback (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_booking           (booking),
      .i_alu_result_valid  (alu_result_valid),
      .i_alu_result_warp   (alu_result_warp),
      .i_alu_result_dst    (alu_result_dst),
      .i_alu_result_data   (i_alu_result_data),
      .i_fma_result_valid  (fma_result_valid),
      .i_fma_result_warp   (fma_result_warp),
      .i_fma_result_dst    (fma_result_dst),
      .i_fma_result_data   (i_fma_result_data),
      .i_sfu_result_valid  (i_sfu_result_valid),
      .o_sfu_result_ready  (sfu_result_ready),
      .i_sfu_result        (i_sfu_result),
      .i_sfu_result_data   (i_sfu_result_data),
      .i_lsu_result_valid  (i_lsu_result_valid),
      .o_lsu_result_ready  (lsu_result_ready),
      .i_lsu_result        (i_lsu_result),
      .i_lsu_result_data   (i_lsu_result_data),
      .i_mma_result_valid  (i_mma_result_valid),
      .o_mma_result_ready  (mma_result_ready),
      .i_mma_result        (i_mma_result),
      .i_mma_result_data   (i_mma_result_data),
      .i_alloc_base        (i_alloc_base),
      .i_bank_used         (bank_used),
      .i_booked            (booked),
      .o_bank_write        (bank_write),
      .o_bank_write_data   (bank_write_data),
      .o_release           (release_reg),
      .o_booked_write_valid(booked_write_valid),
      .o_booked_write_bank (booked_write_bank),
      .o_var_write_valid   (var_write_valid),
      .o_var_write_bank    (var_write_bank),
      .o_starve_valid      (starve_valid),
      .o_starve_bank       (starve_bank),
      .o_lsu_done_valid    (lsu_done_valid),
      .o_lsu_done_warp     (lsu_done_warp),
      .o_sfu_done_valid    (sfu_done_valid),
      .o_sfu_done_warp     (sfu_done_warp),
      .o_mma_done_valid    (mma_done_valid),
      .o_mma_done_warp     (mma_done_warp),
      .i_issue_valid       (i_issue_valid),
      .i_issue_warp        (i_issue_warp),
      .i_retire_valid      (retire_valid),
      .i_retire_warp       (retire_warp),
      .i_ctrl_retire_valid (i_ctrl_retire_valid),
      .i_ctrl_retire_warp  (i_ctrl_retire_warp),
      .o_warp_quiet        (warp_quiet)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    cws_rf_bank u_rf_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_read_valid  (i_read_valid[b]),
        .i_read_row    (i_read_row[b]),
        .o_read_data   (bank_data[b]),
        .i_write       (bank_write[b]),
        .i_write_data  (bank_write_data),
        .i_booked      (booked[b]),
        .o_used        (bank_used[b]),
        .o_drain_urgent(drain_urgent[b])
    );
  end

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Input rules
  // Collector age is a strict order of the busy collectors, a busy
  // collector holds a known unit, the arbiter grants no read on a bank that
  // must drain, and a variable result stays on its port until taken.
  logic  sfu_hold_r;
  logic  lsu_hold_r;
  logic  mma_hold_r;
  vres_t sfu_result_r;
  vres_t lsu_result_r;
  vres_t mma_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfu_hold_r <= 1'b0;
      lsu_hold_r <= 1'b0;
      mma_hold_r <= 1'b0;
    end else begin
      sfu_hold_r <= i_sfu_result_valid && !sfu_result_ready;
      lsu_hold_r <= i_lsu_result_valid && !lsu_result_ready;
      mma_hold_r <= i_mma_result_valid && !mma_result_ready;
    end
    sfu_result_r <= i_sfu_result;
    lsu_result_r <= i_lsu_result;
    mma_result_r <= i_mma_result;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (i_coll_busy[c]) begin
        assume (i_coll_uop[c].entry.unit <= UNIT_MMA);
      end
      assume (!i_coll_older[c][c]);
      for (int d = 0; d < NUM_COLLECTORS; d++) begin
        if ((c != d) && i_coll_busy[c] && i_coll_busy[d]) begin
          assume (i_coll_older[c][d] != i_coll_older[d][c]);
          for (int e = 0; e < NUM_COLLECTORS; e++) begin
            if (i_coll_busy[e] && i_coll_older[c][d] && i_coll_older[d][e]) begin
              assume (i_coll_older[c][e]);
            end
          end
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_read_valid[b]) begin
        assume (!drain_urgent[b]);
      end
    end
    if (sfu_hold_r) begin
      assume (i_sfu_result_valid && (i_sfu_result == sfu_result_r));
    end
    if (lsu_hold_r) begin
      assume (i_lsu_result_valid && (i_lsu_result == lsu_result_r));
    end
    if (mma_hold_r) begin
      assume (i_mma_result_valid && (i_mma_result == mma_result_r));
    end

    // Two result ports at a time
    // With all three active the solver needs about three times the
    // proof's time limit, so each task leaves one port idle, and the
    // result queue proof covers the three together.
`ifdef CWS_WB_IDLE_SFU
    assume (!i_sfu_result_valid);
`elsif CWS_WB_IDLE_LSU
    assume (!i_lsu_result_valid);
`elsif CWS_WB_IDLE_MMA
    assume (!i_mma_result_valid);
`endif
  end

  // Unit latencies of the interface specification, section Execution ports
  localparam int SPEC_ALU_LATENCY = 4;
  localparam int SPEC_FMA_LATENCY = 6;

  // ALU and FMA models
  // Each dispatch with a destination returns exactly one result,
  // SPEC_ALU_LATENCY or SPEC_FMA_LATENCY cycles after the dispatch cycle. One
  // more stage gives the cycle of its register-file write.
  typedef struct packed {
    logic                 valid;
    logic [WARP_W-1:0]    warp;
    logic [REG_W-1:0]     dst;
    logic [NUM_LANES-1:0] mask;
  } result_t;

  result_t [SPEC_ALU_LATENCY:0] alu_pipe_r;
  result_t [SPEC_FMA_LATENCY:0] fma_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_pipe_r <= '0;
      fma_pipe_r <= '0;
    end else begin
      alu_pipe_r[0] <= '{alu_valid && alu.dst_en, alu.warp, alu.dst, alu.mask};
      fma_pipe_r[0] <= '{fma_valid && fma.dst_en, fma.warp, fma.dst, fma.mask};
      for (int i = 1; i <= SPEC_ALU_LATENCY; i++) begin
        alu_pipe_r[i] <= alu_pipe_r[i-1];
      end
      for (int i = 1; i <= SPEC_FMA_LATENCY; i++) begin
        fma_pipe_r[i] <= fma_pipe_r[i-1];
      end
    end
  end

  assign alu_result_valid = alu_pipe_r[SPEC_ALU_LATENCY-1].valid;
  assign alu_result_warp  = alu_pipe_r[SPEC_ALU_LATENCY-1].warp;
  assign alu_result_dst   = alu_pipe_r[SPEC_ALU_LATENCY-1].dst;
  assign fma_result_valid = fma_pipe_r[SPEC_FMA_LATENCY-1].valid;
  assign fma_result_warp  = fma_pipe_r[SPEC_FMA_LATENCY-1].warp;
  assign fma_result_dst   = fma_pipe_r[SPEC_FMA_LATENCY-1].dst;

  // Variable results in order
  // The queue is first in, first out, so every variable write must match
  // the oldest accepted result with a destination that is not yet written.
  localparam int REF_DEPTH = 8;
  localparam int REF_PTR_W = $clog2(REF_DEPTH);

  result_t [REF_DEPTH-1:0] ref_r;
  logic    [REF_PTR_W-1:0] ref_head_r;
  logic    [REF_PTR_W-1:0] ref_tail_r;
  logic    [  REF_PTR_W:0] ref_count_r;
  logic                    sfu_take;
  logic                    lsu_take;
  logic                    mma_take;
  logic    [REF_PTR_W-1:0] lsu_slot;
  logic    [REF_PTR_W-1:0] mma_slot;
  result_t                 ref_head;

  // Results taken in one cycle are queued SFU, LSU, MMA
  assign sfu_take = i_sfu_result_valid && sfu_result_ready && i_sfu_result.dst_en;
  assign lsu_take = i_lsu_result_valid && lsu_result_ready && i_lsu_result.dst_en;
  assign mma_take = i_mma_result_valid && mma_result_ready && i_mma_result.dst_en;
  assign lsu_slot = ref_tail_r + REF_PTR_W'(sfu_take);
  assign mma_slot = lsu_slot + REF_PTR_W'(lsu_take);
  assign ref_head = ref_r[ref_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_head_r  <= '0;
      ref_tail_r  <= '0;
      ref_count_r <= '0;
    end else begin
      if (sfu_take) begin
        ref_r[ref_tail_r] <= '{1'b1, i_sfu_result.warp, i_sfu_result.dst, i_sfu_result.mask};
      end
      if (lsu_take) begin
        ref_r[lsu_slot] <= '{1'b1, i_lsu_result.warp, i_lsu_result.dst, i_lsu_result.mask};
      end
      if (mma_take) begin
        ref_r[mma_slot] <= '{1'b1, i_mma_result.warp, i_mma_result.dst, i_mma_result.mask};
      end
      ref_tail_r <= mma_slot + REF_PTR_W'(mma_take);
      ref_head_r <= ref_head_r + REF_PTR_W'(var_write_valid);
      ref_count_r <= ref_count_r + (REF_PTR_W + 1)'(sfu_take) + (REF_PTR_W + 1)'(lsu_take)
          + (REF_PTR_W + 1)'(mma_take) - (REF_PTR_W + 1)'(var_write_valid);
    end
  end

  // Bank write valids
  logic [NUM_BANKS-1:0] write_valid;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_valid[b] = bank_write[b].valid;
    end
  end

  // One register-file write per cycle
  p_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_valid & (write_valid - 1'b1)) == '0);

  // No result slot booked twice: ALU and FMA results never meet, and each
  // arrives in the cycle its booking comes due
  p_slot_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (booking.valid == (alu_result_valid || fma_result_valid))
      && !(alu_result_valid && fma_result_valid)
      && (!booking.valid || (booking.fma == fma_result_valid)));

  // Fixed results written once, in their write cycle, with the dispatch
  // mask
  p_fixed_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (booked_write_valid
          == (alu_pipe_r[SPEC_ALU_LATENCY].valid || fma_pipe_r[SPEC_FMA_LATENCY].valid))
      && !(alu_pipe_r[SPEC_ALU_LATENCY].valid && fma_pipe_r[SPEC_FMA_LATENCY].valid));

  p_fixed_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !alu_pipe_r[SPEC_ALU_LATENCY].valid
      || (release_reg.valid
          && (release_reg.warp == alu_pipe_r[SPEC_ALU_LATENCY].warp)
          && (release_reg.reg_num == alu_pipe_r[SPEC_ALU_LATENCY].dst)
          && (bank_write[booked_write_bank].mask == alu_pipe_r[SPEC_ALU_LATENCY].mask)));

  p_fixed_release_fma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !fma_pipe_r[SPEC_FMA_LATENCY].valid
      || (release_reg.valid
          && (release_reg.warp == fma_pipe_r[SPEC_FMA_LATENCY].warp)
          && (release_reg.reg_num == fma_pipe_r[SPEC_FMA_LATENCY].dst)
          && (bank_write[booked_write_bank].mask == fma_pipe_r[SPEC_FMA_LATENCY].mask)));

  // Variable results written once, in order, each by one write
  p_var_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !var_write_valid
      || ((ref_count_r != '0)
          && release_reg.valid
          && (release_reg.warp == ref_head.warp)
          && (release_reg.reg_num == ref_head.dst)
          && (bank_write[var_write_bank].mask == ref_head.mask)));

  p_var_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_count_r <= (REF_PTR_W + 1)'(4));

  // Credits
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_credit
    p_credit_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (4'(booked[b]) + 4'(bank_used[b])) <= 4'(WBUF_ENTRIES));

    p_write_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !write_valid[b] || (bank_used[b] < 3'(WBUF_ENTRIES)));
  end

endmodule
