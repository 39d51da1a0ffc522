module cws_uop_buffer
  import cws_pkg::*;
#(
  parameter div_build_e DIVERGENCE = DIV_STACK
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_fill_valid,
  input  logic [WARP_W-1:0]                    i_fill_warp,
  input  uop_t                                 i_fill_uop,
  output logic [NUM_WARPS-1:0]                 o_fill_ready,
  input  logic [NUM_WARPS-1:0]                 i_fetch_enable,
  input  logic [NUM_WARPS-1:0]                 i_flush,
  input  logic [NUM_WARPS-1:0]                 i_event_release,
  input  logic [NUM_WARPS-1:0][ALLOC_W-1:0]    i_alloc_base,
  input  logic [NUM_WARPS-1:0][ALLOC_W-1:0]    i_alloc_size,
  input  logic                                 i_pop_valid,
  input  logic [WARP_W-1:0]                    i_pop_warp,
  output logic [NUM_WARPS-1:0]                 o_head_valid,
  output ibuf_entry_t [NUM_WARPS-1:0]          o_head,
  output logic [NUM_WARPS-1:0]                 o_second_valid,
  output ibuf_entry_t [NUM_WARPS-1:0]          o_second
);

  assign o_fill_ready = '0;
  assign o_head_valid = '0;
  assign o_head = '0;
  assign o_second_valid = '0;
  assign o_second = '0;

endmodule
