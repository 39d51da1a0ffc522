// Shared-memory unit testbench against a lane-by-lane reference split

module tb_lsu_shared;
  import cws_pkg::*;
  import cws_lsu_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RESULT_DELAY = 3;
  localparam int HOLD_DELAY = 2;
  localparam int SHARED_WORDS = SHARED_BYTES / WORD_BYTES;
  localparam int RATE_UOPS = 400;
  localparam int RANDOM_UOPS = 3_000;
  localparam int RESET_ROUNDS = 12;
  localparam int BYTE_BITS = 8;

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  // Expected access of the split
  typedef struct {
    bit         last;
    bit         merge;
    lane_mask_t lanes;
  } access_t;

  // Access on its way to A5
  typedef struct {
    int              due;
    access_t access;
    lsu_agu_t        uop;
  } pending_t;

  // Address patterns
  typedef enum int {
    PATTERN_SPREAD,
    PATTERN_BROADCAST,
    PATTERN_ONE_BANK,
    PATTERN_WINDOW,
    PATTERN_ANY
  } pattern_e;

  // Ports
  logic                           clk;
  logic                           rst_n;
  logic                           uop_valid;
  logic                           uop_ready;
  lsu_agu_t                       uop;
  logic                           done_valid;
  logic               [PMT_W-1:0] done_entry;
  logic                           result_valid;
  lsu_shared_result_t             result;
  logic                           replay;

  cws_lsu_shared dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_uop_valid   (uop_valid),
      .o_uop_ready   (uop_ready),
      .i_uop         (uop),
      .o_done_valid  (done_valid),
      .o_done_entry  (done_entry),
      .o_result_valid(result_valid),
      .o_result      (result),
      .o_replay      (replay)
  );

  // Reference memory, one byte a slot
  logic     [BYTE_BITS-1:0] model_mem             [SHARED_BYTES];
  bit                       model_known           [SHARED_BYTES];

  // Stimulus and expectations
  lsu_agu_t                 uop_queue             [           $];
  access_t                  split_queue           [           $];
  pending_t                 pending_queue         [           $];
  int                       blocked_queue         [           $];
  bit                       presenting;
  int                       split_index;
  int                       gap_percent;
  int                       reset_cycles;

  // Results
  int                       cycle;
  int                       uops_done;
  int                       accesses_checked;
  int                       words_checked;

  // Scenario coverage
  int                       cover_forward_load;
  int                       cover_forward_merge;
  int                       cover_superseded;
  int                       cover_hold;
  int                       cover_broadcast;
  int                       cover_full_conflict;
  int                       cover_empty_uop;
  int                       cover_reset_in_flight;
  int                       cover_byte_overlap;

  // Clock, watchdog and verdict
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  unit_check check = new("tb_lsu_shared");

  always @(posedge clk) begin
    check.watchdog(cycle, WATCHDOG_CYCLES);
  end

  function automatic void report(string text);
    check.error(cycle, text);
  endfunction

  function automatic int word_of(lsu_agu_t op, int lane);
    return int'(op.word_addr[lane]) % SHARED_WORDS;
  endfunction

  // Reference split
  // Lanes are visited in ascending order. A lane claims its bank's word if
  // no lower lane did, and is served if the bank's claimed word is its own.
  function automatic void reference_split(lsu_agu_t op);
    lane_mask_t       remaining;
    lane_mask_t       served;
    bit               claimed      [SHARED_BANKS];
    int               claimed_word [SHARED_BANKS];
    logic       [3:0] bank_bytes   [SHARED_BANKS];
    access_t          access;
    int               word;
    int               bank;
    int               banks_used;
    int               lanes_served;

    split_queue.delete();
    remaining = op.lanes;
    while (remaining != '0) begin
      served = '0;
      banks_used = 0;
      lanes_served = 0;
      for (int b = 0; b < SHARED_BANKS; b++) begin
        claimed[b] = 1'b0;
        claimed_word[b] = 0;
        bank_bytes[b] = '0;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (remaining[l]) begin
          word = word_of(op, l);
          bank = word % SHARED_BANKS;
          if (!claimed[bank]) begin
            claimed[bank] = 1'b1;
            claimed_word[bank] = word;
            banks_used++;
          end
          if (claimed_word[bank] == word) begin
            served[l] = 1'b1;
            lanes_served++;
            if ((bank_bytes[bank] & op.byte_en[l]) != '0) begin
              cover_byte_overlap++;
            end
            bank_bytes[bank] = bank_bytes[bank] | op.byte_en[l];
          end
        end
      end
      access.lanes = served;
      access.merge = op.op.store && (op.op.size != SIZE_32);
      remaining = remaining & ~served;
      access.last = (remaining == '0);
      if (lanes_served > banks_used) begin
        cover_broadcast++;
      end
      split_queue.push_back(access);
    end
    if (split_queue.size() == NUM_LANES) begin
      cover_full_conflict++;
    end
  endfunction

  // A5 record against the reference memory
  // A load must return the current word of every served lane's bank. A
  // store is applied lane by lane in ascending order, so the higher lane's
  // byte stays where two lanes write one byte.
  function automatic void check_result(pending_t expected);
    int word;
    int bank;
    logic [BYTE_BITS-1:0] got;

    accesses_checked++;
    if (result.entry !== expected.uop.entry) begin
      report($sformatf("result entry %0d, expected %0d", result.entry, expected.uop.entry));
    end
    if (result.lanes !== expected.access.lanes) begin
      report($sformatf("result lanes %h, expected %h", result.lanes, expected.access.lanes));
    end
    if (result.last !== expected.access.last) begin
      report($sformatf("result last %b, expected %b", result.last, expected.access.last));
    end

    for (int l = 0; l < NUM_LANES; l++) begin
      if (!expected.access.lanes[l]) begin
        continue;
      end
      word = word_of(expected.uop, l);
      bank = word % SHARED_BANKS;
      if (expected.uop.op.store) begin
        for (int k = 0; k < WORD_BYTES; k++) begin
          if (expected.uop.byte_en[l][k]) begin
            model_mem[word*WORD_BYTES+k]   = expected.uop.data[l][k*BYTE_BITS+:BYTE_BITS];
            model_known[word*WORD_BYTES+k] = 1'b1;
          end
        end
      end else begin
        words_checked++;
        for (int k = 0; k < WORD_BYTES; k++) begin
          got = result.data[bank][k*BYTE_BITS+:BYTE_BITS];
          if (model_known[word*WORD_BYTES+k] && (got !== model_mem[word*WORD_BYTES+k])) begin
            report($sformatf(
                   "lane %0d word %0d byte %0d read %h, expected %h",
                   l,
                   word,
                   k,
                   got,
                   model_mem[word*WORD_BYTES+k]
                   ));
          end
        end
      end
    end
  endfunction

  function automatic bit blocked(int at);
    while ((blocked_queue.size() != 0) && (blocked_queue[0] < at)) begin
      void'(blocked_queue.pop_front());
    end
    return (blocked_queue.size() != 0) && (blocked_queue[0] == at);
  endfunction

  // Scenario coverage from the unit's own state
  function automatic void sample_coverage();
    if (dut.a4_valid_r && ((dut.forward & dut.check_read_r & ~dut.a4_merge_r) != '0)) begin
      cover_forward_load++;
    end
    if ((dut.forward & dut.a4_merge_r) != '0) begin
      cover_forward_merge++;
    end
    if ((dut.superseded & dut.a4_merge_r) != '0) begin
      cover_superseded++;
    end
    if (dut.hold && uop_valid) begin
      cover_hold++;
    end
  endfunction

  // One clock cycle
  // Inputs change at the falling edge. The expected release, replay and
  // done strobes of this cycle follow from the reference split: one access
  // a cycle, none in the cycle two after an access of an 8- or 16-bit
  // store, and a micro-op without lanes leaves at once.
  task automatic step();
    bit       expect_ready;
    bit       expect_done;
    bit       expect_replay;
    access_t  access;
    pending_t entry;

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

    #1;
    if (!rst_n) begin
      return;
    end
    sample_coverage();

    expect_ready  = 1'b0;
    expect_done   = 1'b0;
    expect_replay = 1'b0;
    if (presenting) begin
      if (split_queue.size() == 0) begin
        expect_ready = 1'b1;
        expect_done  = 1'b1;
        cover_empty_uop++;
      end else if (!blocked(cycle)) begin
        access = split_queue[split_index];
        expect_replay = (split_index != 0);
        split_index++;
        expect_ready = (split_index == split_queue.size());
        entry.due = cycle + RESULT_DELAY;
        entry.access = access;
        entry.uop = uop;
        pending_queue.push_back(entry);
        if (access.merge) begin
          blocked_queue.push_back(cycle + HOLD_DELAY);
        end
      end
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
    if (replay !== expect_replay) begin
      report($sformatf("replay %b, expected %b", replay, expect_replay));
    end

    if ((pending_queue.size() != 0) && (pending_queue[0].due == cycle)) begin
      if (result_valid !== 1'b1) begin
        report("expected access did not reach A5");
      end else begin
        check_result(pending_queue[0]);
      end
      void'(pending_queue.pop_front());
    end else if (result_valid !== 1'b0) begin
      report($sformatf("unexpected A5 record, lanes %h", result.lanes));
    end

    if (expect_ready) begin
      presenting = 1'b0;
      uops_done++;
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (((uop_queue.size() != 0) || presenting || (pending_queue.size() != 0))
        && (waited < WATCHDOG_CYCLES)) begin
      step();
      waited++;
    end
    repeat (RESULT_DELAY + 1) step();
  endtask

  // Micro-op builders
  function automatic lsu_agu_t new_uop(bit store, lsu_size_e size, bit sign);
    lsu_agu_t op;
    op = '0;
    op.entry = PMT_W'($urandom);
    op.op.valid = 1'b1;
    op.op.shared = 1'b1;
    op.op.store = store;
    op.op.sign = sign && !store && (size != SIZE_32);
    op.op.size = size;
    for (int l = 0; l < NUM_LANES; l++) begin
      op.data[l] = $urandom;
    end
    return op;
  endfunction

  // Lane at a word and byte offset, with the store bytes placed as A1 does
  function automatic void place_lane(inout lsu_agu_t op, input int lane, input int word,
                                     input int offset);
    logic [DATA_W-1:0] value;
    op.lanes[lane] = 1'b1;
    op.word_addr[lane] = WORD_ADDR_W'(word);
    value = op.data[lane];
    case (op.op.size)
      SIZE_8: begin
        op.data[lane] = {WORD_BYTES{value[BYTE_BITS-1:0]}};
        op.byte_en[lane] = 4'b0001 << offset;
      end
      SIZE_16: begin
        op.data[lane] = {2{value[15:0]}};
        op.byte_en[lane] = 4'b0011 << (offset & 2);
      end
      default: begin
        op.byte_en[lane] = 4'b1111;
      end
    endcase
    if (!op.op.store) begin
      op.byte_en[lane] = '0;
    end
  endfunction

  function automatic int random_offset(lsu_size_e size);
    case (size)
      SIZE_8:  return random_range(0, 3);
      SIZE_16: return 2 * random_range(0, 1);
      default: return 0;
    endcase
  endfunction

  function automatic lsu_size_e random_size();
    int pick;
    pick = random_range(0, 2);
    return (pick == 0) ? SIZE_8 : ((pick == 1) ? SIZE_16 : SIZE_32);
  endfunction

  function automatic lane_mask_t random_mask();
    lane_mask_t mask;
    int kind;
    kind = random_range(0, 99);
    if (kind < 40) begin
      mask = '1;
    end else if (kind < 50) begin
      mask = '0;
      mask[random_range(0, NUM_LANES-1)] = 1'b1;
    end else if (kind < 53) begin
      mask = '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        mask[l] = chance(60);
      end
    end
    return mask;
  endfunction

  function automatic int word_at(int bank, int row);
    return row * SHARED_BANKS + bank;
  endfunction

  // Random micro-op
  // Windows of a few rows make neighbouring micro-ops meet on one word, so
  // the write-back register's forwarding and hold get exercised.
  function automatic lsu_agu_t random_uop(pattern_e pattern, int store_percent, int window,
                                          bit full_words);
    lsu_agu_t   op;
    lane_mask_t mask;
    lsu_size_e  size;
    int         base_row;
    int         shift;
    int         word;
    int         bank;

    size = full_words ? SIZE_32 : random_size();
    op = new_uop(chance(store_percent), size, chance(50));
    mask = random_mask();
    base_row = random_range(0, SHARED_ROWS - window);
    shift = random_range(0, SHARED_BANKS - 1);
    word =
        word_at(random_range(0, SHARED_BANKS - 1), random_range(base_row, base_row + window - 1));
    bank = random_range(0, SHARED_BANKS - 1);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!mask[l]) begin
        continue;
      end
      case (pattern)
        PATTERN_SPREAD: begin
          place_lane(op, l, word_at(
                     (l + shift) % SHARED_BANKS, random_range(base_row, base_row + window - 1)),
                     random_offset(size));
        end
        PATTERN_BROADCAST: begin
          if (chance(20)) begin
            word = word_at(random_range(0, SHARED_BANKS - 1),
                           random_range(base_row, base_row + window - 1));
          end
          place_lane(op, l, word, random_offset(size));
        end
        PATTERN_ONE_BANK: begin
          place_lane(op, l, word_at(bank, random_range(base_row, base_row + window - 1)),
                     random_offset(size));
        end
        PATTERN_WINDOW: begin
          place_lane(
              op, l, word_at(
              random_range(0, SHARED_BANKS - 1), random_range(base_row, base_row + window - 1)),
              random_offset(size));
        end
        default: begin
          place_lane(op, l, random_range(0, SHARED_WORDS - 1), random_offset(size));
        end
      endcase
    end
    return op;
  endfunction

  // Every word written once by conflict-free word stores
  task automatic fill_memory();
    lsu_agu_t op;
    for (int row = 0; row < SHARED_ROWS; row++) begin
      op = new_uop(1'b1, SIZE_32, 1'b0);
      for (int b = 0; b < SHARED_BANKS; b++) begin
        place_lane(op, b, word_at(b, row), 0);
      end
      uop_queue.push_back(op);
    end
    drain();
  endtask

  // Sub-word stores to every byte of one word, back to back, each followed
  // at once by a word load, from one entry and from two
  task automatic sub_word_phase();
    lsu_agu_t op;
    int word;
    int first_entry;
    for (int trial = 0; trial < 60; trial++) begin
      word = random_range(0, SHARED_WORDS - 1);
      first_entry = random_range(0, PMT_ENTRIES - 1);
      for (int k = 0; k < WORD_BYTES; k++) begin
        op = new_uop(1'b1, SIZE_8, 1'b0);
        op.entry = PMT_W'((trial % 2 == 0) ? first_entry : first_entry + k);
        place_lane(op, random_range(0, NUM_LANES - 1), word, k);
        uop_queue.push_back(op);
        if (trial % 3 != 0) begin
          op = new_uop(1'b0, SIZE_32, 1'b0);
          place_lane(op, random_range(0, NUM_LANES - 1), word, 0);
          uop_queue.push_back(op);
        end
      end
      // A half store, then a word store over it, then a load
      op = new_uop(1'b1, SIZE_16, 1'b0);
      place_lane(op, random_range(0, NUM_LANES - 1), word, 2 * random_range(0, 1));
      uop_queue.push_back(op);
      op = new_uop(1'b1, SIZE_32, 1'b0);
      place_lane(op, random_range(0, NUM_LANES - 1), word, 0);
      uop_queue.push_back(op);
      op = new_uop(1'b0, SIZE_32, 1'b0);
      place_lane(op, random_range(0, NUM_LANES - 1), word, 0);
      uop_queue.push_back(op);
      // Two byte stores from lanes of one micro-op on one word
      op = new_uop(1'b1, SIZE_8, 1'b0);
      place_lane(op, 0, word, 1);
      place_lane(op, NUM_LANES - 1, word, 1);
      uop_queue.push_back(op);
      op = new_uop(1'b0, SIZE_32, 1'b0);
      place_lane(op, 0, word, 0);
      uop_queue.push_back(op);
      drain();
    end
  endtask

  // k lanes on k rows of one bank take exactly k cycles
  task automatic conflict_phase();
    lsu_agu_t op;
    int rows;
    for (int ways = 1; ways <= NUM_LANES; ways++) begin
      op   = new_uop(chance(50), SIZE_32, 1'b0);
      rows = (ways < SHARED_ROWS) ? ways : SHARED_ROWS;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (l < ways) begin
          place_lane(op, l, word_at(0, l % rows), 0);
        end else begin
          place_lane(op, l, word_at(1 + (l % (SHARED_BANKS - 1)), 0), 0);
        end
      end
      reference_split(op);
      if ((ways <= SHARED_ROWS) && (split_queue.size() != ways)) begin
        report($sformatf("testbench: %0d-way micro-op splits into %0d", ways, split_queue.size()));
      end
      uop_queue.push_back(op);
    end
    drain();
  endtask

  // Conflict-free loads and word stores, back to back, at one a cycle
  task automatic rate_phase();
    lsu_agu_t op;
    int start;
    int done_before;
    int shift;
    gap_percent = 0;
    for (int n = 0; n < RATE_UOPS; n++) begin
      op = new_uop(chance(30), SIZE_32, 1'b0);
      shift = random_range(0, SHARED_BANKS - 1);
      for (int l = 0; l < NUM_LANES; l++) begin
        place_lane(op, l, word_at((l + shift) % SHARED_BANKS, random_range(0, SHARED_ROWS - 1)), 0);
      end
      uop_queue.push_back(op);
    end
    start = cycle;
    done_before = uops_done;
    while (uops_done - done_before < RATE_UOPS) begin
      step();
    end
    if (cycle - start != RATE_UOPS) begin
      report($sformatf("%0d conflict-free micro-ops took %0d cycles", RATE_UOPS, cycle - start));
    end
    $display("tb_lsu_shared: rate %0d micro-ops in %0d cycles", RATE_UOPS, cycle - start);
    drain();
  endtask

  task automatic random_phase(int count, pattern_e pattern, int store_percent, int window,
                              int gaps);
    gap_percent = gaps;
    for (int n = 0; n < count; n++) begin
      uop_queue.push_back(random_uop(pattern, store_percent, window, 1'b0));
    end
    drain();
    gap_percent = 0;
  endtask

  // Reset in mid-traffic, then a micro-op in the first cycle after it.
  // Memory is undefined after reset, so it is filled again, and nothing
  // from before the reset may reach A5.
  task automatic reset_round();
    int run;
    for (int n = 0; n < 40; n++) begin
      uop_queue.push_back(random_uop(pattern_e'(random_range(0, 4)), 50, 2, 1'b0));
    end
    run = random_range(2, 60);
    for (int n = 0; n < run; n++) begin
      step();
    end
    if (dut.a3_valid_r || dut.a4_valid_r || dut.a5_valid_r || (dut.wb_valid_r != '0)) begin
      cover_reset_in_flight++;
    end
    reset_cycles = random_range(1, 3);
    presenting   = 1'b0;
    uop_queue.delete();
    pending_queue.delete();
    blocked_queue.delete();
    for (int k = 0; k < SHARED_BYTES; k++) begin
      model_known[k] = 1'b0;
    end
    gap_percent = 0;
    fill_memory();
  endtask

  // Test sequence
  initial begin
    int seed;
    seed = seed_random();

    cycle = 0;
    presenting = 1'b0;
    gap_percent = 0;
    reset_cycles = 0;
    for (int k = 0; k < SHARED_BYTES; k++) begin
      model_known[k] = 1'b0;
    end

    rst_n = 1'b0;
    uop_valid = 1'b0;
    uop = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    fill_memory();
    sub_word_phase();
    conflict_phase();
    rate_phase();
    random_phase(RANDOM_UOPS, PATTERN_WINDOW, 50, 2, 0);
    random_phase(RANDOM_UOPS, PATTERN_BROADCAST, 40, 1, 20);
    random_phase(RANDOM_UOPS, PATTERN_SPREAD, 60, 2, 0);
    random_phase(RANDOM_UOPS, PATTERN_ONE_BANK, 50, 4, 10);
    random_phase(RANDOM_UOPS, PATTERN_ANY, 50, 1, 30);
    for (int n = 0; n < RESET_ROUNDS; n++) begin
      reset_round();
    end
    random_phase(RANDOM_UOPS, PATTERN_WINDOW, 70, 1, 0);

    check.require("load forwarded from the write-back register", cover_forward_load);
    check.require("merge on the write-back register's word", cover_forward_merge);
    check.require("merge superseded by a word store", cover_superseded);
    check.require("split held for a write-back", cover_hold);
    check.require("broadcast of one word to several lanes", cover_broadcast);
    check.require("conflict of every lane", cover_full_conflict);
    check.require("micro-op without lanes", cover_empty_uop);
    check.require("reset with accesses in flight", cover_reset_in_flight);
    check.require("two lanes writing one byte", cover_byte_overlap);

    $display("tb_lsu_shared: seed %0d, %0d cycles, %0d micro-ops, %0d accesses, %0d words checked",
             seed, cycle, uops_done, accesses_checked, words_checked);
    $display("tb_lsu_shared: forward %0d load %0d merge, superseded %0d, hold %0d, broadcast %0d",
             cover_forward_load, cover_forward_merge, cover_superseded, cover_hold,
             cover_broadcast);
    check.finish();
  end

endmodule
