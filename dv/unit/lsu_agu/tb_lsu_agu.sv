// Address generation testbench with a PMT model and a reference decoder

module tb_lsu_agu;
  import cws_pkg::*;
  import cws_lsu_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int BUFFER_ENTRIES = 2;
  localparam int RATE_UOPS = 400;
  localparam int RANDOM_UOPS = 6_000;
  localparam int RESET_ROUNDS = 20;
  localparam int BYTE_BITS = 8;

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  // Request with the operands it carries
  typedef struct {
    disp_t     header;
    operands_t operands;
  } request_t;

  // Expected A1 outcome of one accepted request
  typedef struct {
    request_t      request;
    int            entry;
    lsu_pmt_init_t init;
    lsu_agu_t      uop;
  } expected_t;

  // Ports
  logic                      clk;
  logic                      rst_n;
  logic                      req_valid;
  logic                      req_ready;
  disp_t                     req;
  operands_t                 req_operands;
  logic                      pmt_free_valid;
  logic          [PMT_W-1:0] pmt_free_entry;
  logic                      pmt_alloc_valid;
  lsu_header_t               pmt_header;
  logic                      pmt_init_valid;
  lsu_pmt_init_t             pmt_init;
  logic                      uop_valid;
  logic                      uop_ready;
  lsu_agu_t                  uop;

  cws_lsu_agu dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req            (req),
      .i_req_operands   (req_operands),
      .i_pmt_free_valid (pmt_free_valid),
      .i_pmt_free_entry (pmt_free_entry),
      .o_pmt_alloc_valid(pmt_alloc_valid),
      .o_pmt_header     (pmt_header),
      .o_pmt_init_valid (pmt_init_valid),
      .o_pmt_init       (pmt_init),
      .o_uop_valid      (uop_valid),
      .i_uop_ready      (uop_ready),
      .o_uop            (uop)
  );

  // Stimulus
  request_t  request_queue          [          $];
  bit        offering;
  request_t  offered;

  // PMT model with busy entries and the cycle each one frees
  bit        entry_busy             [PMT_ENTRIES];
  int        entry_free_at          [PMT_ENTRIES];
  int        free_percent;
  int        free_delay;
  int        ready_percent;
  int        gap_percent;
  int        reset_cycles;

  // Stage model
  expected_t port_queue             [          $];
  expected_t split_queue            [          $];

  // Results
  int        cycle;
  int        accepted;
  int        uops_checked;

  // Scenario coverage
  int        cover_cause            [          8];
  int        cover_empty_bad_opcode;
  int        cover_port_full;
  int        cover_split_full;
  int        cover_no_entry;
  int        cover_reset_in_flight;
  int        cover_wrap;
  int        cover_high_bit;

  // Clock, watchdog and verdict
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  unit_check check = new("tb_lsu_agu");

  always @(posedge clk) begin
    check.watchdog(cycle, WATCHDOG_CYCLES);
  end

  function automatic void report(string text);
    check.error(cycle, text);
  endfunction

  // Reference decode
  // The valid opcodes are listed one by one rather than taken from their
  // field rules.
  function automatic bit opcode_valid(logic [OPCODE_W-1:0] opcode);
    case (opcode)
      8'h00, 8'h01, 8'h02, 8'h04, 8'h05, 8'h08, 8'h09, 8'h0A: return 1'b1;
      8'h10, 8'h11, 8'h12, 8'h14, 8'h15, 8'h18, 8'h19, 8'h1A: return 1'b1;
      8'h20, 8'h21, 8'h22, 8'h24, 8'h25: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic expected_t reference(request_t request, int entry);
    expected_t                result;
    logic      [OPCODE_W-1:0] opcode;
    logic      [  ADDR_W-1:0] addr;
    int                       size_bytes;
    int                       offset;
    bit                       valid;
    bit                       found;
    logic      [         2:0] cause;

    result.request = request;
    result.entry = entry;
    opcode = request.header.opcode;
    valid = opcode_valid(opcode);
    size_bytes = 1 << opcode[1:0];

    result.uop = '0;
    result.uop.entry = PMT_W'(entry);
    result.uop.op.valid = valid;
    result.uop.op.shared = opcode[4];
    result.uop.op.store = opcode[3];
    result.uop.op.bypass = opcode[5];
    result.uop.op.sign = opcode[2];
    result.uop.op.size = lsu_size_e'(opcode[1:0]);

    result.init = '0;
    result.init.entry = PMT_W'(entry);
    found = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      addr = request.operands[0][l] + request.header.imm;
      result.init.offset[l] = addr[LANE_OFFSET_W-1:0];
      if (!request.header.mask[l]) begin
        continue;
      end
      if (!valid) begin
        cause = LSU_ERR_OPCODE;
      end else if (opcode[4] && (addr >= ADDR_W'(SHARED_BYTES))) begin
        cause = LSU_ERR_RANGE;
      end else if ((addr % ADDR_W'(size_bytes)) != '0) begin
        cause = LSU_ERR_MISALIGNED;
      end else begin
        cause = LSU_ERR_NONE;
      end
      if (cause != LSU_ERR_NONE) begin
        if (!found) begin
          found = 1'b1;
          result.init.fault_valid = 1'b1;
          result.init.fault.cause = cause;
          result.init.fault.lane = LANE_W'(l);
          result.init.fault.addr = addr;
        end
        continue;
      end
      result.uop.lanes[l] = 1'b1;
      result.uop.word_addr[l] = addr[ADDR_W-1:BYTE_SEL_W];
      if (opcode[3]) begin
        offset = int'(addr % ADDR_W'(WORD_BYTES));
        for (int k = 0; k < size_bytes; k++) begin
          result.uop.byte_en[l][offset+k] = 1'b1;
          result.uop.data[l][(offset+k)*BYTE_BITS+:BYTE_BITS] =
              request.operands[1][l][k*BYTE_BITS+:BYTE_BITS];
        end
      end
    end
    result.init.pending = result.uop.lanes;
    if (!valid && !found) begin
      result.init.fault_valid = 1'b1;
      result.init.fault.cause = LSU_ERR_OPCODE;
      result.init.fault.lane  = '0;
      result.init.fault.addr  = request.operands[0][0] + request.header.imm;
      cover_empty_bad_opcode++;
    end
    if (result.init.fault_valid) begin
      cover_cause[result.init.fault.cause]++;
    end
    return result;
  endfunction

  // Micro-op toward the split
  // Data is compared only in the bytes the lane writes, since the rest of
  // the word is free.
  function automatic void check_uop(expected_t expected);
    logic [WORD_BYTES*BYTE_BITS-1:0] byte_mask;
    uops_checked++;
    if ((uop.entry !== expected.uop.entry) || (uop.op !== expected.uop.op)
        || (uop.lanes !== expected.uop.lanes)) begin
      report($sformatf(
             "micro-op entry %0d op %h lanes %h, expected entry %0d op %h lanes %h",
             uop.entry,
             uop.op,
             uop.lanes,
             expected.uop.entry,
             expected.uop.op,
             expected.uop.lanes
             ));
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!expected.uop.lanes[l]) begin
        continue;
      end
      if (uop.word_addr[l] !== expected.uop.word_addr[l]) begin
        report(
            $sformatf(
            "lane %0d word address %h, expected %h", l, uop.word_addr[l], expected.uop.word_addr[l]
            ));
      end
      if (uop.byte_en[l] !== expected.uop.byte_en[l]) begin
        report($sformatf(
               "lane %0d byte enables %b, expected %b", l, uop.byte_en[l], expected.uop.byte_en[l]
               ));
      end
      for (int k = 0; k < WORD_BYTES; k++) begin
        byte_mask[k*BYTE_BITS+:BYTE_BITS] = {BYTE_BITS{expected.uop.byte_en[l][k]}};
      end
      if ((uop.data[l] & byte_mask) !== (expected.uop.data[l] & byte_mask)) begin
        report($sformatf(
               "lane %0d store data %h, expected %h under %h",
               l,
               uop.data[l],
               expected.uop.data[l],
               byte_mask
               ));
      end
    end
  endfunction

  function automatic void check_init(expected_t expected);
    if ((pmt_init.entry !== expected.init.entry) || (pmt_init.pending !== expected.init.pending)
        || (pmt_init.fault_valid !== expected.init.fault_valid)) begin
      report($sformatf(
             "PMT record entry %0d pending %h fault %b, expected %0d %h %b",
             pmt_init.entry,
             pmt_init.pending,
             pmt_init.fault_valid,
             expected.init.entry,
             expected.init.pending,
             expected.init.fault_valid
             ));
    end
    if (expected.init.fault_valid && (pmt_init.fault !== expected.init.fault)) begin
      report($sformatf(
             "fault cause %0d lane %0d addr %h, expected %0d %0d %h",
             pmt_init.fault.cause,
             pmt_init.fault.lane,
             pmt_init.fault.addr,
             expected.init.fault.cause,
             expected.init.fault.lane,
             expected.init.fault.addr
             ));
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (expected.init.pending[l] && (pmt_init.offset[l] !== expected.init.offset[l])) begin
        report($sformatf(
               "lane %0d offset %h, expected %h", l, pmt_init.offset[l], expected.init.offset[l]));
      end
    end
  endfunction

  function automatic void check_header(request_t request);
    lsu_op_t op;
    op = lsu_decode(request.header.opcode);
    if ((pmt_header.warp !== request.header.warp) || (pmt_header.pc !== request.header.pc)
        || (pmt_header.dst_en !== request.header.dst_en) || (pmt_header.dst !== request.header.dst)
        || (pmt_header.mask !== request.header.mask)) begin
      report("PMT header differs from the request");
    end
    if ((pmt_header.op.valid !== opcode_valid(
            request.header.opcode
        )) || (pmt_header.op.store !== request.header.opcode[3]) ||
            (pmt_header.op.shared !== request.header.opcode[4])) begin
      report($sformatf("header opcode %h decoded as %h", request.header.opcode, pmt_header.op));
    end
    if (pmt_header.op !== op) begin
      report("header decode differs from the package decode");
    end
  endfunction

  // Lowest free entry, offered from the model's state at the cycle start
  function automatic int free_entry();
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      if (!entry_busy[e]) begin
        return e;
      end
    end
    return -1;
  endfunction

  // One clock cycle
  // Ready must follow from the stage model's fill levels and the PMT offer
  // alone. A1 moves a micro-op on while the split buffer has room, and the
  // split takes the head at random.
  task automatic step();
    bit        expect_ready;
    bit        accept;
    bit        advance;
    bit        pop;
    int        entry;
    expected_t expected;

    @(negedge clk);
    cycle++;
    rst_n = (reset_cycles == 0);
    if (reset_cycles != 0) begin
      reset_cycles--;
    end

    // PMT entries free some cycles after their micro-op left A1
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      if (entry_busy[e] && (entry_free_at[e] != 0) && (entry_free_at[e] <= cycle)) begin
        entry_busy[e] = 1'b0;
        entry_free_at[e] = 0;
      end
    end
    entry = free_entry();
    pmt_free_valid = (entry >= 0) && chance(free_percent);
    pmt_free_entry = PMT_W'((entry >= 0) ? entry : $urandom);

    // Request port, held until taken
    if (!offering && (request_queue.size() != 0) && !chance(gap_percent)) begin
      offered  = request_queue.pop_front();
      offering = 1'b1;
    end
    req_valid = offering && rst_n;
    req = offered.header;
    req_operands = offered.operands;
    uop_ready = chance(ready_percent);

    #1;
    if (!rst_n) begin
      if (req_ready !== 1'b0) begin
        report("request ready high in reset");
      end
      return;
    end

    expect_ready = (port_queue.size() < BUFFER_ENTRIES) && pmt_free_valid;
    if (req_ready !== expect_ready) begin
      report($sformatf(
             "ready %b, expected %b (%0d buffered, offer %b)",
             req_ready,
             expect_ready,
             port_queue.size(),
             pmt_free_valid
             ));
    end
    if (port_queue.size() == BUFFER_ENTRIES) begin
      cover_port_full++;
    end
    if (split_queue.size() == BUFFER_ENTRIES) begin
      cover_split_full++;
    end
    if (offering && (entry < 0)) begin
      cover_no_entry++;
    end

    // Accept
    accept = req_valid && expect_ready;
    if (pmt_alloc_valid !== accept) begin
      report($sformatf("PMT allocation %b, expected %b", pmt_alloc_valid, accept));
    end else if (accept) begin
      check_header(offered);
    end

    // A1
    advance = (port_queue.size() != 0) && (split_queue.size() < BUFFER_ENTRIES);
    if (pmt_init_valid !== advance) begin
      report($sformatf("PMT record %b, expected %b", pmt_init_valid, advance));
    end else if (advance) begin
      check_init(port_queue[0]);
    end

    // Split buffer head
    if (uop_valid !== (split_queue.size() != 0)) begin
      report($sformatf("micro-op valid %b with %0d buffered", uop_valid, split_queue.size()));
    end
    pop = uop_valid && uop_ready;
    if (pop) begin
      check_uop(split_queue[0]);
      void'(split_queue.pop_front());
    end
    if (advance) begin
      expected = port_queue.pop_front();
      split_queue.push_back(expected);
      entry_free_at[expected.entry] = cycle + random_range(1, free_delay);
    end
    if (accept) begin
      expected = reference(offered, int'(pmt_free_entry));
      port_queue.push_back(expected);
      entry_busy[int'(pmt_free_entry)] = 1'b1;
      entry_free_at[int'(pmt_free_entry)] = 0;
      offering = 1'b0;
      accepted++;
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (((request_queue.size() != 0) || offering || (port_queue.size() != 0)
            || (split_queue.size() != 0)) && (waited < WATCHDOG_CYCLES)) begin
      step();
      waited++;
    end
  endtask

  // Random requests
  // Opcodes are mostly valid, with unknown values from the holes of the
  // map. Bases are aligned or not, near the shared size and near the top
  // of the address space, and the immediate can wrap the sum.
  function automatic request_t random_request(int bad_percent, int misaligned_percent);
    request_t request;
    logic [OPCODE_W-1:0] opcode;
    logic [ADDR_W-1:0] base;
    int size_bytes;
    bit bad;
    bad = chance(bad_percent);
    do begin
      opcode = OPCODE_W'(random_range(0, 8'h3F));
      if (chance(2)) begin
        opcode = OPCODE_W'($urandom);
      end
    end while (opcode_valid(
        opcode
    ) == bad);

    request.header = '0;
    request.header.warp = WARP_W'($urandom);
    request.header.opcode = opcode;
    request.header.dst_en = !opcode[3] && chance(90);
    request.header.dst = REG_W'($urandom);
    request.header.pc = $urandom;
    case (random_range(
        0, 3
    ))
      0: request.header.mask = '1;
      1: request.header.mask = lane_mask_t'($urandom);
      2: request.header.mask = lane_mask_t'(1) << random_range(0, NUM_LANES - 1);
      default: request.header.mask = chance(20) ? '0 : lane_mask_t'($urandom | $urandom);
    endcase

    case (random_range(
        0, 3
    ))
      0: request.header.imm = '0;
      1: request.header.imm = DATA_W'(random_range(-64, 64));
      2: request.header.imm = $urandom;
      default: request.header.imm = DATA_W'(SHARED_BYTES) - DATA_W'(random_range(0, 128));
    endcase
    size_bytes = 1 << opcode[1:0];
    base = chance(50) ? ADDR_W'(random_range(0, SHARED_BYTES)) : ADDR_W'($urandom);
    if (chance(10)) begin
      base = '1 - ADDR_W'(random_range(0, 64));
      cover_wrap++;
    end else if (chance(10)) begin
      // One address bit above the shared size, the rest in range
      base = (ADDR_W'(1) << random_range(SHARED_ADDR_W, ADDR_W - 1)) +
          ADDR_W'(random_range(0, SHARED_BYTES / 2)) - request.header.imm;
      cover_high_bit++;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      request.operands[0][l] = base + ADDR_W'(l * size_bytes) + ADDR_W'(random_range(0, 3) * 64);
      if (!chance(misaligned_percent)) begin
        request.operands[0][l] = request.operands[0][l]
            - ((request.operands[0][l] + request.header.imm) % ADDR_W'(size_bytes));
      end
      request.operands[1][l] = $urandom;
      request.operands[2][l] = $urandom;
    end
    return request;
  endfunction

  // Valid micro-ops with every lane aligned, PMT and split always ready
  task automatic rate_phase();
    int start;
    int accepted_before;
    free_percent  = 100;
    ready_percent = 100;
    gap_percent   = 0;
    for (int n = 0; n < RATE_UOPS; n++) begin
      request_queue.push_back(random_request(0, 0));
    end
    start = cycle;
    accepted_before = accepted;
    while (accepted - accepted_before < RATE_UOPS) begin
      step();
    end
    if (cycle - start != RATE_UOPS) begin
      report($sformatf("%0d micro-ops took %0d cycles to be accepted", RATE_UOPS, cycle - start));
    end
    $display("tb_lsu_agu: rate %0d micro-ops in %0d cycles", RATE_UOPS, cycle - start);
    drain();
  endtask

  task automatic random_phase(int count, int bad_percent, int misaligned_percent, int free,
                              int ready, int gaps, int delay);
    free_percent  = free;
    free_delay    = delay;
    ready_percent = ready;
    gap_percent   = gaps;
    for (int n = 0; n < count; n++) begin
      request_queue.push_back(random_request(bad_percent, misaligned_percent));
    end
    drain();
    free_percent  = 100;
    ready_percent = 100;
    gap_percent   = 0;
    free_delay    = 1;
  endtask

  // Reset in mid-traffic, then a request in the first cycle after it
  task automatic reset_round();
    int run;
    ready_percent = 40;
    free_delay = 20;
    for (int n = 0; n < 20; n++) begin
      request_queue.push_back(random_request(10, 10));
    end
    run = random_range(1, 30);
    for (int n = 0; n < run; n++) begin
      step();
    end
    if ((port_queue.size() != 0) || (split_queue.size() != 0)) begin
      cover_reset_in_flight++;
    end
    reset_cycles = random_range(1, 3);
    offering = 1'b0;
    request_queue.delete();
    port_queue.delete();
    split_queue.delete();
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      entry_busy[e] = 1'b0;
      entry_free_at[e] = 0;
    end
    for (int n = 0; n < 10; n++) begin
      request_queue.push_back(random_request(10, 10));
    end
    drain();
    ready_percent = 100;
  endtask

  // Test sequence
  initial begin
    int seed;
    seed = seed_random();

    cycle = 0;
    offering = 1'b0;
    reset_cycles = 0;
    free_percent = 100;
    free_delay = 1;
    ready_percent = 100;
    gap_percent = 0;
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      entry_busy[e] = 1'b0;
      entry_free_at[e] = 0;
    end

    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    req_operands = '0;
    pmt_free_valid = 1'b0;
    pmt_free_entry = '0;
    uop_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    rate_phase();
    random_phase(RANDOM_UOPS, 10, 10, 100, 100, 0, 12);
    random_phase(RANDOM_UOPS, 20, 30, 70, 50, 10, 12);
    random_phase(RANDOM_UOPS, 5, 5, 90, 20, 0, 40);
    random_phase(RANDOM_UOPS, 30, 50, 40, 80, 30, 4);
    random_phase(RANDOM_UOPS, 10, 10, 100, 100, 0, 60);
    for (int n = 0; n < RESET_ROUNDS; n++) begin
      reset_round();
    end
    random_phase(RANDOM_UOPS, 10, 10, 80, 60, 5, 20);

    check.require("unknown opcode", cover_cause[LSU_ERR_OPCODE]);
    check.require("misaligned lane", cover_cause[LSU_ERR_MISALIGNED]);
    check.require("shared lane past the end", cover_cause[LSU_ERR_RANGE]);
    check.require("unknown opcode with an empty mask", cover_empty_bad_opcode);
    check.require("port buffer full", cover_port_full);
    check.require("split buffer full", cover_split_full);
    check.require("request waiting for a PMT entry", cover_no_entry);
    check.require("reset with micro-ops in flight", cover_reset_in_flight);
    check.require("address wrapping past the top", cover_wrap);
    check.require("one address bit above the shared size", cover_high_bit);

    $display("tb_lsu_agu: seed %0d, %0d cycles, %0d accepted, %0d micro-ops checked", seed, cycle,
             accepted, uops_checked);
    check.finish();
  end

endmodule
