// Unit testbench of the stack-build divergence unit

// verilator lint_off UNUSEDSIGNAL
// Warp numbers are passed as int and the model ignores some request fields.

module tb_div_stack;
  import cws_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;
  localparam int RANDOM_REQUESTS = 40_000;
  localparam int RESP_TIMEOUT = STACK_DEPTH + 4;
  localparam logic [NUM_LANES-1:0] ALL_LANES = '1;

  typedef struct packed {
    logic [PC_W-1:0]      pc;
    logic [NUM_LANES-1:0] mask;
    logic                 reconv;
  } model_entry_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit under test
  logic                                      launch_valid;
  logic       [   WARP_W-1:0]                launch_warp;
  logic       [NUM_LANES-1:0]                launch_mask;
  logic                                      ctrl_valid;
  logic                                      ctrl_ready;
  ctrl_req_t                                 ctrl;
  logic                                      resp_valid;
  ctrl_resp_t                                resp;
  logic       [NUM_WARPS-1:0][NUM_LANES-1:0] active_mask;

  cws_div_stack u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_launch_valid(launch_valid),
      .i_launch_warp (launch_warp),
      .i_launch_mask (launch_mask),
      .i_ctrl_valid  (ctrl_valid),
      .o_ctrl_ready  (ctrl_ready),
      .i_ctrl        (ctrl),
      .o_resp_valid  (resp_valid),
      .o_resp        (resp),
      .o_active_mask (active_mask)
  );

  // Reference model
  logic         [NUM_LANES-1:0] m_active          [NUM_WARPS];
  logic         [NUM_LANES-1:0] m_live            [NUM_WARPS];
  model_entry_t                 m_stack           [NUM_WARPS] [STACK_DEPTH];
  int                           m_sp              [NUM_WARPS];
  int                           m_max_sp          [NUM_WARPS];

  // Scoreboard of the request in flight
  longint                       cycle;
  bit                           in_flight;
  ctrl_req_t                    flight_req;
  int                           flight_age;
  bit                           accepted;
  bit                           answered;
  ctrl_resp_t                   last_resp;

  // Coverage of answers
  int                           seen_kind         [        4];
  int                           seen_cause        [       16];
  int                           seen_multi_pop;
  int                           seen_full;
  int                           seen_back_to_back;

  function automatic bit known_opcode(logic [OPCODE_W-1:0] opcode);
    return opcode inside {CTRL_BRA, CTRL_SSY, CTRL_SYNC, CTRL_EXIT, CTRL_BAR};
  endfunction

  function automatic string resp_text(ctrl_resp_t r);
    return $sformatf("kind %0d warp %0d pc %h cause %0d", r.kind, r.warp, r.pc, r.cause);
  endfunction

  function automatic void model_launch(int w, logic [NUM_LANES-1:0] mask);
    m_active[w] = mask;
    m_live[w] = mask;
    m_sp[w] = 0;
    m_max_sp[w] = 0;
  endfunction

  function automatic void model_push(int w, logic [PC_W-1:0] pc, logic [NUM_LANES-1:0] mask,
                                     bit reconv);
    m_stack[w][m_sp[w]] = '{pc: pc, mask: mask, reconv: reconv};
    m_sp[w]++;
    if (m_sp[w] > m_max_sp[w]) m_max_sp[w] = m_sp[w];
    if (m_sp[w] == STACK_DEPTH) seen_full++;
  endfunction

  // Pops until an entry with a live thread turns up. Returns 0 and leaves
  // the warp alone when the stack runs out first.
  function automatic bit model_pop(int w, logic [NUM_LANES-1:0] live, output logic [PC_W-1:0] pc);
    int sp = m_sp[w];
    logic [NUM_LANES-1:0] next_active = '0;
    int pops = 0;
    pc = '0;
    while (sp > 0 && next_active == '0) begin
      sp--;
      pops++;
      next_active = m_stack[w][sp].mask & live;
      pc = m_stack[w][sp].pc;
    end
    if (next_active == '0) return 1'b0;
    if (pops > 1) seen_multi_pop++;
    m_active[w] = next_active;
    m_live[w] = live;
    m_sp[w] = sp;
    return 1'b1;
  endfunction

  // Applies one control micro-op to the model and returns the answer
  function automatic ctrl_resp_t model_resolve(ctrl_req_t req);
    ctrl_resp_t exp;
    int w = int'(req.warp);
    logic [NUM_LANES-1:0] taken;
    logic [NUM_LANES-1:0] remaining;
    logic [PC_W-1:0] pop_pc;
    bit reconv_below;

    exp.kind = DIV_RESUME;
    exp.warp = req.warp;
    exp.pc = req.pc + 1;
    exp.cause = FAULT_NONE;

    if (!known_opcode(req.opcode)) begin
      exp.kind = DIV_FAULT;
      exp.pc = req.pc;
      exp.cause = FAULT_BAD_CTRL;
    end else if (m_live[w] == '0) begin
      exp.kind = DIV_EXIT;
      exp.pc   = '0;
    end else begin
      case (req.opcode)
        CTRL_BAR: exp.kind = DIV_BAR;

        CTRL_SSY: begin
          if (m_sp[w] == STACK_DEPTH) begin
            exp.kind = DIV_FAULT;
            exp.pc = req.pc;
            exp.cause = FAULT_STACK_OVER;
          end else begin
            model_push(w, req.target, m_active[w], 1'b1);
          end
        end

        CTRL_BRA: begin
          taken = req.taken & m_active[w];
          if (taken == m_active[w]) begin
            exp.pc = req.target;
          end else if (taken == '0) begin
            exp.pc = req.pc + 1;
          end else if (m_sp[w] == STACK_DEPTH) begin
            exp.kind = DIV_FAULT;
            exp.pc = req.pc;
            exp.cause = FAULT_STACK_OVER;
          end else if (req.target > req.pc) begin
            model_push(w, req.pc + 1, m_active[w] & ~taken, 1'b0);
            m_active[w] = taken;
            exp.pc = req.target;
          end else begin
            model_push(w, req.target, taken, 1'b0);
            m_active[w] = m_active[w] & ~taken;
            exp.pc = req.pc + 1;
          end
        end

        CTRL_SYNC: begin
          reconv_below = 1'b0;
          for (int i = 0; i < m_sp[w] - 1; i++) begin
            if (m_stack[w][i].reconv) reconv_below = 1'b1;
          end
          if (m_sp[w] == 0) begin
            exp.kind = DIV_FAULT;
            exp.pc = req.pc;
            exp.cause = FAULT_STACK_UNDER;
          end else if (!m_stack[w][m_sp[w]-1].reconv && !reconv_below) begin
            exp.kind = DIV_FAULT;
            exp.pc = req.pc;
            exp.cause = FAULT_ORPHAN_SYNC;
          end else if (model_pop(w, m_live[w], pop_pc)) begin
            exp.pc = pop_pc;
          end else begin
            exp.kind = DIV_FAULT;
            exp.pc = req.pc;
            exp.cause = FAULT_STACK_UNDER;
          end
        end

        default: begin
          // EXIT
          remaining = m_live[w] & ~m_active[w];
          if (remaining == '0) begin
            m_live[w] = '0;
            m_active[w] = '0;
            exp.kind = DIV_EXIT;
            exp.pc = '0;
          end else if (model_pop(w, remaining, pop_pc)) begin
            exp.pc = pop_pc;
          end else begin
            exp.kind = DIV_FAULT;
            exp.pc = req.pc;
            exp.cause = FAULT_STACK_UNDER;
          end
        end
      endcase
    end
    return exp;
  endfunction

  // Active threads plus stacked threads cover the live threads
  function automatic bit model_accounted(int w);
    logic [NUM_LANES-1:0] held = m_active[w];
    for (int i = 0; i < m_sp[w]; i++) held |= m_stack[w][i].mask;
    return (held & m_live[w]) == m_live[w];
  endfunction

  unit_check check = new("tb_div_stack");

  function automatic void error(string text);
    check.error(int'(cycle), text);
  endfunction

  // One clock edge
  // Outputs are sampled at the edge before the unit updates, inputs are
  // driven with nonblocking assignments after it.
  task automatic tick();
    ctrl_resp_t exp;
    @(posedge clk);
    cycle++;
    accepted = 1'b0;
    answered = 1'b0;
    check.watchdog(int'(cycle), MAX_CYCLES);
    if (!rst_n) return;

    if (resp_valid) begin
      if (!in_flight) begin
        error($sformatf("answer without a request: %s", resp_text(resp)));
      end else begin
        exp = model_resolve(flight_req);
        if (resp !== exp) begin
          error($sformatf(
                "opcode %0d pc %h: got %s, expected %s",
                flight_req.opcode,
                flight_req.pc,
                resp_text(
                    resp
                ),
                resp_text(
                    exp
                )
                ));
        end
        if (!model_accounted(int'(flight_req.warp))) begin
          error($sformatf("model lost threads of warp %0d", flight_req.warp));
        end
        seen_kind[resp.kind]++;
        seen_cause[resp.cause]++;
        in_flight = 1'b0;
        answered  = 1'b1;
        last_resp = resp;
      end
    end else if (in_flight) begin
      flight_age++;
      if (flight_age > RESP_TIMEOUT) begin
        error($sformatf("no answer for warp %0d", flight_req.warp));
        in_flight = 1'b0;
      end
    end

    for (int w = 0; w < NUM_WARPS; w++) begin
      if (in_flight && int'(flight_req.warp) == w) continue;
      if (active_mask[w] !== m_active[w]) begin
        error($sformatf("warp %0d active %h, expected %h", w, active_mask[w], m_active[w]));
      end
      if (u_dut.live_r[w] !== m_live[w]) begin
        error($sformatf("warp %0d live %h, expected %h", w, u_dut.live_r[w], m_live[w]));
      end
      if (int'(u_dut.sp_r[w]) != m_sp[w]) begin
        error($sformatf("warp %0d depth %0d, expected %0d", w, u_dut.sp_r[w], m_sp[w]));
      end
    end

    if (launch_valid) begin
      if (in_flight && flight_req.warp == launch_warp) begin
        error("testbench launched the warp in flight");
      end
      model_launch(int'(launch_warp), launch_mask);
    end

    if (ctrl_valid && ctrl_ready) begin
      if (in_flight) error("request taken while another is in flight");
      if (answered) seen_back_to_back++;
      in_flight  = 1'b1;
      flight_req = ctrl;
      flight_age = 0;
      accepted   = 1'b1;
    end
  endtask

  // Directed helpers
  task automatic launch(int w, logic [NUM_LANES-1:0] mask);
    launch_valid <= 1'b1;
    launch_warp  <= WARP_W'(w);
    launch_mask  <= mask;
    tick();
    launch_valid <= 1'b0;
  endtask

  function automatic ctrl_req_t make_req(int w, logic [OPCODE_W-1:0] opcode, logic [PC_W-1:0] pc,
                                         logic [PC_W-1:0] target, logic [NUM_LANES-1:0] taken);
    ctrl_req_t req;
    req.warp = WARP_W'(w);
    req.opcode = opcode;
    req.pc = pc;
    req.target = target;
    req.barrier = CBAR_W'($urandom);
    req.mask = m_active[w];
    req.taken = taken;
    return req;
  endfunction

  // Sends one request and waits for its answer
  task automatic send(ctrl_req_t req, output ctrl_resp_t got);
    ctrl_valid <= 1'b1;
    ctrl <= req;
    do tick(); while (!accepted);
    ctrl_valid <= 1'b0;
    ctrl <= ctrl_req_t'($urandom);
    while (!answered) begin
      tick();
      if (!in_flight && !answered) break;
    end
    got = last_resp;
  endtask

  task automatic expect_resp(ctrl_resp_t got, logic [1:0] kind, logic [PC_W-1:0] pc,
                             logic [3:0] cause, string what);
    if (got.kind != kind || got.pc != pc || got.cause != cause) begin
      error($sformatf(
            "%s: got %s, expected kind %0d pc %h cause %0d", what, resp_text(got), kind, pc, cause
            ));
    end
  endtask

  task automatic expect_state(int w, logic [NUM_LANES-1:0] active, logic [NUM_LANES-1:0] live,
                              int depth, string what);
    if (m_active[w] != active || m_live[w] != live || m_sp[w] != depth) begin
      error($sformatf(
            "%s: active %h live %h depth %0d, expected %h %h %0d",
            what,
            m_active[w],
            m_live[w],
            m_sp[w],
            active,
            live,
            depth
            ));
    end
  endtask

  function automatic logic [NUM_LANES-1:0] random_mask();
    return random_bits#(NUM_LANES)::draw();
  endfunction

  function automatic logic [NUM_LANES-1:0] random_split(logic [NUM_LANES-1:0] active);
    logic [NUM_LANES-1:0] taken;
    int lanes[$];
    for (int i = 0; i < NUM_LANES; i++) if (active[i]) lanes.push_back(i);
    if (lanes.size() < 2) return active;
    // Take a random nonempty proper subset
    do taken = random_mask() & active; while (taken == '0 || taken == active);
    return taken;
  endfunction

  // Nesting to full depth with uniform branches in between
  task automatic test_full_depth();
    ctrl_resp_t got;
    int w = 1;
    logic [PC_W-1:0] pc = 32'h100;
    logic [NUM_LANES-1:0] saved_active;

    launch(w, ALL_LANES);
    for (int level = 0; level < STACK_DEPTH; level++) begin
      send(make_req(w, CTRL_BRA, pc, pc + 40, ALL_LANES), got);
      expect_resp(got, DIV_RESUME, pc + 40, FAULT_NONE, "uniform taken branch");
      pc = pc + 40;
      send(make_req(w, CTRL_BRA, pc, pc - 7, '0), got);
      expect_resp(got, DIV_RESUME, pc + 1, FAULT_NONE, "uniform not-taken branch");
      pc = pc + 1;
      if (level % 2 == 0 || m_active[w] == (m_active[w] & -m_active[w])) begin
        send(make_req(w, CTRL_SSY, pc, pc + 200, '0), got);
        expect_resp(got, DIV_RESUME, pc + 1, FAULT_NONE, "SSY");
        pc = pc + 1;
      end else begin
        send(make_req(w, CTRL_BRA, pc, pc + 3, random_split(m_active[w])), got);
        expect_resp(got, DIV_RESUME, pc + 3, FAULT_NONE, "divergent branch");
        pc = pc + 3;
      end
      if (m_sp[w] != level + 1) error("depth did not grow by one");
    end

    // Uniform branches still resolve on a full stack
    send(make_req(w, CTRL_BRA, pc, pc + 9, ALL_LANES), got);
    expect_resp(got, DIV_RESUME, pc + 9, FAULT_NONE, "uniform branch on a full stack");
    pc = pc + 9;

    // Every push overflows and changes nothing
    saved_active = m_active[w];
    send(make_req(w, CTRL_SSY, pc, pc + 5, '0), got);
    expect_resp(got, DIV_FAULT, pc, FAULT_STACK_OVER, "SSY on a full stack");
    expect_state(w, saved_active, ALL_LANES, STACK_DEPTH, "after SSY overflow");
    if ($countones(m_active[w]) > 1) begin
      send(make_req(w, CTRL_BRA, pc, pc + 5, random_split(m_active[w])), got);
      expect_resp(got, DIV_FAULT, pc, FAULT_STACK_OVER, "forward split on a full stack");
      send(make_req(w, CTRL_BRA, pc, pc - 5, random_split(m_active[w])), got);
      expect_resp(got, DIV_FAULT, pc, FAULT_STACK_OVER, "backward split on a full stack");
      expect_state(w, saved_active, ALL_LANES, STACK_DEPTH, "after branch overflow");
    end

    // Unwind to an empty stack, then one more SYNC underflows
    while (m_sp[w] > 0) begin
      send(make_req(w, CTRL_SYNC, pc, '0, '0), got);
      if (got.kind != DIV_RESUME) error($sformatf("unwinding SYNC: %s", resp_text(got)));
      pc = got.pc;
    end
    expect_state(w, ALL_LANES, ALL_LANES, 0, "after unwinding");
    send(make_req(w, CTRL_SYNC, pc, '0, '0), got);
    expect_resp(got, DIV_FAULT, pc, FAULT_STACK_UNDER, "SYNC on an empty stack");
  endtask

  // Partial exit inside a divergent region, then reconvergence
  task automatic test_partial_exit();
    ctrl_resp_t got;
    int w = 2;
    logic [NUM_LANES-1:0] low;
    logic [NUM_LANES-1:0] quarter;
    logic [NUM_LANES-1:0] high;
    low = ALL_LANES >> (NUM_LANES / 2);
    high = ~low;
    quarter = ALL_LANES >> (NUM_LANES - NUM_LANES / 4);

    // if (lane < half) exit; reconverge at 0x80
    launch(w, ALL_LANES);
    send(make_req(w, CTRL_SSY, 32'h10, 32'h80, '0), got);
    expect_resp(got, DIV_RESUME, 32'h11, FAULT_NONE, "SSY");
    send(make_req(w, CTRL_BRA, 32'h11, 32'h40, low), got);
    expect_resp(got, DIV_RESUME, 32'h40, FAULT_NONE, "forward split");
    expect_state(w, low, ALL_LANES, 2, "taken path");
    send(make_req(w, CTRL_EXIT, 32'h41, '0, '0), got);
    expect_resp(got, DIV_RESUME, 32'h12, FAULT_NONE, "partial exit");
    expect_state(w, high, high, 1, "fall-through path after exit");
    send(make_req(w, CTRL_SYNC, 32'h7f, '0, '0), got);
    expect_resp(got, DIV_RESUME, 32'h80, FAULT_NONE, "reconvergence");
    expect_state(w, high, high, 0, "reconverged");
    send(make_req(w, CTRL_EXIT, 32'h81, '0, '0), got);
    expect_resp(got, DIV_EXIT, '0, FAULT_NONE, "last exit");
    expect_state(w, '0, '0, 0, "warp gone");
    send(make_req(w, CTRL_BAR, 32'h82, '0, '0), got);
    expect_resp(got, DIV_EXIT, '0, FAULT_NONE, "request of a warp with no live thread");

    // Exits that leave dead entries behind, so one SYNC or EXIT pops several
    launch(w, ALL_LANES);
    send(make_req(w, CTRL_SSY, 32'h200, 32'h300, '0), got);
    send(make_req(w, CTRL_BRA, 32'h201, 32'h220, low), got);
    send(make_req(w, CTRL_SSY, 32'h220, 32'h260, '0), got);
    send(make_req(w, CTRL_BRA, 32'h221, 32'h240, quarter), got);
    expect_state(w, quarter, ALL_LANES, 4, "nested taken path");
    send(make_req(w, CTRL_EXIT, 32'h240, '0, '0), got);
    expect_resp(got, DIV_RESUME, 32'h222, FAULT_NONE, "inner exit");
    expect_state(w, low & ~quarter, ~quarter, 3, "inner fall-through");
    send(make_req(w, CTRL_EXIT, 32'h223, '0, '0), got);
    expect_resp(got, DIV_RESUME, 32'h202, FAULT_NONE, "exit that pops a dead entry");
    expect_state(w, high, high, 1, "outer fall-through");
    send(make_req(w, CTRL_SYNC, 32'h2ff, '0, '0), got);
    expect_resp(got, DIV_RESUME, 32'h300, FAULT_NONE, "outer reconvergence");
    expect_state(w, high, high, 0, "outer reconverged");
  endtask

  // Loop whose threads leave after different trip counts
  // 0x10 SSY 0x20, 0x11 body, 0x15 BRA 0x11 (backward), 0x16 SYNC, 0x20 after
  task automatic test_loop(bit shuffle);
    ctrl_resp_t got;
    int w = 3;
    int trips[NUM_LANES];
    int done[NUM_LANES];
    logic [NUM_LANES-1:0] taken;
    logic [PC_W-1:0] pc;
    int steps = 0;

    for (int i = 0; i < NUM_LANES; i++) begin
      trips[i] = shuffle ? 1 + int'($urandom_range(NUM_LANES - 1)) : i + 1;
      done[i]  = 0;
    end
    launch(w, ALL_LANES);
    send(make_req(w, CTRL_SSY, 32'h10, 32'h20, '0), got);
    expect_resp(got, DIV_RESUME, 32'h11, FAULT_NONE, "loop SSY");
    pc = got.pc;
    while (pc != 32'h20 && steps < 8 * NUM_LANES) begin
      steps++;
      if (pc == 32'h11) begin
        taken = '0;
        for (int i = 0; i < NUM_LANES; i++) begin
          if (m_active[w][i]) begin
            done[i]++;
            if (done[i] < trips[i]) taken[i] = 1'b1;
          end
        end
        send(make_req(w, CTRL_BRA, 32'h15, 32'h11, taken), got);
      end else if (pc == 32'h16) begin
        send(make_req(w, CTRL_SYNC, 32'h16, '0, '0), got);
      end else begin
        error($sformatf("loop went to pc %h", pc));
        break;
      end
      if (got.kind != DIV_RESUME) error($sformatf("loop answer %s", resp_text(got)));
      if (m_sp[w] > 2) error($sformatf("loop depth %0d", m_sp[w]));
      pc = got.pc;
    end
    if (pc != 32'h20) error("loop did not finish");
    for (int i = 0; i < NUM_LANES; i++) begin
      if (done[i] != trips[i])
        error($sformatf("lane %0d ran %0d of %0d trips", i, done[i], trips[i]));
    end
    expect_state(w, ALL_LANES, ALL_LANES, 0, "after the loop");
    if (m_max_sp[w] > 2) error($sformatf("loop reached depth %0d", m_max_sp[w]));
  endtask

  // SYNC that would orphan the active threads
  task automatic test_orphan();
    ctrl_resp_t got;
    int w = 0;
    logic [NUM_LANES-1:0] split;
    logic [NUM_LANES-1:0] saved_active;

    launch(w, ALL_LANES);
    split = random_split(ALL_LANES);
    send(make_req(w, CTRL_BRA, 32'h50, 32'h60, split), got);
    saved_active = m_active[w];
    send(make_req(w, CTRL_SYNC, 32'h61, '0, '0), got);
    expect_resp(got, DIV_FAULT, 32'h61, FAULT_ORPHAN_SYNC, "SYNC with only a divergent entry");
    expect_state(w, saved_active, ALL_LANES, 1, "after orphan fault");

    // A reconvergence entry above the divergent one pops, the next SYNC faults
    send(make_req(w, CTRL_SSY, 32'h61, 32'h70, '0), got);
    send(make_req(w, CTRL_SYNC, 32'h6f, '0, '0), got);
    expect_resp(got, DIV_RESUME, 32'h70, FAULT_NONE, "SYNC of the upper reconvergence entry");
    send(make_req(w, CTRL_SYNC, 32'h71, '0, '0), got);
    expect_resp(got, DIV_FAULT, 32'h71, FAULT_ORPHAN_SYNC, "SYNC that would orphan");

    // With a reconvergence entry below, the same SYNC pops
    launch(w, ALL_LANES);
    send(make_req(w, CTRL_SSY, 32'h80, 32'h90, '0), got);
    send(make_req(w, CTRL_BRA, 32'h81, 32'h88, split), got);
    send(make_req(w, CTRL_SYNC, 32'h89, '0, '0), got);
    expect_resp(got, DIV_RESUME, 32'h82, FAULT_NONE, "SYNC to the other path");
    expect_state(w, ~split, ALL_LANES, 1, "other path");

    // Unknown control opcodes fault and barrier answers keep the masks
    send(make_req(w, CTRL_BSSY, 32'h83, '0, '0), got);
    expect_resp(got, DIV_FAULT, 32'h83, FAULT_BAD_CTRL, "barrier-build opcode");
    send(make_req(w, 8'hff, 32'h84, '0, '0), got);
    expect_resp(got, DIV_FAULT, 32'h84, FAULT_BAD_CTRL, "unknown opcode");
    send(make_req(w, CTRL_BAR, 32'h85, '0, '0), got);
    expect_resp(got, DIV_BAR, 32'h86, FAULT_NONE, "BAR");
    expect_state(w, ~split, ALL_LANES, 1, "after BAR");

    // SYNC and EXIT on an empty stack
    launch(w, split);
    send(make_req(w, CTRL_SYNC, 32'h90, '0, '0), got);
    expect_resp(got, DIV_FAULT, 32'h90, FAULT_STACK_UNDER, "SYNC on an empty stack");
    expect_state(w, split, split, 0, "after underflow");
    send(make_req(w, CTRL_EXIT, 32'h91, '0, '0), got);
    expect_resp(got, DIV_EXIT, '0, FAULT_NONE, "exit of a converged warp");
  endtask

  // Random control stream for one warp, with the front end following the
  // answers, then every thread is run to its exit and counted
  task automatic test_accounting(int w);
    ctrl_resp_t got;
    logic [NUM_LANES-1:0] live;
    logic [NUM_LANES-1:0] exited;
    logic [PC_W-1:0] pc = 32'h1000;
    int steps = 0;

    launch(w, random_mask() | 1);
    repeat (12) begin
      case ($urandom_range(
          3
      ))
        0: send(make_req(w, CTRL_SSY, pc, pc + 100, '0), got);
        1: send(make_req(w, CTRL_BRA, pc, pc + 10, random_mask()), got);
        2: send(make_req(w, CTRL_BRA, pc, pc - 10, random_mask()), got);
        default: send(make_req(w, CTRL_SYNC, pc, '0, '0), got);
      endcase
      if (got.kind == DIV_RESUME) pc = got.pc;
    end

    live   = m_live[w];
    exited = '0;
    while (m_live[w] != '0 && steps <= STACK_DEPTH) begin
      steps++;
      if ((exited & m_active[w]) != '0) error("a thread ran to its exit twice");
      exited |= m_active[w];
      send(make_req(w, CTRL_EXIT, pc, '0, '0), got);
      if (got.kind == DIV_RESUME) pc = got.pc;
      else if (got.kind != DIV_EXIT) error($sformatf("exit drain: %s", resp_text(got)));
    end
    if (exited != live) begin
      error($sformatf("warp %0d exited %h of live %h", w, exited, live));
    end
  endtask

  // Random stream over every warp
  function automatic ctrl_req_t random_req(int w);
    logic [PC_W-1:0] pc = $urandom;
    logic [PC_W-1:0] target;
    logic [NUM_LANES-1:0] taken;
    logic [OPCODE_W-1:0] opcode;
    int pick = int'($urandom_range(99));
    int spread = int'($urandom_range(200));

    if (pick < 2) pc = '1 - PC_W'($urandom_range(3));
    target = ($urandom_range(1) != 0) ? pc + PC_W'(spread) : pc - PC_W'(spread);
    if ($urandom_range(15) == 0) target = $urandom;

    case ($urandom_range(
        7
    ))
      0: taken = '1;
      1: taken = '0;
      2: taken = random_split(m_active[w]);
      default: taken = random_mask();
    endcase

    pick = int'($urandom_range(99));
    if (pick < 38) opcode = CTRL_BRA;
    else if (pick < 58) opcode = CTRL_SSY;
    else if (pick < 84) opcode = CTRL_SYNC;
    else if (pick < 93) opcode = CTRL_EXIT;
    else if (pick < 98) opcode = CTRL_BAR;
    else opcode = OPCODE_W'($urandom_range(5, 255));
    return make_req(w, opcode, pc, target, taken);
  endfunction

  task automatic test_random(int requests);
    int sent = 0;
    int w;
    int lw;
    int held_warp = -1;

    for (int i = 0; i < NUM_WARPS; i++) launch(i, ALL_LANES);

    while (sent < requests || in_flight || ctrl_valid) begin
      // Keep or replace the request on the port
      if (ctrl_valid && accepted) begin
        ctrl_valid <= 1'b0;
        held_warp = -1;
        sent++;
      end
      if ((!ctrl_valid || accepted) && sent < requests && $urandom_range(3) != 0) begin
        w = int'($urandom_range(NUM_WARPS - 1));
        if (!(in_flight && int'(flight_req.warp) == w)) begin
          ctrl_valid <= 1'b1;
          ctrl <= random_req(w);
          held_warp = w;
        end
      end

      // Launches of other warps, now and then
      launch_valid <= 1'b0;
      lw = int'($urandom_range(NUM_WARPS - 1));
      if (lw != held_warp && !(in_flight && int'(flight_req.warp) == lw) &&
          (m_live[lw] == '0 ? $urandom_range(
              3
          ) == 0 : $urandom_range(
              199
          ) == 0)) begin
        launch_valid <= 1'b1;
        launch_warp  <= WARP_W'(lw);
        case ($urandom_range(
            19
        ))
          0: launch_mask <= '0;
          1, 2, 3, 4, 5, 6, 7, 8, 9: launch_mask <= ALL_LANES;
          default: launch_mask <= random_mask();
        endcase
      end
      tick();
    end
    launch_valid <= 1'b0;
    tick();
  endtask

  initial begin
    automatic int seed;
    cycle = 0;
    in_flight = 1'b0;
    seed = seed_random();
    $display("seed %0d", seed);

    for (int w = 0; w < NUM_WARPS; w++) model_launch(w, '0);
    rst_n <= 1'b0;
    launch_valid <= 1'b0;
    launch_warp <= '0;
    launch_mask <= '0;
    ctrl_valid <= 1'b0;
    ctrl <= '0;
    repeat (4) tick();
    if (ctrl_ready !== 1'b0) error("ready high in reset");
    rst_n <= 1'b1;
    tick();

    test_full_depth();
    test_partial_exit();
    test_loop(1'b0);
    test_loop(1'b1);
    test_orphan();
    for (int w = 0; w < NUM_WARPS; w++) test_accounting(w);
    test_random(RANDOM_REQUESTS);

    // Every answer kind and fault cause must have come up
    foreach (seen_kind[k]) begin
      if (seen_kind[k] == 0) error($sformatf("answer kind %0d never seen", k));
    end
    foreach (seen_cause[c]) begin
      if (seen_cause[c] == 0 && 4'(c) inside {FAULT_NONE, FAULT_BAD_CTRL, FAULT_STACK_OVER,
                                              FAULT_STACK_UNDER, FAULT_ORPHAN_SYNC}) begin
        error($sformatf("fault cause %0d never seen", c));
      end
    end
    if (seen_multi_pop == 0) error("no pop ever skipped an entry");
    if (seen_full == 0) error("no stack ever filled");
    if (seen_back_to_back == 0) error("no request was taken in the cycle of an answer");
    $display("answers: resume %0d exit %0d fault %0d bar %0d, multi-pops %0d, full %0d",
             seen_kind[DIV_RESUME], seen_kind[DIV_EXIT], seen_kind[DIV_FAULT], seen_kind[DIV_BAR],
             seen_multi_pop, seen_full);
    check.finish();
  end

endmodule
