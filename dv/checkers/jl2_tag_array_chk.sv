// ============================================================================
// jl2_tag_array_chk.sv : tag array walk assertions
// ============================================================================
module jl2_tag_array_chk #(
    parameter int SETS  = 512,
    parameter int SET_W = 9
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_done,
    input logic             snp_rd_en,
    input logic             wr_en,
    input logic             walk_reg,
    input logic [SET_W-1:0] walk_set_reg
);

  // Cycles since reset, saturating
  int walk_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) walk_cycles <= 0;
    else if (walk_cycles < SETS + 2) walk_cycles <= walk_cycles + 1;
  end

  // --------------------------------------------------------------------------
  // Walk
  // --------------------------------------------------------------------------
  a_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  a_done_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(init_done) |-> walk_cycles == SETS);

  a_walk_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) walk_reg != init_done);

  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n) walk_reg && $past(
      walk_reg
  ) && $past(
      rst_n
  ) |-> walk_set_reg == $past(
      walk_set_reg
  ) + 1'b1);

  // No snoop and no pipeline write reach the arrays before the walk ends.
  a_no_write_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !wr_en);

  a_no_snoop_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !snp_rd_en);

endmodule

bind jl2_tag_array jl2_tag_array_chk #(
    .SETS (SETS),
    .SET_W(SET_W)
) u_tag_array_chk (.*);
