// ============================================================================
// jl2_hn_defs.vh : home node widths, message encodings and errors
// ============================================================================
`ifndef JL2_HN_DEFS_VH
`define JL2_HN_DEFS_VH

// ----------------------------------------------------------------------------
// Fixed widths
// ----------------------------------------------------------------------------
`define JL2_HN_BEAT_BITS     256
`define JL2_HN_BEAT_BYTES    32
`define JL2_HN_LINE_OFFSET   6
`define JL2_HN_NODE_W        7
`define JL2_HN_CTXN_W        6
`define JL2_HN_SNP_TXN_W     8
`define JL2_HN_STATE_W       3
`define JL2_HN_CRD_W         4
`define JL2_HN_CRD_MAX       15
`define JL2_HN_APB_ADDR_W    12

// Handle of a tracker or back-invalidation entry: bit 6 set names entry
// [3:0] of the back-invalidation pool, clear names tracker [5:0]. The
// handle is the AXI ID and the low bits of the snoop ID.
`define JL2_HN_HID_W         7
`define JL2_HN_HID_BINV_BIT  6
`define JL2_HN_AXI_ID_W      7

// Initial credits of the inbound response and data links
`define JL2_HN_RSP_CREDITS   8
`define JL2_HN_DAT_CREDITS   8

// ----------------------------------------------------------------------------
// Line states
// ----------------------------------------------------------------------------
`define JL2_HN_ST_I          3'd0
`define JL2_HN_ST_S          3'd1
`define JL2_HN_ST_E          3'd2
`define JL2_HN_ST_O          3'd3
`define JL2_HN_ST_M          3'd4

// ----------------------------------------------------------------------------
// Mesh messages
// ----------------------------------------------------------------------------
// Request link, in
`define JL2_HN_REQ_OP_W      3
`define JL2_HN_REQ_RS        3'd0
`define JL2_HN_REQ_RU        3'd1
`define JL2_HN_REQ_UPG       3'd2
`define JL2_HN_REQ_WB        3'd3
`define JL2_HN_REQ_EVC       3'd4

// Snoop link, out
`define JL2_HN_SNP_SHARED    1'b0
`define JL2_HN_SNP_INV       1'b1

// Response link, in
`define JL2_HN_SRSP_SNPRESP  1'b0
`define JL2_HN_SRSP_COMPACK  1'b1

// Response link, out
`define JL2_HN_MRSP_UPGGRANT 1'b0
`define JL2_HN_MRSP_WBACK    1'b1

// Data link, in
`define JL2_HN_SDAT_WB       1'b0
`define JL2_HN_SDAT_SNP      1'b1

// ----------------------------------------------------------------------------
// AXI4
// ----------------------------------------------------------------------------
`define JL2_HN_AXI_LEN       8'd1
`define JL2_HN_AXI_SIZE      3'd5
`define JL2_HN_AXI_INCR      2'b01
`define JL2_HN_AXI_OKAY      2'b00
`define JL2_HN_AXI_SLVERR    2'b10
`define JL2_HN_AXI_DECERR    2'b11

// ----------------------------------------------------------------------------
// Error types, ERR_STATUS bit = type - 1
// ----------------------------------------------------------------------------
`define JL2_HN_ERR_W         4
`define JL2_HN_ERR_NONE      4'd0
`define JL2_HN_ERR_CRD_OVF   4'd1
`define JL2_HN_ERR_IN_OVF    4'd2
`define JL2_HN_ERR_RSP_NOMATCH 4'd3
`define JL2_HN_ERR_DAT_NOMATCH 4'd4
`define JL2_HN_ERR_BAD_SRC   4'd5
`define JL2_HN_ERR_BAD_SLICE 4'd6
`define JL2_HN_ERR_BAD_OP    4'd7
`define JL2_HN_ERR_MEM_RD    4'd8
`define JL2_HN_ERR_MEM_WR    4'd9
`define JL2_HN_ERR_TYPES     9

// ----------------------------------------------------------------------------
// Snoop filter
// ----------------------------------------------------------------------------
`define JL2_HN_SF_BANKS      4
`define JL2_HN_SF_BANK_W     2

// ----------------------------------------------------------------------------
// Registers, byte offsets on APB
// ----------------------------------------------------------------------------
`define JL2_HN_REG_ID        12'h000
`define JL2_HN_REG_CONFIG    12'h004
`define JL2_HN_REG_CONFIG1   12'h008
`define JL2_HN_REG_STATUS    12'h00C
`define JL2_HN_REG_ERR_STATUS 12'h010
`define JL2_HN_REG_ERR_INFO  12'h014
`define JL2_HN_REG_ERR_ADDR  12'h018
`define JL2_HN_REG_ERR_ADDR_HI 12'h01C
`define JL2_HN_REG_IRQ_ENABLE 12'h020
`define JL2_HN_ID_VALUE      32'h4A480100

`endif
