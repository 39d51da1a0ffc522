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

// Overlapping regroups of several warps
// Every warp of one CTA waits at a BAR whose next micro-op is a divergent
// BRA, so after the release the warps' regroups follow each other within a
// few cycles.

// Launch plan of a test, for the model run below
cws_program plan_prog[NUM_WARPS][$];
lanes_t plan_mask[NUM_WARPS][$];
int plan_cta[NUM_WARPS][$];
int plan_cta_warps[NUM_WARPS][$];

function automatic void plan_clear();
  for (int w = 0; w < NUM_WARPS; w++) begin
    plan_prog[w].delete();
    plan_mask[w].delete();
    plan_cta[w].delete();
    plan_cta_warps[w].delete();
  end
endfunction

task automatic plan_launch(int w, cws_program p, lanes_t mask = '1, int cta = -1,
                           int cta_warps = 1);
  plan_prog[w].push_back(p);
  plan_mask[w].push_back(mask);
  plan_cta[w].push_back(cta < 0 ? w : cta);
  plan_cta_warps[w].push_back(cta_warps);
  launch(w, p, mask, cta, cta_warps);
endtask

// Issue counts of the planned kernels, from a model that runs them alone
// Each warp's micro-ops and masks depend only on its own history, because
// the warps share data only across a CTA barrier, so a second model that
// steps the warps in turn, one micro-op each, issues the same counts. A
// warp's kernels run one after another, each with its own launch.
function automatic void predict_issues(output longint counts[NUM_WARPS]);
  cws_ref_model alone = new();
  int kernel[NUM_WARPS];
  bit stepped;
  alone.barrier = 1'b1;
  foreach (counts[w]) begin
    counts[w] = 0;
    kernel[w] = 0;
  end
  forever begin
    stepped = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      cws_ref_warp m = alone.warps[w];
      if (m.state == MW_DONE) begin
        counts[w] += m.issue_count;
        m.issue_count = 0;
        m.state = MW_IDLE;
      end
      if (m.state == MW_IDLE && kernel[w] < plan_prog[w].size()) begin
        int k = kernel[w]++;
        void'(alone.launch(
            w, 0, plan_mask[w][k], plan_cta[w][k], plan_cta_warps[w][k], w * 4, 4, plan_prog[w][k]
        ));
      end
      if (m.state != MW_ACTIVE) continue;
      if (!m.prog.has(m.pc)) begin
        fail($sformatf("prediction: warp %0d ran out of its program at pc %0d", w, m.pc));
        m.state = MW_DONE;
        continue;
      end
      void'(alone.step_issue(w, m.pc, m.active, 0));
      m.pending.delete();
      m.expected.delete();
      stepped = 1'b1;
    end
    if (!stepped) break;
  end
  for (int w = 0; w < NUM_WARPS; w++) begin
    if (alone.warps[w].state == MW_WAITING)
      fail($sformatf("prediction: warp %0d waits at its CTA barrier for ever", w));
    counts[w] += alone.warps[w].issue_count;
  end
  while (alone.errors.size() > 0) fail({"prediction: ", alone.errors.pop_front()});
endfunction

// Issue counts of the trace and of the stepping model against the prediction
task automatic check_issue_counts(longint predicted[NUM_WARPS]);
  string counts = "";
  for (int w = 0; w < NUM_WARPS; w++) begin
    counts = {counts, $sformatf(" %0d", trace_count_warp[w])};
    if (trace_count_warp[w] != predicted[w] || model.warps[w].issue_count != predicted[w])
      fail($sformatf(
           "issue count: warp %0d issued %0d micro-ops (model %0d), the kernels alone issue %0d",
           w,
           trace_count_warp[w],
           model.warps[w].issue_count,
           predicted[w]
           ));
  end
  $display("INFO micro-ops issued by warps 0 to %0d:%s", NUM_WARPS - 1, counts);
endtask

// Issue trace and fills of the test, for the timing checks
int trace_log_warp[$];
int unsigned trace_log_pc[$];
longint trace_log_cycle[$];
int fill_log_warp[$];
int unsigned fill_log_pc[$];
longint fill_log_cycle[$];

task automatic record_trace();
  fork
    forever begin
      @(posedge clk);
      if (rst_n && trace_valid === 1'b1) begin
        trace_log_warp.push_back(int'(trace.warp));
        trace_log_pc.push_back(trace.pc);
        trace_log_cycle.push_back(cycle);
      end
      if (rst_n && uop_valid && uop_ready[uop_warp] === 1'b1) begin
        fill_log_warp.push_back(int'(uop_warp));
        fill_log_pc.push_back(uop.pc);
        fill_log_cycle.push_back(cycle);
      end
    end
  join_none
endtask

// Issue cycles of one warp at one pc
function automatic void issues_at(int w, int unsigned pc, ref longint at[$]);
  at.delete();
  foreach (trace_log_warp[i])
  if (trace_log_warp[i] == w && trace_log_pc[i] == pc) at.push_back(trace_log_cycle[i]);
endfunction

// Fill cycles of one warp at one pc
function automatic void fills_at(int w, int unsigned pc, ref longint at[$]);
  at.delete();
  foreach (fill_log_warp[i])
  if (fill_log_warp[i] == w && fill_log_pc[i] == pc) at.push_back(fill_log_cycle[i]);
endfunction

// Random port timing of the seed
task automatic overlap_ports();
  fe.gap_pct = rng.range(0, 25);
  fe.gap_max = rng.range(1, 4);
  sfu_port.lat_max = rng.range(1, 20);
  lsu_port.lat_max = rng.range(1, 30);
  sfu_port.ready_pct = rng.range(60, 100);
  lsu_port.ready_pct = rng.range(60, 100);
endtask

localparam int LOCK_HOLD = 30;

function automatic logic [31:0] lock_word(int w);
  return DATA_REGION + w * WARP_STRIDE + 32'h800;
endfunction

// Two levels of regions and a spin lock after the first BAR, a divergent
// loop after the second
// R8 and R10 split the lanes on bits a and b. The holder runs a loop of
// LOCK_HOLD iterations before it sets the flag, and the other lanes spin on
// the flag, so the two take turns through the 64-slot rotation. The loop
// after the second BAR runs 1 to 8 iterations by lane.
function automatic cws_program overlap_program(int w, int bit_a, int bit_b, int holder,
                                               output int unsigned split_pc,
                                               output int unsigned loop_pc);
  cws_builder b = new();
  int unsigned inner_at, inner_skip, outer_skip, to_spin, hold_top, holder_done;
  int unsigned spin_top, spin_exit;
  prologue(b, w, 8);
  lane_bit(b, 8, bit_a, 9);
  lane_bit(b, 10, bit_b, 9);
  void'(b.movi(3, lock_word(w)));
  void'(b.movi(4, 0));
  void'(b.store(3, 4));
  void'(b.movi(5, holder));
  void'(b.alu(ALU_XOR, 6, 0, 5));
  void'(b.movi(9, 7));
  void'(b.alu(ALU_ADDI, 7, 0, -1, -1, w));
  void'(b.alu(ALU_AND, 7, 7, 9));
  void'(b.alu(ALU_ADDI, 7, 7, -1, -1, 1));
  for (int r = 11; r < 16; r++) void'(b.movi(r, 32'h100 * r + w));
  void'(b.bssy(0));
  void'(b.bssy(1));
  void'(b.bar());

  // First level
  split_pc = b.bra(8, 0);
  void'(b.bssy(2));
  inner_at = b.bra(10, 0);
  void'(b.alu(ALU_ADD, 11, 11, 0));
  void'(b.sfu(SFU_MIX, 12, 11));
  inner_skip = b.bra(-1, 0);
  b.patch(inner_at, b.pc);
  void'(b.alu(ALU_SUB, 11, 11, 0));
  void'(b.store(1, 11, 32'h40));
  b.patch(inner_skip, b.pc);
  void'(b.bsync(2));
  outer_skip = b.bra(-1, 0);
  b.patch(split_pc, b.pc);
  void'(b.bssy(3));
  inner_at = b.bra(10, 0);
  void'(b.load(12, 1, 32'h80));
  void'(b.alu(ALU_XOR, 13, 12, 0));
  inner_skip = b.bra(-1, 0);
  b.patch(inner_at, b.pc);
  void'(b.fma(13, 13, 0, 2));
  b.patch(inner_skip, b.pc);
  void'(b.bsync(3));
  b.patch(outer_skip, b.pc);
  void'(b.bsync(1));

  // Spin lock
  void'(b.bssy(4));
  to_spin = b.bra(6, 0);
  void'(b.movi(13, 0));
  void'(b.movi(14, LOCK_HOLD));
  hold_top = b.pc;
  void'(b.alu(ALU_ADDI, 13, 13, -1, -1, 1));
  void'(b.alu(ALU_SLT, 15, 13, 14));
  void'(b.bra(15, hold_top));
  void'(b.movi(9, 1));
  void'(b.store(3, 9));
  holder_done = b.bra(-1, 0);
  b.patch(to_spin, b.pc);
  spin_top = b.pc;
  void'(b.load(9, 3));
  spin_exit = b.bra(9, 0);
  void'(b.bra(-1, spin_top));
  b.patch(spin_exit, b.pc);
  b.patch(holder_done, b.pc);
  void'(b.bsync(4));
  void'(b.bsync(0));

  // Divergent loop
  void'(b.movi(13, 0));
  void'(b.bssy(5));
  void'(b.bar());
  loop_pc = b.pc;
  void'(b.alu(ALU_ADDI, 13, 13, -1, -1, 1));
  void'(b.alu(ALU_ADD, 11, 11, 13));
  void'(b.alu(ALU_SLT, 15, 13, 7));
  void'(b.bra(15, loop_pc));
  void'(b.bsync(5));
  b.dump_and_exit(1, 0, 16);
  return b.prog;
endfunction

// Launch mask of the seed with the holder among its lanes
function automatic lanes_t overlap_mask(int holder);
  lanes_t mask = rng.percent(75) ? '1 : lanes_t'(rng.next());
  mask[holder] = 1'b1;
  return mask;
endfunction

// Spread of the first fill or issue at one pc over the warps
function automatic longint first_spread(int unsigned pc[NUM_WARPS], bit fills);
  longint first = -1, last = -1;
  longint at[$];
  for (int w = 0; w < NUM_WARPS; w++) begin
    if (fills) fills_at(w, pc[w], at);
    else issues_at(w, pc[w], at);
    if (at.size() == 0) return -1;
    if (first < 0 || at[0] < first) first = at[0];
    if (at[0] > last) last = at[0];
  end
  return last - first;
endfunction

localparam int OVERLAP_SPREAD = 32;

task automatic test_barrier_overlap_16();
  int unsigned split_pc[NUM_WARPS], loop_pc[NUM_WARPS];
  longint predicted[NUM_WARPS];
  longint spread, loop_spread;
  require_barrier_build();
  overlap_ports();
  start_clean();
  plan_clear();
  record_trace();
  for (int w = 0; w < NUM_WARPS; w++) begin
    int holder = rng.range(0, NUM_LANES - 1);
    cws_program p = overlap_program(
        w, rng.range(0, 4), rng.range(0, 4), holder, split_pc[w], loop_pc[w]
    );
    plan_launch(w, p, overlap_mask(holder), 0, NUM_WARPS);
  end
  predict_issues(predicted);
  final_checks();
  check_issue_counts(predicted);

  // Shape of the test
  // The front end offers the BRAs as soon as the release lets it. How soon
  // they issue depends on the divergence unit, so the issue spread is only
  // reported.
  spread = first_spread(split_pc, 1);
  loop_spread = first_spread(loop_pc, 1);
  $display("INFO BRA after the first BAR filled over %0d cycles and issued over %0d", spread,
           first_spread(split_pc, 0));
  $display("INFO loop after the second BAR filled over %0d cycles and issued over %0d",
           loop_spread, first_spread(loop_pc, 0));
  if (spread < 0 || spread > OVERLAP_SPREAD || loop_spread < 0 || loop_spread > OVERLAP_SPREAD)
    fail($sformatf(
         "overlap: fills after the releases spread over %0d and %0d cycles, limit %0d",
         spread,
         loop_spread,
         OVERLAP_SPREAD
         ));
  for (int w = 0; w < NUM_WARPS; w++)
    if (model.warps[w].yields == 0 || model.warps[w].releases_by_bsync < 4)
      fail($sformatf(
           "overlap: warp %0d yielded %0d times and released %0d barriers by BSYNC",
           w,
           model.warps[w].yields,
           model.warps[w].releases_by_bsync
           ));
endtask

// Reset in the middle of overlapping regroups
// The reset comes once several warps have a divergent BRA of one burst
// issued at least RESET_AGE cycles before and not yet answered, so their
// control micro-ops are past dispatch. Then the first cycle after reset
// carries a fill and the setup phase of a launch descriptor write, and 16
// warps run new kernels to the end.
localparam int RESET_AGE = 3;

int reset_waiting_warps;
longint reset_waiting_ages;
bit reset_trigger;

task automatic watch_regroups(int unsigned pc[NUM_WARPS], int threshold);
  fork
    begin
      longint issued[NUM_WARPS];
      foreach (issued[w]) issued[w] = -1;
      while (!reset_trigger) begin
        int count = 0;
        longint ages = 0;
        @(posedge clk);
        if (!rst_n) continue;
        if (event_valid === 1'b1) issued[int'(event_out.warp)] = -1;
        if (trace_valid === 1'b1 && trace.pc == pc[int'(trace.warp)])
          issued[int'(trace.warp)] = cycle;
        foreach (issued[w]) begin
          if (issued[w] >= 0 && cycle - issued[w] >= RESET_AGE) begin
            count++;
            ages += cycle - issued[w];
          end
        end
        if (count >= threshold) begin
          reset_waiting_warps = count;
          reset_waiting_ages = ages;
          reset_trigger = 1'b1;
        end
      end
    end
  join_none
endtask

task automatic test_barrier_reset_mid_regroup();
  int unsigned split_pc[NUM_WARPS], loop_pc[NUM_WARPS], target_pc[NUM_WARPS];
  longint predicted[NUM_WARPS];
  int threshold = rng.range(3, 6);
  bit second_burst = rng.percent(50);
  longint start;
  require_barrier_build();
  overlap_ports();
  start_clean();
  for (int w = 0; w < NUM_WARPS; w++) begin
    int holder = rng.range(0, NUM_LANES - 1);
    launch(w, overlap_program(w, rng.range(0, 4), rng.range(0, 4), holder, split_pc[w], loop_pc[w]),
           '1, 0, NUM_WARPS);
    // The loop's branch back is the fourth micro-op of its body
    target_pc[w] = second_burst ? loop_pc[w] + 3 : split_pc[w];
  end
  reset_trigger = 1'b0;
  watch_regroups(target_pc, threshold);
  start = cycle;
  while (!reset_trigger) begin
    @(negedge clk);
    if (cycle - start > 50000) begin
      fail($sformatf(
           "reset: never %0d warps with a BRA of burst %0d waiting", threshold, second_burst + 1));
      end_test();
    end
  end

  // Reset, with the models
  force_fill = 1'b1;
  do_reset(3);
  model.mem = lsu_port.mem;
  model.mem_unknown.delete();
  $display("INFO reset in burst %0d with %0d warps waiting for a regroup, %0d cycles on average",
           second_burst + 1, reset_waiting_warps, reset_waiting_ages / reset_waiting_warps);

  // First cycle after reset
  #1;
  uop_valid = 1'b1;
  uop_warp = '0;
  uop = uop_blank();
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = ADDR_LAUNCH_PC;
  pwdata = 0;
  pstrb = 4'hF;
  if (uop_ready !== '0) fail("reset: o_uop_ready high in the first cycle after reset");
  @(negedge clk);
  force_fill = 1'b0;
  penable <= 1'b1;
  #1;
  if (pready !== 1'b1 || pslverr !== 1'b0)
    fail("reset: the launch descriptor write right after reset was not accepted");
  @(negedge clk);
  psel <= 1'b0;
  penable <= 1'b0;
  apb_expect(ADDR_WARP_STATUS, 0);
  apb_expect(ADDR_FAULT_STATUS, 0);

  // New kernels on every warp
  reset_stats();
  plan_clear();
  for (int w = 0; w < NUM_WARPS; w++) begin
    int holder = rng.range(0, NUM_LANES - 1);
    cws_program p = overlap_program(
        w, rng.range(0, 4), rng.range(0, 4), holder, split_pc[w], loop_pc[w]
    );
    plan_launch(w, p, overlap_mask(holder), 0, NUM_WARPS);
  end
  predict_issues(predicted);
  final_checks();
  check_issue_counts(predicted);
endtask

// Cross-warp cases
// Warps 4 to 15 run rounds of the divergent kernel in CTAs of their own,
// so their regroups are in flight while the warps under test act.
task automatic launch_background(int first, int rounds);
  for (int w = first; w < NUM_WARPS; w++) plan_launch(w, divergent_kernel(w, rounds));
endtask

// Two warps of one CTA meet at CTA barriers in rounds. Each round stores a
// word per lane, waits at a first BAR and loads the other warp's word. The
// release of the first BAR resumes both warps within a few cycles, and the
// second BAR follows it after 0 to 2 micro-ops, so the two warps arrive
// there close together. Every third round each warp reaches the second BAR
// in two groups.
localparam int CTA_ROUNDS = 12;

function automatic cws_program cta_meet_program(int w, int other, bit first,
                                                output int unsigned bar_pc[CTA_ROUNDS]);
  cws_builder b = new();
  int unsigned at, skip;
  prologue(b, w, 8);
  lane_bit(b, 8, w % 5, 9);
  void'(b.alu(ALU_ADDI, 3, 0, -1, -1, DATA_REGION + other * WARP_STRIDE));
  for (int r = 11; r < 16; r++) void'(b.movi(r, r));
  for (int r = 0; r < CTA_ROUNDS; r++) begin
    int pads = first ? r % 3 : (r / 3) % 3;
    void'(b.alu(ALU_ADDI, 11, 0, -1, -1, 32'h1000 * r + w));
    void'(b.store(1, 11, 32'h200 + 32 * r));
    if (r % 3 == 2) void'(b.bssy(1));
    void'(b.bar());
    for (int i = 0; i < pads; i++) void'(b.alu(ALU_ADD, 12 + i, 2, 3));
    if (r % 3 == 2) begin
      at = b.bra(8, 0);
      void'(b.bar());
      skip = b.bra(-1, 0);
      b.patch(at, b.pc);
      bar_pc[r] = b.bar();
      b.patch(skip, b.pc);
      void'(b.bsync(1));
    end else bar_pc[r] = b.bar();
    void'(b.load(14, 3, 32'h200 + 32 * r));
    void'(b.alu(ALU_ADD, 15, 15, 14));
  end
  b.dump_and_exit(1, 0, 16);
  return b.prog;
endfunction

task automatic test_barrier_cross_cta_arrival();
  int unsigned bar_pc[4][CTA_ROUNDS];
  longint predicted[NUM_WARPS];
  int near[3] = '{0, 0, 0};
  require_barrier_build();
  overlap_ports();
  start_clean();
  plan_clear();
  record_trace();
  // Under round-robin the two warps issue within a few cycles of each other
  apb_write(ADDR_POLICY, 1);
  launch_background(4, 1);
  for (int w = 0; w < 4; w++)
    plan_launch(w, cta_meet_program(w, w ^ 1, w % 2 == 0, bar_pc[w]), '1, w & 2, 2);
  predict_issues(predicted);
  final_checks();
  check_issue_counts(predicted);

  // Issue distance of the last BARs of the two warps of each CTA
  for (int c = 0; c < 4; c += 2) begin
    string gaps = "";
    for (int r = 0; r < CTA_ROUNDS; r++) begin
      longint at0[$], at1[$];
      longint gap;
      issues_at(c, bar_pc[c][r], at0);
      issues_at(c + 1, bar_pc[c+1][r], at1);
      if (at0.size() == 0 || at1.size() == 0) begin
        fail($sformatf("cta: round %0d of CTA %0d has no BAR in the trace", r, c));
        continue;
      end
      gap = at1[$] - at0[$];
      if (gap < 0) gap = -gap;
      gaps = {gaps, $sformatf(" %0d", gap)};
      if (gap < 3) near[gap]++;
    end
    $display("INFO CTA %0d: cycles between the two warps' last BARs by round:%s", c, gaps);
  end
  $display("INFO last BARs 1 cycle apart in %0d rounds, 2 cycles apart in %0d", near[1], near[2]);
  if (near[1] == 0)
    fail("cta: no round had the two last BARs in consecutive cycles, the test needs one");
endtask

// Deadlock of one warp while the others regroup
// All warps are in one CTA. After the release of the first BAR one warp runs
// the example of the specification (threads 0 to 3 parked at B0, threads 4
// to 7 at B1) and the others their regions. The others' second BAR then
// releases once the faulted warp has drained.
function automatic cws_program deadlock_after_bar(int w, output int unsigned fault_pc);
  cws_builder  b = new();
  int unsigned at;
  prologue(b, w, 8);
  void'(b.movi(9, 4));
  void'(b.alu(ALU_SLT, 8, 0, 9));
  void'(b.bssy(0));
  void'(b.bssy(1));
  void'(b.bar());
  at = b.bra(8, 0);
  fault_pc = b.bsync(1);
  void'(b.exit_op());
  b.patch(at, b.pc);
  void'(b.bsync(0));
  void'(b.exit_op());
  return b.prog;
endfunction

function automatic bit is_ctrl_at(int w, int unsigned pc);
  uop_t u = model.warps[w].prog.get(pc);
  return u.unit == UNIT_CTRL;
endfunction

task automatic test_barrier_cross_deadlock();
  int unsigned split_pc[NUM_WARPS], loop_pc[NUM_WARPS], fault_pc;
  longint predicted[NUM_WARPS];
  longint at[$];
  int faulting = rng.range(0, NUM_WARPS - 1);
  int near = 0;
  require_barrier_build();
  overlap_ports();
  start_clean();
  plan_clear();
  record_trace();
  for (int w = 0; w < NUM_WARPS; w++) begin
    cws_program p;
    if (w == faulting) begin
      plan_launch(w, deadlock_after_bar(w, fault_pc), 32'h0000_00FF, 0, NUM_WARPS);
      continue;
    end
    p = overlap_program(w, rng.range(0, 4), rng.range(0, 4), rng.range(0, 31), split_pc[w],
                        loop_pc[w]);
    plan_launch(w, p, '1, 0, NUM_WARPS);
  end
  predict_issues(predicted);
  final_checks();
  check_issue_counts(predicted);
  apb_expect(ADDR_FAULT_STATUS, (FAULT_DEADLOCK << 8) | (faulting << 4) | 1, 32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, fault_pc);
  apb_expect(ADDR_FAULT_COUNT, 1);

  // Control micro-ops of other warps issued within 8 cycles of the fault's BSYNC
  issues_at(faulting, fault_pc, at);
  if (at.size() != 1) fail("deadlock: the faulting BSYNC is not in the trace once");
  else
    foreach (trace_log_warp[i])
      if (trace_log_warp[i] != faulting && trace_log_cycle[i] >= at[0] - 8
          && trace_log_cycle[i] <= at[0] + 8 && is_ctrl_at(
              trace_log_warp[i], trace_log_pc[i]
          ))
        near++;
  $display("INFO warp %0d faults at pc %0d, %0d control micro-ops of other warps within 8 cycles",
           faulting, fault_pc, near);
  if (near == 0) fail("deadlock: no other warp issued a control micro-op near the fault");
endtask

// Partial EXIT of one warp while others regroup
// After the release of a BAR of all 16 warps, the taken lanes of the split
// exit at once in the odd warps, and in every warp the lanes of a nested
// region exit while the rest of the region parks or has parked.
function automatic cws_program exit_program(int w, int bit_a, int bit_b, bit exit_first,
                                            output int unsigned exit_pc[2]);
  cws_builder b = new();
  int unsigned at, skip, inner_at, inner_skip;
  prologue(b, w, 8);
  lane_bit(b, 8, bit_a, 9);
  lane_bit(b, 10, bit_b, 9);
  for (int r = 11; r < 16; r++) void'(b.movi(r, 32'h300 * r + w));
  void'(b.bssy(0));
  void'(b.bssy(1));
  void'(b.bar());
  at = b.bra(8, 0);
  void'(b.alu(ALU_ADD, 11, 11, 0));
  void'(b.bssy(2));
  inner_at = b.bra(10, 0);
  void'(b.alu(ALU_XOR, 12, 11, 0));
  void'(b.sfu(SFU_POPC, 13, 12));
  inner_skip = b.bra(-1, 0);
  b.patch(inner_at, b.pc);
  void'(b.store(1, 11, 32'h40));
  exit_pc[0] = b.exit_op();
  b.patch(inner_skip, b.pc);
  void'(b.bsync(2));
  skip = b.bra(-1, 0);
  b.patch(at, b.pc);
  if (exit_first) exit_pc[1] = b.exit_op();
  else begin
    void'(b.alu(ALU_SUB, 14, 14, 0));
    exit_pc[1] = 0;
  end
  b.patch(skip, b.pc);
  void'(b.bsync(1));
  void'(b.alu(ALU_ADD, 15, 15, 11));
  void'(b.bsync(0));
  b.dump_and_exit(1, 0, 16);
  return b.prog;
endfunction

task automatic test_barrier_cross_exit();
  int unsigned exit_pc[NUM_WARPS][2];
  longint predicted[NUM_WARPS];
  int by_exit = 0;
  require_barrier_build();
  overlap_ports();
  start_clean();
  plan_clear();
  record_trace();
  for (int w = 0; w < NUM_WARPS; w++) begin
    int bit_a = rng.range(0, 4);
    int bit_b = (bit_a + rng.range(1, 4)) % 5;
    plan_launch(w, exit_program(w, bit_a, bit_b, w % 2 == 1, exit_pc[w]), '1, 0, NUM_WARPS);
  end
  predict_issues(predicted);
  final_checks();
  check_issue_counts(predicted);
  for (int w = 0; w < NUM_WARPS; w++) begin
    longint at[$];
    by_exit += model.warps[w].releases_by_exit;
    issues_at(w, exit_pc[w][0], at);
    if (at.size() != 1)
      fail($sformatf("exit: warp %0d issued its region's EXIT %0d times", w, at.size()));
    if (w % 2 == 1) begin
      issues_at(w, exit_pc[w][1], at);
      if (at.size() != 1)
        fail($sformatf("exit: warp %0d issued its first EXIT %0d times", w, at.size()));
    end
  end
  $display("INFO %0d barriers released by an EXIT", by_exit);
  if (by_exit == 0) fail("exit: no EXIT released a barrier, the test needs one");
endtask

// Launch right after an EXIT while others regroup
// Warp 0 runs RELAUNCHES short kernels. Once the EXIT event of one has been
// sent, the test polls WARP_STATUS and writes LAUNCH_CMD as soon as the warp
// shows idle, with the descriptor written before. Each kernel splits its
// lanes at once, and the odd ones exit a part of them.
localparam int RELAUNCHES = 6;

function automatic cws_program relaunch_program(int k);
  cws_builder b = new();
  int unsigned at, skip;
  prologue(b, 0, 8);
  lane_bit(b, 8, k % 5, 9);
  void'(b.movi(10, 32'h5000 + k));
  void'(b.movi(11, 0));
  void'(b.bssy(0));
  at = b.bra(8, 0);
  void'(b.alu(ALU_ADD, 11, 10, 0));
  skip = b.bra(-1, 0);
  b.patch(at, b.pc);
  void'(b.alu(ALU_SUB, 11, 10, 0));
  if (k % 2 == 1) void'(b.exit_op());
  b.patch(skip, b.pc);
  void'(b.bsync(0));
  void'(b.store(1, 11, 32'h100 + 32 * k));
  b.dump_and_exit(1, 0, 12);
  return b.prog;
endfunction

// LAUNCH_CMD alone, with the descriptor registers already written
task automatic launch_command(int w, cws_program p, lanes_t mask, int cta, int cta_warps, int base,
                              int size);
  logic [31:0] data;
  int cause = model.launch_check(w, cta, cta_warps, base, size);
  if (cause != LERR_NONE) fail($sformatf("relaunch: the model refuses warp %0d (%0d)", w, cause));
  fe.set_program(w, p);
  @(negedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b1;
  paddr <= ADDR_LAUNCH_CMD;
  pwdata <= 32'h1;
  pstrb <= 4'hF;
  @(negedge clk);
  penable <= 1'b1;
  #1;
  if (pready !== 1'b1 || pslverr !== 1'b0) fail("apb: LAUNCH_CMD write not accepted cleanly");
  if (cause == LERR_NONE) void'(model.launch(w, 0, mask, cta, cta_warps, base, size, p));
  @(negedge clk);
  psel <= 1'b0;
  penable <= 1'b0;
  apb_read(ADDR_LAUNCH_ERR, data);
  if (data[0] !== 1'b0) fail($sformatf("relaunch: LAUNCH_ERR reads %08h", data));
endtask

task automatic test_barrier_cross_relaunch();
  longint predicted[NUM_WARPS];
  int seen = 0, busy_min = NUM_WARPS;
  longint exit_cycle, launch_cycle, worst = 0;
  logic [31:0] data;
  require_barrier_build();
  overlap_ports();
  start_clean();
  plan_clear();
  launch_background(4, 2);
  plan_launch(0, relaunch_program(0));
  for (int k = 1; k <= RELAUNCHES; k++) begin
    int active = 0;
    cws_program p = relaunch_program(k);
    longint start = cycle;
    // EXIT event of the running kernel
    forever begin
      @(negedge clk);
      while (seen < event_log.size()) begin
        if (event_log[seen].warp == 0 && event_log[seen].kind == EVT_EXIT) begin
          exit_cycle = event_cycle_log[seen];
          start = -1;
        end
        seen++;
      end
      if (start < 0) break;
      if (cycle - start > 20000) begin
        fail($sformatf("relaunch: kernel %0d of warp 0 never exited", k - 1));
        end_test();
      end
    end
    do apb_read(ADDR_WARP_STATUS, data); while (data[1:0] != WARP_IDLE);
    model.set_idle(0);
    for (int w = 4; w < NUM_WARPS; w++) active += model.warps[w].state == MW_ACTIVE;
    if (active < busy_min) busy_min = active;
    plan_prog[0].push_back(p);
    plan_mask[0].push_back('1);
    plan_cta[0].push_back(0);
    plan_cta_warps[0].push_back(1);
    // The access phase of LAUNCH_CMD is two cycles on
    launch_cycle = cycle + 2;
    launch_command(0, p, '1, 0, 1, 0, 4);
    if (launch_cycle - exit_cycle > worst) worst = launch_cycle - exit_cycle;
  end
  predict_issues(predicted);
  final_checks();
  check_issue_counts(predicted);
  $display("INFO %0d relaunches, at most %0d cycles from EXIT to LAUNCH_CMD", RELAUNCHES, worst);
  $display("INFO at least %0d other warps active at a relaunch", busy_min);
  if (busy_min < 4)
    fail($sformatf("relaunch: only %0d other warps were active at a relaunch", busy_min));
endtask

// BSSY of one warp against the BSYNC release check of another
// Warps 2p and 2p + 1 use the same barrier number in each round. After a BAR
// of all 16 warps, the even warp splits under its BSSY and its second group's
// BSYNC releases the barrier, while the odd warp runs 0 to 11 micro-ops and
// then its own BSSY, split and BSYNC, so over the rounds and pairs the odd
// warp's BSSY meets the even warp's release at every distance.
localparam int PAIR_ROUNDS = 12;
localparam int PAIR_PADS = NUM_WARPS / 2;

function automatic cws_program pair_program(int w, output int unsigned bssy_pc[PAIR_ROUNDS],
                                            output int unsigned bsync_pc[PAIR_ROUNDS]);
  cws_builder b = new();
  int unsigned at, skip;
  bit second = w % 2 == 1;
  prologue(b, w, 8);
  lane_bit(b, 8, (w / 2) % 5, 9);
  for (int r = 11; r < 16; r++) void'(b.movi(r, r));
  for (int r = 0; r < PAIR_ROUNDS; r++) begin
    int n = 4 + r % 4;
    if (!second) bssy_pc[r] = b.bssy(n);
    void'(b.bar());
    if (second) begin
      for (int i = 0; i < (PAIR_PADS * r + w / 2) / 3; i++) void'(b.alu(ALU_ADD, 11 + i % 4, 2, 3));
      bssy_pc[r] = b.bssy(n);
    end
    at = b.bra(8, 0);
    void'(b.alu(ALU_ADD, 12, 12, 0));
    void'(b.alu(ALU_XOR, 13, 13, 0));
    skip = b.bra(-1, 0);
    b.patch(at, b.pc);
    void'(b.alu(ALU_SUB, 14, 14, 0));
    b.patch(skip, b.pc);
    bsync_pc[r] = b.bsync(n);
    void'(b.alu(ALU_ADD, 15, 15, 12));
  end
  b.dump_and_exit(1, 0, 16);
  return b.prog;
endfunction

task automatic test_barrier_cross_bssy_bsync();
  int unsigned bssy_pc[NUM_WARPS][PAIR_ROUNDS], bsync_pc[NUM_WARPS][PAIR_ROUNDS];
  longint predicted[NUM_WARPS];
  int distance[7] = '{default: 0};
  require_barrier_build();
  overlap_ports();
  start_clean();
  plan_clear();
  record_trace();
  for (int w = 0; w < NUM_WARPS; w++)
    plan_launch(w, pair_program(w, bssy_pc[w], bsync_pc[w]), '1, 0, NUM_WARPS);
  predict_issues(predicted);
  final_checks();
  check_issue_counts(predicted);

  // Issue cycle of the odd warp's BSSY less that of the even warp's releasing BSYNC
  for (int p = 0; p < NUM_WARPS; p += 2) begin
    for (int r = 0; r < PAIR_ROUNDS; r++) begin
      longint release_at[$], bssy_at[$];
      longint d;
      issues_at(p, bsync_pc[p][r], release_at);
      issues_at(p + 1, bssy_pc[p+1][r], bssy_at);
      if (release_at.size() == 0 || bssy_at.size() != 1) begin
        fail($sformatf("bssy: round %0d of warps %0d and %0d is not in the trace", r, p, p + 1));
        continue;
      end
      d = bssy_at[0] - release_at[$];
      if (d >= -3 && d <= 3) distance[d+3]++;
    end
  end
  $display("INFO BSSY of the odd warp 3 to 0 cycles before and 1 to 3 after the release: %p",
           distance);
  if (distance.sum() == 0)
    fail("bssy: no BSSY issued within 3 cycles of another warp's releasing BSYNC");
endtask

string barrier_test_names[] = '{
    "barrier_election_lock_holder",
    "barrier_bssy_clash",
    "barrier_exit_completes_bsync",
    "barrier_deadlock_fault",
    "barrier_spin_lock",
    "barrier_empty_launch_mask",
    "barrier_exit_completes_arrival_store",
    "barrier_overlap_16_warps",
    "barrier_reset_mid_regroup",
    "barrier_cross_cta_arrival",
    "barrier_cross_deadlock",
    "barrier_cross_exit",
    "barrier_cross_relaunch",
    "barrier_cross_bssy_bsync"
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

initial begin
  wait (tests_started);
  if (test_name == "barrier_overlap_16_warps") begin
    test_barrier_overlap_16();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_reset_mid_regroup") begin
    test_barrier_reset_mid_regroup();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_cross_cta_arrival") begin
    test_barrier_cross_cta_arrival();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_cross_deadlock") begin
    test_barrier_cross_deadlock();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_cross_exit") begin
    test_barrier_cross_exit();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_cross_relaunch") begin
    test_barrier_cross_relaunch();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "barrier_cross_bssy_bsync") begin
    test_barrier_cross_bssy_bsync();
    end_test();
  end
end
