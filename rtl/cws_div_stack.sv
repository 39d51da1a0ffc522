// Divergence unit, stack build
//
// Every warp keeps its active and live masks in flops and an eight-entry
// reconvergence stack of {pc, mask} in one RAM shared by all warps, with the
// entry kinds and the stack pointer in flops beside it. BRA, SSY and BAR
// resolve in the cycle they are taken, and the answer is registered. SYNC and
// EXIT read the top entry and pop one entry per cycle until they find an
// entry with a live thread, and only then commit the new pointer and masks.

module cws_div_stack
  import cws_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_launch_valid,
    input  logic       [   WARP_W-1:0]                i_launch_warp,
    input  logic       [NUM_LANES-1:0]                i_launch_mask,
    input  logic                                      i_ctrl_valid,
    output logic                                      o_ctrl_ready,
    input  ctrl_req_t                                 i_ctrl,
    output logic                                      o_resp_valid,
    output ctrl_resp_t                                o_resp,
    output logic       [NUM_WARPS-1:0][NUM_LANES-1:0] o_active_mask
);

  localparam int IDX_W = $clog2(STACK_DEPTH);
  localparam int SP_W = $clog2(STACK_DEPTH + 1);
  localparam int RAM_DEPTH = NUM_WARPS * STACK_DEPTH;
  localparam int RAM_WIDTH = PC_W + NUM_LANES;
  localparam int RAM_ADDR_W = WARP_W + IDX_W;
  localparam logic [SP_W-1:0] SP_FULL = SP_W'(STACK_DEPTH);

  typedef enum logic {
    KIND_DIV    = 1'b0,
    KIND_RECONV = 1'b1
  } entry_kind_e;

  typedef struct packed {
    logic [PC_W-1:0]      pc;
    logic [NUM_LANES-1:0] mask;
  } stack_entry_t;

  typedef enum logic {
    STATE_IDLE = 1'b0,
    STATE_POP  = 1'b1
  } state_e;

  // The RAM is addressed {warp, index}, so both counts must be powers of two
  if ((1 << IDX_W) != STACK_DEPTH || (1 << WARP_W) != NUM_WARPS) begin : g_size_check
    $error("cws_div_stack: NUM_WARPS and STACK_DEPTH must be powers of two");
  end

  // Per-warp state
  logic         [  NUM_WARPS-1:0][  NUM_LANES-1:0] active_r;
  logic         [  NUM_WARPS-1:0][  NUM_LANES-1:0] active_nxt;
  logic         [  NUM_WARPS-1:0][  NUM_LANES-1:0] live_r;
  logic         [  NUM_WARPS-1:0][  NUM_LANES-1:0] live_nxt;
  logic         [  NUM_WARPS-1:0][       SP_W-1:0] sp_r;
  logic         [  NUM_WARPS-1:0][       SP_W-1:0] sp_nxt;
  logic         [  NUM_WARPS-1:0][STACK_DEPTH-1:0] kind_r;
  logic         [  NUM_WARPS-1:0][STACK_DEPTH-1:0] kind_nxt;

  // Pop sequencer
  state_e                                          state_r;
  state_e                                          state_nxt;
  logic         [     WARP_W-1:0]                  pop_warp_r;
  logic         [     WARP_W-1:0]                  pop_warp_nxt;
  logic         [       PC_W-1:0]                  pop_pc_r;
  logic         [       PC_W-1:0]                  pop_pc_nxt;
  logic         [       SP_W-1:0]                  pop_sp_r;
  logic         [       SP_W-1:0]                  pop_sp_nxt;
  logic         [  NUM_LANES-1:0]                  pop_live_r;
  logic         [  NUM_LANES-1:0]                  pop_live_nxt;

  // Answer register
  logic                                            resp_valid_r;
  logic                                            resp_valid_nxt;
  ctrl_resp_t                                      resp_r;
  ctrl_resp_t                                      resp_nxt;

  // Stack RAM port
  logic                                            ram_enable;
  logic                                            ram_write;
  logic         [ RAM_ADDR_W-1:0]                  ram_addr;
  stack_entry_t                                    ram_wdata;
  stack_entry_t                                    ram_rdata;

  // State update from one resolved request
  logic                                            commit;
  logic         [     WARP_W-1:0]                  commit_warp;
  logic         [  NUM_LANES-1:0]                  commit_active;
  logic         [  NUM_LANES-1:0]                  commit_live;
  logic         [       SP_W-1:0]                  commit_sp;
  logic                                            push;
  entry_kind_e                                     push_kind;

  // Request decode
  logic                                            accept;
  logic         [  NUM_LANES-1:0]                  req_active;
  logic         [  NUM_LANES-1:0]                  req_live;
  logic         [  NUM_LANES-1:0]                  req_taken;
  logic         [  NUM_LANES-1:0]                  req_exit_live;
  logic         [       SP_W-1:0]                  req_sp;
  logic         [      IDX_W-1:0]                  req_push_idx;
  logic         [      IDX_W-1:0]                  req_top_idx;
  logic         [STACK_DEPTH-1:0]                  req_kind;
  logic         [STACK_DEPTH-1:0]                  req_in_stack;
  logic         [       PC_W-1:0]                  req_next_pc;
  logic                                            req_known;
  logic                                            req_empty;
  logic                                            req_full;
  logic                                            req_orphan;
  logic                                            req_forward;

  // Pop decode
  logic         [  NUM_LANES-1:0]                  pop_active;
  logic         [      IDX_W-1:0]                  pop_next_idx;

  assign o_ctrl_ready = i_rst_n & (state_r == STATE_IDLE);
  assign accept = i_ctrl_valid & o_ctrl_ready;

  // Selected warp
  assign req_active = active_r[i_ctrl.warp];
  assign req_live = live_r[i_ctrl.warp];
  assign req_sp = sp_r[i_ctrl.warp];
  assign req_kind = kind_r[i_ctrl.warp];
  assign req_taken = i_ctrl.taken & req_active;
  assign req_exit_live = req_live & ~req_active;
  assign req_next_pc = i_ctrl.pc + PC_W'(1);
  assign req_push_idx = req_sp[IDX_W-1:0];
  assign req_top_idx = req_push_idx - IDX_W'(1);
  assign req_empty = (req_sp == '0);
  assign req_full = (req_sp == SP_FULL);
  assign req_forward = (i_ctrl.target > i_ctrl.pc);

  always_comb begin
    for (int i = 0; i < STACK_DEPTH; i++) begin
      req_in_stack[i] = (SP_W'(i) < req_sp);
    end
  end

  // The top entry is divergent and no entry of the stack is a reconvergence
  // entry, so none lies below it either
  assign req_orphan = !req_empty && (req_kind[req_top_idx] == KIND_DIV) &&
      !(|(req_kind & req_in_stack));

  always_comb begin
    unique case (i_ctrl.opcode)
      CTRL_BRA, CTRL_SSY, CTRL_SYNC, CTRL_EXIT, CTRL_BAR: req_known = 1'b1;
      default: req_known = 1'b0;
    endcase
  end

  // Pop step
  assign pop_active   = ram_rdata.mask & pop_live_r;
  assign pop_next_idx = pop_sp_r[IDX_W-1:0] - IDX_W'(1);

  // Resolution
  always_comb begin
    state_nxt = state_r;
    pop_warp_nxt = pop_warp_r;
    pop_pc_nxt = pop_pc_r;
    pop_sp_nxt = pop_sp_r;
    pop_live_nxt = pop_live_r;

    resp_valid_nxt = 1'b0;
    resp_nxt = resp_r;

    commit = 1'b0;
    commit_warp = i_ctrl.warp;
    commit_active = req_active;
    commit_live = req_live;
    commit_sp = req_sp;
    push = 1'b0;
    push_kind = KIND_DIV;

    ram_enable = 1'b0;
    ram_write = 1'b0;
    ram_addr = {i_ctrl.warp, req_push_idx};
    ram_wdata = '{pc: req_next_pc, mask: req_active & ~req_taken};

    unique case (state_r)
      STATE_IDLE: begin
        if (accept) begin
          resp_valid_nxt = 1'b1;
          resp_nxt.kind = DIV_RESUME;
          resp_nxt.warp = i_ctrl.warp;
          resp_nxt.pc = req_next_pc;
          resp_nxt.cause = FAULT_NONE;

          if (!req_known) begin
            resp_nxt.kind = DIV_FAULT;
            resp_nxt.pc = i_ctrl.pc;
            resp_nxt.cause = FAULT_BAD_CTRL;
          end else if (req_live == '0) begin
            resp_nxt.kind = DIV_EXIT;
            resp_nxt.pc   = '0;
          end else begin
            unique case (i_ctrl.opcode)
              CTRL_BAR: begin
                resp_nxt.kind = DIV_BAR;
              end

              CTRL_SSY: begin
                if (req_full) begin
                  resp_nxt.kind = DIV_FAULT;
                  resp_nxt.pc = i_ctrl.pc;
                  resp_nxt.cause = FAULT_STACK_OVER;
                end else begin
                  push = 1'b1;
                  push_kind = KIND_RECONV;
                  ram_wdata = '{pc: i_ctrl.target, mask: req_active};
                end
              end

              CTRL_BRA: begin
                if (req_taken == req_active) begin
                  resp_nxt.pc = i_ctrl.target;
                end else if (req_taken != '0) begin
                  if (req_full) begin
                    resp_nxt.kind = DIV_FAULT;
                    resp_nxt.pc = i_ctrl.pc;
                    resp_nxt.cause = FAULT_STACK_OVER;
                  end else if (req_forward) begin
                    // Run the taken path, park the fall-through path
                    push = 1'b1;
                    commit_active = req_taken;
                    resp_nxt.pc = i_ctrl.target;
                  end else begin
                    // Loop back edge: the threads that go round again wait on
                    // the stack while the leaving threads run on to the SYNC,
                    // so a loop with uneven trip counts stays two entries deep
                    push = 1'b1;
                    commit_active = req_active & ~req_taken;
                    ram_wdata = '{pc: i_ctrl.target, mask: req_taken};
                  end
                end
              end

              CTRL_SYNC: begin
                if (req_empty) begin
                  resp_nxt.kind = DIV_FAULT;
                  resp_nxt.pc = i_ctrl.pc;
                  resp_nxt.cause = FAULT_STACK_UNDER;
                end else if (req_orphan) begin
                  resp_nxt.kind = DIV_FAULT;
                  resp_nxt.pc = i_ctrl.pc;
                  resp_nxt.cause = FAULT_ORPHAN_SYNC;
                end else begin
                  resp_valid_nxt = 1'b0;
                  state_nxt = STATE_POP;
                  pop_live_nxt = req_live;
                end
              end

              default: begin
                // EXIT
                if (req_exit_live == '0) begin
                  resp_nxt.kind = DIV_EXIT;
                  resp_nxt.pc = '0;
                  commit = 1'b1;
                  commit_active = '0;
                  commit_live = '0;
                end else if (req_empty) begin
                  resp_nxt.kind = DIV_FAULT;
                  resp_nxt.pc = i_ctrl.pc;
                  resp_nxt.cause = FAULT_STACK_UNDER;
                end else begin
                  resp_valid_nxt = 1'b0;
                  state_nxt = STATE_POP;
                  pop_live_nxt = req_exit_live;
                end
              end
            endcase
          end

          if (push) begin
            commit = 1'b1;
            commit_sp = req_sp + SP_W'(1);
            ram_enable = 1'b1;
            ram_write = 1'b1;
          end

          // Read the top entry for SYNC and EXIT
          if (state_nxt == STATE_POP) begin
            ram_enable = 1'b1;
            ram_addr = {i_ctrl.warp, req_top_idx};
            pop_warp_nxt = i_ctrl.warp;
            pop_pc_nxt = i_ctrl.pc;
            pop_sp_nxt = req_sp - SP_W'(1);
          end
        end
      end

      default: begin
        // STATE_POP. The entry below is read every cycle without waiting for
        // the live check on the data now arriving, which keeps the RAM output
        // out of the RAM input path. An unused read is simply dropped.
        ram_enable = (pop_sp_r != '0);
        ram_addr   = {pop_warp_r, pop_next_idx};

        if (pop_active != '0) begin
          state_nxt = STATE_IDLE;
          resp_valid_nxt = 1'b1;
          resp_nxt.kind = DIV_RESUME;
          resp_nxt.warp = pop_warp_r;
          resp_nxt.pc = ram_rdata.pc;
          resp_nxt.cause = FAULT_NONE;
          commit = 1'b1;
          commit_warp = pop_warp_r;
          commit_active = pop_active;
          commit_live = pop_live_r;
          commit_sp = pop_sp_r;
        end else if (pop_sp_r == '0) begin
          // Ran out of entries, so the request changes nothing
          state_nxt = STATE_IDLE;
          resp_valid_nxt = 1'b1;
          resp_nxt.kind = DIV_FAULT;
          resp_nxt.warp = pop_warp_r;
          resp_nxt.pc = pop_pc_r;
          resp_nxt.cause = FAULT_STACK_UNDER;
        end else begin
          pop_sp_nxt = pop_sp_r - SP_W'(1);
        end
      end
    endcase
  end

  // Per-warp update
  // A launch never meets a request of its own warp, but it wins if it does.
  always_comb begin
    active_nxt = active_r;
    live_nxt = live_r;
    sp_nxt = sp_r;
    kind_nxt = kind_r;

    if (commit) begin
      active_nxt[commit_warp] = commit_active;
      live_nxt[commit_warp] = commit_live;
      sp_nxt[commit_warp] = commit_sp;
    end
    if (push) begin
      kind_nxt[commit_warp][req_push_idx] = push_kind;
    end

    if (i_launch_valid) begin
      active_nxt[i_launch_warp] = i_launch_mask;
      live_nxt[i_launch_warp] = i_launch_mask;
      sp_nxt[i_launch_warp] = '0;
      kind_nxt[i_launch_warp] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      live_r <= '0;
      sp_r <= '0;
      kind_r <= '0;
      state_r <= STATE_IDLE;
      pop_warp_r <= '0;
      pop_pc_r <= '0;
      pop_sp_r <= '0;
      pop_live_r <= '0;
      resp_valid_r <= 1'b0;
      resp_r <= '0;
    end else begin
      active_r <= active_nxt;
      live_r <= live_nxt;
      sp_r <= sp_nxt;
      kind_r <= kind_nxt;
      state_r <= state_nxt;
      pop_warp_r <= pop_warp_nxt;
      pop_pc_r <= pop_pc_nxt;
      pop_sp_r <= pop_sp_nxt;
      pop_live_r <= pop_live_nxt;
      resp_valid_r <= resp_valid_nxt;
      resp_r <= resp_nxt;
    end
  end

  // Stack RAM
  cws_sram_1rw #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_stack_ram (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (ram_write),
      .i_addr  (ram_addr),
      .i_wdata (ram_wdata),
      .o_rdata (ram_rdata)
  );

  // Outputs
  assign o_resp_valid = resp_valid_r;
  assign o_resp = resp_r;
  assign o_active_mask = active_r;

  // The barrier number belongs to the barrier build, and the request mask
  // is only compared with the active mask by an assertion
  logic unused_request;
  assign unused_request = ^{i_ctrl.barrier, i_ctrl.mask};

  // Assertions
`ifndef SYNTHESIS
  // Checker model of the stacked masks, written beside every RAM write
  logic [NUM_WARPS-1:0][STACK_DEPTH-1:0][NUM_LANES-1:0] check_mask_r;
  logic [NUM_WARPS-1:0][NUM_LANES-1:0] check_stacked;
  logic check_busy_r;
  logic [WARP_W-1:0] check_warp_r;
  logic [NUM_WARPS-1:0][STACK_DEPTH-1:0][PC_W-1:0] check_pc_r;
  logic [7:0] check_age_r;
  logic check_read_r;
  logic [RAM_ADDR_W-1:0] check_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_mask_r <= '0;
      check_pc_r   <= '0;
      check_busy_r <= 1'b0;
      check_warp_r <= '0;
      check_age_r  <= '0;
      check_read_r <= 1'b0;
      check_addr_r <= '0;
    end else begin
      if (ram_enable && ram_write) begin
        check_mask_r[ram_addr[RAM_ADDR_W-1:IDX_W]][ram_addr[IDX_W-1:0]] <= ram_wdata.mask;
        check_pc_r[ram_addr[RAM_ADDR_W-1:IDX_W]][ram_addr[IDX_W-1:0]]   <= ram_wdata.pc;
      end
      if (accept) begin
        check_busy_r <= 1'b1;
        check_warp_r <= i_ctrl.warp;
        check_age_r  <= '0;
      end else if (o_resp_valid) begin
        check_busy_r <= 1'b0;
      end else if (check_busy_r) begin
        check_age_r <= check_age_r + 8'd1;
      end
      check_read_r <= ram_enable && !ram_write;
      check_addr_r <= ram_addr;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      check_stacked[w] = '0;
      for (int i = 0; i < STACK_DEPTH; i++) begin
        if (SP_W'(i) < sp_r[w]) begin
          check_stacked[w] = check_stacked[w] | check_mask_r[w][i];
        end
      end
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
    check_busy_r |-> check_age_r <= 8'(STACK_DEPTH + 1));

  a_answer_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resp_valid |-> (o_resp.kind == DIV_FAULT) == (o_resp.cause != FAULT_NONE));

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

  // Stack RAM returns what was written
  a_ram_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_POP |-> check_read_r &&
      ram_rdata.mask == check_mask_r[check_addr_r[RAM_ADDR_W-1:IDX_W]][check_addr_r[IDX_W-1:0]] &&
      ram_rdata.pc == check_pc_r[check_addr_r[RAM_ADDR_W-1:IDX_W]][check_addr_r[IDX_W-1:0]]);

  // Per-warp invariants
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_check
    a_sp_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sp_r[w] <= SP_FULL);

    a_active_in_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (active_r[w] & ~live_r[w]) == '0);

    a_active_when_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (live_r[w] != '0) |-> (active_r[w] != '0));

    a_threads_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((active_r[w] | check_stacked[w]) & live_r[w]) == live_r[w]);
  end
`endif

endmodule
