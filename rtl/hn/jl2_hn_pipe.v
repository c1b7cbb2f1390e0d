// ============================================================================
// jl2_hn_pipe.v : H0 to H3 lookup, decision and allocation
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_pipe #(
    parameter NCACHES     = 64,
    parameter TRACKERS    = 32,
    parameter BINV        = 8,
    parameter REQ_DEPTH   = 15,
    parameter SF_ENTRIES  = 8192,
    parameter SF_WAYS     = 8,
    parameter SLICE_BITS  = 6,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter NODE_W      = (NCACHES > 1) ? $clog2(NCACHES) : 1,
    parameter TRK_W       = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    parameter BINV_W      = (BINV > 1) ? $clog2(BINV) : 1,
    parameter SLOT_W      = $clog2(REQ_DEPTH),
    parameter SET_W       = $clog2(SF_ENTRIES / SF_WAYS),
    parameter WAY_W       = $clog2(SF_WAYS),
    parameter TAG_W       = LINE_W - SLICE_BITS - SET_W,
    parameter WAY_BITS    = TAG_W + 2 + NODE_W + NCACHES,
    parameter ROW_W       = SF_WAYS * WAY_BITS + SF_WAYS - 1
) (
    input clk,
    input rst_n,

    // Offer from the request queue
    output [       3:0] bank_busy,
    input               offer_valid,
    output              offer_ready,
    input  [SLOT_W-1:0] offer_slot,
    input  [       2:0] offer_op,
    input  [       5:0] offer_txn,
    input  [LINE_W-1:0] offer_line,
    input  [       6:0] offer_src,
    input               offer_retain,
    input               offer_bad,

    // Outcome at H3 to the request queue
    output              h3_valid,
    output [SLOT_W-1:0] h3_slot,
    output [       1:0] h3_result,
    output [       6:0] h3_hid,

    // Reservation held in the request queue
    input [REQ_DEPTH-1:0] reserve_younger,
    input [   LINE_W-1:0] reserve_line,

    // Live trackers and back-invalidation entries
    input [       TRACKERS-1:0] trk_busy,
    input [TRACKERS*LINE_W-1:0] trk_line,
    input [           BINV-1:0] binv_busy,
    input [    BINV*LINE_W-1:0] binv_line,
    input [       TRACKERS-1:0] trk_way_valid,
    input [ TRACKERS*SET_W-1:0] trk_set,
    input [ TRACKERS*WAY_W-1:0] trk_way,

    // Tracker allocation at H3
    output               alloc_valid,
    output [  TRK_W-1:0] alloc_trk,
    output [        2:0] alloc_kind,
    output [ LINE_W-1:0] alloc_line,
    output [        6:0] alloc_src,
    output [        5:0] alloc_txn,
    output [NCACHES-1:0] alloc_snp_list,
    output               alloc_snp_op,
    output               alloc_mem_rd,
    output               alloc_mem_rd_nodata,
    output [        2:0] alloc_state,
    output [        2:0] alloc_state_dirty,
    output               alloc_owner_upd,
    output [ NODE_W-1:0] alloc_owner,
    output               alloc_retain,
    output               alloc_way_valid,
    output [  SET_W-1:0] alloc_set,
    output [  WAY_W-1:0] alloc_way,

    // Back-invalidation allocation at H3
    output               binv_alloc_valid,
    output [ BINV_W-1:0] binv_alloc_idx,
    output [ LINE_W-1:0] binv_alloc_line,
    output [NCACHES-1:0] binv_alloc_list,

    // Update passes
    input               upd_valid,
    output              upd_ready,
    input  [ TRK_W-1:0] upd_trk,
    input  [LINE_W-1:0] upd_line,
    input               upd_clear_owner,
    input               upd_remove,
    input  [NODE_W-1:0] upd_node,
    output              upd_done_valid,
    output [ TRK_W-1:0] upd_done_trk,

    // Snoop filter
    input              sf_ready,
    output             sf_rd_en,
    output [SET_W-1:0] sf_rd_set,
    input  [ROW_W-1:0] sf_rd_row,
    output             sf_wr_en,
    output [SET_W-1:0] sf_wr_set,
    output [ROW_W-1:0] sf_wr_row
);

  // H3 outcomes
  localparam [1:0] RESULT_ALLOC = 2'd0;
  localparam [1:0] RESULT_NONE = 2'd1;
  localparam [1:0] RESULT_BUSY = 2'd2;
  localparam [1:0] RESULT_SHORT = 2'd3;

  // Way fields, tag in the low bits
  localparam F_VALID = TAG_W;
  localparam F_OWN_VALID = TAG_W + 1;
  localparam F_OWNER = TAG_W + 2;
  localparam F_PRESENT = TAG_W + 2 + NODE_W;
  localparam F_PLRU = SF_WAYS * WAY_BITS;
  localparam PLRU_W = SF_WAYS - 1;

  localparam TAG_LSB = SLICE_BITS + SET_W;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // At least two bits set, by a pairwise tree
  function two_or_more;
    input [63:0] vector;
    reg [63:0] any;
    reg [63:0] two;
    integer step;
    integer i;
    begin
      any = vector;
      two = 64'd0;
      for (step = 1; step < 64; step = step * 2) begin
        for (i = 0; i + step < 64; i = i + 2 * step) begin
          two[i] = two[i] | two[i+step] | (any[i] & any[i+step]);
          any[i] = any[i] | any[i+step];
        end
      end
      two_or_more = two[0];
    end
  endfunction

  // Indices of one-hot vectors
  function [TRK_W-1:0] trk_index;
    input [TRACKERS-1:0] onehot;
    integer i;
    begin
      trk_index = {TRK_W{1'b0}};
      for (i = 0; i < TRACKERS; i = i + 1) begin
        if (onehot[i]) trk_index = trk_index | i[TRK_W-1:0];
      end
    end
  endfunction

  function [BINV_W-1:0] binv_index;
    input [BINV-1:0] onehot;
    integer i;
    begin
      binv_index = {BINV_W{1'b0}};
      for (i = 0; i < BINV; i = i + 1) begin
        if (onehot[i]) binv_index = binv_index | i[BINV_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  // H1
  reg                h1_valid_reg;
  reg                h1_upd_reg;
  reg  [ SLOT_W-1:0] h1_slot_reg;
  reg  [        2:0] h1_op_reg;
  reg  [        5:0] h1_txn_reg;
  reg  [ LINE_W-1:0] h1_line_reg;
  reg  [        6:0] h1_src_reg;
  reg                h1_retain_reg;
  reg                h1_bad_reg;
  reg  [  TRK_W-1:0] h1_upd_trk_reg;
  reg                h1_clear_owner_reg;
  reg                h1_remove_reg;
  reg  [ NODE_W-1:0] h1_upd_node_reg;

  // H2
  reg                h2_valid_reg;
  reg                h2_upd_reg;
  reg  [ SLOT_W-1:0] h2_slot_reg;
  reg  [        2:0] h2_op_reg;
  reg  [        5:0] h2_txn_reg;
  reg  [ LINE_W-1:0] h2_line_reg;
  reg  [        6:0] h2_src_reg;
  reg                h2_retain_reg;
  reg                h2_bad_reg;
  reg  [  TRK_W-1:0] h2_upd_trk_reg;
  reg                h2_clear_owner_reg;
  reg                h2_remove_reg;
  reg  [ NODE_W-1:0] h2_upd_node_reg;
  reg  [  ROW_W-1:0] h2_row_reg;
  reg  [SF_WAYS-1:0] h2_hit_reg;
  reg  [  WAY_W-1:0] h2_victim_reg;
  reg                h2_victim_ok_reg;
  reg  [SF_WAYS-1:0] h2_unheld_reg;

  // H3
  reg                h3_req_reg;
  reg                h3_upd_reg;
  reg  [  TRK_W-1:0] h3_upd_trk_reg;
  reg  [ SLOT_W-1:0] h3_slot_reg;
  reg  [        1:0] h3_result_reg;
  reg  [        6:0] h3_hid_reg;
  reg                h3_write_reg;
  reg  [  SET_W-1:0] h3_set_reg;
  reg  [  ROW_W-1:0] h3_row_reg;
  reg                h3_binv_reg;
  reg  [ BINV_W-1:0] h3_binv_idx_reg;
  reg  [ LINE_W-1:0] h3_binv_line_reg;
  reg  [NCACHES-1:0] h3_binv_list_reg;
  reg  [  TRK_W-1:0] h3_trk_reg;
  reg  [        2:0] h3_kind_reg;
  reg  [ LINE_W-1:0] h3_line_reg;
  reg  [        6:0] h3_src_reg;
  reg  [        5:0] h3_txn_reg;
  reg  [NCACHES-1:0] h3_snp_list_reg;
  reg                h3_snp_op_reg;
  reg                h3_mem_rd_reg;
  reg                h3_mem_rd_nodata_reg;
  reg  [        2:0] h3_state_reg;
  reg  [        2:0] h3_state_dirty_reg;
  reg                h3_owner_upd_reg;
  reg  [ NODE_W-1:0] h3_owner_reg;
  reg                h3_retain_reg;
  reg                h3_way_valid_reg;
  reg  [  WAY_W-1:0] h3_way_reg;

  wire [  SET_W-1:0] h1_set = h1_line_reg[SLICE_BITS+:SET_W];
  wire [  SET_W-1:0] h2_set = h2_line_reg[SLICE_BITS+:SET_W];
  wire [  TAG_W-1:0] h1_tag = h1_line_reg[TAG_LSB+:TAG_W];
  wire [  TAG_W-1:0] h2_tag = h2_line_reg[TAG_LSB+:TAG_W];

  // ==========================================================================
  // H0 pick and set read
  // ==========================================================================
  // A bank is held from H1 to H3, so a set is never read while its write is
  // pending and needs no bypass
  wire [        3:0] h1_bank_bit = 4'd1 << h1_set[1:0];
  wire [        3:0] h2_bank_bit = 4'd1 << h2_set[1:0];
  wire [        3:0] h3_bank_bit = 4'd1 << h3_set_reg[1:0];

  assign bank_busy = ({4{h1_valid_reg}} & h1_bank_bit) | ({4{h2_valid_reg}} & h2_bank_bit) |
      ({4{h3_req_reg || h3_upd_reg}} & h3_bank_bit);

  wire [1:0] upd_bank = upd_line[SLICE_BITS+:2];
  wire take_upd = sf_ready && upd_valid && !bank_busy[upd_bank];
  wire take_req = sf_ready && offer_valid && !take_upd;
  wire [LINE_W-1:0] h0_line = take_upd ? upd_line : offer_line;

  assign upd_ready   = take_upd;
  assign offer_ready = take_req;
  assign sf_rd_en    = take_upd || take_req;
  assign sf_rd_set   = h0_line[SLICE_BITS+:SET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      h1_valid_reg <= 1'b0;
      h1_upd_reg   <= 1'b0;
    end else begin
      h1_valid_reg <= take_upd || take_req;
      h1_upd_reg   <= take_upd;
    end
  end

  always @(posedge clk) begin
    if (take_upd || take_req) begin
      h1_slot_reg        <= offer_slot;
      h1_op_reg          <= offer_op;
      h1_txn_reg         <= offer_txn;
      h1_line_reg        <= h0_line;
      h1_src_reg         <= offer_src;
      h1_retain_reg      <= offer_retain;
      h1_bad_reg         <= offer_bad;
      h1_upd_trk_reg     <= upd_trk;
      h1_clear_owner_reg <= upd_clear_owner;
      h1_remove_reg      <= upd_remove;
      h1_upd_node_reg    <= upd_node;
    end
  end

  // ==========================================================================
  // H1 tag match, held ways and victim
  // ==========================================================================
  wire [SF_WAYS-1:0] way_valid;
  wire [SF_WAYS-1:0] way_hit;
  reg  [SF_WAYS-1:0] way_held;

  genvar g;
  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_way
      wire [WAY_BITS-1:0] way = sf_rd_row[g*WAY_BITS+:WAY_BITS];
      assign way_valid[g] = way[F_VALID];
      assign way_hit[g]   = way[F_VALID] && (way[TAG_W-1:0] == h1_tag);
    end
  endgenerate

  // Ways held by live trackers. Back-invalidation entries hold no way, and
  // the bank rule keeps every other stage off this set.
  integer t;
  always @(*) begin
    way_held = {SF_WAYS{1'b0}};
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (trk_busy[t] && trk_way_valid[t] && (trk_set[t*SET_W+:SET_W] == h1_set))
        way_held = way_held | ({{(SF_WAYS - 1) {1'b0}}, 1'b1} << trk_way[t*WAY_W+:WAY_W]);
    end
  end

  // Unheld invalid ways first, then any unheld way
  wire    [  SF_WAYS-1:0] unheld = ~way_held;
  wire    [  SF_WAYS-1:0] unheld_invalid = unheld & ~way_valid;
  wire    [  SF_WAYS-1:0] eligible = (|unheld_invalid) ? unheld_invalid : unheld;
  wire    [   PLRU_W-1:0] h1_plru = sf_rd_row[F_PLRU+:PLRU_W];

  // Tree walk, heap numbered from 1 with leaves at SF_WAYS
  reg     [2*SF_WAYS-1:1] node_any;
  reg     [    WAY_W-1:0] victim;
  integer                 n;
  integer                 node;
  integer                 level;
  always @(*) begin
    for (n = 1; n < 2 * SF_WAYS; n = n + 1) begin
      node_any[n] = 1'b0;
    end
    for (n = 2 * SF_WAYS - 1; n >= 1; n = n - 1) begin
      if (n >= SF_WAYS) node_any[n] = eligible[n-SF_WAYS];
      else node_any[n] = node_any[2*n] | node_any[2*n+1];
    end
    node = 1;
    for (level = 0; level < WAY_W; level = level + 1) begin
      if (h1_plru[node-1] ? node_any[2*node+1] : !node_any[2*node]) node = 2 * node + 1;
      else node = 2 * node;
    end
    victim = node[WAY_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      h2_valid_reg <= 1'b0;
      h2_upd_reg   <= 1'b0;
    end else begin
      h2_valid_reg <= h1_valid_reg;
      h2_upd_reg   <= h1_valid_reg && h1_upd_reg;
    end
  end

  always @(posedge clk) begin
    if (h1_valid_reg) begin
      h2_slot_reg        <= h1_slot_reg;
      h2_op_reg          <= h1_op_reg;
      h2_txn_reg         <= h1_txn_reg;
      h2_line_reg        <= h1_line_reg;
      h2_src_reg         <= h1_src_reg;
      h2_retain_reg      <= h1_retain_reg;
      h2_bad_reg         <= h1_bad_reg;
      h2_upd_trk_reg     <= h1_upd_trk_reg;
      h2_clear_owner_reg <= h1_clear_owner_reg;
      h2_remove_reg      <= h1_remove_reg;
      h2_upd_node_reg    <= h1_upd_node_reg;
      h2_row_reg         <= sf_rd_row;
      h2_hit_reg         <= way_hit;
      h2_victim_reg      <= victim;
      h2_victim_ok_reg   <= |eligible;
      h2_unheld_reg      <= unheld;
    end
  end

  // ==========================================================================
  // H2 decision
  // ==========================================================================
  // Entry of the line
  reg     [WAY_BITS-1:0] hit_way;
  reg     [   WAY_W-1:0] hit_index;
  integer                w;
  always @(*) begin
    hit_way   = {WAY_BITS{1'b0}};
    hit_index = {WAY_W{1'b0}};
    for (w = 0; w < SF_WAYS; w = w + 1) begin
      if (h2_hit_reg[w]) begin
        hit_way   = hit_way | h2_row_reg[w*WAY_BITS+:WAY_BITS];
        hit_index = hit_index | w[WAY_W-1:0];
      end
    end
  end

  wire                hit = |h2_hit_reg;
  wire [WAY_BITS-1:0] victim_way = h2_row_reg[h2_victim_reg*WAY_BITS+:WAY_BITS];

  wire                take_tracker;
  wire                need_way;
  wire                write;
  wire                touch;
  wire                entry_valid;
  wire [ NCACHES-1:0] entry_present;
  wire                entry_own_valid;
  wire [  NODE_W-1:0] entry_owner;
  wire [         2:0] kind;
  wire [ NCACHES-1:0] snp_list;
  wire                snp_op;
  wire                mem_rd;
  wire                mem_rd_nodata;
  wire [         2:0] state;
  wire [         2:0] state_dirty;
  wire                owner_upd;
  wire [  NODE_W-1:0] decide_owner;
  wire                decide_retain;

  jl2_hn_pipe_decide #(
      .NCACHES(NCACHES)
  ) u_decide (
      .upd            (h2_upd_reg),
      .upd_clear_owner(h2_clear_owner_reg),
      .upd_remove     (h2_remove_reg),
      .upd_node       (h2_upd_node_reg),
      .op             (h2_op_reg),
      .req_node       (h2_src_reg[NODE_W-1:0]),
      .retain         (h2_retain_reg),
      .bad            (h2_bad_reg),
      .hit            (hit),
      .present        (hit_way[F_PRESENT+:NCACHES]),
      .own_valid      (hit_way[F_OWN_VALID]),
      .owner          (hit_way[F_OWNER+:NODE_W]),
      .take_tracker   (take_tracker),
      .need_way       (need_way),
      .write          (write),
      .touch          (touch),
      .entry_valid    (entry_valid),
      .entry_present  (entry_present),
      .entry_own_valid(entry_own_valid),
      .entry_owner    (entry_owner),
      .kind           (kind),
      .snp_list       (snp_list),
      .snp_op         (snp_op),
      .mem_rd         (mem_rd),
      .mem_rd_nodata  (mem_rd_nodata),
      .state          (state),
      .state_dirty    (state_dirty),
      .owner_upd      (owner_upd),
      .alloc_owner    (decide_owner),
      .alloc_retain   (decide_retain)
  );

  // Target way and new row
  wire    [ WAY_W-1:0] target = hit ? hit_index : h2_victim_reg;
  wire                 victim_valid = victim_way[F_VALID];
  wire                 need_binv = need_way && victim_valid;
  wire    [PLRU_W-1:0] h2_plru = h2_row_reg[F_PLRU+:PLRU_W];
  reg     [PLRU_W-1:0] plru_next;
  integer              touch_node;
  integer              touch_level;
  always @(*) begin
    plru_next  = h2_plru;
    touch_node = 1;
    for (touch_level = 0; touch_level < WAY_W; touch_level = touch_level + 1) begin
      if (touch) plru_next[touch_node-1] = !target[WAY_W-1-touch_level];
      touch_node = 2 * touch_node + (target[WAY_W-1-touch_level] ? 1 : 0);
    end
  end

  wire [WAY_BITS-1:0] new_way = {entry_present, entry_owner, entry_own_valid, entry_valid, h2_tag};
  reg [ROW_W-1:0] new_row;
  integer v;
  always @(*) begin
    new_row = h2_row_reg;
    for (v = 0; v < SF_WAYS; v = v + 1) begin
      if (target == v[WAY_W-1:0]) new_row[v*WAY_BITS+:WAY_BITS] = new_way;
    end
    new_row[F_PLRU+:PLRU_W] = plru_next;
  end

  // Victim line, in this slice because only served requests take a way
  wire [LINE_W-1:0] victim_line;
  generate
    if (SLICE_BITS > 0) begin : g_slice
      assign victim_line = {victim_way[TAG_W-1:0], h2_set, h2_line_reg[SLICE_BITS-1:0]};
    end else begin : g_noslice
      assign victim_line = {victim_way[TAG_W-1:0], h2_set};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Recheck against live handles
  // --------------------------------------------------------------------------
  // Made in H2 and registered, so that the allocation leaves H3 from flops.
  // Handles that H3 allocates in this cycle are counted as live.
  wire [TRACKERS-1:0] alloc_trk_bit = alloc_valid ?
      ({{(TRACKERS - 1) {1'b0}}, 1'b1} << alloc_trk) : {TRACKERS{1'b0}};
  wire [BINV-1:0] alloc_binv_bit = binv_alloc_valid ?
      ({{(BINV - 1) {1'b0}}, 1'b1} << binv_alloc_idx) : {BINV{1'b0}};
  wire [TRACKERS-1:0] trk_live = trk_busy | alloc_trk_bit;
  wire [BINV-1:0] binv_live = binv_busy | alloc_binv_bit;
  wire [TRACKERS-1:0] trk_same;
  wire [BINV-1:0] binv_same;

  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_trk_same
      assign trk_same[g] = (trk_busy[g] && (trk_line[g*LINE_W+:LINE_W] == h2_line_reg)) ||
          (alloc_trk_bit[g] && (alloc_line == h2_line_reg));
    end
    for (g = 0; g < BINV; g = g + 1) begin : g_binv_same
      assign binv_same[g] = (binv_busy[g] && (binv_line[g*LINE_W+:LINE_W] == h2_line_reg)) ||
          (alloc_binv_bit[g] && (binv_alloc_line == h2_line_reg));
    end
  endgenerate

  wire [TRK_W-1:0] same_trk = trk_index(trk_same);
  wire [BINV_W-1:0] same_binv = binv_index(binv_same);
  wire line_busy = |trk_same || |binv_same;
  wire [6:0] busy_hid = (|trk_same) ? {1'b0, {(6 - TRK_W) {1'b0}}, same_trk} :
      {1'b1, 2'b00, {(4 - BINV_W) {1'b0}}, same_binv};

  // --------------------------------------------------------------------------
  // Free handles and the reservation
  // --------------------------------------------------------------------------
  wire [TRACKERS-1:0] trk_free = ~trk_live;
  wire [BINV-1:0] binv_free = ~binv_live;
  wire [TRACKERS-1:0] trk_first = trk_free & (~trk_free + {{(TRACKERS - 1) {1'b0}}, 1'b1});
  wire [BINV-1:0] binv_first = binv_free & (~binv_free + {{(BINV - 1) {1'b0}}, 1'b1});
  wire [TRK_W-1:0] pick_trk = trk_index(trk_first);
  wire [BINV_W-1:0] pick_binv = binv_index(binv_first);
  wire trk_two = two_or_more({{(64 - TRACKERS) {1'b0}}, trk_free});
  wire binv_two = two_or_more({{(64 - BINV) {1'b0}}, binv_free});

  // A request younger than the holder must leave a tracker, an entry, and
  // in the holder's set an unheld way that does not hold the holder's line
  wire [SET_W-1:0] reserve_set = reserve_line[SLICE_BITS+:SET_W];
  wire [TAG_W-1:0] reserve_tag = reserve_line[TAG_LSB+:TAG_W];
  wire holds_way = hit || need_way;
  wire [SF_WAYS-1:0] target_bit = {{(SF_WAYS - 1) {1'b0}}, holds_way} << target;
  wire [SF_WAYS-1:0] holder_way;

  generate
    for (g = 0; g < SF_WAYS; g = g + 1) begin : g_holder_way
      wire [WAY_BITS-1:0] way = h2_row_reg[g*WAY_BITS+:WAY_BITS];
      assign holder_way[g] = way[F_VALID] && (way[TAG_W-1:0] == reserve_tag);
    end

    if (SLICE_BITS > 0) begin : g_reserve_slice
      wire unused_reserve_slice = ^reserve_line[SLICE_BITS-1:0];
    end
  endgenerate

  wire spare_way = |(h2_unheld_reg & ~holder_way & ~target_bit);
  wire reserved_away = reserve_younger[h2_slot_reg] && (!trk_two ||
      !(need_binv ? binv_two : |binv_free) || ((h2_set == reserve_set) && !spare_way));

  wire short = take_tracker && (!(|trk_free) || (need_way && !h2_victim_ok_reg) ||
      (need_binv && !(|binv_free)) || reserved_away);

  reg [1:0] result;
  always @(*) begin
    if (line_busy) result = RESULT_BUSY;
    else if (short) result = RESULT_SHORT;
    else if (take_tracker) result = RESULT_ALLOC;
    else result = RESULT_NONE;
  end

  wire req_at_h2 = h2_valid_reg && !h2_upd_reg;
  wire proceed = (result == RESULT_ALLOC) || (result == RESULT_NONE);
  wire alloc_now = req_at_h2 && (result == RESULT_ALLOC);

  always @(posedge clk) begin
    if (!rst_n) begin
      h3_req_reg   <= 1'b0;
      h3_upd_reg   <= 1'b0;
      h3_write_reg <= 1'b0;
      h3_binv_reg  <= 1'b0;
    end else begin
      h3_req_reg   <= req_at_h2;
      h3_upd_reg   <= h2_valid_reg && h2_upd_reg;
      h3_write_reg <= h2_valid_reg && write && (h2_upd_reg || proceed);
      h3_binv_reg  <= alloc_now && need_binv;
    end
  end

  always @(posedge clk) begin
    if (h2_valid_reg) begin
      h3_upd_trk_reg       <= h2_upd_trk_reg;
      h3_slot_reg          <= h2_slot_reg;
      h3_result_reg        <= result;
      h3_hid_reg           <= line_busy ? busy_hid : {1'b0, {(6 - TRK_W) {1'b0}}, pick_trk};
      h3_set_reg           <= h2_set;
      h3_row_reg           <= new_row;
      h3_binv_idx_reg      <= pick_binv;
      h3_binv_line_reg     <= victim_line;
      h3_binv_list_reg     <= victim_way[F_PRESENT+:NCACHES];
      h3_trk_reg           <= pick_trk;
      h3_kind_reg          <= kind;
      h3_line_reg          <= h2_line_reg;
      h3_src_reg           <= h2_src_reg;
      h3_txn_reg           <= h2_txn_reg;
      h3_snp_list_reg      <= snp_list;
      h3_snp_op_reg        <= snp_op;
      h3_mem_rd_reg        <= mem_rd;
      h3_mem_rd_nodata_reg <= mem_rd_nodata;
      h3_state_reg         <= state;
      h3_state_dirty_reg   <= state_dirty;
      h3_owner_upd_reg     <= owner_upd;
      h3_owner_reg         <= decide_owner;
      h3_retain_reg        <= decide_retain;
      h3_way_valid_reg     <= holds_way;
      h3_way_reg           <= target;
    end
  end

  // ==========================================================================
  // H3 write and allocation
  // ==========================================================================
  assign sf_wr_en            = h3_write_reg;
  assign sf_wr_set           = h3_set_reg;
  assign sf_wr_row           = h3_row_reg;

  assign h3_valid            = h3_req_reg;
  assign h3_slot             = h3_slot_reg;
  assign h3_result           = h3_result_reg;
  assign h3_hid              = h3_hid_reg;

  assign alloc_valid         = h3_req_reg && (h3_result_reg == RESULT_ALLOC);
  assign alloc_trk           = h3_trk_reg;
  assign alloc_kind          = h3_kind_reg;
  assign alloc_line          = h3_line_reg;
  assign alloc_src           = h3_src_reg;
  assign alloc_txn           = h3_txn_reg;
  assign alloc_snp_list      = h3_snp_list_reg;
  assign alloc_snp_op        = h3_snp_op_reg;
  assign alloc_mem_rd        = h3_mem_rd_reg;
  assign alloc_mem_rd_nodata = h3_mem_rd_nodata_reg;
  assign alloc_state         = h3_state_reg;
  assign alloc_state_dirty   = h3_state_dirty_reg;
  assign alloc_owner_upd     = h3_owner_upd_reg;
  assign alloc_owner         = h3_owner_reg;
  assign alloc_retain        = h3_retain_reg;
  assign alloc_way_valid     = h3_way_valid_reg;
  assign alloc_set           = h3_set_reg;
  assign alloc_way           = h3_way_reg;

  assign binv_alloc_valid    = h3_binv_reg;
  assign binv_alloc_idx      = h3_binv_idx_reg;
  assign binv_alloc_line     = h3_binv_line_reg;
  assign binv_alloc_list     = h3_binv_list_reg;

  assign upd_done_valid      = h3_upd_reg;
  assign upd_done_trk        = h3_upd_trk_reg;

endmodule
