// ============================================================================
// jl2_noc.sv : fabric links between one cache and the home
// ============================================================================
module jl2_noc #(
    parameter int PADDR_WIDTH = 48
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // cache side
    input  logic                                    m_req_valid,
    output logic                                    m_req_crd,
    input  logic                  [            2:0] m_req_op,
    input  logic                  [            5:0] m_req_txn,
    input  logic                  [PADDR_WIDTH-7:0] m_req_line,
    input  logic                  [            6:0] m_req_src,
    input  logic                                    m_req_retain,
    output logic                                    s_snp_valid,
    input  logic                                    s_snp_crd,
    output logic                                    s_snp_op,
    output logic                  [            7:0] s_snp_txn,
    output logic                  [PADDR_WIDTH-7:0] s_snp_line,
    input  logic                                    m_rsp_valid,
    output logic                                    m_rsp_crd,
    input  logic                                    m_rsp_op,
    input  logic                  [            7:0] m_rsp_txn,
    input  logic                  [PADDR_WIDTH-7:0] m_rsp_line,
    input  logic                  [            6:0] m_rsp_src,
    input  logic                  [            2:0] m_rsp_state,
    input  logic                                    m_rsp_data,
    input  logic                                    m_rsp_dirty,
    output logic                                    s_rsp_valid,
    input  logic                                    s_rsp_crd,
    output logic                                    s_rsp_op,
    output logic                  [            5:0] s_rsp_txn,
    output logic                  [PADDR_WIDTH-7:0] s_rsp_line,
    output logic                  [            2:0] s_rsp_state,
    input  logic                                    m_dat_valid,
    output logic                                    m_dat_crd,
    input  logic                                    m_dat_kind,
    input  logic                  [            7:0] m_dat_txn,
    input  logic                  [PADDR_WIDTH-7:0] m_dat_line,
    input  logic                  [            6:0] m_dat_src,
    input  logic                  [            2:0] m_dat_state,
    input  logic                                    m_dat_beat,
    input  logic                  [          255:0] m_dat_data,
    output logic                                    s_dat_valid,
    input  logic                                    s_dat_crd,
    output logic                  [            5:0] s_dat_txn,
    output logic                  [PADDR_WIDTH-7:0] s_dat_line,
    output logic                  [            2:0] s_dat_state,
    output logic                                    s_dat_beat,
    output logic                  [          255:0] s_dat_data,
    // home side
    output logic                                    h_req_valid,
    output jl2_tb_pkg::req_msg_t                    h_req_msg,
    input  logic                                    h_req_crd,
    input  logic                                    h_snp_valid,
    input  jl2_tb_pkg::snp_msg_t                    h_snp_msg,
    output logic                                    h_snp_crd,
    output logic                                    h_crsp_valid,
    output jl2_tb_pkg::crsp_msg_t                   h_crsp_msg,
    input  logic                                    h_crsp_crd,
    input  logic                                    h_hrsp_valid,
    input  jl2_tb_pkg::hrsp_msg_t                   h_hrsp_msg,
    output logic                                    h_hrsp_crd,
    output logic                                    h_cdat_valid,
    output jl2_tb_pkg::cdat_msg_t                   h_cdat_msg,
    input  logic                                    h_cdat_crd,
    input  logic                                    h_hdat_valid,
    input  jl2_tb_pkg::hdat_msg_t                   h_hdat_msg,
    output logic                                    h_hdat_crd
);
  import jl2_tb_pkg::*;

  // ==========================================================================
  // Messages in widest form
  // ==========================================================================
  req_msg_t  req_in;
  snp_msg_t  snp_out;
  crsp_msg_t crsp_in;
  hrsp_msg_t hrsp_out;
  cdat_msg_t cdat_in;
  hdat_msg_t hdat_out;

  always_comb begin
    req_in        = '0;
    req_in.op     = m_req_op;
    req_in.txn    = m_req_txn;
    req_in.line   = line_t'(m_req_line);
    req_in.src    = m_req_src;
    req_in.retain = m_req_retain;

    crsp_in       = '0;
    crsp_in.op    = m_rsp_op;
    crsp_in.txn   = m_rsp_txn;
    crsp_in.line  = line_t'(m_rsp_line);
    crsp_in.src   = m_rsp_src;
    crsp_in.state = m_rsp_state;
    crsp_in.data  = m_rsp_data;
    crsp_in.dirty = m_rsp_dirty;

    cdat_in       = '0;
    cdat_in.kind  = m_dat_kind;
    cdat_in.txn   = m_dat_txn;
    cdat_in.line  = line_t'(m_dat_line);
    cdat_in.src   = m_dat_src;
    cdat_in.state = m_dat_state;
    cdat_in.beat  = m_dat_beat;
    cdat_in.data  = m_dat_data;
  end

  assign s_snp_op    = snp_out.op;
  assign s_snp_txn   = snp_out.txn;
  assign s_snp_line  = snp_out.line[PADDR_WIDTH-7:0];
  assign s_rsp_op    = hrsp_out.op;
  assign s_rsp_txn   = hrsp_out.txn;
  assign s_rsp_line  = hrsp_out.line[PADDR_WIDTH-7:0];
  assign s_rsp_state = hrsp_out.state;
  assign s_dat_txn   = hdat_out.txn;
  assign s_dat_line  = hdat_out.line[PADDR_WIDTH-7:0];
  assign s_dat_state = hdat_out.state;
  assign s_dat_beat  = hdat_out.beat;
  assign s_dat_data  = hdat_out.data;

  // ==========================================================================
  // Message links
  // ==========================================================================
  jl2_noc_link #(
      .WIDTH($bits(req_msg_t))
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_req_valid),
      .in_msg   (req_in),
      .out_valid(h_req_valid),
      .out_msg  (h_req_msg)
  );

  jl2_noc_link #(
      .WIDTH($bits(snp_msg_t))
  ) u_snp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h_snp_valid),
      .in_msg   (h_snp_msg),
      .out_valid(s_snp_valid),
      .out_msg  (snp_out)
  );

  jl2_noc_link #(
      .WIDTH($bits(crsp_msg_t))
  ) u_crsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_rsp_valid),
      .in_msg   (crsp_in),
      .out_valid(h_crsp_valid),
      .out_msg  (h_crsp_msg)
  );

  jl2_noc_link #(
      .WIDTH($bits(hrsp_msg_t))
  ) u_hrsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h_hrsp_valid),
      .in_msg   (h_hrsp_msg),
      .out_valid(s_rsp_valid),
      .out_msg  (hrsp_out)
  );

  jl2_noc_link #(
      .WIDTH($bits(cdat_msg_t))
  ) u_cdat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_dat_valid),
      .in_msg   (cdat_in),
      .out_valid(h_cdat_valid),
      .out_msg  (h_cdat_msg)
  );

  jl2_noc_link #(
      .WIDTH($bits(hdat_msg_t))
  ) u_hdat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h_hdat_valid),
      .in_msg   (h_hdat_msg),
      .out_valid(s_dat_valid),
      .out_msg  (hdat_out)
  );

  // ==========================================================================
  // Credit links
  // ==========================================================================
  logic unused_req_crd;
  logic unused_snp_crd;
  logic unused_crsp_crd;
  logic unused_hrsp_crd;
  logic unused_cdat_crd;
  logic unused_hdat_crd;

  jl2_noc_link #(
      .WIDTH(1)
  ) u_req_crd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h_req_crd),
      .in_msg   (1'b0),
      .out_valid(m_req_crd),
      .out_msg  (unused_req_crd)
  );

  jl2_noc_link #(
      .WIDTH(1)
  ) u_snp_crd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_snp_crd),
      .in_msg   (1'b0),
      .out_valid(h_snp_crd),
      .out_msg  (unused_snp_crd)
  );

  jl2_noc_link #(
      .WIDTH(1)
  ) u_crsp_crd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h_crsp_crd),
      .in_msg   (1'b0),
      .out_valid(m_rsp_crd),
      .out_msg  (unused_crsp_crd)
  );

  jl2_noc_link #(
      .WIDTH(1)
  ) u_hrsp_crd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_rsp_crd),
      .in_msg   (1'b0),
      .out_valid(h_hrsp_crd),
      .out_msg  (unused_hrsp_crd)
  );

  jl2_noc_link #(
      .WIDTH(1)
  ) u_cdat_crd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (h_cdat_crd),
      .in_msg   (1'b0),
      .out_valid(m_dat_crd),
      .out_msg  (unused_cdat_crd)
  );

  jl2_noc_link #(
      .WIDTH(1)
  ) u_hdat_crd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_dat_crd),
      .in_msg   (1'b0),
      .out_valid(h_hdat_crd),
      .out_msg  (unused_hdat_crd)
  );

endmodule
