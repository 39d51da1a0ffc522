module cws_collector
  import cws_pkg::*;
(
  input  logic                                                i_clk,
  input  logic                                                i_rst_n,
  input  logic                                                i_issue_valid,
  input  logic [COLL_W-1:0]                                   i_issue_coll,
  input  issue_t                                              i_issue,
  output logic [NUM_COLLECTORS-1:0]                           o_busy,
  output logic [NUM_COLLECTORS-1:0]                           o_reuse_valid,
  output logic [NUM_COLLECTORS-1:0][WARP_W-1:0]               o_reuse_warp,
  output logic [NUM_COLLECTORS-1:0][NUM_COLLECTORS-1:0]       o_older,
  output logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0]            o_req,
  output logic [NUM_COLLECTORS-1:0][NUM_BANKS-1:0][ROW_W-1:0] o_req_row,
  input  logic [NUM_BANKS-1:0]                                i_read_valid,
  input  logic [NUM_BANKS-1:0][ROW_W-1:0]                     i_read_row,
  input  logic [NUM_BANKS-1:0][COLL_W-1:0]                    i_read_coll,
  input  row_data_t [NUM_BANKS-1:0]                           i_bank_data,
  input  reg_release_t                                        i_write_release,
  input  logic [NUM_WARPS-1:0]                                i_warp_flush,
  output reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0]          o_read_release,
  output issue_t [NUM_COLLECTORS-1:0]                         o_uop,
  output logic [NUM_COLLECTORS-1:0]                           o_ready,
  output operands_t [NUM_COLLECTORS-1:0]                      o_operands,
  input  logic                                                i_dispatch_valid,
  input  logic [COLL_W-1:0]                                   i_dispatch_coll
);

  assign o_busy = '0;
  assign o_reuse_valid = '0;
  assign o_reuse_warp = '0;
  assign o_older = '0;
  assign o_req = '0;
  assign o_req_row = '0;
  assign o_read_release = '0;
  assign o_uop = '0;
  assign o_ready = '0;
  assign o_operands = '0;

endmodule
