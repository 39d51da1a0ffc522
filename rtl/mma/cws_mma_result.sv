// Matrix-multiply-accumulate unit result join and FIFO
//
// The two halves of a row come out of M3 on consecutive cycles and are
// collected in the join register, and the whole row enters the four-entry
// result FIFO at M4. The FIFO head is the result port. The sequencer never
// starts a micro-op without a free FIFO slot, so the push needs no ready.

module cws_mma_result
  import cws_pkg::NUM_LANES;
  import cws_pkg::DATA_W;
  import cws_pkg::row_data_t;
  import cws_pkg::vres_t;
  import cws_mma_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // M3 half row
    input  logic                                          i_m3_valid,
    input  logic                                          i_m3_pass,
    input  mma_uop_t                                      i_m3_uop,
    input  logic       [        MMA_HALF-1:0][DATA_W-1:0] i_m3_data,
    input  logic       [        MMA_HALF-1:0]             i_m3_clamped,
    // Result port
    output logic                                          o_result_valid,
    input  logic                                          i_result_ready,
    output vres_t                                         o_result,
    output row_data_t                                     o_result_data,
    // Error event
    output logic                                          o_error_valid,
    output mma_error_t                                    o_error,
    // Credits and events
    output logic                                          o_result_taken,
    output logic                                          o_result_stall,
    output logic       [ MMA_SAT_COUNT_W-1:0]             o_saturated,
    output logic       [MMA_FIFO_COUNT_W-1:0]             o_held
);

  localparam int PTR_W = $clog2(MMA_FIFO_ENTRIES);

  // Join register
  row_data_t                                      join_data_r;
  logic        [       NUM_LANES-1:0]             join_clamped_r;
  mma_uop_t                                       join_uop_r;
  logic                                           join_valid_r;
  logic        [        MMA_HALF-1:0][DATA_W-1:0] half_data;
  logic        [        MMA_HALF-1:0]             half_clamped;

  // M4
  mma_result_t                                    push_entry;
  logic        [ MMA_SAT_COUNT_W-1:0]             saturated;
  logic                                           push;
  logic                                           pop;

  // Result FIFO
  mma_result_t [MMA_FIFO_ENTRIES-1:0]             entry_r;
  row_data_t   [MMA_FIFO_ENTRIES-1:0]             entry_data_r;
  logic        [           PTR_W-1:0]             write_ptr_r;
  logic        [           PTR_W-1:0]             read_ptr_r;
  logic        [MMA_FIFO_COUNT_W-1:0]             count_r;
  mma_result_t                                    head;

  // Half row into the join register
  // A micro-op with an error returns zeros and counts no clamped lane.
  assign half_data    = (i_m3_uop.cause != MMA_ERR_NONE) ? '0 : i_m3_data;
  assign half_clamped = (i_m3_uop.cause != MMA_ERR_NONE) ? '0 : i_m3_clamped;

  always_ff @(posedge i_clk) begin
    if (i_m3_valid && !i_m3_pass) begin
      join_data_r[MMA_HALF-1:0]    <= half_data;
      join_clamped_r[MMA_HALF-1:0] <= half_clamped;
    end
    if (i_m3_valid && i_m3_pass) begin
      join_data_r[NUM_LANES-1:MMA_HALF]    <= half_data;
      join_clamped_r[NUM_LANES-1:MMA_HALF] <= half_clamped;
      join_uop_r                           <= i_m3_uop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_valid_r <= 1'b0;
    end else begin
      join_valid_r <= i_m3_valid && i_m3_pass;
    end
  end

  // Clamped lanes of the dispatched mask
  always_comb begin
    saturated = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      saturated = saturated + MMA_SAT_COUNT_W'(join_clamped_r[l] && join_uop_r.mask[l]);
    end
  end

  always_comb begin
    push_entry           = '0;
    push_entry.warp      = join_uop_r.warp;
    push_entry.dst_en    = join_uop_r.dst_en;
    push_entry.dst       = join_uop_r.dst;
    push_entry.mask      = join_uop_r.mask;
    push_entry.pc        = join_uop_r.pc;
    push_entry.cause     = join_uop_r.cause;
    push_entry.saturated = saturated;
  end

  // Fields used before M3
  logic unused_join;
  assign unused_join = ^{join_uop_r.slice, join_uop_r.saturate, join_uop_r.b_signed,
                         join_uop_r.a_signed};

  // Result FIFO
  assign push = join_valid_r;
  assign pop = o_result_valid && i_result_ready;

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[write_ptr_r]      <= push_entry;
      entry_data_r[write_ptr_r] <= join_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(push);
      read_ptr_r  <= read_ptr_r + PTR_W'(pop);
      count_r     <= count_r + MMA_FIFO_COUNT_W'(push) - MMA_FIFO_COUNT_W'(pop);
    end
  end

  // Result port
  assign head           = entry_r[read_ptr_r];
  assign o_result_valid = (count_r != '0);
  assign o_result_data  = entry_data_r[read_ptr_r];

  always_comb begin
    o_result        = '0;
    o_result.warp   = head.warp;
    o_result.dst_en = head.dst_en;
    o_result.dst    = head.dst;
    o_result.mask   = head.mask;
  end

  // Error event, in the cycle the result is taken
  assign o_error_valid = i_rst_n && pop && (head.cause != MMA_ERR_NONE);

  always_comb begin
    o_error       = '0;
    o_error.warp  = head.warp;
    o_error.pc    = head.pc;
    o_error.cause = head.cause;
  end

  // Events
  assign o_result_taken = pop;
  assign o_result_stall = o_result_valid && !i_result_ready;
  assign o_saturated    = pop ? head.saturated : '0;
  assign o_held         = count_r + MMA_FIFO_COUNT_W'(join_valid_r);

  // Assertions
`ifndef SYNTHESIS
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && !i_result_ready) |=> o_result_valid)
  else $error("cws_mma_result: result withdrawn before it was taken");

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && !i_result_ready) |=> ($stable(
      o_result
  ) && $stable(
      o_result_data
  )))
  else $error("cws_mma_result: result changed before it was taken");

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> ((count_r < MMA_FIFO_COUNT_W'(MMA_FIFO_ENTRIES)) || pop))
  else $error("cws_mma_result: push into a full result FIFO");

  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0))
  else $error("cws_mma_result: pop from an empty result FIFO");

  a_fifo_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= MMA_FIFO_COUNT_W'(MMA_FIFO_ENTRIES))
  else $error("cws_mma_result: %0d entries in the result FIFO", count_r);

  a_join_halves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_m3_valid && i_m3_pass) |-> $past(
      i_m3_valid && !i_m3_pass
  ))
  else $error("cws_mma_result: second half without its first");

  a_error_once_per_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_error_valid == (pop && (head.cause != MMA_ERR_NONE)))
  else $error("cws_mma_result: error event without its result, or missing");

  a_error_cause_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_error_valid |-> ((o_error.cause == MMA_ERR_OPCODE) || (o_error.cause == MMA_ERR_SLICE)))
  else $error("cws_mma_result: error event with cause %0d", o_error.cause);

  a_result_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_result_valid)
  else $error("cws_mma_result: result offered right after a reset edge");
`endif

endmodule
