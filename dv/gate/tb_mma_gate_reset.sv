// Gate-level reset check of the matrix-multiply-accumulate unit

module tb_mma_gate_reset;
  import cws_pkg::*;
  import cws_mma_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int CHECK_CYCLES = 20;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic result_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  // The data outputs are connected but left unchecked, so they go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        req_ready;
  logic                        result_valid;
  vres_t                       result;
  row_data_t                   result_data;
  logic                        error_valid;
  mma_error_t                  error_out;
  logic                        pready;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pslverr;
  /* verilator lint_on UNUSEDSIGNAL */

  int                          error_count;

  // Idle inputs: nothing offered, data zero. The result ready is held low
  // in reset, as the issue stage does, and high after it.
  cws_mma u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (1'b0),
      .o_req_ready   (req_ready),
      .i_req         ('0),
      .i_req_operands('0),
      .o_result_valid(result_valid),
      .i_result_ready(result_ready),
      .o_result      (result),
      .o_result_data (result_data),
      .o_error_valid (error_valid),
      .o_error       (error_out),
      .i_psel        (1'b0),
      .i_penable     (1'b0),
      .i_pwrite      (1'b0),
      .i_paddr       ('0),
      .i_pwdata      ('0),
      .i_pstrb       ('0),
      .i_pprot       ('0),
      .o_pready      (pready),
      .o_prdata      (prdata),
      .o_pslverr     (pslverr)
  );

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= 40) $display("ERROR: [%0t] %s", $time, msg);
  endfunction

  function automatic void expect_known(string name, logic value);
    if ($isunknown(value)) fail($sformatf("%s is unknown after reset", name));
  endfunction

  function automatic void expect_value(string name, logic value, logic expected, string when);
    if (value !== expected) fail($sformatf("%s is %b %s, not %b", name, value, when, expected));
  endfunction

  // Every control output
  function automatic void check_controls();
    expect_known("o_req_ready", req_ready);
    expect_known("o_result_valid", result_valid);
    expect_known("o_error_valid", error_valid);
    expect_known("o_pready", pready);
    expect_known("o_pslverr", pslverr);
  endfunction

  // Outputs held low in reset
  function automatic void check_reset_outputs();
    expect_value("o_req_ready", req_ready, 1'b0, "during reset");
    expect_value("o_result_valid", result_valid, 1'b0, "during reset");
    expect_value("o_error_valid", error_valid, 1'b0, "during reset");
    expect_value("o_pready", pready, 1'b0, "during reset");
  endfunction

  // Sequence
  // The outputs are checked from the first edge of reset on, which loads
  // every control register.
  initial begin
    error_count = 0;
    rst_n = 1'b0;
    result_ready = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_reset_outputs();
    end

    rst_n = 1'b1;
    result_ready = 1'b1;
    #1;
    expect_value("o_req_ready", req_ready, 1'b1, "in the first cycle after reset");
    expect_value("o_pready", pready, 1'b1, "in the first cycle after reset");
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      check_controls();
      expect_value("o_result_valid", result_valid, 1'b0, "with nothing accepted");
      expect_value("o_error_valid", error_valid, 1'b0, "with nothing accepted");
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
