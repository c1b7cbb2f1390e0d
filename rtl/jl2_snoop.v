// ============================================================================
// jl2_snoop.v : snoop queue, snoop tag lookup and data slots
// ============================================================================
`include "jl2_defs.vh"

module jl2_snoop #(
    parameter CAPACITY    = 262144,
    parameter WAYS        = 8,
    parameter IQ_DEPTH    = 8,
    parameter VICTIMS     = 8,
    parameter SNOOP_DEPTH = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter SETS        = CAPACITY / (64 * WAYS),
    parameter SET_W       = (SETS > 1) ? $clog2(SETS) : 1,
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter TAG_W       = LINE_W - SET_W,
    parameter ENTRY_W     = TAG_W + 3,
    parameter ROW_W       = WAYS * ENTRY_W,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    parameter SQ_W        = (SNOOP_DEPTH > 1) ? $clog2(SNOOP_DEPTH) : 1,
    parameter IQD         = (IQ_DEPTH > 0) ? IQ_DEPTH : 1
) (
    input clk,
    input rst_n,

    // inbound snoops from the fabric interface
    input              snp_in_valid,
    input              snp_in_op,
    input [       7:0] snp_in_txn,
    input [LINE_W-1:0] snp_in_line,

    // snoop tag copy
    output             tag_snp_rd_en,
    output [SET_W-1:0] tag_snp_rd_set,
    input  [ROW_W-1:0] tag_snp_rd_row,
    input              tag_wr_en,
    input  [SET_W-1:0] tag_wr_set,
    input  [ROW_W-1:0] tag_wr_row,

    // victim buffer
    input  [       VICTIMS-1:0] vb_valid_vec,
    input  [VICTIMS*LINE_W-1:0] vb_line_flat,
    input  [     VICTIMS*3-1:0] vb_state_flat,
    input  [       VICTIMS-1:0] vb_data_vld_vec,
    output                      vb_snp_valid,
    output [         VIC_W-1:0] vb_snp_idx,
    output                      vb_snp_op,
    input  [             511:0] vb_snp_data,

    // invalidation queue
    input  [       IQD-1:0] iq_valid_vec,
    input  [IQD*LINE_W-1:0] iq_line_flat,
    input                   iq_full,
    output                  iq_push_valid,
    output [    LINE_W-1:0] iq_push_line,

    // snoop ops through the pipe
    output              snp_op_valid,
    output [LINE_W-1:0] snp_op_line,
    output              snp_op_kind,
    output [  SQ_W-1:0] snp_op_entry,
    input               snp_op_grant,
    input               snp_done_valid,
    input  [  SQ_W-1:0] snp_done_entry,
    input  [       2:0] snp_done_state,
    input               snp_done_data,
    input               snp_done_dirty,
    input               snp_done_redo,
    input               snp_data_valid,
    input  [  SQ_W-1:0] snp_data_entry,
    input  [     511:0] snp_data,

    // SnpResp and snoop data toward the fabric interface
    output              snp_rsp_valid,
    output [       7:0] snp_rsp_txn,
    output [LINE_W-1:0] snp_rsp_line,
    output [       2:0] snp_rsp_state,
    output              snp_rsp_data,
    output              snp_rsp_dirty,
    input               snp_rsp_sent,
    output              snp_dat_valid,
    output [       7:0] snp_dat_txn,
    output [LINE_W-1:0] snp_dat_line,
    output [       2:0] snp_dat_state,
    output              snp_dat_beat,
    output [     255:0] snp_dat_data,
    input               snp_dat_sent,
    output [       1:0] snp_crd_return,

    // status
    output [3:0] snp_busy_count
);


  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam SD = SNOOP_DEPTH;
  localparam LINE_BITS = `JL2_LINE_BITS;
  localparam BEAT_BITS = `JL2_BEAT_BITS;

  localparam [2:0] E_FREE = 3'd0;
  localparam [2:0] E_LOOK = 3'd1;  // waits for the lookup
  localparam [2:0] E_LKUP = 3'd2;  // tag read issued, compare next cycle
  localparam [2:0] E_OPREQ = 3'd3;  // waits for a pipe grant
  localparam [2:0] E_OPFLY = 3'd4;  // snoop op in the pipe
  localparam [2:0] E_ANSWER = 3'd5;  // response and data pending

  // --------------------------------------------------------------------------
  // Oldest of a candidate set
  // --------------------------------------------------------------------------
  // older[i*SD+j] is set when entry i arrived before entry j
  function [SD-1:0] oldest;
    input [SD-1:0] cand;
    input [SD*SD-1:0] older;
    integer a;
    integer b;
    begin
      for (a = 0; a < SD; a = a + 1) begin
        oldest[a] = cand[a];
        for (b = 0; b < SD; b = b + 1) begin
          if (cand[b] && older[b*SD+a]) oldest[a] = 1'b0;
        end
      end
    end
  endfunction

  function [SQ_W-1:0] encode;
    input [SD-1:0] onehot;
    integer a;
    begin
      encode = {SQ_W{1'b0}};
      for (a = 0; a < SD; a = a + 1) begin
        if (onehot[a]) encode = encode | a[SQ_W-1:0];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  reg [     SD*3-1:0] ent_state_reg;
  reg [     SD*3-1:0] ent_state_next;
  reg [       SD-1:0] ent_op_reg;
  reg [       SD-1:0] ent_op_next;
  reg [     SD*8-1:0] ent_txn_reg;
  reg [     SD*8-1:0] ent_txn_next;
  reg [SD*LINE_W-1:0] ent_line_reg;
  reg [SD*LINE_W-1:0] ent_line_next;
  reg [       SD-1:0] rsp_pend_reg;
  reg [       SD-1:0] rsp_pend_next;
  reg [     SD*3-1:0] rsp_state_reg;
  reg [     SD*3-1:0] rsp_state_next;
  reg [       SD-1:0] rsp_data_reg;
  reg [       SD-1:0] rsp_data_next;
  reg [       SD-1:0] rsp_dirty_reg;
  reg [       SD-1:0] rsp_dirty_next;
  reg [       SD-1:0] dat_need_reg;
  reg [       SD-1:0] dat_need_next;
  reg [       SD-1:0] dat_have_reg;
  reg [       SD-1:0] dat_have_next;
  reg [       SD-1:0] dat_beat_reg;
  reg [       SD-1:0] dat_beat_next;
  reg [    SD*SD-1:0] older_reg;
  reg [    SD*SD-1:0] older_next;

  reg [       SD-1:0] is_free;
  reg [       SD-1:0] is_look;
  reg [       SD-1:0] is_opreq;
  reg [       SD-1:0] is_answer;
  reg [          3:0] busy_count;

  always @* begin : entry_decode
    integer i;
    busy_count = 4'd0;
    for (i = 0; i < SD; i = i + 1) begin
      is_free[i]   = (ent_state_reg[i*3+:3] == E_FREE);
      is_look[i]   = (ent_state_reg[i*3+:3] == E_LOOK);
      is_opreq[i]  = (ent_state_reg[i*3+:3] == E_OPREQ);
      is_answer[i] = (ent_state_reg[i*3+:3] == E_ANSWER);
      busy_count   = busy_count + {3'd0, !is_free[i]};
    end
  end

  // --------------------------------------------------------------------------
  // Arrival into the lowest free entry
  // --------------------------------------------------------------------------
  reg [SD-1:0] alloc_onehot;
  reg          alloc_found;

  always @* begin : alloc_pick
    integer i;
    alloc_onehot = {SD{1'b0}};
    alloc_found  = 1'b0;
    for (i = 0; i < SD; i = i + 1) begin
      if (is_free[i] && !alloc_found) begin
        alloc_onehot[i] = 1'b1;
        alloc_found     = 1'b1;
      end
    end
  end

  // Credits keep a free entry for every accepted snoop.
  wire              alloc_fire = snp_in_valid && alloc_found;
  wire [  SQ_W-1:0] alloc_idx = encode(alloc_onehot);

  // --------------------------------------------------------------------------
  // Lookup stage L0: select and read the snoop tags
  // --------------------------------------------------------------------------
  // A retried or redone entry goes first. A new arrival with nothing older
  // waiting is looked up in its arrival cycle.
  wire [    SD-1:0] look_onehot = oldest(is_look, older_reg);
  wire              look_from_queue = |is_look;
  wire              look_bypass = !look_from_queue && alloc_fire;
  wire              l0_fire = look_from_queue || look_bypass;
  wire [  SQ_W-1:0] l0_entry = look_bypass ? alloc_idx : encode(look_onehot);

  reg  [LINE_W-1:0] l0_line;
  reg               l0_op;

  always @* begin : l0_mux
    integer i;
    l0_line = {LINE_W{1'b0}};
    l0_op   = 1'b0;
    for (i = 0; i < SD; i = i + 1) begin
      if (look_onehot[i]) begin
        l0_line = l0_line | ent_line_reg[i*LINE_W+:LINE_W];
        l0_op   = l0_op | ent_op_reg[i];
      end
    end
    if (look_bypass) begin
      l0_line = snp_in_line;
      l0_op   = snp_in_op;
    end
  end

  wire [SET_W-1:0] l0_set = l0_line[SET_W-1:0];

  assign tag_snp_rd_en  = l0_fire;
  assign tag_snp_rd_set = l0_set;

  // --------------------------------------------------------------------------
  // Lookup stage L1
  // --------------------------------------------------------------------------
  wire            l1_valid;
  wire [SQ_W-1:0] l1_entry;
  wire            l1_retry;
  wire            l1_need_op;
  wire            l1_answer;
  wire [     2:0] l1_rsp_state;
  wire            l1_rsp_data;
  wire            l1_vb_copy;

  jl2_snoop_lookup #(
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .IQ_DEPTH   (IQ_DEPTH),
      .VICTIMS    (VICTIMS),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .l0_fire        (l0_fire),
      .l0_entry       (l0_entry),
      .l0_line        (l0_line),
      .l0_op          (l0_op),
      .tag_snp_rd_row (tag_snp_rd_row),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_row     (tag_wr_row),
      .vb_valid_vec   (vb_valid_vec),
      .vb_line_flat   (vb_line_flat),
      .vb_state_flat  (vb_state_flat),
      .vb_data_vld_vec(vb_data_vld_vec),
      .vb_snp_valid   (vb_snp_valid),
      .vb_snp_idx     (vb_snp_idx),
      .vb_snp_op      (vb_snp_op),
      .iq_valid_vec   (iq_valid_vec),
      .iq_line_flat   (iq_line_flat),
      .iq_full        (iq_full),
      .iq_push_valid  (iq_push_valid),
      .iq_push_line   (iq_push_line),
      .result_valid   (l1_valid),
      .result_entry   (l1_entry),
      .result_retry   (l1_retry),
      .result_need_op (l1_need_op),
      .result_answer  (l1_answer),
      .result_state   (l1_rsp_state),
      .result_data    (l1_rsp_data),
      .result_copy    (l1_vb_copy)
  );

  // --------------------------------------------------------------------------
  // Victim copy
  // --------------------------------------------------------------------------
  // The victim buffer returns the line from its own register two cycles
  // after the lookup applied the snoop.
  reg            copy_rd_vld_reg;
  reg [SQ_W-1:0] copy_rd_entry_reg;
  reg            copy_wr_vld_reg;
  reg [SQ_W-1:0] copy_wr_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_rd_vld_reg <= 1'b0;
      copy_wr_vld_reg <= 1'b0;
    end else begin
      copy_rd_vld_reg <= l1_vb_copy;
      copy_wr_vld_reg <= copy_rd_vld_reg;
    end
  end

  always @(posedge clk) begin
    if (l1_vb_copy) copy_rd_entry_reg <= l1_entry;
    if (copy_rd_vld_reg) copy_wr_entry_reg <= copy_rd_entry_reg;
  end

  wire              copy_wr_vld = copy_wr_vld_reg;
  wire [  SQ_W-1:0] copy_wr_entry = copy_wr_entry_reg;

  // --------------------------------------------------------------------------
  // Snoop op offer
  // --------------------------------------------------------------------------
  wire [    SD-1:0] op_onehot = oldest(is_opreq, older_reg);
  reg  [LINE_W-1:0] op_line;
  reg               op_kind;

  always @* begin : op_mux
    integer i;
    op_line = {LINE_W{1'b0}};
    op_kind = 1'b0;
    for (i = 0; i < SD; i = i + 1) begin
      if (op_onehot[i]) begin
        op_line = op_line | ent_line_reg[i*LINE_W+:LINE_W];
        op_kind = op_kind | ent_op_reg[i];
      end
    end
  end

  wire op_fire = snp_op_valid && snp_op_grant;

  assign snp_op_valid = |is_opreq;
  assign snp_op_line  = op_line;
  assign snp_op_kind  = op_kind;
  assign snp_op_entry = encode(op_onehot);

  // --------------------------------------------------------------------------
  // Data head
  // --------------------------------------------------------------------------
  // The oldest line in a slot is read into the head while its SnpResp may
  // still wait, which hides the tile read behind the response.
  reg fetch_vld_reg;
  reg [SQ_W-1:0] fetch_entry_reg;
  reg fetch_copy_reg;
  reg head_vld_reg;
  reg [SQ_W-1:0] head_entry_reg;
  reg [LINE_BITS-1:0] head_data_reg;
  reg [SD-1:0] slot_copy_reg;
  reg [SD-1:0] slot_copy_next;
  wire [LINE_BITS-1:0] op_tile_rd_data;
  wire [LINE_BITS-1:0] copy_tile_rd_data;

  wire [SD-1:0] one = {{(SD - 1) {1'b0}}, 1'b1};
  wire [SD-1:0] head_onehot = head_vld_reg ? (one << head_entry_reg) : {SD{1'b0}};
  wire head_done = snp_dat_sent && snp_dat_beat;
  wire [SD-1:0] fetch_onehot = oldest(
      is_answer & dat_need_reg & dat_have_reg & ~head_onehot, older_reg
  );
  wire fetch_go = (|fetch_onehot) && !fetch_vld_reg && (!head_vld_reg || head_done);
  wire [SQ_W-1:0] fetch_entry = encode(fetch_onehot);
  wire fetch_copy = |(fetch_onehot & slot_copy_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_vld_reg <= 1'b0;
      head_vld_reg  <= 1'b0;
    end else begin
      fetch_vld_reg <= fetch_go;
      if (fetch_vld_reg) head_vld_reg <= 1'b1;
      else if (head_done) head_vld_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fetch_go) begin
      fetch_entry_reg <= fetch_entry;
      fetch_copy_reg  <= fetch_copy;
    end
    if (fetch_vld_reg) begin
      head_entry_reg <= fetch_entry_reg;
      head_data_reg  <= fetch_copy_reg ? copy_tile_rd_data : op_tile_rd_data;
    end
  end

  // --------------------------------------------------------------------------
  // Response and data candidates
  // --------------------------------------------------------------------------
  // Data beats wait for their own SnpResp, so the home always sees the
  // response first.
  wire [SD-1:0] rsp_onehot = oldest(is_answer & rsp_pend_reg, older_reg);
  wire [SD-1:0] dat_onehot = head_onehot & is_answer & ~rsp_pend_reg & dat_need_reg & dat_have_reg;

  reg [7:0] rsp_txn;
  reg [LINE_W-1:0] rsp_line;
  reg [2:0] rsp_state;
  reg rsp_data;
  reg rsp_dirty;
  reg [7:0] dat_txn;
  reg [LINE_W-1:0] dat_line;
  reg dat_beat;
  reg dat_frees;
  reg rsp_frees;

  always @* begin : answer_mux
    integer i;
    rsp_txn   = 8'd0;
    rsp_line  = {LINE_W{1'b0}};
    rsp_state = 3'd0;
    rsp_data  = 1'b0;
    rsp_dirty = 1'b0;
    rsp_frees = 1'b0;
    dat_txn   = 8'd0;
    dat_line  = {LINE_W{1'b0}};
    dat_beat  = 1'b0;
    dat_frees = 1'b0;
    for (i = 0; i < SD; i = i + 1) begin
      if (rsp_onehot[i]) begin
        rsp_txn   = rsp_txn | ent_txn_reg[i*8+:8];
        rsp_line  = rsp_line | ent_line_reg[i*LINE_W+:LINE_W];
        rsp_state = rsp_state | rsp_state_reg[i*3+:3];
        rsp_data  = rsp_data | rsp_data_reg[i];
        rsp_dirty = rsp_dirty | rsp_dirty_reg[i];
        rsp_frees = rsp_frees | !dat_need_reg[i];
      end
      if (dat_onehot[i]) begin
        dat_txn   = dat_txn | ent_txn_reg[i*8+:8];
        dat_line  = dat_line | ent_line_reg[i*LINE_W+:LINE_W];
        dat_beat  = dat_beat | dat_beat_reg[i];
        dat_frees = dat_frees | dat_beat_reg[i];
      end
    end
  end

  wire rsp_fire = snp_rsp_valid && snp_rsp_sent;
  wire dat_fire = snp_dat_valid && snp_dat_sent;

  assign snp_rsp_valid = |rsp_onehot;
  assign snp_rsp_txn = rsp_txn;
  assign snp_rsp_line = rsp_line;
  assign snp_rsp_state = rsp_state;
  assign snp_rsp_data = rsp_data;
  assign snp_rsp_dirty = rsp_dirty;
  assign snp_dat_valid = |dat_onehot;
  assign snp_dat_txn = dat_txn;
  assign snp_dat_line = dat_line;
  assign snp_dat_state = `JL2_ST_I;
  assign snp_dat_beat = dat_beat;
  assign snp_dat_data  = dat_beat ? head_data_reg[BEAT_BITS+:BEAT_BITS] :
      head_data_reg[0+:BEAT_BITS];

  // --------------------------------------------------------------------------
  // Entry next state
  // --------------------------------------------------------------------------
  always @* begin : entry_next
    integer i;
    integer j;
    ent_state_next = ent_state_reg;
    ent_op_next    = ent_op_reg;
    ent_txn_next   = ent_txn_reg;
    ent_line_next  = ent_line_reg;
    rsp_pend_next  = rsp_pend_reg;
    rsp_state_next = rsp_state_reg;
    rsp_data_next  = rsp_data_reg;
    rsp_dirty_next = rsp_dirty_reg;
    dat_need_next  = dat_need_reg;
    dat_have_next  = dat_have_reg;
    dat_beat_next  = dat_beat_reg;
    older_next     = older_reg;

    // a new entry is younger than every other
    for (i = 0; i < SD; i = i + 1) begin
      for (j = 0; j < SD; j = j + 1) begin
        if (alloc_fire && alloc_onehot[i]) begin
          older_next[i*SD+j] = 1'b0;
          if (j != i) older_next[j*SD+i] = 1'b1;
        end
      end
    end

    for (i = 0; i < SD; i = i + 1) begin
      // arrival
      if (alloc_fire && alloc_onehot[i]) begin
        ent_state_next[i*3+:3]          = look_bypass ? E_LKUP : E_LOOK;
        ent_op_next[i]                  = snp_in_op;
        ent_txn_next[i*8+:8]            = snp_in_txn;
        ent_line_next[i*LINE_W+:LINE_W] = snp_in_line;
        rsp_pend_next[i]                = 1'b0;
        dat_need_next[i]                = 1'b0;
        dat_have_next[i]                = 1'b0;
        dat_beat_next[i]                = 1'b0;
      end

      // lookup issue from the queue
      if (look_from_queue && look_onehot[i]) ent_state_next[i*3+:3] = E_LKUP;

      // lookup result
      if (l1_valid && (l1_entry == i[SQ_W-1:0])) begin
        if (l1_retry) begin
          ent_state_next[i*3+:3] = E_LOOK;
        end else if (l1_need_op) begin
          ent_state_next[i*3+:3] = E_OPREQ;
        end else if (l1_answer) begin
          ent_state_next[i*3+:3] = E_ANSWER;
          rsp_pend_next[i]       = 1'b1;
          rsp_state_next[i*3+:3] = l1_rsp_state;
          rsp_data_next[i]       = l1_rsp_data;
          rsp_dirty_next[i]      = l1_rsp_data;
          dat_need_next[i]       = l1_rsp_data;
          dat_have_next[i]       = 1'b0;
          dat_beat_next[i]       = 1'b0;
        end
      end

      // snoop op granted
      if (op_fire && op_onehot[i]) ent_state_next[i*3+:3] = E_OPFLY;

      // snoop op at P3
      if (snp_done_valid && (snp_done_entry == i[SQ_W-1:0])) begin
        if (snp_done_redo) begin
          ent_state_next[i*3+:3] = E_LOOK;
        end else begin
          ent_state_next[i*3+:3] = E_ANSWER;
          rsp_pend_next[i]       = 1'b1;
          rsp_state_next[i*3+:3] = snp_done_state;
          rsp_data_next[i]       = snp_done_data;
          // Only O and M lines supply data, so snoop data is always dirty.
          rsp_dirty_next[i]      = snp_done_dirty || snp_done_data;
          dat_need_next[i]       = snp_done_data;
          dat_have_next[i]       = 1'b0;
          dat_beat_next[i]       = 1'b0;
        end
      end

      // snoop op data at P4, victim copy two cycles after the lookup
      if (snp_data_valid && (snp_data_entry == i[SQ_W-1:0])) dat_have_next[i] = 1'b1;
      if (copy_wr_vld && (copy_wr_entry == i[SQ_W-1:0])) dat_have_next[i] = 1'b1;

      // SnpResp sent
      if (rsp_fire && rsp_onehot[i]) begin
        rsp_pend_next[i] = 1'b0;
        if (!dat_need_reg[i]) ent_state_next[i*3+:3] = E_FREE;
      end

      // data beat sent
      if (dat_fire && dat_onehot[i]) begin
        dat_beat_next[i] = 1'b1;
        if (dat_beat_reg[i]) begin
          dat_need_next[i]       = 1'b0;
          ent_state_next[i*3+:3] = E_FREE;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [1:0] crd_return_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ent_state_reg  <= {SD * 3{1'b0}};
      rsp_pend_reg   <= {SD{1'b0}};
      dat_need_reg   <= {SD{1'b0}};
      dat_have_reg   <= {SD{1'b0}};
      dat_beat_reg   <= {SD{1'b0}};
      older_reg      <= {SD * SD{1'b0}};
      crd_return_reg <= 2'd0;
    end else begin
      ent_state_reg  <= ent_state_next;
      rsp_pend_reg   <= rsp_pend_next;
      dat_need_reg   <= dat_need_next;
      dat_have_reg   <= dat_have_next;
      dat_beat_reg   <= dat_beat_next;
      older_reg      <= older_next;
      crd_return_reg <= {1'b0, rsp_fire && rsp_frees} + {1'b0, dat_fire && dat_frees};
    end
  end

  always @(posedge clk) begin
    ent_op_reg    <= ent_op_next;
    ent_txn_reg   <= ent_txn_next;
    ent_line_reg  <= ent_line_next;
    rsp_state_reg <= rsp_state_next;
    rsp_data_reg  <= rsp_data_next;
    rsp_dirty_reg <= rsp_dirty_next;
  end

  // --------------------------------------------------------------------------
  // Data slots
  // --------------------------------------------------------------------------
  // Op data from P4 and victim copies can land in one cycle, so each writer
  // has its own tile and a flag per entry names the tile holding the line.
  jl2_sram_1r1w #(
      .DEPTH(SD),
      .WIDTH(LINE_BITS)
  ) u_op_slots (
      .clk    (clk),
      .rd_en  (fetch_go && !fetch_copy),
      .rd_addr(fetch_entry),
      .rd_data(op_tile_rd_data),
      .wr_en  (snp_data_valid),
      .wr_addr(snp_data_entry),
      .wr_data(snp_data)
  );

  jl2_sram_1r1w #(
      .DEPTH(SD),
      .WIDTH(LINE_BITS)
  ) u_copy_slots (
      .clk    (clk),
      .rd_en  (fetch_go && fetch_copy),
      .rd_addr(fetch_entry),
      .rd_data(copy_tile_rd_data),
      .wr_en  (copy_wr_vld),
      .wr_addr(copy_wr_entry),
      .wr_data(vb_snp_data)
  );

  always @* begin : slot_flag
    integer i;
    slot_copy_next = slot_copy_reg;
    for (i = 0; i < SD; i = i + 1) begin
      if (snp_data_valid && (snp_data_entry == i[SQ_W-1:0])) slot_copy_next[i] = 1'b0;
      if (copy_wr_vld && (copy_wr_entry == i[SQ_W-1:0])) slot_copy_next[i] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) slot_copy_reg <= {SD{1'b0}};
    else slot_copy_reg <= slot_copy_next;
  end

  assign snp_crd_return = crd_return_reg;
  assign snp_busy_count = busy_count;

endmodule
