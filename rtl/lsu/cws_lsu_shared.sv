// Shared memory split (A2), bank access (A3) and bank data out (A4)
//
// In A2 every bank takes the word of the lowest remaining lane that maps to
// it, every remaining lane on that word is served, and the other lanes
// replay in the next cycle, so a k-way conflict takes k cycles. A3 reads or
// writes the banks. An 8- or 16-bit store reads its words in A3, merges its
// bytes in A4 into a one-entry write-back register, and that register writes
// the banks in the next cycle while A3 is held. Every access reaches A5 as a
// record of its lanes and the words read.

module cws_lsu_shared
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Micro-op from A1, released with its last access
    input  logic                           i_uop_valid,
    output logic                           o_uop_ready,
    input  lsu_agu_t                       i_uop,
    // Micro-op that leaves A2 without an access
    output logic                           o_done_valid,
    output logic               [PMT_W-1:0] o_done_entry,
    // Access record toward A5, one per access and never held
    output logic                           o_result_valid,
    output lsu_shared_result_t             o_result,
    // Conflict replay cycle, for the counters
    output logic                           o_replay
);

  localparam int BYTE_BITS = 8;
  localparam int ROW_LSB = SHARED_BANK_W;
  localparam int USED_ADDR_W = SHARED_BANK_W + SHARED_ROW_W;

  // Access in A4
  typedef struct packed {
    logic [PMT_W-1:0]                          entry;
    logic                                      last;
    logic [NUM_LANES-1:0]                      lanes;
    logic [SHARED_BANKS-1:0][SHARED_ROW_W-1:0] row;
    logic [SHARED_BANKS-1:0][WORD_BYTES-1:0]   byte_en;
    logic [SHARED_BANKS-1:0][DATA_W-1:0]       data;
  } a4_t;

  // Split state
  logic                                                                    started_r;
  logic               [   NUM_LANES-1:0]                                   remaining_r;
  logic               [   NUM_LANES-1:0]                                   remaining;
  logic               [   NUM_LANES-1:0]                                   remaining_nxt;
  logic                                                                    emit;
  logic                                                                    empty;
  logic                                                                    last;
  logic                                                                    hold;

  // Bank pick
  logic               [   NUM_LANES-1:0][SHARED_BANK_W-1:0]                lane_bank;
  logic               [   NUM_LANES-1:0][ SHARED_ROW_W-1:0]                lane_row;
  logic               [SHARED_BANKS-1:0][    NUM_LANES-1:0]                bank_lanes;
  logic               [SHARED_BANKS-1:0][    NUM_LANES-1:0]                bank_first;
  logic               [SHARED_BANKS-1:0][    NUM_LANES-1:0]                bank_served;
  logic               [SHARED_BANKS-1:0][   WORD_BYTES-1:0][NUM_LANES-1:0] byte_lanes;
  logic               [SHARED_BANKS-1:0][   WORD_BYTES-1:0][NUM_LANES-1:0] byte_winner;
  logic               [SHARED_BANKS-1:0]                                   bank_en;
  logic               [SHARED_BANKS-1:0][ SHARED_ROW_W-1:0]                bank_row;
  logic               [SHARED_BANKS-1:0][   WORD_BYTES-1:0]                bank_byte_en;
  logic               [SHARED_BANKS-1:0][       DATA_W-1:0]                bank_data;
  logic               [   NUM_LANES-1:0]                                   served;
  lsu_shared_access_t                                                      split;

  // A3
  logic                                                                    a3_valid_r;
  lsu_shared_access_t                                                      a3_r;
  logic               [SHARED_BANKS-1:0]                                   a3_write;
  logic               [SHARED_BANKS-1:0]                                   a3_merge;
  a4_t                                                                     a4_nxt;
  logic               [SHARED_BANKS-1:0]                                   a4_merge_r;

  // A4
  logic                                                                    a4_valid_r;
  a4_t                                                                     a4_r;
  logic               [SHARED_BANKS-1:0][       DATA_W-1:0]                bank_rdata;
  logic               [SHARED_BANKS-1:0]                                   forward;
  logic               [SHARED_BANKS-1:0][       DATA_W-1:0]                read_word;
  logic               [SHARED_BANKS-1:0]                                   superseded;

  // Write-back register
  logic               [SHARED_BANKS-1:0]                                   wb_valid_r;
  logic               [SHARED_BANKS-1:0][ SHARED_ROW_W-1:0]                wb_row_r;
  logic               [SHARED_BANKS-1:0][       DATA_W-1:0]                wb_data_r;
  logic               [SHARED_BANKS-1:0][       DATA_W-1:0]                wb_data_nxt;

  // A5
  logic                                                                    a5_valid_r;
  lsu_shared_result_t                                                      a5_r;

  // Address bits above the shared size are zero after the A1 range check,
  // and the split needs none of the opcode but the store bit.
  logic                                                                    unused_uop;
  always_comb begin
    unused_uop = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      unused_uop = unused_uop ^ (^i_uop.word_addr[l][WORD_ADDR_W-1:USED_ADDR_W]);
    end
    unused_uop = unused_uop ^ (^a3_r.op);
  end

  assign remaining = started_r ? remaining_r : i_uop.lanes;

  // Lane fields
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_bank[l] = i_uop.word_addr[l][SHARED_BANK_W-1:0];
      lane_row[l]  = i_uop.word_addr[l][ROW_LSB+:SHARED_ROW_W];
    end
  end

  // Bank pick
  // Per bank, the lowest remaining lane picks the row, and every remaining
  // lane on that bank and row is served with it.
  always_comb begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        bank_lanes[b][l] = remaining[l] && (lane_bank[l] == SHARED_BANK_W'(b));
      end
      bank_first[b] = lsu_lowest(bank_lanes[b]);

      bank_row[b]   = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        bank_row[b] = bank_row[b] | (lane_row[l] & {SHARED_ROW_W{bank_first[b][l]}});
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        bank_served[b][l] = bank_lanes[b][l] && (lane_row[l] == bank_row[b]);
      end
      bank_en[b] = (bank_lanes[b] != '0);
    end
  end

  always_comb begin
    served = '0;
    for (int b = 0; b < SHARED_BANKS; b++) begin
      served = served | bank_served[b];
    end
  end

  assign remaining_nxt = remaining & ~served;
  assign last = (remaining_nxt == '0);

  // Store bytes per bank
  // Each byte of a bank's word takes the highest served lane that writes it.
  always_comb begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      bank_byte_en[b] = '0;
      bank_data[b] = '0;
      for (int k = 0; k < WORD_BYTES; k++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          byte_lanes[b][k][l] = bank_served[b][l] && i_uop.byte_en[l][k];
        end
        byte_winner[b][k]  = lsu_highest(byte_lanes[b][k]);
        bank_byte_en[b][k] = (byte_lanes[b][k] != '0);
        for (int l = 0; l < NUM_LANES; l++) begin
          bank_data[b][k*BYTE_BITS+:BYTE_BITS] = bank_data[b][k*BYTE_BITS+:BYTE_BITS]
              | (i_uop.data[l][k*BYTE_BITS+:BYTE_BITS] & {BYTE_BITS{byte_winner[b][k][l]}});
        end
      end
    end
  end

  always_comb begin
    split.entry = i_uop.entry;
    split.op = i_uop.op;
    split.last = last;
    split.lanes = served;
    split.bank_en = bank_en;
    split.row = bank_row;
    split.byte_en = bank_byte_en;
    split.data = bank_data;
  end

  // Emit and release
  // While A4 holds a merge, the write-back register takes the banks in the
  // next cycle, so nothing enters A3 then. Both facts are registered.
  assign hold = (a4_merge_r != '0);
  assign emit = i_uop_valid && (remaining != '0) && !hold;
  assign empty = i_uop_valid && (remaining == '0);
  assign o_uop_ready = empty || (emit && last);
  assign o_done_valid = empty;
  assign o_done_entry = i_uop.entry;
  assign o_replay = emit && started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      remaining_r <= '0;
    end else if (emit) begin
      started_r   <= !last;
      remaining_r <= remaining_nxt;
    end
  end

  // A3 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a3_valid_r <= 1'b0;
    end else begin
      a3_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      a3_r <= split;
    end
  end

  // Bank access
  // A 32-bit store writes its words here. A narrower one reads them for the
  // merge, as a load does, even where its lanes cover every byte, so each
  // of its accesses holds A3 for exactly one cycle.
  always_comb begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      a3_write[b] = a3_valid_r && a3_r.op.store && (a3_r.op.size == SIZE_32) && a3_r.bank_en[b];
      a3_merge[b] = a3_valid_r && a3_r.op.store && (a3_r.op.size != SIZE_32) && a3_r.bank_en[b];
    end
  end

  for (genvar b = 0; b < SHARED_BANKS; b++) begin : g_bank
    logic                    bank_enable;
    logic                    bank_write;
    logic [SHARED_ROW_W-1:0] bank_addr;
    logic [      DATA_W-1:0] bank_wdata;

    // The write-back register never meets an access in A3
    assign bank_enable = wb_valid_r[b] || (a3_valid_r && a3_r.bank_en[b]);
    assign bank_write  = wb_valid_r[b] || a3_write[b];
    assign bank_addr   = wb_valid_r[b] ? wb_row_r[b] : a3_r.row[b];
    assign bank_wdata  = wb_valid_r[b] ? wb_data_r[b] : a3_r.data[b];

    cws_sram_1rw #(
        .DEPTH(SHARED_ROWS),
        .WIDTH(DATA_W)
    ) u_bank (
        .i_clk(i_clk),
        .i_enable(bank_enable),
        .i_write(bank_write),
        .i_addr(bank_addr),
        .i_wdata(bank_wdata),
        .o_rdata(bank_rdata[b])
    );
  end

  always_comb begin
    a4_nxt.entry = a3_r.entry;
    a4_nxt.last = a3_r.last;
    a4_nxt.lanes = a3_r.lanes;
    a4_nxt.row = a3_r.row;
    a4_nxt.byte_en = a3_r.byte_en;
    a4_nxt.data = a3_r.data;
  end

  // A4 register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a4_valid_r <= 1'b0;
      a4_merge_r <= '0;
    end else begin
      a4_valid_r <= a3_valid_r;
      a4_merge_r <= a3_merge;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a3_valid_r) begin
      a4_r <= a4_nxt;
    end
  end

  // Bank data out
  // A bank read in A3 missed a merge that the write-back register writes
  // now, so the register's word is taken instead. The read data is used
  // only in the cycle after its read, before that write lands.
  always_comb begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      forward[b]   = wb_valid_r[b] && (wb_row_r[b] == a4_r.row[b]);
      read_word[b] = forward[b] ? wb_data_r[b] : bank_rdata[b];
      for (int k = 0; k < WORD_BYTES; k++) begin
        wb_data_nxt[b][k*BYTE_BITS+:BYTE_BITS] = a4_r.byte_en[b][k]
            ? a4_r.data[b][k*BYTE_BITS+:BYTE_BITS] : read_word[b][k*BYTE_BITS+:BYTE_BITS];
      end
    end
  end

  // Write-back register
  // A younger store that writes the whole word in A3 right now supersedes
  // the merge, which would otherwise land on top of it one cycle later.
  always_comb begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      superseded[b] = a3_write[b] && (a3_r.row[b] == a4_r.row[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= '0;
    end else begin
      wb_valid_r <= a4_merge_r & ~superseded;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < SHARED_BANKS; b++) begin
      if (a4_merge_r[b]) begin
        wb_row_r[b]  <= a4_r.row[b];
        wb_data_r[b] <= wb_data_nxt[b];
      end
    end
  end

  // A5 record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a5_valid_r <= 1'b0;
    end else begin
      a5_valid_r <= a4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a4_valid_r) begin
      a5_r.entry <= a4_r.entry;
      a5_r.last  <= a4_r.last;
      a5_r.lanes <= a4_r.lanes;
      a5_r.data  <= read_word;
    end
  end

  assign o_result_valid = a5_valid_r;
  assign o_result = a5_r;

  // Assertions
`ifndef SYNTHESIS
  a_started_has_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> (remaining_r != '0))
  else $error("cws_lsu_shared: micro-op started with no lane left");

  a_started_keeps_uop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> i_uop_valid)
  else $error("cws_lsu_shared: micro-op withdrawn before its last access");

  a_uop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_uop_valid && !o_uop_ready) |=> (i_uop_valid && $stable(
      i_uop
  )))
  else $error("cws_lsu_shared: micro-op changed before it was released");

  a_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_uop_ready |-> i_uop_valid)
  else $error("cws_lsu_shared: release without a micro-op");

  a_access_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> (served != '0))
  else $error("cws_lsu_shared: access serves no lane");

  a_served_on_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> ((served & ~remaining) == '0))
  else $error("cws_lsu_shared: served lane was not remaining");

  a_write_back_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wb_valid_r != '0) |-> !a3_valid_r)
  else $error("cws_lsu_shared: write-back register met an access in A3");

  a_merge_then_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |=> !a3_valid_r)
  else $error("cws_lsu_shared: access entered A3 while the write-back register writes");

  // Banks read by the access in A4, kept for the merge check only
  logic [SHARED_BANKS-1:0] check_read_r;

  always_ff @(posedge i_clk) begin
    if (a3_valid_r) begin
      check_read_r <= a3_r.bank_en & ~a3_write;
    end
  end

  a_merge_is_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold |-> (a4_valid_r && ((a4_merge_r & ~check_read_r) == '0)))
  else $error("cws_lsu_shared: merge without a read of its bank");

  // Cover points
  c_forward_from_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      a4_valid_r && ((forward & check_read_r) != '0));
`endif

endmodule
