// Load-store unit MSHRs: every target served exactly once and in turn, an
// MSHR freed only after its last target, and one MSHR per line open to merges

module cws_lsu_mshr_props
  import cws_pkg::NUM_LANES;
  import cws_lsu_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    // A3 outcome
    input logic                                            allocate,
    input logic                                            merge,
    input logic             [     MSHR_W-1:0]              free_mshr,
    input logic             [     MSHR_W-1:0]              open_mshr,
    input lsu_line_access_t                                i_access,
    input logic                                            fill_active,
    input logic                                            fill_first,
    input logic             [     MSHR_W-1:0]              fill_mshr,
    // Line handed to the table at A5
    input logic                                            a5_valid_r,
    input logic                                            a5_fill_r,
    input logic             [     MSHR_W-1:0]              a5_mshr_r,
    input lsu_line_result_t                                a5_result_r,
    // MSHR state
    input logic             [  NUM_MSHRS-1:0]              mshr_live_r,
    input logic             [  NUM_MSHRS-1:0]              mshr_stale_r,
    input logic             [  NUM_MSHRS-1:0]              mshr_bypass_r,
    input logic             [  NUM_MSHRS-1:0]              mshr_closed_r,
    input logic             [  NUM_MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line_r,
    // Table
    input logic             [PMT_ENTRIES-1:0]              busy_r,
    input logic             [PMT_ENTRIES-1:0][  NUM_LANES-1:0] pending_r
);

  localparam int COUNT_W = $clog2(MSHR_TARGETS + 1);

  // Targets as A3 recorded them, and the ones served at A5
  logic [NUM_MSHRS-1:0][COUNT_W-1:0]                      armed_r;
  logic [NUM_MSHRS-1:0][COUNT_W-1:0]                      served_r;
  logic [NUM_MSHRS-1:0]                                   started_r;
  logic [NUM_MSHRS-1:0]                                   live_r;
  logic [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][PMT_W-1:0]      target_entry_r;
  logic [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][NUM_LANES-1:0]  target_lanes_r;
  logic                                                   serve;

  assign serve = a5_valid_r && a5_fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= '0;
      served_r  <= '0;
      started_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (allocate && (free_mshr == MSHR_W'(m))) begin
          armed_r[m]   <= COUNT_W'(1);
          served_r[m]  <= '0;
          started_r[m] <= 1'b0;
        end else begin
          if (merge && (open_mshr == MSHR_W'(m))) begin
            armed_r[m] <= armed_r[m] + COUNT_W'(1);
          end
          if (serve && (a5_mshr_r == MSHR_W'(m))) begin
            served_r[m] <= served_r[m] + COUNT_W'(1);
          end
          if (fill_active && fill_first && (fill_mshr == MSHR_W'(m))) begin
            started_r[m] <= 1'b1;
          end
        end
      end
    end
    live_r <= mshr_live_r;
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      for (int t = 0; t < MSHR_TARGETS; t++) begin
        if ((allocate && (free_mshr == MSHR_W'(m)) && (t == 0))
            || (merge && (open_mshr == MSHR_W'(m)) && (armed_r[m] == COUNT_W'(t)))) begin
          target_entry_r[m][t] <= i_access.entry;
          target_lanes_r[m][t] <= i_access.lanes;
        end
      end
    end
  end

  // Checks per MSHR
  logic [NUM_MSHRS-1:0] count_ok;
  logic [NUM_MSHRS-1:0] free_ok;
  logic                 serve_ok;
  logic                 pending_ok;
  logic                 open_ok;

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      count_ok[m] = (served_r[m] <= armed_r[m]) && (armed_r[m] <= COUNT_W'(MSHR_TARGETS));
      free_ok[m]  = !(live_r[m] && !mshr_live_r[m]) || (served_r[m] == armed_r[m]);
    end
  end

  // A served line goes to the next target of its MSHR in the order merged,
  // with that target's entry and lanes, which the table still waits for
  always_comb begin
    logic [COUNT_W-1:0] next;
    next = served_r[a5_mshr_r];
    serve_ok = started_r[a5_mshr_r] && (next < armed_r[a5_mshr_r]);
    for (int t = 0; t < MSHR_TARGETS; t++) begin
      if (next == COUNT_W'(t)) begin
        serve_ok = serve_ok && (a5_result_r.entry == target_entry_r[a5_mshr_r][t])
            && (a5_result_r.lanes == target_lanes_r[a5_mshr_r][t]);
      end
    end
    pending_ok = busy_r[a5_result_r.entry]
        && ((a5_result_r.lanes & ~pending_r[a5_result_r.entry]) == '0);
  end

  // Open means the MSHR would take a merge of its line
  always_comb begin
    open_ok = 1'b1;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      for (int n = m + 1; n < NUM_MSHRS; n++) begin
        if (mshr_live_r[m] && !mshr_stale_r[m] && !mshr_bypass_r[m] && !mshr_closed_r[m]
            && mshr_live_r[n] && !mshr_stale_r[n] && !mshr_bypass_r[n] && !mshr_closed_r[n]
            && (mshr_line_r[m] == mshr_line_r[n])) begin
          open_ok = 1'b0;
        end
      end
    end
  end

  // An MSHR is allocated only when free with every target served, and takes
  // merges only before its fill reaches the lookup and while a target is free
  p_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !allocate || (!mshr_live_r[free_mshr] && (served_r[free_mshr] == armed_r[free_mshr])));

  p_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !merge || (mshr_live_r[open_mshr] && !started_r[open_mshr]
                 && (armed_r[open_mshr] < COUNT_W'(MSHR_TARGETS))));

  p_serve_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serve || serve_ok);

  p_serve_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serve || pending_ok);

  p_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_ok);

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    p_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok[m]);

    p_free_after_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_ok[m]);
  end

endmodule
