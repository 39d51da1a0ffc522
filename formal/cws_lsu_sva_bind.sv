// Simulation checkers for the load-store unit's proofs, bound into the unit

// The checkers and their bind statements are kept together in one file.
/* verilator lint_off DECLFILENAME */

// One result per accepted micro-op, none for any other
// Every micro-op is followed by the table entry it was given at accept.
module cws_lsu_results_sva
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                                               i_alloc_valid,
    input logic        [                PMT_W-1:0]            o_free_entry,
    input lsu_header_t                                        i_alloc_header,
    input logic                                               o_result_valid,
    input logic                                               i_result_ready,
    input vres_t                                              o_result,
    input logic                                               take,
    input logic        [                PMT_W-1:0]            head,
    input logic        [          PMT_ENTRIES-1:0]            busy_r,
    input logic        [          PMT_ENTRIES-1:0]            queued_r,
    input logic        [          PMT_ENTRIES-1:0][PMT_W-1:0] fifo_r,
    input logic        [                PMT_W-1:0]            fifo_head_r,
    input logic        [                PMT_W-1:0]            fifo_tail_r,
    input logic        [$clog2(PMT_ENTRIES+1)-1:0]            fifo_count_r
);

  localparam int COUNT_W = $clog2(PMT_ENTRIES + 1);

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic                 dst_en;
    logic [REG_W-1:0]     dst;
    logic [NUM_LANES-1:0] mask;
  } tag_t;

  logic [PMT_ENTRIES-1:0] flight_r;
  tag_t [PMT_ENTRIES-1:0] tag_r;
  logic [    COUNT_W-1:0] flight_count;
  logic [    COUNT_W-1:0] busy_count;
  logic [PMT_ENTRIES-1:0] in_fifo;
  logic                   fifo_ok;
  tag_t                   result_tag;

  assign result_tag = '{o_result.warp, o_result.dst_en, o_result.dst, o_result.mask};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      for (int e = 0; e < PMT_ENTRIES; e++) begin
        if (i_alloc_valid && (o_free_entry == PMT_W'(e))) begin
          flight_r[e] <= 1'b1;
        end else if (take && (head == PMT_W'(e))) begin
          flight_r[e] <= 1'b0;
        end
      end
    end
    if (i_alloc_valid) begin
      tag_r[o_free_entry] <= '{
          i_alloc_header.warp,
          i_alloc_header.dst_en,
          i_alloc_header.dst,
          i_alloc_header.mask
      };
    end
  end

  always_comb begin
    flight_count = '0;
    busy_count   = '0;
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      flight_count = flight_count + COUNT_W'(flight_r[e]);
      busy_count   = busy_count + COUNT_W'(busy_r[e]);
    end
  end

  always_comb begin
    in_fifo = '0;
    fifo_ok = (fifo_count_r <= COUNT_W'(PMT_ENTRIES))
        && (fifo_tail_r == PMT_W'((int'(fifo_head_r) + int'(fifo_count_r)) % PMT_ENTRIES));
    for (int i = 0; i < PMT_ENTRIES; i++) begin
      if (COUNT_W'(i) < fifo_count_r) begin
        if (in_fifo[fifo_r[(int'(fifo_head_r)+i)%PMT_ENTRIES]]
            || !busy_r[fifo_r[(int'(fifo_head_r)+i)%PMT_ENTRIES]]
            || !queued_r[fifo_r[(int'(fifo_head_r)+i)%PMT_ENTRIES]]) begin
          fifo_ok = 1'b0;
        end
        in_fifo[fifo_r[(int'(fifo_head_r)+i)%PMT_ENTRIES]] = 1'b1;
      end
    end
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      if (busy_r[e] && queued_r[e] && !in_fifo[e]) begin
        fifo_ok = 1'b0;
      end
    end
  end

  a_accept_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !flight_r[o_free_entry])
  else
    $error(
        "cws_lsu_results_sva: micro-op accepted into entry %0d, whose micro-op has no result yet",
        o_free_entry
    );

  a_result_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && i_result_ready) |-> (take && flight_r[head] && (result_tag == tag_r[head])))
  else
    $error("cws_lsu_results_sva: result for entry %0d, which holds no micro-op awaiting it", head);

  a_flight_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flight_r == busy_r) && (flight_count == busy_count))
  else $error("cws_lsu_results_sva: micro-ops in flight %b, busy entries %b", flight_r, busy_r);

  a_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_ok)
  else $error("cws_lsu_results_sva: completion FIFO does not hold every queued entry once");

endmodule

// MSHR targets served once and in turn, MSHRs freed after their last
// target, one MSHR per line open to merges
module cws_lsu_mshr_sva
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic                                                allocate,
    input logic                                                merge,
    input logic             [     MSHR_W-1:0]                  free_mshr,
    input logic             [     MSHR_W-1:0]                  open_mshr,
    input lsu_line_access_t                                    i_access,
    input logic                                                fill_active,
    input logic                                                fill_first,
    input logic             [     MSHR_W-1:0]                  fill_mshr,
    input logic                                                a5_valid_r,
    input logic                                                a5_fill_r,
    input logic             [     MSHR_W-1:0]                  a5_mshr_r,
    input lsu_line_result_t                                    a5_result_r,
    input logic             [  NUM_MSHRS-1:0]                  mshr_live_r,
    input logic             [  NUM_MSHRS-1:0]                  mshr_stale_r,
    input logic             [  NUM_MSHRS-1:0]                  mshr_bypass_r,
    input logic             [  NUM_MSHRS-1:0]                  mshr_closed_r,
    input logic             [  NUM_MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line_r,
    input logic             [PMT_ENTRIES-1:0]                  busy_r,
    input logic             [PMT_ENTRIES-1:0][  NUM_LANES-1:0] pending_r
);

  localparam int COUNT_W = $clog2(MSHR_TARGETS + 1);

  logic [NUM_MSHRS-1:0][     COUNT_W-1:0]                armed_r;
  logic [NUM_MSHRS-1:0][     COUNT_W-1:0]                served_r;
  logic [NUM_MSHRS-1:0]                                  started_r;
  logic [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][    PMT_W-1:0] target_entry_r;
  logic [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][NUM_LANES-1:0] target_lanes_r;
  logic                                                  serve;
  logic [  COUNT_W-1:0]                                  next;
  logic                                                  open_ok;

  assign serve = a5_valid_r && a5_fill_r;
  assign next  = served_r[a5_mshr_r];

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
  end

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      target_entry_r[free_mshr][0] <= i_access.entry;
      target_lanes_r[free_mshr][0] <= i_access.lanes;
    end
    if (merge && (armed_r[open_mshr] < COUNT_W'(MSHR_TARGETS))) begin
      target_entry_r[open_mshr][armed_r[open_mshr][TARGET_W-1:0]] <= i_access.entry;
      target_lanes_r[open_mshr][armed_r[open_mshr][TARGET_W-1:0]] <= i_access.lanes;
    end
  end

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

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allocate |-> (!mshr_live_r[free_mshr] && (served_r[free_mshr] == armed_r[free_mshr])))
  else $error("cws_lsu_mshr_sva: MSHR %0d allocated with a target unserved", free_mshr);

  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge |-> (mshr_live_r[open_mshr] && !started_r[open_mshr]
      && (armed_r[open_mshr] < COUNT_W'(MSHR_TARGETS))))
  else
    $error("cws_lsu_mshr_sva: merge into MSHR %0d after its fill or past its targets", open_mshr);

  a_serve_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve |-> (started_r[a5_mshr_r] && (next < armed_r[a5_mshr_r])
      && (a5_result_r.entry == target_entry_r[a5_mshr_r][next[TARGET_W-1:0]])
      && (a5_result_r.lanes == target_lanes_r[a5_mshr_r][next[TARGET_W-1:0]])))
  else $error("cws_lsu_mshr_sva: MSHR %0d served a target it does not hold next", a5_mshr_r);

  a_serve_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve |-> (busy_r[a5_result_r.entry]
      && ((a5_result_r.lanes & ~pending_r[a5_result_r.entry]) == '0)))
  else
    $error(
        "cws_lsu_mshr_sva: MSHR %0d served lanes that entry %0d does not wait for",
        a5_mshr_r,
        a5_result_r.entry
    );

  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_ok)
  else $error("cws_lsu_mshr_sva: two MSHRs of one line open to merges");

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (served_r[m] <= armed_r[m]) && (armed_r[m] <= COUNT_W'(MSHR_TARGETS)))
    else $error("cws_lsu_mshr_sva: MSHR %0d served %0d of %0d targets", m, served_r[m], armed_r[m]);

    a_free_after_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (mshr_live_r[m] ##1 !mshr_live_r[m]) |-> (served_r[m] == armed_r[m]))
    else $error("cws_lsu_mshr_sva: MSHR %0d freed before its last target", m);
  end

endmodule

// Fills that may not install never do, and no valid line is older than a
// store to it that passed the lookup
module cws_lsu_fill_sva
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input logic                                                   i_clk,
    input logic                                                   i_rst_n,
    input logic                                                   i_l1_enable,
    input logic                                                   i_invalidate,
    input logic                                                   allocate,
    input logic                                                   store,
    input logic             [ MSHR_W-1:0]                         free_mshr,
    input lsu_line_access_t                                       i_access,
    input logic                                                   fill_active,
    input logic                                                   fill_first,
    input logic             [ MSHR_W-1:0]                         fill_mshr,
    input logic                                                   i_resp_take,
    input mem_resp_t                                              i_resp,
    input logic             [L1_SETS-1:0][L1_WAYS-1:0]            valid_r,
    input logic             [L1_SETS-1:0][L1_WAYS-1:0][TAG_W-1:0] tag_r
);

  logic [  NUM_MSHRS-1:0][LINE_ADDR_W-1:0]            line_r;
  logic [  NUM_MSHRS-1:0]                             stale_r;
  logic [  NUM_MSHRS-1:0]                             bypass_r;
  logic [  NUM_MSHRS-1:0]                             error_r;
  logic [  NUM_MSHRS-1:0]                             old_r;
  logic                                               fill_may_install;
  logic [    L1_SETS-1:0][    L1_WAYS-1:0]            installed;
  logic [    L1_SETS-1:0][    L1_WAYS-1:0]            fresh;
  logic [    L1_SETS-1:0][    L1_WAYS-1:0]            fresh_r;
  logic [    L1_SETS-1:0][    L1_WAYS-1:0]            stored;
  logic [    L1_SETS-1:0][    L1_WAYS-1:0]            valid_past_r;
  logic [    L1_SETS-1:0][    L1_WAYS-1:0][TAG_W-1:0] tag_past_r;
  logic                                               fill_old_r;
  logic                                               may_install_r;
  logic [LINE_ADDR_W-1:0]                             install_line_r;
  logic                                               started_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (allocate && (free_mshr == MSHR_W'(m))) begin
        line_r[m]   <= i_access.line;
        stale_r[m]  <= i_access.op.bypass || i_invalidate;
        bypass_r[m] <= i_access.op.bypass;
        error_r[m]  <= 1'b0;
        old_r[m]    <= 1'b0;
      end else begin
        if ((store && (i_access.line == line_r[m])) || i_invalidate) begin
          stale_r[m] <= 1'b1;
        end
        if (store && (i_access.line == line_r[m])) begin
          old_r[m] <= 1'b1;
        end
        if (i_resp_take && !i_resp.write && i_resp.error && (int'(i_resp.id) == m)) begin
          error_r[m] <= 1'b1;
        end
      end
    end
  end

  assign fill_may_install = fill_active && fill_first && !stale_r[fill_mshr]
      && !bypass_r[fill_mshr] && !error_r[fill_mshr] && i_l1_enable && !i_invalidate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      fresh_r   <= '0;
    end else begin
      started_r <= 1'b1;
      fresh_r   <= fresh & ~stored;
    end
    valid_past_r   <= valid_r;
    tag_past_r     <= tag_r;
    fill_old_r     <= old_r[fill_mshr];
    may_install_r  <= fill_may_install;
    install_line_r <= line_r[fill_mshr];
  end

  always_comb begin
    for (int s = 0; s < L1_SETS; s++) begin
      for (int w = 0; w < L1_WAYS; w++) begin
        installed[s][w] = started_r && valid_r[s][w]
            && (!valid_past_r[s][w] || (tag_r[s][w] != tag_past_r[s][w]));
        fresh[s][w] = installed[s][w] ? !fill_old_r : fresh_r[s][w];
        stored[s][w] = store && valid_r[s][w] && (i_access.line[SET_W-1:0] == SET_W'(s))
            && (tag_r[s][w] == i_access.line[LINE_ADDR_W-1:SET_W]);
      end
    end
  end

  for (genvar s = 0; s < L1_SETS; s++) begin : g_set
    for (genvar w = 0; w < L1_WAYS; w++) begin : g_way
      a_install :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          installed[s][w] |-> (may_install_r && (install_line_r == {tag_r[s][w], SET_W'(s)})))
      else
        $error("cws_lsu_fill_sva: set %0d way %0d installed by a fill that may not install", s, w);

      a_fresh :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[s][w] |-> fresh[s][w])
      else $error("cws_lsu_fill_sva: set %0d way %0d holds a line older than a store to it", s, w);
    end
  end

endmodule

bind cws_lsu_pmt cws_lsu_results_sva u_results_sva (.*);

bind cws_lsu cws_lsu_mshr_sva u_mshr_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .allocate     (u_l1.allocate),
    .merge        (u_l1.merge),
    .free_mshr    (u_l1.free_mshr),
    .open_mshr    (u_l1.open_mshr),
    .i_access     (u_l1.i_access),
    .fill_active  (u_l1.fill_active),
    .fill_first   (u_l1.fill_first),
    .fill_mshr    (u_l1.fill_mshr),
    .a5_valid_r   (u_l1.a5_valid_r),
    .a5_fill_r    (u_l1.a5_fill_r),
    .a5_mshr_r    (u_l1.a5_mshr_r),
    .a5_result_r  (u_l1.a5_result_r),
    .mshr_live_r  (u_l1.mshr_live_r),
    .mshr_stale_r (u_l1.mshr_stale_r),
    .mshr_bypass_r(u_l1.mshr_bypass_r),
    .mshr_closed_r(u_l1.mshr_closed_r),
    .mshr_line_r  (u_l1.mshr_line_r),
    .busy_r       (u_pmt.busy_r),
    .pending_r    (u_pmt.pending_r)
);

bind cws_lsu cws_lsu_fill_sva u_fill_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_l1_enable (u_l1.i_l1_enable),
    .i_invalidate(u_l1.i_invalidate),
    .allocate    (u_l1.allocate),
    .store       (u_l1.store),
    .free_mshr   (u_l1.free_mshr),
    .i_access    (u_l1.i_access),
    .fill_active (u_l1.fill_active),
    .fill_first  (u_l1.fill_first),
    .fill_mshr   (u_l1.fill_mshr),
    .i_resp_take (i_mem_resp_valid && o_mem_resp_ready),
    .i_resp      (i_mem_resp),
    .valid_r     (u_l1.valid_r),
    .tag_r       (u_l1.tag_r)
);

/* verilator lint_on DECLFILENAME */
