// Simulation checkers for the matrix-multiply-accumulate unit's proofs, bound into the unit

// The checkers and their bind statements are kept together in one file.
/* verilator lint_off DECLFILENAME */

// One result per accepted micro-op, in acceptance order, none for any other,
// and one at least every sixth cycle while the result port stays ready
// The proof numbers the micro-ops in their masks. Here we keep the accepted
// headers in a queue and compare each taken result with the oldest.
module cws_mma_order_sva
  import cws_pkg::*;
  import cws_mma_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_req_valid,
    input logic                         o_req_ready,
    input logic  [          WARP_W-1:0] i_req_warp,
    input logic                         i_req_dst_en,
    input logic  [           REG_W-1:0] i_req_dst,
    input logic  [       NUM_LANES-1:0] i_req_mask,
    input logic                         o_result_valid,
    input logic                         i_result_ready,
    input vres_t                        o_result,
    input logic  [                 1:0] skid_count_r,
    input logic                         m2_second,
    input logic                         m3_second,
    input logic                         join_valid_r,
    input logic  [MMA_FIFO_COUNT_W-1:0] fifo_count_r
);

  localparam int QUEUE_ENTRIES = 8;
  localparam int QUEUE_W = $clog2(QUEUE_ENTRIES);
  localparam int COUNT_W = QUEUE_W + 1;

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic                 dst_en;
    logic [REG_W-1:0]     dst;
    logic [NUM_LANES-1:0] mask;
  } tag_t;

  tag_t [QUEUE_ENTRIES-1:0] queue_r;
  logic [      QUEUE_W-1:0] head_r;
  logic [      QUEUE_W-1:0] tail_r;
  logic [      COUNT_W-1:0] count_r;
  logic                     accept;
  logic                     take;
  logic                     waiting;
  tag_t                     result_tag;
  logic [      COUNT_W-1:0] held;

  assign accept = i_req_valid && o_req_ready;
  assign take = o_result_valid && i_result_ready;
  assign waiting = (count_r != '0) && i_result_ready && !take;
  assign result_tag = '{o_result.warp, o_result.dst_en, o_result.dst, o_result.mask};
  assign held = COUNT_W'(skid_count_r) + COUNT_W'(m2_second) + COUNT_W'(m3_second)
      + COUNT_W'(join_valid_r) + COUNT_W'(fifo_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + QUEUE_W'(take);
      tail_r  <= tail_r + QUEUE_W'(accept);
      count_r <= count_r + COUNT_W'(accept) - COUNT_W'(take);
    end
    if (i_rst_n && accept) begin
      queue_r[tail_r] <= '{i_req_warp, i_req_dst_en, i_req_dst, i_req_mask};
    end
  end

  a_result_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> ((count_r != '0) && (result_tag == queue_r[head_r])))
  else
    $error(
        "cws_mma_order_sva: result for warp %0d dst %0d is not the oldest of %0d micro-ops out",
        o_result.warp,
        o_result.dst,
        count_r
    );

  a_result_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting [* 5] |=> !waiting)
  else $error("cws_mma_order_sva: no result taken in six cycles of a ready result port");

  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == held)
  else $error("cws_mma_order_sva: %0d micro-ops out, %0d held in the unit", count_r, held);

endmodule

// Result credits and the result FIFO
module cws_mma_credits_sva
  import cws_mma_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        second_pass_r,
    input logic                        m2_second,
    input logic                        m3_second,
    input logic                        join_valid_r,
    input logic [MMA_FIFO_COUNT_W-1:0] fifo_count_r,
    input logic [MMA_FIFO_COUNT_W-1:0] credits_r,
    input logic                        push,
    input logic                        pop
);

  localparam int COUNT_W = MMA_FIFO_COUNT_W;

  logic [COUNT_W-1:0] in_flight;

  assign in_flight = COUNT_W'(second_pass_r) + COUNT_W'(m2_second) + COUNT_W'(m3_second)
      + COUNT_W'(join_valid_r);

  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (credits_r <= COUNT_W'(MMA_FIFO_ENTRIES)) && (credits_r == (in_flight + fifo_count_r)))
  else
    $error(
        "cws_mma_credits_sva: %0d credits, %0d micro-ops in M1 to M4 and %0d in the FIFO",
        credits_r,
        in_flight,
        fifo_count_r
    );

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> ((fifo_count_r < COUNT_W'(MMA_FIFO_ENTRIES)) || pop))
  else $error("cws_mma_credits_sva: row pushed into a full result FIFO");

endmodule

// Nothing after M1 waits
module cws_mma_stall_sva
  import cws_mma_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     m1_valid,
    input logic     second_pass_r,
    input mma_uop_t head,
    input logic     m2_valid_r,
    input logic     m2_pass_r,
    input mma_uop_t m2_uop_r,
    input logic     m3_valid_r,
    input logic     m3_pass_r,
    input mma_uop_t m3_uop_r,
    input logic     join_valid_r,
    input mma_uop_t join_uop_r
);

  a_m2_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m1_valid |=> (m2_valid_r && (m2_pass_r == $past(
      second_pass_r
  )) && (m2_uop_r == $past(
      head
  ))))
  else $error("cws_mma_stall_sva: a pass in M1 is not in M2 on the next cycle");

  a_m3_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m1_valid |-> ##2 (m3_valid_r && (m3_pass_r == $past(
      second_pass_r, 2
  )) && (m3_uop_r == $past(
      head, 2
  ))))
  else $error("cws_mma_stall_sva: a pass in M1 is not in M3 two cycles later");

  a_m4_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m1_valid && second_pass_r) |-> ##3 (join_valid_r && (join_uop_r == $past(
      head, 3
  ))))
  else $error("cws_mma_stall_sva: a row whose pass 1 was in M1 is not in M4 three cycles later");

  a_m2_from_m1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m2_valid_r |-> $past(
      m1_valid && i_rst_n
  ))
  else $error("cws_mma_stall_sva: a pass in M2 that was not in M1");

  a_m3_from_m2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m3_valid_r |-> $past(
      m2_valid_r && i_rst_n
  ))
  else $error("cws_mma_stall_sva: a pass in M3 that was not in M2");

  a_m4_from_m3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_valid_r |-> $past(
      m3_valid_r && m3_pass_r && i_rst_n
  ))
  else $error("cws_mma_stall_sva: a row in M4 without its pass 1 in M3");

endmodule

// The two passes of a micro-op on consecutive cycles
module cws_mma_passes_sva
  import cws_mma_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     start,
    input logic     second_pass_r,
    input logic     head_valid,
    input mma_uop_t head,
    input logic     head_pop,
    input logic     m3_valid_r,
    input logic     m3_pass_r,
    input mma_uop_t m3_uop_r
);

  a_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |=> (second_pass_r && head_valid && $stable(
      head
  )))
  else $error("cws_mma_passes_sva: pass 0 not followed by pass 1 of the same head");

  a_first_before_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_pass_r |-> $past(
      start && i_rst_n
  ))
  else $error("cws_mma_passes_sva: pass 1 without pass 0 on the cycle before");

  a_pop_with_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_pop == second_pass_r)
  else $error("cws_mma_passes_sva: head popped outside its pass 1");

  a_halves_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m3_valid_r && !m3_pass_r) |=> (m3_valid_r && m3_pass_r && $stable(
      m3_uop_r
  )))
  else $error("cws_mma_passes_sva: half row 0 in M3 not followed by half row 1 of its micro-op");

  a_second_half_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (m3_valid_r && m3_pass_r) |-> $past(
      m3_valid_r && !m3_pass_r && i_rst_n
  ))
  else $error("cws_mma_passes_sva: half row 1 in M3 without half row 0 before it");

endmodule

bind cws_mma cws_mma_order_sva u_order_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_req_valid   (i_req_valid),
    .o_req_ready   (o_req_ready),
    .i_req_warp    (i_req.warp),
    .i_req_dst_en  (i_req.dst_en),
    .i_req_dst     (i_req.dst),
    .i_req_mask    (i_req.mask),
    .o_result_valid(o_result_valid),
    .i_result_ready(i_result_ready),
    .o_result      (o_result),
    .skid_count_r  (u_accept.count_r),
    .m2_second     (u_seq.m2_valid_r && u_seq.m2_pass_r),
    .m3_second     (u_seq.m3_valid_r && u_seq.m3_pass_r),
    .join_valid_r  (u_result.join_valid_r),
    .fifo_count_r  (u_result.count_r)
);

bind cws_mma cws_mma_credits_sva u_credits_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .second_pass_r(u_seq.second_pass_r),
    .m2_second    (u_seq.m2_valid_r && u_seq.m2_pass_r),
    .m3_second    (u_seq.m3_valid_r && u_seq.m3_pass_r),
    .join_valid_r (u_result.join_valid_r),
    .fifo_count_r (u_result.count_r),
    .credits_r    (u_seq.credits_r),
    .push         (u_result.push),
    .pop          (u_result.pop)
);

bind cws_mma cws_mma_stall_sva u_stall_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .m1_valid     (u_seq.m1_valid),
    .second_pass_r(u_seq.second_pass_r),
    .head         (head),
    .m2_valid_r   (u_seq.m2_valid_r),
    .m2_pass_r    (u_seq.m2_pass_r),
    .m2_uop_r     (u_seq.m2_uop_r),
    .m3_valid_r   (u_seq.m3_valid_r),
    .m3_pass_r    (u_seq.m3_pass_r),
    .m3_uop_r     (u_seq.m3_uop_r),
    .join_valid_r (u_result.join_valid_r),
    .join_uop_r   (u_result.join_uop_r)
);

bind cws_mma cws_mma_passes_sva u_passes_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .start        (u_seq.start),
    .second_pass_r(u_seq.second_pass_r),
    .head_valid   (head_valid),
    .head         (head),
    .head_pop     (head_pop),
    .m3_valid_r   (u_seq.m3_valid_r),
    .m3_pass_r    (u_seq.m3_pass_r),
    .m3_uop_r     (u_seq.m3_uop_r)
);

/* verilator lint_on DECLFILENAME */
