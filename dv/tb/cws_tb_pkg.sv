// Testbench models: program builder, front end, execution ports and memory

package cws_tb_pkg;
  import cws_pkg::*;
  import cws_ref_model_pkg::*;
  import cws_mma_ref_pkg::mma_ref_compute;

  // ID register of release 1.1, as the interface specification gives it.
  // The reset test compares against this value, not the RTL's constant.
  localparam logic [31:0] SPEC_BLOCK_ID = 32'h4357_5311;

  // ALU and FMA result latencies of the interface specification. The port
  // models return results after these, not after the RTL's constants, so a
  // block that books its writeback slot at another cycle fails.
  localparam int SPEC_ALU_LATENCY = 4;
  localparam int SPEC_FMA_LATENCY = 6;

  // One transfer of the APB sequence driver, with what the slave returned
  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
    logic [3:0]            strb;
    logic [2:0]            prot;
    int                    idle;
    int                    waits;
    logic [31:0]           rdata;
    logic                  err;
    longint                access_cycle;
  } apb_transfer_t;

  // MMA micro-ops of one whole MMA, one a slice of D
  localparam int MMA_SLICE_COUNT = NUM_LANES / 16;

  // Random numbers
  // Every model draws from its own generator so both simulators see the
  // same stream for one seed.
  class cws_rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32] ^ state[31:0];
    endfunction

    // Uniform in lo..hi
    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit percent(int p);
      return int'(next() % 100) < p;
    endfunction
  endclass

  // Micro-op construction
  function automatic uop_t uop_blank();
    uop_t u;
    u = '0;
    u.dst = ZERO_REG;
    u.src[0] = ZERO_REG;
    u.src[1] = ZERO_REG;
    u.src[2] = ZERO_REG;
    return u;
  endfunction

  function automatic uop_t make_op(int unit, int opcode, int dst, int a = -1, int b = -1,
                                   int c = -1, logic [31:0] imm = 0);
    uop_t u = uop_blank();
    u.unit   = 3'(unit);
    u.opcode = 8'(opcode);
    if (dst >= 0) begin
      u.dst_en = 1'b1;
      u.dst = 8'(dst);
    end
    if (a >= 0) begin
      u.src_en[0] = 1'b1;
      u.src[0] = 8'(a);
    end
    if (b >= 0) begin
      u.src_en[1] = 1'b1;
      u.src[1] = 8'(b);
    end
    if (c >= 0) begin
      u.src_en[2] = 1'b1;
      u.src[2] = 8'(c);
    end
    u.imm = imm;
    return u;
  endfunction

  // Divergent region under construction
  class cws_region;
    int          barrier;
    int unsigned open_at;
    int unsigned branch_at;
    int unsigned skip_at;
    int unsigned top;
  endclass

  // Program builder with labels resolved by the caller
  class cws_builder;
    static div_build_e build = DIV_STACK;
    cws_program        prog;
    int unsigned       pc;

    function new(int unsigned start = 0);
      prog = new();
      pc   = start;
    endfunction

    function int unsigned emit(uop_t u);
      u.pc = pc;
      prog.put(u);
      pc++;
      return u.pc;
    endfunction

    // Rewrite the target of an emitted branch
    function void patch(int unsigned at, int unsigned target);
      uop_t u = prog.get(at);
      u.target = target;
      prog.put(u);
    endfunction

    // Mark sources of an emitted micro-op for reuse
    function void set_reuse(int unsigned at, logic [NUM_SRCS-1:0] flags);
      uop_t u = prog.get(at);
      u.reuse = flags;
      prog.put(u);
    endfunction

    function int unsigned alu(int op, int dst, int a = -1, int b = -1, int c = -1,
                              logic [31:0] imm = 0);
      return emit(make_op(UNIT_ALU, op, dst, a, b, c, imm));
    endfunction

    function int unsigned movi(int dst, logic [31:0] imm);
      return emit(make_op(UNIT_ALU, ALU_MOVI, dst, -1, -1, -1, imm));
    endfunction

    function int unsigned lane(int dst);
      return emit(make_op(UNIT_ALU, ALU_LANE, dst));
    endfunction

    function int unsigned fma(int dst, int a, int b, int c, int op = FMA_MAD);
      return emit(make_op(UNIT_FMA, op, dst, a, b, c));
    endfunction

    function int unsigned sfu(int op, int dst, int a, logic [31:0] imm = 0);
      return emit(make_op(UNIT_SFU, op, dst, a, -1, -1, imm));
    endfunction

    function int unsigned load(int dst, int addr, logic [31:0] imm = 0);
      return emit(make_op(UNIT_LSU, LSU_LD, dst, addr, -1, -1, imm));
    endfunction

    function int unsigned store(int addr, int data, logic [31:0] imm = 0);
      return emit(make_op(UNIT_LSU, LSU_ST, -1, addr, data, -1, imm));
    endfunction

    // Matrix multiply-accumulate: A, B and C rows in, the D slice out
    function int mma(int opcode, int dst, int src_a, int src_b, int src_c, bit [2:0] reuse = '0);
      uop_t u = make_op(UNIT_MMA, opcode, dst, src_a, src_b, src_c);
      u.reuse = reuse;
      return int'(emit(u));
    endfunction

    function int unsigned ctrl(int op, int cond = -1, int unsigned target = 0, int barrier = 0);
      uop_t u = make_op(UNIT_CTRL, op, -1, cond);
      u.target  = target;
      u.barrier = CBAR_W'(barrier);
      return emit(u);
    endfunction

    function int unsigned bra(int cond, int unsigned target);
      return ctrl(CTRL_BRA, cond, target);
    endfunction

    function int unsigned ssy(int unsigned target);
      return ctrl(CTRL_SSY, -1, target);
    endfunction

    function int unsigned sync();
      return ctrl(CTRL_SYNC);
    endfunction

    function int unsigned bssy(int n);
      return ctrl(CTRL_BSSY, -1, 0, n);
    endfunction

    function int unsigned bsync(int n);
      return ctrl(CTRL_BSYNC, -1, 0, n);
    endfunction

    // If/else region in the form of the build
    // The not-taken path follows if_begin and the taken path follows
    // if_else. The stack build ends each path with SYNC. The barrier build
    // sends the not-taken path over the taken one to BSYNC n.
    function cws_region if_begin(int cond, int n);
      cws_region r = new();
      r.barrier   = n;
      r.open_at   = (build == DIV_BARRIER) ? bssy(n) : ssy(0);
      r.branch_at = bra(cond, 0);
      return r;
    endfunction

    function void if_else(cws_region r);
      if (build == DIV_BARRIER) r.skip_at = bra(-1, 0);
      else void'(sync());
      patch(r.branch_at, pc);
    endfunction

    // A taken path that ends in EXIT needs no SYNC in the stack build
    function void if_end(cws_region r, bit taken_path_exits = 0);
      if (build == DIV_BARRIER) begin
        patch(r.skip_at, pc);
        void'(bsync(r.barrier));
      end else begin
        if (!taken_path_exits) void'(sync());
        patch(r.open_at, pc);
      end
    endfunction

    // Loop region: the body follows loop_begin, loop_end branches back on cond
    function cws_region loop_begin(int n);
      cws_region r = new();
      r.barrier = n;
      r.open_at = (build == DIV_BARRIER) ? bssy(n) : ssy(0);
      r.top = pc;
      return r;
    endfunction

    function void loop_end(cws_region r, int cond);
      void'(bra(cond, r.top));
      if (build == DIV_BARRIER) void'(bsync(r.barrier));
      else begin
        void'(sync());
        patch(r.open_at, pc);
      end
    endfunction

    function int unsigned bar();
      return ctrl(CTRL_BAR);
    endfunction

    function int unsigned exit_op();
      return ctrl(CTRL_EXIT);
    endfunction

    // Stores every register r < count to addr_reg + (r * NUM_LANES), then EXIT
    function void dump_and_exit(int addr_reg, int first, int count, int base_imm = 32'h0010_0000);
      for (int r = first; r < count; r++) begin
        if (r != addr_reg) void'(store(addr_reg, r, base_imm + r * NUM_LANES));
      end
      void'(exit_op());
    endfunction
  endclass

  // Front end
  // Sends each warp's program from the LAUNCH or RESUME pc, stops after a
  // control micro-op and on EXIT or FAULT, and inserts random gaps.
  class cws_frontend;
    cws_program  prog        [NUM_WARPS];
    bit          running     [NUM_WARPS];
    int unsigned fetch_pc    [NUM_WARPS];
    int          gap         [NUM_WARPS];
    int          buffered    [NUM_WARPS];
    int          gap_pct;
    int          gap_min;
    int          gap_max;
    int          last_warp;
    cws_rng      rng;
    int          fills;

    // Chosen fill for the current cycle
    bit          drive_valid;
    int          drive_warp;
    uop_t        drive_uop;

    function new(longint unsigned seed);
      rng = new(seed);
      gap_pct = 0;
      gap_min = 1;
      gap_max = 0;
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < NUM_WARPS; w++) begin
        running[w] = 0;
        gap[w] = 0;
        buffered[w] = 0;
      end
      drive_valid = 0;
      drive_warp = 0;
      drive_uop = '0;
      last_warp = 0;
      fills = 0;
    endfunction

    function void set_program(int w, cws_program p);
      prog[w] = p;
    endfunction

    function void on_event(event_t e);
      int w = int'(e.warp);
      if (e.kind != EVT_RESUME) buffered[w] = 0;
      case (e.kind)
        EVT_LAUNCH, EVT_RESUME: begin
          running[w]  = 1;
          fetch_pc[w] = e.pc;
        end
        default: running[w] = 0;
      endcase
    endfunction

    // Handshake seen at the clock edge
    function void on_issue(int w);
      if (buffered[w] > 0) buffered[w]--;
    endfunction

    function void on_taken(int w, uop_t u);
      fills++;
      buffered[w]++;
      fetch_pc[w] = u.pc + 1;
      if (u.unit == UNIT_CTRL) running[w] = 0;
      if (gap_pct > 0 && rng.percent(gap_pct)) gap[w] = rng.range(gap_min, gap_max);
    endfunction

    // Pick the fill of the next cycle from the current ready vector
    // The warp with the fewest buffered micro-ops goes first, so the warp
    // that the scheduler favours is refilled first.
    function void choose(logic [NUM_WARPS-1:0] ready);
      int best = -1;
      drive_valid = 0;
      for (int w = 0; w < NUM_WARPS; w++) if (gap[w] > 0) gap[w]--;
      for (int i = 1; i <= NUM_WARPS; i++) begin
        int w = (last_warp + i) % NUM_WARPS;
        if (running[w] && ready[w] === 1'b1 && gap[w] == 0 && prog[w] != null && prog[w].has(
                fetch_pc[w]
            ) && (best < 0 || buffered[w] < buffered[best]))
          best = w;
      end
      if (best >= 0) begin
        drive_valid = 1;
        drive_warp  = best;
        drive_uop   = prog[best].get(fetch_pc[best]);
        last_warp   = best;
      end
    endfunction
  endclass

  // Fixed-latency port (ALU or FMA)
  typedef struct {
    longint due;
    int     warp;
    int     dst;
    word_t  data[NUM_LANES];
  } fixed_result_t;

  class cws_fixed_port;
    int            latency;
    bit            is_fma;
    fixed_result_t queue   [$];
    cws_rng        rng;
    int            results;

    function new(int lat, bit fma, longint unsigned seed);
      latency = lat;
      is_fma = fma;
      rng = new(seed);
    endfunction

    function void reset();
      queue.delete();
      results = 0;
    endfunction

    // Results for lanes outside the mask carry noise, so a masked write is checked
    function void dispatch(longint cycle, disp_t d, operands_t ops);
      fixed_result_t r;
      if (!d.dst_en) return;
      r.due  = cycle + latency;
      r.warp = int'(d.warp);
      r.dst  = int'(d.dst);
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!d.mask[l]) r.data[l] = rng.next();
        else if (is_fma) r.data[l] = fma_lane(d.opcode, ops[0][l], ops[1][l], ops[2][l], d.imm);
        else r.data[l] = alu_lane(d.opcode, ops[0][l], ops[1][l], ops[2][l], d.imm, l);
      end
      queue.push_back(r);
    endfunction

    function bit due(longint cycle, output fixed_result_t r);
      if (queue.size() > 0 && queue[0].due == cycle) begin
        r = queue.pop_front();
        results++;
        return 1;
      end
      return 0;
    endfunction
  endclass

  // Variable-latency request
  class cws_var_req;
    disp_t     disp;
    word_t     ops       [ NUM_SRCS] [NUM_LANES];
    longint    ready_at;
    bit        performed;
    word_t     data      [NUM_LANES];
    cws_ref_op ref_op;
  endclass

  // SFU and LSU port
  // The SFU returns completions in any order. The LSU performs and returns
  // each warp's requests in order, and lets warps overtake each other.
  class cws_var_port;
    bit         is_lsu;
    cws_rng     rng;
    int         ready_pct;
    int         lat_min;
    int         lat_max;
    int         hold_warp;
    int         hold_cycles;
    int         stall_until;
    cws_var_req inflight           [NUM_WARPS] [$];
    cws_var_req done_pool          [        $];
    cws_var_req presenting;
    word_t      mem                [   word_t];
    string      errors             [        $];
    int         accepted;
    int         returned;

    // Drive values of the current cycle
    bit         drive_ready;
    bit         drive_result_valid;
    vres_t      drive_result;
    row_data_t  drive_data;

    function new(bit lsu, longint unsigned seed);
      is_lsu = lsu;
      rng = new(seed);
      ready_pct = 100;
      lat_min = 1;
      lat_max = 1;
      hold_warp = -1;
      hold_cycles = 0;
      stall_until = 0;
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < NUM_WARPS; w++) inflight[w].delete();
      done_pool.delete();
      presenting = null;
      drive_ready = 0;
      drive_result_valid = 0;
      drive_result = '0;
      drive_data = '0;
      accepted = 0;
      returned = 0;
    endfunction

    function bit idle();
      for (int w = 0; w < NUM_WARPS; w++) if (inflight[w].size() != 0) return 0;
      return done_pool.size() == 0 && presenting == null;
    endfunction

    function void accept(longint cycle, disp_t d, operands_t ops, cws_ref_op ref_op);
      cws_var_req q = new();
      int w = int'(d.warp);
      q.disp = d;
      for (int i = 0; i < NUM_SRCS; i++) begin
        for (int l = 0; l < NUM_LANES; l++) q.ops[i][l] = ops[i][l];
      end
      q.ready_at = cycle + rng.range(lat_min, lat_max);
      if (w == hold_warp) q.ready_at += hold_cycles;
      q.ref_op = ref_op;
      inflight[w].push_back(q);
      accepted++;
    endfunction

    function word_t mem_read(word_t a);
      if (mem.exists(a)) return mem[a];
      return mem_init(a);
    endfunction

    // Memory access of one request, checked against the model's load values
    virtual function void perform(cws_var_req q);
      word_t a;
      for (int l = 0; l < NUM_LANES; l++) begin
        q.data[l] = rng.next();
        if (!q.disp.mask[l]) continue;
        if (is_lsu) begin
          a = q.ops[0][l] + q.disp.imm;
          if (q.disp.opcode == LSU_LD) begin
            q.data[l] = mem_read(a);
            if (q.ref_op != null && q.ref_op.load_known[l] && q.ref_op.load_val[l] != q.data[l])
              errors.push_back($sformatf(
                               "lsu: warp %0d pc %0d lane %0d load of %08h returned %08h, model expects %08h",
                               q.disp.warp,
                               q.disp.pc,
                               l,
                               a,
                               q.data[l],
                               q.ref_op.load_val[l]
                               ));
          end else if (q.disp.opcode == LSU_ST) begin
            mem[a] = q.ops[1][l];
            q.data[l] = 0;
          end else q.data[l] = 0;
        end else q.data[l] = sfu_lane(q.disp.opcode, q.ops[0][l], q.disp.imm);
      end
      q.performed = 1;
    endfunction

    // Advance one cycle: perform due requests and pick the next result
    function void tick(longint cycle);
      int order[$];
      for (int w = 0; w < NUM_WARPS; w++) order.push_back(w);
      order.shuffle();
      if (is_lsu) begin
        foreach (order[i]) begin
          int w = order[i];
          if (inflight[w].size() > 0 && inflight[w][0].ready_at <= cycle) begin
            cws_var_req q = inflight[w].pop_front();
            perform(q);
            done_pool.push_back(q);
          end
        end
      end else begin
        foreach (order[i]) begin
          int w = order[i];
          for (int j = 0; j < inflight[w].size(); j++) begin
            if (inflight[w][j].ready_at <= cycle) begin
              cws_var_req q = inflight[w][j];
              inflight[w].delete(j);
              perform(q);
              done_pool.push_back(q);
              break;
            end
          end
        end
      end
      if (presenting == null && done_pool.size() > 0) begin
        int pick = rng.range(0, done_pool.size() - 1);
        // One warp returns in order at the LSU
        if (is_lsu) begin
          int w = int'(done_pool[pick].disp.warp);
          foreach (done_pool[i])
          if (int'(done_pool[i].disp.warp) == w) begin
            pick = i;
            break;
          end
        end
        presenting = done_pool[pick];
        done_pool.delete(pick);
      end
      drive_result_valid = presenting != null;
      if (presenting != null) begin
        drive_result.warp = presenting.disp.warp;
        drive_result.dst_en = presenting.disp.dst_en;
        drive_result.dst = presenting.disp.dst;
        drive_result.mask = presenting.disp.mask;
        for (int l = 0; l < NUM_LANES; l++) drive_data[l] = presenting.data[l];
      end else begin
        drive_result = '0;
        drive_data   = '0;
      end
      drive_ready = (cycle >= stall_until) && rng.percent(ready_pct);
    endfunction

    function void result_taken();
      presenting = null;
      returned++;
    endfunction
  endclass

  // MMA port
  // Results come back in any order, each computed from the whole rows the
  // port received, so every lane of the data holds its element of D.
  class cws_mma_model_port extends cws_var_port;
    function new(longint unsigned seed);
      super.new(0, seed);
    endfunction

    virtual function void perform(cws_var_req q);
      row_data_t  a;
      row_data_t  b;
      row_data_t  c;
      row_data_t  d;
      logic [1:0] cause;
      int         saturated;
      for (int l = 0; l < NUM_LANES; l++) begin
        a[l] = q.ops[0][l];
        b[l] = q.ops[1][l];
        c[l] = q.ops[2][l];
      end
      mma_ref_compute(q.disp.opcode, a, b, c, q.disp.mask, d, cause, saturated);
      for (int l = 0; l < NUM_LANES; l++) q.data[l] = d[l];
      q.performed = 1;
    endfunction
  endclass

endpackage
