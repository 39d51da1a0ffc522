// Reference arithmetic of the matrix-multiply-accumulate unit

package cws_mma_ref_pkg;

  import cws_pkg::*;

  // Sizes
  localparam int REF_K = 16;
  localparam int REF_QUADS = NUM_LANES / 4;
  localparam int REF_SLICES = NUM_LANES / 16;

  // Error causes, as numbered on the error event
  localparam logic [1:0] REF_ERR_NONE = 2'd0;
  localparam logic [1:0] REF_ERR_OPCODE = 2'd1;
  localparam logic [1:0] REF_ERR_SLICE = 2'd2;

  localparam longint SIGNED_MAX = 64'sd2147483647;
  localparam longint SIGNED_MIN = -64'sd2147483648;

  // Opcode fields, bit 0 first
  typedef struct {
    bit a_signed;
    bit b_signed;
    bit saturate;
    int slice;
    bit reserved;
  } ref_op_t;

  function automatic ref_op_t ref_decode(logic [OPCODE_W-1:0] opcode);
    ref_op_t op;
    op.a_signed = opcode[0];
    op.b_signed = opcode[1];
    op.saturate = opcode[2];
    op.slice = int'(opcode[4:3]);
    op.reserved = opcode[7:5] != 3'd0;
    return op;
  endfunction

  function automatic logic [1:0] ref_cause(logic [OPCODE_W-1:0] opcode);
    ref_op_t op;
    op = ref_decode(opcode);
    if (op.reserved) return REF_ERR_OPCODE;
    if (op.slice >= REF_SLICES) return REF_ERR_SLICE;
    return REF_ERR_NONE;
  endfunction

  // One byte of a row as an integer
  function automatic longint ref_byte(row_data_t row, int lane, int index, bit is_signed);
    logic [7:0] value;
    value = row[lane][8*index+:8];
    if (is_signed) return longint'(signed'(value));
    return longint'(value);
  endfunction

  // Matrix elements in the register layout
  function automatic longint element_a(row_data_t a, int q, int k, bit is_signed);
    return ref_byte(a, 4 * q + k / 4, k % 4, is_signed);
  endfunction

  function automatic longint element_b(row_data_t b, int k, int n, bit is_signed);
    return ref_byte(b, 4 * n + k / 4, k % 4, is_signed);
  endfunction

  // Lane of column n of row q in its slice row
  function automatic int slice_lane(int q, int n);
    return 4 * q + n / REF_SLICES;
  endfunction

  // Exact D[q][n] = sum over k of A[q][k] B[k][n], plus C[q][n]
  function automatic longint ref_sum(ref_op_t op, row_data_t a, row_data_t b, row_data_t c, int q,
                                     int n);
    longint sum;
    sum = longint'(signed'(c[slice_lane(q, n)]));
    for (int k = 0; k < REF_K; k++) begin
      sum += element_a(a, q, k, op.a_signed) * element_b(b, k, n, op.b_signed);
    end
    return sum;
  endfunction

  function automatic void mma_ref_compute(input logic [OPCODE_W-1:0] opcode, input row_data_t a,
                                          input row_data_t b, input row_data_t c,
                                          input logic [NUM_LANES-1:0] mask, output row_data_t d,
                                          output logic [1:0] cause, output int saturated);
    ref_op_t op;
    int      lane;
    longint  sum;

    d = '0;
    saturated = 0;
    cause = ref_cause(opcode);
    if (cause != REF_ERR_NONE) return;

    // Columns n of this slice only, every row q
    op = ref_decode(opcode);
    for (int q = 0; q < REF_QUADS; q++) begin
      for (int n = 0; n < REF_QUADS; n++) begin
        if (n % REF_SLICES != op.slice) continue;
        lane = slice_lane(q, n);
        sum  = ref_sum(op, a, b, c, q, n);
        if (!op.saturate) begin
          d[lane] = sum[31:0];
        end else if (sum > SIGNED_MAX) begin
          d[lane] = 32'h7FFF_FFFF;
          if (mask[lane]) saturated++;
        end else if (sum < SIGNED_MIN) begin
          d[lane] = 32'h8000_0000;
          if (mask[lane]) saturated++;
        end else begin
          d[lane] = sum[31:0];
        end
      end
    end
  endfunction

  // Sums of every lane of one micro-op, for the testbench's cover points
  // (1 above the signed range, -1 below, 0 inside).
  function automatic void mma_ref_overflow(input logic [OPCODE_W-1:0] opcode, input row_data_t a,
                                           input row_data_t b, input row_data_t c, output int high,
                                           output int low);
    ref_op_t op;
    longint  sum;
    high = 0;
    low  = 0;
    if (ref_cause(opcode) != REF_ERR_NONE) return;
    op = ref_decode(opcode);
    for (int q = 0; q < REF_QUADS; q++) begin
      for (int n = 0; n < REF_QUADS; n++) begin
        if (n % REF_SLICES != op.slice) continue;
        sum = ref_sum(op, a, b, c, q, n);
        if (sum > SIGNED_MAX) high++;
        if (sum < SIGNED_MIN) low++;
      end
    end
  endfunction

endpackage
