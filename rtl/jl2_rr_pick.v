// ============================================================================
// jl2_rr_pick.v : round-robin pick from a request vector
// ============================================================================

module jl2_rr_pick #(
    parameter N = 16,
    // Derived width, never overridden
    parameter W = (N > 1) ? $clog2(N) : 1
) (
    input  [N-1:0] pool,
    input  [W-1:0] last,
    output         any,
    output [W-1:0] idx
);

  localparam [31:0] LAST_WIDE = N - 1;
  localparam [W-1:0] LAST_IDX = LAST_WIDE[W-1:0];

  // ==========================================================================
  // Lowest set bit
  // ==========================================================================
  function automatic [W-1:0] lowest;
    input [N-1:0] vec;
    integer k;
    begin
      lowest = {W{1'b0}};
      for (k = N - 1; k >= 0; k = k - 1) begin
        if (vec[k]) lowest = k[W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // First request after last, wrapping
  // ==========================================================================
  reg [N-1:0] after_mask;

  always @* begin : mask_build
    integer k;

    for (k = 0; k < N; k = k + 1) after_mask[k] = (k[W-1:0] > last);
  end

  wire [N-1:0] after = pool & after_mask;
  wire [W-1:0] wrap = (last == LAST_IDX) ? {W{1'b0}} : last + 1'b1;

  // An empty pool returns the index after last, so an idle pointer keeps
  // moving as it would with a request at every index.
  assign any = |pool;
  assign idx = (|after) ? lowest(after) : any ? lowest(pool) : wrap;

endmodule
