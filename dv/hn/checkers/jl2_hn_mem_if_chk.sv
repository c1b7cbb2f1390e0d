// ============================================================================
// jl2_hn_mem_if_chk.sv : AXI4 manager assertions
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_mem_if_chk #(
    parameter int PADDR_WIDTH = 48,
    parameter int LINE_W      = PADDR_WIDTH - 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rd_valid,
    input logic                         rd_ready,
    input logic                         rd_err,
    input logic                         wr_resp_valid,
    input logic                         wr_resp_err,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic [                  6:0] m_axi_arid,
    input logic [      PADDR_WIDTH-1:0] m_axi_araddr,
    input logic [                  7:0] m_axi_arlen,
    input logic [                  2:0] m_axi_arsize,
    input logic [                  1:0] m_axi_arburst,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready,
    input logic [                  6:0] m_axi_rid,
    input logic [                  1:0] m_axi_rresp,
    input logic                         m_axi_rlast,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic [                  6:0] m_axi_awid,
    input logic [      PADDR_WIDTH-1:0] m_axi_awaddr,
    input logic [                  7:0] m_axi_awlen,
    input logic [                  2:0] m_axi_awsize,
    input logic [                  1:0] m_axi_awburst,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic [`JL2_HN_BEAT_BITS-1:0] m_axi_wdata,
    input logic [                 31:0] m_axi_wstrb,
    input logic                         m_axi_wlast,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic [                  6:0] m_axi_bid,
    input logic [                  1:0] m_axi_bresp
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // --------------------------------------------------------------------------
  // Burst shape
  // --------------------------------------------------------------------------
  a_ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arlen == `JL2_HN_AXI_LEN &&
                   m_axi_arsize == `JL2_HN_AXI_SIZE && m_axi_arburst == `JL2_HN_AXI_INCR &&
                   m_axi_araddr[5:0] == 6'd0);
  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awlen == `JL2_HN_AXI_LEN &&
                   m_axi_awsize == `JL2_HN_AXI_SIZE && m_axi_awburst == `JL2_HN_AXI_INCR &&
                   m_axi_awaddr[5:0] == 6'd0);
  a_wstrb :
  assert property (m_axi_wvalid |-> m_axi_wstrb == '1);
  a_bready :
  assert property (m_axi_bready);

  logic w_second;
  always_ff @(posedge clk) begin
    if (!rst_n) w_second <= 1'b0;
    else if (m_axi_wvalid && m_axi_wready) w_second <= !w_second;
  end
  a_wlast :
  assert property (m_axi_wvalid |-> m_axi_wlast == w_second);

  // --------------------------------------------------------------------------
  // One open memory operation per line and per ID
  // --------------------------------------------------------------------------
  logic              rd_open  [128];
  logic              wr_open  [128];
  logic [LINE_W-1:0] op_line  [128];
  logic              ar_clash;
  logic              aw_clash;

  always_comb begin
    ar_clash = rd_open[m_axi_arid] || wr_open[m_axi_arid];
    aw_clash = rd_open[m_axi_awid] || wr_open[m_axi_awid];
    for (int i = 0; i < 128; i++) begin
      if ((rd_open[i] || wr_open[i]) && op_line[i] == m_axi_araddr[PADDR_WIDTH-1:6])
        ar_clash = 1'b1;
      if ((rd_open[i] || wr_open[i]) && op_line[i] == m_axi_awaddr[PADDR_WIDTH-1:6])
        aw_clash = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 128; i++) begin
        rd_open[i] <= 1'b0;
        wr_open[i] <= 1'b0;
      end
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) rd_open[m_axi_rid] <= 1'b0;
      if (m_axi_bvalid && m_axi_bready) wr_open[m_axi_bid] <= 1'b0;
      if (m_axi_arvalid && m_axi_arready) begin
        rd_open[m_axi_arid] <= 1'b1;
        op_line[m_axi_arid] <= m_axi_araddr[PADDR_WIDTH-1:6];
      end
      if (m_axi_awvalid && m_axi_awready) begin
        wr_open[m_axi_awid] <= 1'b1;
        op_line[m_axi_awid] <= m_axi_awaddr[PADDR_WIDTH-1:6];
      end
    end
  end

  a_ar_one_per_line :
  assert property (m_axi_arvalid && m_axi_arready |-> !ar_clash);
  a_aw_one_per_line :
  assert property (m_axi_awvalid && m_axi_awready |-> !aw_clash);
  a_ar_aw_lines :
  assert property (m_axi_arvalid && m_axi_arready && m_axi_awvalid && m_axi_awready |->
                   m_axi_araddr != m_axi_awaddr && m_axi_arid != m_axi_awid);

  // --------------------------------------------------------------------------
  // Error detection
  // --------------------------------------------------------------------------
  a_rd_err :
  assert property (rd_valid |-> rd_err == (m_axi_rresp == `JL2_HN_AXI_SLVERR ||
                                           m_axi_rresp == `JL2_HN_AXI_DECERR));
  a_wr_err :
  assert property (wr_resp_valid |-> wr_resp_err == (m_axi_bresp == `JL2_HN_AXI_SLVERR ||
                                                     m_axi_bresp == `JL2_HN_AXI_DECERR));

endmodule

bind jl2_hn_mem_if jl2_hn_mem_if_chk #(
    .PADDR_WIDTH(PADDR_WIDTH),
    .LINE_W     (LINE_W)
) u_mem_if_chk (.*);
