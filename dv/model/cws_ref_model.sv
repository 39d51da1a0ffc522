// Transaction-level SIMT reference model of the issue stage

package cws_ref_model_pkg;
  import cws_pkg::*;
  import cws_mma_ref_pkg::mma_ref_compute;
  import cws_mma_ref_pkg::ref_cause;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [NUM_LANES-1:0] lanes_t;
  typedef logic [NUM_CBARRIERS-1:0] barriers_t;

  // Testbench unit opcodes
  localparam int ALU_ADD = 0;
  localparam int ALU_SUB = 1;
  localparam int ALU_AND = 2;
  localparam int ALU_OR = 3;
  localparam int ALU_XOR = 4;
  localparam int ALU_MOVI = 5;
  localparam int ALU_SHL = 6;
  localparam int ALU_SHR = 7;
  localparam int ALU_SLT = 8;
  localparam int ALU_LANE = 9;
  localparam int ALU_ADDI = 10;
  localparam int ALU_MOV = 11;
  localparam int ALU_SEL = 12;
  localparam int NUM_ALU_OPS = 13;
  localparam int FMA_MAD = 0;
  localparam int FMA_MSB = 1;
  localparam int SFU_MIX = 0;
  localparam int SFU_POPC = 1;
  localparam int SFU_REV = 2;
  localparam int LSU_LD = 0;
  localparam int LSU_ST = 1;

  localparam int NUM_REGS = 256;

  // Unit semantics
  function automatic word_t alu_lane(int op, word_t a, word_t b, word_t c, word_t imm, int lane);
    case (op)
      ALU_ADD:  return a + b;
      ALU_SUB:  return a - b;
      ALU_AND:  return a & b;
      ALU_OR:   return a | b;
      ALU_XOR:  return a ^ b;
      ALU_MOVI: return imm;
      ALU_SHL:  return a << b[4:0];
      ALU_SHR:  return a >> b[4:0];
      ALU_SLT:  return ($signed(a) < $signed(b)) ? 32'd1 : 32'd0;
      ALU_LANE: return word_t'(lane);
      ALU_ADDI: return a + imm;
      ALU_MOV:  return a;
      ALU_SEL:  return (c != 0) ? a : b;
      default:  return a ^ b ^ c ^ imm;
    endcase
  endfunction

  function automatic word_t fma_lane(int op, word_t a, word_t b, word_t c, word_t imm);
    case (op)
      FMA_MAD: return a * b + c;
      FMA_MSB: return a * b - c;
      default: return a * b + c + imm;
    endcase
  endfunction

  function automatic word_t sfu_lane(int op, word_t a, word_t imm);
    word_t r;
    case (op)
      SFU_MIX:  return {a[24:0], a[31:25]} ^ 32'h9E37_79B9;
      SFU_POPC: return word_t'($countones(a));
      SFU_REV: begin
        for (int i = 0; i < DATA_W; i++) r[i] = a[DATA_W-1-i];
        return r;
      end
      default:  return a ^ imm;
    endcase
  endfunction

  // MMA lanes whose D element comes only from known bytes
  // Lane 4q + j of slice s reads row q of A from quad q, column n = S j + s
  // of B from quad n and its own lane of C. An erroring opcode returns zeros.
  function automatic lanes_t mma_known(logic [OPCODE_W-1:0] opcode, lanes_t a, lanes_t b,
                                       lanes_t c);
    localparam int SLICES = NUM_LANES / 16;
    lanes_t known = '1;
    if (ref_cause(opcode) != 2'd0) return known;
    for (int q = 0; q < NUM_LANES / 4; q++) begin
      for (int j = 0; j < 4; j++) begin
        int n = SLICES * j + int'(opcode[4:3]);
        known[4*q+j] = (&a[4*q+:4]) && (&b[4*n+:4]) && c[4*q+j];
      end
    end
    return known;
  endfunction

  // Memory contents never written
  function automatic word_t mem_init(word_t addr);
    return (addr * 32'h9E37_79B1) ^ 32'h5BD1_E995;
  endfunction

  // Per-warp program, indexed by pc
  class cws_program;
    uop_t code[int unsigned];

    function void put(uop_t u);
      code[u.pc] = u;
    endfunction

    function bit has(int unsigned pc);
      return code.exists(pc);
    endfunction

    function uop_t get(int unsigned pc);
      return code[pc];
    endfunction
  endclass

  // One issued micro-op with its expected operands
  class cws_ref_op;
    int          warp;
    int unsigned pc;
    uop_t        uop;
    lanes_t      mask;
    longint      issue_cycle;
    word_t       opval       [ NUM_SRCS] [NUM_LANES];
    lanes_t      opknown     [ NUM_SRCS];
    word_t       load_val    [NUM_LANES];
    lanes_t      load_known;
    bit          dst_write;
  endclass

  typedef struct {
    int unsigned pc;
    lanes_t      mask;
    bit          reconv;
  } stack_entry_t;

  // Thread states of the barrier build
  typedef enum int {
    TS_ACTIVE,
    TS_READY,
    TS_PARKED,
    TS_WAITING,
    TS_EXITED
  } thread_state_e;

  // What one control micro-op did in the barrier build, for the cover points
  typedef struct packed {
    logic split;
    logic release_by_bsync;
    logic release_by_exit;
    logic yield;
    logic yield_same_pc;
    logic election_wrap;
    logic arrival;
    logic arrival_groups;
  } barrier_note_t;

  localparam int SLOT_LIMIT = 64;

  typedef enum int {
    MW_IDLE,
    MW_ACTIVE,
    MW_WAITING,
    MW_DONE
  } model_warp_state_e;

  typedef struct {
    bit open;
    int expected;
    int launched;
    int exited;
    int arrived;
  } cta_state_t;

  class cws_ref_warp;
    model_warp_state_e state;
    int unsigned       pc;
    int unsigned       release_pc;
    lanes_t            active;
    lanes_t            live;
    stack_entry_t      stack             [            $];
    int                cta;
    int                size;
    int                base;
    cws_program        prog;
    word_t             regs              [     NUM_REGS] [NUM_LANES];
    lanes_t            known             [     NUM_REGS];
    event_t            expected          [            $];
    cws_ref_op         pending           [            $];
    int                issue_count;
    int                max_depth;
    bit                faulted;

    // Barrier build
    thread_state_e     thread_state      [    NUM_LANES];
    int unsigned       thread_pc         [    NUM_LANES];
    int                parked_at         [    NUM_LANES];
    bit                bar_valid         [NUM_CBARRIERS];
    lanes_t            bar_mask          [NUM_CBARRIERS];
    int                elected;
    int                slots;
    int                bar_groups;
    barriers_t         bar_used;
    int                max_valid;
    int                yields;
    int                elections;
    int                releases_by_bsync;
    int                releases_by_exit;
    int                arrival_groups    [            $];
    barrier_note_t     note;
  endclass

  class cws_ref_model;
    cws_ref_warp warps       [NUM_WARPS];
    cta_state_t  ctas        [NUM_WARPS];
    word_t       mem         [   word_t];
    bit          mem_unknown [   word_t];
    int          fault_count;
    int          total_issue;
    string       errors      [        $];
    bit          barrier;

    function new();
      for (int w = 0; w < NUM_WARPS; w++) warps[w] = new();
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < NUM_WARPS; w++) begin
        warps[w].state = MW_IDLE;
        warps[w].stack.delete();
        warps[w].expected.delete();
        warps[w].pending.delete();
        warps[w].issue_count = 0;
        warps[w].max_depth = 0;
        warps[w].faulted = 0;
        for (int r = 0; r < NUM_REGS; r++) warps[w].known[r] = '0;
        barrier_clear(w, '0);
      end
      foreach (ctas[c]) ctas[c] = '{default: 0};
      fault_count = 0;
      total_issue = 0;
    endfunction

    // Memory keeps its contents over a reset, as the memory model does
    function word_t mem_read(word_t addr, output bit is_known);
      is_known = !mem_unknown.exists(addr);
      if (mem.exists(addr)) return mem[addr];
      return mem_init(addr);
    endfunction

    function void mem_write(word_t addr, word_t data, bit is_known);
      mem[addr] = data;
      if (is_known) mem_unknown.delete(addr);
      else mem_unknown[addr] = 1'b1;
    endfunction

    function void note(string s);
      errors.push_back(s);
    endfunction

    // Launch
    function int launch_check(int w, int cta, int cta_warps, int base, int size);
      if (warps[w].state != MW_IDLE) return LERR_BUSY;
      if (base + size > ALLOC_UNITS || size > MAX_SIZE_UNITS) return LERR_ALLOC;
      if (cta_warps == 0 || cta_warps > NUM_WARPS) return LERR_CTA_COUNT;
      if (ctas[cta].open && ctas[cta].launched >= ctas[cta].expected) return LERR_CTA_FULL;
      return LERR_NONE;
    endfunction

    function int launch(int w, int unsigned pc, lanes_t mask, int cta, int cta_warps, int base,
                        int size, cws_program prog);
      int cause = launch_check(w, cta, cta_warps, base, size);
      cws_ref_warp m = warps[w];
      if (cause != LERR_NONE) return cause;
      if (!ctas[cta].open) ctas[cta] = '{open: 1, expected: cta_warps, default: 0};
      ctas[cta].launched++;
      m.state = MW_ACTIVE;
      m.pc = pc;
      m.active = mask;
      m.live = mask;
      m.stack.delete();
      m.cta = cta;
      m.base = base;
      m.size = size * ALLOC_STEP;
      m.prog = prog;
      m.faulted = 0;
      m.max_depth = 0;
      for (int r = 0; r < NUM_REGS; r++) m.known[r] = '0;
      barrier_clear(w, mask);
      expect_event(w, EVT_LAUNCH, pc, 0);
      check_head(w);
      return LERR_NONE;
    endfunction

    function void set_idle(int w);
      warps[w].state = MW_IDLE;
    endfunction

    function void expect_event(int w, event_e kind, int unsigned pc, int cause);
      event_t e;
      e.kind = kind;
      e.warp = WARP_W'(w);
      e.pc = pc;
      e.cause = 4'(cause);
      warps[w].expected.push_back(e);
    endfunction

    function bit ctrl_known(logic [OPCODE_W-1:0] opcode);
      if (barrier) return opcode inside {CTRL_BRA, CTRL_EXIT, CTRL_BAR, CTRL_BSSY, CTRL_BSYNC};
      return opcode inside {CTRL_BRA, CTRL_SSY, CTRL_SYNC, CTRL_EXIT, CTRL_BAR};
    endfunction

    // Fault at issue of the next micro-op
    function int issue_fault(int w, uop_t u);
      cws_ref_warp m = warps[w];
      if (u.unit > UNIT_MMA) return FAULT_BAD_UNIT;
      if (u.unit == UNIT_CTRL && !ctrl_known(u.opcode)) return FAULT_BAD_CTRL;
      for (int i = 0; i < NUM_SRCS; i++) begin
        if (u.src_en[i] && u.src[i] != ZERO_REG && int'(u.src[i]) >= m.size) return FAULT_REG_RANGE;
      end
      if (u.dst_en && u.dst != ZERO_REG && int'(u.dst) >= m.size) return FAULT_REG_RANGE;
      return FAULT_NONE;
    endfunction

    function void check_head(int w);
      cws_ref_warp m = warps[w];
      int cause;
      if (m.state != MW_ACTIVE || !m.prog.has(m.pc)) return;
      cause = issue_fault(w, m.prog.get(m.pc));
      if (cause != FAULT_NONE) raise_fault(w, m.pc, cause);
    endfunction

    function void raise_fault(int w, int unsigned pc, int cause);
      warps[w].state   = MW_DONE;
      warps[w].faulted = 1;
      fault_count++;
      expect_event(w, EVT_FAULT, pc, cause);
      warp_leaves_cta(w);
    endfunction

    function void warp_leaves_cta(int w);
      int c = warps[w].cta;
      ctas[c].exited++;
      evaluate_barrier(c);
      if (ctas[c].exited >= ctas[c].expected) ctas[c].open = 0;
    endfunction

    function void evaluate_barrier(int c);
      if (ctas[c].arrived == 0 || ctas[c].arrived != ctas[c].expected - ctas[c].exited) return;
      ctas[c].arrived = 0;
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (warps[w].state == MW_WAITING && warps[w].cta == c) begin
          warps[w].state = MW_ACTIVE;
          warps[w].pc = warps[w].release_pc;
          expect_event(w, EVT_RESUME, warps[w].pc, 0);
          check_head(w);
        end
      end
    endfunction

    // Operand values as the collector must deliver them
    function void read_sources(int w, cws_ref_op op);
      for (int i = 0; i < NUM_SRCS; i++) begin
        if (op.uop.src_en[i] && op.uop.src[i] != ZERO_REG) begin
          for (int l = 0; l < NUM_LANES; l++) op.opval[i][l] = warps[w].regs[op.uop.src[i]][l];
          op.opknown[i] = warps[w].known[op.uop.src[i]];
        end else begin
          for (int l = 0; l < NUM_LANES; l++) op.opval[i][l] = '0;
          op.opknown[i] = '1;
        end
      end
    endfunction

    // Reconvergence pop shared by SYNC and EXIT
    function int pop_stack(int w, bit orphan_check, lanes_t live, ref stack_entry_t stk[$],
                           output lanes_t active, output int unsigned pc);
      stack_entry_t e;
      bit reconv_below = 0;
      active = '0;
      pc = 0;
      if (stk.size() == 0) return FAULT_STACK_UNDER;
      if (orphan_check && !stk[$].reconv) begin
        for (int i = 0; i < stk.size() - 1; i++) if (stk[i].reconv) reconv_below = 1;
        if (!reconv_below) return FAULT_ORPHAN_SYNC;
      end
      do begin
        if (stk.size() == 0) return FAULT_STACK_UNDER;
        e = stk.pop_back();
        active = e.mask & live;
        pc = e.pc;
      end while (active == '0);
      return FAULT_NONE;
    endfunction

    function bit push_ok(int w);
      return warps[w].stack.size() < STACK_DEPTH;
    endfunction

    function void push(int w, int unsigned pc, lanes_t mask, bit reconv);
      stack_entry_t e;
      e.pc = pc;
      e.mask = mask;
      e.reconv = reconv;
      warps[w].stack.push_back(e);
      if (warps[w].stack.size() > warps[w].max_depth) warps[w].max_depth = warps[w].stack.size();
    endfunction

    function void resume(int w, int unsigned pc);
      warps[w].pc = pc;
      expect_event(w, EVT_RESUME, pc, 0);
      check_head(w);
    endfunction

    function void exec_ctrl(int w, uop_t u);
      cws_ref_warp m = warps[w];
      lanes_t taken, new_active;
      int unsigned new_pc;
      stack_entry_t stk[$];
      int cause;
      case (u.opcode)
        CTRL_BRA: begin
          if (!u.src_en[0]) taken = m.active;
          else if (u.src[0] == ZERO_REG) taken = '0;
          else begin
            for (int l = 0; l < NUM_LANES; l++) taken[l] = (m.regs[u.src[0]][l] != 0);
            if ((m.active & ~m.known[u.src[0]]) != '0)
              note($sformatf("model: warp %0d BRA at pc %0d reads an unwritten condition", w, u.pc
                   ));
            taken &= m.active;
          end
          if (taken == m.active) resume(w, u.target);
          else if (taken == '0) resume(w, u.pc + 1);
          else if (!push_ok(w)) raise_fault(w, u.pc, FAULT_STACK_OVER);
          else if (u.target > u.pc) begin
            push(w, u.pc + 1, m.active & ~taken, 0);
            m.active = taken;
            resume(w, u.target);
          end else begin
            push(w, u.target, taken, 0);
            m.active = m.active & ~taken;
            resume(w, u.pc + 1);
          end
        end
        CTRL_SSY: begin
          if (!push_ok(w)) raise_fault(w, u.pc, FAULT_STACK_OVER);
          else begin
            push(w, u.target, m.active, 1);
            resume(w, u.pc + 1);
          end
        end
        CTRL_SYNC: begin
          stk   = m.stack;
          cause = pop_stack(w, 1, m.live, stk, new_active, new_pc);
          if (cause != FAULT_NONE) raise_fault(w, u.pc, cause);
          else begin
            m.stack  = stk;
            m.active = new_active;
            resume(w, new_pc);
          end
        end
        CTRL_EXIT: begin
          if ((m.live & ~m.active) == '0) begin
            m.live   = '0;
            m.active = '0;
            m.state  = MW_DONE;
            expect_event(w, EVT_EXIT, 0, 0);
            warp_leaves_cta(w);
          end else begin
            stk   = m.stack;
            cause = pop_stack(w, 0, m.live & ~m.active, stk, new_active, new_pc);
            if (cause != FAULT_NONE) raise_fault(w, u.pc, cause);
            else begin
              m.live   = m.live & ~m.active;
              m.stack  = stk;
              m.active = new_active;
              resume(w, new_pc);
            end
          end
        end
        CTRL_BAR: begin
          m.state = MW_WAITING;
          m.release_pc = u.pc + 1;
          ctas[m.cta].arrived++;
          evaluate_barrier(m.cta);
        end
        default: note($sformatf("model: warp %0d bad control opcode issued", w));
      endcase
    endfunction

    // Thread states, convergence barriers and regroup of the barrier build
    function void barrier_clear(int w, lanes_t mask);
      cws_ref_warp m = warps[w];
      m.elected = 0;
      for (int l = NUM_LANES - 1; l >= 0; l--) begin
        m.thread_state[l] = mask[l] ? TS_ACTIVE : TS_EXITED;
        m.thread_pc[l] = 0;
        m.parked_at[l] = -1;
        if (mask[l]) m.elected = l;
      end
      for (int n = 0; n < NUM_CBARRIERS; n++) begin
        m.bar_valid[n] = 0;
        m.bar_mask[n]  = '0;
      end
      m.slots = 0;
      m.bar_groups = 0;
      m.bar_used = '0;
      m.max_valid = 0;
      m.yields = 0;
      m.elections = 0;
      m.releases_by_bsync = 0;
      m.releases_by_exit = 0;
      m.arrival_groups.delete();
      m.note = '0;
    endfunction

    function lanes_t threads_in(int w, thread_state_e s);
      lanes_t mask = '0;
      for (int l = 0; l < NUM_LANES; l++) mask[l] = warps[w].thread_state[l] == s;
      return mask;
    endfunction

    // Threads of the group leave it in the given state at the given pc
    function void group_to(int w, thread_state_e s, lanes_t lanes, int unsigned pc, int bar = -1);
      cws_ref_warp m = warps[w];
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!lanes[l]) continue;
        m.thread_state[l] = s;
        m.thread_pc[l] = pc;
        m.parked_at[l] = bar;
      end
      m.active &= ~lanes;
    endfunction

    function lanes_t branch_taken(int w, uop_t u);
      cws_ref_warp m = warps[w];
      lanes_t taken;
      if (!u.src_en[0]) return m.active;
      if (u.src[0] == ZERO_REG) return '0;
      for (int l = 0; l < NUM_LANES; l++) taken[l] = (m.regs[u.src[0]][l] != 0);
      if ((m.active & ~m.known[u.src[0]]) != '0)
        note($sformatf("model: warp %0d BRA at pc %0d reads an unwritten condition", w, u.pc));
      return taken & m.active;
    endfunction

    // Election among the ready threads, starting after the last elected thread
    function void elect(int w, bit yielded, int unsigned yield_pc);
      cws_ref_warp m = warps[w];
      lanes_t ready = threads_in(w, TS_READY);
      lanes_t candidates = ready;
      lanes_t group = '0;
      int chosen = -1;
      if (yielded) begin
        lanes_t elsewhere = '0;
        for (int l = 0; l < NUM_LANES; l++) elsewhere[l] = ready[l] && m.thread_pc[l] != yield_pc;
        if (elsewhere != '0) candidates = elsewhere;
        else m.note.yield_same_pc = 1'b1;
      end
      for (int i = 1; i <= NUM_LANES && chosen < 0; i++) begin
        int l = (m.elected + i) % NUM_LANES;
        if (candidates[l]) chosen = l;
      end
      if (chosen <= m.elected) m.note.election_wrap = 1'b1;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (ready[l] && m.thread_pc[l] == m.thread_pc[chosen]) begin
          group[l] = 1'b1;
          m.thread_state[l] = TS_ACTIVE;
        end
      end
      m.pc = m.thread_pc[chosen];
      m.active = group;
      m.elected = chosen;
      m.slots = 0;
      m.elections++;
    endfunction

    // Release, CTA arrival and election after the micro-op at pc p
    function void regroup(int w, int unsigned p, bit yielded = 0, int unsigned yield_pc = 0,
                          bit by_bsync = 0, bit by_exit = 0);
      cws_ref_warp m = warps[w];
      lanes_t ready, waiting;

      for (int n = 0; n < NUM_CBARRIERS; n++) begin
        lanes_t parked = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          parked[l] = m.thread_state[l] == TS_PARKED && m.parked_at[l] == n;
        end
        if (parked == '0) continue;
        if (m.bar_valid[n] && (m.bar_mask[n] & m.live & ~parked) != '0) continue;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (parked[l]) begin
            m.thread_state[l] = TS_READY;
            m.parked_at[l] = -1;
          end
        end
        m.bar_valid[n] = 0;
        if (by_bsync) begin
          m.note.release_by_bsync = 1'b1;
          m.releases_by_bsync++;
        end
        if (by_exit) begin
          m.note.release_by_exit = 1'b1;
          m.releases_by_exit++;
        end
      end

      ready = threads_in(w, TS_READY);
      if (ready == '0) begin
        waiting = threads_in(w, TS_WAITING);
        if (waiting != m.live) begin
          raise_fault(w, p, FAULT_DEADLOCK);
          return;
        end
        for (int l = 0; l < NUM_LANES; l++) if (waiting[l]) m.thread_state[l] = TS_READY;
        elect(w, 0, 0);
        m.note.arrival = 1'b1;
        if (m.bar_groups > 1) m.note.arrival_groups = 1'b1;
        m.arrival_groups.push_back(m.bar_groups);
        m.bar_groups = 0;
        m.state = MW_WAITING;
        m.release_pc = m.pc;
        ctas[m.cta].arrived++;
        evaluate_barrier(m.cta);
        return;
      end

      elect(w, yielded, yield_pc);
      resume(w, m.pc);
    endfunction

    // A group that would go on yields once its slot count has reached the limit
    function void continue_at(int w, int unsigned next_pc, int unsigned p);
      cws_ref_warp m = warps[w];
      if (m.slots < SLOT_LIMIT) begin
        resume(w, next_pc);
        return;
      end
      m.note.yield = 1'b1;
      m.yields++;
      group_to(w, TS_READY, m.active, next_pc);
      regroup(w, p, 1, next_pc);
    endfunction

    function void warp_exits(int w);
      cws_ref_warp m = warps[w];
      m.state = MW_DONE;
      expect_event(w, EVT_EXIT, 0, 0);
      warp_leaves_cta(w);
    endfunction

    function void barrier_ctrl(int w, uop_t u);
      cws_ref_warp m = warps[w];
      lanes_t taken;
      int n = int'(u.barrier);
      int valid;
      // Only a launch with an empty mask leaves no live thread
      if (m.live == '0) begin
        warp_exits(w);
        return;
      end
      case (u.opcode)
        CTRL_BRA: begin
          taken = branch_taken(w, u);
          if (taken == m.active) continue_at(w, u.target, u.pc);
          else if (taken == '0) continue_at(w, u.pc + 1, u.pc);
          else begin
            m.note.split = 1'b1;
            group_to(w, TS_READY, m.active & ~taken, u.pc + 1);
            group_to(w, TS_READY, taken, u.target);
            regroup(w, u.pc);
          end
        end
        CTRL_BSSY: begin
          if (m.bar_valid[n] && (m.bar_mask[n] & m.live & ~m.active) != '0)
            raise_fault(w, u.pc, FAULT_BARRIER_CLASH);
          else begin
            m.bar_valid[n] = 1;
            m.bar_mask[n] = m.active;
            m.bar_used[n] = 1'b1;
            valid = 0;
            foreach (m.bar_valid[i]) valid += m.bar_valid[i];
            if (valid > m.max_valid) m.max_valid = valid;
            continue_at(w, u.pc + 1, u.pc);
          end
        end
        CTRL_BSYNC: begin
          group_to(w, TS_PARKED, m.active, u.pc + 1, n);
          regroup(w, u.pc, 0, 0, 1, 0);
        end
        CTRL_BAR: begin
          m.bar_groups++;
          group_to(w, TS_WAITING, m.active, u.pc + 1);
          regroup(w, u.pc);
        end
        CTRL_EXIT: begin
          m.live &= ~m.active;
          group_to(w, TS_EXITED, m.active, 0);
          if (m.live == '0) warp_exits(w);
          else regroup(w, u.pc, 0, 0, 0, 1);
        end
        default: note($sformatf("model: warp %0d bad control opcode issued", w));
      endcase
    endfunction

    function void exec_unit(int w, cws_ref_op op);
      cws_ref_warp m = warps[w];
      uop_t u = op.uop;
      word_t res[NUM_LANES];
      lanes_t res_known = '0;
      word_t addr;
      bit k;
      row_data_t mma_rows[NUM_SRCS];
      row_data_t mma_d;
      lanes_t mma_d_known;
      logic [1:0] mma_cause;
      int mma_saturated;
      read_sources(w, op);
      op.load_known = '0;

      // MMA reads every lane of its three rows, inactive lanes included
      if (u.unit == UNIT_MMA) begin
        for (int i = 0; i < NUM_SRCS; i++) begin
          for (int l = 0; l < NUM_LANES; l++) mma_rows[i][l] = op.opval[i][l];
        end
        mma_ref_compute(u.opcode, mma_rows[0], mma_rows[1], mma_rows[2], op.mask, mma_d, mma_cause,
                        mma_saturated);
        mma_d_known = mma_known(u.opcode, op.opknown[0], op.opknown[1], op.opknown[2]);
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        bit in_known = op.opknown[0][l] && op.opknown[1][l] && op.opknown[2][l];
        res[l] = '0;
        op.load_val[l] = '0;
        if (!op.mask[l]) continue;
        case (u.unit)
          UNIT_ALU: begin
            res[l] = alu_lane(u.opcode, op.opval[0][l], op.opval[1][l], op.opval[2][l], u.imm, l);
            res_known[l] = in_known || u.opcode == ALU_MOVI || u.opcode == ALU_LANE;
          end
          UNIT_FMA: begin
            res[l] = fma_lane(u.opcode, op.opval[0][l], op.opval[1][l], op.opval[2][l], u.imm);
            res_known[l] = in_known;
          end
          UNIT_SFU: begin
            res[l] = sfu_lane(u.opcode, op.opval[0][l], u.imm);
            res_known[l] = op.opknown[0][l];
          end
          UNIT_MMA: begin
            res[l] = mma_d[l];
            res_known[l] = mma_d_known[l];
          end
          default: begin
            if (u.opcode == LSU_LD || u.opcode == LSU_ST) begin
              if (!op.opknown[0][l])
                note($sformatf("model: warp %0d pc %0d address from an unwritten register", w, u.pc
                     ));
              addr = op.opval[0][l] + u.imm;
              if (u.opcode == LSU_LD) begin
                res[l] = mem_read(addr, k);
                op.load_val[l] = res[l];
                op.load_known[l] = k;
                res_known[l] = k;
              end else begin
                mem_write(addr, op.opval[1][l], op.opknown[1][l]);
                res_known[l] = 1'b1;
              end
            end else res_known[l] = 1'b1;
          end
        endcase
      end
      op.dst_write = u.dst_en && u.dst != ZERO_REG;
      if (op.dst_write) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (op.mask[l]) begin
            m.regs[u.dst][l]  = res[l];
            m.known[u.dst][l] = res_known[l];
          end
        end
      end
      m.pending.push_back(op);
    endfunction

    // One traced issue; returns the micro-op record or null on a mismatch
    function cws_ref_op step_issue(int w, int unsigned pc, lanes_t mask, longint cycle);
      cws_ref_warp m = warps[w];
      cws_ref_op op;
      uop_t u;
      if (m.state != MW_ACTIVE) begin
        note($sformatf(
             "trace: warp %0d issued pc %0d while the model has it %s", w, pc, m.state.name()));
        return null;
      end
      if (pc != m.pc || mask != m.active) begin
        note($sformatf(
             "trace: warp %0d issued pc %0d mask %08h, model expects pc %0d mask %08h",
             w,
             pc,
             mask,
             m.pc,
             m.active
             ));
        return null;
      end
      if (!m.prog.has(pc)) begin
        note($sformatf("trace: warp %0d issued pc %0d outside its program", w, pc));
        return null;
      end
      u = m.prog.get(pc);
      m.issue_count++;
      total_issue++;
      m.note = '0;
      if (m.slots < SLOT_LIMIT) m.slots++;
      op = new();
      op.warp = w;
      op.pc = pc;
      op.uop = u;
      op.mask = mask;
      op.issue_cycle = cycle;
      if (u.unit == UNIT_CTRL) begin
        m.pc = pc + 1;
        if (barrier) barrier_ctrl(w, u);
        else exec_ctrl(w, u);
      end else begin
        m.pc = pc + 1;
        exec_unit(w, op);
        check_head(w);
      end
      return op;
    endfunction

    // Dispatch of an issued micro-op; unit order rule for the LSU
    function cws_ref_op take_dispatch(int w, int unsigned pc, output bit lsu_order_ok);
      cws_ref_warp m = warps[w];
      bit older_lsu = 0;
      lsu_order_ok = 1;
      foreach (m.pending[i]) begin
        if (m.pending[i].pc == pc) begin
          cws_ref_op op = m.pending[i];
          if (op.uop.unit == UNIT_LSU && older_lsu) lsu_order_ok = 0;
          m.pending.delete(i);
          return op;
        end
        if (m.pending[i].uop.unit == UNIT_LSU) older_lsu = 1;
      end
      return null;
    endfunction

    function string check_event(event_t e);
      int w = int'(e.warp);
      event_t x;
      if (warps[w].expected.size() == 0)
        return $sformatf(
            "event: unexpected %s warp %0d pc %0d cause %0d", event_e'(e.kind), w, e.pc, e.cause
        );
      x = warps[w].expected.pop_front();
      if (x.kind != e.kind || x.pc != e.pc || x.cause != e.cause)
        return $sformatf(
            "event: warp %0d got %s pc %0d cause %0d, model expects %s pc %0d cause %0d",
            w,
            event_e'(e.kind),
            e.pc,
            e.cause,
            event_e'(x.kind),
            x.pc,
            x.cause
        );
      return "";
    endfunction

    function bit warp_finished(int w);
      return (warps[w].state == MW_DONE || warps[w].state == MW_IDLE)
          && warps[w].expected.size() == 0;
    endfunction

    function bit all_finished();
      for (int w = 0; w < NUM_WARPS; w++) if (!warp_finished(w)) return 0;
      return 1;
    endfunction

    function int pending_dispatches();
      int n = 0;
      for (int w = 0; w < NUM_WARPS; w++) n += warps[w].pending.size();
      return n;
    endfunction
  endclass

endpackage
