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

  wire [WIDTH-1:0] row_data  [0:DEPTH-1];
  reg  [WIDTH-1:0] rdata_reg;

  // Rows are separate registers rather than one array, because Verilator
  // gives every element of an array the same random start value. Each row
  // then starts from its own value under +verilator+rand+reset+2, and from X
  // in Icarus, so a read of an unwritten row shows in the data.
  genvar row;
  generate
    for (row = 0; row < DEPTH; row = row + 1) begin : g_row
      reg [WIDTH-1:0] row_reg;

      // Bit-masked write
      always @(posedge wclk) begin
        if (wen_in && (waddr_in == row[AW-1:0])) begin
          row_reg <= (row_reg & ~wmask_in) | (wdata_in & wmask_in);
        end
      end

      assign row_data[row] = row_reg;
    end
  endgenerate

  // Read, old data on a same-cycle write
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_reg <= row_data[raddr_in];
    end
  end

  assign rdata_out = rdata_reg;

endmodule
