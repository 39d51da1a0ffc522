// Scheduler proof: round-robin issue bound for a warp that stays ready

module cws_scheduler_props
  import cws_pkg::*;
(
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_policy,
    input logic                                            i_launch_valid,
    input logic        [        WARP_W-1:0]                i_launch_warp,
    input logic        [     NUM_WARPS-1:0]                i_can_issue,
    input logic        [     NUM_WARPS-1:0]                i_waiting,
    input logic        [     NUM_WARPS-1:0]                i_head_valid,
    input ibuf_entry_t [     NUM_WARPS-1:0]                i_head,
    input logic        [     NUM_WARPS-1:0]                i_second_valid,
    input ibuf_entry_t [     NUM_WARPS-1:0]                i_second,
    input logic        [     NUM_WARPS-1:0]                i_head_blocked,
    input logic        [     NUM_WARPS-1:0]                i_second_blocked,
    input logic        [     NUM_WARPS-1:0][NUM_LANES-1:0] i_active_mask,
    input logic        [NUM_COLLECTORS-1:0]                i_coll_busy,
    input logic        [NUM_COLLECTORS-1:0]                i_coll_reuse_valid,
    input logic        [NUM_COLLECTORS-1:0][   WARP_W-1:0] i_coll_reuse_warp
);

  localparam int COUNT_W = $clog2(NUM_WARPS + 1);

  logic                issue_valid;
  logic   [COLL_W-1:0] issue_coll;
  issue_t              issue;
  logic                fault_valid;
  logic   [WARP_W-1:0] fault_warp;
  logic   [  PC_W-1:0] fault_pc;
  logic   [       3:0] fault_cause;
  logic                stall_valid;
  logic   [       2:0] stall_cause;

  cws_scheduler u_scheduler (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_policy          (i_policy),
      .i_launch_valid    (i_launch_valid),
      .i_launch_warp     (i_launch_warp),
      .i_can_issue       (i_can_issue),
      .i_waiting         (i_waiting),
      .i_head_valid      (i_head_valid),
      .i_head            (i_head),
      .i_second_valid    (i_second_valid),
      .i_second          (i_second),
      .i_head_blocked    (i_head_blocked),
      .i_second_blocked  (i_second_blocked),
      .i_active_mask     (i_active_mask),
      .i_coll_busy       (i_coll_busy),
      .i_coll_reuse_valid(i_coll_reuse_valid),
      .i_coll_reuse_warp (i_coll_reuse_warp),
      .o_issue_valid     (issue_valid),
      .o_issue_coll      (issue_coll),
      .o_issue           (issue),
      .o_fault_valid     (fault_valid),
      .o_fault_warp      (fault_warp),
      .o_fault_pc        (fault_pc),
      .o_fault_cause     (fault_cause),
      .o_stall_valid     (stall_valid),
      .o_stall_cause     (stall_cause)
  );

  // Reset in the first cycle only, round-robin policy throughout
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    assume (i_policy == POLICY_LRR);
  end

  // Per-warp tracking
  // A warp is ready when it may issue and its head is valid, unblocked and
  // free of faults. From the first ready cycle until it issues, the warp is
  // kept ready, and we count the issue cycles of the other warps.
  logic [NUM_WARPS-1:0] ready;
  logic [NUM_WARPS-1:0] issued;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      ready[w] = i_can_issue[w] && i_head_valid[w] && !i_head_blocked[w]
          && (i_head[w].fault == FAULT_NONE);
      issued[w] = issue_valid && (issue.warp == WARP_W'(w));
    end
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    logic               track_r;
    logic [COUNT_W-1:0] passed_r;
    logic [COUNT_W-1:0] passed;

    assign passed = track_r ? passed_r : '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        track_r  <= 1'b0;
        passed_r <= '0;
      end else if (!ready[w] || issued[w]) begin
        track_r  <= 1'b0;
        passed_r <= '0;
      end else begin
        track_r <= 1'b1;
        if (issue_valid && (passed != COUNT_W'(NUM_WARPS))) begin
          passed_r <= passed + 1'b1;
        end else begin
          passed_r <= passed;
        end
      end
    end

    always_comb begin
      if (track_r) begin
        assume (ready[w]);
      end
    end

    // Among the first NUM_WARPS issue cycles after the warp becomes ready,
    // one is its own
    p_round_robin_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(track_r && (passed_r == COUNT_W'(NUM_WARPS - 1)) && issue_valid) || issued[w]);

    // A ready warp that has waited a cycle issues or lets another warp issue
    // whenever a collector is free
    p_no_idle_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(track_r && (i_coll_busy != '1)) || issue_valid);
  end

endmodule
