// Register-file bank arbitration tests of tb_top

// Every warp gets 32 registers, so each bank holds eight of its rows. The
// hot bank takes the conflicts. In the other banks rows 0 to 3 are only
// read and rows 4 to 7 take the results.
localparam int BANK_HOT = 0;
localparam int BANK_WARP_REGS = 32;
localparam int BANK_WARP_ROWS = BANK_WARP_REGS / NUM_BANKS;
localparam int BANK_SIZE_STEPS = BANK_WARP_REGS / ALLOC_STEP;
localparam int BANK_SOURCE_ROWS = BANK_WARP_ROWS / 2;
localparam int BANK_OLDER_MAX = NUM_COLLECTORS + NUM_WARPS;

// Free RAM cycles we allow a write-buffer entry to drain, full mask and partial
localparam int BANK_DRAIN_FULL = 2;
localparam int BANK_DRAIN_PARTIAL = 4;

// A variable-latency result may wait in the result queue, and its write
// then lands later than we can see, so we check no timing this long after one.
localparam longint BANK_VAR_WINDOW = 128;

string bank_test_names[] = '{
    "bank_one_bank_all_collectors",
    "bank_two_rows_one_collector",
    "bank_urgent_drain_reads",
    "bank_pressure_random"
};

initial begin
  automatic int first = test_names.size();
  test_names = new[first + bank_test_names.size()] (test_names);
  foreach (bank_test_names[i]) test_names[first+i] = bank_test_names[i];
end

// One traced micro-op as the bank checks see it
// reads counts the registers read from each bank by every enabled source,
// sure_reads leaves out sources that a reuse copy may serve. older lists
// the micro-ops in collectors and the open control micro-ops at its issue.
typedef struct {
  int                  warp;
  int unsigned         pc;
  int                  unit;
  bit                  control;
  longint              issue;
  longint              dispatch;
  longint              closed;
  logic [NUM_SRCS-1:0] src_en;
  logic [NUM_SRCS-1:0] reuse;
  int                  src          [NUM_SRCS];
  int                  reads        [NUM_BANKS];
  int                  sure_reads   [NUM_BANKS];
  int                  read_total;
  int                  sure_total;
  int                  dst_bank;
  bit                  fixed_write;
  int                  latency;
  int                  older        [BANK_OLDER_MAX];
  int                  older_count;
} bank_record_t;

// Write-buffer load of one cycle, never below the block's own
typedef struct {
  int   entries [NUM_BANKS];
  int   bookings[NUM_BANKS];
  logic port_busy[NUM_VAR];
} bank_load_t;

typedef struct {
  int     bank;
  longint first;
  longint last;
} bank_booking_t;

typedef struct {
  longint at;
  int     bank;
  int     work;
} bank_landing_t;

bit            bank_watch;
bank_record_t  bank_records        [$];
int            bank_in_collectors  [$];
int            bank_waiting        [longint];
int            bank_open_control   [NUM_WARPS];
int            bank_last_issue     [NUM_WARPS];
bit            bank_port_holding   [NUM_VAR];
bank_load_t    bank_history        [longint];
bank_booking_t bank_bookings       [$];
bank_landing_t bank_landings       [$];
int            bank_work           [NUM_BANKS][$];
longint        bank_slot_taker     [longint];
longint        bank_var_write_last [NUM_BANKS];
longint        bank_var_write_any;
longint        bank_last_trace;
int            bank_held_last;

// Figures of the run
longint        bank_reads_most;
longint        bank_reads_least;
int            bank_checked;
int            bank_exact;
int            bank_exact_beside;
int            bank_at_bound;
int            bank_skipped_queue;
int            bank_refusals;
int            bank_refusals_hot;
int            bank_pair_behind;
int            bank_full_one_bank;
int            bank_turnovers;
int            bank_issue_run;
int            bank_issue_run_peak;
int            bank_held_peak;
int            bank_load_peak      [NUM_BANKS];
int            bank_dispatches;
longint        bank_worst_wait;
string         bank_worst_what;
logic   [31:0] bank_signature;
int            bank_rule_errors;

// Pulses for the cover points
bit            bank_cover_full_one_bank;
bit            bank_cover_turnover;
bit            bank_cover_exact_beside;
bit            bank_cover_pair_behind;
bit            bank_cover_refused;

initial begin
  bank_watch = 1'b0;
  bank_clear();
end

function automatic void bank_clear();
  bank_records.delete();
  bank_in_collectors.delete();
  bank_waiting.delete();
  bank_history.delete();
  bank_bookings.delete();
  bank_landings.delete();
  bank_slot_taker.delete();
  for (int w = 0; w < NUM_WARPS; w++) begin
    bank_open_control[w] = -1;
    bank_last_issue[w] = -1;
  end
  for (int v = 0; v < NUM_VAR; v++) bank_port_holding[v] = 1'b0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    bank_work[b].delete();
    bank_load_peak[b] = 0;
  end
  foreach (bank_var_write_last[b]) bank_var_write_last[b] = -1_000_000;
  bank_var_write_any = -1_000_000;
  bank_last_trace = -10;
  bank_held_last = 0;
  bank_reads_most = 0;
  bank_reads_least = 0;
  bank_checked = 0;
  bank_exact = 0;
  bank_exact_beside = 0;
  bank_at_bound = 0;
  bank_skipped_queue = 0;
  bank_refusals = 0;
  bank_refusals_hot = 0;
  bank_pair_behind = 0;
  bank_full_one_bank = 0;
  bank_turnovers = 0;
  bank_issue_run = 0;
  bank_issue_run_peak = 0;
  bank_held_peak = 0;
  bank_dispatches = 0;
  bank_worst_wait = 0;
  bank_worst_what = "";
  bank_signature = 32'h811C_9DC5;
  bank_rule_errors = 0;
  bank_cover_full_one_bank = 1'b0;
  bank_cover_turnover = 1'b0;
  bank_cover_exact_beside = 1'b0;
  bank_cover_pair_behind = 1'b0;
  bank_cover_refused = 1'b0;
endfunction

function automatic void bank_fail(string msg);
  bank_rule_errors++;
  if (bank_rule_errors <= 10) fail(msg);
endfunction

// Register map of the interface specification
function automatic int bank_of(int w, int r);
  return (r + w) % NUM_BANKS;
endfunction

function automatic int bank_register(int w, int bank, int row);
  return row * NUM_BANKS + ((bank - w) % NUM_BANKS + NUM_BANKS) % NUM_BANKS;
endfunction

function automatic longint bank_key(int w, int unsigned pc);
  return (longint'(w) << 32) | longint'(pc);
endfunction

function automatic int bank_load_at(longint c, int b);
  if (!bank_history.exists(c)) return 0;
  return bank_history[c].entries[b] + bank_history[c].bookings[b];
endfunction

function automatic int bank_var_index(int unit);
  case (unit)
    int'(UNIT_SFU): return VAR_SFU;
    int'(UNIT_LSU): return VAR_LSU;
    int'(UNIT_MMA): return VAR_MMA;
    default:  return -1;
  endcase
endfunction

// Issue
// A source is served by a reuse copy only when the warp's micro-op just
// before named the same register in the same position with its reuse bit
// and was dispatched by this issue cycle, so we count it as a possible read.
function automatic void bank_issue(int w, int unsigned pc);
  bank_record_t r;
  bank_record_t p;
  uop_t u;
  logic [NUM_SRCS-1:0] served = '0;
  int seen[$];
  int sure_seen[$];
  if (model.warps[w].prog == null || !model.warps[w].prog.has(pc)) return;
  u = model.warps[w].prog.get(pc);

  if (bank_last_issue[w] >= 0) begin
    p = bank_records[bank_last_issue[w]];
    if (!p.control && p.dispatch >= 0 && p.dispatch <= cycle) begin
      for (int i = 0; i < NUM_SRCS; i++)
        served[i] = p.reuse[i] && p.src_en[i] && u.src_en[i] && p.src[i] == int'(u.src[i]);
    end
  end

  r.warp = w;
  r.pc = pc;
  r.unit = int'(u.unit);
  r.control = u.unit == UNIT_CTRL;
  r.issue = cycle;
  r.dispatch = -1;
  r.closed = -1;
  r.src_en = u.src_en;
  r.reuse = u.reuse;
  r.read_total = 0;
  r.sure_total = 0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    r.reads[b] = 0;
    r.sure_reads[b] = 0;
  end
  for (int i = 0; i < NUM_SRCS; i++) begin
    int reg_num = int'(u.src[i]);
    r.src[i] = reg_num;
    if (!u.src_en[i] || u.src[i] == ZERO_REG) continue;
    if (!(reg_num inside {seen})) begin
      seen.push_back(reg_num);
      r.reads[bank_of(w, reg_num)]++;
      r.read_total++;
    end
    if (!served[i] && !(reg_num inside {sure_seen})) begin
      sure_seen.push_back(reg_num);
      r.sure_reads[bank_of(w, reg_num)]++;
      r.sure_total++;
    end
  end
  r.dst_bank = -1;
  r.fixed_write = 1'b0;
  r.latency = 0;
  if (!r.control && u.dst_en && u.dst != ZERO_REG) begin
    r.dst_bank = bank_of(w, int'(u.dst));
    r.fixed_write = u.unit inside {UNIT_ALU, UNIT_FMA};
    r.latency = u.unit == UNIT_FMA ? SPEC_FMA_LATENCY : SPEC_ALU_LATENCY;
  end

  // Micro-ops ahead of it
  r.older_count = 0;
  foreach (bank_in_collectors[i]) begin
    if (r.older_count < BANK_OLDER_MAX) r.older[r.older_count++] = bank_in_collectors[i];
  end
  for (int x = 0; x < NUM_WARPS; x++) begin
    if (bank_open_control[x] >= 0 && r.older_count < BANK_OLDER_MAX)
      r.older[r.older_count++] = bank_open_control[x];
  end

  bank_records.push_back(r);
  bank_reads_most += longint'(r.read_total);
  bank_reads_least += longint'(r.sure_total);
  bank_last_issue[w] = bank_records.size() - 1;
  if (r.control) bank_open_control[w] = bank_records.size() - 1;
  else begin
    if (bank_waiting.exists(bank_key(w, pc)))
      bank_fail($sformatf("bank: warp %0d pc %0d issued again before its dispatch", w, pc));
    bank_waiting[bank_key(w, pc)] = bank_records.size() - 1;
    bank_in_collectors.push_back(bank_records.size() - 1);
  end
endfunction

// Timing of one dispatch
// Each bank grants the oldest collector that requests it, so a micro-op
// waits on a bank at most for the reads of older micro-ops still in
// collectors and for the cycles in which the bank may refuse reads for an
// urgent drain. Once read it waits at most one cycle for each older
// dispatch, writeback slot taken ahead of it, cycle with a write credit
// that may be short and cycle with its port busy. An LSU micro-op also
// waits for the older ones of its warp. With nothing ahead the bound is
// the issue cycle plus 3.
function automatic void bank_check(int seq);
  bank_record_t x = bank_records[seq];
  bank_record_t y;
  longint t = x.issue;
  longint d = x.dispatch;
  longint floor_cycle = x.issue + 3;
  longint bound;
  longint calm_bound;
  int older_reads[NUM_BANKS];
  int urgent_cycles[NUM_BANKS];
  int least = 1;
  int span = 1;
  int calm_span = 1;
  int slack = 0;
  int elsewhere = 0;
  int v = bank_var_index(x.unit);

  // Sources in one bank are read in different cycles
  for (int b = 0; b < NUM_BANKS; b++) begin
    older_reads[b] = 0;
    urgent_cycles[b] = 0;
    if (x.sure_reads[b] > least) least = x.sure_reads[b];
  end
  if (d < t + 2 + longint'(least))
    bank_fail($sformatf(
              "bank: warp %0d pc %0d issued in %0d was dispatched in %0d, before issue + %0d",
              x.warp,
              x.pc,
              t,
              d,
              2 + least
              ));
  if (d - t > bank_worst_wait) begin
    bank_worst_wait = d - t;
    bank_worst_what = $sformatf("warp %0d pc %0d unit %0d issued %0d dispatched %0d", x.warp, x.pc,
                                x.unit, t, d);
  end

  // A result write we cannot time may fill a bank or stop the bookings
  for (int b = 0; b < NUM_BANKS; b++) begin
    if ((x.reads[b] > 0 || (x.fixed_write && x.dst_bank == b))
        && bank_var_write_last[b] >= t - BANK_VAR_WINDOW) begin
      bank_skipped_queue++;
      return;
    end
  end
  if (x.fixed_write && bank_var_write_any >= t - BANK_VAR_WINDOW) begin
    bank_skipped_queue++;
    return;
  end

  // Older micro-ops that may still read in the cycle after the issue
  for (int k = 0; k < x.older_count; k++) begin
    y = bank_records[x.older[k]];
    if (y.control) begin
      if (y.closed >= 0 && y.closed <= t) continue;
      slack++;
    end else begin
      if (y.dispatch >= 0 && y.dispatch <= t + 2) continue;
      if (y.dispatch >= 0 && y.dispatch < d) slack++;
      if (x.unit == int'(UNIT_LSU) && y.unit == int'(UNIT_LSU) && y.warp == x.warp
          && y.dispatch + 1 > floor_cycle)
        floor_cycle = y.dispatch + 1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      older_reads[b] += y.reads[b];
      if (y.reads[b] > 0 && x.reads[b] == 0) elsewhere++;
    end
  end

  // Urgent drains on the banks it reads
  for (longint c = t - 1; c <= d - 2; c++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (x.reads[b] > 0 && bank_load_at(c, b) >= WBUF_ENTRIES) urgent_cycles[b]++;
    end
  end
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (x.reads[b] == 0) continue;
    if (older_reads[b] + x.reads[b] > calm_span) calm_span = older_reads[b] + x.reads[b];
    if (older_reads[b] + x.reads[b] + urgent_cycles[b] > span)
      span = older_reads[b] + x.reads[b] + urgent_cycles[b];
  end

  // Writeback slot booked by an earlier dispatch, and write credits
  if (x.fixed_write) begin
    for (longint c = t + 3; c < d; c++) begin
      longint slot = c + longint'(x.latency);
      if (bank_slot_taker.exists(slot) && bank_slot_taker[slot] < c) slack++;
    end
    for (longint c = t + longint'(least); c < d; c++) begin
      if (bank_load_at(c, x.dst_bank) >= WBUF_ENTRIES) slack++;
    end
  end

  // Port register still holding an earlier offer
  if (v >= 0) begin
    for (longint c = t + 2; c < d; c++) begin
      if (bank_history.exists(c) && bank_history[c].port_busy[v]) slack++;
    end
  end

  calm_bound = t + longint'(calm_span) + 2;
  if (floor_cycle > calm_bound) calm_bound = floor_cycle;
  calm_bound += longint'(slack);
  bound = t + longint'(span) + 2;
  if (floor_cycle > bound) bound = floor_cycle;
  bound += longint'(slack);
  bank_checked++;
  if (bound == t + 3) begin
    bank_exact++;
    if (elsewhere >= NUM_COLLECTORS / 2) begin
      bank_exact_beside++;
      bank_cover_exact_beside = 1'b1;
    end
  end

  // Held past the bound without drains, so a drain refused its reads
  if (d > calm_bound) begin
    bank_refusals++;
    bank_cover_refused = 1'b1;
    if (urgent_cycles[BANK_HOT] > 0) bank_refusals_hot++;
  end
  if (d == bound) bank_at_bound++;
  if (d > bound)
    bank_fail($sformatf(
              "bank: warp %0d pc %0d issued in %0d was dispatched in %0d, the oldest-first bound is %0d (span %0d, %0d cycles of older dispatches, slots, credits or port)",
              x.warp,
              x.pc,
              t,
              d,
              bound,
              span,
              slack
              ));
endfunction

// A second read in one bank with a younger reader of that bank behind it
function automatic void bank_check_pair(int seq);
  bank_record_t x = bank_records[seq];
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (x.sure_reads[b] < 2) continue;
    for (int k = seq + 1; k < bank_records.size(); k++) begin
      if (bank_records[k].issue > x.dispatch - 3) break;
      if (bank_records[k].reads[b] > 0) begin
        bank_pair_behind++;
        bank_cover_pair_behind = 1'b1;
        return;
      end
    end
  end
endfunction

function automatic void bank_dispatch(int unit, disp_t d);
  bank_record_t x;
  longint key = bank_key(int'(d.warp), d.pc);
  int seq;
  bank_dispatches++;
  bank_signature = (bank_signature ^ 32'(cycle)) * 32'h0100_0193;
  bank_signature = (bank_signature ^ {21'd0, 3'(unit), 8'(d.warp)}) * 32'h0100_0193;
  bank_signature = (bank_signature ^ d.pc) * 32'h0100_0193;

  // The model reports a dispatch that matches no issue
  if (!bank_waiting.exists(key)) return;
  seq = bank_waiting[key];
  bank_waiting.delete(key);
  foreach (bank_in_collectors[i]) begin
    if (bank_in_collectors[i] == seq) begin
      bank_in_collectors.delete(i);
      break;
    end
  end
  x = bank_records[seq];
  x.dispatch = cycle;
  bank_records[seq] = x;
  bank_check(seq);
  bank_check_pair(seq);

  // Booking, slot and write-buffer entry of a fixed-latency result
  if (x.fixed_write) begin
    bank_bookings.push_back('{x.dst_bank, cycle - 1, cycle + longint'(x.latency) + 1});
    if (bank_history.exists(cycle - 1)) begin
      bank_load_t earlier = bank_history[cycle-1];
      earlier.bookings[x.dst_bank]++;
      bank_history[cycle-1] = earlier;
    end
    bank_landings.push_back('{cycle + longint'(x.latency) + 1, x.dst_bank,
                              d.mask == '1 ? BANK_DRAIN_FULL : BANK_DRAIN_PARTIAL});
    bank_slot_taker[cycle+longint'(x.latency)] = cycle;
  end
endfunction

function automatic void bank_var_write(vres_t r);
  if (!r.dst_en) return;
  bank_var_write_any = cycle;
  bank_var_write_last[bank_of(int'(r.warp), int'(r.dst))] = cycle;
  bank_work[bank_of(int'(r.warp), int'(r.dst))].push_back(
      r.mask == '1 ? BANK_DRAIN_FULL : BANK_DRAIN_PARTIAL);
endfunction

function automatic void bank_event(event_t e);
  int w = int'(e.warp);
  if (e.kind == EVT_LAUNCH) begin
    bank_last_issue[w] = -1;
    return;
  end
  if (bank_open_control[w] >= 0) begin
    bank_record_t r = bank_records[bank_open_control[w]];
    r.closed = cycle;
    bank_records[bank_open_control[w]] = r;
    bank_open_control[w] = -1;
  end
  if (e.kind != EVT_RESUME) bank_last_issue[w] = -1;
endfunction

// Write buffers at most as full as we can prove
// An entry drains only in cycles in which no collector may want its bank,
// and we drain the entry with the most work left first, which is the
// slowest order the buffer could take.
function automatic void bank_track(logic port_valid[NUM_VAR]);
  bank_load_t now;
  bit wanted[NUM_BANKS];
  for (int b = 0; b < NUM_BANKS; b++) wanted[b] = 1'b0;
  foreach (bank_in_collectors[i]) begin
    for (int b = 0; b < NUM_BANKS; b++)
      if (bank_records[bank_in_collectors[i]].reads[b] > 0) wanted[b] = 1'b1;
  end
  for (int w = 0; w < NUM_WARPS; w++) begin
    if (bank_open_control[w] < 0) continue;
    for (int b = 0; b < NUM_BANKS; b++)
      if (bank_records[bank_open_control[w]].reads[b] > 0) wanted[b] = 1'b1;
  end

  for (int b = 0; b < NUM_BANKS; b++) begin
    if (!wanted[b] && bank_work[b].size() > 0) begin
      int most = 0;
      for (int i = 1; i < bank_work[b].size(); i++)
        if (bank_work[b][i] > bank_work[b][most]) most = i;
      bank_work[b][most]--;
      if (bank_work[b][most] == 0) bank_work[b].delete(most);
    end
  end
  for (int i = bank_landings.size() - 1; i >= 0; i--) begin
    if (bank_landings[i].at <= cycle) begin
      bank_work[bank_landings[i].bank].push_back(bank_landings[i].work);
      bank_landings.delete(i);
    end
  end

  for (int b = 0; b < NUM_BANKS; b++) begin
    now.entries[b]  = bank_work[b].size() < WBUF_ENTRIES ? bank_work[b].size() : WBUF_ENTRIES;
    now.bookings[b] = 0;
  end
  for (int i = bank_bookings.size() - 1; i >= 0; i--) begin
    if (bank_bookings[i].last < cycle) bank_bookings.delete(i);
    else if (bank_bookings[i].first <= cycle) now.bookings[bank_bookings[i].bank]++;
  end
  for (int v = 0; v < NUM_VAR; v++) now.port_busy[v] = port_valid[v] === 1'b1;
  bank_history[cycle] = now;
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (now.entries[b] + now.bookings[b] > bank_load_peak[b])
      bank_load_peak[b] = now.entries[b] + now.bookings[b];
  end
endfunction

// Collectors held in this cycle, all of them waiting on one bank
function automatic void bank_held(bit dispatched);
  int held = bank_in_collectors.size();
  if (held > NUM_COLLECTORS)
    bank_fail($sformatf("bank: %0d micro-ops hold collectors, there are %0d", held, NUM_COLLECTORS
              ));
  if (held > bank_held_peak) bank_held_peak = held;
  if (held == NUM_COLLECTORS) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit all = 1'b1;
      foreach (bank_in_collectors[i])
        if (bank_records[bank_in_collectors[i]].reads[b] == 0) all = 1'b0;
      if (all) begin
        bank_full_one_bank++;
        bank_cover_full_one_bank = 1'b1;
        break;
      end
    end
  end
  if (dispatched && trace_valid === 1'b1 && bank_held_last == NUM_COLLECTORS) begin
    bank_turnovers++;
    bank_cover_turnover = 1'b1;
  end
  bank_held_last = held;
endfunction

function automatic void bank_sample();
  logic valid[NUM_VAR] = '{sfu_valid, lsu_valid, mma_valid};
  logic ready[NUM_VAR] = '{sfu_ready, lsu_ready, mma_ready};
  disp_t offer[NUM_VAR] = '{sfu_disp, lsu_disp, mma_disp};
  int unit_of[NUM_VAR] = '{int'(UNIT_SFU), int'(UNIT_LSU), int'(UNIT_MMA)};
  bit dispatched = 1'b0;
  bank_cover_full_one_bank = 1'b0;
  bank_cover_turnover = 1'b0;
  bank_cover_exact_beside = 1'b0;
  bank_cover_pair_behind = 1'b0;
  bank_cover_refused = 1'b0;

  // Dispatches
  if (alu_valid === 1'b1) begin
    bank_dispatch(int'(UNIT_ALU), alu_disp);
    dispatched = 1'b1;
  end
  if (fma_valid === 1'b1) begin
    bank_dispatch(int'(UNIT_FMA), fma_disp);
    dispatched = 1'b1;
  end
  for (int v = 0; v < NUM_VAR; v++) begin
    if (valid[v] === 1'b1 && !bank_port_holding[v]) begin
      bank_dispatch(unit_of[v], offer[v]);
      dispatched = 1'b1;
    end
    bank_port_holding[v] = valid[v] === 1'b1 && ready[v] !== 1'b1;
  end

  // Results that enter the result queue with a destination
  if (sfu_result_valid === 1'b1 && sfu_result_ready === 1'b1) bank_var_write(sfu_result);
  if (lsu_result_valid === 1'b1 && lsu_result_ready === 1'b1) bank_var_write(lsu_result);
  if (mma_result_valid === 1'b1 && mma_result_ready === 1'b1) bank_var_write(mma_result);

  if (event_valid === 1'b1) bank_event(event_out);
  bank_track(valid);
  bank_held(dispatched);

  // Issue
  if (trace_valid === 1'b1) begin
    bank_issue(int'(trace.warp), trace.pc);
    bank_issue_run = bank_last_trace == cycle - 1 ? bank_issue_run + 1 : 1;
    if (bank_issue_run > bank_issue_run_peak) bank_issue_run_peak = bank_issue_run;
    bank_last_trace = cycle;
  end
endfunction

// Runs after the testbench has driven the inputs of the cycle
always begin
  @(negedge clk);
  #2;
  if (!rst_n) bank_clear();
  else if (env_ready && bank_watch) bank_sample();
end

task automatic bank_start();
  start_clean();
  bank_clear();
  bank_watch = 1'b1;
endtask

// Every traced micro-op was dispatched and READ_COUNT lies between the
// reads with every reuse copy lost and with every possible one used
task automatic bank_finish(string name);
  logic [31:0] reads;
  final_checks();
  if (bank_in_collectors.size() != 0 || bank_waiting.size() != 0)
    fail($sformatf("bank: %0d traced micro-ops never dispatched", bank_waiting.size()));
  for (int w = 0; w < NUM_WARPS; w++) begin
    if (bank_open_control[w] >= 0)
      fail($sformatf("bank: warp %0d control micro-op sent no event", w));
  end
  apb_read(ADDR_READ_COUNT, reads);
  if (reads < 32'(bank_reads_least) || reads > 32'(bank_reads_most))
    fail($sformatf("bank: READ_COUNT reads %0d, expected %0d to %0d", reads, bank_reads_least,
                   bank_reads_most));
  bank_watch = 1'b0;
  $display("INFO %s: %0d micro-ops traced, %0d dispatched, READ_COUNT %0d (expected %0d to %0d)",
           name, bank_records.size(), bank_dispatches, reads, bank_reads_least, bank_reads_most);
  $display("INFO %s: %0d dispatches checked against the oldest-first bound, %0d of them at issue + 3 exactly, %0d left out behind result-queue writes",
           name, bank_checked, bank_exact, bank_skipped_queue);
  $display("INFO %s: %0d dispatches on the bound itself, %0d at issue + 3 beside older collectors on other banks",
           name, bank_at_bound, bank_exact_beside);
  $display("INFO %s: %0d dispatches later than the bound without drains (%0d of them reading the hot bank)",
           name, bank_refusals, bank_refusals_hot);
  $display("INFO %s: collectors held at most %0d, all of them on one bank in %0d cycles, %0d issues into a collector freed in that cycle",
           name, bank_held_peak, bank_full_one_bank, bank_turnovers);
  $display("INFO %s: %0d second reads with a younger reader behind, longest issue run %0d, longest wait %0d (%s)",
           name, bank_pair_behind, bank_issue_run_peak, bank_worst_wait, bank_worst_what);
  $display("INFO %s: write-buffer load bound peaks %0d %0d %0d %0d", name, bank_load_peak[0],
           bank_load_peak[1], bank_load_peak[2], bank_load_peak[3]);
  $display("INFO %s: dispatch signature %08h", name, bank_signature);
endtask

// A test fails when its case never came up
function automatic void bank_expect(string name, string what, int count);
  if (count == 0) fail($sformatf("%s: no %s in the run", name, what));
endfunction

// Programs
// Every register is written with its lane number, warp and register in
// the prologue, so a read of the wrong row or lane shows in the operands.
function automatic int bank_lane_reg(int w);
  return bank_register(w, (BANK_HOT + 1) % NUM_BANKS, 0);
endfunction

function automatic int bank_addr_reg(int w);
  return bank_register(w, (BANK_HOT + 2) % NUM_BANKS, 0);
endfunction

// Read-only register of a cold bank (1 to 3 banks past the hot one)
function automatic int bank_cold_source(int w, int offset, int row);
  return bank_register(w, (BANK_HOT + offset) % NUM_BANKS, row % BANK_SOURCE_ROWS);
endfunction

// Result register of a cold bank, numbered 0 to 11
function automatic int bank_cold_dst(int w, int index);
  int i = index % (3 * BANK_SOURCE_ROWS);
  return bank_register(w, (BANK_HOT + 1 + i % 3) % NUM_BANKS, BANK_SOURCE_ROWS + i / 3);
endfunction

function automatic void bank_prologue(cws_builder b, int w);
  int lane = bank_lane_reg(w);
  int addr = bank_addr_reg(w);
  void'(b.lane(lane));
  void'(b.alu(ALU_ADDI, addr, lane, -1, -1, DATA_REGION + w * WARP_STRIDE));
  for (int r = 0; r < BANK_WARP_REGS; r++) begin
    if (r == lane || r == addr) continue;
    void'(b.alu(ALU_ADDI, r, lane, -1, -1, (w << 24) | (r << 16) | 32'h0000_A500));
  end
endfunction

// Rows of the hot bank, distinct
function automatic void bank_rows(cws_rng r, int count, output int rows[NUM_SRCS]);
  int pool[$];
  for (int i = 0; i < BANK_WARP_ROWS; i++) pool.push_back(i);
  for (int i = 0; i < NUM_SRCS; i++) begin
    int pick = r.range(0, pool.size() - 1);
    rows[i] = i < count ? pool[pick] : -1;
    if (i < count) pool.delete(pick);
  end
endfunction

// Two or three sources, every one in the hot bank at its own row
function automatic int unsigned bank_hot_op(cws_builder b, cws_rng r, int w, int count, int dst);
  int ops[6] = '{ALU_ADD, ALU_SUB, ALU_XOR, ALU_AND, ALU_OR, ALU_SLT};
  int rows[NUM_SRCS];
  int src[NUM_SRCS];
  bank_rows(r, count, rows);
  for (int i = 0; i < NUM_SRCS; i++)
    src[i] = rows[i] < 0 ? -1 : bank_register(w, BANK_HOT, rows[i]);
  if (count == 1) return b.alu(ALU_ADDI, dst, src[0], -1, -1, r.next());
  if (count == 2) return b.alu(ops[r.range(0, 5)], dst, src[0], src[1]);
  if (r.percent(50)) return b.fma(dst, src[0], src[1], src[2], r.range(0, 1));
  return b.alu(ALU_SEL, dst, src[0], src[1], src[2]);
endfunction

// One to three sources, each in a different cold bank
function automatic int unsigned bank_cold_op(cws_builder b, cws_rng r, int w, int count, int dst);
  int offsets[$] = '{1, 2, 3};
  int src[NUM_SRCS];
  for (int i = 0; i < NUM_SRCS; i++) begin
    int pick = r.range(0, offsets.size() - 1);
    src[i] = i < count ? bank_cold_source(w, offsets[pick], r.range(0, BANK_SOURCE_ROWS - 1)) : -1;
    offsets.delete(pick);
  end
  if (count == 1) return b.alu(ALU_ADDI, dst, src[0], -1, -1, r.next());
  if (count == 2) return b.alu(ALU_XOR, dst, src[0], src[1]);
  return b.fma(dst, src[0], src[1], src[2]);
endfunction

function automatic int unsigned bank_zero_op(cws_builder b, int dst);
  return b.alu(ALU_ADD, dst, int'(ZERO_REG), int'(ZERO_REG));
endfunction

// R(dst) = (lane >> bit) & 1, using R(tmp)
function automatic void bank_lane_bit(cws_builder b, int w, int dst, int bit_index, int tmp);
  void'(b.movi(tmp, bit_index));
  void'(b.alu(ALU_SHR, dst, bank_lane_reg(w), tmp));
  void'(b.movi(tmp, 1));
  void'(b.alu(ALU_AND, dst, dst, tmp));
endfunction

// All warps in CTA 0, so the BAR after the prologue starts them together
// with the write buffers drained
task automatic bank_launch_all(cws_program progs[NUM_WARPS]);
  for (int w = 0; w < NUM_WARPS; w++)
    launch(w, progs[w], '1, 0, NUM_WARPS, w * BANK_SIZE_STEPS, BANK_SIZE_STEPS);
endtask

// Eight collectors on one bank
// Phase one reads only the hot bank. Phase two puts cold and R255
// micro-ops between them, which need no hot read and should leave at
// issue + 3 while the hot readers wait.
localparam int BANK_PHASE_OPS = 48;

task automatic test_bank_one_bank();
  cws_program progs[NUM_WARPS];
  bank_start();
  for (int w = 0; w < NUM_WARPS; w++) begin
    cws_builder b = new();
    cws_rng r = new(longint'(seed) * 131 + longint'(w));
    bank_prologue(b, w);
    void'(b.bar());
    for (int i = 0; i < BANK_PHASE_OPS; i++)
      void'(bank_hot_op(b, r, w, 2 + i % 2, bank_cold_dst(w, i)));
    for (int i = 0; i < BANK_PHASE_OPS; i++) begin
      case (i % 4)
        0: void'(bank_hot_op(b, r, w, 2, bank_cold_dst(w, i)));
        2: void'(bank_hot_op(b, r, w, 3, bank_cold_dst(w, i)));
        1: void'(bank_cold_op(b, r, w, r.range(1, 3), bank_cold_dst(w, i)));
        default: begin
          if (r.percent(50)) void'(bank_zero_op(b, bank_cold_dst(w, i)));
          else void'(bank_cold_op(b, r, w, r.range(1, 3), bank_cold_dst(w, i)));
        end
      endcase
    end
    b.dump_and_exit(bank_addr_reg(w), 0, BANK_WARP_REGS);
    progs[w] = b.prog;
  end
  bank_launch_all(progs);
  bank_finish("bank_one_bank_all_collectors");
  bank_expect("bank_one_bank_all_collectors", "cycle with every collector on the hot bank",
              bank_full_one_bank);
  bank_expect("bank_one_bank_all_collectors", "issue into a collector freed by a dispatch",
              bank_turnovers);
  bank_expect("bank_one_bank_all_collectors", "dispatch at issue + 3", bank_exact);
endtask

// Two rows of one bank in one collector
// Warps 0 to 5 read two hot rows and one cold register per micro-op, with
// the pair in every pair of source positions. Warps 6 to 15 read the hot
// bank alone, one or two rows at a time.
localparam int BANK_PAIR_WARPS = 6;
localparam int BANK_PAIR_OPS = 60;
localparam int BANK_SINGLE_OPS = 72;

task automatic test_bank_two_rows();
  cws_program progs[NUM_WARPS];
  bank_start();
  for (int w = 0; w < NUM_WARPS; w++) begin
    cws_builder b = new();
    cws_rng r = new(longint'(seed) * 137 + longint'(w));
    bank_prologue(b, w);
    void'(b.bar());
    if (w < BANK_PAIR_WARPS) begin
      for (int i = 0; i < BANK_PAIR_OPS; i++) begin
        int rows[NUM_SRCS];
        int src[NUM_SRCS];
        int cold = i % 3;
        int next = 0;
        int dst = i % 2 == 0 ? int'(ZERO_REG) : bank_cold_dst(w, i);
        bank_rows(r, 2, rows);
        for (int s = 0; s < NUM_SRCS; s++) begin
          if (s == cold) src[s] = bank_cold_source(w, r.range(1, 3), r.range(0, 3));
          else src[s] = bank_register(w, BANK_HOT, rows[next++]);
        end
        if (r.percent(50)) void'(b.fma(dst, src[0], src[1], src[2]));
        else void'(b.alu(ALU_SEL, dst, src[0], src[1], src[2]));
      end
    end else begin
      for (int i = 0; i < BANK_SINGLE_OPS; i++)
        void'(bank_hot_op(b, r, w, r.range(1, 2), bank_cold_dst(w, i)));
    end
    b.dump_and_exit(bank_addr_reg(w), 0, BANK_WARP_REGS);
    progs[w] = b.prog;
  end
  bank_launch_all(progs);
  bank_finish("bank_two_rows_one_collector");
  bank_expect("bank_two_rows_one_collector", "second read with a younger reader behind it",
              bank_pair_behind);
  bank_expect("bank_two_rows_one_collector", "dispatch at issue + 3", bank_exact);
endtask

// Partial writes into the hot bank against its readers
// Warps 0 to 5 run if/else regions whose paths write every hot row with
// half the lanes, then read the merged rows back. Warps 6 to 15 keep the
// hot bank's RAM busy, so the writes drain only once they are urgent.
localparam int BANK_WRITER_WARPS = 6;
localparam int BANK_REGIONS = 6;
localparam int BANK_READER_OPS = 160;

function automatic void bank_partial_writes(cws_builder b, cws_rng r, int w, int salt);
  for (int row = 0; row < BANK_WARP_ROWS; row++) begin
    int dst = bank_register(w, BANK_HOT, row);
    if (row % 2 == 0) void'(b.movi(dst, (salt << 16) | (w << 8) | row));
    else void'(b.alu(ALU_ADDI, dst, bank_cold_source(w, 1 + row % 3, row), -1, -1, salt + row));
  end
endfunction

task automatic test_bank_urgent_drain();
  cws_program progs[NUM_WARPS];
  bank_start();
  for (int w = 0; w < NUM_WARPS; w++) begin
    cws_builder b = new();
    cws_rng r = new(longint'(seed) * 139 + longint'(w));
    bank_prologue(b, w);
    void'(b.bar());
    if (w < BANK_WRITER_WARPS) begin
      for (int k = 0; k < BANK_REGIONS; k++) begin
        cws_region region;
        int cond = bank_cold_dst(w, 0);
        bank_lane_bit(b, w, cond, (w + k) % 5, bank_cold_dst(w, 1));
        region = b.if_begin(cond, k % NUM_CBARRIERS);
        bank_partial_writes(b, r, w, 2 * k + 1);
        b.if_else(region);
        bank_partial_writes(b, r, w, 2 * k + 2);
        b.if_end(region);
        for (int i = 0; i < 4; i++) void'(bank_hot_op(b, r, w, 3, bank_cold_dst(w, 2 + i)));
      end
    end else begin
      for (int i = 0; i < BANK_READER_OPS; i++)
        void'(bank_hot_op(b, r, w, 2 + i % 2, bank_cold_dst(w, i)));
    end
    b.dump_and_exit(bank_addr_reg(w), 0, BANK_WARP_REGS);
    progs[w] = b.prog;
  end
  bank_launch_all(progs);
  bank_finish("bank_urgent_drain_reads");
  bank_expect("bank_urgent_drain_reads", "hot read held past its bound while the bank could drain",
              bank_refusals_hot);
endtask

// Seeded mix weighted to one or two hot banks
// Three quarters of the sources sit in the hot banks and half the results
// go there too. Reuse flags, R255 sources, loads and stores, SFU work and
// short divergent regions are mixed in, with the SFU and LSU refusing at
// random.
localparam int BANK_RANDOM_OPS = 160;

function automatic int bank_random_source(cws_rng r, int w, logic [NUM_BANKS-1:0] hot);
  int bank;
  if (r.percent(6)) return int'(ZERO_REG);
  if (r.percent(75)) begin
    do bank = r.range(0, NUM_BANKS - 1); while (!hot[bank]);
  end else bank = r.range(0, NUM_BANKS - 1);
  return bank_register(w, bank, r.range(0, BANK_WARP_ROWS - 1));
endfunction

// Any register but the lane, address, condition and scratch ones
function automatic int bank_random_dst(cws_rng r, int w, logic [NUM_BANKS-1:0] hot);
  int reg_num;
  do begin
    int bank;
    if (r.percent(50)) begin
      do bank = r.range(0, NUM_BANKS - 1); while (!hot[bank]);
    end else bank = r.range(0, NUM_BANKS - 1);
    reg_num = bank_register(w, bank, r.range(0, BANK_WARP_ROWS - 1));
  end while (reg_num == bank_lane_reg(w) || reg_num == bank_addr_reg(w)
      || reg_num == bank_cold_dst(w, 0) || reg_num == bank_cold_dst(w, 1));
  return reg_num;
endfunction

function automatic void bank_random_ops(cws_builder b, cws_rng r, int w, logic [NUM_BANKS-1:0] hot,
                                       int count);
  for (int i = 0; i < count; i++) begin
    int unsigned at;
    int dst = bank_random_dst(r, w, hot);
    int a = bank_random_source(r, w, hot);
    int c2 = bank_random_source(r, w, hot);
    int c3 = bank_random_source(r, w, hot);
    int pick = r.range(0, 99);
    if (pick < 40)
      at = b.alu(r.range(0, NUM_ALU_OPS - 1), dst, a, c2, r.percent(40) ? c3 : -1, r.next());
    else if (pick < 62) at = b.fma(dst, a, c2, c3, r.range(0, 2));
    else if (pick < 75) at = b.sfu(r.range(0, 3), dst, a, r.next());
    else if (pick < 87) at = b.load(dst, bank_addr_reg(w), 32 * r.range(0, 7));
    else at = b.store(bank_addr_reg(w), a, 32 * r.range(0, 7));
    if (r.percent(25)) b.set_reuse(at, 3'(r.range(1, 7)));
  end
endfunction

function automatic cws_program bank_random_program(int w, cws_rng r, logic [NUM_BANKS-1:0] hot);
  cws_builder b = new();
  int done = 0;
  int region_count = 0;
  bank_prologue(b, w);
  while (done < BANK_RANDOM_OPS) begin
    if (r.percent(6)) begin
      cws_region region;
      int cond = bank_cold_dst(w, 0);
      bank_lane_bit(b, w, cond, r.range(0, 4), bank_cold_dst(w, 1));
      region = b.if_begin(cond, region_count++ % NUM_CBARRIERS);
      bank_random_ops(b, r, w, hot, r.range(2, 5));
      b.if_else(region);
      bank_random_ops(b, r, w, hot, r.range(2, 5));
      b.if_end(region);
      done += 8;
    end else begin
      int n = r.range(1, 6);
      bank_random_ops(b, r, w, hot, n);
      done += n;
    end
  end
  b.dump_and_exit(bank_addr_reg(w), 0, BANK_WARP_REGS);
  return b.prog;
endfunction

task automatic test_bank_random();
  cws_rng r = new(longint'(seed) * 149 + 3);
  logic [NUM_BANKS-1:0] hot = '0;
  hot[r.range(0, NUM_BANKS - 1)] = 1'b1;
  if (r.percent(50)) hot[r.range(0, NUM_BANKS - 1)] = 1'b1;
  sfu_port.ready_pct = r.range(30, 100);
  sfu_port.lat_min = 1;
  sfu_port.lat_max = r.range(1, 30);
  lsu_port.ready_pct = r.range(30, 100);
  lsu_port.lat_min = 1;
  lsu_port.lat_max = r.range(1, 60);
  fe.gap_pct = r.range(0, 20);
  fe.gap_max = r.range(1, 4);
  $display("INFO bank_pressure_random: hot banks %b, SFU ready %0d%% latency to %0d, LSU ready %0d%% latency to %0d",
           hot, sfu_port.ready_pct, sfu_port.lat_max, lsu_port.ready_pct, lsu_port.lat_max);
  bank_start();
  if (r.percent(50)) apb_write(ADDR_POLICY, 1);
  for (int w = 0; w < NUM_WARPS; w++) begin
    cws_rng program_rng = new(longint'(seed) * 151 + longint'(w) * 7);
    launch(w, bank_random_program(w, program_rng, hot), '1, w, 1, w * BANK_SIZE_STEPS,
           BANK_SIZE_STEPS);
  end
  bank_finish("bank_pressure_random");
  bank_expect("bank_pressure_random", "dispatch checked against its bound", bank_checked);
endtask

initial begin
  wait (tests_started);
  if (test_name == "bank_one_bank_all_collectors") begin
    test_bank_one_bank();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "bank_two_rows_one_collector") begin
    test_bank_two_rows();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "bank_urgent_drain_reads") begin
    test_bank_urgent_drain();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "bank_pressure_random") begin
    test_bank_random();
    end_test();
  end
end

// Cover points
c_bank_every_collector_one_bank :
cover property (@(posedge clk) disable iff (!rst_n) bank_cover_full_one_bank);
c_bank_issue_into_freed_collector :
cover property (@(posedge clk) disable iff (!rst_n) bank_cover_turnover);
c_bank_exact_beside_conflicts :
cover property (@(posedge clk) disable iff (!rst_n) bank_cover_exact_beside);
c_bank_second_row_younger_behind :
cover property (@(posedge clk) disable iff (!rst_n) bank_cover_pair_behind);
c_bank_read_held_by_drain :
cover property (@(posedge clk) disable iff (!rst_n) bank_cover_refused);
