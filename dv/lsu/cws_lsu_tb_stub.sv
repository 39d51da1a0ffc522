// Testbench stand-in for the load-store unit: it drops what it takes and answers
// nothing, so the testbench builds and its checks run before the unit exists.
// It is never shipped and is no model of the unit.

module cws_lsu_tb_stub
  import cws_pkg::*;
  import cws_lsu_pkg::*;
#(
    parameter int COUNTER_W = LSU_COUNTER_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_req_valid,
    output logic                        o_req_ready,
    input  disp_t                       i_req,
    input  operands_t                   i_req_operands,
    output logic                        o_result_valid,
    input  logic                        i_result_ready,
    output vres_t                       o_result,
    output row_data_t                   o_result_data,
    output logic                        o_mem_req_valid,
    input  logic                        i_mem_req_ready,
    output mem_req_t                    o_mem_req,
    input  logic                        i_mem_resp_valid,
    output logic                        o_mem_resp_ready,
    input  mem_resp_t                   i_mem_resp,
    output logic                        o_error_valid,
    output lsu_error_t                  o_error,
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    input  logic       [APB_ADDR_W-1:0] i_paddr,
    input  logic       [APB_DATA_W-1:0] i_pwdata,
    input  logic       [           3:0] i_pstrb,
    input  logic       [           2:0] i_pprot,
    output logic                        o_pready,
    output logic       [APB_DATA_W-1:0] o_prdata,
    output logic                        o_pslverr
);

  assign o_req_ready = i_rst_n;
  assign o_result_valid = 1'b0;
  assign o_result = '0;
  assign o_result_data = '0;
  assign o_mem_req_valid = 1'b0;
  assign o_mem_req = '0;
  assign o_mem_resp_ready = i_rst_n;
  assign o_error_valid = 1'b0;
  assign o_error = '0;
  assign o_pready = i_rst_n;
  assign o_prdata = '0;
  assign o_pslverr = 1'b0;

endmodule
