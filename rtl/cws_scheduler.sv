// Warp scheduler
//
// Eligibility is computed one cycle ahead and registered, so the issue cycle
// only does the pick, the micro-op mux and the collector choice. For the warp
// that issues now, next cycle's eligibility comes from its second buffer
// entry, checked against the head here and against the scoreboard there, so
// one warp can issue on back-to-back cycles. A warp's SFU, LSU and MMA
// micro-ops are counted from issue until their results leave the writeback
// queue, and a head at the outstanding limit is not eligible, so it never
// takes a collector. A control head waits in the buffer while its warp holds
// a collector with an SFU, LSU or MMA micro-op, and a BAR also until its
// warp's LSU results are back, so a control micro-op never waits in a
// collector behind a port or memory. The collector caps are checked at the
// pick against registered counts of the collectors each variable-latency
// unit holds. The pick is greedy-then-oldest or loose round-robin, selected
// per cycle from the policy input.

module cws_scheduler
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_policy,
    input  logic                                            i_launch_valid,
    input  logic        [        WARP_W-1:0]                i_launch_warp,
    input  logic        [     NUM_WARPS-1:0]                i_can_issue,
    input  logic        [     NUM_WARPS-1:0]                i_waiting,
    input  logic        [     NUM_WARPS-1:0]                i_head_valid,
    input  ibuf_entry_t [     NUM_WARPS-1:0]                i_head,
    input  logic        [     NUM_WARPS-1:0]                i_second_valid,
    input  ibuf_entry_t [     NUM_WARPS-1:0]                i_second,
    input  logic        [     NUM_WARPS-1:0]                i_head_blocked,
    input  logic        [     NUM_WARPS-1:0]                i_second_blocked,
    input  logic        [     NUM_WARPS-1:0][NUM_LANES-1:0] i_active_mask,
    input  logic        [NUM_COLLECTORS-1:0]                i_coll_busy,
    input  logic        [NUM_COLLECTORS-1:0][   WARP_W-1:0] i_coll_warp,
    input  logic        [NUM_COLLECTORS-1:0]                i_coll_var,
    input  logic        [NUM_COLLECTORS-1:0]                i_coll_reuse_valid,
    input  logic        [NUM_COLLECTORS-1:0][   WARP_W-1:0] i_coll_reuse_warp,
    input  logic                                            i_sfu_done_valid,
    input  logic        [        WARP_W-1:0]                i_sfu_done_warp,
    input  logic                                            i_lsu_done_valid,
    input  logic        [        WARP_W-1:0]                i_lsu_done_warp,
    input  logic                                            i_mma_done_valid,
    input  logic        [        WARP_W-1:0]                i_mma_done_warp,
    input  logic                                            i_dispatch_valid,
    input  logic        [               2:0]                i_dispatch_unit,
    output logic                                            o_issue_valid,
    output logic        [        COLL_W-1:0]                o_issue_coll,
    output issue_t                                          o_issue,
    output logic                                            o_fault_valid,
    output logic        [        WARP_W-1:0]                o_fault_warp,
    output logic        [          PC_W-1:0]                o_fault_pc,
    output logic        [               3:0]                o_fault_cause,
    output logic                                            o_stall_valid,
    output logic        [               2:0]                o_stall_cause
);

  localparam logic [VAR_OUT_W-1:0] VAR_OUT_MAX = VAR_OUT_W'(VAR_OUT_LIMIT);

  // Collector caps
  // Units are numbered SFU, LSU, MMA in the per-unit vectors below.
  localparam int NUM_VAR_UNITS = 3;
  localparam int HELD_W = $clog2(NUM_COLLECTORS + 1);
  localparam int VAR_SFU = 0;
  localparam int VAR_LSU = 1;
  localparam int VAR_MMA = 2;

  // Registered state
  logic        [     NUM_WARPS-1:0]                     elig_r;
  logic        [     NUM_WARPS-1:0]                     elig_nxt;
  logic        [     NUM_WARPS-1:0]                     last_r;
  logic        [     NUM_WARPS-1:0]                     after_last_r;
  logic        [     NUM_WARPS-1:0]                     after_last_nxt;
  logic        [     NUM_WARPS-1:0][     NUM_WARPS-1:0] older_r;
  logic        [     NUM_WARPS-1:0][     NUM_WARPS-1:0] older_nxt;

  // Pick
  logic        [     NUM_WARPS-1:0]                     candidate;
  logic        [     NUM_WARPS-1:0]                     eldest;
  logic        [     NUM_WARPS-1:0]                     greedy_pick;
  logic        [     NUM_WARPS-1:0]                     rr_upper;
  logic        [     NUM_WARPS-1:0]                     rr_pick;
  logic        [     NUM_WARPS-1:0]                     pick;
  logic        [     NUM_WARPS-1:0]                     issue_onehot;
  logic        [        WARP_W-1:0]                     issue_warp;
  ibuf_entry_t                                          issue_entry;
  logic        [     NUM_LANES-1:0]                     issue_mask;

  // Collector choice
  logic        [NUM_COLLECTORS-1:0]                     coll_free;
  logic                                                 coll_any_free;
  logic        [NUM_COLLECTORS-1:0]                     coll_plain;
  logic        [        COLL_W-1:0]                     coll_fallback;
  logic        [     NUM_WARPS-1:0][NUM_COLLECTORS-1:0] reuse_match;
  logic        [     NUM_WARPS-1:0]                     reuse_any;
  logic        [     NUM_WARPS-1:0][        COLL_W-1:0] reuse_coll;
  logic                                                 picked_reuse_any;
  logic        [        COLL_W-1:0]                     picked_reuse_coll;

  // Outstanding SFU, LSU and MMA micro-ops from issue
  logic        [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] sfu_count_r;
  logic        [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] sfu_count_nxt;
  logic        [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] lsu_count_r;
  logic        [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] lsu_count_nxt;
  logic        [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] mma_count_r;
  logic        [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] mma_count_nxt;
  logic        [     NUM_WARPS-1:0]                     head_sfu;
  logic        [     NUM_WARPS-1:0]                     head_lsu;
  logic        [     NUM_WARPS-1:0]                     head_mma;
  logic        [     NUM_WARPS-1:0]                     second_sfu;
  logic        [     NUM_WARPS-1:0]                     second_lsu;
  logic        [     NUM_WARPS-1:0]                     second_mma;
  logic        [     NUM_WARPS-1:0]                     sfu_full;
  logic        [     NUM_WARPS-1:0]                     sfu_near;
  logic        [     NUM_WARPS-1:0]                     lsu_full;
  logic        [     NUM_WARPS-1:0]                     lsu_near;
  logic        [     NUM_WARPS-1:0]                     mma_full;
  logic        [     NUM_WARPS-1:0]                     mma_near;
  logic        [     NUM_WARPS-1:0]                     head_held;
  logic        [     NUM_WARPS-1:0]                     second_held;

  // Control micro-ops wait at issue
  logic        [     NUM_WARPS-1:0]                     warp_var_held;
  logic        [     NUM_WARPS-1:0]                     head_ctrl;
  logic        [     NUM_WARPS-1:0]                     second_ctrl;
  logic        [     NUM_WARPS-1:0]                     ctrl_wait;
  logic        [     NUM_WARPS-1:0]                     second_ctrl_wait;
  logic        [     NUM_WARPS-1:0]                     head_wait;

  // Collectors held per variable-latency unit
  logic        [ NUM_VAR_UNITS-1:0][        HELD_W-1:0] held_r;
  logic        [ NUM_VAR_UNITS-1:0][        HELD_W-1:0] held_nxt;
  logic        [        HELD_W-1:0]                     var_held_r;
  logic        [        HELD_W-1:0]                     var_held_nxt;
  logic        [ NUM_VAR_UNITS-1:0][        HELD_W-1:0] held_up;
  logic        [ NUM_VAR_UNITS-1:0][        HELD_W-1:0] held_down;
  logic        [        HELD_W-1:0]                     var_held_up;
  logic        [        HELD_W-1:0]                     var_held_down;
  logic        [ NUM_VAR_UNITS-1:0]                     unit_capped_r;
  logic        [ NUM_VAR_UNITS-1:0]                     unit_capped_nxt;
  logic                                                 var_capped_r;
  logic                                                 var_capped_nxt;
  logic                                                 var_issue;
  logic                                                 var_dispatch;
  logic        [ NUM_VAR_UNITS-1:0]                     issue_var;
  logic        [ NUM_VAR_UNITS-1:0]                     dispatch_var;
  logic        [     NUM_WARPS-1:0]                     head_capped;

  // Eligibility inputs
  logic        [     NUM_WARPS-1:0]                     head_ok;
  logic        [     NUM_WARPS-1:0]                     second_ok;
  logic        [     NUM_WARPS-1:0]                     second_free;

  // Faults and stalls
  logic        [     NUM_WARPS-1:0]                     head_fault;
  logic        [     NUM_WARPS-1:0]                     fault_pick;
  logic        [     NUM_WARPS-1:0]                     show_wait;
  logic        [     NUM_WARPS-1:0]                     show_empty;
  logic        [     NUM_WARPS-1:0]                     show_scoreboard;
  logic        [     NUM_WARPS-1:0]                     show_ready;

  // Lowest set bit as a one-hot vector
  // Each bit checks all lower bits itself rather than through a running
  // flag, which gives the synthesis a tree for every bit and not a chain.
  function automatic logic [NUM_WARPS-1:0] first_warp(input logic [NUM_WARPS-1:0] request);
    logic [NUM_WARPS-1:0] grant;
    for (int i = 0; i < NUM_WARPS; i++) begin
      grant[i] = request[i];
      for (int j = 0; j < i; j++) begin
        grant[i] = grant[i] && !request[j];
      end
    end
    return grant;
  endfunction

  // Cap flags of a count
  function automatic logic unit_full(input logic [HELD_W-1:0] count);
    return count >= HELD_W'(UNIT_COLL_CAP);
  endfunction

  function automatic logic var_full(input logic [HELD_W-1:0] count);
    return count >= HELD_W'(VAR_COLL_CAP);
  endfunction

  // Index of the lowest set bit
  function automatic logic [COLL_W-1:0] first_coll(input logic [NUM_COLLECTORS-1:0] request);
    logic [COLL_W-1:0] index;
    index = '0;
    for (int c = NUM_COLLECTORS - 1; c >= 0; c--) begin
      if (request[c]) begin
        index = COLL_W'(c);
      end
    end
    return index;
  endfunction

  // Candidates
  // A head over a collector cap is passed over here rather than in the
  // registered eligibility, so a freed place is used in the same cycle.
  assign candidate     = elig_r & i_can_issue & i_head_valid & ~head_capped;
  assign coll_free     = ~i_coll_busy;
  assign coll_any_free = |coll_free;

  // Greedy-then-oldest
  always_comb begin
    for (int i = 0; i < NUM_WARPS; i++) begin
      eldest[i] = candidate[i];
      for (int j = 0; j < NUM_WARPS; j++) begin
        if (candidate[j] && older_r[j][i]) begin
          eldest[i] = 1'b0;
        end
      end
    end
    greedy_pick = ((candidate & last_r) != '0) ? last_r : eldest;
  end

  // Loose round-robin
  assign rr_upper      = candidate & after_last_r;
  assign rr_pick       = (rr_upper != '0) ? first_warp(rr_upper) : first_warp(candidate);

  // Issue
  assign pick          = (i_policy == POLICY_LRR) ? rr_pick : greedy_pick;
  // Either policy picks a warp whenever there is a candidate, so the issue
  // strobe skips the pick.
  assign issue_onehot  = coll_any_free ? pick : '0;
  assign o_issue_valid = coll_any_free && (candidate != '0);

  always_comb begin
    issue_warp  = '0;
    issue_entry = '0;
    issue_mask  = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (pick[w]) begin
        issue_warp  = issue_warp | WARP_W'(w);
        issue_entry = issue_entry | i_head[w];
        issue_mask  = issue_mask | i_active_mask[w];
      end
    end
  end

  assign o_issue.warp  = issue_warp;
  assign o_issue.mask  = issue_mask;
  assign o_issue.entry = issue_entry;

  // Collector choice
  // The reuse match is worked out for every warp beside the pick, so only a
  // small mux follows the pick.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        reuse_match[w][c] = coll_free[c] && i_coll_reuse_valid[c] &&
            (i_coll_reuse_warp[c] == WARP_W'(w));
      end
      reuse_any[w]  = reuse_match[w] != '0;
      reuse_coll[w] = first_coll(reuse_match[w]);
    end
    coll_plain    = coll_free & ~i_coll_reuse_valid;
    coll_fallback = (coll_plain != '0) ? first_coll(coll_plain) : first_coll(coll_free);

    picked_reuse_any  = 1'b0;
    picked_reuse_coll = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (pick[w]) begin
        picked_reuse_any  = picked_reuse_any | reuse_any[w];
        picked_reuse_coll = picked_reuse_coll | reuse_coll[w];
      end
    end
    o_issue_coll = picked_reuse_any ? picked_reuse_coll : coll_fallback;
  end

  // Outstanding limit
  // Only the registered counts are compared, so a result that leaves the
  // writeback queue now frees its warp one cycle later and the queue's pop
  // stays off the eligibility path. The second entry is checked for the
  // cycle after its head issues, so the head counts already.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      head_sfu[w] = i_head[w].unit == UNIT_SFU;
      head_lsu[w] = i_head[w].unit == UNIT_LSU;
      head_mma[w] = i_head[w].unit == UNIT_MMA;
      second_sfu[w] = i_second[w].unit == UNIT_SFU;
      second_lsu[w] = i_second[w].unit == UNIT_LSU;
      second_mma[w] = i_second[w].unit == UNIT_MMA;
      sfu_full[w] = sfu_count_r[w] == VAR_OUT_MAX;
      sfu_near[w] = sfu_count_r[w] == VAR_OUT_MAX - 1'b1;
      lsu_full[w] = lsu_count_r[w] == VAR_OUT_MAX;
      lsu_near[w] = lsu_count_r[w] == VAR_OUT_MAX - 1'b1;
      mma_full[w] = mma_count_r[w] == VAR_OUT_MAX;
      mma_near[w] = mma_count_r[w] == VAR_OUT_MAX - 1'b1;
      head_held[w] = (head_sfu[w] && sfu_full[w]) || (head_lsu[w] && lsu_full[w]) ||
          (head_mma[w] && mma_full[w]);
      second_held[w] = (second_sfu[w] && (sfu_full[w] || (sfu_near[w] && head_sfu[w]))) ||
          (second_lsu[w] && (lsu_full[w] || (lsu_near[w] && head_lsu[w]))) ||
          (second_mma[w] && (mma_full[w] || (mma_near[w] && head_mma[w])));
    end
  end

  // Control micro-ops wait at issue
  // Dispatch takes a control micro-op only after every older micro-op of its
  // warp, and a BAR (or an EXIT in the barrier build) only once the warp's
  // LSU results are back. Waits behind an SFU, LSU or MMA micro-op or an LSU
  // result have no bound, so the control head sits them out in the buffer
  // and never holds a collector for them. Waits behind ALU and FMA micro-ops
  // are short and still happen in the collector. The collector check reads
  // flops, so a dispatch frees the warp a cycle later, and a second entry
  // behind an SFU, LSU or MMA head that issues now waits too.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      warp_var_held[w] = 1'b0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (i_coll_busy[c] && i_coll_var[c] && (i_coll_warp[c] == WARP_W'(w))) begin
          warp_var_held[w] = 1'b1;
        end
      end
      head_ctrl[w] = i_head[w].unit == UNIT_CTRL;
      second_ctrl[w] = i_second[w].unit == UNIT_CTRL;
      ctrl_wait[w] = head_ctrl[w] &&
          (warp_var_held[w] ||
           (ctrl_waits_for_lsu(DIVERGENCE, i_head[w].opcode) && (lsu_count_r[w] != '0)));
      head_wait[w] = head_held[w] || ctrl_wait[w];
      second_ctrl_wait[w] = second_ctrl[w] &&
          (warp_var_held[w] || head_sfu[w] || head_lsu[w] || head_mma[w] ||
           (ctrl_waits_for_lsu(DIVERGENCE, i_second[w].opcode) && (lsu_count_r[w] != '0)));
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      sfu_count_nxt[w] = sfu_count_r[w];
      if (issue_onehot[w] && head_sfu[w]) begin
        sfu_count_nxt[w] = sfu_count_nxt[w] + 1'b1;
      end
      if (i_sfu_done_valid && (i_sfu_done_warp == WARP_W'(w))) begin
        sfu_count_nxt[w] = sfu_count_nxt[w] - 1'b1;
      end

      lsu_count_nxt[w] = lsu_count_r[w];
      if (issue_onehot[w] && head_lsu[w]) begin
        lsu_count_nxt[w] = lsu_count_nxt[w] + 1'b1;
      end
      if (i_lsu_done_valid && (i_lsu_done_warp == WARP_W'(w))) begin
        lsu_count_nxt[w] = lsu_count_nxt[w] - 1'b1;
      end

      mma_count_nxt[w] = mma_count_r[w];
      if (issue_onehot[w] && head_mma[w]) begin
        mma_count_nxt[w] = mma_count_nxt[w] + 1'b1;
      end
      if (i_mma_done_valid && (i_mma_done_warp == WARP_W'(w))) begin
        mma_count_nxt[w] = mma_count_nxt[w] - 1'b1;
      end
    end
  end

  // Collector caps
  // A collector counts for its unit from the cycle after its issue up to
  // its dispatch pick, which frees it for the next cycle. The cap flags are
  // worked out from the next counts and registered, so the pick only reads
  // flops and the head's unit.
  always_comb begin
    issue_var[VAR_SFU]    = (issue_onehot & head_sfu) != '0;
    issue_var[VAR_LSU]    = (issue_onehot & head_lsu) != '0;
    issue_var[VAR_MMA]    = (issue_onehot & head_mma) != '0;
    dispatch_var[VAR_SFU] = i_dispatch_valid && (i_dispatch_unit == UNIT_SFU);
    dispatch_var[VAR_LSU] = i_dispatch_valid && (i_dispatch_unit == UNIT_LSU);
    dispatch_var[VAR_MMA] = i_dispatch_valid && (i_dispatch_unit == UNIT_MMA);
    var_issue    = issue_var != '0;
    var_dispatch = dispatch_var != '0;

    // The counts one up and one down and their flags are ready before the
    // issue and the dispatch pick, which only select.
    for (int u = 0; u < NUM_VAR_UNITS; u++) begin
      held_up[u]   = held_r[u] + 1'b1;
      held_down[u] = held_r[u] - 1'b1;
      if (issue_var[u] && !dispatch_var[u]) begin
        held_nxt[u]        = held_up[u];
        unit_capped_nxt[u] = unit_full(held_up[u]);
      end else if (!issue_var[u] && dispatch_var[u]) begin
        held_nxt[u]        = held_down[u];
        unit_capped_nxt[u] = unit_full(held_down[u]);
      end else begin
        held_nxt[u]        = held_r[u];
        unit_capped_nxt[u] = unit_full(held_r[u]);
      end
    end

    var_held_up   = var_held_r + 1'b1;
    var_held_down = var_held_r - 1'b1;
    if (var_issue && !var_dispatch) begin
      var_held_nxt   = var_held_up;
      var_capped_nxt = var_full(var_held_up);
    end else if (!var_issue && var_dispatch) begin
      var_held_nxt   = var_held_down;
      var_capped_nxt = var_full(var_held_down);
    end else begin
      var_held_nxt   = var_held_r;
      var_capped_nxt = var_full(var_held_r);
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      head_capped[w] = var_capped_r && (head_sfu[w] || head_lsu[w] || head_mma[w]) ||
          (head_sfu[w] && unit_capped_r[VAR_SFU]) || (head_lsu[w] && unit_capped_r[VAR_LSU]) ||
          (head_mma[w] && unit_capped_r[VAR_MMA]);
    end
  end

  // Eligibility for the next cycle
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      head_ok[w] = i_head_valid[w] && !i_head_blocked[w] && !head_wait[w] &&
          (i_head[w].fault == FAULT_NONE);

      // Second entry against the head it follows
      // Neither a source nor the destination of the second may touch the
      // head's destination, and the second may not write a register the
      // head still has to read. The scoreboard cannot see these because the
      // head's entries are only allocated when it issues.
      second_free[w] = !(i_second[w].dst.read && i_head[w].dst.read &&
                         (i_second[w].dst.reg_num == i_head[w].dst.reg_num));
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (i_second[w].src[k].read && i_head[w].dst.read &&
            (i_second[w].src[k].reg_num == i_head[w].dst.reg_num)) begin
          second_free[w] = 1'b0;
        end
        if (i_second[w].dst.read && i_head[w].src[k].read &&
            (i_second[w].dst.reg_num == i_head[w].src[k].reg_num)) begin
          second_free[w] = 1'b0;
        end
      end

      second_ok[w] = i_second_valid[w] && !i_second_blocked[w] && !second_held[w] &&
          !second_ctrl_wait[w] &&
          (i_second[w].fault == FAULT_NONE) && second_free[w];
      elig_nxt[w] = i_can_issue[w] && (issue_onehot[w] ? second_ok[w] : head_ok[w]);
    end
  end

  // Last issuer and launch age
  // A launched warp becomes the youngest. Before any launch the warp number
  // gives the order.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      after_last_nxt[w] = 1'b0;
      for (int i = 0; i < w; i++) begin
        after_last_nxt[w] = after_last_nxt[w] || issue_onehot[i];
      end
    end

    older_nxt = older_r;
    if (i_launch_valid) begin
      for (int j = 0; j < NUM_WARPS; j++) begin
        if (WARP_W'(j) != i_launch_warp) begin
          older_nxt[i_launch_warp][j] = 1'b0;
          older_nxt[j][i_launch_warp] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elig_r        <= '0;
      last_r        <= '0;
      after_last_r  <= '1;
      sfu_count_r   <= '0;
      lsu_count_r   <= '0;
      mma_count_r   <= '0;
      held_r        <= '0;
      var_held_r    <= '0;
      unit_capped_r <= '0;
      var_capped_r  <= 1'b0;
      for (int i = 0; i < NUM_WARPS; i++) begin
        for (int j = 0; j < NUM_WARPS; j++) begin
          older_r[i][j] <= i < j;
        end
      end
    end else begin
      elig_r        <= elig_nxt;
      older_r       <= older_nxt;
      sfu_count_r   <= sfu_count_nxt;
      lsu_count_r   <= lsu_count_nxt;
      mma_count_r   <= mma_count_nxt;
      held_r        <= held_nxt;
      var_held_r    <= var_held_nxt;
      unit_capped_r <= unit_capped_nxt;
      var_capped_r  <= var_capped_nxt;
      if (o_issue_valid) begin
        last_r       <= issue_onehot;
        after_last_r <= after_last_nxt;
      end
    end
  end

  // Issue faults
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      head_fault[w] = i_head_valid[w] && (i_head[w].fault != FAULT_NONE) && i_can_issue[w];
    end
    fault_pick    = first_warp(head_fault);
    o_fault_valid = head_fault != '0;
    o_fault_warp  = '0;
    o_fault_pc    = '0;
    o_fault_cause = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (fault_pick[w]) begin
        o_fault_warp  = o_fault_warp | WARP_W'(w);
        o_fault_pc    = o_fault_pc | i_head[w].pc;
        o_fault_cause = o_fault_cause | i_head[w].fault;
      end
    end
  end

  // Stall cause
  // Each warp shows one cause and the cycle is charged to the highest one.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      show_wait[w] = !i_can_issue[w] && i_waiting[w];
      show_empty[w] = i_can_issue[w] && !i_head_valid[w];
      show_scoreboard[w] = i_can_issue[w] && i_head_valid[w] &&
          (i_head_blocked[w] || head_wait[w] || (i_head[w].fault != FAULT_NONE));
      show_ready[w] = i_can_issue[w] && i_head_valid[w] && !i_head_blocked[w] && !head_wait[w] &&
          (i_head[w].fault == FAULT_NONE);
    end

    if (((show_ready & ~head_capped) != '0) && coll_any_free) begin
      o_stall_cause = STALL_PIPELINE;
    end else if (show_ready != '0) begin
      o_stall_cause = STALL_COLLECTOR;
    end else if (show_scoreboard != '0) begin
      o_stall_cause = STALL_SCOREBOARD;
    end else if (show_empty != '0) begin
      o_stall_cause = STALL_EMPTY;
    end else if (show_wait != '0) begin
      o_stall_cause = STALL_WAIT;
    end else begin
      o_stall_cause = STALL_IDLE;
    end
  end

  assign o_stall_valid = !o_issue_valid;

  // Assertions
`ifndef SYNTHESIS
  // Loose round-robin bound
  // Count the picks that pass over a warp which stays a candidate. Every
  // such pick lands strictly closer to it in warp order, so fewer than
  // NUM_WARPS can pass before it issues.
  localparam int PASS_W = $clog2(NUM_WARPS + 1);
  logic [NUM_WARPS-1:0][PASS_W-1:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (!candidate[w] || issue_onehot[w] || (i_policy != POLICY_LRR)) begin
          passed_r[w] <= '0;
        end else if (o_issue_valid && (passed_r[w] != PASS_W'(NUM_WARPS))) begin
          passed_r[w] <= passed_r[w] + 1'b1;
        end
      end
    end
  end

  a_issue_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> $onehot(issue_onehot))
  else $error("cws_scheduler: issue vector not one-hot");

  a_issue_valid_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid == (issue_onehot != '0))
  else $error("cws_scheduler: issue strobe disagrees with the pick");

  a_issue_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid |-> elig_r[issue_warp] && i_can_issue[issue_warp])
  else $error("cws_scheduler: warp %0d issued without eligibility", issue_warp);

  a_issue_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid |-> i_head_valid[issue_warp] && (i_head[issue_warp].fault == FAULT_NONE))
  else $error("cws_scheduler: warp %0d issued an invalid or faulting head", issue_warp);

  a_collector_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid |-> !i_coll_busy[o_issue_coll])
  else $error("cws_scheduler: issue into busy collector %0d", o_issue_coll);

  a_reuse_affinity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && (reuse_match[issue_warp] != '0) |-> reuse_match[issue_warp][o_issue_coll])
  else $error("cws_scheduler: warp %0d missed its reuse collector", issue_warp);

  a_greedy_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && (i_policy == POLICY_GTO) && ((candidate & last_r) != '0)
      |-> (issue_onehot == last_r))
  else $error("cws_scheduler: greedy warp passed over");

  a_stall_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall_valid != o_issue_valid)
  else $error("cws_scheduler: stall and issue in one cycle");

  // Collector cap counts
  // Each count stays within its cap, the flags follow the counts, and a
  // dispatch of a unit finds a collector of that unit counted.
  for (genvar u = 0; u < NUM_VAR_UNITS; u++) begin : g_unit_assert
    a_held_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[u] <= HELD_W'(UNIT_COLL_CAP))
    else $error("cws_scheduler: unit %0d holds %0d collectors, over its cap", u, held_r[u]);

    a_held_dispatch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch_var[u] |-> held_r[u] != '0)
    else $error("cws_scheduler: unit %0d dispatched with no collector counted", u);

    a_unit_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unit_capped_r[u] == (held_r[u] >= HELD_W'(UNIT_COLL_CAP)))
    else $error("cws_scheduler: cap flag of unit %0d does not follow its count", u);
  end

  a_var_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (var_held_r <= HELD_W'(VAR_COLL_CAP))
    && ((HELD_W + 2)'(var_held_r) == (HELD_W + 2)'(held_r[VAR_SFU]) + (HELD_W + 2)'(held_r[VAR_LSU])
        + (HELD_W + 2)'(held_r[VAR_MMA])))
  else $error("cws_scheduler: %0d collectors hold variable-latency micro-ops", var_held_r);

  a_var_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    var_capped_r == (var_held_r >= HELD_W'(VAR_COLL_CAP)))
  else $error("cws_scheduler: variable-latency cap flag does not follow its count");

  a_fault_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fault_valid |-> i_head_valid[o_fault_warp] && (o_fault_cause != FAULT_NONE))
  else $error("cws_scheduler: fault report without a faulting head");

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_assert
    a_sfu_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_onehot[w] && head_sfu[w] |-> !sfu_full[w])
    else $error("cws_scheduler: warp %0d issued an SFU micro-op at the outstanding limit", w);

    a_lsu_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_onehot[w] && head_lsu[w] |-> !lsu_full[w])
    else $error("cws_scheduler: warp %0d issued an LSU micro-op at the outstanding limit", w);

    a_sfu_done_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sfu_done_valid && (i_sfu_done_warp == WARP_W'(w)) |-> sfu_count_r[w] != '0)
    else $error("cws_scheduler: SFU result of warp %0d with none outstanding", w);

    a_lsu_done_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lsu_done_valid && (i_lsu_done_warp == WARP_W'(w)) |-> lsu_count_r[w] != '0)
    else $error("cws_scheduler: LSU result of warp %0d with none outstanding", w);

    a_mma_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_onehot[w] && head_mma[w] |-> !mma_full[w])
    else $error("cws_scheduler: warp %0d issued an MMA micro-op at the outstanding limit", w);

    a_mma_done_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mma_done_valid && (i_mma_done_warp == WARP_W'(w)) |-> mma_count_r[w] != '0)
    else $error("cws_scheduler: MMA result of warp %0d with none outstanding", w);

    a_launch_counts_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid && (i_launch_warp == WARP_W'(w)) |->
        (sfu_count_r[w] == '0) && (lsu_count_r[w] == '0) && (mma_count_r[w] == '0))
    else $error("cws_scheduler: warp %0d launched with variable-latency micro-ops outstanding", w);

    a_ctrl_issue_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_onehot[w] && head_ctrl[w] |-> !warp_var_held[w]
      && (!ctrl_waits_for_lsu(
        DIVERGENCE, i_head[w].opcode
    ) || (lsu_count_r[w] == '0)))
    else $error("cws_scheduler: warp %0d issued a control micro-op that waits for its warp", w);

    a_capped_not_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_onehot[w] |-> !head_capped[w])
    else $error("cws_scheduler: warp %0d issued over a collector cap", w);

    a_round_robin_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[w] < PASS_W'(NUM_WARPS))
    else $error("cws_scheduler: warp %0d passed over %0d times under round-robin", w, passed_r[w]);

    for (genvar v = w + 1; v < NUM_WARPS; v++) begin : g_pair_assert
      a_age_antisymmetric :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) older_r[w][v] != older_r[v][w])
      else $error("cws_scheduler: age order of warps %0d and %0d broken", w, v);
    end
  end
`endif

endmodule
