// ============================================================================
// jl2_top_cov.sv : home message cover points
// ============================================================================
`include "jl2_defs.vh"

module jl2_top_cov (
    input logic       clk,
    input logic       rst_n,
    input logic       s_snp_valid,
    input logic       s_snp_op,
    input logic       s_rsp_valid,
    input logic       s_rsp_op,
    input logic [2:0] s_rsp_state,
    input logic       s_dat_valid,
    input logic [2:0] s_dat_state,
    input logic       s_dat_beat
);

  // Home responses: UpgradeGrant in E or M, WbAck, grant data in S, E or M
  typedef enum logic [2:0] {
    HOME_UPGRADE_E,
    HOME_UPGRADE_M,
    HOME_WBACK,
    HOME_DATA_S,
    HOME_DATA_E,
    HOME_DATA_M,
    HOME_OTHER
  } home_e;

  home_e response;
  home_e data;

  always_comb begin
    if (s_rsp_op == `JL2_SRSP_WBACK) response = HOME_WBACK;
    else if (s_rsp_state == `JL2_ST_M) response = HOME_UPGRADE_M;
    else if (s_rsp_state == `JL2_ST_E) response = HOME_UPGRADE_E;
    else response = HOME_OTHER;

    case (s_dat_state)
      `JL2_ST_S: data = HOME_DATA_S;
      `JL2_ST_E: data = HOME_DATA_E;
      `JL2_ST_M: data = HOME_DATA_M;
      default:   data = HOME_OTHER;
    endcase
  end

  covergroup cg_home_response;
    cp_kind: coverpoint response {
      bins upgrade_e = {HOME_UPGRADE_E};
      bins upgrade_m = {HOME_UPGRADE_M};
      bins wback = {HOME_WBACK};
    }
  endgroup

  covergroup cg_home_data;
    cp_kind: coverpoint data {
      bins data_s = {HOME_DATA_S}; bins data_e = {HOME_DATA_E}; bins data_m = {HOME_DATA_M};
    }
    cp_beat: coverpoint s_dat_beat {bins beat0 = {1'b0}; bins beat1 = {1'b1};}
  endgroup

  covergroup cg_home_snoop;
    cp_kind: coverpoint s_snp_op {bins shared = {`JL2_SNP_SHARED}; bins inv = {`JL2_SNP_INV};}
  endgroup

  cg_home_response home_response_cg = new;
  cg_home_data     home_data_cg = new;
  cg_home_snoop    home_snoop_cg = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_rsp_valid) home_response_cg.sample();
      if (s_dat_valid) home_data_cg.sample();
      if (s_snp_valid) home_snoop_cg.sample();
    end
  end

endmodule

bind jl2_top jl2_top_cov u_top_cov (.*);
