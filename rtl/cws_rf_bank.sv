// One register-file bank: a single-port RAM behind a four-entry write buffer.
// Writes merge into the buffer entry of their row, and entries drain to the
// RAM whenever no read needs it, or ahead of reads once entries plus bookings
// fill the buffer. A read of a complete entry is served from the buffer and
// leaves the RAM to the drain. Any other read goes to the RAM, and the
// buffered lanes captured at RA are merged into the RAM data at RD.

module cws_rf_bank
  import cws_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_read_valid,
    input  logic        [ROW_W-1:0] i_read_row,
    output row_data_t               o_read_data,
    input  bank_write_t             i_write,
    input  row_data_t               i_write_data,
    input  logic        [      2:0] i_booked,
    output logic        [      2:0] o_used,
    output logic                    o_drain_urgent
);

  localparam int ENTRY_W = $clog2(WBUF_ENTRIES);
  localparam int COUNT_W = $clog2(WBUF_ENTRIES + 1);
  localparam int SUM_W = COUNT_W + 1;

  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef logic [WBUF_ENTRIES-1:0] entry_vec_t;

  // Lowest set entry
  function automatic logic [ENTRY_W-1:0] first_entry(entry_vec_t vec);
    first_entry = '0;
    for (int e = WBUF_ENTRIES - 1; e >= 0; e--) begin
      if (vec[e]) begin
        first_entry = ENTRY_W'(e);
      end
    end
  endfunction

  // Write buffer state
  // An entry is filled when every lane holds the current row value, either
  // because writes covered all lanes or because the read half of its drain
  // brought the uncovered lanes in from the RAM.
  entry_vec_t                               valid_r;
  entry_vec_t                               valid_nxt;
  entry_vec_t                               filled_r;
  entry_vec_t                               filled_nxt;
  logic       [WBUF_ENTRIES-1:0][ROW_W-1:0] row_r;
  logic       [WBUF_ENTRIES-1:0][ROW_W-1:0] row_nxt;
  lane_mask_t [WBUF_ENTRIES-1:0]            mask_r;
  lane_mask_t [WBUF_ENTRIES-1:0]            mask_nxt;
  row_data_t  [WBUF_ENTRIES-1:0]            data_r;
  row_data_t  [WBUF_ENTRIES-1:0]            data_nxt;
  logic       [     COUNT_W-1:0]            used_r;
  logic       [     COUNT_W-1:0]            used_nxt;
  logic       [     COUNT_W-1:0]            used_keep;
  logic       [     COUNT_W-1:0]            used_drain;

  // Pending fill after a drain read
  logic                                     fill_valid_r;
  logic                                     fill_valid_nxt;
  logic       [     ENTRY_W-1:0]            fill_entry_r;
  logic       [     ENTRY_W-1:0]            fill_entry_nxt;
  entry_vec_t                               fill_now;

  // Read capture
  lane_mask_t                               capture_mask_r;
  lane_mask_t                               capture_mask_nxt;
  row_data_t                                capture_data_r;
  row_data_t                                capture_data_nxt;

  // Read lookup and RAM port
  entry_vec_t                               read_hit;
  logic                                     read_from_buffer;
  logic                                     ram_read;
  logic                                     ram_enable;
  logic                                     ram_write;
  logic       [       ROW_W-1:0]            ram_addr;
  row_data_t                                ram_wdata;
  row_data_t                                ram_rdata;

  // Drain choice
  entry_vec_t                               write_candidate;
  entry_vec_t                               read_candidate;
  logic                                     drain_any;
  logic                                     drain_is_write;
  logic       [     ENTRY_W-1:0]            drain_entry;
  logic                                     drain_go;
  logic                                     drain_write;
  logic                                     drain_read;
  logic                                     read_free;
  entry_vec_t                               drain_first;

  // Write into the buffer
  entry_vec_t                               write_hit;
  logic                                     write_merge;
  logic                                     free_any;
  logic       [     ENTRY_W-1:0]            free_entry;
  entry_vec_t                               write_alloc;
  entry_vec_t                               write_take;
  (* keep *)
  lane_mask_t [WBUF_ENTRIES-1:0]            lane_write;
  (* keep *)
  row_data_t  [WBUF_ENTRIES-1:0]            data_hold;

  // Read lookup at RA
  // Only a filled entry is served from the buffer. A partial one reads the
  // RAM, and its lanes are kept for the merge. A write in this same cycle is
  // not seen, because the lookup uses registered entries only.
  always_comb begin
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      read_hit[e] = valid_r[e] && (row_r[e] == i_read_row);
    end
  end

  assign read_from_buffer = |(read_hit & filled_r);
  assign ram_read = i_read_valid && !read_from_buffer;

  always_comb begin
    capture_data_nxt = '0;
    capture_mask_nxt = '0;
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      if (read_hit[e]) begin
        capture_data_nxt = capture_data_nxt | data_r[e];
        capture_mask_nxt = capture_mask_nxt | (filled_r[e] ? '1 : mask_r[e]);
      end
    end
  end

  // Drain choice
  // A filled entry drains with one RAM write and goes first. A partial
  // entry first reads the RAM and takes the data in the next cycle.
  always_comb begin
    fill_now = '0;
    if (fill_valid_r) begin
      fill_now[fill_entry_r] = 1'b1;
    end
  end

  assign write_candidate = valid_r & filled_r;
  assign read_candidate = valid_r & ~filled_r & ~fill_now;
  assign drain_any = |(write_candidate | read_candidate);
  assign drain_is_write = |write_candidate;
  assign drain_entry = first_entry(drain_is_write ? write_candidate : read_candidate);

  // Drain decision
  // The buffer lookup is the late input here, and the RAM write enable that
  // depends on it drives every tile. Only the drain write waits for the
  // lookup: a drain read happens with no filled entry, so no read can be
  // served from the buffer then. The entry state takes read_free and
  // drain_first rather than the write enable, to keep off the tile load.
  assign read_free = !i_read_valid || read_from_buffer;
  assign drain_write = drain_is_write && read_free;
  assign drain_read = drain_any && !drain_is_write && !i_read_valid;
  assign drain_go = drain_write || drain_read;

  always_comb begin
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      drain_first[e] = write_candidate[e];
      for (int f = 0; f < e; f++) begin
        if (write_candidate[f]) begin
          drain_first[e] = 1'b0;
        end
      end
    end
  end

  assign fill_valid_nxt = drain_read;
  assign fill_entry_nxt = drain_read ? drain_entry : fill_entry_r;

  // RAM port
  // A read served from the buffer always leaves a filled entry to drain, so
  // the enable does not wait for the lookup.
  assign ram_enable = i_read_valid || drain_any;
  assign ram_write = drain_write;
  assign ram_addr = ram_read ? i_read_row : row_r[drain_entry];
  assign ram_wdata = data_r[drain_entry];

  cws_sram_1rw #(
      .DEPTH(BANK_ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (ram_write),
      .i_addr  (ram_addr),
      .i_wdata (ram_wdata),
      .o_rdata (ram_rdata)
  );

  // Write lookup
  always_comb begin
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      write_hit[e] = valid_r[e] && (row_r[e] == i_write.row);
    end
  end

  assign write_merge = |write_hit;
  assign free_any = |(~valid_r);
  assign free_entry = first_entry(~valid_r);

  always_comb begin
    write_alloc = '0;
    if (i_write.valid && !write_merge && free_any) begin
      write_alloc[free_entry] = 1'b1;
    end
  end

  assign write_take = write_alloc | (i_write.valid ? write_hit : '0);

  // Entry update
  // A write merging into an entry in the cycle of its drain write keeps the
  // entry valid, so the new lanes drain later. The fill only takes lanes that
  // no write has covered, so a write merged after the drain read survives.
  always_comb begin
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      valid_nxt[e] = write_take[e] || (valid_r[e] && !(drain_first[e] && read_free));
      row_nxt[e]   = write_alloc[e] ? i_write.row : row_r[e];

      if (write_alloc[e]) begin
        mask_nxt[e]   = i_write.mask;
        filled_nxt[e] = &i_write.mask;
      end else if (write_take[e]) begin
        mask_nxt[e]   = mask_r[e] | i_write.mask;
        filled_nxt[e] = filled_r[e] || fill_now[e] || (&(mask_r[e] | i_write.mask));
      end else begin
        mask_nxt[e]   = mask_r[e];
        filled_nxt[e] = filled_r[e] || fill_now[e];
      end

      // The write select reaches every data bit late, so the fill or hold
      // value is made first and the lane write selects last. Both carry keep
      // so that the synthesis holds this order.
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_write[e][l] = write_take[e] && i_write.mask[l];
        if (fill_now[e] && !mask_r[e][l]) begin
          data_hold[e][l] = ram_rdata[l];
        end else begin
          data_hold[e][l] = data_r[e][l];
        end
        data_nxt[e][l] = lane_write[e][l] ? i_write_data[l] : data_hold[e][l];
      end
    end
  end

  // Used count
  // Both counts are made ahead of the buffer lookup, which only selects.
  always_comb begin
    used_keep  = '0;
    used_drain = '0;
    for (int e = 0; e < WBUF_ENTRIES; e++) begin
      used_keep  = used_keep + COUNT_W'(write_take[e] || valid_r[e]);
      used_drain = used_drain + COUNT_W'(write_take[e] || (valid_r[e] && !drain_first[e]));
    end
    used_nxt = read_free ? used_drain : used_keep;
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= '0;
      filled_r       <= '0;
      row_r          <= '0;
      mask_r         <= '0;
      used_r         <= '0;
      fill_valid_r   <= 1'b0;
      fill_entry_r   <= '0;
      capture_mask_r <= '0;
    end else begin
      valid_r      <= valid_nxt;
      filled_r     <= filled_nxt;
      row_r        <= row_nxt;
      mask_r       <= mask_nxt;
      used_r       <= used_nxt;
      fill_valid_r <= fill_valid_nxt;
      fill_entry_r <= fill_entry_nxt;
      if (i_read_valid) begin
        capture_mask_r <= capture_mask_nxt;
      end
    end
  end

  // Data registers, not reset
  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
    if (i_read_valid) begin
      capture_data_r <= capture_data_nxt;
    end
  end

  // Read data at RD
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      o_read_data[l] = capture_mask_r[l] ? capture_data_r[l] : ram_rdata[l];
    end
  end

  assign o_used = 3'(used_r);
  assign o_drain_urgent = (SUM_W'(used_r) + SUM_W'(i_booked)) >= SUM_W'(WBUF_ENTRIES);

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write.valid |-> write_merge || free_any)
  else $error("cws_rf_bank: write to row %0d with the buffer full", i_write.row);

  for (genvar e = 0; e < WBUF_ENTRIES; e++) begin : g_entry_check
    for (genvar f = e + 1; f < WBUF_ENTRIES; f++) begin : g_pair
      a_row_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(valid_r[e] && valid_r[f] && (row_r[e] == row_r[f])))
      else $error("cws_rf_bank: row %0d buffered twice", row_r[e]);
    end
  end

  a_drain_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_first == (drain_is_write ? entry_vec_t'(1) << drain_entry : '0))
  else $error("cws_rf_bank: drain entry decode out of step");

  a_enable_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_enable == (ram_read || drain_go))
  else $error("cws_rf_bank: RAM enabled with no read or drain");

  a_read_or_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_read && drain_go))
  else $error("cws_rf_bank: read and drain on the RAM in one cycle");

  a_no_read_when_urgent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_urgent |-> !i_read_valid)
  else $error("cws_rf_bank: read granted while the drain is urgent");

  a_booked_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SUM_W'(used_r) + SUM_W'(i_booked)) <= SUM_W'(WBUF_ENTRIES))
  else $error("cws_rf_bank: %0d used plus %0d booked entries", used_r, i_booked);

  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r) == $countones(valid_r))
  else $error("cws_rf_bank: used count out of step");

  a_fill_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid_r |-> valid_r[fill_entry_r])
  else $error("cws_rf_bank: fill of an empty entry");

  a_drain_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|valid_r) && !ram_read |-> drain_go || fill_valid_r)
  else $error("cws_rf_bank: idle RAM with entries waiting");

  a_urgent_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_urgent && (|valid_r) |-> drain_go || fill_valid_r)
  else $error("cws_rf_bank: urgent drain did not use the RAM");
`endif

endmodule
