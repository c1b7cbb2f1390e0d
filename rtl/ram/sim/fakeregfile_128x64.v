// ============================================================================
// fakeregfile_128x64.v : behavioural model of the ASAP7 register file
// ============================================================================
module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  localparam DEPTH = 128;
  localparam WIDTH = 64;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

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
