// ============================================================================
// jl2_fabric_if_chk.sv : fabric link credit and ordering assertions
// ============================================================================
`include "jl2_defs.vh"

module jl2_fabric_if_chk #(
    parameter int MSHRS       = 16,
    parameter int IQ_DEPTH    = 8,
    parameter int SNOOP_DEPTH = 8,
    parameter int PADDR_WIDTH = 48,
    parameter int LINE_W      = PADDR_WIDTH - 6,
    parameter int IQD         = (IQ_DEPTH > 0) ? IQ_DEPTH : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           6:0] cfg_node_id,
    input logic                  init_done,
    input logic                  m_req_valid,
    input logic [    LINE_W-1:0] m_req_line,
    input logic [           6:0] m_req_src,
    input logic                  m_rsp_valid,
    input logic                  m_rsp_op,
    input logic [    LINE_W-1:0] m_rsp_line,
    input logic [           6:0] m_rsp_src,
    input logic                  m_dat_valid,
    input logic                  m_dat_kind,
    input logic [    LINE_W-1:0] m_dat_line,
    input logic [           6:0] m_dat_src,
    input logic                  s_snp_crd,
    input logic                  s_rsp_crd,
    input logic                  s_dat_crd,
    input logic                  mshr_req_valid,
    input logic                  mshr_req_sent,
    input logic                  mshr_req_blocked,
    input logic                  vb_req_valid,
    input logic                  vb_req_sent,
    input logic                  vb_req_blocked,
    input logic                  mshr_ack_valid,
    input logic                  mshr_ack_sent,
    input logic                  vb_dat_valid,
    input logic                  vb_dat_sent,
    input logic                  snp_rsp_valid,
    input logic                  snp_rsp_sent,
    input logic                  snp_dat_valid,
    input logic                  snp_dat_sent,
    input logic [       IQD-1:0] iq_valid_vec,
    input logic [IQD*LINE_W-1:0] iq_line_flat,
    input logic [           3:0] req_crd_reg,
    input logic [           3:0] rsp_crd_reg,
    input logic [           3:0] dat_crd_reg,
    input logic [           7:0] snp_owed_reg,
    input logic [           7:0] snp_held_reg,
    input logic [           7:0] rsp_owed_reg,
    input logic [           7:0] rsp_held_reg,
    input logic [           7:0] dat_owed_reg,
    input logic [           7:0] dat_held_reg,
    input logic [           1:0] rspq_valid_reg,
    input logic                  ack_first,
    input logic                  wb_first
);

  // Queue contents of the send cycle, one cycle before the link
  logic [       IQD-1:0] sent_iq_valid;
  logic [IQD*LINE_W-1:0] sent_iq_line;
  always_ff @(posedge clk) begin
    sent_iq_valid <= iq_valid_vec;
    sent_iq_line  <= iq_line_flat;
  end

  function automatic logic queued_line(logic [LINE_W-1:0] line);
    queued_line = 1'b0;
    for (int a = 0; a < IQD; a++) begin
      if (sent_iq_valid[a] && sent_iq_line[a*LINE_W+:LINE_W] == line) queued_line = 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Outbound credits
  // --------------------------------------------------------------------------
  a_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mshr_req_sent || vb_req_sent) |-> req_crd_reg != 4'd0);

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_rsp_sent || mshr_ack_sent) |-> rsp_crd_reg != 4'd0);

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_dat_sent || vb_dat_sent) |-> dat_crd_reg != 4'd0);

  a_sent_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mshr_req_sent && !mshr_req_valid) && !(vb_req_sent && !vb_req_valid) &&
      !(mshr_ack_sent && !mshr_ack_valid) && !(vb_dat_sent && !vb_dat_valid) &&
      !(snp_rsp_sent && !snp_rsp_valid) && !(snp_dat_sent && !snp_dat_valid));

  a_one_req :
  assert property (@(posedge clk) disable iff (!rst_n) !(mshr_req_sent && vb_req_sent));

  a_one_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) !(snp_rsp_sent && mshr_ack_sent));

  a_one_dat :
  assert property (@(posedge clk) disable iff (!rst_n) !(snp_dat_sent && vb_dat_sent));

  // --------------------------------------------------------------------------
  // Priorities
  // --------------------------------------------------------------------------
  a_snpresp_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_rsp_valid && rsp_crd_reg != 4'd0) |-> (snp_rsp_sent || (ack_first && mshr_ack_sent)));

  a_snpdata_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_dat_valid && dat_crd_reg != 4'd0) |-> (snp_dat_sent || (wb_first && vb_dat_sent)));

  a_req_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_crd_reg != 4'd0 && ((mshr_req_valid && !mshr_req_blocked) ||
                               (vb_req_valid && !vb_req_blocked)))
      |-> (mshr_req_sent || vb_req_sent));

  // --------------------------------------------------------------------------
  // No message for a queued line
  // --------------------------------------------------------------------------
  a_req_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> !queued_line(m_req_line));

  a_ack_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_rsp_valid && m_rsp_op == `JL2_MRSP_COMPACK) |-> !queued_line(
      m_rsp_line
  ));

  a_wb_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_dat_valid && m_dat_kind == `JL2_MDAT_WB) |-> !queued_line(
      m_dat_line
  ));

  a_req_src :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> m_req_src == cfg_node_id);

  a_rsp_src :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> m_rsp_src == cfg_node_id);

  a_dat_src :
  assert property (@(posedge clk) disable iff (!rst_n) m_dat_valid |-> m_dat_src == cfg_node_id);

  // --------------------------------------------------------------------------
  // Inbound credits
  // --------------------------------------------------------------------------
  a_no_credit_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !(s_snp_crd || s_rsp_crd || s_dat_crd));

  a_snp_credit_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(snp_owed_reg) + int'(snp_held_reg) <= SNOOP_DEPTH);

  a_rsp_credit_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(rsp_owed_reg) + int'(rsp_held_reg) <= `JL2_SRSP_DEPTH);

  a_dat_credit_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(dat_owed_reg) + int'(dat_held_reg) <= 2 * MSHRS);

  // Both receivers take a response every cycle, so one slot is enough.
  a_rspq_drains :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_valid_reg != 2'b11);

endmodule

bind jl2_fabric_if jl2_fabric_if_chk #(
    .MSHRS      (MSHRS),
    .IQ_DEPTH   (IQ_DEPTH),
    .SNOOP_DEPTH(SNOOP_DEPTH),
    .PADDR_WIDTH(PADDR_WIDTH)
) u_fabric_if_chk (
    .*,
    .snp_owed_reg  (u_fabric_in.snp_owed_reg),
    .snp_held_reg  (u_fabric_in.snp_held_reg),
    .rsp_owed_reg  (u_fabric_in.rsp_owed_reg),
    .rsp_held_reg  (u_fabric_in.rsp_held_reg),
    .dat_owed_reg  (u_fabric_in.dat_owed_reg),
    .dat_held_reg  (u_fabric_in.dat_held_reg),
    .rspq_valid_reg(u_fabric_in.rspq_valid_reg)
);
