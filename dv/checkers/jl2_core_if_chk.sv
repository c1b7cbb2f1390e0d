// ============================================================================
// jl2_core_if_chk.sv : core interface assertions
// ============================================================================
`include "jl2_defs.vh"

module jl2_core_if_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic         s_core_req_ready,
    input logic         s_core_rsp_valid,
    input logic         s_core_rsp_ready,
    input logic [  5:0] s_core_rsp_id,
    input logic [  1:0] s_core_rsp_status,
    input logic [255:0] s_core_rsp_data,
    input logic         s_core_rsp_beat,
    input logic         s_core_rsp_last,
    input logic         creq_valid,
    input logic [  3:0] creq_op,
    input logic         creq_grant,
    input logic         rsp_avail1,
    input logic         rsp_avail2,
    input logic [  1:0] rsp_reserve,
    input logic [  1:0] rsp_release,
    input logic         rsp_valid,
    input logic         rsp2_valid,
    input logic         iq_mark,
    input logic         fence_wait,
    input logic [  1:0] queue_count_reg,
    input logic         fence_pending_reg,
    input logic [  5:0] in_flight_reg,
    input logic [  3:0] rspq_count_reg,
    input logic [  3:0] reserved_reg
);

  localparam int RSPQ_DEPTH = `JL2_RSPQ_DEPTH;
  localparam int QUEUE_DEPTH = `JL2_CREQ_DEPTH;

  // --------------------------------------------------------------------------
  // Request port
  // --------------------------------------------------------------------------
  a_ready_after_walk :
  assert property (@(posedge clk) !init_done |-> !s_core_req_ready);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_core_req_ready);

  a_ready_fence :
  assert property (@(posedge clk) disable iff (!rst_n) fence_pending_reg |-> !s_core_req_ready);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count_reg) <= QUEUE_DEPTH);

  a_queue_full_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count_reg) == QUEUE_DEPTH |-> !s_core_req_ready);

  // --------------------------------------------------------------------------
  // Hand-off to P0
  // --------------------------------------------------------------------------
  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) creq_grant |-> creq_valid);

  a_no_fence_to_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) creq_valid |-> creq_op != `JL2_OP_FENCE);

  a_reserve_one :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_reserve == 2'd1 |-> rsp_avail1);

  a_reserve_two :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_reserve >= 2'd2 |-> rsp_avail2);

  a_beats_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved_reg) >= int'(rsp_valid) + int'(rsp2_valid) + int'(rsp_release));

  a_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rsp2_valid |-> rsp_valid);

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved_reg) + int'(rspq_count_reg) <= RSPQ_DEPTH);

  // --------------------------------------------------------------------------
  // Response port
  // --------------------------------------------------------------------------
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_core_rsp_valid && !s_core_rsp_ready |=> s_core_rsp_valid &&
      $stable(
      {s_core_rsp_id, s_core_rsp_status, s_core_rsp_data, s_core_rsp_beat, s_core_rsp_last}
  ));

  a_rsp_line_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_core_rsp_valid && s_core_rsp_ready && !s_core_rsp_last |=>
      s_core_rsp_valid && s_core_rsp_id == $past(
      s_core_rsp_id
  ) && s_core_rsp_beat != $past(
      s_core_rsp_beat
  ) && s_core_rsp_last);

  // --------------------------------------------------------------------------
  // Fence
  // --------------------------------------------------------------------------
  a_mark_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) iq_mark |=> !iq_mark);

  a_mark_drained :
  assert property (@(posedge clk) disable iff (!rst_n) iq_mark |-> in_flight_reg == '0);

  a_mark_fence :
  assert property (@(posedge clk) disable iff (!rst_n) iq_mark |-> fence_pending_reg && fence_wait);

  c_fence :
  cover property (@(posedge clk) disable iff (!rst_n) iq_mark);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      int'(reserved_reg) + int'(rspq_count_reg) == RSPQ_DEPTH);

endmodule

bind jl2_core_if jl2_core_if_chk u_core_if_chk (.*);
