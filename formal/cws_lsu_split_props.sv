// Shared split proof: every accessing lane of a micro-op is served exactly
// once and each access uses at most one word per bank. The assertions are
// the bound checker cws_lsu_split_sva.

module cws_lsu_split_props
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input logic     i_clk,
    input logic     i_uop_valid,
    input lsu_agu_t i_uop
);

  logic                           rst_n;
  logic                           uop_ready;
  logic                           done_valid;
  logic               [PMT_W-1:0] done_entry;
  logic                           result_valid;
  lsu_shared_result_t             result;
  logic                           replay;

  cws_lsu_shared u_shared (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_uop_valid   (i_uop_valid),
      .o_uop_ready   (uop_ready),
      .i_uop         (i_uop),
      .o_done_valid  (done_valid),
      .o_done_entry  (done_entry),
      .o_result_valid(result_valid),
      .o_result      (result),
      .o_replay      (replay)
  );

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Input rules
  // A1 offers only shared micro-ops here, an unknown opcode with no lane
  // left, and holds a micro-op unchanged until the split releases it.
  logic     held_r;
  lsu_agu_t held_uop_r;

  always_ff @(posedge i_clk) begin
    held_r     <= rst_n && i_uop_valid && !uop_ready;
    held_uop_r <= i_uop;
  end

  always_comb begin
    if (i_uop_valid) begin
      assume (i_uop.op.shared);
      assume (i_uop.op.valid || (i_uop.lanes == '0));
    end
    if (held_r) begin
      assume (i_uop_valid && (i_uop == held_uop_r));
    end
  end

`ifdef CWS_PROOF_COVER
  // Reachability: a 4-way conflict, and a replay held by a sub-word merge
  logic [2:0] accesses_r;
  logic       replay_held_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || uop_ready) begin
      accesses_r    <= '0;
      replay_held_r <= 1'b0;
    end else begin
      accesses_r    <= accesses_r + 3'(u_shared.emit);
      replay_held_r <= replay_held_r || (u_shared.started_r && u_shared.hold);
    end
  end

  c_four_way :
  cover property (@(posedge i_clk) disable iff (!rst_n)
      uop_ready && u_shared.emit && (accesses_r == 3'd3));

  c_replay_held :
  cover property (@(posedge i_clk) disable iff (!rst_n) uop_ready && replay_held_r);
`endif

endmodule
