module cws_div_stack
  import cws_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_launch_valid,
  input  logic [WARP_W-1:0]                    i_launch_warp,
  input  logic [NUM_LANES-1:0]                 i_launch_mask,
  input  logic                                 i_ctrl_valid,
  output logic                                 o_ctrl_ready,
  input  ctrl_req_t                            i_ctrl,
  output logic                                 o_resp_valid,
  output ctrl_resp_t                           o_resp,
  output logic [NUM_WARPS-1:0][NUM_LANES-1:0]  o_active_mask
);

  assign o_ctrl_ready = 1'b0;
  assign o_resp_valid = 1'b0;
  assign o_resp = '0;
  assign o_active_mask = '0;

endmodule
