module cws_sram_1rw #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_enable,
  input  logic              i_write,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  assign o_rdata = '0;

endmodule
