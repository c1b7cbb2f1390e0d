// ============================================================================
// jl2_regfile_model.v : behavioural model of an ASAP7 register file
// ============================================================================

module jl2_regfile_model #(
    parameter DEPTH = 32,
    parameter WIDTH = 46,
    // Derived width, never overridden
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input              rclk,
    input              wclk,
    input              ren_in,
    input  [   AW-1:0] raddr_in,
    output [WIDTH-1:0] rdata_out,
    input              wen_in,
    input  [   AW-1:0] waddr_in,
    input  [WIDTH-1:0] wdata_in,
    input  [WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Power-up contents, one random value per row. Verilator would give every
  // row of the array the same start value, so a read of an unwritten row
  // could pass unnoticed. Each row takes whole 32-bit draws, because a loop
  // over bits is unrolled for every tile and slows the build.
`ifndef FORMAL
  localparam DRAWS = (WIDTH + 31) / 32;

  integer init_row;
  integer init_word;
  /* verilator lint_off UNUSEDSIGNAL */  // draw bits above WIDTH are dropped
  reg [DRAWS*32-1:0] init_draw;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    for (init_row = 0; init_row < DEPTH; init_row = init_row + 1) begin
      for (init_word = 0; init_word < DRAWS; init_word = init_word + 1) begin
        init_draw[init_word*32+:32] = $random;
      end
      mem[init_row] = init_draw[WIDTH-1:0];
    end
  end
`endif

  // Bit-masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, old data on a same-cycle write
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_reg;

endmodule
