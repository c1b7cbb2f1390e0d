// ============================================================================
// jl2_sys_iq_chk.sv : queued-line message check and queue mirror
// ============================================================================
`include "jl2_defs.vh"

module jl2_sys_iq_chk #(
    parameter int LINE_W = 42,
    parameter int IQD    = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [       IQD-1:0] iq_valid_vec,
    input logic [IQD*LINE_W-1:0] iq_line_flat,
    input logic [           6:0] node,
    input logic                  m_req_valid,
    input logic [    LINE_W-1:0] m_req_line,
    input logic [           2:0] m_req_op,
    input logic                  m_rsp_valid,
    input logic                  m_rsp_op,
    input logic [    LINE_W-1:0] m_rsp_line,
    input logic                  m_dat_valid,
    input logic                  m_dat_kind,
    input logic [    LINE_W-1:0] m_dat_line
);

  import jl2_ref_pkg::*;

  longint         cycle;
  int             handle;
  bit             fresh;
  bit     [ 31:0] valid_pad;
  bit     [511:0] line_pad;
  bit     [ 31:0] valid_last;
  bit     [511:0] line_last;

  initial begin
    cycle  = 0;
    handle = -1;
    fresh  = 1'b1;
    if (IQD > 8) $fatal(1, "jl2_sys_iq_chk: queue depth %0d exceeds the model port", IQD);
  end

  // --------------------------------------------------------------------------
  // Queue mirror for the ownership check and the stale windows
  // --------------------------------------------------------------------------
  // verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (handle < 0) handle = jl2_coh_register($sformatf("%m"), int'(node), 0, 4, LINE_W);
    if (!rst_n) begin
      jl2_coh_reset(handle, cycle);
      fresh = 1'b1;
    end else begin
      valid_pad = '0;
      line_pad = '0;
      valid_pad[IQD-1:0] = iq_valid_vec;
      line_pad[IQD*LINE_W-1:0] = iq_line_flat;
      if ($isunknown(iq_valid_vec))
        $error("jl2_sys_iq_chk %m cycle %0d: unknown iq_valid_vec", cycle);
      if (fresh || valid_pad != valid_last || line_pad != line_last)
        jl2_coh_queue(handle, cycle, valid_pad, line_pad, IQD);
      valid_last = valid_pad;
      line_last = line_pad;
      fresh = 1'b0;
    end
  end
  // verilator lint_on BLKSEQ

  // --------------------------------------------------------------------------
  // No message for a queued line
  // --------------------------------------------------------------------------
  // Link outputs are registered, so a message on a link in cycle t was sent
  // against the queue of cycle t-1.
  logic [       IQD-1:0] sent_valid_reg;
  logic [IQD*LINE_W-1:0] sent_line_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_valid_reg <= '0;
      sent_line_reg  <= '0;
    end else begin
      sent_valid_reg <= iq_valid_vec;
      sent_line_reg  <= iq_line_flat;
    end
  end

  function automatic logic queued(input logic [LINE_W-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < IQD; i++)
    if (sent_valid_reg[i] && sent_line_reg[i*LINE_W+:LINE_W] == line) hit = 1'b1;
    return hit;
  endfunction

  a_req_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> !queued(m_req_line))
  else $error("%m cycle %0d: request op %0d for queued line 0x%0h", cycle, m_req_op, m_req_line);

  a_compack_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rsp_valid && m_rsp_op == `JL2_MRSP_COMPACK |-> !queued(
      m_rsp_line
  ))
  else $error("%m cycle %0d: CompAck for queued line 0x%0h", cycle, m_rsp_line);

  a_wb_data_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_dat_valid && m_dat_kind == `JL2_MDAT_WB |-> !queued(
      m_dat_line
  ))
  else $error("%m cycle %0d: Writeback data for queued line 0x%0h", cycle, m_dat_line);

endmodule

bind jl2_inv_queue jl2_sys_iq_chk #(
    .LINE_W(LINE_W),
    .IQD   (IQD)
) u_jl2_sys_iq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .iq_valid_vec(iq_valid_vec),
    .iq_line_flat(iq_line_flat),
    .node        (jl2_top.cfg_node_id),
    .m_req_valid (jl2_top.m_req_valid),
    .m_req_line  (jl2_top.m_req_line),
    .m_req_op    (jl2_top.m_req_op),
    .m_rsp_valid (jl2_top.m_rsp_valid),
    .m_rsp_op    (jl2_top.m_rsp_op),
    .m_rsp_line  (jl2_top.m_rsp_line),
    .m_dat_valid (jl2_top.m_dat_valid),
    .m_dat_kind  (jl2_top.m_dat_kind),
    .m_dat_line  (jl2_top.m_dat_line)
);
