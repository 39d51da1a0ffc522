// Load-store unit checkers for the shared split and the A3 stall bound

// The checkers and their bind statements are kept together in one file.
/* verilator lint_off DECLFILENAME */

// Shared split: every accessing lane served exactly once, by the access
// that the bank pick rule gives it, and at most one word per bank
//
// The properties are single expressions, so the shared split proof reads
// this file and proves these very assertions.
module cws_lsu_split_sva
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_uop_valid,
    input logic                               o_uop_ready,
    input lsu_agu_t                           i_uop,
    input logic                               o_done_valid,
    input logic                               emit,
    input lsu_shared_access_t                 split,
    input logic                               started_r,
    input logic               [NUM_LANES-1:0] remaining_r
);

  localparam int BYTE_BITS = 8;
  localparam int ROW_LSB = SHARED_BANK_W;

  // Lanes served so far and accesses made for the micro-op at the input
  logic [   NUM_LANES-1:0]                    done_r;
  logic [LANE_COUNT_W-1:0]                    accesses_r;

  logic [   NUM_LANES-1:0][SHARED_BANK_W-1:0] lane_bank;
  logic [   NUM_LANES-1:0][ SHARED_ROW_W-1:0] lane_row;
  logic [   NUM_LANES-1:0]                    unserved;
  logic [   NUM_LANES-1:0]                    expected;
  logic [   NUM_LANES-1:0]                    served_now;
  logic [SHARED_BANKS-1:0]                    bank_ok;
  logic [SHARED_BANKS-1:0]                    bytes_ok;
  logic [LANE_COUNT_W-1:0]                    degree;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_bank[l] = i_uop.word_addr[l][SHARED_BANK_W-1:0];
      lane_row[l]  = i_uop.word_addr[l][ROW_LSB+:SHARED_ROW_W];
    end
  end

  assign unserved   = i_uop.lanes & ~done_r;
  assign served_now = emit ? split.lanes : '0;

  // Expected lanes of this access
  // A lane goes now when it shares the row of the lowest unserved lane on
  // its bank.
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic                    found;
      logic [SHARED_ROW_W-1:0] first_row;
      found = 1'b0;
      first_row = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (!found && unserved[k] && (lane_bank[k] == lane_bank[l])) begin
          found = 1'b1;
          first_row = lane_row[k];
        end
      end
      expected[l] = unserved[l] && (lane_row[l] == first_row);
    end
  end

  // One word per bank
  // A bank is enabled exactly when a served lane uses it, and every served
  // lane on it uses the bank's one row.
  always_comb begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      logic used;
      used = 1'b0;
      bank_ok[b] = 1'b1;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (split.lanes[l] && (lane_bank[l] == SHARED_BANK_W'(b))) begin
          used = 1'b1;
          if (split.row[b] != lane_row[l]) begin
            bank_ok[b] = 1'b0;
          end
        end
      end
      if (split.bank_en[b] != used) begin
        bank_ok[b] = 1'b0;
      end
    end
  end

  // Store bytes
  // Each byte of a bank's word is enabled when a served lane on the bank
  // writes it, and holds the highest such lane's byte.
  always_comb begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      bytes_ok[b] = 1'b1;
      for (int k = 0; k < WORD_BYTES; k++) begin
        logic                 written;
        logic [BYTE_BITS-1:0] value;
        written = 1'b0;
        value   = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (split.lanes[l] && (lane_bank[l] == SHARED_BANK_W'(b)) && i_uop.byte_en[l][k]) begin
            written = 1'b1;
            value   = i_uop.data[l][k*BYTE_BITS+:BYTE_BITS];
          end
        end
        if ((split.byte_en[b][k] != written)
            || (written && (split.data[b][k*BYTE_BITS+:BYTE_BITS] != value))) begin
          bytes_ok[b] = 1'b0;
        end
      end
    end
  end

  // Conflict degree: the most distinct rows that the lanes use in one bank
  always_comb begin
    degree = '0;
    for (int b = 0; b < SHARED_BANKS; b++) begin
      logic [LANE_COUNT_W-1:0] rows;
      rows = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        logic repeated;
        repeated = 1'b0;
        for (int k = 0; k < l; k++) begin
          if (i_uop.lanes[k] && (lane_bank[k] == lane_bank[l]) && (lane_row[k] == lane_row[l])) begin
            repeated = 1'b1;
          end
        end
        if (i_uop.lanes[l] && (lane_bank[l] == SHARED_BANK_W'(b)) && !repeated) begin
          rows = rows + LANE_COUNT_W'(1);
        end
      end
      if (rows > degree) begin
        degree = rows;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= '0;
      accesses_r <= '0;
    end else if (o_uop_ready) begin
      done_r     <= '0;
      accesses_r <= '0;
    end else if (emit) begin
      done_r     <= done_r | split.lanes;
      accesses_r <= accesses_r + LANE_COUNT_W'(1);
    end
  end

  // Each access serves the lanes that the pick rule gives, so no lane twice
  a_split_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !emit || (split.lanes == expected))
  else $error("cws_lsu_split_sva: access serves lanes %b, expected %b", split.lanes, expected);

  // A micro-op leaves with every lane served, after as many accesses as its
  // conflict degree
  a_split_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_uop_ready || (((done_r | served_now) == i_uop.lanes)
      && ((accesses_r + LANE_COUNT_W'(emit)) == degree)))
  else
    $error(
        "cws_lsu_split_sva: micro-op left with lanes %b of %b served",
        done_r | served_now,
        i_uop.lanes
    );

  // The last access is the one that releases the micro-op
  a_split_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !emit || (split.last == o_uop_ready))
  else $error("cws_lsu_split_sva: last flag does not match the release");

  // Only a micro-op without lanes leaves without an access
  a_split_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_done_valid || ((i_uop.lanes == '0) && !emit))
  else $error("cws_lsu_split_sva: micro-op with lanes left without an access");

  // Replay state: the registered remaining lanes are the unserved ones
  a_split_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (started_r == (done_r != '0)) && (!started_r || (remaining_r == unserved)))
  else $error("cws_lsu_split_sva: replay mask %b, unserved lanes %b", remaining_r, unserved);

  for (genvar b = 0; b < SHARED_BANKS; b++) begin : g_bank
    a_split_one_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !emit || bank_ok[b])
    else $error("cws_lsu_split_sva: bank %0d serves a lane outside its word", b);

    a_split_bytes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !emit || bytes_ok[b])
    else $error("cws_lsu_split_sva: bank %0d writes the wrong bytes", b);
  end

endmodule

// A3 stall bound, with the memory side's delays measured
//
// An access waiting at A3 passes within MEMQ_ENTRIES * M + N +
// FILL_ENTRIES * MSHR_TARGETS + 2 cycles. M is one more than the longest
// run of refused request cycles so far, and N the longest time from taking
// a read to taking its answer, where a read still waiting counts with its
// age plus one. The verification plan derives the bound.
module cws_lsu_stall_sva
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      access_valid,
    input logic      access_ready,
    input logic      o_mem_req_valid,
    input logic      i_mem_req_ready,
    input mem_req_t  o_mem_req,
    input logic      i_mem_resp_valid,
    input logic      o_mem_resp_ready,
    input mem_resp_t i_mem_resp
);

  localparam int COUNT_W = 16;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [  COUNT_W-1:0]              wait_r;
  logic [  COUNT_W-1:0]              refused_r;
  logic [  COUNT_W-1:0]              refused_max_r;
  logic [NUM_MSHRS-1:0]              pending_r;
  logic [NUM_MSHRS-1:0][COUNT_W-1:0] age_r;
  logic [  COUNT_W-1:0]              latency_max_r;
  logic [  COUNT_W-1:0]              latency;
  logic [  COUNT_W-1:0]              refusals;
  logic [  COUNT_W+7:0]              bound;
  logic                              req_take;
  logic                              resp_take;

  assign req_take  = o_mem_req_valid && i_mem_req_ready;
  assign resp_take = i_mem_resp_valid && o_mem_resp_ready && !i_mem_resp.write;

  // Delays so far, the current refusal run and waiting reads included
  always_comb begin
    latency = latency_max_r;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (pending_r[m] && (age_r[m] + COUNT_W'(1) > latency)) begin
        latency = age_r[m] + COUNT_W'(1);
      end
    end
    refusals = (refused_r > refused_max_r) ? refused_r : refused_max_r;
    bound = (COUNT_W + 8)'(MEMQ_ENTRIES) * ((COUNT_W + 8)'(refusals) + 1) + (COUNT_W + 8)'(latency)
        + (COUNT_W + 8)'(FILL_ENTRIES * MSHR_TARGETS + 2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r        <= '0;
      refused_r     <= '0;
      refused_max_r <= '0;
      pending_r     <= '0;
      age_r         <= '0;
      latency_max_r <= '0;
    end else begin
      wait_r <= (access_valid && !access_ready && (wait_r != COUNT_MAX)) ? wait_r + COUNT_W'(1)
          : (access_valid && !access_ready) ? wait_r : '0;
      refused_r <= (o_mem_req_valid && !i_mem_req_ready && (refused_r != COUNT_MAX))
          ? refused_r + COUNT_W'(1) : (o_mem_req_valid && !i_mem_req_ready) ? refused_r : '0;
      refused_max_r <= refusals;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (pending_r[m] && (age_r[m] != COUNT_MAX)) begin
          age_r[m] <= age_r[m] + COUNT_W'(1);
        end
        if (resp_take && (int'(i_mem_resp.id) == m)) begin
          pending_r[m] <= 1'b0;
          if (age_r[m] > latency_max_r) begin
            latency_max_r <= age_r[m];
          end
        end
        if (req_take && !o_mem_req.write && (int'(o_mem_req.id) == m)) begin
          pending_r[m] <= 1'b1;
          age_r[m]     <= COUNT_W'(1);
        end
      end
    end
  end

  a_stall_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (COUNT_W + 8)'(wait_r) <= bound)
  else $error("cws_lsu_stall_sva: access waited %0d cycles at A3, bound %0d", wait_r, bound);

endmodule

// Each proof elaborates only its own units, so it leaves out the other bind
`ifndef CWS_LSU_STALL_PROOF
bind cws_lsu_shared cws_lsu_split_sva u_split_sva (.*);
`endif

`ifndef CWS_LSU_SPLIT_PROOF
`ifndef CWS_LSU_STALL_PROOF
bind cws_lsu cws_lsu_stall_sva u_stall_sva (.*);
`endif
`endif

/* verilator lint_on DECLFILENAME */
