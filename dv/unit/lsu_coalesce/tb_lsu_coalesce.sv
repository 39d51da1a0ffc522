// Global split testbench against a lane-by-lane reference coalescer

module tb_lsu_coalesce;
  import cws_pkg::*;
  import cws_lsu_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int BUFFER_ENTRIES = 2;
  localparam int RATE_UOPS = 400;
  localparam int RANDOM_UOPS = 1_500;
  localparam int WIDE_UOPS = 300;
  localparam int RESET_ROUNDS = 20;
  localparam int BYTE_BITS = 8;

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  // Address patterns
  typedef enum int {
    PATTERN_ONE_LINE,
    PATTERN_FEW_LINES,
    PATTERN_EVERY_LANE,
    PATTERN_ANY
  } pattern_e;

  // Ports
  logic                         clk;
  logic                         rst_n;
  logic                         uop_valid;
  logic                         uop_ready;
  lsu_agu_t                     uop;
  logic                         done_valid;
  logic             [PMT_W-1:0] done_entry;
  logic                         access_valid;
  logic                         access_ready;
  lsu_line_access_t             access;

  cws_lsu_coalesce dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_uop_valid   (uop_valid),
      .o_uop_ready   (uop_ready),
      .i_uop         (uop),
      .o_done_valid  (done_valid),
      .o_done_entry  (done_entry),
      .o_access_valid(access_valid),
      .i_access_ready(access_ready),
      .o_access      (access)
  );

  // Stimulus and expectations
  lsu_agu_t         uop_queue               [$];
  lsu_line_access_t split_queue             [$];
  lsu_line_access_t expect_queue            [$];
  bit               presenting;
  int               split_index;
  int               gap_percent;
  int               ready_percent;
  int               reset_cycles;
  int               buffered;

  // Results
  int               cycle;
  int               uops_done;
  int               accesses_checked;

  // Scenario coverage
  int               cover_full_buffer;
  int               cover_every_lane;
  int               cover_byte_overlap;
  int               cover_empty_uop;
  int               cover_reset_in_flight;
  int               cover_emit_while_popped;

  // Clock, watchdog and verdict
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  unit_check check = new("tb_lsu_coalesce");

  always @(posedge clk) begin
    check.watchdog(cycle, WATCHDOG_CYCLES);
  end

  function automatic void report(string text);
    check.error(cycle, text);
  endfunction

  // Byte address of a lane's word, as the memory sees it
  function automatic logic [ADDR_W-1:0] byte_addr(lsu_agu_t op, int lane);
    return {op.word_addr[lane], {BYTE_SEL_W{1'b0}}};
  endfunction

  // Reference split
  // The lowest remaining lane names the line. Every remaining lane whose
  // byte address falls in that line is served, and its bytes are copied
  // into the line in ascending lane order, so a higher lane overwrites.
  function automatic void reference_split(lsu_agu_t op);
    lane_mask_t                        remaining;
    lsu_line_access_t                  line_access;
    logic             [    ADDR_W-1:0] line_base;
    int                                first;
    int                                position;
    logic             [LINE_BYTES-1:0] written;

    split_queue.delete();
    remaining = op.lanes;
    while (remaining != '0) begin
      first = 0;
      while (!remaining[first]) begin
        first++;
      end
      line_base = byte_addr(op, first) & ~ADDR_W'(LINE_BYTES - 1);
      line_access = '0;
      line_access.entry = op.entry;
      line_access.op = op.op;
      line_access.line = line_base[ADDR_W-1:LINE_OFFSET_W];
      written = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (remaining[l] && ((byte_addr(op, l) - line_base) < ADDR_W'(LINE_BYTES))) begin
          line_access.lanes[l] = 1'b1;
          for (int k = 0; k < WORD_BYTES; k++) begin
            if (op.byte_en[l][k]) begin
              position = int'(byte_addr(op, l) - line_base) + k;
              if (written[position]) begin
                cover_byte_overlap++;
              end
              written[position] = 1'b1;
              line_access.byte_en[position] = 1'b1;
              line_access.data[position*BYTE_BITS+:BYTE_BITS] = op.data[l][k*BYTE_BITS+:BYTE_BITS];
            end
          end
        end
      end
      remaining = remaining & ~line_access.lanes;
      line_access.last = (remaining == '0);
      split_queue.push_back(line_access);
    end
    if (split_queue.size() == NUM_LANES) begin
      cover_every_lane++;
    end
  endfunction

  // One clock cycle
  // We model the skid buffer's fill level. The split emits one access a
  // cycle while fewer than two accesses wait for A3, and a micro-op leaves
  // with its last access, or at once without lanes.
  task automatic step();
    bit expect_ready;
    bit expect_done;
    bit emit;
    bit pop;

    @(negedge clk);
    cycle++;
    rst_n = (reset_cycles == 0);
    if (reset_cycles != 0) begin
      reset_cycles--;
    end

    if (rst_n && !presenting && (uop_queue.size() != 0) && !chance(gap_percent)) begin
      uop = uop_queue.pop_front();
      reference_split(uop);
      split_index = 0;
      presenting  = 1'b1;
    end
    uop_valid = presenting;
    access_ready = chance(ready_percent);

    #1;
    if (!rst_n) begin
      return;
    end

    // Head of the buffer toward A3
    if (access_valid !== (buffered != 0)) begin
      report($sformatf("access valid %b with %0d accesses buffered", access_valid, buffered));
    end else if (access_valid) begin
      accesses_checked++;
      if (access !== expect_queue[0]) begin
        report($sformatf(
               "access line %h lanes %h last %b, expected line %h lanes %h last %b",
               access.line,
               access.lanes,
               access.last,
               expect_queue[0].line,
               expect_queue[0].lanes,
               expect_queue[0].last
               ));
        if ((access.byte_en !== expect_queue[0].byte_en) || (access.data !== expect_queue[0].data))
        begin
          report("store bytes differ");
        end
      end
    end

    expect_ready = 1'b0;
    expect_done = 1'b0;
    emit = 1'b0;
    if (presenting) begin
      if (split_queue.size() == 0) begin
        expect_ready = 1'b1;
        expect_done  = 1'b1;
        cover_empty_uop++;
      end else if (buffered < BUFFER_ENTRIES) begin
        emit = 1'b1;
        expect_queue.push_back(split_queue[split_index]);
        split_index++;
        expect_ready = (split_index == split_queue.size());
      end
    end
    if (buffered == BUFFER_ENTRIES) begin
      cover_full_buffer++;
    end

    if (uop_ready !== expect_ready) begin
      report($sformatf(
             "release %b, expected %b (access %0d of %0d)",
             uop_ready,
             expect_ready,
             split_index,
             split_queue.size()
             ));
    end
    if (done_valid !== expect_done) begin
      report($sformatf("done %b, expected %b", done_valid, expect_done));
    end else if (expect_done && (done_entry !== uop.entry)) begin
      report($sformatf("done entry %0d, expected %0d", done_entry, uop.entry));
    end

    pop = (buffered != 0) && access_ready;
    if (pop) begin
      void'(expect_queue.pop_front());
      if (emit) begin
        cover_emit_while_popped++;
      end
    end
    buffered = buffered + int'(emit) - int'(pop);

    if (expect_ready) begin
      presenting = 1'b0;
      uops_done++;
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (((uop_queue.size() != 0) || presenting || (buffered != 0))
        && (waited < WATCHDOG_CYCLES)) begin
      step();
      waited++;
    end
  endtask

  // Micro-op builders
  function automatic lsu_agu_t new_uop(bit store, lsu_size_e size);
    lsu_agu_t op;
    op = '0;
    op.entry = PMT_W'($urandom);
    op.op.valid = 1'b1;
    op.op.store = store;
    op.op.bypass = !store && chance(20);
    op.op.sign = !store && (size != SIZE_32) && chance(50);
    op.op.size = size;
    for (int l = 0; l < NUM_LANES; l++) begin
      op.data[l] = $urandom;
    end
    return op;
  endfunction

  // Lane at a byte address, with the store bytes placed as A1 does
  function automatic void place_lane(inout lsu_agu_t op, input int lane,
                                     input logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] value;
    op.lanes[lane] = 1'b1;
    op.word_addr[lane] = addr[ADDR_W-1:BYTE_SEL_W];
    value = op.data[lane];
    case (op.op.size)
      SIZE_8: begin
        op.data[lane] = {WORD_BYTES{value[BYTE_BITS-1:0]}};
        op.byte_en[lane] = 4'b0001 << addr[1:0];
      end
      SIZE_16: begin
        op.data[lane] = {2{value[15:0]}};
        op.byte_en[lane] = 4'b0011 << addr[1:0];
      end
      default: begin
        op.byte_en[lane] = 4'b1111;
      end
    endcase
    if (!op.op.store) begin
      op.byte_en[lane] = '0;
    end
  endfunction

  function automatic lsu_size_e random_size();
    int pick;
    pick = random_range(0, 2);
    return (pick == 0) ? SIZE_8 : ((pick == 1) ? SIZE_16 : SIZE_32);
  endfunction

  function automatic logic [ADDR_W-1:0] aligned(logic [ADDR_W-1:0] addr, lsu_size_e size);
    case (size)
      SIZE_16: return {addr[ADDR_W-1:1], 1'b0};
      SIZE_32: return {addr[ADDR_W-1:2], 2'b00};
      default: return addr;
    endcase
  endfunction

  function automatic lane_mask_t random_mask();
    lane_mask_t mask;
    int kind;
    kind = random_range(0, 99);
    if (kind < 45) begin
      mask = '1;
    end else if (kind < 55) begin
      mask = '0;
      mask[random_range(0, NUM_LANES-1)] = 1'b1;
    end else if (kind < 58) begin
      mask = '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        mask[l] = chance(60);
      end
    end
    return mask;
  endfunction

  // Random micro-op
  // Lines sit near the top and bottom of the address space as well, so
  // the line compare sees every address bit.
  function automatic lsu_agu_t random_uop(pattern_e pattern, int store_percent);
    lsu_agu_t                op;
    lane_mask_t              mask;
    lsu_size_e               size;
    logic       [ADDR_W-1:0] base;
    logic       [ADDR_W-1:0] line_step;
    logic       [ADDR_W-1:0] addr;
    int                      lines;

    size = random_size();
    op   = new_uop(chance(store_percent), size);
    mask = random_mask();
    base = $urandom;
    if (chance(10)) begin
      base = {ADDR_W{1'b1}} - ADDR_W'(random_range(0, 4 * LINE_BYTES));
    end
    line_step = chance(50) ?
        ADDR_W'(LINE_BYTES) : (ADDR_W'(1) << random_range(LINE_OFFSET_W, ADDR_W - 1));
    lines = random_range(2, 4);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!mask[l]) begin
        continue;
      end
      case (pattern)
        PATTERN_ONE_LINE: begin
          addr = {base[ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'($urandom)};
        end
        PATTERN_FEW_LINES: begin
          addr = base + line_step * ADDR_W'(random_range(0, lines - 1)) +
              ADDR_W'(random_range(0, LINE_BYTES - 1));
        end
        PATTERN_EVERY_LANE: begin
          addr = base + line_step * ADDR_W'(l);
        end
        default: begin
          addr = $urandom;
        end
      endcase
      place_lane(op, l, aligned(addr, size));
    end
    return op;
  endfunction

  // One line per micro-op with A3 always ready gives one micro-op a cycle
  task automatic rate_phase();
    int start;
    int done_before;
    gap_percent   = 0;
    ready_percent = 100;
    for (int n = 0; n < RATE_UOPS; n++) begin
      uop_queue.push_back(random_uop(PATTERN_ONE_LINE, 30));
    end
    // Empty masks leave without an access but still take their cycle
    start = cycle;
    done_before = uops_done;
    while (uops_done - done_before < RATE_UOPS) begin
      step();
    end
    if (cycle - start != RATE_UOPS) begin
      report($sformatf("%0d one-line micro-ops took %0d cycles", RATE_UOPS, cycle - start));
    end
    $display("tb_lsu_coalesce: rate %0d micro-ops in %0d cycles", RATE_UOPS, cycle - start);
    drain();
  endtask

  // A micro-op on n lines takes n cycles
  task automatic lines_phase();
    lsu_agu_t op;
    int start;
    gap_percent   = 0;
    ready_percent = 100;
    for (int lines = 1; lines <= NUM_LANES; lines++) begin
      op = new_uop(chance(50), SIZE_32);
      for (int l = 0; l < NUM_LANES; l++) begin
        place_lane(op, l, ADDR_W'(32'h1000_0000 + (l % lines) * LINE_BYTES + 4 * l));
      end
      uop_queue.push_back(op);
      start = cycle;
      while (uop_queue.size() != 0 || presenting) begin
        step();
      end
      if (cycle - start != lines) begin
        report($sformatf("micro-op on %0d lines took %0d cycles", lines, cycle - start));
      end
    end
    drain();
  endtask

  task automatic random_phase(int count, pattern_e pattern, int store_percent, int gaps, int ready);
    gap_percent   = gaps;
    ready_percent = ready;
    for (int n = 0; n < count; n++) begin
      uop_queue.push_back(random_uop(pattern, store_percent));
    end
    drain();
    gap_percent   = 0;
    ready_percent = 100;
  endtask

  // Reset in mid-traffic, then a micro-op in the first cycle after it
  task automatic reset_round();
    int run;
    ready_percent = 50;
    for (int n = 0; n < 30; n++) begin
      uop_queue.push_back(random_uop(pattern_e'(random_range(0, 2)), 50));
    end
    run = random_range(1, 40);
    for (int n = 0; n < run; n++) begin
      step();
    end
    if (presenting || (buffered != 0)) begin
      cover_reset_in_flight++;
    end
    reset_cycles = random_range(1, 3);
    presenting = 1'b0;
    buffered = 0;
    uop_queue.delete();
    expect_queue.delete();
    for (int n = 0; n < 10; n++) begin
      uop_queue.push_back(random_uop(pattern_e'(random_range(0, 3)), 50));
    end
    drain();
    ready_percent = 100;
  endtask

  // Test sequence
  initial begin
    int seed;
    seed = seed_random();

    cycle = 0;
    presenting = 1'b0;
    gap_percent = 0;
    ready_percent = 100;
    reset_cycles = 0;
    buffered = 0;

    rst_n = 1'b0;
    uop_valid = 1'b0;
    access_ready = 1'b0;
    uop = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    rate_phase();
    lines_phase();
    random_phase(RANDOM_UOPS, PATTERN_FEW_LINES, 50, 0, 100);
    random_phase(RANDOM_UOPS, PATTERN_FEW_LINES, 50, 10, 60);
    random_phase(RANDOM_UOPS, PATTERN_ONE_LINE, 70, 0, 30);
    random_phase(WIDE_UOPS, PATTERN_EVERY_LANE, 40, 20, 80);
    random_phase(WIDE_UOPS, PATTERN_ANY, 50, 5, 90);
    for (int n = 0; n < RESET_ROUNDS; n++) begin
      reset_round();
    end
    random_phase(RANDOM_UOPS, PATTERN_FEW_LINES, 60, 0, 70);

    check.require("skid buffer full", cover_full_buffer);
    check.require("micro-op on one line per lane", cover_every_lane);
    check.require("two lanes writing one byte", cover_byte_overlap);
    check.require("micro-op without lanes", cover_empty_uop);
    check.require("reset with accesses in flight", cover_reset_in_flight);
    check.require("access emitted while the head leaves", cover_emit_while_popped);

    $display("tb_lsu_coalesce: seed %0d, %0d cycles, %0d micro-ops, %0d accesses checked", seed,
             cycle, uops_done, accesses_checked);
    check.finish();
  end

endmodule
