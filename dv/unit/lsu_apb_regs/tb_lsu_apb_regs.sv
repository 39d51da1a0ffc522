// Unit testbench of the load-store unit's APB4 registers at a narrow counter width

module tb_lsu_apb_regs;
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;
  import cws_pkg::WARP_W;
  import cws_pkg::PC_W;
  import cws_lsu_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int WIDTH = 8;
  localparam logic [WIDTH-1:0] TOP = '1;
  localparam int SPAN = 1 << WIDTH;
  localparam int NUM_EVENTS = 8;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RANDOM_ACCESSES = 6_000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cws_unit_apb apb (.i_clk(clk));

  // Unit under test
  logic                  l1_enable;
  logic                  invalidate;
  logic [NUM_EVENTS-1:0] events;
  logic                  error_valid;
  logic [    WARP_W-1:0] error_warp;
  logic [      PC_W-1:0] error_pc;
  logic [    LANE_W-1:0] error_lane;
  logic [    ADDR_W-1:0] error_addr;
  logic [           2:0] error_cause;

  cws_lsu_apb_regs #(
      .COUNTER_W(WIDTH)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_psel               (apb.psel),
      .i_penable            (apb.penable),
      .i_pwrite             (apb.pwrite),
      .i_paddr              (apb.paddr),
      .i_pwdata             (apb.pwdata),
      .i_pstrb              (apb.pstrb),
      .i_pprot              (3'b000),
      .o_pready             (apb.pready),
      .o_prdata             (apb.prdata),
      .o_pslverr            (apb.pslverr),
      .o_l1_enable          (l1_enable),
      .o_invalidate         (invalidate),
      .i_event_uop          (events[0]),
      .i_event_line_access  (events[1]),
      .i_event_hit          (events[2]),
      .i_event_miss         (events[3]),
      .i_event_merge        (events[4]),
      .i_event_mshr_full    (events[5]),
      .i_event_mem_stall    (events[6]),
      .i_event_shared_replay(events[7]),
      .i_error_valid        (error_valid),
      .i_error_warp         (error_warp),
      .i_error_pc           (error_pc),
      .i_error_lane         (error_lane),
      .i_error_addr         (error_addr),
      .i_error_cause        (error_cause)
  );

  // Reference model
  // A strobe in cycle t shows in reads from t + 1. A counter clear drops
  // the events of its own cycle, and an error in the cycle of the error
  // clear starts the new record.
  logic      [ WIDTH-1:0] m_count                        [NUM_EVENTS];
  bit                     m_count_enable;
  bit                     m_l1_enable;
  bit                     m_err_valid;
  logic      [       2:0] m_err_cause;
  logic      [WARP_W-1:0] m_err_warp;
  logic      [LANE_W-1:0] m_err_lane;
  logic      [  PC_W-1:0] m_err_pc;
  logic      [ADDR_W-1:0] m_err_addr;
  logic      [ WIDTH-1:0] m_err_count;
  bit                     m_invalidate;

  // Stimulus controls
  int                     event_percent;
  int                     error_percent;
  bit                     quiet;

  int                     cycle;
  int                     reads_checked;
  int                     slverr_checked;
  int                     wraps_seen                     [NUM_EVENTS];
  int                     saturated;
  int                     cover_error_on_clear;
  int                     cover_disabled_event;

  unit_check              check = new("tb_lsu_apb_regs");

  function automatic void report(string text);
    check.error(cycle, text);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int k);
    return LSU_ADDR_UOPS + APB_ADDR_W'(4 * k);
  endfunction

  // Expected read value and error of an access
  function automatic bit model_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [3:0] strobes,
                                      output logic [31:0] value);
    bit read_only;
    bit mapped;
    value = '0;
    read_only = 1'b1;
    mapped = 1'b1;
    case (addr)
      LSU_ADDR_ID: value = LSU_BLOCK_ID;
      LSU_ADDR_CONFIG: begin
        value = 32'(m_l1_enable);
        read_only = 1'b0;
      end
      LSU_ADDR_INVALIDATE: read_only = 1'b0;
      LSU_ADDR_ERR_STATUS: begin
        value = 32'(m_err_valid) | (32'(m_err_cause) << 1) | (32'(m_err_warp) << 8)
            | (32'(m_err_lane) << 16);
        read_only = 1'b0;
      end
      LSU_ADDR_ERR_PC: value = m_err_pc;
      LSU_ADDR_ERR_ADDR: value = m_err_addr;
      LSU_ADDR_ERR_COUNT: value = 32'(m_err_count);
      LSU_ADDR_COUNTER_CTRL: begin
        value = 32'(m_count_enable);
        read_only = 1'b0;
      end
      default: begin
        mapped = 1'b0;
        for (int k = 0; k < NUM_EVENTS; k++) begin
          if (addr == counter_addr(k)) begin
            mapped = 1'b1;
            value  = 32'(m_count[k]);
          end
        end
      end
    endcase
    return !mapped || (write && (read_only || (strobes != 4'hF)));
  endfunction

  function automatic void model_reset();
    for (int k = 0; k < NUM_EVENTS; k++) begin
      m_count[k] = '0;
    end
    m_count_enable = 1'b1;
    m_l1_enable = 1'b1;
    m_err_valid = 1'b0;
    m_err_cause = '0;
    m_err_warp = '0;
    m_err_lane = '0;
    m_err_pc = '0;
    m_err_addr = '0;
    m_err_count = '0;
    m_invalidate = 1'b0;
  endfunction

  // Model step at the clock edge
  always @(posedge clk) begin
    bit          write_ok;
    bit          err_clear;
    bit          counter_clear;
    logic [31:0] unused;
    write_ok = apb.psel && apb.penable && apb.pwrite &&
        !model_access(1'b1, apb.paddr, apb.pstrb, unused);
    err_clear = write_ok && (apb.paddr == LSU_ADDR_ERR_STATUS) && apb.pwdata[0];
    counter_clear = write_ok && (apb.paddr == LSU_ADDR_COUNTER_CTRL) && apb.pwdata[1];
    if (!rst_n) begin
      model_reset();
    end else begin
      if (counter_clear) begin
        for (int k = 0; k < NUM_EVENTS; k++) begin
          m_count[k] = '0;
        end
      end else if (m_count_enable) begin
        for (int k = 0; k < NUM_EVENTS; k++) begin
          if (events[k]) begin
            m_count[k]++;
            if (m_count[k] == '0) begin
              wraps_seen[k]++;
            end
          end
        end
      end else if (events != '0) begin
        cover_disabled_event++;
      end

      if (error_valid && (err_clear || !m_err_valid)) begin
        if (err_clear) begin
          cover_error_on_clear++;
        end
        m_err_valid = 1'b1;
        m_err_cause = error_cause;
        m_err_warp = error_warp;
        m_err_lane = error_lane;
        m_err_pc = error_pc;
        m_err_addr = error_addr;
        m_err_count = '0;
      end else if (error_valid) begin
        if (m_err_count == TOP) begin
          saturated++;
        end else begin
          m_err_count++;
        end
      end else if (err_clear) begin
        m_err_valid = 1'b0;
        m_err_cause = '0;
        m_err_warp = '0;
        m_err_lane = '0;
        m_err_pc = '0;
        m_err_addr = '0;
        m_err_count = '0;
      end

      if (write_ok && (apb.paddr == LSU_ADDR_CONFIG)) begin
        m_l1_enable = apb.pwdata[0];
      end
      if (write_ok && (apb.paddr == LSU_ADDR_COUNTER_CTRL)) begin
        m_count_enable = apb.pwdata[0];
      end
      m_invalidate = write_ok && (apb.paddr == LSU_ADDR_INVALIDATE) && apb.pwdata[0];
    end
  end

  // Strobes and errors, driven at the falling edge
  always @(negedge clk) begin
    cycle++;
    for (int k = 0; k < NUM_EVENTS; k++) begin
      events[k] <= !quiet && ($urandom_range(99) < event_percent);
    end
    error_valid <= 1'b0;
    if (!quiet && ($urandom_range(99) < error_percent)) begin
      error_valid <= 1'b1;
      error_warp  <= WARP_W'($urandom());
      error_pc    <= $urandom();
      error_lane  <= LANE_W'($urandom());
      error_addr  <= $urandom();
      error_cause <= 3'($urandom_range(1, 5));
    end
  end

  // Outputs against the model, every cycle
  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      if (apb.pready !== 1'b1) begin
        report("PREADY low outside reset");
      end
      if (l1_enable !== m_l1_enable) begin
        report($sformatf("L1 enable %b, expected %b", l1_enable, m_l1_enable));
      end
      if (invalidate !== m_invalidate) begin
        report($sformatf("invalidate %b, expected %b", invalidate, m_invalidate));
      end
    end else if (apb.pready !== 1'b0) begin
      report("PREADY high in reset");
    end
  end

  task automatic mid_cycle();
    @(negedge clk);
    #1;
  endtask

  // One APB transfer, setup phase in the current cycle
  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                            logic [3:0] strobes);
    logic [31:0] expected;
    bit          expect_error;
    apb.start(write, addr, data, strobes);
    expect_error = model_access(write, addr, strobes, expected);
    slverr_checked++;
    if (apb.pslverr !== expect_error) begin
      report($sformatf(
             "%s of %03h strobes %b: PSLVERR %b, expected %b",
             write ? "write" : "read",
             addr,
             strobes,
             apb.pslverr,
             expect_error
             ));
    end
    if (!write) begin
      reads_checked++;
      if (expect_error) begin
        expected = '0;
      end
      if (apb.prdata !== expected) begin
        report($sformatf("read of %03h gave %08h, expected %08h", addr, apb.prdata, expected));
      end
    end
    apb.stop();
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr);
    apb_access(1'b0, addr, '0, 4'h0);
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    apb_access(1'b1, addr, data, 4'hF);
  endtask

  // Any mapped or unmapped address, aligned or not
  function automatic logic [APB_ADDR_W-1:0] random_addr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 70) begin
      return APB_ADDR_W'(4 * $urandom_range(0, 20));
    end else if (pick < 85) begin
      return APB_ADDR_W'($urandom_range(0, 8'h50));
    end
    return APB_ADDR_W'($urandom());
  endfunction

  task automatic random_phase(int count, int events_in, int errors_in);
    logic [31:0] data;
    logic [ 3:0] strobes;
    event_percent = events_in;
    error_percent = errors_in;
    for (int n = 0; n < count; n++) begin
      data = $urandom();
      // Clears and disables are rarer than the rest
      data[1] = $urandom_range(99) < 10;
      data[0] = $urandom_range(99) < 80;
      strobes = ($urandom_range(99) < 90) ? 4'hF : 4'($urandom());
      if ($urandom_range(99) < 40) begin
        apb_access(1'b1, random_addr(), data, strobes);
      end else begin
        apb_read(random_addr());
      end
      repeat ($urandom_range(0, 2)) mid_cycle();
    end
  endtask

  // Every counter past its top, and the error count to its top
  task automatic wrap_phase();
    quiet = 1'b1;
    apb_write(LSU_ADDR_COUNTER_CTRL, 32'h3);
    apb_write(LSU_ADDR_ERR_STATUS, 32'h1);
    quiet = 1'b0;
    event_percent = 100;
    error_percent = 100;
    repeat (SPAN + 8) mid_cycle();
    for (int k = 0; k < NUM_EVENTS; k++) begin
      apb_read(counter_addr(k));
    end
    apb_read(LSU_ADDR_ERR_COUNT);
    event_percent = 0;
    error_percent = 0;
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic reset_round();
    random_phase($urandom_range(1, 20), 50, 20);
    @(negedge clk);
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
    #1;
    apb_read(LSU_ADDR_ERR_STATUS);
    apb_read(LSU_ADDR_CONFIG);
    apb_read(LSU_ADDR_COUNTER_CTRL);
  endtask

  // Test sequence
  initial begin
    int seed;
    seed = seed_random();

    cycle = 0;
    quiet = 1'b0;
    event_percent = 0;
    error_percent = 0;
    apb.idle();
    model_reset();

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    #1;

    apb_read(LSU_ADDR_ID);
    apb_read(LSU_ADDR_CONFIG);
    apb_read(LSU_ADDR_COUNTER_CTRL);
    apb_write(LSU_ADDR_INVALIDATE, 32'h1);
    apb_read(LSU_ADDR_INVALIDATE);
    apb_write(LSU_ADDR_ID, 32'h0);
    apb_write(LSU_ADDR_ERR_COUNT, 32'h0);
    wrap_phase();
    random_phase(RANDOM_ACCESSES, 30, 5);
    random_phase(RANDOM_ACCESSES, 80, 40);
    random_phase(RANDOM_ACCESSES, 5, 60);
    for (int n = 0; n < 20; n++) begin
      reset_round();
    end
    wrap_phase();

    for (int k = 0; k < NUM_EVENTS; k++) begin
      check.require($sformatf("counter %0d wrapping", k), wraps_seen[k]);
    end
    check.require("error count at its top", saturated);
    check.require("error arriving with its clear", cover_error_on_clear);
    check.require("event while counting is off", cover_disabled_event);

    $display("tb_lsu_apb_regs: seed %0d, %0d cycles, %0d reads and %0d responses checked", seed,
             cycle, reads_checked, slverr_checked);
    check.finish();
  end

endmodule
