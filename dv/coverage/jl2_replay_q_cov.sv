// ============================================================================
// jl2_replay_q_cov.sv : replay queue cover points
// ============================================================================
module jl2_replay_q_cov (
    input logic clk,
    input logic rst_n,
    input logic rsv_ok
);

  covergroup cg_replay_q;
    cp_full: coverpoint rsv_ok {bins full = {1'b0};}
  endgroup

  cg_replay_q replay_q_cg = new;

  always @(posedge clk) begin
    if (rst_n) replay_q_cg.sample();
  end

endmodule

bind jl2_replay_q jl2_replay_q_cov u_replay_q_cov (.*);
