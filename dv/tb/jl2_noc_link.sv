// ============================================================================
// jl2_noc_link.sv : ordered link with random delay and stalls
// ============================================================================
module jl2_noc_link #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_msg,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_msg
);
  import jl2_tb_pkg::*;

  typedef struct {
    longint           due;
    logic [WIDTH-1:0] msg;
  } item_t;

  item_t pending[$];

  always @(posedge clk) begin
    item_t item;
    if (!rst_n) begin
      pending.delete();
      out_valid <= 1'b0;
      out_msg   <= '0;
    end else begin
      if (in_valid) begin
        item.msg = in_msg;
        item.due = cycle;
        if (cfg.noc_delay_max > 0) item.due += longint'($urandom % (cfg.noc_delay_max + 1));
        pending.push_back(item);
      end

      // Head only, so the link keeps its order
      out_valid <= 1'b0;
      if (pending.size() > 0 && pending[0].due <= cycle &&
          !(cfg.noc_stall_pct > 0 && ($urandom % 100) < cfg.noc_stall_pct)) begin
        item = pending.pop_front();
        out_valid <= 1'b1;
        out_msg   <= item.msg;
      end
    end
  end

endmodule
