// Unit testbench of the APB4 register block at a narrow counter width

module tb_apb_regs;
  import cws_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int WIDTH = 8;
  localparam logic [WIDTH-1:0] TOP = '1;
  localparam int SPAN = 1 << WIDTH;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RANDOM_CYCLES = 6_000;

  // Counter numbering: the six stall causes, then issue and cycle
  localparam int CNT_ISSUE = NUM_STALL_CAUSES;
  localparam int CNT_CYCLE = NUM_STALL_CAUSES + 1;
  localparam int NUM_CNT = NUM_STALL_CAUSES + 2;
  localparam int PIPELINE = int'(STALL_PIPELINE);

  // Strobe patterns
  typedef enum int {
    DRIVE_IDLE,
    DRIVE_ISSUE,
    DRIVE_STALL,
    DRIVE_RANDOM
  } drive_e;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cws_unit_apb apb (.i_clk(clk));

  // Unit under test
  logic                         policy;
  logic                         launch_valid;
  launch_t                      launch;
  logic    [NUM_WARPS-1:0][1:0] warp_state;
  logic                         fault_valid;
  logic    [   WARP_W-1:0]      fault_warp;
  logic    [     PC_W-1:0]      fault_pc;
  logic    [          3:0]      fault_cause;
  logic                         issue_valid;
  logic    [NUM_BANKS-1:0]      read_valid;
  logic                         stall_valid;
  logic    [          2:0]      stall_cause;

  cws_apb_regs #(
      .COUNTER_W(WIDTH)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_psel              (apb.psel),
      .i_penable           (apb.penable),
      .i_pwrite            (apb.pwrite),
      .i_paddr             (apb.paddr),
      .i_pwdata            (apb.pwdata),
      .i_pstrb             (apb.pstrb),
      .i_pprot             (3'b000),
      .o_pready            (apb.pready),
      .o_prdata            (apb.prdata),
      .o_pslverr           (apb.pslverr),
      .o_policy            (policy),
      .o_launch_valid      (launch_valid),
      .o_launch            (launch),
      .i_launch_accept     (launch_valid),
      .i_launch_error      (1'b0),
      .i_launch_error_cause(3'd0),
      .i_warp_state        (warp_state),
      .i_fault_valid       (fault_valid),
      .i_fault_warp        (fault_warp),
      .i_fault_pc          (fault_pc),
      .i_fault_cause       (fault_cause),
      .i_issue_valid       (issue_valid),
      .i_read_valid        (read_valid),
      .i_stall_valid       (stall_valid),
      .i_stall_cause       (stall_cause)
  );

  // Reference model
  // Counters are WIDTH bits wide, so they wrap as the block's must, and the
  // fault count stops at its top value. A strobe in cycle t shows from t + 1.
  logic   [ WIDTH-1:0] m_count           [NUM_CNT];
  logic   [ WIDTH-1:0] m_fault_count;
  bit                  m_fault_valid;
  logic   [WARP_W-1:0] m_fault_warp;
  logic   [       3:0] m_fault_cause;
  logic   [  PC_W-1:0] m_fault_pc;
  logic   [ WIDTH-1:0] m_read_count;
  bit                  m_read_wrapped;
  bit                  psel_before;

  // Stimulus controls
  drive_e              drive_mode;
  int                  drive_cause;
  int                  fault_pct;
  bit                  fault_quiet;

  int                  seed;
  longint              cycle;
  longint              reads_checked;
  int                  wraps_seen        [NUM_CNT];
  int                  clears_seen;
  int                  read_wraps_seen;
  int                  launches_expected;
  int                  launches_seen;
  int                  saturated_faults;

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int k);
    if (k == CNT_ISSUE) return ADDR_ISSUE_COUNT;
    if (k == CNT_CYCLE) return ADDR_CYCLE_COUNT;
    return ADDR_STALL_BASE + APB_ADDR_W'(4 * k);
  endfunction

  function automatic string counter_name(int k);
    if (k == CNT_ISSUE) return "ISSUE_COUNT";
    if (k == CNT_CYCLE) return "CYCLE_COUNT";
    return $sformatf("STALL_COUNT[%0d]", k);
  endfunction

  unit_check check = new("tb_apb_regs");

  function automatic void report(string text);
    check.error(int'(cycle), text);
  endfunction

  // Model value of a register and the bits the check compares
  function automatic bit model_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] value,
                                    output logic [31:0] mask);
    mask = '1;
    for (int k = 0; k < NUM_CNT; k++) begin
      if (addr == counter_addr(k)) begin
        value = 32'(m_count[k]);
        return 1'b1;
      end
    end
    case (addr)
      ADDR_READ_COUNT: value = 32'(m_read_count);
      ADDR_FAULT_COUNT: value = 32'(m_fault_count);
      ADDR_FAULT_PC: value = m_fault_pc;
      ADDR_FAULT_STATUS: begin
        value = (32'(m_fault_cause) << 8) | (32'(m_fault_warp) << 4) | 32'(m_fault_valid);
        mask  = 32'h0000_0FF1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic void model_reset();
    for (int k = 0; k < NUM_CNT; k++) m_count[k] = '0;
    m_read_count = '0;
    m_read_wrapped = 1'b0;
    m_fault_count = '0;
    m_fault_valid = 1'b0;
    m_fault_warp = '0;
    m_fault_cause = '0;
    m_fault_pc = '0;
  endfunction

  // Model step at the clock edge
  // An access phase acts only when PSEL was high in the cycle before it.
  always @(posedge clk) begin
    bit write_done;
    logic [WIDTH-1:0] read_total;
    cycle++;
    write_done  = apb.psel && apb.penable && psel_before && apb.pwrite && apb.pstrb == 4'hF;
    psel_before = apb.psel;
    if (rst_n && launch_valid === 1'b1) launches_seen++;
    if (!rst_n) model_reset();
    else begin
      if (write_done && apb.paddr == ADDR_COUNTER_CTRL && apb.pwdata[0]) begin
        for (int k = 0; k < NUM_CNT; k++) m_count[k] = '0;
        m_read_count   = '0;
        m_read_wrapped = 1'b0;
        clears_seen++;
      end else begin
        m_count[CNT_CYCLE]++;
        if (issue_valid) m_count[CNT_ISSUE]++;
        if (stall_valid) m_count[int'(stall_cause)]++;
        read_total = m_read_count + WIDTH'($countones(read_valid));
        if (read_total < m_read_count) m_read_wrapped = 1'b1;
        m_read_count = read_total;
      end
      if (write_done && apb.paddr == ADDR_FAULT_STATUS && apb.pwdata[0]) begin
        m_fault_count = '0;
        m_fault_valid = 1'b0;
        m_fault_warp = '0;
        m_fault_cause = '0;
        m_fault_pc = '0;
      end else if (fault_valid) begin
        if (!m_fault_valid) begin
          m_fault_valid = 1'b1;
          m_fault_warp  = fault_warp;
          m_fault_cause = fault_cause;
          m_fault_pc    = fault_pc;
        end
        if (m_fault_count == TOP) saturated_faults++;
        else m_fault_count++;
      end
    end
  end

  // Strobes, driven in the middle of the cycle
  // Exactly one of issue and stall is high in every cycle, reset included,
  // as the scheduler drives them, and idle warps stall with cause 0. Bank
  // reads come in random mode only.
  always @(negedge clk) begin
    int pick;
    issue_valid <= 1'b0;
    stall_valid <= 1'b1;
    stall_cause <= 3'(STALL_IDLE);
    fault_valid <= 1'b0;
    read_valid  <= '0;
    case (drive_mode)
      DRIVE_ISSUE: begin
        issue_valid <= 1'b1;
        stall_valid <= 1'b0;
      end
      DRIVE_STALL: stall_cause <= 3'(drive_cause);
      DRIVE_RANDOM: begin
        read_valid <= NUM_BANKS'($urandom());
        pick = $urandom_range(NUM_STALL_CAUSES);
        if (pick == NUM_STALL_CAUSES) begin
          issue_valid <= 1'b1;
          stall_valid <= 1'b0;
        end else stall_cause <= 3'(pick);
      end
      default: ;
    endcase
    if (rst_n && !fault_quiet && $urandom_range(99) < fault_pct) begin
      fault_valid <= 1'b1;
      fault_warp  <= WARP_W'($urandom());
      fault_pc    <= $urandom();
      fault_cause <= 4'($urandom_range(1, 8));
    end
  end

  task automatic mid_cycle();
    @(negedge clk);
    #1;
  endtask

  // One APB transfer, setup phase in the current cycle
  // Reads of modelled registers are compared with the model in the access
  // cycle, when it holds every strobe of the cycles before.
  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                            output logic [31:0] rdata);
    logic [31:0] expected, mask;
    apb.start(write, addr, data, write ? 4'hF : 4'h0);
    rdata = apb.prdata;
    if (apb.pready !== 1'b1 || apb.pslverr !== 1'b0)
      report($sformatf(
             "%s of %03h: PREADY %b PSLVERR %b",
             write ? "write" : "read",
             addr,
             apb.pready,
             apb.pslverr
             ));
    if (!write && model_read(addr, expected, mask)) begin
      reads_checked++;
      if ((rdata & mask) !== (expected & mask))
        report($sformatf("read of %03h gave %08h, model %08h", addr, rdata, expected));
      if (addr == ADDR_READ_COUNT && m_read_wrapped) begin
        read_wraps_seen++;
        m_read_wrapped = 1'b0;
      end
    end
    apb.stop();
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata);
    apb_access(1'b0, addr, '0, rdata);
  endtask

  // A write of FAULT_STATUS never meets a fault strobe in its access cycle
  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    logic [31:0] unused;
    fault_quiet = 1'b1;
    apb_access(1'b1, addr, data, unused);
    fault_quiet = 1'b0;
  endtask

  // Read a counter that grows by one every cycle in the cycle it shows value
  // We are in the middle of a cycle, and the model holds what the counter shows in it.
  task automatic read_at(int k, logic [WIDTH-1:0] value);
    logic [31:0] data;
    logic [WIDTH-1:0] steps;
    int wait_for;
    steps = value - m_count[k];
    wait_for = int'(steps);
    if (wait_for == 0) wait_for = SPAN;
    repeat (wait_for - 1) mid_cycle();
    apb_read(counter_addr(k), data);
    if (data !== 32'(value))
      report($sformatf("%s reads %0d where it should have reached %0d", counter_name(k), data, value
             ));
  endtask

  task automatic set_drive(drive_e mode, int cause = 0);
    drive_mode  = mode;
    drive_cause = cause;
    mid_cycle();
  endtask

  // Each counter in turn: one below the top, zero two cycles later, then the top
  task automatic wrap_phase();
    for (int k = 0; k < NUM_CNT; k++) begin
      if (k < NUM_STALL_CAUSES) set_drive(DRIVE_STALL, k);
      else set_drive(DRIVE_ISSUE);
      read_at(k, TOP - 1);
      read_at(k, 0);
      read_at(k, TOP);
      wraps_seen[k]++;
    end
  endtask

  // Clear in the middle of counting, a write of 0 that changes nothing, and the wrap after it
  task automatic clear_phase();
    logic [31:0] data;
    set_drive(DRIVE_STALL, PIPELINE);
    repeat (100) mid_cycle();
    apb_write(ADDR_COUNTER_CTRL, 32'hFFFF_FFFE);
    apb_read(counter_addr(PIPELINE), data);
    apb_write(ADDR_COUNTER_CTRL, 32'h1);
    apb_read(ADDR_CYCLE_COUNT, data);
    if (data !== 32'd1) report($sformatf("CYCLE_COUNT reads %0d two cycles after a clear", data));
    for (int k = 0; k < NUM_CNT; k++) apb_read(counter_addr(k), data);
    read_at(PIPELINE, TOP);
    read_at(CNT_CYCLE, 0);
    apb_write(ADDR_COUNTER_CTRL, 32'h1);
    read_at(PIPELINE, 3);
  endtask

  // FAULT_COUNT climbs to its top value and stays there
  task automatic saturation_phase();
    logic [31:0] data;
    apb_write(ADDR_FAULT_STATUS, 32'h1);
    apb_read(ADDR_FAULT_COUNT, data);
    fault_pct = 100;
    while (m_fault_count < TOP - 3) mid_cycle();
    apb_read(ADDR_FAULT_COUNT, data);
    apb_read(ADDR_FAULT_COUNT, data);
    apb_read(ADDR_FAULT_COUNT, data);
    repeat (2 * SPAN) mid_cycle();
    apb_read(ADDR_FAULT_COUNT, data);
    if (data !== 32'(TOP))
      report($sformatf("FAULT_COUNT reads %0d with %0d faults past its top", data, saturated_faults
             ));
    apb_read(ADDR_FAULT_STATUS, data);
    apb_read(ADDR_FAULT_PC, data);
    fault_pct = 0;
    repeat (4) mid_cycle();

    // A write of 0 keeps everything, a write of 1 clears all three
    apb_write(ADDR_FAULT_STATUS, 32'hFFFF_FFFE);
    apb_read(ADDR_FAULT_COUNT, data);
    apb_read(ADDR_FAULT_STATUS, data);
    apb_write(ADDR_FAULT_STATUS, 32'h1);
    apb_read(ADDR_FAULT_COUNT, data);
    if (data !== 32'd0) report($sformatf("FAULT_COUNT reads %0d after its clear", data));
    apb_read(ADDR_FAULT_STATUS, data);
    apb_read(ADDR_FAULT_PC, data);

    // Counting starts again, and a saturated count clears while faults keep coming
    fault_pct = 30;
    repeat (40) mid_cycle();
    apb_read(ADDR_FAULT_STATUS, data);
    apb_read(ADDR_FAULT_PC, data);
    apb_read(ADDR_FAULT_COUNT, data);
    fault_pct = 100;
    repeat (SPAN + 20) mid_cycle();
    apb_read(ADDR_FAULT_COUNT, data);
    apb_write(ADDR_FAULT_STATUS, 32'h1);
    apb_read(ADDR_FAULT_COUNT, data);
    apb_read(ADDR_FAULT_STATUS, data);
    fault_pct = 0;
    repeat (4) mid_cycle();
  endtask

  // Random strobes, faults, clears and reads
  task automatic random_phase(int cycles);
    logic [31:0] data;
    longint stop = cycle + longint'(cycles);
    logic [APB_ADDR_W-1:0] fault_regs[3] = '{ADDR_FAULT_STATUS, ADDR_FAULT_PC, ADDR_FAULT_COUNT};
    set_drive(DRIVE_RANDOM);
    while (cycle < stop) begin
      int pick = $urandom_range(99);
      fault_pct = (pick < 50) ? 90 : 5;
      if (pick < 50) apb_read(counter_addr($urandom_range(NUM_CNT - 1)), data);
      else if (pick < 60) apb_read(ADDR_READ_COUNT, data);
      else if (pick < 85) apb_read(fault_regs[$urandom_range(2)], data);
      else if (pick < 89) apb_write(ADDR_COUNTER_CTRL, 32'($urandom_range(1)));
      else if (pick < 92) apb_write(ADDR_FAULT_STATUS, 32'($urandom_range(1)));
      else repeat ($urandom_range(1, 40)) mid_cycle();
    end
    fault_pct = 0;
  endtask

  // Reset in the middle of counting and faulting
  task automatic reset_phase();
    logic [31:0] data;
    set_drive(DRIVE_RANDOM);
    fault_pct = 50;
    repeat (300) mid_cycle();
    rst_n = 1'b0;
    repeat (3) mid_cycle();
    rst_n = 1'b1;
    fault_pct = 0;
    apb_read(ADDR_CYCLE_COUNT, data);
    for (int k = 0; k < NUM_CNT; k++) apb_read(counter_addr(k), data);
    apb_read(ADDR_READ_COUNT, data);
    apb_read(ADDR_FAULT_STATUS, data);
    apb_read(ADDR_FAULT_PC, data);
    apb_read(ADDR_FAULT_COUNT, data);
  endtask

  // APB pins, set in the middle of a cycle
  task automatic drive(bit sel, bit enable, bit write = 1'b0, logic [APB_ADDR_W-1:0] addr = '0,
                       logic [31:0] data = '0);
    apb.psel = sel;
    apb.penable = enable;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = data;
    apb.pstrb = write ? 4'hF : 4'h0;
  endtask

  // Response on the pins a moment after they were set
  task automatic expect_response(string what, bit ready, bit error, logic [31:0] rdata);
    #1;
    if (apb.pready !== ready || apb.pslverr !== error || apb.prdata !== rdata)
      report($sformatf(
             "%s: PREADY %b PSLVERR %b PRDATA %08h, expected %b %b %08h",
             what,
             apb.pready,
             apb.pslverr,
             apb.prdata,
             ready,
             error,
             rdata
             ));
  endtask

  task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [31:0] value);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== value)
      report($sformatf("register %03h reads %08h, expected %08h", addr, data, value));
  endtask

  // Back-to-back transfers, and transfers that a reset meets
  // The requester here is not reset with the block, so it holds its access
  // phase while PREADY is low.
  task automatic transfer_phase();
    logic [31:0] expected, mask;
    logic [31:0] launch_cfg;
    set_drive(DRIVE_RANDOM);
    fault_pct  = 0;
    launch_cfg = (32'd3 << 16) | (32'd1 << 8) | 32'd2;

    // PSEL stays high from a read's access phase into a write's setup phase
    drive(1'b1, 1'b0, 1'b0, ADDR_CYCLE_COUNT);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b0, ADDR_CYCLE_COUNT);
    void'(model_read(ADDR_CYCLE_COUNT, expected, mask));
    expect_response("CYCLE_COUNT read before a write", 1'b1, 1'b0, expected);
    mid_cycle();
    drive(1'b1, 1'b0, 1'b1, ADDR_POLICY, 32'h1);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b1, ADDR_POLICY, 32'h1);
    expect_response("POLICY write right after a read", 1'b1, 1'b0, '0);
    mid_cycle();
    drive(1'b0, 1'b0);
    if (policy !== 1'b1) report("POLICY write after a read took no effect");

    // A one-cycle reset in the access phase of a POLICY write
    apb_write(ADDR_POLICY, 32'h0);
    drive(1'b1, 1'b0, 1'b1, ADDR_POLICY, 32'h1);
    mid_cycle();
    rst_n = 1'b0;
    drive(1'b1, 1'b1, 1'b1, ADDR_POLICY, 32'h1);
    expect_response("POLICY write held by reset", 1'b0, 1'b0, '0);
    mid_cycle();
    rst_n = 1'b1;
    expect_response("POLICY write after reset", 1'b1, 1'b0, '0);
    mid_cycle();
    drive(1'b0, 1'b0);
    if (policy !== 1'b1) report("POLICY write held by reset took no effect");
    expect_read(ADDR_POLICY, 32'h1);

    // A three-cycle reset with the setup phases in its first cycle
    rst_n = 1'b0;
    drive(1'b1, 1'b0, 1'b1, ADDR_LAUNCH_CFG, launch_cfg);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b1, ADDR_LAUNCH_CFG, launch_cfg);
    expect_response("LAUNCH_CFG write held by reset", 1'b0, 1'b0, '0);
    mid_cycle();
    mid_cycle();
    rst_n = 1'b1;
    expect_response("LAUNCH_CFG write after reset", 1'b1, 1'b0, '0);
    mid_cycle();
    drive(1'b0, 1'b0);
    expect_read(ADDR_LAUNCH_CFG, launch_cfg);

    rst_n = 1'b0;
    drive(1'b1, 1'b0, 1'b1, ADDR_LAUNCH_CMD, 32'h1);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b1, ADDR_LAUNCH_CMD, 32'h1);
    mid_cycle();
    mid_cycle();
    rst_n = 1'b1;
    expect_response("LAUNCH_CMD write after reset", 1'b1, 1'b0, '0);
    launches_expected++;
    mid_cycle();
    drive(1'b0, 1'b0);
    if (launch_valid !== 1'b1) report("no launch after a LAUNCH_CMD write held by reset");

    // A read of ID held by reset
    drive(1'b1, 1'b0, 1'b0, ADDR_ID);
    mid_cycle();
    rst_n = 1'b0;
    drive(1'b1, 1'b1, 1'b0, ADDR_ID);
    expect_response("ID read held by reset", 1'b0, 1'b0, '0);
    mid_cycle();
    rst_n = 1'b1;
    expect_response("ID read after reset", 1'b1, 1'b0, BLOCK_ID);
    mid_cycle();
    drive(1'b0, 1'b0);

    // The setup phase in the last reset cycle, and CYCLE_COUNT reads zero
    rst_n = 1'b0;
    mid_cycle();
    mid_cycle();
    drive(1'b1, 1'b0, 1'b0, ADDR_CYCLE_COUNT);
    mid_cycle();
    rst_n = 1'b1;
    drive(1'b1, 1'b1, 1'b0, ADDR_CYCLE_COUNT);
    expect_response("CYCLE_COUNT read in the first cycle after reset", 1'b1, 1'b0, '0);
    mid_cycle();
    drive(1'b0, 1'b0);

    // A reset of both sides drops the write
    apb_write(ADDR_POLICY, 32'h0);
    drive(1'b1, 1'b0, 1'b1, ADDR_POLICY, 32'h1);
    mid_cycle();
    rst_n = 1'b0;
    drive(1'b0, 1'b0);
    mid_cycle();
    rst_n = 1'b1;
    mid_cycle();
    if (policy !== 1'b0) report("POLICY write cut by reset took effect");
    expect_read(ADDR_POLICY, 32'h0);
  endtask

  // Access phases that break the protocol
  // An access phase after a cycle with PSEL low ends in PSLVERR and does
  // nothing, and one that PENABLE stretches repeats the access. The
  // protocol checks are off meanwhile, since they fire here by design.
  task automatic violation_phase();
    logic [31:0] expected, mask;
    logic [31:0] data;
    set_drive(DRIVE_RANDOM);
    fault_pct = 0;
    $assertoff(0, u_dut.a_setup_before_access, u_dut.a_stable_in_access);

    // A COUNTER_CTRL write with no setup phase after a LAUNCH_CMD write
    apb_write(ADDR_LAUNCH_CMD, 32'h1);
    launches_expected++;
    for (int i = 0; i < 6; i++) begin
      drive(1'b0, 1'b0, 1'b1, 12'($urandom()), $urandom());
      mid_cycle();
    end
    drive(1'b0, 1'b0, 1'b1, ADDR_COUNTER_CTRL, 32'h1);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b1, ADDR_COUNTER_CTRL, 32'h1);
    expect_response("COUNTER_CTRL write without setup", 1'b1, 1'b1, '0);
    mid_cycle();
    drive(1'b0, 1'b0);
    apb_read(ADDR_CYCLE_COUNT, data);
    if (data < 32'd8) report($sformatf("CYCLE_COUNT reads %0d after a refused clear", data));

    // Reads with no setup phase, unmapped and mapped
    apb_read(ADDR_FAULT_COUNT, data);
    mid_cycle();
    mid_cycle();
    drive(1'b1, 1'b1, 1'b0, 12'h00C);
    expect_response("unmapped read without setup", 1'b1, 1'b1, '0);
    mid_cycle();
    drive(1'b0, 1'b0);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b0, ADDR_ID);
    expect_response("ID read without setup", 1'b1, 1'b1, '0);
    mid_cycle();
    drive(1'b0, 1'b0);

    // PENABLE held for a second cycle repeats the read and then the write
    drive(1'b1, 1'b0, 1'b0, ADDR_CYCLE_COUNT);
    for (int i = 0; i < 3; i++) begin
      mid_cycle();
      drive(1'b1, 1'b1, 1'b0, ADDR_CYCLE_COUNT);
      void'(model_read(ADDR_CYCLE_COUNT, expected, mask));
      expect_response("CYCLE_COUNT read held by PENABLE", 1'b1, 1'b0, expected);
    end
    mid_cycle();
    drive(1'b1, 1'b0, 1'b1, ADDR_FAULT_STATUS, 32'h1);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b1, ADDR_FAULT_STATUS, 32'h1);
    expect_response("FAULT_STATUS clear", 1'b1, 1'b0, '0);
    mid_cycle();
    drive(1'b1, 1'b1, 1'b1, ADDR_FAULT_STATUS, 32'h1);
    expect_response("FAULT_STATUS clear held by PENABLE", 1'b1, 1'b0, '0);
    mid_cycle();
    drive(1'b0, 1'b0);
    apb_read(ADDR_FAULT_COUNT, data);

    $asserton(0, u_dut.a_setup_before_access, u_dut.a_stable_in_access);
    mid_cycle();
  endtask

  always @(posedge clk) check.watchdog(int'(cycle), WATCHDOG_CYCLES);

  initial begin
    logic [31:0] data;
    seed = seed_random();
    cycle = 0;
    reads_checked = 0;
    clears_seen = 0;
    read_wraps_seen = 0;
    launches_expected = 0;
    launches_seen = 0;
    psel_before = 1'b0;
    saturated_faults = 0;
    for (int k = 0; k < NUM_CNT; k++) wraps_seen[k] = 0;
    drive_mode  = DRIVE_IDLE;
    drive_cause = 0;
    fault_pct   = 0;
    fault_quiet = 1'b0;
    warp_state  = '0;
    apb.idle();
    model_reset();
    rst_n = 1'b0;
    repeat (4) mid_cycle();
    rst_n = 1'b1;

    // Reset values, with CYCLE_COUNT at 1 in the second cycle after reset
    apb_read(ADDR_CYCLE_COUNT, data);
    if (data !== 32'd1)
      report($sformatf("CYCLE_COUNT reads %0d in the second cycle after reset", data));
    apb_read(ADDR_FAULT_STATUS, data);
    apb_read(ADDR_FAULT_COUNT, data);

    wrap_phase();
    clear_phase();
    saturation_phase();
    random_phase(RANDOM_CYCLES);
    reset_phase();
    transfer_phase();
    violation_phase();
    random_phase(RANDOM_CYCLES / 4);
    wrap_phase();

    $display(
        "tb_apb_regs: width %0d, %0d cycles, %0d reads checked, %0d clears, %0d faults past the top",
        WIDTH, cycle, reads_checked, clears_seen, saturated_faults);
    for (int k = 0; k < NUM_CNT; k++) begin
      if (wraps_seen[k] == 0)
        report($sformatf("%s was never read across its wrap", counter_name(k)));
    end
    if (saturated_faults < SPAN) report("FAULT_COUNT was not driven far past its top value");
    if (read_wraps_seen == 0) report("READ_COUNT was never read across its wrap");
    if (launches_seen != launches_expected)
      report($sformatf("%0d launches came out, %0d expected", launches_seen, launches_expected));
    check.finish();
  end

  // Assertions
  a_pready_outside_reset :
  assert property (@(posedge clk) apb.pready === rst_n)
  else report("PREADY does not follow reset");
  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb.psel && apb.penable |-> !$isunknown(
      apb.prdata
  ))
  else report("read data unknown in an access phase");

endmodule
