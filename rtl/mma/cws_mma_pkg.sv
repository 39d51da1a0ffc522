// Cuyuni-WS matrix-multiply-accumulate unit parameters and types

package cws_mma_pkg;

  import cws_pkg::NUM_LANES;
  import cws_pkg::WARP_W;
  import cws_pkg::PC_W;
  import cws_pkg::OPCODE_W;
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;

  // Sizes
  // The unit is defined at 16 and 32 lanes. Lanes form quads, a quad holds
  // one row of A and one column of B, and each slice is one micro-op.
  localparam int MMA_K = 16;
  localparam int MMA_QUADS = NUM_LANES / 4;
  localparam int MMA_SLICES = NUM_LANES / 16;
  localparam int MMA_HALF = NUM_LANES / 2;
  localparam int MMA_SKID_ENTRIES = 2;
  localparam int MMA_FIFO_ENTRIES = 4;
  localparam int MMA_COUNTER_W = 32;
  localparam int MMA_SLICE_W = 2;

  // Opcode
  // Bits 7:5 are zero in every known opcode. A slice at or past MMA_SLICES
  // is an error.
  typedef struct packed {
    logic [2:0]             reserved;
    logic [MMA_SLICE_W-1:0] slice;
    logic                   saturate;
    logic                   b_signed;
    logic                   a_signed;
  } mma_op_t;

  // Error causes
  typedef enum logic [1:0] {
    MMA_ERR_NONE   = 2'd0,
    MMA_ERR_OPCODE = 2'd1,
    MMA_ERR_SLICE  = 2'd2
  } mma_err_e;

  // Error event, one cycle per micro-op with an error
  typedef struct packed {
    logic [WARP_W-1:0] warp;
    logic [PC_W-1:0]   pc;
    logic [1:0]        cause;
  } mma_error_t;

  // Opcode decode
  // An unknown opcode is reported ahead of a slice past the last.
  function automatic logic [1:0] mma_op_error(logic [OPCODE_W-1:0] opcode);
    mma_op_t op;
    op = mma_op_t'(opcode);
    if (op.reserved != '0) begin
      return MMA_ERR_OPCODE;
    end
    if (int'(op.slice) >= MMA_SLICES) begin
      return MMA_ERR_SLICE;
    end
    return MMA_ERR_NONE;
  endfunction

  // APB register map (byte addresses)
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_ERR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_ERR_PC = 12'h014;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_ERR_COUNT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_COUNTER_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_UOPS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_BUSY_CYCLES = 12'h034;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_RESULT_STALL = 12'h038;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_SATURATED = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] MMA_ADDR_ERRORS = 12'h040;
  localparam logic [APB_DATA_W-1:0] MMA_BLOCK_ID = 32'h4357_4D11;

  // Internal records
  import cws_pkg::REG_W;
  import cws_pkg::DATA_W;

  // A quad's four lanes hold one row of A or one column of B as 16 bytes,
  // byte k in bits 8k+7:8k, so a vector is four lanes read as one word.
  localparam int MMA_BYTE_W = 8;
  localparam int MMA_QUAD_LANES = 4;
  localparam int MMA_SUM_W = DATA_W + 1;
  localparam int MMA_SAT_COUNT_W = $clog2(NUM_LANES + 1);
  localparam int MMA_FIFO_COUNT_W = $clog2(MMA_FIFO_ENTRIES + 1);

  typedef logic [MMA_K-1:0][MMA_BYTE_W-1:0] mma_vector_t;

  // Decoded micro-op, from the accept stage to the result FIFO
  typedef struct packed {
    logic [WARP_W-1:0]      warp;
    logic                   dst_en;
    logic [REG_W-1:0]       dst;
    logic [NUM_LANES-1:0]   mask;
    logic [PC_W-1:0]        pc;
    logic [MMA_SLICE_W-1:0] slice;
    logic                   saturate;
    logic                   b_signed;
    logic                   a_signed;
    logic [1:0]             cause;
  } mma_uop_t;

  // Result FIFO entry without its data row
  typedef struct packed {
    logic [WARP_W-1:0]          warp;
    logic                       dst_en;
    logic [REG_W-1:0]           dst;
    logic [NUM_LANES-1:0]       mask;
    logic [PC_W-1:0]            pc;
    logic [1:0]                 cause;
    logic [MMA_SAT_COUNT_W-1:0] saturated;
  } mma_result_t;

endpackage
