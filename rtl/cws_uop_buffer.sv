// Per-warp micro-op buffers
//
// Every warp has two entries, a head and a second, held in flops and shown
// to the scheduler and scoreboard straight from those flops. A fill is
// decoded once on its way in: R255 operands are dropped, banks and rows are
// computed from the warp's allocation and the fault at issue is decided, so
// none of that work sits on the issue path. A warp stops taking fills after
// a control micro-op until its next LAUNCH or RESUME event has been sent.

module cws_uop_buffer
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_fill_valid,
    input  logic        [   WARP_W-1:0]              i_fill_warp,
    input  uop_t                                     i_fill_uop,
    output logic        [NUM_WARPS-1:0]              o_fill_ready,
    input  logic        [NUM_WARPS-1:0]              i_fetch_enable,
    input  logic        [NUM_WARPS-1:0]              i_flush,
    input  logic        [NUM_WARPS-1:0]              i_event_release,
    input  logic        [NUM_WARPS-1:0][ALLOC_W-1:0] i_alloc_base,
    input  logic        [NUM_WARPS-1:0][ALLOC_W-1:0] i_alloc_size,
    input  logic                                     i_pop_valid,
    input  logic        [   WARP_W-1:0]              i_pop_warp,
    output logic        [NUM_WARPS-1:0]              o_head_valid,
    output ibuf_entry_t [NUM_WARPS-1:0]              o_head,
    output logic        [NUM_WARPS-1:0]              o_second_valid,
    output ibuf_entry_t [NUM_WARPS-1:0]              o_second
);

  // Width of base * ALLOC_STEP + register, one bit of headroom
  localparam int ALLOC_SHIFT = $clog2(ALLOC_STEP);
  localparam int PHYS_SUM_W = ((ALLOC_W + ALLOC_SHIFT) > REG_W ? (ALLOC_W + ALLOC_SHIFT) : REG_W) + 1;

  // The head and second registers below are the whole buffer
  if (BUF_ENTRIES != 2) begin : g_entries_check
    $error("cws_uop_buffer: built for two entries per warp, BUF_ENTRIES is %0d", BUF_ENTRIES);
  end

  // Per-warp state
  logic        [ NUM_WARPS-1:0] head_valid_r;
  logic        [ NUM_WARPS-1:0] head_valid_nxt;
  logic        [ NUM_WARPS-1:0] second_valid_r;
  logic        [ NUM_WARPS-1:0] second_valid_nxt;
  logic        [ NUM_WARPS-1:0] wait_r;
  logic        [ NUM_WARPS-1:0] wait_nxt;
  ibuf_entry_t [ NUM_WARPS-1:0] head_r;
  ibuf_entry_t [ NUM_WARPS-1:0] second_r;

  // Fill decode
  logic        [   ALLOC_W-1:0] fill_base;
  logic        [    BANK_W-1:0] fill_warp_bank;
  logic        [   ALLOC_W-1:0] fill_size;
  logic        [PHYS_SUM_W-1:0] fill_limit;
  ibuf_entry_t                  fill_entry;
  logic                         fill_range_fault;
  logic                         fill_ctrl_known;
  logic        [ NUM_WARPS-1:0] fill_take;
  logic        [ NUM_WARPS-1:0] pop_take;
  logic        [ NUM_WARPS-1:0] load_head;
  logic        [ NUM_WARPS-1:0] load_second;
  logic        [ NUM_WARPS-1:0] shift_second;

  // Operand location from register number
  function automatic operand_t locate(input logic enable, input logic [REG_W-1:0] reg_num,
                                      input logic [BANK_W-1:0] warp_bank,
                                      input logic [ALLOC_W-1:0] base);
    logic     [PHYS_SUM_W-1:0] phys;
    operand_t                  operand;
    phys            = PHYS_SUM_W'({base, ALLOC_SHIFT'(0)}) + PHYS_SUM_W'(reg_num);
    operand.read    = enable && (reg_num != ZERO_REG);
    operand.reg_num = reg_num;
    operand.bank    = BANK_W'(reg_num) + warp_bank;
    operand.row     = ROW_W'(phys >> BANK_W);
    return operand;
  endfunction

  // Fill-time decode
  assign fill_base = i_alloc_base[i_fill_warp];
  assign fill_warp_bank = BANK_W'(i_fill_warp);
  assign fill_size = i_alloc_size[i_fill_warp];
  assign fill_limit = PHYS_SUM_W'({fill_size, ALLOC_SHIFT'(0)});

  always_comb begin
    fill_entry.pc       = i_fill_uop.pc;
    fill_entry.unit     = i_fill_uop.unit;
    fill_entry.opcode   = i_fill_uop.opcode;
    fill_entry.imm      = i_fill_uop.imm;
    fill_entry.target   = i_fill_uop.target;
    fill_entry.barrier  = i_fill_uop.barrier;
    fill_entry.src_used = i_fill_uop.src_en;
    fill_entry.dst      = locate(i_fill_uop.dst_en, i_fill_uop.dst, fill_warp_bank, fill_base);
    for (int k = 0; k < NUM_SRCS; k++) begin
      fill_entry.src[k] =
          locate(i_fill_uop.src_en[k], i_fill_uop.src[k], fill_warp_bank, fill_base);
      fill_entry.reuse[k] = i_fill_uop.reuse[k] && fill_entry.src[k].read;
    end

    // Register range
    fill_range_fault = fill_entry.dst.read && (PHYS_SUM_W'(i_fill_uop.dst) >= fill_limit);
    for (int k = 0; k < NUM_SRCS; k++) begin
      if (fill_entry.src[k].read && (PHYS_SUM_W'(i_fill_uop.src[k]) >= fill_limit)) begin
        fill_range_fault = 1'b1;
      end
    end

    // Control opcodes of this build
    if (DIVERGENCE == DIV_STACK) begin
      fill_ctrl_known = (i_fill_uop.opcode == CTRL_BRA) || (i_fill_uop.opcode == CTRL_SSY) ||
          (i_fill_uop.opcode == CTRL_SYNC) || (i_fill_uop.opcode == CTRL_EXIT) ||
          (i_fill_uop.opcode == CTRL_BAR);
    end else begin
      fill_ctrl_known = (i_fill_uop.opcode == CTRL_BRA) || (i_fill_uop.opcode == CTRL_BSSY) ||
          (i_fill_uop.opcode == CTRL_BSYNC) || (i_fill_uop.opcode == CTRL_EXIT) ||
          (i_fill_uop.opcode == CTRL_BAR);
    end

    // Fault priority
    if (i_fill_uop.unit > UNIT_MMA) begin
      fill_entry.fault = FAULT_BAD_UNIT;
    end else if ((i_fill_uop.unit == UNIT_CTRL) && !fill_ctrl_known) begin
      fill_entry.fault = FAULT_BAD_CTRL;
    end else if (fill_range_fault) begin
      fill_entry.fault = FAULT_REG_RANGE;
    end else begin
      fill_entry.fault = FAULT_NONE;
    end
  end

  // Ready from registered state only
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      o_fill_ready[w] = i_rst_n && i_fetch_enable[w] && !wait_r[w] && !second_valid_r[w];
    end
  end

  // Next state per warp
  // A flush empties the warp and drops a fill in the same cycle. After a pop
  // the second entry moves up, and a fill lands in the first empty entry.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      fill_take[w] = i_fill_valid && (i_fill_warp == WARP_W'(w)) && o_fill_ready[w] && !i_flush[w];
      pop_take[w] = i_pop_valid && (i_pop_warp == WARP_W'(w));

      shift_second[w] = pop_take[w] && second_valid_r[w];
      load_head[w] = shift_second[w] || (fill_take[w] && (!head_valid_r[w] || pop_take[w]));
      load_second[w] = fill_take[w] && head_valid_r[w] && !pop_take[w];

      if (i_flush[w]) begin
        head_valid_nxt[w]   = 1'b0;
        second_valid_nxt[w] = 1'b0;
      end else begin
        head_valid_nxt[w] = (head_valid_r[w] && !pop_take[w]) || second_valid_r[w] || fill_take[w];
        second_valid_nxt[w] = (second_valid_r[w] && !pop_take[w]) || load_second[w];
      end

      wait_nxt[w] = (wait_r[w] && !i_event_release[w]) || i_flush[w] ||
          (fill_take[w] && (i_fill_uop.unit == UNIT_CTRL));
    end
  end

  // Control flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r   <= '0;
      second_valid_r <= '0;
      wait_r         <= '1;
    end else begin
      head_valid_r   <= head_valid_nxt;
      second_valid_r <= second_valid_nxt;
      wait_r         <= wait_nxt;
    end
  end

  // Entry storage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      second_r <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (load_head[w]) begin
          head_r[w] <= shift_second[w] ? second_r[w] : fill_entry;
        end
        if (load_second[w]) begin
          second_r[w] <= fill_entry;
        end
      end
    end
  end

  assign o_head_valid   = head_valid_r;
  assign o_head         = head_r;
  assign o_second_valid = second_valid_r;
  assign o_second       = second_r;

  // Assertions
`ifndef SYNTHESIS
  // Ready is low in reset
  property p_ready_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> (o_fill_ready == '0);
  endproperty
  a_ready_low_in_reset :
  assert property (p_ready_low_in_reset)
  else $error("cws_uop_buffer: fill ready high in reset");

  // Pop only a valid head
  a_pop_valid_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_valid |-> head_valid_r[i_pop_warp])
  else $error("cws_uop_buffer: pop of an empty warp %0d", i_pop_warp);

  // The second entry never stands alone
  a_second_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (second_valid_r & ~head_valid_r) == '0)
  else $error("cws_uop_buffer: second entry valid without a head");

  // No fill into a full warp
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_take & second_valid_r) == '0)
  else $error("cws_uop_buffer: fill into a full warp");

  // A flush leaves the warp empty
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_assert
    a_flush_empties :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush[w] |=> !head_valid_r[w] && !second_valid_r[w])
    else $error("cws_uop_buffer: warp %0d not empty after flush", w);

    a_ctrl_stops_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (fill_take[w] && (i_fill_uop.unit == UNIT_CTRL)) |=> !o_fill_ready[w])
    else $error("cws_uop_buffer: warp %0d still ready after a control fill", w);

    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_flush[w] && fill_take[w] && !pop_take[w] |=>
        $countones(
        {head_valid_r[w], second_valid_r[w]}
    ) == $past(
        $countones({head_valid_r[w], second_valid_r[w]})
    ) + 1)
    else $error("cws_uop_buffer: warp %0d fill lost", w);
  end
`endif

endmodule
