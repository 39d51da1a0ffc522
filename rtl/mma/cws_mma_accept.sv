// Matrix-multiply-accumulate unit request port
//
// A two-entry skid buffer takes micro-ops from the issue stage and decodes
// the opcode on the way in. The head entry is a register of its own that
// the sequencer reads for both passes, so the operands are never copied
// again. Ready comes from the registered fill level only.

module cws_mma_accept
  import cws_pkg::disp_t;
  import cws_pkg::operands_t;
  import cws_mma_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Request port
    input  logic      i_req_valid,
    output logic      o_req_ready,
    input  disp_t     i_req,
    input  operands_t i_req_operands,
    // Head of the skid buffer
    output logic      o_head_valid,
    output mma_uop_t  o_head,
    output operands_t o_head_operands,
    input  logic      i_head_pop,
    // Event
    output logic      o_accept
);

  localparam int COUNT_W = 2;

  logic      [COUNT_W-1:0] count_r;
  logic                    push;
  mma_op_t                 op;
  mma_uop_t                uop;

  mma_uop_t                head_r;
  operands_t               head_operands_r;
  mma_uop_t                tail_r;
  operands_t               tail_operands_r;
  logic                    head_from_port;
  logic                    head_from_tail;
  logic                    tail_from_port;

  assign o_req_ready = i_rst_n && (count_r != COUNT_W'(MMA_SKID_ENTRIES));
  assign push = i_req_valid && o_req_ready;
  assign o_accept = push;

  // Opcode decode
  assign op = mma_op_t'(i_req.opcode);

  always_comb begin
    uop          = '0;
    uop.warp     = i_req.warp;
    uop.dst_en   = i_req.dst_en;
    uop.dst      = i_req.dst;
    uop.mask     = i_req.mask;
    uop.pc       = i_req.pc;
    uop.slice    = op.slice;
    uop.saturate = op.saturate;
    uop.b_signed = op.b_signed;
    uop.a_signed = op.a_signed;
    uop.cause    = mma_op_error(i_req.opcode);
  end

  // The immediate has no use here, and the decode reads the reserved bits
  logic unused_fields;
  assign unused_fields  = ^{i_req.imm, op.reserved};

  // Entry moves
  // The tail moves up when the head is popped. A push goes to the head
  // when the head is free after this cycle, and to the tail otherwise.
  assign head_from_tail = i_head_pop && (count_r == 2'd2);
  assign head_from_port = push && ((count_r == 2'd0) || ((count_r == 2'd1) && i_head_pop));
  assign tail_from_port = push && (count_r == 2'd1) && !i_head_pop;

  // Entries
  // Data is not reset. An entry is read only after a push wrote it.
  always_ff @(posedge i_clk) begin
    if (head_from_port) begin
      head_r          <= uop;
      head_operands_r <= i_req_operands;
    end else if (head_from_tail) begin
      head_r          <= tail_r;
      head_operands_r <= tail_operands_r;
    end
    if (tail_from_port) begin
      tail_r          <= uop;
      tail_operands_r <= i_req_operands;
    end
  end

  // Fill level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(i_head_pop);
    end
  end

  assign o_head_valid = (count_r != '0);
  assign o_head = head_r;
  assign o_head_operands = head_operands_r;

  // Assertions
`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid && !o_req_ready) |=> i_req_valid)
  else $error("cws_mma_accept: request withdrawn before it was taken");

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid && !o_req_ready) |=> ($stable(
      i_req
  ) && $stable(
      i_req_operands
  )))
  else $error("cws_mma_accept: request changed before it was taken");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready)
  else $error("cws_mma_accept: ready high in reset");

  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid)
  else $error("cws_mma_accept: pop from an empty skid buffer");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(MMA_SKID_ENTRIES))
  else $error("cws_mma_accept: fill level %0d past %0d", count_r, MMA_SKID_ENTRIES);

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_head_valid && !i_head_pop) |=> (o_head_valid && $stable(
      o_head
  ) && $stable(
      o_head_operands
  )))
  else $error("cws_mma_accept: head changed before it was popped");
`endif

endmodule
