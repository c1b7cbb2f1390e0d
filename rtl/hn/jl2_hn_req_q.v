// ============================================================================
// jl2_hn_req_q.v : request buffer, per-line order and wakeup
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_req_q #(
    parameter TRACKERS    = 32,
    parameter BINV        = 8,
    parameter REQ_DEPTH   = 15,
    parameter SLICE_BITS  = 6,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter BINV_W      = (BINV > 1) ? $clog2(BINV) : 1,
    parameter SLOT_W      = $clog2(REQ_DEPTH),
    parameter DEPTH       = REQ_DEPTH
) (
    input clk,
    input rst_n,

    // Arrivals from the fabric interface
    input               req_in_valid,
    input  [       2:0] req_in_op,
    input  [       5:0] req_in_txn,
    input  [LINE_W-1:0] req_in_line,
    input  [       6:0] req_in_src,
    input               req_in_retain,
    input               req_in_bad,
    output              req_slot_free,

    // Live trackers and back-invalidation entries
    input [       TRACKERS-1:0] trk_busy,
    input [TRACKERS*LINE_W-1:0] trk_line,
    input [           BINV-1:0] binv_busy,
    input [    BINV*LINE_W-1:0] binv_line,
    input                       binv_alloc_valid,
    input [         BINV_W-1:0] binv_alloc_idx,
    input [         LINE_W-1:0] binv_alloc_line,
    input                       free_valid,
    input [                6:0] free_hid,

    // Offer to H0
    input  [       3:0] bank_busy,
    output              offer_valid,
    input               offer_ready,
    output [SLOT_W-1:0] offer_slot,
    output [       2:0] offer_op,
    output [       5:0] offer_txn,
    output [LINE_W-1:0] offer_line,
    output [       6:0] offer_src,
    output              offer_retain,
    output              offer_bad,

    // Outcome at H3
    input              h3_valid,
    input [SLOT_W-1:0] h3_slot,
    input [       1:0] h3_result,
    input [       6:0] h3_hid,

    // Reservation of the oldest request short of resources
    output [ DEPTH-1:0] reserve_younger,
    output [LINE_W-1:0] reserve_line,

    output [3:0] req_count
);

  localparam HIDS = 128;

  // H3 outcomes
  localparam [1:0] RESULT_ALLOC = 2'd0;
  localparam [1:0] RESULT_NONE = 2'd1;
  localparam [1:0] RESULT_BUSY = 2'd2;
  localparam [1:0] RESULT_SHORT = 2'd3;

  // What an entry waits for
  localparam [1:0] WAIT_NONE = 2'd0;
  localparam [1:0] WAIT_SLOT = 2'd1;
  localparam [1:0] WAIT_HID = 2'd2;
  localparam [1:0] WAIT_FREE = 2'd3;

  // ==========================================================================
  // Entry state
  // ==========================================================================
  reg  [ DEPTH-1:0] valid_reg;
  reg  [ DEPTH-1:0] issued_reg;
  reg  [ DEPTH-1:0] tail_reg;
  reg  [       1:0] wait_reg            [0:DEPTH-1];
  reg  [SLOT_W-1:0] wait_slot_reg       [0:DEPTH-1];
  reg  [       6:0] wait_hid_reg        [0:DEPTH-1];
  reg  [       1:0] bank_reg            [0:DEPTH-1];
  reg  [       2:0] op_reg              [0:DEPTH-1];
  reg  [       5:0] txn_reg             [0:DEPTH-1];
  reg  [LINE_W-1:0] line_reg            [0:DEPTH-1];
  reg  [       6:0] src_reg             [0:DEPTH-1];
  reg  [ DEPTH-1:0] retain_reg;
  reg  [ DEPTH-1:0] bad_reg;
  // older_reg[i][j]: entry j arrived before entry i
  reg  [ DEPTH-1:0] older_reg           [0:DEPTH-1];
  reg  [       3:0] count_reg;
  reg               free_last_reg;

  // Lost for want of a tracker, entry or way, not yet allocated
  reg  [ DEPTH-1:0] short_reg;
  reg  [ DEPTH-1:0] reserve_younger_reg;
  reg  [LINE_W-1:0] reserve_line_reg;

  // ==========================================================================
  // Handles by ID
  // ==========================================================================
  wire [  HIDS-1:0] hid_busy;
  wire [  HIDS-1:0] hid_match;

  genvar g;
  generate
    for (g = 0; g < HIDS; g = g + 1) begin : g_hid
      if (g < TRACKERS) begin : g_trk
        assign hid_busy[g]  = trk_busy[g];
        assign hid_match[g] = trk_busy[g] && (trk_line[g*LINE_W+:LINE_W] == req_in_line);
      end else if (g >= 64 && g < 64 + BINV) begin : g_binv
        localparam integer INDEX = g - 64;
        wire alloc_now = binv_alloc_valid && (binv_alloc_idx == INDEX[BINV_W-1:0]) &&
            (binv_alloc_line == req_in_line);
        assign hid_busy[g] = binv_busy[g-64];
        assign hid_match[g] = (binv_busy[g-64] && (binv_line[(g-64)*LINE_W+:LINE_W] == req_in_line)) ||
            alloc_now;
      end else begin : g_none
        assign hid_busy[g]  = 1'b0;
        assign hid_match[g] = 1'b0;
      end
    end
  endgenerate

  // At most one handle holds a line, so the match is encoded by OR
  reg [6:0] arrive_hid;
  integer h;
  always @(*) begin
    arrive_hid = 7'd0;
    for (h = 0; h < HIDS; h = h + 1) begin
      if (hid_match[h]) arrive_hid = arrive_hid | h[6:0];
    end
  end

  wire                arrive_hid_hit = |hid_match;

  // ==========================================================================
  // Arrival slot and compare with the buffer
  // ==========================================================================
  reg     [DEPTH-1:0] arrive_onehot;
  reg                 slot_found;
  integer             e;
  always @(*) begin
    arrive_onehot = {DEPTH{1'b0}};
    slot_found    = 1'b0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (!valid_reg[e] && !slot_found) begin
        arrive_onehot[e] = req_in_valid;
        slot_found       = 1'b1;
      end
    end
  end

  // The H3 outcome, decoded per slot
  wire [DEPTH-1:0] h3_onehot;
  wire [DEPTH-1:0] tail_match;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_match
      assign h3_onehot[g]  = h3_valid && (h3_slot == g);
      assign tail_match[g] = valid_reg[g] && tail_reg[g] && (line_reg[g] == req_in_line);
    end
  endgenerate

  reg     [SLOT_W-1:0] arrive_slot;
  integer              m;
  always @(*) begin
    arrive_slot = {SLOT_W{1'b0}};
    for (m = 0; m < DEPTH; m = m + 1) begin
      if (tail_match[m]) arrive_slot = arrive_slot | m[SLOT_W-1:0];
    end
  end

  // The request ahead of the arrival may leave in this same cycle
  wire       tail_hit = |tail_match;
  wire       tail_leaves = |(tail_match & h3_onehot);
  wire       tail_alloc = tail_leaves && (h3_result == RESULT_ALLOC);
  wire       tail_none = tail_leaves && (h3_result == RESULT_NONE);

  reg  [1:0] arrive_wait;
  reg  [6:0] arrive_wait_hid;
  always @(*) begin
    arrive_wait     = WAIT_NONE;
    arrive_wait_hid = arrive_hid;
    if (tail_alloc) begin
      arrive_wait     = WAIT_HID;
      arrive_wait_hid = h3_hid;
    end else if (tail_hit && !tail_none) begin
      arrive_wait = WAIT_SLOT;
    end else if (arrive_hid_hit) begin
      arrive_wait = WAIT_HID;
    end
  end

  // ==========================================================================
  // Oldest ready pick
  // ==========================================================================
  wire [DEPTH-1:0] candidate;
  wire [DEPTH-1:0] pick;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_pick
      assign candidate[g] = valid_reg[g] && !issued_reg[g] && (wait_reg[g] == WAIT_NONE) &&
          !bank_busy[bank_reg[g]];
      assign pick[g] = candidate[g] && !(|(candidate & older_reg[g]));
    end
  endgenerate

  reg     [SLOT_W-1:0] pick_slot;
  reg     [       2:0] pick_op;
  reg     [       5:0] pick_txn;
  reg     [LINE_W-1:0] pick_line;
  reg     [       6:0] pick_src;
  reg                  pick_retain;
  reg                  pick_bad;
  integer              k;
  always @(*) begin
    pick_slot   = {SLOT_W{1'b0}};
    pick_op     = 3'd0;
    pick_txn    = 6'd0;
    pick_line   = {LINE_W{1'b0}};
    pick_src    = 7'd0;
    pick_retain = 1'b0;
    pick_bad    = 1'b0;
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (pick[k]) begin
        pick_slot   = pick_slot | k[SLOT_W-1:0];
        pick_op     = pick_op | op_reg[k];
        pick_txn    = pick_txn | txn_reg[k];
        pick_line   = pick_line | line_reg[k];
        pick_src    = pick_src | src_reg[k];
        pick_retain = pick_retain | retain_reg[k];
        pick_bad    = pick_bad | bad_reg[k];
      end
    end
  end

  assign offer_valid  = |candidate;
  assign offer_slot   = pick_slot;
  assign offer_op     = pick_op;
  assign offer_txn    = pick_txn;
  assign offer_line   = pick_line;
  assign offer_src    = pick_src;
  assign offer_retain = pick_retain;
  assign offer_bad    = pick_bad;

  // ==========================================================================
  // Entry update
  // ==========================================================================
  wire h3_leave = h3_valid && ((h3_result == RESULT_ALLOC) || (h3_result == RESULT_NONE));

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire arrive_here = arrive_onehot[g];
      wire result_here = h3_onehot[g];
      wire leave_here = result_here && h3_leave;
      wire target_result = h3_valid && (h3_slot == wait_slot_reg[g]);
      wire hid_freed = (free_valid && (free_hid == wait_hid_reg[g])) || !hid_busy[wait_hid_reg[g]];
      reg [1:0] wait_next;
      reg [6:0] wait_hid_next;

      always @(*) begin
        wait_next     = wait_reg[g];
        wait_hid_next = wait_hid_reg[g];
        if (arrive_here) begin
          wait_next     = arrive_wait;
          wait_hid_next = arrive_wait_hid;
        end else if (result_here && (h3_result == RESULT_BUSY)) begin
          wait_next     = WAIT_HID;
          wait_hid_next = h3_hid;
        end else if (result_here && (h3_result == RESULT_SHORT)) begin
          // A free in this cycle or the last one came after the H2 decision
          wait_next = (free_valid || free_last_reg) ? WAIT_NONE : WAIT_FREE;
        end else begin
          case (wait_reg[g])
            WAIT_SLOT: begin
              if (target_result && (h3_result == RESULT_ALLOC)) begin
                wait_next     = WAIT_HID;
                wait_hid_next = h3_hid;
              end else if (target_result && (h3_result == RESULT_NONE)) begin
                wait_next = WAIT_NONE;
              end
            end
            WAIT_HID: begin
              if (hid_freed) wait_next = WAIT_NONE;
            end
            WAIT_FREE: begin
              if (free_valid) wait_next = WAIT_NONE;
            end
            default: ;
          endcase
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg[g]     <= 1'b0;
          issued_reg[g]    <= 1'b0;
          tail_reg[g]      <= 1'b0;
          wait_reg[g]      <= WAIT_NONE;
          wait_slot_reg[g] <= {SLOT_W{1'b0}};
          wait_hid_reg[g]  <= 7'd0;
          older_reg[g]     <= {DEPTH{1'b0}};
          short_reg[g]     <= 1'b0;
        end else begin
          wait_reg[g]     <= wait_next;
          wait_hid_reg[g] <= wait_hid_next;

          if (arrive_here) begin
            valid_reg[g]     <= 1'b1;
            issued_reg[g]    <= 1'b0;
            tail_reg[g]      <= 1'b1;
            short_reg[g]     <= 1'b0;
            wait_slot_reg[g] <= arrive_slot;
            older_reg[g]     <= valid_reg & ~arrive_onehot;
          end else begin
            older_reg[g] <= older_reg[g] & ~arrive_onehot;
            if (leave_here) valid_reg[g] <= 1'b0;
            if (leave_here) short_reg[g] <= 1'b0;
            else if (result_here && (h3_result == RESULT_SHORT)) short_reg[g] <= 1'b1;
            if (offer_ready && pick[g]) issued_reg[g] <= 1'b1;
            else if (result_here) issued_reg[g] <= 1'b0;
            if (req_in_valid && tail_match[g]) tail_reg[g] <= 1'b0;
          end
        end
      end

      // Request fields
      always @(posedge clk) begin
        if (arrive_here) begin
          bank_reg[g]   <= req_in_line[SLICE_BITS+:2];
          op_reg[g]     <= req_in_op;
          txn_reg[g]    <= req_in_txn;
          line_reg[g]   <= req_in_line;
          src_reg[g]    <= req_in_src;
          retain_reg[g] <= req_in_retain;
          bad_reg[g]    <= req_in_bad;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Reservation
  // ==========================================================================
  // The holder is the oldest entry that has lost for resources and not yet
  // allocated. The pipe holds back the entries younger than it. Both are
  // chosen from the next state so that the outputs are flops.
  wire [DEPTH-1:0] h3_short = h3_onehot & {DEPTH{h3_valid && (h3_result == RESULT_SHORT)}};
  wire [DEPTH-1:0] h3_gone = h3_onehot & {DEPTH{h3_leave}};
  wire [DEPTH-1:0] loser_next = (short_reg & ~h3_gone) | h3_short;
  wire [DEPTH-1:0] valid_next = (valid_reg & ~h3_gone) | arrive_onehot;
  wire [DEPTH-1:0] holder_next;
  wire [DEPTH-1:0] younger_next;
  wire             holder_any = |loser_next;

  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_holder
      assign holder_next[g] = loser_next[g] && !(|(loser_next & older_reg[g]));
      assign younger_next[g] = valid_next[g] &&
          (arrive_onehot[g] ? holder_any : |(older_reg[g] & holder_next));
    end
  endgenerate

  reg     [LINE_W-1:0] holder_line;
  integer              r;
  always @(*) begin
    holder_line = {LINE_W{1'b0}};
    for (r = 0; r < DEPTH; r = r + 1) begin
      if (holder_next[r]) holder_line = holder_line | line_reg[r];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_younger_reg <= {DEPTH{1'b0}};
      reserve_line_reg    <= {LINE_W{1'b0}};
    end else begin
      reserve_younger_reg <= younger_next;
      reserve_line_reg    <= holder_line;
    end
  end

  assign reserve_younger = reserve_younger_reg;
  assign reserve_line    = reserve_line_reg;

  // ==========================================================================
  // Count and credit return
  // ==========================================================================
  wire arrive_taken = |arrive_onehot;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg     <= 4'd0;
      free_last_reg <= 1'b0;
    end else begin
      count_reg     <= count_reg + {3'd0, arrive_taken} - {3'd0, h3_leave};
      free_last_reg <= free_valid;
    end
  end

  assign req_slot_free = h3_leave;
  assign req_count     = count_reg;

endmodule
