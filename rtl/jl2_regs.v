// ============================================================================
// jl2_regs.v : APB register block, error capture and interrupt
// ============================================================================
`include "jl2_defs.vh"

module jl2_regs #(
    parameter CAPACITY    = 262144,
    parameter WAYS        = 8,
    parameter MSHRS       = 16,
    parameter IQ_DEPTH    = 8,
    parameter VICTIMS     = 8,
    parameter SNOOP_DEPTH = 8,
    parameter PADDR_WIDTH = 48,
    parameter LINE_W      = PADDR_WIDTH - `JL2_LINE_OFFSET
) (
    input clk,
    input rst_n,

    input [`JL2_NODE_W-1:0] cfg_node_id,

    // APB3 slave
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input  [`JL2_APB_ADDR_W-1:0] s_apb_paddr,
    input  [               31:0] s_apb_pwdata,
    output [               31:0] s_apb_prdata,
    output                       s_apb_pready,
    output                       s_apb_pslverr,
    output                       irq,

    // Status sources
    input       init_done,
    input [5:0] mshr_busy,
    input [3:0] victim_busy,
    input [3:0] snoop_busy,
    input [3:0] iq_count,
    input [5:0] outstanding,

    // Error sources
    input                  fabric_err_valid,
    input [`JL2_ERR_W-1:0] fabric_err_type,
    input [    LINE_W-1:0] fabric_err_line,
    input                  mshr_err_valid,
    input [`JL2_ERR_W-1:0] mshr_err_type,
    input [    LINE_W-1:0] mshr_err_line,
    input                  victim_err_valid,
    input [`JL2_ERR_W-1:0] victim_err_type,
    input [    LINE_W-1:0] victim_err_line
);

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  localparam ERR_TYPES = `JL2_ERR_TYPES;
  localparam [31:0] LOG2_CAPACITY = $clog2(CAPACITY);
  localparam [31:0] WAYS_VALUE = WAYS;
  localparam [31:0] MSHRS_VALUE = MSHRS;
  localparam [31:0] IQ_DEPTH_VALUE = IQ_DEPTH;
  localparam [31:0] VICTIMS_VALUE = VICTIMS;
  localparam [31:0] SNOOP_DEPTH_VALUE = SNOOP_DEPTH;
  localparam [31:0] PADDR_WIDTH_VALUE = PADDR_WIDTH;

  localparam [31:0] CONFIG_VALUE = {
    4'd0,
    SNOOP_DEPTH_VALUE[3:0],
    VICTIMS_VALUE[3:0],
    IQ_DEPTH_VALUE[3:0],
    MSHRS_VALUE[5:0],
    WAYS_VALUE[4:0],
    LOG2_CAPACITY[4:0]
  };

  // ==========================================================================
  // Error capture
  // ==========================================================================
  reg  [ ERR_TYPES-1:0] err_status_reg;
  reg  [ ERR_TYPES-1:0] err_status_next;
  reg  [`JL2_ERR_W-1:0] err_info_reg;
  reg  [`JL2_ERR_W-1:0] err_info_next;
  reg  [    LINE_W-1:0] err_line_reg;
  reg  [    LINE_W-1:0] err_line_next;
  reg  [ ERR_TYPES-1:0] irq_enable_reg;
  reg  [ ERR_TYPES-1:0] irq_enable_next;
  reg                   irq_reg;

  wire                  access = s_apb_psel & s_apb_penable & s_apb_pready;
  wire                  write = access & s_apb_pwrite;
  wire                  sel_err_status = (s_apb_paddr == `JL2_REG_ERR_STATUS);
  wire                  sel_irq_enable = (s_apb_paddr == `JL2_REG_IRQ_ENABLE);

  // One bit per error type, bit (type - 1)
  function [ERR_TYPES-1:0] type_bit;
    input valid;
    input [`JL2_ERR_W-1:0] err_type;
    integer index;
    begin
      type_bit = {ERR_TYPES{1'b0}};
      for (index = 0; index < ERR_TYPES; index = index + 1) begin
        if (valid && (err_type == index[`JL2_ERR_W-1:0] + 1'b1)) begin
          type_bit[index] = 1'b1;
        end
      end
    end
  endfunction

  wire [ERR_TYPES-1:0] err_set = type_bit(
      fabric_err_valid, fabric_err_type
  ) | type_bit(
      mshr_err_valid, mshr_err_type
  ) | type_bit(
      victim_err_valid, victim_err_type
  );
  wire [ERR_TYPES-1:0] err_clear = (write & sel_err_status) ? s_apb_pwdata[ERR_TYPES-1:0] :
      {ERR_TYPES{1'b0}};
  wire [ERR_TYPES-1:0] err_kept = err_status_reg & ~err_clear;

  // A new error in the cycle of a clear still sets its bit.
  always @(*) begin
    err_status_next = err_kept | err_set;
    err_info_next   = err_info_reg;
    err_line_next   = err_line_reg;
    if (err_kept == {ERR_TYPES{1'b0}}) begin
      if (fabric_err_valid) begin
        err_info_next = fabric_err_type;
        err_line_next = fabric_err_line;
      end else if (mshr_err_valid) begin
        err_info_next = mshr_err_type;
        err_line_next = mshr_err_line;
      end else if (victim_err_valid) begin
        err_info_next = victim_err_type;
        err_line_next = victim_err_line;
      end
    end
    irq_enable_next = irq_enable_reg;
    if (write && sel_irq_enable) begin
      irq_enable_next = s_apb_pwdata[ERR_TYPES-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_status_reg <= {ERR_TYPES{1'b0}};
      err_info_reg   <= `JL2_ERR_NONE;
      err_line_reg   <= {LINE_W{1'b0}};
      irq_enable_reg <= {ERR_TYPES{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      err_status_reg <= err_status_next;
      err_info_reg   <= err_info_next;
      err_line_reg   <= err_line_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(err_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg & rst_n;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  wire [PADDR_WIDTH-1:0] err_addr = {err_line_reg, {`JL2_LINE_OFFSET{1'b0}}};
  wire [31:0] err_addr_high;

  generate
    if (PADDR_WIDTH > 32) begin : g_addr_high
      assign err_addr_high = {{(64 - PADDR_WIDTH) {1'b0}}, err_addr[PADDR_WIDTH-1:32]};
    end else begin : g_no_addr_high
      assign err_addr_high = 32'd0;
    end
  endgenerate

  wire unused_pwdata = ^s_apb_pwdata[31:ERR_TYPES];
  wire idle = (mshr_busy == 6'd0) & (victim_busy == 4'd0) & (snoop_busy == 4'd0) &
      (iq_count == 4'd0) & (outstanding == 6'd0);
  wire [31:0] status_value = {
    10'd0, outstanding, victim_busy, iq_count, mshr_busy, idle, init_done
  };

  reg [31:0] read_data;
  reg mapped;

  always @(*) begin
    read_data = 32'd0;
    mapped    = 1'b1;
    case (s_apb_paddr)
      `JL2_REG_ID:          read_data = `JL2_ID_VALUE;
      `JL2_REG_CONFIG:      read_data = CONFIG_VALUE;
      `JL2_REG_CONFIG1:     read_data = {17'd0, cfg_node_id, 2'd0, PADDR_WIDTH_VALUE[5:0]};
      `JL2_REG_STATUS:      read_data = status_value;
      `JL2_REG_ERR_STATUS:  read_data = {{(32 - ERR_TYPES) {1'b0}}, err_status_reg};
      `JL2_REG_ERR_INFO:    read_data = {{(32 - `JL2_ERR_W) {1'b0}}, err_info_reg};
      `JL2_REG_ERR_ADDR:    read_data = err_addr[31:0];
      `JL2_REG_ERR_ADDR_HI: read_data = err_addr_high;
      `JL2_REG_IRQ_ENABLE:  read_data = {{(32 - ERR_TYPES) {1'b0}}, irq_enable_reg};
      default:              mapped = 1'b0;
    endcase
  end

  // Zero wait states, held off only while reset is asserted
  assign s_apb_pready  = rst_n;
  assign s_apb_prdata  = (access & ~s_apb_pwrite) ? read_data : 32'd0;
  assign s_apb_pslverr = access & ~mapped;

endmodule
