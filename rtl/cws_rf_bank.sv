module cws_rf_bank
  import cws_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_read_valid,
  input  logic [ROW_W-1:0]              i_read_row,
  output row_data_t                     o_read_data,
  input  bank_write_t                   i_write,
  input  row_data_t                     i_write_data,
  input  logic [2:0]                    i_booked,
  output logic [2:0]                    o_used,
  output logic                          o_drain_urgent
);

  assign o_read_data = '0;
  assign o_used = '0;
  assign o_drain_urgent = 1'b0;

endmodule
