module cws_scheduler
  import cws_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_policy,
  input  logic                                 i_launch_valid,
  input  logic [WARP_W-1:0]                    i_launch_warp,
  input  logic [NUM_WARPS-1:0]                 i_can_issue,
  input  logic [NUM_WARPS-1:0]                 i_waiting,
  input  logic [NUM_WARPS-1:0]                 i_head_valid,
  input  ibuf_entry_t [NUM_WARPS-1:0]          i_head,
  input  logic [NUM_WARPS-1:0]                 i_second_valid,
  input  ibuf_entry_t [NUM_WARPS-1:0]          i_second,
  input  logic [NUM_WARPS-1:0]                 i_head_blocked,
  input  logic [NUM_WARPS-1:0]                 i_second_blocked,
  input  logic [NUM_WARPS-1:0][NUM_LANES-1:0]  i_active_mask,
  input  logic [NUM_COLLECTORS-1:0]            i_coll_busy,
  input  logic [NUM_COLLECTORS-1:0]            i_coll_reuse_valid,
  input  logic [NUM_COLLECTORS-1:0][WARP_W-1:0] i_coll_reuse_warp,
  output logic                                 o_issue_valid,
  output logic [COLL_W-1:0]                    o_issue_coll,
  output issue_t                               o_issue,
  output logic                                 o_fault_valid,
  output logic [WARP_W-1:0]                    o_fault_warp,
  output logic [PC_W-1:0]                      o_fault_pc,
  output logic [3:0]                           o_fault_cause,
  output logic                                 o_stall_valid,
  output logic [2:0]                           o_stall_cause
);

  assign o_issue_valid = 1'b0;
  assign o_issue_coll = '0;
  assign o_issue = '0;
  assign o_fault_valid = 1'b0;
  assign o_fault_warp = '0;
  assign o_fault_pc = '0;
  assign o_fault_cause = '0;
  assign o_stall_valid = 1'b1;
  assign o_stall_cause = STALL_IDLE;

endmodule
