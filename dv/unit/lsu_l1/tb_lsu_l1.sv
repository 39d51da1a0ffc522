// Unit testbench of the load-store unit's L1 with its MSHRs and fill buffer

module tb_lsu_l1;
  import cws_pkg::*;
  import cws_lsu_pkg::*;
  import cws_l1_ref_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int CYCLES = 120_000;
  localparam int PHASE_CYCLES = 1_500;
  localparam int RESETS = 4;
  localparam int DRAIN_LIMIT = 20_000;
  localparam int HOLD_LIMIT = 5_000;
  localparam int MAX_ERRORS = 20;
  localparam int MAX_LINES_PER_UOP = 3;
  localparam int KEY_W = PMT_W + LINE_ADDR_W;

  typedef enum int {
    COV_HIT,
    COV_MERGE,
    COV_MISS,
    COV_BYPASS,
    COV_STORE,
    COV_WAIT_MSHR,
    COV_WAIT_TARGET,
    COV_WAIT_MEMQ,
    COV_WAIT_FILL,
    COV_INSTALL,
    COV_REPLACE_COPY,
    COV_EVICT,
    COV_FILL_DROPPED,
    COV_STORE_INVALIDATES,
    COV_STORE_STALES,
    COV_CLOSED_LINE_REREAD,
    COV_INVALIDATE_OVER_INSTALL,
    COV_FILL_ERROR,
    COV_FILL_ROOM_LOW,
    COV_FULL_TARGETS,
    COV_ALL_MSHRS_BUSY,
    COV_RESET_IN_FLIGHT,
    NUM_COV
  } cover_e;

  typedef enum int {
    POOL_HOT,
    POOL_SET,
    POOL_WIDE,
    NUM_POOLS
  } pool_e;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit under test
  logic                             l1_enable;
  logic                             invalidate;
  logic                             access_valid;
  logic                             access_ready;
  lsu_line_access_t                 access;
  logic                             memq_capture;
  logic                             memq_push;
  mem_req_t                         memq_req;
  logic                             memq_room;
  logic                             fill_valid;
  logic             [   MSHR_W-1:0] fill_mshr;
  logic                             fill_error;
  logic             [LINE_BITS-1:0] fill_data;
  logic                             fill_room;
  logic                             pass_valid;
  lsu_pass_t                        pass;
  logic                             line_next_valid;
  logic             [    PMT_W-1:0] line_next_entry;
  logic                             line_valid;
  lsu_line_result_t                 line;
  logic             [LINE_BITS-1:0] line_data;
  logic                             event_line_access;
  logic                             event_hit;
  logic                             event_miss;
  logic                             event_merge;
  logic                             event_mshr_full;
  logic                             event_mem_stall;

  cws_lsu_l1 u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_l1_enable        (l1_enable),
      .i_invalidate       (invalidate),
      .i_access_valid     (access_valid),
      .o_access_ready     (access_ready),
      .i_access           (access),
      .o_memq_capture     (memq_capture),
      .o_memq_push        (memq_push),
      .o_memq_req         (memq_req),
      .i_memq_room        (memq_room),
      .i_fill_valid       (fill_valid),
      .i_fill_mshr        (fill_mshr),
      .i_fill_error       (fill_error),
      .i_fill_data        (fill_data),
      .o_fill_room        (fill_room),
      .o_pass_valid       (pass_valid),
      .o_pass             (pass),
      .o_line_next_valid  (line_next_valid),
      .o_line_next_entry  (line_next_entry),
      .o_line_valid       (line_valid),
      .o_line             (line),
      .o_line_data        (line_data),
      .o_event_line_access(event_line_access),
      .o_event_hit        (event_hit),
      .o_event_miss       (event_miss),
      .o_event_merge      (event_merge),
      .o_event_mshr_full  (event_mshr_full),
      .o_event_mem_stall  (event_mem_stall)
  );

  // Checker state
  cws_l1_model model;
  longint      cycle;
  int          covered[NUM_COV];

  // Memory side: a flat memory, performed in push order, answered in any order
  typedef struct {
    int         mshr;
    line_data_t data;
    bit         error;
    longint     due;
  } read_t;

  line_data_t memory   [line_addr_t];
  read_t      reads    [          $];
  bit         read_open[  NUM_MSHRS];

  // Micro-ops in flight, by PMT entry, and their load line accesses
  typedef struct {
    logic [NUM_LANES-1:0] lanes;
    line_data_t           expected;
    bit                   passed;
  } load_t;

  bit entry_busy[PMT_ENTRIES];
  int entry_accesses[PMT_ENTRIES];
  int entry_loads[PMT_ENTRIES];
  load_t loads[logic [KEY_W-1:0]];

  // Stimulus
  lsu_line_access_t todo[$];
  pool_e pool;
  line_addr_t pool_lines[$];
  bit draining;
  bit access_taken;
  bit next_valid_seen;
  int fills_at_start;
  logic [PMT_W-1:0] next_entry_seen;
  int held_cycles;
  int store_percent;
  int bypass_percent;
  int long_percent;
  int room_percent;

  // Helpers

  unit_check check = new("tb_lsu_l1", MAX_ERRORS, MAX_ERRORS);

  function automatic void error(string text);
    check.error(int'(cycle), text);
  endfunction

  function automatic line_data_t random_line();
    return random_bits#(LINE_BITS)::draw();
  endfunction

  function automatic logic [NUM_LANES-1:0] random_lanes();
    return random_bits#(NUM_LANES)::draw();
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_bytes();
    return random_bits#(LINE_BYTES)::draw();
  endfunction

  function automatic line_data_t memory_line(line_addr_t line_addr);
    if (!memory.exists(line_addr)) memory[line_addr] = random_line();
    return memory[line_addr];
  endfunction

  function automatic logic [KEY_W-1:0] key_of(logic [PMT_W-1:0] entry, line_addr_t line_addr);
    return {entry, line_addr};
  endfunction

  // Line pools: a few hot lines, more lines than ways in one set, or many
  // lines over many sets
  function automatic void new_pool();
    line_addr_t base;
    int count;
    pool = pool_e'($urandom_range(NUM_POOLS - 1));
    pool_lines.delete();
    base = line_addr_t'({$urandom, $urandom});
    unique case (pool)
      POOL_HOT: begin
        count = $urandom_range(4, 1);
        for (int i = 0; i < count; i++) pool_lines.push_back(base + line_addr_t'(i * L1_SETS));
      end
      POOL_SET: begin
        count = L1_WAYS + $urandom_range(L1_WAYS + 2, 1);
        for (int i = 0; i < count; i++) pool_lines.push_back(base + line_addr_t'(i * L1_SETS));
      end
      default: begin
        count = NUM_MSHRS + $urandom_range(2 * NUM_MSHRS);
        for (int i = 0; i < count; i++) begin
          line_addr_t candidate = base + line_addr_t'($urandom_range(4 * L1_SETS));
          bit seen = 1'b0;
          foreach (pool_lines[j]) seen |= (pool_lines[j] == candidate);
          if (!seen) pool_lines.push_back(candidate);
        end
      end
    endcase
    store_percent  = $urandom_range(40, 5);
    bypass_percent = $urandom_range(15);
    long_percent   = $urandom_range(50);
    room_percent   = $urandom_range(100, 60);
    // Many lines with slow answers keep every MSHR busy
    if (pool == POOL_WIDE) long_percent = $urandom_range(90, 40);
  endfunction

  // A micro-op of one to three line accesses, its lanes spread over them
  function automatic void new_uop(int entry);
    lsu_op_t                    op;
    int                         lines;
    line_addr_t                 chosen      [                $];
    logic       [NUM_LANES-1:0] lanes;
    logic       [NUM_LANES-1:0] part        [MAX_LINES_PER_UOP];
    line_addr_t                 access_lines[                $];
    logic       [NUM_LANES-1:0] access_lanes[                $];
    int                         pick;
    bit                         seen;

    op = '0;
    op.valid = 1'b1;
    op.size = SIZE_32;
    pick = $urandom_range(99);
    if (pick < store_percent) op.store = 1'b1;
    else if (pick < store_percent + bypass_percent) op.bypass = 1'b1;

    lines = ($urandom_range(3) == 0) ? $urandom_range(MAX_LINES_PER_UOP, 2) : 1;
    if (lines > pool_lines.size()) lines = pool_lines.size();
    while (chosen.size() < lines) begin
      line_addr_t candidate = pool_lines[$urandom_range(pool_lines.size()-1)];
      seen = 1'b0;
      foreach (chosen[i]) seen |= (chosen[i] == candidate);
      if (!seen) chosen.push_back(candidate);
    end

    lanes = random_lanes();
    if (lanes == '0) lanes[$urandom_range(NUM_LANES-1)] = 1'b1;
    for (int i = 0; i < MAX_LINES_PER_UOP; i++) part[i] = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (lanes[l]) part[$urandom_range(lines-1)][l] = 1'b1;
    end
    for (int i = 0; i < lines; i++) begin
      if (part[i] != '0) begin
        access_lines.push_back(chosen[i]);
        access_lanes.push_back(part[i]);
      end
    end

    entry_busy[entry] = 1'b1;
    entry_accesses[entry] = access_lines.size();
    entry_loads[entry] = op.store ? 0 : access_lines.size();
    foreach (access_lines[i]) begin
      lsu_line_access_t acc;
      acc = '0;
      acc.entry = PMT_W'(entry);
      acc.op = op;
      acc.last = (i == access_lines.size() - 1);
      acc.lanes = access_lanes[i];
      acc.line = access_lines[i];
      if (op.store) begin
        acc.byte_en = random_bytes();
        acc.data = random_line();
      end else begin
        load_t load;
        load.lanes = access_lanes[i];
        load.expected = '0;
        load.passed = 1'b0;
        loads[key_of(PMT_W'(entry), access_lines[i])] = load;
      end
      todo.push_back(acc);
    end
  endfunction

  function automatic int free_entry();
    int found = -1;
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      if (!entry_busy[e] && (found < 0 || $urandom_range(1) == 0)) found = e;
    end
    return found;
  endfunction

  function automatic void release_entry(int entry);
    if (entry_busy[entry] && (entry_accesses[entry] == 0) && (entry_loads[entry] == 0)) begin
      entry_busy[entry] = 1'b0;
    end
  endfunction

  function automatic void drop_all();
    todo.delete();
    reads.delete();
    loads.delete();
    for (int e = 0; e < PMT_ENTRIES; e++) entry_busy[e] = 1'b0;
    for (int m = 0; m < NUM_MSHRS; m++) read_open[m] = 1'b0;
    held_cycles = 0;
    next_valid_seen = 1'b0;
    model.reset();
  endfunction

  function automatic bit idle();
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      if (entry_busy[e]) return 1'b0;
    end
    return (todo.size() == 0) && (!access_valid || access_taken);
  endfunction

  // Inputs of the coming cycle, driven just after the edge

  task automatic drive(bit in_reset);
    rst_n <= !in_reset;
    fill_valid <= 1'b0;
    fill_mshr <= '0;
    fill_error <= 1'b0;
    fill_data <= '0;
    invalidate <= 1'b0;
    memq_room <= ($urandom_range(99) < room_percent);

    if (in_reset) begin
      access_valid <= 1'b0;
      access_taken = 1'b0;
      return;
    end

    if ($urandom_range(2999) == 0) l1_enable <= !l1_enable;
    if (!l1_enable && $urandom_range(299) == 0) l1_enable <= 1'b1;
    if ($urandom_range(699) == 0) invalidate <= 1'b1;

    // Access: the current one stays until A3 takes it
    if (access_taken) access_valid <= 1'b0;
    if (!access_valid || access_taken) begin
      if (todo.size() == 0 && !draining) begin
        int entry = free_entry();
        if (entry >= 0 && $urandom_range(9) != 0) new_uop(entry);
      end
      if (todo.size() > 0 && $urandom_range(7) != 0) begin
        access_valid <= 1'b1;
        access <= todo.pop_front();
      end
    end
    access_taken = 1'b0;

    // Fill: one due read, chosen at random, when the buffer has room
    if (fill_room) begin
      int due[$];
      foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        int pick = due[$urandom_range(due.size()-1)];
        fill_valid <= 1'b1;
        fill_mshr  <= MSHR_W'(reads[pick].mshr);
        fill_error <= reads[pick].error;
        fill_data  <= reads[pick].error ? random_line() : reads[pick].data;
      end
    end else if (reads.size() > 0) begin
      covered[COV_FILL_ROOM_LOW]++;
    end
  endtask

  // Checks of the cycle, made before the edge against the model

  function automatic void compare(outputs_t exp);
    if (access_ready !== exp.access_ready)
      error($sformatf("access ready %b, expected %b", access_ready, exp.access_ready));
    if (fill_room !== exp.fill_room)
      error($sformatf("fill room %b, expected %b", fill_room, exp.fill_room));
    if (memq_push && !memq_capture) error("memory queue push without a capture");
    if (memq_capture !== (access_valid && (fills_at_start == 0))) begin
      error($sformatf(
            "memory queue capture %b with an access %b and %0d fills waiting",
            memq_capture,
            access_valid,
            fills_at_start
            ));
    end
    if (memq_push !== exp.memq_push) begin
      error($sformatf("memory queue push %b, expected %b", memq_push, exp.memq_push));
    end else if (exp.memq_push && (memq_req !== exp.memq_req)) begin
      error($sformatf(
            "memory request write %b id %0d line %h, expected write %b id %0d line %h (or its bytes differ)",
            memq_req.write,
            memq_req.id,
            memq_req.line,
            exp.memq_req.write,
            exp.memq_req.id,
            exp.memq_req.line
            ));
    end
    if (pass_valid !== exp.pass_valid) begin
      error($sformatf("pass %b, expected %b", pass_valid, exp.pass_valid));
    end else if (exp.pass_valid && (pass !== exp.pass)) begin
      error($sformatf(
            "pass entry %0d line %h, expected entry %0d line %h",
            pass.entry,
            pass.line,
            exp.pass.entry,
            exp.pass.line
            ));
    end
    if (line_valid !== exp.line_valid) begin
      error($sformatf("A5 line %b, expected %b", line_valid, exp.line_valid));
    end else if (exp.line_valid) begin
      if (line !== exp.line) begin
        error($sformatf(
              "A5 entry %0d line %h lanes %h error %b, expected entry %0d line %h lanes %h error %b",
              line.entry,
              line.line,
              line.lanes,
              line.error,
              exp.line.entry,
              exp.line.line,
              exp.line.lanes,
              exp.line.error
              ));
      end else if (!exp.line.error && (line_data !== exp.line_data)) begin
        error($sformatf("A5 data of entry %0d line %h differs from the model", line.entry, line.line
              ));
      end
    end
    if ({event_line_access, event_hit, event_miss, event_merge, event_mshr_full, event_mem_stall}
        !== {exp.event_line_access, exp.event_hit, exp.event_miss, exp.event_merge, exp.event_mshr_full,
             exp.event_mem_stall}) begin
      error($sformatf(
            "events %b%b%b%b%b%b, expected %b%b%b%b%b%b",
            event_line_access,
            event_hit,
            event_miss,
            event_merge,
            event_mshr_full,
            event_mem_stall,
            exp.event_line_access,
            exp.event_hit,
            exp.event_miss,
            exp.event_merge,
            exp.event_mshr_full,
            exp.event_mem_stall
            ));
    end
  endfunction

  // What the cycle did to the memory side and the micro-ops, from the
  // unit's own outputs
  function automatic void observe();
    // Memory queue
    if (memq_push) begin
      if (memq_req.write) begin
        line_data_t old = memory_line(memq_req.line);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (memq_req.byte_en[b]) old[8*b+:8] = memq_req.data[8*b+:8];
        end
        memory[memq_req.line] = old;
      end else begin
        read_t read;
        int latency;
        int mshr = int'(memq_req.id);
        if (mshr >= NUM_MSHRS) begin
          error($sformatf("read id %0d is no MSHR", mshr));
        end else begin
          if (read_open[mshr]) error($sformatf("second read open for MSHR %0d", mshr));
          read_open[mshr] = 1'b1;
          read.mshr = mshr;
          read.data = memory_line(memq_req.line);
          read.error = ($urandom_range(39) == 0);
          latency = ($urandom_range(99) < long_percent) ? int'($urandom_range(120, 20)) :
              int'($urandom_range(8, 1));
          read.due = cycle + longint'(latency);
          reads.push_back(read);
        end
      end
    end

    // Fill taken
    if (fill_valid) begin
      foreach (reads[i]) begin
        if (reads[i].mshr == int'(fill_mshr)) begin
          if (reads[i].error) covered[COV_FILL_ERROR]++;
          read_open[reads[i].mshr] = 1'b0;
          reads.delete(i);
          break;
        end
      end
    end

    // Access taken at A3
    if (access_valid && access_ready) begin
      int entry = int'(access.entry);
      held_cycles  = 0;
      access_taken = 1'b1;
      entry_accesses[entry]--;
      if (!access.op.store) begin
        logic [KEY_W-1:0] key = key_of(access.entry, access.line);
        if (!loads.exists(key)) begin
          error($sformatf("access of entry %0d line %h unknown", entry, access.line));
        end else begin
          // The line as every store before this access left it
          loads[key].expected = memory_line(access.line);
          loads[key].passed   = 1'b1;
        end
      end
      release_entry(entry);
    end else if (access_valid) begin
      held_cycles++;
      if (held_cycles > HOLD_LIMIT) begin
        error($sformatf("access of entry %0d held at A3 for %0d cycles", access.entry, HOLD_LIMIT));
        check.finish();
      end
    end

    // A4 announces the entry of the next cycle's A5 output
    if (line_valid !== next_valid_seen || (line_valid && line.entry !== next_entry_seen)) begin
      error($sformatf(
            "A5 output %b for entry %0d, announced %b for entry %0d",
            line_valid,
            line.entry,
            next_valid_seen,
            next_entry_seen
            ));
    end
    next_valid_seen = line_next_valid;
    next_entry_seen = line_next_entry;

    // A5 output: exactly one for each load line access
    if (line_valid) begin
      logic [KEY_W-1:0] key = key_of(line.entry, line.line);
      int entry = int'(line.entry);
      if (!loads.exists(key)) begin
        error($sformatf("A5 output for entry %0d line %h that waits for none", entry, line.line));
      end else begin
        if (!loads[key].passed)
          error($sformatf("A5 output for entry %0d line %h before A3", entry, line.line));
        if (line.lanes !== loads[key].lanes)
          error($sformatf("A5 lanes of entry %0d differ", entry));
        if (!line.error && (line_data !== loads[key].expected)) begin
          error($sformatf(
                "entry %0d line %h returned data other than the latest stores", entry, line.line));
        end
        loads.delete(key);
        entry_loads[entry]--;
        release_entry(entry);
      end
    end
  endfunction

  function automatic void count_cover(a3_info_t info);
    int busy = 0;
    unique case (info.action)
      A3_HIT: covered[COV_HIT]++;
      A3_MERGE: covered[COV_MERGE]++;
      A3_MISS: covered[COV_MISS]++;
      A3_BYPASS: covered[COV_BYPASS]++;
      A3_STORE: covered[COV_STORE]++;
      A3_WAIT_MSHR: covered[COV_WAIT_MSHR]++;
      A3_WAIT_TARGET: covered[COV_WAIT_TARGET]++;
      A3_WAIT_MEMQ: covered[COV_WAIT_MEMQ]++;
      A3_WAIT_FILL: covered[COV_WAIT_FILL]++;
      default: ;
    endcase
    if (info.installed) covered[COV_INSTALL]++;
    if (info.replaced_copy) covered[COV_REPLACE_COPY]++;
    if (info.evicted) covered[COV_EVICT]++;
    if (info.fill_dropped) covered[COV_FILL_DROPPED]++;
    if (info.store_invalidated) covered[COV_STORE_INVALIDATES]++;
    if (info.store_staled) covered[COV_STORE_STALES]++;
    if (info.closed_line_reread) covered[COV_CLOSED_LINE_REREAD]++;
    if (info.invalidate_over_install) covered[COV_INVALIDATE_OVER_INSTALL]++;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      busy += int'(model.mshr_live[m]);
      if (model.mshr_live[m] && model.mshr_count[m] == MSHR_TARGETS) covered[COV_FULL_TARGETS]++;
    end
    if (busy == NUM_MSHRS) covered[COV_ALL_MSHRS_BUSY]++;
  endfunction

  task automatic run_cycle(bit in_reset);
    inputs_t  in;
    outputs_t exp;
    drive(in_reset);
    #3;
    if (in_reset) begin
      if (!idle() || reads.size() > 0) covered[COV_RESET_IN_FLIGHT]++;
      drop_all();
    end else begin
      in.l1_enable = l1_enable;
      in.invalidate = invalidate;
      in.access_valid = access_valid;
      in.access = access;
      in.memq_room = memq_room;
      in.fill_valid = fill_valid;
      in.fill_mshr = int'(fill_mshr);
      in.fill_error = fill_error;
      in.fill_data = fill_data;
      fills_at_start = model.fill_mshr.size();
      model.cycle(in, exp);
      compare(exp);
      count_cover(model.info);
      observe();
    end
    @(posedge clk);
    #1;
    cycle++;
  endtask

  initial begin
    automatic int seed;
    automatic int cycles = CYCLES;
    automatic longint reset_at[$];
    automatic longint drain_start;

    cycle = 0;
    draining = 1'b0;
    access_taken = 1'b0;
    held_cycles = 0;
    seed = seed_random();
    $display("seed %0d", seed);
    void'($value$plusargs("cycles=%d", cycles));
    model = new();
    for (int i = 0; i < RESETS; i++)
    reset_at.push_back(longint'($urandom_range(cycles - 100, 100)));

    l1_enable <= 1'b1;
    access_valid <= 1'b0;
    access <= '0;
    new_pool();
    repeat (3) run_cycle(1'b1);

    while (cycle < longint'(cycles)) begin
      automatic bit in_reset = 1'b0;
      foreach (reset_at[i]) in_reset |= (cycle >= reset_at[i]) && (cycle < reset_at[i] + 2);
      if (cycle % longint'(PHASE_CYCLES) == 0) new_pool();
      run_cycle(in_reset);
    end

    // Drain: every access and every read must finish
    draining = 1'b1;
    room_percent = 100;
    drain_start = cycle;
    while (!idle() || reads.size() > 0) begin
      if (cycle - drain_start > longint'(DRAIN_LIMIT)) begin
        error(
            $sformatf(
            "%0d load accesses and %0d reads still open after the drain", loads.size(), reads.size()
            ));
        break;
      end
      run_cycle(1'b0);
    end

    for (int c = 0; c < NUM_COV; c++) begin
      automatic cover_e point = cover_e'(c);
      $display("cover %s %0d", point.name(), covered[c]);
      // With no more micro-ops than targets, or no more MSHRs than fill
      // buffer entries, a full target list or a full fill buffer cannot occur.
      if ((point == COV_WAIT_TARGET) && (PMT_ENTRIES <= MSHR_TARGETS)) continue;
      if ((point == COV_FILL_ROOM_LOW) && (NUM_MSHRS <= FILL_ENTRIES)) continue;
      if (covered[c] == 0) error($sformatf("cover point %s never reached", point.name()));
    end
    check.finish();
  end

endmodule
