// ============================================================================
// jl2_snoop_chk.sv : snoop engine assertions and service bound
// ============================================================================
`include "jl2_defs.vh"

module jl2_snoop_chk #(
    parameter int SNOOP_DEPTH = 8,
    parameter int VICTIMS     = 8,
    parameter int SQ_W        = (SNOOP_DEPTH > 1) ? $clog2(SNOOP_DEPTH) : 1,
    parameter int VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     snp_in_valid,
    input logic                     alloc_found,
    input logic                     iq_push_valid,
    input logic                     iq_full,
    input logic                     vb_snp_valid,
    input logic [        VIC_W-1:0] vb_snp_idx,
    input logic [      VICTIMS-1:0] vb_data_vld_vec,
    input logic                     l1_valid_reg,
    input logic                     tag_hit,
    input logic                     vb_hit,
    input logic                     snp_op_valid,
    input logic                     snp_op_grant,
    input logic                     snp_done_valid,
    input logic [         SQ_W-1:0] snp_done_entry,
    input logic                     snp_data_valid,
    input logic [         SQ_W-1:0] snp_data_entry,
    input logic                     snp_rsp_valid,
    input logic                     snp_rsp_sent,
    input logic                     snp_dat_valid,
    input logic                     snp_dat_sent,
    input logic [SNOOP_DEPTH*3-1:0] ent_state_reg,
    input logic [  SNOOP_DEPTH-1:0] rsp_pend_reg,
    input logic [  SNOOP_DEPTH-1:0] dat_need_reg,
    input logic [  SNOOP_DEPTH-1:0] dat_have_reg,
    input logic [              3:0] snp_busy_count,
    input logic [              1:0] snp_crd_return,

    input logic                   alloc_fire,
    input logic [       SQ_W-1:0] alloc_idx,
    input logic [          511:0] snp_data,
    input logic [          511:0] vb_snp_data,
    input logic                   copy_wr_vld,
    input logic [       SQ_W-1:0] copy_wr_entry,
    input logic                   fetch_go,
    input logic [       SQ_W-1:0] fetch_entry,
    input logic                   fetch_copy,
    input logic                   head_vld_reg,
    input logic [       SQ_W-1:0] head_entry_reg,
    input logic [SNOOP_DEPTH-1:0] slot_copy_reg,
    input logic                   snp_dat_beat,
    input logic [          255:0] snp_dat_data
);

  localparam logic [2:0] E_FREE = 3'd0;
  localparam logic [2:0] E_OPFLY = 3'd4;
  localparam logic [2:0] E_ANSWER = 3'd5;

  // The count starts the cycle after snp_in_valid, which itself follows the
  // acceptance on the link, and the SnpResp is on the link the cycle after
  // its sent pulse: three cycles outside the count.
  localparam int SERVICE_LIMIT = 20 - 3;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) snp_in_valid |-> alloc_found);

  a_op_grant :
  assert property (@(posedge clk) disable iff (!rst_n) snp_op_grant |-> snp_op_valid);

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_done_valid |-> ent_state_reg[snp_done_entry*3+:3] == E_OPFLY);

  a_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_data_valid |-> (ent_state_reg[snp_data_entry*3+:3] == E_ANSWER &&
                          dat_need_reg[snp_data_entry] && !dat_have_reg[snp_data_entry]));

  a_data_follows_done :
  assert property (@(posedge clk) disable iff (!rst_n) snp_data_valid |-> $past(
      snp_done_valid
  ) && $past(
      snp_done_entry
  ) == snp_data_entry);

  a_rsp_sent :
  assert property (@(posedge clk) disable iff (!rst_n) snp_rsp_sent |-> snp_rsp_valid);

  a_dat_sent :
  assert property (@(posedge clk) disable iff (!rst_n) snp_dat_sent |-> snp_dat_valid);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) iq_push_valid |-> !iq_full);

  a_vb_data :
  assert property (@(posedge clk) disable iff (!rst_n) vb_snp_valid |-> vb_data_vld_vec[vb_snp_idx]);

  // A line is visible in the tags or in the victim buffer, never both.
  a_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) l1_valid_reg |-> !(tag_hit && vb_hit));

  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(snp_busy_count) <= SNOOP_DEPTH);

  a_crd_return :
  assert property (@(posedge clk) disable iff (!rst_n) snp_crd_return <= 2'd2);

  // --------------------------------------------------------------------------
  // Data slots
  // --------------------------------------------------------------------------
  // Writes since each entry's arrival and the last line written, per tile
  logic [SNOOP_DEPTH-1:0] wrote_op;
  logic [SNOOP_DEPTH-1:0] wrote_copy;
  logic [511:0] line_data[SNOOP_DEPTH];
  longint cover_two_writes = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrote_op   <= '0;
      wrote_copy <= '0;
    end else begin
      if (alloc_fire) begin
        wrote_op[alloc_idx]   <= 1'b0;
        wrote_copy[alloc_idx] <= 1'b0;
      end
      if (snp_data_valid) begin
        wrote_op[snp_data_entry]   <= 1'b1;
        wrote_copy[snp_data_entry] <= 1'b0;
      end
      if (copy_wr_vld) begin
        wrote_copy[copy_wr_entry] <= 1'b1;
        wrote_op[copy_wr_entry]   <= 1'b0;
      end
    end
    if (snp_data_valid) line_data[snp_data_entry] <= snp_data;
    if (copy_wr_vld) line_data[copy_wr_entry] <= vb_snp_data;
  end

  // The two writers never meet on one entry
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_data_valid && copy_wr_vld) |-> snp_data_entry != copy_wr_entry);

  // The flag names the tile written for this snoop, and only that row is read
  a_flag_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_go |-> (slot_copy_reg[fetch_entry] ? wrote_copy[fetch_entry] : wrote_op[fetch_entry]));

  a_fetch_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_go |-> fetch_copy == slot_copy_reg[fetch_entry]);

  // A beat leaves from the head, with the line written for its entry
  a_dat_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_dat_valid |-> head_vld_reg && dat_have_reg[head_entry_reg] &&
      snp_dat_data == (snp_dat_beat ? line_data[head_entry_reg][511:256] :
                                      line_data[head_entry_reg][255:0]));

  // Design review T4 case met
  always @(posedge clk) begin
    if (rst_n && snp_data_valid && copy_wr_vld) cover_two_writes <= cover_two_writes + 1;
  end

  final begin
    $display("cover T4 snoop slot two writes same cycle: %0d", cover_two_writes);
  end

  // --------------------------------------------------------------------------
  // Service bound
  // --------------------------------------------------------------------------
  // Cycles in which a SnpResp waits unsent are credit stalls of the response
  // link, since SnpResp has the link first, and are not counted.
  logic [SNOOP_DEPTH-1:0][5:0] wait_count;
  logic                        rsp_stall;
  assign rsp_stall = snp_rsp_valid && !snp_rsp_sent;

  always_ff @(posedge clk) begin
    for (int e = 0; e < SNOOP_DEPTH; e++) begin
      if (!rst_n || ent_state_reg[e*3+:3] == E_FREE ||
          (ent_state_reg[e*3+:3] == E_ANSWER && !rsp_pend_reg[e]))
        wait_count[e] <= '0;
      else if (!rsp_stall && wait_count[e] != 6'd63) wait_count[e] <= wait_count[e] + 6'd1;
    end
  end

  for (genvar g = 0; g < SNOOP_DEPTH; g++) begin : g_bound
    a_service :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wait_count[g]) <= SERVICE_LIMIT);
  end

endmodule

bind jl2_snoop jl2_snoop_chk #(
    .SNOOP_DEPTH(SNOOP_DEPTH),
    .VICTIMS    (VICTIMS)
) u_snoop_chk (
    .*,
    .l1_valid_reg(u_lookup.l1_valid_reg),
    .tag_hit     (u_lookup.tag_hit),
    .vb_hit      (u_lookup.vb_hit)
);
