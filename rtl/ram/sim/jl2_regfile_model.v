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
  // could pass unnoticed.
`ifndef FORMAL
  integer init_row;
  integer init_bit;
  reg [31:0] init_draw;

  initial begin
    for (init_row = 0; init_row < DEPTH; init_row = init_row + 1) begin
      for (init_bit = 0; init_bit < WIDTH; init_bit = init_bit + 1) begin
        init_draw = $random;
        mem[init_row][init_bit] = ^init_draw;
      end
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
