// ============================================================================
// jl2_fv_core.sv : free core requests for the proofs
// ============================================================================
`include "jl2_defs.vh"

module jl2_fv_core #(
    parameter int PADDR_WIDTH = 32,
    parameter int ID_BITS     = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [PADDR_WIDTH-7:0] line_a,
    input logic [PADDR_WIDTH-7:0] line_b,

    output logic                   req_valid,
    input  logic                   req_ready,
    output logic [            3:0] req_op,
    output logic [            5:0] req_id,
    output logic [PADDR_WIDTH-1:0] req_addr,
    output logic [            2:0] req_size,
    output logic [          255:0] req_wdata,
    output logic [           31:0] req_wstrb,
    output logic [            3:0] req_amo,

    input  logic       rsp_valid,
    output logic       rsp_ready,
    input  logic [5:0] rsp_id,
    input  logic       rsp_last,

    // Free choices
    input logic               free_valid,
    input logic [        3:0] free_op,
    input logic [ID_BITS-1:0] free_id,
    input logic               free_line,
    input logic [        5:0] free_offset,
    input logic [        2:0] free_size,
    input logic [        1:0] free_data,
    input logic [       31:0] free_wstrb,
    input logic [        3:0] free_amo,
    input logic               free_rsp_ready
);

  localparam int IDS = 1 << ID_BITS;

  // ==========================================================================
  // Held request
  // ==========================================================================
  // A request refused by ready is presented again unchanged, and an ID is
  // used only once its response has ended.
  logic                   hold_reg;
  logic [            3:0] op_reg;
  logic [ID_BITS-1:0]     id_reg;
  logic [PADDR_WIDTH-1:0] addr_reg;
  logic [            2:0] size_reg;
  logic [            1:0] data_reg;
  logic [           31:0] wstrb_reg;
  logic [            3:0] amo_reg;
  logic [        IDS-1:0] open_reg;

  wire [PADDR_WIDTH-1:0] free_addr = {free_line ? line_b : line_a, free_offset};
  wire [        1:0] data = hold_reg ? data_reg : free_data;

  assign req_valid = hold_reg || (free_valid && !open_reg[free_id]);
  assign req_op    = hold_reg ? op_reg : free_op;
  assign req_id    = {{(6 - ID_BITS) {1'b0}}, hold_reg ? id_reg : free_id};
  assign req_addr  = hold_reg ? addr_reg : free_addr;
  assign req_size  = hold_reg ? size_reg : free_size;
  assign req_wdata = {128{data}};
  assign req_wstrb = hold_reg ? wstrb_reg : free_wstrb;
  assign req_amo   = hold_reg ? amo_reg : free_amo;
  assign rsp_ready = free_rsp_ready;

  wire accept = req_valid && req_ready;
  wire done   = rsp_valid && rsp_ready && rsp_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 1'b0;
      open_reg <= '0;
    end else begin
      hold_reg <= req_valid && !req_ready;
      if (done) open_reg[rsp_id[ID_BITS-1:0]] <= 1'b0;
      if (accept) open_reg[req_id[ID_BITS-1:0]] <= 1'b1;
    end
    op_reg    <= req_op;
    id_reg    <= req_id[ID_BITS-1:0];
    addr_reg  <= req_addr;
    size_reg  <= req_size;
    data_reg  <= data;
    wstrb_reg <= req_wstrb;
    amo_reg   <= req_amo;
  end

endmodule
