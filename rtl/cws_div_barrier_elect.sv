// Group election of the barrier build's divergence unit
//
// We pick the next group of a warp in three pipelined steps, one request in
// each. The candidate step drops the yield pc when another pc is in the
// pool and keeps the candidates after the previously elected thread if
// there are any. The pick step takes the first candidate and muxes out its
// pc, and the group step compares every lane of the pool with that pc. The
// warp's row travels with its request.

module cws_div_barrier_elect
  import cws_pkg::*;
#(
    localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic [NUM_LANES-1:0]           i_pool,
    input  logic                           i_yield,
    input  logic [NUM_LANES-1:0]           i_moved,
    input  logic [   LANE_W-1:0]           i_last,
    input  logic [NUM_LANES-1:0][PC_W-1:0] i_row,
    input  logic [NUM_LANES-1:0]           i_group_pool,
    output logic                           o_valid,
    output logic [NUM_LANES-1:0]           o_group,
    output logic [   LANE_W-1:0]           o_elected,
    output logic [     PC_W-1:0]           o_pc
);

  // Candidate step
  logic [NUM_LANES-1:0]                moved_pool;
  logic [NUM_LANES-1:0]                candidates;
  logic [NUM_LANES-1:0]                after_last;
  logic [NUM_LANES-1:0]                late;
  logic [NUM_LANES-1:0]                search;

  // Pick step
  logic                                pick_valid_r;
  logic [NUM_LANES-1:0]                search_r;
  logic [NUM_LANES-1:0][     PC_W-1:0] pick_row_r;
  logic [NUM_LANES-1:0]                seen;
  logic [NUM_LANES-1:0]                first;
  logic [   LANE_W-1:0]                first_index;
  logic [     PC_W-1:0]                first_pc;
  logic [   LANE_W-1:0][NUM_LANES-1:0] index_lanes;
  logic [     PC_W-1:0][NUM_LANES-1:0] pc_lanes;

  // Group step
  logic                                group_valid_r;
  logic [   LANE_W-1:0]                elected_r;
  logic [     PC_W-1:0]                pc_r;
  logic [NUM_LANES-1:0][     PC_W-1:0] group_row_r;

  // Candidates
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      after_last[l] = (LANE_W'(l) > i_last);
    end
  end

  assign moved_pool = i_pool & i_moved;
  assign candidates = (i_yield && (moved_pool != '0)) ? moved_pool : i_pool;
  assign late = candidates & after_last;
  assign search = (late != '0) ? late : candidates;

  // First candidate in lane order, then its number and pc
  // Both are written as log-depth trees, because synthesis keeps the shape
  // of a plain accumulating loop and gave a 16-gate chain on the pc mux.
  always_comb begin
    seen = search_r << 1;
    for (int span = 1; span < NUM_LANES; span = span * 2) begin
      seen = seen | (seen << span);
    end
  end

  assign first = search_r & ~seen;

  always_comb begin
    for (int b = 0; b < LANE_W; b++) begin
      index_lanes[b] = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        index_lanes[b][l] = first[l] && l[b];
      end
      first_index[b] = |index_lanes[b];
    end
    for (int p = 0; p < PC_W; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        pc_lanes[p][l] = first[l] && pick_row_r[l][p];
      end
      first_pc[p] = |pc_lanes[p];
    end
  end

  // Stage registers
  // The data registers load in every cycle and count only behind a valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r  <= 1'b0;
      group_valid_r <= 1'b0;
    end else begin
      pick_valid_r  <= i_start;
      group_valid_r <= pick_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    search_r    <= search;
    pick_row_r  <= i_row;
    elected_r   <= first_index;
    pc_r        <= first_pc;
    group_row_r <= pick_row_r;
  end

  // Group
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_group[l] = i_group_pool[l] && (group_row_r[l] == pc_r);
    end
  end

  assign o_valid   = group_valid_r;
  assign o_elected = elected_r;
  assign o_pc      = pc_r;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_LANES-1:0] check_pool_r;

  always_ff @(posedge i_clk) begin
    check_pool_r <= i_pool;
  end

  a_start_has_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_pool != '0));

  a_search_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (search != '0) && ((search & ~i_pool) == '0));

  a_one_elected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> $onehot(first));

  a_elected_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> ((first & ~check_pool_r) == '0));

  a_elected_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_group[o_elected]);
`endif

endmodule
