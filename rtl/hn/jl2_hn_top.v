// ============================================================================
// jl2_hn_top.v : directory home node with snoop filter
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_top #(
    parameter NCACHES     = 64,
    parameter TRACKERS    = 32,
    parameter BINV        = 8,
    parameter REQ_DEPTH   = 15,
    parameter SF_ENTRIES  = 8192,
    parameter SF_WAYS     = 8,
    parameter SLICE_BITS  = 6,
    parameter PADDR_WIDTH = 48
) (
    input clk,
    input rst_n,

    // Configuration
    input [                                    6:0] cfg_node_id,
    input [((SLICE_BITS > 0) ? SLICE_BITS : 1)-1:0] cfg_slice,

    // Request link, in
    input                    s_req_valid,
    output                   s_req_crd,
    input  [            2:0] s_req_op,
    input  [            5:0] s_req_txn,
    input  [PADDR_WIDTH-7:0] s_req_line,
    input  [            6:0] s_req_src,
    input                    s_req_retain,

    // Snoop link, out
    output                   m_snp_valid,
    input                    m_snp_crd,
    output                   m_snp_op,
    output [            7:0] m_snp_txn,
    output [PADDR_WIDTH-7:0] m_snp_line,
    output [            6:0] m_snp_dst,

    // Response link, in
    input                    s_rsp_valid,
    output                   s_rsp_crd,
    input                    s_rsp_op,
    input  [            7:0] s_rsp_txn,
    input  [PADDR_WIDTH-7:0] s_rsp_line,
    input  [            6:0] s_rsp_src,
    input  [            2:0] s_rsp_state,
    input                    s_rsp_data,
    input                    s_rsp_dirty,

    // Response link, out
    output                   m_rsp_valid,
    input                    m_rsp_crd,
    output                   m_rsp_op,
    output [            5:0] m_rsp_txn,
    output [PADDR_WIDTH-7:0] m_rsp_line,
    output [            2:0] m_rsp_state,
    output [            6:0] m_rsp_dst,

    // Data link, in
    input                    s_dat_valid,
    output                   s_dat_crd,
    input                    s_dat_kind,
    input  [            7:0] s_dat_txn,
    input  [PADDR_WIDTH-7:0] s_dat_line,
    input  [            6:0] s_dat_src,
    input  [            2:0] s_dat_state,
    input                    s_dat_beat,
    input  [          255:0] s_dat_data,

    // Data link, out
    output                   m_dat_valid,
    input                    m_dat_crd,
    output [            5:0] m_dat_txn,
    output [PADDR_WIDTH-7:0] m_dat_line,
    output [            2:0] m_dat_state,
    output                   m_dat_beat,
    output [          255:0] m_dat_data,
    output [            6:0] m_dat_dst,

    // AXI4 manager, read
    output                   m_axi_arvalid,
    input                    m_axi_arready,
    output [            6:0] m_axi_arid,
    output [PADDR_WIDTH-1:0] m_axi_araddr,
    output [            7:0] m_axi_arlen,
    output [            2:0] m_axi_arsize,
    output [            1:0] m_axi_arburst,
    input                    m_axi_rvalid,
    output                   m_axi_rready,
    input  [            6:0] m_axi_rid,
    input  [          255:0] m_axi_rdata,
    input  [            1:0] m_axi_rresp,
    input                    m_axi_rlast,

    // AXI4 manager, write
    output                   m_axi_awvalid,
    input                    m_axi_awready,
    output [            6:0] m_axi_awid,
    output [PADDR_WIDTH-1:0] m_axi_awaddr,
    output [            7:0] m_axi_awlen,
    output [            2:0] m_axi_awsize,
    output [            1:0] m_axi_awburst,
    output                   m_axi_wvalid,
    input                    m_axi_wready,
    output [          255:0] m_axi_wdata,
    output [           31:0] m_axi_wstrb,
    output                   m_axi_wlast,
    input                    m_axi_bvalid,
    output                   m_axi_bready,
    input  [            6:0] m_axi_bid,
    input  [            1:0] m_axi_bresp,

    // Registers
    input         s_apb_psel,
    input         s_apb_penable,
    input         s_apb_pwrite,
    input  [11:0] s_apb_paddr,
    input  [31:0] s_apb_pwdata,
    output [31:0] s_apb_prdata,
    output        s_apb_pready,
    output        s_apb_pslverr,
    output        irq
);

  // --------------------------------------------------------------------------
  // Derived widths
  // --------------------------------------------------------------------------
  localparam LINE_W = PADDR_WIDTH - 6;
  localparam NODE_W = (NCACHES > 1) ? $clog2(NCACHES) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam BINV_W = (BINV > 1) ? $clog2(BINV) : 1;
  localparam SLOT_W = $clog2(REQ_DEPTH);
  localparam SET_W = $clog2(SF_ENTRIES / SF_WAYS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam TAG_W = LINE_W - SLICE_BITS - SET_W;
  localparam WAY_BITS = TAG_W + 2 + NODE_W + NCACHES;
  localparam ROW_W = SF_WAYS * WAY_BITS + SF_WAYS - 1;
  localparam ERR_TYPES = `JL2_HN_ERR_TYPES;

  // ==========================================================================
  // Nets between the units
  // ==========================================================================
  // Requests in
  wire req_in_valid;
  wire [2:0] req_in_op;
  wire [5:0] req_in_txn;
  wire [LINE_W-1:0] req_in_line;
  wire [6:0] req_in_src;
  wire req_in_retain;
  wire req_in_bad;
  wire req_slot_free;

  // Responses and beats in
  wire rsp_in_valid;
  wire rsp_in_op;
  wire [7:0] rsp_in_txn;
  wire [LINE_W-1:0] rsp_in_line;
  wire [6:0] rsp_in_src;
  wire [2:0] rsp_in_state;
  wire rsp_in_data;
  wire rsp_in_dirty;
  wire dat_in_valid;
  wire dat_in_kind;
  wire [7:0] dat_in_txn;
  wire [LINE_W-1:0] dat_in_line;
  wire [6:0] dat_in_src;
  wire [2:0] dat_in_state;
  wire dat_in_beat;
  wire [255:0] dat_in_data;

  // Snoops, responses and grant data out
  wire snp_out_valid;
  wire snp_out_ready;
  wire snp_out_op;
  wire [7:0] snp_out_txn;
  wire [LINE_W-1:0] snp_out_line;
  wire [6:0] snp_out_dst;
  wire rsp_out_valid;
  wire rsp_out_ready;
  wire rsp_out_op;
  wire [5:0] rsp_out_txn;
  wire [LINE_W-1:0] rsp_out_line;
  wire [2:0] rsp_out_state;
  wire [6:0] rsp_out_dst;
  wire dat_out_valid;
  wire dat_out_ready;
  wire [5:0] dat_out_txn;
  wire [LINE_W-1:0] dat_out_line;
  wire [2:0] dat_out_state;
  wire dat_out_beat;
  wire [6:0] dat_out_dst;
  wire [255:0] dat_out_data;

  // Request queue and pipeline
  wire [3:0] bank_busy;
  wire offer_valid;
  wire offer_ready;
  wire [SLOT_W-1:0] offer_slot;
  wire [2:0] offer_op;
  wire [5:0] offer_txn;
  wire [LINE_W-1:0] offer_line;
  wire [6:0] offer_src;
  wire offer_retain;
  wire offer_bad;
  wire h3_valid;
  wire [SLOT_W-1:0] h3_slot;
  wire [1:0] h3_result;
  wire [6:0] h3_hid;
  wire [REQ_DEPTH-1:0] reserve_younger;
  wire [LINE_W-1:0] reserve_line;

  // Live trackers and back-invalidation entries
  wire [TRACKERS-1:0] trk_busy;
  wire [TRACKERS*LINE_W-1:0] trk_line;
  wire [BINV-1:0] binv_busy;
  wire [BINV*LINE_W-1:0] binv_line;
  wire [TRACKERS-1:0] trk_way_valid;
  wire [TRACKERS*SET_W-1:0] trk_set;
  wire [TRACKERS*WAY_W-1:0] trk_way;
  wire free_valid;
  wire [6:0] free_hid;

  // Allocation at H3
  wire alloc_valid;
  wire [TRK_W-1:0] alloc_trk;
  wire [2:0] alloc_kind;
  wire [LINE_W-1:0] alloc_line;
  wire [6:0] alloc_src;
  wire [5:0] alloc_txn;
  wire [NCACHES-1:0] alloc_snp_list;
  wire alloc_snp_op;
  wire alloc_mem_rd;
  wire alloc_mem_rd_nodata;
  wire [2:0] alloc_state;
  wire [2:0] alloc_state_dirty;
  wire alloc_owner_upd;
  wire [NODE_W-1:0] alloc_owner;
  wire alloc_retain;
  wire alloc_way_valid;
  wire [SET_W-1:0] alloc_set;
  wire [WAY_W-1:0] alloc_way;
  wire binv_alloc_valid;
  wire [BINV_W-1:0] binv_alloc_idx;
  wire [LINE_W-1:0] binv_alloc_line;
  wire [NCACHES-1:0] binv_alloc_list;

  // Update passes
  wire upd_valid;
  wire upd_ready;
  wire [TRK_W-1:0] upd_trk;
  wire [LINE_W-1:0] upd_line;
  wire upd_clear_owner;
  wire upd_remove;
  wire [NODE_W-1:0] upd_node;
  wire upd_done_valid;
  wire [TRK_W-1:0] upd_done_trk;

  // Snoop filter
  wire sf_ready;
  wire sf_rd_en;
  wire [SET_W-1:0] sf_rd_set;
  wire [ROW_W-1:0] sf_rd_row;
  wire sf_wr_en;
  wire [SET_W-1:0] sf_wr_set;
  wire [ROW_W-1:0] sf_wr_row;

  // Errors and status
  wire [ERR_TYPES-1:0] fab_err_vec;
  wire [LINE_W-1:0] fab_err_line;
  wire [6:0] fab_err_node;
  wire [ERR_TYPES-1:0] trk_err_vec;
  wire [LINE_W-1:0] trk_err_line;
  wire [6:0] trk_err_node;
  wire [3:0] req_count;
  wire [6:0] trk_count;
  wire [4:0] binv_count;

  // A request in the pipeline still holds its slot, so the counts cover it.
  wire idle = (req_count == 4'd0) && (trk_count == 7'd0) && (binv_count == 5'd0);

  // ==========================================================================
  // Mesh links
  // ==========================================================================
  jl2_hn_fabric_if #(
      .NCACHES    (NCACHES),
      .REQ_DEPTH  (REQ_DEPTH),
      .SLICE_BITS (SLICE_BITS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_fabric_if (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_slice    (cfg_slice),
      .sf_ready     (sf_ready),
      .s_req_valid  (s_req_valid),
      .s_req_crd    (s_req_crd),
      .s_req_op     (s_req_op),
      .s_req_txn    (s_req_txn),
      .s_req_line   (s_req_line),
      .s_req_src    (s_req_src),
      .s_req_retain (s_req_retain),
      .m_snp_valid  (m_snp_valid),
      .m_snp_crd    (m_snp_crd),
      .m_snp_op     (m_snp_op),
      .m_snp_txn    (m_snp_txn),
      .m_snp_line   (m_snp_line),
      .m_snp_dst    (m_snp_dst),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_crd    (s_rsp_crd),
      .s_rsp_op     (s_rsp_op),
      .s_rsp_txn    (s_rsp_txn),
      .s_rsp_line   (s_rsp_line),
      .s_rsp_src    (s_rsp_src),
      .s_rsp_state  (s_rsp_state),
      .s_rsp_data   (s_rsp_data),
      .s_rsp_dirty  (s_rsp_dirty),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_crd    (m_rsp_crd),
      .m_rsp_op     (m_rsp_op),
      .m_rsp_txn    (m_rsp_txn),
      .m_rsp_line   (m_rsp_line),
      .m_rsp_state  (m_rsp_state),
      .m_rsp_dst    (m_rsp_dst),
      .s_dat_valid  (s_dat_valid),
      .s_dat_crd    (s_dat_crd),
      .s_dat_kind   (s_dat_kind),
      .s_dat_txn    (s_dat_txn),
      .s_dat_line   (s_dat_line),
      .s_dat_src    (s_dat_src),
      .s_dat_state  (s_dat_state),
      .s_dat_beat   (s_dat_beat),
      .s_dat_data   (s_dat_data),
      .m_dat_valid  (m_dat_valid),
      .m_dat_crd    (m_dat_crd),
      .m_dat_txn    (m_dat_txn),
      .m_dat_line   (m_dat_line),
      .m_dat_state  (m_dat_state),
      .m_dat_beat   (m_dat_beat),
      .m_dat_data   (m_dat_data),
      .m_dat_dst    (m_dat_dst),
      .req_in_valid (req_in_valid),
      .req_in_op    (req_in_op),
      .req_in_txn   (req_in_txn),
      .req_in_line  (req_in_line),
      .req_in_src   (req_in_src),
      .req_in_retain(req_in_retain),
      .req_in_bad   (req_in_bad),
      .req_slot_free(req_slot_free),
      .rsp_in_valid (rsp_in_valid),
      .rsp_in_op    (rsp_in_op),
      .rsp_in_txn   (rsp_in_txn),
      .rsp_in_line  (rsp_in_line),
      .rsp_in_src   (rsp_in_src),
      .rsp_in_state (rsp_in_state),
      .rsp_in_data  (rsp_in_data),
      .rsp_in_dirty (rsp_in_dirty),
      .dat_in_valid (dat_in_valid),
      .dat_in_kind  (dat_in_kind),
      .dat_in_txn   (dat_in_txn),
      .dat_in_line  (dat_in_line),
      .dat_in_src   (dat_in_src),
      .dat_in_state (dat_in_state),
      .dat_in_beat  (dat_in_beat),
      .dat_in_data  (dat_in_data),
      .snp_out_valid(snp_out_valid),
      .snp_out_ready(snp_out_ready),
      .snp_out_op   (snp_out_op),
      .snp_out_txn  (snp_out_txn),
      .snp_out_line (snp_out_line),
      .snp_out_dst  (snp_out_dst),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_ready(rsp_out_ready),
      .rsp_out_op   (rsp_out_op),
      .rsp_out_txn  (rsp_out_txn),
      .rsp_out_line (rsp_out_line),
      .rsp_out_state(rsp_out_state),
      .rsp_out_dst  (rsp_out_dst),
      .dat_out_valid(dat_out_valid),
      .dat_out_ready(dat_out_ready),
      .dat_out_txn  (dat_out_txn),
      .dat_out_line (dat_out_line),
      .dat_out_state(dat_out_state),
      .dat_out_beat (dat_out_beat),
      .dat_out_dst  (dat_out_dst),
      .dat_out_data (dat_out_data),
      .fab_err_vec  (fab_err_vec),
      .fab_err_line (fab_err_line),
      .fab_err_node (fab_err_node)
  );

  // ==========================================================================
  // Request queue
  // ==========================================================================
  jl2_hn_req_q #(
      .TRACKERS   (TRACKERS),
      .BINV       (BINV),
      .REQ_DEPTH  (REQ_DEPTH),
      .SLICE_BITS (SLICE_BITS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_req_q (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_in_valid    (req_in_valid),
      .req_in_op       (req_in_op),
      .req_in_txn      (req_in_txn),
      .req_in_line     (req_in_line),
      .req_in_src      (req_in_src),
      .req_in_retain   (req_in_retain),
      .req_in_bad      (req_in_bad),
      .req_slot_free   (req_slot_free),
      .trk_busy        (trk_busy),
      .trk_line        (trk_line),
      .binv_busy       (binv_busy),
      .binv_line       (binv_line),
      .binv_alloc_valid(binv_alloc_valid),
      .binv_alloc_idx  (binv_alloc_idx),
      .binv_alloc_line (binv_alloc_line),
      .free_valid      (free_valid),
      .free_hid        (free_hid),
      .bank_busy       (bank_busy),
      .offer_valid     (offer_valid),
      .offer_ready     (offer_ready),
      .offer_slot      (offer_slot),
      .offer_op        (offer_op),
      .offer_txn       (offer_txn),
      .offer_line      (offer_line),
      .offer_src       (offer_src),
      .offer_retain    (offer_retain),
      .offer_bad       (offer_bad),
      .h3_valid        (h3_valid),
      .h3_slot         (h3_slot),
      .h3_result       (h3_result),
      .h3_hid          (h3_hid),
      .reserve_younger (reserve_younger),
      .reserve_line    (reserve_line),
      .req_count       (req_count)
  );

  // ==========================================================================
  // Pipeline and snoop filter
  // ==========================================================================
  jl2_hn_pipe #(
      .NCACHES    (NCACHES),
      .TRACKERS   (TRACKERS),
      .BINV       (BINV),
      .REQ_DEPTH  (REQ_DEPTH),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .SLICE_BITS (SLICE_BITS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_pipe (
      .clk                (clk),
      .rst_n              (rst_n),
      .bank_busy          (bank_busy),
      .offer_valid        (offer_valid),
      .offer_ready        (offer_ready),
      .offer_slot         (offer_slot),
      .offer_op           (offer_op),
      .offer_txn          (offer_txn),
      .offer_line         (offer_line),
      .offer_src          (offer_src),
      .offer_retain       (offer_retain),
      .offer_bad          (offer_bad),
      .h3_valid           (h3_valid),
      .h3_slot            (h3_slot),
      .h3_result          (h3_result),
      .h3_hid             (h3_hid),
      .reserve_younger    (reserve_younger),
      .reserve_line       (reserve_line),
      .trk_busy           (trk_busy),
      .trk_line           (trk_line),
      .binv_busy          (binv_busy),
      .binv_line          (binv_line),
      .trk_way_valid      (trk_way_valid),
      .trk_set            (trk_set),
      .trk_way            (trk_way),
      .alloc_valid        (alloc_valid),
      .alloc_trk          (alloc_trk),
      .alloc_kind         (alloc_kind),
      .alloc_line         (alloc_line),
      .alloc_src          (alloc_src),
      .alloc_txn          (alloc_txn),
      .alloc_snp_list     (alloc_snp_list),
      .alloc_snp_op       (alloc_snp_op),
      .alloc_mem_rd       (alloc_mem_rd),
      .alloc_mem_rd_nodata(alloc_mem_rd_nodata),
      .alloc_state        (alloc_state),
      .alloc_state_dirty  (alloc_state_dirty),
      .alloc_owner_upd    (alloc_owner_upd),
      .alloc_owner        (alloc_owner),
      .alloc_retain       (alloc_retain),
      .alloc_way_valid    (alloc_way_valid),
      .alloc_set          (alloc_set),
      .alloc_way          (alloc_way),
      .binv_alloc_valid   (binv_alloc_valid),
      .binv_alloc_idx     (binv_alloc_idx),
      .binv_alloc_line    (binv_alloc_line),
      .binv_alloc_list    (binv_alloc_list),
      .upd_valid          (upd_valid),
      .upd_ready          (upd_ready),
      .upd_trk            (upd_trk),
      .upd_line           (upd_line),
      .upd_clear_owner    (upd_clear_owner),
      .upd_remove         (upd_remove),
      .upd_node           (upd_node),
      .upd_done_valid     (upd_done_valid),
      .upd_done_trk       (upd_done_trk),
      .sf_ready           (sf_ready),
      .sf_rd_en           (sf_rd_en),
      .sf_rd_set          (sf_rd_set),
      .sf_rd_row          (sf_rd_row),
      .sf_wr_en           (sf_wr_en),
      .sf_wr_set          (sf_wr_set),
      .sf_wr_row          (sf_wr_row)
  );

  jl2_hn_sf #(
      .NCACHES    (NCACHES),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .SLICE_BITS (SLICE_BITS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_sf (
      .clk      (clk),
      .rst_n    (rst_n),
      .sf_rd_en (sf_rd_en),
      .sf_rd_set(sf_rd_set),
      .sf_rd_row(sf_rd_row),
      .sf_wr_en (sf_wr_en),
      .sf_wr_set(sf_wr_set),
      .sf_wr_row(sf_wr_row),
      .sf_ready (sf_ready)
  );

  // ==========================================================================
  // Trackers, line buffers and memory port
  // ==========================================================================
  jl2_hn_tracker #(
      .NCACHES    (NCACHES),
      .TRACKERS   (TRACKERS),
      .BINV       (BINV),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_tracker (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (alloc_valid),
      .alloc_trk          (alloc_trk),
      .alloc_kind         (alloc_kind),
      .alloc_line         (alloc_line),
      .alloc_src          (alloc_src),
      .alloc_txn          (alloc_txn),
      .alloc_snp_list     (alloc_snp_list),
      .alloc_snp_op       (alloc_snp_op),
      .alloc_mem_rd       (alloc_mem_rd),
      .alloc_mem_rd_nodata(alloc_mem_rd_nodata),
      .alloc_state        (alloc_state),
      .alloc_state_dirty  (alloc_state_dirty),
      .alloc_owner_upd    (alloc_owner_upd),
      .alloc_owner        (alloc_owner),
      .alloc_retain       (alloc_retain),
      .alloc_way_valid    (alloc_way_valid),
      .alloc_set          (alloc_set),
      .alloc_way          (alloc_way),
      .binv_alloc_valid   (binv_alloc_valid),
      .binv_alloc_idx     (binv_alloc_idx),
      .binv_alloc_line    (binv_alloc_line),
      .binv_alloc_list    (binv_alloc_list),
      .trk_busy           (trk_busy),
      .binv_busy          (binv_busy),
      .trk_line           (trk_line),
      .binv_line          (binv_line),
      .trk_way_valid      (trk_way_valid),
      .trk_set            (trk_set),
      .trk_way            (trk_way),
      .upd_valid          (upd_valid),
      .upd_ready          (upd_ready),
      .upd_trk            (upd_trk),
      .upd_line           (upd_line),
      .upd_clear_owner    (upd_clear_owner),
      .upd_remove         (upd_remove),
      .upd_node           (upd_node),
      .upd_done_valid     (upd_done_valid),
      .upd_done_trk       (upd_done_trk),
      .free_valid         (free_valid),
      .free_hid           (free_hid),
      .rsp_in_valid       (rsp_in_valid),
      .rsp_in_op          (rsp_in_op),
      .rsp_in_txn         (rsp_in_txn),
      .rsp_in_line        (rsp_in_line),
      .rsp_in_src         (rsp_in_src),
      .rsp_in_state       (rsp_in_state),
      .rsp_in_data        (rsp_in_data),
      .rsp_in_dirty       (rsp_in_dirty),
      .dat_in_valid       (dat_in_valid),
      .dat_in_kind        (dat_in_kind),
      .dat_in_txn         (dat_in_txn),
      .dat_in_line        (dat_in_line),
      .dat_in_src         (dat_in_src),
      .dat_in_state       (dat_in_state),
      .dat_in_beat        (dat_in_beat),
      .dat_in_data        (dat_in_data),
      .snp_out_valid      (snp_out_valid),
      .snp_out_ready      (snp_out_ready),
      .snp_out_op         (snp_out_op),
      .snp_out_txn        (snp_out_txn),
      .snp_out_line       (snp_out_line),
      .snp_out_dst        (snp_out_dst),
      .rsp_out_valid      (rsp_out_valid),
      .rsp_out_ready      (rsp_out_ready),
      .rsp_out_op         (rsp_out_op),
      .rsp_out_txn        (rsp_out_txn),
      .rsp_out_line       (rsp_out_line),
      .rsp_out_state      (rsp_out_state),
      .rsp_out_dst        (rsp_out_dst),
      .dat_out_valid      (dat_out_valid),
      .dat_out_ready      (dat_out_ready),
      .dat_out_txn        (dat_out_txn),
      .dat_out_line       (dat_out_line),
      .dat_out_state      (dat_out_state),
      .dat_out_beat       (dat_out_beat),
      .dat_out_dst        (dat_out_dst),
      .dat_out_data       (dat_out_data),
      .trk_err_vec        (trk_err_vec),
      .trk_err_line       (trk_err_line),
      .trk_err_node       (trk_err_node),
      .trk_count          (trk_count),
      .binv_count         (binv_count),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  jl2_hn_regs #(
      .NCACHES    (NCACHES),
      .TRACKERS   (TRACKERS),
      .BINV       (BINV),
      .REQ_DEPTH  (REQ_DEPTH),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .SLICE_BITS (SLICE_BITS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_node_id  (cfg_node_id),
      .cfg_slice    (cfg_slice),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq),
      .sf_ready     (sf_ready),
      .idle         (idle),
      .req_count    (req_count),
      .trk_count    (trk_count),
      .binv_count   (binv_count),
      .fab_err_vec  (fab_err_vec),
      .fab_err_line (fab_err_line),
      .fab_err_node (fab_err_node),
      .trk_err_vec  (trk_err_vec),
      .trk_err_line (trk_err_line),
      .trk_err_node (trk_err_node)
  );

endmodule
