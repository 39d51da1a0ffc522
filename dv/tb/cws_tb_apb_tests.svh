// APB4 slave tests of tb_top: back-to-back transfers, a noisy idle bus and reset edges

localparam logic [31:0] CFG_FIELDS = 32'h001F_0F0F;
localparam logic [31:0] ALLOC_FIELDS = 32'h007F_007F;
localparam int ALLOC_STEPS_LIMIT = 64;
localparam int ALLOC_COUNT_LIMIT = 32;
localparam int BUS_READ_COUNT = NUM_CNT;

localparam logic [APB_ADDR_W-1:0] BUS_READABLE[23] = '{
    ADDR_ID,
    ADDR_CONFIG,
    ADDR_POLICY,
    ADDR_LAUNCH_PC,
    ADDR_LAUNCH_MASK,
    ADDR_LAUNCH_CFG,
    ADDR_LAUNCH_ALLOC,
    ADDR_LAUNCH_CMD,
    ADDR_LAUNCH_ERR,
    ADDR_WARP_STATUS,
    ADDR_FAULT_STATUS,
    ADDR_FAULT_PC,
    ADDR_FAULT_COUNT,
    ADDR_COUNTER_CTRL,
    ADDR_CYCLE_COUNT,
    ADDR_ISSUE_COUNT,
    ADDR_READ_COUNT,
    ADDR_STALL_BASE,
    ADDR_STALL_BASE + 12'h004,
    ADDR_STALL_BASE + 12'h008,
    ADDR_STALL_BASE + 12'h00C,
    ADDR_STALL_BASE + 12'h010,
    ADDR_STALL_BASE + 12'h014
};

localparam logic [APB_ADDR_W-1:0] BUS_WRITABLE[9] = '{
    ADDR_POLICY,
    ADDR_LAUNCH_PC,
    ADDR_LAUNCH_MASK,
    ADDR_LAUNCH_CFG,
    ADDR_LAUNCH_ALLOC,
    ADDR_LAUNCH_CMD,
    ADDR_LAUNCH_ERR,
    ADDR_FAULT_STATUS,
    ADDR_COUNTER_CTRL
};

localparam logic [APB_ADDR_W-1:0] BUS_READ_ONLY[14] = '{
    ADDR_ID,
    ADDR_CONFIG,
    ADDR_WARP_STATUS,
    ADDR_FAULT_PC,
    ADDR_FAULT_COUNT,
    ADDR_CYCLE_COUNT,
    ADDR_ISSUE_COUNT,
    ADDR_READ_COUNT,
    ADDR_STALL_BASE,
    ADDR_STALL_BASE + 12'h004,
    ADDR_STALL_BASE + 12'h008,
    ADDR_STALL_BASE + 12'h00C,
    ADDR_STALL_BASE + 12'h010,
    ADDR_STALL_BASE + 12'h014
};

localparam logic [APB_ADDR_W-1:0] BUS_UNMAPPED[8] = '{
    12'h00C,
    12'h02C,
    12'h03C,
    12'h068,
    12'h06C,
    12'h100,
    12'h7FC,
    12'hFFC
};

string apb_test_names[] = '{
    "apb_back_to_back",
    "apb_idle_address_noise",
    "apb_setup_in_last_reset_cycle",
    "apb_counter_clear_timing"
};

initial begin
  automatic int first = test_names.size();
  test_names = new[first + apb_test_names.size()] (test_names);
  foreach (apb_test_names[i]) test_names[first+i] = apb_test_names[i];
end

// What a planned transfer must return
typedef enum int {
  WANT_ANY,
  WANT_VALUE,
  WANT_COUNTER
} want_kind_e;

typedef struct {
  want_kind_e  kind;
  logic [31:0] value;
  int          counter;
  bit          err;
  bit          clears;
  int          launch;
  int unsigned launch_pc;
  lanes_t      launch_mask;
  int          launch_cta;
  int          launch_cta_warps;
  int          launch_base;
  int          launch_size;
} bus_want_t;

// Register contents the bus must show, followed while a plan is built
typedef struct {
  logic        policy;
  logic [31:0] launch_pc;
  logic [31:0] launch_mask;
  logic [31:0] launch_cfg;
  logic [31:0] launch_alloc;
  logic [3:0]  descriptor_known;
  logic [31:0] launch_err;
  logic [31:0] fault_status;
  logic [31:0] fault_pc;
  logic [31:0] fault_count;
  logic [31:0] warp_status;
} bus_image_t;

// Issued micro-ops with their dispatch cycle and their bank reads
typedef struct {
  int          warp;
  int unsigned pc;
  longint      issued;
  longint      dispatched;
  int          reads_least;
  int          reads_most;
} bus_op_t;

apb_transfer_t bus_plan          [           $];
bus_want_t     bus_want          [           $];
bus_image_t    bus_image;
bit            bus_cta_open      [NUM_WARPS];
int            bus_cta_expected  [NUM_WARPS];
int            bus_cta_launched  [NUM_WARPS];
cws_rng        bus_rng;
longint        bus_cleared;
bit            bus_stalls_exact;
bit            bus_reads_zero;
bit            bus_watch;
longint        bus_issue_cycles  [           $];
bus_op_t       bus_ops           [           $];
int            bus_checked;

initial begin
  bus_watch = 1'b0;
  bus_stalls_exact = 1'b1;
  bus_reads_zero = 1'b1;
  bus_cleared = 0;
  bus_rng = new(1);
end

// Issue and dispatch log
always begin
  @(negedge clk);
  #1;
  if (env_ready && bus_watch) bus_sample();
end

function automatic void bus_op_reads(uop_t u, output int least, output int most);
  least = 0;
  most  = 0;
  for (int s = 0; s < NUM_SRCS; s++) begin
    bit shared = 1'b0;
    if (!u.src_en[s] || u.src[s] == ZERO_REG) continue;
    for (int e = 0; e < s; e++) if (u.src_en[e] && u.src[e] == u.src[s]) shared = 1'b1;
    if (shared) continue;
    most++;
    if (!u.reuse[s]) least++;
  end
endfunction

function automatic void bus_dispatched(disp_t d);
  foreach (bus_ops[i]) begin
    if (bus_ops[i].warp == int'(d.warp) && bus_ops[i].pc == d.pc && bus_ops[i].dispatched < 0) begin
      bus_ops[i].dispatched = cycle;
      return;
    end
  end
endfunction

function automatic void bus_sample();
  if (!rst_n) begin
    bus_ops.delete();
    return;
  end
  if (pready !== 1'b1) fail("apb: o_pready is not 1 outside reset");
  if (trace_valid === 1'b1) begin
    bus_op_t op;
    int w = int'(trace.warp);
    op.warp = w;
    op.pc = trace.pc;
    op.issued = cycle;
    op.dispatched = -1;
    op.reads_least = 0;
    op.reads_most = NUM_SRCS;
    if (fe.prog[w] != null && fe.prog[w].has(trace.pc))
      bus_op_reads(fe.prog[w].get(trace.pc), op.reads_least, op.reads_most);
    bus_issue_cycles.push_back(cycle);
    bus_ops.push_back(op);
  end
  // A held SFU, LSU or MMA dispatch matches its micro-op in its first cycle only.
  if (alu_valid === 1'b1) bus_dispatched(alu_disp);
  if (fma_valid === 1'b1) bus_dispatched(fma_disp);
  if (sfu_valid === 1'b1) bus_dispatched(sfu_disp);
  if (lsu_valid === 1'b1) bus_dispatched(lsu_disp);
  if (mma_valid === 1'b1) bus_dispatched(mma_disp);
endfunction

function automatic int bus_issues_between(longint low, longint high);
  int count = 0;
  foreach (bus_issue_cycles[i])
    if (bus_issue_cycles[i] > low && bus_issue_cycles[i] < high) count++;
  return count;
endfunction

function automatic bit bus_issued_in(longint at);
  foreach (bus_issue_cycles[i]) if (bus_issue_cycles[i] == at) return 1'b1;
  return 1'b0;
endfunction

// Register image
function automatic void bus_image_quiet(logic [31:0] fault_status, logic [31:0] fault_pc,
                                        logic [31:0] fault_count);
  bus_image.policy = 1'b0;
  bus_image.launch_pc = 0;
  bus_image.launch_mask = '1;
  bus_image.launch_cfg = 0;
  bus_image.launch_alloc = 0;
  bus_image.descriptor_known = 4'hF;
  bus_image.launch_err = 0;
  bus_image.fault_status = fault_status;
  bus_image.fault_pc = fault_pc;
  bus_image.fault_count = fault_count;
  bus_image.warp_status = 0;
  for (int c = 0; c < NUM_WARPS; c++) begin
    bus_cta_open[c] = model.ctas[c].open;
    bus_cta_expected[c] = model.ctas[c].expected;
    bus_cta_launched[c] = model.ctas[c].launched;
  end
endfunction

// What reset leaves: the descriptors have no stated reset value
function automatic void bus_image_reset();
  bus_image_quiet(0, 0, 0);
  bus_image.descriptor_known = 4'h0;
  for (int c = 0; c < NUM_WARPS; c++) begin
    bus_cta_open[c] = 1'b0;
    bus_cta_expected[c] = 0;
    bus_cta_launched[c] = 0;
  end
  bus_plan.delete();
  bus_want.delete();
endfunction

// Descriptors, policy and launch error set over a quiet bus, then a counter clear
task automatic bus_quiet_start(logic [31:0] fault_status = 0, logic [31:0] fault_pc = 0,
                               logic [31:0] fault_count = 0);
  logic [31:0] data;
  bit err;
  apb_write(ADDR_POLICY, 0);
  apb_write(ADDR_LAUNCH_PC, 0);
  apb_write(ADDR_LAUNCH_MASK, '1);
  apb_write(ADDR_LAUNCH_CFG, 0);
  apb_write(ADDR_LAUNCH_ALLOC, 0);
  clear_launch_err();
  apb_access(1, ADDR_COUNTER_CTRL, 1, 4'hF, data, err, bus_cleared);
  if (err !== 1'b0) fail("apb: counter clear over a quiet bus gave PSLVERR");
  bus_image_quiet(fault_status, fault_pc, fault_count);
  bus_plan.delete();
  bus_want.delete();
endtask

function automatic int bus_launch_cause();
  int w = int'(bus_image.launch_cfg[3:0]);
  int cta = int'(bus_image.launch_cfg[11:8]);
  int cta_warps = int'(bus_image.launch_cfg[20:16]);
  int base = int'(bus_image.launch_alloc[6:0]);
  int size = int'(bus_image.launch_alloc[22:16]);
  if (bus_image.descriptor_known != 4'hF) return -1;
  if (bus_image.warp_status[2*w+:2] != WARP_IDLE) return LERR_BUSY;
  if (base + size > ALLOC_STEPS_LIMIT || size > ALLOC_COUNT_LIMIT) return LERR_ALLOC;
  if (cta_warps == 0 || cta_warps > NUM_WARPS) return LERR_CTA_COUNT;
  if (bus_cta_open[cta] && bus_cta_launched[cta] >= bus_cta_expected[cta]) return LERR_CTA_FULL;
  return LERR_NONE;
endfunction

// A launch command on the image, with the warp it starts or -1
function automatic void bus_launch(ref bus_want_t want);
  int cause = bus_launch_cause();
  int w = int'(bus_image.launch_cfg[3:0]);
  int cta = int'(bus_image.launch_cfg[11:8]);
  if (cause < 0) begin
    fail("apb plan: launch command with a descriptor of unknown value");
    return;
  end
  if (cause != LERR_NONE) begin
    if (!bus_image.launch_err[0]) bus_image.launch_err = (w << 8) | (cause << 4) | 1;
    return;
  end
  if (fe.prog[w] == null) fail($sformatf("apb plan: warp %0d launched without a program", w));
  want.launch = w;
  want.launch_pc = bus_image.launch_pc;
  want.launch_mask = bus_image.launch_mask[NUM_LANES-1:0];
  want.launch_cta = cta;
  want.launch_cta_warps = int'(bus_image.launch_cfg[20:16]);
  want.launch_base = int'(bus_image.launch_alloc[6:0]);
  want.launch_size = int'(bus_image.launch_alloc[22:16]);
  bus_image.warp_status[2*w+:2] = WARP_ACTIVE;
  if (!bus_cta_open[cta]) begin
    bus_cta_open[cta] = 1'b1;
    bus_cta_expected[cta] = want.launch_cta_warps;
    bus_cta_launched[cta] = 0;
  end
  bus_cta_launched[cta]++;
endfunction

// Outcome of one transfer, and its effect on the image
function automatic bus_want_t bus_apply(apb_transfer_t t);
  bus_want_t want;
  logic [APB_ADDR_W-1:0] word = {t.addr[APB_ADDR_W-1:2], 2'b00};
  bit mapped = 1'b1;
  bit read_only = 1'b0;
  bit stall = 1'b0;
  want = '{kind: WANT_ANY, counter: -1, launch: -1, default: 0};
  case (word)
    ADDR_ID, ADDR_CONFIG, ADDR_WARP_STATUS, ADDR_FAULT_PC, ADDR_FAULT_COUNT, ADDR_CYCLE_COUNT,
        ADDR_ISSUE_COUNT, ADDR_READ_COUNT:
    read_only = 1'b1;
    ADDR_POLICY, ADDR_LAUNCH_PC, ADDR_LAUNCH_MASK, ADDR_LAUNCH_CFG, ADDR_LAUNCH_ALLOC,
        ADDR_LAUNCH_CMD, ADDR_LAUNCH_ERR, ADDR_FAULT_STATUS, ADDR_COUNTER_CTRL:
    ;
    default: begin
      stall = word >= ADDR_STALL_BASE && word < ADDR_STALL_BASE + 12'(4 * NUM_STALL_CAUSES);
      read_only = stall;
      mapped = stall;
    end
  endcase
  if (t.addr[1:0] != 2'b00 || !mapped || (t.write && (read_only || t.strb != 4'hF))) begin
    want.err = 1'b1;
    return want;
  end

  // Reads
  if (!t.write) begin
    want.kind = WANT_VALUE;
    case (word)
      ADDR_ID: want.value = SPEC_BLOCK_ID;
      ADDR_CONFIG:
      want.value = NUM_WARPS | (NUM_LANES << 8) | (NUM_BANKS << 16) | (NUM_COLLECTORS << 20)
          | (int'(BUILD) << 24);
      ADDR_POLICY: want.value = 32'(bus_image.policy);
      ADDR_LAUNCH_PC: want.value = bus_image.launch_pc;
      ADDR_LAUNCH_MASK: want.value = bus_image.launch_mask;
      ADDR_LAUNCH_CFG: want.value = bus_image.launch_cfg;
      ADDR_LAUNCH_ALLOC: want.value = bus_image.launch_alloc;
      ADDR_LAUNCH_ERR: want.value = bus_image.launch_err;
      ADDR_WARP_STATUS: want.value = bus_image.warp_status;
      ADDR_FAULT_STATUS: want.value = bus_image.fault_status;
      ADDR_FAULT_PC: want.value = bus_image.fault_pc;
      ADDR_FAULT_COUNT: want.value = bus_image.fault_count;
      ADDR_LAUNCH_CMD, ADDR_COUNTER_CTRL: want.value = 0;
      ADDR_CYCLE_COUNT: want.counter = CNT_CYCLE;
      ADDR_ISSUE_COUNT: want.counter = CNT_ISSUE;
      ADDR_READ_COUNT: want.counter = BUS_READ_COUNT;
      default: want.counter = int'(word - ADDR_STALL_BASE) / 4;
    endcase
    if (want.counter >= 0) want.kind = WANT_COUNTER;
    case (word)
      ADDR_LAUNCH_PC: if (!bus_image.descriptor_known[0]) want.kind = WANT_ANY;
      ADDR_LAUNCH_MASK: if (!bus_image.descriptor_known[1]) want.kind = WANT_ANY;
      ADDR_LAUNCH_CFG: if (!bus_image.descriptor_known[2]) want.kind = WANT_ANY;
      ADDR_LAUNCH_ALLOC: if (!bus_image.descriptor_known[3]) want.kind = WANT_ANY;
      default: ;
    endcase
    return want;
  end

  // Writes
  case (word)
    ADDR_POLICY: bus_image.policy = t.wdata[0];
    ADDR_LAUNCH_PC: begin
      bus_image.launch_pc = t.wdata;
      bus_image.descriptor_known[0] = 1'b1;
    end
    ADDR_LAUNCH_MASK: begin
      bus_image.launch_mask = 32'(t.wdata[NUM_LANES-1:0]);
      bus_image.descriptor_known[1] = 1'b1;
    end
    ADDR_LAUNCH_CFG: begin
      bus_image.launch_cfg = t.wdata & CFG_FIELDS;
      bus_image.descriptor_known[2] = 1'b1;
    end
    ADDR_LAUNCH_ALLOC: begin
      bus_image.launch_alloc = t.wdata & ALLOC_FIELDS;
      bus_image.descriptor_known[3] = 1'b1;
    end
    ADDR_LAUNCH_CMD: if (t.wdata[0]) bus_launch(want);
    ADDR_LAUNCH_ERR: if (t.wdata[0]) bus_image.launch_err = 0;
    ADDR_FAULT_STATUS: begin
      if (t.wdata[0]) begin
        bus_image.fault_status = 0;
        bus_image.fault_pc = 0;
        bus_image.fault_count = 0;
      end
    end
    default: want.clears = t.wdata[0];
  endcase
  return want;
endfunction

// Plan building
function automatic void bus_add(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                logic [3:0] strb, int idle);
  apb_transfer_t t;
  t.write = write;
  t.addr = addr;
  t.wdata = write ? data : 32'(bus_rng.next());
  t.strb = write ? strb : 4'h0;
  t.prot = 3'(bus_rng.next());
  t.idle = idle;
  t.waits = 0;
  t.rdata = 'x;
  t.err = 1'bx;
  t.access_cycle = -1;
  bus_want.push_back(bus_apply(t));
  bus_plan.push_back(t);
endfunction

function automatic void bus_read(logic [APB_ADDR_W-1:0] addr, int idle = 0);
  bus_add(1'b0, addr, 0, 4'h0, idle);
endfunction

function automatic void bus_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                  logic [3:0] strb = 4'hF, int idle = 0);
  bus_add(1'b1, addr, data, strb, idle);
endfunction

// Data for a write, shaped so that descriptors are sometimes launchable
function automatic logic [31:0] bus_random_data(cws_rng r, logic [APB_ADDR_W-1:0] word);
  logic [31:0] data = r.next();
  case (word)
    ADDR_LAUNCH_CFG: data[20:16] = 5'(r.range(0, 18));
    ADDR_LAUNCH_ALLOC: begin
      data[6:0]   = 7'(r.range(0, 70));
      data[22:16] = 7'(r.range(0, 40));
    end
    ADDR_POLICY, ADDR_LAUNCH_CMD, ADDR_LAUNCH_ERR, ADDR_FAULT_STATUS, ADDR_COUNTER_CTRL:
    data[0] = r.percent(50);
    default: ;
  endcase
  return data;
endfunction

// A launch command that the image would accept gets bit 0 cleared, since
// random plans start no warp
function automatic void bus_random_write(cws_rng r, logic [APB_ADDR_W-1:0] addr, logic [3:0] strb,
                                         int idle);
  logic [31:0] data = bus_random_data(r, {addr[APB_ADDR_W-1:2], 2'b00});
  if (addr == ADDR_LAUNCH_CMD && strb == 4'hF && data[0]
      && bus_launch_cause() inside {-1, LERR_NONE})
    data[0] = 1'b0;
  bus_write(addr, data, strb, idle);
endfunction

// Random transfers of every class
function automatic void bus_add_random(cws_rng r, int count, int idle_min, int idle_max);
  logic [APB_ADDR_W-1:0] last = ADDR_ID;
  for (int i = 0; i < count; i++) begin
    bit write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb = 4'hF;
    int pick = r.range(0, 99);
    if (pick < 15) begin
      addr  = last;
      write = r.percent(50);
    end else if (pick < 45) begin
      addr  = BUS_READABLE[r.range(0, $size(BUS_READABLE) - 1)];
      write = 1'b0;
    end else if (pick < 72) begin
      addr  = BUS_WRITABLE[r.range(0, $size(BUS_WRITABLE) - 1)];
      write = 1'b1;
    end else if (pick < 80) begin
      addr  = BUS_READ_ONLY[r.range(0, $size(BUS_READ_ONLY) - 1)];
      write = 1'b1;
    end else if (pick < 86) begin
      addr  = BUS_UNMAPPED[r.range(0, $size(BUS_UNMAPPED) - 1)];
      write = r.percent(50);
    end else if (pick < 93) begin
      addr  = BUS_READABLE[r.range(0, $size(BUS_READABLE) - 1)] | APB_ADDR_W'(r.range(1, 3));
      write = r.percent(50);
    end else begin
      addr  = BUS_WRITABLE[r.range(0, $size(BUS_WRITABLE) - 1)];
      write = 1'b1;
      strb  = 4'(r.range(0, 14));
    end
    if (write) bus_random_write(r, addr, strb, r.range(idle_min, idle_max));
    else bus_read(addr, r.range(idle_min, idle_max));
    last = addr;
  end
endfunction

// Running and checking a plan
task automatic bus_tell_model();
  foreach (bus_want[i]) begin
    bus_want_t want = bus_want[i];
    if (want.launch < 0) continue;
    wait (apb_sequence_done > i);
    if (model.launch(
            want.launch,
            want.launch_pc,
            want.launch_mask,
            want.launch_cta,
            want.launch_cta_warps,
            want.launch_base,
            want.launch_size,
            fe.prog[want.launch]
        ) != LERR_NONE)
      fail($sformatf("apb plan: the model refuses the launch of warp %0d", want.launch));
  end
endtask

function automatic string bus_describe(apb_transfer_t t);
  if (t.write) return $sformatf("write %03h data %08h strobes %04b", t.addr, t.wdata, t.strb);
  return $sformatf("read %03h", t.addr);
endfunction

// Bounds of a counter read in cycle at, after the clear in cycle cleared
function automatic bit bus_counter(int k, longint cleared, longint first_active, longint at,
                                   output longint least, output longint most);
  longint span = at - cleared - 1;
  longint idle = span;
  if (first_active >= 0 && first_active < at)
    idle = (first_active > cleared + 1) ? first_active - cleared - 1 : 0;
  least = 0;
  most  = 0;
  if (k == CNT_CYCLE) begin
    least = span;
  end else if (k == CNT_ISSUE) begin
    if (!bus_watch) return 1'b0;
    least = bus_issues_between(cleared, at);
  end else if (k == BUS_READ_COUNT) begin
    if (bus_reads_zero) return 1'b1;
    if (!bus_watch) return 1'b0;
    // Reads fall after the issue cycle and before the dispatch cycle
    foreach (bus_ops[i]) begin
      bus_op_t op = bus_ops[i];
      if (op.issued >= cleared && op.dispatched >= 0 && op.dispatched <= at)
        least += op.reads_least;
      if (op.issued < at && (op.dispatched < 0 || op.dispatched > cleared + 1))
        most += op.reads_most;
    end
    return 1'b1;
  end else begin
    if (!bus_stalls_exact) return 1'b0;
    if (k == STALL_IDLE) least = idle;
    else if (k == STALL_EMPTY) least = span - idle;
  end
  most = least;
  return 1'b1;
endfunction

function automatic void bus_check(string phase);
  longint cleared = bus_cleared;
  longint first_active = -1;
  int errors = 0;
  foreach (bus_plan[i]) begin
    apb_transfer_t t = bus_plan[i];
    bus_want_t want = bus_want[i];
    longint least, most;
    if (t.waits != 0 || t.access_cycle < 0)
      fail($sformatf(
           "apb, %s: transfer %0d (%s) took %0d wait states", phase, i, bus_describe(t), t.waits));
    if (t.err !== want.err) begin
      fail($sformatf(
           "apb, %s: transfer %0d (%s) in cycle %0d gave PSLVERR %b, expected %b",
           phase,
           i,
           bus_describe(
               t
           ),
           t.access_cycle,
           t.err,
           want.err
           ));
    end else if (!t.write && !want.err) begin
      bit known = 1'b1;
      case (want.kind)
        WANT_VALUE: begin
          least = longint'(want.value);
          most  = least;
        end
        WANT_COUNTER:
        known = bus_counter(want.counter, cleared, first_active, t.access_cycle, least, most);
        default: known = 1'b0;
      endcase
      if (known) begin
        bus_checked++;
        if ($isunknown(t.rdata) || longint'(t.rdata) < least || longint'(t.rdata) > most) begin
          if (least == most)
            fail($sformatf(
                 "apb, %s: transfer %0d (%s) in cycle %0d read %08h, expected %08h",
                 phase,
                 i,
                 bus_describe(
                     t
                 ),
                 t.access_cycle,
                 t.rdata,
                 32'(least)
                 ));
          else
            fail($sformatf(
                 "apb, %s: transfer %0d (%s) in cycle %0d read %0d, expected %0d to %0d",
                 phase,
                 i,
                 bus_describe(
                     t
                 ),
                 t.access_cycle,
                 t.rdata,
                 least,
                 most
                 ));
        end
      end
    end
    if (want.err) errors++;
    if (want.clears) cleared = t.access_cycle;
    if (want.launch >= 0 && first_active < 0) first_active = t.access_cycle + 2;
  end
  bus_cleared = cleared;
  $display("INFO apb %s: %0d transfers, %0d with PSLVERR expected, %0d reads checked so far",
           phase, bus_plan.size(), errors, bus_checked);
endfunction

task automatic bus_run(string phase, cws_rng noise = null);
  apb_sequence_done = 0;
  fork
    apb_sequence(bus_plan, noise);
    bus_tell_model();
  join
  bus_check(phase);
endtask

// The plan's first setup phase falls in the last cycle of the reset
task automatic bus_run_from_reset(string phase, int cycles);
  apb_sequence_done = 0;
  if (bus_plan.size() == 0 || bus_plan[0].idle != 0)
    fail("apb plan: no transfer to start in reset");
  fork
    do_reset(cycles, 1);
    begin
      repeat (cycles - 1) @(negedge clk);
      apb_sequence(bus_plan);
    end
  join
  bus_cleared = reset_end_cycle - 1;
  if (bus_plan[0].access_cycle != reset_end_cycle)
    fail($sformatf(
         "apb, %s: first access phase in cycle %0d, reset ended for cycle %0d",
         phase,
         bus_plan[0].access_cycle,
         reset_end_cycle
         ));
  bus_check(phase);
endtask

// Setup phase out of reset and the access phase in the reset that follows.
// PSEL and PENABLE stay high while reset lasts and drop as it ends.
task automatic bus_access_in_reset(string phase, bit write, logic [APB_ADDR_W-1:0] addr,
                                   logic [31:0] data, int cycles);
  @(negedge clk);
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= write;
  paddr <= addr;
  pwdata <= data;
  pstrb <= write ? 4'hF : 4'h0;
  pprot <= 3'b000;
  fork
    do_reset(cycles, 1);
    begin
      @(negedge clk);
      penable <= 1'b1;
      for (int k = 0; k < cycles; k++) begin
        if (k > 0) @(negedge clk);
        #1;
        if (rst_n !== 1'b0 || pready !== 1'b0)
          fail($sformatf(
               "apb, %s: access phase %0d of %0d in reset sees reset %b PREADY %b",
               phase,
               k,
               cycles,
               rst_n,
               pready
               ));
      end
      @(negedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
    end
  join
endtask

// After a transfer cut by reset: nothing launched, nothing written
task automatic bus_expect_reset_state(string phase);
  bus_image_reset();
  bus_read(ADDR_WARP_STATUS);
  bus_read(ADDR_LAUNCH_ERR);
  bus_read(ADDR_POLICY);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_ISSUE_COUNT);
  bus_read(ADDR_STALL_BASE);
  bus_read(ADDR_FAULT_COUNT);
  bus_cleared = reset_end_cycle - 1;
  bus_run(phase);
  wait_cycles(30);
  bus_image_reset();
  bus_read(ADDR_WARP_STATUS);
  bus_read(ADDR_LAUNCH_ERR);
  bus_read(ADDR_ISSUE_COUNT);
  bus_run({phase, ", 30 cycles later"});
endtask

// A descriptor that would launch warp 2, over a quiet bus
task automatic bus_launchable_descriptor();
  apb_write(ADDR_LAUNCH_PC, 0);
  apb_write(ADDR_LAUNCH_MASK, '1);
  apb_write(ADDR_LAUNCH_CFG, (1 << 16) | (2 << 8) | 2);
  apb_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 8);
endtask

task automatic bus_traffic(int first_program);
  sfu_port.ready_pct = 60;
  lsu_port.ready_pct = 60;
  sfu_port.lat_max = 10;
  lsu_port.lat_max = 20;
  for (int w = 0; w < 8; w++) launch(w, rand_program(first_program + w, 60, 4, 0));
  wait_cycles(200);
endtask

// Stores in flight at the reset may or may not have been written
task automatic bus_after_traffic_reset();
  model.mem = lsu_port.mem;
  model.mem_unknown.delete();
  reset_stats();
endtask

// Launches into held warps, each checked by the transfers right behind it
function automatic void bus_add_launches(int idle_min, int idle_max);
  int gap = bus_rng.range(idle_min, idle_max);
  bus_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 24, 4'hF, gap);
  bus_write(ADDR_LAUNCH_PC, 0, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_MASK, '1, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_CFG, (1 << 16) | (6 << 8) | 6, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_CMD, 1, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_WARP_STATUS, bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_LAUNCH_ERR, bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_CMD, 1, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_LAUNCH_ERR, bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_STALL_BASE + 12'(4 * STALL_IDLE), bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_STALL_BASE + 12'(4 * STALL_EMPTY), bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_ERR, 1, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 28, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_CFG, (1 << 16) | (7 << 8) | 7, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_write(ADDR_LAUNCH_CMD, 1, 4'hF, bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_WARP_STATUS, bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_LAUNCH_ERR, bus_rng.range(idle_min, idle_max));
  bus_read(ADDR_ISSUE_COUNT, bus_rng.range(idle_min, idle_max));
endfunction

task automatic bus_hold_warps(logic [NUM_WARPS-1:0] warps);
  for (int w = 0; w < NUM_WARPS; w++) begin
    if (!warps[w]) continue;
    fe.set_program(w, perf_kernel(w, 0, 20));
    fe.gap[w] = HOLD;
  end
endtask

task automatic bus_release_warps(logic [NUM_WARPS-1:0] warps);
  for (int w = 0; w < NUM_WARPS; w++) if (warps[w]) fe.gap[w] = 0;
endtask

// A fault on record, for the fault registers to show and the clears to act on
task automatic bus_record_fault(output logic [31:0] status, output logic [31:0] pc);
  int unsigned fault_pc;
  int cause;
  apb_write(ADDR_FAULT_STATUS, 1);
  clear_launch_err();
  launch(3, faulting(3, 2, fault_pc, cause));
  wait_finished();
  wait_idle();
  status = (cause << 8) | (3 << 4) | 1;
  pc = fault_pc;
endtask

// Back-to-back transfers over every register class
task automatic test_apb_back_to_back();
  logic [31:0] status, pc;
  bus_rng = new(seed * 7 + 1);
  bus_watch = 1'b1;
  start_clean();
  bus_record_fault(status, pc);
  bus_quiet_start(status, pc, 1);

  // Read-only registers, errors and the writes right behind them
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_ID);
  bus_write(ADDR_ID, '1);
  bus_write(ADDR_POLICY, 1);
  bus_read(ADDR_POLICY);
  bus_write(ADDR_POLICY, 0, 4'b0111);
  bus_read(ADDR_POLICY);
  bus_write(ADDR_LAUNCH_PC, 32'h1234_5678);
  bus_read(ADDR_LAUNCH_PC);
  bus_write(ADDR_LAUNCH_PC + 12'd1, '1);
  bus_read(ADDR_LAUNCH_PC);
  bus_read(ADDR_LAUNCH_PC + 12'd2);
  bus_write(ADDR_LAUNCH_MASK, 32'h8000_0001);
  bus_read(ADDR_LAUNCH_MASK);
  bus_read(12'h00C);
  bus_write(ADDR_LAUNCH_CFG, '1);
  bus_read(ADDR_LAUNCH_CFG);
  bus_write(ADDR_LAUNCH_ALLOC, '1);
  bus_read(ADDR_LAUNCH_ALLOC);
  bus_write(12'h02C, 1);
  bus_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 20);
  bus_read(ADDR_LAUNCH_ALLOC);
  bus_read(ADDR_CONFIG);
  bus_write(ADDR_CONFIG, 0);
  bus_read(ADDR_CONFIG);

  // Refused launches and the launch error register
  bus_write(ADDR_LAUNCH_CFG, (5 << 8) | 5);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_read(ADDR_WARP_STATUS);
  bus_read(ADDR_LAUNCH_CMD);
  bus_write(ADDR_LAUNCH_ERR, 32'hFFFF_FFFE);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_ERR, 1, 4'b1110);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_ERR, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_CMD, 1, 4'b0001);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_CMD + 12'd3, 1);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_ERR, 1);
  bus_write(ADDR_LAUNCH_ALLOC, (40 << 16) | 1);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_ERR, 1);

  // Fault registers
  bus_read(ADDR_FAULT_STATUS);
  bus_write(ADDR_FAULT_PC, 0);
  bus_read(ADDR_FAULT_PC);
  bus_write(ADDR_FAULT_COUNT, 0);
  bus_write(ADDR_FAULT_STATUS, 32'hFFFF_FFFE);
  bus_read(ADDR_FAULT_COUNT);
  bus_write(ADDR_FAULT_STATUS, 1, 4'b0001);
  bus_read(ADDR_FAULT_STATUS);
  bus_write(ADDR_FAULT_STATUS, 1);
  bus_read(ADDR_FAULT_STATUS);
  bus_read(ADDR_FAULT_PC);
  bus_read(ADDR_FAULT_COUNT);

  // Counters
  bus_write(ADDR_COUNTER_CTRL, 1, 4'b0011);
  bus_read(ADDR_CYCLE_COUNT);
  bus_write(ADDR_CYCLE_COUNT, 0);
  bus_read(ADDR_CYCLE_COUNT);
  for (int k = 0; k < NUM_STALL_CAUSES; k++) bus_read(ADDR_STALL_BASE + 12'(4 * k));
  bus_read(ADDR_ISSUE_COUNT);
  bus_read(ADDR_READ_COUNT);
  bus_write(ADDR_STALL_BASE + 12'h008, 0);
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_read(ADDR_STALL_BASE);
  bus_read(ADDR_COUNTER_CTRL);
  bus_write(ADDR_COUNTER_CTRL, 32'hFFFF_FFFE);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(12'hFFC);
  bus_write(12'h068, 1);
  bus_read(12'h046);
  bus_write(ADDR_WARP_STATUS, '1);
  bus_read(ADDR_WARP_STATUS);
  bus_run("directed back to back");

  // Random classes, still back to back
  bus_plan.delete();
  bus_want.delete();
  bus_add_random(bus_rng, 600, 0, 0);
  bus_run("random back to back");

  // Accepted launches into held warps
  clear_launch_err();
  bus_hold_warps(16'h00C0);
  bus_quiet_start();
  bus_add_launches(0, 0);
  bus_run("launches back to back");
  bus_release_warps(16'h00C0);
  final_checks();
endtask

// Other pins changing in every idle cycle, against the same plan over a quiet bus
task automatic test_apb_idle_address_noise();
  logic [31:0] status, pc;
  cws_rng noise = new(seed * 23 + 11);
  bus_watch = 1'b1;
  start_clean();
  for (int pass = 0; pass < 2; pass++) begin
    string phase = (pass == 0) ? "quiet idle cycles" : "noisy idle cycles";
    bus_record_fault(status, pc);
    bus_quiet_start(status, pc, 1);
    bus_rng = new(seed * 29 + 13);
    foreach (BUS_WRITABLE[i]) begin
      bus_random_write(bus_rng, BUS_WRITABLE[i], 4'hF, 3);
      bus_read(BUS_WRITABLE[i], 3);
      bus_read(BUS_WRITABLE[i] + 12'd4, 1);
      bus_read(BUS_WRITABLE[i], 1);
    end
    bus_add_random(bus_rng, 400, 1, 4);
    bus_run(phase, (pass == 0) ? null : noise);
  end

  // Accepted launches into held warps, noise between the transfers
  clear_launch_err();
  bus_hold_warps(16'h00C0);
  bus_quiet_start();
  bus_add_launches(1, 3);
  bus_run("launches with noisy idle cycles", noise);
  bus_release_warps(16'h00C0);
  final_checks();
endtask

// Setup phases in the last reset cycle, and access phases in reset
task automatic test_apb_setup_in_last_reset_cycle();
  bus_rng = new(seed * 17 + 3);
  bus_watch = 1'b1;
  start_clean();

  // Reset values, read in the first cycle after reset
  apb_write(ADDR_POLICY, 1);
  bus_image_reset();
  bus_read(ADDR_POLICY);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_ID);
  bus_read(ADDR_WARP_STATUS);
  bus_read(ADDR_LAUNCH_ERR);
  bus_read(ADDR_FAULT_STATUS);
  bus_read(ADDR_ISSUE_COUNT);
  bus_read(ADDR_STALL_BASE);
  bus_run_from_reset("read after a three-cycle reset", 3);
  bus_image_reset();
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_POLICY);
  bus_run_from_reset("read after a one-cycle reset", 1);

  // Writes in the first cycle after reset, read back
  bus_image_reset();
  bus_write(ADDR_LAUNCH_PC, 32'h600D_F00D);
  bus_read(ADDR_LAUNCH_PC);
  bus_write(ADDR_POLICY, 1);
  bus_read(ADDR_POLICY);
  bus_run_from_reset("write after a one-cycle reset", 1);
  bus_image_reset();
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_STALL_BASE);
  bus_run_from_reset("counter clear after a two-cycle reset", 2);
  bus_image_reset();
  bus_write(ADDR_CONFIG, 0);
  bus_write(ADDR_LAUNCH_MASK, 32'h0F0F_00FF);
  bus_read(ADDR_LAUNCH_MASK);
  bus_read(ADDR_POLICY + 12'd1);
  bus_read(ADDR_POLICY);
  bus_run_from_reset("error after a two-cycle reset", 2);

  // The same in the middle of traffic
  bus_traffic(0);
  bus_image_reset();
  bus_read(ADDR_ISSUE_COUNT);
  bus_read(ADDR_WARP_STATUS);
  bus_read(ADDR_READ_COUNT);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_FAULT_STATUS);
  bus_run_from_reset("read after a reset in traffic", 4);
  bus_after_traffic_reset();
  bus_traffic(8);
  bus_image_reset();
  bus_write(ADDR_LAUNCH_ALLOC, (7 << 16) | 33);
  bus_read(ADDR_LAUNCH_ALLOC);
  bus_write(ADDR_POLICY, 1);
  bus_read(ADDR_POLICY);
  bus_read(ADDR_ISSUE_COUNT);
  bus_run_from_reset("write after a reset in traffic", 2);
  bus_after_traffic_reset();

  // Access phases in reset accept nothing
  bus_launchable_descriptor();
  bus_access_in_reset("launch command", 1'b1, ADDR_LAUNCH_CMD, 1, 1);
  bus_expect_reset_state("launch command cut by a one-cycle reset");
  bus_access_in_reset("policy", 1'b1, ADDR_POLICY, 1, 1);
  bus_expect_reset_state("policy write cut by a one-cycle reset");
  bus_launchable_descriptor();
  bus_access_in_reset("held launch command", 1'b1, ADDR_LAUNCH_CMD, 1, 3);
  bus_expect_reset_state("launch command held through a three-cycle reset");
  bus_access_in_reset("counter read", 1'b0, ADDR_CYCLE_COUNT, 0, 2);
  bus_expect_reset_state("counter read cut by a two-cycle reset");
  bus_traffic(16);
  bus_launchable_descriptor();
  bus_access_in_reset("launch command in traffic", 1'b1, ADDR_LAUNCH_CMD, 1, 2);
  bus_after_traffic_reset();
  bus_expect_reset_state("launch command cut by a reset in traffic");

  for (int w = 0; w < 8; w++) launch(w, rand_program(w + 24, 60, 4, 0));
  final_checks();
endtask

// Counter reads and clears, and the launch rule, pinned to the access cycle
task automatic test_apb_counter_clear_timing();
  int clears_on_issue = 0;
  int reads_on_issue = 0;
  bus_rng = new(seed * 19 + 7);
  bus_watch = 1'b1;
  start_clean();
  apb_write(ADDR_FAULT_STATUS, 1);

  // Idle machine, so every cycle is charged to cause 0
  bus_quiet_start();
  bus_read(ADDR_CYCLE_COUNT);
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_CYCLE_COUNT);
  bus_read(ADDR_STALL_BASE);
  bus_read(ADDR_ISSUE_COUNT);
  bus_read(ADDR_READ_COUNT);
  for (int k = 1; k < NUM_STALL_CAUSES; k++) bus_read(ADDR_STALL_BASE + 12'(4 * k));
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_read(ADDR_CYCLE_COUNT);
  bus_write(ADDR_COUNTER_CTRL, 32'hFFFF_FFFE);
  bus_read(ADDR_STALL_BASE);
  bus_write(ADDR_COUNTER_CTRL, 1, 4'b0111);
  bus_read(ADDR_CYCLE_COUNT);
  bus_write(ADDR_COUNTER_CTRL + 12'd2, 1);
  bus_read(ADDR_CYCLE_COUNT);
  bus_write(ADDR_COUNTER_CTRL, 1, 4'hF, 3);
  bus_read(ADDR_CYCLE_COUNT, 2);
  bus_read(ADDR_STALL_BASE);
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_read(ADDR_STALL_BASE, 5);
  bus_read(ADDR_CYCLE_COUNT);
  bus_run("counters of an idle machine");

  // Two warps issuing: ISSUE_COUNT exact, READ_COUNT within the reads that can fall between
  launch(0, perf_kernel(0, 0, 800));
  launch(1, perf_kernel(1, 0, 800));
  wait_cycles(40);
  bus_stalls_exact = 1'b0;
  bus_reads_zero = 1'b0;
  bus_plan.delete();
  bus_want.delete();
  for (int i = 0; i < 40; i++) begin
    bus_write(ADDR_COUNTER_CTRL, 1, 4'hF, bus_rng.range(0, 1));
    bus_read(ADDR_ISSUE_COUNT);
    bus_read(ADDR_ISSUE_COUNT, bus_rng.range(0, 2));
    bus_read(ADDR_READ_COUNT);
    bus_read(ADDR_CYCLE_COUNT);
    bus_read(ADDR_ISSUE_COUNT);
    if (i % 4 == 0) bus_write(ADDR_COUNTER_CTRL, 1);
  end
  bus_run("counters of issuing warps");
  foreach (bus_plan[i]) begin
    if (bus_want[i].clears && bus_issued_in(bus_plan[i].access_cycle)) clears_on_issue++;
    if (!bus_plan[i].write && bus_plan[i].addr == ADDR_ISSUE_COUNT
        && bus_issued_in(bus_plan[i].access_cycle))
      reads_on_issue++;
  end
  $display("INFO apb counters: %0d clears and %0d ISSUE_COUNT reads in a cycle with an issue",
           clears_on_issue, reads_on_issue);
  if (clears_on_issue == 0 || reads_on_issue == 0)
    fail("apb: no clear or no ISSUE_COUNT read met an issue in its access cycle");
  wait_finished();
  wait_idle();
  bus_stalls_exact = 1'b1;
  bus_reads_zero = 1'b1;

  // Launch rule: each outcome read by the next transfer
  bus_hold_warps(16'h0064);
  bus_quiet_start();
  bus_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 8);
  bus_write(ADDR_LAUNCH_CFG, (1 << 16) | (2 << 8) | 2);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_read(ADDR_WARP_STATUS);
  bus_read(ADDR_LAUNCH_ERR);
  bus_read(ADDR_STALL_BASE + 12'(4 * STALL_IDLE));
  bus_read(ADDR_STALL_BASE + 12'(4 * STALL_EMPTY));
  bus_read(ADDR_CYCLE_COUNT);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_ERR, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_CFG, (3 << 8) | 3);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_write(ADDR_LAUNCH_ERR, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_CFG, (1 << 16) | (2 << 8) | 4);
  bus_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 16);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_read(ADDR_LAUNCH_ERR);
  bus_write(ADDR_LAUNCH_ERR, 1);
  bus_write(ADDR_LAUNCH_CFG, (1 << 16) | (5 << 8) | 5);
  bus_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 20);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_write(ADDR_LAUNCH_CFG, (1 << 16) | (6 << 8) | 6);
  bus_read(ADDR_WARP_STATUS);
  bus_write(ADDR_LAUNCH_ALLOC, (4 << 16) | 24);
  bus_write(ADDR_LAUNCH_CMD, 1);
  bus_read(ADDR_WARP_STATUS);
  bus_write(ADDR_COUNTER_CTRL, 1);
  bus_read(ADDR_STALL_BASE + 12'(4 * STALL_EMPTY));
  bus_read(ADDR_STALL_BASE + 12'(4 * STALL_IDLE));
  bus_read(ADDR_ISSUE_COUNT);
  bus_read(ADDR_READ_COUNT);
  bus_run("launch rule");
  bus_release_warps(16'h0064);
  final_checks();
endtask

initial begin
  wait (tests_started);
  if (test_name == "apb_back_to_back") begin
    test_apb_back_to_back();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "apb_idle_address_noise") begin
    test_apb_idle_address_noise();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "apb_setup_in_last_reset_cycle") begin
    test_apb_setup_in_last_reset_cycle();
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "apb_counter_clear_timing") begin
    test_apb_counter_clear_timing();
    end_test();
  end
end
