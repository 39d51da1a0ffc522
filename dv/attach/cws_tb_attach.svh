// Attached build of tb_top: the load-store unit on the LSU port, with the
// memory-side model behind it, and the MMA unit on the MMA port

// The issue stage's testbench addresses whole words and has two LSU opcodes.
// Its word address a is byte address 4a at the unit, and its load and store
// are LD.32 and ST.32.
disp_t                                    lsu_unit_req;
operands_t                                lsu_unit_operands;
logic                                     lsu_unit_ready;
// Dispatch backpressure of the port model, applied to the valid and the
// ready alike so that the issue stage and the unit see the same transfer
logic                                     lsu_gate;
logic                                     lsu_unit_result_valid;
vres_t                                    lsu_unit_result;
row_data_t                                lsu_unit_result_data;
logic                                     lsu_mem_req_valid;
logic                                     lsu_mem_req_ready;
cws_lsu_pkg::mem_req_t                    lsu_mem_req;
logic                                     lsu_mem_resp_valid;
logic                                     lsu_mem_resp_ready;
cws_lsu_pkg::mem_resp_t                   lsu_mem_resp;
logic                                     lsu_error_valid;
cws_lsu_pkg::lsu_error_t                  lsu_error;
logic                                     lsu_pready;
logic                    [APB_DATA_W-1:0] lsu_prdata;
logic                                     lsu_pslverr;

always_comb begin
  lsu_unit_req = lsu_disp;
  lsu_unit_req.imm = lsu_disp.imm << 2;
  case (int'(lsu_disp.opcode))
    LSU_LD:  lsu_unit_req.opcode = cws_lsu_pkg::LSU_LD_32;
    LSU_ST:  lsu_unit_req.opcode = cws_lsu_pkg::LSU_ST_32;
    default: ;
  endcase
  lsu_unit_operands = lsu_operands;
  for (int l = 0; l < NUM_LANES; l++) lsu_unit_operands[0][l] = lsu_operands[0][l] << 2;
end

cws_lsu u_lsu (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_req_valid     (lsu_valid && lsu_gate),
    .o_req_ready     (lsu_unit_ready),
    .i_req           (lsu_unit_req),
    .i_req_operands  (lsu_unit_operands),
    .o_result_valid  (lsu_unit_result_valid),
    .i_result_ready  (lsu_result_ready),
    .o_result        (lsu_unit_result),
    .o_result_data   (lsu_unit_result_data),
    .o_mem_req_valid (lsu_mem_req_valid),
    .i_mem_req_ready (lsu_mem_req_ready),
    .o_mem_req       (lsu_mem_req),
    .i_mem_resp_valid(lsu_mem_resp_valid),
    .o_mem_resp_ready(lsu_mem_resp_ready),
    .i_mem_resp      (lsu_mem_resp),
    .o_error_valid   (lsu_error_valid),
    .o_error         (lsu_error),
    .i_psel          (1'b0),
    .i_penable       (1'b0),
    .i_pwrite        (1'b0),
    .i_paddr         ('0),
    .i_pwdata        ('0),
    .i_pstrb         ('0),
    .i_pprot         ('0),
    .o_pready        (lsu_pready),
    .o_prdata        (lsu_prdata),
    .o_pslverr       (lsu_pslverr)
);

// Memory side with the issue stage's memory image
class cws_lsu_attached_mem extends cws_lsu_tb_pkg::cws_lsu_mem;
  function new(longint unsigned seed);
    super.new(no_faults(), seed);
  endfunction

  static function cws_lsu_ref_model_pkg::cws_lsu_mem_faults no_faults();
    cws_lsu_ref_model_pkg::cws_lsu_mem_faults f = new();
    return f;
  endfunction

  virtual function cws_lsu_ref_model_pkg::word_t init_word(cws_lsu_ref_model_pkg::word_t word_addr);
    return mem_init(word_addr);
  endfunction
endclass

// The LSU port model, answering from the unit instead of its own memory
// The unit's outputs come from registered state, so the copy taken just
// after the rising edge holds for the whole cycle, and the port drives it
// at the falling edge like every other port model.
class cws_lsu_attached_port extends cws_var_port;
  cws_lsu_attached_mem side;
  bit                  unit_ready;
  bit                  unit_result_valid;
  vres_t               unit_result;
  row_data_t           unit_data;

  function new(bit lsu, longint unsigned seed);
    super.new(lsu, seed);
    side = new(seed ^ 64'h5A5A);
  endfunction

  // The gate is drawn just after the rising edge for the cycle that
  // follows, so the port and the unit's valid use the same value
  bit gate_next;

  // Once the unit has seen a micro-op offered, the gate stays open until it
  // is taken, because a valid must not drop before the transfer.
  function void sample (longint cycle, bit offered, bit ready, bit result_valid, vres_t result,
                        row_data_t data);
    gate_next = offered || (cycle >= stall_until && rng.percent(ready_pct));
    unit_ready = ready;
    unit_result_valid = result_valid;
    unit_result = result;
    unit_data = data;
  endfunction

  // A reset keeps the memory, which the reference model then takes over
  function void reset();
    super.reset();
    if (side != null) begin
      side.reset();
      mem = side.mem;
    end
  endfunction

  function bit idle();
    for (int w = 0; w < NUM_WARPS; w++) if (inflight[w].size() != 0) return 0;
    return side.idle();
  endfunction

  function word_t mem_read(word_t a);
    return side.word(a);
  endfunction

  // The dispatch that the unit's result names: the oldest of its warp with
  // the same header
  function void tick(longint cycle);
    side.lat_min = lat_min;
    side.lat_max = lat_max;
    drive_ready = unit_ready && gate_next;
    drive_result_valid = unit_result_valid;
    drive_result = unit_result;
    drive_data = unit_data;
    presenting = null;
    if (!unit_result_valid) return;
    begin
      cws_var_req waiting[$] = inflight[int'(unit_result.warp)];
      foreach (waiting[i]) begin
        if (waiting[i].disp.dst_en == unit_result.dst_en && waiting[i].disp.dst == unit_result.dst
            && waiting[i].disp.mask == unit_result.mask) begin
          presenting = waiting[i];
          break;
        end
      end
    end
    if (presenting == null)
      errors.push_back($sformatf(
                       "lsu: result warp %0d dst %0d/%0d matches no dispatch in flight",
                       unit_result.warp,
                       unit_result.dst_en,
                       unit_result.dst
                       ));
  endfunction

  function void result_taken();
    cws_var_req q = presenting;
    if (q != null) begin
      int w = int'(q.disp.warp);
      for (int i = 0; i < inflight[w].size(); i++) begin
        if (inflight[w][i] == q) begin
          inflight[w].delete(i);
          break;
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (q.disp.opcode == LSU_LD && q.disp.mask[l] && q.ref_op != null
            && q.ref_op.load_known[l] && unit_data[l] !== q.ref_op.load_val[l])
          errors.push_back($sformatf(
                           "lsu: warp %0d pc %0d lane %0d load of %08h returned %08h, model expects %08h",
                           q.disp.warp,
                           q.disp.pc,
                           l,
                           q.ops[0][l] + q.disp.imm,
                           unit_data[l],
                           q.ref_op.load_val[l]
                           ));
      end
    end
    presenting = null;
    returned++;
  endfunction
endclass

// Processes of the attached build. The testbench's own variables are
// declared further down in tb_top, so they are named through it.

// Unit outputs, copied just after the rising edge. A micro-op offered at
// the edge and not taken is still offered in the next cycle.
always @(posedge clk) begin
  bit offered_not_taken;
  offered_not_taken = rst_n && lsu_valid && lsu_gate && lsu_unit_ready !== 1'b1;
  #1;
  if (tb_top.env_ready)
    tb_top.lsu_port.sample(tb_top.cycle, offered_not_taken, lsu_unit_ready, lsu_unit_result_valid,
                           lsu_unit_result, lsu_unit_result_data);
end

// Memory side: taken at the rising edge, driven at the falling edge
always @(posedge clk) begin
  if (tb_top.env_ready && rst_n) begin
    if (lsu_mem_req_valid && lsu_mem_req_ready)
      tb_top.lsu_port.side.take(tb_top.cycle, lsu_mem_req, 0);
    if (lsu_mem_resp_valid && lsu_mem_resp_ready === 1'b1)
      void'(tb_top.lsu_port.side.resp_taken(tb_top.cycle));
    while (tb_top.lsu_port.side.errors.size() > 0)
    tb_top.lsu_port.errors.push_back(tb_top.lsu_port.side.errors.pop_front());
  end
end

always @(negedge clk) begin
  if (tb_top.env_ready) begin
    if (!rst_n) begin
      tb_top.lsu_port.side.reset();
      lsu_gate <= 1'b0;
      lsu_mem_req_ready <= 1'b0;
      lsu_mem_resp_valid <= 1'b0;
      lsu_mem_resp <= '0;
    end else begin
      tb_top.lsu_port.side.tick(tb_top.cycle);
      lsu_gate <= tb_top.lsu_port.gate_next;
      lsu_mem_req_ready <= tb_top.lsu_port.side.drive_req_ready;
      lsu_mem_resp_valid <= tb_top.lsu_port.side.drive_resp_valid;
      lsu_mem_resp <= tb_top.lsu_port.side.drive_resp;
    end
  end
end

// MMA unit
logic                                     mma_gate;
logic                                     mma_unit_ready;
logic                                     mma_unit_result_valid;
logic                                     mma_unit_result_ready;
vres_t                                    mma_unit_result;
row_data_t                                mma_unit_result_data;
// The result port passes the unit's result straight to the issue stage, or
// the port model takes it from the unit and offers it later
logic                                     mma_pass;
logic                                     mma_absorb;
logic                                     mma_error_valid;
cws_mma_pkg::mma_error_t                  mma_error;
logic                                     mma_pready;
logic                    [APB_DATA_W-1:0] mma_prdata;
logic                                     mma_pslverr;

assign mma_unit_result_ready = mma_pass ? mma_result_ready : mma_absorb;

cws_mma u_mma (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_req_valid   (mma_valid && mma_gate),
    .o_req_ready   (mma_unit_ready),
    .i_req         (mma_disp),
    .i_req_operands(mma_operands),
    .o_result_valid(mma_unit_result_valid),
    .i_result_ready(mma_unit_result_ready),
    .o_result      (mma_unit_result),
    .o_result_data (mma_unit_result_data),
    .o_error_valid (mma_error_valid),
    .o_error       (mma_error),
    .i_psel        (1'b0),
    .i_penable     (1'b0),
    .i_pwrite      (1'b0),
    .i_paddr       ('0),
    .i_pwdata      ('0),
    .i_pstrb       ('0),
    .i_pprot       ('0),
    .o_pready      (mma_pready),
    .o_prdata      (mma_prdata),
    .o_pslverr     (mma_pslverr)
);

// The MMA port model, answering from the unit
// The unit returns its results in acceptance order. A result whose
// micro-op has reached its ready cycle passes straight to the issue stage,
// whose ready then goes to the unit, so the unit sees the issue stage's
// backpressure. A result held by the port's latency or hold settings is
// taken from the unit at once and offered once due, in any order among the
// taken ones, which lets a test keep more micro-ops out than the unit holds.
class cws_mma_attached_port extends cws_var_port;
  cws_var_req accepted_order[$];
  bit         gate_next;
  bit         pass_next;
  bit         unit_ready;
  bit         unit_result_valid;
  vres_t      unit_result;
  row_data_t  unit_data;

  function new(longint unsigned seed);
    super.new(0, seed);
  endfunction

  function void reset();
    super.reset();
    accepted_order.delete();
    gate_next = 0;
    pass_next = 0;
    unit_ready = 0;
    unit_result_valid = 0;
  endfunction

  function bit idle();
    for (int w = 0; w < NUM_WARPS; w++) if (inflight[w].size() != 0) return 0;
    return accepted_order.size() == 0 && presenting == null;
  endfunction

  function void accept(longint cycle, disp_t d, operands_t ops, cws_ref_op ref_op);
    super.accept(cycle, d, ops, ref_op);
    accepted_order.push_back(inflight[int'(d.warp)][$]);
  endfunction

  // A result leaves the unit: the oldest micro-op accepted, checked against
  // the reference arithmetic on the rows the unit received, with its error
  // event in the same cycle
  function void unit_taken(vres_t result, row_data_t data, bit error_valid,
                           cws_mma_pkg::mma_error_t error);
    cws_var_req q;
    row_data_t  a;
    row_data_t  b;
    row_data_t  c;
    row_data_t  d;
    logic [1:0] cause;
    int         saturated;
    lanes_t     a_known;
    lanes_t     b_known;
    lanes_t     c_known;
    lanes_t     known;
    if (accepted_order.size() == 0) begin
      errors.push_back($sformatf("mma: unit result for warp %0d dst %0d/%0d with nothing accepted",
                                 result.warp, result.dst_en, result.dst));
      return;
    end
    q = accepted_order.pop_front();
    if (result.warp != q.disp.warp || result.dst_en != q.disp.dst_en
        || result.dst != q.disp.dst || result.mask != q.disp.mask)
      errors.push_back($sformatf(
                       "mma: unit result warp %0d dst %0d/%0d mask %08h, oldest accepted is warp %0d pc %0d dst %0d/%0d mask %08h",
                       result.warp,
                       result.dst_en,
                       result.dst,
                       result.mask,
                       q.disp.warp,
                       q.disp.pc,
                       q.disp.dst_en,
                       q.disp.dst,
                       q.disp.mask
                       ));
    for (int l = 0; l < NUM_LANES; l++) begin
      a[l] = q.ops[0][l];
      b[l] = q.ops[1][l];
      c[l] = q.ops[2][l];
      a_known[l] = !$isunknown(a[l]);
      b_known[l] = !$isunknown(b[l]);
      c_known[l] = !$isunknown(c[l]);
    end
    cws_mma_ref_pkg::mma_ref_compute(q.disp.opcode, a, b, c, q.disp.mask, d, cause, saturated);
    // A four-state simulator carries a never-written register lane as X, and
    // every element of D that reads it is then unknown too
    known = cws_ref_model_pkg::mma_known(q.disp.opcode, a_known, b_known, c_known);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (known[l] && data[l] !== d[l]) begin
        errors.push_back($sformatf(
                         "mma: warp %0d pc %0d opcode %02h lane %0d returned %08h, reference %08h",
                         q.disp.warp,
                         q.disp.pc,
                         q.disp.opcode,
                         l,
                         data[l],
                         d[l]
                         ));
        break;
      end
    end
    if (error_valid !== (cause != 2'd0))
      errors.push_back($sformatf(
                       "mma: warp %0d pc %0d opcode %02h error event %b, reference cause %0d",
                       q.disp.warp,
                       q.disp.pc,
                       q.disp.opcode,
                       error_valid,
                       cause
                       ));
    else if (error_valid && (error.warp != q.disp.warp || error.pc != q.disp.pc
                             || error.cause != cause))
      errors.push_back($sformatf(
                       "mma: error event warp %0d pc %0d cause %0d, expected warp %0d pc %0d cause %0d",
                       error.warp,
                       error.pc,
                       error.cause,
                       q.disp.warp,
                       q.disp.pc,
                       cause
                       ));
    for (int l = 0; l < NUM_LANES; l++) q.data[l] = data[l];
    q.performed = 1;
  endfunction

  function bit due(cws_var_req q, longint cycle);
    return q.ready_at <= cycle;
  endfunction

  // Drawn just after the rising edge for the cycle that follows. A request
  // or a passed result that the unit offered and that was not taken keeps
  // its path open.
  function void sample(longint cycle, bit offered, bit ready, bit result_offered, bit result_valid,
                       vres_t result, row_data_t data);
    cws_var_req ready_taken[$];
    gate_next = offered || (cycle >= stall_until && rng.percent(ready_pct));
    unit_ready = ready;
    unit_result_valid = result_valid;
    unit_result = result;
    unit_data = data;
    if (pass_next && result_offered) return;
    pass_next = 0;
    if (presenting != null) return;
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int i = 0; i < inflight[w].size(); i++) begin
        if (inflight[w][i].performed && due(inflight[w][i], cycle))
          ready_taken.push_back(inflight[w][i]);
      end
    end
    if (ready_taken.size() > 0) presenting = ready_taken[rng.range(0, ready_taken.size() - 1)];
    else if (result_valid && accepted_order.size() > 0 && due(accepted_order[0], cycle)) begin
      pass_next  = 1;
      presenting = accepted_order[0];
    end
  endfunction

  function void tick(longint cycle);
    drive_ready = unit_ready && gate_next;
    drive_result_valid = presenting != null;
    if (pass_next) begin
      drive_result = unit_result;
      drive_data   = unit_data;
    end else if (presenting != null) begin
      drive_result.warp = presenting.disp.warp;
      drive_result.dst_en = presenting.disp.dst_en;
      drive_result.dst = presenting.disp.dst;
      drive_result.mask = presenting.disp.mask;
      for (int l = 0; l < NUM_LANES; l++) drive_data[l] = presenting.data[l];
    end else begin
      drive_result = '0;
      drive_data   = '0;
    end
  endfunction

  function void result_taken();
    cws_var_req q = presenting;
    if (q != null) begin
      int w = int'(q.disp.warp);
      for (int i = 0; i < inflight[w].size(); i++) begin
        if (inflight[w][i] == q) begin
          inflight[w].delete(i);
          break;
        end
      end
    end
    presenting = null;
    returned++;
  endfunction
endclass

// Unit side of the MMA port. The result and the error event of a transfer
// are read at its rising edge, and the unit's outputs for the next cycle
// just after it.
always @(posedge clk) begin
  bit                      offered_not_taken;
  bit                      taken;
  bit                      result_offered;
  vres_t                   result;
  row_data_t               data;
  bit                      error_valid;
  cws_mma_pkg::mma_error_t error;
  offered_not_taken = rst_n && mma_valid && mma_gate && mma_unit_ready !== 1'b1;
  taken = rst_n && mma_unit_result_valid && mma_unit_result_ready === 1'b1;
  result_offered = rst_n && mma_pass && mma_unit_result_valid && !taken;
  result = mma_unit_result;
  data = mma_unit_result_data;
  error_valid = rst_n && mma_error_valid === 1'b1;
  error = mma_error;
  #1;
  if (tb_top.env_ready && rst_n) begin
    if (taken) tb_top.mma_port.unit_taken(result, data, error_valid, error);
    else if (error_valid)
      tb_top.mma_port.errors.push_back($sformatf(
                                       "mma: error event warp %0d pc %0d cause %0d with no result taken",
                                       error.warp,
                                       error.pc,
                                       error.cause
                                       ));
  end
  if (tb_top.env_ready)
    tb_top.mma_port.sample(tb_top.cycle, offered_not_taken, mma_unit_ready, result_offered,
                           mma_unit_result_valid, mma_unit_result, mma_unit_result_data);
end

always @(negedge clk) begin
  if (tb_top.env_ready) begin
    if (!rst_n) begin
      mma_gate   <= 1'b0;
      mma_pass   <= 1'b0;
      mma_absorb <= 1'b0;
    end else begin
      mma_gate   <= tb_top.mma_port.gate_next;
      mma_pass   <= tb_top.mma_port.pass_next;
      mma_absorb <= 1'b1;
    end
  end
end
