// ============================================================================
// jl2_hn_tracker.v : tracker file, snoops, grants and memory traffic
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_tracker #(
    parameter NCACHES     = 64,
    parameter TRACKERS    = 32,
    parameter BINV        = 8,
    parameter SF_ENTRIES  = 8192,
    parameter SF_WAYS     = 8,
    parameter PADDR_WIDTH = 48,
    // Derived, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter NODE_W      = (NCACHES > 2) ? $clog2(NCACHES) : 1,
    parameter TRK_W       = (TRACKERS > 2) ? $clog2(TRACKERS) : 1,
    parameter BINV_W      = (BINV > 2) ? $clog2(BINV) : 1,
    parameter SET_W       = $clog2(SF_ENTRIES / SF_WAYS),
    parameter WAY_W       = $clog2(SF_WAYS)
) (
    input clk,
    input rst_n,

    // Allocation from the pipe
    input               alloc_valid,
    input [  TRK_W-1:0] alloc_trk,
    input [        2:0] alloc_kind,
    input [ LINE_W-1:0] alloc_line,
    input [        6:0] alloc_src,
    input [        5:0] alloc_txn,
    input [NCACHES-1:0] alloc_snp_list,
    input               alloc_snp_op,
    input               alloc_mem_rd,
    input               alloc_mem_rd_nodata,
    input [        2:0] alloc_state,
    input [        2:0] alloc_state_dirty,
    input               alloc_owner_upd,
    input [ NODE_W-1:0] alloc_owner,
    input               alloc_retain,
    input               alloc_way_valid,
    input [  SET_W-1:0] alloc_set,
    input [  WAY_W-1:0] alloc_way,
    input               binv_alloc_valid,
    input [ BINV_W-1:0] binv_alloc_idx,
    input [ LINE_W-1:0] binv_alloc_line,
    input [NCACHES-1:0] binv_alloc_list,

    // Live entries
    output [       TRACKERS-1:0] trk_busy,
    output [           BINV-1:0] binv_busy,
    output [TRACKERS*LINE_W-1:0] trk_line,
    output [    BINV*LINE_W-1:0] binv_line,
    output [       TRACKERS-1:0] trk_way_valid,
    output [ TRACKERS*SET_W-1:0] trk_set,
    output [ TRACKERS*WAY_W-1:0] trk_way,

    // Update passes
    output              upd_valid,
    input               upd_ready,
    output [ TRK_W-1:0] upd_trk,
    output [LINE_W-1:0] upd_line,
    output              upd_clear_owner,
    output              upd_remove,
    output [NODE_W-1:0] upd_node,
    input               upd_done_valid,
    input  [ TRK_W-1:0] upd_done_trk,

    // Free broadcast
    output       free_valid,
    output [6:0] free_hid,

    // Inbound responses and beats
    input              rsp_in_valid,
    input              rsp_in_op,
    input [       7:0] rsp_in_txn,
    input [LINE_W-1:0] rsp_in_line,
    input [       6:0] rsp_in_src,
    input [       2:0] rsp_in_state,
    input              rsp_in_data,
    input              rsp_in_dirty,
    input              dat_in_valid,
    input              dat_in_kind,
    input [       7:0] dat_in_txn,
    input [LINE_W-1:0] dat_in_line,
    input [       6:0] dat_in_src,
    input [       2:0] dat_in_state,
    input              dat_in_beat,
    input [     255:0] dat_in_data,

    // Snoops out
    output              snp_out_valid,
    input               snp_out_ready,
    output              snp_out_op,
    output [       7:0] snp_out_txn,
    output [LINE_W-1:0] snp_out_line,
    output [       6:0] snp_out_dst,

    // WbAck and UpgradeGrant out
    output              rsp_out_valid,
    input               rsp_out_ready,
    output              rsp_out_op,
    output [       5:0] rsp_out_txn,
    output [LINE_W-1:0] rsp_out_line,
    output [       2:0] rsp_out_state,
    output [       6:0] rsp_out_dst,

    // Grant data out
    output              dat_out_valid,
    input               dat_out_ready,
    output [       5:0] dat_out_txn,
    output [LINE_W-1:0] dat_out_line,
    output [       2:0] dat_out_state,
    output              dat_out_beat,
    output [       6:0] dat_out_dst,
    output [     255:0] dat_out_data,

    // Errors and status
    output [`JL2_HN_ERR_TYPES-1:0] trk_err_vec,
    output [           LINE_W-1:0] trk_err_line,
    output [                  6:0] trk_err_node,
    output [                  6:0] trk_count,
    output [                  4:0] binv_count,

    // AXI4 manager, read
    output                   m_axi_arvalid,
    input                    m_axi_arready,
    output [            6:0] m_axi_arid,
    output [PADDR_WIDTH-1:0] m_axi_araddr,
    output [            7:0] m_axi_arlen,
    output [            2:0] m_axi_arsize,
    output [            1:0] m_axi_arburst,
    input                    m_axi_rvalid,
    output                   m_axi_rready,
    input  [            6:0] m_axi_rid,
    input  [          255:0] m_axi_rdata,
    input  [            1:0] m_axi_rresp,
    input                    m_axi_rlast,

    // AXI4 manager, write
    output                   m_axi_awvalid,
    input                    m_axi_awready,
    output [            6:0] m_axi_awid,
    output [PADDR_WIDTH-1:0] m_axi_awaddr,
    output [            7:0] m_axi_awlen,
    output [            2:0] m_axi_awsize,
    output [            1:0] m_axi_awburst,
    output                   m_axi_wvalid,
    input                    m_axi_wready,
    output [          255:0] m_axi_wdata,
    output [           31:0] m_axi_wstrb,
    output                   m_axi_wlast,
    input                    m_axi_bvalid,
    output                   m_axi_bready,
    input  [            6:0] m_axi_bid,
    input  [            1:0] m_axi_bresp
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Trackers are entries 0 to TRACKERS-1 and back-invalidation entries
  // follow them. Each has its own line buffer in the data buffer.
  localparam ENTRIES = TRACKERS + BINV;
  localparam EW = $clog2(ENTRIES);
  localparam KIND_BINV = 3'd6;

  wire [        ENTRIES-1:0] busy;
  wire [ ENTRIES*LINE_W-1:0] line_flat;
  wire [ENTRIES*NCACHES-1:0] todo_flat;
  wire [        ENTRIES-1:0] has_snp;
  wire [        ENTRIES-1:0] snp_op;
  wire [      ENTRIES*7-1:0] src_flat;
  wire [      ENTRIES*6-1:0] txn_flat;
  wire [      ENTRIES*7-1:0] hid_flat;
  wire [        ENTRIES-1:0] way_valid;
  wire [  ENTRIES*SET_W-1:0] set_flat;
  wire [  ENTRIES*WAY_W-1:0] way_flat;

  wire [        ENTRIES-1:0] rsp_want;
  wire [        ENTRIES-1:0] rsp_op;
  wire [      ENTRIES*3-1:0] rsp_state;
  wire [        ENTRIES-1:0] gnt_want;
  wire [        ENTRIES-1:0] gnt_beat;
  wire [      ENTRIES*3-1:0] gnt_state;
  wire [        ENTRIES-1:0] ar_want;
  wire [        ENTRIES-1:0] aw_want;
  wire [        ENTRIES-1:0] upd_want;
  wire [ ENTRIES*NODE_W-1:0] upd_node_flat;
  wire [        ENTRIES-1:0] upd_clear;
  wire [        ENTRIES-1:0] upd_rm;
  wire [        ENTRIES-1:0] done;
  wire [        ENTRIES-1:0] rsp_hit;
  wire [        ENTRIES-1:0] dat_hit;

  wire [        ENTRIES-1:0] rd_sel;
  wire [        ENTRIES-1:0] wr_sel;
  wire [        ENTRIES-1:0] rsp_pick;
  wire [        ENTRIES-1:0] gnt_pick;
  wire [        ENTRIES-1:0] ar_pick;
  wire [        ENTRIES-1:0] aw_pick;
  wire [        ENTRIES-1:0] upd_pick;
  wire [        ENTRIES-1:0] free_pick;

  // ==========================================================================
  // Inbound source decode
  // ==========================================================================
  reg  [        NCACHES-1:0] rsp_src_onehot;
  reg  [        NCACHES-1:0] dat_src_onehot;

  always @(*) begin : p_src
    integer i;
    rsp_src_onehot = {NCACHES{1'b0}};
    dat_src_onehot = {NCACHES{1'b0}};
    for (i = 0; i < NCACHES; i = i + 1) begin
      rsp_src_onehot[i] = (rsp_in_src == i[6:0]);
      dat_src_onehot[i] = (dat_in_src == i[6:0]);
    end
  end

  // ==========================================================================
  // Memory side signals
  // ==========================================================================
  wire               rd_valid;
  wire               rd_ready;
  wire [        6:0] rd_hid;
  wire               rd_last;
  wire               rd_err;
  wire [      255:0] rd_data;
  wire               wr_resp_valid;
  wire [        6:0] wr_resp_hid;
  wire               wr_resp_err;
  wire               ar_req_valid;
  wire               ar_req_ready;
  wire               aw_req_valid;
  wire               aw_req_ready;

  // ==========================================================================
  // Outbound handshakes
  // ==========================================================================
  wire               snp_valid;
  wire [     EW-1:0] snp_entry;
  wire [ NODE_W-1:0] snp_node;
  wire [NCACHES-1:0] snp_sent;
  wire               rsp_take = rsp_out_valid && rsp_out_ready;
  wire               gnt_take = dat_out_valid && dat_out_ready;
  wire               ar_take = ar_req_valid && ar_req_ready;
  wire               aw_take = aw_req_valid && aw_req_ready;
  reg                upd_valid_reg;
  wire               upd_load = !upd_valid_reg || upd_ready;
  wire               upd_pick_valid;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam IS_TRK = (e < TRACKERS);
      localparam integer HID_NUM = IS_TRK ? e : (64 + e - TRACKERS);
      localparam [6:0] HID = HID_NUM[6:0];

      wire               load;
      wire               done_upd;
      wire [        2:0] load_kind;
      wire [ LINE_W-1:0] load_line;
      wire [NCACHES-1:0] load_list;

      if (IS_TRK) begin : g_trk
        localparam [TRK_W-1:0] TRK_IDX = e;
        assign load      = alloc_valid && (alloc_trk == TRK_IDX);
        assign done_upd  = upd_done_valid && (upd_done_trk == TRK_IDX);
        assign load_kind = alloc_kind;
        assign load_line = alloc_line;
        assign load_list = alloc_snp_list;
      end else begin : g_binv
        localparam integer BINV_NUM = e - TRACKERS;
        localparam [BINV_W-1:0] BINV_IDX = BINV_NUM[BINV_W-1:0];
        assign load      = binv_alloc_valid && (binv_alloc_idx == BINV_IDX);
        assign done_upd  = 1'b0;
        assign load_kind = KIND_BINV;
        assign load_line = binv_alloc_line;
        assign load_list = binv_alloc_list;
      end

      assign hid_flat[e*7+:7] = HID;
      assign rd_sel[e]        = (rd_hid == HID);
      assign wr_sel[e]        = (wr_resp_hid == HID);

      jl2_hn_tracker_entry #(
          .NCACHES(NCACHES),
          .LINE_W (LINE_W),
          .NODE_W (NODE_W),
          .SET_W  (SET_W),
          .WAY_W  (WAY_W),
          .HID    (HID)
      ) u_entry (
          .clk               (clk),
          .rst_n             (rst_n),
          .load_valid        (load),
          .load_kind         (load_kind),
          .load_line         (load_line),
          .load_src          (IS_TRK ? alloc_src : 7'd0),
          .load_txn          (IS_TRK ? alloc_txn : 6'd0),
          .load_snp_list     (load_list),
          .load_snp_op       (IS_TRK ? alloc_snp_op : `JL2_HN_SNP_INV),
          .load_mem_rd       (IS_TRK ? alloc_mem_rd : 1'b0),
          .load_mem_rd_nodata(IS_TRK ? alloc_mem_rd_nodata : 1'b0),
          .load_state        (IS_TRK ? alloc_state : `JL2_HN_ST_I),
          .load_state_dirty  (IS_TRK ? alloc_state_dirty : `JL2_HN_ST_I),
          .load_owner_upd    (IS_TRK ? alloc_owner_upd : 1'b0),
          .load_owner        (IS_TRK ? alloc_owner : {NODE_W{1'b0}}),
          .load_retain       (IS_TRK ? alloc_retain : 1'b0),
          .load_way_valid    (IS_TRK ? alloc_way_valid : 1'b0),
          .load_set          (alloc_set),
          .load_way          (alloc_way),
          .rsp_in_valid      (rsp_in_valid),
          .rsp_in_op         (rsp_in_op),
          .rsp_in_txn        (rsp_in_txn),
          .rsp_in_line       (rsp_in_line),
          .rsp_in_src        (rsp_in_src),
          .rsp_in_state      (rsp_in_state),
          .rsp_in_data       (rsp_in_data),
          .rsp_in_dirty      (rsp_in_dirty),
          .rsp_src_onehot    (rsp_src_onehot),
          .dat_in_valid      (dat_in_valid),
          .dat_in_kind       (dat_in_kind),
          .dat_in_txn        (dat_in_txn),
          .dat_in_line       (dat_in_line),
          .dat_in_src        (dat_in_src),
          .dat_in_state      (dat_in_state),
          .dat_in_beat       (dat_in_beat),
          .dat_src_onehot    (dat_src_onehot),
          .rd_beat_valid     (rd_valid && rd_ready && rd_sel[e]),
          .rd_beat_last      (rd_last),
          .rd_beat_err       (rd_err),
          .wr_resp_valid     (wr_resp_valid && wr_sel[e]),
          .snp_sent          ((snp_entry == e) ? snp_sent : {NCACHES{1'b0}}),
          .rsp_sent          (rsp_take && rsp_pick[e]),
          .gnt_sent          (gnt_take && gnt_pick[e]),
          .ar_sent           (ar_take && ar_pick[e]),
          .aw_sent           (aw_take && aw_pick[e]),
          .upd_sent          (upd_load && upd_pick_valid && upd_pick[e]),
          .upd_done          (done_upd),
          .free              (free_pick[e]),
          .busy_reg          (busy[e]),
          .line_reg          (line_flat[e*LINE_W+:LINE_W]),
          .way_valid_reg     (way_valid[e]),
          .set_reg           (set_flat[e*SET_W+:SET_W]),
          .way_reg           (way_flat[e*WAY_W+:WAY_W]),
          .src_reg           (src_flat[e*7+:7]),
          .txn_reg           (txn_flat[e*6+:6]),
          .snp_op_reg        (snp_op[e]),
          .todo_reg          (todo_flat[e*NCACHES+:NCACHES]),
          .has_snp_reg       (has_snp[e]),
          .rsp_want          (rsp_want[e]),
          .rsp_op            (rsp_op[e]),
          .rsp_state         (rsp_state[e*3+:3]),
          .gnt_want          (gnt_want[e]),
          .gnt_beat          (gnt_beat[e]),
          .gnt_state         (gnt_state[e*3+:3]),
          .ar_want           (ar_want[e]),
          .aw_want           (aw_want[e]),
          .upd_want          (upd_want[e]),
          .upd_node          (upd_node_flat[e*NODE_W+:NODE_W]),
          .upd_clear         (upd_clear[e]),
          .upd_remove        (upd_rm[e]),
          .done              (done[e]),
          .rsp_hit           (rsp_hit[e]),
          .dat_hit           (dat_hit[e])
      );
    end
  endgenerate

  // ==========================================================================
  // Snoops
  // ==========================================================================
  jl2_hn_tracker_snp #(
      .NCACHES(NCACHES),
      .ENTRIES(ENTRIES),
      .NODE_W (NODE_W),
      .EW     (EW)
  ) u_snp (
      .clk      (clk),
      .rst_n    (rst_n),
      .todo_flat(todo_flat),
      .has_snp  (has_snp),
      .snp_valid(snp_valid),
      .snp_ready(snp_out_ready),
      .snp_entry(snp_entry),
      .snp_node (snp_node),
      .snp_sent (snp_sent)
  );

  assign snp_out_valid = snp_valid;
  assign snp_out_op    = snp_op[snp_entry];
  assign snp_out_dst   = {{(7 - NODE_W) {1'b0}}, snp_node};

  // ==========================================================================
  // Round robin picks
  // ==========================================================================
  wire [EW-1:0] rsp_idx;
  wire [EW-1:0] gnt_idx;
  wire [EW-1:0] ar_idx;
  wire [EW-1:0] aw_idx;
  wire [EW-1:0] upd_idx;
  wire [EW-1:0] free_idx;
  wire          free_pick_valid;

  jl2_hn_tracker_rr #(
      .N (ENTRIES),
      .IW(EW)
  ) u_rsp_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rsp_want),
      .advance    (rsp_take),
      .pick_valid (rsp_out_valid),
      .pick_onehot(rsp_pick),
      .pick_idx   (rsp_idx)
  );

  jl2_hn_tracker_rr #(
      .N (ENTRIES),
      .IW(EW)
  ) u_gnt_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (gnt_want),
      .advance    (gnt_take),
      .pick_valid (dat_out_valid),
      .pick_onehot(gnt_pick),
      .pick_idx   (gnt_idx)
  );

  jl2_hn_tracker_rr #(
      .N (ENTRIES),
      .IW(EW)
  ) u_ar_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ar_want),
      .advance    (ar_take),
      .pick_valid (ar_req_valid),
      .pick_onehot(ar_pick),
      .pick_idx   (ar_idx)
  );

  jl2_hn_tracker_rr #(
      .N (ENTRIES),
      .IW(EW)
  ) u_aw_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (aw_want),
      .advance    (aw_take),
      .pick_valid (aw_req_valid),
      .pick_onehot(aw_pick),
      .pick_idx   (aw_idx)
  );

  jl2_hn_tracker_rr #(
      .N (ENTRIES),
      .IW(EW)
  ) u_upd_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (upd_want),
      .advance    (upd_load),
      .pick_valid (upd_pick_valid),
      .pick_onehot(upd_pick),
      .pick_idx   (upd_idx)
  );

  jl2_hn_tracker_rr #(
      .N (ENTRIES),
      .IW(EW)
  ) u_free_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done),
      .advance    (1'b1),
      .pick_valid (free_pick_valid),
      .pick_onehot(free_pick),
      .pick_idx   (free_idx)
  );

  // ==========================================================================
  // Fields of the picked entries
  // ==========================================================================
  // The picks are one-hot, so each field is an AND-OR over the entries. An
  // indexed part-select would multiply the index by the field width.
  reg [       6:0] snp_hid;
  reg [LINE_W-1:0] snp_line;
  reg              rsp_pick_op;
  reg [       5:0] rsp_pick_txn;
  reg [LINE_W-1:0] rsp_pick_line;
  reg [       2:0] rsp_pick_state;
  reg [       6:0] rsp_pick_src;
  reg [       5:0] gnt_pick_txn;
  reg [LINE_W-1:0] gnt_pick_line;
  reg [       2:0] gnt_pick_state;
  reg              gnt_pick_beat;
  reg [       6:0] gnt_pick_src;
  reg [       6:0] ar_pick_hid;
  reg [LINE_W-1:0] ar_pick_line;
  reg [       6:0] aw_pick_hid;
  reg [LINE_W-1:0] aw_pick_line;
  reg [LINE_W-1:0] upd_pick_line;
  reg              upd_pick_clear;
  reg              upd_pick_remove;
  reg [NODE_W-1:0] upd_pick_node;
  reg [       6:0] free_pick_hid;

  always @(*) begin : p_pick_fields
    integer i;
    snp_hid         = 7'd0;
    snp_line        = {LINE_W{1'b0}};
    rsp_pick_op     = 1'b0;
    rsp_pick_txn    = 6'd0;
    rsp_pick_line   = {LINE_W{1'b0}};
    rsp_pick_state  = 3'd0;
    rsp_pick_src    = 7'd0;
    gnt_pick_txn    = 6'd0;
    gnt_pick_line   = {LINE_W{1'b0}};
    gnt_pick_state  = 3'd0;
    gnt_pick_beat   = 1'b0;
    gnt_pick_src    = 7'd0;
    ar_pick_hid     = 7'd0;
    ar_pick_line    = {LINE_W{1'b0}};
    aw_pick_hid     = 7'd0;
    aw_pick_line    = {LINE_W{1'b0}};
    upd_pick_line   = {LINE_W{1'b0}};
    upd_pick_clear  = 1'b0;
    upd_pick_remove = 1'b0;
    upd_pick_node   = {NODE_W{1'b0}};
    free_pick_hid   = 7'd0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (snp_entry == i[EW-1:0]) begin
        snp_hid  = snp_hid | hid_flat[i*7+:7];
        snp_line = snp_line | line_flat[i*LINE_W+:LINE_W];
      end
      if (rsp_pick[i]) begin
        rsp_pick_op    = rsp_pick_op | rsp_op[i];
        rsp_pick_txn   = rsp_pick_txn | txn_flat[i*6+:6];
        rsp_pick_line  = rsp_pick_line | line_flat[i*LINE_W+:LINE_W];
        rsp_pick_state = rsp_pick_state | rsp_state[i*3+:3];
        rsp_pick_src   = rsp_pick_src | src_flat[i*7+:7];
      end
      if (gnt_pick[i]) begin
        gnt_pick_txn   = gnt_pick_txn | txn_flat[i*6+:6];
        gnt_pick_line  = gnt_pick_line | line_flat[i*LINE_W+:LINE_W];
        gnt_pick_state = gnt_pick_state | gnt_state[i*3+:3];
        gnt_pick_beat  = gnt_pick_beat | gnt_beat[i];
        gnt_pick_src   = gnt_pick_src | src_flat[i*7+:7];
      end
      if (ar_pick[i]) begin
        ar_pick_hid  = ar_pick_hid | hid_flat[i*7+:7];
        ar_pick_line = ar_pick_line | line_flat[i*LINE_W+:LINE_W];
      end
      if (aw_pick[i]) begin
        aw_pick_hid  = aw_pick_hid | hid_flat[i*7+:7];
        aw_pick_line = aw_pick_line | line_flat[i*LINE_W+:LINE_W];
      end
      if (upd_pick[i]) begin
        upd_pick_line   = upd_pick_line | line_flat[i*LINE_W+:LINE_W];
        upd_pick_clear  = upd_pick_clear | upd_clear[i];
        upd_pick_remove = upd_pick_remove | upd_rm[i];
        upd_pick_node   = upd_pick_node | upd_node_flat[i*NODE_W+:NODE_W];
      end
      if (free_pick[i]) begin
        free_pick_hid = free_pick_hid | hid_flat[i*7+:7];
      end
    end
  end

  assign snp_out_txn  = {1'b0, snp_hid};
  assign snp_out_line = snp_line;

  // Indices serve only the line buffer and the update record
  wire unused_idx = ^{rsp_idx, ar_idx, upd_idx, free_idx};

  // ==========================================================================
  // WbAck and UpgradeGrant
  // ==========================================================================
  assign rsp_out_op    = rsp_pick_op;
  assign rsp_out_txn   = rsp_pick_txn;
  assign rsp_out_line  = rsp_pick_line;
  assign rsp_out_state = rsp_pick_state;
  assign rsp_out_dst   = rsp_pick_src;

  // ==========================================================================
  // Grant data
  // ==========================================================================
  assign dat_out_txn   = gnt_pick_txn;
  assign dat_out_line  = gnt_pick_line;
  assign dat_out_state = gnt_pick_state;
  assign dat_out_beat  = gnt_pick_beat;
  assign dat_out_dst   = gnt_pick_src;

  // ==========================================================================
  // Update passes
  // ==========================================================================
  reg [ TRK_W-1:0] upd_trk_reg;
  reg [LINE_W-1:0] upd_line_reg;
  reg              upd_clear_reg;
  reg              upd_remove_reg;
  reg [NODE_W-1:0] upd_node_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_reg <= 1'b0;
    end else if (upd_load) begin
      upd_valid_reg <= upd_pick_valid;
    end
  end

  always @(posedge clk) begin
    if (upd_load && upd_pick_valid) begin
      upd_trk_reg    <= upd_idx[TRK_W-1:0];
      upd_line_reg   <= upd_pick_line;
      upd_clear_reg  <= upd_pick_clear;
      upd_remove_reg <= upd_pick_remove;
      upd_node_reg   <= upd_pick_node;
    end
  end

  assign upd_valid       = upd_valid_reg;
  assign upd_trk         = upd_trk_reg;
  assign upd_line        = upd_line_reg;
  assign upd_clear_owner = upd_clear_reg;
  assign upd_remove      = upd_remove_reg;
  assign upd_node        = upd_node_reg;

  // ==========================================================================
  // Free broadcast
  // ==========================================================================
  reg       free_valid_reg;
  reg [6:0] free_hid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
      free_hid_reg   <= 7'd0;
    end else begin
      free_valid_reg <= free_pick_valid;
      free_hid_reg   <= free_pick_hid;
    end
  end

  assign free_valid    = free_valid_reg;
  assign free_hid      = free_hid_reg;

  // ==========================================================================
  // Live entries
  // ==========================================================================
  assign trk_busy      = busy[TRACKERS-1:0];
  assign binv_busy     = busy[ENTRIES-1:TRACKERS];
  assign trk_line      = line_flat[TRACKERS*LINE_W-1:0];
  assign binv_line     = line_flat[ENTRIES*LINE_W-1:TRACKERS*LINE_W];
  assign trk_way_valid = busy[TRACKERS-1:0] & way_valid[TRACKERS-1:0];
  assign trk_set       = set_flat[TRACKERS*SET_W-1:0];
  assign trk_way       = way_flat[TRACKERS*WAY_W-1:0];

  wire unused_binv_way = ^{way_valid[ENTRIES-1:TRACKERS], set_flat[ENTRIES*SET_W-1:TRACKERS*SET_W],
                          way_flat[ENTRIES*WAY_W-1:TRACKERS*WAY_W]};

  reg [6:0] trk_count_reg;
  reg [4:0] binv_count_reg;
  wire free_trk = |free_pick[TRACKERS-1:0];
  wire free_binv = |free_pick[ENTRIES-1:TRACKERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_count_reg  <= 7'd0;
      binv_count_reg <= 5'd0;
    end else begin
      trk_count_reg  <= trk_count_reg + {6'd0, alloc_valid} - {6'd0, free_trk};
      binv_count_reg <= binv_count_reg + {4'd0, binv_alloc_valid} - {4'd0, free_binv};
    end
  end

  assign trk_count  = trk_count_reg;
  assign binv_count = binv_count_reg;

  // ==========================================================================
  // Errors
  // ==========================================================================
  reg [`JL2_HN_ERR_TYPES-1:0] err_vec_reg;
  reg [           LINE_W-1:0] err_line_reg;
  reg [                  6:0] err_node_reg;
  reg [           LINE_W-1:0] rd_line;
  reg [                  6:0] rd_src;
  reg [           LINE_W-1:0] wr_line;
  reg [                  6:0] wr_src;

  always @(*) begin : p_mem_entry
    integer i;
    rd_line = {LINE_W{1'b0}};
    rd_src  = 7'd0;
    wr_line = {LINE_W{1'b0}};
    wr_src  = 7'd0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (rd_sel[i]) begin
        rd_line = rd_line | line_flat[i*LINE_W+:LINE_W];
        rd_src  = rd_src | src_flat[i*7+:7];
      end
      if (wr_sel[i]) begin
        wr_line = wr_line | line_flat[i*LINE_W+:LINE_W];
        wr_src  = wr_src | src_flat[i*7+:7];
      end
    end
  end

  wire rsp_nomatch = rsp_in_valid && !(|rsp_hit);
  wire dat_nomatch = dat_in_valid && !(|dat_hit);
  wire mem_rd_err = rd_valid && rd_ready && rd_err;
  wire mem_wr_err = wr_resp_valid && wr_resp_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_vec_reg  <= {`JL2_HN_ERR_TYPES{1'b0}};
      err_line_reg <= {LINE_W{1'b0}};
      err_node_reg <= 7'd0;
    end else begin
      err_vec_reg                            <= {`JL2_HN_ERR_TYPES{1'b0}};
      err_vec_reg[`JL2_HN_ERR_RSP_NOMATCH-1] <= rsp_nomatch;
      err_vec_reg[`JL2_HN_ERR_DAT_NOMATCH-1] <= dat_nomatch;
      err_vec_reg[`JL2_HN_ERR_MEM_RD-1]      <= mem_rd_err;
      err_vec_reg[`JL2_HN_ERR_MEM_WR-1]      <= mem_wr_err;
      if (rsp_nomatch) begin
        err_line_reg <= rsp_in_line;
        err_node_reg <= rsp_in_src;
      end else if (dat_nomatch) begin
        err_line_reg <= dat_in_line;
        err_node_reg <= dat_in_src;
      end else if (mem_rd_err) begin
        err_line_reg <= rd_line;
        err_node_reg <= rd_src;
      end else if (mem_wr_err) begin
        err_line_reg <= wr_line;
        err_node_reg <= wr_src;
      end
    end
  end

  assign trk_err_vec  = err_vec_reg;
  assign trk_err_line = err_line_reg;
  assign trk_err_node = err_node_reg;

  // ==========================================================================
  // Line buffers
  // ==========================================================================
  reg  [EW-1:0] in_entry;
  reg  [EW-1:0] rd_entry;
  wire [EW-1:0] w_rd_entry;
  wire          w_rd_valid;
  wire          w_rd_ready;
  wire          w_rd_beat;
  wire [ 255:0] w_rd_data;

  always @(*) begin : p_buf_entry
    integer i;
    in_entry = {EW{1'b0}};
    rd_entry = {EW{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (dat_hit[i]) begin
        in_entry = in_entry | i[EW-1:0];
      end
      if (rd_sel[i]) begin
        rd_entry = rd_entry | i[EW-1:0];
      end
    end
  end

  jl2_hn_data_buf #(
      .ENTRIES(ENTRIES),
      .EW     (EW)
  ) u_data_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_wr_valid (|dat_hit),
      .in_wr_entry (in_entry),
      .in_wr_beat  (dat_in_beat),
      .in_wr_data  (dat_in_data),
      .mem_wr_valid(rd_valid && (|rd_sel)),
      .mem_wr_ready(rd_ready),
      .mem_wr_entry(rd_entry),
      .mem_wr_beat (rd_last),
      .mem_wr_data (rd_data),
      .gnt_rd_valid(gnt_take),
      .gnt_rd_entry(gnt_idx),
      .gnt_rd_beat (dat_out_beat),
      .gnt_rd_data (dat_out_data),
      .w_rd_valid  (w_rd_valid),
      .w_rd_ready  (w_rd_ready),
      .w_rd_entry  (w_rd_entry),
      .w_rd_beat   (w_rd_beat),
      .w_rd_data   (w_rd_data)
  );

  // ==========================================================================
  // Memory interface
  // ==========================================================================
  jl2_hn_mem_if #(
      .PADDR_WIDTH(PADDR_WIDTH),
      .LINE_W     (LINE_W),
      .EW         (EW)
  ) u_mem_if (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_req_valid (ar_req_valid),
      .ar_req_ready (ar_req_ready),
      .ar_req_hid   (ar_pick_hid),
      .ar_req_line  (ar_pick_line),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_hid       (rd_hid),
      .rd_last      (rd_last),
      .rd_err       (rd_err),
      .rd_data      (rd_data),
      .aw_req_valid (aw_req_valid),
      .aw_req_ready (aw_req_ready),
      .aw_req_hid   (aw_pick_hid),
      .aw_req_line  (aw_pick_line),
      .aw_req_entry (aw_idx),
      .w_rd_valid   (w_rd_valid),
      .w_rd_ready   (w_rd_ready),
      .w_rd_entry   (w_rd_entry),
      .w_rd_beat    (w_rd_beat),
      .w_rd_data    (w_rd_data),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp_hid  (wr_resp_hid),
      .wr_resp_err  (wr_resp_err),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

endmodule
