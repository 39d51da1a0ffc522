// Load-store unit results: every accepted micro-op holds a table entry until
// its one result is taken, and no result comes without an accepted micro-op

module cws_lsu_results_props
  import cws_pkg::WARP_W;
  import cws_pkg::REG_W;
  import cws_pkg::NUM_LANES;
  import cws_pkg::disp_t;
  import cws_pkg::vres_t;
  import cws_lsu_pkg::*;
(
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                                               i_accept,
    input disp_t                                              i_req,
    input logic                                               i_take,
    input vres_t                                              i_result,
    input logic        [               WARP_W-1:0]            i_track_warp,
    input logic        [                REG_W-1:0]            i_track_dst,
    input logic        [          PMT_ENTRIES-1:0]            busy_r,
    input logic        [          PMT_ENTRIES-1:0]            queued_r,
    input lsu_header_t [          PMT_ENTRIES-1:0]            header_r,
    input logic        [          PMT_ENTRIES-1:0][PMT_W-1:0] fifo_r,
    input logic        [                PMT_W-1:0]            fifo_head_r,
    input logic        [                PMT_W-1:0]            fifo_tail_r,
    input logic        [$clog2(PMT_ENTRIES+1)-1:0]            fifo_count_r
);

  localparam int COUNT_W = $clog2(PMT_ENTRIES + 1);
  localparam int FLIGHT_W = COUNT_W + 1;

  // Micro-ops in flight, and the tracked one
  // The unit only carries warp and dst from the request to the result, so
  // we follow one pair and let the issue stage reuse it only after the
  // result that carried it was taken.
  logic                 track_accept;
  logic                 track_take;
  logic [ FLIGHT_W-1:0] flight_r;
  logic                 tracked_r;
  logic                 track_dst_en_r;
  logic [NUM_LANES-1:0] track_mask_r;

  assign track_accept = i_accept && (i_req.warp == i_track_warp) && (i_req.dst == i_track_dst);
  assign track_take   = i_take && (i_result.warp == i_track_warp) && (i_result.dst == i_track_dst);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r  <= '0;
      tracked_r <= 1'b0;
    end else begin
      flight_r <= flight_r + FLIGHT_W'(i_accept) - FLIGHT_W'(i_take);
      if (track_accept) begin
        tracked_r <= 1'b1;
      end else if (track_take) begin
        tracked_r <= 1'b0;
      end
    end
    if (track_accept) begin
      track_dst_en_r <= i_req.dst_en;
      track_mask_r   <= i_req.mask;
    end
  end

  always_comb begin
    if (i_rst_n && track_accept) begin
      assume (!tracked_r);
    end
  end

  // Table state
  logic [PMT_ENTRIES-1:0] tracked_entry;
  logic [PMT_ENTRIES-1:0] in_fifo;
  logic [    COUNT_W-1:0] busy_count;
  logic [    COUNT_W-1:0] tracked_count;
  logic                   fifo_ok;
  logic                   header_ok;

  always_comb begin
    busy_count = '0;
    tracked_count = '0;
    header_ok = 1'b1;
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      tracked_entry[e] = busy_r[e] && (header_r[e].warp == i_track_warp)
          && (header_r[e].dst == i_track_dst);
      busy_count = busy_count + COUNT_W'(busy_r[e]);
      tracked_count = tracked_count + COUNT_W'(tracked_entry[e]);
      if (tracked_entry[e] && ((header_r[e].dst_en != track_dst_en_r)
          || (header_r[e].mask != track_mask_r))) begin
        header_ok = 1'b0;
      end
    end
  end

  // The completion FIFO holds every queued entry once, and only those
  always_comb begin
    in_fifo = '0;
    fifo_ok = (fifo_count_r <= COUNT_W'(PMT_ENTRIES))
        && (fifo_tail_r == PMT_W'((int'(fifo_head_r) + int'(fifo_count_r)) % PMT_ENTRIES));
    for (int j = 0; j < PMT_ENTRIES; j++) begin
      if (COUNT_W'((j + PMT_ENTRIES - int'(fifo_head_r)) % PMT_ENTRIES) < fifo_count_r) begin
        if (in_fifo[fifo_r[j]] || !busy_r[fifo_r[j]] || !queued_r[fifo_r[j]]) begin
          fifo_ok = 1'b0;
        end
        in_fifo[fifo_r[j]] = 1'b1;
      end
    end
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      if (busy_r[e] && queued_r[e] && !in_fifo[e]) begin
        fifo_ok = 1'b0;
      end
    end
  end

  // A result is taken only for a micro-op in flight, and for the tracked
  // one only once, with the header it was dispatched with
  p_result_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_take || (flight_r != '0));

  p_tracked_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !track_take || tracked_r);

  p_tracked_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !track_take || ((i_result.dst_en == track_dst_en_r) && (i_result.mask == track_mask_r)));

  // Every micro-op in flight holds its own entry, and the tracked one
  // exactly one
  p_flight_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r == FLIGHT_W'(busy_count));

  p_tracked_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_count == COUNT_W'(tracked_r));

  p_tracked_entry_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_ok);

  p_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_ok);

`ifdef CWS_LSU_PROOF_COVER
  // The table fills, and the tracked micro-op's result is taken while
  // another micro-op is in flight
  c_table_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) flight_r == FLIGHT_W'(PMT_ENTRIES));

  c_tracked_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) track_take && (flight_r == FLIGHT_W'(2)));
`endif

endmodule
