// Matrix-multiply-accumulate unit proof harness, with one proof's checks picked by a define

module cws_mma_env_props
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;
  import cws_pkg::NUM_LANES;
  import cws_pkg::disp_t;
  import cws_pkg::operands_t;
  import cws_pkg::row_data_t;
  import cws_pkg::vres_t;
  import cws_mma_pkg::*;
(
    input logic                       i_clk,
    // Request and result ports
    input logic                       i_req_valid,
    input disp_t                      i_req,
    input operands_t                  i_req_operands,
    input logic                       i_result_ready,
    // APB4
    input logic                       i_psel,
    input logic                       i_penable,
    input logic                       i_pwrite,
    input logic      [APB_ADDR_W-1:0] i_paddr,
    input logic      [APB_DATA_W-1:0] i_pwdata,
    input logic      [           3:0] i_pstrb,
    input logic      [           2:0] i_pprot
);

  // Reset in the first cycle only
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Unit
  // No check reads the operands, the result rows, the error event or the
  // APB slave, so the bit-blasted model keeps only the control path.
  logic                        req_ready;
  logic                        result_valid;
  vres_t                       result;
  row_data_t                   result_data;
  logic                        error_valid;
  mma_error_t                  error;
  logic                        pready;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pslverr;

  cws_mma u_mma (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (req_ready),
      .i_req         (i_req),
      .i_req_operands(i_req_operands),
      .o_result_valid(result_valid),
      .i_result_ready(i_result_ready),
      .o_result      (result),
      .o_result_data (result_data),
      .o_error_valid (error_valid),
      .o_error       (error),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_pready      (pready),
      .o_prdata      (prdata),
      .o_pslverr     (pslverr)
  );

  // Handshakes and tags
  // Every accepted micro-op carries its acceptance number in its mask, which
  // the unit only copies, so a result names the micro-op it belongs to. The
  // numbers wrap at 2^16, far beyond the six micro-ops the unit can hold.
  logic                 accept;
  logic                 take;
  logic [NUM_LANES-1:0] accepted_r;
  logic [NUM_LANES-1:0] taken_r;

  assign accept = i_req_valid && req_ready;
  assign take   = result_valid && i_result_ready && rst_n;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      accepted_r <= '0;
      taken_r    <= '0;
    end else begin
      accepted_r <= accepted_r + NUM_LANES'(accept);
      taken_r    <= taken_r + NUM_LANES'(take);
    end
  end

  // Held offer
  logic  req_hold_r;
  disp_t req_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      req_hold_r <= 1'b0;
    end else begin
      req_hold_r <= i_req_valid && !req_ready;
    end
    req_r <= i_req;
  end

  // Input rules
  // The issue stage keeps an offered micro-op until it is taken, and the
  // result port takes nothing in reset. Opcode, warp, destination and pc
  // are free, so error micro-ops mix with valid ones. The operands are free
  // in every cycle, held offer or not, since only the array reads them.
  always_comb begin
    if (!rst_n) begin
      assume (!i_result_ready);
    end
    if (req_hold_r) begin
      assume (i_req_valid && (i_req == req_r));
    end
    if (i_req_valid) begin
      assume (i_req.mask == accepted_r);
    end
  end

  cws_mma_props u_props (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_take        (take),
      .i_result_tag  (result.mask),
      .i_accepted    (accepted_r),
      .i_taken       (taken_r),
      .i_result_ready(i_result_ready),
      .skid_count_r  (u_mma.u_accept.count_r),
      .skid_head_r   (u_mma.u_accept.head_r),
      .skid_tail_r   (u_mma.u_accept.tail_r),
      .head_pop      (u_mma.head_pop),
      .start         (u_mma.u_seq.start),
      .m1_valid      (u_mma.u_seq.m1_valid),
      .second_pass_r (u_mma.u_seq.second_pass_r),
      .credits_r     (u_mma.u_seq.credits_r),
      .m2_valid_r    (u_mma.u_seq.m2_valid_r),
      .m2_pass_r     (u_mma.u_seq.m2_pass_r),
      .m2_uop_r      (u_mma.u_seq.m2_uop_r),
      .m3_valid_r    (u_mma.u_seq.m3_valid_r),
      .m3_pass_r     (u_mma.u_seq.m3_pass_r),
      .m3_uop_r      (u_mma.u_seq.m3_uop_r),
      .join_valid_r  (u_mma.u_result.join_valid_r),
      .join_uop_r    (u_mma.u_result.join_uop_r),
      .entry_r       (u_mma.u_result.entry_r),
      .write_ptr_r   (u_mma.u_result.write_ptr_r),
      .read_ptr_r    (u_mma.u_result.read_ptr_r),
      .fifo_count_r  (u_mma.u_result.count_r),
      .push          (u_mma.u_result.push),
      .pop           (u_mma.u_result.pop)
  );

endmodule
