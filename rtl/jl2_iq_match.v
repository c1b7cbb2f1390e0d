// ============================================================================
// jl2_iq_match.v : line compare against the invalidation queue
// ============================================================================

module jl2_iq_match #(
    parameter LINE_W = 42,
    parameter IQD    = 8
) (
    input  [    LINE_W-1:0] line,
    input  [       IQD-1:0] valid_vec,
    input  [IQD*LINE_W-1:0] line_flat,
    output                  hit
);

  wire [IQD-1:0] match;

  genvar entry;
  generate
    for (entry = 0; entry < IQD; entry = entry + 1) begin : g_entry
      assign match[entry] = valid_vec[entry] && (line_flat[entry*LINE_W+:LINE_W] == line);
    end
  endgenerate

  assign hit = |match;

endmodule
