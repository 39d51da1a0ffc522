module cws_dispatch
  import cws_pkg::*;
(
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic [NUM_COLLECTORS-1:0]                     i_coll_busy,
  input  logic [NUM_COLLECTORS-1:0]                     i_coll_ready,
  input  issue_t [NUM_COLLECTORS-1:0]                   i_coll_uop,
  input  operands_t [NUM_COLLECTORS-1:0]                i_coll_operands,
  input  logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0] i_coll_older,
  output logic                                          o_dispatch_valid,
  output logic [COLL_W-1:0]                             o_dispatch_coll,
  output logic                                          o_alu_valid,
  output disp_t                                         o_alu,
  output operands_t                                     o_alu_operands,
  output logic                                          o_fma_valid,
  output disp_t                                         o_fma,
  output operands_t                                     o_fma_operands,
  output logic                                          o_sfu_valid,
  input  logic                                          i_sfu_ready,
  output disp_t                                         o_sfu,
  output operands_t                                     o_sfu_operands,
  output logic                                          o_lsu_valid,
  input  logic                                          i_lsu_ready,
  output disp_t                                         o_lsu,
  output operands_t                                     o_lsu_operands,
  output logic                                          o_ctrl_valid,
  input  logic                                          i_ctrl_ready,
  output ctrl_req_t                                     o_ctrl,
  output booking_t                                      o_booking,
  output logic [NUM_BANKS-1:0][2:0]                     o_booked,
  input  logic [NUM_BANKS-1:0][2:0]                     i_bank_used,
  input  logic                                          i_booked_write_valid,
  input  logic [BANK_W-1:0]                             i_booked_write_bank,
  input  logic                                          i_var_write_valid,
  input  logic [BANK_W-1:0]                             i_var_write_bank,
  input  logic                                          i_starve_valid,
  input  logic [BANK_W-1:0]                             i_starve_bank,
  input  logic                                          i_lsu_done_valid,
  input  logic [WARP_W-1:0]                             i_lsu_done_warp,
  output logic                                          o_retire_valid,
  output logic [WARP_W-1:0]                             o_retire_warp
);

  assign o_dispatch_valid = 1'b0;
  assign o_dispatch_coll = '0;
  assign o_alu_valid = 1'b0;
  assign o_alu = '0;
  assign o_alu_operands = '0;
  assign o_fma_valid = 1'b0;
  assign o_fma = '0;
  assign o_fma_operands = '0;
  assign o_sfu_valid = 1'b0;
  assign o_sfu = '0;
  assign o_sfu_operands = '0;
  assign o_lsu_valid = 1'b0;
  assign o_lsu = '0;
  assign o_lsu_operands = '0;
  assign o_ctrl_valid = 1'b0;
  assign o_ctrl = '0;
  assign o_booking = '0;
  assign o_booked = '0;
  assign o_retire_valid = 1'b0;
  assign o_retire_warp = '0;

endmodule
