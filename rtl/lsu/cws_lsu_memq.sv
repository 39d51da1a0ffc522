// Load-store unit memory request queue and response decode
//
// Line reads and line writes from A3 wait here in one FIFO, so the memory
// side sees them in the order they passed A3, one request per cycle. The
// response side splits what comes back into fills for the fill buffer and
// write acknowledges for the PMT. Response ready depends only on the fill
// buffer's registered room, never on the queue or the result port.

module cws_lsu_memq
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Requests from A3
    input  logic                      i_capture,
    input  logic                      i_push,
    input  mem_req_t                  i_push_req,
    output logic                      o_room,
    // Memory request port
    output logic                      o_mem_req_valid,
    input  logic                      i_mem_req_ready,
    output mem_req_t                  o_mem_req,
    // Memory response port
    input  logic                      i_mem_resp_valid,
    output logic                      o_mem_resp_ready,
    input  mem_resp_t                 i_mem_resp,
    // Fills toward the L1's fill buffer
    input  logic                      i_fill_room,
    output logic                      o_fill_valid,
    output logic      [   MSHR_W-1:0] o_fill_mshr,
    output logic                      o_fill_error,
    output logic      [LINE_BITS-1:0] o_fill_data,
    // Write acknowledges toward the PMT
    output logic                      o_ack_valid,
    output logic      [    PMT_W-1:0] o_ack_entry,
    output logic                      o_ack_error
);

  localparam int PTR_W = (MEMQ_ENTRIES > 1) ? $clog2(MEMQ_ENTRIES) : 1;
  localparam int COUNT_W = $clog2(MEMQ_ENTRIES + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(MEMQ_ENTRIES - 1);

  // Queue
  mem_req_t [MEMQ_ENTRIES-1:0] entry_r;
  logic     [       PTR_W-1:0] head_r;
  logic     [       PTR_W-1:0] tail_r;
  logic     [     COUNT_W-1:0] count_r;
  logic                        pop;
  logic                        take;

  // Request side
  // Room is the registered fill level, so A3 can rely on it early in the
  // cycle.
  assign o_room = (count_r != COUNT_W'(MEMQ_ENTRIES));
  assign o_mem_req_valid = (count_r != '0);
  assign o_mem_req = entry_r[head_r];
  assign pop = o_mem_req_valid && i_mem_req_ready;

  // The tail entry takes the payload of every access in A3 while there is
  // room, before A3 has decided, and a push only moves the tail past it.
  // This keeps the lookup off the enables of the wide entries. Entries are
  // not reset, and each is read only after a push.
  always_ff @(posedge i_clk) begin
    if (i_capture && o_room) begin
      entry_r[tail_r] <= i_push_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= (tail_r == LAST_PTR) ? '0 : tail_r + PTR_W'(1);
      end
      if (pop) begin
        head_r <= (head_r == LAST_PTR) ? '0 : head_r + PTR_W'(1);
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  // Response decode
  assign o_mem_resp_ready = i_rst_n && i_fill_room;
  assign take = i_mem_resp_valid && o_mem_resp_ready;

  assign o_fill_valid = take && !i_mem_resp.write;
  assign o_fill_mshr = MSHR_W'(i_mem_resp.id);
  assign o_fill_error = i_mem_resp.error;
  assign o_fill_data = i_mem_resp.data;

  assign o_ack_valid = take && i_mem_resp.write;
  assign o_ack_entry = PMT_W'(i_mem_resp.id);
  assign o_ack_error = i_mem_resp.error;

  // Assertions
`ifndef SYNTHESIS
  a_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room)
  else $error("cws_lsu_memq: push into a full queue");

  a_push_captured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_capture)
  else $error("cws_lsu_memq: push of a request that was not captured");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(MEMQ_ENTRIES))
  else $error("cws_lsu_memq: fill level %0d past %0d", count_r, MEMQ_ENTRIES);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mem_req_valid && !i_mem_req_ready) |=> (o_mem_req_valid && $stable(
      o_mem_req
  )))
  else $error("cws_lsu_memq: request changed or withdrawn before it was taken");

  a_push_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_push && !i_push_req.write) |-> (int'(i_push_req.id) < NUM_MSHRS))
  else $error("cws_lsu_memq: read id %0d is no MSHR", i_push_req.id);

  a_push_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_push && i_push_req.write) |-> (int'(i_push_req.id) < PMT_ENTRIES))
  else $error("cws_lsu_memq: write id %0d is no PMT entry", i_push_req.id);

  a_response_read_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mem_resp_valid && !i_mem_resp.write) |-> (int'(i_mem_resp.id) < NUM_MSHRS))
  else $error("cws_lsu_memq: read response id %0d is no MSHR", i_mem_resp.id);

  a_response_write_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mem_resp_valid && i_mem_resp.write) |-> (int'(i_mem_resp.id) < PMT_ENTRIES))
  else $error("cws_lsu_memq: write acknowledge id %0d is no PMT entry", i_mem_resp.id);

  a_response_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mem_resp_valid && !o_mem_resp_ready) |=> (i_mem_resp_valid && $stable(
      i_mem_resp
  )))
  else $error("cws_lsu_memq: response changed or withdrawn before it was taken");

  a_no_request_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_mem_req_valid)
  else $error("cws_lsu_memq: request offered after a reset edge");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mem_resp_ready)
  else $error("cws_lsu_memq: response ready high in reset");

  // Response ready stays low for at most MSHR_TARGETS - 1 cycles in a row.
  // The fill buffer fills up only in a cycle in which its oldest line passes
  // a target, and it then passes one target a cycle whatever the result
  // port does.
  localparam int READY_LOW_MAX = MSHR_TARGETS - 1;
  localparam int LOW_W = $clog2(MSHR_TARGETS + 1);

  logic [LOW_W-1:0] ready_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_mem_resp_ready) begin
      ready_low_r <= '0;
    end else if (ready_low_r != LOW_W'(MSHR_TARGETS)) begin
      ready_low_r <= ready_low_r + LOW_W'(1);
    end
  end

  a_ready_low_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_mem_resp_ready |-> (ready_low_r < LOW_W'(READY_LOW_MAX)))
  else $error("cws_lsu_memq: response ready low for more than %0d cycles", READY_LOW_MAX);

  // Cover points
  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) count_r == COUNT_W'(MEMQ_ENTRIES));

  c_ready_low_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_mem_resp_ready && (ready_low_r == LOW_W'(READY_LOW_MAX - 1)));
`endif

endmodule
