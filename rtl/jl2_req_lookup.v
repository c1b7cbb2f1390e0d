// ============================================================================
// jl2_req_lookup.v : P2 lookups with forwarding from P3
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_lookup #(
    parameter WAYS        = 8,
    parameter SET_W       = 9,
    parameter MSHRS       = 16,
    parameter IQ_DEPTH    = 8,
    parameter VICTIMS     = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter WAY_W       = (WAYS > 1) ? $clog2(WAYS) : 1,
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter MSHR_W      = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    parameter IQ_W        = (IQ_DEPTH > 1) ? $clog2(IQ_DEPTH) : 1,
    parameter IQD         = (IQ_DEPTH > 1) ? IQ_DEPTH : 1
) (
    // op at P2
    input [LINE_W-1:0] line,
    input [  IQ_W-1:0] apply_idx,

    // op at P3
    input              p3_alloc,
    input [MSHR_W-1:0] p3_alloc_idx,
    input              p3_alloc_clean,
    input [ WAY_W-1:0] p3_alloc_way,
    input              p3_install,
    input              p3_mark_error,
    input [MSHR_W-1:0] p3_inst_idx,
    input              p3_vb_take,
    input              p3_vb_evict,
    input [ VIC_W-1:0] p3_vb_idx,
    input [LINE_W-1:0] p3_vb_line,
    input              p3_clean_data,
    input [ WAY_W-1:0] p3_clean_way,
    input [LINE_W-1:0] p3_line,
    input              p3_lr_set,
    input              p3_lr_clear,

    // MSHR file
    input              mshr_hit,
    input [MSHR_W-1:0] mshr_idx,
    input              mshr_drain,
    input [  WAYS-1:0] mshr_rsv_ways,
    input [ MSHRS-1:0] mshr_free_vec,
    input              retire_valid,
    input [MSHR_W-1:0] retire_idx,

    // flags, pins and reservation
    input               book_clean,
    input               book_error,
    input [  MSHRS-1:0] clean_busy,
    input [VICTIMS-1:0] pin_valid,
    input [   WAYS-1:0] pin_ways,
    input               lr_valid,
    input [ LINE_W-1:0] lr_line,

    // victim buffer and invalidation queue
    input [       VICTIMS-1:0] vb_free_vec,
    input [       VICTIMS-1:0] vb_valid_vec,
    input [VICTIMS*LINE_W-1:0] vb_line_flat,
    input [           IQD-1:0] iq_valid_vec,
    input [    IQD*LINE_W-1:0] iq_line_flat,
    input                      p3_iq_drop,
    input                      p3_silent,

    // results
    output                   lk_hit,
    output     [ MSHR_W-1:0] lk_idx,
    output                   lk_drain,
    output                   lk_clean,
    output                   lk_error,
    output                   lk_retiring,
    output reg [   WAYS-1:0] rsv_ways,
    output reg [  MSHRS-1:0] mshr_free,
    output reg [VICTIMS-1:0] vic_free,
    output reg               vb_hit,
    output reg [  VIC_W-1:0] vb_idx,
    output                   vb_moving,
    output                   iq_hit,
    output                   apply_live,
    output                   lr_valid_fwd,
    output     [ LINE_W-1:0] lr_line_fwd
);

  wire [SET_W-1:0] set = line[SET_W-1:0];
  wire [SET_W-1:0] p3_set = p3_line[SET_W-1:0];

  // --------------------------------------------------------------------------
  // MSHR line compare
  // --------------------------------------------------------------------------
  // The allocation made at P3 this cycle is not yet in the MSHR file
  wire alloc_fwd = p3_alloc && (p3_line == line);

  // An install at P3 this cycle opens the drain for an op right behind it
  wire inst_fwd = p3_install && (p3_inst_idx == mshr_idx);

  assign lk_hit      = mshr_hit || alloc_fwd;
  assign lk_idx      = alloc_fwd ? p3_alloc_idx : mshr_idx;
  assign lk_drain    = (mshr_drain || inst_fwd) && !alloc_fwd;
  assign lk_clean    = alloc_fwd ? p3_alloc_clean : book_clean;
  assign lk_error    = !alloc_fwd && (book_error || (p3_mark_error && (p3_inst_idx == mshr_idx)));
  assign lk_retiring = !alloc_fwd && retire_valid && (retire_idx == mshr_idx);

  // --------------------------------------------------------------------------
  // Free resources and reserved ways
  // --------------------------------------------------------------------------
  integer n;
  always @(*) begin
    rsv_ways  = mshr_rsv_ways | pin_ways;
    mshr_free = mshr_free_vec & ~clean_busy;
    vic_free  = vb_free_vec;
    for (n = 0; n < WAYS; n = n + 1) begin
      if (p3_alloc && (p3_set == set) && (p3_alloc_way == n[WAY_W-1:0])) begin
        rsv_ways[n] = 1'b1;
      end
      if (p3_clean_data && (p3_set == set) && (p3_clean_way == n[WAY_W-1:0])) begin
        rsv_ways[n] = 1'b1;
      end
    end
    for (n = 0; n < MSHRS; n = n + 1) begin
      if (p3_alloc && (p3_alloc_idx == n[MSHR_W-1:0])) begin
        mshr_free[n] = 1'b0;
      end
    end
    for (n = 0; n < VICTIMS; n = n + 1) begin
      if (p3_vb_take && (p3_vb_idx == n[VIC_W-1:0])) begin
        vic_free[n] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Victim buffer and invalidation queue compares
  // --------------------------------------------------------------------------
  // A pinned CLEAN slot holds its line in the victim buffer, so one compare
  // per slot serves both.
  integer c;
  always @(*) begin
    vb_hit = 1'b0;
    vb_idx = {VIC_W{1'b0}};
    for (c = 0; c < VICTIMS; c = c + 1) begin
      if ((vb_valid_vec[c] || pin_valid[c]) && (vb_line_flat[c*LINE_W+:LINE_W] == line)) begin
        vb_hit = 1'b1;
        vb_idx = c[VIC_W-1:0];
      end
    end
  end

  jl2_iq_match #(
      .LINE_W(LINE_W),
      .IQD   (IQD)
  ) u_iq_match (
      .line     (line),
      .valid_vec(iq_valid_vec),
      .line_flat(iq_line_flat),
      .hit      (iq_hit)
  );

  // An apply whose entry was dropped by a newer grant leaves the line alone.
  // Both lines a drop at P3 can name are compared before the queue compare
  // at P3 has chosen between them.
  wire [LINE_W-1:0] apply_entry_line = iq_line_flat[apply_idx*LINE_W+:LINE_W];
  wire dropped = p3_silent ? (p3_vb_line == line) : (p3_iq_drop && (p3_line == line));
  assign apply_live = iq_valid_vec[apply_idx] && (apply_entry_line == line) && !dropped;

  assign vb_moving = (p3_vb_evict && (p3_vb_line == line)) || (p3_clean_data && (p3_line == line));

  // --------------------------------------------------------------------------
  // LR reservation as the op at P3 leaves it
  // --------------------------------------------------------------------------
  assign lr_valid_fwd = p3_lr_set ? 1'b1 : p3_lr_clear ? 1'b0 : lr_valid;
  assign lr_line_fwd = p3_lr_set ? p3_line : lr_line;

endmodule
