// Load-store unit fills: a fill that is stale, a bypass or failed, or that
// passes the lookup with the L1 disabled, installs nothing, and no valid line
// is older than a store that has passed the lookup

module cws_lsu_fill_props
  import cws_lsu_pkg::*;
(
    input logic                                                                      i_clk,
    input logic                                                                      i_rst_n,
    // Configuration
    input logic                                                                      i_l1_enable,
    input logic                                                                      i_invalidate,
    // A3 outcome
    input logic                                                                      allocate,
    input logic                                                                      store,
    input logic             [                MSHR_W-1:0]                             free_mshr,
    input lsu_line_access_t                                                          i_access,
    input logic                                                                      fill_active,
    input logic                                                                      fill_first,
    input logic             [                MSHR_W-1:0]                             fill_mshr,
    // Read responses taken
    input logic                                                                      i_resp_take,
    input mem_resp_t                                                                 i_resp,
    // Tags and valid bits
    input logic             [               L1_SETS-1:0][    L1_WAYS-1:0]            valid_r,
    input logic             [               L1_SETS-1:0][    L1_WAYS-1:0][TAG_W-1:0] tag_r,
    // MSHRs and fill buffer
    input logic             [             NUM_MSHRS-1:0]                             mshr_live_r,
    input logic             [             NUM_MSHRS-1:0]                             mshr_stale_r,
    input logic             [             NUM_MSHRS-1:0]                             mshr_bypass_r,
    input logic             [             NUM_MSHRS-1:0][LINE_ADDR_W-1:0]            mshr_line_r,
    input logic             [          FILL_ENTRIES-1:0][     MSHR_W-1:0]            fill_mshr_r,
    input logic             [          FILL_ENTRIES-1:0]                             fill_error_r,
    input logic             [          FILL_ENTRIES-1:0][LINE_ADDR_W-1:0]            fill_line_r,
    input logic             [  $clog2(FILL_ENTRIES)-1:0]                             fill_head_r,
    input logic             [$clog2(FILL_ENTRIES+1)-1:0]                             fill_count_r
);

  // Each MSHR's line and what befell it since its allocation
  // Stale covers a store to the line, an invalidate and a bypass load, old
  // only a store to the line. Error is the flag of the MSHR's read
  // response.
  logic [NUM_MSHRS-1:0][LINE_ADDR_W-1:0] line_r;
  logic [NUM_MSHRS-1:0]                  stale_r;
  logic [NUM_MSHRS-1:0]                  bypass_r;
  logic [NUM_MSHRS-1:0]                  error_r;
  logic [NUM_MSHRS-1:0]                  old_r;

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (allocate && (free_mshr == MSHR_W'(m))) begin
        line_r[m]   <= i_access.line;
        stale_r[m]  <= i_access.op.bypass || i_invalidate;
        bypass_r[m] <= i_access.op.bypass;
        error_r[m]  <= 1'b0;
        old_r[m]    <= 1'b0;
      end else begin
        if ((store && (i_access.line == line_r[m])) || i_invalidate) begin
          stale_r[m] <= 1'b1;
        end
        if (store && (i_access.line == line_r[m])) begin
          old_r[m] <= 1'b1;
        end
        if (i_resp_take && !i_resp.write && (i_resp.id == MEM_ID_W'(m))) begin
          error_r[m] <= i_resp.error;
        end
      end
    end
  end

  // Fill at the lookup, and the lines it may install
  logic                   fill_may_install;
  logic [LINE_ADDR_W-1:0] fill_line;
  logic                   may_install_r;
  logic                   fill_old_r;
  logic [LINE_ADDR_W-1:0] install_line_r;

  assign fill_line = line_r[fill_mshr];
  assign fill_may_install = fill_active && fill_first && !stale_r[fill_mshr]
      && !bypass_r[fill_mshr] && !error_r[fill_mshr] && i_l1_enable && !i_invalidate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      may_install_r <= 1'b0;
    end else begin
      may_install_r <= fill_may_install;
    end
    fill_old_r     <= old_r[fill_mshr];
    install_line_r <= fill_line;
  end

  // Lines that became valid since the cycle before
  logic [L1_SETS-1:0][L1_WAYS-1:0]            valid_past_r;
  logic [L1_SETS-1:0][L1_WAYS-1:0][TAG_W-1:0] tag_past_r;
  logic [L1_SETS-1:0][L1_WAYS-1:0]            installed;
  logic [L1_SETS-1:0][L1_WAYS-1:0]            install_ok;

  always_ff @(posedge i_clk) begin
    valid_past_r <= valid_r;
    tag_past_r   <= tag_r;
  end

  always_comb begin
    for (int s = 0; s < L1_SETS; s++) begin
      for (int w = 0; w < L1_WAYS; w++) begin
        installed[s][w] = valid_r[s][w] && (!valid_past_r[s][w] || (tag_r[s][w] != tag_past_r[s][w]));
        install_ok[s][w] = may_install_r && (install_line_r[SET_W-1:0] == SET_W'(s))
            && (tag_r[s][w] == install_line_r[LINE_ADDR_W-1:SET_W]);
      end
    end
  end

  // Ways whose line was read after the last store to it passed the lookup
  logic [L1_SETS-1:0][L1_WAYS-1:0] fresh;
  logic [L1_SETS-1:0][L1_WAYS-1:0] fresh_r;
  logic [L1_SETS-1:0][L1_WAYS-1:0] stored;

  always_comb begin
    for (int s = 0; s < L1_SETS; s++) begin
      for (int w = 0; w < L1_WAYS; w++) begin
        fresh[s][w] = installed[s][w] ? !fill_old_r : fresh_r[s][w];
        stored[s][w] = store && valid_r[s][w] && (i_access.line[SET_W-1:0] == SET_W'(s))
            && (tag_r[s][w] == i_access.line[LINE_ADDR_W-1:SET_W]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else begin
      fresh_r <= fresh & ~stored;
    end
  end

  for (genvar s = 0; s < L1_SETS; s++) begin : g_set
    for (genvar w = 0; w < L1_WAYS; w++) begin : g_way
      // A line becomes valid only by the install of a fill that may install
      p_install :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !installed[s][w] || install_ok[s][w]);

      // A valid line is never older than a store to it that passed the
      // lookup
      p_fresh :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !valid_r[s][w] || fresh[s][w]);
    end
  end

  // Strengthening invariants
  // A live MSHR's record and every fill waiting in the fill buffer agree
  // with the history above, and no set holds a line twice.
  localparam int FILL_COUNT_W = $clog2(FILL_ENTRIES + 1);

  logic mshr_ok;
  logic buffer_ok;
  logic [L1_SETS-1:0] once_ok;

  always_comb begin
    mshr_ok = 1'b1;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (mshr_live_r[m] && ((line_r[m] != mshr_line_r[m]) || (stale_r[m] != mshr_stale_r[m])
          || (bypass_r[m] != mshr_bypass_r[m]))) begin
        mshr_ok = 1'b0;
      end
      if (mshr_live_r[m] && old_r[m] && !stale_r[m]) begin
        mshr_ok = 1'b0;
      end
    end
    buffer_ok = 1'b1;
    for (int j = 0; j < FILL_ENTRIES; j++) begin
      if ((FILL_COUNT_W'((j + FILL_ENTRIES - int'(fill_head_r)) % FILL_ENTRIES) < fill_count_r)
          && ((fill_error_r[j] != error_r[fill_mshr_r[j]])
              || (fill_line_r[j] != mshr_line_r[fill_mshr_r[j]]))) begin
        buffer_ok = 1'b0;
      end
    end
    for (int s = 0; s < L1_SETS; s++) begin
      once_ok[s] = 1'b1;
      for (int w = 0; w < L1_WAYS; w++) begin
        for (int v = w + 1; v < L1_WAYS; v++) begin
          if (valid_r[s][w] && valid_r[s][v] && (tag_r[s][w] == tag_r[s][v])) begin
            once_ok[s] = 1'b0;
          end
        end
      end
    end
  end

  p_mshr_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_ok);

  p_fill_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buffer_ok);

  p_line_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) once_ok == '1);

`ifdef CWS_LSU_PROOF_COVER
  // Each reason to drop a fill reaches the lookup, an install lands beside
  // a valid line of its set, and a store clears a valid line
  logic fill_lookup;
  logic set_held;

  assign fill_lookup = fill_active && fill_first;
  assign set_held = (valid_past_r[install_line_r[SET_W-1:0]] != '0);

  c_fill_stale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_lookup && stale_r[fill_mshr] && !bypass_r[fill_mshr]);

  c_fill_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_lookup && bypass_r[fill_mshr]);

  c_fill_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_lookup && error_r[fill_mshr]);

  c_fill_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_lookup && !i_l1_enable);

  c_install_beside :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) may_install_r && set_held && (installed != '0));

  c_store_clears :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stored != '0);
`endif

endmodule
