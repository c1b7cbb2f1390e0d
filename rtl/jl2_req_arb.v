// ============================================================================
// jl2_req_arb.v : P0 arbitration among the op sources
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_arb #(
    parameter MSHRS       = 16,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter MSHR_W      = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    parameter RQ_W        = $clog2(`JL2_REPLAY_DEPTH)
) (
    input clk,
    input rst_n,

    // core request at the head of the input queue
    input                   core_valid,
    input [            3:0] core_op,
    input [            5:0] core_id,
    input [PADDR_WIDTH-1:0] core_addr,
    input [            2:0] core_size,
    input [            3:0] core_amo,

    // response slots and write buffer
    input  [4:1] rsp_free,
    output       rsp_avail1_low,
    output       rsp_avail2_low,
    output [1:0] rsp_reserve,
    input        wb_hold,

    // replay queue
    input                   rq_rsv_ok,
    input [       RQ_W-1:0] rq_rsv_idx,
    input                   rq_iss_valid,
    input                   rq_iss_drain,
    input [       RQ_W-1:0] rq_iss_idx,
    input [            3:0] rq_iss_op,
    input [            5:0] rq_iss_id,
    input [PADDR_WIDTH-1:0] rq_iss_addr,
    input [            2:0] rq_iss_size,
    input [            3:0] rq_iss_amo,
    input                   rq_iss_tgt_valid,
    input [     MSHR_W-1:0] rq_iss_tgt_idx,
    input                   rq_iss_token,

    // install op
    input              inst_valid,
    input [       1:0] inst_kind,
    input [LINE_W-1:0] inst_line,
    input              inst_aged,
    input              inst_prim_valid,
    input [       3:0] inst_prim_op,
    input [       5:0] inst_prim_id,
    input              inst_prim_beat,
    input              inst_prim_size64,

    // snoop op and invalidation-queue apply
    input              snp_valid,
    input [LINE_W-1:0] snp_line,
    input              apply_valid,
    input [LINE_W-1:0] apply_line,
    input              apply_urgent,

    // grants
    output sel_inst,
    output sel_snoop,
    output sel_rq,
    output sel_core,
    output sel_apply,

    // granted op
    output                       op_valid,
    output reg [            1:0] op_class,
    output reg [            3:0] op_code,
    output reg [            5:0] op_id,
    output reg [PADDR_WIDTH-1:0] op_addr,
    output reg [            2:0] op_size,
    output reg [            3:0] op_amo,
    output reg [       RQ_W-1:0] op_slot,
    output reg                   op_tgt_valid,
    output reg [     MSHR_W-1:0] op_tgt_idx,
    output reg                   op_replay,
    output reg                   op_token,
    output reg [            1:0] op_rsv
);

  localparam [1:0] CLASS_CORE = 2'd0;
  localparam [1:0] CLASS_INST = 2'd1;
  localparam [1:0] CLASS_SNOOP = 2'd2;
  localparam [1:0] CLASS_APPLY = 2'd3;

  localparam [3:0] INSTALL_AGE = `JL2_INSTALL_AGE;

  // --------------------------------------------------------------------------
  // Response slots
  // --------------------------------------------------------------------------
  // The reservation is registered before it leaves the unit, to keep the
  // grant off a path back into the core interface in the same cycle. The
  // free counts received therefore lack the last grant's slots, which are
  // taken off here.
  reg [1:0] reserve_reg;

  wire       rsp_avail1 = (reserve_reg == 2'd0) ? rsp_free[1] :
      (reserve_reg == 2'd1) ? rsp_free[2] : rsp_free[3];
  wire       rsp_avail2 = (reserve_reg == 2'd0) ? rsp_free[2] :
      (reserve_reg == 2'd1) ? rsp_free[3] : rsp_free[4];

  // --------------------------------------------------------------------------
  // Eligibility
  // --------------------------------------------------------------------------
  reg [3:0] aged_block_reg;

  wire core_two = (core_op == `JL2_OP_LOAD) && (core_size == `JL2_SIZE_64);
  wire core_write = (core_op == `JL2_OP_STORE) || (core_op == `JL2_OP_AMO) ||
      (core_op == `JL2_OP_SC);
  wire inst_two = (inst_prim_op == `JL2_OP_LOAD) && inst_prim_size64;
  wire inst_rsp_ok = inst_two ? rsp_avail2 : rsp_avail1;
  wire inst_ok = inst_valid && (!inst_prim_valid || inst_rsp_ok) &&
      !((inst_kind == `JL2_INST_FILL) && wb_hold);

  // An install that waits for response slots keeps them from later ops.
  // Otherwise one-beat hits take every freed slot and a 64-byte primary
  // never finds two.
  wire inst_wait_rsp = inst_valid && inst_prim_valid && !inst_rsp_ok;
  assign rsp_avail1_low = rsp_avail1 && !inst_wait_rsp;
  assign rsp_avail2_low = rsp_avail2 && !inst_wait_rsp;

  wire core_ok = core_valid && rq_rsv_ok && (core_two ? rsp_avail2_low : rsp_avail1_low) &&
      !(core_write && wb_hold);
  wire aged_win = inst_ok && inst_aged && snp_valid && (aged_block_reg == 4'd0);

  // --------------------------------------------------------------------------
  // Grant order
  // --------------------------------------------------------------------------
  wire sel_rq_drain = !snp_valid && !inst_ok && rq_iss_valid && rq_iss_drain;
  wire sel_urgent = !snp_valid && !inst_ok && !sel_rq_drain && apply_valid && apply_urgent;
  wire sel_idle = !snp_valid && !inst_ok && !rq_iss_valid && !core_ok && apply_valid;

  assign sel_inst = aged_win || (!snp_valid && inst_ok);
  assign sel_snoop = snp_valid && !aged_win;
  assign sel_rq = sel_rq_drain || (!snp_valid && !inst_ok && !sel_urgent && rq_iss_valid);
  assign sel_core  = !snp_valid && !inst_ok && !(apply_valid && apply_urgent) && !rq_iss_valid &&
      core_ok;
  assign sel_apply = sel_urgent || (sel_idle && !sel_urgent);
  assign op_valid = sel_inst | sel_snoop | sel_rq | sel_core | sel_apply;

  always @(posedge clk) begin
    if (!rst_n) begin
      aged_block_reg <= 4'd0;
    end else if (aged_win) begin
      aged_block_reg <= INSTALL_AGE;
    end else if (aged_block_reg != 4'd0) begin
      aged_block_reg <= aged_block_reg - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Op fields
  // --------------------------------------------------------------------------
  always @(*) begin
    op_class     = CLASS_CORE;
    op_code      = core_op;
    op_id        = core_id;
    op_addr      = core_addr;
    op_size      = core_size;
    op_amo       = core_amo;
    op_slot      = rq_rsv_idx;
    op_tgt_valid = 1'b0;
    op_tgt_idx   = rq_iss_tgt_idx;
    op_replay    = 1'b0;
    op_token     = 1'b0;
    op_rsv       = core_two ? 2'd2 : 2'd1;
    if (sel_inst) begin
      op_class = CLASS_INST;
      op_code  = inst_prim_op;
      op_id    = inst_prim_id;
      op_addr  = {inst_line, inst_prim_beat, 5'd0};
      op_size  = inst_prim_size64 ? `JL2_SIZE_64 : `JL2_SIZE_32;
      op_rsv   = !inst_prim_valid ? 2'd0 : inst_two ? 2'd2 : 2'd1;
    end else if (sel_snoop) begin
      op_class = CLASS_SNOOP;
      op_addr  = {snp_line, 6'd0};
      op_rsv   = 2'd0;
    end else if (sel_apply) begin
      op_class = CLASS_APPLY;
      op_addr  = {apply_line, 6'd0};
      op_rsv   = 2'd0;
    end else if (sel_rq) begin
      op_code      = rq_iss_op;
      op_id        = rq_iss_id;
      op_addr      = rq_iss_addr;
      op_size      = rq_iss_size;
      op_amo       = rq_iss_amo;
      op_slot      = rq_iss_idx;
      op_tgt_valid = rq_iss_tgt_valid;
      op_replay    = 1'b1;
      op_token     = rq_iss_token;
      op_rsv       = ((rq_iss_op == `JL2_OP_LOAD) && (rq_iss_size == `JL2_SIZE_64)) ? 2'd2 : 2'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Reservation to the core interface
  // --------------------------------------------------------------------------
  wire [1:0] reserve_next = (sel_core || sel_rq || sel_inst) ? op_rsv : 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_reg <= 2'd0;
    end else begin
      reserve_reg <= reserve_next;
    end
  end

  assign rsp_reserve = reserve_reg;

endmodule
