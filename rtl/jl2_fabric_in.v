// ============================================================================
// jl2_fabric_in.v : inbound fabric links, credits and response queue
// ============================================================================
`include "jl2_defs.vh"

module jl2_fabric_in #(
    parameter MSHRS       = 16,
    parameter SNOOP_DEPTH = 8,
    parameter PADDR_WIDTH = 48,
    // Derived width, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6
) (
    input clk,
    input rst_n,
    input init_done,

    // Fabric links
    input               s_snp_valid,
    output              s_snp_crd,
    input               s_snp_op,
    input  [       7:0] s_snp_txn,
    input  [LINE_W-1:0] s_snp_line,

    input               s_rsp_valid,
    output              s_rsp_crd,
    input               s_rsp_op,
    input  [       5:0] s_rsp_txn,
    input  [LINE_W-1:0] s_rsp_line,
    input  [       2:0] s_rsp_state,

    input               s_dat_valid,
    output              s_dat_crd,
    input  [       5:0] s_dat_txn,
    input  [LINE_W-1:0] s_dat_line,
    input  [       2:0] s_dat_state,
    input               s_dat_beat,
    input  [     255:0] s_dat_data,

    // Snoop engine
    output              snp_in_valid,
    output              snp_in_op,
    output [       7:0] snp_in_txn,
    output [LINE_W-1:0] snp_in_line,
    input  [       1:0] snp_crd_return,

    // MSHR file
    output              mshr_dat_valid,
    output [       5:0] mshr_dat_txn,
    output [LINE_W-1:0] mshr_dat_line,
    output [       2:0] mshr_dat_state,
    output              mshr_dat_beat,
    output [     255:0] mshr_dat_data,
    output              mshr_rsp_valid,
    output              mshr_rsp_op,
    output [       5:0] mshr_rsp_txn,
    output [LINE_W-1:0] mshr_rsp_line,
    output [       2:0] mshr_rsp_state,
    input  [       1:0] mshr_dat_crd_return,

    // Victim buffer
    output              vb_rsp_valid,
    output              vb_rsp_op,
    output [       5:0] vb_rsp_txn,
    output [LINE_W-1:0] vb_rsp_line,

    // Messages dropped for want of a credit
    output              in_ovf,
    output [LINE_W-1:0] in_ovf_line
);

  // ==========================================================================
  // Credit counts
  // ==========================================================================
  localparam IN_W = 8;
  localparam [31:0] SNP_CREDITS_FULL = SNOOP_DEPTH;
  localparam [IN_W-1:0] SNP_CREDITS = SNP_CREDITS_FULL[IN_W-1:0];
  localparam [IN_W-1:0] RSP_CREDITS = `JL2_SRSP_DEPTH;
  localparam [31:0] DAT_CREDITS_FULL = 2 * MSHRS;
  localparam [IN_W-1:0] DAT_CREDITS = DAT_CREDITS_FULL[IN_W-1:0];

  // ==========================================================================
  // Inbound credit bookkeeping
  // ==========================================================================
  // *_owed counts credits still to be returned to the home, *_held the
  // credits the home holds. A message arriving with nothing held is dropped.
  reg             init_seen_reg;
  reg  [IN_W-1:0] snp_owed_reg;
  reg  [IN_W-1:0] snp_owed_next;
  reg  [IN_W-1:0] snp_held_reg;
  reg  [IN_W-1:0] snp_held_next;
  reg  [IN_W-1:0] rsp_owed_reg;
  reg  [IN_W-1:0] rsp_owed_next;
  reg  [IN_W-1:0] rsp_held_reg;
  reg  [IN_W-1:0] rsp_held_next;
  reg  [IN_W-1:0] dat_owed_reg;
  reg  [IN_W-1:0] dat_owed_next;
  reg  [IN_W-1:0] dat_held_reg;
  reg  [IN_W-1:0] dat_held_next;
  // The home may spend a credit from the cycle after its pulse on the port.
  reg             s_snp_crd_reg;
  reg             s_rsp_crd_reg;
  reg             s_dat_crd_reg;

  wire            init_load = init_done && !init_seen_reg;
  wire            snp_accept = s_snp_valid && (snp_held_reg != {IN_W{1'b0}});
  wire            rsp_accept = s_rsp_valid && (rsp_held_reg != {IN_W{1'b0}});
  wire            dat_accept = s_dat_valid && (dat_held_reg != {IN_W{1'b0}});
  wire            snp_ovf = s_snp_valid && !snp_accept;
  wire            rsp_ovf = s_rsp_valid && !rsp_accept;
  wire            dat_ovf = s_dat_valid && !dat_accept;
  wire            snp_return = init_seen_reg && (snp_owed_reg != {IN_W{1'b0}});
  wire            rsp_return = init_seen_reg && (rsp_owed_reg != {IN_W{1'b0}});
  wire            dat_return = init_seen_reg && (dat_owed_reg != {IN_W{1'b0}});
  wire            rsp_pop;

  always @* begin
    snp_owed_next = snp_owed_reg + {{(IN_W - 2) {1'b0}}, snp_crd_return} -
        {{(IN_W - 1) {1'b0}}, snp_return};
    rsp_owed_next = rsp_owed_reg + {{(IN_W - 1) {1'b0}}, rsp_pop} -
        {{(IN_W - 1) {1'b0}}, rsp_return};
    dat_owed_next = dat_owed_reg + {{(IN_W - 2) {1'b0}}, mshr_dat_crd_return} -
        {{(IN_W - 1) {1'b0}}, dat_return};
    if (init_load) begin
      snp_owed_next = SNP_CREDITS;
      rsp_owed_next = RSP_CREDITS;
      dat_owed_next = DAT_CREDITS;
    end
    snp_held_next = snp_held_reg + {{(IN_W - 1) {1'b0}}, s_snp_crd_reg} -
        {{(IN_W - 1) {1'b0}}, snp_accept};
    rsp_held_next = rsp_held_reg + {{(IN_W - 1) {1'b0}}, s_rsp_crd_reg} -
        {{(IN_W - 1) {1'b0}}, rsp_accept};
    dat_held_next = dat_held_reg + {{(IN_W - 1) {1'b0}}, s_dat_crd_reg} -
        {{(IN_W - 1) {1'b0}}, dat_accept};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      init_seen_reg <= 1'b0;
      snp_owed_reg  <= {IN_W{1'b0}};
      snp_held_reg  <= {IN_W{1'b0}};
      rsp_owed_reg  <= {IN_W{1'b0}};
      rsp_held_reg  <= {IN_W{1'b0}};
      dat_owed_reg  <= {IN_W{1'b0}};
      dat_held_reg  <= {IN_W{1'b0}};
      s_snp_crd_reg <= 1'b0;
      s_rsp_crd_reg <= 1'b0;
      s_dat_crd_reg <= 1'b0;
    end else begin
      init_seen_reg <= init_seen_reg || init_done;
      snp_owed_reg  <= snp_owed_next;
      snp_held_reg  <= snp_held_next;
      rsp_owed_reg  <= rsp_owed_next;
      rsp_held_reg  <= rsp_held_next;
      dat_owed_reg  <= dat_owed_next;
      dat_held_reg  <= dat_held_next;
      s_snp_crd_reg <= snp_return;
      s_rsp_crd_reg <= rsp_return;
      s_dat_crd_reg <= dat_return;
    end
  end

  assign s_snp_crd = s_snp_crd_reg & rst_n;
  assign s_rsp_crd = s_rsp_crd_reg & rst_n;
  assign s_dat_crd = s_dat_crd_reg & rst_n;

  // ==========================================================================
  // Inbound snoop and data, one register stage
  // ==========================================================================
  reg              snp_in_valid_reg;
  reg              snp_in_op_reg;
  reg [       7:0] snp_in_txn_reg;
  reg [LINE_W-1:0] snp_in_line_reg;
  reg              dat_in_valid_reg;
  reg [       5:0] dat_in_txn_reg;
  reg [LINE_W-1:0] dat_in_line_reg;
  reg [       2:0] dat_in_state_reg;
  reg              dat_in_beat_reg;
  reg [     255:0] dat_in_data_reg;

  // The message fields are reset with the valid bits. An unreset field would
  // carry X from a netlist started at X into the error capture of the MSHR
  // file, through mapped logic that does not mask it with the valid bit.
  always @(posedge clk) begin
    if (!rst_n) begin
      snp_in_valid_reg <= 1'b0;
      snp_in_op_reg    <= 1'b0;
      snp_in_txn_reg   <= 8'd0;
      snp_in_line_reg  <= {LINE_W{1'b0}};
      dat_in_valid_reg <= 1'b0;
      dat_in_txn_reg   <= 6'd0;
      dat_in_line_reg  <= {LINE_W{1'b0}};
      dat_in_state_reg <= 3'd0;
      dat_in_beat_reg  <= 1'b0;
    end else begin
      snp_in_valid_reg <= snp_accept;
      dat_in_valid_reg <= dat_accept;
      if (snp_accept) begin
        snp_in_op_reg   <= s_snp_op;
        snp_in_txn_reg  <= s_snp_txn;
        snp_in_line_reg <= s_snp_line;
      end
      if (dat_accept) begin
        dat_in_txn_reg   <= s_dat_txn;
        dat_in_line_reg  <= s_dat_line;
        dat_in_state_reg <= s_dat_state;
        dat_in_beat_reg  <= s_dat_beat;
      end
    end
  end

  always @(posedge clk) begin
    if (dat_accept) dat_in_data_reg <= s_dat_data;
  end

  assign snp_in_valid   = snp_in_valid_reg;
  assign snp_in_op      = snp_in_op_reg;
  assign snp_in_txn     = snp_in_txn_reg;
  assign snp_in_line    = snp_in_line_reg;
  assign mshr_dat_valid = dat_in_valid_reg;
  assign mshr_dat_txn   = dat_in_txn_reg;
  assign mshr_dat_line  = dat_in_line_reg;
  assign mshr_dat_state = dat_in_state_reg;
  assign mshr_dat_beat  = dat_in_beat_reg;
  assign mshr_dat_data  = dat_in_data_reg;

  // ==========================================================================
  // Inbound response queue
  // ==========================================================================
  // Both receivers always accept, so the head leaves in the cycle after it
  // arrives. The two slots match the credits granted for this link.
  localparam RSPQ_MSG_W = 1 + 6 + LINE_W + 3;

  reg  [RSPQ_MSG_W-1:0] rspq_slot_reg                                               [0:1];
  reg  [           1:0] rspq_valid_reg;
  reg  [           1:0] rspq_valid_next;
  reg                   rspq_head_reg;
  reg                   rspq_tail_reg;
  wire [RSPQ_MSG_W-1:0] rspq_head_msg = rspq_slot_reg[rspq_head_reg];
  wire                  rspq_push = rsp_accept && !rspq_valid_reg[rspq_tail_reg];
  wire                  rspq_full_ovf = rsp_accept && rspq_valid_reg[rspq_tail_reg];
  wire                  rspq_head_op = rspq_head_msg[RSPQ_MSG_W-1];
  wire [           5:0] rspq_head_txn = rspq_head_msg[RSPQ_MSG_W-2-:6];
  wire [    LINE_W-1:0] rspq_head_line = rspq_head_msg[3+:LINE_W];
  wire [           2:0] rspq_head_state = rspq_head_msg[2:0];
  wire                  rspq_head_vb = rspq_head_txn[`JL2_TXN_VICTIM_BIT];

  assign rsp_pop = rspq_valid_reg[rspq_head_reg];

  always @* begin
    rspq_valid_next = rspq_valid_reg;
    if (rsp_pop) rspq_valid_next[rspq_head_reg] = 1'b0;
    if (rspq_push) rspq_valid_next[rspq_tail_reg] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rspq_valid_reg <= 2'b00;
      rspq_head_reg  <= 1'b0;
      rspq_tail_reg  <= 1'b0;
    end else begin
      rspq_valid_reg <= rspq_valid_next;
      if (rsp_pop) rspq_head_reg <= !rspq_head_reg;
      if (rspq_push) rspq_tail_reg <= !rspq_tail_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rspq_slot_reg[0] <= {RSPQ_MSG_W{1'b0}};
      rspq_slot_reg[1] <= {RSPQ_MSG_W{1'b0}};
    end else if (rspq_push) begin
      rspq_slot_reg[rspq_tail_reg] <= {s_rsp_op, s_rsp_txn, s_rsp_line, s_rsp_state};
    end
  end

  assign mshr_rsp_valid = rsp_pop && !rspq_head_vb;
  assign mshr_rsp_op    = rspq_head_op;
  assign mshr_rsp_txn   = rspq_head_txn;
  assign mshr_rsp_line  = rspq_head_line;
  assign mshr_rsp_state = rspq_head_state;
  assign vb_rsp_valid   = rsp_pop && rspq_head_vb;
  assign vb_rsp_op      = rspq_head_op;
  assign vb_rsp_txn     = rspq_head_txn;
  assign vb_rsp_line    = rspq_head_line;

  // ==========================================================================
  // Overflow report
  // ==========================================================================
  assign in_ovf         = snp_ovf || rsp_ovf || dat_ovf || rspq_full_ovf;
  assign in_ovf_line    = snp_ovf ? s_snp_line : (dat_ovf ? s_dat_line : s_rsp_line);

endmodule
