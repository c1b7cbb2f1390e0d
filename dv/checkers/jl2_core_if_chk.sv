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
    input logic [  3:0] reserved_reg,
    input logic [  2:0] rspq_wr_ptr_reg,
    input logic [  2:0] rspq_rd_ptr_reg,
    input logic         rspq_pop,
    input logic         write0,
    input logic         write1,
    input logic         head_bypass_reg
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

  a_beats_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved_reg) >= int'(rsp_valid) + int'(rsp2_valid) + int'(rsp_release));

  a_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rsp2_valid |-> rsp_valid);

  // The arriving reservation is not yet in reserved_reg
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved_reg) + int'(rsp_reserve) + int'(rspq_count_reg) <= RSPQ_DEPTH);

  // --------------------------------------------------------------------------
  // Response queue
  // --------------------------------------------------------------------------
  a_rspq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rspq_count_reg) <= RSPQ_DEPTH);

  a_rspq_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rspq_count_reg[2:0] == 3'(rspq_wr_ptr_reg - rspq_rd_ptr_reg));

  a_rspq_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_pop |-> rspq_count_reg != '0);

  a_rspq_second_write :
  assert property (@(posedge clk) disable iff (!rst_n) write1 |-> write0);

  // Slots written in the previous cycle
  logic       write0_reg;
  logic       write1_reg;
  logic [2:0] first_slot_reg;

  always_ff @(posedge clk) begin
    write0_reg     <= write0;
    write1_reg     <= write1;
    first_slot_reg <= rspq_wr_ptr_reg;
  end

  wire head_written = write0_reg && (first_slot_reg == rspq_rd_ptr_reg);
  wire second_head = write1_reg && (3'(first_slot_reg + 3'd1) == rspq_rd_ptr_reg);

  // The tiles return a slot's old contents in the cycle it is written, so
  // the head must come from the bypass register exactly then.
  a_rspq_head_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_bypass_reg == (rspq_count_reg != '0 && head_written));

  a_rspq_second_not_head :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_count_reg != '0 |-> !second_head);

  // Review T1 counts, printed at the end of the run
  int two_writes_count = 0;
  int head_bypass_count = 0;

  always_ff @(posedge clk) begin
    if (rst_n && write0 && write1) two_writes_count <= two_writes_count + 1;
    if (rst_n && head_bypass_reg) head_bypass_count <= head_bypass_count + 1;
  end

  final begin
    $display("cover T1 response queue two writes same cycle: %0d", two_writes_count);
    $display("cover T1 response head bypass: %0d", head_bypass_count);
  end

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
      int'(reserved_reg) + int'(rsp_reserve) + int'(rspq_count_reg) == RSPQ_DEPTH);

endmodule

bind jl2_core_if jl2_core_if_chk u_core_if_chk (.*);
