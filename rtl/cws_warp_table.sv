module cws_warp_table
  import cws_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_launch_valid,
  input  launch_t                              i_launch,
  output logic                                 o_launch_accept,
  output logic                                 o_launch_error,
  output logic [2:0]                           o_launch_error_cause,
  input  logic                                 i_issue_fault_valid,
  input  logic [WARP_W-1:0]                    i_issue_fault_warp,
  input  logic [PC_W-1:0]                      i_issue_fault_pc,
  input  logic [3:0]                           i_issue_fault_cause,
  input  logic                                 i_div_resp_valid,
  input  ctrl_resp_t                           i_div_resp,
  input  logic [NUM_WARPS-1:0]                 i_warp_quiet,
  output logic                                 o_event_valid,
  output event_t                               o_event,
  output logic [NUM_WARPS-1:0][1:0]            o_warp_state,
  output logic [NUM_WARPS-1:0]                 o_can_issue,
  output logic [NUM_WARPS-1:0]                 o_waiting,
  output logic [NUM_WARPS-1:0]                 o_fetch_enable,
  output logic [NUM_WARPS-1:0]                 o_launch_pulse,
  output logic [NUM_WARPS-1:0]                 o_flush,
  output logic [NUM_WARPS-1:0]                 o_event_release,
  output logic [NUM_WARPS-1:0][ALLOC_W-1:0]    o_alloc_base,
  output logic [NUM_WARPS-1:0][ALLOC_W-1:0]    o_alloc_size,
  output logic                                 o_div_launch_valid,
  output logic [WARP_W-1:0]                    o_div_launch_warp,
  output logic [NUM_LANES-1:0]                 o_div_launch_mask,
  output logic                                 o_fault_valid,
  output logic [WARP_W-1:0]                    o_fault_warp,
  output logic [PC_W-1:0]                      o_fault_pc,
  output logic [3:0]                           o_fault_cause
);

  assign o_launch_accept = 1'b0;
  assign o_launch_error = 1'b0;
  assign o_launch_error_cause = '0;
  assign o_event_valid = 1'b0;
  assign o_event = '0;
  assign o_warp_state = '0;
  assign o_can_issue = '0;
  assign o_waiting = '0;
  assign o_fetch_enable = '0;
  assign o_launch_pulse = '0;
  assign o_flush = '0;
  assign o_event_release = '0;
  assign o_alloc_base = '0;
  assign o_alloc_size = '0;
  assign o_div_launch_valid = 1'b0;
  assign o_div_launch_warp = '0;
  assign o_div_launch_mask = '0;
  assign o_fault_valid = 1'b0;
  assign o_fault_warp = '0;
  assign o_fault_pc = '0;
  assign o_fault_cause = '0;

endmodule
