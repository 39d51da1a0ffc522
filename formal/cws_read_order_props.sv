// Read order across the operand path: every operand of a tracked warp and
// register equals the latest earlier write of that warp in program order

module cws_read_order_props
  import cws_pkg::*;
#(
    // Variable-latency micro-ops each unit holds at once
    parameter int VAR_SLOTS   = 2,
    // Register numbers the front end uses: R0 to R(2^REG_SEL_W - 2) and
    // R255, the top code
    parameter int REG_SEL_W   = 3,
    // Warps the front end fills, from warp 0
    parameter int FILL_WARP_W = 1
) (
    input logic                                             i_clk,
    input logic                                             i_uop_valid,
    input logic      [      FILL_WARP_W-1:0]                i_uop_fill_warp,
    input logic      [                  1:0]                i_uop_unit,
    input logic                                             i_uop_dst_en,
    input logic      [        REG_SEL_W-1:0]                i_uop_dst,
    input logic      [         NUM_SRCS-1:0]                i_uop_src_en,
    input logic      [         NUM_SRCS-1:0]                i_uop_reuse,
    input logic      [         NUM_SRCS-1:0][REG_SEL_W-1:0] i_uop_src,
    input logic                                             i_uop_mark,
    input logic                                             i_policy,
    input logic      [        NUM_LANES-1:0]                i_active_mask,
    input row_data_t                                        i_alu_result_data,
    input row_data_t                                        i_fma_result_data,
    input logic                                             i_sfu_ready,
    input logic                                             i_sfu_result_valid,
    input vres_t                                            i_sfu_result,
    input row_data_t                                        i_sfu_result_data,
    input logic      [$clog2(VAR_SLOTS)-1:0]                i_sfu_result_slot,
    input logic                                             i_lsu_ready,
    input logic                                             i_lsu_result_valid,
    input vres_t                                            i_lsu_result,
    input row_data_t                                        i_lsu_result_data,
    input logic      [$clog2(VAR_SLOTS)-1:0]                i_lsu_result_slot,
    input logic                                             i_ctrl_ready
);

  localparam int SLOT_W = $clog2(VAR_SLOTS);
  localparam int NUM_PORTS = 4;

  // Reset in the first cycle only
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Micro-op fill
  // Only the fields on the operand path are free. A register code of all
  // ones is R255.
  logic [WARP_W-1:0] fill_warp;
  uop_t              fill_uop;

  assign fill_warp = WARP_W'(i_uop_fill_warp);

  function automatic logic [REG_W-1:0] register(input logic [REG_SEL_W-1:0] code);
    register = (code == '1) ? ZERO_REG : REG_W'(code);
  endfunction

  always_comb begin
    fill_uop        = '0;
    fill_uop.unit   = 3'(i_uop_unit);
    fill_uop.dst_en = i_uop_dst_en;
    fill_uop.dst    = register(i_uop_dst);
    fill_uop.src_en = i_uop_src_en;
    fill_uop.reuse  = i_uop_reuse;
    fill_uop.imm    = DATA_W'(i_uop_mark);
    for (int k = 0; k < NUM_SRCS; k++) begin
      fill_uop.src[k] = register(i_uop_src[k]);
    end
  end

  // Warps
  // Every warp is active from reset with the allocation base of its own
  // number and one step of registers, so allocations never overlap.
  logic [NUM_WARPS-1:0][ALLOC_W-1:0] alloc_base;
  logic [NUM_WARPS-1:0][ALLOC_W-1:0] alloc_size;
  logic [NUM_WARPS-1:0]              launch_release;
  logic                              launch_release_r;

  always_ff @(posedge i_clk) begin
    launch_release_r <= init_r;
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      alloc_base[w]     = ALLOC_W'(w);
      alloc_size[w]     = ALLOC_W'(1);
      launch_release[w] = launch_release_r;
    end
  end

  // Micro-op buffers
  logic        [NUM_WARPS-1:0] uop_ready;
  logic        [NUM_WARPS-1:0] head_valid;
  ibuf_entry_t [NUM_WARPS-1:0] head_entry;
  logic        [NUM_WARPS-1:0] second_valid;
  ibuf_entry_t [NUM_WARPS-1:0] second_entry;
  logic                        issue_valid;
  logic        [   COLL_W-1:0] issue_coll;
  issue_t                      issue;

  cws_uop_buffer u_uop_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_fill_valid   (i_uop_valid),
      .i_fill_warp    (fill_warp),
      .i_fill_uop     (fill_uop),
      .o_fill_ready   (uop_ready),
      .i_fetch_enable ('1),
      .i_flush        ('0),
      .i_event_release(launch_release),
      .i_alloc_base   (alloc_base),
      .i_alloc_size   (alloc_size),
      .i_pop_valid    (issue_valid),
      .i_pop_warp     (issue.warp),
      .o_head_valid   (head_valid),
      .o_head         (head_entry),
      .o_second_valid (second_valid),
      .o_second       (second_entry)
  );

  // Scoreboard
  logic         [              NUM_WARPS-1:0] head_blocked;
  logic         [              NUM_WARPS-1:0] second_blocked;
  reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0] read_release;
  reg_release_t                               write_release;

  cws_scoreboard u_scoreboard (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_clear         ('0),
      .i_head          (head_entry),
      .i_second        (second_entry),
      .o_head_blocked  (head_blocked),
      .o_second_blocked(second_blocked),
      .i_issue_valid   (issue_valid),
      .i_issue         (issue),
      .i_read_release  (read_release),
      .i_write_release (write_release)
  );

  // Scheduler
  logic [NUM_COLLECTORS-1:0]             coll_busy;
  logic [NUM_COLLECTORS-1:0]             coll_reuse_valid;
  logic [NUM_COLLECTORS-1:0][WARP_W-1:0] coll_reuse_warp;
  logic                                  issue_fault_valid;
  logic [        WARP_W-1:0]             issue_fault_warp;
  logic [          PC_W-1:0]             issue_fault_pc;
  logic [               3:0]             issue_fault_cause;
  logic                                  stall_valid;
  logic [               2:0]             stall_cause;
  logic                                  lsu_done_valid;
  logic [        WARP_W-1:0]             lsu_done_warp;
  logic                                  sfu_done_valid;
  logic [        WARP_W-1:0]             sfu_done_warp;

  cws_scheduler u_scheduler (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_policy          (i_policy),
      .i_launch_valid    (1'b0),
      .i_launch_warp     ('0),
      .i_can_issue       ('1),
      .i_waiting         ('0),
      .i_head_valid      (head_valid),
      .i_head            (head_entry),
      .i_second_valid    (second_valid),
      .i_second          (second_entry),
      .i_head_blocked    (head_blocked),
      .i_second_blocked  (second_blocked),
      .i_active_mask     ({NUM_WARPS{i_active_mask}}),
      .i_coll_busy       (coll_busy),
      .i_coll_reuse_valid(coll_reuse_valid),
      .i_coll_reuse_warp (coll_reuse_warp),
      .i_sfu_done_valid  (sfu_done_valid),
      .i_sfu_done_warp   (sfu_done_warp),
      .i_lsu_done_valid  (lsu_done_valid),
      .i_lsu_done_warp   (lsu_done_warp),
      .o_issue_valid     (issue_valid),
      .o_issue_coll      (issue_coll),
      .o_issue           (issue),
      .o_fault_valid     (issue_fault_valid),
      .o_fault_warp      (issue_fault_warp),
      .o_fault_pc        (issue_fault_pc),
      .o_fault_cause     (issue_fault_cause),
      .o_stall_valid     (stall_valid),
      .o_stall_cause     (stall_cause)
  );

  // Operand collectors
  logic      [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]            coll_older;
  logic      [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            coll_req;
  logic      [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0][ROW_W-1:0] coll_req_row;
  issue_t    [NUM_COLLECTORS-1:0]                                coll_uop;
  logic      [NUM_COLLECTORS-1:0]                                coll_ready;
  operands_t [NUM_COLLECTORS-1:0]                                coll_operands;
  logic      [     NUM_BANKS-1:0]                                read_valid;
  logic      [     NUM_BANKS-1:0][         ROW_W-1:0]            read_row;
  logic      [     NUM_BANKS-1:0][        COLL_W-1:0]            read_coll;
  row_data_t [     NUM_BANKS-1:0]                                bank_data;
  logic      [     NUM_BANKS-1:0]                                drain_urgent;
  logic      [     NUM_BANKS-1:0][               2:0]            bank_used;
  logic                                                          dispatch_valid;
  logic      [        COLL_W-1:0]                                dispatch_coll;

  cws_collector u_collector (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_issue_valid   (issue_valid),
      .i_issue_coll    (issue_coll),
      .i_issue         (issue),
      .o_busy          (coll_busy),
      .o_reuse_valid   (coll_reuse_valid),
      .o_reuse_warp    (coll_reuse_warp),
      .o_older         (coll_older),
      .o_req           (coll_req),
      .o_req_row       (coll_req_row),
      .i_read_valid    (read_valid),
      .i_read_row      (read_row),
      .i_read_coll     (read_coll),
      .i_bank_data     (bank_data),
      .i_write_release (write_release),
      .i_warp_flush    ('0),
      .o_read_release  (read_release),
      .o_uop           (coll_uop),
      .o_ready         (coll_ready),
      .o_operands      (coll_operands),
      .i_dispatch_valid(dispatch_valid),
      .i_dispatch_coll (dispatch_coll)
  );

  // Bank arbiter and banks
  booking_t                         booking;
  logic        [NUM_BANKS-1:0][2:0] booked;
  bank_write_t [NUM_BANKS-1:0]      bank_write;
  row_data_t                        bank_write_data;

  cws_bank_arbiter u_bank_arbiter (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_req         (coll_req),
      .i_req_row     (coll_req_row),
      .i_older       (coll_older),
      .i_drain_urgent(drain_urgent),
      .o_read_valid  (read_valid),
      .o_read_row    (read_row),
      .o_read_coll   (read_coll)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    cws_rf_bank u_rf_bank (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n),
        .i_read_valid  (read_valid[b]),
        .i_read_row    (read_row[b]),
        .o_read_data   (bank_data[b]),
        .i_write       (bank_write[b]),
        .i_write_data  (bank_write_data),
        .i_booked      (booked[b]),
        .o_used        (bank_used[b]),
        .o_drain_urgent(drain_urgent[b])
    );
  end

  // Dispatch
  logic                   alu_valid;
  disp_t                  alu;
  operands_t              alu_operands;
  logic                   fma_valid;
  disp_t                  fma;
  operands_t              fma_operands;
  logic                   sfu_valid;
  disp_t                  sfu;
  operands_t              sfu_operands;
  logic                   lsu_valid;
  disp_t                  lsu;
  operands_t              lsu_operands;
  logic                   ctrl_valid;
  ctrl_req_t              ctrl;
  logic                   booked_write_valid;
  logic      [BANK_W-1:0] booked_write_bank;
  logic                   var_write_valid;
  logic      [BANK_W-1:0] var_write_bank;
  logic                   starve_valid;
  logic      [BANK_W-1:0] starve_bank;
  logic                   retire_valid;
  logic      [WARP_W-1:0] retire_warp;

  cws_dispatch u_dispatch (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_coll_busy         (coll_busy),
      .i_coll_ready        (coll_ready),
      .i_coll_uop          (coll_uop),
      .i_coll_operands     (coll_operands),
      .i_coll_older        (coll_older),
      .o_dispatch_valid    (dispatch_valid),
      .o_dispatch_coll     (dispatch_coll),
      .o_alu_valid         (alu_valid),
      .o_alu               (alu),
      .o_alu_operands      (alu_operands),
      .o_fma_valid         (fma_valid),
      .o_fma               (fma),
      .o_fma_operands      (fma_operands),
      .o_sfu_valid         (sfu_valid),
      .i_sfu_ready         (i_sfu_ready),
      .o_sfu               (sfu),
      .o_sfu_operands      (sfu_operands),
      .o_lsu_valid         (lsu_valid),
      .i_lsu_ready         (i_lsu_ready),
      .o_lsu               (lsu),
      .o_lsu_operands      (lsu_operands),
      .o_ctrl_valid        (ctrl_valid),
      .i_ctrl_ready        (i_ctrl_ready),
      .o_ctrl              (ctrl),
      .o_booking           (booking),
      .o_booked            (booked),
      .i_bank_used         (bank_used),
      .i_booked_write_valid(booked_write_valid),
      .i_booked_write_bank (booked_write_bank),
      .i_var_write_valid   (var_write_valid),
      .i_var_write_bank    (var_write_bank),
      .i_starve_valid      (starve_valid),
      .i_starve_bank       (starve_bank),
      .i_lsu_done_valid    (lsu_done_valid),
      .i_lsu_done_warp     (lsu_done_warp),
      .i_sfu_done_valid    (sfu_done_valid),
      .i_sfu_done_warp     (sfu_done_warp),
      .o_retire_valid      (retire_valid),
      .o_retire_warp       (retire_warp)
  );

  // Writeback
  logic                 alu_result_valid;
  logic [   WARP_W-1:0] alu_result_warp;
  logic [    REG_W-1:0] alu_result_dst;
  logic                 fma_result_valid;
  logic [   WARP_W-1:0] fma_result_warp;
  logic [    REG_W-1:0] fma_result_dst;
  logic                 sfu_result_ready;
  logic                 lsu_result_ready;
  logic [NUM_WARPS-1:0] warp_quiet;

  cws_writeback u_writeback (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_booking           (booking),
      .i_alu_result_valid  (alu_result_valid),
      .i_alu_result_warp   (alu_result_warp),
      .i_alu_result_dst    (alu_result_dst),
      .i_alu_result_data   (i_alu_result_data),
      .i_fma_result_valid  (fma_result_valid),
      .i_fma_result_warp   (fma_result_warp),
      .i_fma_result_dst    (fma_result_dst),
      .i_fma_result_data   (i_fma_result_data),
      .i_sfu_result_valid  (i_sfu_result_valid),
      .o_sfu_result_ready  (sfu_result_ready),
      .i_sfu_result        (i_sfu_result),
      .i_sfu_result_data   (i_sfu_result_data),
      .i_lsu_result_valid  (i_lsu_result_valid),
      .o_lsu_result_ready  (lsu_result_ready),
      .i_lsu_result        (i_lsu_result),
      .i_lsu_result_data   (i_lsu_result_data),
      .i_alloc_base        (alloc_base),
      .i_bank_used         (bank_used),
      .i_booked            (booked),
      .o_bank_write        (bank_write),
      .o_bank_write_data   (bank_write_data),
      .o_release           (write_release),
      .o_booked_write_valid(booked_write_valid),
      .o_booked_write_bank (booked_write_bank),
      .o_var_write_valid   (var_write_valid),
      .o_var_write_bank    (var_write_bank),
      .o_starve_valid      (starve_valid),
      .o_starve_bank       (starve_bank),
      .o_lsu_done_valid    (lsu_done_valid),
      .o_lsu_done_warp     (lsu_done_warp),
      .o_sfu_done_valid    (sfu_done_valid),
      .o_sfu_done_warp     (sfu_done_warp),
      .i_issue_valid       (issue_valid),
      .i_issue_warp        (issue.warp),
      .i_retire_valid      (retire_valid),
      .i_retire_warp       (retire_warp),
      .i_ctrl_retire_valid (ctrl_valid && i_ctrl_ready),
      .i_ctrl_retire_warp  (ctrl.warp),
      .o_warp_quiet        (warp_quiet)
  );

  // Tracked warp, register and write
  // The warp and register are arbitrary constants. Of the warp's writes to
  // the register, the front end marks at most one with bit 0 of the
  // immediate, which the block passes through untouched. The unit returns
  // bit 0 of every lane as 1 for the marked write and 0 for every other
  // write of the tracked register, so a read that returns any other write
  // than the expected one shows the wrong bit for some choice of the mark.
  logic [   WARP_W-1:0] track_warp_r;
  logic [REG_SEL_W-1:0] track_code_r;
  logic [    REG_W-1:0] track_reg_r;

  always_ff @(posedge i_clk) begin
    track_warp_r <= track_warp_r;
    track_code_r <= track_code_r;
  end

  assign track_reg_r = register(track_code_r);

  function automatic logic is_tracked(input logic [WARP_W-1:0] warp, input logic [REG_W-1:0] dst,
                                      input logic [WARP_W-1:0] track_warp,
                                      input logic [REG_W-1:0] track_reg);
    is_tracked = (warp == track_warp) && (dst == track_reg);
  endfunction

  function automatic logic carries_mark(input row_data_t data, input logic mark);
    carries_mark = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (data[l][0] != mark) begin
        carries_mark = 1'b0;
      end
    end
  endfunction

  // Fixed-latency units
  // Each dispatch with a destination returns exactly one result, ALU_LATENCY
  // or FMA_LATENCY cycles after the dispatch cycle.
  typedef struct packed {
    logic                   valid;
    logic [WARP_W-1:0]      warp;
    logic [REG_W-1:0]       dst;
    logic                   mark;
    logic [2*VAR_SLOTS-1:0] older_var;
  } fixed_t;

  fixed_t [ALU_LATENCY-1:0] alu_pipe_r;
  fixed_t [FMA_LATENCY-1:0] fma_pipe_r;
  logic   [2*VAR_SLOTS-1:0] var_out;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      alu_pipe_r <= '0;
      fma_pipe_r <= '0;
    end else begin
      alu_pipe_r[0] <= '{alu_valid && alu.dst_en, alu.warp, alu.dst, alu.imm[0], var_out};
      fma_pipe_r[0] <= '{fma_valid && fma.dst_en, fma.warp, fma.dst, fma.imm[0], var_out};
      for (int i = 1; i < ALU_LATENCY; i++) begin
        alu_pipe_r[i] <= alu_pipe_r[i-1];
      end
      for (int i = 1; i < FMA_LATENCY; i++) begin
        fma_pipe_r[i] <= fma_pipe_r[i-1];
      end
    end
  end

  assign alu_result_valid = alu_pipe_r[ALU_LATENCY-1].valid;
  assign alu_result_warp  = alu_pipe_r[ALU_LATENCY-1].warp;
  assign alu_result_dst   = alu_pipe_r[ALU_LATENCY-1].dst;
  assign fma_result_valid = fma_pipe_r[FMA_LATENCY-1].valid;
  assign fma_result_warp  = fma_pipe_r[FMA_LATENCY-1].warp;
  assign fma_result_dst   = fma_pipe_r[FMA_LATENCY-1].dst;

  // Variable-latency units
  // Each unit keeps the dispatches it has taken in VAR_SLOTS slots and
  // returns one result per slot, in any order, with the dispatch's header.
  typedef struct packed {
    logic                 valid;
    logic [WARP_W-1:0]    warp;
    logic                 dst_en;
    logic [REG_W-1:0]     dst;
    logic [NUM_LANES-1:0] mask;
    logic                 mark;
  } var_t;

  var_t [VAR_SLOTS-1:0] sfu_slot_r;
  var_t [VAR_SLOTS-1:0] lsu_slot_r;
  logic                 sfu_take;
  logic                 lsu_take;
  logic                 sfu_return;
  logic                 lsu_return;
  logic [   SLOT_W-1:0] sfu_free_slot;
  logic [   SLOT_W-1:0] lsu_free_slot;
  logic                 sfu_room;
  logic                 lsu_room;

  assign sfu_take   = sfu_valid && i_sfu_ready;
  assign lsu_take   = lsu_valid && i_lsu_ready;
  assign sfu_return = i_sfu_result_valid && sfu_result_ready;
  assign lsu_return = i_lsu_result_valid && lsu_result_ready;

  always_comb begin
    sfu_room      = 1'b0;
    lsu_room      = 1'b0;
    sfu_free_slot = '0;
    lsu_free_slot = '0;
    for (int s = VAR_SLOTS - 1; s >= 0; s--) begin
      if (!sfu_slot_r[s].valid) begin
        sfu_room      = 1'b1;
        sfu_free_slot = SLOT_W'(s);
      end
      if (!lsu_slot_r[s].valid) begin
        lsu_room      = 1'b1;
        lsu_free_slot = SLOT_W'(s);
      end
    end
    for (int s = 0; s < VAR_SLOTS; s++) begin
      var_out[s]           = sfu_slot_r[s].valid && sfu_slot_r[s].dst_en;
      var_out[VAR_SLOTS+s] = lsu_slot_r[s].valid && lsu_slot_r[s].dst_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sfu_slot_r <= '0;
      lsu_slot_r <= '0;
    end else begin
      if (sfu_return) begin
        sfu_slot_r[i_sfu_result_slot].valid <= 1'b0;
      end
      if (sfu_take) begin
        sfu_slot_r[sfu_free_slot] <= '{1'b1, sfu.warp, sfu.dst_en, sfu.dst, sfu.mask, sfu.imm[0]};
      end
      if (lsu_return) begin
        lsu_slot_r[i_lsu_result_slot].valid <= 1'b0;
      end
      if (lsu_take) begin
        lsu_slot_r[lsu_free_slot] <= '{1'b1, lsu.warp, lsu.dst_en, lsu.dst, lsu.mask, lsu.imm[0]};
      end
    end
  end

  // Held results
  logic                   sfu_result_held_r;
  logic                   lsu_result_held_r;
  vres_t                  sfu_result_r;
  vres_t                  lsu_result_r;
  row_data_t              sfu_result_data_r;
  row_data_t              lsu_result_data_r;
  logic      [SLOT_W-1:0] sfu_result_slot_r;
  logic      [SLOT_W-1:0] lsu_result_slot_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sfu_result_held_r <= 1'b0;
      lsu_result_held_r <= 1'b0;
    end else begin
      sfu_result_held_r <= i_sfu_result_valid && !sfu_result_ready;
      lsu_result_held_r <= i_lsu_result_valid && !lsu_result_ready;
    end
    sfu_result_r      <= i_sfu_result;
    lsu_result_r      <= i_lsu_result;
    sfu_result_data_r <= i_sfu_result_data;
    lsu_result_data_r <= i_lsu_result_data;
    sfu_result_slot_r <= i_sfu_result_slot;
    lsu_result_slot_r <= i_lsu_result_slot;
  end

  // Mark of the tracked write
  logic track_fill;
  logic mark_used_r;

  assign track_fill = i_uop_valid && (fill_warp == track_warp_r) && uop_ready[track_warp_r];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mark_used_r <= 1'b0;
    end else if (track_fill && fill_uop.imm[0]) begin
      mark_used_r <= 1'b1;
    end
  end

  // Input rules
  var_t  sfu_slot;
  var_t  lsu_slot;
  vres_t sfu_header;
  vres_t lsu_header;
  logic  alu_marked;
  logic  fma_marked;
  logic  sfu_marked;
  logic  lsu_marked;

  always_comb begin
    sfu_slot = sfu_slot_r[i_sfu_result_slot];
    lsu_slot = lsu_slot_r[i_lsu_result_slot];
    sfu_header.warp = sfu_slot.warp;
    sfu_header.dst_en = sfu_slot.dst_en;
    sfu_header.dst = sfu_slot.dst;
    sfu_header.mask = sfu_slot.mask;
    lsu_header.warp = lsu_slot.warp;
    lsu_header.dst_en = lsu_slot.dst_en;
    lsu_header.dst = lsu_slot.dst;
    lsu_header.mask = lsu_slot.mask;
    alu_marked = alu_pipe_r[ALU_LATENCY-1].mark &&
        is_tracked(alu_result_warp, alu_result_dst, track_warp_r, track_reg_r);
    fma_marked = fma_pipe_r[FMA_LATENCY-1].mark &&
        is_tracked(fma_result_warp, fma_result_dst, track_warp_r, track_reg_r);
    sfu_marked = sfu_slot.mark &&
        is_tracked(sfu_slot.warp, sfu_slot.dst, track_warp_r, track_reg_r);
    lsu_marked = lsu_slot.mark &&
        is_tracked(lsu_slot.warp, lsu_slot.dst, track_warp_r, track_reg_r);
  end

  always_comb begin
    assume ((track_code_r != '1) && (track_warp_r < WARP_W'(2 ** FILL_WARP_W)));

    // Front end
    if (i_uop_valid && (fill_warp == track_warp_r) && fill_uop.imm[0]) begin
      assume (!mark_used_r && fill_uop.dst_en && (fill_uop.dst == track_reg_r));
    end

    // Results carry the mark of their micro-op, which is 0 for every
    // result but the marked one
    assume (carries_mark(i_alu_result_data, alu_marked));
    assume (carries_mark(i_fma_result_data, fma_marked));

    // Variable-latency units take a dispatch only with a free slot, return
    // one result per taken dispatch and hold a result until it is taken
    if (sfu_valid && i_sfu_ready) begin
      assume (sfu_room);
    end
    if (lsu_valid && i_lsu_ready) begin
      assume (lsu_room);
    end
    if (i_sfu_result_valid) begin
      assume (sfu_slot.valid && (i_sfu_result == sfu_header));
      assume (carries_mark(i_sfu_result_data, sfu_marked));
    end
    if (i_lsu_result_valid) begin
      assume (lsu_slot.valid && (i_lsu_result == lsu_header));
      assume (carries_mark(i_lsu_result_data, lsu_marked));
    end
    if (sfu_result_held_r) begin
      assume (i_sfu_result_valid && (i_sfu_result_slot == sfu_result_slot_r));
      assume ((i_sfu_result == sfu_result_r) && (i_sfu_result_data == sfu_result_data_r));
    end
    if (lsu_result_held_r) begin
      assume (i_lsu_result_valid && (i_lsu_result_slot == lsu_result_slot_r));
      assume ((i_lsu_result == lsu_result_r) && (i_lsu_result_data == lsu_result_data_r));
    end
  end

  // Program order of the tracked warp
  // The two buffered micro-ops of the warp are mirrored from the fill port
  // and leave at issue.
  typedef struct packed {
    logic                ctrl;
    logic                mark;
    logic                writes;
    logic [NUM_SRCS-1:0] reads;
  } fill_t;

  fill_t [BUF_ENTRIES-1:0] fifo_r;
  logic  [BUF_ENTRIES-1:0] fifo_valid_r;
  fill_t                   fill;
  fill_t                   head;
  fill_t                   issued;
  logic                    track_issue;

  always_comb begin
    fill.ctrl   = fill_uop.unit == UNIT_CTRL;
    fill.mark   = fill_uop.imm[0];
    fill.writes = fill_uop.dst_en && (fill_uop.dst == track_reg_r);
    for (int k = 0; k < NUM_SRCS; k++) begin
      fill.reads[k] = fill_uop.src_en[k] && (fill_uop.src[k] == track_reg_r);
    end

    issued.ctrl   = issue.entry.unit == UNIT_CTRL;
    issued.mark   = issue.entry.imm[0];
    issued.writes = issue.entry.dst.read && (issue.entry.dst.reg_num == track_reg_r);
    for (int k = 0; k < NUM_SRCS; k++) begin
      issued.reads[k] = issue.entry.src[k].read && (issue.entry.src[k].reg_num == track_reg_r);
    end
  end

  assign head = fifo_r[0];
  assign track_issue = issue_valid && (issue.warp == track_warp_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fifo_valid_r <= '0;
    end else if (track_issue) begin
      fifo_valid_r <= {1'b0, fifo_valid_r[1] || track_fill};
      fifo_r[0]    <= fifo_valid_r[1] ? fifo_r[1] : fill;
    end else if (track_fill) begin
      fifo_valid_r <= {fifo_valid_r[0], 1'b1};
      if (fifo_valid_r[0]) begin
        fifo_r[1] <= fill;
      end else begin
        fifo_r[0] <= fill;
      end
    end
  end

  // Latest write of every lane in program order
  // Lanes not yet written are not checked.
  logic [NUM_LANES-1:0] written_r;
  logic [NUM_LANES-1:0] marked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      written_r <= '0;
      marked_r  <= '0;
    end else if (track_issue && head.writes) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (issue.mask[l]) begin
          written_r[l] <= 1'b1;
          marked_r[l]  <= head.mark;
        end
      end
    end
  end

  // Expected operands
  // Taken at issue, before the micro-op's own write, kept with its
  // collector and moved to its port at the dispatch pick. Control micro-ops
  // never reach a port.
  typedef struct packed {
    logic                 track;
    logic [NUM_SRCS-1:0]  reads;
    logic [NUM_LANES-1:0] written;
    logic [NUM_LANES-1:0] marked;
  } expect_t;

  expect_t   [NUM_COLLECTORS-1:0] coll_expect_r;
  expect_t   [     NUM_PORTS-1:0] port_expect_r;
  expect_t                        picked_expect;
  logic      [     NUM_PORTS-1:0] pick_port;
  logic      [     NUM_PORTS-1:0] port_valid;
  operands_t [     NUM_PORTS-1:0] port_operands;

  assign picked_expect = coll_expect_r[dispatch_coll];
  assign port_valid    = {lsu_valid, sfu_valid, fma_valid, alu_valid};
  assign port_operands = {lsu_operands, sfu_operands, fma_operands, alu_operands};

  always_comb begin
    logic [2:0] unit;
    unit = coll_uop[dispatch_coll].entry.unit;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pick_port[p] = dispatch_valid && (unit == 3'(p));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      coll_expect_r <= '0;
      port_expect_r <= '0;
    end else begin
      if (issue_valid) begin
        coll_expect_r[issue_coll] <= '{track_issue && !head.ctrl, head.reads, written_r, marked_r};
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pick_port[p]) begin
          port_expect_r[p] <= picked_expect;
        end
      end
    end
  end

  // Operand check
  logic [NUM_PORTS-1:0] port_order_ok;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_order_ok[p] = 1'b1;
      for (int k = 0; k < NUM_SRCS; k++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (port_valid[p] && port_expect_r[p].track && port_expect_r[p].reads[k]
              && port_expect_r[p].written[l]
              && (port_operands[p][k][l][0] != port_expect_r[p].marked[l])) begin
            port_order_ok[p] = 1'b0;
          end
        end
      end
    end
  end

  // The tracked warp issues its micro-ops in fill order
  p_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !track_issue || (fifo_valid_r[0] && (issued == head)));

  // Read order: every operand of the tracked register is the latest earlier
  // write of the tracked warp in every lane written so far
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    p_read_order :
    assert property (@(posedge i_clk) disable iff (!rst_n) port_order_ok[p]);
  end

`ifdef CWS_PROOF_COVER
  // Depth witness
  // One trace that fills a write buffer, drains it empty, and writes a
  // fixed-latency result while an older variable-latency result is still out.
  logic [NUM_BANKS-1:0] full_seen_r;
  logic [NUM_BANKS-1:0] drained_r;
  logic                 overtaken_r;
  logic                 overtake;

  assign overtake = (alu_result_valid && ((alu_pipe_r[ALU_LATENCY-1].older_var & var_out) != '0))
      || (fma_result_valid && ((fma_pipe_r[FMA_LATENCY-1].older_var & var_out) != '0));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      full_seen_r <= '0;
      drained_r   <= '0;
      overtaken_r <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_used[b] == 3'(WBUF_ENTRIES)) begin
          full_seen_r[b] <= 1'b1;
        end
        if (full_seen_r[b] && (bank_used[b] == '0)) begin
          drained_r[b] <= 1'b1;
        end
      end
      if (overtake) begin
        overtaken_r <= 1'b1;
      end
    end
  end

  c_fill_drain_overtake :
  cover property (@(posedge i_clk) disable iff (!rst_n) (drained_r != '0) && overtaken_r);
`endif

endmodule
