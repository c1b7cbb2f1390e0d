// ============================================================================
// jl2_req_pipe.v : request pipeline, arbitration to write buffer
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_pipe #(
    parameter CAPACITY    = 262144,
    parameter WAYS        = 8,
    parameter MSHRS       = 16,
    parameter IQ_DEPTH    = 8,
    parameter VICTIMS     = 8,
    parameter SNOOP_DEPTH = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter SETS        = CAPACITY / (64 * WAYS),
    parameter SET_W       = (SETS > 1) ? $clog2(SETS) : 1,
    parameter WAY_W       = (WAYS > 1) ? $clog2(WAYS) : 1,
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter TAG_W       = LINE_W - SET_W,
    parameter ENTRY_W     = TAG_W + 3,
    parameter ROW_W       = WAYS * ENTRY_W,
    parameter MSHR_W      = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    parameter SQ_W        = (SNOOP_DEPTH > 1) ? $clog2(SNOOP_DEPTH) : 1,
    parameter IQ_W        = (IQ_DEPTH > 1) ? $clog2(IQ_DEPTH) : 1,
    parameter IQD         = (IQ_DEPTH > 1) ? IQ_DEPTH : 1
) (
    input clk,
    input rst_n,

    // tag array
    output             tag_core_rd_en,
    output [SET_W-1:0] tag_core_rd_set,
    input  [ROW_W-1:0] tag_core_rd_row,
    output             tag_wr_en,
    output [SET_W-1:0] tag_wr_set,
    output [ROW_W-1:0] tag_wr_row,

    // data array controller
    output [                      1:0] dc_rd_en,
    output [                SET_W-1:0] dc_rd_set,
    output [                WAY_W-1:0] dc_rd_way,
    output [`JL2_DATA_BANKS*SET_W-1:0] dc_rd_bank_set,
    output [`JL2_DATA_BANKS*WAY_W-1:0] dc_rd_bank_way,
    input  [                    255:0] dc_rd_data0,
    input  [                    255:0] dc_rd_data1,
    output [                      1:0] dc_wr_en,
    output [                SET_W-1:0] dc_wr_set,
    output [                WAY_W-1:0] dc_wr_way,
    output [                    511:0] dc_wr_data,
    output                             dc_wb_push_valid,
    output [                SET_W-1:0] dc_wb_push_set,
    output [                WAY_W-1:0] dc_wb_push_way,
    output                             dc_wb_push_beat,
    output [                    255:0] dc_wb_push_data,
    input                              dc_wb_hold,
    output                             dc_wb_kill_valid,
    output [                SET_W-1:0] dc_wb_kill_set,
    output [                WAY_W-1:0] dc_wb_kill_way,

    // core interface
    input                    core_creq_valid,
    input  [            3:0] core_creq_op,
    input  [            5:0] core_creq_id,
    input  [PADDR_WIDTH-1:0] core_creq_addr,
    input  [            2:0] core_creq_size,
    input  [          255:0] core_creq_wdata,
    input  [           31:0] core_creq_wstrb,
    input  [            3:0] core_creq_amo,
    input                    core_creq_next_valid,
    input  [            3:0] core_creq_next_op,
    input  [            5:0] core_creq_next_id,
    input  [PADDR_WIDTH-1:0] core_creq_next_addr,
    input  [            2:0] core_creq_next_size,
    input  [          255:0] core_creq_next_wdata,
    input  [           31:0] core_creq_next_wstrb,
    input  [            3:0] core_creq_next_amo,
    output                   core_creq_grant,
    input  [            4:1] core_rsp_free,
    output [            1:0] core_rsp_reserve,
    output [            1:0] core_rsp_release,
    output                   core_rsp_valid,
    output [            5:0] core_rsp_id,
    output [            1:0] core_rsp_status,
    output [          255:0] core_rsp_data,
    output                   core_rsp_beat,
    output                   core_rsp_last,
    output                   core_rsp2_valid,
    output [          255:0] core_rsp2_data,
    output                   core_rsp2_beat,
    output                   core_inv_valid,
    output [     LINE_W-1:0] core_inv_line,

    // MSHR file
    input  [ MSHRS-1:0] mshr_free_vec,
    output [LINE_W-1:0] mshr_lk_line,
    input               mshr_lk_hit,
    input  [MSHR_W-1:0] mshr_lk_idx,
    input               mshr_lk_drain,
    output [ SET_W-1:0] mshr_rsv_set,
    input  [  WAYS-1:0] mshr_rsv_ways,
    output              mshr_alloc_valid,
    output [MSHR_W-1:0] mshr_alloc_idx,
    output [LINE_W-1:0] mshr_alloc_line,
    output [       2:0] mshr_alloc_kind,
    output [ WAY_W-1:0] mshr_alloc_way,
    output [       2:0] mshr_alloc_state,
    output [ VIC_W-1:0] mshr_alloc_vic,
    output              mshr_alloc_prim_valid,
    output [       3:0] mshr_alloc_prim_op,
    output [       5:0] mshr_alloc_prim_id,
    output              mshr_alloc_prim_beat,
    output              mshr_alloc_prim_size64,
    output              mshr_tgt_park_valid,
    output [MSHR_W-1:0] mshr_tgt_park_idx,
    output              mshr_tgt_park_write,
    output              mshr_tgt_park_join,
    output              mshr_tgt_done_valid,
    output [MSHR_W-1:0] mshr_tgt_done_idx,
    output              mshr_line_lost_valid,
    output [MSHR_W-1:0] mshr_line_lost_idx,
    output              mshr_lr_release,
    input               mshr_inst_valid,
    input  [MSHR_W-1:0] mshr_inst_idx,
    input  [       1:0] mshr_inst_kind,
    input  [LINE_W-1:0] mshr_inst_line,
    input  [ WAY_W-1:0] mshr_inst_way,
    input  [       2:0] mshr_inst_state,
    input               mshr_inst_aged,
    input  [ VIC_W-1:0] mshr_inst_vic,
    input               mshr_inst_prim_valid,
    input  [       3:0] mshr_inst_prim_op,
    input  [       5:0] mshr_inst_prim_id,
    input               mshr_inst_prim_beat,
    input               mshr_inst_prim_size64,
    output              mshr_inst_grant,
    output              mshr_fill_rd_en,
    output [MSHR_W-1:0] mshr_fill_rd_idx,
    input  [     511:0] mshr_fill_rd_data,
    output              mshr_inst_done_valid,
    output [MSHR_W-1:0] mshr_inst_done_idx,
    input  [ MSHRS-1:0] mshr_drain_vec,
    input               mshr_retire_valid,
    input  [MSHR_W-1:0] mshr_retire_idx,

    // victim buffer
    input  [       VICTIMS-1:0] vb_free_vec,
    input  [       VICTIMS-1:0] vb_valid_vec,
    input  [VICTIMS*LINE_W-1:0] vb_line_flat,
    output                      vb_alloc_valid,
    output [         VIC_W-1:0] vb_alloc_idx,
    output [               1:0] vb_alloc_kind,
    output [        LINE_W-1:0] vb_alloc_line,
    output [               2:0] vb_alloc_state,
    output [               5:0] vb_alloc_txn,
    output                      vb_data_valid,
    output [         VIC_W-1:0] vb_data_idx,
    output [             511:0] vb_data,
    input                       vb_free_valid,
    input  [         VIC_W-1:0] vb_free_idx,

    // snoop engine
    input               snp_op_valid,
    input  [LINE_W-1:0] snp_op_line,
    input               snp_op_kind,
    input  [  SQ_W-1:0] snp_op_entry,
    output              snp_op_grant,
    output              snp_done_valid,
    output [  SQ_W-1:0] snp_done_entry,
    output [       2:0] snp_done_state,
    output              snp_done_data,
    output              snp_done_dirty,
    output              snp_done_redo,
    output              snp_data_valid,
    output [  SQ_W-1:0] snp_data_entry,
    output [     511:0] snp_data,

    // invalidation queue
    input                   iq_apply_valid,
    input  [      IQ_W-1:0] iq_apply_idx,
    input  [    LINE_W-1:0] iq_apply_line,
    input                   iq_apply_urgent,
    output                  iq_apply_grant,
    output                  iq_apply_done_valid,
    output [      IQ_W-1:0] iq_apply_done_idx,
    output                  iq_drop_valid,
    output [    LINE_W-1:0] iq_drop_line,
    input  [       IQD-1:0] iq_valid_vec,
    input  [IQD*LINE_W-1:0] iq_line_flat
);

  // --------------------------------------------------------------------------
  // Local sizes and encodings
  // --------------------------------------------------------------------------
  localparam WIDX_W = (MSHR_W > VIC_W) ? MSHR_W : VIC_W;
  localparam RQ_W = $clog2(`JL2_REPLAY_DEPTH);

  // Op classes
  localparam [1:0] CLASS_CORE = 2'd0;
  localparam [1:0] CLASS_INST = 2'd1;

  // Wait kinds
  localparam [2:0] WAIT_DRAIN = 3'd1;
  localparam [2:0] WAIT_RETIRE = 3'd2;
  localparam [2:0] WAIT_SET_FREE = 3'd4;
  localparam [2:0] WAIT_VICTIM = 3'd5;
  localparam [2:0] WAIT_IQ = 3'd7;

  localparam [1:0] VB_EVICT = 2'd0;
  localparam [1:0] VB_CLEANDATA = 2'd2;

  // ==========================================================================
  // Core request at P0
  // ==========================================================================
  // The grant goes back registered, so the core interface pops a granted
  // request one cycle late. In that cycle its head is the request already
  // taken, and P0 looks at the entry behind it instead.
  reg core_taken_reg;

  wire core_req_valid = core_taken_reg ? core_creq_next_valid : core_creq_valid;
  wire [3:0] core_req_op = core_taken_reg ? core_creq_next_op : core_creq_op;
  wire [5:0] core_req_id = core_taken_reg ? core_creq_next_id : core_creq_id;
  wire [PADDR_WIDTH-1:0] core_req_addr = core_taken_reg ? core_creq_next_addr : core_creq_addr;
  wire [2:0] core_req_size = core_taken_reg ? core_creq_next_size : core_creq_size;
  wire [255:0] core_req_wdata = core_taken_reg ? core_creq_next_wdata : core_creq_wdata;
  wire [31:0] core_req_wstrb = core_taken_reg ? core_creq_next_wstrb : core_creq_wstrb;
  wire [3:0] core_req_amo = core_taken_reg ? core_creq_next_amo : core_creq_amo;

  // ==========================================================================
  // P0 arbitration
  // ==========================================================================
  wire rq_rsv_ok;
  wire [RQ_W-1:0] rq_rsv_idx;
  wire rq_iss_valid;
  wire rq_iss_drain;
  wire [RQ_W-1:0] rq_iss_idx;
  wire [3:0] rq_iss_op;
  wire [5:0] rq_iss_id;
  wire [PADDR_WIDTH-1:0] rq_iss_addr;
  wire [2:0] rq_iss_size;
  wire [3:0] rq_iss_amo;
  wire rq_iss_tgt_valid;
  wire [MSHR_W-1:0] rq_iss_tgt_idx;
  wire rq_iss_token;
  wire rq_iss_error;
  wire rq_chk_wait;
  wire [255:0] rq_rd_wdata;
  wire [31:0] rq_rd_wstrb;

  wire sel_inst;
  wire sel_snoop;
  wire sel_rq;
  wire sel_core;
  wire sel_apply;
  wire rsp_avail1_low;
  wire rsp_avail2_low;
  wire p0_valid;
  wire [1:0] p0_class;
  wire [3:0] p0_op;
  wire [5:0] p0_id;
  wire [PADDR_WIDTH-1:0] p0_addr;
  wire [2:0] p0_size;
  wire [3:0] p0_amo;
  wire [RQ_W-1:0] p0_slot;
  wire p0_tgt_valid;
  wire [MSHR_W-1:0] p0_tgt_idx;
  wire p0_replay;
  wire p0_token;
  wire [1:0] p0_rsv;

  jl2_req_arb #(
      .MSHRS      (MSHRS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_valid      (core_req_valid),
      .core_op         (core_req_op),
      .core_id         (core_req_id),
      .core_addr       (core_req_addr),
      .core_size       (core_req_size),
      .core_amo        (core_req_amo),
      .rsp_free        (core_rsp_free),
      .rsp_avail1_low  (rsp_avail1_low),
      .rsp_avail2_low  (rsp_avail2_low),
      .rsp_reserve     (core_rsp_reserve),
      .wb_hold         (dc_wb_hold),
      .rq_rsv_ok       (rq_rsv_ok),
      .rq_rsv_idx      (rq_rsv_idx),
      .rq_iss_valid    (rq_iss_valid),
      .rq_iss_drain    (rq_iss_drain),
      .rq_iss_idx      (rq_iss_idx),
      .rq_iss_op       (rq_iss_op),
      .rq_iss_id       (rq_iss_id),
      .rq_iss_addr     (rq_iss_addr),
      .rq_iss_size     (rq_iss_size),
      .rq_iss_amo      (rq_iss_amo),
      .rq_iss_tgt_valid(rq_iss_tgt_valid),
      .rq_iss_tgt_idx  (rq_iss_tgt_idx),
      .rq_iss_token    (rq_iss_token),
      .inst_valid      (mshr_inst_valid),
      .inst_kind       (mshr_inst_kind),
      .inst_line       (mshr_inst_line),
      .inst_aged       (mshr_inst_aged),
      .inst_prim_valid (mshr_inst_prim_valid),
      .inst_prim_op    (mshr_inst_prim_op),
      .inst_prim_id    (mshr_inst_prim_id),
      .inst_prim_beat  (mshr_inst_prim_beat),
      .inst_prim_size64(mshr_inst_prim_size64),
      .snp_valid       (snp_op_valid),
      .snp_line        (snp_op_line),
      .apply_valid     (iq_apply_valid),
      .apply_line      (iq_apply_line),
      .apply_urgent    (iq_apply_urgent),
      .sel_inst        (sel_inst),
      .sel_snoop       (sel_snoop),
      .sel_rq          (sel_rq),
      .sel_core        (sel_core),
      .sel_apply       (sel_apply),
      .op_valid        (p0_valid),
      .op_class        (p0_class),
      .op_code         (p0_op),
      .op_id           (p0_id),
      .op_addr         (p0_addr),
      .op_size         (p0_size),
      .op_amo          (p0_amo),
      .op_slot         (p0_slot),
      .op_tgt_valid    (p0_tgt_valid),
      .op_tgt_idx      (p0_tgt_idx),
      .op_replay       (p0_replay),
      .op_token        (p0_token),
      .op_rsv          (p0_rsv)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      core_taken_reg <= 1'b0;
    end else begin
      core_taken_reg <= sel_core;
    end
  end

  assign core_creq_grant = core_taken_reg;
  assign mshr_inst_grant = sel_inst;
  assign snp_op_grant    = sel_snoop;
  assign iq_apply_grant  = sel_apply;


  // ==========================================================================
  // Pipeline registers P1 and P2
  // ==========================================================================
  reg p1_valid_reg;
  reg [1:0] p1_class_reg;
  reg [3:0] p1_op_reg;
  reg [5:0] p1_id_reg;
  reg [PADDR_WIDTH-1:0] p1_addr_reg;
  reg [2:0] p1_size_reg;
  reg [3:0] p1_amo_reg;
  reg [RQ_W-1:0] p1_slot_reg;
  reg p1_tgt_valid_reg;
  reg [MSHR_W-1:0] p1_tgt_idx_reg;
  reg p1_replay_reg;
  reg p1_token_reg;
  reg [1:0] p1_rsv_reg;
  reg p1_behind_reg;
  reg p1_error_reg;
  reg [MSHR_W-1:0] p1_midx_reg;
  reg [1:0] p1_ikind_reg;
  reg [WAY_W-1:0] p1_iway_reg;
  reg [2:0] p1_istate_reg;
  reg [VIC_W-1:0] p1_ivic_reg;
  reg p1_ipv_reg;
  reg p1_skind_reg;
  reg [SQ_W-1:0] p1_sentry_reg;
  reg [IQ_W-1:0] p1_aidx_reg;

  reg p2_valid_reg;
  reg [1:0] p2_class_reg;
  reg [3:0] p2_op_reg;
  reg [5:0] p2_id_reg;
  reg [PADDR_WIDTH-1:0] p2_addr_reg;
  reg [2:0] p2_size_reg;
  reg [3:0] p2_amo_reg;
  reg [RQ_W-1:0] p2_slot_reg;
  reg p2_tgt_valid_reg;
  reg [MSHR_W-1:0] p2_tgt_idx_reg;
  reg p2_token_reg;
  reg [1:0] p2_rsv_reg;
  reg p2_behind_reg;
  reg p2_error_reg;
  reg [MSHR_W-1:0] p2_midx_reg;
  reg [1:0] p2_ikind_reg;
  reg [WAY_W-1:0] p2_iway_reg;
  reg [2:0] p2_istate_reg;
  reg [VIC_W-1:0] p2_ivic_reg;
  reg p2_ipv_reg;
  reg p2_skind_reg;
  reg [SQ_W-1:0] p2_sentry_reg;
  reg [IQ_W-1:0] p2_aidx_reg;

  // P3 state used for hazards below
  reg p3_valid_reg;
  reg [1:0] p3_class_reg;
  reg [PADDR_WIDTH-1:0] p3_addr_reg;
  reg [SET_W-1:0] p3_tag_set_reg;
  reg [SET_W-1:0] p3_data_set_reg;
  reg [LINE_W-1:0] p3_hazard_line_reg;
  reg [LINE_W-1:0] p3_alloc_line_reg;
  reg [LINE_W-1:0] p3_book_line_reg;
  reg [LINE_W-1:0] p3_drop_line_reg;
  reg p3_park_reg;
  reg [3:0] p3_op_reg;
  reg [5:0] p3_id_reg;
  reg [2:0] p3_size_reg;
  reg [3:0] p3_amo_reg;
  reg [RQ_W-1:0] p3_slot_reg;
  reg p3_token_reg;
  reg [1:0] p3_rsv_reg;
  reg [SQ_W-1:0] p3_sentry_reg;
  reg [IQ_W-1:0] p3_aidx_reg;
  reg [WAY_W-1:0] p3_iway_reg;
  reg [1:0] p3_ikind_reg;
  reg [MSHR_W-1:0] p3_lk_idx_reg;
  reg [1:0] p3_read_beats_reg;
  reg [WAY_W-1:0] p3_read_way_reg;
  reg p3_fill_write_reg;
  reg p3_kill_reg;
  reg [WAY_W-1:0] p3_kill_way_reg;
  reg [2:0] p3_alloc_state_reg;
  reg [VIC_W-1:0] p3_alloc_vic_reg;
  reg p3_alloc_prim_reg;
  reg p3_tgt_park_reg;
  reg [MSHR_W-1:0] p3_tgt_park_idx_reg;
  reg p3_tgt_park_write_reg;
  reg p3_tgt_join_reg;
  reg p3_tgt_done_reg;
  reg [MSHR_W-1:0] p3_tgt_done_idx_reg;
  reg p3_line_lost_reg;
  reg p3_inst_done_reg;
  reg [2:0] p3_vb_state_reg;
  reg [5:0] p3_vb_txn_reg;
  reg p3_vb_data_reg;
  reg p3_snp_done_reg;
  reg [2:0] p3_snp_state_reg;
  reg p3_snp_data_reg;
  reg p3_snp_dirty_reg;
  reg p3_snp_redo_reg;
  reg p3_inv_notice_reg;
  reg p3_rsp_reg;
  reg [1:0] p3_rsp_status_reg;
  reg [1:0] p3_rsp_source_reg;
  reg p3_rsp_two_reg;
  reg [1:0] p3_rsp_used_reg;
  reg p3_merge_reg;
  reg p3_amo_op_reg;
  reg p3_lr_hold_reg;
  reg [2:0] p3_park_kind_reg;
  reg [WIDX_W-1:0] p3_park_widx_reg;
  reg p3_park_ready_reg;
  reg p3_park_armed_reg;
  reg p3_park_tgt_valid_reg;
  reg [MSHR_W-1:0] p3_park_tgt_idx_reg;

  wire [LINE_W-1:0] p1_line = p1_addr_reg[PADDR_WIDTH-1:6];
  wire [LINE_W-1:0] p2_line = p2_addr_reg[PADDR_WIDTH-1:6];
  wire [LINE_W-1:0] p3_line = p3_hazard_line_reg;
  wire [SET_W-1:0] p1_set = p1_line[SET_W-1:0];
  wire [SET_W-1:0] p2_set = p2_line[SET_W-1:0];
  wire [SET_W-1:0] p3_set = p3_line[SET_W-1:0];

  // An op that parks at P3 takes every younger op of its line along. A replay
  // may be older than the op parking ahead of it, so ages are compared.
  localparam RQ_DEPTH = `JL2_REPLAY_DEPTH;
  wire [RQ_DEPTH-1:0] rq_p3_younger;
  wire p3_parks = p3_valid_reg && (p3_class_reg == CLASS_CORE) && p3_park_reg;
  wire p1_younger = rq_p3_younger[p1_slot_reg];
  wire p2_younger = rq_p3_younger[p2_slot_reg];
  // At P0 the line compare is made on each source before the grant, so the
  // grant only selects a result.
  wire core_same_line = (core_req_addr[PADDR_WIDTH-1:6] == p3_line);
  wire replay_same_line = (rq_iss_addr[PADDR_WIDTH-1:6] == p3_line) && rq_p3_younger[rq_iss_idx];
  wire p0_behind = p3_parks && ((sel_core && core_same_line) || (sel_rq && replay_same_line));
  wire p1_same_p3 = (p1_line == p3_line);
  wire p2_same_p3 = (p2_line == p3_line);
  wire p1_behind = p1_behind_reg || (p3_parks && p1_same_p3 && p1_younger) ||
      (!p1_replay_reg && rq_chk_wait);
  wire p2_behind = p2_behind_reg || (p3_parks && p2_same_p3 && p2_younger);

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= p0_valid;
      p2_valid_reg <= p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    p1_class_reg     <= p0_class;
    p1_op_reg        <= p0_op;
    p1_id_reg        <= p0_id;
    p1_addr_reg      <= p0_addr;
    p1_size_reg      <= p0_size;
    p1_amo_reg       <= p0_amo;
    p1_slot_reg      <= p0_slot;
    p1_tgt_valid_reg <= p0_tgt_valid;
    p1_tgt_idx_reg   <= p0_tgt_idx;
    p1_replay_reg    <= p0_replay;
    p1_token_reg     <= p0_token;
    p1_rsv_reg       <= p0_rsv;
    p1_behind_reg    <= p0_behind;
    p1_error_reg     <= sel_rq && rq_iss_error;
    p1_midx_reg      <= mshr_inst_idx;
    p1_ikind_reg     <= mshr_inst_kind;
    p1_iway_reg      <= mshr_inst_way;
    p1_istate_reg    <= mshr_inst_state;
    p1_ivic_reg      <= mshr_inst_vic;
    p1_ipv_reg       <= mshr_inst_prim_valid;
    p1_skind_reg     <= snp_op_kind;
    p1_sentry_reg    <= snp_op_entry;
    p1_aidx_reg      <= iq_apply_idx;

    p2_class_reg     <= p1_class_reg;
    p2_op_reg        <= p1_op_reg;
    p2_id_reg        <= p1_id_reg;
    p2_addr_reg      <= p1_addr_reg;
    p2_size_reg      <= p1_size_reg;
    p2_amo_reg       <= p1_amo_reg;
    p2_slot_reg      <= p1_slot_reg;
    p2_tgt_valid_reg <= p1_tgt_valid_reg;
    p2_tgt_idx_reg   <= p1_tgt_idx_reg;
    p2_token_reg     <= p1_token_reg;
    p2_rsv_reg       <= p1_rsv_reg;
    p2_behind_reg    <= p1_behind && (p1_class_reg == CLASS_CORE);
    p2_error_reg     <= p1_error_reg;
    p2_midx_reg      <= p1_midx_reg;
    p2_ikind_reg     <= p1_ikind_reg;
    p2_iway_reg      <= p1_iway_reg;
    p2_istate_reg    <= p1_istate_reg;
    p2_ivic_reg      <= p1_ivic_reg;
    p2_ipv_reg       <= p1_ipv_reg;
    p2_skind_reg     <= p1_skind_reg;
    p2_sentry_reg    <= p1_sentry_reg;
    p2_aidx_reg      <= p1_aidx_reg;
  end

  // ==========================================================================
  // P1 reads
  // ==========================================================================
  assign tag_core_rd_en  = p1_valid_reg;
  assign tag_core_rd_set = p1_set;

  // ==========================================================================
  // P2 lookups and forwarding
  // ==========================================================================
  reg p3_tag_write_reg;
  reg [ROW_W-1:0] p3_tag_row_reg;
  reg p4_tag_write_reg;
  reg [SET_W-1:0] p4_tag_set_reg;
  reg [ROW_W-1:0] p4_tag_row_reg;
  reg p3_alloc_reg;
  reg [MSHR_W-1:0] p3_alloc_idx_reg;
  reg [2:0] p3_alloc_kind_reg;
  reg [WAY_W-1:0] p3_alloc_way_reg;
  reg p3_vb_alloc_reg;
  reg [VIC_W-1:0] p3_vb_idx_reg;
  reg [1:0] p3_vb_kind_reg;
  reg [LINE_W-1:0] p3_vb_line_reg;
  reg p3_mark_error_reg;
  reg [MSHR_W-1:0] p3_midx_reg;
  reg p3_lr_set_reg;
  reg p3_lr_clear_reg;
  reg p3_apply_done_reg;
  reg p3_iq_drop_reg;
  reg p3_evict_reg;
  wire lr_valid;
  wire [LINE_W-1:0] lr_line;
  wire book_clean;
  wire book_error;
  wire [MSHRS-1:0] clean_busy;
  wire [VICTIMS-1:0] pin_valid;
  wire [WAYS-1:0] pin_ways;

  // Tags: the array returns the old row on a same-cycle write
  wire [      ROW_W-1:0] row = (p3_tag_write_reg && (p3_set == p2_set)) ? p3_tag_row_reg :
      (p4_tag_write_reg && (p4_tag_set_reg == p2_set)) ? p4_tag_row_reg : tag_core_rd_row;

  // A line evicted while an invalidation for it is queued leaves silently.
  wire iq_victim_hit;

  jl2_iq_match #(
      .LINE_W(LINE_W),
      .IQD   (IQD)
  ) u_victim_queued (
      .line     (p3_vb_line_reg),
      .valid_vec(iq_valid_vec),
      .line_flat(iq_line_flat),
      .hit      (iq_victim_hit)
  );

  wire p3_silent = p3_evict_reg && iq_victim_hit;

  wire clean_data_now = p3_valid_reg && (p3_class_reg == CLASS_INST) &&
      (p3_ikind_reg == `JL2_INST_CLEAN);

  wire lk_hit;
  wire [MSHR_W-1:0] lk_idx;
  wire lk_drain;
  wire lk_clean;
  wire lk_error;
  wire lk_retiring;
  wire [WAYS-1:0] rsv_ways;
  wire [MSHRS-1:0] mshr_free;
  wire [VICTIMS-1:0] vic_free;
  wire vb_hit;
  wire [VIC_W-1:0] vb_idx;
  wire vb_moving;
  wire iq_hit;
  wire apply_live;
  wire lr_valid_fwd;
  wire [LINE_W-1:0] lr_line_fwd;

  assign mshr_lk_line = p2_line;
  assign mshr_rsv_set = p2_set;

  jl2_req_lookup #(
      .WAYS       (WAYS),
      .SET_W      (SET_W),
      .MSHRS      (MSHRS),
      .IQ_DEPTH   (IQ_DEPTH),
      .VICTIMS    (VICTIMS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_lookup (
      .line(p2_line),
      .apply_idx(p2_aidx_reg),
      .p3_alloc(p3_valid_reg && p3_alloc_reg),
      .p3_alloc_idx(p3_alloc_idx_reg),
      .p3_alloc_clean(p3_alloc_kind_reg == `JL2_MSHR_CLEAN),
      .p3_alloc_way(p3_alloc_way_reg),
      .p3_install    (p3_valid_reg && (p3_class_reg == CLASS_INST) && p3_inst_done_reg &&
                      !p3_mark_error_reg && (p3_ikind_reg != `JL2_INST_CLEAN)),
      .p3_mark_error(p3_valid_reg && p3_mark_error_reg),
      .p3_inst_idx(p3_midx_reg),
      .p3_vb_take(p3_valid_reg && p3_vb_alloc_reg && (p3_vb_kind_reg != VB_CLEANDATA)),
      .p3_vb_evict(p3_valid_reg && p3_vb_alloc_reg && (p3_vb_kind_reg == VB_EVICT)),
      .p3_vb_idx(p3_vb_idx_reg),
      .p3_vb_line(p3_vb_line_reg),
      .p3_clean_data(clean_data_now),
      .p3_clean_way(p3_iway_reg),
      .p3_line(p3_line),
      .p3_lr_set(p3_valid_reg && p3_lr_set_reg),
      .p3_lr_clear(p3_valid_reg && p3_lr_clear_reg),
      .mshr_hit(mshr_lk_hit),
      .mshr_idx(mshr_lk_idx),
      .mshr_drain(mshr_lk_drain),
      .mshr_rsv_ways(mshr_rsv_ways),
      .mshr_free_vec(mshr_free_vec),
      .retire_valid(mshr_retire_valid),
      .retire_idx(mshr_retire_idx),
      .book_clean(book_clean),
      .book_error(book_error),
      .clean_busy(clean_busy),
      .pin_valid(pin_valid),
      .pin_ways(pin_ways),
      .lr_valid(lr_valid),
      .lr_line(lr_line),
      .vb_free_vec(vb_free_vec),
      .vb_valid_vec(vb_valid_vec),
      .vb_line_flat(vb_line_flat),
      .iq_valid_vec(iq_valid_vec),
      .iq_line_flat(iq_line_flat),
      .p3_iq_drop(p3_valid_reg && p3_iq_drop_reg),
      .p3_silent(p3_valid_reg && p3_silent),
      .lk_hit(lk_hit),
      .lk_idx(lk_idx),
      .lk_drain(lk_drain),
      .lk_clean(lk_clean),
      .lk_error(lk_error),
      .lk_retiring(lk_retiring),
      .rsv_ways(rsv_ways),
      .mshr_free(mshr_free),
      .vic_free(vic_free),
      .vb_hit(vb_hit),
      .vb_idx(vb_idx),
      .vb_moving(vb_moving),
      .iq_hit(iq_hit),
      .apply_live(apply_live),
      .lr_valid_fwd(lr_valid_fwd),
      .lr_line_fwd(lr_line_fwd)
  );

  // ==========================================================================
  // P2 decision
  // ==========================================================================
  wire [WAYS-1:0] plru_eligible;
  wire [WAYS-1:0] plru_invalid;
  wire plru_found;
  wire plru_invalid_found;
  wire [WAY_W-1:0] plru_way;
  wire plru_touch;
  wire [WAY_W-1:0] plru_touch_way;

  wire d_tag_write;
  wire [ROW_W-1:0] d_tag_row;
  wire [1:0] d_read_beats;
  wire [WAY_W-1:0] d_read_way;
  wire d_fill_write;
  wire d_kill;
  wire [WAY_W-1:0] d_kill_way;
  wire d_alloc;
  wire [MSHR_W-1:0] d_alloc_idx;
  wire [2:0] d_alloc_kind;
  wire [WAY_W-1:0] d_alloc_way;
  wire [2:0] d_alloc_state;
  wire [VIC_W-1:0] d_alloc_vic;
  wire d_alloc_prim;
  wire d_tgt_park;
  wire [MSHR_W-1:0] d_tgt_park_idx;
  wire d_tgt_park_write;
  wire d_tgt_join;
  wire d_tgt_done;
  wire [MSHR_W-1:0] d_tgt_done_idx;
  wire d_line_lost;
  wire d_inst_done;
  wire d_mark_error;
  wire d_vb_alloc;
  wire [VIC_W-1:0] d_vb_alloc_idx;
  wire [1:0] d_vb_alloc_kind;
  wire [LINE_W-1:0] d_vb_alloc_line;
  wire [2:0] d_vb_alloc_state;
  wire [5:0] d_vb_alloc_txn;
  wire d_evict;
  wire d_vb_data;
  wire d_snp_done;
  wire [2:0] d_snp_state;
  wire d_snp_data;
  wire d_snp_dirty;
  wire d_snp_redo;
  wire d_apply_done;
  wire d_iq_drop;
  wire d_inv_notice;
  wire d_rsp;
  wire [1:0] d_rsp_status;
  wire [1:0] d_rsp_source;
  wire d_rsp_two;
  wire [1:0] d_rsp_used;
  wire d_merge;
  wire d_amo;
  wire d_lr_set;
  wire d_lr_hold;
  wire d_lr_clear;
  wire d_park;
  wire [2:0] d_park_kind;
  wire [WIDX_W-1:0] d_park_widx;
  wire d_park_ready;
  wire d_park_armed;
  wire d_park_tgt_valid;
  wire [MSHR_W-1:0] d_park_tgt_idx;

  jl2_req_decide #(
      .WAYS       (WAYS),
      .SET_W      (SET_W),
      .MSHRS      (MSHRS),
      .VICTIMS    (VICTIMS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_decide (
      .op_valid          (p2_valid_reg),
      .op_class          (p2_class_reg),
      .op_code           (p2_op_reg),
      .op_line           (p2_line),
      .op_beat           (p2_addr_reg[5]),
      .op_size           (p2_size_reg),
      .op_target_valid   (p2_tgt_valid_reg),
      .op_target_idx     (p2_tgt_idx_reg),
      .op_behind         (p2_behind),
      .op_error          (p2_error_reg),
      .op_snoop_kind     (p2_skind_reg),
      .inst_idx          (p2_midx_reg),
      .inst_kind         (p2_ikind_reg),
      .inst_way          (p2_iway_reg),
      .inst_state        (p2_istate_reg),
      .inst_vic          (p2_ivic_reg),
      .inst_prim_valid   (p2_ipv_reg),
      .inst_prim_op      (p2_op_reg),
      .inst_prim_size64  (p2_size_reg == `JL2_SIZE_64),
      .row               (row),
      .lk_hit            (lk_hit),
      .lk_idx            (lk_idx),
      .lk_drain          (lk_drain),
      .lk_clean          (lk_clean),
      .lk_error          (lk_error),
      .lk_retiring       (lk_retiring),
      .rsv_ways          (rsv_ways),
      .mshr_free         (mshr_free),
      .vic_free          (vic_free),
      .vb_hit            (vb_hit),
      .vb_idx            (vb_idx),
      .vb_moving         (vb_moving),
      .iq_hit            (iq_hit),
      .apply_live        (apply_live),
      .lr_valid          (lr_valid_fwd),
      .lr_line           (lr_line_fwd),
      .plru_eligible     (plru_eligible),
      .plru_invalid      (plru_invalid),
      .plru_found        (plru_found),
      .plru_invalid_found(plru_invalid_found),
      .plru_way          (plru_way),
      .plru_touch        (plru_touch),
      .plru_touch_way    (plru_touch_way),
      .tag_write         (d_tag_write),
      .tag_row           (d_tag_row),
      .read_beats        (d_read_beats),
      .read_way          (d_read_way),
      .fill_write        (d_fill_write),
      .kill              (d_kill),
      .kill_way          (d_kill_way),
      .alloc             (d_alloc),
      .alloc_idx         (d_alloc_idx),
      .alloc_kind        (d_alloc_kind),
      .alloc_way         (d_alloc_way),
      .alloc_state       (d_alloc_state),
      .alloc_vic         (d_alloc_vic),
      .alloc_prim        (d_alloc_prim),
      .tgt_park          (d_tgt_park),
      .tgt_park_idx      (d_tgt_park_idx),
      .tgt_park_write    (d_tgt_park_write),
      .tgt_join          (d_tgt_join),
      .tgt_done          (d_tgt_done),
      .tgt_done_idx      (d_tgt_done_idx),
      .line_lost         (d_line_lost),
      .inst_done         (d_inst_done),
      .mark_error        (d_mark_error),
      .vb_alloc          (d_vb_alloc),
      .vb_alloc_idx      (d_vb_alloc_idx),
      .vb_alloc_kind     (d_vb_alloc_kind),
      .vb_alloc_line     (d_vb_alloc_line),
      .vb_alloc_state    (d_vb_alloc_state),
      .vb_alloc_txn      (d_vb_alloc_txn),
      .evict             (d_evict),
      .vb_data           (d_vb_data),
      .snp_done          (d_snp_done),
      .snp_state         (d_snp_state),
      .snp_data          (d_snp_data),
      .snp_dirty         (d_snp_dirty),
      .snp_redo          (d_snp_redo),
      .apply_done        (d_apply_done),
      .iq_drop           (d_iq_drop),
      .inv_notice        (d_inv_notice),
      .rsp               (d_rsp),
      .rsp_status        (d_rsp_status),
      .rsp_source        (d_rsp_source),
      .rsp_two           (d_rsp_two),
      .rsp_used          (d_rsp_used),
      .merge             (d_merge),
      .amo               (d_amo),
      .lr_set            (d_lr_set),
      .lr_hold           (d_lr_hold),
      .lr_clear          (d_lr_clear),
      .park              (d_park),
      .park_kind         (d_park_kind),
      .park_widx         (d_park_widx),
      .park_ready        (d_park_ready),
      .park_armed        (d_park_armed),
      .park_tgt_valid    (d_park_tgt_valid),
      .park_tgt_idx      (d_park_tgt_idx)
  );

  jl2_plru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_plru (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_en         (p1_valid_reg),
      .rd_set        (p1_set),
      .cur_set       (p2_set),
      .eligible      (plru_eligible),
      .invalid       (plru_invalid),
      .victim_found  (plru_found),
      .victim_invalid(plru_invalid_found),
      .victim_way    (plru_way),
      .touch_en      (p2_valid_reg && plru_touch),
      .touch_way     (plru_touch_way)
  );

  assign mshr_fill_rd_en  = p2_valid_reg && (p2_class_reg == CLASS_INST) &&
      (p2_ikind_reg == `JL2_INST_FILL);
  assign mshr_fill_rd_idx = p2_midx_reg;

  // ==========================================================================
  // Wake events seen while the op is between decision and park
  // ==========================================================================
  function automatic event_hit;
    input [2:0] kind;
    input [WIDX_W-1:0] widx;
    input retire_valid;
    input [MSHR_W-1:0] retire_idx;
    input free_valid;
    input [VIC_W-1:0] free_idx;
    input set_free;
    input iq_event;
    begin
      case (kind)
        WAIT_DRAIN, WAIT_RETIRE: event_hit = retire_valid && (retire_idx == widx[MSHR_W-1:0]);
        WAIT_SET_FREE:           event_hit = set_free;
        WAIT_VICTIM:             event_hit = free_valid && (free_idx == widx[VIC_W-1:0]);
        WAIT_IQ:                 event_hit = iq_event;
        default:                 event_hit = 1'b0;
      endcase
    end
  endfunction

  wire iq_event_p3 = p3_valid_reg && (p3_apply_done_reg || p3_iq_drop_reg || p3_evict_reg);

  // Events of the P2 cycle are kept and matched at P3, which keeps the wake
  // compare off the decision path.
  reg seen_retire_valid_reg;
  reg [MSHR_W-1:0] seen_retire_idx_reg;
  reg seen_free_valid_reg;
  reg [VIC_W-1:0] seen_free_idx_reg;
  reg seen_set_free_reg;
  reg seen_iq_event_reg;

  wire [SET_W-1:0] retire_set;
  wire pin_free;
  wire [SET_W-1:0] pin_free_set;
  wire p2_set_free = (mshr_retire_valid && (retire_set == p2_set)) ||
      (pin_free && (pin_free_set == p2_set));
  wire p3_set_free = (mshr_retire_valid && (retire_set == p3_set)) ||
      (pin_free && (pin_free_set == p3_set));

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_retire_valid_reg <= 1'b0;
      seen_free_valid_reg   <= 1'b0;
      seen_set_free_reg     <= 1'b0;
      seen_iq_event_reg     <= 1'b0;
    end else begin
      seen_retire_valid_reg <= mshr_retire_valid;
      seen_free_valid_reg   <= vb_free_valid;
      seen_set_free_reg     <= p2_set_free;
      seen_iq_event_reg     <= iq_event_p3;
    end
  end

  always @(posedge clk) begin
    seen_retire_idx_reg <= mshr_retire_idx;
    seen_free_idx_reg   <= vb_free_idx;
  end

  // ==========================================================================
  // P3 registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_reg     <= 1'b0;
      p4_tag_write_reg <= 1'b0;
    end else begin
      p3_valid_reg     <= p2_valid_reg;
      p4_tag_write_reg <= p3_valid_reg && p3_tag_write_reg;
    end
  end

  always @(posedge clk) begin
    p3_class_reg          <= p2_class_reg;
    p3_op_reg             <= p2_op_reg;
    p3_id_reg             <= p2_id_reg;
    p3_size_reg           <= p2_size_reg;
    p3_amo_reg            <= p2_amo_reg;
    p3_slot_reg           <= p2_slot_reg;
    p3_token_reg          <= p2_token_reg;
    p3_rsv_reg            <= p2_rsv_reg;
    p3_sentry_reg         <= p2_sentry_reg;
    p3_aidx_reg           <= p2_aidx_reg;
    p3_iway_reg           <= p2_iway_reg;
    p3_ikind_reg          <= p2_ikind_reg;
    p3_midx_reg           <= p2_midx_reg;
    p3_lk_idx_reg         <= lk_idx;
    p3_tag_write_reg      <= d_tag_write;
    p3_tag_row_reg        <= d_tag_row;
    p3_read_beats_reg     <= d_read_beats;
    p3_fill_write_reg     <= d_fill_write;
    p3_kill_reg           <= d_kill;
    p3_kill_way_reg       <= d_kill_way;
    p3_alloc_reg          <= d_alloc;
    p3_alloc_idx_reg      <= d_alloc_idx;
    p3_alloc_kind_reg     <= d_alloc_kind;
    p3_alloc_way_reg      <= d_alloc_way;
    p3_alloc_state_reg    <= d_alloc_state;
    p3_alloc_vic_reg      <= d_alloc_vic;
    p3_alloc_prim_reg     <= d_alloc_prim;
    p3_tgt_park_reg       <= d_tgt_park;
    p3_tgt_park_idx_reg   <= d_tgt_park_idx;
    p3_tgt_park_write_reg <= d_tgt_park_write;
    p3_tgt_join_reg       <= d_tgt_join;
    p3_tgt_done_reg       <= d_tgt_done;
    p3_tgt_done_idx_reg   <= d_tgt_done_idx;
    p3_line_lost_reg      <= d_line_lost;
    p3_inst_done_reg      <= d_inst_done;
    p3_mark_error_reg     <= d_mark_error;
    p3_vb_alloc_reg       <= d_vb_alloc;
    p3_vb_idx_reg         <= d_vb_alloc_idx;
    p3_vb_kind_reg        <= d_vb_alloc_kind;
    p3_vb_line_reg        <= d_vb_alloc_line;
    p3_vb_state_reg       <= d_vb_alloc_state;
    p3_vb_txn_reg         <= d_vb_alloc_txn;
    p3_evict_reg          <= d_evict;
    p3_vb_data_reg        <= d_vb_data;
    p3_snp_done_reg       <= d_snp_done;
    p3_snp_state_reg      <= d_snp_state;
    p3_snp_data_reg       <= d_snp_data;
    p3_snp_dirty_reg      <= d_snp_dirty;
    p3_snp_redo_reg       <= d_snp_redo;
    p3_apply_done_reg     <= d_apply_done;
    p3_iq_drop_reg        <= d_iq_drop;
    p3_inv_notice_reg     <= d_inv_notice;
    p3_rsp_reg            <= d_rsp;
    p3_rsp_status_reg     <= d_rsp_status;
    p3_rsp_source_reg     <= d_rsp_source;
    p3_rsp_two_reg        <= d_rsp_two;
    p3_rsp_used_reg       <= d_rsp_used;
    p3_merge_reg          <= d_merge;
    p3_amo_op_reg         <= d_amo;
    p3_lr_set_reg         <= d_lr_set;
    p3_lr_hold_reg        <= d_lr_hold;
    p3_lr_clear_reg       <= d_lr_clear;
    p3_park_reg           <= d_park;
    p3_park_kind_reg      <= d_park_kind;
    p3_park_widx_reg      <= d_park_widx;
    p3_park_ready_reg     <= d_park_ready;
    p3_park_armed_reg     <= d_park_armed;
    p3_park_tgt_valid_reg <= d_park_tgt_valid;
    p3_park_tgt_idx_reg   <= d_park_tgt_idx;
    p4_tag_set_reg        <= p3_set;
    p4_tag_row_reg        <= p3_tag_row_reg;
  end

  // --------------------------------------------------------------------------
  // P3 address copies
  // --------------------------------------------------------------------------
  // Each consumer group takes its own copy of the P3 set or line, loaded from
  // the P2 address, so no flop drives more than a few dozen loads. The keep
  // attribute goes on the always blocks, because read_slang passes it to the
  // flop cell only from there, and opt_merge would fold the copies into one.
  (* keep *)
  always @(posedge clk) begin
    p3_addr_reg     <= p2_addr_reg;
    p3_read_way_reg <= d_read_way;
  end

  (* keep *)
  always @(posedge clk) begin
    p3_tag_set_reg <= p2_set;
  end

  (* keep *)
  always @(posedge clk) begin
    p3_data_set_reg <= p2_set;
  end

  (* keep *)
  always @(posedge clk) begin
    p3_hazard_line_reg <= p2_line;
  end

  (* keep *)
  always @(posedge clk) begin
    p3_alloc_line_reg <= p2_line;
  end

  (* keep *)
  always @(posedge clk) begin
    p3_book_line_reg <= p2_line;
  end

  (* keep *)
  always @(posedge clk) begin
    p3_drop_line_reg <= p2_line;
  end

  // One set and way copy per data bank, for the read address of its tiles
  genvar bank;
  generate
    for (bank = 0; bank < `JL2_DATA_BANKS; bank = bank + 1) begin : g_bank_addr
      reg [SET_W-1:0] set_reg;
      reg [WAY_W-1:0] way_reg;

      (* keep *)
      always @(posedge clk) begin
        set_reg <= p2_set;
        way_reg <= d_read_way;
      end

      assign dc_rd_bank_set[bank*SET_W+:SET_W] = set_reg;
      assign dc_rd_bank_way[bank*WAY_W+:WAY_W] = way_reg;
    end
  endgenerate

  // ==========================================================================
  // P3 actions
  // ==========================================================================
  // A new target whose MSHR retires under it parks for a plain retry
  wire join_lost = p3_tgt_join_reg && mshr_retire_valid && (mshr_retire_idx == p3_tgt_park_idx_reg);
  wire p3_event = event_hit(
      p3_park_kind_reg,
      p3_park_widx_reg,
      mshr_retire_valid,
      mshr_retire_idx,
      vb_free_valid,
      vb_free_idx,
      p3_set_free,
      1'b0
  ) || event_hit(
      p3_park_kind_reg,
      p3_park_widx_reg,
      seen_retire_valid_reg,
      seen_retire_idx_reg,
      seen_free_valid_reg,
      seen_free_idx_reg,
      seen_set_free_reg,
      seen_iq_event_reg
  );

  assign tag_wr_en              = p3_valid_reg && p3_tag_write_reg;
  assign tag_wr_set             = p3_tag_set_reg;
  assign tag_wr_row             = p3_tag_row_reg;

  assign dc_rd_en               = p3_valid_reg ? p3_read_beats_reg : 2'b00;
  assign dc_rd_set              = p3_data_set_reg;
  assign dc_rd_way              = p3_read_way_reg;
  assign dc_wr_en               = (p3_valid_reg && p3_fill_write_reg) ? 2'b11 : 2'b00;
  assign dc_wr_set              = p3_data_set_reg;
  assign dc_wr_way              = p3_iway_reg;
  assign dc_wr_data             = mshr_fill_rd_data;
  assign dc_wb_kill_valid       = p3_valid_reg && p3_kill_reg;
  assign dc_wb_kill_set         = p3_data_set_reg;
  assign dc_wb_kill_way         = p3_kill_way_reg;

  assign mshr_alloc_valid       = p3_valid_reg && p3_alloc_reg;
  assign mshr_alloc_idx         = p3_alloc_idx_reg;
  assign mshr_alloc_line        = p3_alloc_line_reg;
  assign mshr_alloc_kind        = p3_alloc_kind_reg;
  assign mshr_alloc_way         = p3_alloc_way_reg;
  assign mshr_alloc_state       = p3_alloc_state_reg;
  assign mshr_alloc_vic         = p3_alloc_vic_reg;
  assign mshr_alloc_prim_valid  = p3_valid_reg && p3_alloc_reg && p3_alloc_prim_reg;
  assign mshr_alloc_prim_op     = p3_op_reg;
  assign mshr_alloc_prim_id     = p3_id_reg;
  assign mshr_alloc_prim_beat   = p3_addr_reg[5];
  assign mshr_alloc_prim_size64 = (p3_op_reg == `JL2_OP_LOAD) && (p3_size_reg == `JL2_SIZE_64);
  assign mshr_tgt_park_valid    = p3_valid_reg && p3_tgt_park_reg && !join_lost;
  assign mshr_tgt_park_idx      = p3_tgt_park_idx_reg;
  assign mshr_tgt_park_write    = p3_tgt_park_write_reg;
  assign mshr_tgt_park_join     = p3_tgt_join_reg;
  assign mshr_tgt_done_valid    = p3_valid_reg && p3_tgt_done_reg;
  assign mshr_tgt_done_idx      = p3_tgt_done_idx_reg;
  assign mshr_line_lost_valid   = p3_valid_reg && p3_line_lost_reg;
  assign mshr_line_lost_idx     = p3_lk_idx_reg;
  assign mshr_inst_done_valid   = p3_valid_reg && p3_inst_done_reg;
  assign mshr_inst_done_idx     = p3_midx_reg;

  assign vb_alloc_valid         = p3_valid_reg && p3_vb_alloc_reg && !p3_silent;
  assign vb_alloc_idx           = p3_vb_idx_reg;
  assign vb_alloc_kind          = p3_vb_kind_reg;
  assign vb_alloc_line          = p3_vb_line_reg;
  assign vb_alloc_state         = p3_vb_state_reg;
  assign vb_alloc_txn           = p3_vb_txn_reg;

  assign snp_done_valid         = p3_valid_reg && p3_snp_done_reg;
  assign snp_done_entry         = p3_sentry_reg;
  assign snp_done_state         = p3_snp_state_reg;
  assign snp_done_data          = p3_snp_data_reg;
  assign snp_done_dirty         = p3_snp_dirty_reg;
  assign snp_done_redo          = p3_snp_redo_reg;

  assign iq_apply_done_valid    = p3_valid_reg && p3_apply_done_reg;
  assign iq_apply_done_idx      = p3_aidx_reg;
  assign iq_drop_valid          = p3_valid_reg && (p3_iq_drop_reg || p3_silent);
  assign iq_drop_line           = p3_silent ? p3_vb_line_reg : p3_drop_line_reg;

  // The decision names one line for the notice and the victim slot
  assign core_inv_valid         = p3_valid_reg && p3_inv_notice_reg;
  assign core_inv_line          = p3_vb_line_reg;
  assign core_rsp_release       = p3_valid_reg ? (p3_rsv_reg - p3_rsp_used_reg) : 2'd0;

  // ==========================================================================
  // LR reservation, CLEAN pins and MSHR flags
  // ==========================================================================
  wire [VICTIMS*SET_W-1:0] vb_set_flat;

  genvar slot;
  generate
    for (slot = 0; slot < VICTIMS; slot = slot + 1) begin : g_vb_set
      assign vb_set_flat[slot*SET_W+:SET_W] = vb_line_flat[slot*LINE_W+:SET_W];
    end
  endgenerate

  jl2_req_book #(
      .WAYS       (WAYS),
      .SET_W      (SET_W),
      .MSHRS      (MSHRS),
      .VICTIMS    (VICTIMS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_book (
      .clk          (clk),
      .rst_n        (rst_n),
      .lr_set       (p3_valid_reg && p3_lr_set_reg),
      .lr_clear     (p3_valid_reg && p3_lr_clear_reg),
      .lr_hold_set  (p3_lr_hold_reg),
      .line         (p3_book_line_reg),
      .alloc        (p3_valid_reg && p3_alloc_reg),
      .alloc_idx    (p3_alloc_idx_reg),
      .alloc_clean  (p3_alloc_kind_reg == `JL2_MSHR_CLEAN),
      .mark_error   (p3_valid_reg && p3_mark_error_reg),
      .inst_idx     (p3_midx_reg),
      .clean_data   (clean_data_now),
      .clean_vic    (p3_vb_idx_reg),
      .clean_way    (p3_iway_reg),
      .retire_valid (mshr_retire_valid),
      .retire_idx   (mshr_retire_idx),
      .vb_free_valid(vb_free_valid),
      .vb_free_idx  (vb_free_idx),
      .vb_set_flat  (vb_set_flat),
      .lr_valid     (lr_valid),
      .lr_line      (lr_line),
      .lr_release   (mshr_lr_release),
      .lookup_idx   (mshr_lk_idx),
      .lookup_set   (p2_set),
      .lookup_clean (book_clean),
      .lookup_error (book_error),
      .retire_set   (retire_set),
      .pin_free     (pin_free),
      .pin_free_set (pin_free_set),
      .clean_busy   (clean_busy),
      .pin_valid    (pin_valid),
      .pin_ways     (pin_ways)
  );


  // ==========================================================================
  // Replay queue
  // ==========================================================================
  wire fin_valid = p3_valid_reg && (p3_class_reg == CLASS_CORE);

  jl2_replay_q #(
      .SET_W      (SET_W),
      .MSHRS      (MSHRS),
      .VICTIMS    (VICTIMS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_replay (
      .clk           (clk),
      .rst_n         (rst_n),
      .rsv_ok        (rq_rsv_ok),
      .rsv_idx       (rq_rsv_idx),
      .rsv_take      (sel_core),
      .rsv_wdata     (core_req_wdata),
      .rsv_wstrb     (core_req_wstrb),
      .hold_write    (dc_wb_hold),
      .rsp_avail1    (rsp_avail1_low),
      .rsp_avail2    (rsp_avail2_low),
      .iss_valid     (rq_iss_valid),
      .iss_drain     (rq_iss_drain),
      .iss_idx       (rq_iss_idx),
      .iss_op        (rq_iss_op),
      .iss_id        (rq_iss_id),
      .iss_addr      (rq_iss_addr),
      .iss_size      (rq_iss_size),
      .iss_amo       (rq_iss_amo),
      .iss_tgt_valid (rq_iss_tgt_valid),
      .iss_tgt_idx   (rq_iss_tgt_idx),
      .iss_token     (rq_iss_token),
      .iss_error     (rq_iss_error),
      .iss_grant     (sel_rq),
      .chk_line      (p1_line),
      .chk_wait      (rq_chk_wait),
      .chk_same_park (p1_same_p3),
      .mid_same_park (p2_same_p3),
      .fin_valid     (fin_valid),
      .fin_idx       (p3_slot_reg),
      .fin_park      (p3_park_reg),
      .fin_token     (p3_token_reg),
      .park_op       (p3_op_reg),
      .park_id       (p3_id_reg),
      .park_addr     (p3_addr_reg),
      .park_size     (p3_size_reg),
      .park_amo      (p3_amo_reg),
      .park_tgt_valid(p3_park_tgt_valid_reg && !join_lost),
      .park_tgt_idx  (p3_park_tgt_idx_reg),
      .park_kind     (p3_park_kind_reg),
      .park_widx     (p3_park_widx_reg),
      .park_ready    (p3_park_ready_reg || p3_event || join_lost),
      .park_armed    (p3_park_armed_reg),
      .error_mark    (p3_valid_reg && p3_mark_error_reg),
      .rd_en         (p3_valid_reg && p3_merge_reg),
      .rd_idx        (p3_slot_reg),
      .rd_wdata      (rq_rd_wdata),
      .rd_wstrb      (rq_rd_wstrb),
      .drain_vec     (mshr_drain_vec),
      .retire_valid  (mshr_retire_valid),
      .retire_idx    (mshr_retire_idx),
      .vb_free_valid (vb_free_valid),
      .vb_free_idx   (vb_free_idx),
      .retire_set    (retire_set),
      .pin_free      (pin_free),
      .pin_free_set  (pin_free_set),
      .iq_event      (iq_event_p3),
      .mshr_avail    (|(mshr_free_vec & ~clean_busy)),
      .vic_avail     (|vb_free_vec),
      .early_wake    (p1_valid_reg && (p1_class_reg == CLASS_INST)),
      .fin_younger   (rq_p3_younger)
  );

  // ==========================================================================
  // P4 and P5 data path
  // ==========================================================================
  jl2_req_data #(
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .VIC_W(VIC_W),
      .SQ_W (SQ_W)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .p3_set       (p3_addr_reg[6+:SET_W]),
      .p3_way       (p3_read_way_reg),
      .p3_beat      (p3_addr_reg[5]),
      .p3_word      (p3_addr_reg[4:2]),
      .p3_size      (p3_size_reg),
      .p3_amo_func  (p3_amo_reg),
      .p3_merge     (p3_valid_reg && p3_merge_reg),
      .p3_amo       (p3_amo_op_reg),
      .p3_rsp       (p3_valid_reg && p3_rsp_reg),
      .p3_rsp_id    (p3_id_reg),
      .p3_rsp_status(p3_rsp_status_reg),
      .p3_rsp_source(p3_rsp_source_reg),
      .p3_rsp_two   (p3_rsp_two_reg),
      .p3_fill_data (mshr_fill_rd_data),
      .p3_vb_data   (p3_valid_reg && p3_vb_data_reg && !p3_silent),
      .p3_vb_idx    (p3_vb_idx_reg),
      .p3_snp_data  (p3_valid_reg && p3_snp_done_reg && p3_snp_data_reg),
      .p3_snp_entry (p3_sentry_reg),
      .p3_kill      (p3_valid_reg && p3_kill_reg),
      .p3_kill_way  (p3_kill_way_reg),
      .bank_data0   (dc_rd_data0),
      .bank_data1   (dc_rd_data1),
      .store_data   (rq_rd_wdata),
      .store_strobe (rq_rd_wstrb),
      .rsp_valid    (core_rsp_valid),
      .rsp_id       (core_rsp_id),
      .rsp_status   (core_rsp_status),
      .rsp_data     (core_rsp_data),
      .rsp_beat     (core_rsp_beat),
      .rsp_last     (core_rsp_last),
      .rsp2_valid   (core_rsp2_valid),
      .rsp2_data    (core_rsp2_data),
      .rsp2_beat    (core_rsp2_beat),
      .vb_valid     (vb_data_valid),
      .vb_idx       (vb_data_idx),
      .vb_line      (vb_data),
      .snp_valid    (snp_data_valid),
      .snp_entry    (snp_data_entry),
      .snp_line     (snp_data),
      .push_valid   (dc_wb_push_valid),
      .push_set     (dc_wb_push_set),
      .push_way     (dc_wb_push_way),
      .push_beat    (dc_wb_push_beat),
      .push_data    (dc_wb_push_data)
  );

endmodule
