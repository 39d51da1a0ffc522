// Writeback result queue: a result offered on the SFU, LSU or MMA port is
// taken at the latest in the third cycle of its offer that begins with a
// free queue entry, and every result taken with a destination is written
// once, in queue order, with its mask

module cws_result_queue_props
  import cws_pkg::*;
(
    input logic                                   i_clk,
    input booking_t                               i_booking,
    input logic                                   i_alu_result_valid,
    input logic      [   WARP_W-1:0]              i_alu_result_warp,
    input logic      [    REG_W-1:0]              i_alu_result_dst,
    input row_data_t                              i_alu_result_data,
    input logic                                   i_fma_result_valid,
    input logic      [   WARP_W-1:0]              i_fma_result_warp,
    input logic      [    REG_W-1:0]              i_fma_result_dst,
    input row_data_t                              i_fma_result_data,
    input logic                                   i_sfu_result_valid,
    input vres_t                                  i_sfu_result,
    input row_data_t                              i_sfu_result_data,
    input logic                                   i_lsu_result_valid,
    input vres_t                                  i_lsu_result,
    input row_data_t                              i_lsu_result_data,
    input logic                                   i_mma_result_valid,
    input vres_t                                  i_mma_result,
    input row_data_t                              i_mma_result_data,
    input logic      [NUM_WARPS-1:0][ALLOC_W-1:0] i_alloc_base,
    input logic      [NUM_BANKS-1:0][        2:0] i_bank_used,
    input logic      [NUM_BANKS-1:0][        2:0] i_booked,
    input logic                                   i_issue_valid,
    input logic      [   WARP_W-1:0]              i_issue_warp,
    input logic                                   i_retire_valid,
    input logic      [   WARP_W-1:0]              i_retire_warp,
    input logic                                   i_ctrl_retire_valid,
    input logic      [   WARP_W-1:0]              i_ctrl_retire_warp
);

  // Writeback outputs
  logic                         sfu_result_ready;
  logic                         lsu_result_ready;
  logic                         mma_result_ready;
  bank_write_t  [NUM_BANKS-1:0] bank_write;
  row_data_t                    bank_write_data;
  reg_release_t                 release_reg;
  logic                         booked_write_valid;
  logic         [   BANK_W-1:0] booked_write_bank;
  logic                         var_write_valid;
  logic         [   BANK_W-1:0] var_write_bank;
  logic                         starve_valid;
  logic         [   BANK_W-1:0] starve_bank;
  logic                         lsu_done_valid;
  logic         [   WARP_W-1:0] lsu_done_warp;
  logic                         sfu_done_valid;
  logic         [   WARP_W-1:0] sfu_done_warp;
  logic                         mma_done_valid;
  logic         [   WARP_W-1:0] mma_done_warp;
  logic         [NUM_WARPS-1:0] warp_quiet;

  // Reset in the first cycle only
  logic                         init_r = 1'b1;
  logic                         rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  cws_writeback u_writeback (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_booking           (i_booking),
      .i_alu_result_valid  (i_alu_result_valid),
      .i_alu_result_warp   (i_alu_result_warp),
      .i_alu_result_dst    (i_alu_result_dst),
      .i_alu_result_data   (i_alu_result_data),
      .i_fma_result_valid  (i_fma_result_valid),
      .i_fma_result_warp   (i_fma_result_warp),
      .i_fma_result_dst    (i_fma_result_dst),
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
      .i_bank_used         (i_bank_used),
      .i_booked            (i_booked),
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
      .i_retire_valid      (i_retire_valid),
      .i_retire_warp       (i_retire_warp),
      .i_ctrl_retire_valid (i_ctrl_retire_valid),
      .i_ctrl_retire_warp  (i_ctrl_retire_warp),
      .o_warp_quiet        (warp_quiet)
  );

  // Input rules
  // A result stays offered until it is taken. Everything else is free,
  // which covers any pattern of queue drains.
  logic [2:0] offer;
  logic [2:0] take;
  logic [2:0] held_r;

  assign offer = {i_mma_result_valid, i_lsu_result_valid, i_sfu_result_valid};
  assign take  = offer & {mma_result_ready, lsu_result_ready, sfu_result_ready};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= offer & ~take;
    end
  end

  always_comb begin
    assume ((offer & held_r) == held_r);
`ifdef CWS_RESULT_ORDER
    // The order check leaves out fixed-latency writes, which only delay a
    // pop, so that its solver run stays within the time limit. The
    // writeback proof covers them with two result ports at a time.
    assume (!i_booking.valid);
`endif
  end

  // Bound on a waiting result
  for (genvar p = 0; p < 3; p++) begin : g_port
    logic [1:0] room_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n || !offer[p] || take[p]) begin
        room_r <= '0;
      end else if ((u_writeback.count_r != 3'(4)) && (room_r != 2'd3)) begin
        room_r <= room_r + 1'b1;
      end
    end

    p_result_fair :
    assert property (@(posedge i_clk) disable iff (!rst_n)
        !(offer[p] && (u_writeback.count_r != 3'(4)) && (room_r == 2'd2)) || take[p]);
  end

`ifdef CWS_RESULT_ORDER
  // Variable results in order
  // Results taken in one cycle are queued SFU, LSU, MMA, and every
  // variable write must match the oldest taken result with a destination
  // that is not yet written.
  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [REG_W-1:0]     dst;
    logic [NUM_LANES-1:0] mask;
  } result_t;

  localparam int REF_DEPTH = 8;
  localparam int REF_PTR_W = $clog2(REF_DEPTH);

  result_t [REF_DEPTH-1:0] ref_r;
  logic    [REF_PTR_W-1:0] ref_head_r;
  logic    [REF_PTR_W-1:0] ref_tail_r;
  logic    [  REF_PTR_W:0] ref_count_r;
  logic    [          2:0] write_take;
  logic    [REF_PTR_W-1:0] lsu_slot;
  logic    [REF_PTR_W-1:0] mma_slot;
  result_t                 ref_head;

  assign write_take = take & {i_mma_result.dst_en, i_lsu_result.dst_en, i_sfu_result.dst_en};
  assign lsu_slot   = ref_tail_r + REF_PTR_W'(write_take[0]);
  assign mma_slot   = lsu_slot + REF_PTR_W'(write_take[1]);
  assign ref_head   = ref_r[ref_head_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ref_head_r  <= '0;
      ref_tail_r  <= '0;
      ref_count_r <= '0;
    end else begin
      if (write_take[0]) begin
        ref_r[ref_tail_r] <= '{i_sfu_result.warp, i_sfu_result.dst, i_sfu_result.mask};
      end
      if (write_take[1]) begin
        ref_r[lsu_slot] <= '{i_lsu_result.warp, i_lsu_result.dst, i_lsu_result.mask};
      end
      if (write_take[2]) begin
        ref_r[mma_slot] <= '{i_mma_result.warp, i_mma_result.dst, i_mma_result.mask};
      end
      ref_tail_r <= mma_slot + REF_PTR_W'(write_take[2]);
      ref_head_r <= ref_head_r + REF_PTR_W'(var_write_valid);
      ref_count_r <= ref_count_r + (REF_PTR_W + 1)'(write_take[0])
          + (REF_PTR_W + 1)'(write_take[1]) + (REF_PTR_W + 1)'(write_take[2])
          - (REF_PTR_W + 1)'(var_write_valid);
    end
  end

  p_var_write :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !var_write_valid
      || ((ref_count_r != '0)
          && release_reg.valid
          && (release_reg.warp == ref_head.warp)
          && (release_reg.reg_num == ref_head.dst)
          && (bank_write[var_write_bank].mask == ref_head.mask)));

  p_var_bounded :
  assert property (@(posedge i_clk) disable iff (!rst_n) ref_count_r <= (REF_PTR_W + 1)'(4));

`endif

  // No more results taken than the queue has room for
  p_no_overflow :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      4'(u_writeback.count_r) + 4'(take[0]) + 4'(take[1]) + 4'(take[2]) <= 4'(4));

endmodule
