// ============================================================================
// jl2_sys_vb_chk.sv : victim buffer mirror for the ownership check
// ============================================================================
module jl2_sys_vb_chk #(
    parameter int VICTIMS = 8,
    parameter int LINE_W  = 42
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       VICTIMS-1:0] valid_vec,
    input logic [VICTIMS*LINE_W-1:0] line_flat,
    input logic [     VICTIMS*3-1:0] state_flat,
    input logic [               6:0] node
);

  import jl2_ref_pkg::*;

  longint         cycle;
  int             handle;
  bit             fresh;
  bit     [ 31:0] valid_pad;
  bit     [ 31:0] state_pad;
  bit     [511:0] line_pad;
  bit     [ 31:0] valid_last;
  bit     [ 31:0] state_last;
  bit     [511:0] line_last;

  initial begin
    cycle  = 0;
    handle = -1;
    fresh  = 1'b1;
    if (VICTIMS > 8) $fatal(1, "jl2_sys_vb_chk: %0d victims exceed the model port", VICTIMS);
  end

  // Only changes go to the model; the state is sent again after every reset
  // verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (handle < 0) handle = jl2_coh_register($sformatf("%m"), int'(node), 0, 2, LINE_W);
    if (!rst_n) begin
      jl2_coh_reset(handle, cycle);
      fresh = 1'b1;
    end else begin
      valid_pad = '0;
      state_pad = '0;
      line_pad = '0;
      valid_pad[VICTIMS-1:0] = valid_vec;
      state_pad[VICTIMS*3-1:0] = state_flat;
      line_pad[VICTIMS*LINE_W-1:0] = line_flat;
      if ($isunknown(valid_vec)) $error("jl2_sys_vb_chk %m cycle %0d: unknown valid_vec", cycle);
      if (fresh || valid_pad != valid_last || state_pad != state_last || line_pad != line_last)
        jl2_coh_victims(handle, cycle, valid_pad, line_pad, state_pad, VICTIMS);
      valid_last = valid_pad;
      state_last = state_pad;
      line_last = line_pad;
      fresh = 1'b0;
    end
  end
  // verilator lint_on BLKSEQ

endmodule

bind jl2_victim_buf jl2_sys_vb_chk #(
    .VICTIMS(VICTIMS),
    .LINE_W (LINE_W)
) u_jl2_sys_vb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .valid_vec (valid_vec),
    .line_flat (line_flat),
    .state_flat(state_flat),
    .node      (jl2_top.cfg_node_id)
);
