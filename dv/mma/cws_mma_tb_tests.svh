// Tests of the matrix-multiply-accumulate unit testbench, included in tb_mma

// Second form of the arithmetic for the model's self-check: each lane is a
// dot product of the four lanes of its own quad in A with the four lanes of
// quad n in B, byte by byte.
function automatic void lane_dot(input logic [OPCODE_W-1:0] opcode, input operands_t operands,
                                 output row_data_t data, output logic [1:0] cause);
  int q;
  int n;
  longint sum;
  longint x;
  longint y;
  data = '0;
  if (opcode[7:5] != 0) begin
    cause = 2'd1;
    return;
  end
  if (int'(opcode[4:3]) >= REF_SLICES) begin
    cause = 2'd2;
    return;
  end
  cause = 2'd0;
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    q   = lane / 4;
    n   = REF_SLICES * (lane % 4) + int'(opcode[4:3]);
    sum = longint'($signed(operands[2][lane]));
    for (int u = 0; u < 4; u++) begin
      for (int i = 0; i < 4; i++) begin
        x = longint'({opcode[0] & operands[0][4*q+u][8*i+7], operands[0][4*q+u][8*i+:8]});
        y = longint'({opcode[1] & operands[1][4*n+u][8*i+7], operands[1][4*n+u][8*i+:8]});
        if (x >= 256) x -= 512;
        if (y >= 256) y -= 512;
        sum += x * y;
      end
    end
    if (opcode[2] && sum >= 64'sd2147483648) data[lane] = {1'b0, {31{1'b1}}};
    else if (opcode[2] && sum < -64'sd2147483648) data[lane] = {1'b1, {31{1'b0}}};
    else data[lane] = sum[31:0];
  end
endfunction

task automatic expect_model(string what, logic [OPCODE_W-1:0] opcode, operands_t operands,
                            logic [NUM_LANES-1:0] mask, int lane, logic [31:0] value,
                            logic [1:0] cause, int saturated);
  row_data_t       data;
  logic      [1:0] got_cause;
  int              got_saturated;
  mma_ref_compute(opcode, operands[0], operands[1], operands[2], mask, data, got_cause,
                  got_saturated);
  if (data[lane] !== value || got_cause !== cause || got_saturated != saturated)
    fail($sformatf(
         "model: %s: lane %0d %08h cause %0d saturated %0d, expected %08h cause %0d saturated %0d",
         what,
         lane,
         data[lane],
         got_cause,
         got_saturated,
         value,
         cause,
         saturated
         ));
endtask

// Hand-worked elements, the identity matrix, and the lane form above
task automatic test_model_selftest();
  operands_t operands;
  row_data_t data;
  row_data_t other;
  logic [1:0] cause;
  logic [1:0] other_cause;
  int saturated;
  logic [OPCODE_W-1:0] slice_bits;
  int lane;

  // Lane 6 (q 1, j 2) of the last slice: A from lanes 4 to 7, B from the
  // four lanes of column n, C from lane 6. Every product is -128 x 127 or
  // 128 x 127, and C is the largest positive value.
  slice_bits = OPCODE_W'((REF_SLICES - 1) << 3);
  lane = 6;
  operands = '0;
  for (int u = 4; u < 8; u++) operands[0][u] = 32'h8080_8080;
  for (int u = 0; u < 4; u++) operands[1][4*(2*REF_SLICES+REF_SLICES-1)+u] = 32'h7F7F_7F7F;
  operands[2][lane] = 32'h7FFF_FFFF;
  expect_model("A signed, wrap", slice_bits | 8'h03, operands, '1, lane, 32'h7FFC_07FF, 0, 0);
  expect_model("A signed, saturate", slice_bits | 8'h07, operands, '1, lane, 32'h7FFC_07FF, 0, 0);
  expect_model("A unsigned, wrap", slice_bits | 8'h02, operands, '1, lane, 32'h8003_F7FF, 0, 0);
  expect_model("A unsigned, saturate", slice_bits | 8'h06, operands, '1, lane, 32'h7FFF_FFFF, 0, 1);
  expect_model("A unsigned, saturate, lane masked", slice_bits | 8'h06, operands,
               ~(NUM_LANES'(1) << lane), lane, 32'h7FFF_FFFF, 0, 0);
  expect_model("B unsigned too", slice_bits | 8'h00, operands, '1, lane, 32'h8003_F7FF, 0, 0);

  // Low clamp: C at the most negative value minus one product of 1
  operands = '0;
  operands[0][0] = 32'h0000_00FF;
  operands[1][0] = 32'h0000_0001;
  operands[2][0] = 32'h8000_0000;
  expect_model("-1 + min, saturate", 8'h05, operands, '1, 0, 32'h8000_0000, 0, 1);
  expect_model("-1 + min, wrap", 8'h01, operands, '1, 0, 32'h7FFF_FFFF, 0, 0);
  expect_model("255 + min, unsigned", 8'h04, operands, '1, 0, 32'h8000_00FF, 0, 0);

  // Errors
  expect_model("reserved bit", 8'h20, operands, '1, 0, 32'h0, 1, 0);
  expect_model("reserved bit and bad slice", 8'hF8, operands, '1, 0, 32'h0, 1, 0);
  expect_model("slice 3", 8'h18, operands, '1, 0, 32'h0, 2, 0);
  expect_model("slice past the last", OPCODE_W'(REF_SLICES << 3), operands, '1, 0, 32'h0, 2, 0);

  // A the identity, so D[q][n] = B[q][n] + C[q][n]
  for (int trial = 0; trial < 8; trial++) begin
    operands = '0;
    for (int q = 0; q < REF_QUADS; q++) operands[0][4*q+q/4][8*(q%4)+:8] = 8'h01;
    operands[1] = random_row();
    operands[2] = random_row();
    for (int s = 0; s < REF_SLICES; s++) begin
      logic [OPCODE_W-1:0] opcode = OPCODE_W'((s << 3) | (trial & 3));
      mma_ref_compute(opcode, operands[0], operands[1], operands[2], '1, data, cause, saturated);
      for (int q = 0; q < REF_QUADS; q++) begin
        for (int j = 0; j < 4; j++) begin
          int n = REF_SLICES * j + s;
          logic [7:0] b = operands[1][4*n+q/4][8*(q%4)+:8];
          logic [31:0] want = operands[2][4*q+j] + (opcode[1] ? {{24{b[7]}}, b} : {24'h0, b});
          if (data[4*q+j] !== want)
            fail($sformatf(
                 "model: identity A, opcode %02h lane %0d reads %08h, expected %08h",
                 opcode,
                 4 * q + j,
                 data[4*q+j],
                 want
                 ));
        end
      end
    end
  end

  // Random operands and opcodes against the lane form
  for (int trial = 0; trial < 400; trial++) begin
    logic [OPCODE_W-1:0] opcode;
    opcode = trial % 10 == 9 ? OPCODE_W'($urandom) : valid_opcode();
    operands[0] = trial % 3 == 0 ? extreme_row() : random_row();
    operands[1] = trial % 3 == 0 ? extreme_row() : random_row();
    operands[2] = trial % 2 == 0 ? limit_row() : random_row();
    mma_ref_compute(opcode, operands[0], operands[1], operands[2], '1, data, cause, saturated);
    lane_dot(opcode, operands, other, other_cause);
    if (data !== other || cause !== other_cause)
      fail($sformatf("model: opcode %02h differs from the lane form", opcode));
  end

  // A few micro-ops through the unit as well
  for (int k = 0; k < 8; k++) offer_random(valid_opcode());
endtask

task automatic test_smoke();
  for (int k = 0; k < 24; k++) offer_random(valid_opcode());
  offer(8'h0, '0, '0, '0);
  offer(8'h3, extreme_row(), extreme_row(), limit_row());
endtask

// Every valid opcode, random and extreme operands
task automatic test_opcodes();
  for (int k = 0; k < NUM_OPCODES; k++) begin
    for (int n = 0; n < 4; n++) offer_random(OPCODE_W'(k));
    offer(OPCODE_W'(k), extreme_row(), extreme_row(), limit_row(), random_mask());
    offer(OPCODE_W'(k), fill_row(8'h80), fill_row(8'hFF), limit_row());
  end
endtask

// Every pair of uniform A and B bytes from -128, 0, 127 and 255, with C at
// 0, both limits and -1, for every opcode
task automatic test_extremes();
  logic [7:0] values[4] = '{8'h80, 8'h00, 8'h7F, 8'hFF};
  logic [31:0] c_values[4] = '{32'h0, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF};
  row_data_t c;
  for (int k = 0; k < NUM_OPCODES; k++) begin
    foreach (values[x]) begin
      foreach (values[y]) begin
        foreach (c_values[z]) begin
          foreach (c[lane]) c[lane] = c_values[z];
          offer(OPCODE_W'(k), fill_row(values[x]), fill_row(values[y]), c);
        end
      end
    end
    for (int n = 0; n < 4; n++) offer(OPCODE_W'(k), extreme_row(), extreme_row(), limit_row());
  end
endtask

// C at both 32-bit limits, whole rows and mixed
task automatic test_c_limits();
  for (int k = 0; k < NUM_OPCODES; k++) begin
    offer(OPCODE_W'(k), random_row(), random_row(), {NUM_LANES{32'h7FFF_FFFF}});
    offer(OPCODE_W'(k), random_row(), random_row(), {NUM_LANES{32'h8000_0000}});
    offer(OPCODE_W'(k), extreme_row(), extreme_row(), {NUM_LANES{32'h7FFF_FFFF}});
    offer(OPCODE_W'(k), extreme_row(), extreme_row(), {NUM_LANES{32'h8000_0000}});
    offer(OPCODE_W'(k), extreme_row(), extreme_row(), limit_row());
    offer(OPCODE_W'(k), '0, '0, limit_row());
  end
endtask

// Sums past both ends of the signed range, and exactly at them
task automatic test_wrap_sat();
  int high[2];
  int low[2];
  int clamped_high;
  int clamped_low;
  logic [7:0] top_a;
  logic [7:0] top_b;
  logic [7:0] neg_a;
  logic [7:0] neg_b;
  req_item_t item;
  row_data_t one;

  high = '{0, 0};
  low  = '{0, 0};
  one  = '0;
  for (int lane = 0; lane < NUM_LANES; lane++) one[lane] = 32'h1;
  for (int k = 0; k < NUM_OPCODES; k++) begin
    logic [OPCODE_W-1:0] opcode = OPCODE_W'(k);
    top_a = opcode[0] ? 8'h7F : 8'hFF;
    top_b = opcode[1] ? 8'h7F : 8'hFF;
    neg_a = opcode[0] ? 8'h80 : 8'hFF;
    neg_b = opcode[1] ? 8'h7F : 8'h80;

    // Largest positive products on the largest C, and on C just below it
    offer(opcode, fill_row(top_a), fill_row(top_b), {NUM_LANES{32'h7FFF_FFFF}}, random_mask());
    offer(opcode, fill_row(top_a), fill_row(top_b), {NUM_LANES{32'h7FF0_0000}});

    // A negative product where a sign allows one, on the most negative C
    if (opcode[0] || opcode[1])
      offer(opcode, fill_row(neg_a), fill_row(neg_b), {NUM_LANES{32'h8000_0000}}, random_mask());

    // One product of 1 (or -1) on C next to each limit
    offer(opcode, one, one, {NUM_LANES{32'h7FFF_FFFE}});
    offer(opcode, one, one, {NUM_LANES{32'h7FFF_FFFF}});
    if (opcode[0]) begin
      offer(opcode, {NUM_LANES{32'h0000_00FF}}, one, {NUM_LANES{32'h8000_0001}});
      offer(opcode, {NUM_LANES{32'h0000_00FF}}, one, {NUM_LANES{32'h8000_0000}});
    end
  end

  // Both directions must come up with wrap and with saturate
  foreach (req_queue[i]) begin
    item = req_queue[i];
    mma_ref_overflow(item.disp.opcode, item.operands[0], item.operands[1], item.operands[2],
                     clamped_high, clamped_low);
    if (clamped_high > 0) high[item.disp.opcode[2]]++;
    if (clamped_low > 0) low[item.disp.opcode[2]]++;
  end
  check.require("sum above the range, wrapping", high[0]);
  check.require("sum above the range, saturating", high[1]);
  check.require("sum below the range, wrapping", low[0]);
  check.require("sum below the range, saturating", low[1]);
endtask

// Both slices of one MMA on the same A and B, back to back
task automatic test_slices();
  row_data_t a;
  row_data_t b;
  logic [OPCODE_W-1:0] mode;
  for (int k = 0; k < 40; k++) begin
    a = k % 4 == 0 ? extreme_row() : random_row();
    b = k % 4 == 0 ? extreme_row() : random_row();
    mode = OPCODE_W'($urandom % 8);
    for (int s = 0; s < REF_SLICES; s++) begin
      offer(mode | OPCODE_W'(s << 3), a, b, k % 3 == 0 ? limit_row() : random_row(), random_mask());
    end
  end
endtask

// C of zeros, as a disabled source arrives, after micro-ops with a C
task automatic test_src2_disabled();
  for (int k = 0; k < 60; k++) begin
    logic [OPCODE_W-1:0] opcode = valid_opcode();
    row_data_t a = k % 3 == 0 ? extreme_row() : random_row();
    row_data_t b = k % 3 == 0 ? extreme_row() : random_row();
    if (k % 2 == 0) offer(opcode, a, b, random_row());
    offer(opcode, a, b, '0, random_mask());
  end
endtask

// Partial and empty masks, with clamping lanes inside and outside them
task automatic test_masks();
  logic [NUM_LANES-1:0] masks[$];
  masks = '{'0, '1, NUM_LANES'(1), {1'b1, {(NUM_LANES - 1) {1'b0}}}, {(NUM_LANES / 2) {2'b01}}};
  for (int k = 0; k < 40; k++) masks.push_back(random_bits#(NUM_LANES)::draw());
  foreach (masks[i]) begin
    logic [OPCODE_W-1:0] opcode = valid_opcode();
    offer(opcode, random_row(), random_row(), random_row(), masks[i], chance(80));
    opcode[2]   = 1'b1;
    opcode[1:0] = 2'b11;
    offer(opcode, fill_row(8'h7F), fill_row(8'h7F), limit_row(), masks[i]);
    offer(opcode, fill_row(8'h80), fill_row(8'h7F), limit_row(), masks[i]);
  end
endtask

// Completions without a destination, among micro-ops with one
task automatic test_no_dst();
  for (int k = 0; k < 60; k++) begin
    logic [OPCODE_W-1:0] opcode = k % 10 == 7 ? bad_opcode() : valid_opcode();
    offer(opcode, random_row(), random_row(), random_row(), random_mask(), k % 2 == 0);
  end
endtask

// Errors among valid micro-ops, with the registers read and cleared while
// the stream runs
task automatic error_stream(bit slice_errors);
  logic [31:0] data;
  for (int k = 0; k < 80; k++) begin
    logic [OPCODE_W-1:0] opcode;
    if (k % 3 == 1) opcode = slice_errors ? bad_slice_opcode() : bad_opcode();
    else opcode = valid_opcode();
    offer(opcode, random_row(), random_row(), random_row(), random_mask(), chance(80));
  end
  for (int k = 0; k < 6; k++) begin
    wait_cycles(random_range(5, 30));
    read_all_registers();
    if (k == 3) apb_write(REG_ERR_STATUS, 32'h1);
  end
  wait_idle();
  apb_read(REG_ERR_STATUS, data);
  if (data[0] !== 1'b1) fail("errors: ERR_STATUS.VALID is 0 after a stream of errors");
  apb_write(REG_ERR_STATUS, 32'h1);
  apb_read(REG_ERR_STATUS, data);
endtask

task automatic test_bad_opcode();
  error_stream(1'b0);
  // Every reserved value, each slice
  for (int r = 1; r < 8; r++) begin
    for (int s = 0; s < 4; s++) offer_random(OPCODE_W'((r << 5) | (s << 3) | ($urandom % 8)));
  end
endtask

task automatic test_bad_slice();
  error_stream(1'b1);
  for (int s = REF_SLICES; s < 4; s++) begin
    for (int m = 0; m < 8; m++) offer_random(OPCODE_W'((s << 3) | m));
  end
endtask

// Result port held low for a long time with a stream behind it
task automatic test_fifo_full_stall();
  int blocked;
  result_mode = READY_MANUAL;
  req_gap_pct = 0;
  for (int round = 0; round < 4; round++) begin
    result_ready = 1'b0;
    for (int k = 0; k < 16; k++) offer_random(k % 8 == 5 ? bad_opcode() : valid_opcode());
    blocked = 0;
    repeat (400 + 100 * round) begin
      @(negedge clk);
      if (req_valid && flight.size() >= STARTED_LIMIT + SKID_LIMIT) blocked++;
    end
    if (flight.size() != STARTED_LIMIT + SKID_LIMIT)
      fail($sformatf(
           "stall: %0d micro-ops held in the unit, expected %0d",
           flight.size(),
           STARTED_LIMIT + SKID_LIMIT
           ));
    check.require("request held back by a full unit", blocked);
    read_all_registers();

    // Release by single cycles, then freely
    for (int k = 0; k < 6; k++) begin
      result_ready = 1'b1;
      @(negedge clk);
      result_ready = 1'b0;
      wait_cycles(random_range(0, 3));
    end
    result_ready = 1'b1;
    wait_idle();
  end
endtask

// Resets at random points of a stream, each followed by a micro-op and an
// APB access in the first cycle after it
task automatic test_reset_mid_traffic();
  int resets_in_flight = 0;
  for (int round = 0; round < 8; round++) begin
    req_gap_pct  = random_range(0, 40);
    result_mode  = round % 4 == 3 ? READY_MANUAL : READY_RANDOM;
    result_ready = 1'b0;
    for (int k = 0; k < 20; k++) offer_random(k % 5 == 2 ? bad_opcode() : valid_opcode());
    wait_cycles(random_range(3, 40));
    if (round == 2) apb_write(REG_COUNTER_CTRL, 32'h0);
    if (flight.size() > 0) resets_in_flight++;
    result_mode = READY_RANDOM;
    do_reset(random_range(2, 5), 1'b1);
    wait_cycles(random_range(0, 8));
    read_all_registers();
  end
  check.require("reset with micro-ops in flight", resets_in_flight);
  for (int k = 0; k < 10; k++) offer_random(valid_opcode());
endtask

// Registers: ID, errors, PSLVERR cases, counter enable and clear
task automatic test_regs();
  logic [31:0] data;
  logic err;
  logic [APB_ADDR_W-1:0] unmapped[$] = '{
      12'h004,
      12'h008,
      12'h00C,
      12'h018,
      12'h024,
      12'h028,
      12'h02C,
      12'h044,
      12'h100,
      12'hFFC
  };
  logic [APB_ADDR_W-1:0] read_only[$] = '{
      REG_ID,
      REG_ERR_PC,
      REG_ERR_COUNT,
      REG_UOPS,
      REG_BUSY_CYCLES,
      REG_RESULT_STALL,
      REG_SATURATED,
      REG_ERRORS
  };

  // Reset values and PSLVERR cases
  read_all_registers();
  apb_read(REG_ID, data);
  if (data !== ID_VALUE) fail($sformatf("regs: ID reads %08h", data));
  foreach (unmapped[i]) begin
    apb_access(1'b0, unmapped[i], '0, 4'h0, data, err);
    apb_access(1'b1, unmapped[i], '1, 4'hF, data, err);
  end
  for (int offset = 1; offset < 4; offset++) begin
    apb_access(1'b0, REG_ERR_STATUS + APB_ADDR_W'(offset), '0, 4'h0, data, err);
    apb_access(1'b1, REG_COUNTER_CTRL + APB_ADDR_W'(offset), 32'h2, 4'hF, data, err);
  end
  foreach (read_only[i]) apb_write(read_only[i], '1);
  apb_write(REG_COUNTER_CTRL, 32'h0, 4'h1);
  apb_write(REG_COUNTER_CTRL, 32'h2, 4'h7);
  apb_write(REG_ERR_STATUS, 32'h1, 4'hE);
  read_all_registers();

  // Errors: the first is held, the rest counted, a write of 0 clears nothing
  result_mode = READY_RANDOM;
  for (int k = 0; k < 3; k++) offer_random(k == 1 ? bad_slice_opcode() : bad_opcode());
  offer_random(valid_opcode());
  wait_idle();
  read_all_registers();
  apb_write(REG_ERR_STATUS, 32'hFFFF_FFFE);
  read_all_registers();
  apb_write(REG_ERR_STATUS, 32'h1);
  read_all_registers();

  // Enough errors to saturate the narrow count
  for (int k = 0; k < 24; k++) offer_random(k % 2 == 0 ? bad_opcode() : bad_slice_opcode());
  wait_idle();
  read_all_registers();

  // Counters held while disabled, then cleared, then counting again
  apb_write(REG_COUNTER_CTRL, 32'h0);
  for (int k = 0; k < 10; k++) offer_random(valid_opcode());
  wait_idle();
  read_all_registers();
  apb_write(REG_COUNTER_CTRL, 32'h2);
  read_all_registers();
  apb_write(REG_COUNTER_CTRL, 32'h1);
  for (int k = 0; k < 30; k++) begin
    logic [OPCODE_W-1:0] opcode = valid_opcode();
    opcode[2] = 1'b1;
    offer(opcode, fill_row(8'h7F), fill_row(8'h7F), limit_row(), random_mask());
  end
  wait_idle();
  read_all_registers();

  // Clear and enable changes while the stream runs, checked cycle by cycle
  for (int k = 0; k < 60; k++) offer_random(k % 7 == 3 ? bad_opcode() : valid_opcode());
  for (int k = 0; k < 8; k++) begin
    wait_cycles(random_range(0, 6));
    case (k % 4)
      0: apb_write(REG_COUNTER_CTRL, 32'h3);
      1: apb_write(REG_COUNTER_CTRL, 32'h0);
      2: apb_write(REG_COUNTER_CTRL, 32'h1);
      default: apb_write(REG_ERR_STATUS, 32'h1);
    endcase
    read_all_registers();
  end
  wait_idle();

  // An error event in the access phase of an ERR_STATUS clear opens the
  // new record, and a counter clear drops the events of its own cycle
  result_mode  = READY_MANUAL;
  result_ready = 1'b0;
  apb_write(REG_COUNTER_CTRL, 32'h1);
  offer_random(bad_opcode());
  wait_cycles(12);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = REG_ERR_STATUS;
  pwdata = 32'h1;
  pstrb = 4'hF;
  @(negedge clk);
  penable = 1'b1;
  result_ready = 1'b1;
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  result_ready = 1'b0;
  apb_read(REG_ERR_STATUS, data);
  if (data[0] !== 1'b1) fail("regs: an error in the cycle of a clear was lost");
  read_all_registers();

  offer_random(bad_opcode());
  wait_cycles(12);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = REG_COUNTER_CTRL;
  pwdata = 32'h3;
  pstrb = 4'hF;
  @(negedge clk);
  penable = 1'b1;
  result_ready = 1'b1;
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  result_ready = 1'b0;
  apb_read(REG_ERRORS, data);
  if (data !== 32'h0) fail("regs: an error event in the cycle of a counter clear was counted");
  result_mode = READY_RANDOM;
endtask

// Random streams, with register traffic alongside
task automatic test_random();
  int count = random_range(300, 500);
  logic [31:0] data;
  req_gap_pct = random_range(0, 60);
  result_ready_pct = random_range(30, 100);
  result_stall_pct = random_range(0, 5);
  result_stall_max = random_range(5, 60);
  for (int k = 0; k < count; k++) begin
    logic [OPCODE_W-1:0] opcode;
    row_data_t a;
    row_data_t b;
    row_data_t c;
    case ($urandom % 20)
      0: opcode = bad_opcode();
      1: opcode = bad_slice_opcode();
      default: opcode = valid_opcode();
    endcase
    a = chance(25) ? extreme_row() : random_row();
    b = chance(25) ? extreme_row() : random_row();
    c = chance(15) ? '0 : chance(30) ? limit_row() : random_row();
    offer(opcode, a, b, c, random_mask(), chance(85));
  end
  while (req_queue.size() > 0 || flight.size() > 0) begin
    wait_cycles(random_range(0, 20));
    case ($urandom % 8)
      0: apb_write(REG_ERR_STATUS, 32'h1);
      1: apb_write(REG_COUNTER_CTRL, 32'(random_range(0, 3)));
      default: apb_read(all_registers[$urandom%10], data);
    endcase
  end
endtask

// Back-to-back micro-ops with the result port always ready: one accepted
// every two cycles and the array busy every cycle, over 20,000 cycles
localparam int PERF_WINDOW = 20000;

task automatic test_perf_rate();
  logic [31:0] busy;
  logic [31:0] uops;
  logic [31:0] results_stalled;
  longint clear_cycle;
  longint busy_window;
  longint uops_window;
  int accepted_start;
  int returned_start;
  watchdog_limit = 4 * PERF_WINDOW;
  result_mode = READY_ALWAYS;
  req_gap_pct = 0;
  check_latency = 1'b1;
  for (int k = 0; k < PERF_WINDOW / 2 + 600; k++) offer_random(valid_opcode());
  wait_cycles(100);

  apb_write(REG_COUNTER_CTRL, 32'h3);
  clear_cycle = apb_cycle;
  accepted_start = accepted;
  returned_start = returned;
  while (cycle < clear_cycle + longint'(PERF_WINDOW) + 1) @(negedge clk);
  apb_read(REG_BUSY_CYCLES, busy);
  busy_window = apb_cycle - clear_cycle - 1;
  apb_read(REG_UOPS, uops);
  uops_window = apb_cycle - clear_cycle - 1;
  apb_read(REG_RESULT_STALL, results_stalled);
  if (req_queue.size() == 0) fail("perf: the stream ran dry inside the window");

  $display("PERF back-to-back rate %0d micro-ops accepted in %0d cycles, target at least %0d",
           uops, uops_window, uops_window / 2);
  $display("PERF array busy %0d of %0d cycles, target every cycle", busy, busy_window);
  $display("PERF %0d results taken in the window, %0d result stall cycles",
           returned - returned_start, results_stalled);
  if (longint'(uops) < uops_window / 2)
    fail($sformatf(
         "perf: %0d micro-ops accepted in %0d cycles, below one every two cycles", uops, uops_window
         ));
  if (longint'(busy) != busy_window)
    fail($sformatf("perf: array busy %0d of %0d cycles", busy, busy_window));
  if (accepted - accepted_start < PERF_WINDOW / 2 - 2)
    fail($sformatf("perf: the testbench saw %0d micro-ops accepted", accepted - accepted_start));
  req_queue.delete();
endtask

// Accept to result valid, from an idle array and inside a stream
task automatic test_perf_latency();
  result_mode   = READY_ALWAYS;
  check_latency = 1'b1;

  // Single micro-ops on an idle array
  for (int k = 0; k < 40; k++) begin
    offer_random(valid_opcode());
    wait_idle();
    wait_cycles(random_range(0, 3));
  end

  // Streams with and without gaps
  req_gap_pct = 0;
  for (int k = 0; k < 200; k++) offer_random(k % 9 == 4 ? bad_opcode() : valid_opcode());
  wait_idle();
  req_gap_pct = 30;
  for (int k = 0; k < 200; k++) offer_random(valid_opcode());
  wait_idle();

  $display("PERF latency from an idle array at most %0d cycles over %0d micro-ops, target %0d",
           max_idle_latency, idle_count, IDLE_LATENCY);
  $display("PERF latency in a stream at most %0d cycles over %0d micro-ops, target %0d",
           max_stream_latency, stream_count, STREAM_LATENCY);
  check.require("micro-ops on an idle array", idle_count);
  check.require("micro-ops in a stream", stream_count);
endtask

task automatic run_test();
  case (test_name)
    "mma_model_selftest": test_model_selftest();
    "mma_smoke": test_smoke();
    "mma_opcodes": test_opcodes();
    "mma_extremes": test_extremes();
    "mma_c_limits": test_c_limits();
    "mma_wrap_sat": test_wrap_sat();
    "mma_slices": test_slices();
    "mma_src2_disabled": test_src2_disabled();
    "mma_masks": test_masks();
    "mma_no_dst": test_no_dst();
    "mma_bad_opcode": test_bad_opcode();
    "mma_bad_slice": test_bad_slice();
    "mma_fifo_full_stall": test_fifo_full_stall();
    "mma_reset_mid_traffic": test_reset_mid_traffic();
    "mma_regs": test_regs();
    "mma_random": test_random();
    "mma_perf_rate": test_perf_rate();
    "mma_perf_latency": test_perf_latency();
    default: begin
      fail($sformatf("no test named %s", test_name));
      check.finish();
    end
  endcase
  end_test();
endtask
