// Load-store unit pending micro-op table, A5 extract and result port
//
// Every accepted micro-op owns one entry from A0 until its result is taken.
// A5 writes each lane's extended load data into its entry and clears its
// pending bit, and stores count their line writes until every acknowledge is
// back. An entry completes when no access is left before A3, no lane is
// pending and no write is outstanding. It then joins the completion FIFO,
// whose head is the result port, and raises its one error event when taken.

module cws_lsu_pmt
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Allocation at A0
    output logic                               o_free_valid,
    output logic               [    PMT_W-1:0] o_free_entry,
    input  logic                               i_alloc_valid,
    input  lsu_header_t                        i_alloc_header,
    // Lane record from A1
    input  logic                               i_init_valid,
    input  lsu_pmt_init_t                      i_init,
    // Micro-ops that left A2 without an access
    input  logic                               i_global_done_valid,
    input  logic               [    PMT_W-1:0] i_global_done_entry,
    input  logic                               i_shared_done_valid,
    input  logic               [    PMT_W-1:0] i_shared_done_entry,
    // Global access that passed A3
    input  logic                               i_pass_valid,
    input  lsu_pass_t                          i_pass,
    // Entry of the global line in A4, whose lane record is read a cycle early
    input  logic                               i_line_next_valid,
    input  logic               [    PMT_W-1:0] i_line_next_entry,
    // Global line at A5
    input  logic                               i_line_valid,
    input  lsu_line_result_t                   i_line,
    input  logic               [LINE_BITS-1:0] i_line_data,
    // Shared access at A5
    input  logic                               i_shared_valid,
    input  lsu_shared_result_t                 i_shared,
    // Write acknowledge
    input  logic                               i_ack_valid,
    input  logic               [    PMT_W-1:0] i_ack_entry,
    input  logic                               i_ack_error,
    // Result port
    output logic                               o_result_valid,
    input  logic                               i_result_ready,
    output vres_t                              o_result,
    output row_data_t                          o_result_data,
    // Error event, with the lane and address for the registers
    output logic                               o_error_valid,
    output lsu_error_t                         o_error,
    output logic               [   LANE_W-1:0] o_error_lane,
    output logic               [   ADDR_W-1:0] o_error_addr
);

  localparam int ACK_W = $clog2(NUM_LANES + 1);
  localparam int FIFO_COUNT_W = $clog2(PMT_ENTRIES + 1);
  localparam int TWICE_W = $clog2(2 * PMT_ENTRIES);
  localparam logic [PMT_W-1:0] LAST_ENTRY = PMT_W'(PMT_ENTRIES - 1);
  localparam int BYTE_BITS = 8;
  localparam int HALF_BITS = 16;

  // Extract: the lane's byte, half or word, zero- or sign-extended
  function automatic logic [DATA_W-1:0] extend(
      logic [DATA_W-1:0] word, logic [BYTE_SEL_W-1:0] byte_sel, lsu_size_e size, logic sign);
    logic [DATA_W-1:0] shifted;
    logic [DATA_W-1:0] value;
    shifted = word >> (BYTE_BITS * byte_sel);
    unique case (size)
      SIZE_8:
      value = {{(DATA_W - BYTE_BITS) {sign && shifted[BYTE_BITS-1]}}, shifted[BYTE_BITS-1:0]};
      SIZE_16:
      value = {{(DATA_W - HALF_BITS) {sign && shifted[HALF_BITS-1]}}, shifted[HALF_BITS-1:0]};
      default: value = shifted;
    endcase
    return value;
  endfunction

  // Entry state
  logic        [  PMT_ENTRIES-1:0]                                       busy_r;
  lsu_header_t [  PMT_ENTRIES-1:0]                                       header_r;
  logic        [  PMT_ENTRIES-1:0][    NUM_LANES-1:0]                    pending_r;
  logic        [  PMT_ENTRIES-1:0][    NUM_LANES-1:0][LANE_OFFSET_W-1:0] offset_r;
  row_data_t   [  PMT_ENTRIES-1:0]                                       data_r;
  logic        [  PMT_ENTRIES-1:0][        ACK_W-1:0]                    acks_r;
  logic        [  PMT_ENTRIES-1:0]                                       issued_r;
  logic        [  PMT_ENTRIES-1:0]                                       queued_r;
  logic        [  PMT_ENTRIES-1:0]                                       written_r;
  logic        [  PMT_ENTRIES-1:0]                                       error_r;
  lsu_fault_t  [  PMT_ENTRIES-1:0]                                       record_r;

  // Pending lanes and lane fault, one cycle after A1
  logic                                                                  init_valid_r;
  logic        [        PMT_W-1:0]                                       init_entry_r;
  logic                                                                  init_faulted_r;
  logic        [    NUM_LANES-1:0]                                       init_pending_r;
  lsu_fault_t                                                            init_fault_r;

  // Allocation
  logic        [  PMT_ENTRIES-1:0]                                       free_first;

  // A5 extract
  logic        [    NUM_LANES-1:0][LINE_OFFSET_W-1:0]                    line_offset_r;
  lsu_size_e                                                             line_size_r;
  logic                                                                  line_sign_r;
  logic        [        PMT_W-1:0]                                       line_entry_r;
  lsu_size_e                                                             shared_size;
  logic                                                                  shared_sign;
  logic                                                                  shared_store;
  row_data_t                                                             line_value;
  row_data_t                                                             shared_value;
  logic        [    NUM_LANES-1:0]                                       line_write;
  logic        [    NUM_LANES-1:0]                                       shared_write;
  logic        [    NUM_LANES-1:0]                                       line_lowest;
  logic        [       LANE_W-1:0]                                       line_lane;
  logic        [    NUM_LANES-1:0]                                       pass_lowest;
  logic        [       LANE_W-1:0]                                       pass_lane;

  // Completion FIFO
  logic        [  PMT_ENTRIES-1:0]                                       complete;
  logic        [  PMT_ENTRIES-1:0]                                       complete_pick;
  logic        [  PMT_ENTRIES-1:0]                                       rotated;
  logic        [2*PMT_ENTRIES-1:0]                                       complete_twice;
  logic        [2*PMT_ENTRIES-1:0]                                       rotated_twice;
  logic        [  PMT_ENTRIES-1:0]                                       rotated_first;
  logic                                                                  push;
  logic        [        PMT_W-1:0]                                       push_entry;
  logic        [        PMT_W-1:0]                                       next_r;
  logic        [  PMT_ENTRIES-1:0][        PMT_W-1:0]                    fifo_r;
  logic        [        PMT_W-1:0]                                       fifo_head_r;
  logic        [        PMT_W-1:0]                                       fifo_tail_r;
  logic        [ FIFO_COUNT_W-1:0]                                       fifo_count_r;
  logic        [        PMT_W-1:0]                                       head;
  logic                                                                  take;

  // Allocation
  // The offer is the lowest free entry of the registered busy bits, so the
  // request port's ready never waits on this cycle's traffic.
  assign free_first   = ~busy_r & (busy_r + 1'b1);
  assign o_free_valid = (busy_r != '1);

  always_comb begin
    o_free_entry = '0;
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      o_free_entry = o_free_entry | (PMT_W'(e) & {PMT_W{free_first[e]}});
    end
  end

  // A5 extract
  // Each lane reads its offset from its own entry. A global lane takes its
  // word from the line, a shared lane from the bank its offset names.
  // The global line's lane offsets, size and sign are read while the line
  // is in A4, so A5 starts its line-to-lane select from registers.
  always_ff @(posedge i_clk) begin
    if (i_line_next_valid) begin
      line_entry_r <= i_line_next_entry;
      line_size_r  <= header_r[i_line_next_entry].op.size;
      line_sign_r  <= header_r[i_line_next_entry].op.sign;
      for (int l = 0; l < NUM_LANES; l++) begin
        line_offset_r[l] <= offset_r[i_line_next_entry][l][LINE_OFFSET_W-1:0];
      end
    end
  end

  assign shared_size  = header_r[i_shared.entry].op.size;
  assign shared_sign  = header_r[i_shared.entry].op.sign;
  assign shared_store = header_r[i_shared.entry].op.store;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [LINE_OFFSET_W-1:0] line_offset;
      logic [SHARED_OFFSET_W-1:0] shared_offset;
      logic [   WORD_SEL_W-1:0] word_sel;
      logic [SHARED_BANK_W-1:0] bank_sel;
      line_offset = line_offset_r[l];
      shared_offset = offset_r[i_shared.entry][l][SHARED_OFFSET_W-1:0];
      word_sel = line_offset[BYTE_SEL_W+:WORD_SEL_W];
      bank_sel = shared_offset[BYTE_SEL_W+:SHARED_BANK_W];
      line_value[l] = extend(i_line_data[DATA_W*word_sel+:DATA_W], line_offset[BYTE_SEL_W-1:0],
                             line_size_r, line_sign_r);
      shared_value[l] =
          extend(i_shared.data[bank_sel], shared_offset[BYTE_SEL_W-1:0], shared_size, shared_sign);
    end
  end

  // A failed line read leaves its lanes at 0, and a shared store writes no
  // lane data.
  assign line_write   = (i_line_valid && !i_line.error) ? i_line.lanes : '0;
  assign shared_write = (i_shared_valid && !shared_store) ? i_shared.lanes : '0;

  // Lowest lanes for the error records
  assign line_lowest  = lsu_lowest(i_line.lanes);
  assign pass_lowest  = lsu_lowest(i_pass.lanes);

  always_comb begin
    line_lane = '0;
    pass_lane = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      line_lane = line_lane | (LANE_W'(l) & {LANE_W{line_lowest[l]}});
      pass_lane = pass_lane | (LANE_W'(l) & {LANE_W{pass_lowest[l]}});
    end
  end

  // Header and lane offsets
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      header_r[o_free_entry] <= i_alloc_header;
    end
    if (i_init_valid) begin
      offset_r[i_init.entry] <= i_init.offset;
    end
  end

  // Load data
  // A new entry starts from zero, so lanes outside the mask, faulted lanes,
  // failed lines and stores all return 0.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (i_alloc_valid && (o_free_entry == PMT_W'(e))) begin
          data_r[e][l] <= '0;
        end else if (line_write[l] && (i_line.entry == PMT_W'(e))) begin
          data_r[e][l] <= line_value[l];
        end else if (shared_write[l] && (i_shared.entry == PMT_W'(e))) begin
          data_r[e][l] <= shared_value[l];
        end
      end
    end
  end

  // Entry control
  // Store lanes have no pending bit. A store counts one write when it is
  // queued at A3 and one down for each acknowledge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r    <= '0;
      pending_r <= '0;
      acks_r    <= '0;
      issued_r  <= '0;
      queued_r  <= '0;
      written_r <= '0;
      error_r   <= '0;
    end else begin
      for (int e = 0; e < PMT_ENTRIES; e++) begin
        logic pass_here;
        logic ack_here;
        pass_here = i_pass_valid && i_pass.write && (i_pass.entry == PMT_W'(e));
        ack_here  = i_ack_valid && (i_ack_entry == PMT_W'(e));

        if (i_alloc_valid && (o_free_entry == PMT_W'(e))) begin
          busy_r[e]    <= 1'b1;
          pending_r[e] <= '0;
          acks_r[e]    <= '0;
          issued_r[e]  <= 1'b0;
          queued_r[e]  <= 1'b0;
          written_r[e] <= 1'b0;
          error_r[e]   <= 1'b0;
        end else begin
          if (take && (head == PMT_W'(e))) begin
            busy_r[e] <= 1'b0;
          end
          if (init_valid_r && (init_entry_r == PMT_W'(e))) begin
            pending_r[e] <= header_r[e].op.store ? '0 : init_pending_r;
          end else if (i_line_valid && (i_line.entry == PMT_W'(e))) begin
            pending_r[e] <= pending_r[e] & ~i_line.lanes;
          end else if (i_shared_valid && (i_shared.entry == PMT_W'(e))) begin
            pending_r[e] <= pending_r[e] & ~i_shared.lanes;
          end
          if (init_valid_r && (init_entry_r == PMT_W'(e))) begin
            error_r[e] <= init_faulted_r;
          end else if ((i_line_valid && i_line.error && (i_line.entry == PMT_W'(e)))
              || (ack_here && i_ack_error)) begin
            error_r[e] <= 1'b1;
          end
          acks_r[e] <= acks_r[e] + ACK_W'(pass_here) - ACK_W'(ack_here);
          if ((i_global_done_valid && (i_global_done_entry == PMT_W'(e)))
              || (i_shared_done_valid && (i_shared_done_entry == PMT_W'(e)))
              || (i_pass_valid && i_pass.last && (i_pass.entry == PMT_W'(e)))
              || (i_shared_valid && i_shared.last && (i_shared.entry == PMT_W'(e)))) begin
            issued_r[e] <= 1'b1;
          end
          if (pass_here) begin
            written_r[e] <= 1'b1;
          end
          if (push && (push_entry == PMT_W'(e))) begin
            queued_r[e] <= 1'b1;
          end
        end
      end
    end
  end

  // Pending lanes and lane fault of A1
  // They are written one cycle after the lane offsets, which takes A1's
  // address checks off the paths into the table. No access of the micro-op
  // reaches A3 before they land, and a micro-op without an access leaves A2
  // at the earliest in the cycle they are written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_valid_r <= 1'b0;
    end else begin
      init_valid_r <= i_init_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_init_valid) begin
      init_entry_r   <= i_init.entry;
      init_pending_r <= i_init.pending;
      init_faulted_r <= i_init.fault_valid;
      init_fault_r   <= i_init.fault;
    end
  end

  // Error record
  // The first error of the micro-op wins. A lane fault comes at A1, ahead of
  // any access. A store's first write leaves its lowest lane and line here
  // while no error is held, ready for an acknowledge with an error, which
  // does not say which line failed.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      if (init_valid_r && (init_entry_r == PMT_W'(e))) begin
        record_r[e] <= init_fault_r;
      end else if (!error_r[e]) begin
        if (i_line_valid && i_line.error && (i_line.entry == PMT_W'(e))) begin
          record_r[e].cause <= LSU_ERR_MEM_READ;
          record_r[e].lane  <= line_lane;
          record_r[e].addr  <= {i_line.line, LINE_OFFSET_W'(0)};
        end else if (i_ack_valid && i_ack_error && (i_ack_entry == PMT_W'(e))) begin
          record_r[e].cause <= LSU_ERR_MEM_WRITE;
        end else if (i_pass_valid && i_pass.write && !written_r[e] && (i_pass.entry == PMT_W'(e))) begin
          record_r[e].lane <= pass_lane;
          record_r[e].addr <= {i_pass.line, LINE_OFFSET_W'(0)};
        end
      end
    end
  end

  // Completion
  // One completed entry joins the FIFO per cycle, picked round-robin from
  // the entry after the last one picked, so no entry waits for ever behind
  // busier ones.
  always_comb begin
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      complete[e] = busy_r[e] && issued_r[e] && !queued_r[e] && (pending_r[e] == '0)
          && (acks_r[e] == '0);
    end
  end

  // Rotate so that the entry after the last pick comes first, take the
  // lowest, and rotate back
  assign complete_twice = {complete, complete};
  assign rotated = complete_twice[TWICE_W'(next_r)+:PMT_ENTRIES];
  assign rotated_first = rotated & ~(rotated - 1'b1);
  assign rotated_twice = {rotated_first, rotated_first};
  assign complete_pick = rotated_twice[TWICE_W'(PMT_ENTRIES)-TWICE_W'(next_r)+:PMT_ENTRIES];

  assign push = (complete != '0);

  always_comb begin
    push_entry = '0;
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      push_entry = push_entry | (PMT_W'(e) & {PMT_W{complete_pick[e]}});
    end
  end

  // Completion FIFO
  // Every entry is queued at most once while it is held, so the FIFO never
  // overflows.
  assign head = fifo_r[fifo_head_r];
  assign o_result_valid = (fifo_count_r != '0);
  assign take = o_result_valid && i_result_ready && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_r[fifo_tail_r] <= push_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r       <= '0;
      fifo_head_r  <= '0;
      fifo_tail_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      if (push) begin
        next_r      <= (push_entry == LAST_ENTRY) ? '0 : push_entry + PMT_W'(1);
        fifo_tail_r <= (fifo_tail_r == LAST_ENTRY) ? '0 : fifo_tail_r + PMT_W'(1);
      end
      if (take) begin
        fifo_head_r <= (fifo_head_r == LAST_ENTRY) ? '0 : fifo_head_r + PMT_W'(1);
      end
      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(take);
    end
  end

  // Result port and error event
  always_comb begin
    o_result.warp = header_r[head].warp;
    o_result.dst_en = header_r[head].dst_en;
    o_result.dst = header_r[head].dst;
    o_result.mask = header_r[head].mask;
  end

  assign o_result_data = data_r[head];

  assign o_error_valid = take && error_r[head];
  assign o_error.warp = header_r[head].warp;
  assign o_error.pc = header_r[head].pc;
  assign o_error.cause = record_r[head].cause;
  assign o_error_lane = record_r[head].lane;
  assign o_error_addr = record_r[head].addr;

  // Assertions
`ifndef SYNTHESIS
  logic [PMT_ENTRIES-1:0] held_in_fifo;
  logic                   queued_pending;

  always_comb begin
    queued_pending = 1'b0;
    for (int e = 0; e < PMT_ENTRIES; e++) begin
      queued_pending = queued_pending || (busy_r[e] && queued_r[e] && (pending_r[e] != '0));
    end
  end

  always_comb begin
    held_in_fifo = '0;
    for (int i = 0; i < PMT_ENTRIES; i++) begin
      if (FIFO_COUNT_W'(i) < fifo_count_r) begin
        held_in_fifo[fifo_r[(int'(fifo_head_r)+i)%PMT_ENTRIES]] = 1'b1;
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_free_valid)
  else $error("cws_lsu_pmt: allocation with no free entry");

  a_init_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_valid |-> (busy_r[i_init.entry] && !issued_r[i_init.entry]))
  else $error("cws_lsu_pmt: lane record for entry %0d, which is free or issued", i_init.entry);

  a_pass_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_valid |-> (busy_r[i_pass.entry] && !issued_r[i_pass.entry]))
  else $error("cws_lsu_pmt: access of entry %0d passed A3 after its last", i_pass.entry);

  a_line_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_valid |-> ($past(
      i_line_next_valid
  ) && (line_entry_r == i_line.entry)))
  else $error("cws_lsu_pmt: A5 line of entry %0d was not announced at A4", i_line.entry);

  a_line_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line_valid |-> (busy_r[i_line.entry] && !header_r[i_line.entry].op.store
      && ((i_line.lanes & ~pending_r[i_line.entry]) == '0)))
  else $error("cws_lsu_pmt: A5 line for lanes of entry %0d that are not pending", i_line.entry);

  a_shared_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_shared_valid && !shared_store) |-> (busy_r[i_shared.entry]
      && ((i_shared.lanes & ~pending_r[i_shared.entry]) == '0)))
  else $error("cws_lsu_pmt: shared A5 for lanes of entry %0d that are not pending", i_shared.entry);

  a_ack_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack_valid |-> (busy_r[i_ack_entry] && (acks_r[i_ack_entry] != '0)))
  else
    $error(
        "cws_lsu_pmt: write acknowledge for entry %0d, which has no write outstanding", i_ack_entry
    );

  a_ack_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pass_valid && i_pass.write) |-> (acks_r[i_pass.entry] != ACK_W'(NUM_LANES)))
  else $error("cws_lsu_pmt: entry %0d has more writes than lanes", i_pass.entry);

  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_global_done_valid && i_shared_done_valid))
  else $error("cws_lsu_pmt: both splits released a micro-op in one cycle");

  a_fifo_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !held_in_fifo[push_entry])
  else $error("cws_lsu_pmt: entry %0d queued twice", push_entry);

  a_fifo_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_count_r <= FIFO_COUNT_W'(PMT_ENTRIES))
  else $error("cws_lsu_pmt: completion FIFO level %0d past %0d", fifo_count_r, PMT_ENTRIES);

  a_head_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid |-> (busy_r[head] && queued_r[head]))
  else $error("cws_lsu_pmt: result offered for entry %0d, which is not complete", head);

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && !i_result_ready) |=> (o_result_valid && $stable(
      o_result
  ) && $stable(
      o_result_data
  )))
  else $error("cws_lsu_pmt: result changed or withdrawn before it was taken");

  a_complete_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queued_pending)
  else $error("cws_lsu_pmt: a queued entry has lanes pending");

  a_no_result_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_result_valid)
  else $error("cws_lsu_pmt: result offered after a reset edge");

  // Cover points
  c_completion_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_count_r == FIFO_COUNT_W'(PMT_ENTRIES));
`endif

endmodule
