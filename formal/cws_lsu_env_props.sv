// Load-store unit proof harness: the unit on free inputs under the input
// rules of its specification, with one proof's checks picked by a define

module cws_lsu_env_props
  import cws_pkg::APB_ADDR_W;
  import cws_pkg::APB_DATA_W;
  import cws_pkg::WARP_W;
  import cws_pkg::REG_W;
  import cws_pkg::NUM_LANES;
  import cws_pkg::disp_t;
  import cws_pkg::operands_t;
  import cws_pkg::row_data_t;
  import cws_pkg::vres_t;
  import cws_lsu_pkg::*;
(
    input logic                       i_clk,
    // Request and result ports
    input logic                       i_req_valid,
    input disp_t                      i_req,
    input operands_t                  i_req_operands,
    input logic                       i_result_ready,
    // Memory side
    input logic                       i_mem_req_ready,
    input logic                       i_mem_resp_valid,
    input mem_resp_t                  i_mem_resp,
    // APB4
    input logic                       i_psel,
    input logic                       i_penable,
    input logic                       i_pwrite,
    input logic      [APB_ADDR_W-1:0] i_paddr,
    input logic      [APB_DATA_W-1:0] i_pwdata,
    input logic      [           3:0] i_pstrb,
    input logic      [           2:0] i_pprot,
    // Tracked warp and destination, fixed for the run
    input logic      [    WARP_W-1:0] i_track_warp,
    input logic      [     REG_W-1:0] i_track_dst
);

  localparam int WRITES_W = $clog2(NUM_LANES + 1);

  // Reset in the first cycle only
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Unit
  logic                        req_ready;
  logic                        result_valid;
  vres_t                       result;
  row_data_t                   result_data;
  logic                        mem_req_valid;
  mem_req_t                    mem_req;
  logic                        mem_resp_ready;
  logic                        error_valid;
  lsu_error_t                  error;
  logic                        pready;
  logic       [APB_DATA_W-1:0] prdata;
  logic                        pslverr;

  cws_lsu u_lsu (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (req_ready),
      .i_req           (i_req),
      .i_req_operands  (i_req_operands),
      .o_result_valid  (result_valid),
      .i_result_ready  (i_result_ready),
      .o_result        (result),
      .o_result_data   (result_data),
      .o_mem_req_valid (mem_req_valid),
      .i_mem_req_ready (i_mem_req_ready),
      .o_mem_req       (mem_req),
      .i_mem_resp_valid(i_mem_resp_valid),
      .o_mem_resp_ready(mem_resp_ready),
      .i_mem_resp      (i_mem_resp),
      .o_error_valid   (error_valid),
      .o_error         (error),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr)
  );

  // Handshakes
  logic accept;
  logic take;
  logic mem_req_take;
  logic mem_resp_take;

  assign accept = i_req_valid && req_ready;
  assign take = result_valid && i_result_ready && rst_n;
  assign mem_req_take = mem_req_valid && i_mem_req_ready;
  assign mem_resp_take = i_mem_resp_valid && mem_resp_ready;

  // Memory side's open requests
  // A read id has at most one read open, and a write id counts the writes
  // of its store that wait for an acknowledge.
  logic [  NUM_MSHRS-1:0]               read_open_r;
  logic [PMT_ENTRIES-1:0][WRITES_W-1:0] write_open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      read_open_r  <= '0;
      write_open_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (mem_resp_take && !i_mem_resp.write && (int'(i_mem_resp.id) == m)) begin
          read_open_r[m] <= 1'b0;
        end else if (mem_req_take && !mem_req.write && (int'(mem_req.id) == m)) begin
          read_open_r[m] <= 1'b1;
        end
      end
      for (int e = 0; e < PMT_ENTRIES; e++) begin
        write_open_r[e] <= write_open_r[e]
            + WRITES_W'(mem_req_take && mem_req.write && (int'(mem_req.id) == e))
            - WRITES_W'(mem_resp_take && i_mem_resp.write && (int'(i_mem_resp.id) == e));
      end
    end
  end

  // Held offers and phases
  logic                       req_hold_r;
  disp_t                      req_r;
  operands_t                  operands_r;
  logic                       resp_hold_r;
  mem_resp_t                  resp_r;
  logic                       apb_setup_r;
  logic                       pwrite_r;
  logic      [APB_ADDR_W-1:0] paddr_r;
  logic      [APB_DATA_W-1:0] pwdata_r;
  logic      [           3:0] pstrb_r;
  logic      [    WARP_W-1:0] track_warp_r;
  logic      [     REG_W-1:0] track_dst_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      req_hold_r  <= 1'b0;
      resp_hold_r <= 1'b0;
      apb_setup_r <= 1'b0;
    end else begin
      req_hold_r  <= i_req_valid && !req_ready;
      resp_hold_r <= i_mem_resp_valid && !mem_resp_ready;
      apb_setup_r <= i_psel && !i_penable;
    end
    req_r        <= i_req;
    operands_r   <= i_req_operands;
    resp_r       <= i_mem_resp;
    pwrite_r     <= i_pwrite;
    paddr_r      <= i_paddr;
    pwdata_r     <= i_pwdata;
    pstrb_r      <= i_pstrb;
    track_warp_r <= i_track_warp;
    track_dst_r  <= i_track_dst;
  end

  // Input rules
  // The issue stage keeps an offered micro-op until it is taken. The memory
  // side answers only a request it took in an earlier cycle, keeps an
  // offered response until it is taken, and is quiet in reset. APB accesses
  // are a setup phase followed by one access phase, since PREADY is high
  // outside reset.
  always_comb begin
    if (!init_r) begin
      assume (i_track_warp == track_warp_r);
      assume (i_track_dst == track_dst_r);
    end
    if (!rst_n) begin
      assume (!i_result_ready);
      assume (!i_mem_req_ready);
      assume (!i_mem_resp_valid);
      assume (!i_psel);
    end
    if (req_hold_r) begin
      assume (i_req_valid && (i_req == req_r) && (i_req_operands == operands_r));
    end
    if (resp_hold_r) begin
      assume (i_mem_resp_valid && (i_mem_resp == resp_r));
    end
    if (i_mem_resp_valid && !i_mem_resp.write) begin
      assume ((int'(i_mem_resp.id) < NUM_MSHRS) && read_open_r[i_mem_resp.id]);
    end
    if (i_mem_resp_valid && i_mem_resp.write) begin
      assume ((int'(i_mem_resp.id) < PMT_ENTRIES) && (write_open_r[i_mem_resp.id] != '0));
    end
    if (i_penable) begin
      assume (i_psel);
    end
    assume ((i_psel && i_penable) == apb_setup_r);
    if (apb_setup_r) begin
      assume ((i_pwrite == pwrite_r) && (i_paddr == paddr_r) && (i_pwdata == pwdata_r)
              && (i_pstrb == pstrb_r));
    end
  end

`ifdef CWS_LSU_PROOF_RESULTS
  cws_lsu_results_props u_results (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_accept    (accept),
      .i_req       (i_req),
      .i_take      (take),
      .i_result    (result),
      .i_track_warp(i_track_warp),
      .i_track_dst (i_track_dst),
      .busy_r      (u_lsu.u_pmt.busy_r),
      .queued_r    (u_lsu.u_pmt.queued_r),
      .header_r    (u_lsu.u_pmt.header_r),
      .fifo_r      (u_lsu.u_pmt.fifo_r),
      .fifo_head_r (u_lsu.u_pmt.fifo_head_r),
      .fifo_tail_r (u_lsu.u_pmt.fifo_tail_r),
      .fifo_count_r(u_lsu.u_pmt.fifo_count_r)
  );
`endif

`ifdef CWS_LSU_PROOF_MSHR
  // The fill proof rests on the MSHR proof's invariants too
  cws_lsu_mshr_props u_mshr (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .allocate         (u_lsu.u_l1.allocate),
      .merge            (u_lsu.u_l1.merge),
      .free_mshr        (u_lsu.u_l1.free_mshr),
      .open_mshr        (u_lsu.u_l1.open_mshr),
      .i_access         (u_lsu.u_l1.i_access),
      .fill_active      (u_lsu.u_l1.fill_active),
      .fill_first       (u_lsu.u_l1.fill_first),
      .fill_mshr        (u_lsu.u_l1.fill_mshr),
      .a5_valid_r       (u_lsu.u_l1.a5_valid_r),
      .a5_fill_r        (u_lsu.u_l1.a5_fill_r),
      .a5_mshr_r        (u_lsu.u_l1.a5_mshr_r),
      .a5_result_r      (u_lsu.u_l1.a5_result_r),
      .mshr_live_r      (u_lsu.u_l1.mshr_live_r),
      .mshr_stale_r     (u_lsu.u_l1.mshr_stale_r),
      .mshr_bypass_r    (u_lsu.u_l1.mshr_bypass_r),
      .mshr_closed_r    (u_lsu.u_l1.mshr_closed_r),
      .mshr_line_r      (u_lsu.u_l1.mshr_line_r),
      .mshr_count_r     (u_lsu.u_l1.mshr_count_r),
      .mshr_target_r    (u_lsu.u_l1.mshr_target_r),
      .fill_mshr_r      (u_lsu.u_l1.fill_mshr_r),
      .fill_head_r      (u_lsu.u_l1.fill_head_r),
      .fill_tail_r      (u_lsu.u_l1.fill_tail_r),
      .fill_count_r     (u_lsu.u_l1.fill_count_r),
      .fill_sent_r      (u_lsu.u_l1.fill_sent_r),
      .fill_target_entry(u_lsu.u_l1.a4_nxt.result.entry),
      .fill_target_lanes(u_lsu.u_l1.a4_nxt.result.lanes),
      .a4_valid_r       (u_lsu.u_l1.a4_valid_r),
      .a4_fill          (u_lsu.u_l1.a4_r.fill),
      .a4_last          (u_lsu.u_l1.a4_r.last),
      .a4_mshr          (u_lsu.u_l1.a4_r.mshr),
      .a4_result        (u_lsu.u_l1.a4_r.result),
      .a5_last_r        (u_lsu.u_l1.a5_last_r),
      .memq_entry_r     (u_lsu.u_memq.entry_r),
      .memq_head_r      (u_lsu.u_memq.head_r),
      .memq_tail_r      (u_lsu.u_memq.tail_r),
      .memq_count_r     (u_lsu.u_memq.count_r),
      .read_open_r      (read_open_r),
      .busy_r           (u_lsu.u_pmt.busy_r),
      .pending_r        (u_lsu.u_pmt.pending_r)
  );
`endif

`ifdef CWS_LSU_PROOF_FILL
  cws_lsu_fill_props u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_l1_enable  (u_lsu.u_l1.i_l1_enable),
      .i_invalidate (u_lsu.u_l1.i_invalidate),
      .allocate     (u_lsu.u_l1.allocate),
      .store        (u_lsu.u_l1.store),
      .free_mshr    (u_lsu.u_l1.free_mshr),
      .i_access     (u_lsu.u_l1.i_access),
      .fill_active  (u_lsu.u_l1.fill_active),
      .fill_first   (u_lsu.u_l1.fill_first),
      .fill_mshr    (u_lsu.u_l1.fill_mshr),
      .i_resp_take  (mem_resp_take),
      .i_resp       (i_mem_resp),
      .valid_r      (u_lsu.u_l1.valid_r),
      .tag_r        (u_lsu.u_l1.tag_r),
      .mshr_live_r  (u_lsu.u_l1.mshr_live_r),
      .mshr_stale_r (u_lsu.u_l1.mshr_stale_r),
      .mshr_bypass_r(u_lsu.u_l1.mshr_bypass_r),
      .mshr_line_r  (u_lsu.u_l1.mshr_line_r),
      .fill_mshr_r  (u_lsu.u_l1.fill_mshr_r),
      .fill_error_r (u_lsu.u_l1.fill_error_r),
      .fill_line_r  (u_lsu.u_l1.fill_line_r),
      .fill_head_r  (u_lsu.u_l1.fill_head_r),
      .fill_count_r (u_lsu.u_l1.fill_count_r)
  );
`endif

endmodule
