// Matrix-multiply-accumulate unit APB4 registers
//
// Accesses complete in their access phase with no wait states, as in the
// load-store unit's register block. We decode the address in the setup
// phase into a register, so the access phase only picks the read value. We
// hold the first error with a saturating count of the rest and count the
// unit's events. COUNTER_W sets the width of the event counters and of the
// error count, which read zero-extended.

module cws_mma_apb_regs
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;
  import cws_pkg::WARP_W;
  import cws_pkg::PC_W;
  import cws_mma_pkg::*;
#(
    parameter int COUNTER_W = MMA_COUNTER_W
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // APB4
    input  logic                             i_psel,
    input  logic                             i_penable,
    input  logic                             i_pwrite,
    input  logic       [     APB_ADDR_W-1:0] i_paddr,
    input  logic       [     APB_DATA_W-1:0] i_pwdata,
    input  logic       [                3:0] i_pstrb,
    input  logic       [                2:0] i_pprot,
    output logic                             o_pready,
    output logic       [     APB_DATA_W-1:0] o_prdata,
    output logic                             o_pslverr,
    // Events
    input  logic                             i_event_uop,
    input  logic                             i_event_busy,
    input  logic                             i_event_result_stall,
    input  logic       [MMA_SAT_COUNT_W-1:0] i_event_saturated,
    // Error event
    input  logic                             i_error_valid,
    input  mma_error_t                       i_error
);

  // Counters in address order from UOPS
  localparam int NUM_COUNTERS = 5;
  localparam int CNT_UOPS = 0;
  localparam int CNT_BUSY_CYCLES = 1;
  localparam int CNT_RESULT_STALL = 2;
  localparam int CNT_SATURATED = 3;
  localparam int CNT_ERRORS = 4;
  localparam int CHARGE_W = MMA_SAT_COUNT_W;

  // Read values, the counters last in address order
  localparam int NUM_READS = 5 + NUM_COUNTERS;
  localparam int READ_ID = 0;
  localparam int READ_ERR_STATUS = 1;
  localparam int READ_ERR_PC = 2;
  localparam int READ_ERR_COUNT = 3;
  localparam int READ_COUNTER_CTRL = 4;
  localparam int READ_COUNTERS = 5;

  // Register fields
  localparam int ERR_VALID_BIT = 0;
  localparam int ERR_CAUSE_LSB = 1;
  localparam int ERR_CAUSE_W = 2;
  localparam int ERR_WARP_LSB = 8;
  localparam int COUNTER_ENABLE_BIT = 0;
  localparam int COUNTER_CLEAR_BIT = 1;
  localparam logic [3:0] STRB_FULL = 4'b1111;

  if ((COUNTER_W < 1) || (COUNTER_W > APB_DATA_W)) begin : g_counter_check
    $error("cws_mma_apb_regs: COUNTER_W is %0d, it must be 1 to %0d", COUNTER_W, APB_DATA_W);
  end

  // Setup phase decode
  logic                                    setup;
  logic                                    mapped;
  logic                                    read_only;
  logic                                    access_error;
  logic [   NUM_READS-1:0]                 read_select;
  logic                                    sel_err_status;
  logic                                    sel_counter_ctrl;
  logic                                    error_nxt;
  logic [   NUM_READS-1:0]                 read_select_nxt;
  logic                                    write_err_status_nxt;
  logic                                    write_counter_ctrl_nxt;
  logic                                    error_r;
  logic [   NUM_READS-1:0]                 read_select_r;
  logic                                    write_err_status_r;
  logic                                    write_counter_ctrl_r;

  // Access phase
  logic                                    access;
  logic [   NUM_READS-1:0][APB_DATA_W-1:0] read_values;
  logic [  APB_DATA_W-1:0]                 read_data;

  // Configuration
  logic                                    counter_enable_r;

  // First error
  logic                                    err_valid_r;
  logic [ ERR_CAUSE_W-1:0]                 err_cause_r;
  logic [      WARP_W-1:0]                 err_warp_r;
  logic [        PC_W-1:0]                 err_pc_r;
  logic [   COUNTER_W-1:0]                 err_count_r;
  logic                                    err_clear;
  logic [  APB_DATA_W-1:0]                 err_status_value;

  // Event counters
  logic [NUM_COUNTERS-1:0][  CHARGE_W-1:0] events;
  logic [NUM_COUNTERS-1:0][  CHARGE_W-1:0] charge_r;
  logic [NUM_COUNTERS-1:0][ COUNTER_W-1:0] count_r;
  logic [NUM_COUNTERS-1:0][ COUNTER_W-1:0] count_value;
  logic                                    counter_clear;

  // PPROT has no meaning for this block
  logic                                    unused_pprot;
  assign unused_pprot = ^i_pprot;

  assign setup = i_psel && !i_penable;
  assign access = i_rst_n && i_psel && i_penable;
  assign o_pready = i_rst_n;

  // Address decode
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_select = '0;
    sel_err_status = 1'b0;
    sel_counter_ctrl = 1'b0;

    case (i_paddr)
      MMA_ADDR_ID: begin
        read_only = 1'b1;
        read_select[READ_ID] = 1'b1;
      end
      MMA_ADDR_ERR_STATUS: begin
        sel_err_status = 1'b1;
        read_select[READ_ERR_STATUS] = 1'b1;
      end
      MMA_ADDR_ERR_PC: begin
        read_only = 1'b1;
        read_select[READ_ERR_PC] = 1'b1;
      end
      MMA_ADDR_ERR_COUNT: begin
        read_only = 1'b1;
        read_select[READ_ERR_COUNT] = 1'b1;
      end
      MMA_ADDR_COUNTER_CTRL: begin
        sel_counter_ctrl = 1'b1;
        read_select[READ_COUNTER_CTRL] = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase

    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (i_paddr == (MMA_ADDR_UOPS + APB_ADDR_W'(4 * k))) begin
        mapped = 1'b1;
        read_only = 1'b1;
        read_select[READ_COUNTERS+k] = 1'b1;
      end
    end
  end

  // Error response
  // Every mapped offset is word aligned, so an unaligned address also
  // misses the map. A faulted write has no effect.
  assign access_error = !mapped || (i_paddr[1:0] != 2'b00)
      || (i_pwrite && (read_only || (i_pstrb != STRB_FULL)));

  assign error_nxt = access_error;
  assign read_select_nxt = (!i_pwrite && !access_error) ? read_select : '0;
  assign write_err_status_nxt = i_pwrite && !access_error && sel_err_status;
  assign write_counter_ctrl_nxt = i_pwrite && !access_error && sel_counter_ctrl;

  // Setup phase registers
  // APB4 holds the address, direction and strobes from the setup phase to
  // the end of the access phase. A setup phase in the last reset cycle is
  // taken too, because the specification accepts its access phase in the
  // first cycle after reset. An access phase with no setup phase before it
  // gets the error response.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      error_r              <= error_nxt;
      read_select_r        <= read_select_nxt;
      write_err_status_r   <= write_err_status_nxt;
      write_counter_ctrl_r <= write_counter_ctrl_nxt;
    end else if (!i_rst_n) begin
      error_r              <= 1'b1;
      read_select_r        <= '0;
      write_err_status_r   <= 1'b0;
      write_counter_ctrl_r <= 1'b0;
    end
  end

  // Read values
  always_comb begin
    err_status_value = '0;
    err_status_value[ERR_VALID_BIT] = err_valid_r;
    err_status_value[ERR_CAUSE_LSB+:ERR_CAUSE_W] = err_cause_r;
    err_status_value[ERR_WARP_LSB+:WARP_W] = err_warp_r;
  end

  // Counts with the charge still pending, wrapping at the counter width
  always_comb begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      count_value[k] = count_r[k] + COUNTER_W'(charge_r[k]);
    end
  end

  always_comb begin
    read_values = '0;
    read_values[READ_ID] = MMA_BLOCK_ID;
    read_values[READ_ERR_STATUS] = err_status_value;
    read_values[READ_ERR_PC] = APB_DATA_W'(err_pc_r);
    read_values[READ_ERR_COUNT] = APB_DATA_W'(err_count_r);
    read_values[READ_COUNTER_CTRL][COUNTER_ENABLE_BIT] = counter_enable_r;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      read_values[READ_COUNTERS+k] = APB_DATA_W'(count_value[k]);
    end
  end

  // Access phase read
  always_comb begin
    read_data = '0;
    for (int r = 0; r < NUM_READS; r++) begin
      if (read_select_r[r]) begin
        read_data = read_data | read_values[r];
      end
    end
  end

  assign o_pslverr = access && error_r;
  assign o_prdata = access ? read_data : '0;

  assign err_clear = access && write_err_status_r && i_pwdata[ERR_VALID_BIT];
  assign counter_clear = access && write_counter_ctrl_r && i_pwdata[COUNTER_CLEAR_BIT];

  // Counter enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_enable_r <= 1'b1;
    end else if (access && write_counter_ctrl_r) begin
      counter_enable_r <= i_pwdata[COUNTER_ENABLE_BIT];
    end
  end

  // First error and count
  // An error that arrives with the clear is the first of the new record.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_cause_r <= MMA_ERR_NONE;
      err_warp_r  <= '0;
      err_pc_r    <= '0;
      err_count_r <= '0;
    end else if (i_error_valid && (err_clear || !err_valid_r)) begin
      err_valid_r <= 1'b1;
      err_cause_r <= i_error.cause;
      err_warp_r  <= i_error.warp;
      err_pc_r    <= i_error.pc;
      err_count_r <= '0;
    end else if (i_error_valid) begin
      if (err_count_r != '1) begin
        err_count_r <= err_count_r + 1'b1;
      end
    end else if (err_clear) begin
      err_valid_r <= 1'b0;
      err_cause_r <= MMA_ERR_NONE;
      err_warp_r  <= '0;
      err_pc_r    <= '0;
      err_count_r <= '0;
    end
  end

  // Event counters
  // Every event is registered as a charge and added one cycle later, which
  // keeps the result port's ready off the counter adders. A read adds the
  // charge still pending, so every value is exact, and a clear drops it.
  always_comb begin
    events = '0;
    events[CNT_UOPS] = CHARGE_W'(i_event_uop);
    events[CNT_BUSY_CYCLES] = CHARGE_W'(i_event_busy);
    events[CNT_RESULT_STALL] = CHARGE_W'(i_event_result_stall);
    events[CNT_SATURATED] = i_event_saturated;
    events[CNT_ERRORS] = CHARGE_W'(i_error_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      charge_r <= '0;
      count_r  <= '0;
    end else begin
      charge_r <= counter_enable_r ? events : '0;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        count_r[k] <= count_value[k];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("cws_mma_apb_regs: PREADY high in reset");

  a_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable) |-> $past(
      i_psel && !i_penable
  ))
  else $error("cws_mma_apb_regs: PENABLE without a setup phase");

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable) |=> (i_psel && i_penable))
  else $error("cws_mma_apb_regs: setup phase not followed by an access phase");

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable) |-> ($stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && (!i_pwrite || ($stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  )))))
  else $error("cws_mma_apb_regs: address or data changed between setup and access");

  a_slverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access)
  else $error("cws_mma_apb_regs: PSLVERR outside an access phase");

  a_saturated_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_saturated <= CHARGE_W'(cws_pkg::NUM_LANES))
  else $error("cws_mma_apb_regs: %0d lanes clamped", i_event_saturated);

  a_read_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $onehot0(read_select_r))
  else $error("cws_mma_apb_regs: more than one read value selected");

  a_decoded_in_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> (error_r == error_nxt)
      && (read_select_r == read_select_nxt))
  else $error("cws_mma_apb_regs: access phase decode differs from its setup phase");

  a_error_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_valid_r == (err_cause_r != MMA_ERR_NONE))
  else $error("cws_mma_apb_regs: error valid bit and cause disagree");

  a_count_needs_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (err_count_r != '0) |-> err_valid_r)
  else $error("cws_mma_apb_regs: error count without a first error");
`endif

endmodule
