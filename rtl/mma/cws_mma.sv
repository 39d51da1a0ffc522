// Cuyuni-WS matrix-multiply-accumulate unit

module cws_mma
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;
  import cws_pkg::disp_t;
  import cws_pkg::operands_t;
  import cws_pkg::row_data_t;
  import cws_pkg::vres_t;
  import cws_mma_pkg::*;
#(
    parameter int COUNTER_W = MMA_COUNTER_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Request port
    input  logic                        i_req_valid,
    output logic                        o_req_ready,
    input  disp_t                       i_req,
    input  operands_t                   i_req_operands,
    // Result port
    output logic                        o_result_valid,
    input  logic                        i_result_ready,
    output vres_t                       o_result,
    output row_data_t                   o_result_data,
    // Error event
    output logic                        o_error_valid,
    output mma_error_t                  o_error,
    // APB4
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    input  logic       [APB_ADDR_W-1:0] i_paddr,
    input  logic       [APB_DATA_W-1:0] i_pwdata,
    input  logic       [           3:0] i_pstrb,
    input  logic       [           2:0] i_pprot,
    output logic                        o_pready,
    output logic       [APB_DATA_W-1:0] o_prdata,
    output logic                        o_pslverr
);

  if ((cws_pkg::NUM_LANES != 16) && (cws_pkg::NUM_LANES != 32)) begin : g_size_check
    $error(
        "cws_mma: NUM_LANES is %0d, the unit is defined at 16 and 32 lanes only", cws_pkg::NUM_LANES
    );
  end

  // Skid buffer head
  logic                                                    head_valid;
  mma_uop_t                                                head;
  operands_t                                               head_operands;
  logic                                                    head_pop;

  // Array
  mma_vector_t [        MMA_HALF-1:0]                      m1_a;
  mma_vector_t [        MMA_HALF-1:0]                      m1_b;
  logic        [        MMA_HALF-1:0][cws_pkg::DATA_W-1:0] m1_c;
  logic                                                    m1_a_signed;
  logic                                                    m1_b_signed;
  logic                                                    m3_valid;
  logic                                                    m3_pass;
  mma_uop_t                                                m3_uop;
  logic        [        MMA_HALF-1:0][cws_pkg::DATA_W-1:0] m3_data;
  logic        [        MMA_HALF-1:0]                      m3_clamped;

  // Credits and events
  logic                                                    result_taken;
  logic        [MMA_FIFO_COUNT_W-1:0]                      credits;
  logic        [MMA_FIFO_COUNT_W-1:0]                      held;
  logic                                                    event_uop;
  logic                                                    event_busy;
  logic                                                    event_result_stall;
  logic        [ MMA_SAT_COUNT_W-1:0]                      event_saturated;

  cws_mma_accept u_accept (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (o_req_ready),
      .i_req          (i_req),
      .i_req_operands (i_req_operands),
      .o_head_valid   (head_valid),
      .o_head         (head),
      .o_head_operands(head_operands),
      .i_head_pop     (head_pop),
      .o_accept       (event_uop)
  );

  cws_mma_seq u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .i_head_operands(head_operands),
      .o_head_pop     (head_pop),
      .o_m1_a         (m1_a),
      .o_m1_b         (m1_b),
      .o_m1_c         (m1_c),
      .o_m1_a_signed  (m1_a_signed),
      .o_m1_b_signed  (m1_b_signed),
      .o_m3_valid     (m3_valid),
      .o_m3_pass      (m3_pass),
      .o_m3_uop       (m3_uop),
      .i_result_taken (result_taken),
      .o_credits      (credits),
      .o_busy         (event_busy)
  );

  // Dot-product lanes
  for (genvar d = 0; d < MMA_HALF; d++) begin : g_dot
    cws_mma_dot u_dot (
        .i_clk     (i_clk),
        .i_a       (m1_a[d]),
        .i_b       (m1_b[d]),
        .i_c       (m1_c[d]),
        .i_a_signed(m1_a_signed),
        .i_b_signed(m1_b_signed),
        .i_saturate(m3_uop.saturate),
        .o_d       (m3_data[d]),
        .o_clamped (m3_clamped[d])
    );
  end

  cws_mma_result u_result (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_m3_valid    (m3_valid),
      .i_m3_pass     (m3_pass),
      .i_m3_uop      (m3_uop),
      .i_m3_data     (m3_data),
      .i_m3_clamped  (m3_clamped),
      .o_result_valid(o_result_valid),
      .i_result_ready(i_result_ready),
      .o_result      (o_result),
      .o_result_data (o_result_data),
      .o_error_valid (o_error_valid),
      .o_error       (o_error),
      .o_result_taken(result_taken),
      .o_result_stall(event_result_stall),
      .o_saturated   (event_saturated),
      .o_held        (held)
  );

  cws_mma_apb_regs #(
      .COUNTER_W(COUNTER_W)
  ) u_apb_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_pready            (o_pready),
      .o_prdata            (o_prdata),
      .o_pslverr           (o_pslverr),
      .i_event_uop         (event_uop),
      .i_event_busy        (event_busy),
      .i_event_result_stall(event_result_stall),
      .i_event_saturated   (event_saturated),
      .i_error_valid       (o_error_valid),
      .i_error             (o_error)
  );

  // Assertions
`ifndef SYNTHESIS
  // Micro-ops in M1 to M4, counted once each by their second pass
  logic [MMA_FIFO_COUNT_W-1:0] in_flight;
  assign in_flight = MMA_FIFO_COUNT_W'(u_seq.second_pass_r)
      + MMA_FIFO_COUNT_W'(u_seq.m2_valid_r && u_seq.m2_pass_r)
      + MMA_FIFO_COUNT_W'(u_seq.m3_valid_r && u_seq.m3_pass_r);

  a_credits_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits == (in_flight + held))
  else
    $error(
        "cws_mma: %0d credits for %0d micro-ops in M1 to M4 and %0d held", credits, in_flight, held
    );

  // Nothing after M1 waits, so a pass reaches M3 exactly two cycles later
  a_array_never_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_busy |-> ##2 (m3_valid && (m3_pass == $past(
      u_seq.second_pass_r, 2
  ))))
  else $error("cws_mma: a pass did not reach M3 two cycles after M1");

  a_result_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_result_valid)
  else $error("cws_mma: result offered after a reset edge");

  a_error_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_error_valid)
  else $error("cws_mma: error event in reset");
`endif

endmodule
