// Single-port RAM wrapper with the read data registered in the RAM. With
// CWS_ASAP7_MACROS defined, arrays over 4,096 bits of 128 or 256 rows, or of
// 64 rows or fewer, are tiled from ASAP7 fakeram macros side by side. Arrays
// of 256 rows take 256-bit macros once they are at least 256 bits wide, and
// 32-bit ones below that. Every other array, and every array in plain
// simulation, is built from flops.

module cws_sram_1rw #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int MACRO_MIN_BITS = 4096;
  localparam int TALL_DEPTH = 128;
  localparam int TALL_WIDTH = 64;
  localparam int DEEP_DEPTH = 256;
  localparam int DEEP_WIDTH = 32;
  localparam int WIDE_DEPTH = 64;
  localparam int WIDE_WIDTH = 256;
  localparam int SQUARE_DEPTH = 256;
  localparam int SQUARE_WIDTH = 256;

  // Implementation choice
`ifdef CWS_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit LARGE = MACROS && (DEPTH * WIDTH > MACRO_MIN_BITS);
  localparam bit USE_TALL = LARGE && (DEPTH == TALL_DEPTH);
  localparam bit USE_SQUARE = LARGE && (DEPTH == SQUARE_DEPTH) && (WIDTH >= SQUARE_WIDTH);
  localparam bit USE_DEEP = LARGE && (DEPTH == DEEP_DEPTH) && !USE_SQUARE;
  localparam bit USE_WIDE = LARGE && (DEPTH <= WIDE_DEPTH);

  if (USE_TALL || USE_SQUARE || USE_DEEP || USE_WIDE) begin : g_macro
    localparam int TILE_WIDTH = USE_TALL ? TALL_WIDTH
        : (USE_SQUARE ? SQUARE_WIDTH : (USE_DEEP ? DEEP_WIDTH : WIDE_WIDTH));
    localparam int TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int PAD_WIDTH = TILES * TILE_WIDTH;

    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] rdata_pad;

    assign wdata_pad = PAD_WIDTH'(i_wdata);
    assign o_rdata   = rdata_pad[WIDTH-1:0];

    // Tiles side by side, one address for all
    for (genvar t = 0; t < TILES; t++) begin : g_tile
      if (USE_TALL) begin : g_tall
        fakeram7_128x64 u_ram (
            .clk    (i_clk),
            .ce_in  (i_enable),
            .we_in  (i_write),
            .addr_in(i_addr),
            .wd_in  (wdata_pad[t*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_pad[t*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (USE_SQUARE) begin : g_square
        fakeram7_256x256 u_ram (
            .clk    (i_clk),
            .ce_in  (i_enable),
            .we_in  (i_write),
            .addr_in(i_addr),
            .wd_in  (wdata_pad[t*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_pad[t*TILE_WIDTH+:TILE_WIDTH])
        );
      end else if (USE_DEEP) begin : g_deep
        fakeram7_256x32 u_ram (
            .clk    (i_clk),
            .ce_in  (i_enable),
            .we_in  (i_write),
            .addr_in(i_addr),
            .wd_in  (wdata_pad[t*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_pad[t*TILE_WIDTH+:TILE_WIDTH])
        );
      end else begin : g_wide
        // Rows past DEPTH are never addressed
        localparam int WIDE_ADDR_W = $clog2(WIDE_DEPTH);

        fakeram7_64x256 u_ram (
            .clk    (i_clk),
            .ce_in  (i_enable),
            .we_in  (i_write),
            .addr_in(WIDE_ADDR_W'(i_addr)),
            .wd_in  (wdata_pad[t*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (rdata_pad[t*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    if (PAD_WIDTH > WIDTH) begin : g_pad
      // Padding bits of the last tile are written as zero and never read
      logic unused_pad;
      assign unused_pad = ^rdata_pad[PAD_WIDTH-1:WIDTH];
    end

  end else begin : g_flops
    // Contents are not reset, as in the macros. Every row is written before
    // it is read, so a reset network on the array would only cost area.
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_enable && i_write) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable && !i_write) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

  // Assertions
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_enable |-> (int'(i_addr) < DEPTH))
  else $error("cws_sram_1rw: address %0d outside %0d rows", i_addr, DEPTH);
`endif

endmodule
