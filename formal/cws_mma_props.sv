// Matrix-multiply-accumulate unit control checks, one proof picked by a define

module cws_mma_props
  import cws_pkg::NUM_LANES;
  import cws_mma_pkg::*;
(
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    // Port handshakes and acceptance numbers
    input logic                                       i_take,
    input logic        [               NUM_LANES-1:0] i_result_tag,
    input logic        [               NUM_LANES-1:0] i_accepted,
    input logic        [               NUM_LANES-1:0] i_taken,
    input logic                                       i_result_ready,
    // Skid buffer
    input logic        [                         1:0] skid_count_r,
    input mma_uop_t                                   skid_head_r,
    input mma_uop_t                                   skid_tail_r,
    input logic                                       head_pop,
    // Sequencer and tags
    input logic                                       start,
    input logic                                       m1_valid,
    input logic                                       second_pass_r,
    input logic        [        MMA_FIFO_COUNT_W-1:0] credits_r,
    input logic                                       m2_valid_r,
    input logic                                       m2_pass_r,
    input mma_uop_t                                   m2_uop_r,
    input logic                                       m3_valid_r,
    input logic                                       m3_pass_r,
    input mma_uop_t                                   m3_uop_r,
    // Join and result FIFO
    input logic                                       join_valid_r,
    input mma_uop_t                                   join_uop_r,
    input mma_result_t [        MMA_FIFO_ENTRIES-1:0] entry_r,
    input logic        [$clog2(MMA_FIFO_ENTRIES)-1:0] write_ptr_r,
    input logic        [$clog2(MMA_FIFO_ENTRIES)-1:0] read_ptr_r,
    input logic        [        MMA_FIFO_COUNT_W-1:0] fifo_count_r,
    input logic                                       push,
    input logic                                       pop
);

  localparam int PTR_W = $clog2(MMA_FIFO_ENTRIES);
  localparam int COUNT_W = MMA_FIFO_COUNT_W;
  localparam int TAG_W = NUM_LANES;
  localparam int HISTORY = 3;

  // Passes in each stage
  // Pass 1 of a micro-op is counted as the micro-op itself, since its pass
  // 0 is one stage ahead of it.
  logic               m2_first;
  logic               m2_second;
  logic               m3_first;
  logic               m3_second;
  logic [COUNT_W-1:0] in_flight;

  assign m2_first = m2_valid_r && !m2_pass_r;
  assign m2_second = m2_valid_r && m2_pass_r;
  assign m3_first = m3_valid_r && !m3_pass_r;
  assign m3_second = m3_valid_r && m3_pass_r;
  assign in_flight = COUNT_W'(second_pass_r) + COUNT_W'(m2_second) + COUNT_W'(m3_second)
      + COUNT_W'(join_valid_r);

  // M1 history
  logic     [HISTORY-1:0] m1_valid_r;
  logic     [HISTORY-1:0] m1_pass_r;
  mma_uop_t [HISTORY-1:0] m1_uop_r;
  logic                   start_r;
  logic                   start_before_r;
  mma_uop_t               start_uop_r;
  logic                   m3_first_r;
  mma_uop_t               m3_first_uop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r     <= '0;
      start_r        <= 1'b0;
      start_before_r <= 1'b0;
      m3_first_r     <= 1'b0;
    end else begin
      m1_valid_r     <= {m1_valid_r[HISTORY-2:0], m1_valid};
      start_r        <= start;
      start_before_r <= start_r;
      m3_first_r     <= m3_first;
    end
    m1_pass_r      <= {m1_pass_r[HISTORY-2:0], second_pass_r};
    m1_uop_r       <= {m1_uop_r[HISTORY-2:0], skid_head_r};
    start_uop_r    <= skid_head_r;
    m3_first_uop_r <= m3_uop_r;
  end

  // Pipeline shape
  // Pass 0 is one stage ahead of its pass 1 with the same micro-op, and a
  // gap follows every pass 1 in M3, so the join never meets a second row.
  p_skid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_count_r <= 2'(MMA_SKID_ENTRIES));

  p_second_pass_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !second_pass_r || (skid_count_r != '0));

  p_m2_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m2_first == second_pass_r);

  p_m3_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m3_first == m2_second);

  p_join_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(join_valid_r && m3_second));

  p_m2_first_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !m2_first || (m2_uop_r == skid_head_r));

  p_m3_first_uop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !m3_first || (m3_uop_r == m2_uop_r));

`ifndef CWS_MMA_PROOF_PASSES
  // Credits
  // The count is the micro-ops from pass 1 in M1 to M4 plus the FIFO
  // entries, never more than the FIFO holds, so a push always finds room.
  p_fifo_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fifo_count_r <= COUNT_W'(MMA_FIFO_ENTRIES))
      && (write_ptr_r == (read_ptr_r + fifo_count_r[PTR_W-1:0])));

  p_credits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= COUNT_W'(MMA_FIFO_ENTRIES));

  p_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r == (in_flight + fifo_count_r));

  p_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !push || (fifo_count_r < COUNT_W'(MMA_FIFO_ENTRIES)) || pop);
`endif

`ifdef CWS_MMA_PROOF_ORDER
  // Acceptance numbers held in the unit
  // Counted from the FIFO head back, each place holds the next number
  // after the places ahead of it.
  logic [TAG_W-1:0] rank_join;
  logic [TAG_W-1:0] rank_m3;
  logic [TAG_W-1:0] rank_m2;
  logic [TAG_W-1:0] rank_head;
  logic             fifo_tags_ok;

  assign rank_join = TAG_W'(fifo_count_r);
  assign rank_m3   = rank_join + TAG_W'(join_valid_r);
  assign rank_m2   = rank_m3 + TAG_W'(m3_second);
  assign rank_head = rank_m2 + TAG_W'(m2_second);

  always_comb begin
    fifo_tags_ok = 1'b1;
    for (int i = 0; i < MMA_FIFO_ENTRIES; i++) begin
      if ((COUNT_W'(i) < fifo_count_r)
          && (entry_r[PTR_W'(read_ptr_r + PTR_W'(i))].mask != (i_taken + TAG_W'(i)))) begin
        fifo_tags_ok = 1'b0;
      end
    end
  end

  p_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_accepted - i_taken) == (rank_head + TAG_W'(skid_count_r)));

  p_fifo_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_tags_ok);

  p_join_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !join_valid_r || (join_uop_r.mask == (i_taken + rank_join)));

  p_m3_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !m3_second || (m3_uop_r.mask == (i_taken + rank_m3)));

  p_m2_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !m2_second || (m2_uop_r.mask == (i_taken + rank_m2)));

  p_head_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (skid_count_r == '0) || (skid_head_r.mask == (i_taken + rank_head)));

  p_tail_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (skid_count_r != 2'd2) || (skid_tail_r.mask == (skid_head_r.mask + TAG_W'(1))));

  // Results
  // A result is taken only while a micro-op is out, and it carries the
  // number of the oldest one, so each micro-op returns once and in order.
  p_result_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_take || (i_accepted != i_taken));

  p_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_take || (i_result_tag == i_taken));

  // Progress
  // While micro-ops are out and the result port stays ready, a result is
  // taken at least every sixth cycle. A micro-op accepted into an idle unit
  // is the slowest case.
  localparam int WAIT_W = 3;
  localparam int MAX_WAIT = 5;

  logic [WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if ((i_accepted != i_taken) && i_result_ready && !i_take) begin
      wait_r <= wait_r + WAIT_W'(1);
    end else begin
      wait_r <= '0;
    end
  end

  p_result_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r <= WAIT_W'(MAX_WAIT));
`endif

`ifdef CWS_MMA_PROOF_STALL
  // Every pass in M1 is in M2 and M3 on the next two cycles with its
  // micro-op, and a pass 1 in M3 puts the row into M4 on the cycle after
  p_m2_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m2_valid_r == m1_valid_r[0])
      && (!m2_valid_r || ((m2_pass_r == m1_pass_r[0]) && (m2_uop_r == m1_uop_r[0]))));

  p_m3_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m3_valid_r == m1_valid_r[1])
      && (!m3_valid_r || ((m3_pass_r == m1_pass_r[1]) && (m3_uop_r == m1_uop_r[1]))));

  p_m4_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (join_valid_r == (m1_valid_r[2] && m1_pass_r[2]))
      && (!join_valid_r || (join_uop_r == m1_uop_r[2])));
`endif

`ifdef CWS_MMA_PROOF_PASSES
  // Pass 1 runs exactly in the cycle after pass 0, on the same head, and
  // the head leaves the skid buffer with it. The two halves reach the join
  // on consecutive cycles.
  p_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_pass_r == start_r);

  p_second_same_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !second_pass_r || ((skid_count_r != '0) && (skid_head_r == start_uop_r)));

  p_pop_with_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop == second_pass_r);

  p_halves_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m3_second == m3_first_r) && (!m3_second || (m3_uop_r == m3_first_uop_r)));
`endif

`ifdef CWS_MMA_PROOF_COVER
  // The FIFO fills, a result is taken with another micro-op out, and a
  // micro-op starts right behind the one before
  c_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_count_r == COUNT_W'(MMA_FIFO_ENTRIES));

  c_taken_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && ((i_accepted - i_taken) >= TAG_W'(2)));

  c_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start && start_before_r);

`ifdef CWS_MMA_PROOF_ORDER
  c_longest_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wait_r == WAIT_W'(MAX_WAIT));
`endif
`endif

endmodule
