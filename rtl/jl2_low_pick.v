// ============================================================================
// jl2_low_pick.v : lowest-index pick from a request vector
// ============================================================================

module jl2_low_pick #(
    parameter N = 16,
    // Derived width, never overridden
    parameter W = (N > 1) ? $clog2(N) : 1
) (
    input  [N-1:0] pool,
    output         any,
    output [W-1:0] idx
);

  reg [W-1:0] lowest;

  always @* begin : scan
    integer k;

    lowest = {W{1'b0}};
    for (k = N - 1; k >= 0; k = k - 1) begin
      if (pool[k]) lowest = k[W-1:0];
    end
  end

  assign any = |pool;
  assign idx = lowest;

endmodule
