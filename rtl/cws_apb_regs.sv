module cws_apb_regs
  import cws_pkg::*;
#(
  parameter div_build_e DIVERGENCE = DIV_STACK
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_psel,
  input  logic                                 i_penable,
  input  logic                                 i_pwrite,
  input  logic [APB_ADDR_W-1:0]                i_paddr,
  input  logic [APB_DATA_W-1:0]                i_pwdata,
  input  logic [3:0]                           i_pstrb,
  input  logic [2:0]                           i_pprot,
  output logic                                 o_pready,
  output logic [APB_DATA_W-1:0]                o_prdata,
  output logic                                 o_pslverr,
  output logic                                 o_policy,
  output logic                                 o_launch_valid,
  output launch_t                              o_launch,
  input  logic                                 i_launch_accept,
  input  logic                                 i_launch_error,
  input  logic [2:0]                           i_launch_error_cause,
  input  logic [NUM_WARPS-1:0][1:0]            i_warp_state,
  input  logic                                 i_fault_valid,
  input  logic [WARP_W-1:0]                    i_fault_warp,
  input  logic [PC_W-1:0]                      i_fault_pc,
  input  logic [3:0]                           i_fault_cause,
  input  logic                                 i_issue_valid,
  input  logic                                 i_stall_valid,
  input  logic [2:0]                           i_stall_cause
);

  assign o_pready = 1'b0;
  assign o_prdata = '0;
  assign o_pslverr = 1'b0;
  assign o_policy = POLICY_GTO;
  assign o_launch_valid = 1'b0;
  assign o_launch = '0;

endmodule
