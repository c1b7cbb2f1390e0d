// ============================================================================
// fakeregfile_32x46.v : behavioural model of the ASAP7 register file
// ============================================================================
module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);

  localparam DEPTH = 32;
  localparam WIDTH = 46;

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
