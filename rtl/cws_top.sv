// Cuyuni-WS issue stage, top level
//
// Micro-ops enter per-warp buffers, the scheduler issues one warp per cycle
// into an operand collector, the collectors read the four register-file
// banks through the bank arbiter, and dispatch sends each micro-op with its
// operands to one of the five execution ports or to the divergence unit.
// Writeback takes results back into the banks and releases the scoreboard.

module cws_top
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Micro-op fill
    input  logic                 i_uop_valid,
    input  logic [   WARP_W-1:0] i_uop_warp,
    input  uop_t                 i_uop,
    output logic [NUM_WARPS-1:0] o_uop_ready,

    // Front-end events
    output logic   o_event_valid,
    output event_t o_event,

    // ALU port
    output logic                   o_alu_valid,
    output disp_t                  o_alu,
    output operands_t              o_alu_operands,
    input  logic                   i_alu_result_valid,
    input  logic      [WARP_W-1:0] i_alu_result_warp,
    input  logic      [ REG_W-1:0] i_alu_result_dst,
    input  row_data_t              i_alu_result_data,

    // FMA port
    output logic                   o_fma_valid,
    output disp_t                  o_fma,
    output operands_t              o_fma_operands,
    input  logic                   i_fma_result_valid,
    input  logic      [WARP_W-1:0] i_fma_result_warp,
    input  logic      [ REG_W-1:0] i_fma_result_dst,
    input  row_data_t              i_fma_result_data,

    // SFU port
    output logic      o_sfu_valid,
    input  logic      i_sfu_ready,
    output disp_t     o_sfu,
    output operands_t o_sfu_operands,
    input  logic      i_sfu_result_valid,
    output logic      o_sfu_result_ready,
    input  vres_t     i_sfu_result,
    input  row_data_t i_sfu_result_data,

    // LSU port
    output logic      o_lsu_valid,
    input  logic      i_lsu_ready,
    output disp_t     o_lsu,
    output operands_t o_lsu_operands,
    input  logic      i_lsu_result_valid,
    output logic      o_lsu_result_ready,
    input  vres_t     i_lsu_result,
    input  row_data_t i_lsu_result_data,

    // MMA port
    output logic      o_mma_valid,
    input  logic      i_mma_ready,
    output disp_t     o_mma,
    output operands_t o_mma_operands,
    input  logic      i_mma_result_valid,
    output logic      o_mma_result_ready,
    input  vres_t     i_mma_result,
    input  row_data_t i_mma_result_data,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Issue trace
    output logic   o_trace_valid,
    output trace_t o_trace
);

  // Warp control
  logic                                                                      policy;
  logic                                                                      apb_launch_valid;
  launch_t                                                                   apb_launch;
  logic                                                                      launch_accept;
  logic                                                                      launch_error;
  logic         [                        2:0]                                launch_error_cause;
  logic         [              NUM_WARPS-1:0][               1:0]            warp_state;
  logic         [              NUM_WARPS-1:0]                                can_issue;
  logic         [              NUM_WARPS-1:0]                                waiting;
  logic         [              NUM_WARPS-1:0]                                fetch_enable;
  logic         [              NUM_WARPS-1:0]                                launch_pulse;
  logic         [              NUM_WARPS-1:0]                                warp_flush;
  logic         [              NUM_WARPS-1:0]                                event_release;
  logic         [              NUM_WARPS-1:0][       ALLOC_W-1:0]            alloc_base;
  logic         [              NUM_WARPS-1:0][       ALLOC_W-1:0]            alloc_size;
  logic         [              NUM_WARPS-1:0]                                warp_quiet;
  logic                                                                      div_launch_valid;
  logic         [                 WARP_W-1:0]                                div_launch_warp;
  logic         [              NUM_LANES-1:0]                                div_launch_mask;
  logic                                                                      fault_valid;
  logic         [                 WARP_W-1:0]                                fault_warp;
  logic         [                   PC_W-1:0]                                fault_pc;
  logic         [                        3:0]                                fault_cause;

  // Buffers and issue
  logic         [              NUM_WARPS-1:0]                                head_valid;
  ibuf_entry_t  [              NUM_WARPS-1:0]                                head;
  logic         [              NUM_WARPS-1:0]                                second_valid;
  ibuf_entry_t  [              NUM_WARPS-1:0]                                second;
  logic         [              NUM_WARPS-1:0]                                head_blocked;
  logic         [              NUM_WARPS-1:0]                                second_blocked;
  logic         [              NUM_WARPS-1:0][     NUM_LANES-1:0]            active_mask;
  logic                                                                      issue_valid;
  logic         [                 COLL_W-1:0]                                issue_coll;
  issue_t                                                                    issue;
  logic                                                                      issue_fault_valid;
  logic         [                 WARP_W-1:0]                                issue_fault_warp;
  logic         [                   PC_W-1:0]                                issue_fault_pc;
  logic         [                        3:0]                                issue_fault_cause;
  logic                                                                      stall_valid;
  logic         [                        2:0]                                stall_cause;

  // Collectors and banks
  logic         [         NUM_COLLECTORS-1:0]                                coll_busy;
  logic         [         NUM_COLLECTORS-1:0]                                coll_reuse_valid;
  logic         [         NUM_COLLECTORS-1:0][        WARP_W-1:0]            coll_reuse_warp;
  logic         [         NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]            coll_older;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            coll_req;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0][ROW_W-1:0] coll_req_row;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            coll_req_keep;
  reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0]                                read_release;
  issue_t       [         NUM_COLLECTORS-1:0]                                coll_uop;
  logic         [         NUM_COLLECTORS-1:0][        WARP_W-1:0]            coll_warp;
  logic         [         NUM_COLLECTORS-1:0]                                coll_var;
  logic         [         NUM_COLLECTORS-1:0]                                coll_ready;
  operands_t    [         NUM_COLLECTORS-1:0]                                coll_operands;
  logic         [              NUM_BANKS-1:0]                                read_valid;
  logic         [              NUM_BANKS-1:0][         ROW_W-1:0]            read_row;
  logic         [         NUM_COLLECTORS-1:0][     NUM_BANKS-1:0]            read_grant;
  row_data_t    [              NUM_BANKS-1:0]                                bank_data;
  logic         [              NUM_BANKS-1:0]                                drain_urgent;
  logic         [              NUM_BANKS-1:0][               2:0]            bank_used;

  // Dispatch and writeback
  logic                                                                      dispatch_valid;
  logic         [                 COLL_W-1:0]                                dispatch_coll;
  logic         [                        2:0]                                dispatch_unit;
  logic                                                                      ctrl_valid;
  logic                                                                      ctrl_ready;
  ctrl_req_t                                                                 ctrl_req;
  logic                                                                      div_resp_valid;
  ctrl_resp_t                                                                div_resp;
  booking_t                                                                  booking;
  logic         [              NUM_BANKS-1:0][               2:0]            booked;
  bank_write_t  [              NUM_BANKS-1:0]                                bank_write;
  row_data_t                                                                 bank_write_data;
  reg_release_t                                                              write_release;
  logic                                                                      booked_write_valid;
  logic         [                 BANK_W-1:0]                                booked_write_bank;
  logic                                                                      var_write_valid;
  logic         [                 BANK_W-1:0]                                var_write_bank;
  logic                                                                      starve_valid;
  logic         [                 BANK_W-1:0]                                starve_bank;
  logic                                                                      lsu_done_valid;
  logic         [                 WARP_W-1:0]                                lsu_done_warp;
  logic                                                                      sfu_done_valid;
  logic         [                 WARP_W-1:0]                                sfu_done_warp;
  logic                                                                      mma_done_valid;
  logic         [                 WARP_W-1:0]                                mma_done_warp;
  logic                                                                      retire_valid;
  logic         [                 WARP_W-1:0]                                retire_warp;

  // APB register block
  cws_apb_regs #(
      .DIVERGENCE(DIVERGENCE)
  ) u_apb_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .i_pstrb             (i_pstrb),
      .i_pprot             (i_pprot),
      .o_pready            (o_pready),
      .o_prdata            (o_prdata),
      .o_pslverr           (o_pslverr),
      .o_policy            (policy),
      .o_launch_valid      (apb_launch_valid),
      .o_launch            (apb_launch),
      .i_launch_accept     (launch_accept),
      .i_launch_error      (launch_error),
      .i_launch_error_cause(launch_error_cause),
      .i_warp_state        (warp_state),
      .i_fault_valid       (fault_valid),
      .i_fault_warp        (fault_warp),
      .i_fault_pc          (fault_pc),
      .i_fault_cause       (fault_cause),
      .i_issue_valid       (issue_valid),
      .i_read_valid        (read_valid),
      .i_stall_valid       (stall_valid),
      .i_stall_cause       (stall_cause)
  );

  // Warp table
  cws_warp_table u_warp_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_launch_valid      (apb_launch_valid),
      .i_launch            (apb_launch),
      .o_launch_accept     (launch_accept),
      .o_launch_error      (launch_error),
      .o_launch_error_cause(launch_error_cause),
      .i_issue_fault_valid (issue_fault_valid),
      .i_issue_fault_warp  (issue_fault_warp),
      .i_issue_fault_pc    (issue_fault_pc),
      .i_issue_fault_cause (issue_fault_cause),
      .i_div_resp_valid    (div_resp_valid),
      .i_div_resp          (div_resp),
      .i_warp_quiet        (warp_quiet),
      .o_event_valid       (o_event_valid),
      .o_event             (o_event),
      .o_warp_state        (warp_state),
      .o_can_issue         (can_issue),
      .o_waiting           (waiting),
      .o_fetch_enable      (fetch_enable),
      .o_launch_pulse      (launch_pulse),
      .o_flush             (warp_flush),
      .o_event_release     (event_release),
      .o_alloc_base        (alloc_base),
      .o_alloc_size        (alloc_size),
      .o_div_launch_valid  (div_launch_valid),
      .o_div_launch_warp   (div_launch_warp),
      .o_div_launch_mask   (div_launch_mask),
      .o_fault_valid       (fault_valid),
      .o_fault_warp        (fault_warp),
      .o_fault_pc          (fault_pc),
      .o_fault_cause       (fault_cause)
  );

  // Micro-op buffers
  cws_uop_buffer #(
      .DIVERGENCE(DIVERGENCE)
  ) u_uop_buffer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fill_valid   (i_uop_valid),
      .i_fill_warp    (i_uop_warp),
      .i_fill_uop     (i_uop),
      .o_fill_ready   (o_uop_ready),
      .i_fetch_enable (fetch_enable),
      .i_flush        (warp_flush),
      .i_event_release(event_release),
      .i_alloc_base   (alloc_base),
      .i_alloc_size   (alloc_size),
      .i_pop_valid    (issue_valid),
      .i_pop_warp     (issue.warp),
      .o_head_valid   (head_valid),
      .o_head         (head),
      .o_second_valid (second_valid),
      .o_second       (second)
  );

  // Scoreboard
  cws_scoreboard u_scoreboard (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (launch_pulse),
      .i_head          (head),
      .i_second        (second),
      .o_head_blocked  (head_blocked),
      .o_second_blocked(second_blocked),
      .i_issue_valid   (issue_valid),
      .i_issue         (issue),
      .i_read_release  (read_release),
      .i_write_release (write_release)
  );

  // Scheduler
  cws_scheduler #(
      .DIVERGENCE(DIVERGENCE)
  ) u_scheduler (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_policy          (policy),
      .i_launch_valid    (launch_accept),
      .i_launch_warp     (apb_launch.warp),
      .i_can_issue       (can_issue),
      .i_waiting         (waiting),
      .i_head_valid      (head_valid),
      .i_head            (head),
      .i_second_valid    (second_valid),
      .i_second          (second),
      .i_head_blocked    (head_blocked),
      .i_second_blocked  (second_blocked),
      .i_active_mask     (active_mask),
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

  // Operand collectors and crossbar
  cws_collector u_collector (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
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
      .i_warp_flush    (warp_flush),
      .o_read_release  (read_release),
      .o_uop           (coll_uop),
      .o_ready         (coll_ready),
      .o_operands      (coll_operands),
      .i_dispatch_valid(dispatch_valid),
      .i_dispatch_coll (dispatch_coll)
  );

  // Collector warps and waits for the scheduler's control rule
  always_comb begin
    for (int c = 0; c < NUM_COLLECTORS; c++) begin
      coll_warp[c] = coll_uop[c].warp;
      coll_var[c]  = (coll_uop[c].entry.unit == UNIT_SFU) ||
          (coll_uop[c].entry.unit == UNIT_LSU) || (coll_uop[c].entry.unit == UNIT_MMA);
    end
  end

  // Bank arbiter
  cws_bank_arbiter u_bank_arbiter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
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

  // Register-file banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    cws_rf_bank u_rf_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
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
  cws_dispatch #(
      .DIVERGENCE(DIVERGENCE)
  ) u_dispatch (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_coll_busy         (coll_busy),
      .i_coll_ready        (coll_ready),
      .i_coll_uop          (coll_uop),
      .i_coll_operands     (coll_operands),
      .i_coll_older        (coll_older),
      .o_dispatch_valid    (dispatch_valid),
      .o_dispatch_coll     (dispatch_coll),
      .o_dispatch_unit     (dispatch_unit),
      .o_alu_valid         (o_alu_valid),
      .o_alu               (o_alu),
      .o_alu_operands      (o_alu_operands),
      .o_fma_valid         (o_fma_valid),
      .o_fma               (o_fma),
      .o_fma_operands      (o_fma_operands),
      .o_sfu_valid         (o_sfu_valid),
      .i_sfu_ready         (i_sfu_ready),
      .o_sfu               (o_sfu),
      .o_sfu_operands      (o_sfu_operands),
      .o_lsu_valid         (o_lsu_valid),
      .i_lsu_ready         (i_lsu_ready),
      .o_lsu               (o_lsu),
      .o_lsu_operands      (o_lsu_operands),
      .o_mma_valid         (o_mma_valid),
      .i_mma_ready         (i_mma_ready),
      .o_mma               (o_mma),
      .o_mma_operands      (o_mma_operands),
      .o_ctrl_valid        (ctrl_valid),
      .i_ctrl_ready        (ctrl_ready),
      .o_ctrl              (ctrl_req),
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
  cws_writeback u_writeback (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_booking           (booking),
      .i_alu_result_valid  (i_alu_result_valid),
      .i_alu_result_warp   (i_alu_result_warp),
      .i_alu_result_dst    (i_alu_result_dst),
      .i_alu_result_data   (i_alu_result_data),
      .i_fma_result_valid  (i_fma_result_valid),
      .i_fma_result_warp   (i_fma_result_warp),
      .i_fma_result_dst    (i_fma_result_dst),
      .i_fma_result_data   (i_fma_result_data),
      .i_sfu_result_valid  (i_sfu_result_valid),
      .o_sfu_result_ready  (o_sfu_result_ready),
      .i_sfu_result        (i_sfu_result),
      .i_sfu_result_data   (i_sfu_result_data),
      .i_lsu_result_valid  (i_lsu_result_valid),
      .o_lsu_result_ready  (o_lsu_result_ready),
      .i_lsu_result        (i_lsu_result),
      .i_lsu_result_data   (i_lsu_result_data),
      .i_mma_result_valid  (i_mma_result_valid),
      .o_mma_result_ready  (o_mma_result_ready),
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
      .i_ctrl_retire_valid (div_resp_valid),
      .i_ctrl_retire_warp  (div_resp.warp),
      .o_warp_quiet        (warp_quiet)
  );

  // Divergence unit
  if (DIVERGENCE == DIV_STACK) begin : g_div_stack
    cws_div_stack u_div_stack (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_launch_valid(div_launch_valid),
        .i_launch_warp (div_launch_warp),
        .i_launch_mask (div_launch_mask),
        .i_ctrl_valid  (ctrl_valid),
        .o_ctrl_ready  (ctrl_ready),
        .i_ctrl        (ctrl_req),
        .o_resp_valid  (div_resp_valid),
        .o_resp        (div_resp),
        .o_active_mask (active_mask)
    );
  end else begin : g_div_barrier
    cws_div_barrier u_div_barrier (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_launch_valid(div_launch_valid),
        .i_launch_warp (div_launch_warp),
        .i_launch_mask (div_launch_mask),
        .i_issue_valid (issue_valid),
        .i_issue_warp  (issue.warp),
        .i_ctrl_valid  (ctrl_valid),
        .o_ctrl_ready  (ctrl_ready),
        .i_ctrl        (ctrl_req),
        .o_resp_valid  (div_resp_valid),
        .o_resp        (div_resp),
        .o_active_mask (active_mask)
    );
  end

  // Issue trace
  assign o_trace_valid = issue_valid;
  assign o_trace.warp  = issue.warp;
  assign o_trace.pc    = issue.entry.pc;
  assign o_trace.mask  = issue.mask;

  // Assertions
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && (o_uop_ready == '0)
      && !o_sfu_result_ready && !o_lsu_result_ready && !o_mma_result_ready)
  else $error("cws_top: a ready output is high during reset");

  a_trace_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trace_valid |-> !$isunknown(o_trace))
  else $error("cws_top: issue trace record has unknown bits");

  a_event_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_valid |-> !$isunknown(o_event))
  else $error("cws_top: event has unknown bits");

  a_dispatch_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        o_alu_valid,
        o_fma_valid,
        o_sfu_valid && $rose(o_sfu_valid),
        o_lsu_valid && $rose(o_lsu_valid),
        o_mma_valid && $rose(o_mma_valid)
      }
  ))
  else $error("cws_top: more than one dispatch started in a cycle");
`endif

endmodule
