// ============================================================================
// jl2_tb_top.sv : caches, home, fabric and core models
// ============================================================================
`include "jl2_defs.vh"

module jl2_tb_top #(
    parameter int NCACHES     = 1,
    parameter int CAPACITY    = 262144,
    parameter int WAYS        = 8,
    parameter int MSHRS       = 16,
    parameter int IQ_DEPTH    = 8,
    parameter int VICTIMS     = 8,
    parameter int SNOOP_DEPTH = 8,
    parameter int PADDR_WIDTH = 48
);
  import jl2_tb_pkg::*;

  localparam int NC = MAX_CACHES;
  localparam int LW = PADDR_WIDTH - 6;

  // ==========================================================================
  // Clock, cycle count and reset
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ->tick;
  end

  always_comb rst_n_now = rst_n;

  // Reset is applied from a clock edge for the cycles a test asks for
  initial begin
    int left;
    num_caches = NCACHES;
    rst_n = 1'b0;
    left = 8;
    forever begin
      @(posedge clk);
      if (reset_request > 0) begin
        left = reset_request;
        reset_request = 0;
        reset_count++;
        rst_n <= 1'b0;
      end else if (left > 0) begin
        left--;
        if (left == 0) rst_n <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Home side of every link
  // ==========================================================================
  logic             h_req_valid [NC];
  req_msg_t         h_req_msg   [NC];
  logic             h_req_crd   [NC];
  logic             h_snp_valid [NC];
  snp_msg_t         h_snp_msg   [NC];
  logic             h_snp_crd   [NC];
  logic             h_crsp_valid[NC];
  crsp_msg_t        h_crsp_msg  [NC];
  logic             h_crsp_crd  [NC];
  logic             h_hrsp_valid[NC];
  hrsp_msg_t        h_hrsp_msg  [NC];
  logic             h_hrsp_crd  [NC];
  logic             h_cdat_valid[NC];
  cdat_msg_t        h_cdat_msg  [NC];
  logic             h_cdat_crd  [NC];
  logic             h_hdat_valid[NC];
  hdat_msg_t        h_hdat_msg  [NC];
  logic             h_hdat_crd  [NC];

  // Register ports, driven by the tests
  logic             apb_psel    [NC];
  logic             apb_penable [NC];
  logic             apb_pwrite  [NC];
  logic      [11:0] apb_paddr   [NC];
  logic      [31:0] apb_pwdata  [NC];
  logic      [31:0] apb_prdata  [NC];
  logic             apb_pready  [NC];
  logic             apb_pslverr [NC];
  logic             irq         [NC];

  // ==========================================================================
  // Caches
  // ==========================================================================
  for (genvar i = 0; i < NC; i++) begin : g_cache
    if (i < NCACHES) begin : g_on
      // core
      logic                   s_core_req_valid;
      logic                   s_core_req_ready;
      logic [            3:0] s_core_req_op;
      logic [            5:0] s_core_req_id;
      logic [PADDR_WIDTH-1:0] s_core_req_addr;
      logic [            2:0] s_core_req_size;
      logic [          255:0] s_core_req_wdata;
      logic [           31:0] s_core_req_wstrb;
      logic [            3:0] s_core_req_amo;
      logic                   s_core_rsp_valid;
      logic                   s_core_rsp_ready;
      logic [            5:0] s_core_rsp_id;
      logic [            1:0] s_core_rsp_status;
      logic [          255:0] s_core_rsp_data;
      logic                   s_core_rsp_beat;
      logic                   s_core_rsp_last;
      logic                   m_core_inv_valid;
      logic [         LW-1:0] m_core_inv_line;
      // fabric
      logic                   m_req_valid;
      logic                   m_req_crd;
      logic [            2:0] m_req_op;
      logic [            5:0] m_req_txn;
      logic [         LW-1:0] m_req_line;
      logic [            6:0] m_req_src;
      logic                   m_req_retain;
      logic                   s_snp_valid;
      logic                   s_snp_crd;
      logic                   s_snp_op;
      logic [            7:0] s_snp_txn;
      logic [         LW-1:0] s_snp_line;
      logic                   m_rsp_valid;
      logic                   m_rsp_crd;
      logic                   m_rsp_op;
      logic [            7:0] m_rsp_txn;
      logic [         LW-1:0] m_rsp_line;
      logic [            6:0] m_rsp_src;
      logic [            2:0] m_rsp_state;
      logic                   m_rsp_data;
      logic                   m_rsp_dirty;
      logic                   s_rsp_valid;
      logic                   s_rsp_crd;
      logic                   s_rsp_op;
      logic [            5:0] s_rsp_txn;
      logic [         LW-1:0] s_rsp_line;
      logic [            2:0] s_rsp_state;
      logic                   m_dat_valid;
      logic                   m_dat_crd;
      logic                   m_dat_kind;
      logic [            7:0] m_dat_txn;
      logic [         LW-1:0] m_dat_line;
      logic [            6:0] m_dat_src;
      logic [            2:0] m_dat_state;
      logic                   m_dat_beat;
      logic [          255:0] m_dat_data;
      logic                   s_dat_valid;
      logic                   s_dat_crd;
      logic [            5:0] s_dat_txn;
      logic [         LW-1:0] s_dat_line;
      logic [            2:0] s_dat_state;
      logic                   s_dat_beat;
      logic [          255:0] s_dat_data;

      jl2_top #(
          .CAPACITY   (CAPACITY),
          .WAYS       (WAYS),
          .MSHRS      (MSHRS),
          .IQ_DEPTH   (IQ_DEPTH),
          .VICTIMS    (VICTIMS),
          .SNOOP_DEPTH(SNOOP_DEPTH),
          .PADDR_WIDTH(PADDR_WIDTH)
      ) u_dut (
          .clk              (clk),
          .rst_n            (rst_n),
          .cfg_node_id      (7'(i)),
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
          .s_apb_psel       (apb_psel[i]),
          .s_apb_penable    (apb_penable[i]),
          .s_apb_pwrite     (apb_pwrite[i]),
          .s_apb_paddr      (apb_paddr[i]),
          .s_apb_pwdata     (apb_pwdata[i]),
          .s_apb_prdata     (apb_prdata[i]),
          .s_apb_pready     (apb_pready[i]),
          .s_apb_pslverr    (apb_pslverr[i]),
          .irq              (irq[i])
      );

      jl2_core_drv #(
          .PADDR_WIDTH(PADDR_WIDTH),
          .CACHE      (i)
      ) u_drv (
          .clk              (clk),
          .rst_n            (rst_n),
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
          .m_core_inv_line  (m_core_inv_line)
      );

      jl2_sb #(
          .PADDR_WIDTH(PADDR_WIDTH)
      ) u_sb (
          .clk              (clk),
          .rst_n            (rst_n),
          .cache            (i),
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
          .m_core_inv_line  (m_core_inv_line)
      );

      jl2_noc #(
          .PADDR_WIDTH(PADDR_WIDTH)
      ) u_noc (
          .clk         (clk),
          .rst_n       (rst_n),
          .m_req_valid (m_req_valid),
          .m_req_crd   (m_req_crd),
          .m_req_op    (m_req_op),
          .m_req_txn   (m_req_txn),
          .m_req_line  (m_req_line),
          .m_req_src   (m_req_src),
          .m_req_retain(m_req_retain),
          .s_snp_valid (s_snp_valid),
          .s_snp_crd   (s_snp_crd),
          .s_snp_op    (s_snp_op),
          .s_snp_txn   (s_snp_txn),
          .s_snp_line  (s_snp_line),
          .m_rsp_valid (m_rsp_valid),
          .m_rsp_crd   (m_rsp_crd),
          .m_rsp_op    (m_rsp_op),
          .m_rsp_txn   (m_rsp_txn),
          .m_rsp_line  (m_rsp_line),
          .m_rsp_src   (m_rsp_src),
          .m_rsp_state (m_rsp_state),
          .m_rsp_data  (m_rsp_data),
          .m_rsp_dirty (m_rsp_dirty),
          .s_rsp_valid (s_rsp_valid),
          .s_rsp_crd   (s_rsp_crd),
          .s_rsp_op    (s_rsp_op),
          .s_rsp_txn   (s_rsp_txn),
          .s_rsp_line  (s_rsp_line),
          .s_rsp_state (s_rsp_state),
          .m_dat_valid (m_dat_valid),
          .m_dat_crd   (m_dat_crd),
          .m_dat_kind  (m_dat_kind),
          .m_dat_txn   (m_dat_txn),
          .m_dat_line  (m_dat_line),
          .m_dat_src   (m_dat_src),
          .m_dat_state (m_dat_state),
          .m_dat_beat  (m_dat_beat),
          .m_dat_data  (m_dat_data),
          .s_dat_valid (s_dat_valid),
          .s_dat_crd   (s_dat_crd),
          .s_dat_txn   (s_dat_txn),
          .s_dat_line  (s_dat_line),
          .s_dat_state (s_dat_state),
          .s_dat_beat  (s_dat_beat),
          .s_dat_data  (s_dat_data),
          .h_req_valid (h_req_valid[i]),
          .h_req_msg   (h_req_msg[i]),
          .h_req_crd   (h_req_crd[i]),
          .h_snp_valid (h_snp_valid[i]),
          .h_snp_msg   (h_snp_msg[i]),
          .h_snp_crd   (h_snp_crd[i]),
          .h_crsp_valid(h_crsp_valid[i]),
          .h_crsp_msg  (h_crsp_msg[i]),
          .h_crsp_crd  (h_crsp_crd[i]),
          .h_hrsp_valid(h_hrsp_valid[i]),
          .h_hrsp_msg  (h_hrsp_msg[i]),
          .h_hrsp_crd  (h_hrsp_crd[i]),
          .h_cdat_valid(h_cdat_valid[i]),
          .h_cdat_msg  (h_cdat_msg[i]),
          .h_cdat_crd  (h_cdat_crd[i]),
          .h_hdat_valid(h_hdat_valid[i]),
          .h_hdat_msg  (h_hdat_msg[i]),
          .h_hdat_crd  (h_hdat_crd[i])
      );
    end else begin : g_off
      assign h_req_valid[i]  = 1'b0;
      assign h_req_msg[i]    = '0;
      assign h_snp_crd[i]    = 1'b0;
      assign h_crsp_valid[i] = 1'b0;
      assign h_crsp_msg[i]   = '0;
      assign h_hrsp_crd[i]   = 1'b0;
      assign h_cdat_valid[i] = 1'b0;
      assign h_cdat_msg[i]   = '0;
      assign h_hdat_crd[i]   = 1'b0;
      assign apb_prdata[i]   = '0;
      assign apb_pready[i]   = 1'b1;
      assign apb_pslverr[i]  = 1'b0;
      assign irq[i]          = 1'b0;
    end
  end

  // ==========================================================================
  // Home node
  // ==========================================================================
  // The scoreboard seeds its model from the home memory
  class home_memory_reader extends jl2_ref_pkg::home_reader;
    virtual function bit [511:0] read_line(input longint line);
      return mem_read(line_t'(line));
    endfunction
  endclass

  initial begin
    home_memory_reader reader;
    reader = new();
    jl2_ref_pkg::home = reader;
  end

`ifdef JL2_HN_SYSTEM
  jl2_hn_sys_home #(
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_home (
`else
  jl2_home u_home (
`endif
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (h_req_valid),
      .req_msg   (h_req_msg),
      .req_crd   (h_req_crd),
      .snp_valid (h_snp_valid),
      .snp_msg   (h_snp_msg),
      .snp_crd   (h_snp_crd),
      .crsp_valid(h_crsp_valid),
      .crsp_msg  (h_crsp_msg),
      .crsp_crd  (h_crsp_crd),
      .hrsp_valid(h_hrsp_valid),
      .hrsp_msg  (h_hrsp_msg),
      .hrsp_crd  (h_hrsp_crd),
      .cdat_valid(h_cdat_valid),
      .cdat_msg  (h_cdat_msg),
      .cdat_crd  (h_cdat_crd),
      .hdat_valid(h_hdat_valid),
      .hdat_msg  (h_hdat_msg),
      .hdat_crd  (h_hdat_crd)
  );

  // ==========================================================================
  // Test program
  // ==========================================================================
  jl2_tests #(
      .NCACHES    (NCACHES),
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .MSHRS      (MSHRS),
      .IQ_DEPTH   (IQ_DEPTH),
      .VICTIMS    (VICTIMS),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_tests (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq)
  );

endmodule
