// Divergence unit, barrier build
//
// Every thread has its own state and pc. The running group of each warp is
// its active mask, the other threads are ready, parked at a convergence
// barrier, waiting at the CTA barrier or exited, all as masks in flops. The
// barrier masks and the per-thread pcs sit in two RAMs. Uniform branches,
// BSSY and a last EXIT answer at once, and everything else runs the regroup
// sequencer on one warp: save the group's pcs, release barriers, arrive at
// the CTA barrier if nothing is ready, and elect the next group.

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
  localparam int BAR_RAM_DEPTH = NUM_WARPS * NUM_CBARRIERS;
  localparam int BAR_ADDR_W = WARP_W + CBAR_W;
  localparam int PC_ROW_W = NUM_LANES * PC_W;
  localparam int SLOT_W = 7;
  localparam logic [SLOT_W-1:0] SLOT_LIMIT = 7'd64;

  // Cycles from accept to answer: the BSSY mask read, the pc merge, one per
  // barrier mask read and its check, three election steps and the answer
  // register, with the pc row read hidden behind the releases
  localparam int RESOLVE_CYCLES = NUM_CBARRIERS + 6;

  typedef logic [NUM_LANES-1:0] lanes_t;
  typedef logic [NUM_LANES-1:0][PC_W-1:0] pc_row_t;
  typedef logic [NUM_LANES-1:0][CBAR_W-1:0] lane_bars_t;

  typedef enum logic [2:0] {
    STATE_IDLE    = 3'd0,
    STATE_CLASH   = 3'd1,
    STATE_MERGE   = 3'd2,
    STATE_ROW     = 3'd3,
    STATE_RELEASE = 3'd4,
    STATE_SELECT  = 3'd5,
    STATE_PICK    = 3'd6,
    STATE_GROUP   = 3'd7
  } state_e;

  // The barrier RAM is addressed {warp, barrier}
  if ((1 << WARP_W) != NUM_WARPS) begin : g_size_check
    $error("cws_div_barrier: NUM_WARPS must be a power of two");
  end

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

  // Regroup sequencer
  state_e                                            state_r;
  state_e                                            state_nxt;
  logic       [       WARP_W-1:0]                    work_warp_r;
  logic       [       WARP_W-1:0]                    work_warp_nxt;
  logic       [         PC_W-1:0]                    work_pc_r;
  logic       [         PC_W-1:0]                    work_pc_nxt;
  logic       [         PC_W-1:0]                    work_target_r;
  logic       [         PC_W-1:0]                    work_target_nxt;
  logic       [         PC_W-1:0]                    work_other_pc_r;
  logic       [         PC_W-1:0]                    work_other_pc_nxt;
  lanes_t                                            work_mask_r;
  lanes_t                                            work_mask_nxt;
  logic       [       CBAR_W-1:0]                    work_barrier_r;
  logic       [       CBAR_W-1:0]                    work_barrier_nxt;
  lanes_t                                            work_merge_r;
  lanes_t                                            work_merge_nxt;
  lanes_t                                            work_taken_r;
  lanes_t                                            work_taken_nxt;
  lanes_t                                            work_live_r;
  lanes_t                                            work_live_nxt;
  lanes_t                                            work_ready_r;
  lanes_t                                            work_ready_nxt;
  lanes_t                                            work_parked_r;
  lanes_t                                            work_parked_nxt;
  lanes_t                                            work_cta_r;
  lanes_t                                            work_cta_nxt;
  lane_bars_t                                        work_park_bar_r;
  lane_bars_t                                        work_park_bar_nxt;
  logic       [NUM_CBARRIERS-1:0]                    work_valid_r;
  logic       [NUM_CBARRIERS-1:0]                    work_valid_nxt;
  logic       [       LANE_W-1:0]                    work_elected_r;
  logic       [       LANE_W-1:0]                    work_elected_nxt;
  logic                                              work_yield_r;
  logic                                              work_yield_nxt;
  logic                                              work_arrive_r;
  logic                                              work_arrive_nxt;

  // Barrier mask reads of the release step
  logic       [NUM_CBARRIERS-1:0]                    to_read_r;
  logic       [NUM_CBARRIERS-1:0]                    to_read_nxt;
  logic                                              read_valid_r;
  logic                                              read_valid_nxt;
  logic       [       CBAR_W-1:0]                    read_bar_r;
  logic       [       CBAR_W-1:0]                    read_bar_nxt;

  // Answer register
  logic                                              resp_valid_r;
  logic                                              resp_valid_nxt;
  ctrl_resp_t                                        resp_r;
  ctrl_resp_t                                        resp_nxt;

  // RAM ports
  logic                                              bar_enable;
  logic                                              bar_write;
  logic       [   BAR_ADDR_W-1:0]                    bar_addr;
  lanes_t                                            bar_wdata;
  lanes_t                                            bar_rdata;
  logic                                              pc_enable;
  logic                                              pc_write;
  logic       [       WARP_W-1:0]                    pc_addr;
  pc_row_t                                           pc_wdata;
  pc_row_t                                           pc_rdata;

  // Request decode
  logic                                              accept;
  lanes_t                                            req_active;
  lanes_t                                            req_live;
  lanes_t                                            req_taken;
  logic       [NUM_CBARRIERS-1:0]                    req_valid;
  logic       [         PC_W-1:0]                    req_next_pc;
  logic                                              req_known;
  logic                                              req_all_taken;
  logic                                              req_none_taken;
  logic                                              req_yield_due;
  logic                                              req_bar_valid;
  logic                                              req_last_exit;
  logic                                              req_regroup;
  logic                                              req_yield;

  // Request effect on the warp, before the release step
  lanes_t                                            eff_live;
  lanes_t                                            eff_ready;
  lanes_t                                            eff_parked;
  lanes_t                                            eff_cta;
  lane_bars_t                                        eff_park_bar;
  logic       [NUM_CBARRIERS-1:0]                    eff_valid;
  lanes_t                                            eff_merge;
  lanes_t                                            eff_taken;
  logic       [         PC_W-1:0]                    eff_other_pc;
  logic       [NUM_CBARRIERS-1:0]                    eff_named;
  lanes_t                                            eff_unblocked;

  // Release step
  logic                                              releasing;
  logic                                              select_now;
  lanes_t                                            at_barrier;
  logic                                              release_now;
  logic       [       CBAR_W-1:0]                    read_pick;

  // Election
  logic                                              select_arrive;
  lanes_t                                            select_pool;
  lanes_t                                            group_pool;
  logic                                              elect_prepare;
  logic                                              elect_start;
  logic                                              elect_valid;
  lanes_t                                            elect_group;
  logic       [       LANE_W-1:0]                    elect_elected;
  logic       [         PC_W-1:0]                    elect_pc;
  pc_row_t                                           merged_row;

  // Per-warp commits
  logic                                              set_valid;
  logic                                              exit_commit;
  logic                                              group_commit;
  logic       [       LANE_W-1:0]                    launch_first;

  assign o_ctrl_ready = i_rst_n & (state_r == STATE_IDLE);
  assign accept = i_ctrl_valid & o_ctrl_ready;

  // Selected warp
  assign req_active = active_r[i_ctrl.warp];
  assign req_live = live_r[i_ctrl.warp];
  assign req_valid = bar_valid_r[i_ctrl.warp];
  assign req_taken = i_ctrl.taken & req_active;
  assign req_next_pc = i_ctrl.pc + PC_W'(1);
  assign req_all_taken = (req_taken == req_active);
  assign req_none_taken = (req_taken == '0);
  assign req_yield_due = (slots_r[i_ctrl.warp] >= SLOT_LIMIT);
  assign req_bar_valid = req_valid[i_ctrl.barrier];
  assign req_last_exit = ((req_live & ~req_active) == '0);

  always_comb begin
    unique case (i_ctrl.opcode)
      CTRL_BRA, CTRL_BSSY, CTRL_BSYNC, CTRL_EXIT, CTRL_BAR: req_known = 1'b1;
      default: req_known = 1'b0;
    endcase
  end

  // Request effect
  // The group's threads leave the active state here. A request that goes on
  // without a regroup drops these values.
  always_comb begin
    eff_live = req_live;
    eff_ready = ready_r[i_ctrl.warp];
    eff_parked = parked_r[i_ctrl.warp];
    eff_cta = cta_r[i_ctrl.warp];
    eff_park_bar = park_bar_r[i_ctrl.warp];
    eff_valid = req_valid;
    eff_merge = req_active;
    eff_taken = '0;
    eff_other_pc = req_next_pc;
    req_regroup = 1'b0;
    req_yield = 1'b0;

    unique case (i_ctrl.opcode)
      CTRL_BRA: begin
        eff_ready = eff_ready | req_active;
        if (!req_all_taken && !req_none_taken) begin
          req_regroup = 1'b1;
          eff_taken   = req_taken;
        end else if (req_yield_due) begin
          req_regroup = 1'b1;
          req_yield   = 1'b1;
          if (req_all_taken) begin
            eff_other_pc = i_ctrl.target;
          end
        end
      end

      CTRL_BSSY: begin
        eff_ready = eff_ready | req_active;
        eff_valid[i_ctrl.barrier] = 1'b1;
        req_regroup = req_yield_due;
        req_yield = req_yield_due;
      end

      CTRL_BSYNC: begin
        eff_parked = eff_parked | req_active;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (req_active[l]) begin
            eff_park_bar[l] = i_ctrl.barrier;
          end
        end
        req_regroup = 1'b1;
      end

      CTRL_BAR: begin
        eff_cta = eff_cta | req_active;
        req_regroup = 1'b1;
      end

      CTRL_EXIT: begin
        eff_live = req_live & ~req_active;
        eff_merge = '0;
        req_regroup = !req_last_exit;
      end

      default: ;
    endcase
  end

  // Named barriers. Those that are not valid release without a read.
  always_comb begin
    for (int n = 0; n < NUM_CBARRIERS; n++) begin
      eff_named[n] = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        eff_named[n] = eff_named[n] | (eff_parked[l] && (eff_park_bar[l] == CBAR_W'(n)));
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      eff_unblocked[l] = eff_parked[l] && !eff_valid[eff_park_bar[l]];
    end
  end

  // Release step
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      at_barrier[l] = work_parked_r[l] && (work_park_bar_r[l] == read_bar_r);
    end
    read_pick = '0;
    for (int n = NUM_CBARRIERS - 1; n >= 0; n--) begin
      if (to_read_r[n]) begin
        read_pick = CBAR_W'(n);
      end
    end
  end

  assign releasing = (state_r == STATE_MERGE) || (state_r == STATE_ROW) ||
      (state_r == STATE_RELEASE);
  assign select_now = (state_r == STATE_SELECT) ||
      ((state_r == STATE_ROW) && (to_read_r == '0) && !read_valid_r);
  assign release_now = read_valid_r && ((bar_rdata & work_live_r & ~at_barrier) == '0);

  // New pcs of the ending group merged into its warp's row
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!work_merge_r[l]) begin
        merged_row[l] = pc_rdata[l];
      end else if (work_taken_r[l]) begin
        merged_row[l] = work_target_r;
      end else begin
        merged_row[l] = work_other_pc_r;
      end
    end
  end

  // Arrival and the election pool
  assign select_arrive = (work_ready_r == '0) && (work_live_r != '0) && (work_cta_r == work_live_r);
  assign select_pool = select_arrive ? work_cta_r : work_ready_r;
  assign group_pool = work_arrive_r ? work_cta_r : work_ready_r;

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    work_warp_nxt = work_warp_r;
    work_pc_nxt = work_pc_r;
    work_target_nxt = work_target_r;
    work_other_pc_nxt = work_other_pc_r;
    work_mask_nxt = work_mask_r;
    work_barrier_nxt = work_barrier_r;
    work_merge_nxt = work_merge_r;
    work_taken_nxt = work_taken_r;
    work_live_nxt = work_live_r;
    work_ready_nxt = work_ready_r;
    work_parked_nxt = work_parked_r;
    work_cta_nxt = work_cta_r;
    work_park_bar_nxt = work_park_bar_r;
    work_valid_nxt = work_valid_r;
    work_elected_nxt = work_elected_r;
    work_yield_nxt = work_yield_r;
    work_arrive_nxt = work_arrive_r;
    to_read_nxt = to_read_r;
    read_valid_nxt = 1'b0;
    read_bar_nxt = read_bar_r;

    resp_valid_nxt = 1'b0;
    resp_nxt = resp_r;

    bar_enable = 1'b0;
    bar_write = 1'b0;
    bar_addr = {i_ctrl.warp, i_ctrl.barrier};
    bar_wdata = req_active;
    pc_enable = 1'b0;
    pc_write = 1'b0;
    pc_addr = i_ctrl.warp;
    pc_wdata = merged_row;

    set_valid = 1'b0;
    exit_commit = 1'b0;
    group_commit = 1'b0;
    elect_prepare = 1'b0;
    elect_start = 1'b0;

    unique case (state_r)
      STATE_IDLE: begin
        if (accept) begin
          resp_valid_nxt = 1'b1;
          resp_nxt.kind = DIV_RESUME;
          resp_nxt.warp = i_ctrl.warp;
          resp_nxt.pc = req_next_pc;
          resp_nxt.cause = FAULT_NONE;

          // Copy of the warp for a regroup
          work_warp_nxt = i_ctrl.warp;
          work_pc_nxt = i_ctrl.pc;
          work_target_nxt = i_ctrl.target;
          work_other_pc_nxt = eff_other_pc;
          work_mask_nxt = req_active;
          work_barrier_nxt = i_ctrl.barrier;
          work_merge_nxt = eff_merge;
          work_taken_nxt = eff_taken;
          work_live_nxt = eff_live;
          work_ready_nxt = eff_ready | eff_unblocked;
          work_parked_nxt = eff_parked & ~eff_unblocked;
          work_cta_nxt = eff_cta;
          work_park_bar_nxt = eff_park_bar;
          work_valid_nxt = eff_valid;
          work_elected_nxt = elected_r[i_ctrl.warp];
          work_yield_nxt = req_yield;
          work_arrive_nxt = 1'b0;
          to_read_nxt = eff_named & eff_valid;

          // The row is read for every request and used only by a regroup
          pc_enable = 1'b1;

          if (!req_known) begin
            resp_nxt.kind = DIV_FAULT;
            resp_nxt.pc = i_ctrl.pc;
            resp_nxt.cause = FAULT_BAD_CTRL;
          end else if (req_live == '0) begin
            // Only an empty launch leaves a warp with no live thread. Its
            // masks are all zero already, so nothing is committed.
            resp_nxt.kind = DIV_EXIT;
            resp_nxt.pc   = '0;
          end else begin
            unique case (i_ctrl.opcode)
              CTRL_BRA: begin
                if (req_all_taken) begin
                  resp_nxt.pc = i_ctrl.target;
                end
              end

              CTRL_BSSY: begin
                bar_enable = 1'b1;
                if (req_bar_valid) begin
                  resp_valid_nxt = 1'b0;
                  state_nxt = STATE_CLASH;
                end else begin
                  bar_write = 1'b1;
                  set_valid = 1'b1;
                end
              end

              CTRL_EXIT: begin
                if (req_last_exit) begin
                  resp_nxt.kind = DIV_EXIT;
                  resp_nxt.pc   = '0;
                  exit_commit   = 1'b1;
                end
              end

              default: ;
            endcase

            if (req_regroup && (state_nxt == STATE_IDLE)) begin
              resp_valid_nxt = 1'b0;
              state_nxt = STATE_MERGE;
            end
          end
        end
      end

      STATE_CLASH: begin
        resp_valid_nxt = 1'b1;
        resp_nxt.kind = DIV_RESUME;
        resp_nxt.warp = work_warp_r;
        resp_nxt.pc = work_other_pc_r;
        resp_nxt.cause = FAULT_NONE;
        state_nxt = STATE_IDLE;
        if ((bar_rdata & work_live_r & ~work_mask_r) != '0) begin
          resp_nxt.kind = DIV_FAULT;
          resp_nxt.pc = work_pc_r;
          resp_nxt.cause = FAULT_BARRIER_CLASH;
        end else begin
          bar_enable = 1'b1;
          bar_write  = 1'b1;
          bar_addr   = {work_warp_r, work_barrier_r};
          bar_wdata  = work_mask_r;
          if (work_yield_r) begin
            resp_valid_nxt = 1'b0;
            state_nxt = STATE_MERGE;
          end
        end
      end

      STATE_MERGE: begin
        pc_enable = (work_merge_r != '0);
        pc_write = 1'b1;
        pc_addr = work_warp_r;
        elect_prepare = 1'b1;
        state_nxt = STATE_ROW;
      end

      STATE_ROW: begin
        pc_enable = 1'b1;
        pc_addr   = work_warp_r;
        state_nxt = (to_read_r == '0) ? STATE_SELECT : STATE_RELEASE;
      end

      STATE_RELEASE: begin
        if (to_read_r == '0) begin
          state_nxt = STATE_SELECT;
        end
      end

      STATE_SELECT: begin
        // Arrival and the candidate step, below
      end

      STATE_PICK: begin
        state_nxt = STATE_GROUP;
      end

      default: begin
        // STATE_GROUP
        group_commit = elect_valid;
        resp_valid_nxt = 1'b1;
        resp_nxt.kind = work_arrive_r ? DIV_BAR : DIV_RESUME;
        resp_nxt.warp = work_warp_r;
        resp_nxt.pc = elect_pc;
        resp_nxt.cause = FAULT_NONE;
        state_nxt = STATE_IDLE;
      end
    endcase

    // Arrival or deadlock, and the candidate step of the election, as soon
    // as the last release check is in
    if (select_now) begin
      work_arrive_nxt = select_arrive;
      if (select_pool == '0) begin
        resp_valid_nxt = 1'b1;
        resp_nxt.kind = DIV_FAULT;
        resp_nxt.warp = work_warp_r;
        resp_nxt.pc = work_pc_r;
        resp_nxt.cause = FAULT_DEADLOCK;
        state_nxt = STATE_IDLE;
      end else begin
        elect_start = 1'b1;
        state_nxt   = STATE_PICK;
      end
    end

    // One barrier mask read per cycle, each checked in the cycle after
    if (releasing) begin
      if (release_now) begin
        work_ready_nxt = work_ready_r | at_barrier;
        work_parked_nxt = work_parked_r & ~at_barrier;
        work_valid_nxt[read_bar_r] = 1'b0;
      end
      if (to_read_r != '0) begin
        bar_enable = 1'b1;
        bar_addr = {work_warp_r, read_pick};
        to_read_nxt[read_pick] = 1'b0;
        read_valid_nxt = 1'b1;
        read_bar_nxt = read_pick;
      end
    end
  end

  // Group election
  cws_div_barrier_elect u_elect (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_prepare (elect_prepare),
      .i_new_row (merged_row),
      .i_yield_pc(work_other_pc_r),
      .i_start   (elect_start),
      .i_pool    (select_pool),
      .i_yield   (work_yield_r),
      .i_last    (work_elected_r),
      .i_pc_row  (pc_rdata),
      .o_valid   (elect_valid),
      .o_group   (elect_group),
      .o_elected (elect_elected),
      .o_pc      (elect_pc)
  );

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
  // A launch never meets a request of its own warp, but it wins if it does.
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
      live_nxt[work_warp_r] = work_live_r;
      active_nxt[work_warp_r] = elect_group;
      ready_nxt[work_warp_r] = group_pool & ~elect_group;
      parked_nxt[work_warp_r] = work_parked_r;
      cta_nxt[work_warp_r] = work_arrive_r ? '0 : work_cta_r;
      park_bar_nxt[work_warp_r] = work_park_bar_r;
      bar_valid_nxt[work_warp_r] = work_valid_r;
      elected_nxt[work_warp_r] = elect_elected;
      slots_nxt[work_warp_r] = '0;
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
      state_r <= STATE_IDLE;
      work_warp_r <= '0;
      work_pc_r <= '0;
      work_target_r <= '0;
      work_other_pc_r <= '0;
      work_mask_r <= '0;
      work_barrier_r <= '0;
      work_merge_r <= '0;
      work_taken_r <= '0;
      work_live_r <= '0;
      work_ready_r <= '0;
      work_parked_r <= '0;
      work_cta_r <= '0;
      work_park_bar_r <= '0;
      work_valid_r <= '0;
      work_elected_r <= '0;
      work_yield_r <= 1'b0;
      work_arrive_r <= 1'b0;
      to_read_r <= '0;
      read_valid_r <= 1'b0;
      read_bar_r <= '0;
      resp_valid_r <= 1'b0;
      resp_r <= '0;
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
      state_r <= state_nxt;
      work_warp_r <= work_warp_nxt;
      work_pc_r <= work_pc_nxt;
      work_target_r <= work_target_nxt;
      work_other_pc_r <= work_other_pc_nxt;
      work_mask_r <= work_mask_nxt;
      work_barrier_r <= work_barrier_nxt;
      work_merge_r <= work_merge_nxt;
      work_taken_r <= work_taken_nxt;
      work_live_r <= work_live_nxt;
      work_ready_r <= work_ready_nxt;
      work_parked_r <= work_parked_nxt;
      work_cta_r <= work_cta_nxt;
      work_park_bar_r <= work_park_bar_nxt;
      work_valid_r <= work_valid_nxt;
      work_elected_r <= work_elected_nxt;
      work_yield_r <= work_yield_nxt;
      work_arrive_r <= work_arrive_nxt;
      to_read_r <= to_read_nxt;
      read_valid_r <= read_valid_nxt;
      read_bar_r <= read_bar_nxt;
      resp_valid_r <= resp_valid_nxt;
      resp_r <= resp_nxt;
    end
  end

  // Barrier masks, one row per warp and barrier
  cws_sram_1rw #(
      .DEPTH(BAR_RAM_DEPTH),
      .WIDTH(NUM_LANES)
  ) u_bar_ram (
      .i_clk   (i_clk),
      .i_enable(bar_enable),
      .i_write (bar_write),
      .i_addr  (bar_addr),
      .i_wdata (bar_wdata),
      .o_rdata (bar_rdata)
  );

  // Thread pcs, one row per warp
  cws_sram_1rw #(
      .DEPTH(NUM_WARPS),
      .WIDTH(PC_ROW_W)
  ) u_pc_ram (
      .i_clk   (i_clk),
      .i_enable(pc_enable),
      .i_write (pc_write),
      .i_addr  (pc_addr),
      .i_wdata (pc_wdata),
      .o_rdata (pc_rdata)
  );

  // Outputs
  assign o_resp_valid = resp_valid_r;
  assign o_resp = resp_r;
  assign o_active_mask = active_r;

  // The request mask is only compared with the active mask by an assertion
  logic unused_request;
  assign unused_request = ^i_ctrl.mask;

  // Assertions
`ifndef SYNTHESIS
  // Checker model of both RAMs, written beside every RAM write. A row
  // counts as written only after a write since the warp's launch.
  lanes_t [NUM_WARPS-1:0][NUM_CBARRIERS-1:0] check_bar_r;
  logic [NUM_WARPS-1:0][NUM_CBARRIERS-1:0] check_bar_written_r;
  pc_row_t [NUM_WARPS-1:0] check_pc_r;
  lanes_t [NUM_WARPS-1:0] check_pc_written_r;
  logic check_bar_read_r;
  logic [BAR_ADDR_W-1:0] check_bar_addr_r;
  logic check_busy_r;
  logic [WARP_W-1:0] check_warp_r;
  logic [7:0] check_age_r;
  logic [NUM_WARPS-1:0][NUM_CBARRIERS-1:0] check_named;
  logic [NUM_WARPS-1:0][NUM_CBARRIERS-1:0] check_blocked;
  lanes_t check_pc_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_bar_written_r <= '0;
      check_pc_written_r <= '0;
      check_bar_read_r <= 1'b0;
      check_bar_addr_r <= '0;
      check_busy_r <= 1'b0;
      check_warp_r <= '0;
      check_age_r <= '0;
    end else begin
      if (bar_enable && bar_write) begin
        check_bar_r[bar_addr[BAR_ADDR_W-1:CBAR_W]][bar_addr[CBAR_W-1:0]] <= bar_wdata;
        check_bar_written_r[bar_addr[BAR_ADDR_W-1:CBAR_W]][bar_addr[CBAR_W-1:0]] <= 1'b1;
      end
      if (pc_enable && pc_write) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (work_merge_r[l]) begin
            check_pc_r[pc_addr][l] <= pc_wdata[l];
          end
        end
        check_pc_written_r[pc_addr] <= check_pc_written_r[pc_addr] | work_merge_r;
      end
      if (i_launch_valid) begin
        check_bar_written_r[i_launch_warp] <= '0;
        check_pc_written_r[i_launch_warp]  <= '0;
      end
      check_bar_read_r <= bar_enable && !bar_write;
      check_bar_addr_r <= bar_addr;
      if (accept) begin
        check_busy_r <= 1'b1;
        check_warp_r <= i_ctrl.warp;
        check_age_r  <= '0;
      end else if (o_resp_valid) begin
        check_busy_r <= 1'b0;
      end else if (check_busy_r) begin
        check_age_r <= check_age_r + 8'd1;
      end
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
          end else if (check_bar_r[w][n][l] && live_r[w][l]) begin
            check_blocked[w][n] = 1'b1;
          end
        end
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      check_pc_match[l] = check_pc_written_r[work_warp_r][l] &&
          (pc_rdata[l] == check_pc_r[work_warp_r][l]);
    end
  end

  // Handshake
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ctrl_ready);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctrl_valid && !o_ctrl_ready |=> i_ctrl_valid && $stable(
      i_ctrl
  ));

  a_answer_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resp_valid |-> check_busy_r && (o_resp.warp == check_warp_r));

  a_one_request_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> !check_busy_r || o_resp_valid);

  a_answer_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_busy_r |-> check_age_r < 8'(RESOLVE_CYCLES));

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
  a_request_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctrl_valid |-> i_ctrl.mask == active_r[i_ctrl.warp]);

  a_no_launch_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch_valid && check_busy_r && !o_resp_valid |-> i_launch_warp != check_warp_r);

  a_no_launch_at_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch_valid && accept |-> i_launch_warp != i_ctrl.warp);

  a_no_issue_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid && check_busy_r && !o_resp_valid |-> i_issue_warp != check_warp_r);

  // RAMs return what was written since the launch
  a_bar_ram_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STATE_CLASH) || (releasing && read_valid_r) |-> check_bar_read_r &&
      check_bar_written_r[check_bar_addr_r[BAR_ADDR_W-1:CBAR_W]][check_bar_addr_r[CBAR_W-1:0]] &&
      (bar_rdata == check_bar_r[check_bar_addr_r[BAR_ADDR_W-1:CBAR_W]][check_bar_addr_r[CBAR_W-1:0]]));

  a_pc_ram_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STATE_PICK) |-> ((group_pool & ~check_pc_match) == '0));

  a_pc_ram_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    group_commit |-> ((group_pool & ~check_pc_match) == '0));

  // Sequencer
  a_release_reads_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != STATE_IDLE |-> ((to_read_r & ~work_valid_r) == '0));

  a_group_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    group_commit |-> (elect_group != '0) && ((elect_group & ~group_pool) == '0));

  // Per-warp invariants
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_check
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
