// ============================================================================
// jl2_req_pipe_chk.sv : request pipeline assertions
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_pipe_chk #(
    parameter int MSHRS   = 16,
    parameter int VICTIMS = 8,
    parameter int MSHR_W  = 4,
    parameter int VIC_W   = 3,
    parameter int LINE_W  = 42
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sel_inst,
    input logic                      sel_snoop,
    input logic                      sel_rq,
    input logic                      sel_core,
    input logic                      sel_apply,
    input logic                      core_creq_valid,
    input logic                      core_creq_grant,
    input logic                      core_req_valid,
    input logic                      mshr_inst_valid,
    input logic                      mshr_inst_grant,
    input logic                      snp_op_valid,
    input logic                      snp_op_grant,
    input logic                      iq_apply_valid,
    input logic                      iq_apply_grant,
    input logic                      mshr_inst_done_valid,
    input logic                      snp_done_valid,
    input logic                      snp_done_data,
    input logic                      snp_data_valid,
    input logic                      iq_apply_done_valid,
    input logic                      mshr_alloc_valid,
    input logic [        MSHR_W-1:0] mshr_alloc_idx,
    input logic [         MSHRS-1:0] mshr_free_vec,
    input logic                      vb_alloc_valid,
    input logic [         VIC_W-1:0] vb_alloc_idx,
    input logic [               1:0] vb_alloc_kind,
    input logic [       VICTIMS-1:0] vb_free_vec,
    input logic                      vb_data_valid,
    input logic                      rsp_avail1,
    input logic                      rsp_avail2,
    input logic [               1:0] rsp_reserve_now,
    input logic [               1:0] core_rsp_reserve,
    input logic [               1:0] core_rsp_release,
    input logic                      core_rsp_valid,
    input logic                      core_rsp2_valid,
    input logic                      dc_wb_push_valid,
    input logic                      dc_wb_hold,
    input logic                      dc_wr_en_any,
    input logic                      mshr_tgt_park_valid,
    input logic                      mshr_tgt_done_valid,
    input logic                      lr_hold_reg,
    input logic                      lr_valid_reg,
    input logic                      p3_copies_agree,
    input logic                      fill_at_p4,
    input logic                      p4_merge,
    input logic [       VICTIMS-1:0] pin_valid,
    input logic                      pin_take,
    input logic [         VIC_W-1:0] pin_take_idx,
    input logic [        LINE_W-1:0] pin_take_line,
    input logic                      vb_free_valid,
    input logic [         VIC_W-1:0] vb_free_idx,
    input logic [VICTIMS*LINE_W-1:0] vb_line_flat
);

  localparam logic [1:0] VB_RESERVE = 2'd1;

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sel_inst, sel_snoop, sel_rq, sel_core, sel_apply}
  ));

  a_core_grant :
  assert property (@(posedge clk) disable iff (!rst_n) sel_core |-> core_req_valid);

  // A granted head stays at the core interface for one more cycle
  a_core_taken :
  assert property (@(posedge clk) disable iff (!rst_n) core_creq_grant |-> core_creq_valid);

  a_inst_grant :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_inst_grant |-> mshr_inst_valid);

  a_snoop_grant :
  assert property (@(posedge clk) disable iff (!rst_n) snp_op_grant |-> snp_op_valid);

  a_apply_grant :
  assert property (@(posedge clk) disable iff (!rst_n) iq_apply_grant |-> iq_apply_valid);

  // --------------------------------------------------------------------------
  // Response slot reservation
  // --------------------------------------------------------------------------
  a_reserve_one :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_reserve_now == 2'd1 |-> rsp_avail1);

  a_reserve_two :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_reserve_now >= 2'd2 |-> rsp_avail2);

  a_reserve_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> core_rsp_reserve == $past(
      rsp_reserve_now
  ));

  // --------------------------------------------------------------------------
  // Ops never stall after P0
  // --------------------------------------------------------------------------
  a_inst_done :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_inst_grant |-> ##3 mshr_inst_done_valid);

  a_snoop_done :
  assert property (@(posedge clk) disable iff (!rst_n) snp_op_grant |-> ##3 snp_done_valid);

  a_snoop_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_done_valid && snp_done_data) |=> snp_data_valid);

  a_apply_done :
  assert property (@(posedge clk) disable iff (!rst_n) iq_apply_grant |-> ##3 iq_apply_done_valid);

  a_one_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mshr_tgt_park_valid && mshr_tgt_done_valid));

  // --------------------------------------------------------------------------
  // Resources taken at P3 were free
  // --------------------------------------------------------------------------
  a_mshr_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_alloc_valid |-> mshr_free_vec[mshr_alloc_idx]);

  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vb_alloc_valid && vb_alloc_kind != 2'd2) |-> vb_free_vec[vb_alloc_idx]);

  a_victim_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      (vb_alloc_valid && vb_alloc_kind != VB_RESERVE) |=> vb_data_valid);

  // --------------------------------------------------------------------------
  // Response slots: every beat was reserved at P0
  // --------------------------------------------------------------------------
  int reserved;
  always_ff @(posedge clk) begin
    if (!rst_n) reserved <= 0;
    else
      reserved <= reserved + int'(core_rsp_reserve) - int'(core_rsp_release) -
          int'(core_rsp_valid) - int'(core_rsp2_valid);
  end

  a_reserved_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved >= 0 && reserved <= `JL2_RSPQ_DEPTH);

  a_rsp2_with_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) core_rsp2_valid |-> core_rsp_valid);

  // --------------------------------------------------------------------------
  // LR reservation
  // --------------------------------------------------------------------------
  a_hold_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) lr_hold_reg |-> lr_valid_reg);

  // --------------------------------------------------------------------------
  // P3 address copies
  // --------------------------------------------------------------------------
  a_p3_copies :
  assert property (@(posedge clk) disable iff (!rst_n) p3_copies_agree);

  // --------------------------------------------------------------------------
  // Fill data at P4 stands in for the bank beats
  // --------------------------------------------------------------------------
  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_at_p4 |-> !(p4_merge || vb_data_valid || snp_data_valid));

  // --------------------------------------------------------------------------
  // A pinned victim slot keeps the pinned line
  // --------------------------------------------------------------------------
  logic [LINE_W-1:0] pin_line[VICTIMS];
  always_ff @(posedge clk) begin
    if (pin_take) pin_line[pin_take_idx] <= pin_take_line;
  end

  for (genvar v = 0; v < VICTIMS; v++) begin : g_pin
    a_pin_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        pin_valid[v] |-> (!vb_free_vec[v] || (vb_free_valid && vb_free_idx == VIC_W'(v))));

    a_pin_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        pin_valid[v] |-> vb_line_flat[v*LINE_W+:LINE_W] == pin_line[v]);
  end

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_hold_push :
  cover property (@(posedge clk) disable iff (!rst_n) dc_wb_hold && dc_wb_push_valid);

  c_install_write :
  cover property (@(posedge clk) disable iff (!rst_n) dc_wr_en_any);

endmodule

bind jl2_req_pipe jl2_req_pipe_chk #(
    .MSHRS  (MSHRS),
    .VICTIMS(VICTIMS),
    .MSHR_W (MSHR_W),
    .VIC_W  (VIC_W),
    .LINE_W (LINE_W)
) u_req_pipe_chk (
    .dc_wr_en_any(|dc_wr_en),
    .rsp_avail1(u_arb.rsp_avail1),
    .rsp_avail2(u_arb.rsp_avail2),
    .rsp_reserve_now(u_arb.reserve_next),
    .lr_hold_reg(u_book.lr_hold_reg),
    .lr_valid_reg(u_book.lr_valid_reg),
    .fill_at_p4(u_data.from_fill),
    .p4_merge(u_data.p4_merge_reg),
    .pin_valid(u_book.pin_valid_reg),
    .pin_take(u_book.clean_data),
    .pin_take_idx(u_book.clean_vic),
    .pin_take_line(u_book.line),
    .p3_copies_agree(
        (p3_tag_set_reg == p3_addr_reg[6+:SET_W]) &&
        (p3_data_set_reg == p3_addr_reg[6+:SET_W]) &&
        (p3_hazard_line_reg == p3_addr_reg[PADDR_WIDTH-1:6]) &&
        (p3_alloc_line_reg == p3_addr_reg[PADDR_WIDTH-1:6]) &&
        (p3_book_line_reg == p3_addr_reg[PADDR_WIDTH-1:6]) &&
        (p3_drop_line_reg == p3_addr_reg[PADDR_WIDTH-1:6]) &&
        (dc_rd_bank_set == {`JL2_DATA_BANKS{p3_addr_reg[6+:SET_W]}}) &&
        (dc_rd_bank_way == {`JL2_DATA_BANKS{p3_read_way_reg}})
    ),
    .*
);
