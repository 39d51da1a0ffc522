// Register-file bank testbench with a lane-level memory model

module tb_rf_bank;
  import cws_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int MAX_LATENCY = 8;
  localparam int RANDOM_CYCLES = 30_000;
  localparam int FULL_CYCLES = 10_000;
  localparam int DIRECTED_TRIALS = 400;
  localparam int DRAIN_LIMIT = 64;

  typedef logic [NUM_LANES-1:0] lane_mask_t;

  // One cycle of requests, filtered by the credit and arbitration rules
  typedef struct {
    bit         read;
    int         read_row;
    bit         write;
    int         write_row;
    lane_mask_t write_mask;
    bit         book;
    int         book_row;
    lane_mask_t book_mask;
    int         book_latency;
  } request_t;

  // Booked write waiting for its cycle
  typedef struct {
    bit         valid;
    int         row;
    lane_mask_t mask;
  } booking_slot_t;

  // Ports
  logic                    clk;
  logic                    rst_n;
  logic                    read_valid;
  logic        [ROW_W-1:0] read_row;
  row_data_t               read_data;
  bank_write_t             write;
  row_data_t               write_data;
  logic        [      2:0] booked;
  logic        [      2:0] used;
  logic                    drain_urgent;

  cws_rf_bank dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_read_valid  (read_valid),
      .i_read_row    (read_row),
      .o_read_data   (read_data),
      .i_write       (write),
      .i_write_data  (write_data),
      .i_booked      (booked),
      .o_used        (used),
      .o_drain_urgent(drain_urgent)
  );

  // Reference memory
  logic          [DATA_W-1:0] model_data                 [    BANK_ROWS] [NUM_LANES];
  bit                         model_known                [    BANK_ROWS] [NUM_LANES];

  // Read waiting for its data at RD
  bit                         expect_valid;
  int                         expect_row;
  row_data_t                  expect_data;
  lane_mask_t                 expect_known;

  // Booking model
  booking_slot_t              slots                      [MAX_LATENCY+1];
  int                         booked_count;

  // Results
  int                         cycle;

  // Requests taken in the last cycle
  bit                         read_done;
  bit                         write_done;
  int                         reads_checked;
  int                         lanes_checked;

  // Scenario coverage
  int                         cover_partial_hit;
  int                         cover_full_hit;
  int                         cover_hit_on_drain;
  int                         cover_merge_on_drain_read;
  int                         cover_merge_on_fill;
  int                         cover_merge_on_drain_write;
  int                         cover_read_on_fill;
  int                         cover_buffer_full;
  int                         cover_read_blocked;
  int                         cover_booked_write;

  // Clock, watchdog and verdict
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  unit_check check = new("tb_rf_bank");

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
    check.watchdog(cycle, WATCHDOG_CYCLES);
  end

  function automatic void report(string text);
    check.error(cycle, text);
  endfunction

  function automatic row_data_t random_row_data();
    row_data_t data;
    for (int l = 0; l < NUM_LANES; l++) begin
      data[l] = $urandom;
    end
    return data;
  endfunction

  // Write masks: full, one lane, empty or random
  function automatic lane_mask_t random_mask(bit allow_full);
    lane_mask_t mask;
    int kind;
    kind = random_range(0, 99);
    if (allow_full && kind < 25) begin
      mask = '1;
    end else if (kind < 45) begin
      mask = '0;
      mask[random_range(0, NUM_LANES-1)] = 1'b1;
    end else if (kind < 47) begin
      mask = '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        mask[l] = chance(50);
      end
    end
    if (!allow_full && (&mask)) begin
      mask[random_range(0, NUM_LANES-1)] = 1'b0;
    end
    return mask;
  endfunction

  function automatic int random_row(int window);
    if (chance(80)) begin
      return random_range(0, window - 1);
    end
    return random_range(0, BANK_ROWS - 1);
  endfunction

  function automatic request_t no_request();
    request_t request;
    request.read = 1'b0;
    request.read_row = 0;
    request.write = 1'b0;
    request.write_row = 0;
    request.write_mask = '0;
    request.book = 1'b0;
    request.book_row = 0;
    request.book_mask = '0;
    request.book_latency = 1;
    return request;
  endfunction

  // One clock cycle
  // We play dispatch and writeback here. Fixed-latency writes are booked
  // ahead under the bank's credit rule, unbooked writes take free cycles, and
  // reads are held back while the drain is urgent, as the arbiter does.
  // Inputs change at the falling edge. The read expected at RD is taken from
  // the model before this cycle's write is applied, because the bank does
  // not show a write to a read in the same cycle.
  task automatic run_cycle(input request_t request);
    bit                     fixed_due;
    bit                     book_done;
    bit                     urgent;
    int                     used_now;
    logic       [ROW_W-1:0] row;
    lane_mask_t             mask;
    row_data_t              data;

    @(negedge clk);

    // Read data from the previous cycle
    if (expect_valid) begin
      reads_checked++;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (expect_known[l]) begin
          lanes_checked++;
          if (read_data[l] !== expect_data[l]) begin
            report(
                $sformatf(
                "row %0d lane %0d read %h, expected %h", expect_row, l, read_data[l], expect_data[l]
                ));
          end
        end
      end
    end
    expect_valid = 1'b0;

    // Credit state
    used_now = int'(used);
    if (used_now > WBUF_ENTRIES || used_now + booked_count > WBUF_ENTRIES) begin
      report($sformatf("%0d entries used with %0d booked", used_now, booked_count));
    end
    if (used_now == WBUF_ENTRIES) begin
      cover_buffer_full++;
    end
    urgent = used_now + booked_count >= WBUF_ENTRIES;

    // Writes: a booked write must go in its cycle, else one unbooked write
    // when the bank has an entry that nobody has booked
    fixed_due = slots[0].valid;
    write_done = 1'b0;
    row = '0;
    mask = '0;
    if (fixed_due) begin
      write_done = 1'b1;
      row = ROW_W'(slots[0].row);
      mask = slots[0].mask;
      cover_booked_write++;
    end else if (request.write && used_now + booked_count < WBUF_ENTRIES) begin
      write_done = 1'b1;
      row = ROW_W'(request.write_row);
      mask = request.write_mask;
    end
    data = random_row_data();

    // New booking
    book_done = request.book && !slots[request.book_latency].valid &&
        (used_now + booked_count + int'(write_done && !fixed_due) < WBUF_ENTRIES);

    // Read, held back while the drain is urgent
    read_done = request.read && !urgent;
    if (request.read && urgent) begin
      cover_read_blocked++;
    end

    // Drive
    booked = 3'(booked_count);
    read_valid = read_done;
    read_row = ROW_W'(request.read_row);
    write.valid = write_done;
    write.row = row;
    write.mask = mask;
    write_data = data;

    #1;
    if (drain_urgent !== urgent) begin
      report($sformatf(
             "drain urgent %b with %0d used and %0d booked", drain_urgent, used_now, booked_count));
    end
    sample_coverage();

    // Expected read data
    if (read_done) begin
      expect_valid = 1'b1;
      expect_row   = request.read_row;
      for (int l = 0; l < NUM_LANES; l++) begin
        expect_data[l]  = model_data[request.read_row][l];
        expect_known[l] = model_known[request.read_row][l];
      end
    end

    // Model write
    if (write_done) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (mask[l]) begin
          model_data[row][l]  = data[l];
          model_known[row][l] = 1'b1;
        end
      end
    end

    // Booking shift
    if (book_done) begin
      slots[request.book_latency].valid = 1'b1;
      slots[request.book_latency].row   = request.book_row;
      slots[request.book_latency].mask  = request.book_mask;
    end
    for (int k = 0; k < MAX_LATENCY; k++) begin
      slots[k] = slots[k+1];
    end
    slots[MAX_LATENCY].valid = 1'b0;
    booked_count = booked_count + int'(book_done) - int'(fixed_due);
  endtask

  // Scenario coverage, sampled from the bank's internal state
  function automatic void sample_coverage();
    if (read_valid && !dut.read_from_buffer && (|dut.read_hit)) begin
      cover_partial_hit++;
    end
    if (read_valid && dut.read_from_buffer) begin
      cover_full_hit++;
      if (dut.drain_write && dut.read_hit[dut.drain_entry]) begin
        cover_hit_on_drain++;
      end
    end
    if (dut.drain_read && dut.write_take[dut.drain_entry]) begin
      cover_merge_on_drain_read++;
    end
    if (dut.fill_valid_r && dut.write_take[dut.fill_entry_r]) begin
      cover_merge_on_fill++;
    end
    if (dut.drain_write && dut.write_take[dut.drain_entry]) begin
      cover_merge_on_drain_write++;
    end
    if (read_valid && dut.fill_valid_r && dut.read_hit[dut.fill_entry_r]) begin
      cover_read_on_fill++;
    end
  endfunction

  task automatic idle_cycles(int count);
    for (int n = 0; n < count; n++) begin
      run_cycle(no_request());
    end
  endtask

  // Wait until bookings are written and the buffer is empty
  task automatic wait_empty();
    int waited;
    waited = 0;
    idle_cycles(MAX_LATENCY + 1);
    while (used != 0 && waited < DRAIN_LIMIT) begin
      idle_cycles(1);
      waited++;
    end
    if (used != 0) begin
      report($sformatf("buffer still holds %0d entries after %0d idle cycles", used, waited));
    end
  endtask

  task automatic single(input bit do_read, input int row_to_read, input bit do_write,
                        input int row_to_write, input lane_mask_t mask_to_write);
    request_t request;
    request = no_request();
    request.read = do_read;
    request.read_row = row_to_read;
    request.write = do_write;
    request.write_row = row_to_write;
    request.write_mask = mask_to_write;
    run_cycle(request);
    if (read_done != do_read || write_done != do_write) begin
      report("directed request was not accepted");
    end
  endtask

  // Random traffic
  task automatic random_phase(int cycles, int window, int read_percent, int write_percent,
                              int book_percent);
    request_t request;
    for (int n = 0; n < cycles; n++) begin
      request = no_request();
      request.read = chance(read_percent);
      request.read_row = random_row(window);
      request.write = chance(write_percent);
      request.write_row = random_row(window);
      request.write_mask = random_mask(1'b1);
      request.book = chance(book_percent);
      request.book_row = random_row(window);
      request.book_mask = random_mask(1'b1);
      request.book_latency = random_range(1, MAX_LATENCY);
      run_cycle(request);
    end
  endtask

  // Back-to-back partial writes to one row across its drain, with reads of
  // the row mixed in at random
  task automatic partial_burst_phase();
    int row;
    int gap;
    int burst;
    int read_percent;
    for (int trial = 0; trial < DIRECTED_TRIALS; trial++) begin
      wait_empty();
      row = random_range(0, BANK_ROWS - 1);
      gap = random_range(0, 4);
      burst = random_range(1, 8);
      read_percent = (trial % 2 == 0) ? 0 : 40;
      single(1'b0, 0, 1'b1, row, random_mask(1'b0));
      for (int n = 0; n < gap; n++) begin
        single(chance(read_percent), row, 1'b0, 0, '0);
      end
      for (int n = 0; n < burst; n++) begin
        single(chance(read_percent), row, 1'b1, row, random_mask(1'b0));
      end
      for (int n = 0; n < 4; n++) begin
        single(chance(read_percent), row, 1'b0, 0, '0);
      end
      single(1'b1, row, 1'b0, 0, '0);
    end
  endtask

  // A full-mask entry read in the cycle it drains, and reads of a partial
  // entry through its drain read, fill and drain write
  task automatic hit_on_drain_phase();
    int row;
    for (int trial = 0; trial < DIRECTED_TRIALS / 4; trial++) begin
      wait_empty();
      row = random_range(0, BANK_ROWS - 1);
      single(1'b0, 0, 1'b1, row, '1);
      single(1'b1, row, 1'b0, 0, '0);
      single(1'b1, row, 1'b0, 0, '0);

      wait_empty();
      single(1'b0, 0, 1'b1, row, random_mask(1'b0));
      single(1'b1, row, 1'b0, 0, '0);
      single(1'b0, 0, 1'b0, 0, '0);
      single(1'b1, row, 1'b0, 0, '0);
      single(1'b1, row, 1'b0, 0, '0);
      single(1'b1, row, 1'b0, 0, '0);
    end
  endtask

  // Every row written once, so every later read is checked in every lane
  task automatic initialize_rows();
    for (int row = 0; row < BANK_ROWS; row++) begin
      single(1'b0, 0, 1'b1, row, '1);
    end
    wait_empty();
  endtask

  // Final sweep from the RAM
  task automatic sweep_rows();
    wait_empty();
    for (int row = 0; row < BANK_ROWS; row++) begin
      single(1'b1, row, 1'b0, 0, '0);
    end
    idle_cycles(1);
  endtask

  // Test sequence
  initial begin
    int seed;
    seed = seed_random();

    reads_checked = 0;
    lanes_checked = 0;
    expect_valid = 1'b0;
    booked_count = 0;
    for (int k = 0; k <= MAX_LATENCY; k++) begin
      slots[k].valid = 1'b0;
    end
    for (int row = 0; row < BANK_ROWS; row++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        model_known[row][l] = 1'b0;
      end
    end

    rst_n = 1'b0;
    read_valid = 1'b0;
    read_row = '0;
    write = '0;
    write_data = '0;
    booked = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    initialize_rows();
    hit_on_drain_phase();
    partial_burst_phase();
    random_phase(RANDOM_CYCLES, 8, 60, 30, 30);
    random_phase(RANDOM_CYCLES, BANK_ROWS, 50, 40, 40);
    random_phase(FULL_CYCLES, 16, 100, 50, 100);
    random_phase(FULL_CYCLES, 4, 100, 100, 100);
    random_phase(RANDOM_CYCLES, 8, 30, 20, 60);
    sweep_rows();

    check.require("partial-entry read hit", cover_partial_hit);
    check.require("full-entry read hit", cover_full_hit);
    check.require("full-entry hit in the cycle of its drain write", cover_hit_on_drain);
    check.require("write merged in the drain read cycle", cover_merge_on_drain_read);
    check.require("write merged in the fill cycle", cover_merge_on_fill);
    check.require("write merged in the drain write cycle", cover_merge_on_drain_write);
    check.require("read of the row being filled", cover_read_on_fill);
    check.require("buffer full", cover_buffer_full);
    check.require("read held back by an urgent drain", cover_read_blocked);
    check.require("booked write", cover_booked_write);

    $display("tb_rf_bank: seed %0d, %0d cycles, %0d reads, %0d lanes checked", seed, cycle,
             reads_checked, lanes_checked);
    $display("tb_rf_bank: hits %0d partial %0d full %0d on drain, merges %0d/%0d/%0d, full %0d",
             cover_partial_hit, cover_full_hit, cover_hit_on_drain, cover_merge_on_drain_read,
             cover_merge_on_fill, cover_merge_on_drain_write, cover_buffer_full);
    check.finish();
  end

endmodule
