// Register-file bank proof: a read returns the latest earlier write of
// every lane of a tracked row

module cws_rf_bank_props
  import cws_pkg::*;
#(
    // Data bits compared per lane. Every bit of a lane takes the same path
    // through the buffer and the RAM, so the induction proof compares bit 0
    // only and the bounded proof compares the whole word.
    parameter int CHECK_BITS = DATA_W
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_read_valid,
    input logic        [ROW_W-1:0] i_read_row,
    input bank_write_t             i_write,
    input row_data_t               i_write_data,
    input logic        [      2:0] i_booked
);

  row_data_t       read_data;
  logic      [2:0] used;
  logic            drain_urgent;

  cws_rf_bank u_rf_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read_valid  (i_read_valid),
      .i_read_row    (i_read_row),
      .o_read_data   (read_data),
      .i_write       (i_write),
      .i_write_data  (i_write_data),
      .i_booked      (i_booked),
      .o_used        (used),
      .o_drain_urgent(drain_urgent)
  );

  // Reset in the first cycle only
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Input rules
  // The arbiter grants no read while the drain is urgent. Writes and
  // bookings hold a credit, so used plus booked entries never pass the
  // buffer size and a write always finds room.
  always_comb begin
    assume (i_rst_n == !init_r);
    if (i_rst_n) begin
      assume (({1'b0, used} + {1'b0, i_booked}) <= 4'(WBUF_ENTRIES));
      if (i_read_valid) begin
        assume (!drain_urgent);
      end
      if (i_write.valid) begin
        assume (used < 3'(WBUF_ENTRIES));
      end
    end
  end

  // Tracked row, an arbitrary constant
  logic [ROW_W-1:0] row_r;

  always_ff @(posedge i_clk) begin
    row_r <= row_r;
  end

  // Shadow of the tracked row
  // known_r marks the lanes written since reset. The expected value of a
  // read is taken from the shadow before this cycle's write lands.
  logic      [NUM_LANES-1:0] known_r;
  row_data_t                 shadow_r;
  logic                      check_r;
  logic      [NUM_LANES-1:0] expect_known_r;
  row_data_t                 expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
      check_r <= 1'b0;
    end else begin
      if (i_write.valid && (i_write.row == row_r)) begin
        known_r <= known_r | i_write.mask;
      end
      check_r <= i_read_valid && (i_read_row == row_r);
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (i_write.valid && (i_write.row == row_r) && i_write.mask[l]) begin
        shadow_r[l] <= i_write_data[l];
      end
    end
    expect_known_r <= known_r;
    expect_r       <= shadow_r;
  end

  // Read data
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    p_read_latest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(check_r && expect_known_r[l])
        || (read_data[l][CHECK_BITS-1:0] == expect_r[l][CHECK_BITS-1:0]));
  end

endmodule
