// ============================================================================
// jl2_mshr_chk.sv : handshake and invariant checks for jl2_mshr
// ============================================================================
`include "jl2_defs.vh"

module jl2_mshr_chk #(
    parameter int MSHRS  = 16,
    parameter int SET_W  = 9,
    parameter int WAY_W  = 3,
    parameter int LINE_W = 42,
    parameter int MSHR_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [MSHRS-1:0] free_vec,
    input logic [MSHRS-1:0] valid_vec,
    input logic [MSHRS-1:0] txn_busy,
    input logic [MSHRS-1:0] drain_vec,
    input logic [MSHRS*LINE_W-1:0] line_flat,
    input logic [MSHRS*WAY_W-1:0] way_flat,
    input logic [6:0] owed_reg,
    input logic [5:0] busy_count,

    input logic alloc_valid,
    input logic [MSHR_W-1:0] alloc_idx,
    input logic tgt_park_valid,
    input logic [MSHR_W-1:0] tgt_park_idx,

    input logic inst_valid,
    input logic [MSHR_W-1:0] inst_idx,
    input logic inst_grant,
    input logic inst_done_valid,
    input logic [MSHR_W-1:0] inst_done_idx,
    input logic line_lost_valid,
    input logic [MSHR_W-1:0] line_lost_idx,
    input logic [LINE_W-1:0] p3_line_reg,
    input logic retire_valid,
    input logic [MSHR_W-1:0] retire_idx,

    input logic req_valid,
    input logic [5:0] req_txn,
    input logic [LINE_W-1:0] req_line,
    input logic req_sent,
    input logic req_blocked,
    input logic ack_valid,
    input logic [5:0] ack_txn,
    input logic [LINE_W-1:0] ack_line,
    input logic ack_sent,
    input logic ack_blocked,

    input logic dat_valid,
    input logic [1:0] dat_crd_return,
    input logic err_valid,
    input logic [3:0] err_type
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Handshakes with the pipe and the fabric interface
  // --------------------------------------------------------------------------
  a_alloc_free :
  assert property (alloc_valid |-> free_vec[alloc_idx]);
  a_park_busy :
  assert property (tgt_park_valid |-> !free_vec[tgt_park_idx] ||
                   (alloc_valid && (alloc_idx == tgt_park_idx)));
  a_req_sent :
  assert property ((req_sent || req_blocked) |-> req_valid);
  a_req_one :
  assert property (!(req_sent && req_blocked));
  a_ack_sent :
  assert property ((ack_sent || ack_blocked) |-> ack_valid);
  a_grant :
  assert property (inst_grant |-> inst_valid);

  // An offered message stays until it is taken or the link reports a block
  a_req_hold :
  assert property (req_valid && !req_sent && !req_blocked |=> req_valid && $stable(
      req_txn
  ) && $stable(
      req_line
  ));
  a_ack_hold :
  assert property (ack_valid && !ack_sent && !ack_blocked |=> ack_valid && $stable(
      ack_txn
  ) && $stable(
      ack_line
  ));
  a_inst_hold :
  assert property (inst_valid && !inst_grant |=> inst_valid && $stable(inst_idx));

  // Install ops in flight: granted once, done once
  logic [MSHRS-1:0] granted;

  always_ff @(posedge clk) begin
    if (!rst_n) granted <= '0;
    else begin
      if (inst_done_valid) granted[inst_done_idx] <= 1'b0;
      if (inst_grant && inst_valid) granted[inst_idx] <= 1'b1;
    end
  end

  // The P2 line stands in for the line of the entry named at P3
  a_inst_line :
  assert property (inst_done_valid |-> line_flat[inst_done_idx*LINE_W+:LINE_W] == p3_line_reg);
  a_lost_line :
  assert property (line_lost_valid |-> line_flat[line_lost_idx*LINE_W+:LINE_W] == p3_line_reg);

  a_grant_once :
  assert property (inst_grant |-> !granted[inst_idx]);
  a_done_granted :
  assert property (inst_done_valid |-> granted[inst_done_idx]);

  // --------------------------------------------------------------------------
  // Entry invariants
  // --------------------------------------------------------------------------
  a_free_is_idle :
  assert property (free_vec == ~(valid_vec | txn_busy));
  a_drain_busy :
  assert property ((drain_vec & free_vec) == '0);
  a_retire_frees :
  assert property (retire_valid |-> !valid_vec[retire_idx]);
  a_busy_count :
  assert property (busy_count == 6'($countones(valid_vec | txn_busy)));

  // One entry per line, one entry per {set, way}
  for (genvar i = 0; i < MSHRS; i++) begin : g_pair_i
    for (genvar j = i + 1; j < MSHRS; j++) begin : g_pair_j
      a_one_line :
      assert property (!(valid_vec[i] && valid_vec[j] &&
                         (line_flat[i*LINE_W+:LINE_W] == line_flat[j*LINE_W+:LINE_W])));
      a_one_way :
      assert property (!(valid_vec[i] && valid_vec[j] &&
                         (line_flat[i*LINE_W+:SET_W] == line_flat[j*LINE_W+:SET_W]) &&
                         (way_flat[i*WAY_W+:WAY_W] == way_flat[j*WAY_W+:WAY_W])));
    end
  end

  // --------------------------------------------------------------------------
  // Inbound data credits: never more returned than beats received
  // --------------------------------------------------------------------------
  int unsigned beats_in;
  int unsigned beats_back;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_in   <= 0;
      beats_back <= 0;
    end else begin
      beats_in   <= beats_in + (dat_valid ? 1 : 0);
      beats_back <= beats_back + 32'(dat_crd_return);
    end
  end

  a_credit_bound :
  assert property (beats_back <= beats_in);
  a_credit_owed :
  assert property ((beats_in - beats_back) <= 2 * MSHRS + 2);
  a_owed_range :
  assert property (owed_reg <= 7'(2 * MSHRS + 2));

  a_err_type :
  assert property (err_valid |-> err_type inside {`JL2_ERR_RSP_NOMATCH, `JL2_ERR_DAT_NOMATCH,
                                                  `JL2_ERR_BAD_STATE, `JL2_ERR_UPG_LOST});

endmodule

bind jl2_mshr jl2_mshr_chk #(
    .MSHRS (MSHRS),
    .SET_W (SET_W),
    .WAY_W (WAY_W),
    .LINE_W(LINE_W),
    .MSHR_W(MSHR_W)
) u_jl2_mshr_chk (.*);
