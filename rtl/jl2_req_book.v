// ============================================================================
// jl2_req_book.v : LR reservation, CLEAN pins and MSHR flags
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_book #(
    parameter WAYS        = 8,
    parameter SET_W       = 9,
    parameter MSHRS       = 16,
    parameter VICTIMS     = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter WAY_W       = (WAYS > 1) ? $clog2(WAYS) : 1,
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter MSHR_W      = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input clk,
    input rst_n,

    // P3 updates
    input              lr_set,
    input              lr_clear,
    input              lr_hold_set,
    input [LINE_W-1:0] line,
    input              alloc,
    input [MSHR_W-1:0] alloc_idx,
    input              alloc_clean,
    input              mark_error,
    input [MSHR_W-1:0] inst_idx,
    input              clean_data,
    input [ VIC_W-1:0] clean_vic,
    input [ WAY_W-1:0] clean_way,

    // retire and victim free
    input                     retire_valid,
    input [       MSHR_W-1:0] retire_idx,
    input                     vb_free_valid,
    input [        VIC_W-1:0] vb_free_idx,
    input [VICTIMS*SET_W-1:0] vb_set_flat,

    // LR reservation
    output              lr_valid,
    output [LINE_W-1:0] lr_line,
    output              lr_release,

    // flags and pins seen by a lookup
    input  [ MSHR_W-1:0] lookup_idx,
    input  [  SET_W-1:0] lookup_set,
    output               lookup_clean,
    output               lookup_error,
    output [  SET_W-1:0] retire_set,
    output               pin_free,
    output [  SET_W-1:0] pin_free_set,
    output [  MSHRS-1:0] clean_busy,
    output [VICTIMS-1:0] pin_valid,
    output [   WAYS-1:0] pin_ways
);

  // --------------------------------------------------------------------------
  // LR reservation
  // --------------------------------------------------------------------------
  reg              lr_valid_reg;
  reg              lr_hold_reg;
  reg [LINE_W-1:0] lr_line_reg;

  assign lr_valid   = lr_valid_reg;
  assign lr_line    = lr_line_reg;
  assign lr_release = lr_hold_reg && (lr_set || lr_clear);

  // The hold flag has no count. Each MSHR opened by an LR ends its own hold
  // after JL2_LR_HOLD_LIMIT cycles, and a late release finds no hold left.
  always @(posedge clk) begin
    if (!rst_n) begin
      lr_valid_reg <= 1'b0;
      lr_hold_reg  <= 1'b0;
    end else begin
      if (lr_set) begin
        lr_valid_reg <= 1'b1;
        lr_hold_reg  <= lr_hold_set;
      end else if (lr_clear) begin
        lr_valid_reg <= 1'b0;
        lr_hold_reg  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lr_set) begin
      lr_line_reg <= line;
    end
  end

  // --------------------------------------------------------------------------
  // Per-MSHR flags
  // --------------------------------------------------------------------------
  reg     [MSHRS-1:0] error_reg;
  reg     [MSHRS-1:0] clean_reg;
  // Writeback data of a CLEAN still names the MSHR after the entry retired
  reg     [MSHRS-1:0] clean_data_reg;
  reg     [VIC_W-1:0] clean_vic_reg  [0:MSHRS-1];
  reg     [SET_W-1:0] mshr_set_reg   [0:MSHRS-1];

  integer             m;
  integer             n;
  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg      <= {MSHRS{1'b0}};
      clean_reg      <= {MSHRS{1'b0}};
      clean_data_reg <= {MSHRS{1'b0}};
    end else begin
      for (m = 0; m < MSHRS; m = m + 1) begin
        if (vb_free_valid && (vb_free_idx == clean_vic_reg[m])) begin
          clean_data_reg[m] <= 1'b0;
        end
        if (clean_data && (inst_idx == m[MSHR_W-1:0])) begin
          clean_data_reg[m] <= 1'b1;
        end
        if (retire_valid && (retire_idx == m[MSHR_W-1:0])) begin
          error_reg[m] <= 1'b0;
        end
        if (mark_error && (inst_idx == m[MSHR_W-1:0])) begin
          error_reg[m] <= 1'b1;
        end
        if (alloc && (alloc_idx == m[MSHR_W-1:0])) begin
          error_reg[m] <= 1'b0;
          clean_reg[m] <= alloc_clean;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < MSHRS; n = n + 1) begin
      if (clean_data && (inst_idx == n[MSHR_W-1:0])) begin
        clean_vic_reg[n] <= clean_vic;
      end
      if (alloc && (alloc_idx == n[MSHR_W-1:0])) begin
        mshr_set_reg[n] <= line[SET_W-1:0];
      end
    end
  end

  assign lookup_clean = clean_reg[lookup_idx];
  assign lookup_error = error_reg[lookup_idx];
  assign retire_set   = mshr_set_reg[retire_idx];
  assign clean_busy   = clean_data_reg;

  // --------------------------------------------------------------------------
  // CLEAN pins
  // --------------------------------------------------------------------------
  // A CLEAN line stays pinned until its Writeback data leaves the victim slot,
  // because no other transaction for the line may open before that. The slot
  // stays busy while pinned, so its line in the victim buffer is the pinned
  // line and no copy is kept here.
  reg     [VICTIMS-1:0] pin_valid_reg;
  reg     [  WAY_W-1:0] pin_way_reg   [0:VICTIMS-1];

  integer               v;
  integer               w;
  integer               u;
  always @(posedge clk) begin
    if (!rst_n) begin
      pin_valid_reg <= {VICTIMS{1'b0}};
    end else begin
      for (v = 0; v < VICTIMS; v = v + 1) begin
        if (vb_free_valid && (vb_free_idx == v[VIC_W-1:0])) begin
          pin_valid_reg[v] <= 1'b0;
        end
        if (clean_data && (clean_vic == v[VIC_W-1:0])) begin
          pin_valid_reg[v] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < VICTIMS; w = w + 1) begin
      if (clean_data && (clean_vic == w[VIC_W-1:0])) begin
        pin_way_reg[w] <= clean_way;
      end
    end
  end

  // Pinned ways of the looked-up set
  reg [WAYS-1:0] pin_way_bits;

  always @(*) begin
    pin_way_bits = {WAYS{1'b0}};
    for (u = 0; u < VICTIMS; u = u + 1) begin
      if (pin_valid_reg[u] && (vb_set_flat[u*SET_W+:SET_W] == lookup_set)) begin
        pin_way_bits = pin_way_bits | ({{(WAYS - 1) {1'b0}}, 1'b1} << pin_way_reg[u]);
      end
    end
  end

  // A pin released by its victim slot frees a way of its set
  assign pin_free     = vb_free_valid && pin_valid_reg[vb_free_idx];
  assign pin_free_set = vb_set_flat[vb_free_idx*SET_W+:SET_W];

  assign pin_valid    = pin_valid_reg;
  assign pin_ways     = pin_way_bits;

endmodule
