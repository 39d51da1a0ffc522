// Gate-level reset check of the load-store unit: every register starts
// unknown, and every control output must be known once reset ends, with the
// readies low during reset

module tb_lsu_gate_reset;
  import cws_pkg::*;
  import cws_lsu_pkg::*;

  localparam int RESET_CYCLES = 5;
  localparam int CHECK_CYCLES = 20;

  // Clock and reset
  logic clk;
  logic rst_n;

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
  logic                        mem_req_valid;
  mem_req_t                    mem_req;
  logic                        mem_resp_ready;
  logic                        error_valid;
  lsu_error_t                  error_out;
  logic                        pready;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pslverr;
  /* verilator lint_on UNUSEDSIGNAL */

  int                          error_count;

  // Idle inputs: nothing offered, every ready high, data zero
  cws_lsu u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (1'b0),
      .o_req_ready     (req_ready),
      .i_req           ('0),
      .i_req_operands  ('0),
      .o_result_valid  (result_valid),
      .i_result_ready  (1'b1),
      .o_result        (result),
      .o_result_data   (result_data),
      .o_mem_req_valid (mem_req_valid),
      .i_mem_req_ready (1'b1),
      .o_mem_req       (mem_req),
      .i_mem_resp_valid(1'b0),
      .o_mem_resp_ready(mem_resp_ready),
      .i_mem_resp      ('0),
      .o_error_valid   (error_valid),
      .o_error         (error_out),
      .i_psel          (1'b0),
      .i_penable       (1'b0),
      .i_pwrite        (1'b0),
      .i_paddr         ('0),
      .i_pwdata        ('0),
      .i_pstrb         ('0),
      .i_pprot         ('0),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr)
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
    expect_known("o_req_ready", req_ready);
    expect_known("o_result_valid", result_valid);
    expect_known("o_mem_req_valid", mem_req_valid);
    expect_known("o_mem_resp_ready", mem_resp_ready);
    expect_known("o_error_valid", error_valid);
    expect_known("o_pready", pready);
    expect_known("o_pslverr", pslverr);
  endfunction

  // Readies to the outside
  function automatic void check_readies_low();
    expect_low("o_req_ready", req_ready);
    expect_low("o_mem_resp_ready", mem_resp_ready);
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
