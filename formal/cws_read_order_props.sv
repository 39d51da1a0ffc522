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
    input logic      [                  2:0]                i_uop_unit,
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
    input logic                                             i_mma_ready,
    input logic                                             i_mma_result_valid,
    input vres_t                                            i_mma_result,
    input row_data_t                                        i_mma_result_data,
    input logic      [$clog2(VAR_SLOTS)-1:0]                i_mma_result_slot,
    input logic                                             i_ctrl_ready,
    input logic      [           WARP_W-1:0]                i_track_warp,
    input logic      [        REG_SEL_W-1:0]                i_track_code
);

  localparam int SLOT_W = $clog2(VAR_SLOTS);
  localparam int NUM_PORTS = 5;
  localparam int PORT_MMA = 4;
  localparam int NUM_VAR = 3;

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
    fill_uop.unit   = i_uop_unit;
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
  logic [NUM_COLLECTORS-1:0][WARP_W-1:0] coll_warp;
  logic [NUM_COLLECTORS-1:0]             coll_var;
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
  logic                                  mma_done_valid;
  logic [        WARP_W-1:0]             mma_done_warp;
  logic                                  dispatch_valid;
  logic [        COLL_W-1:0]             dispatch_coll;
  logic [               2:0]             dispatch_unit;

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
      .i_coll_warp       (coll_warp),
      .i_coll_var        (coll_var),
      .i_coll_reuse_valid(coll_reuse_valid),
      .i_coll_reuse_warp (coll_reuse_warp),
      .i_sfu_done_valid  (sfu_done_valid),
      .i_sfu_done_warp   (sfu_done_warp),
      .i_lsu_done_valid  (lsu_done_valid),
      .i_lsu_done_warp   (lsu_done_warp),
      .i_mma_done_valid  (mma_done_valid),
      .i_mma_done_warp   (mma_done_warp),
      .i_dispatch_valid  (dispatch_valid),
      .i_dispatch_unit   (dispatch_unit),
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
  logic      [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            coll_req_keep;
  issue_t    [NUM_COLLECTORS-1:0]                                coll_uop;
  logic      [NUM_COLLECTORS-1:0]                                coll_ready;
  operands_t [NUM_COLLECTORS-1:0]                                coll_operands;
  logic      [     NUM_BANKS-1:0]                                read_valid;
  logic      [     NUM_BANKS-1:0][         ROW_W-1:0]            read_row;
  logic      [NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            read_grant;
  row_data_t [     NUM_BANKS-1:0]                                bank_data;
  logic      [     NUM_BANKS-1:0]                                drain_urgent;
  logic      [     NUM_BANKS-1:0][               2:0]            bank_used;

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
      .o_req_keep      (coll_req_keep),
      .i_read_grant    (read_grant),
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

  // Collector warps and SFU, LSU or MMA micro-ops, as the top level decodes them
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      coll_warp[c] = coll_uop[c].warp;
      coll_var[c]  = (coll_uop[c].entry.unit == UNIT_SFU) || (coll_uop[c].entry.unit == UNIT_LSU)
          || (coll_uop[c].entry.unit == UNIT_MMA);
    end
  end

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
      .i_req_keep    (coll_req_keep),
      .i_older       (coll_older),
      .i_issue_valid (issue_valid),
      .i_issue_coll  (issue_coll),
      .i_drain_urgent(drain_urgent),
      .o_read_grant  (read_grant),
      .o_read_valid  (read_valid),
      .o_read_row    (read_row)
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
  logic                   mma_valid;
  disp_t                  mma;
  operands_t              mma_operands;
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
      .o_dispatch_unit     (dispatch_unit),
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
      .o_mma_valid         (mma_valid),
      .i_mma_ready         (i_mma_ready),
      .o_mma               (mma),
      .o_mma_operands      (mma_operands),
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
      .i_mma_done_valid    (mma_done_valid),
      .i_mma_done_warp     (mma_done_warp),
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
  logic                 mma_result_ready;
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
      .i_mma_result_valid  (i_mma_result_valid),
      .o_mma_result_ready  (mma_result_ready),
      .i_mma_result        (i_mma_result),
      .i_mma_result_data   (i_mma_result_data),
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
      .o_mma_done_valid    (mma_done_valid),
      .o_mma_done_warp     (mma_done_warp),
      .i_issue_valid       (issue_valid),
      .i_issue_warp        (issue.warp),
      .i_retire_valid      (retire_valid),
      .i_retire_warp       (retire_warp),
      .i_ctrl_retire_valid (ctrl_valid && i_ctrl_ready),
      .i_ctrl_retire_warp  (ctrl.warp),
      .o_warp_quiet        (warp_quiet)
  );

  // Tracked warp, register and write
  // The warp and register are free inputs held from reset. They are not
  // flops that keep their own value, because synthesis would fold such a
  // flop to an unknown constant after bit-blasting. Of the warp's writes to
  // the register, the front end marks at most one with bit 0 of the
  // immediate, which the block passes through untouched. The unit returns
  // bit 0 of every lane as 1 for the marked write and 0 for every other
  // write of the tracked register, so a read that returns any other write
  // than the expected one shows the wrong bit for some choice of the mark.
  logic [   WARP_W-1:0] track_warp;
  logic [REG_SEL_W-1:0] track_code;
  logic [    REG_W-1:0] track_reg;
  logic [   WARP_W-1:0] track_warp_r;
  logic [REG_SEL_W-1:0] track_code_r;

  assign track_warp = i_track_warp;
  assign track_code = i_track_code;
  assign track_reg  = register(track_code);

  always_ff @(posedge i_clk) begin
    track_warp_r <= track_warp;
    track_code_r <= track_code;
  end

  always_comb begin
    if (!init_r) begin
      assume ((track_warp == track_warp_r) && (track_code == track_code_r));
    end
  end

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

  // Unit latencies of the interface specification, section Execution ports
  localparam int SPEC_ALU_LATENCY = 4;
  localparam int SPEC_FMA_LATENCY = 6;

  // Fixed-latency units
  // Each dispatch with a destination returns exactly one result,
  // SPEC_ALU_LATENCY or SPEC_FMA_LATENCY cycles after the dispatch cycle.
  typedef struct packed {
    logic                         valid;
    logic [WARP_W-1:0]            warp;
    logic [REG_W-1:0]             dst;
    logic                         mark;
    logic [NUM_VAR*VAR_SLOTS-1:0] older_var;
  } fixed_t;

  fixed_t [ SPEC_ALU_LATENCY-1:0] alu_pipe_r;
  fixed_t [ SPEC_FMA_LATENCY-1:0] fma_pipe_r;
  logic   [NUM_VAR*VAR_SLOTS-1:0] var_out;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      alu_pipe_r <= '0;
      fma_pipe_r <= '0;
    end else begin
      alu_pipe_r[0] <= '{alu_valid && alu.dst_en, alu.warp, alu.dst, alu.imm[0], var_out};
      fma_pipe_r[0] <= '{fma_valid && fma.dst_en, fma.warp, fma.dst, fma.imm[0], var_out};
      for (int i = 1; i < SPEC_ALU_LATENCY; i++) begin
        alu_pipe_r[i] <= alu_pipe_r[i-1];
      end
      for (int i = 1; i < SPEC_FMA_LATENCY; i++) begin
        fma_pipe_r[i] <= fma_pipe_r[i-1];
      end
    end
  end

  assign alu_result_valid = alu_pipe_r[SPEC_ALU_LATENCY-1].valid;
  assign alu_result_warp  = alu_pipe_r[SPEC_ALU_LATENCY-1].warp;
  assign alu_result_dst   = alu_pipe_r[SPEC_ALU_LATENCY-1].dst;
  assign fma_result_valid = fma_pipe_r[SPEC_FMA_LATENCY-1].valid;
  assign fma_result_warp  = fma_pipe_r[SPEC_FMA_LATENCY-1].warp;
  assign fma_result_dst   = fma_pipe_r[SPEC_FMA_LATENCY-1].dst;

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
  var_t [VAR_SLOTS-1:0] mma_slot_r;
  logic                 sfu_take;
  logic                 lsu_take;
  logic                 mma_take;
  logic                 sfu_return;
  logic                 lsu_return;
  logic                 mma_return;
  logic [   SLOT_W-1:0] sfu_free_slot;
  logic [   SLOT_W-1:0] lsu_free_slot;
  logic [   SLOT_W-1:0] mma_free_slot;
  logic                 sfu_room;
  logic                 lsu_room;
  logic                 mma_room;

  assign sfu_take   = sfu_valid && i_sfu_ready;
  assign lsu_take   = lsu_valid && i_lsu_ready;
  assign mma_take   = mma_valid && i_mma_ready;
  assign sfu_return = i_sfu_result_valid && sfu_result_ready;
  assign lsu_return = i_lsu_result_valid && lsu_result_ready;
  assign mma_return = i_mma_result_valid && mma_result_ready;

  always_comb begin
    sfu_room      = 1'b0;
    lsu_room      = 1'b0;
    mma_room      = 1'b0;
    sfu_free_slot = '0;
    lsu_free_slot = '0;
    mma_free_slot = '0;
    for (int s = VAR_SLOTS - 1; s >= 0; s--) begin
      if (!sfu_slot_r[s].valid) begin
        sfu_room      = 1'b1;
        sfu_free_slot = SLOT_W'(s);
      end
      if (!lsu_slot_r[s].valid) begin
        lsu_room      = 1'b1;
        lsu_free_slot = SLOT_W'(s);
      end
      if (!mma_slot_r[s].valid) begin
        mma_room      = 1'b1;
        mma_free_slot = SLOT_W'(s);
      end
    end
    for (int s = 0; s < VAR_SLOTS; s++) begin
      var_out[s]             = sfu_slot_r[s].valid && sfu_slot_r[s].dst_en;
      var_out[VAR_SLOTS+s]   = lsu_slot_r[s].valid && lsu_slot_r[s].dst_en;
      var_out[2*VAR_SLOTS+s] = mma_slot_r[s].valid && mma_slot_r[s].dst_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sfu_slot_r <= '0;
      lsu_slot_r <= '0;
      mma_slot_r <= '0;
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
      if (mma_return) begin
        mma_slot_r[i_mma_result_slot].valid <= 1'b0;
      end
      if (mma_take) begin
        mma_slot_r[mma_free_slot] <= '{1'b1, mma.warp, mma.dst_en, mma.dst, mma.mask, mma.imm[0]};
      end
    end
  end

  // Held results
  logic                   sfu_result_held_r;
  logic                   lsu_result_held_r;
  logic                   mma_result_held_r;
  vres_t                  sfu_result_r;
  vres_t                  lsu_result_r;
  vres_t                  mma_result_r;
  row_data_t              sfu_result_data_r;
  row_data_t              lsu_result_data_r;
  row_data_t              mma_result_data_r;
  logic      [SLOT_W-1:0] sfu_result_slot_r;
  logic      [SLOT_W-1:0] lsu_result_slot_r;
  logic      [SLOT_W-1:0] mma_result_slot_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sfu_result_held_r <= 1'b0;
      lsu_result_held_r <= 1'b0;
      mma_result_held_r <= 1'b0;
    end else begin
      sfu_result_held_r <= i_sfu_result_valid && !sfu_result_ready;
      lsu_result_held_r <= i_lsu_result_valid && !lsu_result_ready;
      mma_result_held_r <= i_mma_result_valid && !mma_result_ready;
    end
    sfu_result_r      <= i_sfu_result;
    lsu_result_r      <= i_lsu_result;
    mma_result_r      <= i_mma_result;
    sfu_result_data_r <= i_sfu_result_data;
    lsu_result_data_r <= i_lsu_result_data;
    mma_result_data_r <= i_mma_result_data;
    sfu_result_slot_r <= i_sfu_result_slot;
    lsu_result_slot_r <= i_lsu_result_slot;
    mma_result_slot_r <= i_mma_result_slot;
  end

  // Mark of the tracked write
  logic track_fill;
  logic mark_used_r;

  assign track_fill = i_uop_valid && (fill_warp == track_warp) && uop_ready[track_warp];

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
  var_t  mma_slot;
  vres_t sfu_header;
  vres_t lsu_header;
  vres_t mma_header;
  logic  alu_marked;
  logic  fma_marked;
  logic  sfu_marked;
  logic  lsu_marked;
  logic  mma_marked;

  always_comb begin
    sfu_slot = sfu_slot_r[i_sfu_result_slot];
    lsu_slot = lsu_slot_r[i_lsu_result_slot];
    mma_slot = mma_slot_r[i_mma_result_slot];
    mma_header.warp = mma_slot.warp;
    mma_header.dst_en = mma_slot.dst_en;
    mma_header.dst = mma_slot.dst;
    mma_header.mask = mma_slot.mask;
    sfu_header.warp = sfu_slot.warp;
    sfu_header.dst_en = sfu_slot.dst_en;
    sfu_header.dst = sfu_slot.dst;
    sfu_header.mask = sfu_slot.mask;
    lsu_header.warp = lsu_slot.warp;
    lsu_header.dst_en = lsu_slot.dst_en;
    lsu_header.dst = lsu_slot.dst;
    lsu_header.mask = lsu_slot.mask;
    alu_marked = alu_pipe_r[SPEC_ALU_LATENCY-1].mark &&
        is_tracked(alu_result_warp, alu_result_dst, track_warp, track_reg);
    fma_marked = fma_pipe_r[SPEC_FMA_LATENCY-1].mark &&
        is_tracked(fma_result_warp, fma_result_dst, track_warp, track_reg);
    sfu_marked = sfu_slot.mark && is_tracked(sfu_slot.warp, sfu_slot.dst, track_warp, track_reg);
    lsu_marked = lsu_slot.mark && is_tracked(lsu_slot.warp, lsu_slot.dst, track_warp, track_reg);
    mma_marked = mma_slot.mark && is_tracked(mma_slot.warp, mma_slot.dst, track_warp, track_reg);
  end

  always_comb begin
    assume ((track_code != '1) && (track_warp < WARP_W'(2 ** FILL_WARP_W)));
    assume ((i_uop_unit <= UNIT_LSU) || (i_uop_unit == UNIT_MMA));

    // Front end
    if (i_uop_valid && (fill_warp == track_warp) && fill_uop.imm[0]) begin
      assume (!mark_used_r && fill_uop.dst_en && (fill_uop.dst == track_reg));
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
    if (mma_valid && i_mma_ready) begin
      assume (mma_room);
    end
    if (i_sfu_result_valid) begin
      assume (sfu_slot.valid && (i_sfu_result == sfu_header));
      assume (carries_mark(i_sfu_result_data, sfu_marked));
    end
    if (i_lsu_result_valid) begin
      assume (lsu_slot.valid && (i_lsu_result == lsu_header));
      assume (carries_mark(i_lsu_result_data, lsu_marked));
    end
    if (i_mma_result_valid) begin
      assume (mma_slot.valid && (i_mma_result == mma_header));
      assume (carries_mark(i_mma_result_data, mma_marked));
    end
    if (sfu_result_held_r) begin
      assume (i_sfu_result_valid && (i_sfu_result_slot == sfu_result_slot_r));
      assume ((i_sfu_result == sfu_result_r) && (i_sfu_result_data == sfu_result_data_r));
    end
    if (lsu_result_held_r) begin
      assume (i_lsu_result_valid && (i_lsu_result_slot == lsu_result_slot_r));
      assume ((i_lsu_result == lsu_result_r) && (i_lsu_result_data == lsu_result_data_r));
    end
    if (mma_result_held_r) begin
      assume (i_mma_result_valid && (i_mma_result_slot == mma_result_slot_r));
      assume ((i_mma_result == mma_result_r) && (i_mma_result_data == mma_result_data_r));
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
    fill.writes = fill_uop.dst_en && (fill_uop.dst == track_reg);
    for (int k = 0; k < NUM_SRCS; k++) begin
      fill.reads[k] = fill_uop.src_en[k] && (fill_uop.src[k] == track_reg);
    end

    issued.ctrl   = issue.entry.unit == UNIT_CTRL;
    issued.mark   = issue.entry.imm[0];
    issued.writes = issue.entry.dst.read && (issue.entry.dst.reg_num == track_reg);
    for (int k = 0; k < NUM_SRCS; k++) begin
      issued.reads[k] = issue.entry.src[k].read && (issue.entry.src[k].reg_num == track_reg);
    end
  end

  assign head = fifo_r[0];
  assign track_issue = issue_valid && (issue.warp == track_warp);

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
  assign port_valid    = {mma_valid, lsu_valid, sfu_valid, fma_valid, alu_valid};
  assign port_operands = {mma_operands, lsu_operands, sfu_operands, fma_operands, alu_operands};

  // Ports are numbered by unit, with the MMA after the LSU
  always_comb begin
    logic [2:0] unit;
    unit = coll_uop[dispatch_coll].entry.unit;
    for (int p = 0; p < PORT_MMA; p++) begin
      pick_port[p] = dispatch_valid && (unit == 3'(p));
    end
    pick_port[PORT_MMA] = dispatch_valid && (unit == UNIT_MMA);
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
  logic issue_order_ok;

  assign issue_order_ok = !track_issue || (fifo_valid_r[0] && (issued == head));

  // Strengthening invariants
  // The assertions below tie the scoreboard, the collectors, the write
  // buffers and the writeback path to the tracked register, so the read
  // order follows by induction. They reach internal state by hierarchical
  // reference.

  // Register locations
  // Each warp owns ALLOC_STEP registers from the allocation base of its own
  // number, so a warp and register name exactly one bank and row.
  localparam int ALLOC_SHIFT = $clog2(ALLOC_STEP);

  // Sizes of the dispatch's booked slots and the writeback queue
  localparam int RES_DEPTH = FMA_LATENCY + 2;
  localparam int VQ_DEPTH = 4;
  localparam int VQ_PTR_W = $clog2(VQ_DEPTH);
  localparam int SB_READS_W = $clog2(NUM_COLLECTORS * NUM_SRCS + 1);
  localparam int ENTRY_W = $clog2(WBUF_ENTRIES);
  localparam int COUNT_W = 6;

  function automatic logic [BANK_W-1:0] bank_of(input logic [WARP_W-1:0] warp,
                                                input logic [REG_W-1:0] reg_num);
    bank_of = BANK_W'(reg_num) + BANK_W'(warp);
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [WARP_W-1:0] warp,
                                              input logic [REG_W-1:0] reg_num);
    logic [PHYS_W-1:0] phys;
    phys   = (PHYS_W'(warp) << ALLOC_SHIFT) + PHYS_W'(reg_num);
    row_of = ROW_W'(phys >> BANK_W);
  endfunction

  function automatic logic placed(input logic [WARP_W-1:0] warp, input logic [REG_W-1:0] reg_num,
                                  input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row);
    placed = (reg_num < REG_W'(ALLOC_STEP)) && (bank == bank_of(warp, reg_num)) &&
        (row == row_of(warp, reg_num));
  endfunction

  function automatic logic operand_placed(input logic [WARP_W-1:0] warp, input operand_t operand);
    operand_placed = !operand.read || placed(warp, operand.reg_num, operand.bank, operand.row);
  endfunction

  function automatic logic entry_placed(input logic [WARP_W-1:0] warp, input ibuf_entry_t entry);
    entry_placed = operand_placed(warp, entry.dst) &&
        ((entry.unit <= 3'(UNIT_LSU)) || (entry.unit == UNIT_MMA));
    for (int k = 0; k < NUM_SRCS; k++) begin
      entry_placed = entry_placed && operand_placed(warp, entry.src[k]);
    end
  endfunction

  function automatic fill_t decoded(input ibuf_entry_t entry, input logic [REG_W-1:0] track);
    decoded.ctrl   = entry.unit == UNIT_CTRL;
    decoded.mark   = entry.imm[0];
    decoded.writes = entry.dst.read && (entry.dst.reg_num == track);
    for (int k = 0; k < NUM_SRCS; k++) begin
      decoded.reads[k] = entry.src[k].read && (entry.src[k].reg_num == track);
    end
  endfunction

  function automatic logic [2:0] ones(input logic [WBUF_ENTRIES-1:0] bits);
    ones = '0;
    for (int i = 0; i < WBUF_ENTRIES; i++) begin
      ones = ones + 3'(bits[i]);
    end
  endfunction

  function automatic logic [NUM_LANES-1:0] lane_bits(input row_data_t data);
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_bits[l] = data[l][0];
    end
  endfunction

  // Every written lane holds its mark in the value
  function automatic logic lanes_hold(input logic [NUM_LANES-1:0] written,
                                      input logic [NUM_LANES-1:0] marked,
                                      input logic [NUM_LANES-1:0] value);
    lanes_hold = ((value ^ marked) & written) == '0;
  endfunction

  function automatic logic lanes_same(
      input logic [NUM_LANES-1:0] written, input logic [NUM_LANES-1:0] marked,
      input logic [NUM_LANES-1:0] other_written, input logic [NUM_LANES-1:0] other_marked);
    lanes_same = (written == other_written) && lanes_hold(written, marked, other_marked);
  endfunction

  logic [BANK_W-1:0] track_bank;
  logic [ ROW_W-1:0] track_row;

  assign track_bank = bank_of(track_warp, track_reg);
  assign track_row  = row_of(track_warp, track_reg);

  // Tracked write in flight and the register-file value
  // A tracked write is in flight from its issue to its register-file write.
  // The scoreboard holds back a second write of the register meanwhile, so
  // one shadow covers it. The landed value follows the bank writes.
  logic                 landing;
  logic                 flight_r;
  logic [NUM_LANES-1:0] flight_mask_r;
  logic                 flight_mark_r;
  logic [NUM_LANES-1:0] landed_written_r;
  logic [NUM_LANES-1:0] landed_marked_r;

  assign landing = write_release.valid && (write_release.warp == track_warp)
      && (write_release.reg_num == track_reg);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      flight_r         <= 1'b0;
      landed_written_r <= '0;
    end else begin
      if (landing) begin
        flight_r <= 1'b0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (bank_write[track_bank].mask[l]) begin
            landed_written_r[l] <= 1'b1;
            landed_marked_r[l]  <= bank_write_data[l][0];
          end
        end
      end
      if (track_issue && head.writes) begin
        flight_r      <= 1'b1;
        flight_mask_r <= issue.mask;
        flight_mark_r <= head.mark;
      end
    end
  end

  // Internal state
  logic [NUM_BANKS-1:0][WBUF_ENTRIES-1:0]                wbuf_valid;
  logic [NUM_BANKS-1:0][WBUF_ENTRIES-1:0]                wbuf_filled;
  logic [NUM_BANKS-1:0][WBUF_ENTRIES-1:0][    ROW_W-1:0] wbuf_row;
  logic [NUM_BANKS-1:0][WBUF_ENTRIES-1:0][NUM_LANES-1:0] wbuf_mask;
  logic [NUM_BANKS-1:0][WBUF_ENTRIES-1:0][NUM_LANES-1:0] wbuf_data;
  logic [NUM_BANKS-1:0]                                  wbuf_fill;
  logic [NUM_BANKS-1:0][     ENTRY_W-1:0]                wbuf_fill_entry;
  logic [NUM_BANKS-1:0][   NUM_LANES-1:0]                ram_out;
  logic [NUM_BANKS-1:0][   BANK_ROWS-1:0][NUM_LANES-1:0] ram_rows;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_state
    assign wbuf_valid[b]      = g_bank[b].u_rf_bank.valid_r;
    assign wbuf_filled[b]     = g_bank[b].u_rf_bank.filled_r;
    assign wbuf_fill[b]       = g_bank[b].u_rf_bank.fill_valid_r;
    assign wbuf_fill_entry[b] = g_bank[b].u_rf_bank.fill_entry_r;
    assign ram_out[b]         = lane_bits(row_data_t'(g_bank[b].u_rf_bank.u_ram.o_rdata));

    for (genvar e = 0; e < WBUF_ENTRIES; e++) begin : g_entry
      assign wbuf_row[b][e]  = g_bank[b].u_rf_bank.row_r[e];
      assign wbuf_mask[b][e] = g_bank[b].u_rf_bank.mask_r[e];
      assign wbuf_data[b][e] = lane_bits(g_bank[b].u_rf_bank.data_r[e]);
    end

    for (genvar r = 0; r < BANK_ROWS; r++) begin : g_row
      assign ram_rows[b][r] = lane_bits(row_data_t'(g_bank[b].u_rf_bank.u_ram.g_flops.mem_r[r]));
    end
  end

  logic     [NUM_COLLECTORS-1:0]                                 coll_fresh;
  logic     [NUM_COLLECTORS-1:0][  NUM_SRCS-1:0]                 coll_pending;
  logic     [NUM_COLLECTORS-1:0][  NUM_SRCS-1:0]                 coll_arriving;
  logic     [NUM_COLLECTORS-1:0][  NUM_SRCS-1:0]                 coll_hit;
  logic     [NUM_COLLECTORS-1:0][  NUM_SRCS-1:0]                 coll_clear;
  logic     [NUM_COLLECTORS-1:0][  NUM_SRCS-1:0]                 coll_reuse;
  logic     [NUM_COLLECTORS-1:0][  NUM_SRCS-1:0][ NUM_LANES-1:0] coll_data;
  logic     [     NUM_WARPS-1:0][SB_ENTRIES-1:0][     REG_W-1:0] sb_reg;
  logic     [     NUM_WARPS-1:0][SB_ENTRIES-1:0]                 sb_write;
  logic     [     NUM_WARPS-1:0][SB_ENTRIES-1:0][SB_READS_W-1:0] sb_reads;
  logic     [     NUM_WARPS-1:0][SB_ENTRIES-1:0][SB_READS_W-1:0] sb_release;
  logic     [     NUM_WARPS-1:0]                                 eligible;
  booking_t [     RES_DEPTH-1:0]                                 res;
  logic                                                          fixed_valid;
  logic     [        WARP_W-1:0]                                 fixed_warp;
  logic     [         REG_W-1:0]                                 fixed_dst;
  logic     [        BANK_W-1:0]                                 fixed_bank;
  logic     [         ROW_W-1:0]                                 fixed_row;
  logic     [     NUM_LANES-1:0]                                 fixed_mask;
  logic     [     NUM_LANES-1:0]                                 fixed_data;
  logic     [      VQ_DEPTH-1:0]                                 vq_dst_en;
  logic     [      VQ_DEPTH-1:0][    WARP_W-1:0]                 vq_warp;
  logic     [      VQ_DEPTH-1:0][     REG_W-1:0]                 vq_dst;
  logic     [      VQ_DEPTH-1:0][    BANK_W-1:0]                 vq_bank;
  logic     [      VQ_DEPTH-1:0][     ROW_W-1:0]                 vq_row;
  logic     [      VQ_DEPTH-1:0][ NUM_LANES-1:0]                 vq_mask;
  logic     [      VQ_DEPTH-1:0][ NUM_LANES-1:0]                 vq_data;
  logic     [      VQ_PTR_W-1:0]                                 vq_head;
  logic     [      VQ_PTR_W-1:0]                                 vq_tail;
  logic     [        VQ_PTR_W:0]                                 vq_count;

  assign coll_fresh    = u_collector.fresh_r;
  assign coll_pending  = u_collector.pending_r;
  assign coll_arriving = u_collector.arriving_r;
  assign coll_hit      = u_collector.hit_r;
  assign coll_clear    = u_collector.clear_r;
  assign coll_reuse    = u_collector.reuse_valid_r;
  assign sb_reg        = u_scoreboard.reg_r;
  assign sb_write      = u_scoreboard.write_r;
  assign sb_reads      = u_scoreboard.reads_r;
  assign sb_release    = u_scoreboard.release_r;
  assign eligible      = u_scheduler.elig_r;
  assign res           = u_dispatch.res_r;
  assign fixed_valid   = u_writeback.fixed_r.valid;
  assign fixed_warp    = u_writeback.fixed_r.warp;
  assign fixed_dst     = u_writeback.fixed_r.dst;
  assign fixed_bank    = u_writeback.fixed_r.bank;
  assign fixed_row     = u_writeback.fixed_r.row;
  assign fixed_mask    = u_writeback.fixed_r.mask;
  assign fixed_data    = lane_bits(u_writeback.fixed_data_r);
  assign vq_head       = u_writeback.head_r;
  assign vq_tail       = u_writeback.tail_r;
  assign vq_count      = u_writeback.count_r;

  for (genvar c = 0; c < NUM_COLLECTORS; c++) begin : g_coll_state
    for (genvar k = 0; k < NUM_SRCS; k++) begin : g_slot
      assign coll_data[c][k] = lane_bits(u_collector.data_r[c][k]);
    end
  end

  logic [VQ_DEPTH-1:0] vq_held;

  always_comb begin
    for (int i = 0; i < VQ_DEPTH; i++) begin
      vq_held[i] = (VQ_PTR_W'(VQ_PTR_W'(i) - vq_head) < VQ_PTR_W'(vq_count))
          || (vq_count == (VQ_PTR_W + 1)'(VQ_DEPTH));
    end
  end

  for (genvar i = 0; i < VQ_DEPTH; i++) begin : g_queue_state
    assign vq_dst_en[i] = u_writeback.vq_r[i].dst_en;
    assign vq_warp[i]   = u_writeback.vq_r[i].warp;
    assign vq_dst[i]    = u_writeback.vq_r[i].dst;
    assign vq_bank[i]   = u_writeback.vq_r[i].bank;
    assign vq_row[i]    = u_writeback.vq_r[i].row;
    assign vq_mask[i]   = u_writeback.vq_r[i].mask;
    assign vq_data[i]   = lane_bits(u_writeback.vq_data_r[i]);
  end

  // Tracked slots and writers
  // A tracked slot is a collector operand slot of the tracked warp that
  // reads the tracked register. It is live until its read release.
  logic [NUM_COLLECTORS-1:0][NUM_SRCS-1:0] track_slot;
  logic [NUM_COLLECTORS-1:0][NUM_SRCS-1:0] slot_live;
  logic [NUM_COLLECTORS-1:0]               coll_writer;
  logic [       COUNT_W-1:0]               live_count;
  logic [       COUNT_W-1:0]               released;
  logic [       COUNT_W-1:0]               released_r;

  always_comb begin
    live_count = '0;
    released   = '0;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      fill_t held;
      held           = decoded(coll_uop[c].entry, track_reg);
      coll_writer[c] = coll_busy[c] && (coll_uop[c].warp == track_warp) && held.writes;
      for (int k = 0; k < NUM_SRCS; k++) begin
        track_slot[c][k] = coll_busy[c] && (coll_uop[c].warp == track_warp) && held.reads[k];
        slot_live[c][k] = track_slot[c][k]
            && (coll_pending[c][k] || coll_arriving[c][k] || coll_hit[c][k]);
        live_count = live_count + COUNT_W'(slot_live[c][k]);
        released = released + COUNT_W'(track_slot[c][k] && (coll_arriving[c][k] || coll_hit[c][k]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      released_r <= '0;
    end else begin
      released_r <= released;
    end
  end

  // Invariant terms
  logic order_ok;
  logic placed_ok;
  logic slots_ok;
  logic expect_ok;
  logic flight_ok;
  logic written_ok;
  logic sb_write_ok;
  logic sb_reads_ok;
  logic sb_unique_ok;
  logic eligible_ok;
  logic exclusive_ok;
  logic data_ok;
  logic bookings_ok;
  logic credits_ok;
  logic wbuf_ok;
  logic rf_ok;
  logic queue_ok;
  logic arbiter_ok;

  // Scheduler picks
  // Without launches the warp age stays at its reset order.
  logic sched_ok;

  always_comb begin
    logic [NUM_WARPS-1:0] last;
    last     = u_scheduler.last_r;
    sched_ok = (last & (last - 1'b1)) == '0;
    for (int i = 0; i < NUM_WARPS; i++) begin
      for (int j = 0; j < NUM_WARPS; j++) begin
        if (u_scheduler.older_r[i][j] != (i < j)) begin
          sched_ok = 1'b0;
        end
      end
    end
  end

  // Micro-op buffer of the tracked warp against the fill mirror
  always_comb begin
    order_ok = ((second_valid & ~head_valid) == '0)
        && (fifo_valid_r == {second_valid[track_warp], head_valid[track_warp]})
        && (!fifo_valid_r[0] || (fifo_r[0] == decoded(head_entry[track_warp], track_reg))) &&
        (!fifo_valid_r[1] || (fifo_r[1] == decoded(second_entry[track_warp], track_reg)));
  end

  // Every held operand names the bank and row of its warp and register
  always_comb begin
    placed_ok = 1'b1;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (head_valid[w] && !entry_placed(WARP_W'(w), head_entry[w])) begin
        placed_ok = 1'b0;
      end
      if (second_valid[w] && !entry_placed(WARP_W'(w), second_entry[w])) begin
        placed_ok = 1'b0;
      end
    end
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (coll_busy[c] && !entry_placed(coll_uop[c].warp, coll_uop[c].entry)) begin
        placed_ok = 1'b0;
      end
    end
    for (int k = 0; k < RES_DEPTH; k++) begin
      if (res[k].valid && !placed(res[k].warp, res[k].dst, res[k].bank, res[k].row)) begin
        placed_ok = 1'b0;
      end
    end
    if (fixed_valid && !placed(fixed_warp, fixed_dst, fixed_bank, fixed_row)) begin
      placed_ok = 1'b0;
    end
    for (int i = 0; i < VQ_DEPTH; i++) begin
      if (vq_held[i] && vq_dst_en[i] && !placed(vq_warp[i], vq_dst[i], vq_bank[i], vq_row[i])) begin
        placed_ok = 1'b0;
      end
    end
    if (sfu_valid && sfu.dst_en && (sfu.dst >= REG_W'(ALLOC_STEP))) begin
      placed_ok = 1'b0;
    end
    if (lsu_valid && lsu.dst_en && (lsu.dst >= REG_W'(ALLOC_STEP))) begin
      placed_ok = 1'b0;
    end
    if (mma_valid && mma.dst_en && (mma.dst >= REG_W'(ALLOC_STEP))) begin
      placed_ok = 1'b0;
    end
    for (int s = 0; s < VAR_SLOTS; s++) begin
      if (mma_slot_r[s].valid && mma_slot_r[s].dst_en && (mma_slot_r[s].dst >= REG_W'(ALLOC_STEP))) begin
        placed_ok = 1'b0;
      end
      if (sfu_slot_r[s].valid && sfu_slot_r[s].dst_en && (sfu_slot_r[s].dst >= REG_W'(ALLOC_STEP))) begin
        placed_ok = 1'b0;
      end
      if (lsu_slot_r[s].valid && lsu_slot_r[s].dst_en && (lsu_slot_r[s].dst >= REG_W'(ALLOC_STEP))) begin
        placed_ok = 1'b0;
      end
    end
  end

  // Collector slot state
  always_comb begin
    slots_ok = 1'b1;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        logic [2:0] state;
        state = {coll_pending[c][k], coll_arriving[c][k], coll_hit[c][k]};
        if ((state != '0) && !(coll_busy[c] && coll_uop[c].entry.src[k].read)) begin
          slots_ok = 1'b0;
        end
        if ((state & (state - 3'd1)) != '0) begin
          slots_ok = 1'b0;
        end
        if (coll_reuse[c][k] && !coll_uop[c].entry.src[k].read) begin
          slots_ok = 1'b0;
        end
        if (coll_clear[c][k] && coll_uop[c].entry.src[k].read) begin
          slots_ok = 1'b0;
        end
      end
    end
  end

  // Expectations kept with the collectors
  always_comb begin
    expect_ok = 1'b1;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (coll_busy[c]) begin
        if (coll_expect_r[c].track != (coll_uop[c].warp == track_warp)) begin
          expect_ok = 1'b0;
        end
        if (coll_expect_r[c].track && (coll_expect_r[c].reads != decoded(
                coll_uop[c].entry, track_reg
            ).reads)) begin
          expect_ok = 1'b0;
        end
      end
    end
  end

  // The tracked write in flight sits in exactly one place, with the mask
  // and mark it was issued with
  always_comb begin
    logic [COUNT_W-1:0] places;
    logic               same;
    places = '0;
    same   = 1'b1;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      if (coll_writer[c]) begin
        places = places + 1'b1;
        same   = same && (coll_uop[c].entry.imm[0] == flight_mark_r)
            && (coll_uop[c].mask == flight_mask_r);
      end
    end
    if (alu_valid && alu.dst_en && is_tracked(alu.warp, alu.dst, track_warp, track_reg)) begin
      places = places + 1'b1;
      same   = same && (alu.imm[0] == flight_mark_r) && (alu.mask == flight_mask_r);
    end
    if (fma_valid && fma.dst_en && is_tracked(fma.warp, fma.dst, track_warp, track_reg)) begin
      places = places + 1'b1;
      same   = same && (fma.imm[0] == flight_mark_r) && (fma.mask == flight_mask_r);
    end
    for (int j = 0; j < SPEC_ALU_LATENCY; j++) begin
      if (alu_pipe_r[j].valid && is_tracked(
              alu_pipe_r[j].warp, alu_pipe_r[j].dst, track_warp, track_reg
          )) begin
        places = places + 1'b1;
        same   = same && (alu_pipe_r[j].mark == flight_mark_r);
      end
    end
    for (int j = 0; j < SPEC_FMA_LATENCY; j++) begin
      if (fma_pipe_r[j].valid && is_tracked(
              fma_pipe_r[j].warp, fma_pipe_r[j].dst, track_warp, track_reg
          )) begin
        places = places + 1'b1;
        same   = same && (fma_pipe_r[j].mark == flight_mark_r);
      end
    end
    if (sfu_valid && sfu.dst_en && is_tracked(sfu.warp, sfu.dst, track_warp, track_reg)) begin
      places = places + 1'b1;
      same   = same && (sfu.imm[0] == flight_mark_r) && (sfu.mask == flight_mask_r);
    end
    if (lsu_valid && lsu.dst_en && is_tracked(lsu.warp, lsu.dst, track_warp, track_reg)) begin
      places = places + 1'b1;
      same   = same && (lsu.imm[0] == flight_mark_r) && (lsu.mask == flight_mask_r);
    end
    if (mma_valid && mma.dst_en && is_tracked(mma.warp, mma.dst, track_warp, track_reg)) begin
      places = places + 1'b1;
      same   = same && (mma.imm[0] == flight_mark_r) && (mma.mask == flight_mask_r);
    end
    for (int s = 0; s < VAR_SLOTS; s++) begin
      if (mma_slot_r[s].valid && mma_slot_r[s].dst_en && is_tracked(
              mma_slot_r[s].warp, mma_slot_r[s].dst, track_warp, track_reg
          )) begin
        places = places + 1'b1;
        same   = same && (mma_slot_r[s].mark == flight_mark_r) && (mma_slot_r[s].mask == flight_mask_r);
      end
      if (sfu_slot_r[s].valid && sfu_slot_r[s].dst_en && is_tracked(
              sfu_slot_r[s].warp, sfu_slot_r[s].dst, track_warp, track_reg
          )) begin
        places = places + 1'b1;
        same   = same && (sfu_slot_r[s].mark == flight_mark_r) && (sfu_slot_r[s].mask == flight_mask_r);
      end
      if (lsu_slot_r[s].valid && lsu_slot_r[s].dst_en && is_tracked(
              lsu_slot_r[s].warp, lsu_slot_r[s].dst, track_warp, track_reg
          )) begin
        places = places + 1'b1;
        same   = same && (lsu_slot_r[s].mark == flight_mark_r) && (lsu_slot_r[s].mask == flight_mask_r);
      end
    end
    for (int i = 0; i < VQ_DEPTH; i++) begin
      if (vq_held[i] && vq_dst_en[i] && is_tracked(
              vq_warp[i], vq_dst[i], track_warp, track_reg
          )) begin
        places = places + 1'b1;
        same = same && (vq_mask[i] == flight_mask_r) && (vq_data[i] == {NUM_LANES{flight_mark_r}});
      end
    end
    if (fixed_valid && is_tracked(fixed_warp, fixed_dst, track_warp, track_reg)) begin
      places = places + 1'b1;
      same   = same && (fixed_mask == flight_mask_r) && (fixed_data == {NUM_LANES{flight_mark_r}});
    end
    for (int k = 0; k < RES_DEPTH; k++) begin
      if (res[k].valid && is_tracked(res[k].warp, res[k].dst, track_warp, track_reg)) begin
        same = same && (res[k].mask == flight_mask_r);
      end
    end
    flight_ok = (places == COUNT_W'(flight_r)) && same;
  end

  // Program-order writes against the landed value and the write in flight
  always_comb begin
    if (flight_r) begin
      written_ok = (written_r == (landed_written_r | flight_mask_r)) &&
          lanes_hold(flight_mask_r, {NUM_LANES{flight_mark_r}}, marked_r) &&
          lanes_hold(landed_written_r & ~flight_mask_r, landed_marked_r, marked_r);
    end else begin
      written_ok = lanes_same(written_r, marked_r, landed_written_r, landed_marked_r);
    end
  end

  // Scoreboard entries of the tracked warp
  // Each register has at most one valid entry. The pending reads of the
  // tracked register are its live reads in the collectors.
  logic t_write_pending;
  logic t_reads_pending;

  always_comb begin
    logic [   COUNT_W-1:0] reads_sum;
    logic [   COUNT_W-1:0] release_sum;
    logic [SB_ENTRIES-1:0] valid;
    logic                  write_entry;
    reads_sum       = '0;
    release_sum     = '0;
    write_entry     = 1'b0;
    t_write_pending = 1'b0;
    t_reads_pending = 1'b0;
    sb_reads_ok     = 1'b1;
    for (int e = 0; e < SB_ENTRIES; e++) begin
      valid[e] = sb_write[track_warp][e] || (sb_reads[track_warp][e] != sb_release[track_warp][e]);
      if (sb_reg[track_warp][e] == track_reg) begin
        reads_sum = reads_sum + COUNT_W'(sb_reads[track_warp][e]);
        release_sum = release_sum + COUNT_W'(sb_release[track_warp][e]);
        write_entry = write_entry || sb_write[track_warp][e];
        t_write_pending = t_write_pending || (sb_write[track_warp][e] && !landing);
        t_reads_pending = t_reads_pending || (sb_reads[track_warp][e] != sb_release[track_warp][e]);
        if (sb_release[track_warp][e] > sb_reads[track_warp][e]) begin
          sb_reads_ok = 1'b0;
        end
      end
    end
    sb_unique_ok = 1'b1;
    for (int e = 0; e < SB_ENTRIES; e++) begin
      for (int f = e + 1; f < SB_ENTRIES; f++) begin
        if (valid[e] && valid[f] && (sb_reg[track_warp][e] == sb_reg[track_warp][f])) begin
          sb_unique_ok = 1'b0;
        end
      end
    end
    if ((release_sum != released_r) || (reads_sum != live_count + released_r)) begin
      sb_reads_ok = 1'b0;
    end
    sb_write_ok = write_entry == flight_r;
  end

  // An eligible head of the tracked warp has no hazard on the register
  always_comb begin
    fill_t next;
    next = decoded(head_entry[track_warp], track_reg);
    eligible_ok = !eligible[track_warp] || (head_valid[track_warp] && !head_blocked[track_warp]
        && (!next.writes || (!t_write_pending && !t_reads_pending))
        && ((next.reads == '0) || !t_write_pending));
  end

  // A live read of the register sees no write in flight but its own
  always_comb begin
    exclusive_ok = 1'b1;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (slot_live[c][k] && flight_r && !coll_writer[c]) begin
          exclusive_ok = 1'b0;
        end
      end
    end
  end

  // Operand data of the tracked slots and of reuse copies
  always_comb begin
    data_ok = 1'b1;
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (track_slot[c][k]) begin
          if (coll_pending[c][k] || coll_arriving[c][k]) begin
            if (!lanes_same(
                    coll_expect_r[c].written,
                    coll_expect_r[c].marked,
                    landed_written_r,
                    landed_marked_r
                )) begin
              data_ok = 1'b0;
            end
            if (coll_arriving[c][k] && !lanes_hold(
                    landed_written_r, landed_marked_r, lane_bits(bank_data[track_bank])
                )) begin
              data_ok = 1'b0;
            end
          end else if (!lanes_hold(
                  coll_expect_r[c].written, coll_expect_r[c].marked, coll_data[c][k]
              )) begin
            data_ok = 1'b0;
          end
        end
        if (coll_reuse[c][k] && (coll_uop[c].warp == track_warp)
            && (coll_uop[c].entry.src[k].reg_num == track_reg) && !coll_pending[c][k]
            && !coll_arriving[c][k]
            && !lanes_hold(
                landed_written_r, landed_marked_r, coll_data[c][k]
            )) begin
          data_ok = 1'b0;
        end
      end
    end
  end

  // Booked writeback slots against the fixed-latency units
  // The slot count mirrors the dispatch's own register and follows the
  // package. The units return at the specification's latencies, and a
  // booking made for any other latency fails here.
  always_comb begin
    bookings_ok = 1'b1;
    for (int k = 0; k < RES_DEPTH; k++) begin
      logic              alu_here;
      logic              fma_here;
      logic [WARP_W-1:0] warp;
      logic [ REG_W-1:0] dst;
      alu_here = 1'b0;
      fma_here = 1'b0;
      warp     = '0;
      dst      = '0;
      if (k == SPEC_ALU_LATENCY) begin
        alu_here = alu_valid && alu.dst_en;
        warp     = alu.warp;
        dst      = alu.dst;
      end else if (k < SPEC_ALU_LATENCY) begin
        alu_here = alu_pipe_r[SPEC_ALU_LATENCY-1-k].valid;
        warp     = alu_pipe_r[SPEC_ALU_LATENCY-1-k].warp;
        dst      = alu_pipe_r[SPEC_ALU_LATENCY-1-k].dst;
      end
      if (k == SPEC_FMA_LATENCY) begin
        fma_here = fma_valid && fma.dst_en;
        if (fma_here) begin
          warp = fma.warp;
          dst  = fma.dst;
        end
      end else if (k < SPEC_FMA_LATENCY) begin
        fma_here = fma_pipe_r[SPEC_FMA_LATENCY-1-k].valid;
        if (fma_here) begin
          warp = fma_pipe_r[SPEC_FMA_LATENCY-1-k].warp;
          dst  = fma_pipe_r[SPEC_FMA_LATENCY-1-k].dst;
        end
      end
      if ((alu_here && fma_here) || (res[k].valid != (alu_here || fma_here))) begin
        bookings_ok = 1'b0;
      end
      if (res[k].valid && ((res[k].fma != fma_here) || (res[k].warp != warp) || (res[k].dst != dst))) begin
        bookings_ok = 1'b0;
      end
    end
  end

  // Write-buffer credits of every bank
  always_comb begin
    credits_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [3:0] count;
      count = 4'(fixed_valid && (fixed_bank == BANK_W'(b)));
      for (int k = 0; k < RES_DEPTH; k++) begin
        count = count + 4'(res[k].valid && (res[k].bank == BANK_W'(b)));
      end
      if ((4'(booked[b]) != count) || (bank_used[b] != 3'(ones(
              wbuf_valid[b]
          ))) || (4'(bank_used[b]) + 4'(booked[b]) > 4'(WBUF_ENTRIES))) begin
        credits_ok = 1'b0;
      end
    end
  end

  // Write buffer of the tracked row
  // A partial entry waiting for its fill holds the RAM row in the RAM
  // output register for its uncovered lanes.
  always_comb begin
    logic [ENTRY_W-1:0] entry;
    logic [COUNT_W-1:0] hits;
    entry = wbuf_fill_entry[track_bank];
    hits  = '0;
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      hits = hits + COUNT_W'(wbuf_valid[track_bank][e] && (wbuf_row[track_bank][e] == track_row));
    end
    wbuf_ok = (hits <= COUNT_W'(1))
        && (!wbuf_fill[track_bank] || wbuf_valid[track_bank][entry])
        && (!wbuf_fill[track_bank] || (wbuf_row[track_bank][entry] != track_row)
            || ((((ram_out[track_bank] ^ ram_rows[track_bank][track_row])
                  & ~wbuf_mask[track_bank][entry]) == '0)
                && (!wbuf_filled[track_bank][entry] || (wbuf_mask[track_bank][entry] == '1))));
  end

  // Register-file value of the tracked row
  always_comb begin
    logic [NUM_LANES-1:0] value;
    value = ram_rows[track_bank][track_row];
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (wbuf_valid[track_bank][e] && (wbuf_row[track_bank][e] == track_row)
            && (wbuf_filled[track_bank][e] || wbuf_mask[track_bank][e][l])) begin
          value[l] = wbuf_data[track_bank][e][l];
        end
      end
    end
    rf_ok = lanes_hold(landed_written_r, landed_marked_r, value);
  end

  // Variable-result queue
  // The readies give the three ports distinct turns only while the priority
  // pointer is one-hot, which keeps the pushes within the free entries. The
  // write decision reads the head copy, which must match the entry under
  // the head pointer, and the release fields are registered from the fixed
  // result or that head.
  logic [2:0] vq_prio;

  assign vq_prio = u_writeback.prio_r;

  always_comb begin
    queue_ok = (vq_count <= (VQ_PTR_W + 1)'(VQ_DEPTH)) && (vq_tail == vq_head + VQ_PTR_W'(vq_count))
        && (vq_prio != '0) && ((vq_prio & (vq_prio - 3'd1)) == '0)
        && (u_writeback.head_entry_r == u_writeback.vq_r[vq_head])
        && (u_writeback.release_warp_r == (fixed_valid ? fixed_warp : vq_warp[vq_head]))
        && (u_writeback.release_reg_r == (fixed_valid ? fixed_dst : vq_dst[vq_head]));
  end

  // Registered bank compare against the present requests and ages
  // A stale bit could grant a bank to two collectors, which would then both
  // take the OR of their rows.
  always_comb begin
    arbiter_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_COLLECTORS; c++) begin
        logic older_request;
        older_request = 1'b0;
        for (int d = 0; d < NUM_COLLECTORS; d++) begin
          if (d != c) begin
            older_request = older_request | (coll_req[d][b] & coll_older[d][c]);
          end
        end
        if (u_bank_arbiter.blocked_r[b][c] != older_request) begin
          arbiter_ok = 1'b0;
        end
      end
    end
  end

  // Checks and induction parts
  // Every check is asserted in the cycle it describes. Without
  // CWS_READ_ORDER_PART all of them are asserted from reset. With it, every
  // check is assumed for the cycle before and only the checks of that part
  // are asserted: part 0 all but two, part 1 and 2 one each, so the three
  // together are one induction step for all checks and each solver run
  // stays short. Part 3 asserts them all under the same assumption, for
  // the bounded trace task.
  typedef enum int {
    CHECK_SCHED,
    CHECK_ORDER,
    CHECK_PLACED,
    CHECK_SLOTS,
    CHECK_EXPECT,
    CHECK_FLIGHT,
    CHECK_WRITTEN,
    CHECK_SB_WRITE,
    CHECK_SB_UNIQUE,
    CHECK_EXCLUSIVE,
    CHECK_DATA,
    CHECK_BOOKINGS,
    CHECK_CREDITS,
    CHECK_ELIGIBLE,
    CHECK_SB_READS,
    CHECK_WBUF,
    CHECK_RF,
    CHECK_QUEUE,
    CHECK_ISSUE_ORDER,
    CHECK_READ_ORDER,
    CHECK_ARBITER,
    NUM_CHECKS
  } check_e;

  logic [NUM_CHECKS-1:0] checks;
  logic [NUM_CHECKS-1:0] asserted;

  always_comb begin
    checks[CHECK_SCHED] = sched_ok;
    checks[CHECK_ORDER] = order_ok;
    checks[CHECK_PLACED] = placed_ok;
    checks[CHECK_SLOTS] = slots_ok;
    checks[CHECK_EXPECT] = expect_ok;
    checks[CHECK_FLIGHT] = flight_ok;
    checks[CHECK_WRITTEN] = written_ok;
    checks[CHECK_SB_WRITE] = sb_write_ok;
    checks[CHECK_SB_UNIQUE] = sb_unique_ok;
    checks[CHECK_EXCLUSIVE] = exclusive_ok;
    checks[CHECK_DATA] = data_ok;
    checks[CHECK_BOOKINGS] = bookings_ok;
    checks[CHECK_CREDITS] = credits_ok;
    checks[CHECK_ELIGIBLE] = eligible_ok;
    checks[CHECK_SB_READS] = sb_reads_ok;
    checks[CHECK_WBUF] = wbuf_ok;
    checks[CHECK_RF] = rf_ok;
    checks[CHECK_QUEUE] = queue_ok;
    checks[CHECK_ISSUE_ORDER] = issue_order_ok;
    checks[CHECK_READ_ORDER] = port_order_ok == '1;
    checks[CHECK_ARBITER] = arbiter_ok;
  end

`ifdef CWS_READ_ORDER_PART
  logic held_r = 1'b1;

  always_ff @(posedge i_clk) begin
    held_r <= init_r || (checks == '1);
  end

  always_comb begin
    asserted = '0;
    case (`CWS_READ_ORDER_PART)
      1: asserted[CHECK_ELIGIBLE] = 1'b1;
      2: asserted[CHECK_SB_READS] = 1'b1;
      3: asserted = '1;
      default: begin
        asserted                 = '1;
        asserted[CHECK_ELIGIBLE] = 1'b0;
        asserted[CHECK_SB_READS] = 1'b0;
      end
    endcase
    assume (held_r);
  end
`else
  assign asserted = '1;
`endif

  always_comb begin
    if (rst_n) begin
      a_sched : assert (!asserted[CHECK_SCHED] || sched_ok);
      a_order : assert (!asserted[CHECK_ORDER] || order_ok);
      a_placed : assert (!asserted[CHECK_PLACED] || placed_ok);
      a_slots : assert (!asserted[CHECK_SLOTS] || slots_ok);
      a_expect : assert (!asserted[CHECK_EXPECT] || expect_ok);
      a_flight : assert (!asserted[CHECK_FLIGHT] || flight_ok);
      a_written : assert (!asserted[CHECK_WRITTEN] || written_ok);
      a_sb_write : assert (!asserted[CHECK_SB_WRITE] || sb_write_ok);
      a_sb_unique : assert (!asserted[CHECK_SB_UNIQUE] || sb_unique_ok);
      a_exclusive : assert (!asserted[CHECK_EXCLUSIVE] || exclusive_ok);
      a_data : assert (!asserted[CHECK_DATA] || data_ok);
      a_bookings : assert (!asserted[CHECK_BOOKINGS] || bookings_ok);
      a_credits : assert (!asserted[CHECK_CREDITS] || credits_ok);
      a_eligible : assert (!asserted[CHECK_ELIGIBLE] || eligible_ok);
      a_sb_reads : assert (!asserted[CHECK_SB_READS] || sb_reads_ok);
      a_wbuf : assert (!asserted[CHECK_WBUF] || wbuf_ok);
      a_rf : assert (!asserted[CHECK_RF] || rf_ok);
      a_queue : assert (!asserted[CHECK_QUEUE] || queue_ok);
      p_issue_in_order : assert (!asserted[CHECK_ISSUE_ORDER] || issue_order_ok);
      a_arbiter : assert (!asserted[CHECK_ARBITER] || arbiter_ok);
    end
  end

  // Read order: every operand of the tracked register is the latest earlier
  // write of the tracked warp in every lane written so far
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_comb begin
      if (rst_n) begin
        p_read_order : assert (!asserted[CHECK_READ_ORDER] || port_order_ok[p]);
      end
    end
  end

`ifdef CWS_PROOF_COVER
  // Depth witness
  // One trace that fills a write buffer, drains it empty, and writes a
  // fixed-latency result while an older variable-latency result is still out.
  logic [NUM_BANKS-1:0] full_seen_r;
  logic [NUM_BANKS-1:0] drained_r;
  logic                 overtaken_r;
  logic                 overtake;

  assign overtake =
      (alu_result_valid && ((alu_pipe_r[SPEC_ALU_LATENCY-1].older_var & var_out) != '0))
      || (fma_result_valid && ((fma_pipe_r[SPEC_FMA_LATENCY-1].older_var & var_out) != '0));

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
