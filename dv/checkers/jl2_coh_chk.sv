// ============================================================================
// jl2_coh_chk.sv : tag copy shadow for the ownership check
// ============================================================================
// Bound into every jl2_tag_array. The tags, the victim buffer and the
// invalidation queue of each cache are mirrored in the reference model, which
// checks single ownership over all caches at the end of every cycle.
module jl2_coh_chk #(
    parameter int SET_W  = 1,
    parameter int WAYS   = 2,
    parameter int LINE_W = 42,
    parameter int ROW_W  = 90
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_en,
    input logic [SET_W-1:0] wr_set,
    input logic [ROW_W-1:0] wr_row,
    input logic [      6:0] node
);

  import jl2_ref_pkg::*;

  longint          cycle;
  int              handle;
  bit     [1023:0] row_pad;
  int              errors_seen;
  logic            owner_error_reg;

  initial begin
    cycle       = 0;
    handle      = -1;
    errors_seen = 0;
    if (ROW_W > 1024) $fatal(1, "jl2_coh_chk: tag row of %0d bits exceeds the model port", ROW_W);
  end

  // verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (handle < 0) handle = jl2_coh_register($sformatf("%m"), int'(node), SET_W, WAYS, LINE_W);
    jl2_coh_tick(cycle);

    // The tick has checked every cache at the end of the last cycle
    owner_error_reg <= jl2_coh_errors() != errors_seen;
    errors_seen = jl2_coh_errors();
    if (!rst_n) begin
      jl2_coh_reset(handle, cycle);
    end else if (wr_en) begin
      if ($isunknown({wr_set, wr_row}))
        $error("jl2_coh_chk %m cycle %0d: unknown tag write", cycle);
      row_pad = '0;
      row_pad[ROW_W-1:0] = wr_row;
      jl2_coh_tag_write(handle, cycle, int'(wr_set), row_pad);
    end
  end
  // verilator lint_on BLKSEQ

  a_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_error_reg)
  else $error("jl2_coh_chk %m cycle %0d: single ownership broken, see COH ERROR lines", cycle);

  final begin
    if (jl2_coh_finish(cycle) != 0)
      $error("jl2_coh_chk: ownership check failed, see COH ERROR lines");
  end

endmodule

bind jl2_tag_array jl2_coh_chk #(
    .SET_W (SET_W),
    .WAYS  (WAYS),
    .LINE_W(LINE_W),
    .ROW_W (ROW_W)
) u_jl2_coh_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .wr_en (wr_en),
    .wr_set(wr_set),
    .wr_row(wr_row),
    .node  (jl2_top.cfg_node_id)
);
