// Stall-cause, fault-status and outstanding-limit tests of tb_top

localparam int VAR_LIMIT = 63;
localparam int VAR_SFU = 0;
localparam int VAR_LSU = 1;
localparam int VAR_MMA = 2;
localparam int NUM_VAR = 3;
localparam string VAR_NAME[NUM_VAR] = '{"sfu", "lsu", "mma"};

// One port event of a cycle: a fill taken, a micro-op traced or an ALU result
typedef struct {
  longint      cycle;
  int          warp;
  int unsigned pc;
} port_mark_t;

// One round of two faults: when each faulting micro-op came and when its FAULT event went out
typedef struct {
  int          issue_warp;
  int          div_warp;
  int          offset;
  longint      issue_fill;
  longint      div_trace;
  longint      issue_event;
  longint      div_event;
  int unsigned div_pc;
} fault_pair_t;

bit status_watch;
port_mark_t fill_marks[$];
port_mark_t trace_marks[$];
port_mark_t alu_result_marks[$];
port_mark_t mma_offer_marks[$];
fault_pair_t fault_pairs[$];

// SFU, LSU and MMA dispatches offered and results taken, per warp
int var_offered[NUM_VAR][NUM_WARPS];
int var_returned[NUM_VAR][NUM_WARPS];
longint var_last_offer[NUM_VAR][NUM_WARPS];
longint var_last_return[NUM_VAR][NUM_WARPS];
bit var_holding[NUM_VAR];
logic [NUM_VAR-1:0] var_at_limit;

// Issued against dispatched micro-ops per warp, for the limit held at issue
bit limit_watch;
int var_issued[NUM_VAR][NUM_WARPS];
int unit_issued[NUM_WARPS];
int unit_dispatched[NUM_WARPS];
int collector_peak[NUM_WARPS];
longint var_first_return[NUM_VAR][NUM_WARPS];
bit var_over_limit[NUM_VAR][NUM_WARPS];
int unsigned limit_held_pc;
longint limit_held_issue;
logic faults_met_seen;

// Collectors held by SFU, LSU and MMA micro-ops, counted at the ports in every test
int coll_issued[NUM_VAR];
int coll_dispatched[NUM_VAR];
int coll_held[NUM_VAR];
int coll_held_sum;
int coll_peak[NUM_VAR];
int coll_sum_peak;
bit coll_holding[NUM_VAR];
bit coll_over[NUM_VAR];
bit coll_sum_over;
logic [NUM_VAR-1:0] coll_unit_capped;
logic coll_sum_capped;

// Result queue: priority pointer (0 SFU, 1 LSU, 2 MMA) and the wait of each offer
int rq_pointer;
int rq_free_cycles[NUM_VAR];
int rq_others[NUM_VAR];
int rq_worst_free_cycles[NUM_VAR];
int rq_worst_others[NUM_VAR];
longint rq_offer_start[NUM_VAR];
longint rq_worst_wait[NUM_VAR];
bit rq_open[NUM_VAR];
bit rq_reported;

string status_test_names[] = '{
    "stall_pipeline_exact",
    "two_faults_one_cycle",
    "sfu_lsu_outstanding_limit",
    "lsu_limit_held_at_issue"
};

// Our names join the list that the test selection checks
initial begin
  automatic int first = test_names.size();
  test_names = new[first + status_test_names.size()] (test_names);
  foreach (status_test_names[i]) test_names[first+i] = status_test_names[i];
end

initial begin
  status_watch = 1'b0;
  limit_watch = 1'b0;
  var_at_limit = '0;
  faults_met_seen = 1'b0;
  var_clear();
  coll_clear();
  rq_clear();
end

function automatic void coll_clear();
  for (int u = 0; u < NUM_VAR; u++) begin
    coll_issued[u] = 0;
    coll_dispatched[u] = 0;
    coll_held[u] = 0;
    coll_holding[u] = 1'b0;
  end
  coll_held_sum = 0;
  coll_unit_capped = '0;
  coll_sum_capped = 1'b0;
endfunction

function automatic void rq_clear();
  rq_pointer = VAR_SFU;
  for (int u = 0; u < NUM_VAR; u++) begin
    rq_free_cycles[u] = 0;
    rq_others[u] = 0;
    rq_open[u] = 1'b0;
  end
endfunction

// Unit of a traced micro-op, or -1 for the ALU, FMA and control
function automatic int var_unit_of(int w, int unsigned pc);
  uop_t u;
  if (model.warps[w].prog == null || !model.warps[w].prog.has(pc)) return -1;
  u = model.warps[w].prog.get(pc);
  case (u.unit)
    UNIT_SFU: return VAR_SFU;
    UNIT_LSU: return VAR_LSU;
    UNIT_MMA: return VAR_MMA;
    default:  return -1;
  endcase
endfunction

// A micro-op holds its collector from the cycle after its issue cycle up to
// the cycle before its dispatch cycle, so this cycle's dispatches leave the
// count before it is checked and this cycle's issue joins it afterwards.
function automatic void count_collectors();
  logic valid[NUM_VAR] = '{sfu_valid, lsu_valid, mma_valid};
  logic ready[NUM_VAR] = '{sfu_ready, lsu_ready, mma_ready};
  int unit;
  coll_held_sum = 0;
  for (int u = 0; u < NUM_VAR; u++) begin
    if (valid[u] === 1'b1 && !coll_holding[u]) coll_dispatched[u]++;
    coll_holding[u] = valid[u] === 1'b1 && ready[u] !== 1'b1;
    coll_held[u] = coll_issued[u] - coll_dispatched[u];
    coll_held_sum += coll_held[u];
    if (coll_held[u] > coll_peak[u]) coll_peak[u] = coll_held[u];
    coll_unit_capped[u] = coll_held[u] == UNIT_COLL_CAP;
    if (coll_held[u] > UNIT_COLL_CAP && !coll_over[u]) begin
      coll_over[u] = 1'b1;
      fail($sformatf("caps: %0d %s micro-ops hold collectors, the cap is %0d", coll_held[u],
                     VAR_NAME[u], UNIT_COLL_CAP));
    end
  end
  if (coll_held_sum > coll_sum_peak) coll_sum_peak = coll_held_sum;
  coll_sum_capped = coll_held_sum == VAR_COLL_CAP;
  if (coll_held_sum > VAR_COLL_CAP && !coll_sum_over) begin
    coll_sum_over = 1'b1;
    fail($sformatf("caps: %0d SFU, LSU and MMA micro-ops hold collectors (%0d %0d %0d), the cap is %0d",
                   coll_held_sum, coll_held[VAR_SFU], coll_held[VAR_LSU], coll_held[VAR_MMA],
                   VAR_COLL_CAP));
  end
  if (trace_valid === 1'b1) begin
    unit = var_unit_of(int'(trace.warp), trace.pc);
    if (unit >= 0) coll_issued[unit]++;
  end
endfunction

// The readies must be the first F ports from the pointer in the order SFU,
// LSU, MMA, for some F. An offer must be taken by its third cycle with a
// free entry, with at most three results of the other ports taken before it.
function automatic void check_result_queue();
  logic valid[NUM_VAR] = '{sfu_result_valid, lsu_result_valid, mma_result_valid};
  logic ready[NUM_VAR] = '{sfu_result_ready, lsu_result_ready, mma_result_ready};
  bit taken[NUM_VAR];
  int free = 0;
  int taken_count = 0;
  bit match = 1'b1;
  for (int u = 0; u < NUM_VAR; u++) free += ready[u] === 1'b1;
  for (int k = 0; k < NUM_VAR; k++) begin
    if ((ready[(rq_pointer+k)%NUM_VAR] === 1'b1) != (free > k)) match = 1'b0;
  end
  if (!match && !rq_reported) begin
    rq_reported = 1'b1;
    fail($sformatf("result queue: readies SFU %b LSU %b MMA %b with the pointer at %s",
                   ready[VAR_SFU], ready[VAR_LSU], ready[VAR_MMA], VAR_NAME[rq_pointer]));
  end
  for (int u = 0; u < NUM_VAR; u++) begin
    taken[u] = valid[u] === 1'b1 && ready[u] === 1'b1;
    taken_count += taken[u];
  end
  for (int u = 0; u < NUM_VAR; u++) begin
    if (valid[u] !== 1'b1) begin
      rq_free_cycles[u] = 0;
      rq_others[u] = 0;
      rq_open[u] = 1'b0;
      continue;
    end
    if (!rq_open[u]) begin
      rq_open[u] = 1'b1;
      rq_offer_start[u] = cycle;
    end
    if (free > 0) rq_free_cycles[u]++;
    if (rq_free_cycles[u] > rq_worst_free_cycles[u]) rq_worst_free_cycles[u] = rq_free_cycles[u];
    if (taken[u]) begin
      if ((rq_free_cycles[u] > 3 || rq_others[u] > 3) && !rq_reported) begin
        rq_reported = 1'b1;
        fail($sformatf("result queue: %s result taken in its cycle %0d with a free entry, after %0d other results",
                       VAR_NAME[u], rq_free_cycles[u], rq_others[u]));
      end
      if (cycle - rq_offer_start[u] > rq_worst_wait[u]) rq_worst_wait[u] = cycle - rq_offer_start[u];
      rq_free_cycles[u] = 0;
      rq_others[u] = 0;
      rq_open[u] = 1'b0;
    end else begin
      rq_others[u] += taken_count;
      if (rq_others[u] > rq_worst_others[u]) rq_worst_others[u] = rq_others[u];
    end
  end
  if (!(valid[rq_pointer] === 1'b1 && free == 0)) rq_pointer = (rq_pointer + 1) % NUM_VAR;
endfunction

function automatic void var_clear();
  for (int w = 0; w < NUM_WARPS; w++) begin
    unit_issued[w] = 0;
    unit_dispatched[w] = 0;
    collector_peak[w] = 0;
  end
  for (int u = 0; u < NUM_VAR; u++) begin
    var_holding[u] = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      var_offered[u][w] = 0;
      var_returned[u][w] = 0;
      var_last_offer[u][w] = -1;
      var_last_return[u][w] = -1;
      var_issued[u][w] = 0;
      var_first_return[u][w] = -1;
      var_over_limit[u][w] = 1'b0;
    end
  end
endfunction

// SFU, LSU and MMA micro-ops count from issue until their result is taken, so a
// warp never has more than the limit issued and not returned. A micro-op
// issued and not yet offered on a port is in a collector. Each warp and unit
// reports its first excess only.
function automatic void count_limit();
  uop_t u;
  int   w;
  if (trace_valid === 1'b1) begin
    w = int'(trace.warp);
    if (w == 0 && trace.pc == limit_held_pc && limit_held_issue < 0) limit_held_issue = cycle;
    if (model.warps[w].prog != null && model.warps[w].prog.has(trace.pc)) begin
      u = model.warps[w].prog.get(trace.pc);
      if (u.unit == UNIT_SFU) var_issued[VAR_SFU][w]++;
      if (u.unit == UNIT_LSU) var_issued[VAR_LSU][w]++;
      if (u.unit == UNIT_MMA) var_issued[VAR_MMA][w]++;
      if (u.unit inside {UNIT_ALU, UNIT_FMA, UNIT_SFU, UNIT_LSU, UNIT_MMA}) unit_issued[w]++;
    end
  end
  if (alu_valid === 1'b1) unit_dispatched[int'(alu_disp.warp)]++;
  if (fma_valid === 1'b1) unit_dispatched[int'(fma_disp.warp)]++;
  for (int x = 0; x < NUM_WARPS; x++) begin
    int in_collectors;
    for (int v = 0; v < NUM_VAR; v++) begin
      if (var_issued[v][x] - var_returned[v][x] > VAR_LIMIT && !var_over_limit[v][x]) begin
        var_over_limit[v][x] = 1'b1;
        fail($sformatf(
             "%s: warp %0d has %0d micro-ops issued and %0d results taken",
             VAR_NAME[v],
             x,
             var_issued[v][x],
             var_returned[v][x]
             ));
      end
    end
    in_collectors = unit_issued[x] - unit_dispatched[x] - var_offered[VAR_SFU][x]
        - var_offered[VAR_LSU][x] - var_offered[VAR_MMA][x];
    if (in_collectors > collector_peak[x]) collector_peak[x] = in_collectors;
  end
endfunction

// A dispatch counts from its first offered cycle until its result is taken
function automatic void count_var(int u, logic valid, logic ready, disp_t d, logic result_valid,
                                  logic result_ready, vres_t r);
  int w;
  if (valid === 1'b1) begin
    w = int'(d.warp);
    if (!var_holding[u]) begin
      var_offered[u][w]++;
      var_last_offer[u][w] = cycle;
      if (var_offered[u][w] - var_returned[u][w] > VAR_LIMIT)
        fail($sformatf(
             "%s: warp %0d has %0d dispatches offered and %0d results taken",
             VAR_NAME[u],
             w,
             var_offered[u][w],
             var_returned[u][w]
             ));
    end
    var_holding[u] = ready !== 1'b1;
  end else var_holding[u] = 1'b0;
  var_at_limit[u] = 1'b0;
  for (int x = 0; x < NUM_WARPS; x++) begin
    if (var_offered[u][x] - var_returned[u][x] == VAR_LIMIT) var_at_limit[u] = 1'b1;
  end
  if (result_valid === 1'b1 && result_ready === 1'b1) begin
    w = int'(r.warp);
    var_returned[u][w]++;
    var_last_return[u][w] = cycle;
    if (var_first_return[u][w] < 0) var_first_return[u][w] = cycle;
  end
endfunction

// Sampled once the testbench has driven the inputs of the cycle
always begin
  @(negedge clk);
  #1;
  if (env_ready) sample_status();
end

function automatic void sample_status();
  if (!rst_n) begin
    var_clear();
    var_at_limit = '0;
    coll_clear();
    rq_clear();
    return;
  end
  count_collectors();
  check_result_queue();
  if (!status_watch) return;
  if (uop_valid === 1'b1 && uop_ready[uop_warp] === 1'b1)
    fill_marks.push_back('{cycle, int'(uop_warp), uop.pc});
  if (trace_valid === 1'b1) trace_marks.push_back('{cycle, int'(trace.warp), trace.pc});
  if (alu_result_valid === 1'b1)
    alu_result_marks.push_back('{cycle, int'(alu_result_warp), int'(alu_result_dst)});
  if (mma_valid === 1'b1 && !var_holding[VAR_MMA])
    mma_offer_marks.push_back('{cycle, int'(mma_disp.warp), mma_disp.pc});
  count_var(VAR_SFU, sfu_valid, sfu_ready, sfu_disp, sfu_result_valid, sfu_result_ready,
            sfu_result);
  count_var(VAR_LSU, lsu_valid, lsu_ready, lsu_disp, lsu_result_valid, lsu_result_ready,
            lsu_result);
  count_var(VAR_MMA, mma_valid, mma_ready, mma_disp, mma_result_valid, mma_result_ready,
            mma_result);
  if (limit_watch) count_limit();
endfunction

function automatic longint mark_cycle(port_mark_t marks[$], int w, int unsigned pc);
  foreach (marks[i]) if (marks[i].warp == w && marks[i].pc == pc) return marks[i].cycle;
  return -1;
endfunction

task automatic wait_traced(int w, int unsigned pc);
  longint start = cycle;
  longint at = mark_cycle(trace_marks, w, pc);
  while (at < 0) begin
    wait_limit(start, 2000, $sformatf("warp %0d pc %0d never issued", w, pc));
    at = mark_cycle(trace_marks, w, pc);
  end
endtask

// The model may already expect a fault at issue behind the LAUNCH event
task automatic wait_launch_sent(int w);
  longint start = cycle;
  while (model.warps[w].expected.size() > 0 && model.warps[w].expected[0].kind == EVT_LAUNCH) begin
    wait_limit(start, 2000, $sformatf("warp %0d never sent its LAUNCH event", w));
  end
endtask

// Micro-op with no destination and no source, ready as soon as it is buffered
function automatic uop_t free_op(int unsigned imm);
  return make_op(UNIT_ALU, ALU_MOVI, -1, -1, -1, -1, imm);
endfunction

// Exact counts of one phase, read while only the counter moving advances
task automatic expect_exact(string phase, longint issues, longint pipeline, longint scoreboard,
                            int moving);
  logic [31:0] value[NUM_CNT];
  longint at[NUM_CNT];
  longint expected[NUM_CNT];
  read_counters(value, at);
  for (int k = 0; k < NUM_CNT; k++) expected[k] = -1;
  expected[CNT_ISSUE] = issues;
  expected[STALL_PIPELINE] = pipeline;
  expected[STALL_SCOREBOARD] = scoreboard;
  expected[STALL_WAIT] = 0;
  expected[STALL_COLLECTOR] = 0;
  if (moving != STALL_IDLE) expected[STALL_IDLE] = 0;
  for (int k = 0; k < NUM_CNT; k++) begin
    if (expected[k] >= 0 && value[k] !== 32'(expected[k]))
      fail($sformatf(
           "stall, %s: %s reads %0d, expected %0d", phase, counter_name(k), value[k], expected[k]));
  end
  check_sum(phase, value, at, moving);
  $display("INFO stall phase '%s': issue %0d stalls %0d %0d %0d %0d %0d %0d", phase,
           value[CNT_ISSUE], value[0], value[1], value[2], value[3], value[4], value[5]);
endtask

// Cause 5 (pipeline) pinned by the fill, result and issue cycles of one warp alone
task automatic test_stall_pipeline();
  localparam int SINGLES = 4;
  localparam int RUN = 20;
  cws_builder b = new();
  cws_program full;
  longint fill, issued, result, first_fill, consumer_issued, exit_issued;
  int unsigned producer, consumer, exit_pc;
  for (int i = 0; i < SINGLES + RUN; i++) void'(b.emit(free_op(i)));
  exit_pc = b.exit_op();
  full = b.prog;
  status_watch = 1'b1;
  start_clean();
  fe.gap[0] = HOLD;
  launch(0, full);
  fe.set_program(0, program_head(full, 0, 0));
  fe.gap[0] = 0;
  wait_launch_sent(0);
  wait_cycles(4);

  // One fill at a time into an empty buffer: one cause 5 cycle each, issue at the fill plus 2
  apb_write(ADDR_COUNTER_CTRL, 1);
  for (int i = 0; i < SINGLES; i++) begin
    fe.set_program(0, program_head(full, 0, i + 1));
    wait_traced(0, i);
    fill   = mark_cycle(fill_marks, 0, i);
    issued = mark_cycle(trace_marks, 0, i);
    if (issued != fill + 2)
      fail($sformatf(
           "stall: pc %0d filled into an empty buffer in cycle %0d issued in %0d", i, fill, issued
           ));
    wait_cycles(12);
  end
  expect_exact("single fills", SINGLES, SINGLES, 0, STALL_EMPTY);

  // A micro-op offered in every cycle: two issue cycles, then one cause 5 cycle
  apb_write(ADDR_COUNTER_CTRL, 1);
  fe.set_program(0, full);
  wait_finished();
  wait_idle(1);
  first_fill = mark_cycle(fill_marks, 0, SINGLES);
  for (int j = 0; j <= RUN; j++) begin
    longint expected = first_fill + 2 + 3 * (j / 2) + (j % 2);
    issued = mark_cycle(trace_marks, 0, SINGLES + j);
    if (issued != expected)
      fail($sformatf(
           "stall: pc %0d of a run filled from cycle %0d issued in %0d, expected %0d",
           SINGLES + j,
           first_fill,
           issued,
           expected
           ));
  end
  expect_exact("fills in every cycle", RUN + 1, (RUN + 2) / 2, 0, STALL_IDLE);

  // A dependent head freed by an ALU result in cycle R issues in R + 2
  b = new(32'h100);
  producer = b.movi(8, 32'h5A5A);
  consumer = b.emit(make_op(UNIT_ALU, ALU_ADDI, -1, 8, -1, -1, 1));
  exit_pc = b.exit_op();
  fe.gap[0] = HOLD;
  launch(0, b.prog, '1, 0, 1, 0, 4, 32'h100);
  fe.set_program(0, program_head(b.prog, 32'h100, 32'h100));
  fe.gap[0] = 0;
  wait_launch_sent(0);
  wait_cycles(4);
  apb_write(ADDR_COUNTER_CTRL, 1);
  alu_result_marks.delete();
  fe.set_program(0, b.prog);
  wait_finished();
  wait_idle(1);
  fill   = mark_cycle(fill_marks, 0, producer);
  issued = mark_cycle(trace_marks, 0, producer);
  result = mark_cycle(alu_result_marks, 0, 8);
  if (issued != fill + 2 || result < 0)
    fail($sformatf(
         "stall: producer filled in cycle %0d issued in %0d, result in %0d", fill, issued, result));
  consumer_issued = mark_cycle(trace_marks, 0, consumer);
  exit_issued = mark_cycle(trace_marks, 0, exit_pc);
  if (consumer_issued != result + 2 || exit_issued != result + 3)
    fail($sformatf(
         "stall: ALU result in cycle %0d, dependent issued in %0d and EXIT in %0d, expected %0d and %0d",
         result,
         consumer_issued,
         exit_issued,
         result + 2,
         result + 3
         ));
  expect_exact("head freed by an ALU result", 3, 2, result - issued, STALL_IDLE);
  status_watch = 1'b0;
  final_checks();
endtask

// A register past the allocation, found at issue
function automatic cws_program issue_fault_program(int w, output int unsigned pc);
  cws_builder b = new();
  prologue(b, w, 8);
  pc = b.alu(ALU_ADD, 9, 2, 40);
  void'(b.exit_op());
  return b.prog;
endfunction

`ifdef CWS_DIV_BARRIER
function automatic uop_t bssy(int barrier);
  uop_t u = make_op(UNIT_CTRL, CTRL_BSSY, -1);
  u.barrier = CBAR_W'(barrier);
  return u;
endfunction

// Both arms of a divergent branch under barrier 0 run BSSY 0, so the arm
// elected first clashes with the other arm's threads
function automatic cws_program div_fault_program(
    int w, output int unsigned hold_pc, output int unsigned fault_pcs[$], output int cause);
  cws_builder  b = new();
  int unsigned bra_at;
  prologue(b, w, 8);
  lane_bit(b, 8, 0, 9);
  hold_pc = b.emit(bssy(0));
  bra_at  = b.bra(8, 0);
  fault_pcs.push_back(b.emit(bssy(0)));
  void'(b.exit_op());
  b.patch(bra_at, b.pc);
  fault_pcs.push_back(b.emit(bssy(0)));
  void'(b.exit_op());
  cause = FAULT_BARRIER_CLASH;
  return b.prog;
endfunction
`else
// SYNC on an empty stack
function automatic cws_program div_fault_program(
    int w, output int unsigned hold_pc, output int unsigned fault_pcs[$], output int cause);
  cws_builder b = new();
  prologue(b, w, 8);
  hold_pc = b.sync();
  fault_pcs.push_back(hold_pc);
  void'(b.exit_op());
  cause = FAULT_STACK_UNDER;
  return b.prog;
endfunction
`endif

function automatic int faults_before(longint at, output int first);
  int count = 0;
  first = -1;
  foreach (event_log[i]) begin
    if (event_log[i].kind == EVT_FAULT && event_cycle_log[i] < at) begin
      if (count == 0) first = i;
      count++;
    end
  end
  return count;
endfunction

// The fault registers read in every access against the FAULT events sent before it
task automatic poll_fault_registers();
  logic [APB_ADDR_W-1:0] regs [3] = '{ADDR_FAULT_COUNT, ADDR_FAULT_STATUS, ADDR_FAULT_PC};
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] data, expected, mask;
  bit err;
  longint at, start = cycle;
  int first, count, after = 0;
  for (int i = 0; after < 6; i++) begin
    addr = regs[i%3];
    apb_access(0, addr, 0, 4'h0, data, err, at);
    count = faults_before(at, first);
    mask  = '1;
    case (addr)
      ADDR_FAULT_COUNT: expected = 32'(count);
      ADDR_FAULT_STATUS: begin
        expected = (count == 0) ? 0 :
            ((32'(event_log[first].cause) << 8) | (32'(event_log[first].warp) << 4) | 1);
        mask = 32'h0000_0FF1;
      end
      default: expected = (count == 0) ? 0 : event_log[first].pc;
    endcase
    if (err !== 1'b0 || (data & mask) !== (expected & mask))
      fail($sformatf(
           "fault: register %03h reads %08h in cycle %0d, expected %08h after %0d FAULT events",
           addr,
           data,
           at,
           expected,
           count
           ));
    if (count >= 2) after++;
    if (cycle - start > 3000) begin
      fail("fault: the two FAULT events never came");
      break;
    end
  end
endtask

// One round: the issue fault's micro-op is released offset cycles after the control micro-op
task automatic fault_pair_round(int issue_warp, int div_warp, bit div_launched_first, int offset);
  cws_program issue_prog, div_prog;
  int unsigned issue_pc, div_hold_pc, div_pcs[$];
  int div_cause, first;
  longint start;
  fault_pair_t pair;
  issue_prog = issue_fault_program(issue_warp, issue_pc);
  div_prog = div_fault_program(div_warp, div_hold_pc, div_pcs, div_cause);
  fe.gap[issue_warp] = HOLD;
  fe.gap[div_warp] = HOLD;
  if (div_launched_first) launch(div_warp, div_prog);
  launch(issue_warp, issue_prog);
  if (!div_launched_first) launch(div_warp, div_prog);
  fe.set_program(issue_warp, program_head(issue_prog, 0, issue_pc));
  fe.set_program(div_warp, program_head(div_prog, 0, div_hold_pc));
  fe.gap[issue_warp] = 0;
  fe.gap[div_warp] = 0;
  start = cycle;
  while (model.warps[issue_warp].pc != issue_pc || model.warps[div_warp].pc != div_hold_pc) begin
    wait_limit(start, 2000, "fault: the warps never issued up to their faulting micro-ops");
  end
  wait_quiet();
  apb_write(ADDR_FAULT_STATUS, 1);
  event_log.delete();
  event_cycle_log.delete();
  fill_marks.delete();
  trace_marks.delete();

  // Release both, and read the fault registers while the events come out
  fork
    begin
      @(negedge clk);
      #1;
      if (offset < 0) fe.set_program(issue_warp, issue_prog);
      else fe.set_program(div_warp, div_prog);
      repeat (offset < 0 ? -offset : offset) @(negedge clk);
      #1;
      if (offset < 0) fe.set_program(div_warp, div_prog);
      else fe.set_program(issue_warp, issue_prog);
    end
    poll_fault_registers();
  join
  wait_finished();
  wait_idle((NUM_WARPS'(1) << issue_warp) | (NUM_WARPS'(1) << div_warp));

  // Both FAULT events, and the registers holding the one sent first
  pair  = '{issue_warp, div_warp, offset, -1, -1, -1, -1, 0};
  first = -1;
  foreach (event_log[i]) begin
    if (event_log[i].kind != EVT_FAULT) continue;
    if (first < 0) first = i;
    if (int'(event_log[i].warp) == issue_warp) begin
      pair.issue_event = event_cycle_log[i];
      if (event_log[i].pc != issue_pc || event_log[i].cause != FAULT_REG_RANGE)
        fail($sformatf(
             "fault: warp %0d FAULT pc %0d cause %0d, expected pc %0d cause %0d",
             issue_warp,
             event_log[i].pc,
             event_log[i].cause,
             issue_pc,
             FAULT_REG_RANGE
             ));
    end else if (int'(event_log[i].warp) == div_warp) begin
      pair.div_event = event_cycle_log[i];
      pair.div_pc = event_log[i].pc;
      if (!(event_log[i].pc inside {div_pcs}) || event_log[i].cause != div_cause)
        fail($sformatf(
             "fault: warp %0d FAULT pc %0d cause %0d, expected cause %0d at pc %0d",
             div_warp,
             event_log[i].pc,
             event_log[i].cause,
             div_cause,
             div_pcs[0]
             ));
    end
  end
  if (pair.issue_event < 0 || pair.div_event < 0) begin
    fail($sformatf(
         "fault: offset %0d, a FAULT event is missing (warp %0d at %0d, warp %0d at %0d)",
         offset,
         issue_warp,
         pair.issue_event,
         div_warp,
         pair.div_event
         ));
    return;
  end
  apb_expect(ADDR_FAULT_STATUS,
             (32'(event_log[first].cause) << 8) | (32'(event_log[first].warp) << 4) | 1,
             32'h0000_0FF1);
  apb_expect(ADDR_FAULT_PC, event_log[first].pc);
  apb_expect(ADDR_FAULT_COUNT, 2);
  pair.issue_fill = mark_cycle(fill_marks, issue_warp, issue_pc);
  pair.div_trace  = mark_cycle(trace_marks, div_warp, pair.div_pc);
  fault_pairs.push_back(pair);
endtask

// Which rounds raised both faults in one cycle
// Alone, each fault reaches the event channel a fixed number of cycles
// after its micro-op, and we take the smallest delay seen as that number.
// Raised together, the two events go out back to back, one of them a cycle
// late, and the round is counted.
task automatic check_fault_alignment();
  longint issue_delay = -1, div_delay = -1;
  int together = 0;
  foreach (fault_pairs[i]) begin
    fault_pair_t p = fault_pairs[i];
    if (p.issue_fill < 0 || p.div_trace < 0) begin
      fail($sformatf("fault: offset %0d, faulting micro-op not seen at the ports", p.offset));
      return;
    end
    if (issue_delay < 0 || p.issue_event - p.issue_fill < issue_delay)
      issue_delay = p.issue_event - p.issue_fill;
    if (div_delay < 0 || p.div_event - p.div_trace < div_delay)
      div_delay = p.div_event - p.div_trace;
  end
  foreach (fault_pairs[i]) begin
    fault_pair_t p = fault_pairs[i];
    longint issue_send = p.issue_fill + issue_delay;
    longint div_send = p.div_trace + div_delay;
    string note = "";
    if (issue_send == div_send) begin
      together++;
      note = " raised together";
      faults_met_seen = 1'b1;
      if (!((p.issue_event == issue_send && p.div_event == issue_send + 1)
          || (p.div_event == div_send && p.issue_event == div_send + 1)))
        fail($sformatf(
             "fault: offset %0d, faults raised together sent in cycles %0d and %0d",
             p.offset,
             p.issue_event,
             p.div_event
             ));
    end
    $display(
        "INFO fault pair warps %0d/%0d offset %0d: fill %0d control issue %0d events %0d %0d%s",
        p.issue_warp, p.div_warp, p.offset, p.issue_fill, p.div_trace, p.issue_event, p.div_event,
        note);
    @(negedge clk);
  end
  $display(
      "INFO fault delays: %0d cycles from the fill, %0d from the control issue, %0d rounds together",
      issue_delay, div_delay, together);
  if (together == 0) fail("fault: no round raised the two faults in one cycle");
endtask

// The barrier build's clash needs a regroup first, so its control micro-op
// issues some 20 cycles later after release and the sweep reaches further
`ifdef CWS_DIV_BARRIER
localparam int FAULT_OFFSET_LAST = 40;
`else
localparam int FAULT_OFFSET_LAST = 14;
`endif

task automatic test_two_faults();
  status_watch = 1'b1;
  start_clean();
  for (int order = 0; order < 2; order++) begin
    for (int offset = -6; offset <= FAULT_OFFSET_LAST; offset++) begin
      fault_pair_round(2, 9, order == 1, offset);
    end
  end
  check_fault_alignment();
  status_watch = 1'b0;
  final_checks();
endtask

function automatic bit held_at_limit();
  return var_offered[VAR_SFU][0] >= VAR_LIMIT && var_offered[VAR_LSU][1] >= VAR_LIMIT
      && model.warp_finished(2) && model.warp_finished(3);
endfunction

// Warp 0 fills the SFU and warp 1 the LSU with 64 micro-ops that take no
// scoreboard entry, while warps 2 and 3 work through both units. Warp u is
// the one held on unit u, so the counters index both by u. The 64th waits
// at issue, so neither it nor the EXIT behind it issues while the warp is held.
task automatic test_outstanding_limit();
  localparam int HELD = VAR_LIMIT + 1;
  cws_builder b;
  longint start, taken, issued;
  int held_ops[2];
  int unsigned held_pc[2];
  string unit;
  status_watch = 1'b1;
  limit_watch = 1'b1;
  sfu_port.lat_min = 1;
  sfu_port.lat_max = 6;
  sfu_port.hold_warp = 0;
  sfu_port.hold_cycles = HOLD;
  lsu_port.lat_min = 1;
  lsu_port.lat_max = 8;
  lsu_port.hold_warp = 1;
  lsu_port.hold_cycles = HOLD;
  start_clean();

  b = new();
  prologue(b, 0, 4);
  for (int i = 0; i < HELD; i++) begin
    case (i % 3)
      0: held_pc[0] = b.emit(make_op(UNIT_SFU, SFU_MIX, -1, ZERO_REG, -1, -1, i));
      1: held_pc[0] = b.emit(make_op(UNIT_SFU, SFU_POPC, ZERO_REG, 2));
      default: held_pc[0] = b.emit(make_op(UNIT_SFU, 7, -1, -1, -1, -1, i));
    endcase
  end
  void'(b.exit_op());
  held_ops[0] = int'(b.pc);
  launch(0, b.prog);

  b = new();
  prologue(b, 1, 4);
  for (int i = 0; i < HELD; i++) begin
    case (i % 3)
      0: held_pc[1] = b.store(1, 2, 32 * i);
      1: held_pc[1] = b.load(ZERO_REG, 1, 32 * i);
      default: held_pc[1] = b.emit(make_op(UNIT_LSU, 7, -1, -1, -1, -1, i));
    endcase
  end
  void'(b.exit_op());
  held_ops[1] = int'(b.pc);
  launch(1, b.prog);

  for (int w = 2; w < 4; w++) begin
    b = new();
    prologue(b, w, 8);
    for (int i = 0; i < 12; i++) begin
      void'(b.sfu(SFU_MIX, 8 + i % 4, 2 + i % 6));
      void'(b.load(12 + i % 4, 1, 32 * i));
      void'(b.alu(ALU_ADD, 16 + i % 4, 8 + i % 4, 3));
      void'(b.store(1, 16 + i % 4, 32'h800 + 32 * i));
    end
    b.dump_and_exit(1, 0, 20);
    launch(w, b.prog);
  end

  // The held warps stop at the limit, the others finish
  start = cycle;
  while (!held_at_limit()) begin
    wait_limit(start, 20000, "held warps never reached the limit, or the others never finished");
  end
  wait_cycles(300);
  for (int w = 0; w < 2; w++) begin
    unit = w == VAR_SFU ? "sfu" : "lsu";
    if (var_offered[w][w] != VAR_LIMIT || var_returned[w][w] != 0)
      fail($sformatf(
           "%s: warp %0d offered %0d with %0d results taken, expected %0d and none",
           unit,
           w,
           var_offered[w][w],
           var_returned[w][w],
           VAR_LIMIT
           ));
    if (model.warps[w].issue_count != held_ops[w] - 2 || model.warps[w].pc != held_pc[w])
      fail($sformatf(
           "%s: warp %0d issued %0d of its %0d micro-ops up to pc %0d while held, expected all but the 64th at pc %0d and the EXIT",
           unit,
           w,
           model.warps[w].issue_count,
           held_ops[w],
           model.warps[w].pc,
           held_pc[w]
           ));
  end

  // One result back in cycle T: the 64th issues in T + 3 and is offered in T + 6
  // Should it stay, we return up to three more so the log shows how many it took.
  for (int w = 0; w < 2; w++) begin
    unit = w == VAR_SFU ? "sfu" : "lsu";
    for (int k = 0; k < 4 && var_offered[w][w] < HELD; k++) begin
      if (w == VAR_SFU) sfu_port.inflight[0][0].ready_at = cycle;
      else lsu_port.inflight[1][0].ready_at = cycle;
      start = cycle;
      while (var_offered[w][w] < HELD && cycle - start < 100) @(negedge clk);
    end
    taken  = var_first_return[w][w];
    issued = mark_cycle(trace_marks, w, held_pc[w]);
    if (var_offered[w][w] < HELD)
      fail($sformatf(
           "%s: warp %0d never offered its 64th micro-op, %0d results taken",
           unit,
           w,
           var_returned[w][w]
           ));
    else if (var_returned[w][w] != 1 || issued != taken + 3 || var_last_offer[w][w] != taken + 6)
      fail($sformatf(
           "%s: warp %0d issued its 64th micro-op in cycle %0d and offered it in %0d after %0d results, the first taken in %0d",
           unit,
           w,
           issued,
           var_last_offer[w][w],
           var_returned[w][w],
           taken
           ));
    else
      $display(
          "INFO %s: warp %0d result taken in cycle %0d, 64th issued in %0d and offered in %0d",
          unit,
          w,
          taken,
          issued,
          var_last_offer[w][w]
      );
  end

  release_port(sfu_port);
  release_port(lsu_port);
  final_checks();
  limit_watch  = 1'b0;
  status_watch = 1'b0;
endtask

// Warp 0 runs LSU micro-ops with no destination behind an LSU that takes
// them and returns none of them, while warps 1 to 15 run ALU work. Its 64th
// LSU micro-op must wait at issue, so none of its micro-ops sits in a
// collector while it is held, and the other warps never lack a collector.
// Greedy-then-oldest would leave the youngest warps without a turn, so the
// test runs under loose round-robin, where every ready warp must issue.
localparam int LIMIT_EXTRA = 24;
localparam int LIMIT_WINDOW = 2000;

task automatic test_lsu_limit_at_issue();
  cws_builder b;
  logic [31:0] value[NUM_CNT];
  longint at[NUM_CNT];
  longint start, issued[NUM_WARPS], taken;
  int unsigned next_pc;
  int peak;
  status_watch = 1'b1;
  limit_watch = 1'b1;
  limit_held_pc = '1;
  limit_held_issue = -1;
  lsu_port.lat_min = 1;
  lsu_port.lat_max = 4;
  lsu_port.hold_warp = 0;
  lsu_port.hold_cycles = HOLD;
  start_clean();
  apb_write(ADDR_POLICY, 1);

  // Every fourth LSU micro-op has an ALU micro-op without destination behind it
  b = new();
  prologue(b, 0, 4);
  for (int i = 0; i < VAR_LIMIT + LIMIT_EXTRA; i++) begin
    int unsigned at_pc;
    case (i % 3)
      0: at_pc = b.store(1, 2, 32 * i);
      1: at_pc = b.load(ZERO_REG, 1, 32 * i);
      default: at_pc = b.emit(make_op(UNIT_LSU, 7, -1, -1, -1, -1, i));
    endcase
    if (i == VAR_LIMIT) limit_held_pc = at_pc;
    if (i == VAR_LIMIT + 1) next_pc = at_pc;
    if (i % 4 == 3) void'(b.emit(free_op(i)));
  end
  void'(b.exit_op());
  launch(0, b.prog);
  for (int w = 1; w < NUM_WARPS; w++) launch(w, perf_kernel(w, 0, 600));

  // From the cycle after the 63rd is offered, none of warp 0 is in a collector
  start = cycle;
  while (var_offered[VAR_LSU][0] < VAR_LIMIT) begin
    wait_limit(start, 5000, "warp 0 never offered 63 LSU micro-ops");
  end
  for (int w = 0; w < NUM_WARPS; w++) begin
    issued[w] = trace_count_warp[w];
    collector_peak[w] = 0;
  end
  apb_write(ADDR_COUNTER_CTRL, 1);
  wait_cycles(LIMIT_WINDOW);
  read_counters(value, at);
  peak = collector_peak[0];
  $display("INFO lsu limit: warp 0 held at pc %0d with %0d LSU micro-ops issued, %0d in the LSU",
           model.warps[0].pc, var_issued[VAR_LSU][0], lsu_port.inflight[0].size());
  $display(
      "INFO lsu limit: at most %0d of warp 0 in collectors, %0d issues in %0d cycles, STALL_COUNT[4] %0d",
      peak, value[CNT_ISSUE], value[CNT_CYCLE], value[STALL_COLLECTOR]);
  if (model.warps[0].pc != limit_held_pc || var_issued[VAR_LSU][0] != VAR_LIMIT)
    fail($sformatf(
         "lsu: warp 0 issued %0d LSU micro-ops up to pc %0d, expected 63 with pc %0d held",
         var_issued[VAR_LSU][0],
         model.warps[0].pc,
         limit_held_pc
         ));
  if (peak != 0)
    fail($sformatf("lsu: up to %0d micro-ops of warp 0 sat in collectors while it was held", peak));
  if (value[STALL_COLLECTOR] != 0)
    fail($sformatf(
         "lsu: %0d cycles charged to a full collector while warp 0 was held", value[STALL_COLLECTOR]
         ));
  for (int w = 1; w < NUM_WARPS; w++) begin
    if (trace_count_warp[w] == issued[w])
      fail($sformatf("lsu: warp %0d issued nothing while warp 0 was held", w));
  end

  // Alone and held, the warp charges every cycle to cause 3
  start = cycle;
  for (int w = 1; w < NUM_WARPS; w++) begin
    while (!model.warp_finished(w)) wait_limit(start, 20000, "the ALU warps never finished");
  end
  wait_idle(~NUM_WARPS'(1));
  wait_quiet();
  expect_stall_phase("warp alone at its LSU limit", STALL_SCOREBOARD);

  // One completion taken in cycle T: the 64th issues in T + 3 and is offered in T + 6
  apb_write(ADDR_COUNTER_CTRL, 1);
  lsu_port.inflight[0][0].ready_at = cycle;
  start = cycle;
  while (var_offered[VAR_LSU][0] <= VAR_LIMIT || cycle - var_last_offer[VAR_LSU][0] < 20) begin
    wait_limit(start, 2000, "warp 0 never offered its 64th LSU micro-op");
  end
  taken = var_first_return[VAR_LSU][0];
  $display("INFO lsu limit: completion taken in cycle %0d, 64th issued in %0d and offered in %0d",
           taken, limit_held_issue, var_last_offer[VAR_LSU][0]);
  if (var_returned[VAR_LSU][0] != 1 || limit_held_issue != taken + 3
      || var_last_offer[VAR_LSU][0] != taken + 6)
    fail($sformatf(
         "lsu: %0d completions taken, the first in cycle %0d, 64th issued in %0d and offered in %0d, expected T + 3 and T + 6",
         var_returned[VAR_LSU][0],
         taken,
         limit_held_issue,
         var_last_offer[VAR_LSU][0]
         ));
  if (model.warps[0].pc != next_pc || var_issued[VAR_LSU][0] != VAR_LIMIT + 1)
    fail($sformatf(
         "lsu: warp 0 issued %0d LSU micro-ops up to pc %0d, expected 64 with pc %0d held",
         var_issued[VAR_LSU][0],
         model.warps[0].pc,
         next_pc
         ));
  expect_exact("64th freed by one completion", 2, 1, -1, STALL_SCOREBOARD);

  release_port(lsu_port);
  final_checks();
  limit_watch  = 1'b0;
  status_watch = 1'b0;
endtask

initial begin
  wait (tests_started);
  if (test_name == "stall_pipeline_exact") begin
    test_stall_pipeline();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "two_faults_one_cycle") begin
    test_two_faults();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "sfu_lsu_outstanding_limit") begin
    test_outstanding_limit();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "lsu_limit_held_at_issue") begin
    test_lsu_limit_at_issue();
    end_test();
  end
end

// Cover points
c_sfu_outstanding_limit :
cover property (@(posedge clk) disable iff (!rst_n) var_at_limit[VAR_SFU]);
c_lsu_outstanding_limit :
cover property (@(posedge clk) disable iff (!rst_n) var_at_limit[VAR_LSU]);
c_mma_outstanding_limit :
cover property (@(posedge clk) disable iff (!rst_n) var_at_limit[VAR_MMA]);
c_sfu_collector_cap :
cover property (@(posedge clk) disable iff (!rst_n) coll_unit_capped[VAR_SFU]);
c_lsu_collector_cap :
cover property (@(posedge clk) disable iff (!rst_n) coll_unit_capped[VAR_LSU]);
c_mma_collector_cap :
cover property (@(posedge clk) disable iff (!rst_n) coll_unit_capped[VAR_MMA]);
c_var_collector_cap :
cover property (@(posedge clk) disable iff (!rst_n) coll_sum_capped);
c_fault_events_back_to_back :
cover property (@(posedge clk) disable iff (!rst_n)
    event_valid && event_out.kind == EVT_FAULT
    ##1 event_valid && event_out.kind == EVT_FAULT && event_out.warp != $past(
    event_out.warp
));
c_faults_raised_together :
cover property (@(posedge clk) disable iff (!rst_n) faults_met_seen);
