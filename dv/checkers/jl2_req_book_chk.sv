// ============================================================================
// jl2_req_book_chk.sv : MSHR flags of the book follow allocation
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_book_chk #(
    parameter int MSHRS  = 16,
    parameter int MSHR_W = 4
) (
    input logic clk,
    input logic rst_n
);

  // MSHR events, the same signals for the book and the MSHR file
  wire               alloc = jl2_top.mshr_alloc_valid;
  wire  [MSHR_W-1:0] alloc_idx = jl2_top.mshr_alloc_idx;
  wire               retire = jl2_top.mshr_retire_valid;
  wire  [MSHR_W-1:0] retire_idx = jl2_top.mshr_retire_idx;
  wire  [ MSHRS-1:0] valid_vec = jl2_top.u_mshr.valid_vec;
  wire  [ MSHRS-1:0] free_vec = jl2_top.u_mshr.free_vec;

  // Entries written by an allocation since their last retire, with the
  // priority of the book's flag update (allocation last)
  logic [ MSHRS-1:0] live_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) live_reg <= '0;
    else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (retire && retire_idx == MSHR_W'(m)) live_reg[m] <= 1'b0;
        if (alloc && alloc_idx == MSHR_W'(m)) live_reg[m] <= 1'b1;
      end
    end
  end

  // An entry that can match a lookup holds the flags of its own allocation,
  // so a retire write to the flags of a free entry is never read
  wire alloc_free = !alloc || free_vec[alloc_idx];
  wire retire_clear = !retire || !valid_vec[retire_idx];
  wire valid_live = (valid_vec & ~live_reg) == '0;

`ifdef FORMAL
`ifdef FV_BOOK
  // Reset in the first cycle of the proof
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  always_comb if (first_reg) assume (!rst_n);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free);
  a_retire_clear :
  assert property (@(posedge clk) disable iff (!rst_n) retire_clear);
  a_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n) valid_live);
`endif
`else
  a_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n) valid_live)
  else
    $error("%m: MSHR valid without an allocation since its retire (%b, %b)", valid_vec, live_reg);
`endif

endmodule

bind jl2_top jl2_req_book_chk #(
    .MSHRS (MSHRS),
    .MSHR_W(MSHR_W)
) u_jl2_req_book_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
