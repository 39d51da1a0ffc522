// Directed tests of the barrier build

task automatic require_barrier_build();
  if (BUILD != DIV_BARRIER) begin
    fail($sformatf("%s runs only in the barrier build (define CWS_DIV_BARRIER)", test_name));
    end_test();
  end
endtask

// Group masks of one warp in issue order, one entry per change of mask
longint group_log_cycle[$];
lanes_t group_log_mask[$];

task automatic record_groups(int w);
  fork
    begin
      lanes_t last = '0;
      forever begin
        @(posedge clk);
        if (trace_valid === 1'b1 && int'(trace.warp) == w && trace.mask != last) begin
          last = trace.mask;
          group_log_mask.push_back(trace.mask);
          group_log_cycle.push_back(cycle);
        end
      end
    end
  join_none
endtask

// Lock holder between two spinning groups
// Threads 0 and 31 spin at one pc and threads 1 and 30 at another until
// thread 15 sets the flag. Thread 15 is elected first (the search after
// thread 1 reaches it) and yields in its hold loop. The search after 15
// elects 30 with 1, after 30 elects 31 with 0, after 31 skips 0 (same pc)
// and elects 1 with 30, and after 1 it reaches 15 again.
localparam lanes_t LOCK_THREADS = 32'hC000_8003;
localparam lanes_t HOLDER = 32'h0000_8000;
localparam lanes_t SPIN_OUTER = 32'h8000_0001;
localparam lanes_t SPIN_INNER = 32'h4000_0002;
localparam int HOLD_ITERATIONS = 40;

function automatic cws_program lock_holder_program(int w);
  cws_builder b = new();
  int unsigned to_spin, to_inner, hold_top, holder_done, outer_done, inner_done;
  int unsigned outer_top, outer_exit, inner_top, inner_exit;
  void'(b.lane(0));
  void'(b.alu(ALU_ADDI, 1, 0, -1, -1, DATA_REGION + w * WARP_STRIDE));
  void'(b.movi(3, DATA_REGION + w * WARP_STRIDE + 32'h800));
  void'(b.movi(4, 0));
  void'(b.store(3, 4));
  void'(b.movi(5, 15));
  void'(b.alu(ALU_XOR, 6, 0, 5));
  // R7 is lane bit 0 XOR lane bit 4, so 1 in threads 1 and 30
  lane_bit(b, 7, 0, 9);
  lane_bit(b, 8, 4, 9);
  void'(b.alu(ALU_XOR, 7, 7, 8));
  void'(b.bssy(0));
  to_spin = b.bra(6, 0);

  // Holder
  void'(b.movi(10, 0));
  void'(b.movi(11, 0));
  void'(b.movi(13, HOLD_ITERATIONS));
  hold_top = b.pc;
  void'(b.alu(ALU_ADDI, 10, 10, -1, -1, 1));
  void'(b.alu(ALU_ADD, 11, 11, 10));
  void'(b.alu(ALU_SLT, 12, 10, 13));
  void'(b.bra(12, hold_top));
  void'(b.movi(9, 1));
  void'(b.store(3, 9));
  holder_done = b.bra(-1, 0);

  // Spinners, split in two groups
  b.patch(to_spin, b.pc);
  to_inner  = b.bra(7, 0);
  outer_top = b.pc;
  void'(b.load(9, 3));
  outer_exit = b.bra(9, 0);
  void'(b.bra(-1, outer_top));
  b.patch(outer_exit, b.pc);
  outer_done = b.bra(-1, 0);
  b.patch(to_inner, b.pc);
  inner_top = b.pc;
  void'(b.load(9, 3));
  inner_exit = b.bra(9, 0);
  void'(b.bra(-1, inner_top));
  b.patch(inner_exit, b.pc);
  inner_done = b.bra(-1, 0);

  b.patch(holder_done, b.pc);
  b.patch(outer_done, b.pc);
  b.patch(inner_done, b.pc);
  void'(b.bsync(0));
  b.dump_and_exit(1, 0, 14);
  return b.prog;
endfunction

task automatic test_barrier_lock_holder();
  lanes_t expected[7] = '{
      LOCK_THREADS,
      SPIN_OUTER | SPIN_INNER,
      HOLDER,
      SPIN_INNER,
      SPIN_OUTER,
      SPIN_INNER,
      HOLDER
  };
  int spinner_runs = 0, longest = 0;
  require_barrier_build();
  start_clean();
  record_groups(0);
  launch(0, lock_holder_program(0), LOCK_THREADS);
  for (int w = 1; w < 4; w++) launch(w, perf_kernel(w, 0, 300));
  final_checks();

  $display("INFO warp 0 groups: %0d, yields %0d, elections %0d", group_log_mask.size(),
           model.warps[0].yields, model.warps[0].elections);
  foreach (expected[i]) begin
    if (i >= group_log_mask.size() || group_log_mask[i] != expected[i]) begin
      fail($sformatf(
           "lock: group %0d of warp 0 is %08h, expected %08h",
           i,
           i < group_log_mask.size() ? group_log_mask[i] : 0,
           expected[i]
           ));
      break;
    end
  end
  // Spinning groups that ran between two runs of the holder
  foreach (group_log_mask[i]) begin
    if (group_log_mask[i] == HOLDER) spinner_runs = 0;
    else if ((group_log_mask[i] & ~(SPIN_OUTER | SPIN_INNER)) == '0) spinner_runs++;
    if (spinner_runs > longest) longest = spinner_runs;
  end
  $display("PERF lock_holder_wait %0d spinning groups target<=%0d %s", longest, NUM_LANES - 1,
           longest <= NUM_LANES - 1 ? "PASS" : "FAIL");
  if (longest > NUM_LANES - 1)
    fail($sformatf("lock: %0d spinning groups ran while the holder was ready", longest));
  if (model.warps[0].yields < 4)
    fail($sformatf("lock: %0d yields in warp 0, the test needs the rotation", model.warps[0].yields
         ));
endtask

// BSSY on a barrier still in use
// Warp 0: the lanes below 16 open barrier 1 and yield after 64 slots, then
// the lanes from 16 up run BSSY 1 and fault. Warp 1 runs BSSY 2 again at a
// loop top with all live members in the group, and warp 2 runs BSSY 3 again
// after the other members of barrier 3 exited. Neither faults.
task automatic test_barrier_bssy_clash();
  cws_builder b;
  int unsigned at, skip, fault_pc;
  cws_region loop;
  require_barrier_build();
  start_clean();

  b = new();
  prologue(b, 0, 8);
  lane_bit(b, 8, 4, 9);
  void'(b.bssy(0));
  at = b.bra(8, 0);
  void'(b.bssy(1));
  for (int i = 0; i < 70; i++) void'(b.alu(ALU_ADD, 10 + i % 4, i % 8, (i + 1) % 8));
  void'(b.bra(-1, b.pc + 1));
  void'(b.bsync(1));
  skip = b.bra(-1, 0);
  b.patch(at, b.pc);
  fault_pc = b.bssy(1);
  void'(b.alu(ALU_ADD, 10, 2, 3));
  void'(b.bsync(1));
  b.patch(skip, b.pc);
  void'(b.bsync(0));
  b.dump_and_exit(1, 0, 14);
  launch(0, b.prog);

  b = new();
  prologue(b, 1, 8);
  void'(b.movi(8, 0));
  loop = b.loop_begin(2);
  void'(b.bssy(2));
  void'(b.alu(ALU_ADDI, 8, 8, -1, -1, 1));
  void'(b.movi(10, 3));
  void'(b.alu(ALU_SLT, 9, 8, 10));
  b.loop_end(loop, 9);
  b.dump_and_exit(1, 0, 12);
  launch(1, b.prog);

  b = new();
  prologue(b, 2, 8);
  lane_bit(b, 8, 0, 9);
  void'(b.bssy(3));
  at = b.bra(8, 0);
  void'(b.bssy(3));
  void'(b.alu(ALU_ADDI, 10, 0, -1, -1, 32'h33));
  void'(b.bsync(3));
  skip = b.bra(-1, 0);
  b.patch(at, b.pc);
  void'(b.exit_op());
  b.patch(skip, b.pc);
  b.dump_and_exit(1, 0, 12);
  launch(2, b.prog);

  final_checks();
  apb_expect(ADDR_FAULT_STATUS, (FAULT_BARRIER_CLASH << 8) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, fault_pc);
  apb_expect(ADDR_FAULT_COUNT, 1);
  if (model.warps[0].yields != 1)
    fail($sformatf("clash: warp 0 yielded %0d times, the test needs one", model.warps[0].yields));
endtask

// EXIT completes a convergence barrier
// Warps 0 and 2: the lanes below 16 park at BSYNC 0 first, and the EXIT of
// the others releases them. Warp 1: the lanes below 16 exit first, and the
// BSYNC of the others releases the barrier without them.
function automatic cws_program exit_bsync_program(int w, bit upper_exit);
  cws_builder b = new();
  int unsigned at, skip;
  prologue(b, w, 8);
  // R8 is 1 in the lanes that exit, from 16 up or below 16
  if (upper_exit) begin
    void'(b.movi(9, 15));
    void'(b.alu(ALU_SLT, 8, 9, 0));
  end else begin
    void'(b.movi(9, 16));
    void'(b.alu(ALU_SLT, 8, 0, 9));
  end
  void'(b.bssy(0));
  at = b.bra(8, 0);
  void'(b.alu(ALU_ADDI, 11, 0, -1, -1, 32'h500 + w));
  void'(b.store(1, 11, 32'h40));
  skip = b.bra(-1, 0);
  b.patch(at, b.pc);
  void'(b.alu(ALU_ADDI, 12, 0, -1, -1, 32'h600 + w));
  void'(b.store(1, 12, 32'h80));
  void'(b.exit_op());
  b.patch(skip, b.pc);
  void'(b.bsync(0));
  void'(b.alu(ALU_ADD, 13, 11, 0));
  b.dump_and_exit(1, 0, 14);
  return b.prog;
endfunction

task automatic test_barrier_exit_bsync();
  require_barrier_build();
  start_clean();
  launch(0, exit_bsync_program(0, 1));
  launch(1, exit_bsync_program(1, 0));
  launch(2, exit_bsync_program(2, 1), 32'h00FF_FF00);
  final_checks();
  for (int w = 0; w < 3; w++)
    $display(
        "INFO warp %0d releases by BSYNC %0d, by EXIT %0d",
        w,
        model.warps[w].releases_by_bsync,
        model.warps[w].releases_by_exit
    );
  if (model.warps[0].releases_by_exit != 1 || model.warps[2].releases_by_exit != 1)
    fail("exit: the EXIT of warps 0 and 2 did not release their parked lanes");
  if (model.warps[1].releases_by_bsync != 1 || model.warps[1].releases_by_exit != 0)
    fail("exit: warp 1 was not released by its BSYNC after the exits");
endtask

// No runnable thread
// Warp 0 is the example of the specification: threads 0 to 3 park at B0,
// then threads 4 to 7 at B1. Warp 1 parks its odd lanes at B0 and sends its
// even lanes to BAR, and the other warp of its CTA, waiting at BAR, is
// released once warp 1 has drained.
task automatic test_barrier_deadlock();
  cws_builder b;
  int unsigned at, fault_pc;
  require_barrier_build();
  start_clean();

  b = new();
  prologue(b, 0, 8);
  void'(b.movi(9, 4));
  void'(b.alu(ALU_SLT, 8, 0, 9));
  void'(b.bssy(0));
  void'(b.bssy(1));
  at = b.bra(8, 0);
  fault_pc = b.bsync(1);
  void'(b.exit_op());
  b.patch(at, b.pc);
  void'(b.bsync(0));
  void'(b.exit_op());
  launch(0, b.prog, 32'h0000_00FF);
  wait_finished();
  wait_idle();
  apb_expect(ADDR_FAULT_STATUS, (FAULT_DEADLOCK << 8) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, fault_pc);
  apb_write(ADDR_FAULT_STATUS, 1);

  lsu_port.hold_warp = 1;
  lsu_port.hold_cycles = 200;
  b = new();
  prologue(b, 1, 8);
  void'(b.store(1, 2, 32'h40));
  lane_bit(b, 8, 0, 9);
  void'(b.bssy(0));
  at = b.bra(8, 0);
  fault_pc = b.bar();
  void'(b.exit_op());
  b.patch(at, b.pc);
  void'(b.bsync(0));
  void'(b.exit_op());
  launch(2, bar_then_work(2, 20), '1, 2, 2);
  launch(1, b.prog, '1, 2, 2);
  final_checks();
  apb_expect(ADDR_FAULT_STATUS, (FAULT_DEADLOCK << 8) | (1 << 4) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, fault_pc);
  apb_expect(ADDR_FAULT_COUNT, 1);
endtask

// Intra-warp spin lock passed through every lane in turn
// The turn word holds the lane that may enter. Each lane spins until it
// reads its own number, adds it to a sum, holds the lock for a loop of 1 to
// 37 iterations and passes the turn on. A spinning group never sees its
// turn change, so the holder runs again only because the spinners yield.
function automatic cws_program spin_lock_program(int w);
  cws_builder b = new();
  int unsigned spin, hold;
  void'(b.lane(0));
  void'(b.alu(ALU_ADDI, 1, 0, -1, -1, DATA_REGION + w * WARP_STRIDE));
  void'(b.movi(3, DATA_REGION + w * WARP_STRIDE + 32'hA00));
  void'(b.movi(4, 0));
  void'(b.store(3, 4));
  void'(b.store(3, 4, 1));
  // R13 = (lane & 3) * 12 + 1 hold iterations
  void'(b.movi(14, 3));
  void'(b.alu(ALU_AND, 13, 0, 14));
  void'(b.movi(14, 12));
  void'(b.movi(15, 1));
  void'(b.fma(13, 13, 14, 15));
  void'(b.bssy(0));
  spin = b.pc;
  void'(b.load(5, 3));
  void'(b.alu(ALU_XOR, 6, 5, 0));
  void'(b.bra(6, spin));
  void'(b.load(7, 3, 1));
  void'(b.alu(ALU_ADD, 7, 7, 5));
  void'(b.store(3, 7, 1));
  void'(b.movi(10, 0));
  hold = b.pc;
  void'(b.alu(ALU_ADDI, 10, 10, -1, -1, 1));
  void'(b.alu(ALU_SLT, 11, 10, 13));
  void'(b.bra(11, hold));
  void'(b.alu(ALU_ADDI, 5, 5, -1, -1, 1));
  void'(b.store(3, 5));
  void'(b.bsync(0));
  void'(b.load(8, 3, 1));
  b.dump_and_exit(1, 0, 16);
  return b.prog;
endfunction

task automatic test_barrier_spin_lock();
  require_barrier_build();
  lsu_port.lat_min = 1;
  lsu_port.lat_max = 12;
  start_clean();
  for (int w = 0; w < 4; w++) launch(w, spin_lock_program(w));
  final_checks();
  for (int w = 0; w < 4; w++) begin
    word_t sum = lsu_port.mem_read(DATA_REGION + w * WARP_STRIDE + 32'hA01);
    $display("INFO warp %0d: sum %0d, yields %0d, elections %0d", w, sum, model.warps[w].yields,
             model.warps[w].elections);
    if (sum != NUM_LANES * (NUM_LANES - 1) / 2)
      fail($sformatf("spin lock: warp %0d sum %0d, every lane should add its number once", w, sum));
    if (model.warps[w].yields == 0) fail($sformatf("spin lock: warp %0d never yielded", w));
  end
endtask

// Launches with an empty mask
// A warp with no live thread sends EXIT at its first control micro-op,
// whatever it is. The one that stops at BAR is in a CTA of two, so the
// other warp's BAR releases once the empty warp has exited.
task automatic test_barrier_empty_mask();
  cws_builder  b;
  int unsigned ctrl_ops[3] = '{CTRL_BSSY, CTRL_BAR, CTRL_BRA};
  require_barrier_build();
  start_clean();
  launch(3, bar_then_work(3, 20), '1, 1, 2);
  for (int w = 0; w < 3; w++) begin
    b = new();
    prologue(b, w, 8);
    void'(b.store(1, 2, 32'h40));
    void'(b.ctrl(ctrl_ops[w], -1, b.pc + 2, 0));
    void'(b.alu(ALU_ADD, 8, 2, 3));
    void'(b.alu(ALU_ADD, 9, 2, 3));
    b.dump_and_exit(1, 0, 10);
    launch(w, b.prog, '0, w == 1 ? 1 : w, w == 1 ? 2 : 1);
  end
  final_checks();
endtask

// EXIT completes the warp's CTA arrival after a held store
// Warp 0 splits on lane bit 0. The odd lanes run first, because the election
// after thread 0 picks thread 1, and wait at BAR. Then the even lanes store
// to the shared words and exit, which completes the arrival while the store
// is still held in the LSU. Warp 1 of the same CTA waits at BAR, then loads
// the shared words and stores what it read. Warp 1 reads the stored values
// only if the EXIT waited for the store's completion.
localparam logic [31:0] SHARED_WORDS = DATA_REGION + 32'h800;
localparam int EXIT_STORE_HOLD = 300;

// Port-level cycles of the exchange
longint exit_store_taken;
longint exit_store_done;
longint exit_issue;
longint reader_bar_issue;
longint reader_release;
longint reader_load_taken;
event_t writer_release;
longint writer_release_cycle;

task automatic watch_exit_arrival(int writer, int reader, int unsigned exit_pc,
                                  int unsigned reader_bar_pc);
  exit_store_taken = -1;
  exit_store_done = -1;
  exit_issue = -1;
  reader_bar_issue = -1;
  reader_release = -1;
  reader_load_taken = -1;
  writer_release = '0;
  writer_release_cycle = -1;
  fork
    forever begin
      @(posedge clk);
      if (lsu_valid === 1'b1 && lsu_ready && int'(lsu_disp.warp) == writer && exit_store_taken < 0)
        exit_store_taken = cycle;
      if (lsu_result_valid && lsu_result_ready === 1'b1 && int'(lsu_result.warp) == writer
          && exit_store_done < 0)
        exit_store_done = cycle;
      if (trace_valid === 1'b1 && int'(trace.warp) == writer && trace.pc == exit_pc)
        exit_issue = cycle;
      if (trace_valid === 1'b1 && int'(trace.warp) == reader && trace.pc == reader_bar_pc)
        reader_bar_issue = cycle;
      if (lsu_valid === 1'b1 && lsu_ready && int'(lsu_disp.warp) == reader
          && int'(lsu_disp.opcode) == LSU_LD && reader_load_taken < 0)
        reader_load_taken = cycle;

      if (event_valid === 1'b1 && event_out.kind == EVT_RESUME) begin
        if (int'(event_out.warp) == reader && reader_release < 0) reader_release = cycle;
        if (int'(event_out.warp) == writer && exit_issue >= 0 && writer_release_cycle < 0) begin
          writer_release = event_out;
          writer_release_cycle = cycle;
        end
      end
    end
  join_none
endtask

function automatic cws_program exit_writer_program(int w, output int unsigned bar_pc,
                                                   output int unsigned exit_pc);
  cws_builder b = new();
  cws_region  split;
  prologue(b, w, 8);
  void'(b.alu(ALU_ADDI, 3, 0, -1, -1, SHARED_WORDS));
  lane_bit(b, 8, 0, 9);
  split = b.if_begin(8, 0);

  // Even lanes
  void'(b.alu(ALU_ADDI, 10, 0, -1, -1, 32'h7A00));
  void'(b.store(3, 10));
  exit_pc = b.exit_op();

  // Odd lanes
  b.if_else(split);
  bar_pc = b.bar();
  b.if_end(split);
  b.dump_and_exit(1, 0, 10);
  return b.prog;
endfunction

// Lane l reads the word that even lane l & ~1 stored
function automatic cws_program exit_reader_program(int w, output int unsigned bar_pc);
  cws_builder b = new();
  prologue(b, w, 8);
  void'(b.movi(9, 32'hFFFF_FFFE));
  void'(b.alu(ALU_AND, 3, 0, 9));
  void'(b.alu(ALU_ADDI, 3, 3, -1, -1, SHARED_WORDS));
  bar_pc = b.bar();
  void'(b.load(10, 3));
  b.dump_and_exit(1, 0, 11);
  return b.prog;
endfunction

task automatic test_barrier_exit_arrival_store();
  int unsigned writer_bar_pc, exit_pc, reader_bar_pc;
  cws_program writer_prog, reader_prog;
  int groups[$];
  require_barrier_build();
  lsu_port.hold_warp = 0;
  lsu_port.hold_cycles = EXIT_STORE_HOLD;
  lsu_port.lat_min = 1;
  lsu_port.lat_max = 10;
  start_clean();

  writer_prog = exit_writer_program(0, writer_bar_pc, exit_pc);
  reader_prog = exit_reader_program(1, reader_bar_pc);
  watch_exit_arrival(0, 1, exit_pc, reader_bar_pc);
  launch(1, reader_prog, '1, 0, 2);
  launch(0, writer_prog, '1, 0, 2);
  final_checks();

  $display("INFO warp 1 at BAR %0d, store taken %0d, EXIT issued %0d, store completion %0d",
           reader_bar_issue, exit_store_taken, exit_issue, exit_store_done);
  $display("INFO warp 1 released %0d, warp 1 load taken %0d, warp 0 released %0d at pc %0d",
           reader_release, reader_load_taken, writer_release_cycle, writer_release.pc);

  // Shape of the test
  if (exit_store_done < 0 || exit_issue < 0 || reader_release < 0 || reader_load_taken < 0) begin
    fail("exit arrival: the store, the EXIT, the release or the load was not seen");
    return;
  end
  if (exit_store_done - exit_store_taken < longint'(EXIT_STORE_HOLD))
    fail($sformatf(
         "exit arrival: the store returned %0d cycles after it was taken, test needs %0d",
         exit_store_done - exit_store_taken,
         EXIT_STORE_HOLD
         ));
  if (reader_bar_issue < 0 || reader_bar_issue > exit_store_done)
    fail("exit arrival: warp 1 reached BAR only after the store returned");
  groups = model.warps[0].arrival_groups;
  if (groups.size() != 1 || groups[0] != 1)
    fail($sformatf("exit arrival: warp 0 arrived with groups %p, test meant one", groups));

  // Release after the store's completion
  if (reader_release <= exit_store_done)
    fail($sformatf(
         "exit arrival: CTA released in cycle %0d, the store completion returned in %0d",
         reader_release,
         exit_store_done
         ));
  if (reader_load_taken <= exit_store_done)
    fail($sformatf(
         "exit arrival: warp 1 load taken in cycle %0d, before the store completion in %0d",
         reader_load_taken,
         exit_store_done
         ));

  // Warp 0 resumes with its BAR group
  if (writer_release.kind != EVT_RESUME || writer_release.pc != writer_bar_pc + 1)
    fail($sformatf(
         "exit arrival: warp 0 resumed at pc %0d after the EXIT, expected %0d",
         writer_release.pc,
         writer_bar_pc + 1
         ));
endtask

string barrier_test_names[] = '{
    "barrier_election_lock_holder",
    "barrier_bssy_clash",
    "barrier_exit_completes_bsync",
    "barrier_deadlock_fault",
    "barrier_spin_lock",
    "barrier_empty_launch_mask",
    "barrier_exit_completes_arrival_store"
};

initial begin
  wait (tests_started);
  if (test_name == "barrier_election_lock_holder") begin
    test_barrier_lock_holder();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_bssy_clash") begin
    test_barrier_bssy_clash();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_exit_completes_bsync") begin
    test_barrier_exit_bsync();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_deadlock_fault") begin
    test_barrier_deadlock();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_spin_lock") begin
    test_barrier_spin_lock();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_empty_launch_mask") begin
    test_barrier_empty_mask();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_exit_completes_arrival_store") begin
    test_barrier_exit_arrival_store();
    end_test();
  end
end
