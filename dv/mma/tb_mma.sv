// Standalone testbench of the matrix-multiply-accumulate unit

module tb_mma;
  import cws_pkg::*;
  import cws_mma_pkg::mma_error_t;
  import cws_mma_ref_pkg::*;
  import cws_unit_tb_pkg::*;

  // A second unit with narrow counters runs beside the first on the same
  // inputs, so counter wrap and the saturating error count are reached.
  localparam int WIDE_W = 32;
  localparam int NARROW_W = 4;
  localparam int NUM_DUTS = 2;

  // Register offsets and values
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_PC = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_UOPS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_BUSY_CYCLES = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_STALL = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_SATURATED = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_ERRORS = 12'h040;
  localparam logic [31:0] ID_VALUE = 32'h4357_4D11;
  localparam int NUM_COUNTERS = 5;

  // Timing rules of the unit
  localparam int SKID_LIMIT = 2;
  localparam int STARTED_LIMIT = 4;
  localparam int RESULT_DELAY = 5;
  localparam int IDLE_LATENCY = 6;
  localparam int STREAM_LATENCY = 7;

  localparam int NUM_OPCODES = 8 * REF_SLICES;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Inputs, shared by both units
  logic                       req_valid;
  disp_t                      req;
  operands_t                  req_operands;
  logic                       result_ready;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic      [APB_ADDR_W-1:0] paddr;
  logic      [APB_DATA_W-1:0] pwdata;
  logic      [           3:0] pstrb;
  logic      [           2:0] pprot;

  // Outputs, one set per unit
  typedef struct packed {
    logic                  req_ready;
    logic                  result_valid;
    vres_t                 result;
    row_data_t             result_data;
    logic                  error_valid;
    mma_error_t            error;
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } dut_out_t;

  dut_out_t wide_out;
  dut_out_t narrow_out;
  dut_out_t outs       [NUM_DUTS];
  int       counter_w  [NUM_DUTS];

  assign outs[0] = wide_out;
  assign outs[1] = narrow_out;

  cws_mma #(
      .COUNTER_W(WIDE_W)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (req_valid),
      .o_req_ready   (wide_out.req_ready),
      .i_req         (req),
      .i_req_operands(req_operands),
      .o_result_valid(wide_out.result_valid),
      .i_result_ready(result_ready),
      .o_result      (wide_out.result),
      .o_result_data (wide_out.result_data),
      .o_error_valid (wide_out.error_valid),
      .o_error       (wide_out.error),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_pready      (wide_out.pready),
      .o_prdata      (wide_out.prdata),
      .o_pslverr     (wide_out.pslverr)
  );

  cws_mma #(
      .COUNTER_W(NARROW_W)
  ) u_dut_narrow (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (req_valid),
      .o_req_ready   (narrow_out.req_ready),
      .i_req         (req),
      .i_req_operands(req_operands),
      .o_result_valid(narrow_out.result_valid),
      .i_result_ready(result_ready),
      .o_result      (narrow_out.result),
      .o_result_data (narrow_out.result_data),
      .o_error_valid (narrow_out.error_valid),
      .o_error       (narrow_out.error),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_pready      (narrow_out.pready),
      .o_prdata      (narrow_out.prdata),
      .o_pslverr     (narrow_out.pslverr)
  );

  // Test state
  unit_check check;
  string     test_name;
  int        seed;
  longint    cycle;
  longint    watchdog_limit;

  // Micro-ops to offer
  typedef struct {
    disp_t     disp;
    operands_t operands;
  } req_item_t;

  req_item_t   req_queue   [$];
  bit          req_fire;
  int          req_gap_pct;
  int unsigned next_pc;

  // Result port backpressure: random, always ready, or driven by the test
  typedef enum int {
    READY_RANDOM,
    READY_ALWAYS,
    READY_MANUAL
  } ready_mode_e;

  ready_mode_e result_mode;
  int          result_ready_pct;
  int          result_stall_pct;
  int          result_stall_max;
  int          result_stall_left;

  // Micro-ops accepted and not yet taken, oldest first, with their
  // expected result and the cycles of the unit's timing rules
  typedef struct {
    disp_t      disp;
    row_data_t  data;
    logic [1:0] cause;
    int         saturated;
    int         clamped_high;
    int         clamped_low;
    longint     accept;
    longint     start;
    longint     first_valid;
    bit         idle;
  } flight_t;

  flight_t               flight             [           $];
  longint                last_start;
  longint                last_taken;
  bit                    in_reset;
  bit                    reset_seen;
  bit                    result_held;
  dut_out_t              held_out           [    NUM_DUTS];

  // Register model
  bit                    counter_enable;
  longint                counters           [NUM_COUNTERS];
  bit                    err_valid;
  logic     [       1:0] err_cause;
  logic     [WARP_W-1:0] err_warp;
  logic     [      31:0] err_pc;
  longint                err_count;
  logic     [      31:0] apb_rdata          [    NUM_DUTS];
  logic                  apb_slverr         [    NUM_DUTS];
  longint                apb_cycle;

  // Statistics
  int                    accepted;
  int                    returned;
  int                    dropped;
  int                    error_events;
  bit                    check_latency;
  int                    max_idle_latency;
  int                    max_stream_latency;
  int                    idle_count;
  int                    stream_count;

  // Cover point pulses, raised in one cycle and seen by the cover
  // properties in the next
  typedef struct packed {
    logic [NUM_OPCODES-1:0] opcode;
    logic [REF_SLICES-1:0]  slice;
    logic                   err_opcode;
    logic                   err_slice;
    logic                   clamp_high;
    logic                   clamp_low;
    logic                   fifo_full;
    logic                   skid_full;
    logic                   reset_in_flight;
    logic                   req_first_cycle;
    logic                   result_stalled;
    logic                   empty_mask;
    logic                   no_dst;
    logic                   err_count_saturated;
  } cover_pulse_t;

  cover_pulse_t cover_next;
  cover_pulse_t cover_pulse;
  bit           req_first_pending;

  function automatic void fail(string text);
    check.error(int'(cycle), text);
  endfunction

  // Expected register reads
  function automatic bit apb_error(bit write, logic [APB_ADDR_W-1:0] addr, logic [3:0] strb);
    bit writable;
    if (addr[1:0] != 2'b00) return 1'b1;
    case (addr)
      REG_ID, REG_ERR_PC, REG_ERR_COUNT, REG_UOPS, REG_BUSY_CYCLES, REG_RESULT_STALL,
      REG_SATURATED, REG_ERRORS:
      writable = 1'b0;
      REG_ERR_STATUS, REG_COUNTER_CTRL: writable = 1'b1;
      default: return 1'b1;
    endcase
    return write && (!writable || strb != 4'hF);
  endfunction

  function automatic logic [31:0] counter_value(longint value, int width);
    return 32'(value & ((64'd1 << width) - 1));
  endfunction

  function automatic logic [31:0] register_value(logic [APB_ADDR_W-1:0] addr, int width);
    case (addr)
      REG_ID: return ID_VALUE;
      REG_ERR_STATUS: return (32'(err_warp) << 8) | (32'(err_cause) << 1) | 32'(err_valid);
      REG_ERR_PC: return err_pc;
      REG_ERR_COUNT: begin
        if (err_count >= (64'd1 << width) - 1) return counter_value(-1, width);
        return counter_value(err_count, width);
      end
      REG_COUNTER_CTRL: return 32'(counter_enable);
      REG_UOPS: return counter_value(counters[0], width);
      REG_BUSY_CYCLES: return counter_value(counters[1], width);
      REG_RESULT_STALL: return counter_value(counters[2], width);
      REG_SATURATED: return counter_value(counters[3], width);
      REG_ERRORS: return counter_value(counters[4], width);
      default: return '0;
    endcase
  endfunction

  function automatic string describe(disp_t d);
    /* verilator no_inline_task */
    return $sformatf(
        "warp %0d pc %08h opcode %02h dst_en %0b dst %0d mask %h",
        d.warp,
        d.pc,
        d.opcode,
        d.dst_en,
        d.dst,
        d.mask
    );
  endfunction

  function automatic void reset_model();
    flight.delete();
    last_start = -100;
    last_taken = -100;
    counter_enable = 1'b1;
    counters = '{default: 0};
    err_valid = 1'b0;
    err_cause = '0;
    err_warp = '0;
    err_pc = '0;
    err_count = 0;
    result_held = 1'b0;
  endfunction

  // Port checks against the model, once a cycle before the edge
  always @(posedge clk) begin
    monitor();
  end

  task automatic monitor();
    int      skid;
    int      started;
    int      passes;
    int      head_start;
    bit      exp_ready;
    bit      exp_valid;
    bit      taken;
    bit      exp_error;
    bit      access;
    bit      clear_errors;
    bit      clear_counters;
    longint  events         [NUM_COUNTERS];
    flight_t head;

    cover_next = '0;
    watchdog();

    // Reset: no ready, no error event, no result after the first edge
    if (rst_n !== 1'b1) begin
      for (int i = 0; i < NUM_DUTS; i++) begin
        if (outs[i].req_ready !== 1'b0) fail($sformatf("unit %0d: o_req_ready high in reset", i));
        if (outs[i].pready !== 1'b0) fail($sformatf("unit %0d: o_pready high in reset", i));
        if (outs[i].error_valid !== 1'b0)
          fail($sformatf("unit %0d: o_error_valid high in reset", i));
        if (in_reset && outs[i].result_valid !== 1'b0)
          fail($sformatf("unit %0d: o_result_valid high after a clock edge in reset", i));
      end
      if (flight.size() > 0) cover_next.reset_in_flight = 1'b1;
      dropped += flight.size();
      reset_model();
      in_reset   = 1'b1;
      reset_seen = 1'b1;
      req_fire   = 1'b0;
      cover_pulse <= cover_next;
      cycle++;
      return;
    end
    if (!reset_seen) begin
      cycle++;
      return;
    end
    if (in_reset && req_valid) req_first_pending = 1'b1;
    in_reset = 1'b0;

    // Request ready: fewer than two micro-ops still before their second pass
    skid = 0;
    started = 0;
    head_start = -1;
    foreach (flight[i]) begin
      if (flight[i].start < 0 || flight[i].start + 1 >= cycle) skid++;
      if (flight[i].start >= 0) started++;
      else if (head_start < 0) head_start = i;
    end
    exp_ready = skid < SKID_LIMIT;
    if (!exp_ready) cover_next.skid_full = 1'b1;
    if (started == STARTED_LIMIT) cover_next.fifo_full = 1'b1;

    // First pass of the oldest micro-op not started
    if (head_start >= 0) begin
      if (cycle >= flight[head_start].accept + 1 && cycle >= last_start + 2 &&
          started < STARTED_LIMIT) begin
        flight[head_start].start = cycle;
        last_start = cycle;
      end
    end
    passes = 0;
    foreach (flight[i]) begin
      if (flight[i].start == cycle || (flight[i].start >= 0 && flight[i].start + 1 == cycle))
        passes++;
    end

    // Result port
    exp_valid = 1'b0;
    if (flight.size() > 0) begin
      head = flight[0];
      exp_valid = head.start >= 0 && cycle >= head.start + RESULT_DELAY && cycle > last_taken;
    end
    for (int i = 0; i < NUM_DUTS; i++) begin
      if (outs[i].req_ready !== exp_ready)
        fail($sformatf(
             "unit %0d: o_req_ready %b, expected %0b (%0d micro-ops before their second pass)",
             i,
             outs[i].req_ready,
             exp_ready,
             skid
             ));
      if (outs[i].pready !== 1'b1)
        fail($sformatf("unit %0d: o_pready %b outside reset", i, outs[i].pready));
      if (result_held && (outs[i].result_valid !== 1'b1 ||
                          outs[i].result !== held_out[i].result ||
                          outs[i].result_data !== held_out[i].result_data))
        fail($sformatf("unit %0d: a result was withdrawn or changed before it was taken", i));
      if (outs[i].result_valid !== exp_valid) begin
        if (exp_valid)
          fail($sformatf(
               "unit %0d: no result, expected %s accepted in cycle %0d, started in %0d",
               i,
               describe(
                   head.disp
               ),
               head.accept,
               head.start
               ));
        else if (flight.size() > 0 && head.start >= 0)
          fail($sformatf(
               "unit %0d: result offered early for %s accepted in cycle %0d, started in %0d",
               i,
               describe(
                   head.disp
               ),
               head.accept,
               head.start
               ));
        else
          fail($sformatf("unit %0d: o_result_valid %b with no result due", i, outs[i].result_valid
               ));
      end else if (exp_valid) begin
        if (outs[i].result.warp !== head.disp.warp || outs[i].result.dst_en !== head.disp.dst_en ||
            outs[i].result.dst !== head.disp.dst || outs[i].result.mask !== head.disp.mask)
          fail($sformatf(
               "unit %0d: result header warp %0d dst_en %b dst %0d mask %h, expected %s",
               i,
               outs[i].result.warp,
               outs[i].result.dst_en,
               outs[i].result.dst,
               outs[i].result.mask,
               describe(
                   head.disp
               )
               ));
        if (outs[i].result_data !== head.data) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (outs[i].result_data[lane] !== head.data[lane]) begin
              fail($sformatf(
                   "unit %0d: lane %0d reads %08h, expected %08h, %s",
                   i,
                   lane,
                   outs[i].result_data[lane],
                   head.data[lane],
                   describe(
                       head.disp
                   )
                   ));
              break;
            end
          end
        end
      end
    end
    result_held = exp_valid && !result_ready;
    held_out = outs;

    // Latency of the head, from its first offered cycle
    if (exp_valid && head.first_valid < 0) begin
      int latency = int'(cycle - head.accept);
      flight[0].first_valid = cycle;
      if (head.idle) begin
        idle_count++;
        if (latency > max_idle_latency) max_idle_latency = latency;
        if (check_latency && latency > IDLE_LATENCY)
          fail($sformatf(
               "latency: %0d cycles from accept to result on an idle array, at most %0d allowed",
               latency,
               IDLE_LATENCY
               ));
      end else begin
        stream_count++;
        if (latency > max_stream_latency) max_stream_latency = latency;
        if (check_latency && latency > STREAM_LATENCY)
          fail($sformatf(
               "latency: %0d cycles from accept to result in a stream, at most %0d allowed",
               latency,
               STREAM_LATENCY
               ));
      end
    end

    // Error event in the cycle the result is taken
    taken = exp_valid && result_ready;
    exp_error = taken && head.cause != REF_ERR_NONE;
    for (int i = 0; i < NUM_DUTS; i++) begin
      if (outs[i].error_valid !== exp_error)
        fail($sformatf(
             "unit %0d: o_error_valid %b, expected %0b, result taken %0b",
             i,
             outs[i].error_valid,
             exp_error,
             taken
             ));
      else if (exp_error && (outs[i].error.warp !== head.disp.warp ||
                             outs[i].error.pc !== head.disp.pc ||
                             outs[i].error.cause !== head.cause))
        fail($sformatf(
             "unit %0d: error event warp %0d pc %08h cause %0d, expected cause %0d for %s",
             i,
             outs[i].error.warp,
             outs[i].error.pc,
             outs[i].error.cause,
             head.cause,
             describe(
                 head.disp
             )
             ));
    end

    // Register access in its access phase, against the state before the edge
    access = psel && penable;
    clear_errors = 1'b0;
    clear_counters = 1'b0;
    if (access) begin
      for (int i = 0; i < NUM_DUTS; i++) begin
        bit exp_err = apb_error(pwrite, paddr, pstrb);
        apb_rdata[i]  = outs[i].prdata;
        apb_slverr[i] = outs[i].pslverr;
        if (outs[i].pslverr !== exp_err)
          fail($sformatf(
               "unit %0d: %s %03h strobes %b PSLVERR %b, expected %0b",
               i,
               pwrite ? "write" : "read",
               paddr,
               pstrb,
               outs[i].pslverr,
               exp_err
               ));
        else if (!pwrite && !exp_err && outs[i].prdata !== register_value(paddr, counter_w[i]))
          fail($sformatf(
               "unit %0d: register %03h reads %08h, expected %08h",
               i,
               paddr,
               outs[i].prdata,
               register_value(
                   paddr, counter_w[i]
               )
               ));
      end
      apb_cycle = cycle;
      if (pwrite && !apb_error(pwrite, paddr, pstrb)) begin
        if (paddr == REG_ERR_STATUS && pwdata[0]) clear_errors = 1'b1;
        if (paddr == REG_COUNTER_CTRL && pwdata[1]) clear_counters = 1'b1;
      end
    end

    // Events of this cycle
    events[0] = (req_valid && exp_ready) ? 1 : 0;
    events[1] = passes;
    events[2] = (exp_valid && !result_ready) ? 1 : 0;
    events[3] = taken ? head.saturated : 0;
    events[4] = exp_error ? 1 : 0;
    if (clear_counters) counters = '{default: 0};
    else if (counter_enable) foreach (counters[i]) counters[i] += events[i];
    if (access && pwrite && paddr == REG_COUNTER_CTRL && !apb_error(pwrite, paddr, pstrb))
      counter_enable = pwdata[0];
    if (events[2] != 0) cover_next.result_stalled = 1'b1;

    // Error record
    if (clear_errors) begin
      err_valid = 1'b0;
      err_cause = '0;
      err_warp = '0;
      err_pc = '0;
      err_count = 0;
    end
    if (exp_error) begin
      error_events++;
      if (!err_valid) begin
        err_valid = 1'b1;
        err_cause = head.cause;
        err_warp = head.disp.warp;
        err_pc = head.disp.pc;
      end else begin
        err_count++;
      end
      if (head.cause == REF_ERR_OPCODE) cover_next.err_opcode = 1'b1;
      if (head.cause == REF_ERR_SLICE) cover_next.err_slice = 1'b1;
    end
    if (err_count >= (64'd1 << NARROW_W)) cover_next.err_count_saturated = 1'b1;

    // Taken result
    if (taken) begin
      if (head.cause == REF_ERR_NONE) begin
        cover_next.opcode[int'(head.disp.opcode[4:0])] = 1'b1;
        cover_next.slice[int'(head.disp.opcode[4:3])]  = 1'b1;
        if (head.disp.opcode[2] && head.clamped_high > 0) cover_next.clamp_high = 1'b1;
        if (head.disp.opcode[2] && head.clamped_low > 0) cover_next.clamp_low = 1'b1;
      end
      if (head.disp.mask == '0) cover_next.empty_mask = 1'b1;
      if (!head.disp.dst_en) cover_next.no_dst = 1'b1;
      returned++;
      last_taken = cycle;
      void'(flight.pop_front());
    end

    // Accepted micro-op
    req_fire = req_valid && exp_ready;
    if (req_fire) begin
      flight_t entry;
      bit idle = 1'b1;
      foreach (flight[i]) begin
        if (flight[i].start < 0 || flight[i].start + 1 > cycle) idle = 1'b0;
      end
      entry.disp = req;
      mma_ref_compute(req.opcode, req_operands[0], req_operands[1], req_operands[2], req.mask,
                      entry.data, entry.cause, entry.saturated);
      mma_ref_overflow(req.opcode, req_operands[0], req_operands[1], req_operands[2],
                       entry.clamped_high, entry.clamped_low);
      entry.accept = cycle;
      entry.start = -1;
      entry.first_valid = -1;
      entry.idle = idle;
      flight.push_back(entry);
      if (req_first_pending) cover_next.req_first_cycle = 1'b1;
      accepted++;
    end
    if (req_first_pending && !req_fire)
      fail("request: a micro-op offered in the first cycle after reset was not taken");
    req_first_pending = 1'b0;

    cover_pulse <= cover_next;
    cycle++;
  endtask

  function automatic void watchdog();
    if (cycle > watchdog_limit) begin
      fail($sformatf(
           "watchdog: test still running after %0d cycles, %0d micro-ops in flight, %0d queued",
           watchdog_limit,
           flight.size(),
           req_queue.size()
           ));
      check.finish();
    end
  endfunction

  // Drivers, between edges
  always @(negedge clk) begin
    drive_request();
    drive_result_ready();
  end

  function automatic void drive_request();
    if (req_fire) begin
      req_valid = 1'b0;
      req_fire  = 1'b0;
    end
    if (!req_valid && req_queue.size() > 0 && !chance(req_gap_pct)) begin
      req_item_t item = req_queue.pop_front();
      req_valid = 1'b1;
      req = item.disp;
      req_operands = item.operands;
    end
  endfunction

  function automatic void drive_result_ready();
    if (rst_n !== 1'b1) begin
      result_ready = 1'b0;
      return;
    end
    case (result_mode)
      READY_ALWAYS: result_ready = 1'b1;
      READY_MANUAL: ;
      default: begin
        if (result_stall_left > 0) begin
          result_stall_left--;
          result_ready = 1'b0;
        end else if (chance(result_stall_pct)) begin
          result_stall_left = random_range(1, result_stall_max);
          result_ready = 1'b0;
        end else begin
          result_ready = chance(result_ready_pct);
        end
      end
    endcase
  endfunction

  // Stimulus
  function automatic logic [31:0] random_word();
    return $urandom;
  endfunction

  function automatic row_data_t random_row();
    /* verilator no_inline_task */
    row_data_t row;
    foreach (row[lane]) row[lane] = random_word();
    return row;
  endfunction

  // Bytes from -128, 0, 127 and 255
  function automatic logic [7:0] extreme_byte();
    case ($urandom % 4)
      0: return 8'h80;
      1: return 8'h00;
      2: return 8'h7F;
      default: return 8'hFF;
    endcase
  endfunction

  function automatic row_data_t fill_row(logic [7:0] value);
    /* verilator no_inline_task */
    row_data_t row;
    foreach (row[lane]) row[lane] = {4{value}};
    return row;
  endfunction

  function automatic row_data_t extreme_row();
    /* verilator no_inline_task */
    row_data_t row;
    foreach (row[lane]) begin
      for (int i = 0; i < 4; i++) row[lane][8*i+:8] = extreme_byte();
    end
    return row;
  endfunction

  function automatic logic [31:0] limit_word();
    case ($urandom % 5)
      0: return 32'h7FFF_FFFF;
      1: return 32'h8000_0000;
      2: return 32'h0000_0000;
      3: return 32'hFFFF_FFFF;
      default: return random_word();
    endcase
  endfunction

  function automatic row_data_t limit_row();
    /* verilator no_inline_task */
    row_data_t row;
    foreach (row[lane]) row[lane] = limit_word();
    return row;
  endfunction

  function automatic logic [OPCODE_W-1:0] valid_opcode();
    return OPCODE_W'($urandom % NUM_OPCODES);
  endfunction

  function automatic logic [OPCODE_W-1:0] bad_opcode();
    logic [OPCODE_W-1:0] opcode;
    opcode = $urandom;
    if (opcode[7:5] == 3'd0) opcode[7:5] = 3'(1 + $urandom % 7);
    return opcode;
  endfunction

  function automatic logic [OPCODE_W-1:0] bad_slice_opcode();
    logic [OPCODE_W-1:0] opcode;
    opcode = OPCODE_W'($urandom % 8);
    opcode[4:3] = 2'(REF_SLICES + int'($urandom % (4 - REF_SLICES)));
    return opcode;
  endfunction

  function automatic logic [NUM_LANES-1:0] random_mask();
    /* verilator no_inline_task */
    case ($urandom % 6)
      0: return '0;
      1: return '1;
      2: return NUM_LANES'(1) << ($urandom % NUM_LANES);
      default: return random_bits#(NUM_LANES)::draw();
    endcase
  endfunction

  function automatic req_item_t make_item(logic [OPCODE_W-1:0] opcode, row_data_t a, row_data_t b,
                                          row_data_t c, logic [NUM_LANES-1:0] mask = '1,
                                          bit dst_en = 1'b1);
    req_item_t item;
    item.disp.warp = WARP_W'($urandom);
    item.disp.opcode = opcode;
    item.disp.imm = random_word();
    item.disp.dst_en = dst_en;
    item.disp.dst = REG_W'($urandom);
    item.disp.mask = mask;
    item.disp.pc = next_pc;
    next_pc += 4;
    item.operands[0] = a;
    item.operands[1] = b;
    item.operands[2] = c;
    return item;
  endfunction

  function automatic void offer(logic [OPCODE_W-1:0] opcode, row_data_t a, row_data_t b,
                                row_data_t c, logic [NUM_LANES-1:0] mask = '1, bit dst_en = 1'b1);
    req_queue.push_back(make_item(opcode, a, b, c, mask, dst_en));
  endfunction

  function automatic void offer_random(logic [OPCODE_W-1:0] opcode);
    offer(opcode, random_row(), random_row(), random_row(), random_mask(), chance(80));
  endfunction

  // Waits
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle(longint limit = 100000);
    longint start = cycle;
    while (req_queue.size() > 0 || req_valid || flight.size() > 0) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("drain: %0d micro-ops still in flight after %0d cycles", flight.size(), limit
             ));
        check.finish();
      end
    end
  endtask

  // Reset for a number of cycles, from just after the next falling edge so
  // that the drivers of that edge have run. With first_cycle set, a micro-op
  // is offered through the reset and an APB read of ID has its setup phase
  // in the last reset cycle, so both fall in the first cycle after reset.
  task automatic do_reset(int cycles = 4, bit first_cycle = 1'b0);
    @(negedge clk);
    #1;
    rst_n = 1'b0;
    result_ready = 1'b0;
    req_queue.delete();
    req_valid = 1'b0;
    @(negedge clk);
    #1;
    if (first_cycle) begin
      req_item_t item = make_item(valid_opcode(), random_row(), random_row(), random_row());
      req_valid = 1'b1;
      req = item.disp;
      req_operands = item.operands;
    end
    if (cycles > 2) wait_cycles(cycles - 2);
    if (first_cycle) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = REG_ID;
      pstrb = 4'h0;
    end
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    if (first_cycle) begin
      penable = 1'b1;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      if (apb_cycle != cycle - 1) fail("apb: the read in the first cycle after reset was not done");
    end
  endtask

  // APB access from a falling edge: setup now, access phase in the next
  // cycle, done at the edge after it
  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                            logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rdata = apb_rdata[0];
    err = apb_slverr[0];
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    apb_access(1'b1, addr, data, strb, rdata, err);
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, '0, 4'h0, data, err);
  endtask

  logic [APB_ADDR_W-1:0] all_registers[10] = '{
      REG_ID,
      REG_ERR_STATUS,
      REG_ERR_PC,
      REG_ERR_COUNT,
      REG_COUNTER_CTRL,
      REG_UOPS,
      REG_BUSY_CYCLES,
      REG_RESULT_STALL,
      REG_SATURATED,
      REG_ERRORS
  };

  // Every register read once, each checked by the monitor
  task automatic read_all_registers();
    logic [31:0] data;
    foreach (all_registers[i]) apb_read(all_registers[i], data);
  endtask

  // Test end: drain, every register against the model, verdict
  task automatic end_test();
    wait_idle();
    wait_cycles(2);
    read_all_registers();
    $display("%s: %0d micro-ops accepted, %0d results taken, %0d error events", test_name,
             accepted, returned, error_events);
    if (accepted != returned + dropped)
      fail($sformatf(
           "%0d micro-ops accepted, %0d results taken and %0d dropped by reset",
           accepted,
           returned,
           dropped
           ));
    check.finish();
  endtask

  `include "cws_mma_tb_tests.svh"

  initial begin
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    req_operands = '0;
    result_ready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    watchdog_limit = 200000;
    counter_w[0] = WIDE_W;
    counter_w[1] = NARROW_W;
    in_reset = 1'b0;
    reset_seen = 1'b0;
    req_fire = 1'b0;
    req_first_pending = 1'b0;
    req_gap_pct = 20;
    result_mode = READY_RANDOM;
    result_ready_pct = 70;
    result_stall_pct = 2;
    result_stall_max = 20;
    result_stall_left = 0;
    next_pc = 32'h0000_1000;
    check_latency = 1'b0;
    cover_pulse = '0;
    reset_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "mma_smoke";
    check = new(test_name);
    seed  = seed_random();
    $display("%s: seed %0d, %0d lanes, %0d slices", test_name, seed, NUM_LANES, REF_SLICES);

    wait_cycles(4);
    rst_n = 1'b1;
    run_test();
  end

  // Cover points
  for (genvar k = 0; k < NUM_OPCODES; k++) begin : g_opcode
    c_opcode :
    cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.opcode[k]);
  end
  for (genvar s = 0; s < REF_SLICES; s++) begin : g_slice
    c_slice :
    cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.slice[s]);
  end
  c_err_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.err_opcode);
  c_err_slice :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.err_slice);
  c_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.clamp_high);
  c_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.clamp_low);
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.fifo_full);
  c_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.skid_full);
  c_reset_in_flight :
  cover property (@(posedge clk) cover_pulse.reset_in_flight);
  c_req_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.req_first_cycle);
  c_result_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.result_stalled);
  c_empty_mask :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.empty_mask);
  c_no_dst :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.no_dst);
  c_err_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.err_count_saturated);

endmodule
