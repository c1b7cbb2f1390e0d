// ============================================================================
// jl2_hn_top_chk.sv : port-level protocol assertions on jl2_hn_top
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_top_chk #(
    parameter int REQ_DEPTH = 15
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_req_valid,
    input logic                         s_req_crd,
    input logic                         m_snp_valid,
    input logic                         m_snp_crd,
    input logic                         s_rsp_valid,
    input logic                         s_rsp_crd,
    input logic                         m_rsp_valid,
    input logic                         m_rsp_crd,
    input logic                         s_dat_valid,
    input logic                         s_dat_crd,
    input logic                         m_dat_valid,
    input logic                         m_dat_crd,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_rready,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_bready,
    input logic                         s_apb_psel,
    input logic                         s_apb_penable,
    input logic                         s_apb_pwrite,
    input logic [                 31:0] s_apb_prdata,
    input logic                         s_apb_pready,
    input logic                         s_apb_pslverr,
    input logic                         irq,
    input logic [`JL2_HN_ERR_TYPES-1:0] fab_err_vec,
    input logic [`JL2_HN_ERR_TYPES-1:0] trk_err_vec
);

  localparam int CRD_MAX = `JL2_HN_CRD_MAX;
  localparam int RSP_CREDITS = `JL2_HN_RSP_CREDITS;
  localparam int DAT_CREDITS = `JL2_HN_DAT_CREDITS;

  longint cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Inbound credits
  // ==========================================================================
  // Credits returned and not yet used. A message without a credit lowers
  // the count below the home's own, so the bounds stay safe in error tests.
  int req_out_reg;
  int rsp_out_reg;
  int dat_out_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_out_reg <= 0;
      rsp_out_reg <= 0;
      dat_out_reg <= 0;
    end else begin
      req_out_reg <= req_out_reg + int'(s_req_crd) - int'(s_req_valid);
      rsp_out_reg <= rsp_out_reg + int'(s_rsp_crd) - int'(s_rsp_valid);
      dat_out_reg <= dat_out_reg + int'(s_dat_crd) - int'(s_dat_valid);
    end
  end

  a_req_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_out_reg + int'(s_req_crd) <= REQ_DEPTH && req_out_reg + int'(s_req_crd) <= CRD_MAX)
  else $error("%m cycle %0d: %0d request credits out", cycle, req_out_reg + int'(s_req_crd));

  a_rsp_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_out_reg + int'(s_rsp_crd) <= RSP_CREDITS && rsp_out_reg + int'(s_rsp_crd) <= CRD_MAX)
  else $error("%m cycle %0d: %0d response credits out", cycle, rsp_out_reg + int'(s_rsp_crd));

  a_dat_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_out_reg + int'(s_dat_crd) <= DAT_CREDITS && dat_out_reg + int'(s_dat_crd) <= CRD_MAX)
  else $error("%m cycle %0d: %0d data credits out", cycle, dat_out_reg + int'(s_dat_crd));

  // ==========================================================================
  // Outbound credits
  // ==========================================================================
  // Credits received and not yet used at the port. The count is not capped,
  // because the home counts a message when it is picked, one or two cycles
  // ahead of the port, and may take a credit that this count would drop.
  int snp_in_reg;
  int rsp_in_reg;
  int dat_in_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_in_reg <= 0;
      rsp_in_reg <= 0;
      dat_in_reg <= 0;
    end else begin
      snp_in_reg <= snp_in_reg + int'(m_snp_crd) - int'(m_snp_valid);
      rsp_in_reg <= rsp_in_reg + int'(m_rsp_crd) - int'(m_rsp_valid);
      dat_in_reg <= dat_in_reg + int'(m_dat_crd) - int'(m_dat_valid);
    end
  end

  a_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_valid |-> snp_in_reg > 0)
  else $error("%m cycle %0d: snoop sent with no credit", cycle);

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> rsp_in_reg > 0)
  else $error("%m cycle %0d: response sent with no credit", cycle);

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_dat_valid |-> dat_in_reg > 0)
  else $error("%m cycle %0d: data beat sent with no credit", cycle);

  // ==========================================================================
  // APB
  // ==========================================================================
  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> s_apb_pready)
  else $error("%m cycle %0d: APB wait state", cycle);

  a_apb_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable)
  else $error("%m cycle %0d: PSLVERR outside an access", cycle);

  a_apb_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_apb_pslverr || !(s_apb_psel && s_apb_penable && !s_apb_pwrite)) |-> s_apb_prdata == 32'd0)
  else $error("%m cycle %0d: read data outside a mapped read", cycle);

  // ==========================================================================
  // Errors
  // ==========================================================================
  // Every recorded error fails the assertion of its type. The error tests
  // expect these failures and every other test counts them as its own.
  wire [`JL2_HN_ERR_TYPES-1:0] err_vec = fab_err_vec | trk_err_vec;

  a_err_crd_ovf :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_CRD_OVF-1])
  else $error("%m cycle %0d: CRD_OVF, credit overflow on an outbound link", cycle);

  a_err_in_ovf :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_IN_OVF-1])
  else $error("%m cycle %0d: IN_OVF, inbound message without a credit", cycle);

  a_err_rsp_nomatch :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_RSP_NOMATCH-1])
  else $error("%m cycle %0d: RSP_NOMATCH, response taken by no tracker", cycle);

  a_err_dat_nomatch :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_DAT_NOMATCH-1])
  else $error("%m cycle %0d: DAT_NOMATCH, data beat taken by no tracker", cycle);

  a_err_bad_src :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_BAD_SRC-1])
  else $error("%m cycle %0d: BAD_SRC, request from an unknown node", cycle);

  a_err_bad_slice :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_BAD_SLICE-1])
  else $error("%m cycle %0d: BAD_SLICE, request for another slice", cycle);

  a_err_bad_op :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_BAD_OP-1])
  else $error("%m cycle %0d: BAD_OP, request of unknown opcode", cycle);

  a_err_mem_rd :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_MEM_RD-1])
  else $error("%m cycle %0d: MEM_RD, memory read error", cycle);

  a_err_mem_wr :
  assert property (@(posedge clk) disable iff (!rst_n) !err_vec[`JL2_HN_ERR_MEM_WR-1])
  else $error("%m cycle %0d: MEM_WR, memory write error", cycle);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(s_req_crd || s_rsp_crd || s_dat_crd ||
      m_snp_valid || m_rsp_valid || m_dat_valid || m_axi_arvalid || m_axi_rready ||
      m_axi_awvalid || m_axi_wvalid || m_axi_bready || irq))
  else $error("%m cycle %0d: a port accepts or offers a transfer in reset", cycle);

  a_reset_apb :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("%m cycle %0d: APB ready in reset", cycle);

endmodule

bind jl2_hn_top jl2_hn_top_chk #(.REQ_DEPTH(REQ_DEPTH)) u_top_chk (.*);
