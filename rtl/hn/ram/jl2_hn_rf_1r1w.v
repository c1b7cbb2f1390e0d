// ============================================================================
// jl2_hn_rf_1r1w.v : one-read one-write register file, flops or tiles
// ============================================================================

module jl2_hn_rf_1r1w #(
    parameter DEPTH = 32,
    parameter WIDTH = 256,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input              clk,
    input              rd_en,
    input  [   AW-1:0] rd_addr,
    output [WIDTH-1:0] rd_data,
    input              wr_en,
    input  [   AW-1:0] wr_addr,
    input  [WIDTH-1:0] wr_data
);

  localparam BITS = DEPTH * WIDTH;
  localparam FLOP_BITS = 4096;

  // --------------------------------------------------------------------------
  // Tile choice
  // --------------------------------------------------------------------------
  localparam TILE_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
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
      reg [WIDTH-1:0] mem         [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_tiles

      // ======================================================================
      // Register-file tiles
      // ======================================================================
      wire [  TILE_AW-1:0] tile_rd_addr;
      wire [  TILE_AW-1:0] tile_wr_addr;
      wire [    ROW_W-1:0] rd_row;
      wire [    ROW_W-1:0] wr_row;
      wire [PAD_WIDTH-1:0] wr_data_pad;
      wire [PAD_WIDTH-1:0] wr_mask_pad;
      wire [PAD_WIDTH-1:0] row_data     [0:ROWS-1];
      reg  [    ROW_W-1:0] rd_row_reg;

      // Address split
      if (AW > TILE_AW) begin : g_deep
        assign tile_rd_addr = rd_addr[TILE_AW-1:0];
        assign tile_wr_addr = wr_addr[TILE_AW-1:0];
        assign rd_row       = rd_addr[AW-1:TILE_AW];
        assign wr_row       = wr_addr[AW-1:TILE_AW];
      end else begin : g_shallow
        assign tile_rd_addr = {{(TILE_AW - AW) {1'b0}}, rd_addr};
        assign tile_wr_addr = {{(TILE_AW - AW) {1'b0}}, wr_addr};
        assign rd_row       = {ROW_W{1'b0}};
        assign wr_row       = {ROW_W{1'b0}};
      end

      // Pad columns are never written
      if (PAD_WIDTH > WIDTH) begin : g_pad
        assign wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};
        assign wr_mask_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, {WIDTH{1'b1}}};
      end else begin : g_nopad
        assign wr_data_pad = wr_data;
        assign wr_mask_pad = {PAD_WIDTH{1'b1}};
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= rd_row;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_rd_en = rd_en & (rd_row == row[ROW_W-1:0]);
        wire row_wr_en = wr_en & (wr_row == row[ROW_W-1:0]);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 128) begin : g_t128
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (TILE_DEPTH == 64) begin : g_t64
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_t32
            fakeregfile_32x46 u_tile (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wen_in   (row_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // Row select follows the read by one cycle
      wire [PAD_WIDTH-1:0] rd_data_pad = row_data[rd_row_reg];
      assign rd_data = rd_data_pad[WIDTH-1:0];

      if (PAD_WIDTH > WIDTH) begin : g_pad_unused
        wire unused_pad = ^rd_data_pad[PAD_WIDTH-1:WIDTH];
      end

    end
  endgenerate

endmodule
