// ============================================================================
// jl2_gls_dut.vh : jl2_top netlist instance shared by the gate-level tests
// ============================================================================
// Included inside a testbench module that gives PADDR_WIDTH, LINE_W and
// NODE_ID. Every input is a register of the same name as its port.

  // --------------------------------------------------------------------------
  // Inputs
  // --------------------------------------------------------------------------
  reg                    clk;
  reg                    rst_n;
  reg                    s_core_req_valid;
  reg  [            3:0] s_core_req_op;
  reg  [            5:0] s_core_req_id;
  reg  [PADDR_WIDTH-1:0] s_core_req_addr;
  reg  [            2:0] s_core_req_size;
  reg  [          255:0] s_core_req_wdata;
  reg  [           31:0] s_core_req_wstrb;
  reg  [            3:0] s_core_req_amo;
  reg                    s_core_rsp_ready;
  reg                    m_req_crd;
  reg                    s_snp_valid;
  reg                    s_snp_op;
  reg  [            7:0] s_snp_txn;
  reg  [     LINE_W-1:0] s_snp_line;
  reg                    m_rsp_crd;
  reg                    s_rsp_valid;
  reg                    s_rsp_op;
  reg  [            5:0] s_rsp_txn;
  reg  [     LINE_W-1:0] s_rsp_line;
  reg  [            2:0] s_rsp_state;
  reg                    m_dat_crd;
  reg                    s_dat_valid;
  reg  [            5:0] s_dat_txn;
  reg  [     LINE_W-1:0] s_dat_line;
  reg  [            2:0] s_dat_state;
  reg                    s_dat_beat;
  reg  [          255:0] s_dat_data;
  reg                    s_apb_psel;
  reg                    s_apb_penable;
  reg                    s_apb_pwrite;
  reg  [           11:0] s_apb_paddr;
  reg  [           31:0] s_apb_pwdata;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire                   s_core_req_ready;
  wire                   s_core_rsp_valid;
  wire [            5:0] s_core_rsp_id;
  wire [            1:0] s_core_rsp_status;
  wire [          255:0] s_core_rsp_data;
  wire                   s_core_rsp_beat;
  wire                   s_core_rsp_last;
  wire                   m_core_inv_valid;
  wire [     LINE_W-1:0] m_core_inv_line;
  wire                   m_req_valid;
  wire [            2:0] m_req_op;
  wire [            5:0] m_req_txn;
  wire [     LINE_W-1:0] m_req_line;
  wire [            6:0] m_req_src;
  wire                   m_req_retain;
  wire                   s_snp_crd;
  wire                   m_rsp_valid;
  wire                   m_rsp_op;
  wire [            7:0] m_rsp_txn;
  wire [     LINE_W-1:0] m_rsp_line;
  wire [            6:0] m_rsp_src;
  wire [            2:0] m_rsp_state;
  wire                   m_rsp_data;
  wire                   m_rsp_dirty;
  wire                   s_rsp_crd;
  wire                   m_dat_valid;
  wire                   m_dat_kind;
  wire [            7:0] m_dat_txn;
  wire [     LINE_W-1:0] m_dat_line;
  wire [            6:0] m_dat_src;
  wire [            2:0] m_dat_state;
  wire                   m_dat_beat;
  wire [          255:0] m_dat_data;
  wire                   s_dat_crd;
  wire [           31:0] s_apb_prdata;
  wire                   s_apb_pready;
  wire                   s_apb_pslverr;
  wire                   irq;

  // Valid, ready and credit outputs, s_apb_pslverr second from the right
  wire [           11:0] controls = {
    s_core_req_ready,
    s_core_rsp_valid,
    m_core_inv_valid,
    m_req_valid,
    s_snp_crd,
    m_rsp_valid,
    s_rsp_crd,
    m_dat_valid,
    s_dat_crd,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  // --------------------------------------------------------------------------
  // Netlist under test
  // --------------------------------------------------------------------------
  jl2_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_node_id      (NODE_ID),
      .s_core_req_valid (s_core_req_valid),
      .s_core_req_ready (s_core_req_ready),
      .s_core_req_op    (s_core_req_op),
      .s_core_req_id    (s_core_req_id),
      .s_core_req_addr  (s_core_req_addr),
      .s_core_req_size  (s_core_req_size),
      .s_core_req_wdata (s_core_req_wdata),
      .s_core_req_wstrb (s_core_req_wstrb),
      .s_core_req_amo   (s_core_req_amo),
      .s_core_rsp_valid (s_core_rsp_valid),
      .s_core_rsp_ready (s_core_rsp_ready),
      .s_core_rsp_id    (s_core_rsp_id),
      .s_core_rsp_status(s_core_rsp_status),
      .s_core_rsp_data  (s_core_rsp_data),
      .s_core_rsp_beat  (s_core_rsp_beat),
      .s_core_rsp_last  (s_core_rsp_last),
      .m_core_inv_valid (m_core_inv_valid),
      .m_core_inv_line  (m_core_inv_line),
      .m_req_valid      (m_req_valid),
      .m_req_crd        (m_req_crd),
      .m_req_op         (m_req_op),
      .m_req_txn        (m_req_txn),
      .m_req_line       (m_req_line),
      .m_req_src        (m_req_src),
      .m_req_retain     (m_req_retain),
      .s_snp_valid      (s_snp_valid),
      .s_snp_crd        (s_snp_crd),
      .s_snp_op         (s_snp_op),
      .s_snp_txn        (s_snp_txn),
      .s_snp_line       (s_snp_line),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_crd        (m_rsp_crd),
      .m_rsp_op         (m_rsp_op),
      .m_rsp_txn        (m_rsp_txn),
      .m_rsp_line       (m_rsp_line),
      .m_rsp_src        (m_rsp_src),
      .m_rsp_state      (m_rsp_state),
      .m_rsp_data       (m_rsp_data),
      .m_rsp_dirty      (m_rsp_dirty),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_crd        (s_rsp_crd),
      .s_rsp_op         (s_rsp_op),
      .s_rsp_txn        (s_rsp_txn),
      .s_rsp_line       (s_rsp_line),
      .s_rsp_state      (s_rsp_state),
      .m_dat_valid      (m_dat_valid),
      .m_dat_crd        (m_dat_crd),
      .m_dat_kind       (m_dat_kind),
      .m_dat_txn        (m_dat_txn),
      .m_dat_line       (m_dat_line),
      .m_dat_src        (m_dat_src),
      .m_dat_state      (m_dat_state),
      .m_dat_beat       (m_dat_beat),
      .m_dat_data       (m_dat_data),
      .s_dat_valid      (s_dat_valid),
      .s_dat_crd        (s_dat_crd),
      .s_dat_txn        (s_dat_txn),
      .s_dat_line       (s_dat_line),
      .s_dat_state      (s_dat_state),
      .s_dat_beat       (s_dat_beat),
      .s_dat_data       (s_dat_data),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq)
  );

  // --------------------------------------------------------------------------
  // Clock, 2.778 ns
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Idle inputs, reset asserted
  // --------------------------------------------------------------------------
  task drive_idle;
    begin
      rst_n            = 1'b0;
      s_core_req_valid = 1'b0;
      s_core_req_op    = 4'd0;
      s_core_req_id    = 6'd0;
      s_core_req_addr  = {PADDR_WIDTH{1'b0}};
      s_core_req_size  = 3'd0;
      s_core_req_wdata = 256'd0;
      s_core_req_wstrb = 32'd0;
      s_core_req_amo   = 4'd0;
      s_core_rsp_ready = 1'b1;
      m_req_crd        = 1'b0;
      s_snp_valid      = 1'b0;
      s_snp_op         = 1'b0;
      s_snp_txn        = 8'd0;
      s_snp_line       = {LINE_W{1'b0}};
      m_rsp_crd        = 1'b0;
      s_rsp_valid      = 1'b0;
      s_rsp_op         = 1'b0;
      s_rsp_txn        = 6'd0;
      s_rsp_line       = {LINE_W{1'b0}};
      s_rsp_state      = 3'd0;
      m_dat_crd        = 1'b0;
      s_dat_valid      = 1'b0;
      s_dat_txn        = 6'd0;
      s_dat_line       = {LINE_W{1'b0}};
      s_dat_state      = 3'd0;
      s_dat_beat       = 1'b0;
      s_dat_data       = 256'd0;
      s_apb_psel       = 1'b0;
      s_apb_penable    = 1'b0;
      s_apb_pwrite     = 1'b0;
      s_apb_paddr      = 12'd0;
      s_apb_pwdata     = 32'd0;
    end
  endtask
