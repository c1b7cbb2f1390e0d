// ============================================================================
// jl2_tag_array.v : core and snoop tag copies with reset walk
// ============================================================================
`include "jl2_defs.vh"

module jl2_tag_array #(
    parameter CAPACITY    = 262144,
    parameter WAYS        = 8,
    parameter PADDR_WIDTH = 48,
    parameter SETS        = CAPACITY / (64 * WAYS),
    parameter SET_W       = (SETS > 1) ? $clog2(SETS) : 1,
    parameter LINE_W      = PADDR_WIDTH - `JL2_LINE_OFFSET,
    parameter TAG_W       = LINE_W - SET_W,
    parameter ENTRY_W     = TAG_W + `JL2_STATE_W,
    parameter ROW_W       = WAYS * ENTRY_W
) (
    input clk,
    input rst_n,

    output init_done,

    // Core copy read
    input              core_rd_en,
    input  [SET_W-1:0] core_rd_set,
    output [ROW_W-1:0] core_rd_row,

    // Snoop copy read
    input              snp_rd_en,
    input  [SET_W-1:0] snp_rd_set,
    output [ROW_W-1:0] snp_rd_row,

    // Write to both copies
    input             wr_en,
    input [SET_W-1:0] wr_set,
    input [ROW_W-1:0] wr_row
);

  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  // --------------------------------------------------------------------------
  // Tag-clearing walk
  // --------------------------------------------------------------------------
  reg             walk_reg;
  reg             walk_next;
  reg [SET_W-1:0] walk_set_reg;
  reg [SET_W-1:0] walk_set_next;
  reg             init_done_reg;
  reg             init_done_next;

  always @(*) begin
    walk_next      = walk_reg;
    walk_set_next  = walk_set_reg;
    init_done_next = init_done_reg;
    if (walk_reg) begin
      walk_set_next = walk_set_reg + 1'b1;
      if (walk_set_reg == LAST_SET) begin
        walk_next      = 1'b0;
        init_done_next = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg      <= 1'b1;
      walk_set_reg  <= {SET_W{1'b0}};
      init_done_reg <= 1'b0;
    end else begin
      walk_reg      <= walk_next;
      walk_set_reg  <= walk_set_next;
      init_done_reg <= init_done_next;
    end
  end

  assign init_done = init_done_reg;

  // --------------------------------------------------------------------------
  // Shared write port, walk first
  // --------------------------------------------------------------------------
  // An all-zero row is every way in state I.
  wire             array_wr_en = walk_reg | wr_en;
  wire [SET_W-1:0] array_wr_set = walk_reg ? walk_set_reg : wr_set;
  wire [ROW_W-1:0] array_wr_row = walk_reg ? {ROW_W{1'b0}} : wr_row;

  // --------------------------------------------------------------------------
  // Tag copies
  // --------------------------------------------------------------------------
  jl2_sram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_core_tags (
      .clk    (clk),
      .rd_en  (core_rd_en),
      .rd_addr(core_rd_set),
      .rd_data(core_rd_row),
      .wr_en  (array_wr_en),
      .wr_addr(array_wr_set),
      .wr_data(array_wr_row)
  );

  jl2_sram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_snoop_tags (
      .clk    (clk),
      .rd_en  (snp_rd_en),
      .rd_addr(snp_rd_set),
      .rd_data(snp_rd_row),
      .wr_en  (array_wr_en),
      .wr_addr(array_wr_set),
      .wr_data(array_wr_row)
  );

endmodule
