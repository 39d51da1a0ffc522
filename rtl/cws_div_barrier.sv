// Divergence unit, barrier build
//
// Every thread has its own state and pc. The running group of each warp is
// its active mask, and the other threads are ready, parked at a convergence
// barrier, waiting at the CTA barrier or exited, all as masks in flops
// beside the thread pcs and the barrier masks. Uniform branches, BSSY on a
// free barrier and a last EXIT answer in the next cycle. Every other request
// runs a four-stage pipeline (release, select, pick, group) on a copy of its
// warp, so requests of different warps overlap, one in each stage.

module cws_div_barrier
  import cws_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_launch_valid,
    input  logic       [   WARP_W-1:0]                i_launch_warp,
    input  logic       [NUM_LANES-1:0]                i_launch_mask,
    input  logic                                      i_issue_valid,
    input  logic       [   WARP_W-1:0]                i_issue_warp,
    input  logic                                      i_ctrl_valid,
    output logic                                      o_ctrl_ready,
    input  ctrl_req_t                                 i_ctrl,
    output logic                                      o_resp_valid,
    output ctrl_resp_t                                o_resp,
    output logic       [NUM_WARPS-1:0][NUM_LANES-1:0] o_active_mask
);

  localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int SLOT_W = 7;
  localparam logic [SLOT_W-1:0] SLOT_LIMIT = 7'd64;

  // Cycles from the accept to the answer, and of ready low in a row
  localparam int QUICK_LATENCY = 1;
  localparam int MAX_LATENCY = 6;
  localparam int MAX_READY_LOW = 4;

  typedef logic [NUM_LANES-1:0] lanes_t;
  typedef logic [NUM_LANES-1:0][PC_W-1:0] pc_row_t;
  typedef logic [NUM_LANES-1:0][CBAR_W-1:0] lane_bars_t;
  typedef logic [NUM_CBARRIERS-1:0][NUM_LANES-1:0] bar_masks_t;

  // Copy of a warp in the pipeline
  // regroup is set when the request elects a new group. A BSSY on a valid
  // barrier that does not yield passes the stages without it.
  typedef struct packed {
    logic [WARP_W-1:0]        warp;
    logic [PC_W-1:0]          pc;
    logic [PC_W-1:0]          other_pc;
    logic                     regroup;
    logic                     yield;
    logic [LANE_W-1:0]        last;
    lanes_t                   live;
    lanes_t                   ready;
    lanes_t                   parked;
    lanes_t                   cta;
    lane_bars_t               park_bar;
    logic [NUM_CBARRIERS-1:0] bar_valid;
  } work_t;

  // Per-warp state
  lanes_t     [    NUM_WARPS-1:0]                    live_r;
  lanes_t     [    NUM_WARPS-1:0]                    live_nxt;
  lanes_t     [    NUM_WARPS-1:0]                    active_r;
  lanes_t     [    NUM_WARPS-1:0]                    active_nxt;
  lanes_t     [    NUM_WARPS-1:0]                    ready_r;
  lanes_t     [    NUM_WARPS-1:0]                    ready_nxt;
  lanes_t     [    NUM_WARPS-1:0]                    parked_r;
  lanes_t     [    NUM_WARPS-1:0]                    parked_nxt;
  lanes_t     [    NUM_WARPS-1:0]                    cta_r;
  lanes_t     [    NUM_WARPS-1:0]                    cta_nxt;
  lane_bars_t [    NUM_WARPS-1:0]                    park_bar_r;
  lane_bars_t [    NUM_WARPS-1:0]                    park_bar_nxt;
  logic       [    NUM_WARPS-1:0][NUM_CBARRIERS-1:0] bar_valid_r;
  logic       [    NUM_WARPS-1:0][NUM_CBARRIERS-1:0] bar_valid_nxt;
  logic       [    NUM_WARPS-1:0][       LANE_W-1:0] elected_r;
  logic       [    NUM_WARPS-1:0][       LANE_W-1:0] elected_nxt;
  logic       [    NUM_WARPS-1:0][       SLOT_W-1:0] slots_r;
  logic       [    NUM_WARPS-1:0][       SLOT_W-1:0] slots_nxt;

  // Thread pcs and barrier masks, not reset
  pc_row_t    [    NUM_WARPS-1:0]                    pc_r;
  bar_masks_t [    NUM_WARPS-1:0]                    bar_mask_r;

  // Request decode
  logic                                              accept;
  logic                                              enter;
  logic                                              quick;
  lanes_t                                            req_active;
  lanes_t                                            req_live;
  lanes_t                                            req_taken;
  logic       [         PC_W-1:0]                    req_next_pc;
  logic                                              req_known;
  logic                                              req_all_taken;
  logic                                              req_none_taken;
  logic                                              req_yield_due;
  logic                                              req_bar_valid;
  logic                                              req_last_exit;
  logic                                              req_regroup;
  logic                                              req_yield;
  logic                                              req_check;
  logic                                              set_valid;
  logic                                              exit_commit;
  ctrl_resp_t                                        quick_resp;

  // Request effect on the warp
  work_t                                             eff;
  lanes_t                                            eff_merge;
  lanes_t                                            eff_taken;

  // Stage 1, release
  logic                                              s1_valid_r;
  work_t                                             s1_work_r;
  lanes_t                                            s1_group_r;
  logic                                              s1_check_r;
  logic       [       CBAR_W-1:0]                    s1_barrier_r;
  lanes_t                                            s1_merge_r;
  lanes_t                                            s1_taken_r;
  logic       [         PC_W-1:0]                    s1_target_r;
  pc_row_t                                           s1_row_r;
  bar_masks_t                                        s1_masks_r;
  pc_row_t                                           release_row;
  lanes_t                                            release_moved;
  lanes_t                                            release_ready;
  lanes_t                                            release_parked;
  logic       [NUM_CBARRIERS-1:0]                    release_bar_valid;
  logic                                              release_clash;
  work_t                                             release_work;
  logic                                              pc_write;
  logic                                              mask_write;

  // Stage 2, select
  logic                                              s2_valid_r;
  work_t                                             s2_work_r;
  logic       [              3:0]                    s2_cause_r;
  lanes_t                                            s2_moved_r;
  pc_row_t                                           s2_row_r;
  logic                                              select_arrive;
  lanes_t                                            select_pool;
  logic                                              select_deadlock;
  logic                                              elect_start;

  // Stages 3 and 4, pick and group
  logic                                              s3_valid_r;
  work_t                                             s3_work_r;
  logic       [              3:0]                    s3_cause_r;
  logic                                              s3_arrive_r;
  logic                                              s4_valid_r;
  work_t                                             s4_work_r;
  logic       [              3:0]                    s4_cause_r;
  logic                                              s4_arrive_r;
  lanes_t                                            group_pool;
  logic                                              elect_valid;
  lanes_t                                            elect_group;
  logic       [       LANE_W-1:0]                    elect_elected;
  logic       [         PC_W-1:0]                    elect_pc;
  logic                                              group_commit;
  ctrl_resp_t                                        group_resp;

  // Answer port
  logic                                              resp_valid_r;
  logic                                              resp_valid_nxt;
  ctrl_resp_t                                        resp_r;
  ctrl_resp_t                                        resp_nxt;
  logic                                              hold_valid_r;
  logic                                              hold_valid_nxt;
  ctrl_resp_t                                        hold_r;
  ctrl_resp_t                                        hold_nxt;

  logic       [       LANE_W-1:0]                    launch_first;

  // Ready is low only while an answer waits in the hold register
  assign o_ctrl_ready = i_rst_n && !hold_valid_r;
  assign accept = i_ctrl_valid && o_ctrl_ready;

  // Selected warp
  assign req_active = active_r[i_ctrl.warp];
  assign req_live = live_r[i_ctrl.warp];
  assign req_taken = i_ctrl.taken & req_active;
  assign req_next_pc = i_ctrl.pc + PC_W'(1);
  assign req_all_taken = (req_taken == req_active);
  assign req_none_taken = (req_taken == '0);
  assign req_yield_due = (slots_r[i_ctrl.warp] >= SLOT_LIMIT);
  assign req_bar_valid = bar_valid_r[i_ctrl.warp][i_ctrl.barrier];
  assign req_last_exit = ((req_live & ~req_active) == '0);

  always_comb begin
    unique case (i_ctrl.opcode)
      CTRL_BRA, CTRL_BSSY, CTRL_BSYNC, CTRL_EXIT, CTRL_BAR: req_known = 1'b1;
      default: req_known = 1'b0;
    endcase
  end

  // Request effect
  // The group's threads leave the active state here. A quick request drops
  // these values.
  always_comb begin
    eff.warp = i_ctrl.warp;
    eff.pc = i_ctrl.pc;
    eff.other_pc = req_next_pc;
    eff.last = elected_r[i_ctrl.warp];
    eff.live = req_live;
    eff.ready = ready_r[i_ctrl.warp];
    eff.parked = parked_r[i_ctrl.warp];
    eff.cta = cta_r[i_ctrl.warp];
    eff.park_bar = park_bar_r[i_ctrl.warp];
    eff.bar_valid = bar_valid_r[i_ctrl.warp];
    eff_merge = req_active;
    eff_taken = '0;
    req_regroup = 1'b0;
    req_yield = 1'b0;
    req_check = 1'b0;

    unique case (i_ctrl.opcode)
      CTRL_BRA: begin
        eff.ready = eff.ready | req_active;
        if (!req_all_taken && !req_none_taken) begin
          req_regroup = 1'b1;
          eff_taken   = req_taken;
        end else if (req_yield_due) begin
          req_regroup = 1'b1;
          req_yield   = 1'b1;
          if (req_all_taken) begin
            eff.other_pc = i_ctrl.target;
          end
        end
      end

      CTRL_BSSY: begin
        eff.ready = eff.ready | req_active;
        eff.bar_valid[i_ctrl.barrier] = 1'b1;
        req_regroup = req_yield_due;
        req_yield = req_yield_due;
        req_check = req_bar_valid;
      end

      CTRL_BSYNC: begin
        eff.parked = eff.parked | req_active;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (req_active[l]) begin
            eff.park_bar[l] = i_ctrl.barrier;
          end
        end
        req_regroup = 1'b1;
      end

      CTRL_BAR: begin
        eff.cta = eff.cta | req_active;
        req_regroup = 1'b1;
      end

      CTRL_EXIT: begin
        eff.live = req_live & ~req_active;
        eff_merge = '0;
        req_regroup = !req_last_exit;
      end

      default: ;
    endcase

    eff.regroup = req_regroup;
    eff.yield   = req_yield;
  end

  // Quick answer, or entry into the pipeline
  always_comb begin
    quick_resp.kind = DIV_RESUME;
    quick_resp.warp = i_ctrl.warp;
    quick_resp.pc = req_next_pc;
    quick_resp.cause = FAULT_NONE;
    enter = 1'b0;
    set_valid = 1'b0;
    exit_commit = 1'b0;

    if (!req_known) begin
      quick_resp.kind  = DIV_FAULT;
      quick_resp.pc    = i_ctrl.pc;
      quick_resp.cause = FAULT_BAD_CTRL;
    end else if (req_live == '0) begin
      // Only an empty launch leaves a warp with no live thread. Its masks
      // are all zero already, so nothing is written.
      quick_resp.kind = DIV_EXIT;
      quick_resp.pc   = '0;
    end else begin
      enter = req_regroup || req_check;
      if ((i_ctrl.opcode == CTRL_BRA) && req_all_taken) begin
        quick_resp.pc = i_ctrl.target;
      end
      if ((i_ctrl.opcode == CTRL_BSSY) && !req_bar_valid) begin
        set_valid = accept;
      end
      if ((i_ctrl.opcode == CTRL_EXIT) && req_last_exit) begin
        quick_resp.kind = DIV_EXIT;
        quick_resp.pc   = '0;
        exit_commit     = accept;
      end
    end
  end

  assign quick = accept && !enter;

  // Release
  cws_div_barrier_release u_release (
      .i_group    (s1_group_r),
      .i_check    (s1_check_r),
      .i_barrier  (s1_barrier_r),
      .i_merge    (s1_merge_r),
      .i_taken    (s1_taken_r),
      .i_target   (s1_target_r),
      .i_other_pc (s1_work_r.other_pc),
      .i_row      (s1_row_r),
      .i_masks    (s1_masks_r),
      .i_live     (s1_work_r.live),
      .i_ready    (s1_work_r.ready),
      .i_parked   (s1_work_r.parked),
      .i_park_bar (s1_work_r.park_bar),
      .i_bar_valid(s1_work_r.bar_valid),
      .o_row      (release_row),
      .o_moved    (release_moved),
      .o_ready    (release_ready),
      .o_parked   (release_parked),
      .o_bar_valid(release_bar_valid),
      .o_clash    (release_clash)
  );

  always_comb begin
    release_work = s1_work_r;
    release_work.regroup = s1_work_r.regroup && !release_clash;
    release_work.ready = release_ready;
    release_work.parked = release_parked;
    release_work.bar_valid = release_bar_valid;
  end

  // The ending group's pcs, and the mask of a BSSY on a valid barrier
  assign pc_write = s1_valid_r && s1_work_r.regroup && !release_clash;
  assign mask_write = s1_valid_r && s1_check_r && !release_clash;

  // Arrival or deadlock, and the election pool
  assign select_arrive = (s2_work_r.ready == '0) && (s2_work_r.live != '0) &&
      (s2_work_r.cta == s2_work_r.live);
  assign select_pool = select_arrive ? s2_work_r.cta : s2_work_r.ready;
  assign select_deadlock = s2_work_r.regroup && (s2_cause_r == FAULT_NONE) && (select_pool == '0);
  assign elect_start = s2_valid_r && s2_work_r.regroup && (s2_cause_r == FAULT_NONE) &&
      !select_deadlock;

  // Group election
  assign group_pool = s4_arrive_r ? s4_work_r.cta : s4_work_r.ready;

  cws_div_barrier_elect u_elect (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (elect_start),
      .i_pool      (select_pool),
      .i_yield     (s2_work_r.yield),
      .i_moved     (s2_moved_r),
      .i_last      (s2_work_r.last),
      .i_row       (s2_row_r),
      .i_group_pool(group_pool),
      .o_valid     (elect_valid),
      .o_group     (elect_group),
      .o_elected   (elect_elected),
      .o_pc        (elect_pc)
  );

  // Answer of the group stage
  assign group_commit = s4_valid_r && s4_work_r.regroup && (s4_cause_r == FAULT_NONE);

  always_comb begin
    group_resp.warp  = s4_work_r.warp;
    group_resp.kind  = DIV_RESUME;
    group_resp.pc    = s4_work_r.other_pc;
    group_resp.cause = FAULT_NONE;
    if (s4_cause_r != FAULT_NONE) begin
      group_resp.kind  = DIV_FAULT;
      group_resp.pc    = s4_work_r.pc;
      group_resp.cause = s4_cause_r;
    end else if (s4_work_r.regroup) begin
      group_resp.kind = s4_arrive_r ? DIV_BAR : DIV_RESUME;
      group_resp.pc   = elect_pc;
    end
  end

  // Answer port
  // A quick answer has its fixed cycle, so a group answer that meets it
  // waits in the hold register. A held answer goes first, and ready stays
  // low while one is held, so no quick answer can meet it.
  always_comb begin
    resp_valid_nxt = 1'b1;
    resp_nxt = group_resp;
    hold_valid_nxt = 1'b0;
    hold_nxt = group_resp;
    if (hold_valid_r) begin
      resp_nxt = hold_r;
      hold_valid_nxt = s4_valid_r;
    end else if (quick) begin
      resp_nxt = quick_resp;
      hold_valid_nxt = s4_valid_r;
    end else begin
      resp_valid_nxt = s4_valid_r;
    end
  end

  // Pipeline
  // The stage copies load in every cycle and count only behind a valid bit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      resp_valid_r <= 1'b0;
      resp_r <= '0;
      hold_valid_r <= 1'b0;
      hold_r <= '0;
    end else begin
      s1_valid_r <= accept && enter;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      resp_valid_r <= resp_valid_nxt;
      resp_r <= resp_nxt;
      hold_valid_r <= hold_valid_nxt;
      hold_r <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    // Accept into release
    s1_work_r    <= eff;
    s1_group_r   <= req_active;
    s1_check_r   <= req_check;
    s1_barrier_r <= i_ctrl.barrier;
    s1_merge_r   <= eff_merge;
    s1_taken_r   <= eff_taken;
    s1_target_r  <= i_ctrl.target;
    s1_row_r     <= pc_r[i_ctrl.warp];
    s1_masks_r   <= bar_mask_r[i_ctrl.warp];

    // Release into select
    s2_work_r    <= release_work;
    s2_cause_r   <= release_clash ? FAULT_BARRIER_CLASH : FAULT_NONE;
    s2_moved_r   <= release_moved;
    s2_row_r     <= release_row;

    // Select into pick, pick into group
    s3_work_r    <= s2_work_r;
    s3_cause_r   <= select_deadlock ? FAULT_DEADLOCK : s2_cause_r;
    s3_arrive_r  <= select_arrive;
    s4_work_r    <= s3_work_r;
    s4_cause_r   <= s3_cause_r;
    s4_arrive_r  <= s3_arrive_r;
  end

  // Thread pcs and barrier masks
  // A quick BSSY writes its mask at the accept and a BSSY on a valid barrier
  // in the release stage. They belong to different warps.
  always_ff @(posedge i_clk) begin
    if (pc_write) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (s1_merge_r[l]) begin
          pc_r[s1_work_r.warp][l] <= release_row[l];
        end
      end
    end
    if (set_valid) begin
      bar_mask_r[i_ctrl.warp][i_ctrl.barrier] <= req_active;
    end
    if (mask_write) begin
      bar_mask_r[s1_work_r.warp][s1_barrier_r] <= s1_group_r;
    end
  end

  // First thread of a launch, thread 0 for an empty mask
  always_comb begin
    launch_first = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (i_launch_mask[l]) begin
        launch_first = LANE_W'(l);
      end
    end
  end

  // Per-warp update
  // The accept, the group stage and a launch write different warps.
  always_comb begin
    live_nxt = live_r;
    active_nxt = active_r;
    ready_nxt = ready_r;
    parked_nxt = parked_r;
    cta_nxt = cta_r;
    park_bar_nxt = park_bar_r;
    bar_valid_nxt = bar_valid_r;
    elected_nxt = elected_r;
    slots_nxt = slots_r;

    if (i_issue_valid && (slots_r[i_issue_warp] != SLOT_LIMIT)) begin
      slots_nxt[i_issue_warp] = slots_r[i_issue_warp] + SLOT_W'(1);
    end

    if (set_valid) begin
      bar_valid_nxt[i_ctrl.warp][i_ctrl.barrier] = 1'b1;
    end

    // The last live threads are the active ones, so no thread is ready,
    // parked or waiting at the CTA barrier
    if (exit_commit) begin
      live_nxt[i_ctrl.warp]   = '0;
      active_nxt[i_ctrl.warp] = '0;
    end

    if (group_commit) begin
      live_nxt[s4_work_r.warp] = s4_work_r.live;
      active_nxt[s4_work_r.warp] = elect_group;
      ready_nxt[s4_work_r.warp] = group_pool & ~elect_group;
      parked_nxt[s4_work_r.warp] = s4_work_r.parked;
      cta_nxt[s4_work_r.warp] = s4_arrive_r ? '0 : s4_work_r.cta;
      park_bar_nxt[s4_work_r.warp] = s4_work_r.park_bar;
      bar_valid_nxt[s4_work_r.warp] = s4_work_r.bar_valid;
      elected_nxt[s4_work_r.warp] = elect_elected;
      slots_nxt[s4_work_r.warp] = '0;
    end

    if (i_launch_valid) begin
      live_nxt[i_launch_warp] = i_launch_mask;
      active_nxt[i_launch_warp] = i_launch_mask;
      ready_nxt[i_launch_warp] = '0;
      parked_nxt[i_launch_warp] = '0;
      cta_nxt[i_launch_warp] = '0;
      park_bar_nxt[i_launch_warp] = '0;
      bar_valid_nxt[i_launch_warp] = '0;
      elected_nxt[i_launch_warp] = launch_first;
      slots_nxt[i_launch_warp] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      active_r <= '0;
      ready_r <= '0;
      parked_r <= '0;
      cta_r <= '0;
      park_bar_r <= '0;
      bar_valid_r <= '0;
      elected_r <= '0;
      slots_r <= '0;
    end else begin
      live_r <= live_nxt;
      active_r <= active_nxt;
      ready_r <= ready_nxt;
      parked_r <= parked_nxt;
      cta_r <= cta_nxt;
      park_bar_r <= park_bar_nxt;
      bar_valid_r <= bar_valid_nxt;
      elected_r <= elected_nxt;
      slots_r <= slots_nxt;
    end
  end

  // Outputs
  assign o_resp_valid = resp_valid_r;
  assign o_resp = resp_r;
  assign o_active_mask = active_r;

  // The request mask is only compared with the active mask by an assertion,
  // and the group stage no longer needs the election's inputs
  logic unused_request;
  logic unused_group_fields;
  assign unused_request = ^i_ctrl.mask;
  assign unused_group_fields = s4_work_r.yield ^ (^s4_work_r.last);

  // Assertions
`ifndef SYNTHESIS
  // Shadow of the writes since each launch, a request's age in cycles
  // since its accept, and the cycles of ready low in a row
  logic [NUM_WARPS-1:0][NUM_CBARRIERS-1:0] check_bar_written_r;
  lanes_t [NUM_WARPS-1:0] check_pc_written_r;
  logic [NUM_WARPS-1:0] check_busy_r;
  logic [NUM_WARPS-1:0][3:0] check_age_r;
  logic [3:0] check_ready_low_r;
  logic [NUM_WARPS-1:0][NUM_CBARRIERS-1:0] check_named;
  logic [NUM_WARPS-1:0][NUM_CBARRIERS-1:0] check_blocked;
  logic [NUM_WARPS-1:0] check_in_stage;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_bar_written_r <= '0;
      check_pc_written_r <= '0;
      check_busy_r <= '0;
      check_age_r <= '0;
      check_ready_low_r <= '0;
    end else begin
      if (set_valid) begin
        check_bar_written_r[i_ctrl.warp][i_ctrl.barrier] <= 1'b1;
      end
      if (mask_write) begin
        check_bar_written_r[s1_work_r.warp][s1_barrier_r] <= 1'b1;
      end
      if (pc_write) begin
        check_pc_written_r[s1_work_r.warp] <= check_pc_written_r[s1_work_r.warp] | s1_merge_r;
      end
      if (i_launch_valid) begin
        check_bar_written_r[i_launch_warp] <= '0;
        check_pc_written_r[i_launch_warp]  <= '0;
      end
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (accept && (i_ctrl.warp == WARP_W'(w))) begin
          check_busy_r[w] <= 1'b1;
          check_age_r[w]  <= 4'd1;
        end else if (o_resp_valid && (o_resp.warp == WARP_W'(w))) begin
          check_busy_r[w] <= 1'b0;
        end else if (check_busy_r[w]) begin
          check_age_r[w] <= check_age_r[w] + 4'd1;
        end
      end
      check_ready_low_r <= o_ctrl_ready ? 4'd0 : check_ready_low_r + 4'd1;
    end
  end

  // Named barriers, and whether each still waits for a live member
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int n = 0; n < NUM_CBARRIERS; n++) begin
        check_named[w][n]   = 1'b0;
        check_blocked[w][n] = 1'b0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (parked_r[w][l] && (park_bar_r[w][l] == CBAR_W'(n))) begin
            check_named[w][n] = 1'b1;
          end else if (bar_mask_r[w][n][l] && live_r[w][l]) begin
            check_blocked[w][n] = 1'b1;
          end
        end
      end
    end
  end

  // Warps held in a stage, the hold register or the answer register
  always_comb begin
    check_in_stage = '0;
    if (s1_valid_r) begin
      check_in_stage[s1_work_r.warp] = 1'b1;
    end
    if (s2_valid_r) begin
      check_in_stage[s2_work_r.warp] = 1'b1;
    end
    if (s3_valid_r) begin
      check_in_stage[s3_work_r.warp] = 1'b1;
    end
    if (s4_valid_r) begin
      check_in_stage[s4_work_r.warp] = 1'b1;
    end
    if (hold_valid_r) begin
      check_in_stage[hold_r.warp] = 1'b1;
    end
  end

  // Handshake and timing
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ctrl_ready);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctrl_valid && !o_ctrl_ready |=> i_ctrl_valid && $stable(
      i_ctrl
  ));

  a_answer_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resp_valid |-> check_busy_r[o_resp.warp]);

  a_quick_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quick |=> o_resp_valid && (o_resp.warp == $past(
      i_ctrl.warp
  )) && (check_age_r[o_resp.warp] == 4'(QUICK_LATENCY)));

  a_ready_low_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_ready_low_r <= 4'(MAX_READY_LOW));

  a_hold_for_meeting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_nxt |-> s4_valid_r && (quick || hold_valid_r));

  a_answer_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resp_valid |-> (o_resp.kind == DIV_FAULT) == (o_resp.cause != FAULT_NONE));

  a_fault_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resp_valid && (o_resp.kind == DIV_FAULT) |-> (o_resp.cause == FAULT_BAD_CTRL) ||
      (o_resp.cause == FAULT_BARRIER_CLASH) || (o_resp.cause == FAULT_DEADLOCK));

  a_exit_pc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resp_valid && (o_resp.kind == DIV_EXIT) |-> (o_resp.pc == '0));

  a_exit_leaves_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    exit_commit |-> (ready_r[i_ctrl.warp] | parked_r[i_ctrl.warp] | cta_r[i_ctrl.warp]) == '0);

  // Request against unit state
  // A warp is never accepted, launched or issued while a stage or the hold
  // register holds it, and never launched while its answer is out.
  a_request_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctrl_valid |-> i_ctrl.mask == active_r[i_ctrl.warp]);

  a_no_request_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !check_in_stage[i_ctrl.warp]);

  a_no_launch_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch_valid |-> !check_in_stage[i_launch_warp] &&
      !(o_resp_valid && (o_resp.warp == i_launch_warp)));

  a_no_launch_at_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch_valid && accept |-> i_launch_warp != i_ctrl.warp);

  a_no_issue_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> !check_in_stage[i_issue_warp]);

  // Pipeline
  a_group_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) elect_valid == group_commit);

  a_group_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    group_commit |-> (elect_group != '0) && ((elect_group & ~group_pool) == '0));

  a_row_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_work_r.regroup |-> ((s1_work_r.ready | s1_work_r.parked | s1_work_r.cta) &
      ~(check_pc_written_r[s1_work_r.warp] | s1_merge_r)) == '0);

  a_check_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_check_r |-> check_bar_written_r[s1_work_r.warp][s1_barrier_r]);

  // Per-warp invariants and the answer time
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_check
    a_answer_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_busy_r[w] |-> check_age_r[w] <= 4'(MAX_LATENCY));

    a_states_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((active_r[w] & ready_r[w]) | (active_r[w] & parked_r[w]) | (active_r[w] & cta_r[w]) |
       (ready_r[w] & parked_r[w]) | (ready_r[w] & cta_r[w]) | (parked_r[w] & cta_r[w])) == '0);

    a_states_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (active_r[w] | ready_r[w] | parked_r[w] | cta_r[w]) == live_r[w]);

    a_active_when_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[w] != '0) |-> active_r[w][elected_r[w]]);

    a_slots_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r[w] <= SLOT_LIMIT);

    a_named_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (check_named[w] & ~bar_valid_r[w]) == '0);

    a_valid_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bar_valid_r[w] & ~check_bar_written_r[w]) == '0);

    a_named_blocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (check_named[w] & ~check_blocked[w]) == '0);

    a_pcs_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((ready_r[w] | parked_r[w] | cta_r[w]) & ~check_pc_written_r[w]) == '0);
  end
`endif

endmodule
