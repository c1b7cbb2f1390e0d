// ============================================================================
// jl2_hn_pipe_chk.sv : pipeline allocation and snoop filter assertions
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_pipe_chk #(
    parameter int NCACHES     = 64,
    parameter int TRACKERS    = 32,
    parameter int BINV        = 8,
    parameter int REQ_DEPTH   = 15,
    parameter int SF_ENTRIES  = 8192,
    parameter int SF_WAYS     = 8,
    parameter int SLICE_BITS  = 6,
    parameter int PADDR_WIDTH = 48,
    parameter int LINE_W      = PADDR_WIDTH - 6,
    parameter int NODE_W      = (NCACHES > 1) ? $clog2(NCACHES) : 1,
    parameter int TRK_W       = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    parameter int BINV_W      = (BINV > 1) ? $clog2(BINV) : 1,
    parameter int SLOT_W      = $clog2(REQ_DEPTH),
    parameter int SET_W       = $clog2(SF_ENTRIES / SF_WAYS),
    parameter int TAG_W       = LINE_W - SLICE_BITS - SET_W,
    parameter int WAY_BITS    = TAG_W + 2 + NODE_W + NCACHES,
    parameter int ROW_W       = SF_WAYS * WAY_BITS + SF_WAYS - 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                3:0] bank_busy,
    input logic                       offer_valid,
    input logic                       offer_ready,
    input logic [         SLOT_W-1:0] offer_slot,
    input logic                       h3_valid,
    input logic [         SLOT_W-1:0] h3_slot,
    input logic [       TRACKERS-1:0] trk_busy,
    input logic [TRACKERS*LINE_W-1:0] trk_line,
    input logic [           BINV-1:0] binv_busy,
    input logic [    BINV*LINE_W-1:0] binv_line,
    input logic                       alloc_valid,
    input logic [          TRK_W-1:0] alloc_trk,
    input logic [         LINE_W-1:0] alloc_line,
    input logic                       binv_alloc_valid,
    input logic [         BINV_W-1:0] binv_alloc_idx,
    input logic [         LINE_W-1:0] binv_alloc_line,
    input logic                       upd_valid,
    input logic                       upd_ready,
    input logic [          TRK_W-1:0] upd_trk,
    input logic                       upd_done_valid,
    input logic [          TRK_W-1:0] upd_done_trk,
    input logic                       sf_rd_en,
    input logic [          SET_W-1:0] sf_rd_set,
    input logic                       sf_wr_en,
    input logic [          ROW_W-1:0] sf_wr_row,
    input logic                       h2_valid_reg,
    input logic                       h2_upd_reg,
    input logic [        SF_WAYS-1:0] h2_hit_reg
);

  localparam int F_VALID = TAG_W;
  localparam int F_OWN_VALID = TAG_W + 1;
  localparam int F_OWNER = TAG_W + 2;
  localparam int F_PRESENT = TAG_W + 2 + NODE_W;

  // --------------------------------------------------------------------------
  // One transaction per line at allocation
  // --------------------------------------------------------------------------
  logic alloc_line_live;
  logic victim_line_live;
  always_comb begin
    alloc_line_live  = 1'b0;
    victim_line_live = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_busy[t] && trk_line[t*LINE_W+:LINE_W] == alloc_line) alloc_line_live = 1'b1;
      if (trk_busy[t] && trk_line[t*LINE_W+:LINE_W] == binv_alloc_line) victim_line_live = 1'b1;
    end
    for (int b = 0; b < BINV; b++) begin
      if (binv_busy[b] && binv_line[b*LINE_W+:LINE_W] == alloc_line) alloc_line_live = 1'b1;
      if (binv_busy[b] && binv_line[b*LINE_W+:LINE_W] == binv_alloc_line) victim_line_live = 1'b1;
    end
  end

  a_alloc_line_idle :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !alloc_line_live);

  a_victim_line_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      binv_alloc_valid |-> (!victim_line_live && binv_alloc_line != alloc_line));

  a_alloc_idle_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !trk_busy[alloc_trk]);

  a_alloc_idle_binv :
  assert property (@(posedge clk) disable iff (!rst_n)
      binv_alloc_valid |-> (alloc_valid && !binv_busy[binv_alloc_idx]));

  // --------------------------------------------------------------------------
  // No line with two owners in a written set
  // --------------------------------------------------------------------------
  logic row_bad;
  always_comb begin
    row_bad = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      logic [WAY_BITS-1:0] way;
      logic [ NCACHES-1:0] present;
      way = sf_wr_row[w*WAY_BITS+:WAY_BITS];
      present = way[F_PRESENT+:NCACHES];
      // An owner is one of the listed holders, and a valid entry lists one
      if (way[F_VALID] && way[F_OWN_VALID] && !present[way[F_OWNER+:NODE_W]]) row_bad = 1'b1;
      if (way[F_VALID] != (|present)) row_bad = 1'b1;
      for (int v = w + 1; v < SF_WAYS; v++) begin
        logic [WAY_BITS-1:0] other;
        other = sf_wr_row[v*WAY_BITS+:WAY_BITS];
        if (way[F_VALID] && other[F_VALID] && way[TAG_W-1:0] == other[TAG_W-1:0]) row_bad = 1'b1;
      end
    end
  end

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sf_wr_en |-> !row_bad);

  // --------------------------------------------------------------------------
  // Bank rule and stage flow
  // --------------------------------------------------------------------------
  a_read_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) sf_rd_en |-> !bank_busy[sf_rd_set[1:0]]);

  a_offer_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) offer_ready |-> offer_valid);

  a_upd_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) upd_ready |-> upd_valid);

  a_one_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(offer_ready && upd_ready));

  a_request_at_h3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (offer_valid && offer_ready) |-> ##3 (h3_valid && h3_slot == $past(
      offer_slot, 3
  )));

  a_update_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_valid && upd_ready) |-> ##3 (upd_done_valid && upd_done_trk == $past(
      upd_trk, 3
  )));

  // An update pass is made only on a line that its tracker holds in the set
  a_update_hits :
  assert property (@(posedge clk) disable iff (!rst_n) (h2_valid_reg && h2_upd_reg) |-> |h2_hit_reg);

endmodule

bind jl2_hn_pipe jl2_hn_pipe_chk #(
    .NCACHES    (NCACHES),
    .TRACKERS   (TRACKERS),
    .BINV       (BINV),
    .REQ_DEPTH  (REQ_DEPTH),
    .SF_ENTRIES (SF_ENTRIES),
    .SF_WAYS    (SF_WAYS),
    .SLICE_BITS (SLICE_BITS),
    .PADDR_WIDTH(PADDR_WIDTH)
) u_pipe_chk (.*);
