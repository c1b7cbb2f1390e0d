// ============================================================================
// jl2_arb_cnt_chk.sv : P0 grant counters for the tests
// ============================================================================
module jl2_arb_cnt_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       mshr_inst_grant,
    input logic       snp_op_valid,
    input logic       snp_op_grant,
    input logic [6:0] node
);

  import jl2_tb_pkg::*;

  // An install granted while a snoop op waits has won by age, because snoop
  // ops otherwise go first.
  always @(posedge clk) begin
    if (rst_n && node < MAX_CACHES) begin
      if (mshr_inst_grant && snp_op_valid && !snp_op_grant) arb_aged_installs[node]++;
      if (mshr_inst_grant) arb_installs[node]++;
      if (snp_op_grant) arb_snoop_ops[node]++;
      if (snp_op_valid) arb_snoop_waits[node]++;
    end
  end

endmodule

bind jl2_req_pipe jl2_arb_cnt_chk u_jl2_arb_cnt_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mshr_inst_grant(mshr_inst_grant),
    .snp_op_valid   (snp_op_valid),
    .snp_op_grant   (snp_op_grant),
    .node           (jl2_top.cfg_node_id)
);
