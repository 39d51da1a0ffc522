// Global split (A2)
//
// Each cycle we take the lowest remaining lane of the micro-op, match every
// remaining lane against its line and emit one line access for the matched
// lanes, so a micro-op touching n lines takes n cycles. A store's bytes are
// placed at their line positions on the way. Accesses wait for A3 in a
// two-entry skid buffer, and A2 emits only while that buffer has a free
// entry by its registered fill level.

module cws_lsu_coalesce
  import cws_pkg::*;
  import cws_lsu_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Micro-op from A1, released with its last access
    input  logic                         i_uop_valid,
    output logic                         o_uop_ready,
    input  lsu_agu_t                     i_uop,
    // Micro-op that leaves A2 without an access
    output logic                         o_done_valid,
    output logic             [PMT_W-1:0] o_done_entry,
    // Line access toward A3
    output logic                         o_access_valid,
    input  logic                         i_access_ready,
    output lsu_line_access_t             o_access
);

  localparam int BYTE_BITS = 8;

  // Split state
  logic                                                               started_r;
  logic             [  NUM_LANES-1:0]                                 remaining_r;
  logic             [  NUM_LANES-1:0]                                 remaining;
  logic             [  NUM_LANES-1:0]                                 remaining_nxt;
  logic                                                               emit;
  logic                                                               empty;
  logic                                                               last;
  logic                                                               access_room;

  // Line match
  logic             [  NUM_LANES-1:0][LINE_ADDR_W-1:0]                lane_line;
  logic             [  NUM_LANES-1:0][ WORD_SEL_W-1:0]                lane_word;
  logic             [  NUM_LANES-1:0]                                 first;
  logic             [LINE_ADDR_W-1:0]                                 first_line;
  logic             [  NUM_LANES-1:0]                                 match;

  // Store placement
  logic             [ LINE_WORDS-1:0][  NUM_LANES-1:0]                word_lanes;
  logic             [ LINE_WORDS-1:0][ WORD_BYTES-1:0][NUM_LANES-1:0] byte_lanes;
  logic             [ LINE_WORDS-1:0][ WORD_BYTES-1:0][NUM_LANES-1:0] byte_winner;
  lsu_line_access_t                                                   access;

  assign remaining = started_r ? remaining_r : i_uop.lanes;

  // Lane fields
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_line[l] = i_uop.word_addr[l][WORD_ADDR_W-1:WORD_SEL_W];
      lane_word[l] = i_uop.word_addr[l][WORD_SEL_W-1:0];
    end
  end

  // Lowest remaining lane and its line
  assign first = lsu_lowest(remaining);

  always_comb begin
    first_line = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      first_line = first_line | (lane_line[l] & {LINE_ADDR_W{first[l]}});
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      match[l] = remaining[l] && (lane_line[l] == first_line);
    end
  end

  assign remaining_nxt = remaining & ~match;
  assign last = (remaining_nxt == '0);

  // Emit and release
  // A micro-op without lanes (all faulted, or an empty mask) leaves at once
  // and only tells the PMT.
  assign emit = i_uop_valid && (remaining != '0) && access_room;
  assign empty = i_uop_valid && (remaining == '0);
  assign o_uop_ready = empty || (emit && last);
  assign o_done_valid = empty;
  assign o_done_entry = i_uop.entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r   <= 1'b0;
      remaining_r <= '0;
    end else if (emit) begin
      started_r   <= !last;
      remaining_r <= remaining_nxt;
    end
  end

  // Store placement
  // Each line byte takes the highest matched lane that writes it.
  always_comb begin
    for (int w = 0; w < LINE_WORDS; w++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        word_lanes[w][l] = match[l] && (lane_word[l] == WORD_SEL_W'(w));
      end
      for (int k = 0; k < WORD_BYTES; k++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          byte_lanes[w][k][l] = word_lanes[w][l] && i_uop.byte_en[l][k];
        end
        byte_winner[w][k] = lsu_highest(byte_lanes[w][k]);
      end
    end
  end

  always_comb begin
    access.entry = i_uop.entry;
    access.op = i_uop.op;
    access.last = last;
    access.lanes = match;
    access.line = first_line;
    access.byte_en = '0;
    access.data = '0;
    for (int w = 0; w < LINE_WORDS; w++) begin
      for (int k = 0; k < WORD_BYTES; k++) begin
        access.byte_en[w*WORD_BYTES+k] = (byte_lanes[w][k] != '0);
        for (int l = 0; l < NUM_LANES; l++) begin
          access.data[(w*WORD_BYTES+k)*BYTE_BITS+:BYTE_BITS] =
              access.data[(w*WORD_BYTES+k)*BYTE_BITS+:BYTE_BITS]
              | (i_uop.data[l][k*BYTE_BITS+:BYTE_BITS] & {BYTE_BITS{byte_winner[w][k][l]}});
        end
      end
    end
  end

  // A2 to A3
  cws_lsu_skid #(
      .WIDTH($bits(lsu_line_access_t))
  ) u_access_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (emit),
      .o_ready(access_room),
      .i_data (access),
      .o_valid(o_access_valid),
      .i_pop  (i_access_ready && o_access_valid),
      .o_data (o_access)
  );

  // Assertions
`ifndef SYNTHESIS
  a_started_has_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> (remaining_r != '0))
  else $error("cws_lsu_coalesce: micro-op started with no lane left");

  a_started_keeps_uop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> i_uop_valid)
  else $error("cws_lsu_coalesce: micro-op withdrawn before its last access");

  a_uop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_uop_valid && !o_uop_ready) |=> (i_uop_valid && $stable(
      i_uop
  )))
  else $error("cws_lsu_coalesce: micro-op changed before it was released");

  a_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_uop_ready |-> i_uop_valid)
  else $error("cws_lsu_coalesce: release without a micro-op");

  a_remaining_shrinks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r |-> ((remaining_r & ~i_uop.lanes) == '0))
  else $error("cws_lsu_coalesce: remaining lane outside the micro-op's lanes");

  a_access_has_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> ((match & first) != '0))
  else $error("cws_lsu_coalesce: access without its first lane");

  a_load_no_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (emit && !i_uop.op.store) |-> (access.byte_en == '0))
  else $error("cws_lsu_coalesce: load access with byte enables");

  // Cover points
  c_access_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !access_room);
`endif

endmodule
