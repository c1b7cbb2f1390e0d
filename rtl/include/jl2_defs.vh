// ============================================================================
// jl2_defs.vh : shared widths, opcodes and message encodings
// ============================================================================
`ifndef JL2_DEFS_VH
`define JL2_DEFS_VH

// ----------------------------------------------------------------------------
// Fixed widths
// ----------------------------------------------------------------------------
`define JL2_BEAT_BITS      256
`define JL2_BEAT_BYTES     32
`define JL2_LINE_BITS      512
`define JL2_LINE_OFFSET    6
`define JL2_CORE_ID_W      6
`define JL2_NODE_W         7
`define JL2_TXN_W          6
`define JL2_HTXN_W         8
`define JL2_STATE_W        3
`define JL2_CRD_W          4
`define JL2_CRD_MAX        15
`define JL2_APB_ADDR_W     12

// ----------------------------------------------------------------------------
// Line states
// ----------------------------------------------------------------------------
`define JL2_ST_I           3'd0
`define JL2_ST_S           3'd1
`define JL2_ST_E           3'd2
`define JL2_ST_O           3'd3
`define JL2_ST_M           3'd4

// ----------------------------------------------------------------------------
// Core request opcodes
// ----------------------------------------------------------------------------
`define JL2_OP_W           4
`define JL2_OP_LOAD        4'd0
`define JL2_OP_STORE       4'd1
`define JL2_OP_AMO         4'd2
`define JL2_OP_LR          4'd3
`define JL2_OP_SC          4'd4
`define JL2_OP_PREFETCH_W  4'd5
`define JL2_OP_FENCE       4'd6
`define JL2_OP_CLEAN       4'd7
`define JL2_OP_INVAL       4'd8

// Access size, log2 of bytes
`define JL2_SIZE_W         3
`define JL2_SIZE_4         3'd2
`define JL2_SIZE_8         3'd3
`define JL2_SIZE_32        3'd5
`define JL2_SIZE_64        3'd6

// AMO functions
`define JL2_AMO_W          4
`define JL2_AMO_ADD        4'd0
`define JL2_AMO_SWAP       4'd1
`define JL2_AMO_XOR        4'd2
`define JL2_AMO_OR         4'd3
`define JL2_AMO_AND        4'd4
`define JL2_AMO_MIN        4'd5
`define JL2_AMO_MAX        4'd6
`define JL2_AMO_MINU       4'd7
`define JL2_AMO_MAXU       4'd8

// Core response status
`define JL2_RSP_W          2
`define JL2_RSP_OKAY       2'd0
`define JL2_RSP_SC_FAIL    2'd1
`define JL2_RSP_ERROR      2'd2

// ----------------------------------------------------------------------------
// Fabric messages
// ----------------------------------------------------------------------------
// Request channel, out
`define JL2_REQ_OP_W       3
`define JL2_REQ_RS         3'd0
`define JL2_REQ_RU         3'd1
`define JL2_REQ_UPG        3'd2
`define JL2_REQ_WB         3'd3
`define JL2_REQ_EVC        3'd4

// Snoop channel, in
`define JL2_SNP_SHARED     1'b0
`define JL2_SNP_INV        1'b1

// Response channel, out
`define JL2_MRSP_SNPRESP   1'b0
`define JL2_MRSP_COMPACK   1'b1

// Response channel, in
`define JL2_SRSP_UPGGRANT  1'b0
`define JL2_SRSP_WBACK     1'b1

// Data channel, out
`define JL2_MDAT_WB        1'b0
`define JL2_MDAT_SNP       1'b1

// Outbound transaction ID: top bit selects the victim buffer
`define JL2_TXN_VICTIM_BIT 5

// ----------------------------------------------------------------------------
// Protocol error types, ERR_STATUS bit = type - 1
// ----------------------------------------------------------------------------
`define JL2_ERR_W          4
`define JL2_ERR_NONE       4'd0
`define JL2_ERR_CRD_OVF    4'd1
`define JL2_ERR_IN_OVF     4'd2
`define JL2_ERR_RSP_NOMATCH 4'd3
`define JL2_ERR_DAT_NOMATCH 4'd4
`define JL2_ERR_BAD_STATE  4'd5
`define JL2_ERR_UPG_LOST   4'd6
`define JL2_ERR_TYPES      6

// ----------------------------------------------------------------------------
// Internal sizes
// ----------------------------------------------------------------------------
`define JL2_REPLAY_DEPTH   16
`define JL2_RSPQ_DEPTH     8
`define JL2_CREQ_DEPTH     2
`define JL2_SRSP_DEPTH     2
`define JL2_INSTALL_AGE    8
`define JL2_IQ_AGE_LIMIT   64
`define JL2_LR_HOLD_LIMIT  64
`define JL2_FLOP_RAM_BITS  384
`define JL2_DATA_BANKS     4

// ----------------------------------------------------------------------------
// Pipeline op classes and MSHR request kinds
// ----------------------------------------------------------------------------
`define JL2_MSHR_KIND_W    3
`define JL2_MSHR_RS        3'd0
`define JL2_MSHR_RU        3'd1
`define JL2_MSHR_UPG       3'd2
`define JL2_MSHR_CLEAN     3'd3

`define JL2_INST_KIND_W    2
`define JL2_INST_FILL      2'd0
`define JL2_INST_UPGRADE   2'd1
`define JL2_INST_CLEAN     2'd2
`define JL2_INST_ERROR     2'd3

// ----------------------------------------------------------------------------
// Registers, byte offsets on APB
// ----------------------------------------------------------------------------
`define JL2_REG_ID         12'h000
`define JL2_REG_CONFIG     12'h004
`define JL2_REG_CONFIG1    12'h008
`define JL2_REG_STATUS     12'h00C
`define JL2_REG_ERR_STATUS 12'h010
`define JL2_REG_ERR_INFO   12'h014
`define JL2_REG_ERR_ADDR   12'h018
`define JL2_REG_ERR_ADDR_HI 12'h01C
`define JL2_REG_IRQ_ENABLE 12'h020
`define JL2_ID_VALUE       32'h4A4C_0200

`endif
