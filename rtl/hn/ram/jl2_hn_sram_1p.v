// ============================================================================
// jl2_hn_sram_1p.v : one-port RAM, flops or SRAM macro tiles
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_sram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 256,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input              clk,
    input              ce,
    input              we,
    input  [   AW-1:0] addr,
    input  [WIDTH-1:0] wr_data,
    output [WIDTH-1:0] rd_data
);

  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_BITS = 4096;

  // --------------------------------------------------------------------------
  // Tile choice
  // --------------------------------------------------------------------------
  localparam TILE_DEPTH = (DEPTH >= 256) ? 256 : 64;
  localparam TILE_WIDTH = 256;
  localparam TILE_AW = $clog2(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLS * TILE_WIDTH;

  generate
    if (BITS <= FLOP_BITS) begin : g_flop

      // ======================================================================
      // Flop array
      // ======================================================================
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (ce && we) mem[addr] <= wr_data;
        if (ce && !we) rd_data_reg <= mem[addr];
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macro

      // ======================================================================
      // Macro tiling
      // ======================================================================
      wire [  TILE_AW-1:0] tile_addr;
      wire [    ROW_W-1:0] row;
      wire [PAD_WIDTH-1:0] wr_data_pad;
      wire [PAD_WIDTH-1:0] row_data    [0:ROWS-1];
      reg  [    ROW_W-1:0] rd_row_reg;

      // Address split
      if (AW > TILE_AW) begin : g_deep
        assign tile_addr = addr[TILE_AW-1:0];
        assign row       = addr[AW-1:TILE_AW];
      end else begin : g_shallow
        assign tile_addr = {{(TILE_AW - AW) {1'b0}}, addr};
        assign row       = {ROW_W{1'b0}};
      end

      // Pad bits are written as zero, because every write carries a whole row
      if (PAD_WIDTH > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};
      end else begin : g_nopad
        assign wr_data_pad = wr_data;
      end

      always @(posedge clk) begin
        if (ce && !we) rd_row_reg <= row;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_ce = ce && (row == r[ROW_W-1:0]);

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          if (TILE_DEPTH == 256) begin : g_t256
            fakeram7_256x256 u_tile (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_t64
            fakeram7_64x256 u_tile (
                .clk    (clk),
                .ce_in  (row_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // Row select, registered with the read
      wire [PAD_WIDTH-1:0] rd_data_pad = row_data[rd_row_reg];
      assign rd_data = rd_data_pad[WIDTH-1:0];

      if (PAD_WIDTH > WIDTH) begin : g_pad_unused
        wire unused_pad = ^rd_data_pad[PAD_WIDTH-1:WIDTH];
      end

    end
  endgenerate

endmodule
