// ============================================================================
// jl2_hn_tracker_rr.v : round robin pick over tracker entries
// ============================================================================

module jl2_hn_tracker_rr #(
    parameter N  = 8,
    parameter IW = (N > 1) ? $clog2(N) : 1
) (
    input               clk,
    input               rst_n,
    input      [ N-1:0] req,
    input               advance,
    output reg          pick_valid,
    output reg [ N-1:0] pick_onehot,
    output reg [IW-1:0] pick_idx
);

  // Entries above the last winner, as a thermometer
  reg  [N-1:0] above_reg;
  wire [N-1:0] req_high = req & above_reg;

  // Any bit set below each position. A parallel prefix keeps the depth at
  // log2(N) levels, where a loop that overrides its result would chain N.
  function [N-1:0] any_below;
    input [N-1:0] vector;
    integer step;
    begin
      any_below = vector << 1;
      for (step = 1; step < N; step = step * 2) begin
        any_below = any_below | (any_below << step);
      end
    end
  endfunction

  // ==========================================================================
  // Pick
  // ==========================================================================
  wire [N-1:0] first_high = req_high & ~any_below(req_high);
  wire [N-1:0] first_any = req & ~any_below(req);

  always @(*) begin : p_pick
    integer i;
    pick_onehot = (|req_high) ? first_high : first_any;
    pick_valid  = |req;
    pick_idx    = {IW{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (pick_onehot[i]) begin
        pick_idx = pick_idx | i[IW-1:0];
      end
    end
  end

  // ==========================================================================
  // Pointer
  // ==========================================================================
  wire [N-1:0] above_next = any_below(pick_onehot);

  always @(posedge clk) begin
    if (!rst_n) begin
      above_reg <= {N{1'b0}};
    end else if (advance && pick_valid) begin
      above_reg <= above_next;
    end
  end

endmodule
