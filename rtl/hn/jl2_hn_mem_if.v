// ============================================================================
// jl2_hn_mem_if.v : AXI4 manager for line reads and writes
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_mem_if #(
    parameter PADDR_WIDTH = 48,
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter EW          = 6
) (
    input clk,
    input rst_n,

    // Read requests
    input                         ar_req_valid,
    output                        ar_req_ready,
    input  [`JL2_HN_AXI_ID_W-1:0] ar_req_hid,
    input  [          LINE_W-1:0] ar_req_line,

    // Read beats
    output                         rd_valid,
    input                          rd_ready,
    output [ `JL2_HN_AXI_ID_W-1:0] rd_hid,
    output                         rd_last,
    output                         rd_err,
    output [`JL2_HN_BEAT_BITS-1:0] rd_data,

    // Write requests
    input                         aw_req_valid,
    output                        aw_req_ready,
    input  [`JL2_HN_AXI_ID_W-1:0] aw_req_hid,
    input  [          LINE_W-1:0] aw_req_line,
    input  [              EW-1:0] aw_req_entry,

    // Write data from the line buffer
    output                         w_rd_valid,
    input                          w_rd_ready,
    output [               EW-1:0] w_rd_entry,
    output                         w_rd_beat,
    input  [`JL2_HN_BEAT_BITS-1:0] w_rd_data,

    // Write responses
    output                        wr_resp_valid,
    output [`JL2_HN_AXI_ID_W-1:0] wr_resp_hid,
    output                        wr_resp_err,

    // AXI4 manager, read
    output                         m_axi_arvalid,
    input                          m_axi_arready,
    output [ `JL2_HN_AXI_ID_W-1:0] m_axi_arid,
    output [      PADDR_WIDTH-1:0] m_axi_araddr,
    output [                  7:0] m_axi_arlen,
    output [                  2:0] m_axi_arsize,
    output [                  1:0] m_axi_arburst,
    input                          m_axi_rvalid,
    output                         m_axi_rready,
    input  [ `JL2_HN_AXI_ID_W-1:0] m_axi_rid,
    input  [`JL2_HN_BEAT_BITS-1:0] m_axi_rdata,
    input  [                  1:0] m_axi_rresp,
    input                          m_axi_rlast,

    // AXI4 manager, write
    output                          m_axi_awvalid,
    input                           m_axi_awready,
    output [  `JL2_HN_AXI_ID_W-1:0] m_axi_awid,
    output [       PADDR_WIDTH-1:0] m_axi_awaddr,
    output [                   7:0] m_axi_awlen,
    output [                   2:0] m_axi_awsize,
    output [                   1:0] m_axi_awburst,
    output                          m_axi_wvalid,
    input                           m_axi_wready,
    output [ `JL2_HN_BEAT_BITS-1:0] m_axi_wdata,
    output [`JL2_HN_BEAT_BYTES-1:0] m_axi_wstrb,
    output                          m_axi_wlast,
    input                           m_axi_bvalid,
    output                          m_axi_bready,
    input  [  `JL2_HN_AXI_ID_W-1:0] m_axi_bid,
    input  [                   1:0] m_axi_bresp
);

  // ==========================================================================
  // Read address
  // ==========================================================================
  reg                        arvalid_reg;
  reg [`JL2_HN_AXI_ID_W-1:0] arid_reg;
  reg [          LINE_W-1:0] arline_reg;

  assign ar_req_ready = !arvalid_reg || m_axi_arready;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
    end else if (ar_req_ready) begin
      arvalid_reg <= ar_req_valid;
    end
  end

  always @(posedge clk) begin
    if (ar_req_valid && ar_req_ready) begin
      arid_reg   <= ar_req_hid;
      arline_reg <= ar_req_line;
    end
  end

  assign m_axi_arvalid = arvalid_reg && rst_n;
  assign m_axi_arid    = arid_reg;
  assign m_axi_araddr  = {arline_reg, 6'b0};
  assign m_axi_arlen   = `JL2_HN_AXI_LEN;
  assign m_axi_arsize  = `JL2_HN_AXI_SIZE;
  assign m_axi_arburst = `JL2_HN_AXI_INCR;

  // ==========================================================================
  // Read data
  // ==========================================================================
  // RLAST names the beat, because every burst is two beats long. Both
  // response channels stay closed while rst_n is low.
  assign rd_valid      = m_axi_rvalid && rst_n;
  assign m_axi_rready  = rd_ready && rst_n;
  assign rd_hid        = m_axi_rid;
  assign rd_last       = m_axi_rlast;
  assign rd_err        = m_axi_rresp[1];
  assign rd_data       = m_axi_rdata;

  // ==========================================================================
  // Write address
  // ==========================================================================
  reg                         awvalid_reg;
  reg  [`JL2_HN_AXI_ID_W-1:0] awid_reg;
  reg  [          LINE_W-1:0] awline_reg;
  reg                         wr_active_reg;
  reg  [              EW-1:0] wr_entry_reg;

  wire                        aw_take = aw_req_valid && aw_req_ready;
  wire                        aw_done = !awvalid_reg || m_axi_awready;

  // One write burst at a time keeps the W beats in AW order
  assign aw_req_ready = !wr_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (aw_take) begin
      awvalid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      awid_reg     <= aw_req_hid;
      awline_reg   <= aw_req_line;
      wr_entry_reg <= aw_req_entry;
    end
  end

  assign m_axi_awvalid = awvalid_reg && rst_n;
  assign m_axi_awid    = awid_reg;
  assign m_axi_awaddr  = {awline_reg, 6'b0};
  assign m_axi_awlen   = `JL2_HN_AXI_LEN;
  assign m_axi_awsize  = `JL2_HN_AXI_SIZE;
  assign m_axi_awburst = `JL2_HN_AXI_INCR;

  // ==========================================================================
  // Write data
  // ==========================================================================
  reg                          rd_next_reg;
  reg                          rd_both_reg;
  reg                          rd_flight_reg;
  reg                          rd_flight_beat_reg;
  reg                          wvalid_reg;
  reg                          wlast_reg;
  reg  [`JL2_HN_BEAT_BITS-1:0] wdata_reg;
  reg                          w_done_reg;

  wire                         w_take = wvalid_reg && m_axi_wready;
  wire                         w_last_take = w_take && wlast_reg;

  assign w_rd_valid = wr_active_reg && !rd_both_reg && !rd_flight_reg && !wvalid_reg;
  assign w_rd_entry = wr_entry_reg;
  assign w_rd_beat  = rd_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_active_reg <= 1'b0;
      rd_next_reg   <= 1'b0;
      rd_both_reg   <= 1'b0;
      rd_flight_reg <= 1'b0;
      wvalid_reg    <= 1'b0;
      w_done_reg    <= 1'b0;
    end else begin
      if (aw_take) begin
        wr_active_reg <= 1'b1;
        rd_next_reg   <= 1'b0;
        rd_both_reg   <= 1'b0;
        w_done_reg    <= 1'b0;
      end else if ((w_done_reg || w_last_take) && aw_done) begin
        wr_active_reg <= 1'b0;
      end else if (w_last_take) begin
        w_done_reg <= 1'b1;
      end

      if (w_rd_valid && w_rd_ready) begin
        rd_flight_reg      <= 1'b1;
        rd_flight_beat_reg <= rd_next_reg;
        rd_next_reg        <= 1'b1;
        rd_both_reg        <= rd_next_reg;
      end else begin
        rd_flight_reg <= 1'b0;
      end

      if (rd_flight_reg) begin
        wvalid_reg <= 1'b1;
      end else if (w_take) begin
        wvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_flight_reg) begin
      wdata_reg <= w_rd_data;
      wlast_reg <= rd_flight_beat_reg;
    end
  end

  assign m_axi_wvalid  = wvalid_reg && rst_n;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = {`JL2_HN_BEAT_BYTES{1'b1}};
  assign m_axi_wlast   = wlast_reg;

  // ==========================================================================
  // Write response
  // ==========================================================================
  assign m_axi_bready  = rst_n;
  assign wr_resp_valid = m_axi_bvalid && rst_n;
  assign wr_resp_hid   = m_axi_bid;
  assign wr_resp_err   = m_axi_bresp[1];

  wire unused_resp = m_axi_rresp[0] ^ m_axi_bresp[0];

endmodule
