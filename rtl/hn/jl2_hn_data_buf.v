// ============================================================================
// jl2_hn_data_buf.v : line buffers of trackers and back-invalidation entries
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_data_buf #(
    parameter ENTRIES = 40,
    parameter EW      = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input clk,
    input rst_n,

    // Beats from the mesh, always written
    input                         in_wr_valid,
    input [               EW-1:0] in_wr_entry,
    input                         in_wr_beat,
    input [`JL2_HN_BEAT_BITS-1:0] in_wr_data,

    // Beats from memory, held off on a bank conflict
    input                          mem_wr_valid,
    output                         mem_wr_ready,
    input  [               EW-1:0] mem_wr_entry,
    input                          mem_wr_beat,
    input  [`JL2_HN_BEAT_BITS-1:0] mem_wr_data,

    // Grant data read, always served, data the next cycle
    input                          gnt_rd_valid,
    input  [               EW-1:0] gnt_rd_entry,
    input                          gnt_rd_beat,
    output [`JL2_HN_BEAT_BITS-1:0] gnt_rd_data,

    // Memory write data read, served when the grant read leaves its bank
    input                          w_rd_valid,
    output                         w_rd_ready,
    input  [               EW-1:0] w_rd_entry,
    input                          w_rd_beat,
    output [`JL2_HN_BEAT_BITS-1:0] w_rd_data
);

  // ==========================================================================
  // Banks
  // ==========================================================================
  // Entry e lives in bank e[1:0], row {e >> 2, beat}.
  localparam BANKS = 4;
  localparam BANK_LINES = (ENTRIES + BANKS - 1) / BANKS;
  localparam DEPTH = 2 * BANK_LINES;
  localparam RW = $clog2(DEPTH);

  wire [1:0] in_bank = in_wr_entry[1:0];
  wire [1:0] mem_bank = mem_wr_entry[1:0];
  wire [1:0] gnt_bank = gnt_rd_entry[1:0];
  wire [1:0] w_bank = w_rd_entry[1:0];

  wire [RW-1:0] in_row = {in_wr_entry[EW-1:2], in_wr_beat};
  wire [RW-1:0] mem_row = {mem_wr_entry[EW-1:2], mem_wr_beat};
  wire [RW-1:0] gnt_row = {gnt_rd_entry[EW-1:2], gnt_rd_beat};
  wire [RW-1:0] w_row = {w_rd_entry[EW-1:2], w_rd_beat};

  assign mem_wr_ready = !(mem_wr_valid && in_wr_valid && (in_bank == mem_bank));
  assign w_rd_ready   = !(gnt_rd_valid && (gnt_bank == w_bank));

  wire [`JL2_HN_BEAT_BITS-1:0] bank_rd_data[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire in_here = in_wr_valid && (in_bank == bank);
      wire mem_here = mem_wr_valid && mem_wr_ready && (mem_bank == bank);
      wire gnt_here = gnt_rd_valid && (gnt_bank == bank);
      wire w_here = w_rd_valid && w_rd_ready && (w_bank == bank);

      jl2_hn_rf_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(`JL2_HN_BEAT_BITS)
      ) u_rf (
          .clk    (clk),
          .rd_en  (gnt_here || w_here),
          .rd_addr(gnt_here ? gnt_row : w_row),
          .rd_data(bank_rd_data[bank]),
          .wr_en  (in_here || mem_here),
          .wr_addr(in_here ? in_row : mem_row),
          .wr_data(in_here ? in_wr_data : mem_wr_data)
      );
    end
  endgenerate

  // ==========================================================================
  // Read data select
  // ==========================================================================
  reg [1:0] gnt_bank_reg;
  reg [1:0] w_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_bank_reg <= 2'd0;
      w_bank_reg   <= 2'd0;
    end else begin
      if (gnt_rd_valid) begin
        gnt_bank_reg <= gnt_bank;
      end
      if (w_rd_valid && w_rd_ready) begin
        w_bank_reg <= w_bank;
      end
    end
  end

  assign gnt_rd_data = bank_rd_data[gnt_bank_reg];
  assign w_rd_data   = bank_rd_data[w_bank_reg];

endmodule
