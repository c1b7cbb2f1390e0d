// ============================================================================
// jl2_snoop_lookup.v : snoop tag, victim and queue compare
// ============================================================================
`include "jl2_defs.vh"

module jl2_snoop_lookup #(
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

    // L0 selection and tag read
    input              l0_fire,
    input [  SQ_W-1:0] l0_entry,
    input [LINE_W-1:0] l0_line,
    input              l0_op,
    input [ ROW_W-1:0] tag_snp_rd_row,
    input              tag_wr_en,
    input [ SET_W-1:0] tag_wr_set,
    input [ ROW_W-1:0] tag_wr_row,

    // victim buffer
    input  [       VICTIMS-1:0] vb_valid_vec,
    input  [VICTIMS*LINE_W-1:0] vb_line_flat,
    input  [     VICTIMS*3-1:0] vb_state_flat,
    input  [       VICTIMS-1:0] vb_data_vld_vec,
    output                      vb_snp_valid,
    output [         VIC_W-1:0] vb_snp_idx,
    output                      vb_snp_op,

    // invalidation queue
    input  [       IQD-1:0] iq_valid_vec,
    input  [IQD*LINE_W-1:0] iq_line_flat,
    input                   iq_full,
    output                  iq_push_valid,
    output [    LINE_W-1:0] iq_push_line,

    // L1 result for the entry looked up
    output            result_valid,
    output [SQ_W-1:0] result_entry,
    output            result_retry,
    output            result_need_op,
    output            result_answer,
    output [     2:0] result_state,
    output            result_data,
    output            result_copy
);

  localparam IQ_ENABLED = (IQ_DEPTH > 0);

  wire [ SET_W-1:0] l0_set = l0_line[SET_W-1:0];

  // --------------------------------------------------------------------------
  // L0 to L1 registers
  // --------------------------------------------------------------------------
  // The RAM returns the row as it was before a write in the read cycle, so
  // that write is captured here and replaces the row at L1.
  reg               l1_valid_reg;
  reg  [  SQ_W-1:0] l1_entry_reg;
  reg  [LINE_W-1:0] l1_line_reg;
  reg               l1_op_reg;
  reg               l1_fwd_reg;
  reg  [ ROW_W-1:0] l1_fwd_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_valid_reg <= 1'b0;
      l1_fwd_reg   <= 1'b0;
    end else begin
      l1_valid_reg <= l0_fire;
      l1_fwd_reg   <= l0_fire && tag_wr_en && (tag_wr_set == l0_set);
    end
  end

  always @(posedge clk) begin
    if (l0_fire) begin
      l1_entry_reg <= l0_entry;
      l1_line_reg  <= l0_line;
      l1_op_reg    <= l0_op;
    end
    if (tag_wr_en) l1_fwd_row_reg <= tag_wr_row;
  end

  // --------------------------------------------------------------------------
  // Lookup stage L1: compare tags, victims and queued lines
  // --------------------------------------------------------------------------
  // The tag view includes every write up to the previous cycle, as do the
  // registered victim and queue vectors, so a line that moves in this cycle
  // is seen in its old place only.
  wire [  ROW_W-1:0] l1_row = l1_fwd_reg ? l1_fwd_row_reg : tag_snp_rd_row;
  wire [  TAG_W-1:0] l1_tag = l1_line_reg[LINE_W-1:SET_W];

  reg  [        2:0] tag_state;
  reg                tag_hit;
  reg                iq_hit;
  reg  [VICTIMS-1:0] vb_match;
  reg                vb_hit;
  reg  [  VIC_W-1:0] vb_idx;
  reg  [        2:0] vb_state;
  reg                vb_ready;
  reg                vb_found;
  reg                wr_keeps_shared;

  always @* begin : l1_compare
    integer w;
    tag_state = `JL2_ST_I;
    tag_hit   = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      if ((l1_row[w*ENTRY_W+:3] != `JL2_ST_I) && (l1_row[w*ENTRY_W+3+:TAG_W] == l1_tag)) begin
        tag_state = tag_state | l1_row[w*ENTRY_W+:3];
        tag_hit   = 1'b1;
      end
    end

    wr_keeps_shared = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      if ((tag_wr_row[w*ENTRY_W+:3] == `JL2_ST_S) && (tag_wr_row[w*ENTRY_W+3+:TAG_W] == l1_tag))
        wr_keeps_shared = 1'b1;
    end

    iq_hit = 1'b0;
    for (w = 0; w < IQD; w = w + 1) begin
      if (IQ_ENABLED && iq_valid_vec[w] && (iq_line_flat[w*LINE_W+:LINE_W] == l1_line_reg))
        iq_hit = 1'b1;
    end

    for (w = 0; w < VICTIMS; w = w + 1) begin
      vb_match[w] = vb_valid_vec[w] && (vb_state_flat[w*3+:3] != `JL2_ST_I) &&
          (vb_line_flat[w*LINE_W+:LINE_W] == l1_line_reg);
    end
    vb_hit   = |vb_match;
    vb_idx   = {VIC_W{1'b0}};
    vb_state = `JL2_ST_I;
    vb_ready = 1'b0;
    vb_found = 1'b0;
    for (w = 0; w < VICTIMS; w = w + 1) begin
      if (vb_match[w] && !vb_found) begin
        vb_idx   = w[VIC_W-1:0];
        vb_state = vb_state_flat[w*3+:3];
        vb_ready = vb_data_vld_vec[w];
        vb_found = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // L1 decision
  // --------------------------------------------------------------------------
  wire       l1_inv = (l1_op_reg == `JL2_SNP_INV);
  wire       tag_shared = tag_hit && (tag_state == `JL2_ST_S);
  wire       vb_dirty = (vb_state == `JL2_ST_O) || (vb_state == `JL2_ST_M);
  wire       use_tags = !iq_hit && tag_hit;
  wire       use_vb = !iq_hit && !tag_hit && vb_hit;

  // An early acknowledge needs the line to stay in the tags through this
  // cycle. When the pipe moves it out right now (eviction to the victim
  // buffer), the lookup is retried and finds the line in its new place.
  wire       l1_early = use_tags && tag_shared && l1_inv && IQ_ENABLED && !iq_full;
  wire       l1_moving = tag_wr_en && (tag_wr_set == l1_line_reg[SET_W-1:0]) && !wr_keeps_shared;
  wire       l1_push = l1_valid_reg && l1_early && !l1_moving;
  wire       l1_need_op = l1_valid_reg && use_tags && !(tag_shared && !l1_inv) && !l1_early;
  wire       l1_vb_apply = l1_valid_reg && use_vb && vb_ready;
  wire       l1_retry = l1_valid_reg && ((use_vb && !vb_ready) || (l1_early && l1_moving));
  wire       l1_answer = l1_valid_reg && !l1_need_op && !l1_retry;

  reg  [2:0] l1_rsp_state;
  reg        l1_rsp_data;

  always @* begin
    l1_rsp_state = `JL2_ST_I;
    l1_rsp_data  = 1'b0;
    if (use_tags && tag_shared && !l1_inv) begin
      l1_rsp_state = `JL2_ST_S;
    end else if (use_vb) begin
      l1_rsp_data = vb_dirty;
      if (!l1_inv) l1_rsp_state = vb_dirty ? `JL2_ST_O : `JL2_ST_S;
    end
  end

  assign iq_push_valid  = l1_push;
  assign iq_push_line   = l1_line_reg;
  assign vb_snp_valid   = l1_vb_apply;
  assign vb_snp_idx     = vb_idx;
  assign vb_snp_op      = l1_op_reg;

  // A dirty victim line is copied into the data slot of the entry
  assign result_valid   = l1_valid_reg;
  assign result_entry   = l1_entry_reg;
  assign result_retry   = l1_retry;
  assign result_need_op = l1_need_op;
  assign result_answer  = l1_answer;
  assign result_state   = l1_rsp_state;
  assign result_data    = l1_rsp_data;
  assign result_copy    = l1_vb_apply && vb_dirty;

endmodule
