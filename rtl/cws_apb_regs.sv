// APB4 register block
//
// The block holds the launch descriptor, the fault and launch-error records
// and the performance counters, and it completes every access in its access
// phase with no wait state. We decode the address, direction and strobes one
// cycle ahead into registered selects, so the access phase only combines
// registers with PSEL, PENABLE and PWDATA. The selects reload in every cycle,
// reset included, so a transfer whose setup phase or held access phase falls
// in reset still completes with its own decode.

module cws_apb_regs
  import cws_pkg::*;
#(
    parameter div_build_e DIVERGENCE = DIV_STACK,
    // Width of the fault, cycle, issue, read and stall counters, which read
    // zero-extended. A unit testbench narrows it to reach the wrap and the
    // saturation quickly.
    // verilator lint_off VARHIDDEN
    // The parameter takes the package constant's name on purpose, so the
    // body reads the same at any width.
    parameter int         COUNTER_W  = cws_pkg::COUNTER_W
    // verilator lint_on VARHIDDEN
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_psel,
    input  logic                          i_penable,
    input  logic                          i_pwrite,
    input  logic    [APB_ADDR_W-1:0]      i_paddr,
    input  logic    [APB_DATA_W-1:0]      i_pwdata,
    input  logic    [           3:0]      i_pstrb,
    input  logic    [           2:0]      i_pprot,
    output logic                          o_pready,
    output logic    [APB_DATA_W-1:0]      o_prdata,
    output logic                          o_pslverr,
    output logic                          o_policy,
    output logic                          o_launch_valid,
    output launch_t                       o_launch,
    input  logic                          i_launch_accept,
    input  logic                          i_launch_error,
    input  logic    [           2:0]      i_launch_error_cause,
    input  logic    [ NUM_WARPS-1:0][1:0] i_warp_state,
    input  logic                          i_fault_valid,
    input  logic    [    WARP_W-1:0]      i_fault_warp,
    input  logic    [      PC_W-1:0]      i_fault_pc,
    input  logic    [           3:0]      i_fault_cause,
    input  logic                          i_issue_valid,
    input  logic    [ NUM_BANKS-1:0]      i_read_valid,
    input  logic                          i_stall_valid,
    input  logic    [           2:0]      i_stall_cause
);

  localparam int READS_W = $clog2(NUM_BANKS + 1);
  localparam int READ_HIGH_W = COUNTER_W - READS_W;

  // Register fields
  localparam int CONFIG_WARPS_LSB = 0;
  localparam int CONFIG_LANES_LSB = 8;
  localparam int CONFIG_BANKS_LSB = 16;
  localparam int CONFIG_COLLECTORS_LSB = 20;
  localparam int CONFIG_DIVERGENCE_BIT = 24;
  localparam int CFG_WARP_LSB = 0;
  localparam int CFG_CTA_LSB = 8;
  localparam int CFG_CTA_WARPS_LSB = 16;
  localparam int CFG_CTA_WARPS_W = 5;
  localparam int ALLOC_BASE_LSB = 0;
  localparam int ALLOC_SIZE_LSB = 16;
  localparam int ALLOC_FIELD_W = 7;
  localparam int LERR_CAUSE_LSB = 4;
  localparam int LERR_WARP_LSB = 8;
  localparam int FAULT_WARP_LSB = 4;
  localparam int FAULT_CAUSE_LSB = 8;
  localparam logic [3:0] STRB_FULL = 4'b1111;

  if ((COUNTER_W <= READS_W) || (COUNTER_W > APB_DATA_W)) begin : g_counter_check
    $error(
        "cws_apb_regs: COUNTER_W is %0d, it must be %0d to %0d", COUNTER_W, READS_W + 1, APB_DATA_W
    );
  end

  // Register selects
  typedef struct packed {
    logic                        id;
    logic                        configuration;
    logic                        policy;
    logic                        launch_pc;
    logic                        launch_mask;
    logic                        launch_cfg;
    logic                        launch_alloc;
    logic                        launch_cmd;
    logic                        launch_err;
    logic                        warp_status;
    logic                        fault_status;
    logic                        fault_pc;
    logic                        fault_count;
    logic                        counter_ctrl;
    logic                        cycle_count;
    logic                        issue_count;
    logic                        read_count;
    logic [NUM_STALL_CAUSES-1:0] stall_count;
  } select_t;

  // Setup-phase decode
  select_t                                       decode;
  logic                                          read_only;
  logic                                          mapped;
  logic                                          decode_error;
  select_t                                       select_nxt;
  logic                                          error_nxt;
  select_t                                       select_r;
  logic                                          error_r;
  logic                                          write_r;

  // Access phase
  // Nothing is accepted while the block is in reset.
  logic                                          access;
  logic                                          write_enable;
  logic    [      APB_DATA_W-1:0]                read_data;
  logic                                          launch_cmd_r;

  // Programmed registers
  logic                                          policy_r;
  logic    [            PC_W-1:0]                launch_pc_r;
  logic    [       NUM_LANES-1:0]                launch_mask_r;
  logic    [          WARP_W-1:0]                launch_warp_r;
  logic    [           CTA_W-1:0]                launch_cta_r;
  logic    [ CFG_CTA_WARPS_W-1:0]                launch_cta_warps_r;
  logic    [   ALLOC_FIELD_W-1:0]                launch_base_r;
  logic    [   ALLOC_FIELD_W-1:0]                launch_size_r;

  // Status
  logic                                          launch_err_valid_r;
  logic    [                 2:0]                launch_err_cause_r;
  logic    [          WARP_W-1:0]                launch_err_warp_r;
  logic                                          fault_valid_r;
  logic    [          WARP_W-1:0]                fault_warp_r;
  logic    [                 3:0]                fault_cause_r;
  logic    [            PC_W-1:0]                fault_pc_r;
  logic    [       COUNTER_W-1:0]                fault_count_r;
  logic                                          launch_err_clear;
  logic                                          fault_clear;
  logic                                          counter_clear;

  // Counters
  logic    [       COUNTER_W-1:0]                cycle_count_r;
  logic    [       COUNTER_W-1:0]                issue_count_r;
  logic    [NUM_STALL_CAUSES-1:0][COUNTER_W-1:0] stall_count_r;
  logic    [NUM_STALL_CAUSES-1:0][COUNTER_W-1:0] stall_plus_one_r;
  logic    [NUM_STALL_CAUSES-1:0]                stall_charge_r;
  logic    [NUM_STALL_CAUSES-1:0][COUNTER_W-1:0] stall_value;
  logic    [         READS_W-1:0]                read_sum;
  logic    [         READS_W-1:0]                read_low_r;
  logic                                          read_carry_r;
  logic    [     READ_HIGH_W-1:0]                read_high_r;
  logic    [     READ_HIGH_W-1:0]                read_high_plus_one_r;
  logic    [     READ_HIGH_W-1:0]                read_high;
  logic    [       COUNTER_W-1:0]                read_value;

  // Read values
  logic    [      APB_DATA_W-1:0]                config_value;
  logic    [      APB_DATA_W-1:0]                launch_cfg_value;
  logic    [      APB_DATA_W-1:0]                launch_alloc_value;
  logic    [      APB_DATA_W-1:0]                launch_err_value;
  logic    [      APB_DATA_W-1:0]                fault_status_value;

  // PPROT has no meaning for this block and is left unconnected.
  logic                                          unused_pprot;
  assign unused_pprot = ^i_pprot;

  assign o_pready = i_rst_n;

  // Read values
  always_comb begin
    config_value = '0;
    config_value[CONFIG_WARPS_LSB+:8] = 8'(NUM_WARPS);
    config_value[CONFIG_LANES_LSB+:8] = 8'(NUM_LANES);
    config_value[CONFIG_BANKS_LSB+:4] = 4'(NUM_BANKS);
    config_value[CONFIG_COLLECTORS_LSB+:4] = 4'(NUM_COLLECTORS);
    config_value[CONFIG_DIVERGENCE_BIT] = DIVERGENCE;

    launch_cfg_value = '0;
    launch_cfg_value[CFG_WARP_LSB+:WARP_W] = launch_warp_r;
    launch_cfg_value[CFG_CTA_LSB+:CTA_W] = launch_cta_r;
    launch_cfg_value[CFG_CTA_WARPS_LSB+:CFG_CTA_WARPS_W] = launch_cta_warps_r;

    launch_alloc_value = '0;
    launch_alloc_value[ALLOC_BASE_LSB+:ALLOC_FIELD_W] = launch_base_r;
    launch_alloc_value[ALLOC_SIZE_LSB+:ALLOC_FIELD_W] = launch_size_r;

    launch_err_value = '0;
    launch_err_value[0] = launch_err_valid_r;
    launch_err_value[LERR_CAUSE_LSB+:3] = launch_err_cause_r;
    launch_err_value[LERR_WARP_LSB+:WARP_W] = launch_err_warp_r;

    fault_status_value = '0;
    fault_status_value[0] = fault_valid_r;
    fault_status_value[FAULT_WARP_LSB+:WARP_W] = fault_warp_r;
    fault_status_value[FAULT_CAUSE_LSB+:4] = fault_cause_r;
  end

  // Address decode
  always_comb begin
    decode = '0;
    mapped = 1'b1;
    read_only = 1'b0;

    case (i_paddr)
      ADDR_ID: begin
        decode.id = 1'b1;
        read_only = 1'b1;
      end
      ADDR_CONFIG: begin
        decode.configuration = 1'b1;
        read_only = 1'b1;
      end
      ADDR_POLICY: begin
        decode.policy = 1'b1;
      end
      ADDR_LAUNCH_PC: begin
        decode.launch_pc = 1'b1;
      end
      ADDR_LAUNCH_MASK: begin
        decode.launch_mask = 1'b1;
      end
      ADDR_LAUNCH_CFG: begin
        decode.launch_cfg = 1'b1;
      end
      ADDR_LAUNCH_ALLOC: begin
        decode.launch_alloc = 1'b1;
      end
      ADDR_LAUNCH_CMD: begin
        decode.launch_cmd = 1'b1;
      end
      ADDR_LAUNCH_ERR: begin
        decode.launch_err = 1'b1;
      end
      ADDR_WARP_STATUS: begin
        decode.warp_status = 1'b1;
        read_only = 1'b1;
      end
      ADDR_FAULT_STATUS: begin
        decode.fault_status = 1'b1;
      end
      ADDR_FAULT_PC: begin
        decode.fault_pc = 1'b1;
        read_only = 1'b1;
      end
      ADDR_FAULT_COUNT: begin
        decode.fault_count = 1'b1;
        read_only = 1'b1;
      end
      ADDR_COUNTER_CTRL: begin
        decode.counter_ctrl = 1'b1;
      end
      ADDR_CYCLE_COUNT: begin
        decode.cycle_count = 1'b1;
        read_only = 1'b1;
      end
      ADDR_ISSUE_COUNT: begin
        decode.issue_count = 1'b1;
        read_only = 1'b1;
      end
      ADDR_READ_COUNT: begin
        decode.read_count = 1'b1;
        read_only = 1'b1;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase

    for (int k = 0; k < NUM_STALL_CAUSES; k++) begin
      if (i_paddr == (ADDR_STALL_BASE + APB_ADDR_W'(4 * k))) begin
        decode.stall_count[k] = 1'b1;
        mapped = 1'b1;
        read_only = 1'b1;
      end
    end
  end

  // Error response
  // Every mapped offset is word aligned, so an unaligned address also
  // misses the map. A faulted access selects no register and so has no
  // effect, and neither has an access phase that PSEL did not precede.
  assign decode_error = !mapped || (i_paddr[1:0] != 2'b00)
      || (i_pwrite && (read_only || (i_pstrb != STRB_FULL)));
  assign select_nxt = (i_psel && !decode_error) ? decode : '0;
  assign error_nxt = !i_psel || decode_error;

  // Select registers
  // These load in every cycle and have no reset term. The protocol holds
  // the pins from the setup phase to the end of the access phase, so a
  // reset that holds an access phase reloads the same decode, and the
  // transfer completes normally once reset ends.
  always_ff @(posedge i_clk) begin
    select_r <= select_nxt;
    error_r  <= error_nxt;
    write_r  <= i_pwrite;
  end

  // Access phase
  assign access = i_rst_n && i_psel && i_penable;
  assign write_enable = access && write_r;
  assign o_pslverr = access && error_r;
  assign o_prdata = (access && !write_r) ? read_data : '0;

  // Read data
  always_comb begin
    read_data = '0;
    if (select_r.id) read_data |= BLOCK_ID;
    if (select_r.configuration) read_data |= config_value;
    if (select_r.policy) read_data |= APB_DATA_W'(policy_r);
    if (select_r.launch_pc) read_data |= APB_DATA_W'(launch_pc_r);
    if (select_r.launch_mask) read_data |= APB_DATA_W'(launch_mask_r);
    if (select_r.launch_cfg) read_data |= launch_cfg_value;
    if (select_r.launch_alloc) read_data |= launch_alloc_value;
    if (select_r.launch_err) read_data |= launch_err_value;
    if (select_r.warp_status) read_data |= APB_DATA_W'(i_warp_state);
    if (select_r.fault_status) read_data |= fault_status_value;
    if (select_r.fault_pc) read_data |= APB_DATA_W'(fault_pc_r);
    if (select_r.fault_count) read_data |= APB_DATA_W'(fault_count_r);
    if (select_r.cycle_count) read_data |= APB_DATA_W'(cycle_count_r);
    if (select_r.issue_count) read_data |= APB_DATA_W'(issue_count_r);
    if (select_r.read_count) read_data |= APB_DATA_W'(read_value);
    for (int k = 0; k < NUM_STALL_CAUSES; k++) begin
      if (select_r.stall_count[k]) read_data |= APB_DATA_W'(stall_value[k]);
    end
  end

  // Commands
  // The launch command is registered, so the warp table sees it in the
  // cycle after the access phase. This keeps the APB input delay off the
  // launch, flush and divergence-unit paths.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_cmd_r <= 1'b0;
    end else begin
      launch_cmd_r <= write_enable && select_r.launch_cmd && i_pwdata[0];
    end
  end

  assign o_launch_valid = launch_cmd_r;
  assign launch_err_clear = write_enable && select_r.launch_err && i_pwdata[0];
  assign fault_clear = write_enable && select_r.fault_status && i_pwdata[0];
  assign counter_clear = write_enable && select_r.counter_ctrl && i_pwdata[0];

  // Launch descriptor
  // Fields wider than the build's descriptor saturate, so an out-of-range
  // count is still refused rather than wrapping into a legal one.
  assign o_launch.warp = launch_warp_r;
  assign o_launch.pc = launch_pc_r;
  assign o_launch.cta = launch_cta_r;
  assign o_launch.mask = launch_mask_r;

  if (CTA_COUNT_W >= CFG_CTA_WARPS_W) begin : g_cta_warps_wide
    assign o_launch.cta_warps = CTA_COUNT_W'(launch_cta_warps_r);
  end else begin : g_cta_warps_saturate
    assign o_launch.cta_warps = (launch_cta_warps_r[CFG_CTA_WARPS_W-1:CTA_COUNT_W] != '0)
        ? '1 : launch_cta_warps_r[CTA_COUNT_W-1:0];
  end

  if (ALLOC_W >= ALLOC_FIELD_W) begin : g_alloc_wide
    assign o_launch.base = ALLOC_W'(launch_base_r);
    assign o_launch.size = ALLOC_W'(launch_size_r);
  end else begin : g_alloc_saturate
    assign o_launch.base = (launch_base_r[ALLOC_FIELD_W-1:ALLOC_W] != '0)
        ? '1 : launch_base_r[ALLOC_W-1:0];
    assign o_launch.size = (launch_size_r[ALLOC_FIELD_W-1:ALLOC_W] != '0)
        ? '1 : launch_size_r[ALLOC_W-1:0];
  end

  assign o_policy = policy_r;

  // Programmed registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      policy_r <= POLICY_GTO;
      launch_pc_r <= '0;
      launch_mask_r <= '0;
      launch_warp_r <= '0;
      launch_cta_r <= '0;
      launch_cta_warps_r <= '0;
      launch_base_r <= '0;
      launch_size_r <= '0;
    end else if (write_enable) begin
      if (select_r.policy) begin
        policy_r <= i_pwdata[0];
      end
      if (select_r.launch_pc) begin
        launch_pc_r <= i_pwdata[PC_W-1:0];
      end
      if (select_r.launch_mask) begin
        launch_mask_r <= i_pwdata[NUM_LANES-1:0];
      end
      if (select_r.launch_cfg) begin
        launch_warp_r <= i_pwdata[CFG_WARP_LSB+:WARP_W];
        launch_cta_r <= i_pwdata[CFG_CTA_LSB+:CTA_W];
        launch_cta_warps_r <= i_pwdata[CFG_CTA_WARPS_LSB+:CFG_CTA_WARPS_W];
      end
      if (select_r.launch_alloc) begin
        launch_base_r <= i_pwdata[ALLOC_BASE_LSB+:ALLOC_FIELD_W];
        launch_size_r <= i_pwdata[ALLOC_SIZE_LSB+:ALLOC_FIELD_W];
      end
    end
  end

  // Launch error
  // The refused warp comes from the descriptor, which holds still while
  // the command is in its access phase.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_err_valid_r <= 1'b0;
      launch_err_cause_r <= LERR_NONE;
      launch_err_warp_r  <= '0;
    end else if (launch_err_clear) begin
      launch_err_valid_r <= 1'b0;
      launch_err_cause_r <= LERR_NONE;
      launch_err_warp_r  <= '0;
    end else if (i_launch_error && !launch_err_valid_r) begin
      launch_err_valid_r <= 1'b1;
      launch_err_cause_r <= i_launch_error_cause;
      launch_err_warp_r  <= launch_warp_r;
    end
  end

  // Fault record
  // A fault that arrives with the clear is the first of the new record.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= 1'b0;
      fault_warp_r <= '0;
      fault_cause_r <= FAULT_NONE;
      fault_pc_r <= '0;
      fault_count_r <= '0;
    end else if (i_fault_valid) begin
      if (fault_clear || !fault_valid_r) begin
        fault_valid_r <= 1'b1;
        fault_warp_r <= i_fault_warp;
        fault_cause_r <= i_fault_cause;
        fault_pc_r <= i_fault_pc;
        fault_count_r <= COUNTER_W'(1);
      end else if (fault_count_r != '1) begin
        fault_count_r <= fault_count_r + 1'b1;
      end
    end else if (fault_clear) begin
      fault_valid_r <= 1'b0;
      fault_warp_r <= '0;
      fault_cause_r <= FAULT_NONE;
      fault_pc_r <= '0;
      fault_count_r <= '0;
    end
  end

  // Stall read values
  // The stall cause settles late in its cycle, so it is registered as a
  // charge, and each stall count keeps both itself and itself plus one. A
  // read picks one of the two by the charge instead of adding it.
  always_comb begin
    for (int k = 0; k < NUM_STALL_CAUSES; k++) begin
      stall_value[k] = stall_charge_r[k] ? stall_plus_one_r[k] : stall_count_r[k];
    end
  end

  // Bank reads in this cycle
  always_comb begin
    read_sum = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_sum = read_sum + READS_W'(i_read_valid[b]);
    end
  end

  // Read count value
  // The bank grants come late in their cycle, too late for a carry through
  // the whole count. We add them to the low bits at once and keep the carry
  // out as a charge on the high bits, which hold themselves and themselves
  // plus one, so a read again only picks.
  assign read_high  = read_carry_r ? read_high_plus_one_r : read_high_r;
  assign read_value = {read_high, read_low_r};

  // Performance counters
  // Every cycle goes to the issue counter or to one stall counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      cycle_count_r <= '0;
      issue_count_r <= '0;
      stall_count_r <= '0;
      stall_plus_one_r <= {NUM_STALL_CAUSES{COUNTER_W'(1)}};
      stall_charge_r <= '0;
      read_low_r <= '0;
      read_carry_r <= 1'b0;
      read_high_r <= '0;
      read_high_plus_one_r <= READ_HIGH_W'(1);
    end else begin
      cycle_count_r <= cycle_count_r + 1'b1;
      {read_carry_r, read_low_r} <= (READS_W + 1)'(read_low_r) + (READS_W + 1)'(read_sum);
      read_high_r <= read_high;
      read_high_plus_one_r <= read_high + 1'b1;
      if (i_issue_valid) begin
        issue_count_r <= issue_count_r + 1'b1;
      end
      for (int k = 0; k < NUM_STALL_CAUSES; k++) begin
        stall_charge_r[k] <= !i_issue_valid && (i_stall_cause == 3'(k));
        stall_count_r[k] <= stall_value[k];
        stall_plus_one_r[k] <= stall_value[k] + 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("cws_apb_regs: PREADY high in reset");

  // A reset holds an access phase with PREADY low, so an access phase may
  // also follow an access phase that was held.
  a_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable) |-> $past(
      i_psel && (!i_penable || !o_pready)
  ))
  else $error("cws_apb_regs: PENABLE without a setup phase");

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable) |=> (i_psel && i_penable))
  else $error("cws_apb_regs: setup phase not followed by an access phase");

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
  else $error("cws_apb_regs: address or data changed between setup and access");

  a_slverr_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access)
  else $error("cws_apb_regs: PSLVERR outside an access phase");

  a_launch_single_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_launch_valid |=> !o_launch_valid)
  else $error("cws_apb_regs: launch pulse longer than one cycle");

  a_launch_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_launch_valid == (i_launch_accept ^ i_launch_error))
  else $error("cws_apb_regs: launch answer does not match the command");

  a_issue_or_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid != i_stall_valid)
  else $error("cws_apb_regs: cycle is neither exactly an issue nor a stall");

  a_stall_cause_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stall_valid |-> (i_stall_cause < 3'(NUM_STALL_CAUSES)))
  else $error("cws_apb_regs: stall cause out of range");

  a_fault_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fault_valid_r == (fault_count_r != '0))
  else $error("cws_apb_regs: fault valid and fault count disagree");

  a_launch_err_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_err_valid_r == (launch_err_cause_r != LERR_NONE))
  else $error("cws_apb_regs: launch error bit and cause disagree");

  // Select registers
  // These are checked in reset as well, since a held access phase relies on
  // them there.
  a_select_follows_pins :
  assert property (@(posedge i_clk) (i_psel && i_penable && $past(
      i_psel
  )) |-> ((select_r == select_nxt) && (error_r == error_nxt) && (write_r == i_pwrite)))
  else $error("cws_apb_regs: registered select is not the decode of the pins");

  a_access_without_setup :
  assert property (@(posedge i_clk) (i_psel && i_penable && !$past(
      i_psel
  )) |-> ((select_r == '0) && error_r))
  else $error("cws_apb_regs: access phase after PSEL low selects a register");

  // Counter read values
  for (genvar k = 0; k < NUM_STALL_CAUSES; k++) begin : g_stall_check
    a_stall_value :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stall_value[k] == stall_count_r[k] + COUNTER_W'(stall_charge_r[k]))
    else $error("cws_apb_regs: stall count %0d reads other than its count plus charge", k);
  end

  // Read count against a count that takes its charge one cycle late
  logic [  READS_W-1:0] read_charge_r;
  logic [COUNTER_W-1:0] read_settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      read_charge_r  <= '0;
      read_settled_r <= '0;
    end else begin
      read_charge_r  <= read_sum;
      read_settled_r <= read_settled_r + COUNTER_W'(read_charge_r);
    end
  end

  a_read_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_value == read_settled_r + COUNTER_W'(read_charge_r))
  else $error("cws_apb_regs: read count is not its count plus charge");
`endif

endmodule
