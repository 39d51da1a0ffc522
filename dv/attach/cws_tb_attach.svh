// Attached build of tb_top: the load-store unit serves the issue stage's LSU
// port, with the memory-side model behind it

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
