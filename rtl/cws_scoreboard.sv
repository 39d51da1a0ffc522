module cws_scoreboard
  import cws_pkg::*;
(
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [NUM_WARPS-1:0]                 i_clear,
  input  ibuf_entry_t [NUM_WARPS-1:0]          i_head,
  input  ibuf_entry_t [NUM_WARPS-1:0]          i_second,
  output logic [NUM_WARPS-1:0]                 o_head_blocked,
  output logic [NUM_WARPS-1:0]                 o_second_blocked,
  input  logic                                 i_issue_valid,
  input  issue_t                               i_issue,
  input  reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0] i_read_release,
  input  reg_release_t                         i_write_release
);

  assign o_head_blocked = '1;
  assign o_second_blocked = '1;

endmodule
