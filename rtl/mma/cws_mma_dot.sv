// Matrix-multiply-accumulate unit dot-product lane
//
// Sixteen byte products of A and B, each byte extended to 9 bits with its
// sign or with zero, are summed exactly with C and returned wrapped to 32
// bits or clamped to the signed 32-bit range. M1 forms the Baugh-Wooley
// partial products of all sixteen and compresses them with 3:2 counters
// into two carry-save rows, M2 adds the two rows and C, and M3 clamps.
// Everything is computed modulo 2^33, which holds the exact sum.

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
  localparam int SIGN_BIT = EXT_W - 1;
  localparam int SUM_W = MMA_SUM_W;
  localparam int PRODUCT_ROWS = MMA_K * EXT_W;
  localparam int ROWS = PRODUCT_ROWS + 1;
  localparam logic [DATA_W-1:0] MAX_VALUE = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic [DATA_W-1:0] MIN_VALUE = {1'b1, {(DATA_W - 1) {1'b0}}};

  // Baugh-Wooley correction
  // The two sign rows of each product are entered inverted, which adds
  // 2^17 - 2^9 to the product, so the constant row takes that back for all
  // sixteen products.
  localparam longint CORRECTION_VALUE = longint'(MMA_K) * ((longint'(1) << EXT_W)
      - (longint'(1) << (2 * SIGN_BIT + 1)));
  localparam logic [SUM_W-1:0] CORRECTION = SUM_W'(CORRECTION_VALUE);

  // Rows left after one level of 3:2 counters
  function automatic int rows_after(int rows);
    return (rows / 3) * 2 + (rows % 3);
  endfunction

  function automatic int rows_at(int level);
    int rows;
    rows = ROWS;
    for (int l = 0; l < level; l++) begin
      rows = rows_after(rows);
    end
    return rows;
  endfunction

  function automatic int levels_to_two();
    int rows;
    int levels;
    rows   = ROWS;
    levels = 0;
    while (rows > 2) begin
      rows = rows_after(rows);
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = levels_to_two();

  // M1
  logic [ MMA_K-1:0][EXT_W-1:0] a_ext;
  logic [ MMA_K-1:0][EXT_W-1:0] b_ext;
  logic [  ROWS-1:0][SUM_W-1:0] partial_rows;
  logic [       1:0][SUM_W-1:0] carry_save;

  // M1/M2 registers
  logic [       1:0][SUM_W-1:0] carry_save_r;
  logic [DATA_W-1:0]            c_r;

  // M2 sum and M2/M3 register
  logic [ SUM_W-1:0]            sum;
  logic [ SUM_W-1:0]            sum_r;
  logic                         overflow;

  // Extension
  always_comb begin
    for (int k = 0; k < MMA_K; k++) begin
      a_ext[k] = {i_a_signed && i_a[k][MMA_BYTE_W-1], i_a[k]};
      b_ext[k] = {i_b_signed && i_b[k][MMA_BYTE_W-1], i_b[k]};
    end
  end

  // Partial products
  // Row j of product k is A shifted by j and gated by bit j of B. A bit
  // with exactly one sign bit among its two factors is inverted.
  always_comb begin
    partial_rows = '0;
    for (int k = 0; k < MMA_K; k++) begin
      for (int j = 0; j < EXT_W; j++) begin
        for (int i = 0; i < EXT_W; i++) begin
          partial_rows[k*EXT_W+j][i+j] = (a_ext[k][i] && b_ext[k][j])
              ^ ((i == SIGN_BIT) != (j == SIGN_BIT));
        end
      end
    end
    partial_rows[PRODUCT_ROWS] = CORRECTION;
  end

  // Compression tree
  // Each level takes the rows three at a time into a sum row and a carry
  // row, and passes the one or two rows left over. The carry out of the
  // top bit is dropped, as the sum is kept modulo 2^33.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int IN_ROWS = rows_at(l);
    localparam int OUT_ROWS = rows_after(IN_ROWS);
    localparam int GROUPS = IN_ROWS / 3;

    logic [ IN_ROWS-1:0][SUM_W-1:0] in_rows;
    logic [OUT_ROWS-1:0][SUM_W-1:0] out_rows;

    if (l == 0) begin : g_first
      assign in_rows = partial_rows;
    end else begin : g_next
      assign in_rows = g_level[l-1].out_rows;
    end

    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        out_rows[2*g] = in_rows[3*g] ^ in_rows[3*g+1] ^ in_rows[3*g+2];
        out_rows[2*g+1] = {
          (in_rows[3*g][SUM_W-2:0] & in_rows[3*g+1][SUM_W-2:0])
              | (in_rows[3*g][SUM_W-2:0] & in_rows[3*g+2][SUM_W-2:0])
              | (in_rows[3*g+1][SUM_W-2:0] & in_rows[3*g+2][SUM_W-2:0]),
          1'b0
        };
      end
      for (int r = 0; r < IN_ROWS - 3 * GROUPS; r++) begin
        out_rows[2*GROUPS+r] = in_rows[3*GROUPS+r];
      end
    end
  end

  assign carry_save = g_level[LEVELS-1].out_rows;

  always_ff @(posedge i_clk) begin
    carry_save_r <= carry_save;
    c_r          <= i_c;
  end

  // Exact sum with C
  assign sum = carry_save_r[0] + carry_save_r[1] + SUM_W'($signed(c_r));

  always_ff @(posedge i_clk) begin
    sum_r <= sum;
  end

  // Wrap or clamp
  // The 33-bit sum is exact, so it leaves the 32-bit range exactly when its
  // two top bits differ.
  assign overflow = sum_r[SUM_W-1] != sum_r[SUM_W-2];
  assign o_clamped = i_saturate && overflow;
  assign o_d = !o_clamped ? sum_r[DATA_W-1:0] : (sum_r[SUM_W-1] ? MIN_VALUE : MAX_VALUE);

  // Assertions
`ifndef SYNTHESIS
  a_clamp_to_limit :
  assert property (@(posedge i_clk) o_clamped |-> ((o_d == MIN_VALUE) || (o_d == MAX_VALUE)))
  else $error("cws_mma_dot: clamped sum is not a limit");

  a_clamp_sign :
  assert property (@(posedge i_clk) o_clamped |-> (o_d[DATA_W-1] == sum_r[SUM_W-1]))
  else $error("cws_mma_dot: clamped to the wrong limit");
`endif

endmodule
