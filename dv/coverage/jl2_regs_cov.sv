// ============================================================================
// jl2_regs_cov.sv : occupancy and error cover points
// ============================================================================
`include "jl2_defs.vh"

module jl2_regs_cov #(
    parameter int MSHRS   = 16,
    parameter int VICTIMS = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init_done,
    input logic [           5:0] mshr_busy,
    input logic [           3:0] victim_busy,
    input logic                  fabric_err_valid,
    input logic [`JL2_ERR_W-1:0] fabric_err_type,
    input logic                  mshr_err_valid,
    input logic [`JL2_ERR_W-1:0] mshr_err_type,
    input logic                  victim_err_valid,
    input logic [`JL2_ERR_W-1:0] victim_err_type
);

  // --------------------------------------------------------------------------
  // Occupancy ends
  // --------------------------------------------------------------------------
  covergroup cg_occupancy;
    cp_mshr: coverpoint mshr_busy {bins empty = {0}; bins full = {MSHRS};}
    cp_victim: coverpoint victim_busy {bins empty = {0}; bins full = {VICTIMS};}
  endgroup

  cg_occupancy occupancy_cg = new;

  always @(posedge clk) begin
    if (rst_n && init_done) occupancy_cg.sample();
  end

  // --------------------------------------------------------------------------
  // Error kinds
  // --------------------------------------------------------------------------
  // Each source is sampled on its own, so errors that meet in one cycle
  // all count.
  logic [`JL2_ERR_W-1:0] err_type;

  covergroup cg_error;
    cp_type: coverpoint err_type {
      bins crd_ovf = {`JL2_ERR_CRD_OVF};
      bins in_ovf = {`JL2_ERR_IN_OVF};
      bins rsp_nomatch = {`JL2_ERR_RSP_NOMATCH};
      bins dat_nomatch = {`JL2_ERR_DAT_NOMATCH};
      bins bad_state = {`JL2_ERR_BAD_STATE};
      bins upg_lost = {`JL2_ERR_UPG_LOST};
    }
  endgroup

  cg_error error_cg = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fabric_err_valid) begin
        err_type = fabric_err_type;
        error_cg.sample();
      end
      if (mshr_err_valid) begin
        err_type = mshr_err_type;
        error_cg.sample();
      end
      if (victim_err_valid) begin
        err_type = victim_err_type;
        error_cg.sample();
      end
    end
  end

endmodule

bind jl2_regs jl2_regs_cov #(
    .MSHRS  (MSHRS),
    .VICTIMS(VICTIMS)
) u_regs_cov (.*);
