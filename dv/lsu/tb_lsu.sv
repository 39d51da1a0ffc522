// Standalone testbench of the load-store unit

module tb_lsu;
  import cws_pkg::*;
  import cws_lsu_pkg::*;
  import cws_lsu_ref_model_pkg::*;
  import cws_lsu_tb_pkg::*;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  logic                        req_valid;
  logic                        req_ready;
  disp_t                       req;
  operands_t                   req_operands;
  logic                        result_valid;
  logic                        result_ready;
  vres_t                       result;
  row_data_t                   result_data;
  logic                        mem_req_valid;
  logic                        mem_req_ready;
  mem_req_t                    mem_req;
  logic                        mem_resp_valid;
  logic                        mem_resp_ready;
  mem_resp_t                   mem_resp;
  logic                        error_valid;
  lsu_error_t                  error_out;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic       [APB_ADDR_W-1:0] paddr;
  logic       [APB_DATA_W-1:0] pwdata;
  logic       [           3:0] pstrb;
  logic       [           2:0] pprot;
  logic                        pready;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pslverr;

  cws_lsu u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .i_req_operands  (req_operands),
      .o_result_valid  (result_valid),
      .i_result_ready  (result_ready),
      .o_result        (result),
      .o_result_data   (result_data),
      .o_mem_req_valid (mem_req_valid),
      .i_mem_req_ready (mem_req_ready),
      .o_mem_req       (mem_req),
      .i_mem_resp_valid(mem_resp_valid),
      .o_mem_resp_ready(mem_resp_ready),
      .i_mem_resp      (mem_resp),
      .o_error_valid   (error_valid),
      .o_error         (error_out),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr)
  );

  // Environment
  cws_lsu_rng        rng;
  cws_lsu_mem_faults faults;
  cws_lsu_ref        model;
  cws_lsu_mem        mem;

  string             test_name;
  int unsigned       seed;
  longint            cycle;
  int                error_count;
  longint            watchdog_limit;
  bit                env_ready;
  bit                tests_started;
  bit                verbose;

  // Request driver
  req_item_t         req_queue          [        $];
  req_item_t         req_current;
  bit                req_offering;
  int                req_wait;
  int                req_gap_pct;
  int                req_gap_max;
  bit                random_imm;
  int unsigned       next_pc;
  int                next_tag           [NUM_WARPS];
  logic              ready_at_fall;
  logic              resp_ready_at_fall;

  // Result port
  int                result_ready_pct;
  bit                result_hold;
  longint            result_hold_until;
  longint            result_since;
  bit                result_was_held;
  vres_t             held_result;
  row_data_t         held_data;

  // Response ready may stay low for at most MSHR_TARGETS - 1 cycles in a
  // row out of reset
  localparam int RESP_READY_LOW_MAX = MSHR_TARGETS - 1;
  int                       resp_low_run;
  int                       resp_low_longest;

  // Memory request stability and order
  bit                       mem_req_was_held;
  mem_req_t                 held_mem_req;
  bit                       last_request_valid;
  int unsigned              last_request_seq;
  int                       last_request_index;

  // Reset sequencing, done by the driver so that its first cycle is exact
  int                       reset_left;
  bit                       release_pending;
  bit                       in_reset;
  bit                       rst_prev;
  req_item_t                first_after_reset      [$];
  longint                   reset_end_cycle;
  int                       reads_at_reset;

  // Register model
  bit                       l1_enable;
  bit                       err_valid;
  err_rec_t                 err_first              [$];
  logic        [WARP_W-1:0] err_warp;
  logic        [  PC_W-1:0] err_pc;
  longint                   err_count;

  // Counter model: reads since the counters were last cleared, which MISSES
  // must equal while the counters stay enabled
  int                       reads_base;
  bit                       counters_paused;
  longint                   counters_cleared_cycle;

  // Writes sent and acknowledges owed, by store sequence number
  int                       writes_sent            [int unsigned];
  int                       acks_owed              [int unsigned];

  // Statistics
  typedef struct {
    cws_lsu_ref_uop uop;
    longint         valid_cycle;
    longint         taken_cycle;
  } done_t;

  done_t  done_log        [$];
  longint accept_log      [$];
  longint result_log      [$];
  bit     log_accepts;
  int     accepted;
  int     returned;
  int     max_outstanding;
  int     error_events;

  // Cover point pulses, raised in one cycle and seen by the cover
  // properties in the next
  typedef struct packed {
    logic                  pmt_full;
    logic                  mshr_full;
    logic                  mshr_wait;
    logic                  targets_full;
    logic                  mem_queue_full;
    logic [NUM_LANES:0]    conflict;
    logic [MSHR_TARGETS:1] targets;
    logic                  all_lanes_faulted;
    logic                  bypass_load;
    logic                  mem_read_error;
    logic                  mem_write_error;
    logic                  reset_misses_in_flight;
    logic                  req_first_cycle;
    logic                  resp_result_held;
    logic                  two_error_lines;
    logic                  err_count_several;
  } cover_pulse_t;

  cover_pulse_t cover_next;
  cover_pulse_t cover_pulse;
  cover_pulse_t cover_test;

  // Error events as seen at the port, in the cycle the result was taken
  typedef struct {
    longint            cycle;
    logic [WARP_W-1:0] warp;
    logic [PC_W-1:0]   pc;
    logic [2:0]        cause;
  } error_seen_t;

  error_seen_t error_log[$];

  function automatic void fail(string msg);
    error_count++;
    if (error_count <= 30) $display("ERROR: [%0d] %s", cycle, msg);
  endfunction

  // Tags: a dst value that no micro-op of the warp in flight uses, so each
  // result names exactly one micro-op
  function automatic logic [REG_W-1:0] free_tag(int w);
    for (int tries = 0; tries < 256; tries++) begin
      logic [REG_W-1:0] tag = REG_W'(next_tag[w]);
      bit used = 1'b0;
      next_tag[w] = (next_tag[w] + 1) % 256;
      foreach (model.inflight[i])
      if (int'(model.inflight[i].disp.warp) == w && model.inflight[i].disp.dst == tag) used = 1'b1;
      if (!used) return tag;
    end
    fail($sformatf("testbench: warp %0d has no free tag", w));
    return '0;
  endfunction

  // Sampling at the rising edge
  always @(posedge clk) begin
    if (env_ready) monitor();
  end

  task automatic monitor();
    cws_lsu_ref_uop u;
    if (!rst_n) begin
      if (req_ready !== 1'b0 || mem_resp_ready !== 1'b0 || pready !== 1'b0)
        fail("reset: a ready output is high during reset");
      if (error_valid !== 1'b0) fail("reset: o_error_valid is high during reset");
      if (!rst_prev && (result_valid !== 1'b0 || mem_req_valid !== 1'b0))
        fail("reset: a valid output is high after the first edge in reset");
      rst_prev = 1'b0;
      resp_low_run = 0;
      result_was_held = 1'b0;
      mem_req_was_held = 1'b0;
      cover_pulse <= '0;
      cycle++;
      return;
    end
    rst_prev   = 1'b1;
    cover_next = cover_test;
    cover_test = '0;

    if ($isunknown({req_ready, result_valid, mem_req_valid, mem_resp_ready, error_valid, pready}))
      fail("ports: a valid or ready output is unknown");
    if (pready !== 1'b1) fail("apb: o_pready is low outside reset");
    if (cycle == reset_end_cycle && (req_ready !== 1'b1 || mem_resp_ready !== 1'b1))
      fail("reset: o_req_ready or o_mem_resp_ready is low in the first cycle after reset");

    if (verbose)
      $display(
          "CYCLE %0d req %b/%b result %b/%b mreq %b/%b mresp %b/%b err %b out %0d",
          cycle,
          req_valid,
          req_ready,
          result_valid,
          result_ready,
          mem_req_valid,
          mem_req_ready,
          mem_resp_valid,
          mem_resp_ready,
          error_valid,
          model.inflight.size()
      );

    // Request port
    // Both readies come from registered state, so the inputs driven at the
    // falling edge cannot move them
    if (req_ready !== ready_at_fall && cycle != reset_end_cycle)
      fail("request: o_req_ready changed after the inputs of the cycle were driven");
    if (mem_resp_ready !== resp_ready_at_fall && cycle != reset_end_cycle)
      fail("memory: o_mem_resp_ready changed after the inputs of the cycle were driven");
    if (req_valid && req_ready === 1'b1) begin
      u = model.accept(req_current.disp, req_current.ops, cycle);
      req_offering = 1'b0;
      req_wait = -1;
      accepted++;
      if (log_accepts) accept_log.push_back(cycle);
      if (u.op.valid && u.op.shared) cover_next.conflict[u.shared_degree] = 1'b1;
      if (u.disp.mask != '0 && u.access == '0) cover_next.all_lanes_faulted = 1'b1;
      if (u.op.valid && u.op.bypass) cover_next.bypass_load = 1'b1;
      if (cycle == reset_end_cycle) cover_next.req_first_cycle = 1'b1;
      if (model.inflight.size() > max_outstanding) max_outstanding = model.inflight.size();
      if (model.inflight.size() > PMT_ENTRIES)
        fail($sformatf(
             "request: %0d micro-ops in flight, more than the table's %0d",
             model.inflight.size(),
             PMT_ENTRIES
             ));
    end

    // An error event in the cycle of an ERR_STATUS clear starts the new
    // record, so the clear goes first
    if (apb_write_effective(LSU_ADDR_ERR_STATUS) && pwdata[0]) begin
      err_valid = 1'b0;
      err_first.delete();
      err_count = 0;
    end

    // Result port
    if (result_was_held && (result_valid !== 1'b1 || result !== held_result
        || result_data !== held_data))
      fail("result: a result was withdrawn or changed before it was taken");
    if (result_valid === 1'b1 && !result_was_held) begin
      result_since = cycle;
      check_completion(result);
    end
    result_was_held = 1'b0;
    if (result_valid === 1'b1 && result_ready) begin
      if (error_valid === 1'b1)
        error_log.push_back('{cycle, error_out.warp, error_out.pc, error_out.cause});
      u = model.match(result);
      if (u == null) begin
        fail($sformatf(
             "result: warp %0d dst %0d/%0d mask %08h matches no micro-op in flight",
             result.warp,
             result.dst_en,
             result.dst,
             result.mask
             ));
        if (error_valid === 1'b1) fail("error: event with a result that matches nothing");
      end else begin
        done_t d;
        string msg = model.check_data(u, result_data);
        if (msg != "") fail(msg);
        check_error_event(u);
        d.uop = u;
        d.valid_cycle = result_since;
        d.taken_cycle = cycle;
        done_log.push_back(d);
        if (log_accepts) result_log.push_back(cycle);
        returned++;
      end
    end else begin
      if (error_valid === 1'b1) fail("error: o_error_valid without a result taken");
      if (result_valid === 1'b1) begin
        result_was_held = 1'b1;
        held_result = result;
        held_data = result_data;
      end
    end
    if (result_valid === 1'b1 && !result_ready && mem_resp_valid && mem_resp_ready === 1'b1)
      cover_next.resp_result_held = 1'b1;

    // Register writes that the models follow. A counter clear drops the
    // events of its own cycle, and an enable change starts in the next.
    if (apb_write_effective(LSU_ADDR_COUNTER_CTRL)) begin
      model.counters_enabled = pwdata[0];
      if (!pwdata[0]) counters_paused = 1'b1;
      if (pwdata[1]) begin
        model.clear_counters();
        reads_base = mem.reads;
        counters_paused = !pwdata[0];
        counters_cleared_cycle = cycle;
      end
    end
    if (apb_write_effective(LSU_ADDR_CONFIG)) l1_enable = pwdata[0];

    // Memory request channel
    if (mem_req_was_held && (mem_req_valid !== 1'b1 || mem_req !== held_mem_req))
      fail("memory: a request was withdrawn or changed before it was taken");
    mem_req_was_held = 1'b0;
    if (mem_req_valid === 1'b1 && mem_req_ready) begin
      int unsigned owner = check_mem_req(mem_req);
      mem.take(cycle, mem_req, owner);
      if (mem_req.write) begin
        writes_sent[owner] = writes_sent.exists(owner) ? writes_sent[owner] + 1 : 1;
        acks_owed[owner]   = acks_owed.exists(owner) ? acks_owed[owner] + 1 : 1;
      end
    end else if (mem_req_valid === 1'b1) begin
      mem_req_was_held = 1'b1;
      held_mem_req = mem_req;
    end

    // Memory response channel, with the bound on response ready
    resp_low_run = (mem_resp_ready !== 1'b1) ? resp_low_run + 1 : 0;
    if (resp_low_run > resp_low_longest) resp_low_longest = resp_low_run;
    if (resp_low_run == RESP_READY_LOW_MAX + 1)
      fail($sformatf("memory: o_mem_resp_ready low for more than %0d cycles", RESP_READY_LOW_MAX));
    if (mem_resp_valid && mem_resp_ready === 1'b1) begin
      int owner;
      if (mem.present.resp.error && !mem.present.resp.write) cover_next.mem_read_error = 1'b1;
      if (mem.present.resp.error && mem.present.resp.write) cover_next.mem_write_error = 1'b1;
      owner = mem.resp_taken(cycle);
      if (owner >= 0 && acks_owed.exists(owner)) acks_owed[owner]--;
    end

    while (mem.errors.size() > 0) fail(mem.errors.pop_front());
    cover_next.pmt_full  = model.inflight.size() == PMT_ENTRIES;
    cover_next.mshr_full = mem.reads_out == NUM_MSHRS;
    cover_pulse <= cover_next;
    cycle++;
  endtask

  // A global store completes once every line write of it is acknowledged,
  // so its result is not offered earlier
  function automatic void check_completion(vres_t r);
    foreach (model.inflight[i]) begin
      cws_lsu_ref_uop u = model.inflight[i];
      disp_t d = u.disp;
      if (d.warp != r.warp || d.dst_en != r.dst_en || d.dst != r.dst || d.mask != r.mask) continue;
      if (u.is_global() && u.op.store) begin
        int sent = writes_sent.exists(u.seq) ? writes_sent[u.seq] : 0;
        int owed = acks_owed.exists(u.seq) ? acks_owed[u.seq] : 0;
        if (sent != u.writes.size() || owed != 0)
          fail($sformatf(
               "result: store %s offered with %0d of %0d writes sent and %0d acknowledges owed",
               u.describe(),
               sent,
               u.writes.size(),
               owed
               ));
        writes_sent.delete(u.seq);
        acks_owed.delete(u.seq);
      end
      return;
    end
  endfunction

  // An APB write in its access phase that the register block must act on:
  // aligned, all strobes, to a writable register
  function automatic bit apb_write_effective(logic [APB_ADDR_W-1:0] addr);
    return psel && penable && pready && pwrite && paddr == addr && pstrb == 4'hF;
  endfunction

  // Error event of a taken result and the first-error registers
  function automatic void check_error_event(cws_lsu_ref_uop u);
    if (error_valid !== u.has_error) begin
      fail($sformatf(
           "error: %s raised o_error_valid %b, expected %b", u.describe(), error_valid, u.has_error
           ));
      return;
    end
    if (!u.has_error) return;
    error_events++;
    if (error_out.warp != u.disp.warp || error_out.pc != u.disp.pc
        || int'(error_out.cause) >= NUM_CAUSES || !u.causes[error_out.cause])
      fail($sformatf(
           "error: %s event warp %0d pc %0d cause %0d, expected causes %b",
           u.describe(),
           error_out.warp,
           error_out.pc,
           error_out.cause,
           u.causes
           ));
    if (u.lines.size() > 1 && u.error_lanes != '0 && u.faulted == '0) begin
      int error_lines = 0;
      foreach (u.lines[i])
      if (model.faults.read_error.exists(u.lines[i]) && !u.op.store) error_lines++;
      if (error_lines > 1) cover_next.two_error_lines = 1'b1;
    end
    if (!err_valid) begin
      err_valid = 1'b1;
      err_first = u.first;
      err_warp = u.disp.warp;
      err_pc = u.disp.pc;
    end else if (err_count < 64'hFFFF_FFFF) begin
      err_count++;
    end
  endfunction

  // Requests come in acceptance order, and a micro-op's own in the order of
  // its line accesses. A write must be the next line write of the stores,
  // with its bytes, and a read must be a later line access of a load in
  // flight that no pending write precedes. The result is the owner of a
  // write.
  function automatic int unsigned check_mem_req(mem_req_t r);
    int unsigned seq = 0;
    int index = 0;
    bit found = 1'b0;
    if (model.inflight.size() == 0) fail("memory: request while no micro-op is in flight");
    if (r.write) begin
      line_write_t w;
      line_data_t  enabled;
      if (model.expected_writes.size() == 0) begin
        fail($sformatf("memory: write to line %0h that no store sent", r.line));
        return 0;
      end
      w = model.expected_writes.pop_front();
      enabled = byte_bits(w.byte_en);
      if (r.line != w.line || r.byte_en != w.byte_en || (r.data & enabled) != (w.data & enabled))
        fail($sformatf(
             "memory: write to line %0h enables %h, expected line %0h enables %h%s",
             r.line,
             r.byte_en,
             w.line,
             w.byte_en,
             (r.line == w.line && r.byte_en == w.byte_en) ? " (data differs)" : ""
             ));
      if (!after_last_request(w.seq, w.index))
        fail($sformatf(
             "memory: write to line %0h offered after a request of a later micro-op", r.line));
      seq   = w.seq;
      index = w.index;
    end else begin
      foreach (model.inflight[i]) begin
        cws_lsu_ref_uop u = model.inflight[i];
        if (found || !u.is_global() || u.op.store) continue;
        foreach (u.lines[k]) begin
          if (!found && u.lines[k] == r.line && after_last_request(u.seq, k)) begin
            found = 1'b1;
            seq   = u.seq;
            index = k;
          end
        end
      end
      if (!found) begin
        fail($sformatf("memory: read of line %0h that no load in flight needs at this point", r.line
             ));
        return 0;
      end
      if (model.expected_writes.size() > 0 && (model.expected_writes[0].seq < seq
          || (model.expected_writes[0].seq == seq && model.expected_writes[0].index < index)))
        fail($sformatf(
             "memory: read of line %0h offered ahead of an older store's write to line %0h",
             r.line,
             model.expected_writes[0].line
             ));
    end
    last_request_valid = 1'b1;
    last_request_seq   = seq;
    last_request_index = index;
    return seq;
  endfunction

  function automatic bit after_last_request(int unsigned seq, int index);
    return !last_request_valid || seq > last_request_seq
        || (seq == last_request_seq && index > last_request_index);
  endfunction

  function automatic line_data_t byte_bits(line_mask_t byte_en);
    line_data_t bits = '0;
    for (int b = 0; b < LINE_BYTES; b++) if (byte_en[b]) bits[8*b+:8] = 8'hFF;
    return bits;
  endfunction

  // Driving at the falling edge
  always @(negedge clk) begin
    if (env_ready) drive();
  end

  task automatic drive();
    ready_at_fall = req_ready;
    resp_ready_at_fall = mem_resp_ready;

    // Reset, counted here so that its last cycle is exact
    if (release_pending) begin
      rst_n <= 1'b1;
      release_pending = 1'b0;
      in_reset = 1'b0;
      reset_end_cycle = cycle;
      while (first_after_reset.size() > 0) req_queue.push_front(first_after_reset.pop_back());
    end else if (reset_left > 0) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        if (mem.reads_out > 0) cover_test.reset_misses_in_flight = 1'b1;
        reads_at_reset = mem.reads;
        reads_base = mem.reads;
        counters_paused = 1'b0;
        last_request_valid = 1'b0;
        writes_sent.delete();
        acks_owed.delete();
        counters_cleared_cycle = cycle;
        reconcile_memory();
        model.reset();
        mem.reset();
        reset_registers();
        req_offering = 1'b0;
        req_wait = -1;
        req_queue.delete();
      end
      rst_n <= 1'b0;
      req_valid <= 1'b0;
      result_ready <= 1'b0;
      mem_req_ready <= 1'b0;
      mem_resp_valid <= 1'b0;
      psel <= 1'b0;
      penable <= 1'b0;
      reset_left--;
      if (reset_left == 0) release_pending = 1'b1;
      return;
    end

    // Request
    if (!req_offering && req_queue.size() > 0) begin
      if (req_wait < 0)
        req_wait = req_queue[0].gap + (rng.percent(req_gap_pct) ? rng.range(1, req_gap_max) : 0);
      if (req_wait > 0) req_wait--;
      else if (cycle >= req_queue[0].not_before) begin
        req_current = req_queue.pop_front();
        req_current.disp.dst = free_tag(int'(req_current.disp.warp));
        req_current.disp.pc = next_pc++;
        req_offering = 1'b1;
      end
    end
    req_valid <= req_offering;
    req <= req_offering ? req_current.disp : '0;
    req_operands <= req_offering ? req_current.ops : '0;

    // Result port
    result_ready <= !result_hold && cycle >= result_hold_until && rng.percent(result_ready_pct);

    // Memory side
    mem.tick(cycle);
    mem_req_ready <= mem.drive_req_ready;
    mem_resp_valid <= mem.drive_resp_valid;
    mem_resp <= mem.drive_resp;
  endtask

  // Stores in flight at a reset may have reached memory or not. Each byte
  // they change must hold its old value or one of theirs, and the model
  // takes what the memory side holds.
  function automatic void reconcile_memory();
    logic [7:0] allowed[word_t][$];
    model.allowed_at_reset(allowed);
    foreach (allowed[a]) begin
      logic [7:0] values[$] = allowed[a];
      logic [7:0] seen = mem.mem_byte(a);
      bit ok = 1'b0;
      foreach (values[i]) if (values[i] === seen) ok = 1'b1;
      if (!ok) begin
        string list = "";
        foreach (values[i]) list = {list, $sformatf(" %02h", values[i])};
        fail($sformatf(
             "reset: memory byte %08h holds %02h, which no store in flight wrote (allowed%s)",
             a,
             seen,
             list
             ));
      end
      model.gbyte_set(a, seen);
    end
  endfunction

  function automatic void reset_registers();
    l1_enable = 1'b1;
    err_valid = 1'b0;
    err_first.delete();
    err_count = 0;
  endfunction

  // Reset of the unit and every model with it
  task automatic do_reset(int cycles = 4);
    reset_left = cycles;
    wait (reset_left == 0 && !release_pending);
  endtask

  // APB access: one setup cycle, then access cycles until PREADY. With now
  // set, the setup cycle is the current one, for an access in the first
  // cycle after a reset.
  task automatic apb_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata,
                            logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            input bit now = 0);
    if (!now) @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'b0000;
    pprot <= 3'(rng.next());
    @(negedge clk);
    penable <= 1'b1;
    forever begin
      #1;
      if (pready === 1'b1) break;
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    apb_access(1, addr, data, strb, rdata, err);
    if (err !== expect_err)
      fail($sformatf("apb: write %03h PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    bit err;
    apb_access(0, addr, 0, 4'h0, data, err);
    if (err !== expect_err)
      fail($sformatf("apb: read %03h PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic apb_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] value,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf(
           "apb: register %03h reads %08h, expected %08h (mask %08h)", addr, data, value, mask));
  endtask

  // Register writes that the models follow
  task automatic set_l1_enable(bit enable);
    apb_write(LSU_ADDR_CONFIG, 32'(enable));
  endtask

  task automatic invalidate_l1();
    apb_write(LSU_ADDR_INVALIDATE, 32'h1);
  endtask

  // Counters move only while the unit is idle here, so the model's counts
  // stay exact
  task automatic clear_counters();
    wait_idle();
    apb_write(LSU_ADDR_COUNTER_CTRL, 32'h3);
  endtask

  task automatic clear_errors();
    apb_write(LSU_ADDR_ERR_STATUS, 32'h1);
  endtask

  task automatic read_counter(logic [APB_ADDR_W-1:0] addr, output longint value);
    logic [31:0] data;
    apb_read(addr, data);
    value = longint'(data);
  endtask

  // Counter checks while idle. A negative expectation is not checked.
  localparam longint COUNTER_MASK = 64'hFFFF_FFFF;

  task automatic check_counters(int hits = -1, int misses = -1, int merges = -1);
    longint uops, lines, hit_count, miss_count, merge_count, replay, full, stall;
    wait_idle();
    read_counter(LSU_ADDR_UOPS, uops);
    read_counter(LSU_ADDR_LINE_ACCESSES, lines);
    read_counter(LSU_ADDR_HITS, hit_count);
    read_counter(LSU_ADDR_MISSES, miss_count);
    read_counter(LSU_ADDR_MERGES, merge_count);
    read_counter(LSU_ADDR_SHARED_REPLAY, replay);
    read_counter(LSU_ADDR_MSHR_FULL, full);
    read_counter(LSU_ADDR_MEM_STALL, stall);
    $display(
        "INFO counters UOPS %0d LINE_ACCESSES %0d HITS %0d MISSES %0d MERGES %0d MSHR_FULL %0d MEM_STALL %0d SHARED_REPLAY %0d",
        uops, lines, hit_count, miss_count, merge_count, full, stall, replay);
    if (uops != (model.uops & COUNTER_MASK))
      fail($sformatf("counters: UOPS %0d, expected %0d", uops, model.uops));
    if (lines != (model.line_accesses & COUNTER_MASK))
      fail($sformatf("counters: LINE_ACCESSES %0d, expected %0d", lines, model.line_accesses));
    if (((hit_count + miss_count + merge_count) & COUNTER_MASK)
        != (model.load_lines & COUNTER_MASK))
      fail($sformatf(
           "counters: HITS %0d + MISSES %0d + MERGES %0d, expected %0d global load line accesses",
           hit_count,
           miss_count,
           merge_count,
           model.load_lines
           ));
    if (replay != (model.shared_replay & COUNTER_MASK))
      fail($sformatf("counters: SHARED_REPLAY %0d, expected %0d", replay, model.shared_replay));
    if (hits >= 0 && hit_count != hits)
      fail($sformatf("counters: HITS %0d, expected %0d", hit_count, hits));
    if (misses >= 0 && miss_count != misses)
      fail($sformatf("counters: MISSES %0d, expected %0d", miss_count, misses));
    if (merges >= 0 && merge_count != merges)
      fail($sformatf("counters: MERGES %0d, expected %0d", merge_count, merges));
    if (full > 0) cover_test.mshr_wait = 1'b1;
    if (stall > 0) cover_test.mem_queue_full = 1'b1;
    // MSHR_FULL and MEM_STALL add at most one a cycle between them
    if (!counters_paused && full + stall > cycle - counters_cleared_cycle)
      fail($sformatf(
           "counters: MSHR_FULL %0d + MEM_STALL %0d in %0d cycles",
           full,
           stall,
           cycle - counters_cleared_cycle
           ));
    // Every read request is one miss
    if (!counters_paused && miss_count != longint'(mem.reads - reads_base))
      fail($sformatf(
           "counters: MISSES %0d, but %0d read requests were made",
           miss_count,
           mem.reads - reads_base
           ));
  endtask

  // First-error registers against the error events seen
  task automatic check_error_registers();
    logic [31:0] status, pc, addr, count;
    bit found = 1'b0;
    wait_idle();
    apb_read(LSU_ADDR_ERR_STATUS, status);
    apb_read(LSU_ADDR_ERR_PC, pc);
    apb_read(LSU_ADDR_ERR_ADDR, addr);
    apb_read(LSU_ADDR_ERR_COUNT, count);
    if (!err_valid) begin
      if (status !== 0 || pc !== 0 || addr !== 0 || count !== 0)
        fail($sformatf(
             "errors: ERR_STATUS %08h ERR_PC %08h ERR_ADDR %08h ERR_COUNT %0d, expected 0",
             status,
             pc,
             addr,
             count
             ));
      return;
    end
    foreach (err_first[i]) begin
      logic [31:0] expected = '0;
      expected[0] = 1'b1;
      expected[3:1] = 3'(err_first[i].cause);
      expected[11:8] = 4'(err_warp);
      expected[20:16] = 5'(err_first[i].lane);
      if (status === expected && addr === err_first[i].addr) found = 1'b1;
    end
    if (!found || pc !== err_pc)
      fail($sformatf(
           "errors: ERR_STATUS %08h ERR_PC %0d ERR_ADDR %08h, expected warp %0d pc %0d and %s",
           status,
           pc,
           addr,
           err_warp,
           err_pc,
           describe_records(
               err_first
           )
           ));
    if (count !== 32'(err_count))
      fail($sformatf("errors: ERR_COUNT %0d, expected %0d", count, err_count));
    if (err_count >= 2) cover_test.err_count_several = 1'b1;
  endtask

  function automatic string describe_records(err_rec_t recs[$]);
    string s = "";
    foreach (recs[i])
    s = {
      s,
      $sformatf(
          "%s(cause %0d lane %0d addr %08h)",
          i > 0 ? " or " : "",
          recs[i].cause,
          recs[i].lane,
          recs[i].addr
      )
    };
    return s;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Wait until every micro-op is sent and returned and the memory side is quiet
  task automatic wait_idle(longint limit = 50000);
    longint start = cycle;
    while (req_queue.size() > 0 || req_offering || model.busy() || !mem.idle()) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("watchdog: the unit is not idle after %0d cycles", limit));
        report_hang();
        end_test();
      end
    end
  endtask

  task automatic wait_until_cycle(longint c);
    while (cycle < c) @(negedge clk);
  endtask

  function automatic void report_hang();
    $display("  %0d queued, offering %0b, %0d in flight, %0d memory answers owed",
             req_queue.size(), req_offering, model.inflight.size(), mem.pending.size());
    foreach (model.inflight[i])
    if (i < 8)
      $display(
          "  in flight: %s accepted in cycle %0d",
          model.inflight[i].describe(),
          model.inflight[i].accept_cycle
      );
  endfunction

  // End-of-test checks shared by every test
  task automatic final_checks();
    wait_idle();
    foreach (model.gmem[w]) begin
      if (mem.word(w) !== model.gmem[w]) begin
        fail($sformatf(
             "memory: word %08h holds %08h, model expects %08h", w << 2, mem.word(w), model.gmem[w]
             ));
        break;
      end
    end
    foreach (mem.mem[w]) begin
      if (model.gword(w) !== mem.mem[w]) begin
        fail($sformatf(
             "memory: word %08h holds %08h, model expects %08h", w << 2, mem.mem[w], model.gword(w)
             ));
        break;
      end
    end
    if (model.expected_writes.size() != 0)
      fail($sformatf("memory: %0d line writes of stores never sent", model.expected_writes.size()));
    check_counters();
    check_error_registers();
  endtask

  task automatic end_test();
    wait_cycles(2);
    $display("INFO cycles %0d accepted %0d returned %0d reads %0d writes %0d error events %0d",
             cycle, accepted, returned, mem.reads, mem.writes, error_events);
    if (error_count == 0) begin
      $display("PASS: %s", test_name);
      $finish;
    end else begin
      $display("FAIL: %s (%0d errors)", test_name, error_count);
      $fatal(1);
    end
  endtask

  // Watchdog
  initial begin
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) begin
        fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
        report_hang();
        end_test();
      end
    end
  end

  `include "cws_lsu_tb_tests.svh"

  // Environment and reset
  initial begin
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    req_operands = '0;
    result_ready = 1'b0;
    mem_req_ready = 1'b0;
    mem_resp_valid = 1'b0;
    mem_resp = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cycle = 0;
    error_count = 0;
    watchdog_limit = 400000;
    rst_prev = 1'b1;
    tests_started = 1'b0;
    req_offering = 1'b0;
    req_wait = -1;
    req_gap_pct = 0;
    req_gap_max = 1;
    random_imm = 1'b0;
    next_pc = 1;
    foreach (next_tag[w]) next_tag[w] = 0;
    result_ready_pct = 100;
    result_hold = 1'b0;
    result_hold_until = 0;
    result_was_held = 1'b0;
    mem_req_was_held = 1'b0;
    last_request_valid = 1'b0;
    reads_base = 0;
    counters_paused = 1'b0;
    counters_cleared_cycle = 0;
    resp_low_run = 0;
    resp_low_longest = 0;
    reset_left = 0;
    release_pending = 1'b0;
    in_reset = 1'b0;
    reset_end_cycle = -1;
    log_accepts = 1'b0;
    accepted = 0;
    returned = 0;
    max_outstanding = 0;
    error_events = 0;
    cover_next = '0;
    cover_pulse = '0;
    cover_test = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lsu_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = new(seed);
    faults = new();
    model = new(faults);
    mem = new(faults, rng.next());
    reset_registers();
    env_ready = 1'b1;
    do_reset(5);
    tests_started = 1'b1;
  end

  // Cover points
  // Tables full, seen from the ports: the pending micro-op table when the
  // micro-ops in flight reach its size, the MSHRs when the reads that the
  // memory side owes reach theirs
  c_pmt_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.pmt_full);
  c_mshr_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.mshr_full);
  // An access waited for an MSHR or a target, or for room in the memory
  // request queue, as the unit's own counters show
  c_mshr_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.mshr_wait);
  c_mem_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.mem_queue_full);
  c_request_held :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready);
  c_result_held :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && !result_ready);
  c_mem_request_held :
  cover property (@(posedge clk) disable iff (!rst_n) mem_req_valid && !mem_req_ready);
  c_mem_response_held :
  cover property (@(posedge clk) disable iff (!rst_n) mem_resp_valid && !mem_resp_ready);
  c_response_while_result_held :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.resp_result_held);

  // Error causes at the error port
  c_error_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n)
      error_valid && error_out.cause == LSU_ERR_MISALIGNED);
  c_error_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      error_valid && error_out.cause == LSU_ERR_RANGE);
  c_error_opcode :
  cover property (@(posedge clk) disable iff (!rst_n)
      error_valid && error_out.cause == LSU_ERR_OPCODE);
  c_error_mem_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      error_valid && error_out.cause == LSU_ERR_MEM_READ);
  c_error_mem_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      error_valid && error_out.cause == LSU_ERR_MEM_WRITE);
  c_mem_read_error_answer :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.mem_read_error);
  c_mem_write_error_answer :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.mem_write_error);
  c_all_lanes_faulted :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.all_lanes_faulted);
  c_two_error_lines :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.two_error_lines);
  c_error_count_several :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.err_count_several);

  // Shared conflict degree of every accepted shared micro-op, and micro-ops
  // on one line as the merge test shows them through MERGES. Each point has
  // its own line, because the coverage data adds up the points of one line
  // over generate instances.
  `define CWS_TB_COVER_DEGREE(K) \
  if (K <= NUM_LANES) begin : g_conflict_``K \
    c_conflict_``K : cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.conflict[K]); \
  end
  `define CWS_TB_COVER_TARGETS(K) \
  if (K <= MSHR_TARGETS) begin : g_targets_``K \
    c_targets_``K : cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.targets[K]); \
  end
  `CWS_TB_COVER_DEGREE(1)
  `CWS_TB_COVER_DEGREE(2)
  `CWS_TB_COVER_DEGREE(3)
  `CWS_TB_COVER_DEGREE(4)
  `CWS_TB_COVER_DEGREE(5)
  `CWS_TB_COVER_DEGREE(6)
  `CWS_TB_COVER_DEGREE(7)
  `CWS_TB_COVER_DEGREE(8)
  `CWS_TB_COVER_DEGREE(9)
  `CWS_TB_COVER_DEGREE(10)
  `CWS_TB_COVER_DEGREE(11)
  `CWS_TB_COVER_DEGREE(12)
  `CWS_TB_COVER_DEGREE(13)
  `CWS_TB_COVER_DEGREE(14)
  `CWS_TB_COVER_DEGREE(15)
  `CWS_TB_COVER_DEGREE(16)
  `CWS_TB_COVER_DEGREE(17)
  `CWS_TB_COVER_DEGREE(18)
  `CWS_TB_COVER_DEGREE(19)
  `CWS_TB_COVER_DEGREE(20)
  `CWS_TB_COVER_DEGREE(21)
  `CWS_TB_COVER_DEGREE(22)
  `CWS_TB_COVER_DEGREE(23)
  `CWS_TB_COVER_DEGREE(24)
  `CWS_TB_COVER_DEGREE(25)
  `CWS_TB_COVER_DEGREE(26)
  `CWS_TB_COVER_DEGREE(27)
  `CWS_TB_COVER_DEGREE(28)
  `CWS_TB_COVER_DEGREE(29)
  `CWS_TB_COVER_DEGREE(30)
  `CWS_TB_COVER_DEGREE(31)
  `CWS_TB_COVER_DEGREE(32)
  `CWS_TB_COVER_TARGETS(1)
  `CWS_TB_COVER_TARGETS(2)
  `CWS_TB_COVER_TARGETS(3)
  `CWS_TB_COVER_TARGETS(4)
  `undef CWS_TB_COVER_DEGREE
  `undef CWS_TB_COVER_TARGETS

  // One more load waits with every target of the line's MSHR taken
  c_targets_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.targets_full);

  // Other cases
  c_bypass_load :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.bypass_load);
  c_reset_with_misses :
  cover property (@(posedge clk) cover_pulse.reset_misses_in_flight);
  c_request_first_cycle_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) cover_pulse.req_first_cycle);

endmodule
