// Bank read arbiter: one read per bank per cycle, oldest collector first.
// A collector wins a bank when no older collector requests the same bank.
// A bank whose write buffer must drain grants no read, which leaves its RAM
// to the drain in that cycle.

module cws_bank_arbiter
  import cws_pkg::*;
(
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            i_req,
    input  logic [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0][ROW_W-1:0] i_req_row,
    input  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]            i_older,
    input  logic [     NUM_BANKS-1:0]                                i_drain_urgent,
    output logic [     NUM_BANKS-1:0]                                o_read_valid,
    output logic [     NUM_BANKS-1:0][         ROW_W-1:0]            o_read_row,
    output logic [     NUM_BANKS-1:0][        COLL_W-1:0]            o_read_coll
);

  logic [NUM_BANKS-1:0][NUM_COLLECTORS-1:0] grant;

  // Oldest requester per bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        logic older_request;
        older_request = 1'b0;
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if (d != c) begin
            older_request = older_request | (i_req[d][b] & i_older[d][c]);
          end
        end
        grant[b][c] = i_req[c][b] && !older_request;
      end
    end
  end

  // Grant outputs
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_read_valid[b] = (|grant[b]) && !i_drain_urgent[b];
      o_read_row[b]   = '0;
      o_read_coll[b]  = '0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (grant[b][c]) begin
          o_read_row[b]  = o_read_row[b] | i_req_row[c][b];
          o_read_coll[b] = o_read_coll[b] | COLL_W'(c);
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0][NUM_COLLECTORS-1:0] req_by_bank;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        req_by_bank[b][c] = i_req[c][b];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[b]))
    else $error("cws_bank_arbiter: bank %0d granted to %b", b, grant[b]);

    a_grant_when_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|req_by_bank[b]) == (|grant[b]))
    else $error("cws_bank_arbiter: bank %0d requested but not granted", b);

    a_granted_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !o_read_valid[b] || i_req[o_read_coll[b]][b])
    else $error("cws_bank_arbiter: bank %0d granted without a request", b);

    a_urgent_blocks_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_drain_urgent[b] && o_read_valid[b]))
    else $error("cws_bank_arbiter: bank %0d read granted during an urgent drain", b);
  end
`endif

endmodule
