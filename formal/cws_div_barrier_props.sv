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
// name the sequencer's state.
module cws_div_barrier_contract
  import cws_pkg::*;
(
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_launch_valid,
    input logic      [   WARP_W-1:0]                i_launch_warp,
    input logic                                     i_issue_valid,
    input logic      [   WARP_W-1:0]                i_issue_warp,
    input logic                                     i_ctrl_valid,
    input logic                                     o_ctrl_ready,
    input ctrl_req_t                                i_ctrl,
    input logic                                     o_resp_valid,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] o_active_mask,
    input logic      [   WARP_W-1:0]                work_warp_r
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

  // Request in flight
  // A request is in flight from the cycle after it is taken until its
  // answer, and the answer cycle may already take the next one.
  logic              busy_r;
  logic [WARP_W-1:0] busy_warp_r;
  logic              in_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      busy_warp_r <= '0;
    end else if (i_ctrl_valid && o_ctrl_ready) begin
      busy_r      <= 1'b1;
      busy_warp_r <= i_ctrl.warp;
    end else if (o_resp_valid) begin
      busy_r <= 1'b0;
    end
  end

  assign in_flight = busy_r && !o_resp_valid;

  // One request at a time, never one of the warp in flight
  always_comb begin
    if (i_ctrl_valid && o_ctrl_ready) begin
      assume (!in_flight);
    end
    if (i_ctrl_valid) begin
      assume (!(in_flight && (i_ctrl.warp == busy_warp_r)));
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
      assume (!(in_flight && (busy_warp_r == i_launch_warp)));
    end
  end

  // Issue rules
  // A warp's control micro-op is its youngest, so nothing of the warp issues
  // while its request is in flight.
  always_comb begin
    if (i_issue_valid) begin
      assume (!(in_flight && (busy_warp_r == i_issue_warp)));
    end
  end

  // Strengthening: a regroup runs for the request in flight
  p_regroup_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctrl_ready || (in_flight && (busy_warp_r == work_warp_r)));

endmodule

// Thread accounting
// While a regroup runs, the warp's threads other than the group sit in the
// work registers, so the same partition must hold there.
module cws_div_barrier_threads
  import cws_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                o_ctrl_ready,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] live_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] active_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] ready_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] parked_r,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] cta_r,
    input logic [NUM_LANES-1:0]                work_live_r,
    input logic [NUM_LANES-1:0]                work_ready_r,
    input logic [NUM_LANES-1:0]                work_parked_r,
    input logic [NUM_LANES-1:0]                work_cta_r,
    input logic                                work_arrive_r,
    input logic [NUM_LANES-1:0]                group_pool,
    input logic                                group_commit,
    input logic [NUM_LANES-1:0]                elect_group
);

  logic regroup;

  assign regroup = !o_ctrl_ready;

  // Threads accounted
  // The warps share the sequencer, so one run covers every warp.
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    p_threads_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (active_r[w] | ready_r[w] | parked_r[w] | cta_r[w]) == live_r[w]);

    p_threads_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((active_r[w] & (ready_r[w] | parked_r[w] | cta_r[w])) | (ready_r[w] & (parked_r[w] | cta_r[w]))
        | (parked_r[w] & cta_r[w])) == '0);
  end

  // Strengthening: the regrouping warp
  p_work_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !regroup || ((work_ready_r | work_parked_r | work_cta_r) == work_live_r));

  p_work_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !regroup || (((work_ready_r & (work_parked_r | work_cta_r)) | (work_parked_r & work_cta_r)) == '0));

  p_group_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || ((elect_group & ~group_pool) == '0));

  p_arrival_from_cta :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(group_commit && work_arrive_r) || (work_ready_r == '0));

endmodule

// Rotation
// We count issue pulses and decide the yield from the request ourselves.
// The election is checked against the rule on the pc row it reads:
// candidates are the ready threads, only those away from the yield pc after
// a yield when there are any, and the elected thread is the first candidate
// after the previously elected one. A shadow of the pc RAM writes then shows
// that the row holds the pcs written when each thread left its group.
module cws_div_barrier_rotation
  import cws_pkg::*;
#(
    parameter int SLOT_W = 7,
    parameter int LANE_W = 2
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_launch_valid,
    input logic      [   WARP_W-1:0]                i_launch_warp,
    input logic                                     i_issue_valid,
    input logic      [   WARP_W-1:0]                i_issue_warp,
    input logic                                     accept,
    input ctrl_req_t                                i_ctrl,
    input logic                                     o_ctrl_ready,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] live_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] active_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] ready_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] parked_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] cta_r,
    input logic      [NUM_WARPS-1:0][   LANE_W-1:0] elected_r,
    input logic      [NUM_WARPS-1:0][   SLOT_W-1:0] slots_r,
    input logic      [   WARP_W-1:0]                work_warp_r,
    input logic                                     work_yield_r,
    input logic      [     PC_W-1:0]                work_other_pc_r,
    input logic      [   LANE_W-1:0]                work_elected_r,
    input logic      [NUM_LANES-1:0]                work_merge_r,
    input logic      [NUM_LANES-1:0]                work_ready_r,
    input logic      [NUM_LANES-1:0]                work_parked_r,
    input logic      [NUM_LANES-1:0]                work_cta_r,
    input logic                                     in_clash,
    input logic                                     in_release,
    input logic                                     row_written,
    input logic      [NUM_LANES-1:0]                elect_moved,
    input logic      [NUM_LANES-1:0]                group_pool,
    input logic                                     group_commit,
    input logic      [NUM_LANES-1:0]                elect_group,
    input logic      [   LANE_W-1:0]                elect_elected,
    input logic      [     PC_W-1:0]                elect_pc,
    input logic                                     pc_enable,
    input logic                                     pc_write,
    input logic      [   WARP_W-1:0]                pc_addr,
    input logic      [NUM_LANES-1:0][     PC_W-1:0] pc_wdata,
    input logic      [NUM_LANES-1:0][     PC_W-1:0] pc_rdata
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

  // Issue slots since the group was elected
  logic [NUM_WARPS-1:0][SLOT_W-1:0] issues_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issues_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (i_launch_valid && (i_launch_warp == WARP_W'(w))) begin
          issues_r[w] <= '0;
        end else if (group_commit && (work_warp_r == WARP_W'(w))) begin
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

  logic            accepted_r;
  logic            yield_r;
  logic [PC_W-1:0] yield_pc_r;
  logic            open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= 1'b0;
      yield_r    <= 1'b0;
      yield_pc_r <= '0;
      open_r     <= 1'b0;
    end else begin
      accepted_r <= accept;
      if (accept) begin
        yield_r    <= req_yield;
        yield_pc_r <= req_yield_pc;
        open_r     <= req_continues && !req_yield;
      end else if (group_commit) begin
        open_r <= 1'b0;
      end
    end
  end

  // Election by the rule, on the row the election reads
  logic [   LANE_W-1:0] last;
  logic [NUM_LANES-1:0] moved;
  logic [NUM_LANES-1:0] candidates;
  logic [NUM_LANES-1:0] same_pc;
  logic                 passed_over;

  assign last = elected_r[work_warp_r];

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      moved[l]   = group_pool[l] && (pc_rdata[l] != yield_pc_r);
      same_pc[l] = group_pool[l] && (pc_rdata[l] == pc_rdata[elect_elected]);
    end
    candidates  = (yield_r && (moved != '0)) ? moved : group_pool;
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
          end else if (group_commit && (work_warp_r == WARP_W'(w))) begin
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

  // Shadow of the thread pcs, from the pc RAM writes since each launch
  logic [NUM_WARPS-1:0][NUM_LANES-1:0][PC_W-1:0] shadow_pc_r;
  logic [NUM_WARPS-1:0][NUM_LANES-1:0]           shadow_known_r;
  logic [NUM_LANES-1:0]                          row_known;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_known_r <= '0;
    end else begin
      if (pc_enable && pc_write) begin
        shadow_known_r[pc_addr] <= shadow_known_r[pc_addr] | work_merge_r;
      end
      if (i_launch_valid) begin
        shadow_known_r[i_launch_warp] <= '0;
      end
    end
    if (pc_enable && pc_write) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (work_merge_r[l]) begin
          shadow_pc_r[pc_addr][l] <= pc_wdata[l];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      row_known[l] = shadow_known_r[work_warp_r][l] && (pc_rdata[l] == shadow_pc_r[work_warp_r][l]);
    end
  end

  // Strengthening: the regroup keeps the request's yield and the last
  // elected thread, and each pass brings a tracked thread at least one lane
  // closer to the last elected one
  logic                                regroup;
  logic [NUM_LANES-1:0]                row_moved;
  logic [NUM_WARPS-1:0][NUM_LANES-1:0] track_bound;

  assign regroup = !o_ctrl_ready;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      row_moved[l] = (pc_rdata[l] != work_other_pc_r);
    end
  end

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
      !(accepted_r && yield_r) || (regroup && work_yield_r));

  p_yield_only_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(accepted_r && !yield_r && regroup) || !work_yield_r);

  p_continue_no_election :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(open_r && group_commit));

  p_continue_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(open_r && regroup) || (in_clash && !work_yield_r));
`endif

`ifdef CWS_PROOF_ELECTION
  p_regroup_yield :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !regroup || ((work_yield_r == yield_r) && (!yield_r || (work_other_pc_r == yield_pc_r))));

  p_regroup_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !regroup || (work_elected_r == last));

  // The election marks the lanes away from the yield pc as the row is
  // written, and holds the marks through the release step
  p_release_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !in_release || (elect_moved == row_moved));

  p_yield_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(group_commit && yield_r && (moved != '0)) || (elect_pc != yield_pc_r));

  p_elect_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || candidates[elect_elected]);

  p_elect_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(group_commit && passed_over));

  p_elect_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || ((elect_group == same_pc) && (elect_pc == pc_rdata[elect_elected])));

  // A candidate other than the previously elected thread is passed over at
  // most NUM_LANES - 2 times, so it runs within NUM_LANES - 1 elections.
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_wait
    for (genvar t = 0; t < NUM_LANES; t++) begin : g_lane
      p_track_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) track_bound[w][t]);

      p_elect_within :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(group_commit && (work_warp_r == WARP_W'(w)) && candidates[t] && !elect_group[t]
          && track_r[w][t] && (passes_r[w][t] == PASS_W'(NUM_LANES - 2))));
    end
  end
`endif

`ifdef CWS_PROOF_PC_ROW
  p_pc_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !group_commit || ((group_pool & ~row_known) == '0));

  // Strengthening: the RAM holds every pc written, the release step reads
  // the row back, and no thread waits without a pc. We read the RAM array
  // by its name in the unit, so this part serves the proof only.
  logic [NUM_LANES-1:0] read_known;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      read_known[l] = !shadow_known_r[work_warp_r][l] || (pc_rdata[l] == shadow_pc_r[work_warp_r][l]);
    end
  end

  p_release_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_release || (read_known == '1));

  p_regroup_pcs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !regroup || (((work_ready_r | work_parked_r | work_cta_r)
      & ~(shadow_known_r[work_warp_r] | work_merge_r)) == '0));

  p_merged_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !row_written || ((work_merge_r & ~shadow_known_r[work_warp_r]) == '0));

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_row
    logic [NUM_LANES-1:0][PC_W-1:0] ram_row;

    assign ram_row = u_pc_ram.g_flops.mem_r[w];

    p_pcs_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((ready_r[w] | parked_r[w] | cta_r[w]) & ~shadow_known_r[w]) == '0);

    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      p_ram_holds :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !shadow_known_r[w][l] || (ram_row[l] == shadow_pc_r[w][l]));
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
    .o_active_mask (o_active_mask),
    .work_warp_r   (work_warp_r)
);

`ifdef CWS_PROOF_ACCOUNTING
bind cws_div_barrier cws_div_barrier_threads u_threads_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_ctrl_ready (o_ctrl_ready),
    .live_r       (live_r),
    .active_r     (active_r),
    .ready_r      (ready_r),
    .parked_r     (parked_r),
    .cta_r        (cta_r),
    .work_live_r  (work_live_r),
    .work_ready_r (work_ready_r),
    .work_parked_r(work_parked_r),
    .work_cta_r   (work_cta_r),
    .work_arrive_r(work_arrive_r),
    .group_pool   (group_pool),
    .group_commit (group_commit),
    .elect_group  (elect_group)
);
`endif

`ifdef CWS_PROOF_ROTATION
bind cws_div_barrier cws_div_barrier_rotation #(
    .SLOT_W(SLOT_W),
    .LANE_W(LANE_W)
) u_rotation_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_launch_valid (i_launch_valid),
    .i_launch_warp  (i_launch_warp),
    .i_issue_valid  (i_issue_valid),
    .i_issue_warp   (i_issue_warp),
    .accept         (accept),
    .i_ctrl         (i_ctrl),
    .o_ctrl_ready   (o_ctrl_ready),
    .live_r         (live_r),
    .active_r       (active_r),
    .ready_r        (ready_r),
    .parked_r       (parked_r),
    .cta_r          (cta_r),
    .elected_r      (elected_r),
    .slots_r        (slots_r),
    .work_warp_r    (work_warp_r),
    .work_yield_r   (work_yield_r),
    .work_other_pc_r(work_other_pc_r),
    .work_elected_r (work_elected_r),
    .work_merge_r   (work_merge_r),
    .work_ready_r   (work_ready_r),
    .work_parked_r  (work_parked_r),
    .work_cta_r     (work_cta_r),
    .in_clash       (state_r == STATE_CLASH),
    .in_release     ((state_r == STATE_RELEASE) || (state_r == STATE_SELECT)),
    .row_written    (!o_ctrl_ready && (state_r != STATE_CLASH) && (state_r != STATE_MERGE)),
    .elect_moved    (u_elect.moved_r),
    .group_pool     (group_pool),
    .group_commit   (group_commit),
    .elect_group    (elect_group),
    .elect_elected  (elect_elected),
    .elect_pc       (elect_pc),
    .pc_enable      (pc_enable),
    .pc_write       (pc_write),
    .pc_addr        (pc_addr),
    .pc_wdata       (pc_wdata),
    .pc_rdata       (pc_rdata)
);
`endif
