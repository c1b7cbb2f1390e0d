// ============================================================================
// jl2_inv_queue_cov.sv : invalidation queue cover points
// ============================================================================
module jl2_inv_queue_cov #(
    parameter int IQ_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic iq_full,
    input logic iq_marked_pending
);

  covergroup cg_inv_queue;
    cp_full: coverpoint iq_full {bins full = {1'b1};}
    cp_marked: coverpoint iq_marked_pending {bins marked = {1'b1};}
    full_x_marked: cross cp_full, cp_marked;
  endgroup

  // A queue of depth 0 reports full at all times and is left out
  if (IQ_DEPTH > 0) begin : g_queue
    cg_inv_queue inv_queue_cg = new;

    always @(posedge clk) begin
      if (rst_n) inv_queue_cg.sample();
    end
  end

endmodule

bind jl2_inv_queue jl2_inv_queue_cov #(.IQ_DEPTH(IQ_DEPTH)) u_inv_queue_cov (.*);
