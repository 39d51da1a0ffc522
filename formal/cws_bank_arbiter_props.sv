// Bank arbiter alone at the layout size: the registered compare equals the
// compare of the present requests and ages, and each bank grants its oldest
// requester unless its drain is urgent

module cws_bank_arbiter_props
  import cws_pkg::*;
(
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic                                                i_issue_valid,
    input logic [        COLL_W-1:0]                           i_issue_coll,
    input logic [     NUM_BANKS-1:0]                           i_issue_req,
    input logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            i_req_keep,
    input logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] i_req_row,
    input logic [     NUM_BANKS-1:0]                           i_drain_urgent
);

  localparam int NUM_PAIRS = (NUM_COLLECTORS * (NUM_COLLECTORS - 1)) >> 1;
  localparam int COUNT_W = $clog2(NUM_COLLECTORS + 1);

  // Requests and ages as the collectors keep them
  logic [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0] req_r;
  logic [     NUM_PAIRS-1:0]                     age_r;
  logic [     NUM_PAIRS-1:0]                     age_nxt;
  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] older;
  logic [NUM_COLLECTORS-1:0]                     issue_sel;

  always_comb begin
    int pair;
    older   = '0;
    age_nxt = age_r;
    pair    = 0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      issue_sel[c] = i_issue_valid && (i_issue_coll == COLL_W'(c));
    end
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int d = c + 1; d < NUM_COLLECTORS; d++) begin
        older[c][d] = age_r[pair];
        older[d][c] = !age_r[pair];
        if (issue_sel[d]) begin
          age_nxt[pair] = 1'b1;
        end else if (issue_sel[c]) begin
          age_nxt[pair] = 1'b0;
        end
        pair++;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      age_r <= '1;
    end else begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        req_r[c] <= issue_sel[c] ? i_issue_req : i_req_keep[c];
      end
      age_r <= age_nxt;
    end
  end

  // Arbiter
  logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0] read_grant;
  logic [     NUM_BANKS-1:0]                read_valid;
  logic [     NUM_BANKS-1:0][    ROW_W-1:0] read_row;

  cws_bank_arbiter u_bank_arbiter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (req_r),
      .i_req_row     (i_req_row),
      .i_req_keep    (i_req_keep),
      .i_older       (older),
      .i_issue_valid (i_issue_valid),
      .i_issue_coll  (i_issue_coll),
      .i_drain_urgent(i_drain_urgent),
      .o_read_grant  (read_grant),
      .o_read_valid  (read_valid),
      .o_read_row    (read_row)
  );

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Input rules
  // Only a collector without requests is written at issue. A collector keeps
  // only requests it has, and keeps every one that was not granted.
  always_comb begin
    assume (i_rst_n == !init_r);
    if (i_issue_valid) begin
      assume (req_r[i_issue_coll] == '0);
    end
    assume ((i_req_keep & ~req_r) == '0);
    assume ((req_r & ~read_grant & ~i_req_keep) == '0);
  end

  // Present compare of requests and ages
  logic [NUM_BANKS-1:0][NUM_COLLECTORS-1:0] older_request;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        older_request[b][c] = 1'b0;
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if (d != c) begin
            older_request[b][c] = older_request[b][c] | (req_r[d][b] & older[d][c]);
          end
        end
      end
    end
  end

  // The ages stay a total order, so every requested bank has an oldest
  // requester
  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_age
    for (genvar d = 0; d < NUM_COLLECTORS; d++) begin : g_pair
      for (genvar e = 0; e < NUM_COLLECTORS; e++) begin : g_triple
        if ((c != d) && (d != e) && (c != e)) begin : g_distinct
          p_age_transitive :
          assert property (@(posedge i_clk) disable iff (!i_rst_n)
              !(older[c][d] && older[d][e]) || older[c][e]);
        end
      end
    end
  end

  p_blocked_compare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_bank_arbiter.blocked_r == older_request);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [NUM_COLLECTORS-1:0] bank_req;
    logic [NUM_COLLECTORS-1:0] bank_grant;

    always_comb begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        bank_req[c]   = req_r[c][b];
        bank_grant[c] = read_grant[c][b];
      end
    end

    // A bank reads exactly when it is requested and not urgent
    p_read_when_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        read_valid[b] == ((bank_req != '0) && !i_drain_urgent[b]));

    p_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((bank_grant & (bank_grant - 1'b1)) == '0) && (read_valid[b] == (bank_grant != '0)));

    // Oldest requester first, reading its own row
    for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
      logic oldest;

      always_comb begin
        oldest = 1'b1;
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if ((d != c) && req_r[d][b] && !older[c][d]) begin
            oldest = 1'b0;
          end
        end
      end

      p_grant_oldest :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !read_grant[c][b] || (req_r[c][b] && oldest && (read_row[b] == i_req_row[c][b])));
    end

    // Hard cases
    logic [COUNT_W-1:0] requesters;
    logic               issue_beside_grant;

    always_comb begin
      requesters = '0;
      issue_beside_grant = 1'b0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        requesters = requesters + COUNT_W'(req_r[c][b]);
        if (read_grant[c][b] && i_issue_valid && i_issue_req[b] && !issue_sel[c]) begin
          issue_beside_grant = 1'b1;
        end
      end
    end

    c_urgent_two_requesters :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_drain_urgent[b] && (requesters >= COUNT_W'(2)));

    c_issue_beside_grant :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) issue_beside_grant);

    c_three_requesters_issue :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        (requesters >= COUNT_W'(3)) && i_issue_valid && i_issue_req[b]);
  end

endmodule
