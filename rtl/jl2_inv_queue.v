// ============================================================================
// jl2_inv_queue.v : early-acknowledged invalidation queue with fence marks
// ============================================================================
`include "jl2_defs.vh"

module jl2_inv_queue #(
    parameter IQ_DEPTH    = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter IQD         = (IQ_DEPTH > 0) ? IQ_DEPTH : 1,
    parameter IQ_W        = (IQ_DEPTH > 1) ? $clog2(IQ_DEPTH) : 1
) (
    input clk,
    input rst_n,

    // push from the snoop lookup
    input               iq_push_valid,
    input  [LINE_W-1:0] iq_push_line,
    output              iq_full,

    // apply ops toward the pipe
    output              iq_apply_valid,
    output [  IQ_W-1:0] iq_apply_idx,
    output [LINE_W-1:0] iq_apply_line,
    output              iq_apply_urgent,
    input               iq_apply_grant,
    input               iq_apply_done_valid,
    input  [  IQ_W-1:0] iq_apply_done_idx,
    input               iq_drop_valid,
    input  [LINE_W-1:0] iq_drop_line,

    // queued lines, for send-time and lookup checks
    output [       IQD-1:0] iq_valid_vec,
    output [IQD*LINE_W-1:0] iq_line_flat,

    // fence and message wait
    input        iq_mark,
    input        fence_wait,
    output       iq_marked_pending,
    input        msg_wait,
    output [3:0] count
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam ENABLED = (IQ_DEPTH > 0);
  localparam AGE_W = 7;
  localparam [AGE_W-1:0] AGE_LIMIT = `JL2_IQ_AGE_LIMIT;

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  // An entry is busy while it holds a slot and valid while its line is queued.
  // An entry dropped while its apply op is in flight keeps its slot until the
  // done pulse, so a late done never frees a reused slot.
  reg  [       IQD-1:0] busy_reg;
  reg  [       IQD-1:0] busy_next;
  reg  [       IQD-1:0] valid_reg;
  reg  [       IQD-1:0] valid_next;
  reg  [       IQD-1:0] fly_reg;
  reg  [       IQD-1:0] fly_next;
  reg  [       IQD-1:0] mark_reg;
  reg  [       IQD-1:0] mark_next;
  reg  [IQD*LINE_W-1:0] line_reg;
  reg  [IQD*LINE_W-1:0] line_next;
  reg  [ IQD*AGE_W-1:0] age_reg;
  reg  [ IQD*AGE_W-1:0] age_next;
  // older_reg[i*IQD+j] is set when entry i was pushed before entry j
  reg  [   IQD*IQD-1:0] older_reg;
  reg  [   IQD*IQD-1:0] older_next;

  // --------------------------------------------------------------------------
  // Free slot and oldest candidate
  // --------------------------------------------------------------------------
  reg  [       IQD-1:0] push_onehot;
  reg  [       IQD-1:0] apply_cand;
  reg  [       IQD-1:0] apply_onehot;
  reg  [      IQ_W-1:0] apply_idx;
  reg  [    LINE_W-1:0] apply_line;
  reg  [       IQD-1:0] aged_vec;
  reg  [       IQD-1:0] drop_match;
  reg  [           3:0] busy_count;
  reg                   found;

  wire                  all_busy = &busy_reg;
  wire                  push_fire = ENABLED && iq_push_valid && !all_busy;
  wire                  apply_fire = iq_apply_valid && iq_apply_grant;

  always @* begin : select
    integer i;
    integer j;
    push_onehot = {IQD{1'b0}};
    found = 1'b0;
    for (i = 0; i < IQD; i = i + 1) begin
      if (!busy_reg[i] && !found) begin
        push_onehot[i] = 1'b1;
        found = 1'b1;
      end
    end

    apply_cand = valid_reg & ~fly_reg;
    for (i = 0; i < IQD; i = i + 1) begin
      apply_onehot[i] = apply_cand[i];
      for (j = 0; j < IQD; j = j + 1) begin
        if (apply_cand[j] && older_reg[j*IQD+i]) apply_onehot[i] = 1'b0;
      end
    end

    apply_idx  = {IQ_W{1'b0}};
    apply_line = {LINE_W{1'b0}};
    for (i = 0; i < IQD; i = i + 1) begin
      if (apply_onehot[i]) begin
        apply_idx  = apply_idx | i[IQ_W-1:0];
        apply_line = apply_line | line_reg[i*LINE_W+:LINE_W];
      end
    end

    busy_count = 4'd0;
    for (i = 0; i < IQD; i = i + 1) begin
      aged_vec[i] = valid_reg[i] && age_reg[i*AGE_W+AGE_W-1];
      drop_match[i] = iq_drop_valid && valid_reg[i] && (line_reg[i*LINE_W+:LINE_W] == iq_drop_line);
      busy_count = busy_count + {3'd0, busy_reg[i]};
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  always @* begin : entry_next
    integer i;
    integer j;
    busy_next  = busy_reg;
    valid_next = valid_reg;
    fly_next   = fly_reg;
    mark_next  = mark_reg;
    line_next  = line_reg;
    age_next   = age_reg;
    older_next = older_reg;

    // a new entry is younger than every other
    for (i = 0; i < IQD; i = i + 1) begin
      for (j = 0; j < IQD; j = j + 1) begin
        if (push_fire && push_onehot[i]) begin
          older_next[i*IQD+j] = 1'b0;
          if (j != i) older_next[j*IQD+i] = 1'b1;
        end
      end
    end

    // ageing, saturating at the limit
    for (i = 0; i < IQD; i = i + 1) begin
      if (valid_reg[i] && (age_reg[i*AGE_W+:AGE_W] != AGE_LIMIT))
        age_next[i*AGE_W+:AGE_W] = age_reg[i*AGE_W+:AGE_W] + 1'b1;
    end

    // fence mark
    if (iq_mark) mark_next = mark_reg | valid_reg;

    // apply granted
    if (apply_fire) fly_next = fly_next | apply_onehot;

    // drop on install or silent eviction
    for (i = 0; i < IQD; i = i + 1) begin
      if (drop_match[i]) begin
        valid_next[i] = 1'b0;
        mark_next[i]  = 1'b0;
        if (!fly_reg[i] && !(apply_fire && apply_onehot[i])) busy_next[i] = 1'b0;
      end
    end

    // apply done
    for (i = 0; i < IQD; i = i + 1) begin
      if (iq_apply_done_valid && (iq_apply_done_idx == i[IQ_W-1:0])) begin
        busy_next[i]  = 1'b0;
        valid_next[i] = 1'b0;
        fly_next[i]   = 1'b0;
        mark_next[i]  = 1'b0;
      end
    end

    // push into the lowest free slot
    for (i = 0; i < IQD; i = i + 1) begin
      if (push_fire && push_onehot[i]) begin
        busy_next[i]                = 1'b1;
        valid_next[i]               = 1'b1;
        fly_next[i]                 = 1'b0;
        mark_next[i]                = iq_mark;
        line_next[i*LINE_W+:LINE_W] = iq_push_line;
        age_next[i*AGE_W+:AGE_W]    = {AGE_W{1'b0}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= {IQD{1'b0}};
      valid_reg <= {IQD{1'b0}};
      fly_reg   <= {IQD{1'b0}};
      mark_reg  <= {IQD{1'b0}};
      age_reg   <= {IQD * AGE_W{1'b0}};
      older_reg <= {IQD * IQD{1'b0}};
    end else begin
      busy_reg  <= ENABLED ? busy_next : {IQD{1'b0}};
      valid_reg <= ENABLED ? valid_next : {IQD{1'b0}};
      fly_reg   <= ENABLED ? fly_next : {IQD{1'b0}};
      mark_reg  <= ENABLED ? mark_next : {IQD{1'b0}};
      age_reg   <= age_next;
      older_reg <= older_next;
    end
  end

  always @(posedge clk) begin
    line_reg <= line_next;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire marked_pending = |(valid_reg & mark_reg);
  wire fence_urgent = fence_wait && marked_pending;

  assign iq_full = !ENABLED || all_busy;
  assign iq_apply_valid = |apply_onehot;
  assign iq_apply_idx = apply_idx;
  assign iq_apply_line = apply_line;
  assign iq_apply_urgent = ENABLED && (all_busy || fence_urgent || msg_wait || (|aged_vec));
  assign iq_valid_vec = valid_reg;
  assign iq_line_flat = line_reg;
  assign iq_marked_pending = marked_pending;
  assign count = busy_count;

endmodule
