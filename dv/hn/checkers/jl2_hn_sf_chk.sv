// ============================================================================
// jl2_hn_sf_chk.sv : snoop filter bank and walk assertions
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_sf_chk #(
    parameter int SF_ENTRIES = 8192,
    parameter int SF_WAYS    = 8,
    parameter int SET_W      = $clog2(SF_ENTRIES / SF_WAYS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             sf_rd_en,
    input logic [SET_W-1:0] sf_rd_set,
    input logic             sf_wr_en,
    input logic [SET_W-1:0] sf_wr_set,
    input logic             sf_ready
);

  localparam int SF_SETS = SF_ENTRIES / SF_WAYS;
  localparam int WALK_BOUND = SF_SETS / `JL2_HN_SF_BANKS + 8;

  // --------------------------------------------------------------------------
  // One access per bank and cycle
  // --------------------------------------------------------------------------
  a_bank_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_rd_en && sf_wr_en) |-> (sf_rd_set[1:0] != sf_wr_set[1:0]));

  a_access_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) (sf_rd_en || sf_wr_en) |-> sf_ready);

  // --------------------------------------------------------------------------
  // Clearing walk
  // --------------------------------------------------------------------------
  a_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) sf_ready |=> sf_ready);

  int walk_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n) walk_cycles <= 0;
    else if (!sf_ready && walk_cycles < WALK_BOUND) walk_cycles <= walk_cycles + 1;
  end

  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n) walk_cycles < WALK_BOUND);

endmodule

bind jl2_hn_sf jl2_hn_sf_chk #(
    .SF_ENTRIES(SF_ENTRIES),
    .SF_WAYS   (SF_WAYS)
) u_sf_chk (.*);
