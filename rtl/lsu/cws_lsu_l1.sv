// Load-store unit L1 data cache, MSHRs and fill buffer (A3 to A5)
//
// A3 looks up one global line access per cycle: a load hits, merges into the
// open MSHR of its line, or allocates an MSHR and queues a read, and a store
// queues its write, invalidates its line and marks the line's MSHRs stale.
// A fill from the fill buffer takes A3 ahead of any access, one cycle per
// target, and its first cycle closes the MSHR and installs a good line. A4
// reads or writes the data row, and A5 hands the line to the PMT.

module cws_lsu_l1
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // Configuration from the registers
    input  logic                             i_l1_enable,
    input  logic                             i_invalidate,
    // Line access from the A2/A3 skid buffer
    input  logic                             i_access_valid,
    output logic                             o_access_ready,
    input  lsu_line_access_t                 i_access,
    // Memory request queue
    output logic                             o_memq_capture,
    output logic                             o_memq_push,
    output mem_req_t                         o_memq_req,
    input  logic                             i_memq_room,
    // Fill from the response decode
    input  logic                             i_fill_valid,
    input  logic             [   MSHR_W-1:0] i_fill_mshr,
    input  logic                             i_fill_error,
    input  logic             [LINE_BITS-1:0] i_fill_data,
    output logic                             o_fill_room,
    // Access that passed A3, toward the PMT
    output logic                             o_pass_valid,
    output lsu_pass_t                        o_pass,
    // Line toward A5's extract in the PMT, announced from A4
    output logic                             o_line_next_valid,
    output logic             [    PMT_W-1:0] o_line_next_entry,
    output logic                             o_line_valid,
    output lsu_line_result_t                 o_line,
    output logic             [LINE_BITS-1:0] o_line_data,
    // Counter events
    output logic                             o_event_line_access,
    output logic                             o_event_hit,
    output logic                             o_event_miss,
    output logic                             o_event_merge,
    output logic                             o_event_mshr_full,
    output logic                             o_event_mem_stall
);

  localparam int PLRU_W = L1_WAYS - 1;
  localparam int COUNT_W = $clog2(MSHR_TARGETS + 1);
  localparam int FILL_PTR_W = (FILL_ENTRIES > 1) ? $clog2(FILL_ENTRIES) : 1;
  localparam int FILL_COUNT_W = $clog2(FILL_ENTRIES + 1);
  localparam logic [FILL_PTR_W-1:0] FILL_LAST = FILL_PTR_W'(FILL_ENTRIES - 1);

  // Tree pseudo-LRU over the ways of a set. Node n (1 is the root, the
  // children of n are 2n and 2n+1) is kept in bit n-1, and a node of 0
  // sends the victim search to its lower half.
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] nodes);
    logic [WAY_W:0] node;
    node = (WAY_W + 1)'(1);
    for (int level = 0; level < WAY_W; level++) begin
      node = {node[WAY_W-1:0], nodes[WAY_W'(node-1'b1)]};
    end
    return node[WAY_W-1:0];
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] nodes, logic [WAY_W-1:0] way);
    logic [WAY_W:0] node;
    logic [PLRU_W-1:0] touched;
    touched = nodes;
    node = {1'b1, way};
    for (int level = 0; level < WAY_W; level++) begin
      // Point the parent away from the half just used
      touched[WAY_W'((node>>1)-1'b1)] = !node[0];
      node = node >> 1;
    end
    return touched;
  endfunction

  // A4 and A5 slot: a hit, or one target of a fill
  typedef struct packed {
    logic                  fill;
    logic                  install;
    logic                  last;
    logic [FILL_PTR_W-1:0] slot;
    logic [MSHR_W-1:0]     mshr;
    logic [L1_ROW_W-1:0]   row;
    lsu_line_result_t      result;
  } slot_t;

  // Tags, valid bits and replacement state
  logic             [     L1_SETS-1:0][     L1_WAYS-1:0]            valid_r;
  logic             [     L1_SETS-1:0][     L1_WAYS-1:0][TAG_W-1:0] tag_r;
  logic             [     L1_SETS-1:0][      PLRU_W-1:0]            plru_r;

  // MSHRs
  logic             [   NUM_MSHRS-1:0]                              mshr_live_r;
  logic             [   NUM_MSHRS-1:0]                              mshr_stale_r;
  logic             [   NUM_MSHRS-1:0]                              mshr_bypass_r;
  logic             [   NUM_MSHRS-1:0]                              mshr_closed_r;
  logic             [   NUM_MSHRS-1:0][ LINE_ADDR_W-1:0]            mshr_line_r;
  logic             [   NUM_MSHRS-1:0][     COUNT_W-1:0]            mshr_count_r;
  lsu_target_t      [   NUM_MSHRS-1:0][MSHR_TARGETS-1:0]            mshr_target_r;

  // Fill buffer
  logic             [FILL_ENTRIES-1:0][      MSHR_W-1:0]            fill_mshr_r;
  logic             [FILL_ENTRIES-1:0]                              fill_error_r;
  logic             [FILL_ENTRIES-1:0][   LINE_BITS-1:0]            fill_data_r;
  logic             [FILL_ENTRIES-1:0][ LINE_ADDR_W-1:0]            fill_line_r;
  logic             [  FILL_PTR_W-1:0]                              fill_head_r;
  logic             [  FILL_PTR_W-1:0]                              fill_tail_r;
  logic             [FILL_COUNT_W-1:0]                              fill_count_r;
  logic             [    TARGET_W-1:0]                              fill_sent_r;

  // A3 lookup
  logic                                                             fill_active;
  logic             [      MSHR_W-1:0]                              fill_mshr;
  logic                                                             fill_first;
  logic                                                             fill_last;
  logic                                                             fill_install;
  logic             [ LINE_ADDR_W-1:0]                              fill_line;
  logic             [       SET_W-1:0]                              fill_set;
  logic             [       SET_W-1:0]                              access_set;
  logic             [       TAG_W-1:0]                              fill_tag;
  logic             [       TAG_W-1:0]                              access_tag;
  logic             [     L1_WAYS-1:0]                              way_match;
  logic             [     L1_WAYS-1:0]                              fill_way_match;
  logic             [       WAY_W-1:0]                              match_way;
  logic             [       WAY_W-1:0]                              fill_match_way;
  logic                                                             present;
  logic                                                             fill_present;
  logic             [     L1_WAYS-1:0]                              set_valid;
  logic             [     L1_WAYS-1:0]                              first_invalid;
  logic             [       WAY_W-1:0]                              invalid_way;
  logic             [       WAY_W-1:0]                              install_way;

  // A3 access decision
  logic                                                             access_seen;
  logic                                                             is_store;
  logic                                                             is_bypass;
  logic             [   NUM_MSHRS-1:0]                              mshr_match;
  logic             [   NUM_MSHRS-1:0]                              mshr_open;
  logic             [   NUM_MSHRS-1:0]                              mshr_full;
  logic                                                             open_found;
  logic                                                             open_full;
  logic             [      MSHR_W-1:0]                              open_mshr;
  logic             [   NUM_MSHRS-1:0]                              mshr_free_first;
  logic                                                             free_found;
  logic             [      MSHR_W-1:0]                              free_mshr;
  logic                                                             hit;
  logic                                                             merge;
  logic                                                             allocate;
  logic                                                             store;
  logic                                                             wait_mshr;
  logic                                                             wait_memq;
  logic                                                             accept;

  // A4 and A5
  logic                                                             a4_valid_r;
  slot_t                                                            a4_r;
  slot_t                                                            a4_nxt;
  logic             [   LINE_BITS-1:0]                              a4_data;
  logic                                                             a5_valid_r;
  logic                                                             a5_fill_r;
  logic                                                             a5_last_r;
  logic             [      MSHR_W-1:0]                              a5_mshr_r;
  lsu_line_result_t                                                 a5_result_r;
  logic             [   LINE_BITS-1:0]                              a5_data_r;
  logic                                                             ram_enable;
  logic             [   LINE_BITS-1:0]                              ram_rdata;
  logic                                                             mshr_release;
  logic                                                             touch;
  logic             [       SET_W-1:0]                              touch_set;
  logic             [       WAY_W-1:0]                              touch_way;

  // A3 lookup
  // The access and the fill waiting at the head of the fill buffer each
  // have their own tag compare. A fill's line is registered in the fill
  // buffer, so neither compare waits on the other, and the tag and valid
  // writes of an install never see the access's line.
  assign fill_active = (fill_count_r != '0);
  assign fill_mshr = fill_mshr_r[fill_head_r];
  assign fill_first = (fill_sent_r == '0);
  assign fill_last = (COUNT_W'(fill_sent_r) + COUNT_W'(1) == mshr_count_r[fill_mshr]);
  assign fill_line = fill_line_r[fill_head_r];
  assign fill_set = fill_line[SET_W-1:0];
  assign fill_tag = fill_line[LINE_ADDR_W-1:SET_W];
  assign access_set = i_access.line[SET_W-1:0];
  assign access_tag = i_access.line[LINE_ADDR_W-1:SET_W];

  always_comb begin
    match_way = '0;
    fill_match_way = '0;
    for (int w = 0; w < L1_WAYS; w++) begin
      way_match[w] = valid_r[access_set][w] && (tag_r[access_set][w] == access_tag);
      fill_way_match[w] = valid_r[fill_set][w] && (tag_r[fill_set][w] == fill_tag);
      match_way = match_way | (WAY_W'(w) & {WAY_W{way_match[w]}});
      fill_match_way = fill_match_way | (WAY_W'(w) & {WAY_W{fill_way_match[w]}});
    end
  end

  assign present = (way_match != '0);
  assign fill_present = (fill_way_match != '0);
  assign set_valid = valid_r[fill_set];
  assign first_invalid = ~set_valid & (set_valid + 1'b1);

  always_comb begin
    invalid_way = '0;
    for (int w = 0; w < L1_WAYS; w++) begin
      invalid_way = invalid_way | (WAY_W'(w) & {WAY_W{first_invalid[w]}});
    end
  end

  // Install way: the line's own copy, else the first invalid way, else the
  // pseudo-LRU victim
  always_comb begin
    if (fill_present) begin
      install_way = fill_match_way;
    end else if (set_valid != '1) begin
      install_way = invalid_way;
    end else begin
      install_way = plru_victim(plru_r[fill_set]);
    end
  end

  // A fill installs only a live, non-bypass line read without error while
  // the L1 is enabled. An invalidate in the same cycle clears it again below.
  assign fill_install = fill_active && fill_first && !mshr_stale_r[fill_mshr]
      && !mshr_bypass_r[fill_mshr] && !fill_error_r[fill_head_r] && i_l1_enable;

  // A3 access decision
  assign access_seen = i_access_valid && !fill_active;
  assign is_store = i_access.op.store;
  assign is_bypass = i_access.op.bypass;

  always_comb begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      mshr_match[m] = mshr_live_r[m] && (mshr_line_r[m] == i_access.line);
      mshr_open[m]  = mshr_match[m] && !mshr_stale_r[m] && !mshr_bypass_r[m] && !mshr_closed_r[m];
      mshr_full[m]  = (mshr_count_r[m] == COUNT_W'(MSHR_TARGETS));
    end
  end

  // At most one MSHR is open for a line, so the OR of the matches is its
  // number.
  always_comb begin
    open_mshr = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      open_mshr = open_mshr | (MSHR_W'(m) & {MSHR_W{mshr_open[m]}});
    end
  end

  assign open_found = (mshr_open != '0);
  assign open_full = ((mshr_open & mshr_full) != '0);

  // Lowest free MSHR, from registered state only
  assign mshr_free_first = ~mshr_live_r & (mshr_live_r + 1'b1);
  assign free_found = (mshr_live_r != '1);

  always_comb begin
    free_mshr = '0;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      free_mshr = free_mshr | (MSHR_W'(m) & {MSHR_W{mshr_free_first[m]}});
    end
  end

  // Outcome. A load waiting for an MSHR is not counted as waiting for the
  // queue, and a load whose open MSHR is full never opens a second one.
  always_comb begin
    hit = 1'b0;
    merge = 1'b0;
    allocate = 1'b0;
    store = 1'b0;
    wait_mshr = 1'b0;
    wait_memq = 1'b0;
    if (access_seen) begin
      if (is_store) begin
        store = i_memq_room;
        wait_memq = !i_memq_room;
      end else if (!is_bypass && i_l1_enable && present) begin
        hit = 1'b1;
      end else if (!is_bypass && open_found) begin
        merge = !open_full;
        wait_mshr = open_full;
      end else if (!free_found) begin
        wait_mshr = 1'b1;
      end else begin
        allocate  = i_memq_room;
        wait_memq = !i_memq_room;
      end
    end
  end

  assign accept = hit || merge || allocate || store;
  assign o_access_ready = accept;

  // Memory request
  // A read carries no bytes, so its enables and data are zero.
  assign o_memq_capture = access_seen;
  assign o_memq_push = allocate || store;

  always_comb begin
    o_memq_req.write = is_store;
    o_memq_req.id = is_store ? MEM_ID_W'(i_access.entry) : MEM_ID_W'(free_mshr);
    o_memq_req.line = i_access.line;
    o_memq_req.byte_en = is_store ? i_access.byte_en : '0;
    o_memq_req.data = is_store ? i_access.data : '0;
  end

  // Pass record
  assign o_pass_valid = accept;

  always_comb begin
    o_pass.entry = i_access.entry;
    o_pass.last  = i_access.last;
    o_pass.write = is_store;
    o_pass.lanes = i_access.lanes;
    o_pass.line  = i_access.line;
  end

  // Events
  assign o_event_line_access = accept;
  assign o_event_hit = hit;
  assign o_event_miss = allocate;
  assign o_event_merge = merge;
  assign o_event_mshr_full = wait_mshr;
  assign o_event_mem_stall = wait_memq;

  // Tags and valid bits
  // The invalidate clears every valid bit after this cycle's install or
  // store, so an install in its cycle is not left valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_invalidate) begin
      valid_r <= '0;
    end else if (fill_install) begin
      valid_r[fill_set][install_way] <= 1'b1;
    end else if (store && present) begin
      valid_r[access_set][match_way] <= 1'b0;
    end
  end

  // Tags are read only through a valid bit, so they are not reset.
  always_ff @(posedge i_clk) begin
    if (fill_install) begin
      tag_r[fill_set][install_way] <= fill_tag;
    end
  end

  // Replacement state
  // A hit or an install touches its way from A4, where the row is already
  // registered, so the tag compare never reaches the pseudo-LRU bits. A
  // victim chosen in the cycle between misses that one touch.
  assign touch = a4_valid_r && (a4_r.install || !a4_r.fill);
  assign touch_set = a4_r.row[WAY_W+:SET_W];
  assign touch_way = a4_r.row[WAY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plru_r <= '0;
    end else if (touch) begin
      plru_r[touch_set] <= plru_touch(plru_r[touch_set], touch_way);
    end
  end

  // MSHR state
  // A store marks every MSHR of its line stale, and the invalidate every
  // live one, the one allocated in its cycle included.
  assign mshr_release = a5_valid_r && a5_fill_r && a5_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_live_r   <= '0;
      mshr_stale_r  <= '0;
      mshr_bypass_r <= '0;
      mshr_closed_r <= '0;
      mshr_count_r  <= '0;
    end else begin
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (allocate && (free_mshr == MSHR_W'(m))) begin
          mshr_live_r[m]   <= 1'b1;
          mshr_stale_r[m]  <= is_bypass || i_invalidate;
          mshr_bypass_r[m] <= is_bypass;
          mshr_closed_r[m] <= 1'b0;
          mshr_count_r[m]  <= COUNT_W'(1);
        end else begin
          if (mshr_release && (a5_mshr_r == MSHR_W'(m))) begin
            mshr_live_r[m] <= 1'b0;
          end
          if ((store && mshr_match[m]) || i_invalidate) begin
            mshr_stale_r[m] <= 1'b1;
          end
          if (fill_active && fill_first && (fill_mshr == MSHR_W'(m))) begin
            mshr_closed_r[m] <= 1'b1;
          end
          if (merge && mshr_open[m]) begin
            mshr_count_r[m] <= mshr_count_r[m] + COUNT_W'(1);
          end
        end
      end
    end
  end

  // Line and targets
  // These are written for any access in A3 before its outcome is known, so
  // the tag compare stays off their enables. The free MSHR's line and first
  // target, and the slot after a live MSHR's last target, are read only
  // once an allocation or a merge counts them.
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (access_seen && mshr_free_first[m]) begin
        mshr_line_r[m] <= i_access.line;
        mshr_target_r[m][0].entry <= i_access.entry;
        mshr_target_r[m][0].lanes <= i_access.lanes;
      end
      for (int t = 0; t < MSHR_TARGETS; t++) begin
        if (access_seen && mshr_match[m] && (mshr_count_r[m] == COUNT_W'(t))) begin
          mshr_target_r[m][t].entry <= i_access.entry;
          mshr_target_r[m][t].lanes <= i_access.lanes;
        end
      end
    end
  end

  // Fill buffer
  // An entry leaves when its last target takes A3. Room is the registered
  // fill level, which the response port's ready follows.
  assign o_fill_room = (fill_count_r != FILL_COUNT_W'(FILL_ENTRIES));

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      fill_mshr_r[fill_tail_r]  <= i_fill_mshr;
      fill_line_r[fill_tail_r]  <= mshr_line_r[i_fill_mshr];
      fill_error_r[fill_tail_r] <= i_fill_error;
      fill_data_r[fill_tail_r]  <= i_fill_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_head_r  <= '0;
      fill_tail_r  <= '0;
      fill_count_r <= '0;
      fill_sent_r  <= '0;
    end else begin
      if (i_fill_valid) begin
        fill_tail_r <= (fill_tail_r == FILL_LAST) ? '0 : fill_tail_r + FILL_PTR_W'(1);
      end
      if (fill_active && fill_last) begin
        fill_head_r <= (fill_head_r == FILL_LAST) ? '0 : fill_head_r + FILL_PTR_W'(1);
        fill_sent_r <= '0;
      end else if (fill_active) begin
        fill_sent_r <= fill_sent_r + TARGET_W'(1);
      end
      fill_count_r <= fill_count_r + FILL_COUNT_W'(i_fill_valid)
          - FILL_COUNT_W'(fill_active && fill_last);
    end
  end

  // A4 slot
  always_comb begin
    a4_nxt.fill = fill_active;
    a4_nxt.install = fill_install;
    a4_nxt.last = fill_last;
    a4_nxt.slot = fill_head_r;
    a4_nxt.mshr = fill_mshr;
    if (fill_active) begin
      a4_nxt.row = {fill_set, install_way};
      a4_nxt.result.entry = mshr_target_r[fill_mshr][fill_sent_r].entry;
      a4_nxt.result.lanes = mshr_target_r[fill_mshr][fill_sent_r].lanes;
      a4_nxt.result.error = fill_error_r[fill_head_r];
      a4_nxt.result.line = fill_line;
    end else begin
      a4_nxt.row = {access_set, match_way};
      a4_nxt.result.entry = i_access.entry;
      a4_nxt.result.lanes = i_access.lanes;
      a4_nxt.result.error = 1'b0;
      a4_nxt.result.line = i_access.line;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a4_valid_r <= 1'b0;
      a5_valid_r <= 1'b0;
    end else begin
      a4_valid_r <= fill_active || hit;
      a5_valid_r <= a4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_active || hit) begin
      a4_r <= a4_nxt;
    end
    if (a4_valid_r) begin
      a5_fill_r   <= a4_r.fill;
      a5_last_r   <= a4_r.last;
      a5_mshr_r   <= a4_r.mshr;
      a5_result_r <= a4_r.result;
    end
    if (a4_valid_r && a4_r.fill) begin
      a5_data_r <= a4_data;
    end
  end

  // A4 reads the fill's data from its fill buffer slot. The slot may be
  // freed while its last target is in A3, but a response written into it
  // lands only at the end of this cycle, after A4 has used it.
  assign a4_data = fill_data_r[a4_r.slot];

  // Data array, row set x ways + way
  // A4 reads the row of a hit or writes the row of an install. A fill's
  // targets take their data from the fill, never from the array.
  assign ram_enable = a4_valid_r && (a4_r.install || !a4_r.fill);

  cws_sram_1rw #(
      .DEPTH(L1_ROWS),
      .WIDTH(LINE_BITS)
  ) u_data (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (a4_r.install),
      .i_addr  (a4_r.row),
      .i_wdata (a4_data),
      .o_rdata (ram_rdata)
  );

  // A5
  assign o_line_next_valid = a4_valid_r;
  assign o_line_next_entry = a4_r.result.entry;
  assign o_line_valid = a5_valid_r;
  assign o_line = a5_result_r;
  assign o_line_data = a5_fill_r ? a5_data_r : ram_rdata;

  // Assertions
`ifndef SYNTHESIS
  logic fill_queued;
  logic targets_ok;

  always_comb begin
    fill_queued = 1'b0;
    for (int i = 0; i < FILL_ENTRIES; i++) begin
      if (FILL_COUNT_W'(i) < fill_count_r) begin
        fill_queued = fill_queued || (fill_mshr_r[(int'(fill_head_r) + i) % FILL_ENTRIES] == i_fill_mshr);
      end
    end
  end

  always_comb begin
    targets_ok = 1'b1;
    for (int m = 0; m < NUM_MSHRS; m++) begin
      if (mshr_live_r[m] && ((mshr_count_r[m] == '0) || (mshr_count_r[m] > COUNT_W'(MSHR_TARGETS)))) begin
        targets_ok = 1'b0;
      end
    end
  end

  a_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_access_valid && !o_access_ready) |=> (i_access_valid && $stable(
      i_access
  )))
  else $error("cws_lsu_l1: access changed or withdrawn before A3 took it");

  a_access_global :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_access_valid |-> (i_access.op.valid && !i_access.op.shared && (i_access.lanes != '0)))
  else $error("cws_lsu_l1: access is not a global access with lanes");

  a_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_memq_push |-> i_memq_room)
  else $error("cws_lsu_l1: request queued without room");

  a_fill_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> o_fill_room)
  else $error("cws_lsu_l1: fill offered without room");

  a_fill_for_open_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> (mshr_live_r[i_fill_mshr] && !mshr_closed_r[i_fill_mshr]))
  else $error("cws_lsu_l1: fill for MSHR %0d, which waits for no read", i_fill_mshr);

  a_fill_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> !fill_queued)
  else $error("cws_lsu_l1: second fill for MSHR %0d", i_fill_mshr);

  a_fill_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_count_r <= FILL_COUNT_W'(FILL_ENTRIES))
  else $error("cws_lsu_l1: fill buffer level %0d past %0d", fill_count_r, FILL_ENTRIES);

  a_fill_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_active |-> (mshr_live_r[fill_mshr]
      && (COUNT_W'(fill_sent_r) < mshr_count_r[fill_mshr])))
  else $error("cws_lsu_l1: fill of MSHR %0d past its targets", fill_mshr);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {hit, merge, allocate, store, wait_mshr, wait_memq}
  ))
  else $error("cws_lsu_l1: A3 took more than one outcome");

  a_one_open_mshr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mshr_open))
  else $error("cws_lsu_l1: two MSHRs open for line %h", i_access.line);

  a_release_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mshr_release |-> (mshr_live_r[a5_mshr_r] && mshr_closed_r[a5_mshr_r]))
  else $error("cws_lsu_l1: MSHR %0d freed while not closed", a5_mshr_r);

  a_live_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) targets_ok)
  else $error("cws_lsu_l1: a live MSHR holds no target or too many");

  a_no_copy_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      way_match
  ) && $onehot0(
      fill_way_match
  ))
  else $error("cws_lsu_l1: a line is held twice in its set");

  // Cover points
  c_fill_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_count_r == FILL_COUNT_W'(FILL_ENTRIES));

  c_stale_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_active && fill_first && mshr_stale_r[fill_mshr] && !mshr_bypass_r[fill_mshr]);

  c_fill_while_access_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_active && i_access_valid);

  c_fill_replaces_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_install && fill_present);

  c_fill_evicts :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_install && !fill_present && (set_valid == '1));

  // A fill that starts on an MSHR with each number of targets
  for (genvar k = 1; k <= MSHR_TARGETS; k++) begin : g_targets
    c_targets :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_active && fill_first && (mshr_count_r[fill_mshr] == COUNT_W'(k)));
  end
`endif

endmodule
