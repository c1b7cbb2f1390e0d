// ============================================================================
// jl2_hn_tracker_chk.sv : tracker file assertions
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_tracker_chk #(
    parameter int NCACHES         = 64,
    parameter int TRACKERS        = 32,
    parameter int BINV            = 8,
    parameter int LINE_W          = 42,
    parameter int NODE_W          = 6,
    parameter int TRK_W           = 5,
    parameter int BINV_W          = 3,
    parameter int ENTRIES         = TRACKERS + BINV,
    // A done entry is picked for its free broadcast within this many cycles
    parameter int FREE_PICK_BOUND = ENTRIES
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         alloc_valid,
    input logic [            TRK_W-1:0] alloc_trk,
    input logic [           LINE_W-1:0] alloc_line,
    input logic                         binv_alloc_valid,
    input logic [           BINV_W-1:0] binv_alloc_idx,
    input logic [           LINE_W-1:0] binv_alloc_line,
    input logic [          ENTRIES-1:0] busy,
    input logic [   ENTRIES*LINE_W-1:0] line_flat,
    input logic [  ENTRIES*NCACHES-1:0] todo_flat,
    input logic [          ENTRIES-1:0] done,
    input logic [          ENTRIES-1:0] rsp_hit,
    input logic [          ENTRIES-1:0] dat_hit,
    input logic                         rsp_in_valid,
    input logic                         dat_in_valid,
    input logic                         snp_out_valid,
    input logic                         snp_out_ready,
    input logic [                  7:0] snp_out_txn,
    input logic [                  6:0] snp_out_dst,
    input logic                         upd_valid,
    input logic                         upd_ready,
    input logic [            TRK_W-1:0] upd_trk,
    input logic [           LINE_W-1:0] upd_line,
    input logic                         upd_clear_owner,
    input logic                         upd_remove,
    input logic [           NODE_W-1:0] upd_node,
    input logic                         free_valid,
    input logic [                  6:0] free_hid,
    input logic [`JL2_HN_ERR_TYPES-1:0] trk_err_vec,
    input logic [                  6:0] trk_count,
    input logic [                  4:0] binv_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int entry_of(logic [6:0] hid);
    return hid[6] ? (TRACKERS + int'(hid[3:0])) : int'(hid[5:0]);
  endfunction

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  a_alloc_free :
  assert property (alloc_valid |-> !busy[alloc_trk]);
  a_binv_alloc_free :
  assert property (binv_alloc_valid |-> !busy[TRACKERS+int'(binv_alloc_idx)]);

  // No two live entries on one line
  logic alloc_clash;
  logic binv_clash;
  always_comb begin
    alloc_clash = 1'b0;
    binv_clash  = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (busy[e] && line_flat[e*LINE_W+:LINE_W] == alloc_line) alloc_clash = 1'b1;
      if (busy[e] && line_flat[e*LINE_W+:LINE_W] == binv_alloc_line) binv_clash = 1'b1;
    end
  end

  a_alloc_line_unique :
  assert property (alloc_valid |-> !alloc_clash);
  a_binv_line_unique :
  assert property (binv_alloc_valid |-> !binv_clash &&
                   !(alloc_valid && alloc_line == binv_alloc_line));

  // --------------------------------------------------------------------------
  // Inbound matching
  // --------------------------------------------------------------------------
  a_rsp_one_entry :
  assert property ($onehot0(rsp_hit));
  a_dat_one_entry :
  assert property ($onehot0(dat_hit));
  a_rsp_hit_valid :
  assert property ((|rsp_hit) |-> rsp_in_valid);
  a_dat_hit_valid :
  assert property ((|dat_hit) |-> dat_in_valid);
  a_hit_busy :
  assert property (((rsp_hit | dat_hit) & ~busy) == '0);

  // --------------------------------------------------------------------------
  // Snoops, at most one per cycle
  // --------------------------------------------------------------------------
  // A list bit clears only when its snoop leaves, one bit per transfer. The
  // lists of the cycle before a reset are not compared with the cleared ones.
  a_one_snoop :
  assert property ($past(
      rst_n
  ) |-> $countones(
      $past(todo_flat) & ~todo_flat
  ) == ($past(
      snp_out_valid && snp_out_ready
  ) ? 1 : 0));

  a_snoop_listed :
  assert property (snp_out_valid |-> !snp_out_txn[7] && (int'(snp_out_dst) < NCACHES) &&
                   todo_flat[entry_of(
      snp_out_txn[6:0]
  )*NCACHES+int'(snp_out_dst)] && busy[entry_of(
      snp_out_txn[6:0]
  )]);

  // --------------------------------------------------------------------------
  // Update passes
  // --------------------------------------------------------------------------
  a_upd_hold :
  assert property (upd_valid && !upd_ready |=> upd_valid && $stable(
      {upd_trk, upd_line, upd_clear_owner, upd_remove, upd_node}
  ));
  a_upd_busy :
  assert property (upd_valid |-> busy[upd_trk] &&
                   line_flat[int'(upd_trk)*LINE_W+:LINE_W] == upd_line);

  // --------------------------------------------------------------------------
  // Free broadcast and bound
  // --------------------------------------------------------------------------
  logic [ENTRIES-1:0] busy_last;
  always_ff @(posedge clk) busy_last <= rst_n ? busy : '0;

  a_free_was_busy :
  assert property (free_valid |-> busy_last[entry_of(free_hid)] && !busy[entry_of(free_hid)]);
  a_free_hid :
  assert property (free_valid |-> (free_hid[6] ? (free_hid[5:4] == 2'b00 &&
                                                  int'(free_hid[3:0]) < BINV) :
                                                 (int'(free_hid[5:0]) < TRACKERS)));

  // An entry leaves only through a free broadcast
  a_busy_drop :
  assert property (((busy_last & ~busy) & ~(free_valid ? (ENTRIES'(1) << entry_of(
      free_hid
  )) : '0)) == '0);

  int done_age[ENTRIES];
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n || !done[e]) done_age[e] <= 0;
      else if (done_age[e] <= FREE_PICK_BOUND) done_age[e] <= done_age[e] + 1;
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_bound
    a_free_bound :
    assert property (done_age[e] < FREE_PICK_BOUND);
  end

  // --------------------------------------------------------------------------
  // Status and errors
  // --------------------------------------------------------------------------
  a_count :
  assert property (int'(trk_count) == $countones(
      busy[TRACKERS-1:0]
  ) && int'(binv_count) == $countones(
      busy[ENTRIES-1:TRACKERS]
  ));

  a_trk_err_kinds :
  assert property ((trk_err_vec & ~(`JL2_HN_ERR_TYPES'(1) << (`JL2_HN_ERR_RSP_NOMATCH - 1) |
                                    `JL2_HN_ERR_TYPES'(1) << (`JL2_HN_ERR_DAT_NOMATCH - 1) |
                                    `JL2_HN_ERR_TYPES'(1) << (`JL2_HN_ERR_MEM_RD - 1) |
                                    `JL2_HN_ERR_TYPES'(1) << (`JL2_HN_ERR_MEM_WR - 1))) == '0);
  a_rsp_nomatch :
  assert property (rsp_in_valid && !(|rsp_hit) |=> trk_err_vec[`JL2_HN_ERR_RSP_NOMATCH-1]);
  a_rsp_match :
  assert property (!(rsp_in_valid && !(|rsp_hit)) |=> !trk_err_vec[`JL2_HN_ERR_RSP_NOMATCH-1]);
  a_dat_nomatch :
  assert property (dat_in_valid && !(|dat_hit) |=> trk_err_vec[`JL2_HN_ERR_DAT_NOMATCH-1]);
  a_dat_match :
  assert property (!(dat_in_valid && !(|dat_hit)) |=> !trk_err_vec[`JL2_HN_ERR_DAT_NOMATCH-1]);

endmodule

bind jl2_hn_tracker jl2_hn_tracker_chk #(
    .NCACHES (NCACHES),
    .TRACKERS(TRACKERS),
    .BINV    (BINV),
    .LINE_W  (LINE_W),
    .NODE_W  (NODE_W),
    .TRK_W   (TRK_W),
    .BINV_W  (BINV_W)
) u_tracker_chk (.*);
