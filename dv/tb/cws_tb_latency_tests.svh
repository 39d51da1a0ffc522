// Fixed-latency result tests of tb_top

// Registers of the programs: R2 to R7 hold seeds and are never written
// again, results go to R8 and up.
localparam int LAT_FIRST_SEED = 2;
localparam int LAT_SEEDS = 6;
localparam int LAT_FIRST_DST = LAT_FIRST_SEED + LAT_SEEDS;
localparam int LAT_REGS = 32;
localparam int LAT_CHAIN = 16;
localparam int LAT_FINISH_LIMIT = 5000;

// The exact issue and dispatch cycles are claimed only with few results in
// flight, so a full scoreboard or a short write credit never explains a
// late cycle.
localparam int LAT_EXACT_OUTSTANDING = 4;
localparam int LAT_EXACT_BANK_WRITES = 2;
localparam longint LAT_DRAIN_WINDOW = 8;

// Default operations of the port models: a ^ b ^ c ^ imm, a * b + c + imm
localparam int LAT_ALU_MIX = 20;
localparam int LAT_FMA_MIX = 2;

// ALU dispatches one to three cycles after an FMA dispatch are counted, and
// the interleave must time some at one and at three exactly.
localparam int LAT_DISTANCE_MAX = 3;
localparam int LAT_INTERLEAVE_EXACT = 8;

// One traced micro-op of the watched warp
// writer holds the index of the latest older micro-op that writes each
// source register, and last that of the destination, or -1.
typedef struct {
  int unsigned pc;
  uop_t        uop;
  longint      issue;
  longint      fill;
  longint      dispatch;
  longint      result;
  lanes_t      mask;
  row_data_t   data;
  int          writer[NUM_SRCS+1];
} lat_op_t;

string latency_test_names[] = '{
    "fma_result_latency",
    "alu_result_latency",
    "alu_fma_result_interleave"
};

initial begin
  automatic int first = test_names.size();
  test_names = new[first + latency_test_names.size()] (test_names);
  foreach (latency_test_names[i]) test_names[first+i] = latency_test_names[i];
end

bit                         lat_watch;
int                         lat_warp;
cws_program                 lat_prog;
lat_op_t                    lat_ops               [                 $];
int                         lat_by_pc             [int unsigned];
longint                     lat_fill              [int unsigned];
int                         lat_last_writer       [          NUM_REGS];
int                         lat_pending           [                 2] [       $];

// Figures of the run
int                         lat_exact_issues      [                 2];
int                         lat_exact_dispatches;
int                         lat_operand_checks    [                 2] [NUM_SRCS];
logic       [NUM_BANKS-1:0] lat_result_banks      [                 2];
int                         lat_both_results;
longint                     lat_last_fma_dispatch;
int                         lat_distance_seen     [LAT_DISTANCE_MAX+1];
int                         lat_distance_exact    [LAT_DISTANCE_MAX+1];

initial lat_watch = 1'b0;

function automatic void lat_clear(int w, cws_program p);
  lat_warp = w;
  lat_prog = p;
  lat_ops.delete();
  lat_by_pc.delete();
  lat_fill.delete();
  for (int r = 0; r < NUM_REGS; r++) lat_last_writer[r] = -1;
  for (int u = 0; u < 2; u++) begin
    lat_pending[u].delete();
    lat_exact_issues[u] = 0;
    lat_result_banks[u] = '0;
    for (int i = 0; i < NUM_SRCS; i++) lat_operand_checks[u][i] = 0;
  end
  lat_exact_dispatches = 0;
  lat_both_results = 0;
  lat_last_fma_dispatch = -1;
  for (int k = 0; k <= LAT_DISTANCE_MAX; k++) begin
    lat_distance_seen[k]  = 0;
    lat_distance_exact[k] = 0;
  end
endfunction

function automatic string lat_unit_name(int unit);
  case (unit)
    UNIT_ALU: return "ALU";
    UNIT_FMA: return "FMA";
    UNIT_SFU: return "SFU";
    UNIT_LSU: return "LSU";
    UNIT_MMA: return "MMA";
    default:  return "control";
  endcase
endfunction

function automatic int lat_bank(int r);
  return (r + lat_warp) % NUM_BANKS;
endfunction

// A micro-op whose result comes back on the ALU or FMA port
function automatic bit lat_fixed_write(uop_t u);
  return u.unit inside {UNIT_ALU, UNIT_FMA} && u.dst_en && u.dst != ZERO_REG;
endfunction

function automatic int lat_latency(uop_t u);
  return u.unit == UNIT_FMA ? SPEC_FMA_LATENCY : SPEC_ALU_LATENCY;
endfunction

// Banks read for the sources, one read for sources that name one register
function automatic logic [NUM_BANKS-1:0] lat_read_banks(uop_t u, output bit one_bank_twice);
  logic [NUM_BANKS-1:0] banks = '0;
  one_bank_twice = 1'b0;
  for (int i = 0; i < NUM_SRCS; i++) begin
    bit repeated = 1'b0;
    if (!u.src_en[i] || u.src[i] == ZERO_REG) continue;
    for (int j = 0; j < i; j++) if (u.src_en[j] && u.src[j] == u.src[i]) repeated = 1'b1;
    if (repeated) continue;
    if (banks[lat_bank(int'(u.src[i]))]) one_bank_twice = 1'b1;
    banks[lat_bank(int'(u.src[i]))] = 1'b1;
  end
  return banks;
endfunction

// Results of older micro-ops still to come after cycle t, all banks or one
function automatic int lat_outstanding(int idx, longint t, int bank = -1);
  int n = 0;
  for (int j = 0; j < idx; j++) begin
    if (!lat_fixed_write(lat_ops[j].uop)) continue;
    if (bank >= 0 && lat_bank(int'(lat_ops[j].uop.dst)) != bank) continue;
    if (lat_ops[j].result < 0 || lat_ops[j].result > t) n++;
  end
  return n;
endfunction

// Sampled once the testbench has driven the inputs of the cycle
always begin
  @(negedge clk);
  #1;
  if (env_ready && rst_n && lat_watch) lat_sample();
end

function automatic void lat_sample();
  if (uop_valid === 1'b1 && uop_ready[uop_warp] === 1'b1 && int'(uop_warp) == lat_warp)
    lat_fill[uop.pc] = cycle;

  // Results before issue, so an issue in the result cycle reads as too early
  if (alu_result_valid === 1'b1 && fma_result_valid === 1'b1) lat_both_results++;
  if (alu_result_valid === 1'b1)
    lat_result(UNIT_ALU, int'(alu_result_warp), int'(alu_result_dst), alu_result_data);
  if (fma_result_valid === 1'b1)
    lat_result(UNIT_FMA, int'(fma_result_warp), int'(fma_result_dst), fma_result_data);

  if (trace_valid === 1'b1) begin
    if (int'(trace.warp) != lat_warp)
      fail($sformatf(
           "latency: warp %0d issued pc %0d in a test of warp %0d alone",
           trace.warp,
           trace.pc,
           lat_warp
           ));
    else lat_issue(trace.pc);
  end

  if (alu_valid === 1'b1) lat_dispatch(UNIT_ALU, alu_disp, alu_operands);
  if (fma_valid === 1'b1) lat_dispatch(UNIT_FMA, fma_disp, fma_operands);
  if (lsu_valid === 1'b1) lat_dispatch(UNIT_LSU, lsu_disp, lsu_operands);
  if (sfu_valid === 1'b1) lat_dispatch(UNIT_SFU, sfu_disp, sfu_operands);
  if (mma_valid === 1'b1) lat_dispatch(UNIT_MMA, mma_disp, mma_operands);
endfunction

// The port model itself must return each result at the specified latency
function automatic void lat_result(int unit, int w, int dst, row_data_t data);
  int idx;
  int port = unit == UNIT_FMA;
  lat_op_t p;
  if (lat_pending[port].size() == 0) begin
    fail($sformatf(
         "latency: %s port returned warp %0d R%0d in cycle %0d with no dispatch due",
         lat_unit_name(
             unit
         ),
         w,
         dst,
         cycle
         ));
    return;
  end
  idx = lat_pending[port].pop_front();
  p   = lat_ops[idx];
  if (w != lat_warp || dst != int'(p.uop.dst) || cycle != p.dispatch + lat_latency(p.uop))
    fail($sformatf(
         "latency: %s port model returned warp %0d R%0d in cycle %0d for pc %0d (R%0d) dispatched in %0d, expected cycle %0d",
         lat_unit_name(
             unit
         ),
         w,
         dst,
         cycle,
         p.pc,
         p.uop.dst,
         p.dispatch,
         p.dispatch + lat_latency(
             p.uop
         )
         ));
  lat_ops[idx].result = cycle;
  lat_ops[idx].data = data;
  lat_result_banks[port][lat_bank(int'(p.uop.dst))] = 1'b1;
endfunction

// Issue against the results the micro-op depends on
function automatic void lat_issue(int unsigned pc);
  lat_op_t x;
  int idx = lat_ops.size();
  int last_dep = -1;
  longint earliest = -1;
  bit unresolved = 1'b0;
  bit exact;
  if (lat_prog == null || !lat_prog.has(pc)) begin
    fail($sformatf("latency: warp %0d issued pc %0d outside its program", lat_warp, pc));
    return;
  end
  x.pc = pc;
  x.uop = lat_prog.get(pc);
  x.issue = cycle;
  x.fill = lat_fill.exists(pc) ? lat_fill[pc] : -1;
  x.dispatch = -1;
  x.result = -1;
  x.mask = trace.mask;
  x.data = '0;
  for (int i = 0; i < NUM_SRCS; i++) begin
    x.writer[i] = -1;
    if (x.uop.src_en[i] && x.uop.src[i] != ZERO_REG) x.writer[i] = lat_last_writer[x.uop.src[i]];
  end
  x.writer[NUM_SRCS] = -1;
  if (x.uop.dst_en && x.uop.dst != ZERO_REG) x.writer[NUM_SRCS] = lat_last_writer[x.uop.dst];

  // Every result it reads or overwrites must have come two cycles before
  for (int i = 0; i <= NUM_SRCS; i++) begin
    lat_op_t p;
    int reg_number;
    if (x.writer[i] < 0 || !lat_fixed_write(lat_ops[x.writer[i]].uop)) continue;
    p = lat_ops[x.writer[i]];
    reg_number = int'(p.uop.dst);
    if (p.result < 0) begin
      fail($sformatf(
           "latency: warp %0d pc %0d issued in cycle %0d before the %s result of pc %0d (R%0d) that it %s had come (dispatched in %0d, due in %0d)",
           lat_warp,
           pc,
           cycle,
           lat_unit_name(
               p.uop.unit
           ),
           p.pc,
           reg_number,
           i == NUM_SRCS ? "overwrites" : "reads",
           p.dispatch,
           p.dispatch < 0 ? -1 : p.dispatch + lat_latency(
               p.uop
           )
           ));
      unresolved = 1'b1;
    end else if (p.result + 2 > earliest) begin
      earliest = p.result + 2;
      last_dep = x.writer[i];
    end
  end
  if (!unresolved && last_dep >= 0) begin
    lat_op_t p = lat_ops[last_dep];
    longint  r = p.result;
    if (cycle < earliest)
      fail($sformatf(
           "latency: warp %0d pc %0d issued in cycle %0d, expected no earlier than %0d, because the %s result of pc %0d (R%0d) came in cycle %0d",
           lat_warp,
           pc,
           cycle,
           earliest,
           lat_unit_name(
               p.uop.unit
           ),
           p.pc,
           p.uop.dst,
           r
           ));

    // A lone warp issues the head in R + 2 once the result in R has cleared its last dependency
    exact = x.uop.unit inside {UNIT_ALU, UNIT_FMA} && x.fill >= 0 && x.fill <= r
        && (idx == 0 || lat_ops[idx-1].issue <= r)
        && lat_outstanding(idx, r) <= LAT_EXACT_OUTSTANDING;
    for (int j = 0; j < idx; j++) begin
      if (lat_ops[j].uop.unit == UNIT_CTRL) continue;
      if (lat_ops[j].dispatch < 0 || lat_ops[j].dispatch > r - 1) exact = 1'b0;
      else if (lat_fixed_write(
              x.uop
          ) && lat_fixed_write(
              lat_ops[j].uop
          ) && lat_ops[j].dispatch + lat_latency(
              lat_ops[j].uop
          ) == earliest + 3 + lat_latency(
              x.uop
          ))
        exact = 1'b0;
    end
    if (exact) begin
      lat_exact_issues[p.uop.unit==UNIT_FMA]++;
      if (cycle != earliest)
        fail($sformatf(
             "latency: warp %0d pc %0d issued in cycle %0d, expected %0d, two cycles after the %s result of pc %0d (R%0d) in cycle %0d cleared its last dependency",
             lat_warp,
             pc,
             cycle,
             earliest,
             lat_unit_name(
                 p.uop.unit
             ),
             p.pc,
             p.uop.dst,
             r
             ));
    end
  end

  lat_ops.push_back(x);
  lat_by_pc[pc] = idx;
  if (x.uop.unit != UNIT_CTRL && x.uop.dst_en && x.uop.dst != ZERO_REG)
    lat_last_writer[x.uop.dst] = idx;
endfunction

// Dispatch cycle and the operands that older results delivered
function automatic void lat_dispatch(int unit, disp_t d, operands_t ops);
  int idx;
  lat_op_t x;
  if (int'(d.warp) != lat_warp || !lat_by_pc.exists(d.pc)) begin
    fail($sformatf(
         "latency: %s dispatch of warp %0d pc %0d matches no issue of warp %0d",
         lat_unit_name(
             unit
         ),
         d.warp,
         d.pc,
         lat_warp
         ));
    return;
  end
  idx = lat_by_pc[d.pc];
  if (lat_ops[idx].dispatch >= 0) return;
  lat_ops[idx].dispatch = cycle;
  lat_ops[idx].mask = d.mask;
  x = lat_ops[idx];
  if (lat_fixed_write(x.uop)) lat_pending[unit==UNIT_FMA].push_back(idx);

  // Every source written by an ALU or FMA result carries that result
  for (int i = 0; i < NUM_SRCS; i++) begin
    lat_op_t p;
    if (x.writer[i] < 0 || !lat_fixed_write(lat_ops[x.writer[i]].uop)) continue;
    p = lat_ops[x.writer[i]];
    if (p.result < 0) continue;
    lat_operand_checks[p.uop.unit==UNIT_FMA][i]++;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (p.mask[l] && ops[i][l] !== p.data[l]) begin
        fail($sformatf(
             "latency: warp %0d pc %0d source %0d (R%0d) lane %0d is %08h, but the %s result of pc %0d returned in cycle %0d holds %08h",
             lat_warp,
             x.pc,
             i,
             x.uop.src[i],
             l,
             ops[i][l],
             lat_unit_name(
                 p.uop.unit
             ),
             p.pc,
             p.result,
             p.data[l]
             ));
        break;
      end
    end
  end

  if (unit inside {UNIT_ALU, UNIT_FMA}) lat_dispatch_timing(idx);
endfunction

// Dispatch in issue + 3 when nothing conflicts at the specified latencies
function automatic void lat_dispatch_timing(int idx);
  lat_op_t x = lat_ops[idx];
  longint t = x.issue;
  longint landing = t + 3 + lat_latency(x.uop);
  logic [NUM_BANKS-1:0] banks;
  bit one_bank_twice;
  bit exact;
  int distance = -1;
  if (cycle < t + 3)
    fail($sformatf(
         "latency: warp %0d pc %0d issued in cycle %0d was dispatched in %0d, before %0d",
         lat_warp,
         x.pc,
         t,
         cycle,
         t + 3
         ));
  banks = lat_read_banks(x.uop, one_bank_twice);
  exact = !one_bank_twice;
  for (int j = 0; j < idx; j++) begin
    lat_op_t y = lat_ops[j];
    bit y_twice;
    logic [NUM_BANKS-1:0] y_banks;
    if (y.uop.unit == UNIT_CTRL) continue;
    y_banks = lat_read_banks(y.uop, y_twice);
    if (y.dispatch < 0 || y.dispatch > t + 2) exact = 1'b0;
    else if (y.dispatch > t && (y_banks & banks) != '0) exact = 1'b0;
    if (lat_fixed_write(
            x.uop
        ) && lat_fixed_write(
            y.uop
        ) && y.dispatch >= 0 && y.dispatch + lat_latency(
            y.uop
        ) == landing)
      exact = 1'b0;
  end
  if (lat_outstanding(idx, t + 3) > LAT_EXACT_OUTSTANDING) exact = 1'b0;
  if (lat_fixed_write(
          x.uop
      ) && lat_outstanding(
          idx, t - LAT_DRAIN_WINDOW, lat_bank(int'(x.uop.dst))
      ) > LAT_EXACT_BANK_WRITES)
    exact = 1'b0;

  // How far this ALU dispatch follows the last FMA dispatch
  if (x.uop.unit == UNIT_ALU && lat_fixed_write(x.uop) && lat_last_fma_dispatch >= 0)
    distance = int'(cycle - lat_last_fma_dispatch);
  if (x.uop.unit == UNIT_FMA && lat_fixed_write(x.uop)) lat_last_fma_dispatch = cycle;
  if (distance >= 1 && distance <= LAT_DISTANCE_MAX) begin
    lat_distance_seen[distance]++;
    if (exact) lat_distance_exact[distance]++;
  end

  if (!exact) return;
  lat_exact_dispatches++;
  if (cycle != t + 3)
    fail($sformatf(
         "latency: warp %0d pc %0d (%s) issued in cycle %0d was dispatched in %0d, expected %0d, with no bank conflict and no other ALU or FMA result due in its result cycle %0d",
         lat_warp,
         x.pc,
         lat_unit_name(
             x.uop.unit
         ),
         t,
         cycle,
         t + 3,
         landing
         ));
endfunction

// Seed registers in banks not yet used, from the start-th seed on
function automatic void lat_seeds(int w, int start, logic [NUM_BANKS-1:0] used, int count,
                                  ref int picked[$]);
  for (int i = 0; i < LAT_SEEDS && picked.size() < count; i++) begin
    int r = LAT_FIRST_SEED + (start + i) % LAT_SEEDS;
    int bank = (r + w) % NUM_BANKS;
    if (!used[bank]) begin
      used[bank] = 1'b1;
      picked.push_back(r);
    end
  end
endfunction

// Three sources in three banks, prev in source position pos
function automatic void lat_sources(int w, int k, int prev, int pos, output int src[NUM_SRCS]);
  int picked[$];
  int j = 0;
  lat_seeds(w, k, NUM_BANKS'(1) << ((prev + w) % NUM_BANKS), NUM_SRCS - 1, picked);
  for (int i = 0; i < NUM_SRCS; i++) begin
    if (i == pos) src[i] = prev;
    else begin
      src[i] = picked[j];
      j++;
    end
  end
endfunction

function automatic int unsigned lat_unit_op(cws_builder b, bit fma, int k, int dst,
                                            int src[NUM_SRCS]);
  int   fma_ops[NUM_SRCS] = '{FMA_MAD, FMA_MSB, LAT_FMA_MIX};
  int   alu_ops[NUM_SRCS] = '{ALU_ADD, ALU_SUB, LAT_ALU_MIX};
  uop_t u;
  if (fma) u = make_op(UNIT_FMA, fma_ops[k%NUM_SRCS], dst, src[0], src[1], src[2], 32'h0101 * k);
  else u = make_op(UNIT_ALU, alu_ops[k%NUM_SRCS], dst, src[0], src[1], src[2], 32'h0101 * k);
  return b.emit(u);
endfunction

// Dependent chain of one unit, then readers and an overwrite
function automatic cws_program lat_chain_program(int w, bit fma);
  cws_builder b = new();
  int src[NUM_SRCS];
  int prev = LAT_FIRST_DST - 1;
  int dst = LAT_FIRST_DST;
  prologue(b, w, LAT_FIRST_DST);
  for (int k = 0; k < LAT_CHAIN; k++) begin
    lat_sources(w, k, prev, k % NUM_SRCS, src);
    void'(lat_unit_op(b, fma, k, dst, src));
    prev = dst;
    dst++;
  end

  // The other unit reads the last result
  lat_sources(w, 1, prev, 0, src);
  void'(lat_unit_op(b, !fma, 0, dst, src));
  dst++;

  // An independent micro-op between a result and its reader
  lat_sources(w, 2, LAT_FIRST_SEED, 1, src);
  void'(lat_unit_op(b, fma, 1, dst, src));
  void'(b.movi(dst + 1, 32'h0BAD_0000 + w));
  lat_sources(w, 3, dst, 2, src);
  void'(lat_unit_op(b, fma, 2, dst + 2, src));
  dst += 3;

  // A write over a result still to come
  lat_sources(w, 4, LAT_FIRST_SEED + 1, 0, src);
  void'(lat_unit_op(b, fma, 0, dst, src));
  void'(b.movi(dst, 32'h0600_0000 + w));
  dst++;

  b.dump_and_exit(1, 0, dst);
  return b.prog;
endfunction

// FMA and ALU results of one warp a few cycles apart
// The FMA reads three banks and the ALU the fourth. Each group's
// destinations are clear of the group before, and a closing reader of
// both results empties the warp.
function automatic cws_program lat_interleave_program(int w);
  cws_builder b = new();
  int src[NUM_SRCS];
  int alu_src[$];
  logic [NUM_BANKS-1:0] fma_banks;
  int group = 0;
  bit written[LAT_REGS];
  prologue(b, w, LAT_FIRST_DST);
  for (int r = 0; r < LAT_REGS; r++) written[r] = r < LAT_FIRST_DST;
  for (int fma_first = 1; fma_first >= 0; fma_first--) begin
    for (int lead = 0; lead < 3; lead++) begin
      for (int gap = 0; gap < 4; gap++) begin
        for (int same_bank = 0; same_bank < 2; same_bank++) begin
          int   first = LAT_FIRST_DST + (group % NUM_BANKS) * (NUM_BANKS + 1);
          int   second = first + (same_bank ? NUM_BANKS : 1);
          int   fma_dst = fma_first ? first : second;
          int   alu_dst = fma_first ? second : first;
          uop_t alu_op;
          lat_sources(w, group, LAT_FIRST_SEED + group % LAT_SEEDS, group % NUM_SRCS, src);
          fma_banks = '0;
          for (int i = 0; i < NUM_SRCS; i++) fma_banks[(src[i]+w)%NUM_BANKS] = 1'b1;
          alu_src.delete();
          lat_seeds(w, group, fma_banks, 1, alu_src);
          alu_op = make_op(UNIT_ALU, ALU_ADDI, alu_dst, alu_src[0], -1, -1, 32'h0100_0001 * group);
          for (int i = 0; i < lead; i++) void'(b.emit(free_op(group * 8 + i)));
          if (fma_first) void'(lat_unit_op(b, 1, group, fma_dst, src));
          else void'(b.emit(alu_op));
          for (int i = 0; i < gap; i++) void'(b.emit(free_op(group * 8 + 4 + i)));
          if (fma_first) void'(b.emit(alu_op));
          else void'(lat_unit_op(b, 1, group, fma_dst, src));
          void'(b.emit(make_op(UNIT_ALU, ALU_ADD, -1, first, second)));
          written[first]  = 1'b1;
          written[second] = 1'b1;
          group++;
        end
      end
    end
  end
  for (int r = 0; r < LAT_REGS; r++) begin
    if (written[r] && r != 1) void'(b.store(1, r, 32'h0010_0000 + r * NUM_LANES));
  end
  void'(b.exit_op());
  return b.prog;
endfunction

// Run one program on warp 0 alone with the checks above
task automatic lat_run(cws_program p);
  lat_clear(0, p);
  start_clean();
  lat_watch = 1'b1;
  result_noise = 1'b1;
  launch(0, p, '1, 0, 1, 0, LAT_REGS / ALLOC_STEP);
  wait_finished(LAT_FINISH_LIMIT);
  wait_cycles(SPEC_FMA_LATENCY + 4);
  lat_watch = 1'b0;
  result_noise = 1'b0;
  foreach (lat_ops[i]) begin
    if (lat_ops[i].uop.unit != UNIT_CTRL && lat_ops[i].dispatch < 0)
      fail($sformatf(
           "latency: warp %0d pc %0d issued in cycle %0d was never dispatched",
           lat_warp,
           lat_ops[i].pc,
           lat_ops[i].issue
           ));
  end
  for (int u = 0; u < 2; u++) begin
    if (lat_pending[u].size() != 0)
      fail($sformatf(
           "latency: %0d %s results never came",
           lat_pending[u].size(),
           lat_unit_name(
               u == 1 ? UNIT_FMA : UNIT_ALU
           )
           ));
  end
  if (verbose) begin
    foreach (lat_ops[i]) begin
      lat_op_t x = lat_ops[i];
      $display(
          "INFO latency: pc %0d %s dst %0d/%0d src %b %0d %0d %0d fill %0d issue %0d dispatch %0d result %0d",
          x.pc, lat_unit_name(x.uop.unit), x.uop.dst_en, x.uop.dst, x.uop.src_en, x.uop.src[0],
          x.uop.src[1], x.uop.src[2], x.fill, x.issue, x.dispatch, x.result);
    end
  end
  $display(
      "INFO latency: %0d micro-ops, exact issues after ALU %0d and FMA %0d results, exact dispatches %0d, ALU and FMA results in one cycle %0d",
      lat_ops.size(), lat_exact_issues[0], lat_exact_issues[1], lat_exact_dispatches,
      lat_both_results);
endtask

// The run must have reached the cases it was written for
task automatic lat_expect(bit fma, int exact_issues, bit every_position);
  int port = fma;
  string name = fma ? "FMA" : "ALU";
  if (lat_exact_issues[port] < exact_issues)
    fail($sformatf(
         "latency: only %0d issues timed exactly after %s results, expected %0d",
         lat_exact_issues[port],
         name,
         exact_issues
         ));
  if (lat_result_banks[port] != '1)
    fail($sformatf("latency: %s results reached banks %b only", name, lat_result_banks[port]));
  for (int i = 0; i < (every_position ? NUM_SRCS : 2); i++) begin
    if (lat_operand_checks[port][i] == 0)
      fail($sformatf("latency: no %s result was read in source %0d", name, i));
  end
endtask

task automatic test_lat_chain(bit fma);
  lat_run(lat_chain_program(0, fma));
  lat_expect(fma, LAT_CHAIN, 1);
  final_checks();
endtask

task automatic test_lat_interleave();
  lat_run(lat_interleave_program(0));
  lat_expect(0, LAT_INTERLEAVE_EXACT, 0);
  lat_expect(1, LAT_INTERLEAVE_EXACT, 0);
  for (int k = 1; k <= LAT_DISTANCE_MAX; k++) begin
    $display("INFO latency: ALU dispatches %0d cycles after an FMA dispatch %0d, timed exactly %0d",
             k, lat_distance_seen[k], lat_distance_exact[k]);
    if (k != 2 && lat_distance_exact[k] == 0)
      fail($sformatf(
           "latency: no ALU dispatch %0d cycles after an FMA dispatch was timed exactly", k));
  end
  final_checks();
endtask

initial begin
  wait (tests_started);
  if (test_name == "fma_result_latency") begin
    test_lat_chain(1);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "alu_result_latency") begin
    test_lat_chain(0);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "alu_fma_result_interleave") begin
    test_lat_interleave();
    end_test();
  end
end
