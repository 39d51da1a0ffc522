// Dispatch
//
// In the read cycle we pick the oldest ready collector whose unit can take it
// and load the port register straight from the collector's operand bus, so
// the port is valid in the next cycle. Fixed-latency micro-ops with a
// destination book their writeback slot and a write-buffer credit in the
// destination bank here. LSU and control micro-ops also wait for the older
// micro-ops of their warp, which keeps one warp's memory order across the
// out-of-order dispatch. The scheduler holds a control micro-op at issue
// while its warp has an SFU, LSU or MMA micro-op in a collector or, for a
// BAR, an LSU result outstanding, so here it waits only for older ALU and
// FMA micro-ops. SFU, LSU and MMA micro-ops are counted per warp
// until their results leave the writeback queue, and a warp at the limit
// would hold its next one in the collector, which the issue-side limit
// already prevents.

module cws_dispatch
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic      [NUM_COLLECTORS-1:0]                     i_coll_busy,
    input  logic      [NUM_COLLECTORS-1:0]                     i_coll_ready,
    input  issue_t    [NUM_COLLECTORS-1:0]                     i_coll_uop,
    input  operands_t [NUM_COLLECTORS-1:0]                     i_coll_operands,
    input  logic      [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] i_coll_older,
    output logic                                               o_dispatch_valid,
    output logic      [        COLL_W-1:0]                     o_dispatch_coll,
    output logic      [               2:0]                     o_dispatch_unit,
    output logic                                               o_alu_valid,
    output disp_t                                              o_alu,
    output operands_t                                          o_alu_operands,
    output logic                                               o_fma_valid,
    output disp_t                                              o_fma,
    output operands_t                                          o_fma_operands,
    output logic                                               o_sfu_valid,
    input  logic                                               i_sfu_ready,
    output disp_t                                              o_sfu,
    output operands_t                                          o_sfu_operands,
    output logic                                               o_lsu_valid,
    input  logic                                               i_lsu_ready,
    output disp_t                                              o_lsu,
    output operands_t                                          o_lsu_operands,
    output logic                                               o_mma_valid,
    input  logic                                               i_mma_ready,
    output disp_t                                              o_mma,
    output operands_t                                          o_mma_operands,
    output logic                                               o_ctrl_valid,
    input  logic                                               i_ctrl_ready,
    output ctrl_req_t                                          o_ctrl,
    output booking_t                                           o_booking,
    output logic      [     NUM_BANKS-1:0][               2:0] o_booked,
    input  logic      [     NUM_BANKS-1:0][               2:0] i_bank_used,
    input  logic                                               i_booked_write_valid,
    input  logic      [        BANK_W-1:0]                     i_booked_write_bank,
    input  logic                                               i_var_write_valid,
    input  logic      [        BANK_W-1:0]                     i_var_write_bank,
    input  logic                                               i_starve_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Starvation stops every booking, so the starving bank itself is not needed.
    input  logic      [        BANK_W-1:0]                     i_starve_bank,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                               i_lsu_done_valid,
    input  logic      [        WARP_W-1:0]                     i_lsu_done_warp,
    input  logic                                               i_sfu_done_valid,
    input  logic      [        WARP_W-1:0]                     i_sfu_done_warp,
    input  logic                                               i_mma_done_valid,
    input  logic      [        WARP_W-1:0]                     i_mma_done_warp,
    output logic                                               o_retire_valid,
    output logic      [        WARP_W-1:0]                     o_retire_warp
);

  // Reservation slots
  // Slot k holds the booking for the cycle k cycles from now, so slot 0 is
  // the result arriving in this cycle. A pick in this cycle dispatches in the
  // next one and its result arrives L + 1 cycles from now, which is why the
  // free check reads slot L + 1 and the booking lands in slot L of the
  // shifted register. The top slot is never written and always reads free.
  localparam int RES_DEPTH = FMA_LATENCY + 2;
  localparam int CREDIT_W = 4;

  // Operand select copies
  // Every operand bit of every port loads the pick, so the oldest pick is
  // built once per half row of each source and each copy drives a sixth of
  // the select load. The candidate copies carry dont_touch, which keeps the
  // synthesis from merging the equal picks back into one net, and the rule
  // carries keep so that the copies stop there.
  localparam int HALF_LANES = NUM_LANES / 2;
  localparam int PICK_COPIES = 2 * NUM_SRCS;

  // Outstanding SFU, LSU and MMA micro-ops per warp
  // The scheduler holds a warp at the same limit counted from issue, so this
  // hold never takes effect. It stays as a second guard, because the
  // scoreboard does not hold micro-ops without a destination and the
  // in-flight count in writeback relies on the limit.
  localparam logic [VAR_OUT_W-1:0] VAR_OUT_MAX = VAR_OUT_W'(VAR_OUT_LIMIT);

  // Port registers
  logic                                               alu_valid_r;
  disp_t                                              alu_r;
  operands_t                                          alu_operands_r;
  logic                                               fma_valid_r;
  disp_t                                              fma_r;
  operands_t                                          fma_operands_r;
  logic                                               sfu_valid_r;
  disp_t                                              sfu_r;
  operands_t                                          sfu_operands_r;
  logic                                               lsu_valid_r;
  disp_t                                              lsu_r;
  operands_t                                          lsu_operands_r;
  logic                                               mma_valid_r;
  disp_t                                              mma_r;
  operands_t                                          mma_operands_r;
  logic                                               ctrl_valid_r;
  ctrl_req_t                                          ctrl_r;
  logic                                               retire_valid_r;
  logic      [        WARP_W-1:0]                     retire_warp_r;

  // Booking and ordering state
  booking_t  [     RES_DEPTH-1:0]                     res_r;
  booking_t  [     RES_DEPTH-1:0]                     res_nxt;
  logic      [     NUM_BANKS-1:0][               2:0] booked_r;
  logic      [     NUM_BANKS-1:0][               2:0] booked_nxt;
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] sfu_out_r;
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] sfu_out_nxt;
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] lsu_out_r;
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] lsu_out_nxt;
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] mma_out_r;
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] mma_out_nxt;

  // Per-bank credit and per-warp SFU, LSU and MMA state
  logic      [     NUM_BANKS-1:0]                     credit_ok;
  logic      [     NUM_WARPS-1:0]                     sfu_full;
  logic      [     NUM_WARPS-1:0]                     lsu_none;
  logic      [     NUM_WARPS-1:0]                     lsu_full;
  logic      [     NUM_WARPS-1:0]                     mma_full;
  logic                                               alu_slot_free;
  logic                                               fma_slot_free;
  logic                                               sfu_free;
  logic                                               lsu_free;
  logic                                               mma_free;
  logic                                               ctrl_free;

  // Per-collector decode
  logic      [NUM_COLLECTORS-1:0]                     is_alu;
  logic      [NUM_COLLECTORS-1:0]                     is_fma;
  logic      [NUM_COLLECTORS-1:0]                     is_sfu;
  logic      [NUM_COLLECTORS-1:0]                     is_lsu;
  logic      [NUM_COLLECTORS-1:0]                     is_mma;
  logic      [NUM_COLLECTORS-1:0]                     is_ctrl;
  logic      [NUM_COLLECTORS-1:0]                     has_dst;
  logic      [NUM_COLLECTORS-1:0]                     older_lsu;
  logic      [NUM_COLLECTORS-1:0]                     other_same_warp;
  (* keep *)
  logic      [NUM_COLLECTORS-1:0]                     rule_ok;
  logic      [NUM_COLLECTORS-1:0]                     candidate;
  logic      [NUM_COLLECTORS-1:0]                     pick;

  // Picked micro-op
  logic                                               dispatch;
  logic      [        COLL_W-1:0]                     pick_coll;
  issue_t                                             pick_uop;
  operands_t                                          pick_operands;
  (* dont_touch *)
  logic      [   PICK_COPIES-1:0][NUM_COLLECTORS-1:0] candidate_copy;
  logic      [   PICK_COPIES-1:0][NUM_COLLECTORS-1:0] pick_copy;
  disp_t                                              pick_header;
  logic                                               load_alu;
  logic                                               load_fma;
  logic                                               load_sfu;
  logic                                               load_lsu;
  logic                                               load_mma;
  logic                                               load_ctrl;
  logic                                               book;
  logic                                               retire;
  booking_t                                           book_entry;
  logic      [     NUM_LANES-1:0]                     lane_taken;
  (* keep *)
  logic      [NUM_COLLECTORS-1:0][     NUM_LANES-1:0] coll_taken;

  // Outstanding count update
  logic      [NUM_COLLECTORS-1:0][     NUM_WARPS-1:0] sfu_warp;
  logic      [NUM_COLLECTORS-1:0][     NUM_WARPS-1:0] lsu_warp;
  logic      [NUM_COLLECTORS-1:0][     NUM_WARPS-1:0] mma_warp;
  logic      [     NUM_WARPS-1:0]                     sfu_inc;
  logic      [     NUM_WARPS-1:0]                     lsu_inc;
  logic      [     NUM_WARPS-1:0]                     mma_inc;
  (* keep *)
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] sfu_out_up;
  (* keep *)
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] sfu_out_down;
  (* keep *)
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] lsu_out_up;
  (* keep *)
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] lsu_out_down;
  (* keep *)
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] mma_out_up;
  (* keep *)
  logic      [     NUM_WARPS-1:0][     VAR_OUT_W-1:0] mma_out_down;

  // Bank credits
  // A variable write entering the bank in this cycle is not yet in
  // i_bank_used, so we count it here to keep used plus booked within the
  // buffer size.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [CREDIT_W-1:0] credit_sum;
      credit_sum = CREDIT_W'(i_bank_used[b]) + CREDIT_W'(booked_r[b]);
      if (i_var_write_valid && (i_var_write_bank == BANK_W'(b))) begin
        credit_ok[b] = credit_sum < CREDIT_W'(WBUF_ENTRIES - 1);
      end else begin
        credit_ok[b] = credit_sum < CREDIT_W'(WBUF_ENTRIES);
      end
    end
  end

  // Port and slot availability
  assign alu_slot_free = !res_r[ALU_LATENCY+1].valid;
  assign fma_slot_free = !res_r[FMA_LATENCY+1].valid;
  assign sfu_free      = !sfu_valid_r || i_sfu_ready;
  assign lsu_free      = !lsu_valid_r || i_lsu_ready;
  assign mma_free      = !mma_valid_r || i_mma_ready;
  assign ctrl_free     = !ctrl_valid_r || i_ctrl_ready;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      sfu_full[w] = sfu_out_r[w] == VAR_OUT_MAX;
      lsu_none[w] = lsu_out_r[w] == '0;
      lsu_full[w] = lsu_out_r[w] == VAR_OUT_MAX;
      mma_full[w] = mma_out_r[w] == VAR_OUT_MAX;
    end
  end

  // Unit decode
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      is_alu[c]  = i_coll_uop[c].entry.unit == UNIT_ALU;
      is_fma[c]  = i_coll_uop[c].entry.unit == UNIT_FMA;
      is_sfu[c]  = i_coll_uop[c].entry.unit == UNIT_SFU;
      is_lsu[c]  = i_coll_uop[c].entry.unit == UNIT_LSU;
      is_mma[c]  = i_coll_uop[c].entry.unit == UNIT_MMA;
      is_ctrl[c] = i_coll_uop[c].entry.unit == UNIT_CTRL;
      has_dst[c] = i_coll_uop[c].entry.dst.read;
    end
  end

  // Same-warp ordering
  // Collector age orders one warp's micro-ops, because a warp issues in
  // program order. A control micro-op is always its warp's youngest, so any
  // other collector of the warp holds an older micro-op.
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      older_lsu[c]       = 1'b0;
      other_same_warp[c] = 1'b0;
      for (int d = 0; d < NUM_COLLECTORS; d++) begin
        if ((d != c) && i_coll_busy[d] && (i_coll_uop[d].warp == i_coll_uop[c].warp)) begin
          other_same_warp[c] = 1'b1;
          if (is_lsu[d] && i_coll_older[d][c]) begin
            older_lsu[c] = 1'b1;
          end
        end
      end
    end
  end

  // Unit rules
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      logic [BANK_W-1:0] dst_bank;
      logic [WARP_W-1:0] warp;
      logic              book_ok;
      dst_bank   = i_coll_uop[c].entry.dst.bank;
      warp       = i_coll_uop[c].warp;
      book_ok    = credit_ok[dst_bank] && !i_starve_valid;
      rule_ok[c] = 1'b0;
      if (is_alu[c]) begin
        rule_ok[c] = !has_dst[c] || (alu_slot_free && book_ok);
      end else if (is_fma[c]) begin
        rule_ok[c] = !has_dst[c] || (fma_slot_free && book_ok);
      end else if (is_sfu[c]) begin
        rule_ok[c] = sfu_free && !sfu_full[warp];
      end else if (is_lsu[c]) begin
        rule_ok[c] = lsu_free && !older_lsu[c] && !lsu_full[warp];
      end else if (is_mma[c]) begin
        rule_ok[c] = mma_free && !mma_full[warp];
      end else if (is_ctrl[c]) begin
        rule_ok[c] = ctrl_free && !other_same_warp[c] &&
            (!ctrl_waits_for_lsu(DIVERGENCE, i_coll_uop[c].entry.opcode) || lsu_none[warp]);
      end
      candidate[c] = i_coll_busy[c] && i_coll_ready[c] && rule_ok[c];
    end
  end

  // Oldest candidate
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      pick[c] = candidate[c];
      for (int d = 0; d < NUM_COLLECTORS; d++) begin
        if ((d != c) && candidate[d] && i_coll_older[d][c]) begin
          pick[c] = 1'b0;
        end
      end
    end
  end

  // Picked collector and its operands
  // The select is one-hot, so the multiplexers are AND-OR trees and the
  // arriving bank data only passes the last levels.
  always_comb begin
    dispatch  = 1'b0;
    pick_coll = '0;
    pick_uop  = '0;
    load_alu  = 1'b0;
    load_fma  = 1'b0;
    load_sfu  = 1'b0;
    load_lsu  = 1'b0;
    load_mma  = 1'b0;
    load_ctrl = 1'b0;
    book      = 1'b0;
    retire    = 1'b0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (pick[c]) begin
        dispatch  = 1'b1;
        pick_coll = pick_coll | COLL_W'(c);
        pick_uop  = pick_uop | i_coll_uop[c];
        load_alu  = load_alu | is_alu[c];
        load_fma  = load_fma | is_fma[c];
        load_sfu  = load_sfu | is_sfu[c];
        load_lsu  = load_lsu | is_lsu[c];
        load_mma  = load_mma | is_mma[c];
        load_ctrl = load_ctrl | is_ctrl[c];
        book      = book | ((is_alu[c] || is_fma[c]) && has_dst[c]);
        retire    = retire | ((is_alu[c] || is_fma[c]) && !has_dst[c]);
      end
    end
  end

  assign candidate_copy = {PICK_COPIES{candidate}};

  always_comb begin
    pick_operands = '0;
    for (int k = 0; k < PICK_COPIES; k++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        pick_copy[k][c] = candidate_copy[k][c];
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if ((d != c) && candidate_copy[k][d] && i_coll_older[d][c]) begin
            pick_copy[k][c] = 1'b0;
          end
        end
        if (pick_copy[k][c]) begin
          for (int i = (k % 2) * HALF_LANES; i < (k % 2 + 1) * HALF_LANES; i++) begin
            pick_operands[k/2][i] = pick_operands[k/2][i] | i_coll_operands[c][k/2][i];
          end
        end
      end
    end
  end

  assign o_dispatch_valid = dispatch;
  assign o_dispatch_coll  = pick_coll;
  assign o_dispatch_unit  = pick_uop.entry.unit;

  // Port header
  always_comb begin
    pick_header.warp   = pick_uop.warp;
    pick_header.opcode = pick_uop.entry.opcode;
    pick_header.imm    = pick_uop.entry.imm;
    pick_header.dst_en = pick_uop.entry.dst.read;
    pick_header.dst    = pick_uop.entry.dst.reg_num;
    pick_header.mask   = pick_uop.mask;
    pick_header.pc     = pick_uop.entry.pc;
  end

  // Branch condition
  // With source 0 disabled every lane takes the branch. R255 reads as zero,
  // so a branch on it is taken by no lane. Each collector reduces its own
  // lanes ahead of the pick, so the select is the last step.
  always_comb begin
    lane_taken = '0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int i = 0; i < NUM_LANES; i++) begin
        coll_taken[c][i] = !i_coll_uop[c].entry.src_used[0] || (i_coll_operands[c][0][i] != '0);
      end
      if (pick[c]) begin
        lane_taken = lane_taken | coll_taken[c];
      end
    end
  end

  // Booking
  always_comb begin
    book_entry.valid = 1'b1;
    book_entry.fma   = pick_uop.entry.unit == UNIT_FMA;
    book_entry.warp  = pick_uop.warp;
    book_entry.dst   = pick_uop.entry.dst.reg_num;
    book_entry.bank  = pick_uop.entry.dst.bank;
    book_entry.row   = pick_uop.entry.dst.row;
    book_entry.mask  = pick_uop.mask;
  end

  always_comb begin
    for (int k = 0; k < RES_DEPTH - 1; k++) begin
      res_nxt[k] = res_r[k+1];
    end
    res_nxt[RES_DEPTH-1] = '0;
    if (book) begin
      if (book_entry.fma) begin
        res_nxt[FMA_LATENCY] = book_entry;
      end else begin
        res_nxt[ALU_LATENCY] = book_entry;
      end
    end
  end

  // Booked credits
  // The count drops in the cycle the booked write enters the bank, which is
  // the cycle before the bank counts it as used.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      booked_nxt[b] = booked_r[b];
      if (book && (book_entry.bank == BANK_W'(b))) begin
        booked_nxt[b] = booked_nxt[b] + 3'd1;
      end
      if (i_booked_write_valid && (i_booked_write_bank == BANK_W'(b))) begin
        booked_nxt[b] = booked_nxt[b] - 3'd1;
      end
    end
  end

  // Outstanding SFU, LSU and MMA micro-ops
  // The warp of each collector is decoded ahead of the pick, and the counts
  // plus or minus one are ready before it, so the pick only selects. The
  // synthesis folds a select written this way back ahead of the adders
  // unless the operands carry keep.
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        sfu_warp[c][w] = is_sfu[c] && (i_coll_uop[c].warp == WARP_W'(w));
        lsu_warp[c][w] = is_lsu[c] && (i_coll_uop[c].warp == WARP_W'(w));
        mma_warp[c][w] = is_mma[c] && (i_coll_uop[c].warp == WARP_W'(w));
      end
    end
  end

  always_comb begin
    sfu_inc = '0;
    lsu_inc = '0;
    mma_inc = '0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (pick[c]) begin
        sfu_inc = sfu_inc | sfu_warp[c];
        lsu_inc = lsu_inc | lsu_warp[c];
        mma_inc = mma_inc | mma_warp[c];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (i_sfu_done_valid && (i_sfu_done_warp == WARP_W'(w))) begin
        sfu_out_up[w]   = sfu_out_r[w];
        sfu_out_down[w] = sfu_out_r[w] - 1'b1;
      end else begin
        sfu_out_up[w]   = sfu_out_r[w] + 1'b1;
        sfu_out_down[w] = sfu_out_r[w];
      end
      sfu_out_nxt[w] = sfu_inc[w] ? sfu_out_up[w] : sfu_out_down[w];

      if (i_lsu_done_valid && (i_lsu_done_warp == WARP_W'(w))) begin
        lsu_out_up[w]   = lsu_out_r[w];
        lsu_out_down[w] = lsu_out_r[w] - 1'b1;
      end else begin
        lsu_out_up[w]   = lsu_out_r[w] + 1'b1;
        lsu_out_down[w] = lsu_out_r[w];
      end
      lsu_out_nxt[w] = lsu_inc[w] ? lsu_out_up[w] : lsu_out_down[w];

      if (i_mma_done_valid && (i_mma_done_warp == WARP_W'(w))) begin
        mma_out_up[w]   = mma_out_r[w];
        mma_out_down[w] = mma_out_r[w] - 1'b1;
      end else begin
        mma_out_up[w]   = mma_out_r[w] + 1'b1;
        mma_out_down[w] = mma_out_r[w];
      end
      mma_out_nxt[w] = mma_inc[w] ? mma_out_up[w] : mma_out_down[w];
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_valid_r    <= 1'b0;
      alu_r          <= '0;
      fma_valid_r    <= 1'b0;
      fma_r          <= '0;
      sfu_valid_r    <= 1'b0;
      sfu_r          <= '0;
      lsu_valid_r    <= 1'b0;
      lsu_r          <= '0;
      mma_valid_r    <= 1'b0;
      mma_r          <= '0;
      ctrl_valid_r   <= 1'b0;
      ctrl_r         <= '0;
      retire_valid_r <= 1'b0;
      retire_warp_r  <= '0;
      res_r          <= '0;
      booked_r       <= '0;
      sfu_out_r      <= '0;
      lsu_out_r      <= '0;
      mma_out_r      <= '0;
    end else begin
      alu_valid_r    <= load_alu;
      fma_valid_r    <= load_fma;
      sfu_valid_r    <= load_sfu || (sfu_valid_r && !i_sfu_ready);
      lsu_valid_r    <= load_lsu || (lsu_valid_r && !i_lsu_ready);
      mma_valid_r    <= load_mma || (mma_valid_r && !i_mma_ready);
      ctrl_valid_r   <= load_ctrl || (ctrl_valid_r && !i_ctrl_ready);
      retire_valid_r <= retire;
      retire_warp_r  <= pick_uop.warp;
      res_r          <= res_nxt;
      booked_r       <= booked_nxt;
      sfu_out_r      <= sfu_out_nxt;
      lsu_out_r      <= lsu_out_nxt;
      mma_out_r      <= mma_out_nxt;
      if (load_alu) begin
        alu_r <= pick_header;
      end
      if (load_fma) begin
        fma_r <= pick_header;
      end
      if (load_sfu) begin
        sfu_r <= pick_header;
      end
      if (load_lsu) begin
        lsu_r <= pick_header;
      end
      if (load_mma) begin
        mma_r <= pick_header;
      end
      if (load_ctrl) begin
        ctrl_r.warp    <= pick_uop.warp;
        ctrl_r.opcode  <= pick_uop.entry.opcode;
        ctrl_r.pc      <= pick_uop.entry.pc;
        ctrl_r.target  <= pick_uop.entry.target;
        ctrl_r.barrier <= pick_uop.entry.barrier;
        ctrl_r.mask    <= pick_uop.mask;
        ctrl_r.taken   <= lane_taken;
      end
    end
  end

  // Port operands
  // Operand registers carry data only and have no reset.
  always_ff @(posedge i_clk) begin
    if (load_alu) begin
      alu_operands_r <= pick_operands;
    end
    if (load_fma) begin
      fma_operands_r <= pick_operands;
    end
    if (load_sfu) begin
      sfu_operands_r <= pick_operands;
    end
    if (load_lsu) begin
      lsu_operands_r <= pick_operands;
    end
    if (load_mma) begin
      mma_operands_r <= pick_operands;
    end
  end

  // Outputs
  assign o_alu_valid    = alu_valid_r;
  assign o_alu          = alu_r;
  assign o_alu_operands = alu_operands_r;
  assign o_fma_valid    = fma_valid_r;
  assign o_fma          = fma_r;
  assign o_fma_operands = fma_operands_r;
  assign o_sfu_valid    = sfu_valid_r;
  assign o_sfu          = sfu_r;
  assign o_sfu_operands = sfu_operands_r;
  assign o_lsu_valid    = lsu_valid_r;
  assign o_lsu          = lsu_r;
  assign o_lsu_operands = lsu_operands_r;
  assign o_mma_valid    = mma_valid_r;
  assign o_mma          = mma_r;
  assign o_mma_operands = mma_operands_r;
  assign o_ctrl_valid   = ctrl_valid_r;
  assign o_ctrl         = ctrl_r;
  assign o_booking      = res_r[0];
  assign o_booked       = booked_r;
  assign o_retire_valid = retire_valid_r;
  assign o_retire_warp  = retire_warp_r;

  // Assertions
`ifndef SYNTHESIS
  a_one_dispatch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));

  a_dispatch_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dispatch_valid |-> i_coll_busy[o_dispatch_coll] && i_coll_ready[o_dispatch_coll]);

  a_known_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dispatch_valid |-> load_alu || load_fma || load_sfu || load_lsu || load_mma || load_ctrl);

  a_slot_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      book |-> (book_entry.fma ? !res_r[FMA_LATENCY+1].valid : !res_r[ALU_LATENCY+1].valid));

  a_no_book_starving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_starve_valid |-> !book);

  a_top_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !res_r[RES_DEPTH-1].valid);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (booked_r[b] <= 3'(WBUF_ENTRIES))
        && (CREDIT_W'(booked_r[b]) + CREDIT_W'(i_bank_used[b]) <= CREDIT_W'(WBUF_ENTRIES)));

    a_credit_release :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_booked_write_valid && (i_booked_write_bank == BANK_W'(b)) |-> booked_r[b] != '0);
  end

  a_sfu_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sfu_valid && !i_sfu_ready |=>
      o_sfu_valid && (o_sfu === $past(
      o_sfu
  )) && (o_sfu_operands === $past(
      o_sfu_operands
  )));

  a_lsu_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lsu_valid && !i_lsu_ready |=>
      o_lsu_valid && (o_lsu === $past(
      o_lsu
  )) && (o_lsu_operands === $past(
      o_lsu_operands
  )));

  a_mma_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mma_valid && !i_mma_ready |=>
      o_mma_valid && (o_mma === $past(
      o_mma
  )) && (o_mma_operands === $past(
      o_mma_operands
  )));

  a_ctrl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctrl_valid && !i_ctrl_ready |=> o_ctrl_valid && (o_ctrl === $past(
      o_ctrl
  )));

  a_sfu_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_sfu |-> !sfu_valid_r || i_sfu_ready);

  a_lsu_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_lsu |-> !lsu_valid_r || i_lsu_ready);

  a_mma_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_mma |-> !mma_valid_r || i_mma_ready);

  a_ctrl_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_ctrl |-> !ctrl_valid_r || i_ctrl_ready);

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll_check
    logic older_same_warp_lsu;
    logic any_other_same_warp;
    logic other_same_warp_var;

    always_comb begin
      older_same_warp_lsu = 1'b0;
      any_other_same_warp = 1'b0;
      other_same_warp_var = 1'b0;
      for (int d = 0; d < NUM_COLLECTORS; d++) begin
        if ((d != c) && i_coll_busy[d] && (i_coll_uop[d].warp == i_coll_uop[c].warp)) begin
          any_other_same_warp = 1'b1;
          if (is_sfu[d] || is_lsu[d] || is_mma[d]) begin
            other_same_warp_var = 1'b1;
          end
          if ((i_coll_uop[d].entry.unit == UNIT_LSU) && i_coll_older[d][c]) begin
            older_same_warp_lsu = 1'b1;
          end
        end
      end
    end

    a_known_unit_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_coll_busy[c] |-> is_alu[c] || is_fma[c] || is_sfu[c] || is_lsu[c] || is_mma[c]
        || is_ctrl[c]);

    a_lsu_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick[c] && (i_coll_uop[c].entry.unit == UNIT_LSU) |-> !older_same_warp_lsu);

    a_ctrl_last :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick[c] && (i_coll_uop[c].entry.unit == UNIT_CTRL) |-> !any_other_same_warp);

    a_bar_after_lsu :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pick[c] && (i_coll_uop[c].entry.unit == UNIT_CTRL)
        && ctrl_waits_for_lsu(
        DIVERGENCE, i_coll_uop[c].entry.opcode
    ) |-> lsu_out_r[i_coll_uop[c].warp] == '0);

    // A control micro-op never shares its warp with an SFU, LSU or MMA
    // micro-op in a collector, and a BAR finds its warp's LSU results back.
    a_ctrl_waits_short :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_coll_busy[c] && is_ctrl[c] |-> !other_same_warp_var
        && (!ctrl_waits_for_lsu(
        DIVERGENCE, i_coll_uop[c].entry.opcode
    ) || (lsu_out_r[i_coll_uop[c].warp] == '0)))
    else $error("cws_dispatch: control micro-op in collector %0d waits for a port or memory", c);
  end

  // Branch condition of the picked micro-op
  logic [NUM_LANES-1:0] pick_taken;

  always_comb begin
    for (int i = 0; i < NUM_LANES; i++) begin
      pick_taken[i] = !pick_uop.entry.src_used[0] || (pick_operands[0][i] != '0);
    end
  end

  for (genvar k = 0; k < PICK_COPIES; k++) begin : g_copy_check
    a_pick_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_copy[k] == pick);
  end

  a_lane_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch |-> lane_taken == pick_taken);

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_check
    a_sfu_inc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sfu_inc[w] == (load_sfu && (pick_uop.warp == WARP_W'(w))));

    a_lsu_inc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lsu_inc[w] == (load_lsu && (pick_uop.warp == WARP_W'(w))));

    a_mma_inc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mma_inc[w] == (load_mma && (pick_uop.warp == WARP_W'(w))));

    a_sfu_done_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_sfu_done_valid && (i_sfu_done_warp == WARP_W'(w)) |-> sfu_out_r[w] != '0);

    a_sfu_out_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_sfu && (pick_uop.warp == WARP_W'(w)) |-> sfu_out_r[w] != VAR_OUT_MAX);

    a_lsu_done_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lsu_done_valid && (i_lsu_done_warp == WARP_W'(w)) |-> lsu_out_r[w] != '0);

    a_lsu_out_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_lsu && (pick_uop.warp == WARP_W'(w)) |-> lsu_out_r[w] != VAR_OUT_MAX);

    a_mma_done_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_mma_done_valid && (i_mma_done_warp == WARP_W'(w)) |-> mma_out_r[w] != '0);

    a_mma_out_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        load_mma && (pick_uop.warp == WARP_W'(w)) |-> mma_out_r[w] != VAR_OUT_MAX);

    // Outstanding limit at issue
    // A warp's micro-ops of one unit waiting in collectors, plus those
    // counted here, never pass the limit, so a held micro-op never takes a
    // collector.
    localparam int WAITING_W = $clog2(NUM_COLLECTORS + 1);
    localparam int BOUND_W = VAR_OUT_W + 1;
    logic [WAITING_W-1:0] sfu_waiting;
    logic [WAITING_W-1:0] lsu_waiting;
    logic [WAITING_W-1:0] mma_waiting;

    always_comb begin
      sfu_waiting = '0;
      lsu_waiting = '0;
      mma_waiting = '0;
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        if (i_coll_busy[c] && (i_coll_uop[c].warp == WARP_W'(w))) begin
          sfu_waiting = sfu_waiting + WAITING_W'(is_sfu[c]);
          lsu_waiting = lsu_waiting + WAITING_W'(is_lsu[c]);
          mma_waiting = mma_waiting + WAITING_W'(is_mma[c]);
        end
      end
    end

    a_sfu_collector_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        BOUND_W'(sfu_waiting) + BOUND_W'(sfu_out_r[w]) <= BOUND_W'(VAR_OUT_LIMIT))
    else
      $error(
          "cws_dispatch: warp %0d has %0d SFU micro-ops in collectors and %0d outstanding",
          w,
          sfu_waiting,
          sfu_out_r[w]
      );

    a_lsu_collector_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        BOUND_W'(lsu_waiting) + BOUND_W'(lsu_out_r[w]) <= BOUND_W'(VAR_OUT_LIMIT))
    else
      $error(
          "cws_dispatch: warp %0d has %0d LSU micro-ops in collectors and %0d outstanding",
          w,
          lsu_waiting,
          lsu_out_r[w]
      );

    a_mma_collector_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        BOUND_W'(mma_waiting) + BOUND_W'(mma_out_r[w]) <= BOUND_W'(VAR_OUT_LIMIT))
    else
      $error(
          "cws_dispatch: warp %0d has %0d MMA micro-ops in collectors and %0d outstanding",
          w,
          mma_waiting,
          mma_out_r[w]
      );
  end

  // Collector caps
  // The scheduler holds a micro-op over a cap at issue, so the collectors
  // never hold more than the caps allow.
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
      sfu_held = sfu_held + HELD_W'(i_coll_busy[c] && is_sfu[c]);
      lsu_held = lsu_held + HELD_W'(i_coll_busy[c] && is_lsu[c]);
      mma_held = mma_held + HELD_W'(i_coll_busy[c] && is_mma[c]);
    end
    var_held = (HELD_W + 2)'(sfu_held) + (HELD_W + 2)'(lsu_held) + (HELD_W + 2)'(mma_held);
  end

  a_unit_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sfu_held <= HELD_W'(UNIT_COLL_CAP)) && (lsu_held <= HELD_W'(UNIT_COLL_CAP))
      && (mma_held <= HELD_W'(UNIT_COLL_CAP)))
  else
    $error(
        "cws_dispatch: collectors hold %0d SFU, %0d LSU and %0d MMA micro-ops, over the unit cap",
        sfu_held,
        lsu_held,
        mma_held
    );

  a_var_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) var_held <= (HELD_W + 2)'(VAR_COLL_CAP))
  else
    $error("cws_dispatch: collectors hold %0d variable-latency micro-ops, over the cap", var_held);
`endif

endmodule
