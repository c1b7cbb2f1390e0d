// ============================================================================
// jl2_hn_sf.v : snoop filter arrays, banks and clearing walk
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_sf #(
    parameter NCACHES     = 64,
    parameter SF_ENTRIES  = 8192,
    parameter SF_WAYS     = 8,
    parameter SLICE_BITS  = 6,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter NODE_W      = (NCACHES > 1) ? $clog2(NCACHES) : 1,
    parameter SET_W       = $clog2(SF_ENTRIES / SF_WAYS),
    parameter TAG_W       = LINE_W - SLICE_BITS - SET_W,
    parameter WAY_BITS    = TAG_W + 2 + NODE_W + NCACHES,
    parameter ROW_W       = SF_WAYS * WAY_BITS + SF_WAYS - 1
) (
    input clk,
    input rst_n,

    // Read at H0, row returned at H1
    input              sf_rd_en,
    input  [SET_W-1:0] sf_rd_set,
    output [ROW_W-1:0] sf_rd_row,

    // Write at H3
    input             sf_wr_en,
    input [SET_W-1:0] sf_wr_set,
    input [ROW_W-1:0] sf_wr_row,

    output sf_ready
);

  localparam BANKS = `JL2_HN_SF_BANKS;
  localparam BANK_W = `JL2_HN_SF_BANK_W;
  localparam ROWS = (SF_ENTRIES / SF_WAYS) / BANKS;
  localparam ROW_AW = $clog2(ROWS);

  wire [BANK_W-1:0] rd_bank = sf_rd_set[BANK_W-1:0];
  wire [BANK_W-1:0] wr_bank = sf_wr_set[BANK_W-1:0];
  wire [ROW_AW-1:0] rd_addr = sf_rd_set[SET_W-1:BANK_W];
  wire [ROW_AW-1:0] wr_addr = sf_wr_set[SET_W-1:BANK_W];

  // ==========================================================================
  // Clearing walk
  // ==========================================================================
  reg               walk_reg;
  reg  [ROW_AW-1:0] walk_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg     <= 1'b1;
      walk_row_reg <= {ROW_AW{1'b0}};
    end else if (walk_reg) begin
      walk_row_reg <= walk_row_reg + {{(ROW_AW - 1) {1'b0}}, 1'b1};
      if (&walk_row_reg) walk_reg <= 1'b0;
    end
  end

  assign sf_ready = !walk_reg;

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [ROW_W-1:0] bank_row[0:BANKS-1];
  reg [BANK_W-1:0] rd_bank_reg;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire              write = sf_wr_en && (wr_bank == b);
      wire              read = sf_rd_en && (rd_bank == b);
      wire [ROW_AW-1:0] addr = walk_reg ? walk_row_reg : write ? wr_addr : rd_addr;

      jl2_hn_sram_1p #(
          .DEPTH(ROWS),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk    (clk),
          .ce     (walk_reg || write || read),
          .we     (walk_reg || write),
          .addr   (addr),
          .wr_data(walk_reg ? {ROW_W{1'b0}} : sf_wr_row),
          .rd_data(bank_row[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (sf_rd_en) rd_bank_reg <= rd_bank;
  end

  assign sf_rd_row = bank_row[rd_bank_reg];

endmodule
