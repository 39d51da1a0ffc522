module cws_writeback
  import cws_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  booking_t                             i_booking,
  input  logic                                 i_alu_result_valid,
  input  logic [WARP_W-1:0]                    i_alu_result_warp,
  input  logic [REG_W-1:0]                     i_alu_result_dst,
  input  row_data_t                            i_alu_result_data,
  input  logic                                 i_fma_result_valid,
  input  logic [WARP_W-1:0]                    i_fma_result_warp,
  input  logic [REG_W-1:0]                     i_fma_result_dst,
  input  row_data_t                            i_fma_result_data,
  input  logic                                 i_sfu_result_valid,
  output logic                                 o_sfu_result_ready,
  input  vres_t                                i_sfu_result,
  input  row_data_t                            i_sfu_result_data,
  input  logic                                 i_lsu_result_valid,
  output logic                                 o_lsu_result_ready,
  input  vres_t                                i_lsu_result,
  input  row_data_t                            i_lsu_result_data,
  input  logic [NUM_WARPS-1:0][ALLOC_W-1:0]    i_alloc_base,
  input  logic [NUM_BANKS-1:0][2:0]            i_bank_used,
  input  logic [NUM_BANKS-1:0][2:0]            i_booked,
  output bank_write_t [NUM_BANKS-1:0]          o_bank_write,
  output row_data_t                            o_bank_write_data,
  output reg_release_t                         o_release,
  output logic                                 o_booked_write_valid,
  output logic [BANK_W-1:0]                    o_booked_write_bank,
  output logic                                 o_var_write_valid,
  output logic [BANK_W-1:0]                    o_var_write_bank,
  output logic                                 o_starve_valid,
  output logic [BANK_W-1:0]                    o_starve_bank,
  output logic                                 o_lsu_done_valid,
  output logic [WARP_W-1:0]                    o_lsu_done_warp,
  input  logic                                 i_issue_valid,
  input  logic [WARP_W-1:0]                    i_issue_warp,
  input  logic                                 i_retire_valid,
  input  logic [WARP_W-1:0]                    i_retire_warp,
  input  logic                                 i_ctrl_retire_valid,
  input  logic [WARP_W-1:0]                    i_ctrl_retire_warp,
  output logic [NUM_WARPS-1:0]                 o_warp_quiet
);

  assign o_sfu_result_ready = 1'b0;
  assign o_lsu_result_ready = 1'b0;
  assign o_bank_write = '0;
  assign o_bank_write_data = '0;
  assign o_release = '0;
  assign o_booked_write_valid = 1'b0;
  assign o_booked_write_bank = '0;
  assign o_var_write_valid = 1'b0;
  assign o_var_write_bank = '0;
  assign o_starve_valid = 1'b0;
  assign o_starve_bank = '0;
  assign o_lsu_done_valid = 1'b0;
  assign o_lsu_done_warp = '0;
  assign o_warp_quiet = '1;

endmodule
