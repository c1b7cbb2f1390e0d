// ============================================================================
// jl2_hn_regs.v : home APB registers, error capture and interrupt
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_regs #(
    parameter NCACHES     = 64,
    parameter TRACKERS    = 32,
    parameter BINV        = 8,
    parameter REQ_DEPTH   = 15,
    parameter SF_ENTRIES  = 8192,
    parameter SF_WAYS     = 8,
    parameter SLICE_BITS  = 6,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter SLICE_W     = (SLICE_BITS > 0) ? SLICE_BITS : 1
) (
    input clk,
    input rst_n,

    input [        6:0] cfg_node_id,
    input [SLICE_W-1:0] cfg_slice,

    // APB3 slave
    input                           s_apb_psel,
    input                           s_apb_penable,
    input                           s_apb_pwrite,
    input  [`JL2_HN_APB_ADDR_W-1:0] s_apb_paddr,
    input  [                  31:0] s_apb_pwdata,
    output [                  31:0] s_apb_prdata,
    output                          s_apb_pready,
    output                          s_apb_pslverr,
    output                          irq,

    // Status sources
    input       sf_ready,
    input       idle,
    input [3:0] req_count,
    input [6:0] trk_count,
    input [4:0] binv_count,

    // Error sources
    input [`JL2_HN_ERR_TYPES-1:0] fab_err_vec,
    input [           LINE_W-1:0] fab_err_line,
    input [                  6:0] fab_err_node,
    input [`JL2_HN_ERR_TYPES-1:0] trk_err_vec,
    input [           LINE_W-1:0] trk_err_line,
    input [                  6:0] trk_err_node
);

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  localparam ERR_TYPES = `JL2_HN_ERR_TYPES;
  localparam ERR_W = `JL2_HN_ERR_W;
  localparam [31:0] NCACHES_VALUE = NCACHES;
  localparam [31:0] TRACKERS_VALUE = TRACKERS;
  localparam [31:0] BINV_VALUE = BINV;
  localparam [31:0] REQ_DEPTH_VALUE = REQ_DEPTH;
  localparam [31:0] LOG2_SF_ENTRIES = $clog2(SF_ENTRIES);
  localparam [31:0] LOG2_SF_WAYS = $clog2(SF_WAYS);
  localparam [31:0] SLICE_BITS_VALUE = SLICE_BITS;
  localparam [31:0] PADDR_WIDTH_VALUE = PADDR_WIDTH;

  localparam [31:0] CONFIG_VALUE = {
    2'd0,
    LOG2_SF_WAYS[2:0],
    LOG2_SF_ENTRIES[3:0],
    REQ_DEPTH_VALUE[3:0],
    BINV_VALUE[4:0],
    TRACKERS_VALUE[6:0],
    NCACHES_VALUE[6:0]
  };

  wire [5:0] slice_value;

  generate
    if (SLICE_BITS > 0) begin : g_slice
      assign slice_value = {{(6 - SLICE_W) {1'b0}}, cfg_slice};
    end else begin : g_no_slice
      wire unused_slice = ^cfg_slice;
      assign slice_value = 6'd0;
    end
  endgenerate

  wire [31:0] config1_value = {
    2'd0, slice_value, 5'd0, SLICE_BITS_VALUE[2:0], 1'b0, cfg_node_id, 2'd0, PADDR_WIDTH_VALUE[5:0]
  };

  // Status, sampled once per cycle
  reg [31:0] status_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= 32'd0;
    end else begin
      status_reg <= {12'd0, req_count, 2'd0, binv_count, trk_count, idle, sf_ready};
    end
  end

  // ==========================================================================
  // Error capture
  // ==========================================================================
  reg  [ERR_TYPES-1:0] err_status_reg;
  reg  [    ERR_W-1:0] err_type_reg;
  reg  [          6:0] err_node_reg;
  reg  [   LINE_W-1:0] err_line_reg;
  reg  [ERR_TYPES-1:0] irq_enable_reg;
  reg                  irq_reg;

  wire                 access = s_apb_psel & s_apb_penable & s_apb_pready;
  wire                 write = access & s_apb_pwrite;
  wire                 sel_err_status = (s_apb_paddr == `JL2_HN_REG_ERR_STATUS);
  wire                 sel_irq_enable = (s_apb_paddr == `JL2_HN_REG_IRQ_ENABLE);

  // Type of the lowest bit set, 0 for none
  function [ERR_W-1:0] lowest_type;
    input [ERR_TYPES-1:0] vec;
    integer index;
    begin
      lowest_type = `JL2_HN_ERR_NONE;
      for (index = ERR_TYPES - 1; index >= 0; index = index - 1) begin
        if (vec[index]) lowest_type = index[ERR_W-1:0] + 1'b1;
      end
    end
  endfunction

  wire [ERR_TYPES-1:0] err_clear = (write & sel_err_status) ? s_apb_pwdata[ERR_TYPES-1:0] :
      {ERR_TYPES{1'b0}};
  wire [ERR_TYPES-1:0] err_kept = err_status_reg & ~err_clear;
  wire fab_err = (fab_err_vec != {ERR_TYPES{1'b0}});
  wire trk_err = (trk_err_vec != {ERR_TYPES{1'b0}});
  wire capture = (err_kept == {ERR_TYPES{1'b0}}) && (fab_err || trk_err);

  // A new error in the cycle of a clear still sets its bit.
  always @(posedge clk) begin
    if (!rst_n) begin
      err_status_reg <= {ERR_TYPES{1'b0}};
      err_type_reg   <= `JL2_HN_ERR_NONE;
      err_node_reg   <= 7'd0;
      err_line_reg   <= {LINE_W{1'b0}};
      irq_enable_reg <= {ERR_TYPES{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      err_status_reg <= err_kept | fab_err_vec | trk_err_vec;
      if (capture) begin
        err_type_reg <= fab_err ? lowest_type(fab_err_vec) : lowest_type(trk_err_vec);
        err_node_reg <= fab_err ? fab_err_node : trk_err_node;
        err_line_reg <= fab_err ? fab_err_line : trk_err_line;
      end
      if (write && sel_irq_enable) irq_enable_reg <= s_apb_pwdata[ERR_TYPES-1:0];
      irq_reg <= |(err_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg & rst_n;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  wire [PADDR_WIDTH-1:0] err_addr = {err_line_reg, {`JL2_HN_LINE_OFFSET{1'b0}}};
  wire [31:0] err_addr_high;

  generate
    if (PADDR_WIDTH > 32) begin : g_addr_high
      assign err_addr_high = {{(64 - PADDR_WIDTH) {1'b0}}, err_addr[PADDR_WIDTH-1:32]};
    end else begin : g_no_addr_high
      assign err_addr_high = 32'd0;
    end
  endgenerate

  wire unused_pwdata = ^s_apb_pwdata[31:ERR_TYPES];
  wire [31:0] err_info_value = {17'd0, err_node_reg, {(8 - ERR_W) {1'b0}}, err_type_reg};

  reg [31:0] read_data;
  reg mapped;

  always @(*) begin
    read_data = 32'd0;
    mapped    = 1'b1;
    case (s_apb_paddr)
      `JL2_HN_REG_ID:          read_data = `JL2_HN_ID_VALUE;
      `JL2_HN_REG_CONFIG:      read_data = CONFIG_VALUE;
      `JL2_HN_REG_CONFIG1:     read_data = config1_value;
      `JL2_HN_REG_STATUS:      read_data = status_reg;
      `JL2_HN_REG_ERR_STATUS:  read_data = {{(32 - ERR_TYPES) {1'b0}}, err_status_reg};
      `JL2_HN_REG_ERR_INFO:    read_data = err_info_value;
      `JL2_HN_REG_ERR_ADDR:    read_data = err_addr[31:0];
      `JL2_HN_REG_ERR_ADDR_HI: read_data = err_addr_high;
      `JL2_HN_REG_IRQ_ENABLE:  read_data = {{(32 - ERR_TYPES) {1'b0}}, irq_enable_reg};
      default:                 mapped = 1'b0;
    endcase
  end

  // Zero wait states, held off only while reset is asserted
  assign s_apb_pready  = rst_n;
  assign s_apb_prdata  = (access & ~s_apb_pwrite) ? read_data : 32'd0;
  assign s_apb_pslverr = access & ~mapped;

endmodule
