// ============================================================================
// jl2_hn_fabric_if.v : home mesh links, credits and message checks
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_fabric_if #(
    parameter NCACHES     = 64,
    parameter REQ_DEPTH   = 15,
    parameter SLICE_BITS  = 6,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter SLICE_W     = (SLICE_BITS > 0) ? SLICE_BITS : 1
) (
    input               clk,
    input               rst_n,
    input [SLICE_W-1:0] cfg_slice,
    input               sf_ready,

    // ------------------------------------------------------------------------
    // Mesh links
    // ------------------------------------------------------------------------
    input               s_req_valid,
    output              s_req_crd,
    input  [       2:0] s_req_op,
    input  [       5:0] s_req_txn,
    input  [LINE_W-1:0] s_req_line,
    input  [       6:0] s_req_src,
    input               s_req_retain,

    output              m_snp_valid,
    input               m_snp_crd,
    output              m_snp_op,
    output [       7:0] m_snp_txn,
    output [LINE_W-1:0] m_snp_line,
    output [       6:0] m_snp_dst,

    input               s_rsp_valid,
    output              s_rsp_crd,
    input               s_rsp_op,
    input  [       7:0] s_rsp_txn,
    input  [LINE_W-1:0] s_rsp_line,
    input  [       6:0] s_rsp_src,
    input  [       2:0] s_rsp_state,
    input               s_rsp_data,
    input               s_rsp_dirty,

    output              m_rsp_valid,
    input               m_rsp_crd,
    output              m_rsp_op,
    output [       5:0] m_rsp_txn,
    output [LINE_W-1:0] m_rsp_line,
    output [       2:0] m_rsp_state,
    output [       6:0] m_rsp_dst,

    input               s_dat_valid,
    output              s_dat_crd,
    input               s_dat_kind,
    input  [       7:0] s_dat_txn,
    input  [LINE_W-1:0] s_dat_line,
    input  [       6:0] s_dat_src,
    input  [       2:0] s_dat_state,
    input               s_dat_beat,
    input  [     255:0] s_dat_data,

    output              m_dat_valid,
    input               m_dat_crd,
    output [       5:0] m_dat_txn,
    output [LINE_W-1:0] m_dat_line,
    output [       2:0] m_dat_state,
    output              m_dat_beat,
    output [     255:0] m_dat_data,
    output [       6:0] m_dat_dst,

    // ------------------------------------------------------------------------
    // Request queue
    // ------------------------------------------------------------------------
    output              req_in_valid,
    output [       2:0] req_in_op,
    output [       5:0] req_in_txn,
    output [LINE_W-1:0] req_in_line,
    output [       6:0] req_in_src,
    output              req_in_retain,
    output              req_in_bad,
    input               req_slot_free,

    // ------------------------------------------------------------------------
    // Tracker file, inbound
    // ------------------------------------------------------------------------
    output              rsp_in_valid,
    output              rsp_in_op,
    output [       7:0] rsp_in_txn,
    output [LINE_W-1:0] rsp_in_line,
    output [       6:0] rsp_in_src,
    output [       2:0] rsp_in_state,
    output              rsp_in_data,
    output              rsp_in_dirty,

    output              dat_in_valid,
    output              dat_in_kind,
    output [       7:0] dat_in_txn,
    output [LINE_W-1:0] dat_in_line,
    output [       6:0] dat_in_src,
    output [       2:0] dat_in_state,
    output              dat_in_beat,
    output [     255:0] dat_in_data,

    // ------------------------------------------------------------------------
    // Tracker file, outbound
    // ------------------------------------------------------------------------
    input               snp_out_valid,
    output              snp_out_ready,
    input               snp_out_op,
    input  [       7:0] snp_out_txn,
    input  [LINE_W-1:0] snp_out_line,
    input  [       6:0] snp_out_dst,

    input               rsp_out_valid,
    output              rsp_out_ready,
    input               rsp_out_op,
    input  [       5:0] rsp_out_txn,
    input  [LINE_W-1:0] rsp_out_line,
    input  [       2:0] rsp_out_state,
    input  [       6:0] rsp_out_dst,

    input               dat_out_valid,
    output              dat_out_ready,
    input  [       5:0] dat_out_txn,
    input  [LINE_W-1:0] dat_out_line,
    input  [       2:0] dat_out_state,
    input               dat_out_beat,
    input  [       6:0] dat_out_dst,
    input  [     255:0] dat_out_data,

    // ------------------------------------------------------------------------
    // Errors
    // ------------------------------------------------------------------------
    output [`JL2_HN_ERR_TYPES-1:0] fab_err_vec,
    output [           LINE_W-1:0] fab_err_line,
    output [                  6:0] fab_err_node
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam ERR_TYPES = `JL2_HN_ERR_TYPES;
  localparam CRD_W = `JL2_HN_CRD_W;
  localparam [CRD_W-1:0] CRD_MAX = `JL2_HN_CRD_MAX;
  localparam [CRD_W-1:0] CRD_ZERO = {CRD_W{1'b0}};
  localparam [31:0] REQ_DEPTH_VALUE = REQ_DEPTH;
  localparam [31:0] NCACHES_VALUE = NCACHES;
  localparam [CRD_W-1:0] REQ_CREDITS = REQ_DEPTH_VALUE[CRD_W-1:0];
  localparam [CRD_W-1:0] RSP_CREDITS = `JL2_HN_RSP_CREDITS;
  localparam [CRD_W-1:0] DAT_CREDITS = `JL2_HN_DAT_CREDITS;
  localparam [7:0] NODES = NCACHES_VALUE[7:0];

  // ERR_STATUS bit of each type
  localparam CRD_OVF_BIT = `JL2_HN_ERR_CRD_OVF - 1;
  localparam IN_OVF_BIT = `JL2_HN_ERR_IN_OVF - 1;
  localparam BAD_SRC_BIT = `JL2_HN_ERR_BAD_SRC - 1;
  localparam BAD_SLICE_BIT = `JL2_HN_ERR_BAD_SLICE - 1;
  localparam BAD_OP_BIT = `JL2_HN_ERR_BAD_OP - 1;

  // ==========================================================================
  // Inbound links
  // ==========================================================================
  // Credits held by the mesh. A message counts against credits returned in
  // earlier cycles, never against a pulse of its own cycle.
  reg [CRD_W-1:0] req_held_reg;
  reg [CRD_W-1:0] rsp_held_reg;
  reg [CRD_W-1:0] dat_held_reg;

  wire req_arrive = rst_n && s_req_valid;
  wire rsp_arrive = rst_n && s_rsp_valid;
  wire dat_arrive = rst_n && s_dat_valid;

  wire req_take = req_arrive && (req_held_reg != CRD_ZERO);
  wire rsp_take = rsp_arrive && (rsp_held_reg != CRD_ZERO);
  wire dat_take = dat_arrive && (dat_held_reg != CRD_ZERO);

  wire req_ovf = req_arrive && (req_held_reg == CRD_ZERO);
  wire rsp_ovf = rsp_arrive && (rsp_held_reg == CRD_ZERO);
  wire dat_ovf = dat_arrive && (dat_held_reg == CRD_ZERO);

  // --------------------------------------------------------------------------
  // Request checks
  // --------------------------------------------------------------------------
  wire req_op_known = (s_req_op <= `JL2_HN_REQ_EVC);
  wire req_src_bad = ({1'b0, s_req_src} >= NODES);
  wire req_slice_bad;

  generate
    if (SLICE_BITS > 0) begin : g_slice
      assign req_slice_bad = (s_req_line[SLICE_BITS-1:0] != cfg_slice);
    end else begin : g_no_slice
      wire unused_slice = ^cfg_slice;
      assign req_slice_bad = 1'b0;
    end
  endgenerate

  wire req_pass = req_take && req_op_known;
  wire req_bad_op = req_take && !req_op_known;

  assign req_in_valid  = req_pass;
  assign req_in_op     = s_req_op;
  assign req_in_txn    = s_req_txn;
  assign req_in_line   = s_req_line;
  assign req_in_src    = s_req_src;
  assign req_in_retain = s_req_retain;
  assign req_in_bad    = req_src_bad || req_slice_bad;

  // --------------------------------------------------------------------------
  // Responses and data beats
  // --------------------------------------------------------------------------
  assign rsp_in_valid  = rsp_take;
  assign rsp_in_op     = s_rsp_op;
  assign rsp_in_txn    = s_rsp_txn;
  assign rsp_in_line   = s_rsp_line;
  assign rsp_in_src    = s_rsp_src;
  assign rsp_in_state  = s_rsp_state;
  assign rsp_in_data   = s_rsp_data;
  assign rsp_in_dirty  = s_rsp_dirty;

  assign dat_in_valid  = dat_take;
  assign dat_in_kind   = s_dat_kind;
  assign dat_in_txn    = s_dat_txn;
  assign dat_in_line   = s_dat_line;
  assign dat_in_src    = s_dat_src;
  assign dat_in_state  = s_dat_state;
  assign dat_in_beat   = s_dat_beat;
  assign dat_in_data   = s_dat_data;

  // --------------------------------------------------------------------------
  // Credit return
  // --------------------------------------------------------------------------
  // Each link starts owing its whole buffer and pays it back one pulse per
  // cycle once the snoop filter walk is done. A request of unknown op is
  // dropped but returns its credit, a message without a credit returns none.
  function [CRD_W-1:0] count_step;
    input [CRD_W-1:0] count;
    input up;
    input down;
    begin
      count_step = count + {{(CRD_W - 1) {1'b0}}, up} - {{(CRD_W - 1) {1'b0}}, down};
    end
  endfunction

  reg  [CRD_W-1:0] req_owed_reg;
  reg  [CRD_W-1:0] rsp_owed_reg;
  reg  [CRD_W-1:0] dat_owed_reg;
  reg              req_crd_reg;
  reg              rsp_crd_reg;
  reg              dat_crd_reg;

  wire             req_owing = (req_owed_reg != CRD_ZERO) || req_slot_free || req_bad_op;
  wire             rsp_owing = (rsp_owed_reg != CRD_ZERO) || rsp_take;
  wire             dat_owing = (dat_owed_reg != CRD_ZERO) || dat_take;
  wire             req_pulse = sf_ready && req_owing;
  wire             rsp_pulse = sf_ready && rsp_owing;
  wire             dat_pulse = sf_ready && dat_owing;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_owed_reg <= REQ_CREDITS;
      rsp_owed_reg <= RSP_CREDITS;
      dat_owed_reg <= DAT_CREDITS;
      req_crd_reg  <= 1'b0;
      rsp_crd_reg  <= 1'b0;
      dat_crd_reg  <= 1'b0;
      req_held_reg <= CRD_ZERO;
      rsp_held_reg <= CRD_ZERO;
      dat_held_reg <= CRD_ZERO;
    end else begin
      req_owed_reg <= req_owed_reg + {{(CRD_W - 1) {1'b0}}, req_slot_free} +
          {{(CRD_W - 1) {1'b0}}, req_bad_op} - {{(CRD_W - 1) {1'b0}}, req_pulse};
      rsp_owed_reg <= count_step(rsp_owed_reg, rsp_take, rsp_pulse);
      dat_owed_reg <= count_step(dat_owed_reg, dat_take, dat_pulse);
      req_crd_reg <= req_pulse;
      rsp_crd_reg <= rsp_pulse;
      dat_crd_reg <= dat_pulse;
      req_held_reg <= count_step(req_held_reg, req_crd_reg, req_take);
      rsp_held_reg <= count_step(rsp_held_reg, rsp_crd_reg, rsp_take);
      dat_held_reg <= count_step(dat_held_reg, dat_crd_reg, dat_take);
    end
  end

  assign s_req_crd = req_crd_reg & rst_n;
  assign s_rsp_crd = rsp_crd_reg & rst_n;
  assign s_dat_crd = dat_crd_reg & rst_n;

  // ==========================================================================
  // Outbound links
  // ==========================================================================
  // The mesh may return a credit in the cycle a message is sent, so the
  // limit applies to the count after the send.
  function [CRD_W:0] credit_step;
    input [CRD_W-1:0] count;
    input send;
    input credit;
    reg [CRD_W-1:0] after_send;
    begin
      after_send = count - {{(CRD_W - 1) {1'b0}}, send};
      if (credit && (after_send == CRD_MAX)) begin
        credit_step = {1'b1, after_send};
      end else begin
        credit_step = {1'b0, after_send + {{(CRD_W - 1) {1'b0}}, credit}};
      end
    end
  endfunction

  reg [CRD_W-1:0] snp_crd_reg;
  reg [CRD_W-1:0] rsp_out_crd_reg;
  reg [CRD_W-1:0] dat_out_crd_reg;

  assign snp_out_ready = rst_n && (snp_crd_reg != CRD_ZERO);
  assign rsp_out_ready = rst_n && (rsp_out_crd_reg != CRD_ZERO);
  assign dat_out_ready = rst_n && (dat_out_crd_reg != CRD_ZERO);

  wire snp_send = snp_out_valid && snp_out_ready;
  wire rsp_send = rsp_out_valid && rsp_out_ready;
  wire dat_send = dat_out_valid && dat_out_ready;

  wire [CRD_W:0] snp_crd_next = credit_step(snp_crd_reg, snp_send, m_snp_crd);
  wire [CRD_W:0] rsp_crd_next = credit_step(rsp_out_crd_reg, rsp_send, m_rsp_crd);
  wire [CRD_W:0] dat_crd_next = credit_step(dat_out_crd_reg, dat_send, m_dat_crd);
  wire crd_ovf = rst_n && (snp_crd_next[CRD_W] || rsp_crd_next[CRD_W] || dat_crd_next[CRD_W]);

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_crd_reg     <= CRD_ZERO;
      rsp_out_crd_reg <= CRD_ZERO;
      dat_out_crd_reg <= CRD_ZERO;
    end else begin
      snp_crd_reg     <= snp_crd_next[CRD_W-1:0];
      rsp_out_crd_reg <= rsp_crd_next[CRD_W-1:0];
      dat_out_crd_reg <= dat_crd_next[CRD_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Snoop and response registers
  // --------------------------------------------------------------------------
  reg              m_snp_valid_reg;
  reg              m_snp_op_reg;
  reg [       7:0] m_snp_txn_reg;
  reg [LINE_W-1:0] m_snp_line_reg;
  reg [       6:0] m_snp_dst_reg;
  reg              m_rsp_valid_reg;
  reg              m_rsp_op_reg;
  reg [       5:0] m_rsp_txn_reg;
  reg [LINE_W-1:0] m_rsp_line_reg;
  reg [       2:0] m_rsp_state_reg;
  reg [       6:0] m_rsp_dst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_snp_valid_reg <= 1'b0;
      m_rsp_valid_reg <= 1'b0;
    end else begin
      m_snp_valid_reg <= snp_send;
      m_rsp_valid_reg <= rsp_send;
    end
  end

  always @(posedge clk) begin
    if (snp_send) begin
      m_snp_op_reg   <= snp_out_op;
      m_snp_txn_reg  <= snp_out_txn;
      m_snp_line_reg <= snp_out_line;
      m_snp_dst_reg  <= snp_out_dst;
    end
    if (rsp_send) begin
      m_rsp_op_reg    <= rsp_out_op;
      m_rsp_txn_reg   <= rsp_out_txn;
      m_rsp_line_reg  <= rsp_out_line;
      m_rsp_state_reg <= rsp_out_state;
      m_rsp_dst_reg   <= rsp_out_dst;
    end
  end

  assign m_snp_valid = m_snp_valid_reg & rst_n;
  assign m_snp_op    = m_snp_op_reg;
  assign m_snp_txn   = m_snp_txn_reg;
  assign m_snp_line  = m_snp_line_reg;
  assign m_snp_dst   = m_snp_dst_reg;
  assign m_rsp_valid = m_rsp_valid_reg & rst_n;
  assign m_rsp_op    = m_rsp_op_reg;
  assign m_rsp_txn   = m_rsp_txn_reg;
  assign m_rsp_line  = m_rsp_line_reg;
  assign m_rsp_state = m_rsp_state_reg;
  assign m_rsp_dst   = m_rsp_dst_reg;

  // --------------------------------------------------------------------------
  // Grant data, two stages
  // --------------------------------------------------------------------------
  // The beat's data comes from the line buffer one cycle after the transfer,
  // so the header waits a cycle in its own stage and meets it at the port.
  reg              dat_hold_valid_reg;
  reg [       5:0] dat_hold_txn_reg;
  reg [LINE_W-1:0] dat_hold_line_reg;
  reg [       2:0] dat_hold_state_reg;
  reg              dat_hold_beat_reg;
  reg [       6:0] dat_hold_dst_reg;
  reg              m_dat_valid_reg;
  reg [       5:0] m_dat_txn_reg;
  reg [LINE_W-1:0] m_dat_line_reg;
  reg [       2:0] m_dat_state_reg;
  reg              m_dat_beat_reg;
  reg [     255:0] m_dat_data_reg;
  reg [       6:0] m_dat_dst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_hold_valid_reg <= 1'b0;
      m_dat_valid_reg    <= 1'b0;
    end else begin
      dat_hold_valid_reg <= dat_send;
      m_dat_valid_reg    <= dat_hold_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (dat_send) begin
      dat_hold_txn_reg   <= dat_out_txn;
      dat_hold_line_reg  <= dat_out_line;
      dat_hold_state_reg <= dat_out_state;
      dat_hold_beat_reg  <= dat_out_beat;
      dat_hold_dst_reg   <= dat_out_dst;
    end
    if (dat_hold_valid_reg) begin
      m_dat_txn_reg   <= dat_hold_txn_reg;
      m_dat_line_reg  <= dat_hold_line_reg;
      m_dat_state_reg <= dat_hold_state_reg;
      m_dat_beat_reg  <= dat_hold_beat_reg;
      m_dat_data_reg  <= dat_out_data;
      m_dat_dst_reg   <= dat_hold_dst_reg;
    end
  end

  assign m_dat_valid = m_dat_valid_reg & rst_n;
  assign m_dat_txn   = m_dat_txn_reg;
  assign m_dat_line  = m_dat_line_reg;
  assign m_dat_state = m_dat_state_reg;
  assign m_dat_beat  = m_dat_beat_reg;
  assign m_dat_data  = m_dat_data_reg;
  assign m_dat_dst   = m_dat_dst_reg;

  // ==========================================================================
  // Errors
  // ==========================================================================
  wire                 in_ovf = req_ovf || rsp_ovf || dat_ovf;
  wire                 req_src_err = req_pass && req_src_bad;
  wire                 req_slice_err = req_pass && req_slice_bad;

  reg  [ERR_TYPES-1:0] err_vec;
  reg  [   LINE_W-1:0] err_line;
  reg  [          6:0] err_node;

  // Line and node of the lowest type raised. A credit overflow has neither.
  always @(*) begin
    err_vec                = {ERR_TYPES{1'b0}};
    err_vec[CRD_OVF_BIT]   = crd_ovf;
    err_vec[IN_OVF_BIT]    = in_ovf;
    err_vec[BAD_SRC_BIT]   = req_src_err;
    err_vec[BAD_SLICE_BIT] = req_slice_err;
    err_vec[BAD_OP_BIT]    = req_bad_op;

    err_line               = {LINE_W{1'b0}};
    err_node               = 7'd0;
    if (crd_ovf) begin
      err_line = {LINE_W{1'b0}};
      err_node = 7'd0;
    end else if (req_ovf) begin
      err_line = s_req_line;
      err_node = s_req_src;
    end else if (rsp_ovf) begin
      err_line = s_rsp_line;
      err_node = s_rsp_src;
    end else if (dat_ovf) begin
      err_line = s_dat_line;
      err_node = s_dat_src;
    end else if (req_src_err || req_slice_err || req_bad_op) begin
      err_line = s_req_line;
      err_node = s_req_src;
    end
  end

  reg [ERR_TYPES-1:0] err_vec_reg;
  reg [   LINE_W-1:0] err_line_reg;
  reg [          6:0] err_node_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_vec_reg  <= {ERR_TYPES{1'b0}};
      err_line_reg <= {LINE_W{1'b0}};
      err_node_reg <= 7'd0;
    end else begin
      err_vec_reg  <= err_vec;
      err_line_reg <= err_line;
      err_node_reg <= err_node;
    end
  end

  assign fab_err_vec  = err_vec_reg;
  assign fab_err_line = err_line_reg;
  assign fab_err_node = err_node_reg;

endmodule
