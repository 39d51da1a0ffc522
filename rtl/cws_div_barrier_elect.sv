// Group election of the barrier build's divergence unit
//
// We pick the next group of a warp in three steps. While the ending group's
// pcs are written, we mark the lanes of the new row that are away from the
// yield pc. The candidate step then drops the yield pc when another pc is
// ready and keeps the candidates after the previously elected thread if
// there are any. The pick step takes the first candidate and muxes out its
// pc from the row, which the RAM holds at its output, and the group step
// compares every lane with that pc.

module cws_div_barrier_elect
  import cws_pkg::*;
#(
    localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_prepare,
    input  logic [NUM_LANES-1:0][PC_W-1:0] i_new_row,
    input  logic [     PC_W-1:0]           i_yield_pc,
    input  logic                           i_start,
    input  logic [NUM_LANES-1:0]           i_pool,
    input  logic                           i_yield,
    input  logic [   LANE_W-1:0]           i_last,
    input  logic [NUM_LANES-1:0][PC_W-1:0] i_pc_row,
    output logic                           o_valid,
    output logic [NUM_LANES-1:0]           o_group,
    output logic [   LANE_W-1:0]           o_elected,
    output logic [     PC_W-1:0]           o_pc
);

  // Candidate step
  logic [NUM_LANES-1:0]                moved;
  logic [NUM_LANES-1:0]                moved_r;
  logic [NUM_LANES-1:0]                moved_pool;
  logic [NUM_LANES-1:0]                candidates;
  logic [NUM_LANES-1:0]                after_last;
  logic [NUM_LANES-1:0]                late;
  logic [NUM_LANES-1:0]                search;
  logic                                search_valid_r;
  logic [NUM_LANES-1:0]                search_r;
  logic [NUM_LANES-1:0]                pool_r;

  // Pick step
  logic [NUM_LANES-1:0]                seen;
  logic [NUM_LANES-1:0]                first;
  logic [   LANE_W-1:0]                first_index;
  logic [     PC_W-1:0]                first_pc;
  logic [   LANE_W-1:0][NUM_LANES-1:0] index_lanes;
  logic [     PC_W-1:0][NUM_LANES-1:0] pc_lanes;
  logic                                pick_valid_r;
  logic [   LANE_W-1:0]                elected_r;
  logic [     PC_W-1:0]                pc_r;

  // Lanes away from the yield pc, from the row as it is written
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      moved[l] = (i_new_row[l] != i_yield_pc);
    end
  end

  // Candidates
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      after_last[l] = (LANE_W'(l) > i_last);
    end
  end

  assign moved_pool = i_pool & moved_r;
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
        pc_lanes[p][l] = first[l] && i_pc_row[l][p];
      end
      first_pc[p] = |pc_lanes[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_r <= '0;
      search_valid_r <= 1'b0;
      search_r <= '0;
      pool_r <= '0;
      pick_valid_r <= 1'b0;
      elected_r <= '0;
      pc_r <= '0;
    end else begin
      if (i_prepare) begin
        moved_r <= moved;
      end
      search_valid_r <= i_start;
      if (i_start) begin
        search_r <= search;
        pool_r   <= i_pool;
      end
      pick_valid_r <= search_valid_r;
      if (search_valid_r) begin
        elected_r <= first_index;
        pc_r <= first_pc;
      end
    end
  end

  // Group
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_group[l] = pool_r[l] && (i_pc_row[l] == pc_r);
    end
  end

  assign o_valid   = pick_valid_r;
  assign o_elected = elected_r;
  assign o_pc      = pc_r;

  // Assertions
`ifndef SYNTHESIS
  // Checker copy of the yield pc, to compare the row read for the election
  // with the marks taken from the row that was written
  logic [     PC_W-1:0] check_yield_pc_r;
  logic [NUM_LANES-1:0] check_moved;

  always_ff @(posedge i_clk) begin
    if (i_prepare) begin
      check_yield_pc_r <= i_yield_pc;
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      check_moved[l] = (i_pc_row[l] != check_yield_pc_r);
    end
  end

  a_start_has_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_pool != '0));

  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !search_valid_r && !pick_valid_r);

  a_search_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (search != '0) && ((search & ~i_pool) == '0));

  a_one_elected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) search_valid_r |-> $onehot(first));

  a_moved_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    search_valid_r |-> ((moved_r ^ check_moved) & pool_r) == '0);

  a_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r |-> $stable(i_pc_row));

  a_elected_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_group[o_elected]);
`endif

endmodule
