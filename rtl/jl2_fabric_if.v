// ============================================================================
// jl2_fabric_if.v : credited fabric links and send-time checks
// ============================================================================
`include "jl2_defs.vh"

module jl2_fabric_if #(
    // verilator lint_off UNUSEDPARAM
    // The top-level parameter set is taken whole so every unit is wired alike.
    parameter CAPACITY    = 262144,
    parameter WAYS        = 8,
    parameter VICTIMS     = 8,
    // verilator lint_on UNUSEDPARAM
    parameter MSHRS       = 16,
    parameter IQ_DEPTH    = 8,
    parameter SNOOP_DEPTH = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter IQD         = (IQ_DEPTH > 0) ? IQ_DEPTH : 1
) (
    input       clk,
    input       rst_n,
    input [6:0] cfg_node_id,
    input       init_done,

    // ------------------------------------------------------------------------
    // Fabric links
    // ------------------------------------------------------------------------
    output              m_req_valid,
    input               m_req_crd,
    output [       2:0] m_req_op,
    output [       5:0] m_req_txn,
    output [LINE_W-1:0] m_req_line,
    output [       6:0] m_req_src,
    output              m_req_retain,

    input               s_snp_valid,
    output              s_snp_crd,
    input               s_snp_op,
    input  [       7:0] s_snp_txn,
    input  [LINE_W-1:0] s_snp_line,

    output              m_rsp_valid,
    input               m_rsp_crd,
    output              m_rsp_op,
    output [       7:0] m_rsp_txn,
    output [LINE_W-1:0] m_rsp_line,
    output [       6:0] m_rsp_src,
    output [       2:0] m_rsp_state,
    output              m_rsp_data,
    output              m_rsp_dirty,

    input               s_rsp_valid,
    output              s_rsp_crd,
    input               s_rsp_op,
    input  [       5:0] s_rsp_txn,
    input  [LINE_W-1:0] s_rsp_line,
    input  [       2:0] s_rsp_state,

    output              m_dat_valid,
    input               m_dat_crd,
    output              m_dat_kind,
    output [       7:0] m_dat_txn,
    output [LINE_W-1:0] m_dat_line,
    output [       6:0] m_dat_src,
    output [       2:0] m_dat_state,
    output              m_dat_beat,
    output [     255:0] m_dat_data,

    input               s_dat_valid,
    output              s_dat_crd,
    input  [       5:0] s_dat_txn,
    input  [LINE_W-1:0] s_dat_line,
    input  [       2:0] s_dat_state,
    input               s_dat_beat,
    input  [     255:0] s_dat_data,

    // ------------------------------------------------------------------------
    // MSHR file
    // ------------------------------------------------------------------------
    input               mshr_req_valid,
    input  [       2:0] mshr_req_op,
    input  [       5:0] mshr_req_txn,
    input  [LINE_W-1:0] mshr_req_line,
    input               mshr_req_retain,
    output              mshr_req_sent,
    output              mshr_req_blocked,
    input               mshr_req_queued,
    input               mshr_ack_valid,
    input  [       5:0] mshr_ack_txn,
    input  [LINE_W-1:0] mshr_ack_line,
    input               mshr_ack_queued,
    output              mshr_ack_sent,
    output              mshr_ack_blocked,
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

    // ------------------------------------------------------------------------
    // Victim buffer
    // ------------------------------------------------------------------------
    input               vb_req_valid,
    input  [       2:0] vb_req_op,
    input  [       5:0] vb_req_txn,
    input  [LINE_W-1:0] vb_req_line,
    output              vb_req_sent,
    output              vb_req_blocked,
    input               vb_dat_valid,
    input  [       5:0] vb_dat_txn,
    input  [LINE_W-1:0] vb_dat_line,
    input  [       2:0] vb_dat_state,
    input               vb_dat_beat,
    input  [     255:0] vb_dat_data,
    output              vb_dat_sent,
    output              vb_rsp_valid,
    output              vb_rsp_op,
    output [       5:0] vb_rsp_txn,
    output [LINE_W-1:0] vb_rsp_line,

    // ------------------------------------------------------------------------
    // Snoop engine
    // ------------------------------------------------------------------------
    output              snp_in_valid,
    output              snp_in_op,
    output [       7:0] snp_in_txn,
    output [LINE_W-1:0] snp_in_line,
    input               snp_rsp_valid,
    input  [       7:0] snp_rsp_txn,
    input  [LINE_W-1:0] snp_rsp_line,
    input  [       2:0] snp_rsp_state,
    input               snp_rsp_data,
    input               snp_rsp_dirty,
    output              snp_rsp_sent,
    input               snp_dat_valid,
    input  [       7:0] snp_dat_txn,
    input  [LINE_W-1:0] snp_dat_line,
    input  [       2:0] snp_dat_state,
    input               snp_dat_beat,
    input  [     255:0] snp_dat_data,
    output              snp_dat_sent,
    input  [       1:0] snp_crd_return,

    // ------------------------------------------------------------------------
    // Invalidation queue
    // ------------------------------------------------------------------------
    input  [       IQD-1:0] iq_valid_vec,
    input  [IQD*LINE_W-1:0] iq_line_flat,
    output                  iq_msg_wait,

    // ------------------------------------------------------------------------
    // Errors
    // ------------------------------------------------------------------------
    output              err_valid,
    output [       3:0] err_type,
    output [LINE_W-1:0] err_line
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam CRD_W = `JL2_CRD_W;
  localparam [CRD_W-1:0] CRD_MAX = `JL2_CRD_MAX;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_LIMIT = {AGE_W{1'b1}};

  // --------------------------------------------------------------------------
  // Send-time queue check
  // --------------------------------------------------------------------------
  // The MSHR file checks its own candidates
  wire vb_req_queued;
  wire vb_dat_queued;

  jl2_iq_match #(
      .LINE_W(LINE_W),
      .IQD   (IQD)
  ) u_vb_req_queued (
      .line     (vb_req_line),
      .valid_vec(iq_valid_vec),
      .line_flat(iq_line_flat),
      .hit      (vb_req_queued)
  );

  jl2_iq_match #(
      .LINE_W(LINE_W),
      .IQD   (IQD)
  ) u_vb_dat_queued (
      .line     (vb_dat_line),
      .valid_vec(iq_valid_vec),
      .line_flat(iq_line_flat),
      .hit      (vb_dat_queued)
  );

  // --------------------------------------------------------------------------
  // Outbound credit counters
  // --------------------------------------------------------------------------
  reg  [CRD_W-1:0] req_crd_reg;
  reg  [CRD_W-1:0] req_crd_next;
  reg  [CRD_W-1:0] rsp_crd_reg;
  reg  [CRD_W-1:0] rsp_crd_next;
  reg  [CRD_W-1:0] dat_crd_reg;
  reg  [CRD_W-1:0] dat_crd_next;
  reg              crd_ovf;

  wire             req_have = (req_crd_reg != {CRD_W{1'b0}});
  wire             rsp_have = (rsp_crd_reg != {CRD_W{1'b0}});
  wire             dat_have = (dat_crd_reg != {CRD_W{1'b0}});

  // --------------------------------------------------------------------------
  // Request link: round robin between MSHR and victim
  // --------------------------------------------------------------------------
  reg              victim_first_reg;

  wire             mshr_req_ready = mshr_req_valid && !mshr_req_queued;
  wire             vb_req_ready = vb_req_valid && !vb_req_queued;
  wire             req_pick_vb = vb_req_ready && (!mshr_req_ready || victim_first_reg);
  wire             req_send = req_have && (mshr_req_ready || vb_req_ready);

  assign mshr_req_sent    = req_send && !req_pick_vb;
  assign vb_req_sent      = req_send && req_pick_vb;
  assign mshr_req_blocked = req_have && mshr_req_valid && mshr_req_queued;
  assign vb_req_blocked   = req_have && vb_req_valid && vb_req_queued;

  // --------------------------------------------------------------------------
  // Response link: SnpResp ahead of CompAck
  // --------------------------------------------------------------------------
  // A CompAck or Writeback beat that has lost its link to snoop traffic for
  // AGE_LIMIT cycles in a row goes first once, so that a snoop flood cannot
  // hold a transaction of this cache open at the home forever.
  reg  [AGE_W-1:0] ack_age_reg;
  reg  [AGE_W-1:0] wb_age_reg;
  wire             ack_first = (ack_age_reg == AGE_LIMIT);
  wire             wb_first = (wb_age_reg == AGE_LIMIT);

  wire             mshr_ack_ready = mshr_ack_valid && !mshr_ack_queued;
  wire             rsp_pick_ack = mshr_ack_ready && (!snp_rsp_valid || ack_first);
  wire             rsp_send = rsp_have && (snp_rsp_valid || mshr_ack_ready);

  assign snp_rsp_sent     = rsp_have && snp_rsp_valid && !rsp_pick_ack;
  assign mshr_ack_sent    = rsp_have && rsp_pick_ack;
  assign mshr_ack_blocked = rsp_have && mshr_ack_valid && mshr_ack_queued;

  // --------------------------------------------------------------------------
  // Data link: snoop data ahead of Writeback data
  // --------------------------------------------------------------------------
  wire vb_dat_ready = vb_dat_valid && !vb_dat_queued;
  wire dat_pick_wb = vb_dat_ready && (!snp_dat_valid || wb_first);
  wire dat_send = dat_have && (snp_dat_valid || vb_dat_ready);

  assign snp_dat_sent = dat_have && snp_dat_valid && !dat_pick_wb;
  assign vb_dat_sent  = dat_have && dat_pick_wb;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_age_reg <= {AGE_W{1'b0}};
      wb_age_reg  <= {AGE_W{1'b0}};
    end else begin
      if (!mshr_ack_ready || mshr_ack_sent) ack_age_reg <= {AGE_W{1'b0}};
      else if (rsp_have && !ack_first) ack_age_reg <= ack_age_reg + 1'b1;
      if (!vb_dat_ready || vb_dat_sent) wb_age_reg <= {AGE_W{1'b0}};
      else if (dat_have && !wb_first) wb_age_reg <= wb_age_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Credit update
  // --------------------------------------------------------------------------
  always @* begin
    crd_ovf      = 1'b0;
    req_crd_next = req_crd_reg - {{(CRD_W - 1) {1'b0}}, req_send};
    rsp_crd_next = rsp_crd_reg - {{(CRD_W - 1) {1'b0}}, rsp_send};
    dat_crd_next = dat_crd_reg - {{(CRD_W - 1) {1'b0}}, dat_send};
    if (m_req_crd) begin
      if (req_crd_next == CRD_MAX) crd_ovf = 1'b1;
      else req_crd_next = req_crd_next + 1'b1;
    end
    if (m_rsp_crd) begin
      if (rsp_crd_next == CRD_MAX) crd_ovf = 1'b1;
      else rsp_crd_next = rsp_crd_next + 1'b1;
    end
    if (m_dat_crd) begin
      if (dat_crd_next == CRD_MAX) crd_ovf = 1'b1;
      else dat_crd_next = dat_crd_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_crd_reg      <= {CRD_W{1'b0}};
      rsp_crd_reg      <= {CRD_W{1'b0}};
      dat_crd_reg      <= {CRD_W{1'b0}};
      victim_first_reg <= 1'b0;
    end else begin
      req_crd_reg <= req_crd_next;
      rsp_crd_reg <= rsp_crd_next;
      dat_crd_reg <= dat_crd_next;
      if (req_send) victim_first_reg <= !req_pick_vb;
    end
  end

  // --------------------------------------------------------------------------
  // Outbound message registers
  // --------------------------------------------------------------------------
  reg              m_req_valid_reg;
  reg [       2:0] m_req_op_reg;
  reg [       5:0] m_req_txn_reg;
  reg [LINE_W-1:0] m_req_line_reg;
  reg              m_req_retain_reg;
  reg              m_rsp_valid_reg;
  reg              m_rsp_op_reg;
  reg [       7:0] m_rsp_txn_reg;
  reg [LINE_W-1:0] m_rsp_line_reg;
  reg [       2:0] m_rsp_state_reg;
  reg              m_rsp_data_reg;
  reg              m_rsp_dirty_reg;
  reg              m_dat_valid_reg;
  reg              m_dat_kind_reg;
  reg [       7:0] m_dat_txn_reg;
  reg [LINE_W-1:0] m_dat_line_reg;
  reg [       2:0] m_dat_state_reg;
  reg              m_dat_beat_reg;
  reg [     255:0] m_dat_data_reg;
  reg [       6:0] src_reg;
  reg              iq_msg_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_req_valid_reg <= 1'b0;
      m_rsp_valid_reg <= 1'b0;
      m_dat_valid_reg <= 1'b0;
      iq_msg_wait_reg <= 1'b0;
    end else begin
      m_req_valid_reg <= req_send;
      m_rsp_valid_reg <= rsp_send;
      m_dat_valid_reg <= dat_send;
      iq_msg_wait_reg <= (mshr_req_valid && mshr_req_queued) || (vb_req_valid && vb_req_queued) ||
          (mshr_ack_valid && mshr_ack_queued) || (vb_dat_valid && vb_dat_queued);
    end
  end

  always @(posedge clk) begin
    src_reg <= cfg_node_id;
    if (req_send) begin
      m_req_op_reg     <= req_pick_vb ? vb_req_op : mshr_req_op;
      m_req_txn_reg    <= req_pick_vb ? vb_req_txn : mshr_req_txn;
      m_req_line_reg   <= req_pick_vb ? vb_req_line : mshr_req_line;
      m_req_retain_reg <= !req_pick_vb && mshr_req_retain;
    end
    if (rsp_send) begin
      if (!rsp_pick_ack) begin
        m_rsp_op_reg    <= `JL2_MRSP_SNPRESP;
        m_rsp_txn_reg   <= snp_rsp_txn;
        m_rsp_line_reg  <= snp_rsp_line;
        m_rsp_state_reg <= snp_rsp_state;
        m_rsp_data_reg  <= snp_rsp_data;
        m_rsp_dirty_reg <= snp_rsp_dirty;
      end else begin
        m_rsp_op_reg    <= `JL2_MRSP_COMPACK;
        m_rsp_txn_reg   <= {2'b00, mshr_ack_txn};
        m_rsp_line_reg  <= mshr_ack_line;
        m_rsp_state_reg <= `JL2_ST_I;
        m_rsp_data_reg  <= 1'b0;
        m_rsp_dirty_reg <= 1'b0;
      end
    end
    if (dat_send) begin
      if (!dat_pick_wb) begin
        m_dat_kind_reg  <= `JL2_MDAT_SNP;
        m_dat_txn_reg   <= snp_dat_txn;
        m_dat_line_reg  <= snp_dat_line;
        m_dat_state_reg <= snp_dat_state;
        m_dat_beat_reg  <= snp_dat_beat;
        m_dat_data_reg  <= snp_dat_data;
      end else begin
        m_dat_kind_reg  <= `JL2_MDAT_WB;
        m_dat_txn_reg   <= {2'b00, vb_dat_txn};
        m_dat_line_reg  <= vb_dat_line;
        m_dat_state_reg <= vb_dat_state;
        m_dat_beat_reg  <= vb_dat_beat;
        m_dat_data_reg  <= vb_dat_data;
      end
    end
  end

  assign m_req_valid  = m_req_valid_reg & rst_n;
  assign m_req_op     = m_req_op_reg;
  assign m_req_txn    = m_req_txn_reg;
  assign m_req_line   = m_req_line_reg;
  assign m_req_src    = src_reg;
  assign m_req_retain = m_req_retain_reg;
  assign m_rsp_valid  = m_rsp_valid_reg & rst_n;
  assign m_rsp_op     = m_rsp_op_reg;
  assign m_rsp_txn    = m_rsp_txn_reg;
  assign m_rsp_line   = m_rsp_line_reg;
  assign m_rsp_src    = src_reg;
  assign m_rsp_state  = m_rsp_state_reg;
  assign m_rsp_data   = m_rsp_data_reg;
  assign m_rsp_dirty  = m_rsp_dirty_reg;
  assign m_dat_valid  = m_dat_valid_reg & rst_n;
  assign m_dat_kind   = m_dat_kind_reg;
  assign m_dat_txn    = m_dat_txn_reg;
  assign m_dat_line   = m_dat_line_reg;
  assign m_dat_src    = src_reg;
  assign m_dat_state  = m_dat_state_reg;
  assign m_dat_beat   = m_dat_beat_reg;
  assign m_dat_data   = m_dat_data_reg;
  assign iq_msg_wait  = iq_msg_wait_reg;

  // --------------------------------------------------------------------------
  // Inbound links
  // --------------------------------------------------------------------------
  wire              in_ovf;
  wire [LINE_W-1:0] in_ovf_line;

  jl2_fabric_in #(
      .MSHRS      (MSHRS),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_fabric_in (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .s_snp_valid        (s_snp_valid),
      .s_snp_crd          (s_snp_crd),
      .s_snp_op           (s_snp_op),
      .s_snp_txn          (s_snp_txn),
      .s_snp_line         (s_snp_line),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_crd          (s_rsp_crd),
      .s_rsp_op           (s_rsp_op),
      .s_rsp_txn          (s_rsp_txn),
      .s_rsp_line         (s_rsp_line),
      .s_rsp_state        (s_rsp_state),
      .s_dat_valid        (s_dat_valid),
      .s_dat_crd          (s_dat_crd),
      .s_dat_txn          (s_dat_txn),
      .s_dat_line         (s_dat_line),
      .s_dat_state        (s_dat_state),
      .s_dat_beat         (s_dat_beat),
      .s_dat_data         (s_dat_data),
      .snp_in_valid       (snp_in_valid),
      .snp_in_op          (snp_in_op),
      .snp_in_txn         (snp_in_txn),
      .snp_in_line        (snp_in_line),
      .snp_crd_return     (snp_crd_return),
      .mshr_dat_valid     (mshr_dat_valid),
      .mshr_dat_txn       (mshr_dat_txn),
      .mshr_dat_line      (mshr_dat_line),
      .mshr_dat_state     (mshr_dat_state),
      .mshr_dat_beat      (mshr_dat_beat),
      .mshr_dat_data      (mshr_dat_data),
      .mshr_rsp_valid     (mshr_rsp_valid),
      .mshr_rsp_op        (mshr_rsp_op),
      .mshr_rsp_txn       (mshr_rsp_txn),
      .mshr_rsp_line      (mshr_rsp_line),
      .mshr_rsp_state     (mshr_rsp_state),
      .mshr_dat_crd_return(mshr_dat_crd_return),
      .vb_rsp_valid       (vb_rsp_valid),
      .vb_rsp_op          (vb_rsp_op),
      .vb_rsp_txn         (vb_rsp_txn),
      .vb_rsp_line        (vb_rsp_line),
      .in_ovf             (in_ovf),
      .in_ovf_line        (in_ovf_line)
  );

  // --------------------------------------------------------------------------
  // Error report, one per cycle
  // --------------------------------------------------------------------------
  reg              crd_err_pend_reg;
  reg              in_err_pend_reg;
  reg [LINE_W-1:0] in_err_line_reg;
  reg              err_valid_reg;
  reg [       3:0] err_type_reg;
  reg [LINE_W-1:0] err_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_err_pend_reg <= 1'b0;
      in_err_pend_reg  <= 1'b0;
      err_valid_reg    <= 1'b0;
      err_type_reg     <= `JL2_ERR_NONE;
      err_line_reg     <= {LINE_W{1'b0}};
    end else begin
      err_valid_reg <= crd_err_pend_reg || in_err_pend_reg;
      if (crd_err_pend_reg) begin
        err_type_reg     <= `JL2_ERR_CRD_OVF;
        err_line_reg     <= {LINE_W{1'b0}};
        crd_err_pend_reg <= crd_ovf;
        if (in_ovf && !in_err_pend_reg) begin
          in_err_pend_reg <= 1'b1;
          in_err_line_reg <= in_ovf_line;
        end
      end else begin
        crd_err_pend_reg <= crd_ovf;
        if (in_err_pend_reg) begin
          err_type_reg <= `JL2_ERR_IN_OVF;
          err_line_reg <= in_err_line_reg;
        end
        in_err_pend_reg <= in_ovf;
        if (in_ovf) in_err_line_reg <= in_ovf_line;
      end
    end
  end

  assign err_valid = err_valid_reg;
  assign err_type  = err_type_reg;
  assign err_line  = err_line_reg;

endmodule
