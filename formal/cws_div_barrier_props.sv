// Divergence unit proofs, barrier build: thread accounting and rotation

module cws_div_barrier_props
  import cws_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_launch_valid,
    input logic      [   WARP_W-1:0] i_launch_warp,
    input logic      [NUM_LANES-1:0] i_launch_mask,
    input logic                      i_issue_valid,
    input logic      [   WARP_W-1:0] i_issue_warp,
    input logic                      i_ctrl_valid,
    input ctrl_req_t                 i_ctrl
);

  logic                                      ctrl_ready;
  logic                                      resp_valid;
  ctrl_resp_t                                resp;
  logic       [NUM_WARPS-1:0][NUM_LANES-1:0] active_mask;

  cws_div_barrier u_div_barrier (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_launch_valid(i_launch_valid),
      .i_launch_warp (i_launch_warp),
      .i_launch_mask (i_launch_mask),
      .i_issue_valid (i_issue_valid),
      .i_issue_warp  (i_issue_warp),
      .i_ctrl_valid  (i_ctrl_valid),
      .o_ctrl_ready  (ctrl_ready),
      .i_ctrl        (i_ctrl),
      .o_resp_valid  (resp_valid),
      .o_resp        (resp),
      .o_active_mask (active_mask)
  );

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
  end

endmodule

// Contract of the unit's inputs
// We keep it beside the unit, bound in, so that the invariants below can
// name the pipeline's stages.
module cws_div_barrier_contract
  import cws_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_launch_valid,
    input logic       [   WARP_W-1:0]                i_launch_warp,
    input logic                                      i_issue_valid,
    input logic       [   WARP_W-1:0]                i_issue_warp,
    input logic                                      i_ctrl_valid,
    input logic                                      o_ctrl_ready,
    input ctrl_req_t                                 i_ctrl,
    input logic                                      o_resp_valid,
    input ctrl_resp_t                                o_resp,
    input logic       [NUM_WARPS-1:0][NUM_LANES-1:0] o_active_mask,
    input logic       [          3:0]                stage_valid,
    input logic       [          3:0][   WARP_W-1:0] stage_warp,
    input logic                                      hold_valid,
    input logic       [   WARP_W-1:0]                hold_warp
);

  // Request handshake
  // A request stays on the port, unchanged, until it is taken.
  logic      pending_r;
  ctrl_req_t pending_ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= i_ctrl_valid && !o_ctrl_ready;
    end
    pending_ctrl_r <= i_ctrl;
  end

  always_comb begin
    if (pending_r) begin
      assume (i_ctrl_valid && (i_ctrl == pending_ctrl_r));
    end
  end

  // Requests in flight
  // A warp's request is in flight from the cycle after it is taken until
  // its answer, and the answer cycle may already take its next one.
  logic [NUM_WARPS-1:0] busy_r;
  logic [NUM_WARPS-1:0] in_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (i_ctrl_valid && o_ctrl_ready && (i_ctrl.warp == WARP_W'(w))) begin
          busy_r[w] <= 1'b1;
        end else if (o_resp_valid && (o_resp.warp == WARP_W'(w))) begin
          busy_r[w] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      in_flight[w] = busy_r[w] && !(o_resp_valid && (o_resp.warp == WARP_W'(w)));
    end
  end

  // Never a second request of a warp in flight
  always_comb begin
    if (i_ctrl_valid) begin
      assume (!in_flight[i_ctrl.warp]);
    end
  end

  // A request carries its warp's active mask
  always_comb begin
    if (i_ctrl_valid) begin
      assume (i_ctrl.mask == o_active_mask[i_ctrl.warp]);
    end
  end

  // Launch rules
  // The warp table launches only an idle warp, so never the warp of a
  // request that is waiting or in flight.
  always_comb begin
    if (i_launch_valid) begin
      assume (!(i_ctrl_valid && (i_ctrl.warp == i_launch_warp)));
      assume (!in_flight[i_launch_warp]);
    end
  end

  // Issue rules
  // A warp's control micro-op is its youngest, so nothing of the warp issues
  // while its request is in flight.
  always_comb begin
    if (i_issue_valid) begin
      assume (!in_flight[i_issue_warp]);
    end
  end

  // Strengthening: every stage and the hold register carry a request in
  // flight, each of a different warp
  for (genvar k = 0; k < 4; k++) begin : g_stage
    p_stage_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !stage_valid[k] || in_flight[stage_warp[k]]);

    for (genvar j = k + 1; j < 4; j++) begin : g_other
      p_stages_apart :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(stage_valid[k] && stage_valid[j]) || (stage_warp[k] != stage_warp[j]));
    end

    p_stage_not_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(stage_valid[k] && hold_valid) || (stage_warp[k] != hold_warp));
  end

  p_hold_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold_valid || in_flight[hold_warp]);

  // Accept interval and answer latency
  // A request's age counts the cycles since its accept, so the answer comes
  // at age 6 at the latest, and ready is never low for more than 4 cycles
  // in a row out of reset. The accounting task proves both, because its
  // engine finds the pipeline's invariants itself.
`ifdef CWS_PROOF_ACCOUNTING
  localparam int MAX_LATENCY = 6;
  localparam int MAX_READY_LOW = 4;

  logic [NUM_WARPS-1:0][3:0] age_r;
  logic [          3:0]      ready_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r       <= '0;
      ready_low_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (i_ctrl_valid && o_ctrl_ready && (i_ctrl.warp == WARP_W'(w))) begin
          age_r[w] <= 4'd1;
        end else if (busy_r[w] && (age_r[w] != 4'hf)) begin
          age_r[w] <= age_r[w] + 4'd1;
        end
      end
      ready_low_r <= o_ctrl_ready ? 4'd0 : ready_low_r + ((ready_low_r != 4'hf) ? 4'd1 : 4'd0);
    end
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_latency
    p_answer_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !busy_r[w] || (age_r[w] <= 4'(MAX_LATENCY)));
  end

  p_ready_low_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_low_r <= 4'(MAX_READY_LOW));
`endif

endmodule

// Thread accounting
// While a request is in the pipeline, the warp's threads other than the
// group sit in the stage's copy, so the same partition must hold there.
module cws_div_barrier_threads
  import cws_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] live_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] active_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] ready_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] parked_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] cta_r,
    input logic [          3:0]                stage_valid,
    input logic [          3:0][NUM_LANES-1:0] stage_live,
    input logic [          3:0][NUM_LANES-1:0] stage_ready,
    input logic [          3:0][NUM_LANES-1:0] stage_parked,
    input logic [          3:0][NUM_LANES-1:0] stage_cta,
    input logic [          1:0]                stage_arrive,
    input logic [NUM_LANES-1:0]                group_pool,
    input logic                                group_commit,
    input logic [NUM_LANES-1:0]                elect_group
);

  // Threads accounted
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    p_threads_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (active_r[w] | ready_r[w] | parked_r[w] | cta_r[w]) == live_r[w]);

    p_threads_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((active_r[w] & (ready_r[w] | parked_r[w] | cta_r[w])) | (ready_r[w] & (parked_r[w] | cta_r[w]))
        | (parked_r[w] & cta_r[w])) == '0);
  end

  // Strengthening: the copy in every stage
  for (genvar k = 0; k < 4; k++) begin : g_stage
    p_work_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !stage_valid[k] || ((stage_ready[k] | stage_parked[k] | stage_cta[k]) == stage_live[k]));

    p_work_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !stage_valid[k] || (((stage_ready[k] & (stage_parked[k] | stage_cta[k]))
        | (stage_parked[k] & stage_cta[k])) == '0));
  end

  // An arrival is decided only with no ready thread
  for (genvar k = 0; k < 2; k++) begin : g_arrive
    p_arrival_from_cta :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(stage_valid[k + 2] && stage_arrive[k]) || (stage_ready[k + 2] == '0));
  end

  p_group_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || ((elect_group & ~group_pool) == '0));

endmodule

// Rotation
// We count issue pulses and decide the yield from each request ourselves,
// kept per warp because several warps' requests are in flight. The election
// is checked against the rule on the row that the group stage holds:
// candidates are the pool, only those away from the yield pc after a yield
// when there are any, and the elected thread is the first candidate after
// the previously elected one. A shadow of the pc writes then shows that
// the row holds the pcs written when each thread left its group.
module cws_div_barrier_rotation
  import cws_pkg::*;
#(
    parameter int SLOT_W = 7,
    parameter int LANE_W = 2
) (
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                                               i_launch_valid,
    input logic      [   WARP_W-1:0]                          i_launch_warp,
    input logic                                               i_issue_valid,
    input logic      [   WARP_W-1:0]                          i_issue_warp,
    input logic                                               accept,
    input ctrl_req_t                                          i_ctrl,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0]           live_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0]           active_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0]           ready_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0]           parked_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0]           cta_r,
    input logic      [NUM_WARPS-1:0][   LANE_W-1:0]           elected_r,
    input logic      [NUM_WARPS-1:0][   SLOT_W-1:0]           slots_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0][PC_W-1:0] pc_r,
    input logic      [          3:0]                          stage_valid,
    input logic      [          3:0][   WARP_W-1:0]           stage_warp,
    input logic      [          3:0]                          stage_regroup,
    input logic      [          3:0]                          stage_yield,
    input logic      [          3:0][     PC_W-1:0]           stage_other_pc,
    input logic      [          3:0][   LANE_W-1:0]           stage_last,
    input logic      [          3:0][NUM_LANES-1:0]           stage_waiting,
    input logic      [NUM_LANES-1:0]                          entry_merge,
    input logic      [          2:0][NUM_LANES-1:0][PC_W-1:0] stage_row,
    input logic      [NUM_LANES-1:0]                          select_moved,
    input logic      [NUM_LANES-1:0]                          group_pool,
    input logic                                               group_commit,
    input logic      [NUM_LANES-1:0]                          elect_group,
    input logic      [   LANE_W-1:0]                          elect_elected,
    input logic      [     PC_W-1:0]                          elect_pc,
    input logic                                               pc_write,
    input logic      [NUM_LANES-1:0][     PC_W-1:0]           pc_write_row
);

  localparam logic [SLOT_W-1:0] SLOT_LIMIT = SLOT_W'(64);
  localparam int PASS_W = LANE_W + 1;

  // Lanes from one thread to another in election order. The thread itself
  // is NUM_LANES away, because it comes last.
  function automatic logic [LANE_W:0] distance(input logic [LANE_W-1:0] from,
                                               input logic [LANE_W-1:0] to);
    logic [LANE_W-1:0] step;
    step = to - from;
    return (step == '0) ? (LANE_W + 1)'(NUM_LANES) : {1'b0, step};
  endfunction

  logic [WARP_W-1:0] group_warp;

  assign group_warp = stage_warp[3];

  // Issue slots since the group was elected
  logic [NUM_WARPS-1:0][SLOT_W-1:0] issues_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issues_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (i_launch_valid && (i_launch_warp == WARP_W'(w))) begin
          issues_r[w] <= '0;
        end else if (group_commit && (group_warp == WARP_W'(w))) begin
          issues_r[w] <= '0;
        end else if (i_issue_valid && (i_issue_warp == WARP_W'(w))
            && (issues_r[w] != SLOT_LIMIT)) begin
          issues_r[w] <= issues_r[w] + SLOT_W'(1);
        end
      end
    end
  end

  // Yield decision from the request
  logic [NUM_LANES-1:0] req_active;
  logic [NUM_LANES-1:0] req_taken;
  logic                 req_continues;
  logic                 req_yield;
  logic [     PC_W-1:0] req_yield_pc;

  assign req_active = active_r[i_ctrl.warp];
  assign req_taken  = i_ctrl.taken & req_active;

  always_comb begin
    req_continues = 1'b0;
    if (live_r[i_ctrl.warp] != '0) begin
      if (i_ctrl.opcode == CTRL_BRA) begin
        req_continues = (req_taken == req_active) || (req_taken == '0);
      end else if (i_ctrl.opcode == CTRL_BSSY) begin
        req_continues = 1'b1;
      end
    end
    req_yield = req_continues && (issues_r[i_ctrl.warp] >= SLOT_LIMIT);
    if ((i_ctrl.opcode == CTRL_BRA) && (req_taken == req_active)) begin
      req_yield_pc = i_ctrl.target;
    end else begin
      req_yield_pc = i_ctrl.pc + PC_W'(1);
    end
  end

  logic                           accepted_r;
  logic [   WARP_W-1:0]           accepted_warp_r;
  logic [NUM_WARPS-1:0]           yield_r;
  logic [NUM_WARPS-1:0][PC_W-1:0] yield_pc_r;
  logic [NUM_WARPS-1:0]           open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= 1'b0;
      accepted_warp_r <= '0;
      yield_r <= '0;
      yield_pc_r <= '0;
      open_r <= '0;
    end else begin
      accepted_r <= accept;
      accepted_warp_r <= i_ctrl.warp;
      if (accept) begin
        yield_r[i_ctrl.warp]    <= req_yield;
        yield_pc_r[i_ctrl.warp] <= req_yield_pc;
        open_r[i_ctrl.warp]     <= req_continues && !req_yield;
      end
      if (group_commit) begin
        open_r[group_warp] <= 1'b0;
      end
    end
  end

  // Election by the rule, on the row of the group stage
  logic [   LANE_W-1:0] last;
  logic [NUM_LANES-1:0] moved;
  logic [NUM_LANES-1:0] candidates;
  logic [NUM_LANES-1:0] same_pc;
  logic                 passed_over;

  assign last = elected_r[group_warp];

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      moved[l]   = group_pool[l] && (stage_row[2][l] != yield_pc_r[group_warp]);
      same_pc[l] = group_pool[l] && (stage_row[2][l] == stage_row[2][elect_elected]);
    end
    candidates  = (yield_r[group_warp] && (moved != '0)) ? moved : group_pool;
    passed_over = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (candidates[l] && (distance(last, LANE_W'(l)) < distance(last, elect_elected))) begin
        passed_over = 1'b1;
      end
    end
  end

  // Passes of each thread while it stays a candidate
  logic [NUM_WARPS-1:0][NUM_LANES-1:0]             track_r;
  logic [NUM_WARPS-1:0][NUM_LANES-1:0][PASS_W-1:0] passes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r  <= '0;
      passes_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        for (int t = 0; t < NUM_LANES; t++) begin
          if (i_launch_valid && (i_launch_warp == WARP_W'(w))) begin
            track_r[w][t] <= 1'b0;
          end else if (group_commit && (group_warp == WARP_W'(w))) begin
            if (candidates[t] && !elect_group[t] && (last != LANE_W'(t))) begin
              track_r[w][t]  <= 1'b1;
              passes_r[w][t] <= (track_r[w][t] ? passes_r[w][t] : '0) + PASS_W'(1);
            end else begin
              track_r[w][t] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Shadow of the thread pcs, from the writes since each launch
  logic [NUM_WARPS-1:0][NUM_LANES-1:0][PC_W-1:0] shadow_pc_r;
  logic [NUM_WARPS-1:0][NUM_LANES-1:0]           shadow_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_known_r <= '0;
    end else begin
      if (pc_write) begin
        shadow_known_r[stage_warp[0]] <= shadow_known_r[stage_warp[0]] | entry_merge;
      end
      if (i_launch_valid) begin
        shadow_known_r[i_launch_warp] <= '0;
      end
    end
    if (pc_write) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (entry_merge[l]) begin
          shadow_pc_r[stage_warp[0]][l] <= pc_write_row[l];
        end
      end
    end
  end

  // Rows of stages 2 to 4 against the shadow, on the lanes it knows
  logic [2:0][NUM_LANES-1:0] row_known;
  logic [2:0][NUM_LANES-1:0] row_agrees;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        row_known[k][l] = shadow_known_r[stage_warp[k+1]][l] &&
            (stage_row[k][l] == shadow_pc_r[stage_warp[k+1]][l]);
        row_agrees[k][l] = !shadow_known_r[stage_warp[k+1]][l] ||
            (stage_row[k][l] == shadow_pc_r[stage_warp[k+1]][l]);
      end
    end
  end

  // Strengthening: a tracked thread's passes and its distance to the last
  // elected thread
  logic [NUM_WARPS-1:0][NUM_LANES-1:0] track_bound;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int t = 0; t < NUM_LANES; t++) begin
        track_bound[w][t] = !track_r[w][t] || ((passes_r[w][t] != '0)
            && (int'(passes_r[w][t]) + int'(distance(elected_r[w], LANE_W'(t))) <= NUM_LANES - 1));
      end
    end
  end

  // Each task proves one group of steps; simulation checks them all
`ifdef CWS_PROOF_ROTATION
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    p_slot_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r[w] == issues_r[w]);
  end
`endif

`ifdef CWS_PROOF_YIELD
  p_yield_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(accepted_r && yield_r[accepted_warp_r]) || (stage_valid[0] && (stage_warp[0] == accepted_warp_r)
      && stage_yield[0] && stage_regroup[0]));

  p_yield_only_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(accepted_r && !yield_r[accepted_warp_r] && stage_valid[0]) || !stage_yield[0]);

  p_continue_no_election :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(group_commit && open_r[group_warp]));

  // Strengthening: a request that goes on passes the stages without an
  // election and without a yield
  for (genvar k = 0; k < 4; k++) begin : g_open
    p_continue_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(stage_valid[k] && open_r[stage_warp[k]]) || (!stage_regroup[k] && !stage_yield[k]));
  end
`endif

`ifdef CWS_PROOF_ELECTION
  // Strengthening: every stage keeps the request's yield and the last
  // elected thread, and the marks of the select stage are those of its row
  for (genvar k = 0; k < 4; k++) begin : g_stage
    p_regroup_yield :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !stage_valid[k] || ((stage_yield[k] == yield_r[stage_warp[k]])
        && (!stage_yield[k] || (stage_other_pc[k] == yield_pc_r[stage_warp[k]]))));

    p_regroup_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !stage_valid[k] || (stage_last[k] == elected_r[stage_warp[k]]));
  end

  logic [NUM_LANES-1:0] select_row_moved;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      select_row_moved[l] = (stage_row[0][l] != stage_other_pc[1]);
    end
  end

  p_select_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stage_valid[1] || (select_moved == select_row_moved));

  p_yield_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(group_commit && yield_r[group_warp] && (moved != '0)) || (elect_pc != yield_pc_r[group_warp]));

  p_elect_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || candidates[elect_elected]);

  p_elect_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(group_commit && passed_over));

  p_elect_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || ((elect_group == same_pc) && (elect_pc == stage_row[2][elect_elected])));

  // A candidate other than the previously elected thread is passed over at
  // most NUM_LANES - 2 times, so it runs within NUM_LANES - 1 elections.
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_wait
    for (genvar t = 0; t < NUM_LANES; t++) begin : g_lane
      p_track_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) track_bound[w][t]);

      p_elect_within :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(group_commit && (group_warp == WARP_W'(w)) && candidates[t] && !elect_group[t]
          && track_r[w][t] && (passes_r[w][t] == PASS_W'(NUM_LANES - 2))));
    end
  end
`endif

`ifdef CWS_PROOF_PC_ROW
  p_pc_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || ((group_pool & ~row_known[2]) == '0));

  // Strengthening: the flops hold every pc written, each stage's row agrees
  // with them, and no thread waits without a pc
  p_entry_pcs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(stage_valid[0] && stage_regroup[0])
      || ((stage_waiting[0] & ~(shadow_known_r[stage_warp[0]] | entry_merge)) == '0));

  for (genvar k = 1; k < 4; k++) begin : g_stage
    p_stage_pcs_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(stage_valid[k] && stage_regroup[k])
        || ((stage_waiting[k] & ~shadow_known_r[stage_warp[k]]) == '0));

    p_stage_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(stage_valid[k] && stage_regroup[k]) || (row_agrees[k-1] == '1));
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_row
    p_pcs_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((ready_r[w] | parked_r[w] | cta_r[w]) & ~shadow_known_r[w]) == '0);

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      p_flops_hold :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !shadow_known_r[w][l] || (pc_r[w][l] == shadow_pc_r[w][l]));
    end
  end
`endif

endmodule

bind cws_div_barrier cws_div_barrier_contract u_contract (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_launch_valid(i_launch_valid),
    .i_launch_warp (i_launch_warp),
    .i_issue_valid (i_issue_valid),
    .i_issue_warp  (i_issue_warp),
    .i_ctrl_valid  (i_ctrl_valid),
    .o_ctrl_ready  (o_ctrl_ready),
    .i_ctrl        (i_ctrl),
    .o_resp_valid  (o_resp_valid),
    .o_resp        (o_resp),
    .o_active_mask (o_active_mask),
    .stage_valid   ({s4_valid_r, s3_valid_r, s2_valid_r, s1_valid_r}),
    .stage_warp    ({s4_work_r.warp, s3_work_r.warp, s2_work_r.warp, s1_work_r.warp}),
    .hold_valid    (hold_valid_r),
    .hold_warp     (hold_r.warp)
);

`ifdef CWS_PROOF_ACCOUNTING
bind cws_div_barrier cws_div_barrier_threads u_threads_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .live_r      (live_r),
    .active_r    (active_r),
    .ready_r     (ready_r),
    .parked_r    (parked_r),
    .cta_r       (cta_r),
    .stage_valid ({s4_valid_r, s3_valid_r, s2_valid_r, s1_valid_r}),
    .stage_live  ({s4_work_r.live, s3_work_r.live, s2_work_r.live, s1_work_r.live}),
    .stage_ready ({s4_work_r.ready, s3_work_r.ready, s2_work_r.ready, s1_work_r.ready}),
    .stage_parked({s4_work_r.parked, s3_work_r.parked, s2_work_r.parked, s1_work_r.parked}),
    .stage_cta   ({s4_work_r.cta, s3_work_r.cta, s2_work_r.cta, s1_work_r.cta}),
    .stage_arrive({s4_arrive_r, s3_arrive_r}),
    .group_pool  (group_pool),
    .group_commit(group_commit),
    .elect_group (elect_group)
);
`endif

`ifdef CWS_PROOF_ROTATION
bind cws_div_barrier cws_div_barrier_rotation #(
    .SLOT_W(SLOT_W),
    .LANE_W(LANE_W)
) u_rotation_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_launch_valid(i_launch_valid),
    .i_launch_warp(i_launch_warp),
    .i_issue_valid(i_issue_valid),
    .i_issue_warp(i_issue_warp),
    .accept(accept),
    .i_ctrl(i_ctrl),
    .live_r(live_r),
    .active_r(active_r),
    .ready_r(ready_r),
    .parked_r(parked_r),
    .cta_r(cta_r),
    .elected_r(elected_r),
    .slots_r(slots_r),
    .pc_r(pc_r),
    .stage_valid({s4_valid_r, s3_valid_r, s2_valid_r, s1_valid_r}),
    .stage_warp({s4_work_r.warp, s3_work_r.warp, s2_work_r.warp, s1_work_r.warp}),
    .stage_regroup({s4_work_r.regroup, s3_work_r.regroup, s2_work_r.regroup, s1_work_r.regroup}),
    .stage_yield({s4_work_r.yield, s3_work_r.yield, s2_work_r.yield, s1_work_r.yield}),
    .stage_other_pc({
      s4_work_r.other_pc, s3_work_r.other_pc, s2_work_r.other_pc, s1_work_r.other_pc
    }),
    .stage_last({s4_work_r.last, s3_work_r.last, s2_work_r.last, s1_work_r.last}),
    .stage_waiting({
      s4_work_r.ready | s4_work_r.parked | s4_work_r.cta,
      s3_work_r.ready | s3_work_r.parked | s3_work_r.cta,
      s2_work_r.ready | s2_work_r.parked | s2_work_r.cta,
      s1_work_r.ready | s1_work_r.parked | s1_work_r.cta
    }),
    .entry_merge(s1_merge_r),
    .stage_row({u_elect.group_row_r, u_elect.pick_row_r, s2_row_r}),
    .select_moved(s2_moved_r),
    .group_pool(group_pool),
    .group_commit(group_commit),
    .elect_group(elect_group),
    .elect_elected(elect_elected),
    .elect_pc(elect_pc),
    .pc_write(pc_write),
    .pc_write_row(release_row)
);
`endif
