// Stands in for cws_top in gate-level runs, so that the top-level testbench,
// which sets the build parameter, can instantiate the netlist

// Build that the netlist was synthesized from
`ifndef CWS_NETLIST_DIVERGENCE
`define CWS_NETLIST_DIVERGENCE DIV_STACK
`endif

module cws_top
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Micro-op fill
    input  logic                 i_uop_valid,
    input  logic [   WARP_W-1:0] i_uop_warp,
    input  uop_t                 i_uop,
    output logic [NUM_WARPS-1:0] o_uop_ready,

    // Front-end events
    output logic   o_event_valid,
    output event_t o_event,

    // ALU port
    output logic                   o_alu_valid,
    output disp_t                  o_alu,
    output operands_t              o_alu_operands,
    input  logic                   i_alu_result_valid,
    input  logic      [WARP_W-1:0] i_alu_result_warp,
    input  logic      [ REG_W-1:0] i_alu_result_dst,
    input  row_data_t              i_alu_result_data,

    // FMA port
    output logic                   o_fma_valid,
    output disp_t                  o_fma,
    output operands_t              o_fma_operands,
    input  logic                   i_fma_result_valid,
    input  logic      [WARP_W-1:0] i_fma_result_warp,
    input  logic      [ REG_W-1:0] i_fma_result_dst,
    input  row_data_t              i_fma_result_data,

    // SFU port
    output logic      o_sfu_valid,
    input  logic      i_sfu_ready,
    output disp_t     o_sfu,
    output operands_t o_sfu_operands,
    input  logic      i_sfu_result_valid,
    output logic      o_sfu_result_ready,
    input  vres_t     i_sfu_result,
    input  row_data_t i_sfu_result_data,

    // LSU port
    output logic      o_lsu_valid,
    input  logic      i_lsu_ready,
    output disp_t     o_lsu,
    output operands_t o_lsu_operands,
    input  logic      i_lsu_result_valid,
    output logic      o_lsu_result_ready,
    input  vres_t     i_lsu_result,
    input  row_data_t i_lsu_result_data,

    // MMA port
    output logic      o_mma_valid,
    input  logic      i_mma_ready,
    output disp_t     o_mma,
    output operands_t o_mma_operands,
    input  logic      i_mma_result_valid,
    output logic      o_mma_result_ready,
    input  vres_t     i_mma_result,
    input  row_data_t i_mma_result_data,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Issue trace
    output logic   o_trace_valid,
    output trace_t o_trace
);

  // The netlist holds one build alone
  initial begin
    if (DIVERGENCE != `CWS_NETLIST_DIVERGENCE) begin
      $fatal(1, "the testbench asks for DIVERGENCE %0d, the netlist holds DIVERGENCE %0d",
             DIVERGENCE, `CWS_NETLIST_DIVERGENCE);
    end
  end

  cws_top_netlist u_netlist (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_uop_valid(i_uop_valid),
      .i_uop_warp(i_uop_warp),
      .i_uop(i_uop),
      .o_uop_ready(o_uop_ready),
      .o_event_valid(o_event_valid),
      .o_event(o_event),
      .o_alu_valid(o_alu_valid),
      .o_alu(o_alu),
      .o_alu_operands(o_alu_operands),
      .i_alu_result_valid(i_alu_result_valid),
      .i_alu_result_warp(i_alu_result_warp),
      .i_alu_result_dst(i_alu_result_dst),
      .i_alu_result_data(i_alu_result_data),
      .o_fma_valid(o_fma_valid),
      .o_fma(o_fma),
      .o_fma_operands(o_fma_operands),
      .i_fma_result_valid(i_fma_result_valid),
      .i_fma_result_warp(i_fma_result_warp),
      .i_fma_result_dst(i_fma_result_dst),
      .i_fma_result_data(i_fma_result_data),
      .o_sfu_valid(o_sfu_valid),
      .i_sfu_ready(i_sfu_ready),
      .o_sfu(o_sfu),
      .o_sfu_operands(o_sfu_operands),
      .i_sfu_result_valid(i_sfu_result_valid),
      .o_sfu_result_ready(o_sfu_result_ready),
      .i_sfu_result(i_sfu_result),
      .i_sfu_result_data(i_sfu_result_data),
      .o_lsu_valid(o_lsu_valid),
      .i_lsu_ready(i_lsu_ready),
      .o_lsu(o_lsu),
      .o_lsu_operands(o_lsu_operands),
      .i_lsu_result_valid(i_lsu_result_valid),
      .o_lsu_result_ready(o_lsu_result_ready),
      .i_lsu_result(i_lsu_result),
      .i_lsu_result_data(i_lsu_result_data),
      .o_mma_valid(o_mma_valid),
      .i_mma_ready(i_mma_ready),
      .o_mma(o_mma),
      .o_mma_operands(o_mma_operands),
      .i_mma_result_valid(i_mma_result_valid),
      .o_mma_result_ready(o_mma_result_ready),
      .i_mma_result(i_mma_result),
      .i_mma_result_data(i_mma_result_data),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_pready(o_pready),
      .o_prdata(o_prdata),
      .o_pslverr(o_pslverr),
      .o_trace_valid(o_trace_valid),
      .o_trace(o_trace)
  );

endmodule
