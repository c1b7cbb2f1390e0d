// ============================================================================
// jl2_snoop_cov.sv : snoop lookup cover points
// ============================================================================
`include "jl2_defs.vh"

module jl2_snoop_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       lookup,
    input logic       snoop_kind,
    input logic       iq_hit,
    input logic       tag_hit,
    input logic [2:0] tag_state,
    input logic       vb_hit,
    input logic [2:0] vb_state,
    input logic       push,
    input logic       need_op,
    input logic       vb_apply,
    input logic       retry
);

  // Where the lookup found the line, and in which state
  typedef enum logic [3:0] {
    FOUND_NONE,
    FOUND_QUEUED,
    FOUND_TAG_S,
    FOUND_TAG_E,
    FOUND_TAG_O,
    FOUND_TAG_M,
    FOUND_VB_S,
    FOUND_VB_E,
    FOUND_VB_O,
    FOUND_VB_M
  } found_e;

  typedef enum logic [2:0] {
    ACT_ANSWER,
    ACT_EARLY_ACK,
    ACT_PIPE_OP,
    ACT_VICTIM,
    ACT_RETRY
  } action_e;

  found_e  found;
  action_e action;

  always_comb begin
    found = FOUND_NONE;
    if (iq_hit) found = FOUND_QUEUED;
    else if (tag_hit) begin
      case (tag_state)
        `JL2_ST_S: found = FOUND_TAG_S;
        `JL2_ST_E: found = FOUND_TAG_E;
        `JL2_ST_O: found = FOUND_TAG_O;
        default:   found = FOUND_TAG_M;
      endcase
    end else if (vb_hit) begin
      case (vb_state)
        `JL2_ST_S: found = FOUND_VB_S;
        `JL2_ST_E: found = FOUND_VB_E;
        `JL2_ST_O: found = FOUND_VB_O;
        default:   found = FOUND_VB_M;
      endcase
    end

    if (retry) action = ACT_RETRY;
    else if (push) action = ACT_EARLY_ACK;
    else if (need_op) action = ACT_PIPE_OP;
    else if (vb_apply) action = ACT_VICTIM;
    else action = ACT_ANSWER;
  end

  covergroup cg_snoop_lookup;
    cp_found: coverpoint found {
      bins none = {FOUND_NONE};
      bins queued = {FOUND_QUEUED};
      bins tag_s = {FOUND_TAG_S};
      bins tag_e = {FOUND_TAG_E};
      bins tag_o = {FOUND_TAG_O};
      bins tag_m = {FOUND_TAG_M};
      bins vb_s = {FOUND_VB_S};
      bins vb_e = {FOUND_VB_E};
      bins vb_o = {FOUND_VB_O};
      bins vb_m = {FOUND_VB_M};
    }
    cp_kind: coverpoint snoop_kind {bins shared = {`JL2_SNP_SHARED}; bins inv = {`JL2_SNP_INV};}
    cp_action: coverpoint action {
      bins answer = {ACT_ANSWER};
      bins early_ack = {ACT_EARLY_ACK};
      bins pipe_op = {ACT_PIPE_OP};
      bins victim = {ACT_VICTIM};
      bins retry = {ACT_RETRY};
    }
    found_x_kind: cross cp_found, cp_kind;
  endgroup

  cg_snoop_lookup snoop_lookup_cg = new;

  always @(posedge clk) begin
    if (rst_n && lookup) snoop_lookup_cg.sample();
  end

endmodule

bind jl2_snoop_lookup jl2_snoop_cov u_snoop_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .lookup    (l1_valid_reg),
    .snoop_kind(l1_op_reg),
    .iq_hit    (iq_hit),
    .tag_hit   (tag_hit),
    .tag_state (tag_state),
    .vb_hit    (vb_hit),
    .vb_state  (vb_state),
    .push      (l1_push),
    .need_op   (l1_need_op),
    .vb_apply  (l1_vb_apply),
    .retry     (l1_retry)
);
