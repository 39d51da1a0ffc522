// Cuyuni-WS load-store unit
//
// Micro-ops from the issue stage's LSU port take a PMT entry at A0, get
// their lane addresses at A1 and are split at A2, global ones into line
// accesses for the L1 and shared ones into conflict-free bank accesses. A3
// to A5 perform the accesses and write each lane's data into the PMT, whose
// completion FIFO drives the result port. Every ready and stage enable comes
// from a registered fill level, and only A3 of the L1 waits on a resource.

module cws_lsu
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;
  import cws_pkg::disp_t;
  import cws_pkg::operands_t;
  import cws_pkg::row_data_t;
  import cws_pkg::vres_t;
  import cws_lsu_pkg::*;
#(
    parameter int COUNTER_W = LSU_COUNTER_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Request port
    input  logic                        i_req_valid,
    output logic                        o_req_ready,
    input  disp_t                       i_req,
    input  operands_t                   i_req_operands,
    // Result port
    output logic                        o_result_valid,
    input  logic                        i_result_ready,
    output vres_t                       o_result,
    output row_data_t                   o_result_data,
    // Memory side
    output logic                        o_mem_req_valid,
    input  logic                        i_mem_req_ready,
    output mem_req_t                    o_mem_req,
    input  logic                        i_mem_resp_valid,
    output logic                        o_mem_resp_ready,
    input  mem_resp_t                   i_mem_resp,
    // Error event
    output logic                        o_error_valid,
    output lsu_error_t                  o_error,
    // APB4
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    input  logic       [APB_ADDR_W-1:0] i_paddr,
    input  logic       [APB_DATA_W-1:0] i_pwdata,
    input  logic       [           3:0] i_pstrb,
    input  logic       [           2:0] i_pprot,
    output logic                        o_pready,
    output logic       [APB_DATA_W-1:0] o_prdata,
    output logic                        o_pslverr
);

  // A0 and A1
  logic                               pmt_free_valid;
  logic               [    PMT_W-1:0] pmt_free_entry;
  logic                               alloc_valid;
  lsu_header_t                        alloc_header;
  logic                               init_valid;
  lsu_pmt_init_t                      init;
  logic                               uop_valid;
  logic                               uop_ready;
  lsu_agu_t                           uop;

  // A2
  logic                               global_uop_valid;
  logic                               global_uop_ready;
  logic                               global_done_valid;
  logic               [    PMT_W-1:0] global_done_entry;
  logic                               shared_uop_valid;
  logic                               shared_uop_ready;
  logic                               shared_done_valid;
  logic               [    PMT_W-1:0] shared_done_entry;
  logic                               shared_replay;

  // A3 to A5
  logic                               access_valid;
  logic                               access_ready;
  lsu_line_access_t                   access;
  logic                               memq_capture;
  logic                               memq_push;
  mem_req_t                           memq_req;
  logic                               memq_room;
  logic                               fill_valid;
  logic               [   MSHR_W-1:0] fill_mshr;
  logic                               fill_error;
  logic               [LINE_BITS-1:0] fill_data;
  logic                               fill_room;
  logic                               pass_valid;
  lsu_pass_t                          pass;
  logic                               line_next_valid;
  logic               [    PMT_W-1:0] line_next_entry;
  logic                               line_valid;
  lsu_line_result_t                   line;
  logic               [LINE_BITS-1:0] line_data;
  logic                               shared_valid;
  lsu_shared_result_t                 shared_result;
  logic                               ack_valid;
  logic               [    PMT_W-1:0] ack_entry;
  logic                               ack_error;

  // Registers and events
  logic                               l1_enable;
  logic                               invalidate;
  logic                               event_line_access;
  logic                               event_hit;
  logic                               event_miss;
  logic                               event_merge;
  logic                               event_mshr_full;
  logic                               event_mem_stall;
  logic               [   LANE_W-1:0] error_lane;
  logic               [   ADDR_W-1:0] error_addr;

  // A0 and A1
  cws_lsu_agu u_agu (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_req_valid),
      .o_req_ready      (o_req_ready),
      .i_req            (i_req),
      .i_req_operands   (i_req_operands),
      .i_pmt_free_valid (pmt_free_valid),
      .i_pmt_free_entry (pmt_free_entry),
      .o_pmt_alloc_valid(alloc_valid),
      .o_pmt_header     (alloc_header),
      .o_pmt_init_valid (init_valid),
      .o_pmt_init       (init),
      .o_uop_valid      (uop_valid),
      .i_uop_ready      (uop_ready),
      .o_uop            (uop)
  );

  // A2, one split per space
  // An unknown opcode goes wherever its shared bit points and leaves at
  // once, since none of its lanes accesses memory.
  assign global_uop_valid = uop_valid && !uop.op.shared;
  assign shared_uop_valid = uop_valid && uop.op.shared;
  assign uop_ready = uop.op.shared ? shared_uop_ready : global_uop_ready;

  cws_lsu_coalesce u_coalesce (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (global_uop_valid),
      .o_uop_ready   (global_uop_ready),
      .i_uop         (uop),
      .o_done_valid  (global_done_valid),
      .o_done_entry  (global_done_entry),
      .o_access_valid(access_valid),
      .i_access_ready(access_ready),
      .o_access      (access)
  );

  cws_lsu_shared u_shared (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (shared_uop_valid),
      .o_uop_ready   (shared_uop_ready),
      .i_uop         (uop),
      .o_done_valid  (shared_done_valid),
      .o_done_entry  (shared_done_entry),
      .o_result_valid(shared_valid),
      .o_result      (shared_result),
      .o_replay      (shared_replay)
  );

  // A3 to A5, global
  cws_lsu_l1 u_l1 (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_l1_enable        (l1_enable),
      .i_invalidate       (invalidate),
      .i_access_valid     (access_valid),
      .o_access_ready     (access_ready),
      .i_access           (access),
      .o_memq_capture     (memq_capture),
      .o_memq_push        (memq_push),
      .o_memq_req         (memq_req),
      .i_memq_room        (memq_room),
      .i_fill_valid       (fill_valid),
      .i_fill_mshr        (fill_mshr),
      .i_fill_error       (fill_error),
      .i_fill_data        (fill_data),
      .o_fill_room        (fill_room),
      .o_pass_valid       (pass_valid),
      .o_pass             (pass),
      .o_line_next_valid  (line_next_valid),
      .o_line_next_entry  (line_next_entry),
      .o_line_valid       (line_valid),
      .o_line             (line),
      .o_line_data        (line_data),
      .o_event_line_access(event_line_access),
      .o_event_hit        (event_hit),
      .o_event_miss       (event_miss),
      .o_event_merge      (event_merge),
      .o_event_mshr_full  (event_mshr_full),
      .o_event_mem_stall  (event_mem_stall)
  );

  cws_lsu_memq u_memq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_capture       (memq_capture),
      .i_push          (memq_push),
      .i_push_req      (memq_req),
      .o_room          (memq_room),
      .o_mem_req_valid (o_mem_req_valid),
      .i_mem_req_ready (i_mem_req_ready),
      .o_mem_req       (o_mem_req),
      .i_mem_resp_valid(i_mem_resp_valid),
      .o_mem_resp_ready(o_mem_resp_ready),
      .i_mem_resp      (i_mem_resp),
      .i_fill_room     (fill_room),
      .o_fill_valid    (fill_valid),
      .o_fill_mshr     (fill_mshr),
      .o_fill_error    (fill_error),
      .o_fill_data     (fill_data),
      .o_ack_valid     (ack_valid),
      .o_ack_entry     (ack_entry),
      .o_ack_error     (ack_error)
  );

  // PMT and result port
  cws_lsu_pmt u_pmt (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_free_valid       (pmt_free_valid),
      .o_free_entry       (pmt_free_entry),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_header     (alloc_header),
      .i_init_valid       (init_valid),
      .i_init             (init),
      .i_global_done_valid(global_done_valid),
      .i_global_done_entry(global_done_entry),
      .i_shared_done_valid(shared_done_valid),
      .i_shared_done_entry(shared_done_entry),
      .i_pass_valid       (pass_valid),
      .i_pass             (pass),
      .i_line_next_valid  (line_next_valid),
      .i_line_next_entry  (line_next_entry),
      .i_line_valid       (line_valid),
      .i_line             (line),
      .i_line_data        (line_data),
      .i_shared_valid     (shared_valid),
      .i_shared           (shared_result),
      .i_ack_valid        (ack_valid),
      .i_ack_entry        (ack_entry),
      .i_ack_error        (ack_error),
      .o_result_valid     (o_result_valid),
      .i_result_ready     (i_result_ready),
      .o_result           (o_result),
      .o_result_data      (o_result_data),
      .o_error_valid      (o_error_valid),
      .o_error            (o_error),
      .o_error_lane       (error_lane),
      .o_error_addr       (error_addr)
  );

  // Registers
  cws_lsu_apb_regs #(
      .COUNTER_W(COUNTER_W)
  ) u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_psel               (i_psel),
      .i_penable            (i_penable),
      .i_pwrite             (i_pwrite),
      .i_paddr              (i_paddr),
      .i_pwdata             (i_pwdata),
      .i_pstrb              (i_pstrb),
      .i_pprot              (i_pprot),
      .o_pready             (o_pready),
      .o_prdata             (o_prdata),
      .o_pslverr            (o_pslverr),
      .o_l1_enable          (l1_enable),
      .o_invalidate         (invalidate),
      .i_event_uop          (alloc_valid),
      .i_event_line_access  (event_line_access),
      .i_event_hit          (event_hit),
      .i_event_miss         (event_miss),
      .i_event_merge        (event_merge),
      .i_event_mshr_full    (event_mshr_full),
      .i_event_mem_stall    (event_mem_stall),
      .i_event_shared_replay(shared_replay),
      .i_error_valid        (o_error_valid),
      .i_error_warp         (o_error.warp),
      .i_error_pc           (o_error.pc),
      .i_error_lane         (error_lane),
      .i_error_addr         (error_addr),
      .i_error_cause        (o_error.cause)
  );

  // Assertions
`ifndef SYNTHESIS
  a_req_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_req_ready)
  else $error("cws_lsu: request ready high in reset");

  a_resp_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_mem_resp_ready)
  else $error("cws_lsu: response ready high in reset");

  a_error_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_error_valid)
  else $error("cws_lsu: error event in reset");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid && !o_req_ready) |=> i_req_valid)
  else $error("cws_lsu: micro-op withdrawn before it was taken");

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && !i_result_ready) |=> (o_result_valid && $stable(
      o_result
  ) && $stable(
      o_result_data
  )))
  else $error("cws_lsu: result changed or withdrawn before it was taken");

  a_mem_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mem_req_valid && !i_mem_req_ready) |=> (o_mem_req_valid && $stable(
      o_mem_req
  )))
  else $error("cws_lsu: memory request changed or withdrawn before it was taken");

  a_error_with_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_error_valid |-> (o_result_valid && i_result_ready))
  else $error("cws_lsu: error event without a result taken");

  a_one_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(global_uop_ready && shared_uop_ready))
  else $error("cws_lsu: both splits took the micro-op");
`endif

endmodule
