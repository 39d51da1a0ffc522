// Writeback
//
// Fixed-latency results are captured in the cycle their booked slot comes
// due and written one cycle later under the booked lane mask. SFU, LSU and
// MMA results wait in a shared queue and the head is written in any cycle
// with no fixed write, provided its bank has a write-buffer entry that is
// neither used nor booked. The three result readies come from the queue's
// fill level and a rotating priority pointer. Every register write releases
// the scoreboard and the reuse copies, and a per-warp count of micro-ops in
// flight tells the warp table when a draining warp is done.

module cws_writeback
  import cws_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  booking_t                                  i_booking,
    input  logic                                      i_alu_result_valid,
    input  logic         [   WARP_W-1:0]              i_alu_result_warp,
    input  logic         [    REG_W-1:0]              i_alu_result_dst,
    input  row_data_t                                 i_alu_result_data,
    input  logic                                      i_fma_result_valid,
    input  logic         [   WARP_W-1:0]              i_fma_result_warp,
    input  logic         [    REG_W-1:0]              i_fma_result_dst,
    input  row_data_t                                 i_fma_result_data,
    input  logic                                      i_sfu_result_valid,
    output logic                                      o_sfu_result_ready,
    input  vres_t                                     i_sfu_result,
    input  row_data_t                                 i_sfu_result_data,
    input  logic                                      i_lsu_result_valid,
    output logic                                      o_lsu_result_ready,
    input  vres_t                                     i_lsu_result,
    input  row_data_t                                 i_lsu_result_data,
    input  logic                                      i_mma_result_valid,
    output logic                                      o_mma_result_ready,
    input  vres_t                                     i_mma_result,
    input  row_data_t                                 i_mma_result_data,
    input  logic         [NUM_WARPS-1:0][ALLOC_W-1:0] i_alloc_base,
    input  logic         [NUM_BANKS-1:0][        2:0] i_bank_used,
    input  logic         [NUM_BANKS-1:0][        2:0] i_booked,
    output bank_write_t  [NUM_BANKS-1:0]              o_bank_write,
    output row_data_t                                 o_bank_write_data,
    output reg_release_t                              o_release,
    output logic                                      o_booked_write_valid,
    output logic         [   BANK_W-1:0]              o_booked_write_bank,
    output logic                                      o_var_write_valid,
    output logic         [   BANK_W-1:0]              o_var_write_bank,
    output logic                                      o_starve_valid,
    output logic         [   BANK_W-1:0]              o_starve_bank,
    output logic                                      o_lsu_done_valid,
    output logic         [   WARP_W-1:0]              o_lsu_done_warp,
    output logic                                      o_sfu_done_valid,
    output logic         [   WARP_W-1:0]              o_sfu_done_warp,
    output logic                                      o_mma_done_valid,
    output logic         [   WARP_W-1:0]              o_mma_done_warp,
    input  logic                                      i_issue_valid,
    input  logic         [   WARP_W-1:0]              i_issue_warp,
    input  logic                                      i_retire_valid,
    input  logic         [   WARP_W-1:0]              i_retire_warp,
    input  logic                                      i_ctrl_retire_valid,
    input  logic         [   WARP_W-1:0]              i_ctrl_retire_warp,
    output logic         [NUM_WARPS-1:0]              o_warp_quiet
);

  // Variable queue
  localparam int VQ_DEPTH = 4;
  localparam int VQ_PTR_W = $clog2(VQ_DEPTH);
  localparam int VQ_COUNT_W = $clog2(VQ_DEPTH + 1);
  localparam int WAIT_W = $clog2(STARVE_LIMIT + 1);
  localparam int CREDIT_W = 4;

  // Result sources, in the order in which one cycle's results are queued
  localparam int NUM_SOURCES = 3;
  localparam int SRC_SFU = 0;
  localparam int SRC_LSU = 1;
  localparam int SRC_MMA = 2;
  localparam int SRC_W = 2;

  // Micro-ops in flight per warp
  // The count covers collectors, port registers, execution units and the
  // queue. It stays within FLIGHT_BOUND, which is below FLIGHT_MAX:
  //   - at most NUM_COLLECTORS micro-ops wait in collectors,
  //   - dispatch picks one micro-op per cycle, and a fixed-latency one
  //     leaves the count at the latest FMA_LATENCY + 2 cycles after its
  //     pick, so at most that many are between pick and write,
  //   - issue and dispatch hold each warp to VAR_OUT_LIMIT micro-ops of
  //     each of the SFU, LSU and MMA until they leave the queue,
  //   - a control micro-op waits for every other micro-op of its warp to
  //     leave the collectors, and the warp takes no fill behind it, so at
  //     most one is out.
  localparam int FLIGHT_W = 8;
  localparam logic [FLIGHT_W-1:0] FLIGHT_MAX = '1;
  localparam int FLIGHT_BOUND =
      NUM_COLLECTORS + (FMA_LATENCY + 2) + NUM_SOURCES * VAR_OUT_LIMIT + 1;

  if (FLIGHT_BOUND >= 2 ** FLIGHT_W) begin : g_flight_check
    $error("cws_writeback: in-flight bound %0d does not fit %0d bits", FLIGHT_BOUND, FLIGHT_W);
  end

  typedef struct packed {
    logic                 valid;
    logic [WARP_W-1:0]    warp;
    logic [REG_W-1:0]     dst;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [NUM_LANES-1:0] mask;
  } fixed_t;

  typedef struct packed {
    logic [SRC_W-1:0]     source;
    logic [WARP_W-1:0]    warp;
    logic                 dst_en;
    logic [REG_W-1:0]     dst;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [NUM_LANES-1:0] mask;
  } vq_entry_t;

  // Fixed result stage
  fixed_t                                    fixed_r;
  row_data_t                                 fixed_data_r;

  // Queue state
  vq_entry_t [   VQ_DEPTH-1:0]               vq_r;
  row_data_t [   VQ_DEPTH-1:0]               vq_data_r;
  logic      [   VQ_PTR_W-1:0]               head_r;
  logic      [   VQ_PTR_W-1:0]               tail_r;
  logic      [ VQ_COUNT_W-1:0]               count_r;
  logic      [   VQ_PTR_W-1:0]               head_nxt;
  logic      [   VQ_PTR_W-1:0]               tail_nxt;
  logic      [ VQ_COUNT_W-1:0]               count_nxt;
  logic      [NUM_SOURCES-1:0]               prio_r;
  logic      [NUM_SOURCES-1:0]               prio_nxt;
  logic      [     WAIT_W-1:0]               wait_r;
  logic      [     WAIT_W-1:0]               wait_nxt;

  // Queue push and pop
  logic      [NUM_SOURCES-1:0]               offer;
  logic      [NUM_SOURCES-1:0]               ready;
  logic      [NUM_SOURCES-1:0]               push;
  logic      [ VQ_COUNT_W-1:0]               push_count;
  logic      [NUM_SOURCES-1:0][VQ_PTR_W-1:0] slot;
  vq_entry_t [NUM_SOURCES-1:0]               source_entry;
  row_data_t [NUM_SOURCES-1:0]               source_data;
  logic                                      head_valid;
  vq_entry_t                                 head;
  vq_entry_t                                 head_entry_r;
  vq_entry_t                                 head_entry_nxt;
  logic      [     WARP_W-1:0]               release_warp_r;
  logic      [      REG_W-1:0]               release_reg_r;
  logic      [  NUM_BANKS-1:0]               bank_room;
  logic                                      var_write;
  logic                                      pop;

  // In-flight counts
  logic      [  NUM_WARPS-1:0][FLIGHT_W-1:0] flight_r;
  logic      [  NUM_WARPS-1:0][FLIGHT_W-1:0] flight_nxt;
  logic      [  NUM_WARPS-1:0]               quiet_r;
  logic      [  NUM_WARPS-1:0]               flight_inc;
  logic      [  NUM_WARPS-1:0][         2:0] flight_dec;
  (* keep *)
  logic      [  NUM_WARPS-1:0][FLIGHT_W-1:0] flight_up;
  (* keep *)
  logic      [  NUM_WARPS-1:0][FLIGHT_W-1:0] flight_same;
  (* keep *)
  logic      [  NUM_WARPS-1:0]               quiet_up;
  (* keep *)
  logic      [  NUM_WARPS-1:0]               quiet_same;
  logic      [  NUM_WARPS-1:0]               quiet_nxt;

  // Queue entry at push
  // Bank and row are worked out as the result enters, so the head only has
  // to look up its bank's room. The warp's allocation cannot change while
  // it still has a result outstanding.
  function automatic vq_entry_t make_entry(input vres_t result, input logic [SRC_W-1:0] source,
                                           input logic [ALLOC_W-1:0] base);
    vq_entry_t              entry;
    logic      [PHYS_W-1:0] phys;
    phys         = (PHYS_W'(base) << $clog2(ALLOC_STEP)) + PHYS_W'(result.dst);
    entry.source = source;
    entry.warp   = result.warp;
    entry.dst_en = result.dst_en;
    entry.dst    = result.dst;
    entry.bank   = BANK_W'(result.dst + REG_W'(result.warp));
    entry.row    = ROW_W'(phys >> BANK_W);
    entry.mask   = result.mask;
    return entry;
  endfunction

  assign source_entry[SRC_SFU] = make_entry(
      i_sfu_result, SRC_W'(SRC_SFU), i_alloc_base[i_sfu_result.warp]
  );
  assign source_entry[SRC_LSU] = make_entry(
      i_lsu_result, SRC_W'(SRC_LSU), i_alloc_base[i_lsu_result.warp]
  );
  assign source_entry[SRC_MMA] = make_entry(
      i_mma_result, SRC_W'(SRC_MMA), i_alloc_base[i_mma_result.warp]
  );
  assign source_data[SRC_SFU] = i_sfu_result_data;
  assign source_data[SRC_LSU] = i_lsu_result_data;
  assign source_data[SRC_MMA] = i_mma_result_data;
  assign offer = {i_mma_result_valid, i_lsu_result_valid, i_sfu_result_valid};

  // Result ready
  // The source under the priority pointer needs one free entry, the next
  // one in turn two and the last three. The pointer moves on every cycle
  // unless its source waits on a full queue, so every source reaches the
  // front within two cycles with a free entry. The readies read only flops.
  always_comb begin
    logic [VQ_COUNT_W-1:0] free;
    logic [VQ_COUNT_W-1:0] turn;
    free = VQ_COUNT_W'(VQ_DEPTH) - count_r;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (prio_r[s]) begin
        turn = VQ_COUNT_W'(0);
      end else if (prio_r[(s+NUM_SOURCES-1)%NUM_SOURCES]) begin
        turn = VQ_COUNT_W'(1);
      end else begin
        turn = VQ_COUNT_W'(2);
      end
      ready[s] = i_rst_n && (free > turn);
    end
  end

  assign o_sfu_result_ready = ready[SRC_SFU];
  assign o_lsu_result_ready = ready[SRC_LSU];
  assign o_mma_result_ready = ready[SRC_MMA];
  assign push = offer & ready;

  always_comb begin
    push_count = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      slot[s]    = tail_r + VQ_PTR_W'(push_count);
      push_count = push_count + VQ_COUNT_W'(push[s]);
    end
  end

  // Priority pointer
  always_comb begin
    if ((offer & prio_r & ~ready) != '0) begin
      prio_nxt = prio_r;
    end else begin
      prio_nxt = {prio_r[NUM_SOURCES-2:0], prio_r[NUM_SOURCES-1]};
    end
  end

  // Queue head
  // A copy of the head entry is kept in its own register, so the write
  // decision does not wait for the entry select.
  assign head_valid = count_r != '0;
  assign head       = head_entry_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_room[b] = (CREDIT_W'(i_bank_used[b]) + CREDIT_W'(i_booked[b])) < CREDIT_W'(WBUF_ENTRIES);
    end
  end

  // A fixed write owns the bank port in its cycle. A completion without a
  // destination leaves the queue without touching the register file.
  assign var_write = head_valid && head.dst_en && !fixed_r.valid && bank_room[head.bank];
  assign pop = head_valid && (var_write || !head.dst_en);

  // Queue pointers
  always_comb begin
    head_nxt  = pop ? head_r + 1'b1 : head_r;
    tail_nxt  = tail_r + VQ_PTR_W'(push_count);
    count_nxt = count_r + push_count - VQ_COUNT_W'(pop);
  end

  always_comb begin
    head_entry_nxt = vq_r[head_nxt];
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (push[s] && (slot[s] == head_nxt)) begin
        head_entry_nxt = source_entry[s];
      end
    end
  end

  // Head wait
  always_comb begin
    if (!head_valid || pop) begin
      wait_nxt = '0;
    end else if (wait_r != WAIT_W'(STARVE_LIMIT)) begin
      wait_nxt = wait_r + 1'b1;
    end else begin
      wait_nxt = wait_r;
    end
  end

  // In-flight count update
  // The issue is the late input, so both counts and their zero checks are
  // made ahead of it and the issue only selects. The operands carry keep,
  // as the synthesis would otherwise fold the select back into the adder.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      flight_inc[w] = i_issue_valid && (i_issue_warp == WARP_W'(w));
      flight_dec[w] = 3'(i_retire_valid && (i_retire_warp == WARP_W'(w)))
          + 3'(i_ctrl_retire_valid && (i_ctrl_retire_warp == WARP_W'(w)))
          + 3'(fixed_r.valid && (fixed_r.warp == WARP_W'(w)))
          + 3'(pop && (head.warp == WARP_W'(w)));
      flight_same[w] = flight_r[w] - FLIGHT_W'(flight_dec[w]);
      flight_up[w] = flight_r[w] + 1'b1 - FLIGHT_W'(flight_dec[w]);
      quiet_same[w] = flight_same[w] == '0;
      quiet_up[w] = flight_up[w] == '0;
      flight_nxt[w] = flight_inc[w] ? flight_up[w] : flight_same[w];
      quiet_nxt[w] = flight_inc[w] ? quiet_up[w] : quiet_same[w];
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fixed_r        <= '0;
      vq_r           <= '0;
      head_r         <= '0;
      head_entry_r   <= '0;
      release_warp_r <= '0;
      release_reg_r  <= '0;
      tail_r         <= '0;
      count_r        <= '0;
      prio_r         <= NUM_SOURCES'(1 << SRC_SFU);
      wait_r         <= '0;
      flight_r       <= '0;
      quiet_r        <= '1;
    end else begin
      fixed_r.valid <= i_booking.valid;
      fixed_r.warp  <= i_booking.warp;
      fixed_r.dst   <= i_booking.dst;
      fixed_r.bank  <= i_booking.bank;
      fixed_r.row   <= i_booking.row;
      fixed_r.mask  <= i_booking.mask;
      head_r        <= head_nxt;
      head_entry_r  <= head_entry_nxt;
      if (i_booking.valid) begin
        release_warp_r <= i_booking.warp;
        release_reg_r  <= i_booking.dst;
      end else begin
        release_warp_r <= head_entry_nxt.warp;
        release_reg_r  <= head_entry_nxt.dst;
      end
      tail_r   <= tail_nxt;
      count_r  <= count_nxt;
      prio_r   <= prio_nxt;
      wait_r   <= wait_nxt;
      flight_r <= flight_nxt;
      quiet_r  <= quiet_nxt;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (push[s]) begin
          vq_r[slot[s]] <= source_entry[s];
        end
      end
    end
  end

  // Result data
  // Data registers have no reset. The booked slot decides the write, so a
  // result that never came would still be written, and the checks below
  // flag it.
  always_ff @(posedge i_clk) begin
    if (i_booking.valid) begin
      fixed_data_r <= i_booking.fma ? i_fma_result_data : i_alu_result_data;
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (push[s]) begin
        vq_data_r[slot[s]] <= source_data[s];
      end
    end
  end

  // Register-file write
  always_comb begin
    o_bank_write      = '0;
    o_bank_write_data = vq_data_r[head_r];
    if (fixed_r.valid) begin
      o_bank_write[fixed_r.bank].valid = 1'b1;
      o_bank_write[fixed_r.bank].row   = fixed_r.row;
      o_bank_write[fixed_r.bank].mask  = fixed_r.mask;
      o_bank_write_data                = fixed_data_r;
    end else if (var_write) begin
      o_bank_write[head.bank].valid = 1'b1;
      o_bank_write[head.bank].row   = head.row;
      o_bank_write[head.bank].mask  = head.mask;
    end
  end

  // Release
  // The register fields do not wait for the bank room check, which reaches
  // the scoreboard compares late. They are meaningful only with the valid,
  // and they come from registers of their own, chosen between the fixed
  // result and the head a cycle ahead, to keep the scoreboard compares off
  // the head register's other loads.
  assign o_release.valid      = fixed_r.valid || var_write;
  assign o_release.warp       = release_warp_r;
  assign o_release.reg_num    = release_reg_r;

  // Outputs
  assign o_booked_write_valid = fixed_r.valid;
  assign o_booked_write_bank  = fixed_r.bank;
  assign o_var_write_valid    = var_write;
  assign o_var_write_bank     = head.bank;
  assign o_starve_valid       = head_valid && head.dst_en && (wait_r == WAIT_W'(STARVE_LIMIT));
  assign o_starve_bank        = head.bank;
  assign o_lsu_done_valid     = pop && (head.source == SRC_W'(SRC_LSU));
  assign o_lsu_done_warp      = head.warp;
  assign o_sfu_done_valid     = pop && (head.source == SRC_W'(SRC_SFU));
  assign o_sfu_done_warp      = head.warp;
  assign o_mma_done_valid     = pop && (head.source == SRC_W'(SRC_MMA));
  assign o_mma_done_warp      = head.warp;
  assign o_warp_quiet         = quiet_r;

  // Assertions
`ifndef SYNTHESIS
  a_alu_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_booking.valid && !i_booking.fma |->
      i_alu_result_valid
      && (i_alu_result_warp == i_booking.warp)
      && (i_alu_result_dst == i_booking.dst));

  a_fma_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_booking.valid && i_booking.fma |->
      i_fma_result_valid
      && (i_fma_result_warp == i_booking.warp)
      && (i_fma_result_dst == i_booking.dst));

  a_alu_unbooked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alu_result_valid |-> i_booking.valid && !i_booking.fma);

  a_fma_unbooked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fma_result_valid |-> i_booking.valid && i_booking.fma);

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= VQ_COUNT_W'(VQ_DEPTH));

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (VQ_COUNT_W + 1)'(count_r) + (VQ_COUNT_W + 1)'(push_count)
      <= (VQ_COUNT_W + 1)'(VQ_DEPTH));

  a_prio_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(prio_r));

  a_source_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> head.source < SRC_W'(NUM_SOURCES));

  a_head_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_entry_r == vq_r[head_r]);

  a_release_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_release.warp == (fixed_r.valid ? fixed_r.warp : head.warp))
      && (o_release.reg_num == (fixed_r.valid ? fixed_r.dst : head.dst)));

  a_queue_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      VQ_PTR_W'(tail_r - head_r) == VQ_PTR_W'(count_r));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_booked_write_valid, o_var_write_valid}
  ));

  logic [NUM_BANKS-1:0] bank_write_valid;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_write_valid[b] = o_bank_write[b].valid;
    end
  end

  a_write_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      bank_write_valid
  ) && ((bank_write_valid != '0) == (o_booked_write_valid || o_var_write_valid)) &&
      (o_release.valid == (o_booked_write_valid || o_var_write_valid)));

  a_var_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_var_write_valid |->
      CREDIT_W'(i_bank_used[o_var_write_bank]) + CREDIT_W'(i_booked[o_var_write_bank])
      < CREDIT_W'(WBUF_ENTRIES));

  // Starvation bound
  // Once bookings stop, the booked writes are done within FMA_LATENCY + 2
  // cycles and the head's bank then drains an entry within a few more, so
  // twice the wait limit leaves ample margin.
  localparam int STARVE_BOUND = 2 * STARVE_LIMIT;
  logic [$clog2(STARVE_BOUND+1)-1:0] starve_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_starve_valid) begin
      starve_cycles_r <= '0;
    end else if (starve_cycles_r != $bits(starve_cycles_r)'(STARVE_BOUND)) begin
      starve_cycles_r <= starve_cycles_r + 1'b1;
    end
  end

  a_starve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starve_cycles_r != $bits(
      starve_cycles_r
  )'(STARVE_BOUND));

  a_sfu_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sfu_result_valid && !o_sfu_result_ready |=>
      i_sfu_result_valid && (i_sfu_result === $past(
      i_sfu_result
  )));

  a_lsu_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lsu_result_valid && !o_lsu_result_ready |=>
      i_lsu_result_valid && (i_lsu_result === $past(
      i_lsu_result
  )));

  a_mma_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mma_result_valid && !o_mma_result_ready |=>
      i_mma_result_valid && (i_mma_result === $past(
      i_mma_result
  )));

  // Result queue fairness
  // A result that waits counts the cycles of its wait that start with a
  // free entry. The pointer reaches its source within two of them and it is
  // taken in the third.
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source_check
    logic [1:0] passed_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !offer[s] || push[s]) begin
        passed_r <= '0;
      end else if ((count_r != VQ_COUNT_W'(VQ_DEPTH)) && (passed_r != 2'd3)) begin
        passed_r <= passed_r + 1'b1;
      end
    end

    a_result_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer[s] && (count_r != VQ_COUNT_W'(VQ_DEPTH)) && (passed_r == 2'd2) |-> push[s])
    else $error("cws_writeback: result source %0d passed over in three cycles with room", s);
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_check
    a_flight_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (FLIGHT_W + 1)'(flight_r[w]) + (FLIGHT_W + 1)'(flight_inc[w])
        >= (FLIGHT_W + 1)'(flight_dec[w]));

    a_flight_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_inc[w] && (flight_dec[w] == '0) |-> flight_r[w] != FLIGHT_MAX);

    a_flight_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_r[w] <= FLIGHT_W'(FLIGHT_BOUND));

    a_flight_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flight_nxt[w]
        == flight_r[w] + FLIGHT_W'(flight_inc[w]) - FLIGHT_W'(flight_dec[w]));

    a_quiet_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_nxt[w] == (flight_nxt[w] == '0));

    a_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_warp_quiet[w] == (flight_r[w] == '0));
  end
`endif

endmodule
