// Simulation checkers for the formal properties, bound into the design

// The checkers and their bind statements are kept together in one file.
/* verilator lint_off DECLFILENAME */

// Credits, one register-file write per cycle and results written once
module cws_writeback_sva
  import cws_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input booking_t                          i_booking,
    input logic                              i_alu_result_valid,
    input logic                              i_fma_result_valid,
    input logic                              i_sfu_result_valid,
    input logic                              o_sfu_result_ready,
    input vres_t                             i_sfu_result,
    input logic                              i_lsu_result_valid,
    input logic                              o_lsu_result_ready,
    input vres_t                             i_lsu_result,
    input logic                              i_mma_result_valid,
    input logic                              o_mma_result_ready,
    input vres_t                             i_mma_result,
    input logic         [NUM_BANKS-1:0][2:0] i_bank_used,
    input logic         [NUM_BANKS-1:0][2:0] i_booked,
    input bank_write_t  [NUM_BANKS-1:0]      o_bank_write,
    input reg_release_t                      o_release,
    input logic                              o_booked_write_valid,
    input logic         [   BANK_W-1:0]      o_booked_write_bank,
    input logic                              o_var_write_valid,
    input logic         [   BANK_W-1:0]      o_var_write_bank
);

  logic [NUM_BANKS-1:0] write_valid;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_valid[b] = o_bank_write[b].valid;
    end
  end

  // Variable results in order
  localparam int REF_DEPTH = 8;
  localparam int REF_PTR_W = $clog2(REF_DEPTH);

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [REG_W-1:0]     dst;
    logic [NUM_LANES-1:0] mask;
  } token_t;

  token_t [REF_DEPTH-1:0] ref_r;
  logic   [REF_PTR_W-1:0] ref_head_r;
  logic   [REF_PTR_W-1:0] ref_tail_r;
  logic   [  REF_PTR_W:0] ref_count_r;
  logic                   sfu_take;
  logic                   lsu_take;
  logic                   mma_take;
  logic   [REF_PTR_W-1:0] lsu_slot;
  logic   [REF_PTR_W-1:0] mma_slot;
  token_t                 ref_head;

  // Results taken in one cycle are queued SFU, LSU, MMA
  assign sfu_take = i_sfu_result_valid && o_sfu_result_ready && i_sfu_result.dst_en;
  assign lsu_take = i_lsu_result_valid && o_lsu_result_ready && i_lsu_result.dst_en;
  assign mma_take = i_mma_result_valid && o_mma_result_ready && i_mma_result.dst_en;
  assign lsu_slot = ref_tail_r + REF_PTR_W'(sfu_take);
  assign mma_slot = lsu_slot + REF_PTR_W'(lsu_take);
  assign ref_head = ref_r[ref_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_head_r  <= '0;
      ref_tail_r  <= '0;
      ref_count_r <= '0;
    end else begin
      if (sfu_take) begin
        ref_r[ref_tail_r] <= '{i_sfu_result.warp, i_sfu_result.dst, i_sfu_result.mask};
      end
      if (lsu_take) begin
        ref_r[lsu_slot] <= '{i_lsu_result.warp, i_lsu_result.dst, i_lsu_result.mask};
      end
      if (mma_take) begin
        ref_r[mma_slot] <= '{i_mma_result.warp, i_mma_result.dst, i_mma_result.mask};
      end
      ref_tail_r <= mma_slot + REF_PTR_W'(mma_take);
      ref_head_r <= ref_head_r + REF_PTR_W'(o_var_write_valid);
      ref_count_r <= ref_count_r + (REF_PTR_W + 1)'(sfu_take) + (REF_PTR_W + 1)'(lsu_take)
          + (REF_PTR_W + 1)'(mma_take) - (REF_PTR_W + 1)'(o_var_write_valid);
    end
  end

  s_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_valid))
  else $error("cws_writeback_sva: more than one register-file write in a cycle");

  s_slot_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_booking.valid |-> (i_booking.fma ? i_fma_result_valid && !i_alu_result_valid
                                         : i_alu_result_valid && !i_fma_result_valid))
  else $error("cws_writeback_sva: booked slot without its result");

  s_slot_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alu_result_valid || i_fma_result_valid |-> i_booking.valid)
  else $error("cws_writeback_sva: fixed result without a booking");

  s_fixed_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_booking.valid |=> o_booked_write_valid
      && o_release.valid
      && (o_release.warp == $past(
      i_booking.warp
  )) && (o_release.reg_num == $past(
      i_booking.dst
  )) && (o_booked_write_bank == $past(
      i_booking.bank
  )) && (o_bank_write[o_booked_write_bank].row == $past(
      i_booking.row
  )) && (o_bank_write[o_booked_write_bank].mask == $past(
      i_booking.mask
  )))
  else $error("cws_writeback_sva: booked result not written in its cycle");

  s_fixed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_booked_write_valid |-> $past(
      i_booking.valid
  ))
  else $error("cws_writeback_sva: fixed write without a booked result");

  s_var_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_var_write_valid |-> (ref_count_r != '0)
      && o_release.valid
      && (o_release.warp == ref_head.warp)
      && (o_release.reg_num == ref_head.dst)
      && (o_bank_write[o_var_write_bank].mask == ref_head.mask))
  else $error("cws_writeback_sva: variable write out of order or without a result");

  s_var_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_count_r <= (REF_PTR_W + 1)'(4))
  else $error("cws_writeback_sva: more variable results held than the queue can take");

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    s_credit_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        4'(i_booked[b]) + 4'(i_bank_used[b]) <= 4'(WBUF_ENTRIES))
    else $error("cws_writeback_sva: bank %0d holds more than four credits", b);

    s_write_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_valid[b] |-> i_bank_used[b] < 3'(WBUF_ENTRIES))
    else $error("cws_writeback_sva: write into full bank %0d", b);
  end

endmodule

// Round-robin issue bound and control micro-ops held at issue
module cws_scheduler_sva
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_policy,
    input logic        [     NUM_WARPS-1:0]             i_can_issue,
    input logic        [     NUM_WARPS-1:0]             i_head_valid,
    input ibuf_entry_t [     NUM_WARPS-1:0]             i_head,
    input logic        [     NUM_WARPS-1:0]             i_head_blocked,
    input logic        [NUM_COLLECTORS-1:0]             i_coll_busy,
    input logic        [NUM_COLLECTORS-1:0][WARP_W-1:0] i_coll_warp,
    input logic        [NUM_COLLECTORS-1:0]             i_coll_var,
    input logic                                         i_sfu_done_valid,
    input logic        [        WARP_W-1:0]             i_sfu_done_warp,
    input logic                                         i_lsu_done_valid,
    input logic        [        WARP_W-1:0]             i_lsu_done_warp,
    input logic                                         i_mma_done_valid,
    input logic        [        WARP_W-1:0]             i_mma_done_warp,
    input logic        [     NUM_WARPS-1:0]             head_capped,
    input logic        [     NUM_WARPS-1:0]             ctrl_wait,
    input logic                                         o_issue_valid,
    input logic        [        WARP_W-1:0]             o_issue_warp,
    input logic        [               2:0]             o_issue_unit,
    input logic        [      OPCODE_W-1:0]             o_issue_opcode
);

  localparam int COUNT_W = $clog2(NUM_WARPS + 1);

  logic [NUM_WARPS-1:0]                ready;
  logic [NUM_WARPS-1:0]                issued;
  logic [NUM_WARPS-1:0]                held;
  logic [NUM_WARPS-1:0]                var_held;
  logic                                issue_ctrl;
  logic                                issue_waits_lsu;
  logic [NUM_WARPS-1:0][VAR_OUT_W-1:0] sfu_count_r;
  logic [NUM_WARPS-1:0][VAR_OUT_W-1:0] lsu_count_r;
  logic [NUM_WARPS-1:0][VAR_OUT_W-1:0] mma_count_r;

  // A head at its unit's outstanding limit is held, so it is not ready. A
  // head over a collector cap, or a control head that waits for its warp,
  // is not ready either, and the scheduler's own flags are read for them.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      held[w] = ((i_head[w].unit == UNIT_SFU) && (sfu_count_r[w] == VAR_OUT_W'(VAR_OUT_LIMIT)))
          || ((i_head[w].unit == UNIT_LSU) && (lsu_count_r[w] == VAR_OUT_W'(VAR_OUT_LIMIT)))
          || ((i_head[w].unit == UNIT_MMA) && (mma_count_r[w] == VAR_OUT_W'(VAR_OUT_LIMIT)));
      ready[w] = i_can_issue[w] && i_head_valid[w] && !i_head_blocked[w] && !held[w]
          && !head_capped[w] && !ctrl_wait[w] && (i_head[w].fault == FAULT_NONE)
          && (i_policy == POLICY_LRR);
      issued[w] = o_issue_valid && (o_issue_warp == WARP_W'(w));
      var_held[w] = 1'b0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (i_coll_busy[c] && i_coll_var[c] && (i_coll_warp[c] == WARP_W'(w))) begin
          var_held[w] = 1'b1;
        end
      end
    end
    issue_ctrl      = o_issue_unit == UNIT_CTRL;
    issue_waits_lsu = ctrl_waits_for_lsu(DIVERGENCE, o_issue_opcode);
  end

  // SFU, LSU and MMA micro-ops from issue until their results leave the
  // queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfu_count_r <= '0;
      lsu_count_r <= '0;
      mma_count_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        sfu_count_r[w] <= sfu_count_r[w] + VAR_OUT_W'(issued[w] && (o_issue_unit == UNIT_SFU))
            - VAR_OUT_W'(i_sfu_done_valid && (i_sfu_done_warp == WARP_W'(w)));
        lsu_count_r[w] <= lsu_count_r[w] + VAR_OUT_W'(issued[w] && (o_issue_unit == UNIT_LSU))
            - VAR_OUT_W'(i_lsu_done_valid && (i_lsu_done_warp == WARP_W'(w)));
        mma_count_r[w] <= mma_count_r[w] + VAR_OUT_W'(issued[w] && (o_issue_unit == UNIT_MMA))
            - VAR_OUT_W'(i_mma_done_valid && (i_mma_done_warp == WARP_W'(w)));
      end
    end
  end

  // A warp is followed from its first ready cycle while it stays ready
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    logic               track_r;
    logic [COUNT_W-1:0] passed_r;
    logic [COUNT_W-1:0] passed;

    assign passed = track_r ? passed_r : '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !ready[w] || issued[w]) begin
        track_r  <= 1'b0;
        passed_r <= '0;
      end else begin
        track_r <= 1'b1;
        if (o_issue_valid && (passed != COUNT_W'(NUM_WARPS))) begin
          passed_r <= passed + 1'b1;
        end else begin
          passed_r <= passed;
        end
      end
    end

    s_round_robin_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        track_r && ready[w] && (passed_r == COUNT_W'(NUM_WARPS - 1)) && o_issue_valid
        |-> issued[w])
    else $error("cws_scheduler_sva: warp %0d passed over %0d times", w, passed_r);

    s_no_idle_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        track_r && ready[w] && (i_coll_busy != '1) |-> o_issue_valid)
    else $error("cws_scheduler_sva: ready warp %0d and a free collector, but no issue", w);

    s_held_no_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issued[w] |-> !held[w])
    else $error("cws_scheduler_sva: warp %0d issued past its SFU, LSU or MMA limit", w);

    s_ctrl_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issued[w] && issue_ctrl |-> !var_held[w])
    else
      $error(
          "cws_scheduler_sva: warp %0d issued a control micro-op while its SFU, LSU or MMA micro-op holds a collector",
          w
      );

    s_ctrl_lsu_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issued[w] && issue_ctrl && issue_waits_lsu |-> lsu_count_r[w] == '0)
    else $error("cws_scheduler_sva: warp %0d issued a BAR with LSU micro-ops counted", w);
  end

endmodule

// Active plus stacked threads equal the live threads
module cws_div_stack_sva
  import cws_pkg::*;
#(
    parameter int IDX_W = 3,
    parameter int SP_W = 4,
    parameter int RAM_ADDR_W = 5
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 ram_enable,
    input logic                                 ram_write,
    input logic [RAM_ADDR_W-1:0]                ram_addr,
    input logic [ NUM_LANES-1:0]                ram_wdata_mask,
    input logic [ NUM_WARPS-1:0][NUM_LANES-1:0] active_r,
    input logic [ NUM_WARPS-1:0][NUM_LANES-1:0] live_r,
    input logic [ NUM_WARPS-1:0][     SP_W-1:0] sp_r
);

  logic [NUM_WARPS-1:0][STACK_DEPTH-1:0][NUM_LANES-1:0] shadow_r;
  logic [NUM_WARPS-1:0][  NUM_LANES-1:0]                stacked;

  always_ff @(posedge i_clk) begin
    if (ram_enable && ram_write) begin
      shadow_r[ram_addr[RAM_ADDR_W-1:IDX_W]][ram_addr[IDX_W-1:0]] <= ram_wdata_mask;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      stacked[w] = '0;
      for (int i = 0; i < STACK_DEPTH; i++) begin
        if (SP_W'(i) < sp_r[w]) begin
          stacked[w] = stacked[w] | shadow_r[w][i];
        end
      end
    end
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    s_threads_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((active_r[w] | stacked[w]) & live_r[w]) == live_r[w])
    else
      $error("cws_div_stack_sva: warp %0d live threads %b not all active or stacked", w, live_r[w]);
  end

endmodule

// A bank read returns the latest earlier write of every lane
module cws_rf_bank_sva
  import cws_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_read_valid,
    input logic        [ROW_W-1:0] i_read_row,
    input row_data_t               o_read_data,
    input bank_write_t             i_write,
    input row_data_t               i_write_data
);

  // Shadow of every row, with the lanes written since reset
  logic      [BANK_ROWS-1:0][NUM_LANES-1:0] known_r;
  row_data_t [BANK_ROWS-1:0]                shadow_r;
  row_data_t                                expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (i_write.valid) begin
      known_r[i_write.row] <= known_r[i_write.row] | i_write.mask;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_write.valid && i_write.mask[l]) begin
        shadow_r[i_write.row][l] <= i_write_data[l];
      end
    end
    expect_r <= shadow_r[i_read_row];
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    s_read_latest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_read_valid && known_r[i_read_row][l]
        |=> o_read_data[l] == expect_r[l])
    else $error("cws_rf_bank_sva: lane %0d read does not return the latest write", l);
  end

endmodule

// Every issued micro-op is dispatched exactly once, as issued
module cws_collector_sva
  import cws_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_issue_valid,
    input logic   [        COLL_W-1:0] i_issue_coll,
    input issue_t                      i_issue,
    input logic   [NUM_COLLECTORS-1:0] o_busy,
    input issue_t [NUM_COLLECTORS-1:0] o_uop,
    input logic                        i_dispatch_valid,
    input logic   [        COLL_W-1:0] i_dispatch_coll
);

  logic   [NUM_COLLECTORS-1:0] holds_r;
  issue_t [NUM_COLLECTORS-1:0] shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holds_r <= '0;
    end else begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (i_issue_valid && (i_issue_coll == COLL_W'(c))) begin
          holds_r[c] <= 1'b1;
        end else if (i_dispatch_valid && (i_dispatch_coll == COLL_W'(c))) begin
          holds_r[c] <= 1'b0;
        end
      end
    end
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (i_issue_valid && (i_issue_coll == COLL_W'(c))) begin
        shadow_r[c] <= i_issue;
      end
    end
  end

  s_dispatch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch_valid |-> holds_r[i_dispatch_coll])
  else $error("cws_collector_sva: collector %0d dispatched without a micro-op", i_dispatch_coll);

  s_dispatch_intact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch_valid |-> o_uop[i_dispatch_coll] == shadow_r[i_dispatch_coll])
  else
    $error(
        "cws_collector_sva: collector %0d changed its micro-op before dispatch", i_dispatch_coll
    );

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
    s_busy_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy[c] == holds_r[c])
    else $error("cws_collector_sva: collector %0d busy flag lost its micro-op", c);
  end

endmodule

// One read per bank, for a collector that asks for that row
module cws_bank_arbiter_sva
  import cws_pkg::*;
(
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            i_req,
    input logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] i_req_row,
    input logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            o_read_grant,
    input logic [     NUM_BANKS-1:0][    ROW_W-1:0]            o_read_row
);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
      s_read_requested :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_read_grant[c][b] |-> i_req[c][b] && (i_req_row[c][b] == o_read_row[b]))
      else
        $error(
            "cws_bank_arbiter_sva: bank %0d read for collector %0d without a matching request", b, c
        );
    end
  end

endmodule

// Slot grants against the bank's read: a slot arrives exactly when its bank
// reads its row for its collector
module cws_read_grant_sva
  import cws_pkg::*;
(
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic   [     NUM_BANKS-1:0]                read_valid,
    input logic   [     NUM_BANKS-1:0][    ROW_W-1:0] read_row,
    input logic   [NUM_COLLECTORS-1:0][NUM_BANKS-1:0] read_grant,
    input issue_t [NUM_COLLECTORS-1:0]                coll_uop,
    input logic   [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0] slot_pending,
    input logic   [NUM_COLLECTORS-1:0][ NUM_SRCS-1:0] slot_grant
);

  logic [NUM_BANKS-1:0][COLL_W-1:0] read_coll;
  logic [NUM_COLLECTORS-1:0][NUM_SRCS-1:0] bank_read;

  // Granted collector of each bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_coll[b] = '0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (read_grant[c][b]) begin
          read_coll[b] = read_coll[b] | COLL_W'(c);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        bank_read[c][k] = slot_pending[c][k]
            && read_valid[coll_uop[c].entry.src[k].bank]
            && (read_coll[coll_uop[c].entry.src[k].bank] == COLL_W'(c))
            && (read_row[coll_uop[c].entry.src[k].bank] == coll_uop[c].entry.src[k].row);
      end
    end
  end

  s_slot_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_grant == bank_read)
  else $error("cws_read_grant_sva: slot grants %b, bank reads %b", slot_grant, bank_read);

endmodule

// Barrier build: threads accounted, slot count, yield and election by the rule
// Requests of several warps are in flight at once, so the yield decided at
// each accept is kept per warp until the warp's group stage.
module cws_div_barrier_sva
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
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] live_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] active_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] ready_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] parked_r,
    input logic      [NUM_WARPS-1:0][NUM_LANES-1:0] cta_r,
    input logic      [NUM_WARPS-1:0][   LANE_W-1:0] elected_r,
    input logic      [NUM_WARPS-1:0][   SLOT_W-1:0] slots_r,
    input logic                                     entry_valid,
    input logic      [   WARP_W-1:0]                entry_warp,
    input logic                                     entry_yield,
    input logic      [   WARP_W-1:0]                group_warp,
    input logic      [NUM_LANES-1:0]                group_pool,
    input logic      [NUM_LANES-1:0][     PC_W-1:0] group_row,
    input logic                                     group_commit,
    input logic      [NUM_LANES-1:0]                elect_group,
    input logic      [   LANE_W-1:0]                elect_elected,
    input logic      [     PC_W-1:0]                elect_pc,
    input logic                                     pc_write,
    input logic      [   WARP_W-1:0]                pc_write_warp,
    input logic      [NUM_LANES-1:0]                pc_write_lanes,
    input logic      [NUM_LANES-1:0][     PC_W-1:0] pc_write_row
);

  localparam logic [SLOT_W-1:0] SLOT_LIMIT = SLOT_W'(64);
  localparam int PASS_W = LANE_W + 1;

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

  // The rotation does not depend on the request's mask or barrier
  logic unused_request;
  assign unused_request = ^{i_ctrl.mask, i_ctrl.barrier};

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

  logic [NUM_WARPS-1:0]           yield_r;
  logic [NUM_WARPS-1:0][PC_W-1:0] yield_pc_r;
  logic [NUM_WARPS-1:0]           open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yield_r    <= '0;
      yield_pc_r <= '0;
      open_r     <= '0;
    end else begin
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

  // Election by the rule, on the row the group stage holds
  logic [   LANE_W-1:0] last;
  logic [NUM_LANES-1:0] moved;
  logic [NUM_LANES-1:0] candidates;
  logic [NUM_LANES-1:0] same_pc;
  logic                 passed_over;

  assign last = elected_r[group_warp];

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      moved[l]   = group_pool[l] && (group_row[l] != yield_pc_r[group_warp]);
      same_pc[l] = group_pool[l] && (group_row[l] == group_row[elect_elected]);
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
  logic [NUM_LANES-1:0]                          row_known;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_known_r <= '0;
    end else begin
      if (pc_write) begin
        shadow_known_r[pc_write_warp] <= shadow_known_r[pc_write_warp] | pc_write_lanes;
      end
      if (i_launch_valid) begin
        shadow_known_r[i_launch_warp] <= '0;
      end
    end
    if (pc_write) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (pc_write_lanes[l]) begin
          shadow_pc_r[pc_write_warp][l] <= pc_write_row[l];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      row_known[l] = shadow_known_r[group_warp][l] && (group_row[l] == shadow_pc_r[group_warp][l]);
    end
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    s_threads_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (active_r[w] | ready_r[w] | parked_r[w] | cta_r[w]) == live_r[w])
    else $error("cws_div_barrier_sva: warp %0d live threads %b not all accounted", w, live_r[w]);

    s_threads_disjoint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((active_r[w] & (ready_r[w] | parked_r[w] | cta_r[w])) | (ready_r[w] & (parked_r[w] | cta_r[w]))
        | (parked_r[w] & cta_r[w])) == '0)
    else $error("cws_div_barrier_sva: warp %0d has a thread in two states", w);

    s_slot_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r[w] == issues_r[w])
    else
      $error(
          "cws_div_barrier_sva: warp %0d slot count %0d after %0d issues",
          w,
          slots_r[w],
          issues_r[w]
      );

    for (genvar t = 0; t < NUM_LANES; t++) begin : g_lane
      s_elect_within :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          group_commit && (group_warp == WARP_W'(w)) && candidates[t] && track_r[w][t]
          && (passes_r[w][t] == PASS_W'(NUM_LANES - 2)) |-> elect_group[t])
      else
        $error(
            "cws_div_barrier_sva: warp %0d thread %0d passed over %0d times", w, t, NUM_LANES - 1
        );
    end
  end

  s_yield_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && req_yield |=> entry_valid && (entry_warp == $past(
      i_ctrl.warp
  )) && entry_yield)
  else $error("cws_div_barrier_sva: group went on after its slot count reached 64");

  s_yield_only_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !req_yield |=> !(entry_valid && entry_yield))
  else $error("cws_div_barrier_sva: group yielded before its slot count reached 64");

  s_continue_no_election :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_commit |-> !open_r[group_warp])
  else $error("cws_div_barrier_sva: group that goes on was regrouped");

  s_pc_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_commit |-> (group_pool & ~row_known) == '0)
  else $error("cws_div_barrier_sva: pc row of warp %0d differs from the pcs written", group_warp);

  s_yield_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_commit && yield_r[group_warp] && (moved != '0) |-> elect_pc != yield_pc_r[group_warp])
  else $error("cws_div_barrier_sva: warp %0d elected the yield pc again", group_warp);

  s_elect_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_commit |-> candidates[elect_elected] && !passed_over)
  else
    $error(
        "cws_div_barrier_sva: warp %0d elected thread %0d, not the first candidate",
        group_warp,
        elect_elected
    );

  s_elect_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_commit |-> (elect_group == same_pc) && (elect_pc == group_row[elect_elected]))
  else
    $error("cws_div_barrier_sva: warp %0d group is not every ready thread at its pc", group_warp);

endmodule

// Every operand is the latest earlier write of its warp in program order
module cws_read_order_sva
  import cws_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic      [     NUM_WARPS-1:0] launch_pulse,
    input logic                           issue_valid,
    input logic      [        COLL_W-1:0] issue_coll,
    input issue_t                         issue,
    input logic                           dispatch_valid,
    input logic      [        COLL_W-1:0] dispatch_coll,
    input issue_t    [NUM_COLLECTORS-1:0] coll_uop,
    input logic                           o_alu_valid,
    input operands_t                      o_alu_operands,
    input logic                           o_fma_valid,
    input operands_t                      o_fma_operands,
    input logic                           o_sfu_valid,
    input logic                           i_sfu_ready,
    input operands_t                      o_sfu_operands,
    input logic                           o_lsu_valid,
    input logic                           i_lsu_ready,
    input operands_t                      o_lsu_operands,
    input logic                           o_mma_valid,
    input logic                           i_mma_ready,
    input operands_t                      o_mma_operands,
    input logic                           i_alu_result_valid,
    input logic      [        WARP_W-1:0] i_alu_result_warp,
    input logic      [         REG_W-1:0] i_alu_result_dst,
    input row_data_t                      i_alu_result_data,
    input logic                           i_fma_result_valid,
    input logic      [        WARP_W-1:0] i_fma_result_warp,
    input logic      [         REG_W-1:0] i_fma_result_dst,
    input row_data_t                      i_fma_result_data,
    input logic                           i_sfu_result_valid,
    input logic                           o_sfu_result_ready,
    input vres_t                          i_sfu_result,
    input row_data_t                      i_sfu_result_data,
    input logic                           i_lsu_result_valid,
    input logic                           o_lsu_result_ready,
    input vres_t                          i_lsu_result,
    input row_data_t                      i_lsu_result_data,
    input logic                           i_mma_result_valid,
    input logic                           o_mma_result_ready,
    input vres_t                          i_mma_result,
    input row_data_t                      i_mma_result_data
);

  localparam int NUM_REGS = 256;
  localparam int ID_W = 32;
  localparam int NUM_PORTS = 5;
  localparam int NUM_RESULTS = 5;
  localparam int PORT_MMA = 4;

  // Port index of a unit: the unit number, with the MMA after the LSU
  function automatic int port_of(input logic [2:0] unit);
    return (unit == UNIT_MMA) ? PORT_MMA : int'(unit);
  endfunction

  typedef logic [ID_W-1:0] id_t;

  // Expected operands of one micro-op
  // A lane is checked when its register was written since launch. Its value
  // is taken at issue when the latest write has returned, and otherwise when
  // that write's result arrives. A source that is not read must arrive as
  // zeros in every lane.
  typedef struct packed {
    logic [NUM_SRCS-1:0]                            zero;
    logic [NUM_SRCS-1:0][NUM_LANES-1:0]             check;
    logic [NUM_SRCS-1:0][NUM_LANES-1:0]             waiting;
    id_t [NUM_SRCS-1:0][NUM_LANES-1:0]              writer;
    logic [NUM_SRCS-1:0][NUM_LANES-1:0][DATA_W-1:0] value;
  } expect_t;

  // Writes per warp, register and lane in program order, and the returned
  // value of the latest one
  logic                                          written_r     [NUM_WARPS][NUM_REGS] [NUM_LANES];
  id_t                                           latest_r      [NUM_WARPS][NUM_REGS] [NUM_LANES];
  logic                                          returned_r    [NUM_WARPS][NUM_REGS] [NUM_LANES];
  logic      [        DATA_W-1:0]                value_r       [NUM_WARPS][NUM_REGS] [NUM_LANES];

  // Writes dispatched and not yet returned
  logic                                          out_r         [NUM_WARPS][NUM_REGS];
  id_t                                           out_id_r      [NUM_WARPS][NUM_REGS];
  logic      [     NUM_LANES-1:0]                out_mask_r    [NUM_WARPS][NUM_REGS];

  id_t                                           next_id_r;
  id_t       [NUM_COLLECTORS-1:0]                coll_id_r;
  expect_t   [NUM_COLLECTORS-1:0]                coll_expect_r;
  expect_t   [     NUM_PORTS-1:0]                port_expect_r;
  logic                                          sfu_wait_r;
  logic                                          lsu_wait_r;
  logic                                          mma_wait_r;

  // Returned results
  logic      [   NUM_RESULTS-1:0]                result_valid;
  logic      [   NUM_RESULTS-1:0][   WARP_W-1:0] result_warp;
  logic      [   NUM_RESULTS-1:0][    REG_W-1:0] result_dst;
  logic      [   NUM_RESULTS-1:0][NUM_LANES-1:0] result_mask;
  row_data_t [   NUM_RESULTS-1:0]                result_data;

  always_comb begin
    result_valid[0] = i_alu_result_valid;
    result_warp[0]  = i_alu_result_warp;
    result_dst[0]   = i_alu_result_dst;
    result_mask[0]  = out_mask_r[i_alu_result_warp][i_alu_result_dst];
    result_data[0]  = i_alu_result_data;
    result_valid[1] = i_fma_result_valid;
    result_warp[1]  = i_fma_result_warp;
    result_dst[1]   = i_fma_result_dst;
    result_mask[1]  = out_mask_r[i_fma_result_warp][i_fma_result_dst];
    result_data[1]  = i_fma_result_data;
    result_valid[2] = i_sfu_result_valid && o_sfu_result_ready && i_sfu_result.dst_en;
    result_warp[2]  = i_sfu_result.warp;
    result_dst[2]   = i_sfu_result.dst;
    result_mask[2]  = i_sfu_result.mask;
    result_data[2]  = i_sfu_result_data;
    result_valid[3] = i_lsu_result_valid && o_lsu_result_ready && i_lsu_result.dst_en;
    result_warp[3]  = i_lsu_result.warp;
    result_dst[3]   = i_lsu_result.dst;
    result_mask[3]  = i_lsu_result.mask;
    result_data[3]  = i_lsu_result_data;
    result_valid[4] = i_mma_result_valid && o_mma_result_ready && i_mma_result.dst_en;
    result_warp[4]  = i_mma_result.warp;
    result_dst[4]   = i_mma_result.dst;
    result_mask[4]  = i_mma_result.mask;
    result_data[4]  = i_mma_result_data;
  end

  // Expected operands at issue
  expect_t issue_expect;

  always_comb begin
    issue_expect = '0;
    for (int k = 0; k < NUM_SRCS; k++) begin
      issue_expect.zero[k] = !issue.entry.src[k].read;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (issue.entry.src[k].read && written_r[issue.warp][issue.entry.src[k].reg_num][l]) begin
          issue_expect.check[k][l]   = 1'b1;
          issue_expect.writer[k][l]  = latest_r[issue.warp][issue.entry.src[k].reg_num][l];
          issue_expect.waiting[k][l] = !returned_r[issue.warp][issue.entry.src[k].reg_num][l];
          issue_expect.value[k][l]   = value_r[issue.warp][issue.entry.src[k].reg_num][l];
        end
      end
    end
  end

  // Results resolve the operands that wait for them
  function automatic expect_t resolve(input expect_t operand, input logic [NUM_RESULTS-1:0] valid,
                                      input id_t [NUM_RESULTS-1:0] writer,
                                      input logic [NUM_RESULTS-1:0][NUM_LANES-1:0] mask,
                                      input row_data_t [NUM_RESULTS-1:0] data);
    for (int u = 0; u < NUM_RESULTS; u++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (valid[u] && mask[u][l] && operand.waiting[k][l] && (operand.writer[k][l] == writer[u])) begin
            operand.waiting[k][l] = 1'b0;
            operand.value[k][l]   = data[u][l];
          end
        end
      end
    end
    return operand;
  endfunction

  id_t [NUM_RESULTS-1:0] result_writer;

  always_comb begin
    for (int u = 0; u < NUM_RESULTS; u++) begin
      result_writer[u] = out_id_r[result_warp[u]][result_dst[u]];
    end
  end

  // Dispatch pick
  logic              pick_writes;
  logic [ REG_W-1:0] pick_dst;
  logic [WARP_W-1:0] pick_warp;
  logic [       2:0] pick_unit;

  assign pick_unit   = coll_uop[dispatch_coll].entry.unit;
  assign pick_warp   = coll_uop[dispatch_coll].warp;
  assign pick_dst    = coll_uop[dispatch_coll].entry.dst.reg_num;
  assign pick_writes = dispatch_valid && coll_uop[dispatch_coll].entry.dst.read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_id_r <= '0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        coll_expect_r[c].check <= '0;
        coll_expect_r[c].zero  <= '0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_expect_r[p].check <= '0;
        port_expect_r[p].zero  <= '0;
      end
      for (int w = 0; w < NUM_WARPS; w++) begin
        for (int r = 0; r < NUM_REGS; r++) begin
          out_r[w][r] <= 1'b0;
          for (int l = 0; l < NUM_LANES; l++) begin
            written_r[w][r][l] <= 1'b0;
          end
        end
      end
    end else begin
      // Launch
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (launch_pulse[w]) begin
          for (int r = 0; r < NUM_REGS; r++) begin
            for (int l = 0; l < NUM_LANES; l++) begin
              written_r[w][r][l] <= 1'b0;
            end
          end
        end
      end

      // Returned results
      for (int u = 0; u < NUM_RESULTS; u++) begin
        if (result_valid[u]) begin
          out_r[result_warp[u]][result_dst[u]] <= 1'b0;
          for (int l = 0; l < NUM_LANES; l++) begin
            if (result_mask[u][l]
                && (latest_r[result_warp[u]][result_dst[u]][l] == result_writer[u])) begin
              returned_r[result_warp[u]][result_dst[u]][l] <= 1'b1;
              value_r[result_warp[u]][result_dst[u]][l]    <= result_data[u][l];
            end
          end
        end
      end
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        coll_expect_r[c] <=
            resolve(coll_expect_r[c], result_valid, result_writer, result_mask, result_data);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_expect_r[p] <=
            resolve(port_expect_r[p], result_valid, result_writer, result_mask, result_data);
      end

      // Issue in program order
      if (issue_valid) begin
        next_id_r <= next_id_r + 1'b1;
        coll_id_r[issue_coll] <= next_id_r;
        coll_expect_r[issue_coll] <= resolve(
            issue_expect, result_valid, result_writer, result_mask, result_data
        );
        if (issue.entry.dst.read) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            if (issue.mask[l]) begin
              written_r[issue.warp][issue.entry.dst.reg_num][l]  <= 1'b1;
              latest_r[issue.warp][issue.entry.dst.reg_num][l]   <= next_id_r;
              returned_r[issue.warp][issue.entry.dst.reg_num][l] <= 1'b0;
            end
          end
        end
      end

      // Dispatch
      if (dispatch_valid && (pick_unit != UNIT_CTRL)) begin
        port_expect_r[port_of(pick_unit)] <= resolve(coll_expect_r[dispatch_coll], result_valid,
                                                     result_writer, result_mask, result_data);
      end
      if (pick_writes) begin
        out_r[pick_warp][pick_dst]      <= 1'b1;
        out_id_r[pick_warp][pick_dst]   <= coll_id_r[dispatch_coll];
        out_mask_r[pick_warp][pick_dst] <= coll_uop[dispatch_coll].mask;
      end
    end
  end

  // Dispatch cycles
  logic      [NUM_PORTS-1:0] port_new;
  operands_t [NUM_PORTS-1:0] port_operands;
  logic      [NUM_PORTS-1:0] port_order_ok;
  logic      [NUM_PORTS-1:0] port_returned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sfu_wait_r <= 1'b0;
      lsu_wait_r <= 1'b0;
      mma_wait_r <= 1'b0;
    end else begin
      sfu_wait_r <= o_sfu_valid && !i_sfu_ready;
      lsu_wait_r <= o_lsu_valid && !i_lsu_ready;
      mma_wait_r <= o_mma_valid && !i_mma_ready;
    end
  end

  assign port_new = {
    o_mma_valid && !mma_wait_r,
    o_lsu_valid && !lsu_wait_r,
    o_sfu_valid && !sfu_wait_r,
    o_fma_valid,
    o_alu_valid
  };
  assign port_operands = {
    o_mma_operands, o_lsu_operands, o_sfu_operands, o_fma_operands, o_alu_operands
  };

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_order_ok[p] = 1'b1;
      port_returned[p] = 1'b1;
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (port_expect_r[p].zero[k] && (port_operands[p][k] != '0)) begin
          port_order_ok[p] = 1'b0;
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          if (port_expect_r[p].check[k][l]) begin
            if (port_expect_r[p].waiting[k][l]) begin
              port_returned[p] = 1'b0;
            end else if (port_operands[p][k][l] != port_expect_r[p].value[k][l]) begin
              port_order_ok[p] = 1'b0;
            end
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    s_read_returned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_new[p] |-> port_returned[p])
    else
      $error(
          "cws_read_order_sva: port %0d dispatched an operand whose latest write has not returned",
          p
      );

    s_read_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_new[p] |-> port_order_ok[p])
    else
      $error("cws_read_order_sva: port %0d operand is not the latest earlier write of its warp", p);
  end

  // One write of a register in flight
  s_write_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_writes && (pick_unit != UNIT_CTRL) |-> !out_r[pick_warp][pick_dst])
  else $error("cws_read_order_sva: warp %0d R%0d written twice in flight", pick_warp, pick_dst);

endmodule

// Collector caps on the collectors themselves, and control micro-ops alone
// in collectors
module cws_caps_sva
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic   [NUM_COLLECTORS-1:0]                i_coll_busy,
    input issue_t [NUM_COLLECTORS-1:0]                i_coll_uop,
    input logic   [     NUM_WARPS-1:0][VAR_OUT_W-1:0] lsu_out_r
);

  localparam int HELD_W = $clog2(NUM_COLLECTORS + 1);

  logic [HELD_W-1:0] sfu_held;
  logic [HELD_W-1:0] lsu_held;
  logic [HELD_W-1:0] mma_held;
  logic [HELD_W+1:0] var_held;

  always_comb begin
    sfu_held = '0;
    lsu_held = '0;
    mma_held = '0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      sfu_held = sfu_held + HELD_W'(i_coll_busy[c] && (i_coll_uop[c].entry.unit == UNIT_SFU));
      lsu_held = lsu_held + HELD_W'(i_coll_busy[c] && (i_coll_uop[c].entry.unit == UNIT_LSU));
      mma_held = mma_held + HELD_W'(i_coll_busy[c] && (i_coll_uop[c].entry.unit == UNIT_MMA));
    end
    var_held = (HELD_W + 2)'(sfu_held) + (HELD_W + 2)'(lsu_held) + (HELD_W + 2)'(mma_held);
  end

  s_unit_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sfu_held <= HELD_W'(UNIT_COLL_CAP)) && (lsu_held <= HELD_W'(UNIT_COLL_CAP))
      && (mma_held <= HELD_W'(UNIT_COLL_CAP)))
  else
    $error(
        "cws_caps_sva: %0d SFU, %0d LSU, %0d MMA micro-ops in collectors",
        sfu_held,
        lsu_held,
        mma_held
    );

  s_var_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_held <= (HELD_W + 2)'(VAR_COLL_CAP))
  else $error("cws_caps_sva: %0d variable-latency micro-ops in collectors", var_held);

  // A collector with a control micro-op shares its warp with no SFU, LSU or
  // MMA micro-op, and a BAR's warp has no LSU micro-op counted in dispatch
  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll
    logic is_ctrl;
    logic waits_lsu;
    logic shares_var;

    always_comb begin
      is_ctrl = i_coll_busy[c] && (i_coll_uop[c].entry.unit == UNIT_CTRL);
      waits_lsu = ctrl_waits_for_lsu(DIVERGENCE, i_coll_uop[c].entry.opcode);
      shares_var = 1'b0;
      for (int d = 0; d < NUM_COLLECTORS; d++) begin
        if ((d != c) && i_coll_busy[d] && (i_coll_uop[d].warp == i_coll_uop[c].warp)
            && ((i_coll_uop[d].entry.unit == UNIT_SFU) || (i_coll_uop[d].entry.unit == UNIT_LSU)
                || (i_coll_uop[d].entry.unit == UNIT_MMA))) begin
          shares_var = 1'b1;
        end
      end
    end

    s_ctrl_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) is_ctrl |-> !shares_var)
    else
      $error(
          "cws_caps_sva: control micro-op in collector %0d shares its warp with an SFU, LSU or MMA micro-op",
          c
      );

    s_ctrl_lsu_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        is_ctrl && waits_lsu |-> lsu_out_r[i_coll_uop[c].warp] == '0)
    else $error("cws_caps_sva: BAR in collector %0d with LSU micro-ops of its warp counted", c);
  end

endmodule

// Result queue bound: a waiting result is taken in the third cycle of its
// offer that begins with a free entry
module cws_result_queue_sva
  import cws_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_sfu_result_valid,
    input logic       o_sfu_result_ready,
    input logic       i_lsu_result_valid,
    input logic       o_lsu_result_ready,
    input logic       i_mma_result_valid,
    input logic       o_mma_result_ready,
    input logic [2:0] count_r
);

  logic [2:0] offer;
  logic [2:0] take;

  assign offer = {i_mma_result_valid, i_lsu_result_valid, i_sfu_result_valid};
  assign take  = offer & {o_mma_result_ready, o_lsu_result_ready, o_sfu_result_ready};

  for (genvar p = 0; p < 3; p++) begin : g_port
    logic [1:0] room_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !offer[p] || take[p]) begin
        room_r <= '0;
      end else if ((count_r != 3'(4)) && (room_r != 2'd3)) begin
        room_r <= room_r + 1'b1;
      end
    end

    s_result_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer[p] && (count_r != 3'(4)) && (room_r == 2'd2) |-> take[p])
    else $error("cws_result_queue_sva: result port %0d passed over with room", p);
  end

endmodule

bind cws_writeback cws_writeback_sva u_writeback_sva (.*);

bind cws_writeback cws_result_queue_sva u_result_queue_sva (.*);

bind cws_dispatch cws_caps_sva #(.DIVERGENCE(DIVERGENCE)) u_caps_sva (.*);

bind cws_scheduler cws_scheduler_sva #(
    .DIVERGENCE(DIVERGENCE)
) u_scheduler_sva (
    .o_issue_warp  (o_issue.warp),
    .o_issue_unit  (o_issue.entry.unit),
    .o_issue_opcode(o_issue.entry.opcode),
    .*
);

bind cws_div_stack cws_div_stack_sva #(
    .IDX_W     (IDX_W),
    .SP_W      (SP_W),
    .RAM_ADDR_W(RAM_ADDR_W)
) u_div_stack_sva (
    .ram_wdata_mask(ram_wdata.mask),
    .*
);

bind cws_rf_bank cws_rf_bank_sva u_rf_bank_sva (.*);

bind cws_collector cws_collector_sva u_collector_sva (.*);

bind cws_bank_arbiter cws_bank_arbiter_sva u_bank_arbiter_sva (.*);

bind cws_top cws_read_grant_sva u_read_grant_sva (
    .slot_pending(u_collector.pending_r),
    .slot_grant  (u_collector.grant),
    .*
);

bind cws_top cws_read_order_sva u_read_order_sva (.*);

// The stack build does not compile the barrier unit
`ifdef CWS_DIV_BARRIER
bind cws_div_barrier cws_div_barrier_sva #(
    .SLOT_W(SLOT_W),
    .LANE_W(LANE_W)
) u_div_barrier_sva (
    .entry_valid   (s1_valid_r),
    .entry_warp    (s1_work_r.warp),
    .entry_yield   (s1_work_r.yield),
    .group_warp    (s4_work_r.warp),
    .group_row     (u_elect.group_row_r),
    .pc_write_warp (s1_work_r.warp),
    .pc_write_lanes(s1_merge_r),
    .pc_write_row  (release_row),
    .*
);
`endif

/* verilator lint_on DECLFILENAME */
