// ============================================================================
// jl2_retire_chk.sv : MSHR retire bound after the grant
// ============================================================================
`include "jl2_defs.vh"

module jl2_retire_chk #(
    parameter int MSHRS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic s_core_rsp_valid,
    input logic s_core_rsp_ready,
    input logic m_rsp_valid,
    input logic m_rsp_op
);

  // Pipeline and replay drain, install wait under snoops, link registers,
  // response buffer, and the LR hold of section 8
  localparam int RETIRE_BOUND = 6 + 3 + 2 * `JL2_REPLAY_DEPTH + 9 * MSHRS + 2 + `JL2_RSPQ_DEPTH +
      `JL2_LR_HOLD_LIMIT;
  localparam int WAIT_W = $clog2(RETIRE_BOUND + 2);
  localparam logic [2:0] PH_READY = 3'd2;

  // Cycles that do not count
  wire stall = (s_core_rsp_valid && !s_core_rsp_ready) ||
      (jl2_top.u_fabric_if.rsp_crd_reg == '0) ||
      (m_rsp_valid && m_rsp_op == `JL2_MRSP_SNPRESP);

  for (genvar m = 0; m < MSHRS; m++) begin : g_entry
    // From the complete grant until the entry retires or sends its next
    // request
    wire granted = jl2_top.u_mshr.g_entry[m].u_entry.valid_reg &&
        jl2_top.u_mshr.g_entry[m].u_entry.phase_reg >= PH_READY;
    logic [WAIT_W-1:0] wait_reg;

    always_ff @(posedge clk) begin
      if (!rst_n || !granted) wait_reg <= '0;
      else if (!stall && wait_reg <= WAIT_W'(RETIRE_BOUND)) wait_reg <= wait_reg + 1'b1;
    end

`ifdef FORMAL
`ifdef FV_RETIRE
    a_retire_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_reg <= WAIT_W'(RETIRE_BOUND));
`endif
`else
    a_retire_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_reg <= WAIT_W'(RETIRE_BOUND))
    else $error("%m: MSHR %0d still granted %0d cycles after its grant", m, RETIRE_BOUND);

    a_retire_leave :
    assert property (@(posedge clk) disable iff (!rst_n)
      granted && !stall && wait_reg == WAIT_W'(RETIRE_BOUND) |=> !granted)
    else $error("%m: MSHR %0d did not retire in %0d cycles", m, RETIRE_BOUND);
`endif
  end

endmodule

bind jl2_top jl2_retire_chk #(
    .MSHRS(MSHRS)
) u_jl2_retire_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_core_rsp_valid(s_core_rsp_valid),
    .s_core_rsp_ready(s_core_rsp_ready),
    .m_rsp_valid     (m_rsp_valid),
    .m_rsp_op        (m_rsp_op)
);
