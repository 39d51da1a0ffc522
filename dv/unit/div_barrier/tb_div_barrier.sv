// Unit testbench of the barrier-build divergence unit

module tb_div_barrier;
  import cws_pkg::*;
  import cws_barrier_ref_pkg::*;
  import cws_unit_tb_pkg::*;

  localparam int MAX_CYCLES = 3_000_000;
  localparam int RANDOM_REQUESTS = 25_000;
  localparam int RESETS = 5;
  localparam int QUICK_LATENCY = 1;
  localparam int REGROUP_LATENCY = 5;
  localparam int MAX_LATENCY = 6;
  localparam int MAX_READY_LOW = 4;
  localparam int FULL_PIPELINE = 4;
  localparam int HOLD_LIMIT = 4_000;
  localparam int MAX_ERRORS = 25;
  localparam int MAX_HISTORIES = 6;
  localparam int HISTORY_DEPTH = 60;
  localparam int SMALL_BARRIERS = 4;
  localparam lanes_t ALL_LANES = '1;

  typedef enum int {
    COV_YIELD,
    COV_YIELD_ELSEWHERE,
    COV_YIELD_SAME_PC,
    COV_RELEASE_BSYNC,
    COV_RELEASE_EXIT,
    COV_MULTI_RELEASE,
    COV_CLASH,
    COV_DEADLOCK,
    COV_DEADLOCK_BY_EXIT,
    COV_CTA_ARRIVAL,
    COV_ARRIVAL_BY_EXIT,
    COV_MERGE,
    COV_WRAP,
    COV_DIVERGENT,
    COV_REGROUP_AT_64,
    COV_BAD_CTRL,
    COV_EXIT_WARP,
    COV_EXIT_PARTIAL,
    COV_BSSY_REENTRY,
    COV_BSYNC_INVALID,
    COV_RESET_IN_FLIGHT,
    COV_LAUNCH_IN_FLIGHT,
    COV_ISSUE_IN_FLIGHT,
    COV_HELD_REQUEST,
    COV_TAKEN_ON_ANSWER,
    COV_OVERLAP,
    COV_FULL_PIPELINE,
    COV_HELD_ANSWER,
    COV_READY_LOW_RUN,
    COV_RESET_OVERLAP,
    NUM_COV
  } cover_e;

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
  lanes_t                                    launch_mask;
  logic                                      issue_valid;
  logic       [   WARP_W-1:0]                issue_warp;
  logic                                      ctrl_valid;
  logic                                      ctrl_ready;
  ctrl_req_t                                 ctrl;
  logic                                      resp_valid;
  ctrl_resp_t                                resp;
  logic       [NUM_WARPS-1:0][NUM_LANES-1:0] active_mask;

  cws_div_barrier u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_launch_valid(launch_valid),
      .i_launch_warp (launch_warp),
      .i_launch_mask (launch_mask),
      .i_issue_valid (issue_valid),
      .i_issue_warp  (issue_warp),
      .i_ctrl_valid  (ctrl_valid),
      .o_ctrl_ready  (ctrl_ready),
      .i_ctrl        (ctrl),
      .o_resp_valid  (resp_valid),
      .o_resp        (resp),
      .o_active_mask (active_mask)
  );

  // Reference warps
  cws_barrier_warp model           [NUM_WARPS];
  bit              known           [NUM_WARPS];
  longint          mask_from       [NUM_WARPS];
  bit              bad             [NUM_WARPS];
  string           history         [NUM_WARPS] [$];
  int              run_issues      [NUM_WARPS];

  // Scoreboard of the requests in flight, at most one a warp
  int              histories_shown;
  longint          cycle;
  int              reset_edges;
  bit              in_flight       [NUM_WARPS];
  ctrl_req_t       flight_req      [NUM_WARPS];
  longint          flight_start    [NUM_WARPS];
  bit              flight_quick    [NUM_WARPS];
  int              answer_latency  [NUM_WARPS];
  int              flights;
  int              held_cycles;
  int              ready_low_run;
  int              max_ready_low;
  bit              accepted;
  int              accepted_warp;
  bit              answered;
  int              answer_warp;
  bit              answer_ok;
  ctrl_resp_t      answer_exp;
  ctrl_resp_t      last_resp;
  int              lost_warps      [        $];
  int              requests;

  // Issue trace of the directed programs
  bit              tracing;
  lanes_t          trace_masks     [        $];

  // Coverage
  int              covered         [  NUM_COV];
  int              max_barriers;
  int              max_latency;

  function automatic string opcode_text(logic [OPCODE_W-1:0] opcode);
    case (opcode)
      CTRL_BRA:   return "BRA";
      CTRL_EXIT:  return "EXIT";
      CTRL_BAR:   return "BAR";
      CTRL_BSSY:  return "BSSY";
      CTRL_BSYNC: return "BSYNC";
      default:    return $sformatf("opcode %0d", opcode);
    endcase
  endfunction

  function automatic string req_text(ctrl_req_t r);
    case (r.opcode)
      CTRL_BRA:
      return $sformatf(
          "BRA pc %0h target %0h mask %h taken %h", r.pc, r.target, r.mask, r.taken & r.mask
      );
      CTRL_BSSY, CTRL_BSYNC:
      return $sformatf("%s B%0d pc %0h mask %h", opcode_text(r.opcode), r.barrier, r.pc, r.mask);
      default: return $sformatf("%s pc %0h mask %h", opcode_text(r.opcode), r.pc, r.mask);
    endcase
  endfunction

  function automatic string resp_text(ctrl_resp_t r);
    string kind;
    case (r.kind)
      DIV_RESUME: kind = "RESUME";
      DIV_EXIT:   kind = "EXIT";
      DIV_FAULT:  kind = "FAULT";
      DIV_BAR:    kind = "BAR";
      default:    kind = "?";
    endcase
    return $sformatf("%s warp %0d pc %0h cause %0d", kind, r.warp, r.pc, r.cause);
  endfunction

  function automatic void note(int w, string text);
    history[w].push_back(text);
    if (history[w].size() > HISTORY_DEPTH) void'(history[w].pop_front());
  endfunction

  function automatic void flush_issues(int w);
    if (run_issues[w] > 0) note(w, $sformatf("  issue x%0d", run_issues[w]));
    run_issues[w] = 0;
  endfunction

  unit_check check = new("tb_div_barrier", MAX_ERRORS, MAX_ERRORS);

  function automatic void error(string text);
    check.error(int'(cycle), text);
  endfunction

  // Reports a disagreement on one warp with the warp's requests since launch
  function automatic void mismatch(int w, string text);
    bad[w] = 1'b1;
    error($sformatf("warp %0d: %s", w, text));
    if (histories_shown < MAX_HISTORIES) begin
      histories_shown++;
      flush_issues(w);
      $display("  history of warp %0d:", w);
      for (int i = 0; i < history[w].size(); i++) $display("  %s", history[w][i]);
    end
  endfunction

  function automatic void count_answer(ctrl_req_t req, ctrl_resp_t exp, resolve_info_t info,
                                       int latency);
    if (info.yield) covered[COV_YIELD]++;
    if (info.yield && info.yield_elsewhere) covered[COV_YIELD_ELSEWHERE]++;
    if (info.yield && !info.yield_elsewhere) covered[COV_YIELD_SAME_PC]++;
    if (info.releases > 0 && req.opcode == CTRL_BSYNC && !info.bsync_invalid) begin
      covered[COV_RELEASE_BSYNC]++;
    end
    if (info.releases > 0 && req.opcode == CTRL_EXIT) covered[COV_RELEASE_EXIT]++;
    if (info.releases > 1) covered[COV_MULTI_RELEASE]++;
    if (info.clash) covered[COV_CLASH]++;
    if (exp.kind == DIV_FAULT && exp.cause == FAULT_DEADLOCK) covered[COV_DEADLOCK]++;
    if (exp.kind == DIV_FAULT && exp.cause == FAULT_DEADLOCK && req.opcode == CTRL_EXIT) begin
      covered[COV_DEADLOCK_BY_EXIT]++;
    end
    if (exp.kind == DIV_BAR) covered[COV_CTA_ARRIVAL]++;
    if (exp.kind == DIV_BAR && req.opcode == CTRL_EXIT) covered[COV_ARRIVAL_BY_EXIT]++;
    if (info.merge) covered[COV_MERGE]++;
    if (info.regroup && info.wrap && exp.kind != DIV_FAULT) covered[COV_WRAP]++;
    if (info.divergent) covered[COV_DIVERGENT]++;
    if (info.slots_full && info.regroup && !info.yield) covered[COV_REGROUP_AT_64]++;
    if (exp.kind == DIV_FAULT && exp.cause == FAULT_BAD_CTRL) covered[COV_BAD_CTRL]++;
    if (exp.kind == DIV_EXIT) covered[COV_EXIT_WARP]++;
    if (req.opcode == CTRL_EXIT && exp.kind != DIV_EXIT && exp.kind != DIV_FAULT) begin
      covered[COV_EXIT_PARTIAL]++;
    end
    if (info.bssy_reentry && exp.kind != DIV_FAULT) covered[COV_BSSY_REENTRY]++;
    if (info.bsync_invalid && exp.kind != DIV_FAULT) covered[COV_BSYNC_INVALID]++;
    if (info.barriers_valid > max_barriers) max_barriers = info.barriers_valid;
    if (latency > max_latency) max_latency = latency;
  endfunction

  // Requests answered in the cycle after the accept: a uniform BRA or a
  // BSSY on a barrier that is not valid, neither due to yield, a last
  // EXIT, an unknown opcode and any request of a warp with no live thread
  function automatic bit quick_request(ctrl_req_t req);
    cws_barrier_warp warp = model[int'(req.warp)];
    lanes_t group = warp.active();
    lanes_t taken = req.taken & group;
    bit yield_due = warp.slots >= SLOT_LIMIT;
    if (!known_opcode(req.opcode) || warp.live() == '0) return 1'b1;
    case (req.opcode)
      CTRL_BRA:  return (taken == group || taken == '0) && !yield_due;
      CTRL_BSSY: return !warp.barrier_valid[int'(req.barrier)] && !yield_due;
      CTRL_EXIT: return (warp.live() & ~group) == '0;
      default:   return 1'b0;
    endcase
  endfunction

  // Checks of one clock edge
  // Outputs are sampled at the edge, before the unit updates.
  function automatic void check_edge();
    ctrl_resp_t exp;
    resolve_info_t info;
    int w;
    int latency;
    cycle++;
    accepted = 1'b0;
    answered = 1'b0;
    lost_warps.delete();
    check.watchdog(int'(cycle), MAX_CYCLES);

    // Reset
    // An answer in the first cycle of reset is ignored, later ones are errors.
    if (!rst_n) begin
      if (ctrl_ready !== 1'b0) error("ready not low in reset");
      if (reset_edges > 0 && resp_valid !== 1'b0) error("answer during reset");
      if (flights > 0) covered[COV_RESET_IN_FLIGHT]++;
      if (flights > 1) covered[COV_RESET_OVERLAP]++;
      reset_edges++;
      flights = 0;
      held_cycles = 0;
      ready_low_run = 0;
      for (int i = 0; i < NUM_WARPS; i++) begin
        in_flight[i] = 1'b0;
        known[i] = 1'b0;
        model[i].launch('0);
        flush_issues(i);
        if (reset_edges == 1) note(i, "reset");
      end
      return;
    end
    reset_edges = 0;

    // Ready stays low only while an answer is held
    if (ctrl_ready === 1'b0) begin
      ready_low_run++;
      if (ready_low_run == 2) covered[COV_READY_LOW_RUN]++;
      if (ready_low_run > max_ready_low) max_ready_low = ready_low_run;
      if (ready_low_run > MAX_READY_LOW) begin
        error($sformatf("ready low for %0d cycles in a row", ready_low_run));
      end
    end else begin
      ready_low_run = 0;
    end

    // Answer
    if (resp_valid === 1'b1) begin
      w = int'(resp.warp);
      if (!in_flight[w]) begin
        error($sformatf("answer without a request: %s", resp_text(resp)));
      end else begin
        latency = int'(cycle - flight_start[w]);
        answer_latency[w] = latency;
        if (flight_quick[w] && latency != QUICK_LATENCY) begin
          mismatch(w, $sformatf(
                   "%s answered after %0d cycles, expected %0d",
                   req_text(
                       flight_req[w]
                   ),
                   latency,
                   QUICK_LATENCY
                   ));
        end else if (!flight_quick[w] && (latency < REGROUP_LATENCY || latency > MAX_LATENCY)) begin
          mismatch(w, $sformatf(
                   "%s answered after %0d cycles, expected %0d to %0d",
                   req_text(
                       flight_req[w]
                   ),
                   latency,
                   REGROUP_LATENCY,
                   MAX_LATENCY
                   ));
        end
        if (latency > REGROUP_LATENCY) covered[COV_HELD_ANSWER]++;
        exp = model[w].resolve(flight_req[w], info);
        count_answer(flight_req[w], exp, info, latency);
        note(w, $sformatf("    answer %s after %0d cycles", resp_text(resp), latency));
        answered = 1'b1;
        answer_warp = w;
        answer_exp = exp;
        answer_ok = (resp === exp);
        last_resp = resp;
        in_flight[w] = 1'b0;
        flights--;
        if (!answer_ok) begin
          mismatch(
              w, $sformatf(
              "%s: got %s, expected %s", req_text(flight_req[w]), resp_text(resp), resp_text(exp)));
        end
      end
    end else if (resp_valid !== 1'b0) begin
      error("answer valid unknown");
    end
    for (int i = 0; i < NUM_WARPS; i++) begin
      if (in_flight[i] && cycle - flight_start[i] > longint'(MAX_LATENCY)) begin
        mismatch(i, $sformatf(
                 "no answer within %0d cycles to %s", MAX_LATENCY, req_text(flight_req[i])));
        in_flight[i] = 1'b0;
        flights--;
        known[i] = 1'b0;
        lost_warps.push_back(i);
      end
    end

    // Active masks
    // A warp keeps its group until its request is answered and shows the
    // next group from the cycle of the answer. A held answer comes a cycle
    // after the new group is written, so a warp in flight is not checked.
    for (int i = 0; i < NUM_WARPS; i++) begin
      if (!known[i] || bad[i] || in_flight[i] || cycle < mask_from[i]) continue;
      if (active_mask[i] !== model[i].active()) begin
        mismatch(i, $sformatf("active mask %h, expected %h", active_mask[i], model[i].active()));
        known[i] = 1'b0;
      end
    end

    // Launch
    if (launch_valid) begin
      w = int'(launch_warp);
      if (in_flight[w]) error("testbench launched the warp in flight");
      if (flights > 0) covered[COV_LAUNCH_IN_FLIGHT]++;
      model[w].launch(launch_mask);
      known[w] = 1'b1;
      bad[w] = 1'b0;
      mask_from[w] = cycle + 1;
      history[w].delete();
      run_issues[w] = 0;
      note(w, $sformatf("launch mask %h", launch_mask));
    end

    // Issue
    if (issue_valid) begin
      w = int'(issue_warp);
      if (in_flight[w]) error("testbench issued for the warp in flight");
      if (flights > 0) covered[COV_ISSUE_IN_FLIGHT]++;
      model[w].issue();
      run_issues[w]++;
      if (tracing) trace_masks.push_back(active_mask[w]);
    end

    // Request
    if (ctrl_valid && ctrl_ready === 1'b1) begin
      w = int'(ctrl.warp);
      if (in_flight[w]) error($sformatf("testbench sent a second request of warp %0d", w));
      if (answered) covered[COV_TAKEN_ON_ANSWER]++;
      if (flights > 0) covered[COV_OVERLAP]++;
      if (flights >= FULL_PIPELINE) covered[COV_FULL_PIPELINE]++;
      flush_issues(w);
      note(w, $sformatf("  %s", req_text(ctrl)));
      in_flight[w]    = 1'b1;
      flight_req[w]   = ctrl;
      flight_start[w] = cycle;
      flight_quick[w] = quick_request(ctrl);
      flights++;
      accepted      = 1'b1;
      accepted_warp = w;
      held_cycles   = 0;
      requests++;
    end else if (ctrl_valid) begin
      if (ctrl_ready !== 1'b0) error("ready unknown");
      covered[COV_HELD_REQUEST]++;
      held_cycles++;
      if (held_cycles > HOLD_LIMIT) begin
        error($sformatf("request of warp %0d not taken in %0d cycles", ctrl.warp, HOLD_LIMIT));
        check.finish();
      end
    end
  endfunction

  always @(posedge clk) check_edge();

  // The driver acts just after the edge, once the checks of the edge are done.
  // It assigns with blocking statements, because a task that drives a
  // signal right after another task cleared it in the same time step lost
  // its value to the clear under the simulator's scheduling.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  function automatic lanes_t random_lanes();
    return random_bits#(NUM_LANES)::draw();
  endfunction

  // A random nonempty proper subset, or the mask itself for one thread
  function automatic lanes_t random_split(lanes_t mask);
    lanes_t part;
    if ($countones(mask) < 2) return mask;
    do part = random_lanes() & mask; while (part == '0 || part == mask);
    return part;
  endfunction

  // Directed helpers
  task automatic launch(int w, lanes_t mask);
    launch_valid = 1'b1;
    launch_warp  = WARP_W'(w);
    launch_mask  = mask;
    tick();
    launch_valid = 1'b0;
    launch_warp  = WARP_W'($urandom);
    launch_mask  = random_lanes();
  endtask

  task automatic issue(int w, int count);
    repeat (count) begin
      issue_valid = 1'b1;
      issue_warp  = WARP_W'(w);
      tick();
    end
    issue_valid = 1'b0;
    issue_warp  = WARP_W'($urandom);
  endtask

  function automatic ctrl_req_t make_req(int w, logic [OPCODE_W-1:0] opcode, logic [PC_W-1:0] pc,
                                         logic [PC_W-1:0] target, int barrier, lanes_t taken);
    ctrl_req_t req;
    req.warp = WARP_W'(w);
    req.opcode = opcode;
    req.pc = pc;
    req.target = target;
    req.barrier = CBAR_W'(barrier);
    req.mask = model[w].active();
    req.taken = taken | (random_lanes() & ~req.mask);
    return req;
  endfunction

  // Issues a control micro-op, offers it after a random wait and waits
  // for the answer
  task automatic send(ctrl_req_t req, output ctrl_resp_t got);
    issue(int'(req.warp), 1);
    repeat ($urandom_range(2)) tick();
    ctrl_valid = 1'b1;
    ctrl = req;
    do tick(); while (!accepted);
    ctrl_valid = 1'b0;
    ctrl = ctrl_req_t'({$urandom, $urandom, $urandom, $urandom});
    while (!(answered && answer_warp == int'(req.warp))) begin
      tick();
      if (!in_flight[int'(req.warp)] && !(answered && answer_warp == int'(req.warp))) break;
    end
    got = (answered && answer_warp == int'(req.warp)) ? last_resp : '0;
    tick();
  endtask

  function automatic void expect_resp(ctrl_resp_t got, logic [1:0] kind, logic [PC_W-1:0] pc,
                                      logic [3:0] cause, string what);
    if (got.kind != kind || got.pc != pc || got.cause != cause) begin
      error($sformatf(
            "%s: got %s, expected kind %0d pc %0h cause %0d", what, resp_text(got), kind, pc, cause
            ));
    end
  endfunction

  function automatic void expect_group(int w, lanes_t group, int elected, string what);
    if (model[w].active() != group || model[w].elected != elected) begin
      error($sformatf(
            "%s: reference group %h elected %0d, expected %h elected %0d",
            what,
            model[w].active(),
            model[w].elected,
            group,
            elected
            ));
    end
  endfunction

  function automatic lanes_t lanes_of(int first, int last);
    lanes_t mask = '0;
    for (int t = first; t <= last; t++) mask[t] = 1'b1;
    return mask;
  endfunction

  function automatic lanes_t lane(int t);
    return lanes_t'(1) << t;
  endfunction

  // Directed programs
  // A program maps a pc to a control micro-op. Every other pc holds a
  // non-control micro-op. The warp follows the answers until it stops.
  typedef struct {
    logic [OPCODE_W-1:0] opcode;
    logic [PC_W-1:0]     target;
    int                  barrier;
    lanes_t              taken;
  } step_t;

  step_t code[logic [PC_W-1:0]];

  function automatic void put(logic [PC_W-1:0] pc, logic [OPCODE_W-1:0] opcode,
                              logic [PC_W-1:0] target = '0, int barrier = 0,
                              lanes_t taken = ALL_LANES);
    code[pc] = '{opcode: opcode, target: target, barrier: barrier, taken: taken};
  endfunction

  // Runs the program from pc until it reaches stop_pc or the warp ends, and
  // returns the last answer. The trace holds (pc, mask) of every issue.
  task automatic run_program(int w, logic [PC_W-1:0] pc, logic [PC_W-1:0] stop_pc,
                             output ctrl_resp_t last, output logic [PC_W-1:0] pcs[$],
                             output lanes_t masks[$]);
    ctrl_resp_t got;
    int steps = 0;
    last = '0;
    pcs.delete();
    trace_masks.delete();
    tracing = 1'b1;
    while (pc != stop_pc && steps < 400) begin
      steps++;
      pcs.push_back(pc);
      if (!code.exists(pc)) begin
        issue(w, 1);
        pc++;
        continue;
      end
      send(make_req(w, code[pc].opcode, pc, code[pc].target, code[pc].barrier, code[pc].taken),
           got);
      last = got;
      if (got.kind == DIV_BAR) repeat ($urandom_range(5)) tick();
      if (got.kind == DIV_EXIT || got.kind == DIV_FAULT) break;
      pc = got.pc;
    end
    tracing = 1'b0;
    masks   = trace_masks;
    code.delete();
  endtask

  function automatic void expect_trace(logic [PC_W-1:0] pcs[$], lanes_t masks[$],
                                       logic [PC_W-1:0] exp_pcs[$], lanes_t exp_masks[$],
                                       string what);
    string seen = "";
    string wanted = "";
    foreach (pcs[i]) seen = {seen, $sformatf(" (%0d, %h)", pcs[i], masks[i])};
    foreach (exp_pcs[i]) wanted = {wanted, $sformatf(" (%0d, %h)", exp_pcs[i], exp_masks[i])};
    if (seen != wanted) error($sformatf("%s: trace%s, expected%s", what, seen, wanted));
  endfunction

  // The example of the specification: BSSY, an if/else and BSYNC
  task automatic test_example();
    ctrl_resp_t last;
    logic [PC_W-1:0] pcs[$];
    lanes_t masks[$];
    lanes_t low = lanes_of(0, 3);
    lanes_t high = lanes_of(4, 7);

    launch(0, low | high);
    expect_group(0, low | high, 0, "launch");
    put(10, CTRL_BSSY, 0, 0);
    put(11, CTRL_BRA, 14, 0, low);
    put(13, CTRL_BRA, 15);
    put(15, CTRL_BSYNC, 0, 0);
    run_program(0, 10, 17, last, pcs, masks);
    expect_trace(pcs, masks, '{10, 11, 14, 15, 12, 13, 15, 16},
                 '{low | high, low | high, low, low, high, high, high, low | high}, "example");
    expect_group(0, low | high, 5, "after the example");
  endtask

  // Both arms of an if/else enter barrier 1, the second one clashes
  task automatic test_clash();
    ctrl_resp_t last;
    logic [PC_W-1:0] pcs[$];
    lanes_t masks[$];
    lanes_t low = lanes_of(0, 3);
    lanes_t high = lanes_of(4, 7);

    launch(1, low | high);
    put(20, CTRL_BSSY, 0, 0);
    put(21, CTRL_BRA, 26, 0, low);
    put(22, CTRL_BSSY, 0, 1);
    put(26, CTRL_BSSY, 0, 1);
    put(27, CTRL_BAR);
    run_program(1, 20, 99, last, pcs, masks);
    expect_trace(pcs, masks, '{20, 21, 26, 27, 22}, '{low | high, low | high, low, low, high},
                 "clash");
    expect_resp(last, DIV_FAULT, 22, FAULT_BARRIER_CLASH, "second BSSY 1");
    expect_group(1, high, 4, "after the clash");

    // A region entered again by its live members is no clash
    launch(1, low | high);
    put(40, CTRL_BSSY, 0, 2);
    put(41, CTRL_BSSY, 0, 2);
    put(42, CTRL_BRA, 45, 0, high);
    put(43, CTRL_EXIT);
    put(45, CTRL_BSSY, 0, 2);
    put(46, CTRL_EXIT);
    run_program(1, 40, 99, last, pcs, masks);
    expect_trace(pcs, masks, '{40, 41, 42, 43, 45, 46},
                 '{low | high, low | high, low | high, low, high, high}, "BSSY again");
    expect_resp(last, DIV_EXIT, 0, FAULT_NONE, "BSSY again");
  endtask

  // Two barriers that wait for each other, and a BSYNC with the rest at BAR
  task automatic test_deadlock();
    ctrl_resp_t last;
    logic [PC_W-1:0] pcs[$];
    lanes_t masks[$];
    lanes_t low = lanes_of(0, 3);
    lanes_t high = lanes_of(4, 7);

    launch(2, low | high);
    put(50, CTRL_BSSY, 0, 0);
    put(51, CTRL_BSSY, 0, 1);
    put(52, CTRL_BRA, 55, 0, low);
    put(53, CTRL_BSYNC, 0, 1);
    put(55, CTRL_BSYNC, 0, 0);
    run_program(2, 50, 99, last, pcs, masks);
    expect_trace(pcs, masks, '{50, 51, 52, 55, 53},
                 '{low | high, low | high, low | high, low, high}, "crossed barriers");
    expect_resp(last, DIV_FAULT, 53, FAULT_DEADLOCK, "crossed barriers");
    expect_group(2, high, 4, "after the deadlock");

    launch(2, low | high);
    put(120, CTRL_BSSY, 0, 0);
    put(121, CTRL_BRA, 124, 0, low);
    put(122, CTRL_BAR);
    put(124, CTRL_BSYNC, 0, 0);
    run_program(2, 120, 199, last, pcs, masks);
    expect_trace(pcs, masks, '{120, 121, 124, 122}, '{low | high, low | high, low, high},
                 "BSYNC and BAR");
    expect_resp(last, DIV_FAULT, 122, FAULT_DEADLOCK, "BSYNC and BAR");
  endtask

  // One group parks at BSYNC, the other exits and completes the barrier
  task automatic test_exit_release();
    ctrl_resp_t last;
    logic [PC_W-1:0] pcs[$];
    lanes_t masks[$];
    lanes_t low = lanes_of(0, 3);
    lanes_t high = lanes_of(4, 7);

    launch(3, low | high);
    put(60, CTRL_BSSY, 0, 0);
    put(61, CTRL_BRA, 64, 0, low);
    put(62, CTRL_EXIT);
    put(64, CTRL_BSYNC, 0, 0);
    put(65, CTRL_EXIT);
    run_program(3, 60, 99, last, pcs, masks);
    expect_trace(pcs, masks, '{60, 61, 64, 62, 65}, '{low | high, low | high, low, high, low},
                 "exit completes BSYNC");
    expect_resp(last, DIV_EXIT, 0, FAULT_NONE, "exit completes BSYNC");

    // The same with the rest of the warp at BAR: the exit completes the arrival
    launch(3, low | high);
    put(66, CTRL_BRA, 70, 0, low);
    put(67, CTRL_EXIT);
    put(70, CTRL_BAR);
    put(71, CTRL_EXIT);
    run_program(3, 66, 99, last, pcs, masks);
    expect_trace(pcs, masks, '{66, 70, 67, 71}, '{low | high, low, high, low},
                 "exit completes BAR");
    expect_resp(last, DIV_EXIT, 0, FAULT_NONE, "exit completes BAR");
  endtask

  // An exit that completes two barriers at once
  task automatic test_double_release();
    ctrl_resp_t got;
    lanes_t first = lanes_of(0, 1);
    lanes_t second = lanes_of(2, 3);
    lanes_t third = lanes_of(4, 5);

    launch(8, first | second | third);
    send(make_req(8, CTRL_BRA, 170, 180, 0, second), got);
    expect_resp(got, DIV_RESUME, 171, FAULT_NONE, "second pair splits off");
    send(make_req(8, CTRL_BSSY, 171, 0, 1, 0), got);
    expect_resp(got, DIV_RESUME, 172, FAULT_NONE, "BSSY 1");
    send(make_req(8, CTRL_BRA, 172, 180, 0, third), got);
    expect_resp(got, DIV_RESUME, 180, FAULT_NONE, "third pair joins the second");
    expect_group(8, second | third, 2, "merged group");
    send(make_req(8, CTRL_BSSY, 180, 0, 2, 0), got);
    expect_resp(got, DIV_RESUME, 181, FAULT_NONE, "BSSY 2");
    send(make_req(8, CTRL_BRA, 181, 190, 0, third), got);
    expect_resp(got, DIV_RESUME, 182, FAULT_NONE, "third pair splits off");
    send(make_req(8, CTRL_BSYNC, 182, 0, 2, 0), got);
    expect_resp(got, DIV_RESUME, 190, FAULT_NONE, "second pair parks");
    issue(8, SLOT_LIMIT - 1);
    send(make_req(8, CTRL_BRA, 253, 260, 0, ALL_LANES), got);
    expect_resp(got, DIV_RESUME, 173, FAULT_NONE, "third pair yields");
    expect_group(8, first, 0, "first pair");
    send(make_req(8, CTRL_BSYNC, 173, 0, 1, 0), got);
    expect_resp(got, DIV_RESUME, 260, FAULT_NONE, "first pair parks");
    send(make_req(8, CTRL_EXIT, 260, 0, 0, 0), got);
    expect_resp(got, DIV_RESUME, 174, FAULT_NONE, "exit releases both barriers");
    expect_group(8, first, 0, "first pair again");
    send(make_req(8, CTRL_EXIT, 174, 0, 0, 0), got);
    expect_resp(got, DIV_RESUME, 183, FAULT_NONE, "first pair exits");
    expect_group(8, second, 2, "second pair again");
    send(make_req(8, CTRL_EXIT, 183, 0, 0, 0), got);
    expect_resp(got, DIV_EXIT, 0, FAULT_NONE, "second pair exits");
  endtask

  // Election wrap-around, a CTA arrival from two BAR pcs and merges
  task automatic test_wrap_and_arrival();
    ctrl_resp_t last;
    logic [PC_W-1:0] pcs[$];
    lanes_t masks[$];
    lanes_t two = lane(2);
    lanes_t mid = lane(NUM_LANES - 2);
    lanes_t top = lane(NUM_LANES - 1);

    launch(4, two | mid | top);
    put(100, CTRL_BRA, 110, 0, top);
    put(101, CTRL_BAR);
    put(110, CTRL_BAR);
    put(102, CTRL_BRA, 111, 0, two);
    put(103, CTRL_BRA, 111);
    put(111, CTRL_BSYNC, 0, 9);
    put(112, CTRL_EXIT);
    run_program(4, 100, 199, last, pcs, masks);
    expect_trace(
        pcs, masks, '{100, 101, 110, 102, 103, 111, 111, 112},
        '{two | mid | top, two | mid, top, two | mid, mid, mid, two | top, two | mid | top},
        "wrap and arrival");
    expect_resp(last, DIV_EXIT, 0, FAULT_NONE, "wrap and arrival");
  endtask

  // Spins with uniform branches to its own pc until the group changes, and
  // returns the number of branches
  task automatic spin(int w, logic [PC_W-1:0] pc, output int branches, output ctrl_resp_t got);
    lanes_t group = model[w].active();
    branches = 0;
    do begin
      send(make_req(w, CTRL_BRA, pc, pc, 0, ALL_LANES), got);
      branches++;
    end while (got.kind == DIV_RESUME && got.pc == pc && model[w].active() == group &&
               branches < 2 * SLOT_LIMIT);
  endtask

  // Slot count boundary, yield with no other pc, and a yielding BSSY
  task automatic test_yield_alone();
    ctrl_resp_t got;
    lanes_t all8 = lanes_of(0, 7);
    lanes_t rest;

    launch(5, all8);
    issue(5, SLOT_LIMIT - 2);
    send(make_req(5, CTRL_BRA, 152, 160, 0, ALL_LANES), got);
    expect_resp(got, DIV_RESUME, 160, FAULT_NONE, "branch in slot 63");
    expect_group(5, all8, 0, "no yield before slot 64");
    send(make_req(5, CTRL_BRA, 160, 170, 0, ALL_LANES), got);
    expect_resp(got, DIV_RESUME, 170, FAULT_NONE, "yield with no other pc");
    expect_group(5, all8, 1, "yield elects the next thread");

    // The next election starts after thread 1
    send(make_req(5, CTRL_BRA, 170, 180, 0, lane(2)), got);
    expect_resp(got, DIV_RESUME, 180, FAULT_NONE, "split after the yield");
    expect_group(5, lane(2), 2, "thread 2 elected");
    send(make_req(5, CTRL_EXIT, 180, 0, 0, 0), got);
    expect_resp(got, DIV_RESUME, 171, FAULT_NONE, "partial exit");
    rest = all8 & ~lane(2);
    expect_group(5, rest, 3, "rest of the warp");

    // BSSY in slot 64 takes effect, then yields
    issue(5, SLOT_LIMIT - 1);
    send(make_req(5, CTRL_BSSY, 234, 0, 4, 0), got);
    expect_resp(got, DIV_RESUME, 235, FAULT_NONE, "yielding BSSY");
    expect_group(5, rest, 4, "after the yielding BSSY");

    // Barrier 4 holds the others, so thread 5 alone cannot enter it again
    send(make_req(5, CTRL_BRA, 235, 240, 0, lane(5)), got);
    expect_resp(got, DIV_RESUME, 240, FAULT_NONE, "split in the region");
    expect_group(5, lane(5), 5, "thread 5 alone");
    send(make_req(5, CTRL_BSSY, 240, 0, 4, 0), got);
    expect_resp(got, DIV_FAULT, 240, FAULT_BARRIER_CLASH, "BSSY of the yielded region");
    expect_group(5, lane(5), 5, "after the clash");
  endtask

  // Spinners at two pcs and a lock holder at a third: with the search
  // starting after the previously elected thread the holder runs within two
  // yields
  task automatic test_lock_holder();
    ctrl_resp_t got;
    int branches;
    int holder = NUM_LANES / 2 - 1;
    int top = NUM_LANES - 1;
    lanes_t first = lane(0) | lane(top);
    lanes_t second = lane(1) | lane(top - 1);

    launch(6, first | second | lane(holder));
    send(make_req(6, CTRL_BRA, 200, 500, 0, lane(holder)), got);
    expect_resp(got, DIV_RESUME, 201, FAULT_NONE, "holder splits off");
    send(make_req(6, CTRL_BRA, 201, 300, 0, second), got);
    expect_resp(got, DIV_RESUME, 500, FAULT_NONE, "second spinners split off");
    expect_group(6, lane(holder), holder, "holder runs");
    issue(6, SLOT_LIMIT - 1);
    send(make_req(6, CTRL_BRA, 563, 600, 0, ALL_LANES), got);
    expect_resp(got, DIV_RESUME, 300, FAULT_NONE, "holder yields");
    expect_group(6, second, top - 1, "second spinners");

    spin(6, 300, branches, got);
    if (branches != SLOT_LIMIT) error($sformatf("spin of %0d branches before a yield", branches));
    expect_resp(got, DIV_RESUME, 202, FAULT_NONE, "second spinners yield");
    expect_group(6, first, top, "first spinners");
    spin(6, 202, branches, got);
    expect_resp(got, DIV_RESUME, 300, FAULT_NONE, "first spinners yield");
    expect_group(6, second, 1, "second spinners again");
    spin(6, 300, branches, got);
    expect_resp(got, DIV_RESUME, 600, FAULT_NONE, "second spinners yield to the holder");
    expect_group(6, lane(holder), holder, "holder runs again");

    // The holder leaves and the spinners get through
    send(make_req(6, CTRL_EXIT, 600, 0, 0, 0), got);
    expect_resp(got, DIV_RESUME, 300, FAULT_NONE, "holder exits");
    send(make_req(6, CTRL_BRA, 300, 300, 0, 0), got);
    expect_resp(got, DIV_RESUME, 301, FAULT_NONE, "lock free");
    send(make_req(6, CTRL_EXIT, 301, 0, 0, 0), got);
    expect_resp(got, DIV_RESUME, 202, FAULT_NONE, "second spinners exit");
    send(make_req(6, CTRL_BRA, 202, 202, 0, 0), got);
    send(make_req(6, CTRL_EXIT, 203, 0, 0, 0), got);
    expect_resp(got, DIV_EXIT, 0, FAULT_NONE, "last spinners exit");
  endtask

  // Opcodes of the other build and unknown ones, and an empty launch
  task automatic test_bad_ctrl();
    ctrl_resp_t got;
    logic [OPCODE_W-1:0] opcodes[4] = '{CTRL_SSY, CTRL_SYNC, 8'd7, 8'hff};
    logic [OPCODE_W-1:0] empty_opcodes[5] = '{CTRL_BRA, CTRL_BSSY, CTRL_BSYNC, CTRL_BAR, CTRL_EXIT};
    lanes_t mask;

    foreach (opcodes[i]) begin
      mask = (random_lanes() & ~(lane(i) - 1)) | lane(i);
      launch(7, mask);
      send(make_req(7, opcodes[i], 32'h700 + i, 32'h10, i, random_lanes()), got);
      expect_resp(got, DIV_FAULT, 32'h700 + i, FAULT_BAD_CTRL, "unknown opcode");
      expect_group(7, mask, i, "after an unknown opcode");
    end

    foreach (empty_opcodes[i]) begin
      launch(7, '0);
      expect_group(7, '0, 0, "empty launch");
      send(make_req(7, empty_opcodes[i], 32'h800 + i, 32'h10, i, random_lanes()), got);
      expect_resp(got, DIV_EXIT, 0, FAULT_NONE, "first control micro-op of an empty launch");
    end

    launch(7, ALL_LANES);
    send(make_req(7, CTRL_BRA, '1, 32'h5, 0, 0), got);
    expect_resp(got, DIV_RESUME, 0, FAULT_NONE, "pc wraps around");
  endtask

  // Every warp runs the same program at once
  // Each cycle one warp issues and one control micro-op is offered, so the
  // warps' regroups overlap in the unit. Every warp's trace must equal the
  // trace of the same program run alone.
  typedef enum int {
    C_RUN,
    C_QUEUED,
    C_FLIGHT,
    C_DONE
  } concurrent_e;

  logic   [PC_W-1:0] warp_pcs  [NUM_WARPS][$];
  lanes_t            warp_masks[NUM_WARPS][$];

  task automatic run_concurrent(lanes_t mask, logic [PC_W-1:0] start_pc, logic [PC_W-1:0] stop_pc);
    concurrent_e state[NUM_WARPS];
    logic [PC_W-1:0] pc[NUM_WARPS];
    longint offer_at[NUM_WARPS];
    int port = -1;
    int next_issue = 0;
    int w;
    bit busy = 1'b1;
    longint limit = cycle + 20_000;

    for (int i = 0; i < NUM_WARPS; i++) begin
      launch(i, mask);
      state[i] = C_RUN;
      pc[i] = start_pc;
      warp_pcs[i].delete();
      warp_masks[i].delete();
    end

    while (busy && cycle < limit) begin
      // One issue, from the next warp in turn that runs
      issue_valid = 1'b0;
      issue_warp  = WARP_W'($urandom);
      for (int k = 0; k < NUM_WARPS; k++) begin
        w = (next_issue + k) % NUM_WARPS;
        if (state[w] != C_RUN) continue;
        issue_valid = 1'b1;
        issue_warp  = WARP_W'(w);
        warp_pcs[w].push_back(pc[w]);
        warp_masks[w].push_back(active_mask[w]);
        if (code.exists(pc[w])) begin
          state[w] = C_QUEUED;
          offer_at[w] = cycle + 1 + longint'($urandom_range(1));
        end else begin
          pc[w]++;
          if (pc[w] == stop_pc) state[w] = C_DONE;
        end
        next_issue = (w + 1) % NUM_WARPS;
        break;
      end

      // One request on the port, held until it is taken
      if (port < 0) begin
        ctrl_valid = 1'b0;
        for (int k = 0; k < NUM_WARPS; k++) begin
          w = (next_issue + k) % NUM_WARPS;
          if (state[w] != C_QUEUED || offer_at[w] > cycle) continue;
          port = w;
          ctrl_valid = 1'b1;
          ctrl = make_req(
              w,
              code[pc[w]].opcode,
              pc[w],
              code[pc[w]].target,
              code[pc[w]].barrier,
              code[pc[w]].taken
          );
          break;
        end
      end
      tick();

      if (accepted) begin
        state[accepted_warp] = C_FLIGHT;
        port = -1;
        ctrl_valid = 1'b0;
      end
      if (answered) begin
        w = answer_warp;
        if (last_resp.kind == DIV_EXIT || last_resp.kind == DIV_FAULT ||
            last_resp.pc == stop_pc) begin
          state[w] = C_DONE;
        end else begin
          state[w] = C_RUN;
          pc[w] = last_resp.pc;
        end
      end
      busy = 1'b0;
      foreach (state[i]) if (state[i] != C_DONE) busy = 1'b1;
    end
    issue_valid = 1'b0;
    ctrl_valid  = 1'b0;
    if (busy) error("concurrent programs did not finish");
    repeat (MAX_LATENCY + 1) tick();
  endtask

  // Runs a program alone on warp 0 and then on every warp at once
  task automatic check_concurrent(lanes_t mask, logic [PC_W-1:0] start_pc, logic [PC_W-1:0] stop_pc,
                                  string what);
    step_t saved[logic [PC_W-1:0]] = code;
    ctrl_resp_t last;
    logic [PC_W-1:0] pcs[$];
    lanes_t masks[$];

    launch(0, mask);
    run_program(0, start_pc, stop_pc, last, pcs, masks);
    code = saved;
    run_concurrent(mask, start_pc, stop_pc);
    for (int w = 0; w < NUM_WARPS; w++) begin
      expect_trace(warp_pcs[w], warp_masks[w], pcs, masks, $sformatf("%s, warp %0d", what, w));
    end
    code.delete();
  endtask

  task automatic test_concurrent();
    lanes_t low = lanes_of(0, 3);
    lanes_t high = lanes_of(4, 7);
    lanes_t pair = lanes_of(4, 5);

    // The example of the specification
    put(10, CTRL_BSSY, 0, 0);
    put(11, CTRL_BRA, 14, 0, low);
    put(13, CTRL_BRA, 15);
    put(15, CTRL_BSYNC, 0, 0);
    check_concurrent(low | high, 10, 17, "example on every warp");

    // Nested regions, a CTA arrival from two groups and a partial EXIT
    put(30, CTRL_BSSY, 0, 0);
    put(31, CTRL_BRA, 40, 0, low);
    put(32, CTRL_BSSY, 0, 1);
    put(33, CTRL_BRA, 36, 0, pair);
    put(35, CTRL_BRA, 37);
    put(37, CTRL_BSYNC, 0, 1);
    put(38, CTRL_BAR);
    put(39, CTRL_BRA, 44);
    put(41, CTRL_BAR);
    put(42, CTRL_BRA, 44);
    put(44, CTRL_BSYNC, 0, 0);
    put(46, CTRL_BRA, 48, 0, lane(1) | lane(6));
    put(47, CTRL_EXIT);
    put(49, CTRL_BSSY, 0, 2);
    put(50, CTRL_BSYNC, 0, 2);
    put(51, CTRL_EXIT);
    check_concurrent(low | high, 30, 99, "nested regions on every warp");
  endtask

  // Regroups of four warps on consecutive cycles, then a quick request
  // whose answer meets the first regroup's answer, which is held
  task automatic test_held_answer();
    ctrl_req_t req;
    lanes_t low = lanes_of(0, 3);
    lanes_t high = lanes_of(4, 7);
    int quick = FULL_PIPELINE;

    for (int w = 0; w <= quick + 1; w++) launch(w, low | high);
    for (int w = 0; w <= quick + 1; w++) issue(w, 1);
    for (int w = 0; w <= quick + 1; w++) begin
      if (w < quick) req = make_req(w, CTRL_BRA, 100 + w, 200, 0, low);
      else req = make_req(w, CTRL_BRA, 100 + w, 200, 0, ALL_LANES);
      ctrl_valid = 1'b1;
      ctrl = req;
      do tick(); while (!accepted);
    end
    ctrl_valid = 1'b0;
    repeat (MAX_LATENCY + 2) tick();
    if (answer_latency[0] != MAX_LATENCY) begin
      error($sformatf(
            "first regroup answered after %0d cycles, expected it held to %0d",
            answer_latency[0],
            MAX_LATENCY
            ));
    end
    if (answer_latency[quick] != QUICK_LATENCY) error("quick answer not in the next cycle");
  endtask

  // Reset with four regroups in flight, then a launch and a request in the
  // first cycle after reset
  task automatic test_reset_overlap();
    lanes_t low = lanes_of(0, 3);
    lanes_t high = lanes_of(4, 7);
    ctrl_resp_t got;

    for (int w = 0; w < FULL_PIPELINE; w++) launch(w, low | high);
    for (int w = 0; w < FULL_PIPELINE; w++) issue(w, 1);
    for (int w = 0; w < FULL_PIPELINE; w++) begin
      ctrl_valid = 1'b1;
      ctrl = make_req(w, w[0] ? CTRL_BSYNC : CTRL_BRA, 300 + w, 400, w, low);
      do tick(); while (!accepted);
    end
    ctrl_valid = 1'b0;
    rst_n = 1'b0;
    tick();
    rst_n = 1'b1;

    // First cycle after reset: warp 0 launches, warp 1 has no live thread
    launch_valid = 1'b1;
    launch_warp = '0;
    launch_mask = low | high;
    ctrl_valid = 1'b1;
    ctrl = make_req(1, CTRL_BRA, 500, 600, 0, low);
    tick();
    launch_valid = 1'b0;
    if (!accepted) error("request not taken in the first cycle after reset");
    ctrl_valid = 1'b0;
    tick();
    if (!answered || last_resp.kind != DIV_EXIT)
      error("no EXIT for a warp with no live thread after reset");
    tick();
    send(make_req(0, CTRL_BRA, 510, 520, 0, high), got);
    expect_resp(got, DIV_RESUME, 511, FAULT_NONE, "divergent branch after reset");
  endtask

  // Random traffic over every warp
  typedef enum int {
    W_DEAD,
    W_PAUSE,
    W_RUN,
    W_QUEUED,
    W_FLIGHT,
    W_CTA
  } phase_e;

  phase_e               phase      [NUM_WARPS];
  int                   delay      [NUM_WARPS];
  int                   body       [NUM_WARPS];
  int                   spins      [NUM_WARPS];
  logic      [PC_W-1:0] group_pc   [NUM_WARPS];
  logic      [PC_W-1:0] group_start[NUM_WARPS];
  ctrl_req_t            pending    [NUM_WARPS];
  longint               offer_after[NUM_WARPS];
  int                   queue      [        $];
  int                   port_warp;

  function automatic void start_group(int w, logic [PC_W-1:0] pc);
    phase[w] = W_PAUSE;
    delay[w] = 1 + int'($urandom_range(3));
    group_pc[w] = pc;
    group_start[w] = pc;
  endfunction

  function automatic int pick_body(int w);
    int pick = int'($urandom_range(99));
    if (spins[w] > 0) return int'($urandom_range(6));
    if (pick < 55) return int'($urandom_range(4));
    if (pick < 85) return int'($urandom_range(24, 5));
    return int'($urandom_range(90, 40));
  endfunction

  function automatic lanes_t pick_launch_mask();
    lanes_t mask;
    int pick = int'($urandom_range(99));
    if (pick < 45) mask = ALL_LANES;
    else if (pick < 70) mask = random_lanes();
    else if (pick < 82) mask = random_lanes() & random_lanes() & random_lanes();
    else if (pick < 92) mask = lane(int'($urandom_range(NUM_LANES - 1)));
    else mask = random_lanes() & ~(ALL_LANES >> (NUM_LANES / 2));
    return (mask == '0) ? ALL_LANES : mask;
  endfunction

  // Barrier of a BSYNC: mostly one the group belongs to, so regions close
  function automatic int pick_bsync_barrier(int w, lanes_t group);
    int choices[$];
    int pick = int'($urandom_range(99));
    if (pick < 60) begin
      for (int n = 0; n < NUM_CBARRIERS; n++) begin
        if (model[w].barrier_valid[n] && (model[w].barrier_mask[n] & group) != '0) begin
          choices.push_back(n);
        end
      end
    end else if (pick < 75) begin
      for (int n = 0; n < NUM_CBARRIERS; n++) begin
        if (model[w].parked_at_barrier(n) != '0) choices.push_back(n);
      end
    end
    if (choices.size() > 0) return choices[$urandom_range(choices.size()-1)];
    if (pick < 92) return int'($urandom_range(SMALL_BARRIERS - 1));
    return int'($urandom_range(NUM_CBARRIERS - 1));
  endfunction

  function automatic logic [PC_W-1:0] pick_target(int w, logic [PC_W-1:0] pc);
    lanes_t ready = model[w].mask_of(THREAD_READY);
    int pick = int'($urandom_range(99));
    int t;
    if (pick < 20 && ready != '0) begin
      do t = int'($urandom_range(NUM_LANES - 1)); while (!ready[t]);
      return model[w].pc[t];
    end
    if (pick < 50) return pc + 1 + PC_W'($urandom_range(23));
    if (pick < 80) return pc - PC_W'($urandom_range(24));
    if (pick < 92) return group_start[w];
    return $urandom;
  endfunction

  // The control micro-op that ends the warp's current run
  function automatic ctrl_req_t build_request(int w);
    ctrl_req_t req;
    lanes_t group = model[w].active();
    lanes_t waiting = model[w].mask_of(THREAD_CTA);
    lanes_t parked = model[w].mask_of(THREAD_PARKED);
    int pick = int'($urandom_range(99));
    int kind = int'($urandom_range(99));

    req.warp = WARP_W'(w);
    req.pc = group_pc[w];
    req.mask = group;
    req.target = $urandom;
    req.barrier = CBAR_W'($urandom);
    req.taken = random_lanes();

    if (spins[w] > 0) begin
      spins[w]--;
      req.opcode = CTRL_BRA;
      req.target = group_start[w];
      req.taken  = ALL_LANES;
    end else if (waiting != '0 && pick < 50) begin
      req.opcode = (pick < 40) ? CTRL_BAR : CTRL_EXIT;
    end else if (pick < 1) begin
      req.opcode = OPCODE_W'($urandom_range(255, 7));
      if (kind < 50) req.opcode = (kind < 25) ? CTRL_SSY : CTRL_SYNC;
    end else if (pick < 8 || (parked != '0 && kind < 8)) begin
      req.opcode = CTRL_EXIT;
    end else if (pick < 17) begin
      req.opcode = CTRL_BAR;
    end else if (pick < 37) begin
      req.opcode  = CTRL_BSSY;
      req.barrier = CBAR_W'(kind < 65 ? $urandom_range(SMALL_BARRIERS - 1) : $urandom);
    end else if (pick < 58) begin
      req.opcode  = CTRL_BSYNC;
      req.barrier = CBAR_W'(pick_bsync_barrier(w, group));
    end else begin
      req.opcode = CTRL_BRA;
      req.target = pick_target(w, req.pc);
      if (kind < 25) req.taken = ALL_LANES;
      else if (kind < 37) req.taken = '0;
      else if (kind < 80) req.taken = random_split(group) | (random_lanes() & ~group);
      if ($urandom_range(99) < 8) begin
        spins[w]   = int'($urandom_range(40, 8));
        req.target = group_start[w];
        req.taken  = ALL_LANES;
      end
    end
    return req;
  endfunction

  // Drives the inputs of the next cycle
  task automatic drive_random();
    int choices[$];
    int w;

    for (int i = 0; i < NUM_WARPS; i++) begin
      if (delay[i] > 0) delay[i]--;
      if (delay[i] > 0) continue;
      if (phase[i] == W_PAUSE) begin
        phase[i] = W_RUN;
        body[i]  = pick_body(i);
      end else if (phase[i] == W_CTA) begin
        start_group(i, group_pc[i]);
      end
    end

    // Launch
    launch_valid = 1'b0;
    launch_warp  = WARP_W'($urandom);
    launch_mask  = random_lanes();
    for (int i = 0; i < NUM_WARPS; i++) begin
      if (phase[i] == W_DEAD && delay[i] == 0) choices.push_back(i);
    end
    if (choices.size() > 0 && $urandom_range(3) != 0) begin
      w = choices[$urandom_range(choices.size()-1)];
      launch_valid = 1'b1;
      launch_warp = WARP_W'(w);
      launch_mask = pick_launch_mask();
      spins[w] = 0;
      start_group(w, ($urandom_range(19) == 0) ? '1 - PC_W'($urandom_range(40)) : $urandom);
    end

    // Issue
    choices.delete();
    issue_valid = 1'b0;
    issue_warp  = WARP_W'($urandom);
    for (int i = 0; i < NUM_WARPS; i++) if (phase[i] == W_RUN) choices.push_back(i);
    if (choices.size() > 0 && $urandom_range(9) != 0) begin
      w = choices[$urandom_range(choices.size()-1)];
      issue_valid = 1'b1;
      issue_warp = WARP_W'(w);
      if (body[w] > 0) begin
        body[w]--;
        group_pc[w]++;
      end else begin
        pending[w] = build_request(w);
        phase[w] = W_QUEUED;
        offer_after[w] = cycle + 1 + longint'($urandom_range(2));
        queue.push_back(w);
      end
    end

    // Request port
    // The request stays on the port, unchanged, until it is taken.
    if (port_warp >= 0 && !accepted) return;
    port_warp = -1;
    ctrl_valid = 1'b0;
    ctrl = ctrl_req_t'({$urandom, $urandom, $urandom, $urandom});
    if ($urandom_range(3) == 0) return;
    foreach (queue[i]) begin
      w = queue[i];
      if (offer_after[w] > cycle) continue;
      queue.delete(i);
      port_warp  = w;
      ctrl_valid = 1'b1;
      ctrl       = pending[w];
      break;
    end
  endtask

  // Follows the answers of the last edge
  function automatic void observe_random();
    if (accepted) phase[accepted_warp] = W_FLIGHT;
    foreach (lost_warps[i]) begin
      phase[lost_warps[i]] = W_DEAD;
      delay[lost_warps[i]] = 1;
    end
    if (answered) begin
      if (!answer_ok || bad[answer_warp]) begin
        phase[answer_warp] = W_DEAD;
        delay[answer_warp] = 1;
      end else if (answer_exp.kind == DIV_RESUME) begin
        start_group(answer_warp, answer_exp.pc);
      end else if (answer_exp.kind == DIV_BAR) begin
        phase[answer_warp] = W_CTA;
        delay[answer_warp] = int'($urandom_range(40));
        group_pc[answer_warp] = answer_exp.pc;
      end else begin
        phase[answer_warp] = W_DEAD;
        delay[answer_warp] = int'($urandom_range(30));
      end
    end

    // A warp whose mask disagreed is launched again
    for (int i = 0; i < NUM_WARPS; i++) begin
      if (bad[i] && phase[i] inside {W_PAUSE, W_RUN, W_CTA}) begin
        phase[i] = W_DEAD;
        delay[i] = 1;
      end
    end
  endfunction

  task automatic reset_random();
    rst_n = 1'b0;
    launch_valid = 1'b0;
    issue_valid = 1'b0;
    ctrl_valid = 1'b0;
    repeat (1 + $urandom_range(5)) tick();
    rst_n = 1'b1;
    queue.delete();
    port_warp = -1;
    for (int i = 0; i < NUM_WARPS; i++) begin
      phase[i] = W_DEAD;
      delay[i] = int'($urandom_range(8));
    end
  endtask

  task automatic test_random(int count);
    int resets_done = 0;
    int next_reset = count / (RESETS + 1);
    int first = requests;
    bit reset_now;

    port_warp = -1;
    queue.delete();
    for (int i = 0; i < NUM_WARPS; i++) begin
      phase[i] = W_DEAD;
      delay[i] = 0;
      spins[i] = 0;
    end

    while (requests - first < count || flights > 0 || port_warp >= 0) begin
      reset_now = resets_done < RESETS && requests - first >= next_reset && flights > 1;
      if (reset_now && $urandom_range(3) == 0) begin
        reset_random();
        resets_done++;
        next_reset += count / (RESETS + 1);
        continue;
      end
      if (requests - first >= count && port_warp < 0) begin
        launch_valid = 1'b0;
        issue_valid  = 1'b0;
        ctrl_valid   = 1'b0;
      end else begin
        drive_random();
      end
      tick();
      observe_random();
    end
    if (resets_done < RESETS) error($sformatf("only %0d of %0d resets", resets_done, RESETS));
  endtask

  initial begin
    automatic int seed;
    automatic int random_requests = RANDOM_REQUESTS;
    automatic int covered_directed[NUM_COV];
    automatic cover_e point;
    cycle = 0;
    requests = 0;
    flights = 0;
    max_ready_low = 0;
    foreach (in_flight[w]) in_flight[w] = 1'b0;
    tracing = 1'b0;
    seed = seed_random();
    $display("seed %0d", seed);
    void'($value$plusargs("requests=%d", random_requests));

    for (int w = 0; w < NUM_WARPS; w++) begin
      model[w] = new();
      known[w] = 1'b0;
      bad[w] = 1'b0;
      mask_from[w] = 0;
      run_issues[w] = 0;
    end
    rst_n = 1'b0;
    launch_valid = 1'b0;
    launch_warp = '0;
    launch_mask = '0;
    issue_valid = 1'b0;
    issue_warp = '0;
    ctrl_valid = 1'b0;
    ctrl = '0;
    repeat (4) tick();
    rst_n = 1'b1;
    tick();

    test_example();
    test_clash();
    test_deadlock();
    test_exit_release();
    test_double_release();
    test_wrap_and_arrival();
    test_yield_alone();
    test_lock_holder();
    test_bad_ctrl();
    test_concurrent();
    test_held_answer();
    test_reset_overlap();
    $display("directed: %0d requests, %0d errors", requests, check.errors);

    covered_directed = covered;
    test_random(random_requests);

    // Coverage
    $display("requests %0d, cycles %0d, max answer latency %0d, max barriers valid %0d", requests,
             cycle, max_latency, max_barriers);
    $display("longest run of ready low %0d cycles", max_ready_low);
    for (int c = 0; c < NUM_COV; c++) begin
      point = cover_e'(c);
      $display("  %s %0d (random %0d)", point.name(), covered[c], covered[c] - covered_directed[c]);
      if (covered[c] == 0) error($sformatf("%s never seen", point.name()));
    end
    if (max_latency == 0) error("no answer latency measured");
    if (max_barriers == 0) error("no barrier was ever valid");
    check.finish();
  end

  // Assertions
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctrl_ready);

  a_no_answer_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges > 0 |-> !resp_valid);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ctrl_ready, resp_valid}));

  a_answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> !$isunknown(resp));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid && !ctrl_ready |=> ctrl_valid);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid && !ctrl_ready |=> $stable(ctrl));

endmodule
