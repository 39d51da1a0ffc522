// Two-entry skid buffer between load-store unit stages
//
// The buffer is the stage register itself. An entry pushed into an empty
// buffer is offered in the next cycle, and one entry can be pushed and
// another popped in the same cycle. Ready comes from the registered fill
// level, so the producer never waits on the consumer's decision of the same
// cycle, and a late pop only moves the head pointer.

module cws_lsu_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Push side
    input  logic             i_push,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    // Pop side
    output logic             o_valid,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data
);

  localparam int DEPTH = 2;
  localparam int COUNT_W = 2;

  logic [  DEPTH-1:0][WIDTH-1:0] data_r;
  logic                          head_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          tail;

  assign o_ready = i_rst_n && (count_r != COUNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data  = data_r[head_r];

  // The free entry follows the head when one entry is held
  assign tail    = head_r ^ count_r[0];

  // Entries
  // Data is not reset. An entry is read only after a push wrote it.
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      data_r[tail] <= i_data;
    end
  end

  // Fill level and head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= 1'b0;
      count_r <= '0;
    end else begin
      head_r  <= head_r ^ i_pop;
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ready)
  else $error("cws_lsu_skid: push into a full buffer");

  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("cws_lsu_skid: pop from an empty buffer");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("cws_lsu_skid: fill level %0d past %0d", count_r, DEPTH);

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_pop) |=> (o_valid && $stable(
      o_data
  )))
  else $error("cws_lsu_skid: head changed before it was popped");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready)
  else $error("cws_lsu_skid: ready high in reset");
`endif

endmodule
