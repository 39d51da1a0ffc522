// Cuyuni-WS load-store unit parameters and types

package cws_lsu_pkg;

  import cws_pkg::NUM_LANES;
  import cws_pkg::WARP_W;
  import cws_pkg::DATA_W;
  import cws_pkg::PC_W;
  import cws_pkg::REG_W;
  import cws_pkg::OPCODE_W;
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;

  // Sizes
  // The common package's size define selects the layout or proof size here
  // too, so one define resizes the issue stage and the load-store unit alike.
`ifdef CWS_SIZE_PROOF
  localparam int LINE_BYTES = 16;
  localparam int L1_WAYS = 2;
  localparam int L1_SETS = 2;
  localparam int NUM_MSHRS = 2;
  localparam int MSHR_TARGETS = 2;
  localparam int PMT_ENTRIES = 2;
  localparam int MEMQ_ENTRIES = 2;
  localparam int SHARED_ROWS = 4;
`else
  localparam int LINE_BYTES = 128;
  localparam int L1_WAYS = 4;
  localparam int L1_SETS = 64;
  localparam int NUM_MSHRS = 16;
  localparam int MSHR_TARGETS = 4;
  localparam int PMT_ENTRIES = 16;
  localparam int MEMQ_ENTRIES = 4;
  localparam int SHARED_ROWS = 256;
`endif

  // Fixed values
  localparam int ADDR_W = 32;
  localparam int WORD_BYTES = DATA_W / 8;
  localparam int SHARED_BANKS = NUM_LANES;
  localparam int FILL_ENTRIES = 2;
  localparam int SKID_ENTRIES = 2;
  localparam int LSU_COUNTER_W = 32;

  // Derived widths
  localparam int LINE_BITS = LINE_BYTES * 8;
  localparam int LINE_WORDS = LINE_BYTES / WORD_BYTES;
  localparam int LINE_OFFSET_W = $clog2(LINE_BYTES);
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int WORD_SEL_W = $clog2(LINE_WORDS);
  localparam int BYTE_SEL_W = $clog2(WORD_BYTES);
  localparam int SET_W = (L1_SETS > 1) ? $clog2(L1_SETS) : 1;
  localparam int TAG_W = LINE_ADDR_W - $clog2(L1_SETS);
  localparam int WAY_W = (L1_WAYS > 1) ? $clog2(L1_WAYS) : 1;
  localparam int L1_ROWS = L1_SETS * L1_WAYS;
  localparam int L1_ROW_W = $clog2(L1_ROWS);
  localparam int MSHR_W = (NUM_MSHRS > 1) ? $clog2(NUM_MSHRS) : 1;
  localparam int TARGET_W = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1;
  localparam int PMT_W = (PMT_ENTRIES > 1) ? $clog2(PMT_ENTRIES) : 1;
  localparam int MEM_ID_W = (MSHR_W > PMT_W) ? MSHR_W : PMT_W;
  localparam int SHARED_BANK_W = (SHARED_BANKS > 1) ? $clog2(SHARED_BANKS) : 1;
  localparam int SHARED_ROW_W = $clog2(SHARED_ROWS);
  localparam int SHARED_BYTES = SHARED_BANKS * SHARED_ROWS * WORD_BYTES;
  localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int LANE_COUNT_W = $clog2(NUM_LANES + 1);

  // Lane offset kept for extraction: the byte within the line for global
  // accesses, the bank and byte within the word for shared ones
  localparam int SHARED_OFFSET_W = SHARED_BANK_W + BYTE_SEL_W;
  localparam int LANE_OFFSET_W = (LINE_OFFSET_W > SHARED_OFFSET_W) ? LINE_OFFSET_W : SHARED_OFFSET_W;

  // Opcode fields
  // An opcode is valid only if it is one of lsu_op_e. Any other value is an
  // unknown opcode and faults every active lane.
  localparam int OP_SIZE_LSB = 0;
  localparam int OP_SIGNED_BIT = 2;
  localparam int OP_STORE_BIT = 3;
  localparam int OP_SHARED_BIT = 4;
  localparam int OP_BYPASS_BIT = 5;

  typedef enum logic [1:0] {
    SIZE_8  = 2'd0,
    SIZE_16 = 2'd1,
    SIZE_32 = 2'd2
  } lsu_size_e;

  typedef enum logic [OPCODE_W-1:0] {
    LSU_LD_U8    = 8'h00,
    LSU_LD_U16   = 8'h01,
    LSU_LD_32    = 8'h02,
    LSU_LD_S8    = 8'h04,
    LSU_LD_S16   = 8'h05,
    LSU_ST_8     = 8'h08,
    LSU_ST_16    = 8'h09,
    LSU_ST_32    = 8'h0A,
    LSU_LDS_U8   = 8'h10,
    LSU_LDS_U16  = 8'h11,
    LSU_LDS_32   = 8'h12,
    LSU_LDS_S8   = 8'h14,
    LSU_LDS_S16  = 8'h15,
    LSU_STS_8    = 8'h18,
    LSU_STS_16   = 8'h19,
    LSU_STS_32   = 8'h1A,
    LSU_LDCG_U8  = 8'h20,
    LSU_LDCG_U16 = 8'h21,
    LSU_LDCG_32  = 8'h22,
    LSU_LDCG_S8  = 8'h24,
    LSU_LDCG_S16 = 8'h25
  } lsu_op_e;

  // Decoded opcode
  typedef struct packed {
    logic      valid;
    logic      shared;
    logic      store;
    logic      bypass;
    logic      sign;
    lsu_size_e size;
  } lsu_op_t;

  function automatic lsu_op_t lsu_decode(logic [OPCODE_W-1:0] opcode);
    lsu_op_t op;
    op.shared = opcode[OP_SHARED_BIT];
    op.store = opcode[OP_STORE_BIT];
    op.bypass = opcode[OP_BYPASS_BIT];
    op.sign = opcode[OP_SIGNED_BIT];
    op.size = lsu_size_e'(opcode[OP_SIZE_LSB+:2]);
    op.valid  = (opcode[OPCODE_W-1:OP_BYPASS_BIT+1] == '0)
        && (opcode[OP_SIZE_LSB+:2] != 2'd3)
        && !(op.sign && (op.store || (op.size == SIZE_32)))
        && !(op.bypass && (op.store || op.shared));
    return op;
  endfunction

  // Error causes
  typedef enum logic [2:0] {
    LSU_ERR_NONE       = 3'd0,
    LSU_ERR_MISALIGNED = 3'd1,
    LSU_ERR_RANGE      = 3'd2,
    LSU_ERR_OPCODE     = 3'd3,
    LSU_ERR_MEM_READ   = 3'd4,
    LSU_ERR_MEM_WRITE  = 3'd5
  } lsu_err_e;

  // Memory request: a line read, or a line write with byte enables
  // A read's id is its MSHR number, a write's id its PMT entry.
  typedef struct packed {
    logic                   write;
    logic [MEM_ID_W-1:0]    id;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0]  byte_en;
    logic [LINE_BITS-1:0]   data;
  } mem_req_t;

  // Memory response: read data or a write acknowledge, with the request's id
  typedef struct packed {
    logic                 write;
    logic [MEM_ID_W-1:0]  id;
    logic                 error;
    logic [LINE_BITS-1:0] data;
  } mem_resp_t;

  // Error event, one cycle per micro-op with an error
  typedef struct packed {
    logic [WARP_W-1:0] warp;
    logic [PC_W-1:0]   pc;
    logic [2:0]        cause;
  } lsu_error_t;

  // First error of a micro-op, kept in its PMT entry
  typedef struct packed {
    logic [2:0]        cause;
    logic [LANE_W-1:0] lane;
    logic [ADDR_W-1:0] addr;
  } lsu_fault_t;

  // Micro-op header, written into the PMT at accept
  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [PC_W-1:0]      pc;
    logic                 dst_en;
    logic [REG_W-1:0]     dst;
    logic [NUM_LANES-1:0] mask;
    lsu_op_t              op;
  } lsu_header_t;

  // Front unit records of A1 and A2
  // A lane's word address is its byte address without the byte bits. The
  // global split reads the line and the word within the line from it, the
  // shared split the bank and the row.
  localparam int WORD_ADDR_W = ADDR_W - BYTE_SEL_W;
  localparam int SHARED_ADDR_W = $clog2(SHARED_BYTES);

  // Micro-op after A1, toward the split
  // lanes holds the lanes that access memory: active and not faulted. Store
  // data is repeated across the word and byte_en marks the lane's bytes in
  // it. A load has no byte enables.
  typedef struct packed {
    logic [PMT_W-1:0]                      entry;
    lsu_op_t                               op;
    logic [NUM_LANES-1:0]                  lanes;
    logic [NUM_LANES-1:0][WORD_ADDR_W-1:0] word_addr;
    logic [NUM_LANES-1:0][WORD_BYTES-1:0]  byte_en;
    logic [NUM_LANES-1:0][DATA_W-1:0]      data;
  } lsu_agu_t;

  // A1 result recorded in the PMT for the micro-op's lanes
  // pending equals the micro-op's lanes. offset holds the byte address's
  // low bits, the byte within the line for a global access and the bank and
  // byte within the word for a shared one. The fault is the lowest faulted
  // lane's, or the unknown opcode's.
  typedef struct packed {
    logic [PMT_W-1:0]                        entry;
    logic [NUM_LANES-1:0]                    pending;
    logic [NUM_LANES-1:0][LANE_OFFSET_W-1:0] offset;
    logic                                    fault_valid;
    lsu_fault_t                              fault;
  } lsu_pmt_init_t;

  // Global line access from the split
  // A store's bytes sit at their line positions. Where two lanes write one
  // byte, the higher-numbered lane's byte is kept. last marks the micro-op's
  // final access.
  typedef struct packed {
    logic [PMT_W-1:0]       entry;
    lsu_op_t                op;
    logic                   last;
    logic [NUM_LANES-1:0]   lanes;
    logic [LINE_ADDR_W-1:0] line;
    logic [LINE_BYTES-1:0]  byte_en;
    logic [LINE_BITS-1:0]   data;
  } lsu_line_access_t;

  // Shared access from the split: at most one word per bank
  typedef struct packed {
    logic [PMT_W-1:0]                          entry;
    lsu_op_t                                   op;
    logic                                      last;
    logic [NUM_LANES-1:0]                      lanes;
    logic [SHARED_BANKS-1:0]                   bank_en;
    logic [SHARED_BANKS-1:0][SHARED_ROW_W-1:0] row;
    logic [SHARED_BANKS-1:0][WORD_BYTES-1:0]   byte_en;
    logic [SHARED_BANKS-1:0][DATA_W-1:0]       data;
  } lsu_shared_access_t;

  // Shared access handed to A5
  // data holds the word of every bank the access read, the lanes pick
  // theirs by the bank in their offset. A store's data is not defined.
  typedef struct packed {
    logic [PMT_W-1:0]                    entry;
    logic                                last;
    logic [NUM_LANES-1:0]                lanes;
    logic [SHARED_BANKS-1:0][DATA_W-1:0] data;
  } lsu_shared_result_t;

  // Lowest and highest set bit of a lane vector, as one-hot vectors
  // Both use a log-depth prefix OR, so a 32-lane pick is five OR levels.
  function automatic logic [NUM_LANES-1:0] lsu_lowest(logic [NUM_LANES-1:0] bits);
    logic [NUM_LANES-1:0] below;
    below = bits << 1;
    for (int step = 1; step < NUM_LANES; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  function automatic logic [NUM_LANES-1:0] lsu_highest(logic [NUM_LANES-1:0] bits);
    logic [NUM_LANES-1:0] above;
    above = bits >> 1;
    for (int step = 1; step < NUM_LANES; step = step * 2) begin
      above = above | (above >> step);
    end
    return bits & ~above;
  endfunction

  // APB register map (byte addresses)
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_INVALIDATE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_ERR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_ERR_PC = 12'h014;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_ERR_ADDR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_ERR_COUNT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_COUNTER_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_UOPS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_LINE_ACCESSES = 12'h034;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_HITS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_MISSES = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_MERGES = 12'h040;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_MSHR_FULL = 12'h044;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_MEM_STALL = 12'h048;
  localparam logic [APB_ADDR_W-1:0] LSU_ADDR_SHARED_REPLAY = 12'h04C;
  localparam logic [APB_DATA_W-1:0] LSU_BLOCK_ID = 32'h4357_4C11;

  // Back units: A3 to A5 records

  // Access that passed A3, for the PMT's completion and write count
  // A write's lanes and line give the write-error record of its micro-op.
  typedef struct packed {
    logic [PMT_W-1:0]       entry;
    logic                   last;
    logic                   write;
    logic [NUM_LANES-1:0]   lanes;
    logic [LINE_ADDR_W-1:0] line;
  } lsu_pass_t;

  // MSHR target: the lanes of one micro-op waiting for the line
  typedef struct packed {
    logic [PMT_W-1:0]     entry;
    logic [NUM_LANES-1:0] lanes;
  } lsu_target_t;

  // Line handed to A5 by a hit or by one fill target
  typedef struct packed {
    logic [PMT_W-1:0]       entry;
    logic [NUM_LANES-1:0]   lanes;
    logic                   error;
    logic [LINE_ADDR_W-1:0] line;
  } lsu_line_result_t;

endpackage
