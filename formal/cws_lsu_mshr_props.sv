// Load-store unit MSHRs: every target served exactly once and in turn, an
// MSHR freed only after its last target, and one MSHR per line open to merges

module cws_lsu_mshr_props
  import cws_pkg::NUM_LANES;
  import cws_lsu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // A3 outcome
    input logic allocate,
    input logic merge,
    input logic [MSHR_W-1:0] free_mshr,
    input logic [MSHR_W-1:0] open_mshr,
    input lsu_line_access_t i_access,
    input logic fill_active,
    input logic fill_first,
    input logic [MSHR_W-1:0] fill_mshr,
    // Line handed to the table at A5
    input logic a5_valid_r,
    input logic a5_fill_r,
    input logic [MSHR_W-1:0] a5_mshr_r,
    input lsu_line_result_t a5_result_r,
    // MSHR state
    input logic [NUM_MSHRS-1:0] mshr_live_r,
    input logic [NUM_MSHRS-1:0] mshr_stale_r,
    input logic [NUM_MSHRS-1:0] mshr_bypass_r,
    input logic [NUM_MSHRS-1:0] mshr_closed_r,
    input logic [NUM_MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line_r,
    input logic [NUM_MSHRS-1:0][$clog2(MSHR_TARGETS+1)-1:0] mshr_count_r,
    input lsu_target_t [NUM_MSHRS-1:0][MSHR_TARGETS-1:0] mshr_target_r,
    // Fill buffer and the fill slots of A4 and A5
    input logic [FILL_ENTRIES-1:0][MSHR_W-1:0] fill_mshr_r,
    input logic [$clog2(FILL_ENTRIES)-1:0] fill_head_r,
    input logic [$clog2(FILL_ENTRIES)-1:0] fill_tail_r,
    input logic [$clog2(FILL_ENTRIES+1)-1:0] fill_count_r,
    input logic [TARGET_W-1:0] fill_sent_r,
    input logic [PMT_W-1:0] fill_target_entry,
    input logic [NUM_LANES-1:0] fill_target_lanes,
    input logic a4_valid_r,
    input logic a4_fill,
    input logic a4_last,
    input logic [MSHR_W-1:0] a4_mshr,
    input lsu_line_result_t a4_result,
    input logic a5_last_r,
    // Memory request queue and the reads the memory side owes
    input mem_req_t [MEMQ_ENTRIES-1:0] memq_entry_r,
    input logic [$clog2(MEMQ_ENTRIES)-1:0] memq_head_r,
    input logic [$clog2(MEMQ_ENTRIES)-1:0] memq_tail_r,
    input logic [$clog2(MEMQ_ENTRIES+1)-1:0] memq_count_r,
    input logic [NUM_MSHRS-1:0] read_open_r,
    // Table
    input logic [PMT_ENTRIES-1:0] busy_r,
    input logic [PMT_ENTRIES-1:0][NUM_LANES-1:0] pending_r
);

  localparam int COUNT_W = $clog2(MSHR_TARGETS + 1);

  // Targets as A3 recorded them, and the ones served at A5
  logic [NUM_MSHRS-1:0][     COUNT_W-1:0]                armed_r;
  logic [NUM_MSHRS-1:0][     COUNT_W-1:0]                served_r;
  logic [NUM_MSHRS-1:0]                                  started_r;
  logic [NUM_MSHRS-1:0]                                  live_r;
  logic [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][    PMT_W-1:0] target_entry_r;
  logic [NUM_MSHRS-1:0][MSHR_TARGETS-1:0][NUM_LANES-1:0] target_lanes_r;
  logic                                                  serve;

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

  p_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_ok);

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_mshr
    p_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok[m]);

    p_free_after_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_ok[m]);
  end

  // Lanes still pending, checked from reset only
`ifdef CWS_LSU_PROOF_PENDING
  p_serve_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !serve || pending_ok);
`endif

  // Strengthening invariants
  // They place every live MSHR's read in exactly one spot on its way (the
  // request queue, the memory side or the fill buffer) until its fill
  // reaches the lookup, and then count its targets past the lookup, in A4,
  // in A5 and served.
  localparam int FILL_PTR_W = $clog2(FILL_ENTRIES);
  localparam int FILL_COUNT_W = $clog2(FILL_ENTRIES + 1);
  localparam int MEMQ_PTR_W = $clog2(MEMQ_ENTRIES);
  localparam int MEMQ_COUNT_W = $clog2(MEMQ_ENTRIES + 1);

  logic [NUM_MSHRS-1:0]      at_head;
  logic [NUM_MSHRS-1:0]      behind_head;
  logic [NUM_MSHRS-1:0]      in_a4;
  logic [NUM_MSHRS-1:0]      in_a5;
  logic [NUM_MSHRS-1:0][1:0] queued;
  logic [NUM_MSHRS-1:0]      spot_ok;
  logic [NUM_MSHRS-1:0]      pass_ok;
  logic [NUM_MSHRS-1:0]      record_ok;
  logic                      slot_ok;
  logic                      queue_ok;

  always_comb begin
    queue_ok = (fill_count_r <= FILL_COUNT_W'(FILL_ENTRIES))
        && (fill_tail_r == FILL_PTR_W'(int'(fill_head_r) + int'(fill_count_r)))
        && ((fill_count_r != '0) || (fill_sent_r == '0))
        && (memq_count_r <= MEMQ_COUNT_W'(MEMQ_ENTRIES))
        && (memq_tail_r == MEMQ_PTR_W'(int'(memq_head_r) + int'(memq_count_r)));
    for (int m = 0; m < NUM_MSHRS; m++) begin
      at_head[m] = (fill_count_r != '0) && (fill_mshr_r[fill_head_r] == MSHR_W'(m));
      behind_head[m] = (fill_count_r == FILL_COUNT_W'(2))
          && (fill_mshr_r[FILL_PTR_W'(fill_head_r + 1'b1)] == MSHR_W'(m));
      in_a4[m] = a4_valid_r && a4_fill && (a4_mshr == MSHR_W'(m));
      in_a5[m] = a5_valid_r && a5_fill_r && (a5_mshr_r == MSHR_W'(m));
      queued[m] = '0;
      for (int j = 0; j < MEMQ_ENTRIES; j++) begin
        if ((MEMQ_COUNT_W'((j + MEMQ_ENTRIES - int'(memq_head_r)) % MEMQ_ENTRIES) < memq_count_r)
            && !memq_entry_r[j].write && (memq_entry_r[j].id == MEM_ID_W'(m))) begin
          queued[m] = queued[m] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      logic [COUNT_W-1:0] passed;
      passed = served_r[m] + COUNT_W'(in_a4[m]) + COUNT_W'(in_a5[m]);
      if (!mshr_live_r[m]) begin
        spot_ok[m] = !at_head[m] && !behind_head[m] && !in_a4[m] && !in_a5[m]
            && (queued[m] == '0) && !read_open_r[m] && (served_r[m] == armed_r[m]);
      end else if (!started_r[m]) begin
        spot_ok[m] = (passed == '0) && !(at_head[m] && (fill_sent_r != '0))
            && ((2'(queued[m]) + 2'(read_open_r[m]) + 2'(at_head[m]) + 2'(behind_head[m])) == 2'd1);
      end else begin
        spot_ok[m] = (queued[m] == '0) && !read_open_r[m] && !behind_head[m]
            && (!at_head[m] || (fill_sent_r != '0));
      end
      pass_ok[m] = !mshr_live_r[m] || !started_r[m]
          || (passed == (at_head[m] ? COUNT_W'(fill_sent_r) : armed_r[m]));
      record_ok[m] = !mshr_live_r[m] || ((served_r[m] < armed_r[m]) && (mshr_count_r[m] == armed_r[m])
          && (mshr_closed_r[m] == started_r[m]));
      for (int t = 0; t < MSHR_TARGETS; t++) begin
        if (mshr_live_r[m] && (COUNT_W'(t) < armed_r[m])
            && ((mshr_target_r[m][t].entry != target_entry_r[m][t])
                || (mshr_target_r[m][t].lanes != target_lanes_r[m][t]))) begin
          record_ok[m] = 1'b0;
        end
      end
    end
  end

  // The fill slots in A4 and A5 hold the next targets in turn
  always_comb begin
    logic [COUNT_W-1:0] a4_index;
    logic [COUNT_W-1:0] a5_index;
    a4_index = served_r[a4_mshr] + COUNT_W'(in_a5[a4_mshr]);
    a5_index = served_r[a5_mshr_r];
    slot_ok  = 1'b1;
    if (a4_valid_r && a4_fill) begin
      slot_ok = slot_ok && mshr_live_r[a4_mshr]
          && (a4_last == (a4_index + COUNT_W'(1) == armed_r[a4_mshr]));
      for (int t = 0; t < MSHR_TARGETS; t++) begin
        if (a4_index == COUNT_W'(t)) begin
          slot_ok = slot_ok && (a4_result.entry == target_entry_r[a4_mshr][t])
              && (a4_result.lanes == target_lanes_r[a4_mshr][t]);
        end
      end
    end
    if (a5_valid_r && a5_fill_r) begin
      slot_ok = slot_ok && mshr_live_r[a5_mshr_r]
          && (a5_last_r == (a5_index + COUNT_W'(1) == armed_r[a5_mshr_r]));
    end
  end

  p_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);

  p_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_ok);

  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_invariant
    p_spot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spot_ok[m]);

    p_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_ok[m]);

    p_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) record_ok[m]);
  end

  // Target read at A3
  // The fill's target comes from a struct field of an MSHR entry picked by
  // the MSHR and target numbers. We check that read against a second copy
  // of the targets, kept and compared with constant indices only, because
  // the proof tool's reader once got such a computed read wrong.
  for (genvar m = 0; m < NUM_MSHRS; m++) begin : g_read
    for (genvar t = 0; t < MSHR_TARGETS; t++) begin : g_target
      logic [    PMT_W-1:0] entry_r;
      logic [NUM_LANES-1:0] lanes_r;
      logic                 write;
      logic                 read;

      assign write = (allocate && (free_mshr == MSHR_W'(m)) && (t == 0))
          || (merge && (open_mshr == MSHR_W'(m)) && (armed_r[m] == COUNT_W'(t)));
      assign read = fill_active && (fill_mshr == MSHR_W'(m)) && (fill_sent_r == TARGET_W'(t));

      always_ff @(posedge i_clk) begin
        if (write) begin
          entry_r <= i_access.entry;
          lanes_r <= i_access.lanes;
        end
      end

      p_target_read :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !read || ((fill_target_entry == entry_r) && (fill_target_lanes == lanes_r)));

      // Strengthening: this copy agrees with the one above for every armed target
      p_target_copy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !mshr_live_r[m] || (COUNT_W'(t) >= armed_r[m])
          || ((entry_r == target_entry_r[m][t]) && (lanes_r == target_lanes_r[m][t])));
    end
  end

`ifdef CWS_LSU_PROOF_COVER
  // Round trip of the full MSHR file: both MSHRs hold every target at once,
  // and one is allocated again after all of them were served
  logic both_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      both_full_r <= 1'b0;
    end else if ((armed_r[0] == COUNT_W'(MSHR_TARGETS)) && (armed_r[1] == COUNT_W'(MSHR_TARGETS))) begin
      both_full_r <= 1'b1;
    end
  end

  c_both_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (armed_r[0] == COUNT_W'(MSHR_TARGETS)) && (armed_r[1] == COUNT_W'(MSHR_TARGETS)));

  c_reuse_after_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) both_full_r && allocate);
`endif

endmodule
