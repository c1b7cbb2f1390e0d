// ============================================================================
// jl2_hn_fabric_if_chk.sv : home link credit and check assertions
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_fabric_if_chk #(
    parameter int NCACHES     = 64,
    parameter int REQ_DEPTH   = 15,
    parameter int SLICE_BITS  = 6,
    parameter int PADDR_WIDTH = 48,
    parameter int LINE_W      = PADDR_WIDTH - 6,
    parameter int SLICE_W     = (SLICE_BITS > 0) ? SLICE_BITS : 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [          SLICE_W-1:0] cfg_slice,
    input logic                         sf_ready,
    input logic                         s_req_valid,
    input logic                         s_req_crd,
    input logic [                  2:0] s_req_op,
    input logic [                  6:0] s_req_src,
    input logic [           LINE_W-1:0] s_req_line,
    input logic                         s_rsp_valid,
    input logic                         s_rsp_crd,
    input logic                         s_dat_valid,
    input logic                         s_dat_crd,
    input logic                         m_snp_valid,
    input logic                         m_snp_crd,
    input logic                         m_rsp_valid,
    input logic                         m_rsp_crd,
    input logic                         m_dat_valid,
    input logic                         m_dat_crd,
    input logic                         req_in_valid,
    input logic [                  2:0] req_in_op,
    input logic                         req_in_bad,
    input logic                         req_slot_free,
    input logic                         rsp_in_valid,
    input logic                         dat_in_valid,
    input logic                         snp_out_valid,
    input logic                         snp_out_ready,
    input logic                         rsp_out_valid,
    input logic                         rsp_out_ready,
    input logic                         dat_out_valid,
    input logic                         dat_out_ready,
    input logic [`JL2_HN_ERR_TYPES-1:0] fab_err_vec,
    input logic [                  3:0] req_held_reg,
    input logic [                  3:0] rsp_held_reg,
    input logic [                  3:0] dat_held_reg,
    input logic [                  3:0] req_owed_reg,
    input logic [                  3:0] rsp_owed_reg,
    input logic [                  3:0] dat_owed_reg,
    input logic [                  3:0] snp_crd_reg,
    input logic [                  3:0] rsp_out_crd_reg,
    input logic [                  3:0] dat_out_crd_reg
);

  localparam int RSP_CREDITS = `JL2_HN_RSP_CREDITS;
  localparam int DAT_CREDITS = `JL2_HN_DAT_CREDITS;
  localparam int CRD_MAX = `JL2_HN_CRD_MAX;

  wire snp_send = snp_out_valid && snp_out_ready;
  wire rsp_send = rsp_out_valid && rsp_out_ready;
  wire dat_send = dat_out_valid && dat_out_ready;

  function automatic int outstanding(input logic [3:0] held, input logic crd);
    return int'(held) + int'(crd);
  endfunction

  // ==========================================================================
  // Inbound credits
  // ==========================================================================
  // Every credit is with the mesh, on its way, or owed back, so each link's
  // sum is fixed. Request credits also sit in the request queue.
  a_req_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding(
      req_held_reg, s_req_crd
  ) + int'(req_owed_reg) <= REQ_DEPTH);

  a_rsp_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding(
      rsp_held_reg, s_rsp_crd
  ) + int'(rsp_owed_reg) == RSP_CREDITS);

  a_dat_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding(
      dat_held_reg, s_dat_crd
  ) + int'(dat_owed_reg) == DAT_CREDITS);

  a_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding(
      req_held_reg, s_req_crd
  ) <= CRD_MAX && outstanding(
      rsp_held_reg, s_rsp_crd
  ) <= CRD_MAX && outstanding(
      dat_held_reg, s_dat_crd
  ) <= CRD_MAX);

  a_no_credit_before_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_req_crd || s_rsp_crd || s_dat_crd) |-> $past(
      sf_ready
  ));

  a_slot_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) req_slot_free |-> outstanding(
      req_held_reg, s_req_crd
  ) + int'(req_owed_reg) < REQ_DEPTH);

  // ==========================================================================
  // Inbound checks
  // ==========================================================================
  a_req_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_req_valid && req_held_reg == 4'd0) |-> !req_in_valid ##1 fab_err_vec[`JL2_HN_ERR_IN_OVF-1]);

  a_rsp_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_rsp_valid && rsp_held_reg == 4'd0) |-> !rsp_in_valid ##1 fab_err_vec[`JL2_HN_ERR_IN_OVF-1]);

  a_dat_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_dat_valid && dat_held_reg == 4'd0) |-> !dat_in_valid ##1 fab_err_vec[`JL2_HN_ERR_IN_OVF-1]);

  a_rsp_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_rsp_valid && rsp_held_reg != 4'd0) |-> rsp_in_valid);

  a_dat_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_dat_valid && dat_held_reg != 4'd0) |-> dat_in_valid);

  a_req_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_in_valid |-> req_in_op <= `JL2_HN_REQ_EVC);

  a_bad_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_req_valid && req_held_reg != 4'd0 && s_req_op > `JL2_HN_REQ_EVC) |->
      !req_in_valid ##1 fab_err_vec[`JL2_HN_ERR_BAD_OP-1]);

  a_bad_src :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_in_valid && int'(s_req_src) >= NCACHES) |->
      req_in_bad ##1 fab_err_vec[`JL2_HN_ERR_BAD_SRC-1]);

  if (SLICE_BITS > 0) begin : g_slice
    a_bad_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        (req_in_valid && s_req_line[SLICE_BITS-1:0] != cfg_slice) |->
        req_in_bad ##1 fab_err_vec[`JL2_HN_ERR_BAD_SLICE-1]);
  end

  a_good_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_in_valid && req_in_bad) |-> (int'(s_req_src) >= NCACHES) ||
      (SLICE_BITS > 0 && s_req_line[SLICE_W-1:0] != cfg_slice));

  // ==========================================================================
  // Outbound credits
  // ==========================================================================
  a_snp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_send |-> snp_crd_reg != 4'd0);

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_send |-> rsp_out_crd_reg != 4'd0);

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_send |-> dat_out_crd_reg != 4'd0);

  a_crd_ovf :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((m_snp_crd && snp_crd_reg == 4'd15 && !snp_send) ||
       (m_rsp_crd && rsp_out_crd_reg == 4'd15 && !rsp_send) ||
       (m_dat_crd && dat_out_crd_reg == 4'd15 && !dat_send)) |=>
      fab_err_vec[`JL2_HN_ERR_CRD_OVF-1]);

  // ==========================================================================
  // Port timing
  // ==========================================================================
  a_snp_port :
  assert property (@(posedge clk) disable iff (!rst_n) snp_send |=> m_snp_valid);

  a_rsp_port :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_send |=> m_rsp_valid);

  a_dat_port :
  assert property (@(posedge clk) disable iff (!rst_n) dat_send |=> ##1 m_dat_valid);

  a_snp_port_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !snp_send |=> !m_snp_valid);

  a_rsp_port_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp_send |=> !m_rsp_valid);

  a_dat_port_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !dat_send |=> ##1 !m_dat_valid);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_reset_inbound :
  assert property (@(posedge clk) !rst_n |-> !req_in_valid && !rsp_in_valid && !dat_in_valid);

  a_reset_outbound :
  assert property (@(posedge clk) !rst_n |-> !snp_out_ready && !rsp_out_ready && !dat_out_ready);

  a_reset_ports :
  assert property (@(posedge clk)
      !rst_n |=> !(m_snp_valid || m_rsp_valid || s_req_crd || s_rsp_crd || s_dat_crd));

  c_in_ovf :
  cover property (@(posedge clk) disable iff (!rst_n) fab_err_vec[`JL2_HN_ERR_IN_OVF-1]);

  c_req_full :
  cover property (@(posedge clk) disable iff (!rst_n) req_held_reg == 4'(REQ_DEPTH));

endmodule

bind jl2_hn_fabric_if jl2_hn_fabric_if_chk #(
    .NCACHES    (NCACHES),
    .REQ_DEPTH  (REQ_DEPTH),
    .SLICE_BITS (SLICE_BITS),
    .PADDR_WIDTH(PADDR_WIDTH)
) u_fabric_if_chk (.*);
