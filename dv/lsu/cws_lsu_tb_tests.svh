// Directed, random and rate tests of tb_lsu

localparam word_t GLOBAL_BASE = 32'h1000_0000;
localparam int HIT_LATENCY = 7;
localparam int RATE_WINDOW = 20000;

typedef word_t lane_words_t[NUM_LANES];

// Valid opcodes, for random choices
localparam logic [OPCODE_W-1:0] GLOBAL_LOADS[5] = '{
    LSU_LD_U8,
    LSU_LD_U16,
    LSU_LD_32,
    LSU_LD_S8,
    LSU_LD_S16
};
localparam logic [OPCODE_W-1:0] GLOBAL_STORES[3] = '{LSU_ST_8, LSU_ST_16, LSU_ST_32};
localparam logic [OPCODE_W-1:0] SHARED_LOADS[5] = '{
    LSU_LDS_U8,
    LSU_LDS_U16,
    LSU_LDS_32,
    LSU_LDS_S8,
    LSU_LDS_S16
};
localparam logic [OPCODE_W-1:0] SHARED_STORES[3] = '{LSU_STS_8, LSU_STS_16, LSU_STS_32};
localparam logic [OPCODE_W-1:0] BYPASS_LOADS[5] = '{
    LSU_LDCG_U8,
    LSU_LDCG_U16,
    LSU_LDCG_32,
    LSU_LDCG_S8,
    LSU_LDCG_S16
};

// Addresses
function automatic word_t line_addr(int line_index);
  return GLOBAL_BASE + word_t'(line_index) * word_t'(LINE_BYTES);
endfunction

// Line of the test region that falls in the same set as line_index
function automatic int same_set(int line_index, int way);
  return line_index + way * L1_SETS;
endfunction

// Banks and rows wrap, so the tests run at every size
function automatic word_t shared_addr(int bank, int row, int byte_offset = 0);
  return word_t'(((row % SHARED_ROWS) * SHARED_BANKS + bank % SHARED_BANKS) * WORD_BYTES
                 + byte_offset);
endfunction

function automatic lane_words_t addr_stride(word_t base, int stride);
  lane_words_t a;
  for (int l = 0; l < NUM_LANES; l++) a[l] = base + word_t'(l * stride);
  return a;
endfunction

// Lane l on word l of the line, wrapping when lanes outnumber words
function automatic lane_words_t addr_line(int line_index, int byte_offset = 0);
  lane_words_t a;
  for (int l = 0; l < NUM_LANES; l++)
  a[l] = line_addr(line_index) + word_t'((l % LINE_WORDS) * WORD_BYTES + byte_offset);
  return a;
endfunction

// Lane l on line first + l mod n, so the micro-op touches n lines
function automatic lane_words_t addr_lines(int first, int n);
  lane_words_t a;
  for (int l = 0; l < NUM_LANES; l++)
  a[l] = line_addr(first + l % n) + word_t'(((l / n) % LINE_WORDS) * WORD_BYTES);
  return a;
endfunction

function automatic lane_words_t addr_same(word_t value);
  lane_words_t a;
  for (int l = 0; l < NUM_LANES; l++) a[l] = value;
  return a;
endfunction

// Shared lanes with a k-way conflict: NUM_LANES / k banks, k rows each
function automatic lane_words_t addr_conflict(int k, int row_base = 0);
  lane_words_t a;
  int banks = NUM_LANES / k;
  for (int l = 0; l < NUM_LANES; l++) a[l] = shared_addr(l % banks, row_base + l / banks);
  return a;
endfunction

// Shared lanes with degree k: k lanes on k rows of one bank and every other
// lane alone on a bank of its own, or with broadcast on those k words, over
// a random lane order
function automatic lane_words_t addr_degree(int k, int bank, bit broadcast);
  lane_words_t a;
  int order[NUM_LANES];
  foreach (order[l]) order[l] = l;
  for (int l = NUM_LANES - 1; l > 0; l--) begin
    int pick = rng.range(0, l);
    int keep = order[l];
    order[l] = order[pick];
    order[pick] = keep;
  end
  for (int i = 0; i < NUM_LANES; i++)
  if (i < k || broadcast) a[order[i]] = shared_addr(bank, i % k);
  else a[order[i]] = shared_addr(bank + i, i);
  return a;
endfunction

// Micro-op with the given lane addresses and random store data. The
// address is split between src0 and the immediate when random_imm is set.
function automatic req_item_t make_req(int w, logic [OPCODE_W-1:0] opcode, lane_words_t addr,
                                       lanes_t mask = '1);
  req_item_t it;
  lsu_op_t   op = lsu_decode(opcode);
  it.disp = '0;
  it.disp.warp = WARP_W'(w);
  it.disp.opcode = opcode;
  it.disp.mask = mask;
  it.disp.dst_en = !(op.valid && op.store);
  it.disp.imm = random_imm ? rng.next() : '0;
  it.ops = '0;
  for (int l = 0; l < NUM_LANES; l++) begin
    it.ops[0][l] = mask[l] ? addr[l] - it.disp.imm : rng.next();
    it.ops[1][l] = rng.next();
    it.ops[2][l] = rng.next();
  end
  it.gap = 0;
  it.not_before = 0;
  return it;
endfunction

function automatic void set_data(ref req_item_t it, input int lane, input word_t value);
  it.ops[1][lane] = value;
endfunction

function automatic void send(req_item_t it);
  req_queue.push_back(it);
endfunction

task automatic send_wait(req_item_t it);
  send(it);
  wait_idle();
endtask

function automatic lanes_t random_mask();
  int kind = rng.range(0, 99);
  if (kind < 55) return '1;
  if (kind < 60) return lanes_t'(1) << rng.range(0, NUM_LANES - 1);
  return lanes_t'({rng.next(), rng.next()});
endfunction

task automatic wait_reads(int n, longint limit = 5000);
  longint start = cycle;
  while (mem.reads < n) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("watchdog: %0d memory reads expected, %0d seen", n, mem.reads));
      report_hang();
      end_test();
    end
  end
endtask

task automatic wait_accepted(int n, longint limit = 5000);
  longint start = cycle;
  while (accepted < n) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("watchdog: %0d micro-ops accepted, %0d expected", accepted, n));
      report_hang();
      end_test();
    end
  end
endtask

task automatic wait_returned(int n, longint limit = 5000);
  longint start = cycle;
  while (returned < n) begin
    @(negedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("watchdog: %0d results returned, %0d expected", returned, n));
      report_hang();
      end_test();
    end
  end
endtask

function automatic done_t find_done(int unsigned pc);
  done_t none;
  foreach (done_log[i]) if (done_log[i].uop.disp.pc == pc) return done_log[i];
  none.uop = null;
  return none;
endfunction

// Random backpressure on every port
function automatic void backpressure(int level);
  result_ready_pct = 100 - 10 * level;
  mem.req_ready_pct = 100 - 10 * level;
  mem.resp_valid_pct = 100 - 10 * level;
  mem.lat_min = 1;
  mem.lat_max = 4 + 12 * level;
  req_gap_pct = 10 * level;
  req_gap_max = 3;
endfunction

task automatic start_clean();
  clear_counters();
  clear_errors();
endtask

// The model on its own, against values worked out by hand from the
// specification
task automatic test_ref_model_selftest();
  cws_lsu_mem_faults f = new();
  cws_lsu_ref m = new(f);
  cws_lsu_ref_uop u;
  disp_t d;
  operands_t ops;
  word_t base = 32'h0000_2000;
  line_t first_line;

  // Sub-word loads at every byte offset of 0x80F17F01
  m.gmem[base>>2] = 32'h80F1_7F01;
  d = '0;
  d.mask = '1;
  d.dst_en = 1'b1;
  ops = '0;
  begin
    logic [OPCODE_W-1:0] opcodes[6] = '{
        LSU_LD_U8,
        LSU_LD_S8,
        LSU_LD_U16,
        LSU_LD_S16,
        LSU_LD_32,
        LSU_LDCG_S8
    };
    word_t expected[6][4] = '{
        '{32'h01, 32'h7F, 32'hF1, 32'h80},
        '{32'h01, 32'h7F, 32'hFFFF_FFF1, 32'hFFFF_FF80},
        '{32'h7F01, 0, 32'h80F1, 0},
        '{32'h7F01, 0, 32'hFFFF_80F1, 0},
        '{32'h80F1_7F01, 0, 0, 0},
        '{32'h01, 32'h7F, 32'hFFFF_FFF1, 32'hFFFF_FF80}
    };
    foreach (opcodes[i]) begin
      for (int offset = 0; offset < 4; offset++) begin
        d.opcode = opcodes[i];
        for (int l = 0; l < NUM_LANES; l++) ops[0][l] = base + word_t'(offset);
        u = m.accept(d, ops, 0);
        if (expected[i][offset] == 0 && u.faulted == '0)
          fail($sformatf("selftest: opcode %02h offset %0d should be misaligned", d.opcode, offset
               ));
        if (expected[i][offset] != 0 && u.data[0] !== expected[i][offset])
          fail($sformatf(
               "selftest: opcode %02h offset %0d gives %08h, expected %08h",
               d.opcode,
               offset,
               u.data[0],
               expected[i][offset]
               ));
        if (expected[i][offset] == 0 && (!u.has_error || u.first[0].cause != LSU_ERR_MISALIGNED
            || u.first[0].lane != 0 || u.data[0] !== 0))
          fail("selftest: a misaligned lane has the wrong record or data");
      end
    end
  end

  // Two lanes of one store on one byte: the higher lane wins
  m.expected_writes.delete();
  d.opcode = LSU_ST_8;
  d.dst_en = 1'b0;
  d.mask = '0;
  d.mask[1] = 1'b1;
  d.mask[NUM_LANES-1] = 1'b1;
  ops[0][1] = base + 5;
  ops[0][NUM_LANES-1] = base + 5;
  ops[1][1] = 32'h0000_00AA;
  ops[1][NUM_LANES-1] = 32'h0000_00BB;
  u = m.accept(d, ops, 0);
  if (m.gbyte(
          base + 5
      ) !== 8'hBB || m.expected_writes.size() != 1 || m.expected_writes[0].byte_en !=
          (line_mask_t'(1) << ((base + 5) % LINE_BYTES)) || u.data[1] !== 0)
    fail("selftest: overlapping store lanes");

  // Lines in the order of their lowest lane
  d.opcode = LSU_LD_32;
  d.dst_en = 1'b1;
  d.mask = '0;
  d.mask[2:0] = 3'b111;
  ops[0][0] = base + LINE_BYTES;
  ops[0][1] = base;
  ops[0][2] = base + LINE_BYTES + 4;
  u = m.accept(d, ops, 0);
  first_line = line_of(base + LINE_BYTES);
  if (u.lines.size() != 2 || u.lines[0] != first_line || u.lines[1] != first_line - 1)
    fail("selftest: line order");

  // Conflict degrees
  begin
    lane_words_t a;
    int degree;
    a = addr_same(shared_addr(3, 1));
    degree = m.degree('1, a);
    if (degree != 1) fail($sformatf("selftest: broadcast degree %0d", degree));
    for (int l = 0; l < NUM_LANES; l++) a[l] = shared_addr(l, l);
    degree = m.degree('1, a);
    if (degree != 1) fail($sformatf("selftest: one lane a bank, degree %0d", degree));
    for (int k = 2; k <= NUM_LANES; k *= 2) begin
      a = addr_conflict(k);
      degree = m.degree('1, a);
      if (degree != k) fail($sformatf("selftest: %0d-way conflict gives degree %0d", k, degree));
    end
    // Two lanes on one word and a third on another row of the bank
    a = addr_same(shared_addr(0, 0));
    a[NUM_LANES-1] = shared_addr(0, 2, 2);
    degree = m.degree('1, a);
    if (degree != 2) fail($sformatf("selftest: two words in a bank, degree %0d", degree));
  end

  // Lane faults: the lowest faulted lane is the first error
  d.opcode = LSU_LDS_32;
  d.mask   = '1;
  for (int l = 0; l < NUM_LANES; l++) ops[0][l] = shared_addr(l, 0);
  ops[0][NUM_LANES-1] = word_t'(SHARED_BYTES);
  ops[0][NUM_LANES-2] = shared_addr(1, 0, 2);
  u = m.accept(d, ops, 0);
  if (u.first.size() != 1 || u.first[0].cause != LSU_ERR_MISALIGNED
      || u.first[0].lane != NUM_LANES - 2 || !u.out_of_range[NUM_LANES-1])
    fail("selftest: shared lane faults");
  d.opcode = 8'h03;
  d.mask = '0;
  d.mask[NUM_LANES-1:1] = '1;
  u = m.accept(d, ops, 0);
  if (u.access != '0 || u.first.size() != 1 || u.first[0].cause != LSU_ERR_OPCODE
      || u.first[0].lane != 1)
    fail("selftest: unknown opcode");
  foreach (m.inflight[i])
    if (m.inflight[i].op.valid != lsu_decode(m.inflight[i].disp.opcode).valid)
      fail("selftest: decode");

  // Range before alignment in one lane, and an unknown opcode without lanes
  d.opcode = LSU_LDS_U16;
  d.mask   = '1;
  for (int l = 0; l < NUM_LANES; l++) ops[0][l] = shared_addr(l, 1);
  ops[0][2] = word_t'(SHARED_BYTES) + 1;
  ops[0][3] = shared_addr(3, 1, 1);
  u = m.accept(d, ops, 0);
  if (u.first.size() != 1 || u.first[0].cause != LSU_ERR_RANGE || u.first[0].lane != 2)
    fail("selftest: fault priority");
  d.opcode = 8'h07;
  d.mask = '0;
  ops[0][0] = 32'h1234_5678;
  u = m.accept(d, ops, 0);
  if (!u.has_error || u.first.size() != 1 || u.first[0].lane != 0
      || u.first[0].addr != 32'h1234_5678 || u.first[0].cause != LSU_ERR_OPCODE)
    fail("selftest: unknown opcode with an empty mask");

  // A failed write names the first line write and its lowest lane
  f.write_error[line_of(base+2*LINE_BYTES)] = 1'b1;
  d.opcode = LSU_ST_32;
  d.mask = '1;
  d.mask[0] = 1'b0;
  for (int l = 0; l < NUM_LANES; l++) ops[0][l] = base + word_t'((l % 3) * LINE_BYTES);
  u = m.accept(d, ops, 0);
  if (u.first.size() != 1 || u.first[0].cause != LSU_ERR_MEM_WRITE || u.first[0].lane != 1
      || u.first[0].addr != (base & ~word_t'(LINE_BYTES - 1)) + LINE_BYTES)
    fail("selftest: write error record");

  // Read errors return 0 on every lane of the line
  f.read_error[line_of(base)] = 1'b1;
  d.opcode = LSU_LD_32;
  d.mask = '1;
  for (int l = 0; l < NUM_LANES; l++) ops[0][l] = base + word_t'((l % 2) * LINE_BYTES);
  u = m.accept(d, ops, 0);
  if (u.data[0] !== 0 || u.data[1] === 0 || u.causes != (1 << LSU_ERR_MEM_READ)
      || u.first[0].addr != (base & ~word_t'(LINE_BYTES - 1)))
    fail("selftest: read error");

  // Shared bytes are known only once written
  m.reset();
  d.opcode = LSU_STS_8;
  d.mask = 1;
  ops[0][0] = shared_addr(2, 3, 1);
  ops[1][0] = 32'h0000_0081;
  u = m.accept(d, ops, 0);
  d.opcode = LSU_LDS_S8;
  u = m.accept(d, ops, 0);
  if (!u.known[0] || u.data[0] !== 32'hFFFF_FF81) fail("selftest: shared byte");
  d.opcode = LSU_LDS_32;
  ops[0][0] = shared_addr(2, 3);
  u = m.accept(d, ops, 0);
  if (u.known[0]) fail("selftest: a partly written shared word counts as known");

  // Counters
  if (m.uops != 3 || m.line_accesses != 0 || m.shared_replay != 0)
    fail($sformatf("selftest: counters %0d %0d %0d", m.uops, m.line_accesses, m.shared_replay));
  d.opcode = LSU_LDS_32;
  d.mask   = '1;
  a_conflict_ops(ops, 4);
  u = m.accept(d, ops, 0);
  d.opcode = LSU_LD_32;
  for (int l = 0; l < NUM_LANES; l++) ops[0][l] = base + word_t'((l % 3) * LINE_BYTES);
  u = m.accept(d, ops, 0);
  if (m.shared_replay != 3 || m.line_accesses != 3 || m.load_lines != 3)
    fail($sformatf("selftest: counters %0d %0d %0d", m.shared_replay, m.line_accesses, m.load_lines
         ));
endtask

function automatic void a_conflict_ops(ref operands_t ops, input int k);
  lane_words_t a = addr_conflict(k);
  for (int l = 0; l < NUM_LANES; l++) ops[0][l] = a[l];
endfunction

// A few loads and stores
task automatic test_smoke();
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(0)));
  send_wait(make_req(1, LSU_ST_32, addr_line(0)));
  send_wait(make_req(2, LSU_LD_32, addr_line(0)));
  send_wait(make_req(3, LSU_STS_32, addr_conflict(1)));
  send_wait(make_req(4, LSU_LDS_32, addr_conflict(1)));
  final_checks();
endtask

// Fully coalesced loads and stores, with the exact hit and miss counts
task automatic test_coalesced();
  // Lines that all fit in the L1 together
  int lines = L1_SETS * L1_WAYS < 8 ? L1_SETS * L1_WAYS : 8;
  start_clean();
  for (int i = 0; i < lines; i++) send_wait(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(i)));
  for (int i = 0; i < lines; i++) send_wait(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(i)));
  if (mem.reads != lines) fail($sformatf("coalesced: %0d reads, expected %0d", mem.reads, lines));
  for (int i = 0; i < lines; i++) send_wait(make_req(i % NUM_WARPS, LSU_ST_32, addr_line(i)));
  if (mem.writes != lines)
    fail($sformatf("coalesced: %0d writes, expected %0d", mem.writes, lines));
  // The stores invalidated the lines
  for (int i = 0; i < lines; i++) send_wait(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(i)));
  check_counters(lines, 2 * lines, 0);
  // The same again back to back, under backpressure
  backpressure(3);
  for (int i = 0; i < 4 * lines; i++)
    send(make_req(i % NUM_WARPS, (i % 3 == 1) ? LSU_ST_32 : LSU_LD_32, addr_line(i % lines)));
  final_checks();
endtask

// Strides of 2, 4 and 32 words, loads and stores
task automatic test_strides();
  int strides[3] = '{2, 4, 32};
  start_clean();
  foreach (strides[s]) begin
    int stride = strides[s] * WORD_BYTES;
    word_t base = line_addr(100 * (s + 1));
    send_wait(make_req(s, LSU_ST_32, addr_stride(base, stride)));
    send_wait(make_req(s + 1, LSU_LD_32, addr_stride(base, stride)));
    send_wait(make_req(s + 2, LSU_LD_32, addr_stride(base + 4, stride), random_mask()));
    send_wait(make_req(s + 3, LSU_ST_16, addr_stride(base + 2, stride), random_mask()));
    send_wait(make_req(s + 4, LSU_LD_S16, addr_stride(base + 2, stride)));
  end
  backpressure(2);
  for (int i = 0; i < 60; i++) begin
    int stride = strides[i%3] * WORD_BYTES;
    send(make_req(
         i % NUM_WARPS,
         (i % 4 == 0) ? LSU_ST_32 : LSU_LD_32,
         addr_stride(
             line_addr(100 * (i % 3 + 1)), stride
         ),
         random_mask()
         ));
  end
  final_checks();
endtask

// Every lane on one address
task automatic test_same_address();
  word_t a = line_addr(7) + 12;
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_same(a)));
  send_wait(make_req(1, LSU_ST_32, addr_same(a)));
  send_wait(make_req(2, LSU_LD_32, addr_same(a)));
  send_wait(make_req(3, LSU_ST_8, addr_same(a + 3)));
  send_wait(make_req(4, LSU_LD_S8, addr_same(a + 3)));
  send_wait(make_req(5, LSU_LD_U16, addr_same(a + 2)));
  send_wait(make_req(0, LSU_STS_32, addr_same(shared_addr(5, 9))));
  send_wait(make_req(1, LSU_LDS_32, addr_same(shared_addr(5, 9))));
  send_wait(make_req(2, LSU_STS_16, addr_same(shared_addr(5, 9, 2))));
  send_wait(make_req(3, LSU_LDS_S16, addr_same(shared_addr(5, 9, 2))));
  send_wait(make_req(4, LSU_LDS_U8, addr_same(shared_addr(5, 9, 1))));
  final_checks();
endtask

// Random scatter over a few pages
task automatic test_scatter();
  start_clean();
  backpressure(2);
  for (int i = 0; i < 300; i++) begin
    lane_words_t a;
    int kind = rng.range(0, 3);
    logic [OPCODE_W-1:0] opcode;
    for (int l = 0; l < NUM_LANES; l++)
    a[l] = line_addr(rng.range(0, 40)) + word_t'(4 * rng.range(0, LINE_WORDS - 1));
    case (kind)
      0: opcode = LSU_ST_32;
      1: opcode = GLOBAL_LOADS[rng.range(0, 4)];
      default: opcode = LSU_LD_32;
    endcase
    if (opcode == LSU_LD_U16 || opcode == LSU_LD_S16)
      for (int l = 0; l < NUM_LANES; l++) a[l] += word_t'(2 * rng.range(0, 1));
    if (opcode == LSU_LD_U8 || opcode == LSU_LD_S8)
      for (int l = 0; l < NUM_LANES; l++) a[l] += word_t'(rng.range(0, 3));
    send(make_req(rng.range(0, NUM_WARPS - 1), opcode, a, random_mask()));
  end
  final_checks();
endtask

// Every sub-word size and sign at every byte offset, global and shared,
// misaligned offsets included
task automatic test_subword();
  logic [OPCODE_W-1:0] global_ops[8] = '{
      LSU_LD_U8,
      LSU_LD_S8,
      LSU_LD_U16,
      LSU_LD_S16,
      LSU_LD_32,
      LSU_ST_8,
      LSU_ST_16,
      LSU_ST_32
  };
  logic [OPCODE_W-1:0] shared_ops[8] = '{
      LSU_LDS_U8,
      LSU_LDS_S8,
      LSU_LDS_U16,
      LSU_LDS_S16,
      LSU_LDS_32,
      LSU_STS_8,
      LSU_STS_16,
      LSU_STS_32
  };
  start_clean();
  // Sign bits set in every byte first
  begin
    req_item_t it = make_req(0, LSU_ST_32, addr_line(3));
    for (int l = 0; l < NUM_LANES; l++) set_data(it, l, 32'h8091_A2F3 ^ word_t'(l << 4));
    send_wait(it);
    it = make_req(0, LSU_STS_32, addr_conflict(1, 2));
    for (int l = 0; l < NUM_LANES; l++) set_data(it, l, 32'hF3A2_9180 ^ word_t'(l << 12));
    send_wait(it);
  end
  for (int offset = 0; offset < WORD_BYTES; offset++) begin
    foreach (global_ops[i]) begin
      lane_words_t a = addr_line(3, offset);
      send_wait(make_req(i % NUM_WARPS, global_ops[i], a));
      send_wait(make_req((i + 1) % NUM_WARPS, LSU_LD_32, addr_line(3)));
    end
    foreach (shared_ops[i]) begin
      lane_words_t a = addr_conflict(1, 2);
      for (int l = 0; l < NUM_LANES; l++) a[l] += word_t'(offset);
      send_wait(make_req(i % NUM_WARPS, shared_ops[i], a));
      send_wait(make_req((i + 1) % NUM_WARPS, LSU_LDS_32, addr_conflict(1, 2)));
    end
  end
  // Mixed offsets within one micro-op
  for (int i = 0; i < 40; i++) begin
    lane_words_t a = addr_line(3);
    logic [OPCODE_W-1:0] opcode = global_ops[rng.range(0, 7)];
    int bytes = size_bytes(lsu_size_e'(opcode[1:0]));
    for (int l = 0; l < NUM_LANES; l++)
    a[l] += word_t'(bytes * rng.range(0, WORD_BYTES / bytes - 1));
    send(make_req(i % NUM_WARPS, opcode, a, random_mask()));
  end
  final_checks();
endtask

// Two lanes of one store on one byte: the higher lane's byte stays
task automatic test_store_overlap();
  start_clean();
  for (int i = 0; i < 12; i++) begin
    int low = rng.range(0, NUM_LANES - 2);
    int high = rng.range(low + 1, NUM_LANES - 1);
    lanes_t mask = '0;
    word_t g = line_addr(20 + i % 3) + word_t'(rng.range(0, LINE_BYTES - 1));
    word_t s = shared_addr(rng.range(0, SHARED_BANKS - 1), rng.range(0, 3), rng.range(0, 3));
    req_item_t it;
    mask[low]  = 1'b1;
    mask[high] = 1'b1;
    if (i % 2) mask |= random_mask();
    it = make_req(i % NUM_WARPS, LSU_ST_8, addr_same(g), mask);
    send_wait(it);
    send_wait(make_req(i % NUM_WARPS, LSU_LD_U8, addr_same(g)));
    it = make_req(i % NUM_WARPS, LSU_STS_8, addr_same(s), mask);
    send_wait(it);
    send_wait(make_req(i % NUM_WARPS, LSU_LDS_U8, addr_same(s)));
    // Halfwords that cover each other exactly
    it = make_req(i % NUM_WARPS, LSU_ST_16, addr_same(g & ~word_t'(1)), mask);
    send_wait(it);
    send_wait(make_req(i % NUM_WARPS, LSU_LD_32, addr_same(g & ~word_t'(3))));
  end
  final_checks();
endtask

// Misaligned lanes, shared lanes out of range, unknown opcodes and a
// micro-op with every lane faulted
task automatic test_lane_faults();
  logic [OPCODE_W-1:0] unknown[10] = '{
      8'h03,
      8'h06,
      8'h07,
      8'h0C,
      8'h0E,
      8'h16,
      8'h26,
      8'h28,
      8'h30,
      8'h42
  };
  start_clean();

  // Misaligned lanes among good ones
  begin
    lane_words_t a = addr_line(30);
    a[1] += 2;
    a[NUM_LANES-1] += 1;
    send_wait(make_req(1, LSU_LD_32, a));
    a = addr_line(30, 2);
    a[0] += 1;
    send_wait(make_req(2, LSU_ST_16, a));
    send_wait(make_req(2, LSU_LD_32, addr_line(30)));
  end
  check_error_registers();
  clear_errors();

  // Shared lanes at and past the shared size
  begin
    lane_words_t a = addr_conflict(1);
    a[2] = word_t'(SHARED_BYTES);
    a[3] = word_t'(SHARED_BYTES) - 4;
    a[NUM_LANES-1] = 32'hFFFF_FFFC;
    send_wait(make_req(3, LSU_STS_32, a));
    send_wait(make_req(3, LSU_LDS_32, a));
  end
  check_error_registers();
  clear_errors();

  // Unknown opcodes fault every active lane
  foreach (unknown[i])
    send_wait(make_req(i % NUM_WARPS, unknown[i], addr_line(31), random_mask() | 1));
  check_error_registers();
  clear_errors();

  // Out of range and misaligned in one lane: range comes first
  begin
    lane_words_t a = addr_conflict(1);
    a[1] = word_t'(SHARED_BYTES) + 2;
    a[4%NUM_LANES] += 2;
    send_wait(make_req(4, LSU_LDS_32, a));
  end
  check_error_registers();
  clear_errors();

  // An unknown opcode with an empty mask is still an error, on lane 0
  send_wait(make_req(7, 8'h0F, addr_line(31), '0));
  check_error_registers();
  clear_errors();

  // Every lane faulted, and an empty mask without error
  send_wait(make_req(4, LSU_LD_32, addr_line(32, 1)));
  send_wait(make_req(5, LSU_STS_32, addr_same(word_t'(SHARED_BYTES + 64))));
  send_wait(make_req(6, LSU_LD_32, addr_line(32), '0));
  send_wait(make_req(6, LSU_ST_32, addr_line(32), '0));
  check_error_registers();

  // ERR_COUNT over several errors, then clear
  for (int i = 0; i < 5; i++) send(make_req(i, LSU_LD_U16, addr_line(33, 1)));
  check_error_registers();
  clear_errors();
  check_error_registers();
  final_checks();
endtask

// Hit after miss, and a hit whose result returns while a miss is held
task automatic test_hit_under_miss();
  done_t d;
  int unsigned miss_pc, hit_pc;
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(40)));
  send_wait(make_req(1, LSU_LD_32, addr_line(40)));
  check_counters(1, 1, 0);
  if (mem.reads != 1) fail("hit after miss: the second load read memory");

  mem.hold_reads = 1;
  miss_pc = next_pc;
  send(make_req(2, LSU_LD_32, addr_line(41)));
  wait_reads(2);
  hit_pc = next_pc;
  send(make_req(3, LSU_LD_32, addr_line(40)));
  // Same warp too: order within a warp covers performing, not returning
  send(make_req(2, LSU_LD_S16, addr_line(40, 2)));
  wait_returned(returned + 2);
  d = find_done(hit_pc);
  if (d.uop == null || find_done(miss_pc).uop != null)
    fail("hit under miss: the hit did not return while the miss was held");
  else if (d.valid_cycle - d.uop.accept_cycle > HIT_LATENCY)
    fail($sformatf("hit under miss: the hit took %0d cycles", d.valid_cycle - d.uop.accept_cycle));
  mem.hold_reads = 0;
  wait_idle();
  check_counters(3, 2, 0);
  final_checks();
endtask

// Merges up to the target limit, and one more that waits for the fill.
// The table must hold that many micro-ops at once, so at the proof size
// the count stops at PMT_ENTRIES.
task automatic test_merge_limit();
  longint merges, full;
  start_clean();
  for (int k = 1; k <= MSHR_TARGETS + 1 && k <= PMT_ENTRIES; k++) begin
    int line = 50 + k;
    int reads = mem.reads;
    mem.hold_reads = 1;
    clear_counters();
    for (int i = 0; i < k; i++) send(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(line, 0)));
    wait_accepted(accepted + k);
    wait_reads(reads + 1);
    wait_cycles(40);
    if (mem.reads != reads + 1)
      fail($sformatf("merge: %0d loads of one line sent %0d reads", k, mem.reads - reads));
    if (returned != accepted - k) fail("merge: a load returned before its fill");
    mem.hold_reads = 0;
    wait_idle();
    read_counter(LSU_ADDR_MERGES, merges);
    read_counter(LSU_ADDR_MSHR_FULL, full);
    if (k <= MSHR_TARGETS) begin
      check_counters(0, 1, k - 1);
      if (merges == k - 1) cover_test.targets[k] = 1'b1;
      if (full != 0) fail($sformatf("merge: MSHR_FULL %0d with %0d targets", full, k));
    end else begin
      // The last one waits until the fill has passed, then hits or reads again
      longint hits, misses;
      read_counter(LSU_ADDR_HITS, hits);
      read_counter(LSU_ADDR_MISSES, misses);
      check_counters(-1, -1, MSHR_TARGETS - 1);
      if (hits + misses != 2)
        fail($sformatf(
             "merge: HITS %0d and MISSES %0d for %0d loads with %0d merges",
             hits,
             misses,
             k,
             MSHR_TARGETS - 1
             ));
      if (full == 0) fail("merge: MSHR_FULL did not count the load that waited for a target");
      else cover_test.targets_full = 1'b1;
    end
  end
  final_checks();
endtask

// A line more than there are MSHRs waits until one frees
task automatic test_mshr_limit();
  lane_words_t a;
  lanes_t mask = '0;
  longint full;
  start_clean();
  if (NUM_LANES <= NUM_MSHRS) begin
    fail("mshr: the micro-op needs more lanes than there are MSHRs");
    return;
  end
  for (int l = 0; l <= NUM_MSHRS; l++) begin
    a[l] = line_addr(60 + l) + word_t'(4 * l % LINE_BYTES);
    mask[l] = 1'b1;
  end
  mem.hold_reads = 1;
  send(make_req(0, LSU_LD_32, a, mask));
  wait_reads(NUM_MSHRS);
  wait_cycles(50);
  if (mem.reads != NUM_MSHRS || mem.reads_out != NUM_MSHRS)
    fail($sformatf("mshr: %0d reads with %0d MSHRs", mem.reads, NUM_MSHRS));
  mem.read_budget = 1;
  wait_reads(NUM_MSHRS + 1);
  wait_cycles(20);
  if (mem.reads != NUM_MSHRS + 1) fail("mshr: the waiting line was not read once an MSHR freed");
  mem.hold_reads = 0;
  wait_idle();
  read_counter(LSU_ADDR_MSHR_FULL, full);
  if (full == 0) fail("mshr: MSHR_FULL did not count");
  check_counters(0, NUM_MSHRS + 1, 0);
  final_checks();
endtask

// Eviction in one set: a fill takes a free way first, so L1_WAYS lines of a
// set stay together, and a further line replaces exactly one of them. Which
// one pseudo-LRU picks is free, except that no pseudo-LRU replaces the line
// used last, here a hit just before the new line's miss.
task automatic test_eviction();
  int base_line = 5;
  int reads;
  start_clean();
  for (int round = 0; round < 3 * L1_WAYS; round++) begin
    int first = base_line + round;
    int used = round % L1_WAYS;
    line_t victim;
    invalidate_l1();
    for (int way = 0; way < L1_WAYS; way++)
    send_wait(make_req(way, LSU_LD_32, addr_line(same_set(first, way))));
    reads = mem.reads;
    for (int way = L1_WAYS - 1; way >= 0; way--)
    send_wait(make_req(way, LSU_LD_32, addr_line(same_set(first, way))));
    if (mem.reads != reads) fail("eviction: a line of a set with free ways was replaced");

    // One more line after a hit on line used
    send_wait(make_req(1, LSU_LD_U16, addr_line(same_set(first, used), 2)));
    send_wait(make_req(0, LSU_LD_32, addr_line(same_set(first, L1_WAYS))));
    if (mem.reads != reads + 1) fail("eviction: the new line did not read memory once");

    // One micro-op looks up every line of the set with the reads held, so
    // the lookups see the set as it stands: exactly one line is gone
    reads = mem.reads;
    mem.hold_reads = 1;
    begin
      lane_words_t a = addr_line(same_set(first, 0));
      lanes_t mask = '0;
      for (int way = 0; way <= L1_WAYS; way++) begin
        a[way] = line_addr(same_set(first, way)) + word_t'(4 * way);
        mask[way] = 1'b1;
      end
      send(make_req(2, LSU_LD_32, a, mask));
    end
    wait_accepted(accepted + 1);
    wait_cycles(40);
    if (mem.reads != reads + 1) begin
      fail($sformatf(
           "eviction: %0d of %0d lines of a set missed after one replacement",
           mem.reads - reads,
           L1_WAYS + 1
           ));
    end else begin
      victim = mem.read_log[mem.read_log.size()-1];
      if (victim == line_of(line_addr(same_set(first, L1_WAYS))))
        fail("eviction: the line just filled was not installed");
      if (victim == line_of(line_addr(same_set(first, used))))
        fail($sformatf("eviction: the fill replaced line %0d of the set, hit just before", used));
    end
    mem.hold_reads = 0;
    wait_idle();

    // Lines of other sets are untouched
    reads = mem.reads;
    send_wait(make_req(2, LSU_LD_32, addr_line(same_set(first + 1, L1_WAYS + 2))));
    send_wait(make_req(3, LSU_LD_32, addr_line(same_set(first + 1, L1_WAYS + 2))));
    if (mem.reads != reads + 1) fail("eviction: a line of another set did not stay");
  end
  final_checks();
endtask

// A store to a line whose fill is in flight, then a load of it from
// another warp: the fill answers only the older load
task automatic test_store_fill_in_flight();
  start_clean();
  for (int round = 0; round < 4; round++) begin
    int line = 70 + round;
    mem.hold_reads = 1;
    send(make_req(0, LSU_LD_32, addr_line(line)));
    wait_reads(mem.reads + 1);
    send(make_req(1, round % 2 ? LSU_ST_8 : LSU_ST_32, addr_line(line, round % 2 ? 3 : 0)));
    send(make_req(2, LSU_LD_32, addr_line(line)));
    wait_accepted(accepted + 2);
    wait_cycles(10 * round);
    mem.hold_reads = 0;
    wait_idle();
    // The line must not hold the old data now
    send_wait(make_req(3, LSU_LD_32, addr_line(line)));
  end
  final_checks();
endtask

// A load right after a store of the same warp, cached and not
task automatic test_load_after_store();
  start_clean();
  for (int i = 0; i < 16; i++) begin
    int line = 80 + i % 4;
    logic [OPCODE_W-1:0] st = GLOBAL_STORES[i%3];
    logic [OPCODE_W-1:0] ld = GLOBAL_LOADS[i%5];
    int offset = (i % 3 == 2) ? 0 : (i % 3 == 1) ? 2 * (i % 2) : i % 4;
    int ld_offset = (i % 5 == 2) ? 0 : (i % 5 == 1 || i % 5 == 4) ? 2 * ((i / 2) % 2) : (i / 2) % 4;
    if (i >= 8) send_wait(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(line)));
    send(make_req(i % NUM_WARPS, st, addr_line(line, offset), random_mask()));
    send(make_req(i % NUM_WARPS, ld, addr_line(line, ld_offset)));
    send(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(line)));
    wait_idle();
  end
  backpressure(3);
  for (int i = 0; i < 100; i++) begin
    int w = rng.range(0, 3);
    int line = 80 + rng.range(0, 3);
    send(make_req(w, rng.percent(40) ? LSU_ST_32 : LSU_LD_32, addr_line(line), random_mask()));
  end
  final_checks();
endtask

// A store right behind a miss to its line, with the memory side holding
// requests and then the write acknowledge: the store's result waits for the
// acknowledge, and comes exactly once
task automatic test_store_completion();
  start_clean();
  for (int round = 0; round < 4; round++) begin
    int line = 190 + round;
    longint stall_end;
    done_t d;
    int unsigned store_pc;
    mem.stall_until = cycle + 1000;
    send(make_req(0, LSU_LD_32, addr_line(line)));
    store_pc = next_pc + 1;
    send(make_req(1, round % 2 ? LSU_ST_8 : LSU_ST_32, addr_line(line, 0)));
    wait_accepted(accepted + 2);
    wait_cycles(10 + 5 * round);
    mem.hold_writes = 1;
    mem.stall_until = cycle;
    wait_cycles(100);
    if (find_done(store_pc).uop != null)
      fail("store completion: the store returned with its acknowledge held");
    stall_end = cycle;
    mem.hold_writes = 0;
    wait_idle();
    d = find_done(store_pc);
    if (d.uop == null) fail("store completion: the store did not return");
    else if (d.valid_cycle <= stall_end)
      fail("store completion: the store's result came before its acknowledge");
    send_wait(make_req(2, LSU_LD_32, addr_line(line)));
  end
  final_checks();
endtask

// LD.CG never hits, never merges and installs nothing
task automatic test_bypass();
  int reads;
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(90)));
  reads = mem.reads;
  send_wait(make_req(1, LSU_LDCG_32, addr_line(90)));
  if (mem.reads != reads + 1) fail("bypass: LD.CG of a cached line did not read memory");
  send_wait(make_req(2, LSU_LDCG_S8, addr_line(91, 3)));
  send_wait(make_req(3, LSU_LD_32, addr_line(91)));
  if (mem.reads != reads + 3) fail("bypass: an LD.CG fill was installed");
  check_counters(0, 4, 0);

  // No merge either way while a read is held
  clear_counters();
  reads = mem.reads;
  mem.hold_reads = 1;
  send(make_req(0, LSU_LD_32, addr_line(92)));
  send(make_req(1, LSU_LDCG_32, addr_line(92)));
  send(make_req(2, LSU_LDCG_U16, addr_line(93, 2)));
  send(make_req(3, LSU_LDCG_U16, addr_line(93, 2)));
  send(make_req(4, LSU_LD_32, addr_line(93)));
  wait_reads(reads + 5);
  wait_cycles(30);
  if (mem.reads != reads + 5) fail("bypass: an LD.CG merged or took a merge");
  mem.hold_reads = 0;
  wait_idle();
  check_counters(0, 5, 0);
  backpressure(2);
  for (int i = 0; i < 60; i++)
    send(make_req(
         i % NUM_WARPS,
         rng.percent(
             50
         ) ? BYPASS_LOADS[rng.range(
             0, 4
         )] : LSU_LD_32,
         addr_line(
             92 + rng.range(0, 3), 0)
         ));
  final_checks();
endtask

// Mixed traffic over a few lines, for the register tests in mid-traffic
function automatic void traffic(int count, int first_line, int lines);
  for (int i = 0; i < count; i++) begin
    int line = first_line + rng.range(0, lines - 1);
    int kind = rng.range(0, 9);
    logic [OPCODE_W-1:0] opcode = kind < 6 ? LSU_LD_32 : kind < 8 ? LSU_ST_32 : LSU_LDCG_32;
    send(make_req(rng.range(0, NUM_WARPS - 1), opcode, addr_line(line), random_mask()));
  end
endfunction

// INVALIDATE in mid-traffic, then every line misses
task automatic test_invalidate();
  int reads;
  start_clean();
  backpressure(2);
  traffic(200, 100, 6);
  for (int i = 0; i < 6; i++) begin
    wait_cycles(rng.range(20, 60));
    invalidate_l1();
  end
  wait_idle();
  backpressure(0);
  for (int i = 0; i < 4; i++) send_wait(make_req(0, LSU_LD_32, addr_line(110 + i)));
  reads = mem.reads;
  invalidate_l1();
  for (int i = 0; i < 4; i++) send_wait(make_req(0, LSU_LD_32, addr_line(110 + i)));
  if (mem.reads != reads + 4) fail("invalidate: a line hit after INVALIDATE");
  // Invalidate with fills in flight: they must not install
  mem.hold_reads = 1;
  for (int i = 0; i < 4; i++) send(make_req(i, LSU_LD_32, addr_line(115 + i)));
  wait_reads(reads + 8);
  invalidate_l1();
  mem.hold_reads = 0;
  wait_idle();
  reads = mem.reads;
  for (int i = 0; i < 4; i++) send_wait(make_req(0, LSU_LD_32, addr_line(115 + i)));
  if (mem.reads != reads + 4) fail("invalidate: a fill in flight at INVALIDATE was installed");
  final_checks();
endtask

// Another agent writes memory behind the L1: a bypass load sees it at once,
// and every load after an INVALIDATE sees it. An INVALIDATE around the cycle
// in which a fill passes leaves the line invalid.
task automatic other_agent_write(int line);
  for (int b = 0; b < LINE_BYTES; b++) begin
    logic [7:0] value = 8'(rng.next());
    word_t addr = line_addr(line) + word_t'(b);
    mem.set_byte(addr, value);
    model.gbyte_set(addr, value);
  end
endtask

task automatic test_invalidate_other_agent();
  start_clean();
  for (int round = 0; round < 3; round++) begin
    int first = 140 + 8 * round;
    for (int i = 0; i < 4; i++) send(make_req(i, LSU_LD_32, addr_line(first + i)));
    wait_idle();
    for (int i = 0; i < 4; i++) other_agent_write(first + i);
    send_wait(make_req(0, BYPASS_LOADS[round], addr_line(first, round == 1 ? 2 : 0)));
    invalidate_l1();
    for (int i = 0; i < 4; i++) send(make_req(i, GLOBAL_LOADS[(i+round)%5], addr_line(first + i)));
    wait_idle();
  end
  final_checks();
endtask

// INVALIDATE around the cycle in which a fill passes the lookup, found by
// the pipeline model: the line must not stay valid with the data read
// before the INVALIDATE
task automatic test_invalidate_fill_sweep();
  start_clean();
  // INVALIDATE swept over the cycle in which a fill passes. Another agent
  // writes the line after the memory side read it for the fill, so a fill
  // left valid would serve the old data to the load after the INVALIDATE.
  for (int offset = -4; offset <= 8; offset++) begin
    int line = 170 + offset + 4;
    int first_read = mem.reads;
    longint release_cycle, access_cycle;
    req_item_t it;
    mem.hold_reads = 1;
    send(make_req(0, LSU_LD_32, addr_line(line)));
    wait_reads(first_read + 1);
    other_agent_write(line);
    wait_cycles(4);
    release_cycle = cycle + 8;
    access_cycle = release_cycle + offset;
    mem.release_at = release_cycle;
    mem.hold_reads = 0;
    it = make_req(1, LSU_LD_32, addr_line(line));
    it.not_before = access_cycle + 1;
    send(it);
    wait_until_cycle(access_cycle - 2);
    invalidate_l1();
    wait_idle();
    // The load accepted after the INVALIDATE reads the line again, whichever
    // way the fill went
    if (mem.reads != first_read + 2)
      fail($sformatf(
           "invalidate: the load after an INVALIDATE %0d cycles from the fill did not read the line",
           offset
           ));
  end
  final_checks();
endtask

// An error event in the cycle of an ERR_STATUS clear starts the new record;
// one a cycle earlier is cleared
task automatic test_error_clear_same_cycle();
  start_clean();
  for (int offset = -2; offset <= 2; offset++) begin
    longint access_cycle;
    lane_words_t a = addr_line(180);
    a[3] += 1;
    send_wait(make_req(0, LSU_LD_U16, addr_line(181, 1)));
    result_hold_until = cycle + 1000;
    send(make_req(offset + 3, LSU_LD_32, a));
    wait_accepted(accepted + 1);
    wait_cycles(20);
    access_cycle = cycle + 6;
    // The result is taken in cycle access_cycle + offset
    result_hold_until = access_cycle + offset;
    wait_until_cycle(access_cycle - 2);
    clear_errors();
    wait_idle();
    check_error_registers();
  end
  result_hold_until = 0;
  final_checks();
endtask

// A store with the L1 disabled invalidates its line, found by the message
// model: after the L1 is enabled again the line is read anew
task automatic test_store_l1_disabled();
  int reads;
  start_clean();
  for (int round = 0; round < 4; round++) begin
    int line = 136 + round;
    send_wait(make_req(0, LSU_LD_32, addr_line(line)));
    set_l1_enable(0);
    send_wait(make_req(
              1,
              round % 2 ? LSU_ST_8 : LSU_ST_32,
              addr_line(
                  line, round % 2 ? 1 : 0
              ),
              round < 2 ? '1 : random_mask() | 1
              ));
    set_l1_enable(1);
    reads = mem.reads;
    send_wait(make_req(2, LSU_LD_32, addr_line(line)));
    if (mem.reads != reads + 1) fail("store with the L1 disabled: the line stayed valid");
  end
  final_checks();
endtask

// L1 disabled and enabled in mid-traffic
task automatic test_l1_disable();
  int reads;
  longint hits;
  start_clean();
  backpressure(2);
  traffic(200, 120, 6);
  for (int i = 0; i < 6; i++) begin
    wait_cycles(rng.range(20, 60));
    set_l1_enable(i % 2);
  end
  wait_idle();
  backpressure(0);
  set_l1_enable(0);
  clear_counters();
  for (int i = 0; i < 8; i++) send_wait(make_req(0, LSU_LD_32, addr_line(130 + i % 2)));
  read_counter(LSU_ADDR_HITS, hits);
  if (hits != 0) fail($sformatf("l1 disable: %0d hits with the L1 disabled", hits));
  // Lines held at the disable stay valid and hit again after the enable
  set_l1_enable(1);
  send_wait(make_req(0, LSU_LD_32, addr_line(134)));
  set_l1_enable(0);
  reads = mem.reads;
  send_wait(make_req(1, LSU_LD_32, addr_line(134)));
  if (mem.reads != reads + 1) fail("l1 disable: a load hit while the L1 was disabled");
  set_l1_enable(1);
  send_wait(make_req(2, LSU_LD_32, addr_line(134)));
  if (mem.reads != reads + 1) fail("l1 disable: a line held at the disable did not hit after it");
  // A fill of a line that is still valid replaces the copy, so a store then
  // leaves no valid copy behind
  set_l1_enable(0);
  mem.hold_reads = 1;
  send(make_req(3, LSU_LD_32, addr_line(134)));
  wait_reads(reads + 2);
  set_l1_enable(1);
  mem.hold_reads = 0;
  wait_idle();
  send_wait(make_req(4, LSU_ST_32, addr_line(134)));
  send_wait(make_req(5, LSU_LD_32, addr_line(134)));
  for (int i = 0; i < 2 * L1_WAYS; i++)
    send_wait(make_req(6, LSU_LD_32, addr_line(same_set(134, i + 1))));
  send_wait(make_req(7, LSU_LD_32, addr_line(134)));
  // A fill in flight when the L1 is disabled
  reads = mem.reads;
  mem.hold_reads = 1;
  send(make_req(3, LSU_LD_32, addr_line(133)));
  wait_reads(reads + 1);
  set_l1_enable(0);
  mem.hold_reads = 0;
  wait_idle();
  set_l1_enable(1);
  send_wait(make_req(4, LSU_LD_32, addr_line(133)));
  final_checks();
endtask

// Shared accesses without conflict, with 2-way and 32-way conflicts and
// with broadcast, with the exact replay count
task automatic test_shared_conflicts();
  start_clean();
  for (int k = 1; k <= NUM_LANES; k *= 2) begin
    send_wait(make_req(0, LSU_STS_32, addr_conflict(k)));
    send_wait(make_req(1, LSU_LDS_32, addr_conflict(k)));
  end
  // Every degree from 1 to NUM_LANES: k lanes on k rows of one bank, the
  // rest one to a bank, over a random lane order
  for (int k = 1; k <= NUM_LANES; k++) begin
    send_wait(make_req(k % NUM_WARPS, LSU_STS_32, addr_degree(k, k % SHARED_BANKS, 0)));
    send_wait(make_req((k + 1) % NUM_WARPS, LSU_LDS_32, addr_degree(k, k % SHARED_BANKS, 0)));
    send_wait(make_req((k + 2) % NUM_WARPS, LSU_LDS_32, addr_degree(k, k % SHARED_BANKS, 1)));
  end
  // Broadcast: every lane on one word, and groups on one word per bank
  send_wait(make_req(2, LSU_LDS_32, addr_same(shared_addr(7, 3))));
  begin
    lane_words_t a;
    for (int l = 0; l < NUM_LANES; l++) a[l] = shared_addr(l % 4, 1 + l % 4, 0);
    send_wait(make_req(3, LSU_LDS_32, a));
    for (int l = 0; l < NUM_LANES; l++) a[l] = shared_addr(0, l % 2, 0);
    send_wait(make_req(3, LSU_STS_32, a));
    send_wait(make_req(3, LSU_LDS_32, a));
  end
  // Random patterns under backpressure
  backpressure(2);
  for (int i = 0; i < 80; i++) begin
    lane_words_t a;
    int rows = rng.range(1, 4);
    int banks = rng.range(1, SHARED_BANKS);
    for (int l = 0; l < NUM_LANES; l++)
    a[l] = shared_addr(rng.range(0, banks - 1), rng.range(0, rows - 1));
    send(make_req(i % NUM_WARPS, rng.percent(30) ? LSU_STS_32 : LSU_LDS_32, a, random_mask()));
  end
  final_checks();
endtask

// Back-to-back sub-word stores to one word, then a word load right behind,
// from one warp and from two
task automatic test_shared_subword_stores();
  start_clean();
  for (int warps = 1; warps <= 2; warps++) begin
    for (int first = 0; first < WORD_BYTES; first++) begin
      for (int second = 0; second < WORD_BYTES; second++) begin
        word_t a = shared_addr(first + 4 * second, 5 + warps);
        req_item_t it;
        send_wait(make_req(0, LSU_STS_32, addr_same(a)));
        it = make_req(0, LSU_STS_8, addr_same(a + first), 1);
        send(it);
        it = make_req(warps - 1, LSU_STS_8, addr_same(a + second), 1);
        send(it);
        send(make_req(0, LSU_LDS_32, addr_same(a), 1));
        wait_idle();
      end
    end
    // Every byte of one word back to back, halfwords mixed in
    for (int round = 0; round < 4; round++) begin
      word_t a = shared_addr(round, 9 + warps);
      for (int b = 0; b < WORD_BYTES; b++)
      send(make_req(b % warps, LSU_STS_8, addr_same(a + b), 1));
      send(make_req(0, LSU_LDS_32, addr_same(a), 1));
      send(make_req(1 % warps, LSU_STS_16, addr_same(a + 2 * (round % 2)), 1));
      send(make_req(0, LSU_STS_8, addr_same(a + round), 1));
      send(make_req(1 % warps, LSU_LDS_S16, addr_same(a + 2), 1));
      send(make_req(0, LSU_LDS_32, addr_same(a), 1));
      wait_idle();
    end
    // Whole warps of sub-word stores on the words of every bank
    for (int b = 0; b < WORD_BYTES; b++) begin
      lane_words_t a = addr_conflict(1, 12);
      for (int l = 0; l < NUM_LANES; l++) a[l] += word_t'(b);
      send(make_req(b % warps, LSU_STS_8, a));
    end
    send(make_req(0, LSU_LDS_32, addr_conflict(1, 12)));
    wait_idle();
  end
  final_checks();
endtask

// L1 of the design review: a load to a line whose fill has passed, with the
// L1 disabled, after a bypass load and after an error fill, arriving over a
// sweep of cycles around the fill
task automatic test_review_fill_then_load();
  start_clean();
  for (int variant = 0; variant < 3; variant++) begin
    if (variant == 0) set_l1_enable(0);
    else set_l1_enable(1);
    for (int offset = -4; offset <= 8; offset++) begin
      int line = 200 + variant * 20 + offset + 4;
      longint release_cycle;
      if (variant == 2) faults.read_error[line_of(line_addr(line))] = 1'b1;
      send_wait(make_req(2, LSU_ST_32, addr_line(line)));
      mem.hold_reads = 1;
      send(make_req(0, variant == 1 ? LSU_LDCG_32 : LSU_LD_32, addr_line(line)));
      wait_reads(mem.reads + 1);
      wait_cycles(4);
      release_cycle  = cycle + 6;
      mem.release_at = release_cycle;
      mem.hold_reads = 0;
      begin
        req_item_t it = make_req(1, LSU_LD_32, addr_line(line));
        it.not_before = release_cycle + offset;
        send(it);
      end
      wait_idle();
      if (mem.last_resp_cycle < release_cycle)
        fail("review fill: the fill was answered before its release");
    end
  end
  set_l1_enable(1);
  faults.clear();
  final_checks();
endtask

// L4 of the design review: a misaligned micro-op and an error fill around
// the same cycle, and a micro-op with two error lines, each one event
task automatic test_review_error_events();
  int events;
  start_clean();
  for (int offset = -6; offset <= 6; offset++) begin
    int line = 300 + offset + 6;
    longint release_cycle;
    lane_words_t a = addr_line(320);
    faults.read_error[line_of(line_addr(line))] = 1'b1;
    mem.hold_reads = 1;
    send(make_req(0, LSU_LD_32, addr_line(line)));
    wait_reads(mem.reads + 1);
    wait_cycles(4);
    release_cycle  = cycle + 6;
    mem.release_at = release_cycle;
    mem.hold_reads = 0;
    a[2] += 2;
    begin
      req_item_t it = make_req(1, LSU_LD_32, a);
      it.not_before = release_cycle + offset;
      send(it);
    end
    wait_idle();
  end
  check_error_registers();
  clear_errors();

  // Two error lines in one micro-op, and one error line merged by several
  events = error_events;
  faults.read_error[line_of(line_addr(330))] = 1'b1;
  faults.read_error[line_of(line_addr(331))] = 1'b1;
  send_wait(make_req(2, LSU_LD_32, addr_lines(330, 2)));
  send_wait(make_req(3, LSU_LD_32, addr_lines(329, 4)));
  mem.hold_reads = 1;
  for (int i = 0; i < MSHR_TARGETS; i++) send(make_req(i, LSU_LD_S8, addr_line(330, i % 4)));
  wait_accepted(accepted + MSHR_TARGETS);
  wait_cycles(20);
  mem.hold_reads = 0;
  wait_idle();
  if (error_events != events + 2 + MSHR_TARGETS)
    fail($sformatf(
         "review errors: %0d events, expected %0d", error_events - events, 2 + MSHR_TARGETS));
  check_error_registers();
  faults.clear();
  final_checks();
endtask

// Result port held off until the table is full; memory answers are taken
// all the same
task automatic test_result_port_held();
  int count = PMT_ENTRIES + 8;
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(400)));
  result_hold = 1;
  mem.lat_max = 30;
  for (int i = 0; i < count; i++)
    send(make_req(
         i % NUM_WARPS,
         i % 3 == 0 ? LSU_LD_32 : (i % 3 == 1 ? LSU_ST_32 : LSU_LDS_32),
         i % 3 == 2 ? addr_conflict(
             1
         ) : addr_line(
             400 + i % 5)
         ));
  wait_accepted(1 + PMT_ENTRIES);
  wait_cycles(200);
  if (accepted != 1 + PMT_ENTRIES)
    fail($sformatf(
         "result held: %0d micro-ops accepted, the table holds %0d", accepted - 1, PMT_ENTRIES));
  if (!mem.idle()) fail("result held: the memory answers were not all taken");
  if (req_ready !== 1'b0) fail("result held: o_req_ready is high with the table full");
  result_hold = 0;
  wait_idle();
  // Held off with random release, under memory latency
  backpressure(2);
  result_ready_pct = 5;
  traffic(60, 410, 4);
  final_checks();
endtask

// Memory answers are taken while both the result port and the request
// channel are held
task automatic test_response_independence();
  int reads;
  longint stall;
  // Half the table for loads and half for stores, at most six each
  int count = PMT_ENTRIES / 2 < 6 ? PMT_ENTRIES / 2 : 6;
  start_clean();
  mem.hold_reads = 1;
  reads = mem.reads;
  for (int i = 0; i < count; i++) send(make_req(i, LSU_LD_32, addr_line(420 + i)));
  wait_reads(reads + count);
  result_hold = 1;
  mem.stall_until = cycle + 400;
  // Each store has more lines than the memory request queue holds
  for (int i = 0; i < count; i++)
    send(make_req(i, LSU_ST_32, addr_lines(430 + i * (MEMQ_ENTRIES + 1), MEMQ_ENTRIES + 1)));
  wait_cycles(20);
  mem.hold_reads = 0;
  wait_cycles(100);
  if (mem.reads_out != 0) fail("independence: read answers were refused while the ports were held");
  result_hold = 0;
  wait_idle();
  read_counter(LSU_ADDR_MEM_STALL, stall);
  if (stall == 0) fail("independence: MEM_STALL did not count the stores held for queue room");
  final_checks();
endtask

// Read and write errors, merged error fills and the first-error registers
task automatic test_mem_errors();
  start_clean();
  faults.read_error[line_of(line_addr(500))]  = 1'b1;
  faults.read_error[line_of(line_addr(502))]  = 1'b1;
  faults.write_error[line_of(line_addr(501))] = 1'b1;
  faults.write_error[line_of(line_addr(502))] = 1'b1;
  send_wait(make_req(0, LSU_LD_32, addr_line(500)));
  check_error_registers();
  send_wait(make_req(1, LSU_ST_32, addr_line(501)));
  send_wait(make_req(2, LSU_LD_32, addr_line(501)));
  send_wait(make_req(3, LSU_LDCG_S16, addr_line(502, 2)));
  send_wait(make_req(4, LSU_ST_8, addr_lines(501, 3)));
  send_wait(make_req(5, LSU_LD_U8, addr_lines(499, 4)));
  check_error_registers();
  clear_errors();
  // Errors in mid-traffic, under backpressure
  backpressure(2);
  for (int i = 0; i < 120; i++) begin
    int line = 498 + rng.range(0, 5);
    send(make_req(
         rng.range(
             0, NUM_WARPS - 1
         ),
         rng.percent(
             30
         ) ? LSU_ST_32 : LSU_LD_32,
         rng.percent(
             50
         ) ? addr_line(
             line
         ) : addr_lines(
             line, 2
         ),
         random_mask()
         ));
  end
  wait_idle();
  check_error_registers();
  faults.clear();
  final_checks();
endtask

// Reset with misses and stores in flight, then a request and a register
// access in the first cycle after it
task automatic test_reset_in_flight();
  logic [31:0] data;
  bit err;
  int reads;
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(600)));
  for (int round = 0; round < 4; round++) begin
    mem.hold_reads = 1;
    mem.lat_max = 10 * round + 1;
    // Lines no earlier round touched, so every load misses
    for (int i = 0; i < 6; i++) send(make_req(i, LSU_LD_32, addr_line(620 + 20 * round + i)));
    for (int i = 0; i < 4; i++) send(make_req(6 + i, LSU_ST_32, addr_line(630 + 20 * round + i)));
    send(make_req(10, LSU_STS_32, addr_conflict(1)));
    wait_reads(mem.reads + 2);
    wait_cycles(round * 3);
    first_after_reset.push_back(make_req(11, LSU_LD_32, addr_line(600)));
    do_reset(1 + round);
    reads = reads_at_reset;
    apb_access(0, LSU_ADDR_ID, 0, 0, data, err, 1);
    if (data !== LSU_BLOCK_ID || err !== 1'b0)
      fail($sformatf("reset: ID reads %08h in the first cycle after reset", data));
    mem.hold_reads = 0;
    wait_idle();
    // Reset invalidated the L1, so the line is read again
    if (mem.reads != reads + 1) fail("reset: a line stayed valid through reset");
    traffic(30, 600, 20);
    wait_idle();
  end
  final_checks();
endtask

// Registers: values after reset, access rules and the counter controls
task automatic test_apb_regs();
  logic [APB_ADDR_W-1:0] read_only[11] = '{
      LSU_ADDR_ID,
      LSU_ADDR_ERR_PC,
      LSU_ADDR_ERR_ADDR,
      LSU_ADDR_ERR_COUNT,
      LSU_ADDR_UOPS,
      LSU_ADDR_LINE_ACCESSES,
      LSU_ADDR_HITS,
      LSU_ADDR_MISSES,
      LSU_ADDR_MERGES,
      LSU_ADDR_MSHR_FULL,
      LSU_ADDR_MEM_STALL
  };
  logic [APB_ADDR_W-1:0] unmapped[6] = '{12'h00C, 12'h024, 12'h02C, 12'h050, 12'h400, 12'hFFC};
  longint value;
  apb_expect(LSU_ADDR_ID, LSU_BLOCK_ID);
  apb_expect(LSU_ADDR_CONFIG, 32'h1);
  apb_expect(LSU_ADDR_INVALIDATE, 32'h0);
  apb_expect(LSU_ADDR_ERR_STATUS, 32'h0);
  apb_expect(LSU_ADDR_ERR_COUNT, 32'h0);
  apb_expect(LSU_ADDR_COUNTER_CTRL, 32'h1);
  apb_expect(LSU_ADDR_SHARED_REPLAY, 32'h0);
  apb_write(LSU_ADDR_SHARED_REPLAY, 32'h0, 4'hF, 1);
  foreach (read_only[i]) apb_write(read_only[i], 32'hFFFF_FFFF, 4'hF, 1);
  foreach (unmapped[i]) begin
    logic [31:0] data;
    apb_read(unmapped[i], data, 1);
    apb_write(unmapped[i], 32'h1, 4'hF, 1);
  end
  apb_expect(LSU_ADDR_ID, LSU_BLOCK_ID);

  // CONFIG keeps bit 0 only
  apb_write(LSU_ADDR_CONFIG, 32'hFFFF_FFFE);
  apb_expect(LSU_ADDR_CONFIG, 32'h0);
  apb_write(LSU_ADDR_CONFIG, 32'hFFFF_FFFF);
  apb_expect(LSU_ADDR_CONFIG, 32'h1);
  apb_write(LSU_ADDR_INVALIDATE, 32'h1);
  apb_expect(LSU_ADDR_INVALIDATE, 32'h0);

  // Counters stop while disabled and CLEAR reads 0
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(700)));
  apb_write(LSU_ADDR_COUNTER_CTRL, 32'h0);
  apb_expect(LSU_ADDR_COUNTER_CTRL, 32'h0);
  send_wait(make_req(0, LSU_LD_32, addr_line(700)));
  send_wait(make_req(0, LSU_LDS_32, addr_conflict(4)));
  check_counters(0, 1, 0);
  apb_write(LSU_ADDR_COUNTER_CTRL, 32'h1);
  apb_expect(LSU_ADDR_COUNTER_CTRL, 32'h1);
  send_wait(make_req(0, LSU_LDS_32, addr_conflict(4)));
  check_counters(0, 1, 0);
  apb_write(LSU_ADDR_COUNTER_CTRL, 32'h3);
  apb_expect(LSU_ADDR_COUNTER_CTRL, 32'h1);
  read_counter(LSU_ADDR_UOPS, value);
  if (value != 0) fail("apb: UOPS not cleared");
  final_checks();
endtask

// The issue stage's register conventions: a misaligned address and a
// write with partial strobes are refused and have no effect
task automatic test_apb_conventions();
  logic [31:0] data;
  apb_read(LSU_ADDR_CONFIG + 1, data, 1);
  apb_write(LSU_ADDR_CONFIG + 2, 32'h0, 4'hF, 1);
  apb_expect(LSU_ADDR_CONFIG, 32'h1);
  apb_write(LSU_ADDR_CONFIG, 32'h0, 4'b1110, 1);
  apb_expect(LSU_ADDR_CONFIG, 32'h1);
  apb_write(LSU_ADDR_COUNTER_CTRL, 32'h0, 4'b0001, 1);
  apb_expect(LSU_ADDR_COUNTER_CTRL, 32'h1);
  apb_write(LSU_ADDR_CONFIG, 32'h0, 4'b0000, 1);
  apb_expect(LSU_ADDR_CONFIG, 32'h1);
  final_checks();
endtask

// Random mixes on fixed seeds: every opcode, faults, errors, backpressure,
// and register writes in mid-traffic
task automatic random_traffic(int count, bit with_resets);
  int hot_lines = 6 * L1_WAYS;
  int level = rng.range(0, 6);
  bit done_sending = 0;
  random_imm = rng.percent(50);
  backpressure(level);
  if (rng.percent(30)) result_ready_pct = rng.range(5, 40);
  mem.lat_max = rng.range(1, 80);
  for (int i = 0; i < 2; i++)
    faults.read_error[line_of(line_addr(hot_line(rng.range(0, hot_lines-1))))] = 1'b1;
  faults.write_error[line_of(line_addr(hot_line(rng.range(0, hot_lines-1))))] = 1'b1;
  start_clean();
  fork
    begin
      for (int i = 0; i < count; i++) begin
        send(random_uop(hot_lines));
        if (req_queue.size() > 20) wait (req_queue.size() < 10);
        if (with_resets && rng.percent(1)) do_reset(rng.range(1, 5));
      end
      done_sending = 1;
    end
    begin
      while (!done_sending) begin
        wait_cycles(rng.range(50, 400));
        case (rng.range(
            0, 2
        ))
          0: invalidate_l1();
          1: set_l1_enable(!l1_enable);
          default: begin
            set_l1_enable(1);
            invalidate_l1();
          end
        endcase
      end
      set_l1_enable(1);
    end
  join
  final_checks();
endtask

// Hot lines of the random mix: two sets, more lines than ways in each
function automatic int hot_line(int k);
  return 800 + k % 2 + (k / 2) * L1_SETS;
endfunction

function automatic req_item_t random_uop(int hot_lines);
  int kind = rng.range(0, 99);
  int w = rng.range(0, NUM_WARPS - 1);
  logic [OPCODE_W-1:0] opcode;
  lane_words_t a;
  int bytes;
  bit shared;
  if (kind < 35) opcode = GLOBAL_LOADS[rng.range(0, 4)];
  else if (kind < 55) opcode = GLOBAL_STORES[rng.range(0, 2)];
  else if (kind < 62) opcode = BYPASS_LOADS[rng.range(0, 4)];
  else if (kind < 80) opcode = SHARED_LOADS[rng.range(0, 4)];
  else if (kind < 97) opcode = SHARED_STORES[rng.range(0, 2)];
  else opcode = 8'(rng.range(0, 255));
  shared = opcode[OP_SHARED_BIT];
  bytes  = size_bytes(lsu_size_e'(opcode[1:0] == 2'd3 ? 2'd2 : opcode[1:0]));

  // Address pattern
  case (rng.range(
      0, 4
  ))
    0: begin
      int line = hot_line(rng.range(0, hot_lines - 1));
      for (int l = 0; l < NUM_LANES; l++)
      a[l] = line_addr(line) + word_t'((l * bytes) % LINE_BYTES);
    end
    1: begin
      int stride = bytes << rng.range(0, 5);
      int line = hot_line(rng.range(0, hot_lines - 1));
      a = addr_stride(line_addr(line), stride);
    end
    2:
    a = addr_same(
        line_addr(
            hot_line(rng.range(0, hot_lines - 1))
        ) + word_t'(bytes * rng.range(
            0, LINE_BYTES / bytes - 1))
    );
    default: begin
      for (int l = 0; l < NUM_LANES; l++)
      a[l] = line_addr(hot_line(rng.range(0, hot_lines - 1))) +
          word_t'(bytes * rng.range(0, LINE_BYTES / bytes - 1));
    end
  endcase
  if (shared) begin
    int rows = rng.range(1, 3);
    for (int l = 0; l < NUM_LANES; l++) begin
      a[l] =
          shared_addr(rng.percent(60) ? l : rng.range(0, SHARED_BANKS - 1), rng.range(0, rows - 1));
      a[l] += word_t'(bytes * rng.range(0, WORD_BYTES / bytes - 1));
    end
  end
  // One micro-op in ten gets a lane or two out of range or misaligned
  if (rng.percent(10)) begin
    for (int k = rng.range(1, 2); k > 0; k--) begin
      int l = rng.range(0, NUM_LANES - 1);
      if (shared && rng.percent(50)) a[l] = word_t'(SHARED_BYTES) + word_t'(4 * rng.range(0, 1000));
      else a[l] += word_t'(rng.range(1, 3));
    end
  end
  begin
    req_item_t it = make_req(w, opcode, a, rng.percent(2) ? '0 : random_mask());
    if (rng.percent(10)) it.disp.dst_en = !it.disp.dst_en;
    return it;
  end
endfunction

// Rates, each against its target
task automatic report_rate(string name, int got, int want, int cycles);
  $display("PERF %s %0d in %0d cycles, target %0d", name, got, cycles, want);
  if (got < want)
    fail($sformatf("%s: %0d in %0d cycles, below the target of %0d", name, got, cycles, want));
endtask

function automatic int accepts_between(longint from, longint to);
  int n = 0;
  foreach (accept_log[i]) if (accept_log[i] >= from && accept_log[i] < to) n++;
  return n;
endfunction

// A stream of micro-ops whose acceptance is counted over a window
task automatic stream_rate(string name, int per_uop, int window, int warmup);
  longint first;
  int got;
  while (accept_log.size() == 0) begin
    @(negedge clk);
    if (!req_offering && req_queue.size() == 0) begin
      fail($sformatf("%s: nothing was accepted", name));
      return;
    end
  end
  first = accept_log[0];
  wait_until_cycle(first + warmup + window + 2);
  got = accepts_between(first + warmup, first + warmup + window);
  // A window of n-cycle micro-ops can cut one at either end
  report_rate(name, got, per_uop > 1 ? window / per_uop - 1 : window, window);
  if (per_uop > 1 && got > window / per_uop + 1)
    fail(
        $sformatf(
        "%s: %0d micro-ops in %0d cycles is faster than %0d cycles each", name, got, window, per_uop
        ));
endtask

// Global 32-bit loads, one line each, all hits, over 20,000 cycles
task automatic test_perf_global_hits();
  int lines = L1_SETS;
  int latency_max = 0;
  start_clean();
  for (int i = 0; i < lines; i++) send(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(i)));
  wait_idle();
  accept_log.delete();
  done_log.delete();
  log_accepts = 1;
  for (int i = 0; i < RATE_WINDOW + 100; i++)
    send(make_req(i % NUM_WARPS, LSU_LD_32, addr_line(i % lines)));
  result_log.delete();
  stream_rate("global load hits", 1, RATE_WINDOW, 0);
  wait_idle();
  log_accepts = 0;
  begin
    int results = 0;
    longint from = accept_log[0] + HIT_LATENCY + 1;
    foreach (result_log[i])
    if (result_log[i] >= from && result_log[i] < from + RATE_WINDOW) results++;
    report_rate("global load hit results", results, RATE_WINDOW, RATE_WINDOW);
  end
  foreach (done_log[i])
    if (done_log[i].valid_cycle - done_log[i].uop.accept_cycle > latency_max)
      latency_max = int'(done_log[i].valid_cycle - done_log[i].uop.accept_cycle);
  $display("PERF hit latency under the stream %0d cycles, target %0d", latency_max, HIT_LATENCY);
  if (latency_max > HIT_LATENCY)
    fail($sformatf("perf: a hit in the stream took %0d cycles", latency_max));
  check_counters(RATE_WINDOW + 100, lines, 0);
  final_checks();
endtask

// Shared loads and 32-bit shared stores without conflict
task automatic test_perf_shared(bit stores);
  start_clean();
  for (int row = 0; row < 4; row++) send(make_req(0, LSU_STS_32, addr_conflict(1, row)));
  wait_idle();
  accept_log.delete();
  log_accepts = 1;
  for (int i = 0; i < RATE_WINDOW + 100; i++) begin
    lane_words_t a;
    for (int l = 0; l < NUM_LANES; l++) a[l] = shared_addr((l + i) % SHARED_BANKS, (i + l) % 4);
    send(make_req(i % NUM_WARPS, stores ? LSU_STS_32 : LSU_LDS_32, a));
  end
  stream_rate(stores ? "shared stores" : "shared loads", 1, RATE_WINDOW, 0);
  log_accepts = 0;
  final_checks();
endtask

// n lines take n cycles, a k-way conflict k cycles
task automatic test_perf_split(bit shared);
  start_clean();
  for (int n = 2; n <= NUM_LANES; n *= 2) begin
    int window = 100 * n;
    if (!shared) begin
      for (int i = 0; i < n; i++) send(make_req(0, LSU_LD_32, addr_line(900 + i)));
    end else send(make_req(0, LSU_STS_32, addr_conflict(n)));
    wait_idle();
    accept_log.delete();
    log_accepts = 1;
    for (int i = 0; i < window / n + 20; i++)
    send(make_req(
         i % NUM_WARPS,
         shared ? LSU_LDS_32 : LSU_LD_32,
         shared ? addr_conflict(
             n
         ) : addr_lines(
             900, n)
         ));
    stream_rate($sformatf(shared ? "shared %0d-way conflict" : "global %0d lines", n), n, window,
                4 * n);
    log_accepts = 0;
    wait_idle();
  end
  final_checks();
endtask

// Memory requests one per cycle: a store touching n lines offers its n
// writes in n consecutive cycles
task automatic test_perf_memory_requests();
  start_clean();
  for (int n = 2; n <= NUM_LANES; n *= 2) begin
    int gaps = 0;
    mem.write_log.delete();
    send_wait(make_req(n % NUM_WARPS, LSU_ST_32, addr_lines(980 + n, n)));
    if (mem.write_log.size() != n) begin
      fail($sformatf("perf requests: %0d writes for %0d lines", mem.write_log.size(), n));
      continue;
    end
    foreach (mem.write_log[i]) if (i > 0 && mem.write_log[i] != mem.write_log[i-1] + 1) gaps++;
    $display("PERF store of %0d lines: writes over %0d cycles, target %0d", n,
             mem.write_log[n-1] - mem.write_log[0] + 1, n);
    if (gaps != 0)
      fail($sformatf("perf requests: the %0d writes of one store were not back to back", n));
  end
  final_checks();
endtask

// A load missing n lines, with the memory side holding every answer so that
// no fill takes the lookup slot, offers its reads one per cycle
task automatic test_perf_miss_requests();
  int most = NUM_LANES < NUM_MSHRS ? NUM_LANES : NUM_MSHRS;
  start_clean();
  for (int n = 2; n <= most; n *= 2) begin
    int gaps = 0;
    int reads = mem.reads;
    mem.read_cycles.delete();
    mem.hold_reads = 1;
    send(make_req(n % NUM_WARPS, LSU_LD_32, addr_lines(1020 + n, n)));
    wait_reads(reads + n);
    mem.hold_reads = 0;
    wait_idle();
    foreach (mem.read_cycles[i])
    if (i > 0 && mem.read_cycles[i] != mem.read_cycles[i-1] + 1) gaps++;
    $display("PERF load missing %0d lines: reads over %0d cycles, target %0d", n,
             mem.read_cycles[n-1] - mem.read_cycles[0] + 1, n);
    if (gaps != 0)
      fail($sformatf("perf requests: the %0d reads of one load were not back to back", n));
  end
  final_checks();
endtask

// Accept to result valid of single load hits
task automatic test_perf_hit_latency();
  int worst = 0;
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(950)));
  for (int i = 0; i < 20; i++) begin
    lane_words_t a = addr_line(950);
    logic [OPCODE_W-1:0] opcode = GLOBAL_LOADS[i%5];
    int bytes = size_bytes(lsu_size_e'(opcode[1:0]));
    done_t d;
    int unsigned pc = next_pc;
    if (i >= 10)
      for (int l = 0; l < NUM_LANES; l++)
      a[l] = line_addr(950) + word_t'(bytes * rng.range(0, LINE_BYTES / bytes - 1));
    wait_cycles(rng.range(0, 5));
    send_wait(make_req(i % NUM_WARPS, opcode, a, i % 4 == 3 ? random_mask() | 1 : '1));
    d = find_done(pc);
    if (d.valid_cycle - d.uop.accept_cycle > worst)
      worst = int'(d.valid_cycle - d.uop.accept_cycle);
  end
  $display("PERF load hit latency %0d cycles, target at most %0d", worst, HIT_LATENCY);
  if (worst > HIT_LATENCY) fail($sformatf("perf: a load hit took %0d cycles", worst));
  check_counters(20, 1, 0);
  final_checks();
endtask

// Every MSHR outstanding with the most targets each
task automatic test_perf_misses_outstanding();
  int reads;
  start_clean();
  if (NUM_LANES < NUM_MSHRS) begin
    fail("perf misses: fewer lanes than MSHRs");
    return;
  end
  reads = mem.reads;
  mem.hold_reads = 1;
  for (int i = 0; i < MSHR_TARGETS; i++) send(make_req(i, LSU_LD_32, addr_lines(960, NUM_MSHRS)));
  wait_accepted(accepted + MSHR_TARGETS);
  wait_reads(reads + NUM_MSHRS);
  wait_cycles(100);
  $display("PERF misses outstanding %0d lines, %0d micro-ops on each, target %0d and %0d",
           mem.reads_out, MSHR_TARGETS, NUM_MSHRS, MSHR_TARGETS);
  if (mem.reads_out != NUM_MSHRS || mem.reads != reads + NUM_MSHRS)
    fail($sformatf(
         "perf misses: %0d lines outstanding, %0d reads, target %0d",
         mem.reads_out,
         mem.reads - reads,
         NUM_MSHRS
         ));
  mem.hold_reads = 0;
  wait_idle();
  if (mem.reads != reads + NUM_MSHRS) fail("perf misses: a merged line was read again");
  check_counters(0, NUM_MSHRS, NUM_MSHRS * (MSHR_TARGETS - 1));
  final_checks();
endtask

// Response ready against its bound. Every MSHR holds all its targets and
// the memory side answers back to back while the result port is held, so
// each line in the fill buffer has the most targets to pass.
task automatic test_mem_resp_ready_bound();
  int reads;
  longint start;
  start_clean();
  if (NUM_LANES < NUM_MSHRS) begin
    fail("response ready: fewer lanes than MSHRs");
    return;
  end
  reads = mem.reads;
  mem.hold_reads = 1;
  for (int i = 0; i < MSHR_TARGETS; i++) send(make_req(i, LSU_LD_32, addr_lines(1100, NUM_MSHRS)));
  wait_accepted(accepted + MSHR_TARGETS);
  wait_reads(reads + NUM_MSHRS);
  wait_cycles(20);
  result_hold = 1;
  resp_low_longest = 0;
  mem.hold_reads = 0;
  start = cycle;
  while (mem.reads_out > 0 && cycle - start < 1000) @(negedge clk);
  if (mem.reads_out > 0)
    fail("response ready: read answers were refused while the result port was held");
  $display("PERF response ready low for at most %0d cycles in a row, bound %0d", resp_low_longest,
           RESP_READY_LOW_MAX);
  // The monitor fails any longer run, and a shorter one means the test
  // missed the case it is for
  if (resp_low_longest < RESP_READY_LOW_MAX)
    fail($sformatf(
         "response ready: longest low run %0d cycles, the test must reach %0d",
         resp_low_longest,
         RESP_READY_LOW_MAX
         ));
  result_hold = 0;
  wait_idle();
  check_counters(0, NUM_MSHRS, NUM_MSHRS * (MSHR_TARGETS - 1));
  final_checks();
endtask

// Fault records and register reads with values worked out from the
// specification alone, not from the reference model

typedef struct {
  bit       valid;
  lsu_err_e cause;
  int       lane;
  word_t    addr;
} spec_fault_t;

// One APB transfer of a back-to-back run and what the port returned
typedef struct {
  bit                    write;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0]           wdata;
  logic [3:0]            strb;
  longint                access_cycle;
  logic                  ready;
  logic [31:0]           rdata;
  logic                  err;
} apb_xfer_t;

// Register values as the specification gives them for one cycle
typedef struct {
  bit          l1_enable;
  bit          count_enable;
  logic [31:0] status;
  logic [31:0] pc;
  logic [31:0] addr;
  logic [31:0] count;
  logic [31:0] counters[8];
} reg_shadow_t;

apb_xfer_t apb_xfers[$];

localparam logic [OPCODE_W-1:0] UNKNOWN_OPCODES[16] = '{
    8'h03,
    8'h06,
    8'h07,
    8'h0B,
    8'h0C,
    8'h0E,
    8'h0F,
    8'h13,
    8'h16,
    8'h1C,
    8'h26,
    8'h28,
    8'h2A,
    8'h30,
    8'h42,
    8'hFF
};

// Immediates whose add carries across byte boundaries and out of bit 31
localparam word_t CARRY_IMMS[12] = '{
    32'h0000_0000,
    32'hFFFF_FFFF,
    32'h0000_00FF,
    32'h0000_FFFF,
    32'h00FF_FFFF,
    32'h8000_0000,
    32'hFFFF_FF01,
    32'h7FFF_FFFF,
    32'h0101_0101,
    32'hFFFF_8000,
    32'h8080_8080,
    32'h0000_0001
};

localparam logic [APB_ADDR_W-1:0] MAPPED_REGS[16] = '{
    LSU_ADDR_ID,
    LSU_ADDR_CONFIG,
    LSU_ADDR_INVALIDATE,
    LSU_ADDR_ERR_STATUS,
    LSU_ADDR_ERR_PC,
    LSU_ADDR_ERR_ADDR,
    LSU_ADDR_ERR_COUNT,
    LSU_ADDR_COUNTER_CTRL,
    LSU_ADDR_UOPS,
    LSU_ADDR_LINE_ACCESSES,
    LSU_ADDR_HITS,
    LSU_ADDR_MISSES,
    LSU_ADDR_MERGES,
    LSU_ADDR_MSHR_FULL,
    LSU_ADDR_MEM_STALL,
    LSU_ADDR_SHARED_REPLAY
};

// Unmapped words next to mapped ones, and aliases of mapped words in the
// upper address bits
localparam logic [APB_ADDR_W-1:0] UNMAPPED_REGS[12] = '{
    12'h00C,
    12'h024,
    12'h028,
    12'h02C,
    12'h050,
    12'h0FC,
    12'h100,
    12'h410,
    12'h430,
    12'h800,
    12'h81C,
    12'hFFC
};

// Opcode table of the specification
function automatic bit spec_opcode_known(logic [OPCODE_W-1:0] opcode);
  case (opcode)
    8'h00, 8'h01, 8'h02, 8'h04, 8'h05, 8'h08, 8'h09, 8'h0A, 8'h10, 8'h11, 8'h12, 8'h14, 8'h15,
        8'h18, 8'h19, 8'h1A, 8'h20, 8'h21, 8'h22, 8'h24, 8'h25:
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

// Lowest faulted lane with its cause and address
function automatic spec_fault_t spec_fault(req_item_t it);
  spec_fault_t f;
  int size = 1 << it.disp.opcode[1:0];
  bit shared = it.disp.opcode[4];
  f.valid = 1'b0;
  f.cause = LSU_ERR_NONE;
  f.lane  = 0;
  f.addr  = '0;
  if (!spec_opcode_known(it.disp.opcode)) begin
    f.valid = 1'b1;
    f.cause = LSU_ERR_OPCODE;
    for (int l = NUM_LANES - 1; l >= 0; l--) if (it.disp.mask[l]) f.lane = l;
    f.addr = it.ops[0][f.lane] + it.disp.imm;
    return f;
  end
  for (int l = 0; l < NUM_LANES; l++) begin
    word_t a;
    a = it.ops[0][l] + it.disp.imm;
    if (!it.disp.mask[l]) continue;
    if (shared && a >= word_t'(SHARED_BYTES)) f.cause = LSU_ERR_RANGE;
    else if ((a & word_t'(size - 1)) != 0) f.cause = LSU_ERR_MISALIGNED;
    else continue;
    f.valid = 1'b1;
    f.lane  = l;
    f.addr  = a;
    return f;
  end
  return f;
endfunction

function automatic logic [31:0] status_word(spec_fault_t f, logic [WARP_W-1:0] warp);
  logic [31:0] s = '0;
  if (!f.valid) return s;
  s[0] = 1'b1;
  s[3:1] = 3'(f.cause);
  s[8+:WARP_W] = warp;
  s[16+:LANE_W] = LANE_W'(f.lane);
  return s;
endfunction

// Micro-op with the given byte addresses and immediate, src0 taking the
// difference
function automatic req_item_t fault_uop(int w, logic [OPCODE_W-1:0] opcode, lanes_t mask,
                                        lane_words_t addr, word_t imm);
  req_item_t it;
  it.disp = '0;
  it.disp.warp = WARP_W'(w % NUM_WARPS);
  it.disp.opcode = opcode;
  it.disp.mask = mask;
  it.disp.imm = imm;
  it.disp.dst_en = !(spec_opcode_known(opcode) && opcode[3]);
  it.ops = '0;
  for (int l = 0; l < NUM_LANES; l++) begin
    it.ops[0][l] = addr[l] - imm;
    it.ops[1][l] = rng.next();
    it.ops[2][l] = rng.next();
  end
  it.gap = 0;
  it.not_before = 0;
  return it;
endfunction

// Misaligned address for an access of size bytes, near byte and word
// boundaries across the whole space
function automatic word_t misaligned_target(int size, int k);
  word_t bases[8] = '{
      32'h0000_0000,
      32'h0000_00FC,
      32'h0000_FFFC,
      32'h00FF_FFFC,
      32'h7FFF_FFFC,
      32'h8000_0000,
      32'hFFFF_FFFC,
      GLOBAL_BASE + 32'h7C
  };
  int offset = (size == 2) ? 1 + 2 * ((k / 8) % 2) : 1 + (k / 8) % 3;
  return bases[k%8] + word_t'(offset);
endfunction

// Word-aligned shared address at or above the shared size
function automatic word_t range_target(int k);
  int low = $clog2(SHARED_BYTES);
  int b = low + (k * 7) % (32 - low);
  word_t a = word_t'(1) << b;
  case (k % 4)
    0: return a;
    1: return a | word_t'(SHARED_BYTES - 4);
    2: return 32'hFFFF_FFFC << (b - 2);
    default: return word_t'(SHARED_BYTES) + word_t'(4 * (k % 8));
  endcase
endfunction

// Misaligned shared address below the shared size
function automatic word_t shared_misaligned(int size, int lane, int k);
  int row = (k % 2) ? SHARED_ROWS - 1 : k % SHARED_ROWS;
  int offset = (size == 2) ? 1 + 2 * ((k / 2) % 2) : 1 + (k / 2) % 3;
  return shared_addr(lane, row, offset);
endfunction

function automatic word_t global_good(int lane, int k);
  return line_addr(1000 + k % 64) + word_t'((lane % LINE_WORDS) * WORD_BYTES);
endfunction

// Stimulus of one fault case: lane p is the lowest faulted lane, with
// good or masked-off faulting lanes below it and other causes above it
function automatic req_item_t fault_variant(int v, int p, int k, output lsu_err_e cause);
  logic [OPCODE_W-1:0] global_loads[6] = '{
      LSU_LD_U16,
      LSU_LD_32,
      LSU_LD_S16,
      LSU_LDCG_U16,
      LSU_LDCG_32,
      LSU_LDCG_S16
  };
  logic [OPCODE_W-1:0] shared_ops[8] = '{
      LSU_LDS_U8,
      LSU_LDS_32,
      LSU_STS_8,
      LSU_STS_32,
      LSU_LDS_S16,
      LSU_STS_16,
      LSU_LDS_U16,
      LSU_LDS_S8
  };
  logic [OPCODE_W-1:0] shared_wide[5] = '{
      LSU_LDS_U16,
      LSU_LDS_32,
      LSU_STS_16,
      LSU_STS_32,
      LSU_LDS_S16
  };
  logic [OPCODE_W-1:0] byte_ops[4] = '{LSU_LD_U8, LSU_ST_8, LSU_LDCG_S8, LSU_LD_S8};
  logic [OPCODE_W-1:0] opcode;
  lane_words_t addr;
  lanes_t mask = '1;
  word_t imm = CARRY_IMMS[(k+v)%12];
  bit low_masked = ((k + v) % 2) == 1 || v == 5 || v == 6;
  int size;
  cause = LSU_ERR_MISALIGNED;
  case (v)
    0: opcode = global_loads[k%6];
    1: opcode = (k % 2) ? LSU_ST_32 : LSU_ST_16;
    2: opcode = shared_ops[k%8];
    3, 4: opcode = shared_wide[(k+v)%5];
    5, 6: opcode = UNKNOWN_OPCODES[(k+v)%16];
    default: opcode = (k % 2) ? byte_ops[(k/2)%4] : LSU_LDS_32;
  endcase
  size = 1 << opcode[1:0];
  for (int l = 0; l < NUM_LANES; l++) begin
    bit shared = opcode[4];
    word_t good = shared ? shared_addr(l, k) : global_good(l, k);
    word_t bad = shared ? range_target(k + l) : misaligned_target(size < 2 ? 2 : size, k + l);
    if (l < p) begin
      addr[l] = low_masked ? bad : good;
      mask[l] = !low_masked;
    end else if (l > p) begin
      case ((l + k) % 3)
        0: addr[l] = good;
        1: addr[l] = shared ? shared_misaligned(size < 2 ? 2 : size, l, k) : bad;
        default: addr[l] = bad;
      endcase
      if (v == 3) addr[l] = range_target(k + l);
      if (v == 6) mask[l] = rng.next() & 1;
    end
  end
  case (v)
    0, 1: addr[p] = misaligned_target(size, k);
    2: begin
      addr[p] = range_target(k);
      cause   = LSU_ERR_RANGE;
    end
    3: addr[p] = shared_misaligned(size, p, k);
    4: begin
      addr[p] = range_target(k) + word_t'(size == 2 ? 1 : 1 + k % 3);
      cause   = LSU_ERR_RANGE;
    end
    5, 6: begin
      addr[p] = (k % 2) ? global_good(p, k) : misaligned_target(4, k);
      cause   = LSU_ERR_OPCODE;
    end
    default: begin
      // No fault: a byte access at an odd address, or a shared word whose
      // address is in range only once the carry out of bit 31 is dropped
      addr[p] = (k % 2) ? misaligned_target(2, k) : shared_addr(p, SHARED_ROWS - 1);
      if (k % 2 == 0) imm = 32'hFFFF_FFFF - word_t'(4 * (k % 8));
      for (int l = 0; l < NUM_LANES; l++) begin
        if (l == p) continue;
        addr[l] = (k % 2) ? global_good(l, k) : shared_addr(l, k);
      end
      mask  = '1;
      cause = LSU_ERR_NONE;
    end
  endcase
  if (v == 5) mask = lanes_t'('1) << p;
  if (v == 6) mask[p] = 1'b1;
  return fault_uop(k + v, opcode, mask, addr, imm);
endfunction

// APB transfers
function automatic apb_xfer_t apb_rd(logic [APB_ADDR_W-1:0] addr);
  apb_xfer_t x;
  x.write = 1'b0;
  x.addr = addr;
  x.wdata = '0;
  x.strb = '0;
  x.access_cycle = -1;
  x.ready = 1'b0;
  x.rdata = '0;
  x.err = 1'b0;
  return x;
endfunction

function automatic apb_xfer_t apb_wr(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                     logic [3:0] strb = 4'hF);
  apb_xfer_t x = apb_rd(addr);
  x.write = 1'b1;
  x.wdata = data;
  x.strb  = strb;
  return x;
endfunction

// While PSEL is low the other pins carry noise
task automatic apb_idle_pins();
  paddr  <= APB_ADDR_W'(rng.next());
  pwrite <= 1'(rng.next());
  pwdata <= rng.next();
  pstrb  <= 4'(rng.next());
  pprot  <= 3'(rng.next());
endtask

// Runs apb_xfers back to back, each setup phase right after the previous
// access phase. With now set, the first setup phase is in the current
// cycle.
task automatic apb_run(bit now = 0);
  if (!now) @(negedge clk);
  for (int i = 0; i < apb_xfers.size(); i++) begin
    apb_xfer_t x = apb_xfers[i];
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= x.write;
    paddr <= x.addr;
    pwdata <= x.write ? x.wdata : 32'(rng.next());
    pstrb <= x.write ? x.strb : 4'h0;
    pprot <= 3'(rng.next());
    @(negedge clk);
    penable <= 1'b1;
    x.access_cycle = cycle;
    #1;
    x.ready = pready;
    x.rdata = prdata;
    x.err = pslverr;
    apb_xfers[i] = x;
    @(negedge clk);
  end
  psel <= 1'b0;
  penable <= 1'b0;
  apb_idle_pins();
endtask

function automatic void apb_check(apb_xfer_t x, bit expect_err, bit check_data,
                                  logic [31:0] expect_data, string what);
  string kind = x.write ? "write" : "read";
  if (x.ready !== 1'b1)
    fail($sformatf(
         "%s: %s %03h in cycle %0d, PREADY low in the access phase",
         what,
         kind,
         x.addr,
         x.access_cycle
         ));
  if (x.err !== expect_err)
    fail($sformatf(
         "%s: %s %03h in cycle %0d, PSLVERR %b, expected %b",
         what,
         kind,
         x.addr,
         x.access_cycle,
         x.err,
         expect_err
         ));
  else if (check_data && !expect_err && x.rdata !== expect_data)
    fail($sformatf(
         "%s: read %03h in cycle %0d returns %08h, expected %08h",
         what,
         x.addr,
         x.access_cycle,
         x.rdata,
         expect_data
         ));
endfunction

function automatic bit reg_mapped(logic [APB_ADDR_W-1:0] addr);
  foreach (MAPPED_REGS[i]) if (MAPPED_REGS[i] == addr) return 1'b1;
  return 1'b0;
endfunction

function automatic bit reg_writable(logic [APB_ADDR_W-1:0] addr);
  return addr == LSU_ADDR_CONFIG || addr == LSU_ADDR_INVALIDATE || addr == LSU_ADDR_ERR_STATUS
      || addr == LSU_ADDR_COUNTER_CTRL;
endfunction

function automatic int counter_index(logic [APB_ADDR_W-1:0] addr);
  if (addr < LSU_ADDR_UOPS || addr > LSU_ADDR_SHARED_REPLAY) return -1;
  return int'(addr - LSU_ADDR_UOPS) / 4;
endfunction

function automatic logic [31:0] shadow_read(reg_shadow_t s, logic [APB_ADDR_W-1:0] addr);
  case (addr)
    LSU_ADDR_ID: return LSU_BLOCK_ID;
    LSU_ADDR_CONFIG: return 32'(s.l1_enable);
    LSU_ADDR_ERR_STATUS: return s.status;
    LSU_ADDR_ERR_PC: return s.pc;
    LSU_ADDR_ERR_ADDR: return s.addr;
    LSU_ADDR_ERR_COUNT: return s.count;
    LSU_ADDR_COUNTER_CTRL: return 32'(s.count_enable);
    default: return counter_index(addr) >= 0 ? s.counters[counter_index(addr)] : 32'h0;
  endcase
endfunction

// Checks apb_xfers against the shadow, which takes each effective write
// in turn. Nothing else may change the registers meanwhile.
function automatic void shadow_check(ref reg_shadow_t s, input string what);
  foreach (apb_xfers[i]) begin
    apb_xfer_t x = apb_xfers[i];
    if (!x.write) begin
      bit err = !reg_mapped(x.addr);
      apb_check(x, err, 1'b1, shadow_read(s, x.addr), what);
    end else begin
      bit err = !reg_mapped(x.addr) || !reg_writable(x.addr) || x.strb != 4'hF;
      apb_check(x, err, 1'b0, '0, what);
      if (err) continue;
      case (x.addr)
        LSU_ADDR_CONFIG: s.l1_enable = x.wdata[0];
        LSU_ADDR_COUNTER_CTRL: begin
          s.count_enable = x.wdata[0];
          if (x.wdata[1]) foreach (s.counters[c]) s.counters[c] = '0;
        end
        LSU_ADDR_ERR_STATUS:
        if (x.wdata[0]) begin
          s.status = '0;
          s.pc = '0;
          s.addr = '0;
          s.count = '0;
        end
        default: ;
      endcase
    end
  end
endfunction

// Shadow of the registers read one at a time on an idle unit
task automatic shadow_load(output reg_shadow_t s);
  logic [31:0] data;
  wait_idle();
  apb_read(LSU_ADDR_CONFIG, data);
  s.l1_enable = data[0];
  apb_read(LSU_ADDR_COUNTER_CTRL, data);
  s.count_enable = data[0];
  apb_read(LSU_ADDR_ERR_STATUS, s.status);
  apb_read(LSU_ADDR_ERR_PC, s.pc);
  apb_read(LSU_ADDR_ERR_ADDR, s.addr);
  apb_read(LSU_ADDR_ERR_COUNT, s.count);
  foreach (s.counters[c]) apb_read(LSU_ADDR_UOPS + APB_ADDR_W'(4 * c), s.counters[c]);
endtask

// The event of one micro-op, in the cycle its result was taken
function automatic void check_event(req_item_t it, int unsigned pc, string what);
  spec_fault_t f = spec_fault(it);
  done_t d = find_done(pc);
  int n = 0;
  if (d.uop == null) begin
    fail($sformatf("%s: no result for pc %0d", what, pc));
    return;
  end
  foreach (error_log[i]) begin
    if (error_log[i].pc != pc) continue;
    n++;
    if (!f.valid) fail($sformatf("%s: error event for pc %0d, which has no fault", what, pc));
    else if (error_log[i].cycle != d.taken_cycle || error_log[i].warp !== it.disp.warp
             || error_log[i].cause !== 3'(f.cause))
      fail($sformatf(
           "%s: event of pc %0d in cycle %0d warp %0d cause %0d, expected cycle %0d warp %0d cause %0d",
           what,
           pc,
           error_log[i].cycle,
           error_log[i].warp,
           error_log[i].cause,
           d.taken_cycle,
           it.disp.warp,
           f.cause
           ));
  end
  if (f.valid && n != 1)
    fail($sformatf("%s: %0d error events for pc %0d, expected 1", what, n, pc));
endfunction

// ERR_STATUS, ERR_PC, ERR_ADDR and ERR_COUNT back to back, then the clear
task automatic expect_error_regs(spec_fault_t f, logic [WARP_W-1:0] warp, int unsigned pc,
                                 longint count, bit clear, string what);
  apb_xfers.delete();
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_STATUS));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_PC));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_ADDR));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_COUNT));
  if (clear) apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'h1));
  apb_run();
  apb_check(apb_xfers[0], 1'b0, 1'b1, status_word(f, warp), {what, ", ERR_STATUS"});
  apb_check(apb_xfers[1], 1'b0, 1'b1, f.valid ? pc : 32'h0, {what, ", ERR_PC"});
  apb_check(apb_xfers[2], 1'b0, 1'b1, f.valid ? f.addr : 32'h0, {what, ", ERR_ADDR"});
  apb_check(apb_xfers[3], 1'b0, 1'b1, f.valid ? 32'(count) : 32'h0, {what, ", ERR_COUNT"});
endtask

// One micro-op alone, then its event and the first-error registers
task automatic fault_case(req_item_t it, string what);
  int unsigned pc;
  wait_idle();
  pc = next_pc;
  send_wait(it);
  check_event(it, pc, what);
  expect_error_regs(spec_fault(it), it.disp.warp, pc, 0, 1'b1, what);
endtask

// The first-fault record with the lowest faulted lane at every position,
// for every cause
task automatic test_fault_record();
  int rounds = (NUM_LANES < 32) ? 32 / NUM_LANES : 1;
  start_clean();
  for (int p = 0; p < NUM_LANES; p++) begin
    for (int r = 0; r < rounds; r++) begin
      int k = r * NUM_LANES + p;
      for (int v = 0; v < 8; v++) begin
        lsu_err_e cause;
        req_item_t it = fault_variant(v, p, k, cause);
        spec_fault_t f = spec_fault(it);
        string what = $sformatf(
            "fault record lane %0d case %0d/%0d opcode %02h imm %08h",
            p,
            v,
            k,
            it.disp.opcode,
            it.disp.imm
        );
        // The stimulus itself must give the intended lane and cause
        if (f.valid != (cause != LSU_ERR_NONE) || (f.valid && (f.lane != p || f.cause != cause)))
          fail($sformatf("%s: testbench gives lane %0d cause %0d", what, f.lane, f.cause));
        fault_case(it, what);
      end
    end
  end

  // An unknown opcode with an empty mask records lane 0 and its address,
  // and a known one with an empty mask records nothing
  foreach (CARRY_IMMS[i]) begin
    lane_words_t a;
    for (int l = 0; l < NUM_LANES; l++) a[l] = misaligned_target(4, i + l);
    fault_case(fault_uop(i, UNKNOWN_OPCODES[i], '0, a, CARRY_IMMS[i]), $sformatf(
               "empty mask, unknown opcode %02h", UNKNOWN_OPCODES[i]));
    fault_case(fault_uop(i, (i % 2) ? LSU_LD_32 : LSU_STS_16, '0, a, CARRY_IMMS[i]),
               "empty mask, known opcode");
  end
  final_checks();
endtask

// Faulting micro-op of a back-to-back sequence, some with lanes that
// access memory, some without a fault
function automatic req_item_t sequence_uop(int i);
  int q = (i * 5 + i / 7) % NUM_LANES;
  lane_words_t a;
  lanes_t mask = '1;
  logic [OPCODE_W-1:0] opcode;
  for (int l = 0; l < NUM_LANES; l++) a[l] = global_good(l, i);
  case (i % 6)
    0: begin
      opcode = UNKNOWN_OPCODES[i%16];
      mask   = lanes_t'({rng.next(), rng.next()}) | (lanes_t'(1) << q);
    end
    1: begin
      opcode = LSU_LD_32;
      a[q]   = misaligned_target(4, i);
    end
    2: begin
      opcode = LSU_LDS_32;
      for (int l = 0; l < NUM_LANES; l++) a[l] = shared_addr(l, i);
      a[q] = range_target(i);
    end
    3: begin
      opcode = LSU_ST_16;
      a[q]   = misaligned_target(2, i);
    end
    4: opcode = LSU_LD_32;
    default: begin
      opcode = LSU_STS_32;
      for (int l = 0; l < NUM_LANES; l++) a[l] = shared_addr(l, i);
      a[q] = range_target(i) + 2;
    end
  endcase
  return fault_uop(i, opcode, mask, a, CARRY_IMMS[i%12]);
endfunction

// First error and count of the events of pcs base to base + n - 1 from
// cycle from on, checked against the registers
task automatic expect_first_of(req_item_t items[$], int unsigned base, longint from, bit clear,
                               string what);
  longint first_cycle = -1;
  int first = -1;
  int events = 0;
  spec_fault_t none;
  none.valid = 1'b0;
  foreach (items[i]) begin
    done_t d = find_done(base + i);
    if (d.uop == null || !spec_fault(items[i]).valid || d.taken_cycle < from) continue;
    events++;
    if (first < 0 || d.taken_cycle < first_cycle) begin
      first = i;
      first_cycle = d.taken_cycle;
    end
  end
  if (first < 0) expect_error_regs(none, '0, 0, 0, clear, what);
  else
    expect_error_regs(spec_fault(items[first]), items[first].disp.warp, base + first, events - 1,
                      clear, what);
endtask

// Faulting micro-ops back to back, and faults around an ERR_STATUS clear
task automatic test_fault_sequences();
  int offsets[7][$] = '{'{-1}, '{0}, '{1}, '{2}, '{-1, 0}, '{0, 1}, '{-2, -1, 0, 1, 2}};
  start_clean();

  // Back to back, with the result port ready, then held and released so
  // that the events fall in consecutive cycles, then with random ready
  for (int round = 0; round < 3; round++) begin
    req_item_t   items[$];
    int unsigned base;
    wait_idle();
    base = next_pc;
    for (int i = 0; i < 18; i++) items.push_back(sequence_uop(18 * round + i));
    result_ready_pct = (round == 2) ? 50 : 100;
    result_hold = (round == 1);
    foreach (items[i]) send(items[i]);
    if (round == 1) begin
      wait_accepted(accepted + PMT_ENTRIES);
      wait_cycles(40);
      result_hold = 1'b0;
    end
    wait_idle();
    foreach (items[i]) check_event(items[i], base + i, $sformatf("sequence %0d uop %0d", round, i));
    expect_first_of(items, base, 0, 1'b1, $sformatf("sequence %0d", round));
  end
  result_ready_pct = 100;

  // Events in given cycles around a clear whose access phase is in cycle C.
  // Results are held until the first event's cycle and then taken one per
  // cycle.
  foreach (offsets[c]) begin
    req_item_t items[$];
    int unsigned base;
    longint clear_cycle;
    if (offsets[c].size() > PMT_ENTRIES) continue;
    // An earlier record for the clear to remove
    send_wait(sequence_uop(1));
    send_wait(sequence_uop(3));
    base = next_pc;
    result_hold_until = cycle + 100000;
    for (int i = 0; i < offsets[c].size(); i++) begin
      items.push_back(sequence_uop(6 * (c + i)));
      send(items[i]);
    end
    wait_accepted(accepted + offsets[c].size());
    wait_cycles(30);
    clear_cycle = cycle + 4;
    result_hold_until = clear_cycle + offsets[c][0];
    wait_until_cycle(clear_cycle - 1);
    apb_xfers.delete();
    apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'h1));
    apb_run(1);
    if (apb_xfers[0].access_cycle != clear_cycle)
      fail($sformatf(
           "testbench: clear in cycle %0d, planned %0d", apb_xfers[0].access_cycle, clear_cycle));
    wait_idle();
    result_hold_until = 0;
    foreach (items[i]) begin
      done_t d = find_done(base + i);
      check_event(items[i], base + i, $sformatf("clear case %0d uop %0d", c, i));
      if (d.uop != null && d.taken_cycle != clear_cycle + offsets[c][i])
        fail($sformatf(
             "testbench: clear case %0d result %0d taken in cycle %0d, planned %0d",
             c,
             i,
             d.taken_cycle,
             clear_cycle + offsets[c][i]
             ));
    end
    expect_first_of(items, base, clear_cycle, 1'b1, $sformatf("clear case %0d", c));
  end

  // The micro-ops right after a clear, accepted from one cycle before its
  // access phase to one cycle after, fault and start the new record
  for (int start = -1; start <= 1; start++) begin
    req_item_t items[$];
    int unsigned base;
    longint clear_cycle;
    send_wait(sequence_uop(5));
    send_wait(sequence_uop(0));
    base = next_pc;
    clear_cycle = cycle + 6;
    for (int i = 0; i < 3; i++) begin
      req_item_t it = sequence_uop(7 * start + 13 + i);
      if (i == 1) it = sequence_uop(4);
      it.not_before = clear_cycle + start;
      items.push_back(it);
      send(it);
    end
    wait_until_cycle(clear_cycle - 1);
    apb_xfers.delete();
    apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'h1));
    apb_run(1);
    wait_idle();
    foreach (items[i])
    check_event(items[i], base + i, $sformatf("after clear %0d uop %0d", start, i));
    begin
      done_t d = find_done(base);
      if (d.uop != null && d.uop.accept_cycle != clear_cycle + start)
        fail($sformatf(
             "testbench: micro-op accepted in cycle %0d, planned %0d",
             d.uop.accept_cycle,
             clear_cycle + start
             ));
    end
    expect_first_of(items, base, clear_cycle, 1'b1, $sformatf("after clear %0d", start));
  end
  final_checks();
endtask

// Registers made to differ from their reset values: CONFIG and
// COUNTER_CTRL cleared, an error record, and counts held
task automatic registers_off_reset(int k);
  lane_words_t a = addr_line(1100 + k);
  logic [31:0] data;
  a[NUM_LANES-1] += 2;
  send_wait(make_req(k, LSU_LD_32, a));
  send_wait(make_req(k + 1, UNKNOWN_OPCODES[k%16], addr_line(1100 + k)));
  send_wait(make_req(k, LSU_LDS_32, addr_conflict(2)));
  mem.hold_reads = 1;
  send(make_req(k, LSU_LD_32, addr_lines(1200 + 20 * k, NUM_MSHRS + 1)));
  wait_reads(mem.reads + NUM_MSHRS);
  wait_cycles(20);
  mem.hold_reads = 0;
  wait_idle();
  apb_write(LSU_ADDR_CONFIG, 32'h0);
  apb_write(LSU_ADDR_COUNTER_CTRL, 32'h0);
  apb_read(LSU_ADDR_ERR_STATUS, data);
  if (data[0] !== 1'b1) fail("testbench: no error record before the reset");
  apb_read(LSU_ADDR_MSHR_FULL, data);
  if (data == 0) fail("testbench: MSHR_FULL is 0 before the reset");
endtask

// Every mapped register read in the first transfer after a reset, alone
// and back to back with unmapped words between
task automatic test_apb_reset_reads();
  reg_shadow_t reset_values;
  reset_values.l1_enable = 1'b1;
  reset_values.count_enable = 1'b1;
  reset_values.status = '0;
  reset_values.pc = '0;
  reset_values.addr = '0;
  reset_values.count = '0;
  foreach (reset_values.counters[c]) reset_values.counters[c] = '0;
  foreach (MAPPED_REGS[i]) begin
    registers_off_reset(i);
    do_reset(1 + i % 4);
    apb_xfers.delete();
    apb_xfers.push_back(apb_rd(MAPPED_REGS[i]));
    apb_run(1);
    if (apb_xfers[0].access_cycle != reset_end_cycle + 1)
      fail("testbench: the read's setup phase is not the first cycle after reset");
    shadow_check(reset_values, "first read after reset");
  end
  registers_off_reset(16);
  do_reset(2);
  apb_xfers.delete();
  foreach (MAPPED_REGS[i]) begin
    apb_xfers.push_back(apb_rd(MAPPED_REGS[i]));
    apb_xfers.push_back(apb_rd(UNMAPPED_REGS[i%12]));
  end
  apb_run(1);
  shadow_check(reset_values, "reads back to back after reset");
  final_checks();
endtask

// A random run of reads that never repeats an address back to back
task automatic random_reads(int count);
  logic [APB_ADDR_W-1:0] last = '1;
  apb_xfers.delete();
  while (apb_xfers.size() < count) begin
    logic [APB_ADDR_W-1:0] a;
    case (rng.range(
        0, 5
    ))
      0: a = UNMAPPED_REGS[rng.range(0, 11)];
      1: a = MAPPED_REGS[rng.range(0, 15)] + APB_ADDR_W'(rng.range(1, 3));
      2: a = MAPPED_REGS[rng.range(0, 15)] ^ (APB_ADDR_W'(1) << rng.range(6, APB_ADDR_W - 1));
      default: a = MAPPED_REGS[rng.range(0, 15)];
    endcase
    if (a == last) continue;
    apb_xfers.push_back(apb_rd(a));
    last = a;
  end
endtask

// Reads back to back with PADDR changing on every transfer, unmapped and
// misaligned words between mapped ones, and writes followed at once by
// reads
task automatic test_apb_back_to_back();
  reg_shadow_t s;
  int unsigned pc;
  lane_words_t a = addr_conflict(1);
  req_item_t   it;
  spec_fault_t f;
  start_clean();

  // Distinct values: an error record with a count, counts of every kind
  a[NUM_LANES-1] = range_target(5);
  it = fault_uop(NUM_WARPS - 1, LSU_LDS_32, '1, a, 32'hFFFF_FFFF);
  pc = next_pc;
  send_wait(it);
  for (int i = 0; i < 3; i++) send_wait(sequence_uop(6 * i));
  send_wait(make_req(1, LSU_LD_32, addr_line(1300)));
  for (int i = 0; i < 3; i++) send_wait(make_req(2, LSU_LD_32, addr_line(1300)));
  send_wait(make_req(3, LSU_LDS_32, addr_conflict(NUM_LANES)));
  mem.hold_reads = 1;
  for (int i = 0; i <= MSHR_TARGETS; i++) send(make_req(i, LSU_LD_32, addr_line(1301)));
  wait_reads(mem.reads + 1);
  wait_cycles(10);
  mem.hold_reads = 0;
  wait_idle();
  mem.stall_until = cycle + 40;
  send_wait(make_req(4, LSU_ST_32, addr_lines(1310, NUM_LANES)));
  apb_write(LSU_ADDR_CONFIG, 32'h0);
  check_counters();
  shadow_load(s);
  f = spec_fault(it);
  if (s.status !== status_word(
          f, it.disp.warp
      ) || s.pc !== pc || s.addr !== f.addr || s.count !== 3)
    fail($sformatf(
         "back to back: single reads give ERR_STATUS %08h ERR_PC %0d ERR_ADDR %08h ERR_COUNT %0d",
         s.status,
         s.pc,
         s.addr,
         s.count
         ));
  $display("INFO counters %p", s.counters);

  // In address order, reversed, each with its neighbours and aliases, and
  // at random
  apb_xfers.delete();
  foreach (MAPPED_REGS[i]) apb_xfers.push_back(apb_rd(MAPPED_REGS[i]));
  apb_run();
  shadow_check(s, "reads in address order");
  apb_xfers.delete();
  foreach (MAPPED_REGS[i]) apb_xfers.push_back(apb_rd(MAPPED_REGS[15-i]));
  apb_run();
  shadow_check(s, "reads in reverse order");
  apb_xfers.delete();
  foreach (MAPPED_REGS[i]) begin
    logic [APB_ADDR_W-1:0] r = MAPPED_REGS[i];
    apb_xfers.push_back(apb_rd(r + 1));
    apb_xfers.push_back(apb_rd(r));
    apb_xfers.push_back(apb_rd(r + 2));
    apb_xfers.push_back(apb_rd(r ^ 12'h400));
    apb_xfers.push_back(apb_rd(r));
    apb_xfers.push_back(apb_rd(r + 3));
    apb_xfers.push_back(apb_rd(r ^ 12'h800));
    apb_xfers.push_back(apb_rd(r ^ 12'h040));
    apb_xfers.push_back(apb_rd(r));
    apb_xfers.push_back(apb_rd(UNMAPPED_REGS[i%12]));
  end
  apb_run();
  shadow_check(s, "reads among unmapped words");
  for (int round = 0; round < 4; round++) begin
    random_reads(100);
    apb_run();
    shadow_check(s, "random reads");
  end

  // Writes, each read back in the next transfer
  apb_xfers.delete();
  apb_xfers.push_back(apb_wr(LSU_ADDR_CONFIG, 32'h1));
  apb_xfers.push_back(apb_rd(LSU_ADDR_CONFIG));
  apb_xfers.push_back(apb_wr(LSU_ADDR_CONFIG, 32'hFFFF_FFFE));
  apb_xfers.push_back(apb_rd(LSU_ADDR_CONFIG));
  apb_xfers.push_back(apb_wr(LSU_ADDR_CONFIG ^ 12'h400, 32'h1));
  apb_xfers.push_back(apb_rd(LSU_ADDR_CONFIG));
  apb_xfers.push_back(apb_wr(LSU_ADDR_CONFIG + 1, 32'h1));
  apb_xfers.push_back(apb_rd(LSU_ADDR_CONFIG));
  apb_xfers.push_back(apb_wr(LSU_ADDR_CONFIG, 32'h1, 4'b0111));
  apb_xfers.push_back(apb_rd(LSU_ADDR_CONFIG));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ID, 32'h0));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ID));
  apb_xfers.push_back(apb_wr(LSU_ADDR_INVALIDATE, 32'h0));
  apb_xfers.push_back(apb_rd(LSU_ADDR_INVALIDATE));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS ^ 12'h800, 32'h1));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_STATUS));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS + 2, 32'hFFFF_FFFF));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_STATUS));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'h1, 4'b1110));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_STATUS));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'hFFFF_FFFE));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_PC));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_COUNT, 32'h0));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_COUNT));
  apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL ^ 12'h100, 32'h2));
  apb_xfers.push_back(apb_rd(LSU_ADDR_UOPS));
  apb_xfers.push_back(apb_wr(LSU_ADDR_UOPS, 32'h0));
  apb_xfers.push_back(apb_rd(LSU_ADDR_UOPS));
  apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h0));
  apb_xfers.push_back(apb_rd(LSU_ADDR_COUNTER_CTRL));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'h1));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_STATUS));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_PC));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_ADDR));
  apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_COUNT));
  apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h2));
  foreach (s.counters[c]) apb_xfers.push_back(apb_rd(LSU_ADDR_UOPS + APB_ADDR_W'(4 * c)));
  apb_xfers.push_back(apb_rd(LSU_ADDR_COUNTER_CTRL));
  apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h1));
  apb_xfers.push_back(apb_rd(LSU_ADDR_COUNTER_CTRL));
  apb_xfers.push_back(apb_wr(LSU_ADDR_CONFIG, 32'h1));
  apb_xfers.push_back(apb_rd(LSU_ADDR_CONFIG));
  apb_run();
  shadow_check(s, "writes read back");
  final_checks();
endtask

// Transfers run so far in the traffic test, with their access cycles, and
// its micro-ops by pc
apb_xfer_t apb_history[$];
req_item_t traffic_items[int unsigned];

// Value that a counter of port-visible events reads in cycle c: events in
// cycles before c, after the last clear, while enabled
function automatic longint events_counted(longint events[$], longint c);
  longint clear_cycle = -1;
  longint n = 0;
  foreach (apb_history[i])
  if (apb_history[i].write && apb_history[i].addr == LSU_ADDR_COUNTER_CTRL
      && apb_history[i].wdata[1] && apb_history[i].access_cycle < c)
    clear_cycle = apb_history[i].access_cycle;
  foreach (events[e]) begin
    bit enabled = 1'b1;
    if (events[e] <= clear_cycle || events[e] >= c) continue;
    foreach (apb_history[i])
    if (apb_history[i].write && apb_history[i].addr == LSU_ADDR_COUNTER_CTRL
        && apb_history[i].access_cycle < events[e])
      enabled = apb_history[i].wdata[0];
    if (enabled) n++;
  end
  return n;
endfunction

// COUNTER_CTRL.ENABLE in cycle c, and the cycle of the last write to it
function automatic bit enable_at(longint c, output longint written);
  bit enabled = 1'b1;
  written = -1;
  foreach (apb_history[i])
  if (apb_history[i].write && apb_history[i].addr == LSU_ADDR_COUNTER_CTRL
      && apb_history[i].access_cycle < c) begin
    enabled = apb_history[i].wdata[0];
    written = apb_history[i].access_cycle;
  end
  return enabled;
endfunction

// Register reads while micro-ops, faults and results flow. UOPS and the
// error registers are exact for the cycle of each read. The counters whose
// events fall inside the unit are exact where the specification fixes
// them: 0 after a clear that also disables, and unchanged while disabled.
task automatic test_apb_reads_in_traffic();
  req_item_t items[$];
  longint accepts[$];
  int unsigned base;
  int count = 240;
  logic [APB_ADDR_W-1:0] pattern[$];
  start_clean();
  send_wait(make_req(0, LSU_LD_32, addr_line(1400)));
  send_wait(make_req(0, LSU_LD_32, addr_line(1401)));
  apb_history.delete();
  apb_xfers.delete();
  apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h3));
  apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'h1));
  apb_run();
  foreach (apb_xfers[i]) apb_history.push_back(apb_xfers[i]);

  for (int round = 0; round < 2; round++) begin
    base = next_pc;
    items.delete();
    accept_log.delete();
    log_accepts = 1'b1;
    req_gap_pct = 30 * round;
    req_gap_max = 3;
    result_ready_pct = 100 - 30 * round;
    for (int i = 0; i < count; i++) begin
      req_item_t it;
      case (rng.range(
          0, 9
      ))
        0, 1: it = sequence_uop(rng.range(0, 200));
        2: it = make_req(i, LSU_LDS_32, addr_conflict(1 << rng.range(0, $clog2(NUM_LANES))));
        3: it = make_req(i, LSU_LD_32, addr_line(1402 + rng.range(0, 40)));
        default: it = make_req(i, LSU_LD_32, addr_line(1400 + i % 2));
      endcase
      items.push_back(it);
      traffic_items[base+i] = it;
      send(it);
    end

    // Reads and control writes until the traffic has drained
    while (req_queue.size() > 0 || req_offering || model.busy()) begin
      apb_xfers.delete();
      case (rng.range(
          0, 5
      ))
        0: begin
          apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h0));
          apb_xfers.push_back(apb_rd(LSU_ADDR_UOPS));
          foreach (MAPPED_REGS[r])
          if (counter_index(MAPPED_REGS[r]) >= 0) apb_xfers.push_back(apb_rd(MAPPED_REGS[r]));
          apb_xfers.push_back(apb_rd(LSU_ADDR_COUNTER_CTRL));
          foreach (MAPPED_REGS[r])
          if (counter_index(MAPPED_REGS[r]) >= 0) apb_xfers.push_back(apb_rd(MAPPED_REGS[r]));
          apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h1));
        end
        1: begin
          apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h2));
          foreach (MAPPED_REGS[r])
          if (counter_index(MAPPED_REGS[r]) >= 0) apb_xfers.push_back(apb_rd(MAPPED_REGS[r]));
          apb_xfers.push_back(apb_wr(LSU_ADDR_COUNTER_CTRL, 32'h3));
          apb_xfers.push_back(apb_rd(LSU_ADDR_UOPS));
          apb_xfers.push_back(apb_rd(LSU_ADDR_COUNTER_CTRL));
        end
        2: begin
          apb_xfers.push_back(apb_wr(LSU_ADDR_ERR_STATUS, 32'h1));
          apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_STATUS));
          apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_COUNT));
          apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_PC));
          apb_xfers.push_back(apb_rd(LSU_ADDR_ERR_ADDR));
        end
        default:
        for (int i = 0; i < 12; i++) begin
          logic [APB_ADDR_W-1:0] r[6] = '{
              LSU_ADDR_UOPS,
              LSU_ADDR_ERR_COUNT,
              LSU_ADDR_ERR_STATUS,
              LSU_ADDR_ERR_ADDR,
              LSU_ADDR_ERR_PC,
              LSU_ADDR_COUNTER_CTRL
          };
          apb_xfers.push_back(apb_rd(r[(i+rng.range(0, 1))%6]));
        end
      endcase
      apb_run();
      foreach (apb_xfers[i]) apb_history.push_back(apb_xfers[i]);
      wait_cycles(rng.range(0, 3));
    end
    wait_idle();
    log_accepts = 1'b0;
    foreach (accept_log[i]) accepts.push_back(accept_log[i]);
    foreach (items[i]) check_event(items[i], base + i, $sformatf("traffic %0d uop %0d", round, i));
  end
  req_gap_pct = 0;
  result_ready_pct = 100;

  // Every read against the values of its cycle
  begin
    longint held[8];
    longint held_since = -1;
    longint status_clear = -1;
    foreach (apb_history[h]) begin
      apb_xfer_t x = apb_history[h];
      longint c = x.access_cycle;
      longint written;
      bit enabled = enable_at(c, written);
      int ci = counter_index(x.addr);
      if (x.write) begin
        apb_check(x, 1'b0, 1'b0, '0, "traffic");
        if (x.addr == LSU_ADDR_ERR_STATUS) status_clear = c;
        continue;
      end
      if (x.addr == LSU_ADDR_UOPS)
        apb_check(x, 1'b0, 1'b1, 32'(events_counted(accepts, c)), "traffic, UOPS");
      else if (x.addr == LSU_ADDR_COUNTER_CTRL) apb_check(x, 1'b0, 1'b1, 32'(enabled), "traffic");
      else if (ci >= 0) begin
        longint cleared;
        bit after_clear = 1'b0;
        foreach (apb_history[i])
        if (apb_history[i].write && apb_history[i].addr == LSU_ADDR_COUNTER_CTRL
            && apb_history[i].wdata[1] && apb_history[i].access_cycle == written)
          after_clear = 1'b1;
        // Disabled: a clear in the same write reads 0, and otherwise the
        // value stays as first read in the window
        if (!enabled && after_clear)
          apb_check(x, 1'b0, 1'b1, 32'h0, "traffic, counter after clear");
        else if (!enabled) begin
          if (held_since != written) begin
            held_since = written;
            foreach (held[k]) held[k] = -1;
          end
          if (held[ci] < 0) held[ci] = longint'(x.rdata);
          apb_check(x, 1'b0, 1'b1, 32'(held[ci]), "traffic, counter while disabled");
        end else apb_check(x, 1'b0, 1'b0, '0, "traffic");
      end else begin
        // Error registers from the events since the last clear
        int first = -1;
        int n = 0;
        foreach (error_log[e]) begin
          if (error_log[e].cycle < status_clear || error_log[e].cycle >= c) continue;
          if (n == 0) first = e;
          n++;
        end
        if (x.addr == LSU_ADDR_ERR_COUNT)
          apb_check(x, 1'b0, 1'b1, n > 0 ? 32'(n - 1) : 32'h0, "traffic, ERR_COUNT");
        else if (first < 0) apb_check(x, 1'b0, 1'b1, 32'h0, "traffic, empty error record");
        else begin
          int unsigned pc = error_log[first].pc;
          spec_fault_t f;
          if (!traffic_items.exists(pc)) begin
            fail($sformatf("traffic: first error pc %0d is no micro-op of the test", pc));
            continue;
          end
          f = spec_fault(traffic_items[pc]);
          case (x.addr)
            LSU_ADDR_ERR_STATUS:
            apb_check(x, 1'b0, 1'b1, status_word(f, traffic_items[pc].disp.warp),
                      "traffic, ERR_STATUS");
            LSU_ADDR_ERR_PC: apb_check(x, 1'b0, 1'b1, pc, "traffic, ERR_PC");
            default: apb_check(x, 1'b0, 1'b1, f.addr, "traffic, ERR_ADDR");
          endcase
        end
      end
    end
  end

  // The counters moved in mid-traffic, so the final counter checks start
  // from a clear on the idle unit
  start_clean();
  traffic(20, 1400, 4);
  final_checks();
endtask

// Test selection
// Each test runs in a fork of its own, so that Verilator compiles it as a
// function of its own. Called straight from one block, every test would be
// inlined into a single function that takes the compiler many minutes.
initial begin
  wait (tests_started);
  case (test_name)
    "lsu_model_selftest":
    fork
      test_ref_model_selftest();
    join
    "lsu_smoke":
    fork
      test_smoke();
    join
    "lsu_coalesced":
    fork
      test_coalesced();
    join
    "lsu_strides":
    fork
      test_strides();
    join
    "lsu_same_address":
    fork
      test_same_address();
    join
    "lsu_scatter":
    fork
      test_scatter();
    join
    "lsu_subword_sizes":
    fork
      test_subword();
    join
    "lsu_store_byte_overlap":
    fork
      test_store_overlap();
    join
    "lsu_lane_faults":
    fork
      test_lane_faults();
    join
    "lsu_hit_under_miss":
    fork
      test_hit_under_miss();
    join
    "lsu_merge_limit":
    fork
      test_merge_limit();
    join
    "lsu_mshr_limit":
    fork
      test_mshr_limit();
    join
    "lsu_eviction":
    fork
      test_eviction();
    join
    "lsu_store_fill_in_flight":
    fork
      test_store_fill_in_flight();
    join
    "lsu_load_after_store":
    fork
      test_load_after_store();
    join
    "lsu_store_completion":
    fork
      test_store_completion();
    join
    "lsu_bypass_load":
    fork
      test_bypass();
    join
    "lsu_invalidate_mid_traffic":
    fork
      test_invalidate();
    join
    "lsu_l1_disable_mid_traffic":
    fork
      test_l1_disable();
    join
    "lsu_store_l1_disabled":
    fork
      test_store_l1_disabled();
    join
    "lsu_invalidate_fill_sweep":
    fork
      test_invalidate_fill_sweep();
    join
    "lsu_invalidate_other_agent":
    fork
      test_invalidate_other_agent();
    join
    "lsu_error_clear_same_cycle":
    fork
      test_error_clear_same_cycle();
    join
    "lsu_shared_conflicts":
    fork
      test_shared_conflicts();
    join
    "lsu_shared_subword_stores":
    fork
      test_shared_subword_stores();
    join
    "lsu_merge_after_fill":
    fork
      test_review_fill_then_load();
    join
    "lsu_error_events":
    fork
      test_review_error_events();
    join
    "lsu_result_port_held":
    fork
      test_result_port_held();
    join
    "lsu_response_independence":
    fork
      test_response_independence();
    join
    "lsu_mem_resp_ready_bound":
    fork
      test_mem_resp_ready_bound();
    join
    "lsu_mem_errors":
    fork
      test_mem_errors();
    join
    "lsu_reset_in_flight":
    fork
      test_reset_in_flight();
    join
    "lsu_apb_regs":
    fork
      test_apb_regs();
    join
    "lsu_apb_conventions":
    fork
      test_apb_conventions();
    join
    "lsu_random":
    fork
      random_traffic(3000, 0);
    join
    "lsu_random_reset":
    fork
      random_traffic(3000, 1);
    join
    "lsu_perf_rate":
    fork
      test_perf_global_hits();
    join
    "lsu_perf_shared_loads":
    fork
      test_perf_shared(0);
    join
    "lsu_perf_shared_stores":
    fork
      test_perf_shared(1);
    join
    "lsu_perf_split_lines":
    fork
      test_perf_split(0);
    join
    "lsu_perf_split_conflicts":
    fork
      test_perf_split(1);
    join
    "lsu_perf_memory_requests":
    fork
      test_perf_memory_requests();
    join
    "lsu_perf_miss_requests":
    fork
      test_perf_miss_requests();
    join
    "lsu_perf_hit_latency":
    fork
      test_perf_hit_latency();
    join
    "lsu_perf_misses_outstanding":
    fork
      test_perf_misses_outstanding();
    join
    "lsu_fault_record":
    fork
      test_fault_record();
    join
    "lsu_fault_sequences":
    fork
      test_fault_sequences();
    join
    "lsu_apb_reset_reads":
    fork
      test_apb_reset_reads();
    join
    "lsu_apb_back_to_back":
    fork
      test_apb_back_to_back();
    join
    "lsu_apb_reads_in_traffic":
    fork
      test_apb_reads_in_traffic();
    join
    default: fail($sformatf("unknown test %s", test_name));
  endcase
  end_test();
end
