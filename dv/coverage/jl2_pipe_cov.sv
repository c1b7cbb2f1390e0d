// ============================================================================
// jl2_pipe_cov.sv : op and line state cover points at P2
// ============================================================================
`include "jl2_defs.vh"

module jl2_pipe_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       op_valid,
    input logic [1:0] op_class,
    input logic [3:0] op_code,
    input logic       op_snoop_kind,
    input logic       hit,
    input logic [2:0] hit_state
);

  localparam logic [1:0] CLASS_CORE = 2'd0;
  localparam logic [1:0] CLASS_SNOOP = 2'd2;
  localparam logic [1:0] CLASS_APPLY = 2'd3;

  // Core ops, snoop ops and queue applies share one op axis
  typedef enum logic [3:0] {
    OP_LOAD,
    OP_STORE,
    OP_AMO,
    OP_LR,
    OP_SC,
    OP_PREFETCH_W,
    OP_CLEAN,
    OP_INVAL,
    OP_SNP_SHARED,
    OP_SNP_INV,
    OP_APPLY,
    OP_OTHER
  } op_e;

  op_e        op;
  logic [2:0] state;

  always_comb begin
    op = OP_OTHER;
    if (op_class == CLASS_CORE) begin
      case (op_code)
        `JL2_OP_LOAD:       op = OP_LOAD;
        `JL2_OP_STORE:      op = OP_STORE;
        `JL2_OP_AMO:        op = OP_AMO;
        `JL2_OP_LR:         op = OP_LR;
        `JL2_OP_SC:         op = OP_SC;
        `JL2_OP_PREFETCH_W: op = OP_PREFETCH_W;
        `JL2_OP_CLEAN:      op = OP_CLEAN;
        `JL2_OP_INVAL:      op = OP_INVAL;
        default:            op = OP_OTHER;
      endcase
    end else if (op_class == CLASS_SNOOP) begin
      op = (op_snoop_kind == `JL2_SNP_INV) ? OP_SNP_INV : OP_SNP_SHARED;
    end else if (op_class == CLASS_APPLY) begin
      op = OP_APPLY;
    end
    state = hit ? hit_state : `JL2_ST_I;
  end

  covergroup cg_pipe_op;
    cp_op: coverpoint op {
      bins load = {OP_LOAD};
      bins store = {OP_STORE};
      bins amo = {OP_AMO};
      bins lr = {OP_LR};
      bins sc = {OP_SC};
      bins prefetch_w = {OP_PREFETCH_W};
      bins clean = {OP_CLEAN};
      bins inval = {OP_INVAL};
      bins snp_shared = {OP_SNP_SHARED};
      bins snp_inv = {OP_SNP_INV};
      bins apply = {OP_APPLY};
    }
    cp_state: coverpoint state {
      bins st_i = {`JL2_ST_I};
      bins st_s = {`JL2_ST_S};
      bins st_e = {`JL2_ST_E};
      bins st_o = {`JL2_ST_O};
      bins st_m = {`JL2_ST_M};
    }
    op_x_state: cross cp_op, cp_state;
  endgroup

  cg_pipe_op pipe_op_cg = new;

  always @(posedge clk) begin
    if (rst_n && op_valid && op != OP_OTHER) pipe_op_cg.sample();
  end

endmodule

bind jl2_req_pipe jl2_pipe_cov u_pipe_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .op_valid     (p2_valid_reg),
    .op_class     (p2_class_reg),
    .op_code      (p2_op_reg),
    .op_snoop_kind(p2_skind_reg),
    .hit          (u_decide.hit),
    .hit_state    (u_decide.hit_state)
);
