// ============================================================================
// jl2_victim_buf.v : victim and writeback buffer
// ============================================================================
`include "jl2_defs.vh"

module jl2_victim_buf #(
    parameter VICTIMS     = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input clk,
    input rst_n,

    output [       VICTIMS-1:0] free_vec,
    output [       VICTIMS-1:0] valid_vec,
    output [VICTIMS*LINE_W-1:0] line_flat,
    output [     VICTIMS*3-1:0] state_flat,
    output [       VICTIMS-1:0] data_vld_vec,

    input               alloc_valid,
    input  [ VIC_W-1:0] alloc_idx,
    input  [       1:0] alloc_kind,
    input  [LINE_W-1:0] alloc_line,
    input  [       2:0] alloc_state,
    input  [       5:0] alloc_txn,
    input               data_valid,
    input  [ VIC_W-1:0] data_idx,
    input  [     511:0] data,
    output              free_valid,
    output [ VIC_W-1:0] free_idx,

    input              snp_valid,
    input  [VIC_W-1:0] snp_idx,
    input              snp_op,
    output [    511:0] snp_data,

    output              req_valid,
    output [       2:0] req_op,
    output [       5:0] req_txn,
    output [LINE_W-1:0] req_line,
    input               req_sent,
    input               req_blocked,
    output              dat_valid,
    output [       5:0] dat_txn,
    output [LINE_W-1:0] dat_line,
    output [       2:0] dat_state,
    output              dat_beat,
    output [     255:0] dat_data,
    input               dat_sent,
    input               rsp_valid,
    input               rsp_op,
    input  [       5:0] rsp_txn,
    input  [LINE_W-1:0] rsp_line,

    output              err_valid,
    output [       3:0] err_type,
    output [LINE_W-1:0] err_line,
    output [       3:0] busy_count
);



  // ==========================================================================
  // Kinds, phases and sizes
  // ==========================================================================
  localparam [1:0] KIND_EVICT = 2'd0;
  localparam [1:0] KIND_RESERVE = 2'd1;
  localparam [1:0] KIND_CLEANDATA = 2'd2;

  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_HOLD = 3'd0;
  localparam [PHASE_W-1:0] PH_REQ = 3'd1;
  localparam [PHASE_W-1:0] PH_WAIT = 3'd2;
  localparam [PHASE_W-1:0] PH_DAT = 3'd3;
  localparam [PHASE_W-1:0] PH_FREE = 3'd4;

  localparam BEAT_W = `JL2_BEAT_BITS;
  localparam LINE_BITS = `JL2_LINE_BITS;
  localparam [31:0] COUNT_WIDE = VICTIMS;
  localparam [5:0] TXN_LIMIT = COUNT_WIDE[5:0];

  // ==========================================================================
  // State helpers
  // ==========================================================================
  function automatic is_dirty;
    input [2:0] state;
    begin
      is_dirty = (state == `JL2_ST_O) || (state == `JL2_ST_M);
    end
  endfunction

  // ==========================================================================
  // Entry registers
  // ==========================================================================
  reg [VICTIMS-1:0] busy_reg;
  reg [VICTIMS-1:0] busy_next;
  reg [PHASE_W-1:0] phase_reg         [0:VICTIMS-1];
  reg [PHASE_W-1:0] phase_next        [0:VICTIMS-1];
  reg [        1:0] kind_reg          [0:VICTIMS-1];
  reg [        1:0] kind_next         [0:VICTIMS-1];
  reg [        2:0] state_reg         [0:VICTIMS-1];
  reg [        2:0] state_next        [0:VICTIMS-1];
  reg [VICTIMS-1:0] data_vld_reg;
  reg [VICTIMS-1:0] data_vld_next;
  reg [VICTIMS-1:0] beat_reg;
  reg [VICTIMS-1:0] beat_next;

  // Payload
  reg [ LINE_W-1:0] line_reg          [0:VICTIMS-1];
  reg [        5:0] txn_reg           [0:VICTIMS-1];

  // ==========================================================================
  // Candidates
  // ==========================================================================
  reg               req_cand_vld_reg;
  reg               req_cand_vld_next;
  reg [  VIC_W-1:0] req_cand_reg;
  reg [  VIC_W-1:0] req_cand_next;
  reg               dat_cand_vld_reg;
  reg               dat_cand_vld_next;
  reg [  VIC_W-1:0] dat_cand_reg;
  reg [  VIC_W-1:0] dat_cand_next;
  reg               free_vld_reg;
  reg [  VIC_W-1:0] free_idx_reg;

  reg [VICTIMS-1:0] req_pend;
  reg [VICTIMS-1:0] dat_pend;
  reg [VICTIMS-1:0] free_pend;
  reg [VICTIMS-1:0] visible;

  // A line moved out by INVAL or an eviction right after its CLEAN must not
  // start a new transaction before the CLEAN Writeback data has left.
  reg [VICTIMS-1:0] line_busy;

  always @* begin : line_order
    integer i;
    integer j;

    for (i = 0; i < VICTIMS; i = i + 1) begin
      line_busy[i] = 1'b0;
      for (j = 0; j < VICTIMS; j = j + 1) begin
        if ((j != i) && busy_reg[j] && (kind_reg[j] == KIND_CLEANDATA) &&
            (phase_reg[j] != PH_FREE) && (line_reg[j] == line_reg[i]))
          line_busy[i] = 1'b1;
      end
    end
  end

  always @* begin : entry_flags
    integer i;

    for (i = 0; i < VICTIMS; i = i + 1) begin
      visible[i] = busy_reg[i] && (kind_reg[i] == KIND_EVICT) && (phase_reg[i] != PH_FREE);
      req_pend[i] = busy_reg[i] && (phase_reg[i] == PH_REQ) && data_vld_reg[i] &&
          (state_reg[i] != `JL2_ST_I) && !line_busy[i];
      dat_pend[i] = busy_reg[i] && (phase_reg[i] == PH_DAT) && data_vld_reg[i];
      free_pend[i] = busy_reg[i] && (phase_reg[i] == PH_FREE);
    end
  end

  // Free pulses, one per cycle, lowest index first
  wire free_pick_vld;
  wire [VIC_W-1:0] free_pick;

  jl2_low_pick #(
      .N(VICTIMS)
  ) u_free_pick (
      .pool(free_pend),
      .any (free_pick_vld),
      .idx (free_pick)
  );

  wire req_live = req_cand_vld_reg && req_pend[req_cand_reg];
  wire dat_live = dat_cand_vld_reg && dat_pend[dat_cand_reg];
  wire req_cand_dirty = is_dirty(state_reg[req_cand_reg]);
  wire req_taken = req_live && req_sent;
  wire dat_taken = dat_live && dat_sent;

  // ==========================================================================
  // WbAck check
  // ==========================================================================
  wire [VIC_W-1:0] rsp_idx = rsp_txn[VIC_W-1:0];
  wire rsp_in_range = rsp_txn[`JL2_TXN_VICTIM_BIT] &&
      ({1'b0, rsp_txn[`JL2_TXN_VICTIM_BIT-1:0]} < TXN_LIMIT);
  wire rsp_take = rsp_valid && rsp_in_range && (rsp_op == `JL2_SRSP_WBACK) && busy_reg[rsp_idx] &&
      (kind_reg[rsp_idx] == KIND_EVICT) && (phase_reg[rsp_idx] == PH_WAIT) &&
      (line_reg[rsp_idx] == rsp_line);
  wire rsp_bad = rsp_valid && !rsp_take;

  // ==========================================================================
  // Entry next state
  // ==========================================================================
  always @* begin : entry_next
    integer i;

    busy_next     = busy_reg;
    data_vld_next = data_vld_reg;
    beat_next     = beat_reg;
    for (i = 0; i < VICTIMS; i = i + 1) begin
      phase_next[i] = phase_reg[i];
      kind_next[i]  = kind_reg[i];
      state_next[i] = state_reg[i];

      // Snoop applied by the snoop engine
      if (snp_valid && (snp_idx == i[VIC_W-1:0]) && visible[i]) begin
        if (snp_op == `JL2_SNP_INV) state_next[i] = `JL2_ST_I;
        else if (is_dirty(state_reg[i])) state_next[i] = `JL2_ST_O;
        else if (state_reg[i] != `JL2_ST_I) state_next[i] = `JL2_ST_S;
      end

      case (phase_reg[i])
        // EvictClean or Writeback waiting for the link
        PH_REQ: begin
          if (req_taken && (req_cand_reg == i[VIC_W-1:0])) begin
            phase_next[i] = req_cand_dirty ? PH_WAIT : PH_FREE;
          end else if (state_next[i] == `JL2_ST_I) begin
            // Nothing left to say about a line a SnpInv took before the request left
            phase_next[i] = PH_FREE;
          end
        end

        PH_WAIT: begin
          if (rsp_take && (rsp_idx == i[VIC_W-1:0])) begin
            phase_next[i] = PH_DAT;
            beat_next[i]  = 1'b0;
          end
        end

        PH_DAT: begin
          if (dat_taken && (dat_cand_reg == i[VIC_W-1:0])) begin
            beat_next[i] = 1'b1;
            if (beat_reg[i]) phase_next[i] = PH_FREE;
          end
        end

        PH_FREE: begin
          if (free_pick_vld && (free_pick == i[VIC_W-1:0])) busy_next[i] = 1'b0;
        end

        default: ;
      endcase

      // Allocation at P3, data at P4
      if (alloc_valid && (alloc_idx == i[VIC_W-1:0])) begin
        busy_next[i]     = 1'b1;
        kind_next[i]     = alloc_kind;
        state_next[i]    = alloc_state;
        data_vld_next[i] = 1'b0;
        beat_next[i]     = 1'b0;
        case (alloc_kind)
          KIND_EVICT:     phase_next[i] = (alloc_state == `JL2_ST_I) ? PH_FREE : PH_REQ;
          KIND_CLEANDATA: phase_next[i] = PH_DAT;
          KIND_RESERVE:   phase_next[i] = PH_HOLD;
          default:        phase_next[i] = PH_FREE;
        endcase
      end
      if (data_valid && (data_idx == i[VIC_W-1:0])) data_vld_next[i] = 1'b1;
    end
  end

  always @(posedge clk) begin : entry_update
    integer i;

    if (!rst_n) begin
      busy_reg     <= {VICTIMS{1'b0}};
      data_vld_reg <= {VICTIMS{1'b0}};
      beat_reg     <= {VICTIMS{1'b0}};
      for (i = 0; i < VICTIMS; i = i + 1) begin
        phase_reg[i] <= PH_HOLD;
        kind_reg[i]  <= KIND_EVICT;
        state_reg[i] <= `JL2_ST_I;
      end
    end else begin
      busy_reg     <= busy_next;
      data_vld_reg <= data_vld_next;
      beat_reg     <= beat_next;
      for (i = 0; i < VICTIMS; i = i + 1) begin
        phase_reg[i] <= phase_next[i];
        kind_reg[i]  <= kind_next[i];
        state_reg[i] <= state_next[i];
      end
    end
  end

  always @(posedge clk) begin : payload_update
    integer i;

    for (i = 0; i < VICTIMS; i = i + 1) begin
      if (alloc_valid && (alloc_idx == i[VIC_W-1:0])) begin
        line_reg[i] <= alloc_line;
        txn_reg[i]  <= alloc_txn;
      end
    end
  end

  // ==========================================================================
  // Candidate selection
  // ==========================================================================
  wire [VICTIMS-1:0] one = {{(VICTIMS - 1) {1'b0}}, 1'b1};
  wire [VICTIMS-1:0] req_pool = req_pend & ~(req_live ? (one << req_cand_reg) : {VICTIMS{1'b0}});
  wire [VICTIMS-1:0] dat_pool = dat_pend & ~(dat_live ? (one << dat_cand_reg) : {VICTIMS{1'b0}});

  wire req_pool_any;
  wire dat_pool_any;
  wire [VIC_W-1:0] req_pool_pick;
  wire [VIC_W-1:0] dat_pool_pick;

  jl2_rr_pick #(
      .N(VICTIMS)
  ) u_req_pick (
      .pool(req_pool),
      .last(req_cand_reg),
      .any (req_pool_any),
      .idx (req_pool_pick)
  );

  jl2_rr_pick #(
      .N(VICTIMS)
  ) u_dat_pick (
      .pool(dat_pool),
      .last(dat_cand_reg),
      .any (dat_pool_any),
      .idx (dat_pool_pick)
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

    // Both beats of an entry go out before the next entry starts
    if (dat_live && !(dat_taken && beat_reg[dat_cand_reg])) begin
      dat_cand_vld_next = 1'b1;
      dat_cand_next     = dat_cand_reg;
    end else begin
      dat_cand_vld_next = dat_pool_any;
      dat_cand_next     = dat_pool_pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_cand_vld_reg <= 1'b0;
      req_cand_reg     <= {VIC_W{1'b0}};
      dat_cand_vld_reg <= 1'b0;
      dat_cand_reg     <= {VIC_W{1'b0}};
      free_vld_reg     <= 1'b0;
      free_idx_reg     <= {VIC_W{1'b0}};
    end else begin
      req_cand_vld_reg <= req_cand_vld_next;
      req_cand_reg     <= req_cand_next;
      dat_cand_vld_reg <= dat_cand_vld_next;
      dat_cand_reg     <= dat_cand_next;
      free_vld_reg     <= free_pick_vld;
      free_idx_reg     <= free_pick;
    end
  end

  // ==========================================================================
  // Line data tiles
  // ==========================================================================
  // A line is written whole into one row of both beat tiles, so back-to-back
  // victims need one write per tile per cycle.
  wire              copy_rd;
  wire              pull_rd;
  wire [ VIC_W-1:0] pull_idx;
  wire [ VIC_W-1:0] tile_rd_idx = copy_rd ? snp_idx : pull_idx;
  wire [BEAT_W-1:0] tile_rd_beat0;
  wire [BEAT_W-1:0] tile_rd_beat1;

  jl2_sram_1r1w #(
      .DEPTH(VICTIMS),
      .WIDTH(BEAT_W)
  ) u_beat0 (
      .clk    (clk),
      .rd_en  (copy_rd || pull_rd),
      .rd_addr(tile_rd_idx),
      .rd_data(tile_rd_beat0),
      .wr_en  (data_valid),
      .wr_addr(data_idx),
      .wr_data(data[0+:BEAT_W])
  );

  jl2_sram_1r1w #(
      .DEPTH(VICTIMS),
      .WIDTH(BEAT_W)
  ) u_beat1 (
      .clk    (clk),
      .rd_en  (copy_rd || pull_rd),
      .rd_addr(tile_rd_idx),
      .rd_data(tile_rd_beat1),
      .wr_en  (data_valid),
      .wr_addr(data_idx),
      .wr_data(data[BEAT_W+:BEAT_W])
  );

  // --------------------------------------------------------------------------
  // Read port: snoop copy over Writeback pull
  // --------------------------------------------------------------------------
  // The copy reads in the cycle its snoop changes the entry state. The pull
  // reads the next candidate a cycle ahead and retries when the copy wins.
  reg copy_rd_reg;
  reg fetch_vld_reg;
  reg [VIC_W-1:0] fetch_idx_reg;
  reg head_vld_reg;
  reg [VIC_W-1:0] head_idx_reg;
  reg [LINE_BITS-1:0] head_data_reg;
  reg [LINE_BITS-1:0] snp_data_reg;

  wire head_ahead_vld = fetch_vld_reg || head_vld_reg;
  wire [VIC_W-1:0] head_ahead_idx = fetch_vld_reg ? fetch_idx_reg : head_idx_reg;
  wire head_stale = data_valid && (data_idx == head_ahead_idx);
  wire                 pull_want = dat_cand_vld_next &&
      !(head_ahead_vld && !head_stale && (head_ahead_idx == dat_cand_next));

  assign copy_rd  = snp_valid && is_dirty(state_reg[snp_idx]);
  assign pull_rd  = pull_want && !copy_rd;
  assign pull_idx = dat_cand_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_rd_reg   <= 1'b0;
      fetch_vld_reg <= 1'b0;
      head_vld_reg  <= 1'b0;
    end else begin
      copy_rd_reg   <= copy_rd;
      fetch_vld_reg <= pull_rd;
      head_vld_reg  <= head_ahead_vld && !head_stale;
    end
  end

  always @(posedge clk) begin
    if (pull_rd) fetch_idx_reg <= pull_idx;
    if (fetch_vld_reg) begin
      head_idx_reg  <= fetch_idx_reg;
      head_data_reg <= {tile_rd_beat1, tile_rd_beat0};
    end
    if (copy_rd_reg) snp_data_reg <= {tile_rd_beat1, tile_rd_beat0};
  end

  wire              head_ready = head_vld_reg && (head_idx_reg == dat_cand_reg);

  // ==========================================================================
  // Errors
  // ==========================================================================
  reg               err_vld_reg;
  reg  [LINE_W-1:0] err_line_reg;

  always @(posedge clk) begin
    if (!rst_n) err_vld_reg <= 1'b0;
    else err_vld_reg <= rsp_bad;
  end

  always @(posedge clk) begin
    if (rsp_bad) err_line_reg <= rsp_line;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < VICTIMS; g = g + 1) begin : g_flat
      assign line_flat[g*LINE_W+:LINE_W] = line_reg[g];
      assign state_flat[g*3+:3] = state_reg[g];
    end
  endgenerate

  assign free_vec = ~busy_reg;
  assign valid_vec = visible;
  assign data_vld_vec = data_vld_reg;
  assign free_valid = free_vld_reg;
  assign free_idx = free_idx_reg;
  assign snp_data = snp_data_reg;

  assign req_valid = req_live;
  assign req_op = req_cand_dirty ? `JL2_REQ_WB : `JL2_REQ_EVC;
  assign req_txn = txn_reg[req_cand_reg];
  assign req_line = line_reg[req_cand_reg];

  assign dat_valid = dat_live && head_ready;
  assign dat_txn = txn_reg[dat_cand_reg];
  assign dat_line = line_reg[dat_cand_reg];
  assign dat_state = state_reg[dat_cand_reg];
  assign dat_beat = beat_reg[dat_cand_reg];
  assign dat_data = beat_reg[dat_cand_reg] ? head_data_reg[BEAT_W+:BEAT_W] :
      head_data_reg[0+:BEAT_W];

  assign err_valid = err_vld_reg;
  assign err_type = err_vld_reg ? `JL2_ERR_RSP_NOMATCH : `JL2_ERR_NONE;
  assign err_line = err_line_reg;

  reg [3:0] busy_comb;

  always @* begin : busy_sum
    integer i;

    busy_comb = 4'd0;
    for (i = 0; i < VICTIMS; i = i + 1) busy_comb = busy_comb + {3'd0, busy_reg[i]};
  end

  assign busy_count = busy_comb;

endmodule
