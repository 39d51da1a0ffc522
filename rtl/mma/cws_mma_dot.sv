// Matrix-multiply-accumulate unit dot-product lane
//
// Sixteen byte products of A and B, each byte extended to 9 bits with its
// sign or with zero, are summed exactly with C and returned wrapped to 32
// bits or clamped to the signed 32-bit range. M1 forms the products and
// four partial sums, M2 adds them with C into 33 bits and M3 clamps. The
// data registers are not reset, because the sequencer's tags say when they
// hold a pass.

module cws_mma_dot
  import cws_pkg::DATA_W;
  import cws_mma_pkg::*;
(
    input  logic                     i_clk,
    // M1
    input  mma_vector_t              i_a,
    input  mma_vector_t              i_b,
    input  logic        [DATA_W-1:0] i_c,
    input  logic                     i_a_signed,
    input  logic                     i_b_signed,
    // M3
    input  logic                     i_saturate,
    output logic        [DATA_W-1:0] o_d,
    output logic                     o_clamped
);

  localparam int EXT_W = MMA_BYTE_W + 1;
  localparam logic [DATA_W-1:0] MAX_VALUE = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic [DATA_W-1:0] MIN_VALUE = {1'b1, {(DATA_W - 1) {1'b0}}};

  // M1 products and partial sums
  logic [     MMA_K-1:0][        EXT_W-1:0] a_ext;
  logic [     MMA_K-1:0][        EXT_W-1:0] b_ext;
  logic [     MMA_K-1:0][MMA_PRODUCT_W-1:0] product;
  logic [MMA_GROUPS-1:0][MMA_PARTIAL_W-1:0] partial;

  // M1/M2 registers
  logic [MMA_GROUPS-1:0][MMA_PARTIAL_W-1:0] partial_r;
  logic [    DATA_W-1:0]                    c_r;

  // M2 sum and M2/M3 register
  logic [ MMA_SUM_W-1:0]                    sum;
  logic [ MMA_SUM_W-1:0]                    sum_r;
  logic                                     overflow;

  // Extension and products
  always_comb begin
    for (int k = 0; k < MMA_K; k++) begin
      a_ext[k]   = {i_a_signed && i_a[k][MMA_BYTE_W-1], i_a[k]};
      b_ext[k]   = {i_b_signed && i_b[k][MMA_BYTE_W-1], i_b[k]};
      product[k] = MMA_PRODUCT_W'($signed(a_ext[k]) * $signed(b_ext[k]));
    end
  end

  // Partial sums of four products
  always_comb begin
    for (int g = 0; g < MMA_GROUPS; g++) begin
      partial[g] = '0;
      for (int k = 0; k < MMA_GROUP_K; k++) begin
        partial[g] = partial[g] + MMA_PARTIAL_W'($signed(product[g*MMA_GROUP_K+k]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    partial_r <= partial;
    c_r       <= i_c;
  end

  // Exact sum with C
  always_comb begin
    sum = MMA_SUM_W'($signed(c_r));
    for (int g = 0; g < MMA_GROUPS; g++) begin
      sum = sum + MMA_SUM_W'($signed(partial_r[g]));
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum;
  end

  // Wrap or clamp
  // The 33-bit sum is exact, so it leaves the 32-bit range exactly when its
  // two top bits differ.
  assign overflow = sum_r[MMA_SUM_W-1] != sum_r[MMA_SUM_W-2];
  assign o_clamped = i_saturate && overflow;
  assign o_d = !o_clamped ? sum_r[DATA_W-1:0] : (sum_r[MMA_SUM_W-1] ? MIN_VALUE : MAX_VALUE);

  // Assertions
`ifndef SYNTHESIS
  a_clamp_to_limit :
  assert property (@(posedge i_clk) o_clamped |-> ((o_d == MIN_VALUE) || (o_d == MAX_VALUE)))
  else $error("cws_mma_dot: clamped sum is not a limit");

  a_clamp_sign :
  assert property (@(posedge i_clk) o_clamped |-> (o_d[DATA_W-1] == sum_r[MMA_SUM_W-1]))
  else $error("cws_mma_dot: clamped to the wrong limit");
`endif

endmodule
