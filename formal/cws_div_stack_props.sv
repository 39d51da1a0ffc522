// Divergence stack proof: every live thread is active or stacked

module cws_div_stack_props
  import cws_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_launch_valid,
    input logic [WARP_W-1:0] i_launch_warp,
    input logic [NUM_LANES-1:0] i_launch_mask,
    input logic i_ctrl_valid,
    input ctrl_req_t i_ctrl
);

  logic                                      ctrl_ready;
  logic                                      resp_valid;
  ctrl_resp_t                                resp;
  logic       [NUM_WARPS-1:0][NUM_LANES-1:0] active_mask;

  cws_div_stack u_div_stack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_launch_valid(i_launch_valid),
      .i_launch_warp (i_launch_warp),
      .i_launch_mask (i_launch_mask),
      .i_ctrl_valid  (i_ctrl_valid),
      .o_ctrl_ready  (ctrl_ready),
      .i_ctrl        (i_ctrl),
      .o_resp_valid  (resp_valid),
      .o_resp        (resp),
      .o_active_mask (active_mask)
  );

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // Request handshake
  // A request stays on the port, unchanged, until it is taken.
  logic      pending_r;
  ctrl_req_t pending_ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= i_ctrl_valid && !ctrl_ready;
    end
    pending_ctrl_r <= i_ctrl;
  end

  always_comb begin
    if (pending_r) begin
      assume (i_ctrl_valid && (i_ctrl == pending_ctrl_r));
    end
  end

  // Launch rules
  // The warp table launches only an idle warp, so never the warp of a
  // request that is waiting, taken or not yet answered.
  logic              busy_r;
  logic [WARP_W-1:0] busy_warp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      busy_warp_r <= '0;
    end else if (i_ctrl_valid && ctrl_ready) begin
      busy_r      <= 1'b1;
      busy_warp_r <= i_ctrl.warp;
    end else if (resp_valid) begin
      busy_r <= 1'b0;
    end
  end

  always_comb begin
    if (i_launch_valid) begin
      assume (!(i_ctrl_valid && (i_ctrl.warp == i_launch_warp)));
      assume (!(busy_r && (busy_warp_r == i_launch_warp)));
    end
  end

  // A request carries its warp's active mask
  always_comb begin
    if (i_ctrl_valid) begin
      assume (i_ctrl.mask == active_mask[i_ctrl.warp]);
    end
  end

endmodule

// Stacked masks, shadowed from the stack RAM writes
module cws_div_stack_threads
  import cws_pkg::*;
#(
    parameter int IDX_W = 3,
    parameter int SP_W = 4,
    parameter int RAM_ADDR_W = 5
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     ram_enable,
    input logic                                     ram_write,
    input logic [    RAM_ADDR_W-1:0]                ram_addr,
    input logic [PC_W+NUM_LANES-1:0]                ram_wdata,
    input logic [     NUM_WARPS-1:0][NUM_LANES-1:0] active_r,
    input logic [     NUM_WARPS-1:0][NUM_LANES-1:0] live_r,
    input logic [     NUM_WARPS-1:0][     SP_W-1:0] sp_r
);

  logic [NUM_WARPS-1:0][STACK_DEPTH-1:0][NUM_LANES-1:0] shadow_r;
  logic [NUM_WARPS-1:0][  NUM_LANES-1:0]                stacked;

  always_ff @(posedge i_clk) begin
    if (ram_enable && ram_write) begin
      shadow_r[ram_addr[RAM_ADDR_W-1:IDX_W]][ram_addr[IDX_W-1:0]] <= ram_wdata[NUM_LANES-1:0];
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      stacked[w] = '0;
      for (int i = 0; i < STACK_DEPTH; i++) begin
        if (SP_W'(i) < sp_r[w]) begin
          stacked[w] = stacked[w] | shadow_r[w][i];
        end
      end
    end
  end

  // Threads accounted
  // The warps share no state here but the RAM, so a proof run can take one
  // warp at a time (CWS_PROOF_WARP) and the runs go in parallel.
`ifdef CWS_PROOF_WARP
  localparam int FIRST_WARP = `CWS_PROOF_WARP;
  localparam int LAST_WARP = `CWS_PROOF_WARP;
`else
  localparam int FIRST_WARP = 0;
  localparam int LAST_WARP = NUM_WARPS - 1;
`endif

  for (genvar w = FIRST_WARP; w <= LAST_WARP; w++) begin : g_warp
    p_threads_accounted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((active_r[w] | stacked[w]) & live_r[w]) == live_r[w]);
  end

endmodule

bind cws_div_stack cws_div_stack_threads #(
    .IDX_W     (IDX_W),
    .SP_W      (SP_W),
    .RAM_ADDR_W(RAM_ADDR_W)
) u_threads_props (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .ram_enable(ram_enable),
    .ram_write (ram_write),
    .ram_addr  (ram_addr),
    .ram_wdata (ram_wdata),
    .active_r  (active_r),
    .live_r    (live_r),
    .sp_r      (sp_r)
);
