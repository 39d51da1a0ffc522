// Operand collectors
//
// Each collector holds one issued micro-op and NUM_SRCS operand slots. At
// issue a slot becomes zero (no source or R255), a reuse hit on the operand
// that the warp's previous micro-op left in the same slot, or a pending read
// of its own bank. A pending slot requests its bank and is marked arriving
// when its collector holds that bank's grant and the slot's row is the one
// the collector asked for there. It takes the bank's read bus in the next
// cycle, the same cycle in which dispatch can already load the operand.

module cws_collector
  import cws_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_issue_valid,
    input logic [COLL_W-1:0] i_issue_coll,
    input issue_t i_issue,
    output logic [NUM_COLLECTORS-1:0] o_busy,
    output logic [NUM_COLLECTORS-1:0] o_reuse_valid,
    output logic [NUM_COLLECTORS-1:0][WARP_W-1:0] o_reuse_warp,
    output logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] o_older,
    output logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0] o_req,
    output logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] o_req_row,
    output logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0] o_req_keep,
    input logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0] i_read_grant,
    input row_data_t [NUM_BANKS-1:0] i_bank_data,
    input reg_release_t i_write_release,
    input logic [NUM_WARPS-1:0] i_warp_flush,
    output reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0] o_read_release,
    output issue_t [NUM_COLLECTORS-1:0] o_uop,
    output logic [NUM_COLLECTORS-1:0] o_ready,
    output operands_t [NUM_COLLECTORS-1:0] o_operands,
    input logic i_dispatch_valid,
    input logic [COLL_W-1:0] i_dispatch_coll
);

  // Age pairs
  // Only the pairs c < d are stored, so the age order is antisymmetric by
  // construction.
  localparam int NUM_PAIRS = (NUM_COLLECTORS * (NUM_COLLECTORS - 1)) >> 1;

  // Collector state
  logic      [NUM_COLLECTORS-1:0]                           busy_r;
  logic      [NUM_COLLECTORS-1:0]                           busy_nxt;
  logic      [NUM_COLLECTORS-1:0]                           fresh_r;
  logic      [NUM_COLLECTORS-1:0]                           fresh_nxt;
  issue_t    [NUM_COLLECTORS-1:0]                           uop_r;
  issue_t    [NUM_COLLECTORS-1:0]                           uop_nxt;
  logic      [     NUM_PAIRS-1:0]                           age_r;
  logic      [     NUM_PAIRS-1:0]                           age_nxt;

  // Slot state
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            pending_r;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            pending_nxt;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            arriving_r;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            arriving_nxt;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            clear_r;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            clear_nxt;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            hit_r;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            hit_nxt;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            reuse_valid_r;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            reuse_valid_nxt;
  row_data_t [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            data_r;

  // Bank requests
  logic      [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            req_r;
  logic      [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            req_nxt;
  logic      [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] req_row_r;
  logic      [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] req_row_nxt;
  logic      [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            issue_req;
  logic      [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] issue_req_row;
  logic      [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] keep_req_row;

  // Issue, grant and dispatch decode
  logic      [NUM_COLLECTORS-1:0]                           issue_sel;
  logic      [NUM_COLLECTORS-1:0]                           dispatch_sel;
  logic      [NUM_COLLECTORS-1:0]                           reuse_drop;
  logic      [      NUM_SRCS-1:0]                           issue_kill;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            reuse_hit;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            write_hit;
  logic      [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            grant;
  row_data_t [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0]            bank_bus;

  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      issue_sel[c]    = i_issue_valid && (i_issue_coll == COLL_W'(c));
      dispatch_sel[c] = i_dispatch_valid && (i_dispatch_coll == COLL_W'(c));
    end
  end

  // Reuse kills at issue
  // A write release or flush that lands in the issue cycle is not yet in
  // reuse_valid_r. We check it here as well so a hit never uses a copy that
  // is being invalidated in the same cycle.
  always_comb begin
    for (int k = 0; k < NUM_SRCS; k++) begin
      issue_kill[k] = i_warp_flush[i_issue.warp]
          || (i_write_release.valid
              && (i_write_release.warp == i_issue.warp)
              && (i_write_release.reg_num == i_issue.entry.src[k].reg_num));
    end
  end

  // Tag and grant match
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      reuse_drop[c] = i_warp_flush[uop_r[c].warp]
          || (i_issue_valid && !issue_sel[c] && (i_issue.warp == uop_r[c].warp));
      for (int k = 0; k < NUM_SRCS; k++) begin
        reuse_hit[c][k] = i_issue.entry.src[k].read
            && reuse_valid_r[c][k]
            && (i_issue.warp == uop_r[c].warp)
            && (i_issue.entry.src[k].reg_num == uop_r[c].entry.src[k].reg_num)
            && !issue_kill[k];
        write_hit[c][k] = i_write_release.valid
            && (i_write_release.warp == uop_r[c].warp)
            && (i_write_release.reg_num == uop_r[c].entry.src[k].reg_num);
        grant[c][k] = pending_r[c][k]
            && i_read_grant[c][uop_r[c].entry.src[k].bank]
            && (req_row_r[c][uop_r[c].entry.src[k].bank] == uop_r[c].entry.src[k].row);
      end
    end
  end

  // Next collector and slot state
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      busy_nxt[c]  = busy_r[c];
      fresh_nxt[c] = issue_sel[c];
      uop_nxt[c]   = uop_r[c];
      if (issue_sel[c]) begin
        busy_nxt[c] = 1'b1;
        uop_nxt[c]  = i_issue;
      end else if (dispatch_sel[c]) begin
        busy_nxt[c] = 1'b0;
      end

      for (int k = 0; k < NUM_SRCS; k++) begin
        arriving_nxt[c][k] = grant[c][k];
        if (issue_sel[c]) begin
          pending_nxt[c][k] = i_issue.entry.src[k].read && !reuse_hit[c][k];
          clear_nxt[c][k] = !i_issue.entry.src[k].read;
          hit_nxt[c][k] = reuse_hit[c][k];
          reuse_valid_nxt[c][k] = i_issue.entry.reuse[k]
              && i_issue.entry.src[k].read
              && !issue_kill[k];
        end else begin
          pending_nxt[c][k]     = pending_r[c][k] && !grant[c][k];
          clear_nxt[c][k]       = 1'b0;
          hit_nxt[c][k]         = 1'b0;
          reuse_valid_nxt[c][k] = reuse_valid_r[c][k] && !reuse_drop[c] && !write_hit[c][k];
        end
      end
    end
  end

  // Age update
  // The collector written at issue becomes younger than every other one.
  always_comb begin
    int pair;
    age_nxt = age_r;
    pair    = 0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int d = c + 1; d < NUM_COLLECTORS; d++) begin
        if (issue_sel[d]) begin
          age_nxt[pair] = 1'b1;
        end else if (issue_sel[c]) begin
          age_nxt[pair] = 1'b0;
        end
        pair++;
      end
    end
  end

  always_comb begin
    int pair;
    o_older = '0;
    pair    = 0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int d = c + 1; d < NUM_COLLECTORS; d++) begin
        o_older[c][d] = age_r[pair];
        o_older[d][c] = !age_r[pair];
        pair++;
      end
    end
  end

  // Bank requests
  // The lowest-numbered pending slot on a bank names the row. Every slot of
  // the granted collector with that bank and row arrives together. The
  // request is worked out from the next slot state and registered, so the
  // bank arbiter and the RAM address start from flops. The requests of a
  // collector written at issue and of one that keeps its micro-op are built
  // apart and the issue decode only selects between them.
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      issue_req[c]     = '0;
      issue_req_row[c] = '0;
      keep_req_row[c]  = '0;
      for (int k = NUM_SRCS - 1; k >= 0; k--) begin
        if (i_issue.entry.src[k].read && !reuse_hit[c][k]) begin
          issue_req[c][i_issue.entry.src[k].bank]     = 1'b1;
          issue_req_row[c][i_issue.entry.src[k].bank] = i_issue.entry.src[k].row;
        end
        if (pending_r[c][k] && !grant[c][k]) begin
          keep_req_row[c][uop_r[c].entry.src[k].bank] = uop_r[c].entry.src[k].row;
        end
      end
      req_nxt[c]     = issue_sel[c] ? issue_req[c] : o_req_keep[c];
      req_row_nxt[c] = issue_sel[c] ? issue_req_row[c] : keep_req_row[c];
    end
  end

  // Kept requests
  // These are the next requests of every collector not written at issue.
  // They skip the issue decode, so the arbiter can register its compare
  // without lengthening the issue path.
  always_comb begin
    o_req_keep = '0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (pending_r[c][k] && !grant[c][k]) begin
          o_req_keep[c][uop_r[c].entry.src[k].bank] = 1'b1;
        end
      end
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= '0;
      fresh_r       <= '0;
      uop_r         <= '0;
      pending_r     <= '0;
      arriving_r    <= '0;
      clear_r       <= '0;
      hit_r         <= '0;
      reuse_valid_r <= '0;
      req_r         <= '0;
      req_row_r     <= '0;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        age_r[pair] <= 1'b1;
      end
    end else begin
      busy_r        <= busy_nxt;
      fresh_r       <= fresh_nxt;
      uop_r         <= uop_nxt;
      pending_r     <= pending_nxt;
      arriving_r    <= arriving_nxt;
      clear_r       <= clear_nxt;
      hit_r         <= hit_nxt;
      reuse_valid_r <= reuse_valid_nxt;
      req_r         <= req_nxt;
      req_row_r     <= req_row_nxt;
      age_r         <= age_nxt;
    end
  end

  // Operand slots
  // The slot data has no reset. A zero slot is cleared in the cycle after
  // issue, which is early enough because a collector is never ready before
  // its read cycle, and it keeps the wide enable off the issue path.
  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
    for (genvar k = 0; k < NUM_SRCS; k++) begin : g_slot
      assign bank_bus[c][k] = i_bank_data[uop_r[c].entry.src[k].bank];

      always_ff @(posedge i_clk) begin
        if (arriving_r[c][k] || clear_r[c][k]) begin
          data_r[c][k] <= clear_r[c][k] ? '0 : bank_bus[c][k];
        end
      end

      // The read cycle has room for one 2:1 select after the bank multiplexer,
      // so nothing else may be added on this path.
      assign o_operands[c][k] = arriving_r[c][k] ? bank_bus[c][k] : data_r[c][k];

      // Read release at capture or reuse hit
      assign o_read_release[c*NUM_SRCS+k].valid = arriving_r[c][k] || hit_r[c][k];
      assign o_read_release[c*NUM_SRCS+k].warp = uop_r[c].warp;
      assign o_read_release[c*NUM_SRCS+k].reg_num = uop_r[c].entry.src[k].reg_num;
    end
  end

  // Outputs
  // A collector is not ready in the cycle after issue even when it reads
  // nothing, so every dispatch keeps the three-cycle distance from issue.
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      o_ready[c]       = busy_r[c] && !fresh_r[c] && (pending_r[c] == '0);
      o_reuse_valid[c] = |reuse_valid_r[c];
      o_reuse_warp[c]  = uop_r[c].warp;
    end
  end

  assign o_busy    = busy_r;
  assign o_uop     = uop_r;
  assign o_req     = req_r;
  assign o_req_row = req_row_r;

  // Assertions
`ifndef SYNTHESIS
  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !busy_r[i_issue_coll]);

  // Registered requests follow the slot state
  logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            req_check;
  logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] req_row_check;

  always_comb begin
    req_check     = '0;
    req_row_check = '0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int k = NUM_SRCS - 1; k >= 0; k--) begin
        if (pending_r[c][k]) begin
          req_check[c][uop_r[c].entry.src[k].bank]     = 1'b1;
          req_row_check[c][uop_r[c].entry.src[k].bank] = uop_r[c].entry.src[k].row;
        end
      end
    end
  end

  a_request_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_r == req_check) && (req_row_r == req_row_check));

  a_dispatch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch_valid |-> o_ready[i_dispatch_coll]);

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll_check
    a_keep_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_keep[c] == (issue_sel[c] ? '0 : req_nxt[c]));

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
      logic granted_slot;

      always_comb begin
        granted_slot = 1'b0;
        for (int k = 0; k < NUM_SRCS; k++) begin
          if (grant[c][k] && (uop_r[c].entry.src[k].bank == BANK_W'(b))) begin
            granted_slot = 1'b1;
          end
        end
      end

      a_grant_pending :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_grant[c][b] |-> granted_slot);
    end

    a_idle_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !busy_r[c] |-> (pending_r[c] == '0) && (arriving_r[c] == '0) && (hit_r[c] == '0));

    for (genvar k = 0; k < NUM_SRCS; k++) begin : g_slot_check
      a_arrive_pending :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !pending_r[c][k] |=> !arriving_r[c][k]);

      a_hit_tag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          issue_sel[c] && reuse_hit[c][k] |->
          reuse_valid_r[c][k]
          && (uop_r[c].warp == i_issue.warp)
          && (uop_r[c].entry.src[k].reg_num == i_issue.entry.src[k].reg_num));

      a_release_busy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_read_release[c*NUM_SRCS+k].valid |-> busy_r[c]);
    end

    for (genvar d = 0; d < NUM_COLLECTORS; d++) begin : g_pair_check
      if (c != d) begin : g_distinct
        a_age_antisymmetric :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            busy_r[c] && busy_r[d] |-> o_older[c][d] != o_older[d][c]);

        a_age_youngest :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            issue_sel[d] |=> !busy_r[c] || o_older[c][d]);

        for (genvar e = 0; e < NUM_COLLECTORS; e++) begin : g_triple_check
          if ((e != c) && (e != d)) begin : g_distinct_triple
            a_age_transitive :
            assert property (@(posedge i_clk) disable iff (!i_rst_n)
                busy_r[c] && busy_r[d] && busy_r[e] && o_older[c][d] && o_older[d][e]
                |-> o_older[c][e]);
          end
        end
      end
    end
  end
`endif

endmodule
