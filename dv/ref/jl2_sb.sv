// ============================================================================
// jl2_sb.sv : per-cache scoreboard feeding the reference model
// ============================================================================
module jl2_sb #(
    parameter int PADDR_WIDTH = 48
) (
    input logic                   clk,
    input logic                   rst_n,
    input int                     cache,
    input logic                   s_core_req_valid,
    input logic                   s_core_req_ready,
    input logic [            3:0] s_core_req_op,
    input logic [            5:0] s_core_req_id,
    input logic [PADDR_WIDTH-1:0] s_core_req_addr,
    input logic [            2:0] s_core_req_size,
    input logic [          255:0] s_core_req_wdata,
    input logic [           31:0] s_core_req_wstrb,
    input logic [            3:0] s_core_req_amo,
    input logic                   s_core_rsp_valid,
    input logic                   s_core_rsp_ready,
    input logic [            5:0] s_core_rsp_id,
    input logic [            1:0] s_core_rsp_status,
    input logic [          255:0] s_core_rsp_data,
    input logic                   s_core_rsp_beat,
    input logic                   s_core_rsp_last,
    input logic                   m_core_inv_valid,
    input logic [PADDR_WIDTH-7:0] m_core_inv_line
);

  import jl2_ref_pkg::*;

  longint cycle;
  longint requests;
  longint responses;
  longint notices;
  int     mismatches;

  initial begin
    cycle = 0;
    requests = 0;
    responses = 0;
    notices = 0;
    mismatches = 0;
  end

  // --------------------------------------------------------------------------
  // Transactions into the model
  // --------------------------------------------------------------------------
  // Responses go first, so a request reusing the ID of a response finishing in
  // the same cycle is seen after it.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      jl2_ref_reset();
    end else if (sb_enable) begin
      if (s_core_rsp_valid && s_core_rsp_ready) begin
        int errs;
        if ($isunknown({s_core_rsp_id, s_core_rsp_status, s_core_rsp_beat, s_core_rsp_last}))
          $error("jl2_sb cache %0d cycle %0d: unknown value on the core response", cache, cycle);
        errs = jl2_ref_respond(
          cache,
          int'(s_core_rsp_id),
          int'(s_core_rsp_status),
          int'(s_core_rsp_beat),
          int'(s_core_rsp_last),
          s_core_rsp_data,
          cycle
        );
        responses <= responses + 1;
        if (errs != 0) begin
          mismatches <= mismatches + errs;
          $error("jl2_sb cache %0d cycle %0d: id %0d response disagrees with the reference model",
                 cache, cycle, s_core_rsp_id);
        end
      end

      if (s_core_req_valid && s_core_req_ready) begin
        longint line;
        line = longint'(s_core_req_addr) >> 6;
        if ($isunknown({s_core_req_op, s_core_req_id, s_core_req_addr, s_core_req_size}))
          $error("jl2_sb cache %0d cycle %0d: unknown value on the core request", cache, cycle);
        if (jl2_ref_need_seed(line) != 0) seed_line(line);
        jl2_ref_accept(cache, int'(s_core_req_id), int'(s_core_req_op), longint'(s_core_req_addr),
                       int'(s_core_req_size), s_core_req_wdata, s_core_req_wstrb,
                       int'(s_core_req_amo), cycle);
        requests <= requests + 1;
      end

      if (m_core_inv_valid) begin
        if ($isunknown(m_core_inv_line))
          $error("jl2_sb cache %0d cycle %0d: unknown line on the line-loss notice", cache, cycle);
        jl2_ref_notice(cache, longint'(m_core_inv_line), cycle);
        notices <= notices + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  // One scoreboard closes the model for all caches before the verdict.
  bit ended;

  initial ended = 1'b0;

  always @(posedge clk) begin
    if (cache == 0 && jl2_tb_pkg::test_ending && !ended) begin
      int errs;
      ended <= 1'b1;
      errs = end_of_test(cycle, jl2_tb_pkg::num_caches);
      if (errs != 0)
        jl2_tb_pkg::tb_error($sformatf("reference model and ownership check: %0d errors", errs));
    end
  end

endmodule
