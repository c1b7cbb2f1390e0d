// ============================================================================
// jl2_regs_chk.sv : register block assertions
// ============================================================================
module jl2_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_apb_psel,
    input logic       s_apb_penable,
    input logic       s_apb_pready,
    input logic       s_apb_pslverr,
    input logic       irq,
    input logic [5:0] err_status_reg,
    input logic [3:0] err_info_reg,
    input logic [5:0] irq_enable_reg
);

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);

  a_slverr_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(err_status_reg & irq_enable_reg)
  ));

  a_info_captured :
  assert property (@(posedge clk) disable iff (!rst_n) err_status_reg != '0 |-> err_info_reg != '0);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule

bind jl2_regs jl2_regs_chk u_regs_chk (.*);
