// A3 stall bound: with the memory side taking requests and answering reads
// in bounded time, a line access waiting at A3 of the L1 passes within
// STALL_BOUND cycles

module cws_lsu_stall_props
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input logic             i_clk,
    input logic             i_l1_enable,
    input logic             i_invalidate,
    input logic             i_access_valid,
    input lsu_line_access_t i_access,
    input logic             i_mem_req_ready,
    input logic             i_mem_resp_valid,
    input mem_resp_t        i_mem_resp
);

  // Memory side: a request offered is taken within REQ_WAIT cycles, and a
  // read is answered within RESP_LATENCY cycles of being taken
  localparam int REQ_WAIT = 2;
  localparam int RESP_LATENCY = 4;
  localparam int STALL_BOUND = 9;
  localparam int AGE_W = $clog2(RESP_LATENCY + 1);
  localparam int WAIT_W = $clog2(STALL_BOUND + 2);

  logic                             rst_n;
  logic                             access_ready;
  logic                             memq_capture;
  logic                             memq_push;
  mem_req_t                         memq_req;
  logic                             memq_room;
  logic                             fill_valid;
  logic             [   MSHR_W-1:0] fill_mshr;
  logic                             fill_error;
  logic             [LINE_BITS-1:0] fill_data;
  logic                             fill_room;
  logic                             pass_valid;
  lsu_pass_t                        pass;
  logic                             line_next_valid;
  logic             [    PMT_W-1:0] line_next_entry;
  logic                             line_valid;
  lsu_line_result_t                 line;
  logic             [LINE_BITS-1:0] line_data;
  logic             [          5:0] events;
  logic                             mem_req_valid;
  mem_req_t                         mem_req;
  logic                             mem_resp_ready;
  logic                             ack_valid;
  logic             [    PMT_W-1:0] ack_entry;
  logic                             ack_error;

  cws_lsu_l1 u_l1 (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_l1_enable        (i_l1_enable),
      .i_invalidate       (i_invalidate),
      .i_access_valid     (i_access_valid),
      .o_access_ready     (access_ready),
      .i_access           (i_access),
      .o_memq_capture     (memq_capture),
      .o_memq_push        (memq_push),
      .o_memq_req         (memq_req),
      .i_memq_room        (memq_room),
      .i_fill_valid       (fill_valid),
      .i_fill_mshr        (fill_mshr),
      .i_fill_error       (fill_error),
      .i_fill_data        (fill_data),
      .o_fill_room        (fill_room),
      .o_pass_valid       (pass_valid),
      .o_pass             (pass),
      .o_line_next_valid  (line_next_valid),
      .o_line_next_entry  (line_next_entry),
      .o_line_valid       (line_valid),
      .o_line             (line),
      .o_line_data        (line_data),
      .o_event_line_access(events[0]),
      .o_event_hit        (events[1]),
      .o_event_miss       (events[2]),
      .o_event_merge      (events[3]),
      .o_event_mshr_full  (events[4]),
      .o_event_mem_stall  (events[5])
  );

  cws_lsu_memq u_memq (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_capture       (memq_capture),
      .i_push          (memq_push),
      .i_push_req      (memq_req),
      .o_room          (memq_room),
      .o_mem_req_valid (mem_req_valid),
      .i_mem_req_ready (i_mem_req_ready),
      .o_mem_req       (mem_req),
      .i_mem_resp_valid(i_mem_resp_valid),
      .o_mem_resp_ready(mem_resp_ready),
      .i_mem_resp      (i_mem_resp),
      .i_fill_room     (fill_room),
      .o_fill_valid    (fill_valid),
      .o_fill_mshr     (fill_mshr),
      .o_fill_error    (fill_error),
      .o_fill_data     (fill_data),
      .o_ack_valid     (ack_valid),
      .o_ack_entry     (ack_entry),
      .o_ack_error     (ack_error)
  );

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Access input rules
  // The A2/A3 skid buffer offers global accesses with lanes and holds each
  // one unchanged until A3 takes it.
  logic             access_held_r;
  lsu_line_access_t access_r;

  always_ff @(posedge i_clk) begin
    access_held_r <= rst_n && i_access_valid && !access_ready;
    access_r      <= i_access;
  end

  always_comb begin
    if (i_access_valid) begin
      assume (i_access.op.valid && !i_access.op.shared && (i_access.lanes != '0));
    end
    if (access_held_r) begin
      assume (i_access_valid && (i_access == access_r));
    end
  end

  // Memory side
  // refused_r counts the cycles the head request has been refused. A read
  // is pending from the cycle after it is taken until its answer is taken,
  // and overdue once RESP_LATENCY cycles old. An answer offered and not
  // taken is held. Outside a held answer, an overdue read is answered
  // first. Write acknowledges are free, so they stand for any mix of writes.
  logic      [          1:0]            refused_r;
  logic      [NUM_MSHRS-1:0]            pending_r;
  logic      [NUM_MSHRS-1:0][AGE_W-1:0] age_r;
  logic      [NUM_MSHRS-1:0]            overdue;
  logic                                 resp_held_r;
  mem_resp_t                            resp_r;
  logic                                 req_take;
  logic                                 resp_take;

  assign req_take  = mem_req_valid && i_mem_req_ready;
  assign resp_take = i_mem_resp_valid && mem_resp_ready;

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      overdue[m] = pending_r[m] && (age_r[m] >= AGE_W'(RESP_LATENCY));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      refused_r   <= '0;
      pending_r   <= '0;
      age_r       <= '0;
      resp_held_r <= 1'b0;
    end else begin
      refused_r   <= (mem_req_valid && !i_mem_req_ready) ? refused_r + 2'd1 : '0;
      resp_held_r <= i_mem_resp_valid && !mem_resp_ready;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (pending_r[m] && (age_r[m] < AGE_W'(RESP_LATENCY))) begin
          age_r[m] <= age_r[m] + AGE_W'(1);
        end
        if (resp_take && !i_mem_resp.write && (i_mem_resp.id == MEM_ID_W'(m))) begin
          pending_r[m] <= 1'b0;
        end
        if (req_take && !mem_req.write && (mem_req.id == MEM_ID_W'(m))) begin
          pending_r[m] <= 1'b1;
          age_r[m]     <= AGE_W'(1);
        end
      end
    end
    resp_r <= i_mem_resp;
  end

  always_comb begin
    if (rst_n) begin
      assume (!(mem_req_valid && !i_mem_req_ready) || (refused_r < 2'(REQ_WAIT - 1)));
      if (resp_held_r) begin
        assume (i_mem_resp_valid && (i_mem_resp == resp_r));
      end else if (overdue != '0) begin
        assume (i_mem_resp_valid && !i_mem_resp.write && overdue[i_mem_resp.id]);
      end
      if (i_mem_resp_valid && !i_mem_resp.write) begin
        assume (pending_r[i_mem_resp.id]);
      end
    end else begin
      assume (!i_mem_resp_valid);
    end
  end

  // Stall bound
  // wait_r counts the cycles that the access at A3 has been held so far.
  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || !i_access_valid || access_ready) begin
      wait_r <= '0;
    end else if (wait_r <= WAIT_W'(STALL_BOUND)) begin
      wait_r <= wait_r + WAIT_W'(1);
    end
  end

  p_stall_bound :
  assert property (@(posedge i_clk) disable iff (!rst_n) wait_r <= WAIT_W'(STALL_BOUND));

  // The simulation checker's bound from measured delays
  cws_lsu_stall_sva u_stall_sva (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .access_valid    (i_access_valid),
      .access_ready    (access_ready),
      .o_mem_req_valid (mem_req_valid),
      .i_mem_req_ready (i_mem_req_ready),
      .o_mem_req       (mem_req),
      .i_mem_resp_valid(i_mem_resp_valid),
      .o_mem_resp_ready(mem_resp_ready),
      .i_mem_resp      (i_mem_resp)
  );

`ifdef CWS_PROOF_COVER
  // The bound is reached
  c_stall_bound :
  cover property (@(posedge i_clk) disable iff (!rst_n)
      access_ready && (wait_r == WAIT_W'(STALL_BOUND)));
`endif

endmodule
