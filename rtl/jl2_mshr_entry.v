// ============================================================================
// jl2_mshr_entry.v : one miss status holding register
// ============================================================================
`include "jl2_defs.vh"

module jl2_mshr_entry #(
    parameter LINE_W = 42,
    parameter WAY_W  = 3,
    parameter VIC_W  = 3
) (
    input clk,
    input rst_n,

    // Allocation
    input              alloc_hit,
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

    // Targets and line events
    input park_hit,
    input park_write,
    input park_join,
    input done_hit,
    input lost_hit,
    input lr_release,

    // Arbitration results
    input req_sent_hit,
    input req_sent_ru,
    input req_byp_sent,
    input ack_sent_hit,
    input ack_byp_sent,
    input inst_grant_hit,
    input inst_done_hit,
    input retire_hit,
    input vic_free_hit,

    // Inbound messages addressed to this entry
    input       dat_hit,
    input       dat_line_ok,
    input [2:0] dat_state,
    input       dat_beat,
    input       rsp_hit,
    input       rsp_line_ok,
    input       rsp_op,
    input [2:0] rsp_state,

    // Entry state
    output              valid,
    output              txn_busy,
    output [LINE_W-1:0] line,
    output [ WAY_W-1:0] way,
    output              drain,
    output              lk_drain,
    output              retire_pend,
    output [       1:0] crd_beats,

    // Fabric candidates
    output       req_pend,
    output [2:0] req_op,
    output       req_retain,
    output       ack_pend,
    output       ack_ready_set,
    output       retire_now,

    // Install op
    output             inst_pend,
    output             inst_ready_set,
    output [      1:0] inst_kind,
    output [      2:0] inst_state,
    output             inst_aged,
    output [VIC_W-1:0] inst_vic,
    output             prim_valid,
    output [      3:0] prim_op,
    output [      5:0] prim_id,
    output             prim_beat,
    output             prim_size64,

    // Verdicts on inbound messages
    output       dat_match,
    output       dat_write,
    output [3:0] dat_err,
    output [3:0] rsp_err,
    output       lost_err
);

  // ==========================================================================
  // Phases and widths
  // ==========================================================================
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_REQ = 3'd0;
  localparam [PHASE_W-1:0] PH_WAIT = 3'd1;
  localparam [PHASE_W-1:0] PH_READY = 3'd2;
  localparam [PHASE_W-1:0] PH_INST = 3'd3;
  localparam [PHASE_W-1:0] PH_DRAIN = 3'd4;
  localparam [PHASE_W-1:0] PH_ACK = 3'd5;
  localparam [PHASE_W-1:0] PH_RETIRE = 3'd6;

  localparam CNT_W = 6;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_LIMIT = `JL2_INSTALL_AGE;
  localparam HOLD_W = 7;
  localparam [HOLD_W-1:0] HOLD_LIMIT = `JL2_LR_HOLD_LIMIT - 1;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg valid_reg;
  reg valid_next;
  reg [PHASE_W-1:0] phase_reg;
  reg [PHASE_W-1:0] phase_next;
  reg [2:0] kind_reg;
  reg [2:0] kind_next;
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg state_set_reg;
  reg state_set_next;
  reg [1:0] beat_got_reg;
  reg [1:0] beat_got_next;
  reg got_upg_reg;
  reg got_upg_next;
  reg sent_upg_reg;
  reg sent_upg_next;
  reg lost_reg;
  reg lost_next;
  reg err_reg;
  reg err_next;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;
  reg [CNT_W-1:0] next_reg;
  reg [CNT_W-1:0] next_next;
  reg need_write_reg;
  reg need_write_next;
  reg prim_valid_reg;
  reg prim_valid_next;
  reg lr_hold_reg;
  reg lr_hold_next;
  reg lr_done_reg;
  reg lr_done_next;
  reg [HOLD_W-1:0] hold_cnt_reg;
  reg [HOLD_W-1:0] hold_cnt_next;
  reg [AGE_W-1:0] age_reg;
  reg [AGE_W-1:0] age_next;
  reg txn_busy_reg;
  reg txn_busy_next;

  // Payload, loaded at allocation only
  reg [LINE_W-1:0] line_reg;
  reg [WAY_W-1:0] way_reg;
  reg [VIC_W-1:0] vic_reg;
  reg [3:0] prim_op_reg;
  reg [5:0] prim_id_reg;
  reg prim_beat_reg;
  reg prim_size64_reg;

  // ==========================================================================
  // Inbound message checks
  // ==========================================================================
  wire waiting = valid_reg && (phase_reg == PH_WAIT);
  wire kind_is_rs = (kind_reg == `JL2_MSHR_RS);
  wire kind_is_upg = (kind_reg == `JL2_MSHR_UPG);
  wire kind_is_clean = (kind_reg == `JL2_MSHR_CLEAN);

  // Grant data
  wire dat_dup = dat_beat ? beat_got_reg[1] : beat_got_reg[0];
  wire dat_state_ok = kind_is_rs ? ((dat_state == `JL2_ST_S) || (dat_state == `JL2_ST_E)) :
      ((dat_state == `JL2_ST_E) || (dat_state == `JL2_ST_M));
  wire dat_state_same = !state_set_reg || (dat_state == state_reg);
  wire dat_take = waiting && dat_line_ok && !kind_is_clean && !dat_dup && !got_upg_reg;
  wire dat_bad = dat_hit && dat_take && !(dat_state_ok && dat_state_same);

  assign dat_match = dat_hit && dat_take;
  assign dat_write = dat_match && dat_state_ok && dat_state_same && !err_reg;
  assign dat_err = (dat_hit && !dat_take) ? `JL2_ERR_DAT_NOMATCH :
      dat_bad ? `JL2_ERR_BAD_STATE : `JL2_ERR_NONE;

  // UpgradeGrant and WbAck
  wire upg_take = waiting && rsp_line_ok && kind_is_upg && sent_upg_reg &&
      (beat_got_reg == 2'b00) && (rsp_op == `JL2_SRSP_UPGGRANT);
  wire wback_take = waiting && rsp_line_ok && kind_is_clean && (rsp_op == `JL2_SRSP_WBACK);
  wire upg_match = rsp_hit && upg_take;
  wire wback_match = rsp_hit && wback_take;
  wire upg_state_ok = (rsp_state == `JL2_ST_E) || (rsp_state == `JL2_ST_M);
  wire upg_lost = upg_match && lost_reg;
  wire upg_bad = upg_match && !lost_reg && !upg_state_ok;

  assign rsp_err = (rsp_hit && !upg_take && !wback_take) ? `JL2_ERR_RSP_NOMATCH :
      upg_lost ? `JL2_ERR_UPG_LOST : upg_bad ? `JL2_ERR_BAD_STATE : `JL2_ERR_NONE;

  // The home granted the upgrade, then the line left the tags before the install.
  assign lost_err = lost_hit && valid_reg && (phase_reg == PH_READY) && got_upg_reg && !err_reg;

  // ==========================================================================
  // Target counts
  // ==========================================================================
  // A joining target waits for the next drain. In a drain every reissued
  // target reports once, as done or as parked again for the next drain.
  wire in_drain = valid_reg && (phase_reg == PH_DRAIN);
  wire new_target = park_hit && (park_join || alloc_hit);
  wire repark = park_hit && !park_join && !alloc_hit && in_drain;
  wire resolved = (repark || done_hit) && in_drain;

  reg [CNT_W-1:0] count_after;
  reg [CNT_W-1:0] next_after;

  always @* begin
    count_after = count_reg;
    next_after  = next_reg;
    if (resolved && (count_after != {CNT_W{1'b0}})) count_after = count_after - 1'b1;
    if ((new_target || repark) && (next_after != CNT_MAX)) next_after = next_after + 1'b1;
  end

  wire beats_done = ((beat_got_reg | (dat_beat ? 2'b10 : 2'b01)) == 2'b11);
  wire shared_now = (state_reg == `JL2_ST_S) || (state_reg == `JL2_ST_O);
  wire upgrade_again = (next_after != {CNT_W{1'b0}}) && (need_write_reg || (park_hit && park_write)) &&
      !err_reg && shared_now;

  // ==========================================================================
  // Next state
  // ==========================================================================
  always @* begin
    valid_next      = valid_reg;
    phase_next      = phase_reg;
    kind_next       = kind_reg;
    state_next      = state_reg;
    state_set_next  = state_set_reg;
    beat_got_next   = beat_got_reg;
    got_upg_next    = got_upg_reg;
    sent_upg_next   = sent_upg_reg;
    lost_next       = lost_reg;
    err_next        = err_reg;
    count_next      = count_after;
    next_next       = next_after;
    need_write_next = need_write_reg || (park_hit && park_write);
    prim_valid_next = prim_valid_reg;
    lr_hold_next    = lr_hold_reg;
    lr_done_next    = lr_done_reg;
    hold_cnt_next   = hold_cnt_reg;
    age_next        = age_reg;
    txn_busy_next   = txn_busy_reg && !vic_free_hit;

    if (lost_hit) lost_next = 1'b1;
    if (lost_err) err_next = 1'b1;

    if (alloc_hit) begin
      valid_next      = 1'b1;
      phase_next      = req_byp_sent ? PH_WAIT : PH_REQ;
      kind_next       = alloc_kind;
      state_next      = alloc_state;
      state_set_next  = 1'b0;
      beat_got_next   = 2'b00;
      got_upg_next    = 1'b0;
      sent_upg_next   = req_byp_sent && (alloc_kind == `JL2_MSHR_UPG);
      lost_next       = 1'b0;
      err_next        = 1'b0;
      count_next      = {CNT_W{1'b0}};
      next_next       = {{(CNT_W - 1) {1'b0}}, new_target};
      need_write_next = park_hit && park_write;
      prim_valid_next = alloc_prim_valid;
      lr_hold_next    = alloc_prim_valid && (alloc_prim_op == `JL2_OP_LR);
      lr_done_next    = 1'b0;
      hold_cnt_next   = {HOLD_W{1'b0}};
      age_next        = {AGE_W{1'b0}};
    end else if (valid_reg) begin
      case (phase_reg)
        // Request posted, waiting for the link
        PH_REQ: begin
          if (req_sent_hit) begin
            phase_next = PH_WAIT;
            sent_upg_next = kind_is_upg && !req_sent_ru;
            if (kind_is_upg && req_sent_ru) kind_next = `JL2_MSHR_RU;
          end
        end

        // Waiting for data, UpgradeGrant or WbAck
        PH_WAIT: begin
          if (dat_match) begin
            beat_got_next[dat_beat] = 1'b1;
            if (!state_set_reg && dat_state_ok) begin
              state_next = dat_state;
              state_set_next = 1'b1;
            end
            if (dat_bad) err_next = 1'b1;
            if (beats_done) begin
              phase_next = PH_READY;
              age_next   = {AGE_W{1'b0}};
            end
          end
          if (upg_match) begin
            got_upg_next = 1'b1;
            phase_next   = PH_READY;
            age_next     = {AGE_W{1'b0}};
            if (lost_reg || !upg_state_ok) err_next = 1'b1;
            else if ((state_reg == `JL2_ST_O) && (rsp_state == `JL2_ST_E)) state_next = `JL2_ST_M;
            else state_next = rsp_state;
          end
          if (wback_match) begin
            phase_next = PH_READY;
            age_next   = {AGE_W{1'b0}};
          end
        end

        // Install op requested
        PH_READY: begin
          if (age_reg != AGE_LIMIT) age_next = age_reg + 1'b1;
          if (inst_grant_hit) phase_next = PH_INST;
        end

        // Install op in the pipe
        PH_INST: begin
          if (inst_done_hit) begin
            if (kind_is_clean) begin
              // The Writeback stays open under this txn until the victim
              // slot has sent the clean data, so the entry is not reused.
              txn_busy_next = 1'b1;
              if (retire_hit) valid_next = 1'b0;
              else phase_next = PH_RETIRE;
            end else begin
              if (ack_byp_sent) begin
                if (retire_hit) valid_next = 1'b0;
                else phase_next = PH_RETIRE;
              end else begin
                phase_next = (next_after == {CNT_W{1'b0}}) ? PH_ACK : PH_DRAIN;
              end
              count_next      = next_after;
              next_next       = {CNT_W{1'b0}};
              prim_valid_next = 1'b0;
              need_write_next = park_hit && park_write;
              if (!got_upg_reg && !err_reg) lost_next = lost_hit;
              if (err_reg) lr_hold_next = 1'b0;
              hold_cnt_next  = {HOLD_W{1'b0}};
              beat_got_next  = 2'b00;
              state_set_next = 1'b0;
              got_upg_next   = 1'b0;
              sent_upg_next  = 1'b0;
            end
          end
        end

        // Targets reissue from the replay queue
        PH_DRAIN: begin
          if (count_after == {CNT_W{1'b0}}) phase_next = PH_ACK;
        end

        // CompAck posted
        PH_ACK: begin
          if (ack_sent_hit) begin
            lr_hold_next = 1'b0;
            if (upgrade_again) begin
              phase_next = PH_REQ;
              kind_next  = (lost_reg || lost_hit) ? `JL2_MSHR_RU : `JL2_MSHR_UPG;
            end else if (retire_hit) begin
              valid_next = 1'b0;
            end else begin
              phase_next = PH_RETIRE;
            end
          end
        end

        PH_RETIRE: begin
          if (retire_hit) valid_next = 1'b0;
        end

        default: phase_next = PH_RETIRE;
      endcase

      // LR hold runs from the install
      if (lr_hold_reg && ((phase_reg == PH_DRAIN) || (phase_reg == PH_ACK))) begin
        if (lr_release || (hold_cnt_reg == HOLD_LIMIT)) lr_done_next = 1'b1;
        if (hold_cnt_reg != HOLD_LIMIT) hold_cnt_next = hold_cnt_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      phase_reg      <= PH_REQ;
      kind_reg       <= `JL2_MSHR_RS;
      state_reg      <= `JL2_ST_I;
      state_set_reg  <= 1'b0;
      beat_got_reg   <= 2'b00;
      got_upg_reg    <= 1'b0;
      sent_upg_reg   <= 1'b0;
      lost_reg       <= 1'b0;
      err_reg        <= 1'b0;
      count_reg      <= {CNT_W{1'b0}};
      next_reg       <= {CNT_W{1'b0}};
      need_write_reg <= 1'b0;
      prim_valid_reg <= 1'b0;
      lr_hold_reg    <= 1'b0;
      lr_done_reg    <= 1'b0;
      hold_cnt_reg   <= {HOLD_W{1'b0}};
      age_reg        <= {AGE_W{1'b0}};
      txn_busy_reg   <= 1'b0;
    end else begin
      valid_reg      <= valid_next;
      phase_reg      <= phase_next;
      kind_reg       <= kind_next;
      state_reg      <= state_next;
      state_set_reg  <= state_set_next;
      beat_got_reg   <= beat_got_next;
      got_upg_reg    <= got_upg_next;
      sent_upg_reg   <= sent_upg_next;
      lost_reg       <= lost_next;
      err_reg        <= err_next;
      count_reg      <= count_next;
      next_reg       <= next_next;
      need_write_reg <= need_write_next;
      prim_valid_reg <= prim_valid_next;
      lr_hold_reg    <= lr_hold_next;
      lr_done_reg    <= lr_done_next;
      hold_cnt_reg   <= hold_cnt_next;
      age_reg        <= age_next;
      txn_busy_reg   <= txn_busy_next;
    end
  end

  always @(posedge clk) begin
    if (alloc_hit) begin
      line_reg        <= alloc_line;
      way_reg         <= alloc_way;
      vic_reg         <= alloc_vic;
      prim_op_reg     <= alloc_prim_op;
      prim_id_reg     <= alloc_prim_id;
      prim_beat_reg   <= alloc_prim_beat;
      prim_size64_reg <= alloc_prim_size64;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign valid = valid_reg;
  assign txn_busy = txn_busy_reg;
  assign line = line_reg;
  assign way = way_reg;
  assign drain = in_drain;
  assign lk_drain = valid_reg && !err_reg &&
      ((phase_reg == PH_DRAIN) || (phase_reg == PH_ACK) || (phase_reg == PH_RETIRE));
  assign retire_pend = valid_reg && (phase_reg == PH_RETIRE);

  // Fill buffer slots free at the install
  assign crd_beats = (inst_done_hit && valid_reg && (phase_reg == PH_INST)) ?
      ({1'b0, beat_got_reg[0]} + {1'b0, beat_got_reg[1]}) : 2'd0;

  // Fabric candidates
  assign req_pend = valid_reg && (phase_reg == PH_REQ);
  assign req_op = kind_is_clean ? `JL2_REQ_WB :
      kind_is_rs ? `JL2_REQ_RS : (kind_is_upg && !lost_reg) ? `JL2_REQ_UPG : `JL2_REQ_RU;
  assign req_retain = kind_is_clean;
  assign ack_pend = valid_reg && (phase_reg == PH_ACK) && (!lr_hold_reg || lr_done_reg);
  assign ack_ready_set = valid_reg && !lr_hold_reg &&
      ((inst_done_hit && (phase_reg == PH_INST) && !kind_is_clean &&
        (next_after == {CNT_W{1'b0}})) ||
       (in_drain && (count_after == {CNT_W{1'b0}})));
  assign retire_now = valid_reg &&
      ((ack_sent_hit && (phase_reg == PH_ACK) && !upgrade_again) ||
       (inst_done_hit && (phase_reg == PH_INST) && ack_byp_sent) ||
       (inst_done_hit && (phase_reg == PH_INST) && kind_is_clean));

  // Install op
  assign inst_pend = valid_reg && (phase_reg == PH_READY);
  assign inst_ready_set = valid_reg && !alloc_hit &&
      ((dat_match && beats_done) || upg_match || wback_match);
  assign inst_kind = err_reg ? `JL2_INST_ERROR :
      kind_is_clean ? `JL2_INST_CLEAN : got_upg_reg ? `JL2_INST_UPGRADE : `JL2_INST_FILL;
  assign inst_state = state_reg;
  assign inst_aged = (age_reg == AGE_LIMIT);
  assign inst_vic = vic_reg;
  assign prim_valid = prim_valid_reg;
  assign prim_op = prim_op_reg;
  assign prim_id = prim_id_reg;
  assign prim_beat = prim_beat_reg;
  assign prim_size64 = prim_size64_reg;

endmodule
