// ============================================================================
// jl2_replay_q.v : parked requests, wake events and reissue order
// ============================================================================
`include "jl2_defs.vh"

module jl2_replay_q #(
    parameter SET_W       = 9,
    parameter MSHRS       = 16,
    parameter VICTIMS     = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter RQ_W        = $clog2(`JL2_REPLAY_DEPTH),
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter MSHR_W      = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    parameter WIDX_W      = (MSHR_W > VIC_W) ? MSHR_W : VIC_W
) (
    input clk,
    input rst_n,

    // slot reservation at P0
    output            rsv_ok,
    output [RQ_W-1:0] rsv_idx,
    input             rsv_take,
    input  [   255:0] rsv_wdata,
    input  [    31:0] rsv_wstrb,

    // reissue at P0
    input                    hold_write,
    input                    rsp_avail1,
    input                    rsp_avail2,
    output                   iss_valid,
    output                   iss_drain,
    output [       RQ_W-1:0] iss_idx,
    output [            3:0] iss_op,
    output [            5:0] iss_id,
    output [PADDR_WIDTH-1:0] iss_addr,
    output [            2:0] iss_size,
    output [            3:0] iss_amo,
    output                   iss_tgt_valid,
    output [     MSHR_W-1:0] iss_tgt_idx,
    output                   iss_token,
    output                   iss_error,
    input                    iss_grant,

    // same-line check at P1, line relations of the ops at P1 and P2
    input  [LINE_W-1:0] chk_line,
    output              chk_wait,
    input               chk_same_park,
    input               mid_same_park,

    // outcome at P3
    input                   fin_valid,
    input [       RQ_W-1:0] fin_idx,
    input                   fin_park,
    input                   fin_token,
    input [            3:0] park_op,
    input [            5:0] park_id,
    /* verilator lint_off UNUSEDSIGNAL */  // the byte offset below a word is not kept
    input [PADDR_WIDTH-1:0] park_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input [            2:0] park_size,
    input [            3:0] park_amo,
    input                   park_tgt_valid,
    input [     MSHR_W-1:0] park_tgt_idx,
    input [            2:0] park_kind,
    input [     WIDX_W-1:0] park_widx,
    input                   park_ready,
    input                   park_armed,

    // error install of the line at P3
    input error_mark,

    // store data, read at P3 and returned at P4
    input             rd_en,
    input  [RQ_W-1:0] rd_idx,
    output [   255:0] rd_wdata,
    output [    31:0] rd_wstrb,

    // wake events
    input [ MSHRS-1:0] drain_vec,
    input              retire_valid,
    input [MSHR_W-1:0] retire_idx,
    input              vb_free_valid,
    input [ VIC_W-1:0] vb_free_idx,
    input [ SET_W-1:0] retire_set,
    input              pin_free,
    input [ SET_W-1:0] pin_free_set,
    input              iq_event,
    input              mshr_avail,
    input              vic_avail,
    input              early_wake,

    // entries accepted after the entry of the op at P3
    output [`JL2_REPLAY_DEPTH-1:0] fin_younger
);

  localparam DEPTH = `JL2_REPLAY_DEPTH;
  localparam DATA_W = 256 + 32;

  // Slot states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_RESV = 2'd1;
  localparam [1:0] SLOT_WAIT = 2'd2;
  localparam [1:0] SLOT_FLIGHT = 2'd3;

  // Wait kinds
  localparam [2:0] WAIT_NONE = 3'd0;
  localparam [2:0] WAIT_DRAIN = 3'd1;
  localparam [2:0] WAIT_RETIRE = 3'd2;
  localparam [2:0] WAIT_MSHR_FREE = 3'd3;
  localparam [2:0] WAIT_SET_FREE = 3'd4;
  localparam [2:0] WAIT_VICTIM = 3'd5;
  localparam [2:0] WAIT_VICTIM_FREE = 3'd6;
  localparam [2:0] WAIT_IQ = 3'd7;

  // --------------------------------------------------------------------------
  // Entry state
  // --------------------------------------------------------------------------
  reg  [            1:0] slot_reg          [0:DEPTH-1];
  reg  [            3:0] op_reg            [0:DEPTH-1];
  reg  [            5:0] id_reg            [0:DEPTH-1];
  reg  [PADDR_WIDTH-1:2] addr_reg          [0:DEPTH-1];
  reg  [            2:0] size_reg          [0:DEPTH-1];
  reg  [            3:0] amo_reg           [0:DEPTH-1];
  reg                    tgt_valid_reg     [0:DEPTH-1];
  reg  [     MSHR_W-1:0] tgt_idx_reg       [0:DEPTH-1];
  reg  [            2:0] kind_reg          [0:DEPTH-1];
  reg  [     WIDX_W-1:0] widx_reg          [0:DEPTH-1];
  reg                    ready_reg         [0:DEPTH-1];
  reg                    armed_reg         [0:DEPTH-1];
  reg                    error_reg         [0:DEPTH-1];
  // older_reg[i][j]: entry j was accepted before entry i
  reg  [      DEPTH-1:0] older_reg         [0:DEPTH-1];
  reg  [      DEPTH-1:0] same_line_reg     [0:DEPTH-1];
  reg                    token_busy_reg;
  reg                    early_reg;

  wire [      DEPTH-1:0] is_free;
  wire [      DEPTH-1:0] is_wait;
  wire [      DEPTH-1:0] has_line;
  wire [      DEPTH-1:0] occupied;
  wire [      DEPTH-1:0] woken;
  wire [      DEPTH-1:0] eligible;
  wire [      DEPTH-1:0] eligible_drain;
  wire [      DEPTH-1:0] is_token_kind;
  wire [      DEPTH-1:0] line_same;
  wire [      DEPTH-1:0] chk_match;
  wire [      DEPTH-1:0] park_match;
  wire [      DEPTH-1:0] mshr_free_waiting;
  reg  [      DEPTH-1:0] mid_same_reg;
  reg  [      DEPTH-1:0] park_same_reg;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire [LINE_W-1:0] line = addr_reg[g][PADDR_WIDTH-1:6];
      wire              write_op = (op_reg[g] == `JL2_OP_STORE) || (op_reg[g] == `JL2_OP_AMO) ||
          (op_reg[g] == `JL2_OP_SC);
      wire two_beats = (op_reg[g] == `JL2_OP_LOAD) && (size_reg[g] == `JL2_SIZE_64);
      wire rsp_ok = two_beats ? rsp_avail2 : rsp_avail1;
      wire drain_up = drain_vec[widx_reg[g][MSHR_W-1:0]];
      reg level_ready;

      always @(*) begin
        case (kind_reg[g])
          WAIT_NONE:        level_ready = 1'b1;
          WAIT_DRAIN:       level_ready = armed_reg[g] & drain_up;
          WAIT_MSHR_FREE:   level_ready = mshr_avail | early_reg;
          WAIT_VICTIM_FREE: level_ready = vic_avail;
          default:          level_ready = 1'b0;
        endcase
      end

      assign is_free[g] = (slot_reg[g] == SLOT_FREE);
      assign is_wait[g] = (slot_reg[g] == SLOT_WAIT);
      assign has_line[g] = (slot_reg[g] == SLOT_WAIT) || (slot_reg[g] == SLOT_FLIGHT);
      assign occupied[g] = ~is_free[g];
      assign is_token_kind[g] = (kind_reg[g] == WAIT_MSHR_FREE) ||
          (kind_reg[g] == WAIT_VICTIM_FREE);
      assign woken[g] = ready_reg[g] | level_ready;
      assign mshr_free_waiting[g] = is_wait[g] && (kind_reg[g] == WAIT_MSHR_FREE);

      // An entry waits for every older entry of its line that is not in flight
      assign eligible[g] = is_wait[g] && woken[g] &&
          ~|(older_reg[g] & same_line_reg[g] & is_wait) && !(write_op && hold_write) && rsp_ok &&
          !(is_token_kind[g] && token_busy_reg);
      assign eligible_drain[g] = eligible[g] && (kind_reg[g] == WAIT_DRAIN);

      assign line_same[g] = (line == chk_line);
      assign chk_match[g] = is_wait[g] && line_same[g];
      assign park_match[g] = has_line[g] && park_same_reg[g];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reservation
  // --------------------------------------------------------------------------
  wire [RQ_W-1:0] free_idx;

  jl2_low_pick #(
      .N(DEPTH)
  ) u_free_pick (
      .pool(is_free),
      .any (rsv_ok),
      .idx (free_idx)
  );

  assign rsv_idx = free_idx;

  // --------------------------------------------------------------------------
  // Oldest eligible, drain wakes first
  // --------------------------------------------------------------------------
  wire    [DEPTH-1:0] pool = (|eligible_drain) ? eligible_drain : eligible;
  reg     [ RQ_W-1:0] pick_idx;
  reg                 pick_valid;

  integer             i2;
  always @(*) begin
    pick_idx   = {RQ_W{1'b0}};
    pick_valid = 1'b0;
    for (i2 = 0; i2 < DEPTH; i2 = i2 + 1) begin
      if (pool[i2] && ~|(pool & older_reg[i2])) begin
        pick_idx   = i2[RQ_W-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  assign iss_valid = pick_valid;
  assign iss_drain = |eligible_drain;
  assign iss_idx = pick_idx;
  assign iss_op = op_reg[pick_idx];
  assign iss_id = id_reg[pick_idx];
  assign iss_addr = {addr_reg[pick_idx], 2'b00};
  assign iss_size = size_reg[pick_idx];
  assign iss_amo = amo_reg[pick_idx];
  assign iss_tgt_valid = tgt_valid_reg[pick_idx];
  assign iss_tgt_idx = tgt_idx_reg[pick_idx];
  assign iss_token = is_token_kind[pick_idx];
  assign iss_error = error_reg[pick_idx];

  assign chk_wait = |chk_match;

  // One column of the age matrix serves every age check against P3
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_age
      assign fin_younger[g] = older_reg[g][fin_idx];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Line compare carried to P3
  // --------------------------------------------------------------------------
  // The compare of the P1 line against every entry travels with its op, and
  // the entry parked ahead of it is compared with the line relations that the
  // pipeline already has. An entry line changes only when an op parks, so
  // this equals a compare of the P3 line against every entry.
  wire fin_park_now = fin_valid & fin_park;

  integer i4;
  always @(posedge clk) begin
    mid_same_reg  <= line_same;
    park_same_reg <= mid_same_reg;
    for (i4 = 0; i4 < DEPTH; i4 = i4 + 1) begin
      if (rst_n && fin_park_now && fin_idx == i4[RQ_W-1:0]) begin
        mid_same_reg[i4]  <= chk_same_park;
        park_same_reg[i4] <= mid_same_park;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------

  integer i3;
  integer j3;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i3 = 0; i3 < DEPTH; i3 = i3 + 1) begin
        slot_reg[i3]      <= SLOT_FREE;
        ready_reg[i3]     <= 1'b0;
        armed_reg[i3]     <= 1'b0;
        error_reg[i3]     <= 1'b0;
        tgt_valid_reg[i3] <= 1'b0;
        kind_reg[i3]      <= WAIT_NONE;
        older_reg[i3]     <= {DEPTH{1'b0}};
        same_line_reg[i3] <= {DEPTH{1'b0}};
      end
      token_busy_reg <= 1'b0;
      early_reg      <= 1'b0;
    end else begin
      for (i3 = 0; i3 < DEPTH; i3 = i3 + 1) begin
        // wake events
        if (is_wait[i3]) begin
          case (kind_reg[i3])
            WAIT_DRAIN: begin
              if (!drain_vec[widx_reg[i3][MSHR_W-1:0]]) begin
                armed_reg[i3] <= 1'b1;
              end
              if (retire_valid && retire_idx == widx_reg[i3][MSHR_W-1:0]) begin
                ready_reg[i3] <= 1'b1;
              end
            end
            WAIT_RETIRE: begin
              if (retire_valid && retire_idx == widx_reg[i3][MSHR_W-1:0]) begin
                ready_reg[i3] <= 1'b1;
              end
            end
            // A CLEAN pin on a way goes with its victim slot, not with a retire
            WAIT_SET_FREE: begin
              if ((retire_valid && (retire_set == addr_reg[i3][SET_W+5:6])) ||
                  (pin_free && (pin_free_set == addr_reg[i3][SET_W+5:6]))) begin
                ready_reg[i3] <= 1'b1;
              end
            end
            WAIT_VICTIM: begin
              if (vb_free_valid && vb_free_idx == widx_reg[i3][VIC_W-1:0]) begin
                ready_reg[i3] <= 1'b1;
              end
            end
            WAIT_IQ: begin
              if (iq_event) begin
                ready_reg[i3] <= 1'b1;
              end
            end
            default: ;
          endcase
        end

        // a retired MSHR has no targets left
        if (retire_valid && tgt_idx_reg[i3] == retire_idx && slot_reg[i3] != SLOT_FLIGHT) begin
          tgt_valid_reg[i3] <= 1'b0;
        end

        // new slot is younger than every occupied one
        if (rsv_take && free_idx == i3[RQ_W-1:0]) begin
          slot_reg[i3]  <= SLOT_RESV;
          older_reg[i3] <= occupied;
          error_reg[i3] <= 1'b0;
        end else if (rsv_take) begin
          older_reg[i3][free_idx] <= 1'b0;
        end

        if (iss_grant && pick_idx == i3[RQ_W-1:0]) begin
          slot_reg[i3] <= SLOT_FLIGHT;
        end

        if (fin_valid && fin_idx == i3[RQ_W-1:0]) begin
          if (fin_park) begin
            slot_reg[i3]      <= SLOT_WAIT;
            op_reg[i3]        <= park_op;
            id_reg[i3]        <= park_id;
            addr_reg[i3]      <= park_addr[PADDR_WIDTH-1:2];
            size_reg[i3]      <= park_size;
            amo_reg[i3]       <= park_amo;
            tgt_valid_reg[i3] <= park_tgt_valid;
            tgt_idx_reg[i3]   <= park_tgt_idx;
            kind_reg[i3]      <= park_kind;
            widx_reg[i3]      <= park_widx;
            ready_reg[i3]     <= park_ready;
            armed_reg[i3]     <= park_armed;
          end else begin
            slot_reg[i3] <= SLOT_FREE;
          end
        end

        // Every request of the line already parked or in flight was waiting
        // on the failed MSHR, so it is answered ERROR when it reissues.
        if (error_mark && park_match[i3]) begin
          error_reg[i3] <= 1'b1;
        end

        // line relation of the parked entry, both directions
        if (fin_park_now) begin
          for (j3 = 0; j3 < DEPTH; j3 = j3 + 1) begin
            if (fin_idx == i3[RQ_W-1:0]) begin
              same_line_reg[i3][j3] <= park_match[j3] && (j3 != i3);
            end else if (fin_idx == j3[RQ_W-1:0]) begin
              same_line_reg[i3][j3] <= park_match[i3];
            end
          end
        end
      end

      if (iss_grant && iss_token) begin
        token_busy_reg <= 1'b1;
      end else if (fin_valid && fin_token) begin
        token_busy_reg <= 1'b0;
      end

      if (early_wake) begin
        early_reg <= 1'b1;
      end else if ((iss_grant && kind_reg[pick_idx] == WAIT_MSHR_FREE) || ~|mshr_free_waiting) begin
        early_reg <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Store data
  // --------------------------------------------------------------------------
  wire [DATA_W-1:0] rd_word;

  jl2_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_data (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_idx),
      .rd_data(rd_word),
      .wr_en  (rsv_take),
      .wr_addr(free_idx),
      .wr_data({rsv_wstrb, rsv_wdata})
  );

  assign rd_wdata = rd_word[255:0];
  assign rd_wstrb = rd_word[DATA_W-1:256];

endmodule
