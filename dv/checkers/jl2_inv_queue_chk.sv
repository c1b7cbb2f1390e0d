// ============================================================================
// jl2_inv_queue_chk.sv : invalidation queue assertions
// ============================================================================
`include "jl2_defs.vh"

module jl2_inv_queue_chk #(
    parameter int IQ_DEPTH    = 8,
    parameter int PADDR_WIDTH = 48,
    parameter int LINE_W      = PADDR_WIDTH - 6,
    parameter int IQD         = (IQ_DEPTH > 0) ? IQ_DEPTH : 1,
    parameter int IQ_W        = (IQ_DEPTH > 1) ? $clog2(IQ_DEPTH) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  iq_push_valid,
    input logic [    LINE_W-1:0] iq_push_line,
    input logic                  iq_full,
    input logic                  iq_apply_valid,
    input logic [      IQ_W-1:0] iq_apply_idx,
    input logic                  iq_apply_grant,
    input logic                  iq_apply_done_valid,
    input logic [      IQ_W-1:0] iq_apply_done_idx,
    input logic [       IQD-1:0] iq_valid_vec,
    input logic [IQD*LINE_W-1:0] iq_line_flat,
    input logic                  iq_marked_pending,
    input logic [           3:0] count,
    input logic [       IQD-1:0] busy_reg,
    input logic [       IQD-1:0] fly_reg,
    input logic [       IQD-1:0] mark_reg
);

  // Bound on a granted apply reaching P3, with slack for a parked pipe.
  localparam int APPLY_LIMIT = 16;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iq_apply_grant |-> iq_apply_valid);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) iq_push_valid |-> !iq_full);

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_apply_done_valid |-> (busy_reg[iq_apply_done_idx] && fly_reg[iq_apply_done_idx]));

  a_offer_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_apply_valid |-> (iq_valid_vec[iq_apply_idx] && !fly_reg[iq_apply_idx]));

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= IQ_DEPTH);

  a_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (iq_valid_vec & ~busy_reg) == '0);

  a_full_when_empty_depth :
  assert property (@(posedge clk) disable iff (!rst_n) (IQ_DEPTH == 0) |-> (iq_full && iq_valid_vec == '0));

  a_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_marked_pending == |(iq_valid_vec & mark_reg));

  // One entry per line: a line can only be acknowledged once before its apply.
  logic dup_line;
  always_comb begin
    dup_line = 1'b0;
    for (int a = 0; a < IQD; a++) begin
      for (int b = a + 1; b < IQD; b++) begin
        if (iq_valid_vec[a] && iq_valid_vec[b] &&
            iq_line_flat[a*LINE_W+:LINE_W] == iq_line_flat[b*LINE_W+:LINE_W])
          dup_line = 1'b1;
      end
    end
  end

  a_unique_line :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_line);

  a_push_new_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_push_valid |-> !(|(iq_valid_vec & line_matches(
      iq_push_line
  ))));

  function automatic logic [IQD-1:0] line_matches(logic [LINE_W-1:0] line);
    for (int a = 0; a < IQD; a++) line_matches[a] = (iq_line_flat[a*LINE_W+:LINE_W] == line);
  endfunction

  // --------------------------------------------------------------------------
  // Progress of granted applies
  // --------------------------------------------------------------------------
  logic [IQD-1:0][4:0] fly_age;
  always_ff @(posedge clk) begin
    for (int a = 0; a < IQD; a++) begin
      if (!rst_n || !fly_reg[a]) fly_age[a] <= '0;
      else if (fly_age[a] != 5'd31) fly_age[a] <= fly_age[a] + 5'd1;
    end
  end

  for (genvar g = 0; g < IQD; g++) begin : g_fly
    a_apply_done :
    assert property (@(posedge clk) disable iff (!rst_n) int'(fly_age[g]) <= APPLY_LIMIT);
  end

endmodule

bind jl2_inv_queue jl2_inv_queue_chk #(
    .IQ_DEPTH   (IQ_DEPTH),
    .PADDR_WIDTH(PADDR_WIDTH)
) u_inv_queue_chk (.*);
