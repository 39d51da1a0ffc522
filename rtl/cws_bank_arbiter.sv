// Bank read arbiter: one read per bank per cycle, oldest collector first.
// We keep a registered bit per bank and collector that says an older
// collector requests that bank, worked out a cycle early from the requests
// the collectors keep after this cycle's grants and from the ages after this
// cycle's issue. A grant is then a request without that bit, and a bank
// whose write buffer must drain grants no read, which leaves its RAM to the
// drain in that cycle.

module cws_bank_arbiter
  import cws_pkg::*;
(
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            i_req,
    input  logic [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0][ROW_W-1:0] i_req_row,
    input  logic [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            i_req_keep,
    input  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]            i_older,
    input  logic                                                     i_issue_valid,
    input  logic [        COLL_W-1:0]                                i_issue_coll,
    input  logic [     NUM_BANKS-1:0]                                i_drain_urgent,
    output logic [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            o_read_grant,
    output logic [     NUM_BANKS-1:0]                                o_read_valid,
    output logic [     NUM_BANKS-1:0][         ROW_W-1:0]            o_read_row
);

  logic [NUM_COLLECTORS-1:0]                     issue_sel;
  logic [     NUM_BANKS-1:0][NUM_COLLECTORS-1:0] blocked_r;
  logic [     NUM_BANKS-1:0][NUM_COLLECTORS-1:0] blocked_nxt;
  logic [     NUM_BANKS-1:0][NUM_COLLECTORS-1:0] grant;

  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      issue_sel[c] = i_issue_valid && (i_issue_coll == COLL_W'(c));
    end
  end

  // Older kept requests
  // A collector written at issue becomes the youngest, so every other kept
  // request blocks it. It was free and keeps nothing, so its stale ages
  // reach no other bit. The issue select sits last, in front of the flop,
  // which keeps the issue pick's path as long as it was.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        logic older_keep;
        logic other_keep;
        older_keep = 1'b0;
        other_keep = 1'b0;
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if (d != c) begin
            older_keep = older_keep | (i_req_keep[d][b] & i_older[d][c]);
            other_keep = other_keep | i_req_keep[d][b];
          end
        end
        blocked_nxt[b][c] = issue_sel[c] ? other_keep : older_keep;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
    end else begin
      blocked_r <= blocked_nxt;
    end
  end

  // Grants
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        grant[b][c] = i_req[c][b] && !blocked_r[b][c];
        o_read_grant[c][b] = grant[b][c] && !i_drain_urgent[b];
      end
    end
  end

  // Bank read and row
  // The row follows the grant before the urgent gate, since the bank ignores
  // it without a read.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_read_valid[b] = 1'b0;
      o_read_row[b]   = '0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        o_read_valid[b] = o_read_valid[b] | o_read_grant[c][b];
        if (grant[b][c]) begin
          o_read_row[b] = o_read_row[b] | i_req_row[c][b];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0][NUM_COLLECTORS-1:0] req_by_bank;
  logic [NUM_BANKS-1:0][NUM_COLLECTORS-1:0] older_request;

  // Present compare of requests and ages
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        req_by_bank[b][c]   = i_req[c][b];
        older_request[b][c] = 1'b0;
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if (d != c) begin
            older_request[b][c] = older_request[b][c] | (i_req[d][b] & i_older[d][c]);
          end
        end
      end
    end
  end

  a_blocked_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blocked_r == older_request)
  else $error("cws_bank_arbiter: blocked bits %b, compare %b", blocked_r, older_request);

  a_issue_keeps_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_req_keep[i_issue_coll] == '0)
  else $error("cws_bank_arbiter: collector %0d issued with a kept request", i_issue_coll);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[b]))
    else $error("cws_bank_arbiter: bank %0d granted to %b", b, grant[b]);

    a_grant_when_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (|req_by_bank[b]) == (|grant[b]))
    else $error("cws_bank_arbiter: bank %0d requested but not granted", b);

    a_urgent_blocks_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_drain_urgent[b] && o_read_valid[b]))
    else $error("cws_bank_arbiter: bank %0d read granted during an urgent drain", b);

    for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll_check
      a_urgent_no_grant :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_drain_urgent[b] |-> !o_read_grant[c][b])
      else $error("cws_bank_arbiter: bank %0d granted to collector %0d while urgent", b, c);

      a_keep_requested :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_keep[c][b] |-> i_req[c][b])
      else $error("cws_bank_arbiter: collector %0d keeps a bank %0d request it has not", c, b);

      a_refused_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req[c][b] && !o_read_grant[c][b] |-> i_req_keep[c][b])
      else $error("cws_bank_arbiter: collector %0d dropped a refused bank %0d request", c, b);

      a_refused_registered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_req[c][b] && !o_read_grant[c][b] |=> i_req[c][b])
      else $error("cws_bank_arbiter: collector %0d bank %0d request lost without a grant", c, b);
    end
  end
`endif

endmodule
