// Unit testbench of the per-warp scoreboards

module tb_scoreboard;
  import cws_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int MAX_CYCLES = 200_000;
  localparam int RANDOM_CYCLES = 40_000;
  localparam int NUM_READ_RELEASES = NUM_COLLECTORS * NUM_SRCS;
  localparam int NUM_REGS = 256;
  localparam int ABSENT = -1;

  typedef struct {
    int warp;
    int reg_num;
  } token_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit under test
  logic         [        NUM_WARPS-1:0] clear;
  ibuf_entry_t  [        NUM_WARPS-1:0] head;
  ibuf_entry_t  [        NUM_WARPS-1:0] second;
  logic         [        NUM_WARPS-1:0] head_blocked;
  logic         [        NUM_WARPS-1:0] second_blocked;
  logic                                 issue_valid;
  issue_t                               issue;
  reg_release_t [NUM_READ_RELEASES-1:0] read_release;
  reg_release_t                         write_release;

  cws_scoreboard u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_head          (head),
      .i_second        (second),
      .o_head_blocked  (head_blocked),
      .o_second_blocked(second_blocked),
      .i_issue_valid   (issue_valid),
      .i_issue         (issue),
      .i_read_release  (read_release),
      .i_write_release (write_release)
  );

  // Reference model
  // One record per register instead of entries: a register is in use while
  // it has a pending write or pending reads, and the entry count is the
  // number of registers in use.
  bit     m_write               [NUM_WARPS] [NUM_REGS];
  int     m_reads               [NUM_WARPS] [NUM_REGS];
  token_t read_tokens           [        $];
  token_t write_tokens          [        $];
  token_t new_read_tokens       [        $];
  token_t new_write_tokens      [        $];

  // Expected outputs of the current cycle
  bit     exp_head_blocked      [NUM_WARPS];
  bit     exp_second_blocked    [NUM_WARPS];

  longint cycle;

  // Coverage of interesting cycles
  int     seen_full_block;
  int     seen_raw;
  int     seen_war;
  int     seen_same_cycle_clear;
  int     seen_shared_alloc;
  int     seen_multi_release;
  int     seen_issue;

  // Micro-op with the given registers, ABSENT for a missing operand
  function automatic ibuf_entry_t make_uop(int dst, int src0, int src1, int src2);
    ibuf_entry_t entry;
    int          srcs  [NUM_SRCS];
    entry = '0;
    entry.pc = $urandom();
    entry.unit = 3'($urandom_range(3));
    entry.opcode = 8'($urandom());
    entry.imm = $urandom();
    srcs[0] = src0;
    srcs[1] = src1;
    srcs[2] = src2;
    entry.dst.read = dst != ABSENT;
    entry.dst.reg_num = (dst != ABSENT) ? REG_W'(dst) : REG_W'($urandom());
    entry.dst.bank = BANK_W'($urandom());
    entry.dst.row = ROW_W'($urandom());
    for (int k = 0; k < NUM_SRCS; k++) begin
      entry.src[k].read = srcs[k] != ABSENT;
      entry.src[k].reg_num = (srcs[k] != ABSENT) ? REG_W'(srcs[k]) : REG_W'($urandom());
      entry.src[k].bank = BANK_W'($urandom());
      entry.src[k].row = ROW_W'($urandom());
      entry.src_used[k] = entry.src[k].read;
    end
    return entry;
  endfunction

  // Register drawn so that hazards and full scoreboards are common
  function automatic int random_reg();
    int pick;
    pick = $urandom_range(99);
    if (pick < 12) return ABSENT;
    if (pick < 80) return $urandom_range(9);
    return $urandom_range(10, 40);
  endfunction

  function automatic ibuf_entry_t random_uop();
    return make_uop(random_reg(), random_reg(), random_reg(), random_reg());
  endfunction

  // The model reads only the register fields of a micro-op
  // verilator lint_off UNUSEDSIGNAL
  function automatic int need(ibuf_entry_t entry);
    int count;
    count = int'(entry.dst.read);
    for (int k = 0; k < NUM_SRCS; k++) count += int'(entry.src[k].read);
    return count;
  endfunction

  // Model view with this cycle's write release applied
  function automatic bit write_open(int w, int r);
    return m_write[w][r] && !(write_release.valid && (int'(write_release.warp) == w) &&
                              (int'(write_release.reg_num) == r));
  endfunction

  function automatic int free_entries(int w);
    int used;
    used = 0;
    for (int r = 0; r < NUM_REGS; r++) begin
      if (write_open(w, r) || (m_reads[w][r] > 0)) used++;
    end
    return SB_ENTRIES - used;
  endfunction

  function automatic bit hazard(int w, ibuf_entry_t entry);
    bit found;
    found = 1'b0;
    for (int k = 0; k < NUM_SRCS; k++) begin
      if (entry.src[k].read && write_open(w, int'(entry.src[k].reg_num))) found = 1'b1;
    end
    if (entry.dst.read && (write_open(
            w, int'(entry.dst.reg_num)
        ) || (m_reads[w][int'(entry.dst.reg_num)] > 0))) begin
      found = 1'b1;
    end
    return found;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int outstanding_reads();
    int count;
    count = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int r = 0; r < NUM_REGS; r++) count += m_reads[w][r];
    end
    return count;
  endfunction

  // Expected outputs from the model
  function automatic void predict();
    int free;
    for (int w = 0; w < NUM_WARPS; w++) begin
      free = free_entries(w);
      exp_head_blocked[w] = hazard(w, head[w]) || (free < need(head[w]));
      exp_second_blocked[w] = hazard(w, second[w]) || (free < need(head[w]) + need(second[w]));
      if (!hazard(w, head[w]) && (free < need(head[w]))) seen_full_block++;
    end
  endfunction

  // Quiet inputs
  task automatic idle_inputs();
    clear = '0;
    issue_valid = 1'b0;
    issue = '0;
    read_release = '0;
    write_release = '0;
  endtask

  unit_check check = new("tb_scoreboard");

  function automatic void report(string text);
    check.error(int'(cycle), text);
  endfunction

  // Drive the inputs set by the caller, then compare every warp
  task automatic check_outputs();
    predict();
    #1;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (head_blocked[w] !== exp_head_blocked[w]) begin
        report($sformatf(
               "warp %0d head blocked %b, model %b", w, head_blocked[w], exp_head_blocked[w]));
      end
      if (second_blocked[w] !== exp_second_blocked[w]) begin
        report($sformatf(
               "warp %0d second blocked %b, model %b", w, second_blocked[w], exp_second_blocked[w]
               ));
      end
    end
  endtask

  // Hand-computed expectation in a directed case
  task automatic expect_blocked(string what, bit got, bit want);
    if (got !== want) begin
      report($sformatf("%s: blocked %b, expected %b", what, got, want));
    end
  endtask

  // Release one pending read or write of the model in a directed case
  task automatic release_read(int slot, int w, int r);
    int idx[$];
    idx = read_tokens.find_first_index(t) with (t.warp == w && t.reg_num == r);
    if (idx.size() == 0) begin
      report($sformatf("testbench: no read of warp %0d R%0d to release", w, r));
      return;
    end
    read_tokens.delete(idx[0]);
    read_release[slot] = '{valid: 1'b1, warp: WARP_W'(w), reg_num: REG_W'(r)};
  endtask

  task automatic release_write(int w, int r);
    int idx[$];
    idx = write_tokens.find_first_index(t) with (t.warp == w && t.reg_num == r);
    if (idx.size() == 0) begin
      report($sformatf("testbench: no write of warp %0d R%0d to release", w, r));
      return;
    end
    write_tokens.delete(idx[0]);
    write_release = '{valid: 1'b1, warp: WARP_W'(w), reg_num: REG_W'(r)};
  endtask

  // Issue the head of a warp
  task automatic set_issue(int w);
    issue_valid = 1'b1;
    issue.warp  = WARP_W'(w);
    issue.mask  = NUM_LANES'($urandom());
    issue.entry = head[w];
  endtask

  // Clock edge and model update
  task automatic commit();
    int w;
    int r;
    bit [NUM_REGS-1:0] seen_reg;
    @(posedge clk);
    cycle++;
    new_read_tokens.delete();
    new_write_tokens.delete();

    // Releases
    for (int i = 0; i < NUM_READ_RELEASES; i++) begin
      if (read_release[i].valid) begin
        w = int'(read_release[i].warp);
        r = int'(read_release[i].reg_num);
        if (!clear[w]) m_reads[w][r]--;
      end
    end
    if (write_release.valid) begin
      m_write[int'(write_release.warp)][int'(write_release.reg_num)] = 1'b0;
    end

    // Allocation
    if (issue_valid) begin
      w = int'(issue.warp);
      seen_issue++;
      seen_reg = '0;
      if (issue.entry.dst.read) begin
        r = int'(issue.entry.dst.reg_num);
        m_write[w][r] = 1'b1;
        seen_reg[r] = 1'b1;
        new_write_tokens.push_back('{w, r});
      end
      for (int k = 0; k < NUM_SRCS; k++) begin
        if (issue.entry.src[k].read) begin
          r = int'(issue.entry.src[k].reg_num);
          m_reads[w][r]++;
          if (seen_reg[r]) seen_shared_alloc++;
          seen_reg[r] = 1'b1;
          new_read_tokens.push_back('{w, r});
        end
      end
    end

    // Launch clears the warp and drops whatever it had in flight
    for (int c = 0; c < NUM_WARPS; c++) begin
      if (clear[c]) begin
        for (int x = 0; x < NUM_REGS; x++) begin
          m_write[c][x] = 1'b0;
          m_reads[c][x] = 0;
        end
        for (int i = read_tokens.size() - 1; i >= 0; i--) begin
          if (read_tokens[i].warp == c) read_tokens.delete(i);
        end
        for (int i = write_tokens.size() - 1; i >= 0; i--) begin
          if (write_tokens[i].warp == c) write_tokens.delete(i);
        end
        new_read_tokens  = new_read_tokens.find(t) with (t.warp != c);
        new_write_tokens = new_write_tokens.find(t) with (t.warp != c);
      end
    end

    // Releases may come from the next cycle on
    foreach (new_read_tokens[i]) read_tokens.push_back(new_read_tokens[i]);
    foreach (new_write_tokens[i]) write_tokens.push_back(new_write_tokens[i]);

    @(negedge clk);
    idle_inputs();
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    idle_inputs();
    for (int w = 0; w < NUM_WARPS; w++) begin
      head[w]   = '0;
      second[w] = '0;
      for (int r = 0; r < NUM_REGS; r++) begin
        m_write[w][r] = 1'b0;
        m_reads[w][r] = 0;
      end
    end
    read_tokens.delete();
    write_tokens.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Directed: sources equal to each other and to the destination share one
  // entry, and the shared entry frees only after every release
  task automatic directed_shared_entry();
    head[0] = make_uop(5, 5, 5, 7);
    check_outputs();
    expect_blocked("shared alloc head", head_blocked[0], 1'b0);
    set_issue(0);
    commit();

    // Two entries used, so four more fit beside a four-operand head
    head[0]   = make_uop(1, 2, 3, 4);
    second[0] = make_uop(8, 9, 10, ABSENT);
    check_outputs();
    expect_blocked("four after sharing", head_blocked[0], 1'b0);
    expect_blocked("seven after sharing", second_blocked[0], 1'b1);
    second[0] = make_uop(8, 9, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("six after sharing", second_blocked[0], 1'b0);
    head[0] = make_uop(5, ABSENT, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("WAW on shared entry", head_blocked[0], 1'b1);
    commit();

    // Both reads of R5 in one cycle, R5 still waits for its write
    head[0] = make_uop(ABSENT, 5, ABSENT, ABSENT);
    release_read(3, 0, 5);
    release_read(17, 0, 5);
    release_read(9, 0, 7);
    seen_multi_release++;
    check_outputs();
    expect_blocked("RAW before write release", head_blocked[0], 1'b1);
    commit();

    head[0] = make_uop(5, ABSENT, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("WAW after read releases", head_blocked[0], 1'b1);
    release_write(0, 5);
    check_outputs();
    expect_blocked("WAW with write release", head_blocked[0], 1'b0);
    commit();

    head[0]   = make_uop(0, 1, 2, 3);
    second[0] = make_uop(4, 5, 6, 7);
    check_outputs();
    expect_blocked("empty again", second_blocked[0], 1'b0);
    commit();
  endtask

  // Directed: one entry allocated, read-released and write-released in the
  // same cycle
  task automatic directed_same_entry();
    head[1] = make_uop(3, 3, ABSENT, ABSENT);
    check_outputs();
    set_issue(1);
    commit();

    head[1] = make_uop(ABSENT, 3, 3, ABSENT);
    check_outputs();
    expect_blocked("RAW on R3", head_blocked[1], 1'b1);
    seen_raw++;
    release_read(0, 1, 3);
    release_write(1, 3);
    check_outputs();
    expect_blocked("RAW cleared by release", head_blocked[1], 1'b0);
    set_issue(1);
    commit();

    // Two reads remain on R3
    head[1] = make_uop(3, ABSENT, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("WAR on R3", head_blocked[1], 1'b1);
    seen_war++;
    head[1] = make_uop(9, 3, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("read of R3", head_blocked[1], 1'b0);
    release_read(5, 1, 3);
    commit();

    head[1] = make_uop(3, ABSENT, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("WAR on R3 with one read", head_blocked[1], 1'b1);
    release_read(21, 1, 3);
    commit();

    check_outputs();
    expect_blocked("R3 free", head_blocked[1], 1'b0);
    commit();
  endtask

  // Directed: a full scoreboard blocks every head that needs an entry, and
  // a write release in the same cycle frees one
  task automatic directed_full();
    head[2] = make_uop(0, 1, 2, 3);
    check_outputs();
    set_issue(2);
    commit();
    head[2] = make_uop(4, 5, 6, 7);
    check_outputs();
    expect_blocked("second four", head_blocked[2], 1'b0);
    set_issue(2);
    commit();

    head[2] = make_uop(ABSENT, 20, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("full", head_blocked[2], 1'b1);
    seen_full_block++;
    head[2] = make_uop(ABSENT, 1, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("full, matching register", head_blocked[2], 1'b1);
    head[2] = make_uop(ABSENT, ABSENT, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("full, no operand", head_blocked[2], 1'b0);
    commit();

    // The write of R0 releases now and the head takes its entry at once
    head[2]   = make_uop(21, ABSENT, ABSENT, ABSENT);
    second[2] = make_uop(ABSENT, ABSENT, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("full before release", head_blocked[2], 1'b1);
    release_write(2, 0);
    check_outputs();
    expect_blocked("full with same-cycle release", head_blocked[2], 1'b0);
    seen_same_cycle_clear++;
    set_issue(2);
    commit();

    head[2] = make_uop(ABSENT, 22, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("full again", head_blocked[2], 1'b1);
    head[2] = make_uop(ABSENT, 21, ABSENT, ABSENT);
    check_outputs();
    expect_blocked("RAW on the new entry", head_blocked[2], 1'b1);
    commit();

    // Launch empties the warp
    clear[2] = 1'b1;
    check_outputs();
    commit();
    head[2]   = make_uop(30, 31, 32, 33);
    second[2] = make_uop(34, 35, 36, 37);
    check_outputs();
    expect_blocked("cleared", second_blocked[2], 1'b0);
    commit();
  endtask

  // Random traffic over every warp
  task automatic random_cycle();
    int idx;
    int candidates[$];
    int w;
    int reads_now;

    for (int i = 0; i < NUM_WARPS; i++) begin
      if ($urandom_range(1) == 0) head[i] = random_uop();
      if ($urandom_range(1) == 0) second[i] = random_uop();
    end

    // Read releases, several on one register at times
    for (int i = 0; i < NUM_READ_RELEASES; i++) begin
      if ((read_tokens.size() > 0) && ($urandom_range(99) < 25)) begin
        idx = $urandom_range(read_tokens.size() - 1);
        read_release[i] = '{
            valid: 1'b1,
            warp: WARP_W'(read_tokens[idx].warp),
            reg_num: REG_W'(read_tokens[idx].reg_num)
        };
        read_tokens.delete(idx);
      end
    end
    for (int i = 0; i < NUM_READ_RELEASES; i++) begin
      for (int j = i + 1; j < NUM_READ_RELEASES; j++) begin
        if (read_release[i].valid && (read_release[i] == read_release[j])) seen_multi_release++;
      end
    end

    if ((write_tokens.size() > 0) && ($urandom_range(99) < 45)) begin
      idx = $urandom_range(write_tokens.size() - 1);
      write_release = '{
          valid: 1'b1,
          warp: WARP_W'(write_tokens[idx].warp),
          reg_num: REG_W'(write_tokens[idx].reg_num)
      };
      write_tokens.delete(idx);
    end

    if ($urandom_range(199) == 0) clear[$urandom_range(NUM_WARPS-1)] = 1'b1;

    check_outputs();

    // Issue one unblocked head while the collectors could hold its reads
    reads_now = outstanding_reads();
    for (int i = 0; i < NUM_WARPS; i++) begin
      if (!exp_head_blocked[i] && !clear[i] && (reads_now + need(
              head[i]
          ) - int'(head[i].dst.read) <= NUM_READ_RELEASES)) begin
        candidates.push_back(i);
      end
    end
    if ((candidates.size() > 0) && ($urandom_range(99) < 80)) begin
      w = candidates[$urandom_range(candidates.size()-1)];
      set_issue(w);
    end
    commit();
  endtask

  always @(posedge clk) check.watchdog(int'(cycle), MAX_CYCLES);

  initial begin
    int seed;
    seed  = seed_random();
    cycle = 0;

    reset_all();
    @(negedge clk);
    directed_shared_entry();
    directed_same_entry();
    directed_full();

    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      random_cycle();
      if (i == RANDOM_CYCLES / 2) begin
        reset_all();
        @(negedge clk);
      end
    end

    $display(
        "tb_scoreboard: %0d issues, %0d full blocks, %0d shared allocations, %0d repeated releases",
        seen_issue, seen_full_block, seen_shared_alloc, seen_multi_release);
    check.require("head blocked by a full scoreboard", seen_full_block);
    check.require("entry shared by two operands", seen_shared_alloc);
    check.require("register released twice in a cycle", seen_multi_release);
    check.finish();
  end

endmodule
