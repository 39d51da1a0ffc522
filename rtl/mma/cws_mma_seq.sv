// Matrix-multiply-accumulate unit pass sequencer
//
// The head of the skid buffer goes through the half-width array in two
// passes on back-to-back cycles, the lower half of the lanes first, and is
// popped after the second. A micro-op starts only when it can take a result
// FIFO slot, counted from registered state, so nothing after M1 ever waits.
// We also gather each dot-product lane's A row, B column and C word here
// and send the pass and micro-op tags down with the data.

module cws_mma_seq
  import cws_pkg::NUM_LANES;
  import cws_pkg::DATA_W;
  import cws_pkg::operands_t;
  import cws_mma_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    // Head of the skid buffer
    input  logic                                           i_head_valid,
    input  mma_uop_t                                       i_head,
    input  operands_t                                      i_head_operands,
    output logic                                           o_head_pop,
    // M1 operands of each dot-product lane
    output mma_vector_t [        MMA_HALF-1:0]             o_m1_a,
    output mma_vector_t [        MMA_HALF-1:0]             o_m1_b,
    output logic        [        MMA_HALF-1:0][DATA_W-1:0] o_m1_c,
    output logic                                           o_m1_a_signed,
    output logic                                           o_m1_b_signed,
    // M3 tag
    output logic                                           o_m3_valid,
    output logic                                           o_m3_pass,
    output mma_uop_t                                       o_m3_uop,
    // Result credits
    input  logic                                           i_result_taken,
    output logic        [MMA_FIFO_COUNT_W-1:0]             o_credits,
    // Event
    output logic                                           o_busy
);

  localparam int SRC_A = 0;
  localparam int SRC_B = 1;
  localparam int SRC_C = 2;
  localparam int HALF_QUADS = MMA_QUADS / 2;

  // Pass state
  logic                            second_pass_r;
  logic                            start;
  logic                            m1_valid;
  logic     [MMA_FIFO_COUNT_W-1:0] credits_r;

  // Tags down the array
  logic                            m2_valid_r;
  logic                            m2_pass_r;
  mma_uop_t                        m2_uop_r;
  logic                            m3_valid_r;
  logic                            m3_pass_r;
  mma_uop_t                        m3_uop_r;

  // Start and second pass
  // The credit test reads only registers, so the request port's ready
  // never waits on the result port.
  assign start = !second_pass_r && i_head_valid && (credits_r < MMA_FIFO_COUNT_W'(MMA_FIFO_ENTRIES));
  assign m1_valid = start || second_pass_r;
  assign o_head_pop = second_pass_r;
  assign o_busy = m1_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_pass_r <= 1'b0;
    end else begin
      second_pass_r <= start;
    end
  end

  // Result credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= '0;
    end else begin
      credits_r <= credits_r + MMA_FIFO_COUNT_W'(start) - MMA_FIFO_COUNT_W'(i_result_taken);
    end
  end

  assign o_credits = credits_r;

  // Operand gather
  // Dot-product lane d computes output lane d in pass 0 and d + L/2 in
  // pass 1. Both have the same lane in their quad, so B comes from the
  // same quad in both passes and only the slice picks it.
  for (genvar d = 0; d < MMA_HALF; d++) begin : g_gather
    localparam int QUAD = d / MMA_QUAD_LANES;
    localparam int J = d % MMA_QUAD_LANES;

    mma_vector_t a_low;
    mma_vector_t a_high;
    mma_vector_t b_slice[MMA_SLICES];

    assign a_low  = i_head_operands[SRC_A][QUAD*MMA_QUAD_LANES+:MMA_QUAD_LANES];
    assign a_high = i_head_operands[SRC_A][(QUAD+HALF_QUADS)*MMA_QUAD_LANES+:MMA_QUAD_LANES];

    for (genvar s = 0; s < MMA_SLICES; s++) begin : g_slice
      localparam int COLUMN = MMA_SLICES * J + s;
      assign b_slice[s] = i_head_operands[SRC_B][COLUMN*MMA_QUAD_LANES+:MMA_QUAD_LANES];
    end

    assign o_m1_a[d] = second_pass_r ? a_high : a_low;
    assign o_m1_c[d] = second_pass_r ? i_head_operands[SRC_C][d+MMA_HALF]
                                     : i_head_operands[SRC_C][d];

    // A slice past the last is an error whose row is zeroed, so any
    // column will do for it.
    if (MMA_SLICES == 1) begin : g_one_slice
      assign o_m1_b[d] = b_slice[0];
    end else begin : g_two_slices
      assign o_m1_b[d] = i_head.slice[0] ? b_slice[1] : b_slice[0];
    end
  end

  assign o_m1_a_signed = i_head.a_signed;
  assign o_m1_b_signed = i_head.b_signed;

  // Tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m2_valid_r <= 1'b0;
      m3_valid_r <= 1'b0;
    end else begin
      m2_valid_r <= m1_valid;
      m3_valid_r <= m2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    m2_pass_r <= second_pass_r;
    m2_uop_r  <= i_head;
    m3_pass_r <= m2_pass_r;
    m3_uop_r  <= m2_uop_r;
  end

  assign o_m3_valid = m3_valid_r;
  assign o_m3_pass  = m3_pass_r;
  assign o_m3_uop   = m3_uop_r;

  // Unused slice bit
  logic unused_slice;
  assign unused_slice = ^i_head.slice;

  // Assertions
`ifndef SYNTHESIS
  a_second_pass_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> (second_pass_r && m1_valid))
  else $error("cws_mma_seq: second pass not on the cycle after the first");

  a_second_pass_has_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_pass_r |-> i_head_valid)
  else $error("cws_mma_seq: second pass without a head");

  a_head_held_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> ($stable(
      i_head
  ) && $stable(
      i_head_operands
  )))
  else $error("cws_mma_seq: head changed between the two passes");

  a_credits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credits_r <= MMA_FIFO_COUNT_W'(MMA_FIFO_ENTRIES))
  else $error("cws_mma_seq: %0d credits in use", credits_r);

  a_taken_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_taken |-> (credits_r != '0))
  else $error("cws_mma_seq: result taken with no credit in use");

  a_m3_passes_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m3_valid && !o_m3_pass) |=> (o_m3_valid && o_m3_pass))
  else $error("cws_mma_seq: M3 pass 0 not followed by its pass 1");
`endif

endmodule
