// Load-store unit accept stage (A0) and address generation (A1)
//
// A micro-op is taken when the port buffer has room and the PMT offers a
// free entry, and its header goes into that entry at once. In A1 we add the
// immediate to every lane's base, check alignment and the shared range,
// place the store bytes in their word and hand the micro-op to the split
// through a second two-entry buffer, while the PMT gets the lane record.
// Both buffers free a slot on a registered fill level, so the split's late
// decision to release the head never reaches the request port.

module cws_lsu_agu
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Request port
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  disp_t                     i_req,
    input  operands_t                 i_req_operands,
    // PMT allocation, offered from the PMT's registered state
    input  logic                      i_pmt_free_valid,
    input  logic          [PMT_W-1:0] i_pmt_free_entry,
    output logic                      o_pmt_alloc_valid,
    output lsu_header_t               o_pmt_header,
    // PMT lane record, written when the micro-op leaves A1
    output logic                      o_pmt_init_valid,
    output lsu_pmt_init_t             o_pmt_init,
    // Micro-op toward the split
    output logic                      o_uop_valid,
    input  logic                      i_uop_ready,
    output lsu_agu_t                  o_uop
);

  localparam int SRC_BASE = 0;
  localparam int SRC_STORE = 1;
  localparam int HALF_BITS = DATA_W / 2;
  localparam int BYTE_BITS = 8;

  // Micro-op held between accept and A1
  typedef struct packed {
    logic [PMT_W-1:0]     entry;
    lsu_op_t              op;
    logic [NUM_LANES-1:0] mask;
    logic [DATA_W-1:0]    imm;
    row_data_t            base;
    row_data_t            store_data;
  } request_t;

  // Accept
  logic                                      accept;
  lsu_op_t                                   accept_op;
  request_t                                  accept_request;
  logic                                      request_ready;

  // A1
  logic                                      a1_valid;
  request_t                                  a1_request;
  logic                                      a1_advance;
  logic                                      out_ready;
  logic          [NUM_LANES-1:0][ADDR_W-1:0] addr;
  logic          [NUM_LANES-1:0]             misaligned;
  logic          [NUM_LANES-1:0]             out_of_range;
  logic          [NUM_LANES-1:0]             faulted;
  logic          [NUM_LANES-1:0][       2:0] cause;
  logic          [NUM_LANES-1:0]             first_fault;
  lsu_fault_t                                fault;
  lsu_agu_t                                  a1_uop;
  lsu_pmt_init_t                             a1_init;

  // Operand 2 has no use in the load-store unit
  logic                                      unused_src2;
  assign unused_src2 = ^i_req_operands[2];

  // Accept
  // Ready is the port buffer's registered room and the PMT's registered
  // offer, so it never depends on this cycle's valid.
  assign o_req_ready = request_ready && i_pmt_free_valid;
  assign accept = i_req_valid && o_req_ready;
  assign accept_op = lsu_decode(i_req.opcode);

  always_comb begin
    accept_request.entry = i_pmt_free_entry;
    accept_request.op = accept_op;
    accept_request.mask = i_req.mask;
    accept_request.imm = i_req.imm;
    accept_request.base = i_req_operands[SRC_BASE];
    accept_request.store_data = i_req_operands[SRC_STORE];
  end

  assign o_pmt_alloc_valid = accept;

  always_comb begin
    o_pmt_header.warp = i_req.warp;
    o_pmt_header.pc = i_req.pc;
    o_pmt_header.dst_en = i_req.dst_en;
    o_pmt_header.dst = i_req.dst;
    o_pmt_header.mask = i_req.mask;
    o_pmt_header.op = accept_op;
  end

  cws_lsu_skid #(
      .WIDTH($bits(request_t))
  ) u_port_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (accept),
      .o_ready(request_ready),
      .i_data (accept_request),
      .o_valid(a1_valid),
      .i_pop  (a1_advance),
      .o_data (a1_request)
  );

  // Address add and checks
  // An unknown opcode faults every active lane. Otherwise a shared address
  // past the end is the lane's cause before a misaligned address.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      addr[l] = a1_request.base[l] + a1_request.imm;

      unique case (a1_request.op.size)
        SIZE_16: misaligned[l] = addr[l][0];
        SIZE_32: misaligned[l] = (addr[l][BYTE_SEL_W-1:0] != '0);
        default: misaligned[l] = 1'b0;
      endcase

      out_of_range[l] = a1_request.op.shared && (addr[l][ADDR_W-1:SHARED_ADDR_W] != '0);
      faulted[l] = a1_request.mask[l] && (!a1_request.op.valid || misaligned[l] || out_of_range[l]);

      if (!a1_request.op.valid) begin
        cause[l] = LSU_ERR_OPCODE;
      end else if (out_of_range[l]) begin
        cause[l] = LSU_ERR_RANGE;
      end else begin
        cause[l] = LSU_ERR_MISALIGNED;
      end
    end
  end

  // First fault
  // An unknown opcode is an error even with an empty mask, and then names
  // lane 0.
  assign first_fault = lsu_lowest(faulted);

  always_comb begin
    fault.lane  = '0;
    fault.addr  = '0;
    fault.cause = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      fault.lane  = fault.lane | (LANE_W'(l) & {LANE_W{first_fault[l]}});
      fault.addr  = fault.addr | (addr[l] & {ADDR_W{first_fault[l]}});
      fault.cause = fault.cause | (cause[l] & {3{first_fault[l]}});
    end
    if (!a1_request.op.valid && (faulted == '0)) begin
      fault.addr  = addr[0];
      fault.cause = LSU_ERR_OPCODE;
    end
  end

  // Lane records
  // Store data is repeated across the word, so every byte position already
  // holds the right byte and only the byte enables depend on the address.
  always_comb begin
    a1_uop.entry = a1_request.entry;
    a1_uop.op = a1_request.op;
    a1_uop.lanes = a1_request.mask & ~faulted;
    for (int l = 0; l < NUM_LANES; l++) begin
      a1_uop.word_addr[l] = addr[l][ADDR_W-1:BYTE_SEL_W];

      unique case (a1_request.op.size)
        SIZE_8: begin
          a1_uop.data[l] = {WORD_BYTES{a1_request.store_data[l][BYTE_BITS-1:0]}};
          a1_uop.byte_en[l] = WORD_BYTES'(1) << addr[l][BYTE_SEL_W-1:0];
        end
        SIZE_16: begin
          a1_uop.data[l] = {(WORD_BYTES / 2) {a1_request.store_data[l][HALF_BITS-1:0]}};
          a1_uop.byte_en[l] = WORD_BYTES'(3) << addr[l][BYTE_SEL_W-1:0];
        end
        default: begin
          a1_uop.data[l] = a1_request.store_data[l];
          a1_uop.byte_en[l] = '1;
        end
      endcase

      if (!a1_request.op.store || !a1_uop.lanes[l]) begin
        a1_uop.byte_en[l] = '0;
      end
    end
  end

  always_comb begin
    a1_init.entry   = a1_request.entry;
    a1_init.pending = a1_uop.lanes;
    for (int l = 0; l < NUM_LANES; l++) begin
      a1_init.offset[l] = addr[l][LANE_OFFSET_W-1:0];
    end
    a1_init.fault_valid = !a1_request.op.valid || (faulted != '0);
    a1_init.fault = fault;
  end

  // A1 to A2
  assign a1_advance = a1_valid && out_ready;
  assign o_pmt_init_valid = a1_advance;
  assign o_pmt_init = a1_init;

  cws_lsu_skid #(
      .WIDTH($bits(lsu_agu_t))
  ) u_split_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (a1_advance),
      .o_ready(out_ready),
      .i_data (a1_uop),
      .o_valid(o_uop_valid),
      .i_pop  (i_uop_ready && o_uop_valid),
      .o_data (o_uop)
  );

  // Assertions
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready)
  else $error("cws_lsu_agu: request ready high in reset");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid && !o_req_ready) |=> (i_req_valid && $stable(
      i_req
  ) && $stable(
      i_req_operands
  )))
  else $error("cws_lsu_agu: request changed or withdrawn before it was taken");

  a_alloc_from_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pmt_alloc_valid |-> i_pmt_free_valid)
  else $error("cws_lsu_agu: PMT entry taken without an offer");

  a_offer_changes_after_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pmt_alloc_valid |=> (!i_pmt_free_valid || (i_pmt_free_entry != $past(
      i_pmt_free_entry
  ))))
  else $error("cws_lsu_agu: PMT offered entry %0d again after it was taken", i_pmt_free_entry);

  a_lanes_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pmt_init_valid |-> ((o_pmt_init.pending & ~a1_request.mask) == '0))
  else $error("cws_lsu_agu: pending lane outside the dispatched mask");

  a_bad_opcode_no_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pmt_init_valid && !a1_request.op.valid) |-> (o_pmt_init.pending == '0))
  else $error("cws_lsu_agu: lane pending under an unknown opcode");

  a_fault_lane_faulted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pmt_init_valid && (faulted != '0)) |-> faulted[o_pmt_init.fault.lane])
  else $error("cws_lsu_agu: recorded fault lane did not fault");

  // Cover points
  c_port_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !request_ready);

  c_split_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !out_ready);
`endif

endmodule
