// Cuyuni-WS matrix-multiply-accumulate unit

module cws_mma
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;
  import cws_pkg::disp_t;
  import cws_pkg::operands_t;
  import cws_pkg::row_data_t;
  import cws_pkg::vres_t;
  import cws_mma_pkg::*;
#(
    parameter int COUNTER_W = MMA_COUNTER_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Request port
    input  logic                        i_req_valid,
    output logic                        o_req_ready,
    input  disp_t                       i_req,
    input  operands_t                   i_req_operands,
    // Result port
    output logic                        o_result_valid,
    input  logic                        i_result_ready,
    output vres_t                       o_result,
    output row_data_t                   o_result_data,
    // Error event
    output logic                        o_error_valid,
    output mma_error_t                  o_error,
    // APB4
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

endmodule
