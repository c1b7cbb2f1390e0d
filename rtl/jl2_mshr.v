// ============================================================================
// jl2_mshr.v : miss status holding registers and fill buffer
// ============================================================================
`include "jl2_defs.vh"

module jl2_mshr #(
    parameter CAPACITY    = 262144,
    parameter WAYS        = 8,
    parameter MSHRS       = 16,
    parameter VICTIMS     = 8,
    parameter IQ_DEPTH    = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter SETS        = CAPACITY / (64 * WAYS),
    parameter SET_W       = (SETS > 1) ? $clog2(SETS) : 1,
    parameter WAY_W       = (WAYS > 1) ? $clog2(WAYS) : 1,
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter MSHR_W      = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    parameter IQD         = (IQ_DEPTH > 0) ? IQ_DEPTH : 1
) (
    input clk,
    input rst_n,

    output [MSHRS-1:0] free_vec,

    // Line lookup
    input  [LINE_W-1:0] lk_line,
    output              lk_hit,
    output [MSHR_W-1:0] lk_idx,
    output              lk_drain,

    // Reserved ways
    input  [SET_W-1:0] rsv_set,
    output [ WAYS-1:0] rsv_ways,

    // Allocation
    input              alloc_valid,
    input [MSHR_W-1:0] alloc_idx,
    input [LINE_W-1:0] alloc_line,
    input [       2:0] alloc_kind,
    input [ WAY_W-1:0] alloc_way,
    input [       2:0] alloc_state,
    input [ VIC_W-1:0] alloc_vic,
    input              alloc_prim_valid,
    input [       3:0] alloc_prim_op,
    input [       5:0] alloc_prim_id,
    input              alloc_prim_beat,
    input              alloc_prim_size64,

    // Targets
    input              tgt_park_valid,
    input [MSHR_W-1:0] tgt_park_idx,
    input              tgt_park_write,
    input              tgt_park_join,
    input              tgt_done_valid,
    input [MSHR_W-1:0] tgt_done_idx,
    input              line_lost_valid,
    input [MSHR_W-1:0] line_lost_idx,
    input              lr_release,

    // Install op
    output              inst_valid,
    output [MSHR_W-1:0] inst_idx,
    output [       1:0] inst_kind,
    output [LINE_W-1:0] inst_line,
    output [ WAY_W-1:0] inst_way,
    output [       2:0] inst_state,
    output              inst_aged,
    output [ VIC_W-1:0] inst_vic,
    output              inst_prim_valid,
    output [       3:0] inst_prim_op,
    output [       5:0] inst_prim_id,
    output              inst_prim_beat,
    output              inst_prim_size64,
    input               inst_grant,
    input               fill_rd_en,
    input  [MSHR_W-1:0] fill_rd_idx,
    output [     511:0] fill_rd_data,
    input               inst_done_valid,
    input  [MSHR_W-1:0] inst_done_idx,
    output [ MSHRS-1:0] drain_vec,
    output              retire_valid,
    output [MSHR_W-1:0] retire_idx,
    input               vic_free_valid,
    input  [ VIC_W-1:0] vic_free_idx,

    // Fabric request and CompAck
    output              req_valid,
    output [       2:0] req_op,
    output [       5:0] req_txn,
    output [LINE_W-1:0] req_line,
    output              req_retain,
    input               req_sent,
    input               req_blocked,
    output              ack_valid,
    output [       5:0] ack_txn,
    output [LINE_W-1:0] ack_line,
    input               ack_sent,
    input               ack_blocked,

    // Send-time queue check
    input  [       IQD-1:0] iq_valid_vec,
    input  [IQD*LINE_W-1:0] iq_line_flat,
    input                   iq_push_valid,
    input  [    LINE_W-1:0] iq_push_line,
    output                  req_queued,
    output                  ack_queued,

    // Fabric grant data and responses
    input               dat_valid,
    input  [       5:0] dat_txn,
    input  [LINE_W-1:0] dat_line,
    input  [       2:0] dat_state,
    input               dat_beat,
    input  [     255:0] dat_data,
    input               rsp_valid,
    input               rsp_op,
    input  [       5:0] rsp_txn,
    input  [LINE_W-1:0] rsp_line,
    input  [       2:0] rsp_state,
    output [       1:0] dat_crd_return,

    // Errors and status
    output              err_valid,
    output [       3:0] err_type,
    output [LINE_W-1:0] err_line,
    output [       5:0] busy_count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam BEAT_W = `JL2_BEAT_BITS;
  localparam OWED_W = 7;
  localparam [31:0] COUNT_WIDE = MSHRS;
  localparam [6:0] TXN_LIMIT = COUNT_WIDE[6:0];

  // ==========================================================================
  // Entry wires
  // ==========================================================================
  wire [MSHRS-1:0] valid_vec;
  wire [MSHRS-1:0] txn_busy;
  wire [MSHRS*LINE_W-1:0] line_flat;
  wire [MSHRS*WAY_W-1:0] way_flat;
  wire [MSHRS-1:0] drain_flag;
  wire [MSHRS-1:0] lk_drain_flag;
  wire [MSHRS-1:0] retire_pend;
  wire [MSHRS*2-1:0] crd_flat;
  wire [MSHRS-1:0] req_pend;
  wire [MSHRS*3-1:0] req_op_flat;
  wire [MSHRS-1:0] req_retain_flag;
  wire [MSHRS-1:0] ack_pend;
  wire [MSHRS-1:0] ack_ready_set;
  wire [MSHRS-1:0] retire_now;
  wire [MSHRS-1:0] inst_pend;
  wire [MSHRS-1:0] inst_ready_set;
  wire [MSHRS*2-1:0] inst_kind_flat;
  wire [MSHRS*3-1:0] inst_state_flat;
  wire [MSHRS-1:0] inst_aged_flag;
  wire [MSHRS*VIC_W-1:0] inst_vic_flat;
  wire [MSHRS-1:0] prim_valid_flag;
  wire [MSHRS*4-1:0] prim_op_flat;
  wire [MSHRS*6-1:0] prim_id_flat;
  wire [MSHRS-1:0] prim_beat_flag;
  wire [MSHRS-1:0] prim_size64_flag;
  wire [MSHRS-1:0] dat_match_flag;
  wire [MSHRS-1:0] dat_write_flag;
  wire [MSHRS*4-1:0] dat_err_flat;
  wire [MSHRS*4-1:0] rsp_err_flat;
  wire [MSHRS-1:0] lost_err_flag;

  // ==========================================================================
  // Candidate registers
  // ==========================================================================
  reg req_cand_vld_reg;
  reg req_cand_vld_next;
  reg [MSHR_W-1:0] req_cand_reg;
  reg [MSHR_W-1:0] req_cand_next;
  reg ack_cand_vld_reg;
  reg ack_cand_vld_next;
  reg [MSHR_W-1:0] ack_cand_reg;
  reg [MSHR_W-1:0] ack_cand_next;
  reg inst_cand_vld_reg;
  reg inst_cand_vld_next;
  reg [MSHR_W-1:0] inst_cand_reg;
  reg [MSHR_W-1:0] inst_cand_next;
  reg retire_vld_reg;
  reg [MSHR_W-1:0] retire_idx_reg;

  wire req_live = req_cand_vld_reg && req_pend[req_cand_reg];
  wire ack_live = ack_cand_vld_reg && ack_pend[ack_cand_reg];
  wire inst_live = inst_cand_vld_reg && inst_pend[inst_cand_reg];
  wire [2:0] req_op_cand = req_op_flat[req_cand_reg*3+:3];

  // ==========================================================================
  // Bypass offers
  // ==========================================================================
  // With nothing else queued, a new entry offers its request in the
  // allocation cycle, and an install without targets offers its CompAck at
  // its own P3. Each saves a cycle of the miss loop.
  wire req_byp = alloc_valid && !(|req_pend);
  wire [2:0] req_op_byp = (alloc_kind == `JL2_MSHR_CLEAN) ? `JL2_REQ_WB :
      (alloc_kind == `JL2_MSHR_RS) ? `JL2_REQ_RS :
      (alloc_kind == `JL2_MSHR_UPG) ? `JL2_REQ_UPG : `JL2_REQ_RU;
  wire [MSHRS-1:0] inst_done_onehot = inst_done_valid ? ({{(MSHRS - 1) {1'b0}}, 1'b1} << inst_done_idx) :
      {MSHRS{1'b0}};
  wire ack_byp = inst_done_valid && ack_ready_set[inst_done_idx] && !(|ack_pend) &&
      !(|(ack_ready_set & ~inst_done_onehot));

  // Retire, one entry per cycle, lowest index first
  // Entries already waiting go before those that finish this cycle.
  wire retire_pend_any;
  wire retire_now_any;
  wire [MSHR_W-1:0] retire_pend_pick;
  wire [MSHR_W-1:0] retire_now_pick;

  jl2_low_pick #(
      .N(MSHRS)
  ) u_retire_pend_pick (
      .pool(retire_pend),
      .any (retire_pend_any),
      .idx (retire_pend_pick)
  );

  jl2_low_pick #(
      .N(MSHRS)
  ) u_retire_now_pick (
      .pool(retire_now),
      .any (retire_now_any),
      .idx (retire_now_pick)
  );

  wire retire_pick_vld = retire_pend_any || retire_now_any;
  wire [MSHR_W-1:0] retire_pick = retire_pend_any ? retire_pend_pick : retire_now_pick;

  // ==========================================================================
  // Inbound routing
  // ==========================================================================
  wire dat_in_range = ({1'b0, dat_txn} < TXN_LIMIT);
  wire rsp_in_range = ({1'b0, rsp_txn} < TXN_LIMIT);
  wire [MSHR_W-1:0] dat_idx = dat_txn[MSHR_W-1:0];
  wire [MSHR_W-1:0] rsp_idx = rsp_txn[MSHR_W-1:0];

  // One line compare per link, on the entry named by the txn
  wire dat_line_ok = (line_flat[dat_idx*LINE_W+:LINE_W] == dat_line);
  wire rsp_line_ok = (line_flat[rsp_idx*LINE_W+:LINE_W] == rsp_line);

  // ==========================================================================
  // Entries
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < MSHRS; g = g + 1) begin : g_entry
      jl2_mshr_entry #(
          .LINE_W(LINE_W),
          .WAY_W (WAY_W),
          .VIC_W (VIC_W)
      ) u_entry (
          .clk              (clk),
          .rst_n            (rst_n),
          .alloc_hit        (alloc_valid && (alloc_idx == g)),
          .alloc_line       (alloc_line),
          .alloc_kind       (alloc_kind),
          .alloc_way        (alloc_way),
          .alloc_state      (alloc_state),
          .alloc_vic        (alloc_vic),
          .alloc_prim_valid (alloc_prim_valid),
          .alloc_prim_op    (alloc_prim_op),
          .alloc_prim_id    (alloc_prim_id),
          .alloc_prim_beat  (alloc_prim_beat),
          .alloc_prim_size64(alloc_prim_size64),
          .park_hit         (tgt_park_valid && (tgt_park_idx == g)),
          .park_write       (tgt_park_write),
          .park_join        (tgt_park_join),
          .done_hit         (tgt_done_valid && (tgt_done_idx == g)),
          .lost_hit         (line_lost_valid && (line_lost_idx == g)),
          .lr_release       (lr_release),
          .req_sent_hit     (req_sent && req_live && (req_cand_reg == g)),
          .req_sent_ru      (req_op_cand == `JL2_REQ_RU),
          .req_byp_sent     (req_sent && req_byp),
          .ack_sent_hit     (ack_sent && ack_live && (ack_cand_reg == g)),
          .ack_byp_sent     (ack_sent && ack_byp),
          .inst_grant_hit   (inst_grant && inst_live && (inst_cand_reg == g)),
          .inst_done_hit    (inst_done_valid && (inst_done_idx == g)),
          .retire_hit       (retire_pick_vld && (retire_pick == g)),
          .vic_free_hit     (vic_free_valid && (vic_free_idx == inst_vic_flat[g*VIC_W+:VIC_W])),
          .dat_hit          (dat_valid && dat_in_range && (dat_idx == g)),
          .dat_line_ok      (dat_line_ok),
          .dat_state        (dat_state),
          .dat_beat         (dat_beat),
          .rsp_hit          (rsp_valid && rsp_in_range && (rsp_idx == g)),
          .rsp_line_ok      (rsp_line_ok),
          .rsp_op           (rsp_op),
          .rsp_state        (rsp_state),
          .valid            (valid_vec[g]),
          .txn_busy         (txn_busy[g]),
          .line             (line_flat[g*LINE_W+:LINE_W]),
          .way              (way_flat[g*WAY_W+:WAY_W]),
          .drain            (drain_flag[g]),
          .lk_drain         (lk_drain_flag[g]),
          .retire_pend      (retire_pend[g]),
          .crd_beats        (crd_flat[g*2+:2]),
          .req_pend         (req_pend[g]),
          .req_op           (req_op_flat[g*3+:3]),
          .req_retain       (req_retain_flag[g]),
          .ack_pend         (ack_pend[g]),
          .ack_ready_set    (ack_ready_set[g]),
          .retire_now       (retire_now[g]),
          .inst_pend        (inst_pend[g]),
          .inst_ready_set   (inst_ready_set[g]),
          .inst_kind        (inst_kind_flat[g*2+:2]),
          .inst_state       (inst_state_flat[g*3+:3]),
          .inst_aged        (inst_aged_flag[g]),
          .inst_vic         (inst_vic_flat[g*VIC_W+:VIC_W]),
          .prim_valid       (prim_valid_flag[g]),
          .prim_op          (prim_op_flat[g*4+:4]),
          .prim_id          (prim_id_flat[g*6+:6]),
          .prim_beat        (prim_beat_flag[g]),
          .prim_size64      (prim_size64_flag[g]),
          .dat_match        (dat_match_flag[g]),
          .dat_write        (dat_write_flag[g]),
          .dat_err          (dat_err_flat[g*4+:4]),
          .rsp_err          (rsp_err_flat[g*4+:4]),
          .lost_err         (lost_err_flag[g])
      );
    end
  endgenerate

  // ==========================================================================
  // Line lookup and way reservations
  // ==========================================================================
  reg [ MSHRS-1:0] lk_match;
  reg [MSHR_W-1:0] lk_idx_comb;
  reg [  WAYS-1:0] rsv_comb;

  always @* begin : lookup_scan
    integer i;

    lk_idx_comb = {MSHR_W{1'b0}};
    rsv_comb = {WAYS{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      lk_match[i] = valid_vec[i] && (line_flat[i*LINE_W+:LINE_W] == lk_line);
      if (lk_match[i]) lk_idx_comb = i[MSHR_W-1:0];
      if (valid_vec[i] && (line_flat[i*LINE_W+:SET_W] == rsv_set))
        rsv_comb[way_flat[i*WAY_W+:WAY_W]] = 1'b1;
    end
  end

  assign lk_hit   = |lk_match;
  assign lk_idx   = lk_idx_comb;
  assign lk_drain = |(lk_match & lk_drain_flag);
  assign rsv_ways = rsv_comb;

  // ==========================================================================
  // Request, CompAck and install candidates
  // ==========================================================================
  // The next candidate is picked assuming the current one leaves, so the
  // link handshake only steers the final select.
  wire [MSHRS-1:0] one = {{(MSHRS - 1) {1'b0}}, 1'b1};
  wire [MSHRS-1:0] req_self = req_live ? (one << req_cand_reg) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] ack_self = ack_live ? (one << ack_cand_reg) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] inst_self = inst_live ? (one << inst_cand_reg) : {MSHRS{1'b0}};
  wire [MSHRS-1:0] alloc_onehot = alloc_valid ? (one << alloc_idx) : {MSHRS{1'b0}};

  wire [MSHRS-1:0] req_pool = (req_pend | (req_byp && req_sent ? {MSHRS{1'b0}} : alloc_onehot)) &
      ~req_self;
  wire [MSHRS-1:0] ack_pool = (ack_pend | (ack_byp && ack_sent ? {MSHRS{1'b0}} : ack_ready_set)) &
      ~ack_self;
  wire [MSHRS-1:0] inst_pool = (inst_pend | inst_ready_set) & ~inst_self;

  wire req_pool_any;
  wire ack_pool_any;
  wire inst_pool_any;
  wire [MSHR_W-1:0] req_pool_pick;
  wire [MSHR_W-1:0] ack_pool_pick;
  wire [MSHR_W-1:0] inst_pool_pick;

  jl2_rr_pick #(
      .N(MSHRS)
  ) u_req_pick (
      .pool(req_pool),
      .last(req_cand_reg),
      .any (req_pool_any),
      .idx (req_pool_pick)
  );

  jl2_rr_pick #(
      .N(MSHRS)
  ) u_ack_pick (
      .pool(ack_pool),
      .last(ack_cand_reg),
      .any (ack_pool_any),
      .idx (ack_pool_pick)
  );

  jl2_rr_pick #(
      .N(MSHRS)
  ) u_inst_pick (
      .pool(inst_pool),
      .last(inst_cand_reg),
      .any (inst_pool_any),
      .idx (inst_pool_pick)
  );

  always @* begin
    // A blocked request is offered again when nothing else waits
    if (req_live && !req_sent && (!req_blocked || !req_pool_any)) begin
      req_cand_vld_next = 1'b1;
      req_cand_next     = req_cand_reg;
    end else begin
      req_cand_vld_next = req_pool_any;
      req_cand_next     = req_pool_pick;
    end

    if (ack_live && !ack_sent && (!ack_blocked || !ack_pool_any)) begin
      ack_cand_vld_next = 1'b1;
      ack_cand_next     = ack_cand_reg;
    end else begin
      ack_cand_vld_next = ack_pool_any;
      ack_cand_next     = ack_pool_pick;
    end

    if (inst_live && !inst_grant) begin
      inst_cand_vld_next = 1'b1;
      inst_cand_next     = inst_cand_reg;
    end else begin
      inst_cand_vld_next = inst_pool_any;
      inst_cand_next     = inst_pool_pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_cand_vld_reg  <= 1'b0;
      req_cand_reg      <= {MSHR_W{1'b0}};
      ack_cand_vld_reg  <= 1'b0;
      ack_cand_reg      <= {MSHR_W{1'b0}};
      inst_cand_vld_reg <= 1'b0;
      inst_cand_reg     <= {MSHR_W{1'b0}};
      retire_vld_reg    <= 1'b0;
      retire_idx_reg    <= {MSHR_W{1'b0}};
    end else begin
      req_cand_vld_reg  <= req_cand_vld_next;
      req_cand_reg      <= req_cand_next;
      ack_cand_vld_reg  <= ack_cand_vld_next;
      ack_cand_reg      <= ack_cand_next;
      inst_cand_vld_reg <= inst_cand_vld_next;
      inst_cand_reg     <= inst_cand_next;
      retire_vld_reg    <= retire_pick_vld;
      retire_idx_reg    <= retire_pick;
    end
  end

  // ==========================================================================
  // Send-time queue check
  // ==========================================================================
  // A bypass offer carries the line of the op at P3, which was looked up
  // here at P2. Its queue check is made then, against the queue and the push
  // of that cycle, and registered, which keeps the line compare off the
  // bypass select. The check is conservative, because an entry that leaves
  // in the P2 cycle still blocks for one cycle.
  wire lk_queued;
  wire req_cand_queued;
  wire ack_cand_queued;

  jl2_iq_match #(
      .LINE_W(LINE_W),
      .IQD   (IQD)
  ) u_lk_queued (
      .line     (lk_line),
      .valid_vec(iq_valid_vec),
      .line_flat(iq_line_flat),
      .hit      (lk_queued)
  );

  jl2_iq_match #(
      .LINE_W(LINE_W),
      .IQD   (IQD)
  ) u_req_queued (
      .line     (line_flat[req_cand_reg*LINE_W+:LINE_W]),
      .valid_vec(iq_valid_vec),
      .line_flat(iq_line_flat),
      .hit      (req_cand_queued)
  );

  jl2_iq_match #(
      .LINE_W(LINE_W),
      .IQD   (IQD)
  ) u_ack_queued (
      .line     (line_flat[ack_cand_reg*LINE_W+:LINE_W]),
      .valid_vec(iq_valid_vec),
      .line_flat(iq_line_flat),
      .hit      (ack_cand_queued)
  );

  reg byp_queued_reg;

  always @(posedge clk) begin
    if (!rst_n) byp_queued_reg <= 1'b0;
    else byp_queued_reg <= lk_queued || (iq_push_valid && (iq_push_line == lk_line));
  end

  // Line of the op at P3
  // The pipe moves every op from P2 to P3 without a stall, and an install or
  // a line-loss report at P3 names the entry that matched its P2 line. The
  // CompAck bypass and the loss report take the line from here, not from a
  // read of the entry.
  reg [LINE_W-1:0] p3_line_reg;

  always @(posedge clk) begin
    p3_line_reg <= lk_line;
  end

  assign req_queued = req_byp ? byp_queued_reg : req_cand_queued;
  assign ack_queued = ack_byp ? byp_queued_reg : ack_cand_queued;

  // Fabric request
  assign req_valid = req_live || req_byp;
  assign req_op = req_byp ? req_op_byp : req_op_cand;
  assign req_txn = {{(6 - MSHR_W) {1'b0}}, (req_byp ? alloc_idx : req_cand_reg)};
  assign req_line = req_byp ? alloc_line : line_flat[req_cand_reg*LINE_W+:LINE_W];
  assign req_retain = req_byp ? (alloc_kind == `JL2_MSHR_CLEAN) : req_retain_flag[req_cand_reg];

  // CompAck
  assign ack_valid = ack_live || ack_byp;
  assign ack_txn = {{(6 - MSHR_W) {1'b0}}, (ack_byp ? inst_done_idx : ack_cand_reg)};
  assign ack_line = ack_byp ? p3_line_reg : line_flat[ack_cand_reg*LINE_W+:LINE_W];

  // Install op
  assign inst_valid = inst_live;
  assign inst_idx = inst_cand_reg;
  assign inst_kind = inst_kind_flat[inst_cand_reg*2+:2];
  assign inst_line = line_flat[inst_cand_reg*LINE_W+:LINE_W];
  assign inst_way = way_flat[inst_cand_reg*WAY_W+:WAY_W];
  assign inst_state = inst_state_flat[inst_cand_reg*3+:3];
  assign inst_aged = inst_aged_flag[inst_cand_reg];
  assign inst_vic = inst_vic_flat[inst_cand_reg*VIC_W+:VIC_W];
  assign inst_prim_valid = prim_valid_flag[inst_cand_reg];
  assign inst_prim_op = prim_op_flat[inst_cand_reg*4+:4];
  assign inst_prim_id = prim_id_flat[inst_cand_reg*6+:6];
  assign inst_prim_beat = prim_beat_flag[inst_cand_reg];
  assign inst_prim_size64 = prim_size64_flag[inst_cand_reg];

  assign drain_vec = drain_flag;
  assign retire_valid = retire_vld_reg;
  assign retire_idx = retire_idx_reg;
  assign free_vec = ~(valid_vec | txn_busy);

  // ==========================================================================
  // Fill buffer
  // ==========================================================================
  // Beats are staged one cycle before the array write to keep the line
  // compare off the write-enable path. The stage loads every cycle, because
  // it is read only when fill_wr_vld_reg is set.
  reg              fill_wr_vld_reg;
  reg              fill_wr_beat_reg;
  reg [MSHR_W-1:0] fill_wr_idx_reg;
  reg [BEAT_W-1:0] fill_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) fill_wr_vld_reg <= 1'b0;
    else fill_wr_vld_reg <= dat_valid && |dat_write_flag;
  end

  always @(posedge clk) begin
    fill_wr_beat_reg <= dat_beat;
    fill_wr_idx_reg  <= dat_idx;
    fill_wr_data_reg <= dat_data;
  end

  jl2_sram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(BEAT_W)
  ) u_fill_beat0 (
      .clk    (clk),
      .rd_en  (fill_rd_en),
      .rd_addr(fill_rd_idx),
      .rd_data(fill_rd_data[0+:BEAT_W]),
      .wr_en  (fill_wr_vld_reg && !fill_wr_beat_reg),
      .wr_addr(fill_wr_idx_reg),
      .wr_data(fill_wr_data_reg)
  );

  jl2_sram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(BEAT_W)
  ) u_fill_beat1 (
      .clk    (clk),
      .rd_en  (fill_rd_en),
      .rd_addr(fill_rd_idx),
      .rd_data(fill_rd_data[BEAT_W+:BEAT_W]),
      .wr_en  (fill_wr_vld_reg && fill_wr_beat_reg),
      .wr_addr(fill_wr_idx_reg),
      .wr_data(fill_wr_data_reg)
  );

  // ==========================================================================
  // Inbound data credits
  // ==========================================================================
  // A dropped beat frees its slot at once, a stored one at the install.
  reg [OWED_W-1:0] owed_reg;
  reg [OWED_W-1:0] owed_next;
  reg [       1:0] crd_install;
  reg [       1:0] crd_out;

  always @* begin : credit_count
    integer i;

    crd_install = 2'd0;
    for (i = 0; i < MSHRS; i = i + 1) crd_install = crd_install | crd_flat[i*2+:2];
    crd_out = (owed_reg >= 2) ? 2'd2 : owed_reg[1:0];
    owed_next = owed_reg + {{(OWED_W - 2) {1'b0}}, crd_install} +
        {{(OWED_W - 1) {1'b0}}, (dat_valid && !(|dat_match_flag))} -
        {{(OWED_W - 2) {1'b0}}, crd_out};
  end

  always @(posedge clk) begin
    if (!rst_n) owed_reg <= {OWED_W{1'b0}};
    else owed_reg <= owed_next;
  end

  assign dat_crd_return = crd_out;

  // ==========================================================================
  // Protocol errors
  // ==========================================================================
  reg [3:0] dat_err_comb;
  reg [3:0] rsp_err_comb;

  always @* begin : error_merge
    integer i;

    dat_err_comb = `JL2_ERR_NONE;
    rsp_err_comb = `JL2_ERR_NONE;
    for (i = 0; i < MSHRS; i = i + 1) begin
      dat_err_comb = dat_err_comb | dat_err_flat[i*4+:4];
      rsp_err_comb = rsp_err_comb | rsp_err_flat[i*4+:4];
    end
    if (dat_valid && !dat_in_range) dat_err_comb = `JL2_ERR_DAT_NOMATCH;
    if (rsp_valid && !rsp_in_range) rsp_err_comb = `JL2_ERR_RSP_NOMATCH;
  end

  // One pending report per source, drained one per cycle
  reg [3:0] err_rsp_reg;
  reg [3:0] err_dat_reg;
  reg [3:0] err_lost_reg;
  reg [LINE_W-1:0] err_rsp_line_reg;
  reg [LINE_W-1:0] err_dat_line_reg;
  reg [LINE_W-1:0] err_lost_line_reg;

  wire out_rsp = (err_rsp_reg != `JL2_ERR_NONE);
  wire out_dat = !out_rsp && (err_dat_reg != `JL2_ERR_NONE);
  wire out_lost = !out_rsp && !out_dat && (err_lost_reg != `JL2_ERR_NONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_rsp_reg  <= `JL2_ERR_NONE;
      err_dat_reg  <= `JL2_ERR_NONE;
      err_lost_reg <= `JL2_ERR_NONE;
    end else begin
      if (rsp_err_comb != `JL2_ERR_NONE) err_rsp_reg <= rsp_err_comb;
      else if (out_rsp) err_rsp_reg <= `JL2_ERR_NONE;
      if (dat_err_comb != `JL2_ERR_NONE) err_dat_reg <= dat_err_comb;
      else if (out_dat) err_dat_reg <= `JL2_ERR_NONE;
      if (|lost_err_flag) err_lost_reg <= `JL2_ERR_UPG_LOST;
      else if (out_lost) err_lost_reg <= `JL2_ERR_NONE;
    end
  end

  always @(posedge clk) begin
    if (rsp_err_comb != `JL2_ERR_NONE) err_rsp_line_reg <= rsp_line;
    if (dat_err_comb != `JL2_ERR_NONE) err_dat_line_reg <= dat_line;
    if (|lost_err_flag) err_lost_line_reg <= p3_line_reg;
  end

  assign err_valid = out_rsp || out_dat || out_lost;
  assign err_type  = out_rsp ? err_rsp_reg : out_dat ? err_dat_reg : err_lost_reg;
  assign err_line  = out_rsp ? err_rsp_line_reg : out_dat ? err_dat_line_reg : err_lost_line_reg;

  // ==========================================================================
  // Status
  // ==========================================================================
  reg [5:0] busy_comb;

  always @* begin : busy_sum
    integer i;

    busy_comb = 6'd0;
    for (i = 0; i < MSHRS; i = i + 1) busy_comb = busy_comb + {5'd0, (valid_vec[i] || txn_busy[i])};
  end

  assign busy_count = busy_comb;

endmodule
