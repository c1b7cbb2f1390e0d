// ============================================================================
// jl2_gls_reset_tb.v : gate-level reset check from unknown state
// ============================================================================
`timescale 1ns / 1ps

module jl2_gls_reset_tb;

  localparam PADDR_WIDTH = 48;
  localparam LINE_W = PADDR_WIDTH - 6;
  localparam RESET_CYCLES = 8;
  localparam RUN_CYCLES = 2000;

  reg clk;
  reg rst_n;

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  wire        s_core_req_ready;
  wire        s_core_rsp_valid;
  wire        m_core_inv_valid;
  wire        m_req_valid;
  wire        s_snp_crd;
  wire        m_rsp_valid;
  wire        s_rsp_crd;
  wire        m_dat_valid;
  wire        s_dat_crd;
  wire        s_apb_pready;
  wire        s_apb_pslverr;
  wire        irq;

  wire [  5:0] s_core_rsp_id;
  wire [  1:0] s_core_rsp_status;
  wire [255:0] s_core_rsp_data;
  wire         s_core_rsp_beat;
  wire         s_core_rsp_last;
  wire [LINE_W-1:0] m_core_inv_line;
  wire [  2:0] m_req_op;
  wire [  5:0] m_req_txn;
  wire [LINE_W-1:0] m_req_line;
  wire [  6:0] m_req_src;
  wire         m_req_retain;
  wire         m_rsp_op;
  wire [  7:0] m_rsp_txn;
  wire [LINE_W-1:0] m_rsp_line;
  wire [  6:0] m_rsp_src;
  wire [  2:0] m_rsp_state;
  wire         m_rsp_data;
  wire         m_rsp_dirty;
  wire         m_dat_kind;
  wire [  7:0] m_dat_txn;
  wire [LINE_W-1:0] m_dat_line;
  wire [  6:0] m_dat_src;
  wire [  2:0] m_dat_state;
  wire         m_dat_beat;
  wire [255:0] m_dat_data;
  wire [ 31:0] s_apb_prdata;

  wire [11:0] controls = {
    s_core_req_ready, s_core_rsp_valid, m_core_inv_valid, m_req_valid,
    s_snp_crd, m_rsp_valid, s_rsp_crd, m_dat_valid, s_dat_crd,
    s_apb_pready, s_apb_pslverr, irq
  };

  // --------------------------------------------------------------------------
  // Netlist under test
  // --------------------------------------------------------------------------
  // Inputs sit at their idle values, the netlist and macro state start at X
  jl2_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_node_id      (7'd5),
      .s_core_req_valid (1'b0),
      .s_core_req_ready (s_core_req_ready),
      .s_core_req_op    (4'd0),
      .s_core_req_id    (6'd0),
      .s_core_req_addr  ({PADDR_WIDTH{1'b0}}),
      .s_core_req_size  (3'd0),
      .s_core_req_wdata (256'd0),
      .s_core_req_wstrb (32'd0),
      .s_core_req_amo   (4'd0),
      .s_core_rsp_valid (s_core_rsp_valid),
      .s_core_rsp_ready (1'b1),
      .s_core_rsp_id    (s_core_rsp_id),
      .s_core_rsp_status(s_core_rsp_status),
      .s_core_rsp_data  (s_core_rsp_data),
      .s_core_rsp_beat  (s_core_rsp_beat),
      .s_core_rsp_last  (s_core_rsp_last),
      .m_core_inv_valid (m_core_inv_valid),
      .m_core_inv_line  (m_core_inv_line),
      .m_req_valid      (m_req_valid),
      .m_req_crd        (1'b0),
      .m_req_op         (m_req_op),
      .m_req_txn        (m_req_txn),
      .m_req_line       (m_req_line),
      .m_req_src        (m_req_src),
      .m_req_retain     (m_req_retain),
      .s_snp_valid      (1'b0),
      .s_snp_crd        (s_snp_crd),
      .s_snp_op         (1'b0),
      .s_snp_txn        (8'd0),
      .s_snp_line       ({LINE_W{1'b0}}),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_crd        (1'b0),
      .m_rsp_op         (m_rsp_op),
      .m_rsp_txn        (m_rsp_txn),
      .m_rsp_line       (m_rsp_line),
      .m_rsp_src        (m_rsp_src),
      .m_rsp_state      (m_rsp_state),
      .m_rsp_data       (m_rsp_data),
      .m_rsp_dirty      (m_rsp_dirty),
      .s_rsp_valid      (1'b0),
      .s_rsp_crd        (s_rsp_crd),
      .s_rsp_op         (1'b0),
      .s_rsp_txn        (6'd0),
      .s_rsp_line       ({LINE_W{1'b0}}),
      .s_rsp_state      (3'd0),
      .m_dat_valid      (m_dat_valid),
      .m_dat_crd        (1'b0),
      .m_dat_kind       (m_dat_kind),
      .m_dat_txn        (m_dat_txn),
      .m_dat_line       (m_dat_line),
      .m_dat_src        (m_dat_src),
      .m_dat_state      (m_dat_state),
      .m_dat_beat       (m_dat_beat),
      .m_dat_data       (m_dat_data),
      .s_dat_valid      (1'b0),
      .s_dat_crd        (s_dat_crd),
      .s_dat_txn        (6'd0),
      .s_dat_line       ({LINE_W{1'b0}}),
      .s_dat_state      (3'd0),
      .s_dat_beat       (1'b0),
      .s_dat_data       (256'd0),
      .s_apb_psel       (1'b0),
      .s_apb_penable    (1'b0),
      .s_apb_pwrite     (1'b0),
      .s_apb_paddr      (12'd0),
      .s_apb_pwdata     (32'd0),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq)
  );

  // --------------------------------------------------------------------------
  // Clock and checks
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  integer cycle;
  integer unknown_cycles;
  integer low_in_reset_errors;
  integer ready_cycle;
  integer credit_count;

  initial begin
    rst_n = 1'b0;
    unknown_cycles = 0;
    low_in_reset_errors = 0;
    ready_cycle = -1;
    credit_count = 0;

    // Reset held, every control but s_apb_pslverr must settle low
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      if (cycle > 0 && {controls[11:2], controls[0]} !== 11'd0) begin
        low_in_reset_errors = low_in_reset_errors + 1;
        $display("reset cycle %0d: controls %b", cycle, controls);
      end
    end
    rst_n = 1'b1;

    // Out of reset, every control known each cycle
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      if (^controls === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) $display("cycle %0d: unknown control %b", cycle, controls);
      end
      if (ready_cycle < 0 && s_core_req_ready === 1'b1) ready_cycle = cycle;
      if (s_snp_crd === 1'b1 || s_rsp_crd === 1'b1 || s_dat_crd === 1'b1) begin
        credit_count = credit_count + 1;
      end
    end

    $display("gls reset: reset cycles with a control high or unknown %0d", low_in_reset_errors);
    $display("gls reset: cycles with an unknown control %0d of %0d", unknown_cycles, RUN_CYCLES);
    $display("gls reset: s_core_req_ready first high at cycle %0d", ready_cycle);
    $display("gls reset: cycles returning an inbound credit %0d", credit_count);
    if (low_in_reset_errors == 0 && unknown_cycles == 0 && ready_cycle >= 0 && credit_count > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
