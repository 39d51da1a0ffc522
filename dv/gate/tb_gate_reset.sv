// Gate-level reset check: every register starts unknown, and every control
// output must be known once reset ends, with the readies low during reset

`ifndef CWS_NETLIST_DIVERGENCE
`define CWS_NETLIST_DIVERGENCE DIV_STACK
`endif

module tb_gate_reset;
  import cws_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int CHECK_CYCLES = 20;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Block ports
  // The data outputs are connected but left unchecked, so they go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       uop_valid;
  logic      [    WARP_W-1:0] uop_warp;
  uop_t                       uop;
  logic      [ NUM_WARPS-1:0] uop_ready;
  logic                       event_valid;
  event_t                     event_out;
  logic                       alu_valid;
  disp_t                      alu_disp;
  operands_t                  alu_operands;
  logic                       fma_valid;
  disp_t                      fma_disp;
  operands_t                  fma_operands;
  logic                       sfu_valid;
  disp_t                      sfu_disp;
  operands_t                  sfu_operands;
  logic                       sfu_result_ready;
  logic                       lsu_valid;
  disp_t                      lsu_disp;
  operands_t                  lsu_operands;
  logic                       lsu_result_ready;
  logic                       mma_valid;
  disp_t                      mma_disp;
  operands_t                  mma_operands;
  logic                       mma_result_ready;
  logic                       pready;
  logic      [APB_DATA_W-1:0] prdata;
  logic                       pslverr;
  logic                       trace_valid;
  trace_t                     trace;
  /* verilator lint_on UNUSEDSIGNAL */

  int                         error_count;

  // Idle inputs: nothing valid, execution units ready, data zero
  assign uop_valid = 1'b0;
  assign uop_warp  = '0;
  assign uop       = '0;

  cws_top #(
      .DIVERGENCE(`CWS_NETLIST_DIVERGENCE)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_uop_valid       (uop_valid),
      .i_uop_warp        (uop_warp),
      .i_uop             (uop),
      .o_uop_ready       (uop_ready),
      .o_event_valid     (event_valid),
      .o_event           (event_out),
      .o_alu_valid       (alu_valid),
      .o_alu             (alu_disp),
      .o_alu_operands    (alu_operands),
      .i_alu_result_valid(1'b0),
      .i_alu_result_warp ('0),
      .i_alu_result_dst  ('0),
      .i_alu_result_data ('0),
      .o_fma_valid       (fma_valid),
      .o_fma             (fma_disp),
      .o_fma_operands    (fma_operands),
      .i_fma_result_valid(1'b0),
      .i_fma_result_warp ('0),
      .i_fma_result_dst  ('0),
      .i_fma_result_data ('0),
      .o_sfu_valid       (sfu_valid),
      .i_sfu_ready       (1'b1),
      .o_sfu             (sfu_disp),
      .o_sfu_operands    (sfu_operands),
      .i_sfu_result_valid(1'b0),
      .o_sfu_result_ready(sfu_result_ready),
      .i_sfu_result      ('0),
      .i_sfu_result_data ('0),
      .o_lsu_valid       (lsu_valid),
      .i_lsu_ready       (1'b1),
      .o_lsu             (lsu_disp),
      .o_lsu_operands    (lsu_operands),
      .i_lsu_result_valid(1'b0),
      .o_lsu_result_ready(lsu_result_ready),
      .i_lsu_result      ('0),
      .i_lsu_result_data ('0),
      .o_mma_valid       (mma_valid),
      .i_mma_ready       (1'b1),
      .o_mma             (mma_disp),
      .o_mma_operands    (mma_operands),
      .i_mma_result_valid(1'b0),
      .o_mma_result_ready(mma_result_ready),
      .i_mma_result      ('0),
      .i_mma_result_data ('0),
      .i_psel            (1'b0),
      .i_penable         (1'b0),
      .i_pwrite          (1'b0),
      .i_paddr           ('0),
      .i_pwdata          ('0),
      .i_pstrb           ('0),
      .i_pprot           ('0),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .o_trace_valid     (trace_valid),
      .o_trace           (trace)
  );

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= 40) $display("ERROR: [%0t] %s", $time, msg);
  endfunction

  function automatic void expect_known(string name, logic value);
    if ($isunknown(value)) fail($sformatf("%s is unknown after reset", name));
  endfunction

  function automatic void expect_low(string name, logic value);
    if (value !== 1'b0) fail($sformatf("%s is %b during reset, not low", name, value));
  endfunction

  // Every control output
  function automatic void check_controls();
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      expect_known($sformatf("o_uop_ready[%0d]", warp), uop_ready[warp]);
    end
    expect_known("o_event_valid", event_valid);
    expect_known("o_alu_valid", alu_valid);
    expect_known("o_fma_valid", fma_valid);
    expect_known("o_sfu_valid", sfu_valid);
    expect_known("o_sfu_result_ready", sfu_result_ready);
    expect_known("o_lsu_valid", lsu_valid);
    expect_known("o_lsu_result_ready", lsu_result_ready);
    expect_known("o_mma_valid", mma_valid);
    expect_known("o_mma_result_ready", mma_result_ready);
    expect_known("o_pready", pready);
    expect_known("o_pslverr", pslverr);
    expect_known("o_trace_valid", trace_valid);
  endfunction

  // Readies to the outside
  function automatic void check_readies_low();
    for (int warp = 0; warp < NUM_WARPS; warp++) begin
      expect_low($sformatf("o_uop_ready[%0d]", warp), uop_ready[warp]);
    end
    expect_low("o_sfu_result_ready", sfu_result_ready);
    expect_low("o_lsu_result_ready", lsu_result_ready);
    expect_low("o_mma_result_ready", mma_result_ready);
    expect_low("o_pready", pready);
  endfunction

  // Sequence
  // Readies are checked from the first edge of reset on, which loads every
  // control register.
  initial begin
    error_count = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_readies_low();
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      check_controls();
      @(negedge clk);
    end

    if (error_count != 0) begin
      $error("gate reset: %0d errors", error_count);
      $display("FAIL: gate reset");
    end else begin
      $display("PASS: gate reset, every control output known for %0d cycles after reset",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
