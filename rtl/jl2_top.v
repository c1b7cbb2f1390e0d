// ============================================================================
// jl2_top.v : Jinju-L2 top level
// ============================================================================
`include "jl2_defs.vh"

module jl2_top #(
    parameter CAPACITY    = 262144,
    parameter WAYS        = 8,
    parameter MSHRS       = 16,
    parameter IQ_DEPTH    = 8,
    parameter VICTIMS     = 8,
    parameter SNOOP_DEPTH = 8,
    parameter PADDR_WIDTH = 48
) (
    input       clk,
    input       rst_n,
    input [6:0] cfg_node_id,

    // Core request
    input                    s_core_req_valid,
    output                   s_core_req_ready,
    input  [            3:0] s_core_req_op,
    input  [            5:0] s_core_req_id,
    input  [PADDR_WIDTH-1:0] s_core_req_addr,
    input  [            2:0] s_core_req_size,
    input  [          255:0] s_core_req_wdata,
    input  [           31:0] s_core_req_wstrb,
    input  [            3:0] s_core_req_amo,

    // Core response
    output         s_core_rsp_valid,
    input          s_core_rsp_ready,
    output [  5:0] s_core_rsp_id,
    output [  1:0] s_core_rsp_status,
    output [255:0] s_core_rsp_data,
    output         s_core_rsp_beat,
    output         s_core_rsp_last,

    // Line-loss notice
    output                   m_core_inv_valid,
    output [PADDR_WIDTH-7:0] m_core_inv_line,

    // Fabric request, out
    output                   m_req_valid,
    input                    m_req_crd,
    output [            2:0] m_req_op,
    output [            5:0] m_req_txn,
    output [PADDR_WIDTH-7:0] m_req_line,
    output [            6:0] m_req_src,
    output                   m_req_retain,

    // Fabric snoop, in
    input                    s_snp_valid,
    output                   s_snp_crd,
    input                    s_snp_op,
    input  [            7:0] s_snp_txn,
    input  [PADDR_WIDTH-7:0] s_snp_line,

    // Fabric response, out
    output                   m_rsp_valid,
    input                    m_rsp_crd,
    output                   m_rsp_op,
    output [            7:0] m_rsp_txn,
    output [PADDR_WIDTH-7:0] m_rsp_line,
    output [            6:0] m_rsp_src,
    output [            2:0] m_rsp_state,
    output                   m_rsp_data,
    output                   m_rsp_dirty,

    // Fabric response, in
    input                    s_rsp_valid,
    output                   s_rsp_crd,
    input                    s_rsp_op,
    input  [            5:0] s_rsp_txn,
    input  [PADDR_WIDTH-7:0] s_rsp_line,
    input  [            2:0] s_rsp_state,

    // Fabric data, out
    output                   m_dat_valid,
    input                    m_dat_crd,
    output                   m_dat_kind,
    output [            7:0] m_dat_txn,
    output [PADDR_WIDTH-7:0] m_dat_line,
    output [            6:0] m_dat_src,
    output [            2:0] m_dat_state,
    output                   m_dat_beat,
    output [          255:0] m_dat_data,

    // Fabric data, in
    input                    s_dat_valid,
    output                   s_dat_crd,
    input  [            5:0] s_dat_txn,
    input  [PADDR_WIDTH-7:0] s_dat_line,
    input  [            2:0] s_dat_state,
    input                    s_dat_beat,
    input  [          255:0] s_dat_data,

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
  // Derived sizes
  // --------------------------------------------------------------------------
  localparam SETS = CAPACITY / (64 * WAYS);
  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam LINE_W = PADDR_WIDTH - `JL2_LINE_OFFSET;
  localparam TAG_W = LINE_W - SET_W;
  localparam ENTRY_W = TAG_W + `JL2_STATE_W;
  localparam ROW_W = WAYS * ENTRY_W;
  localparam MSHR_W = (MSHRS > 1) ? $clog2(MSHRS) : 1;
  localparam VIC_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1;
  localparam SQ_W = (SNOOP_DEPTH > 1) ? $clog2(SNOOP_DEPTH) : 1;
  localparam IQ_W = (IQ_DEPTH > 1) ? $clog2(IQ_DEPTH) : 1;
  localparam BANK_SET_W = `JL2_DATA_BANKS * SET_W;
  localparam BANK_WAY_W = `JL2_DATA_BANKS * WAY_W;
  localparam IQD = (IQ_DEPTH > 0) ? IQ_DEPTH : 1;

  // ==========================================================================
  // Nets
  // ==========================================================================
  wire                      init_done;

  // Tag array
  wire                      tag_core_rd_en;
  wire [         SET_W-1:0] tag_core_rd_set;
  wire [         ROW_W-1:0] tag_core_rd_row;
  wire                      tag_snp_rd_en;
  wire [         SET_W-1:0] tag_snp_rd_set;
  wire [         ROW_W-1:0] tag_snp_rd_row;
  wire                      tag_wr_en;
  wire [         SET_W-1:0] tag_wr_set;
  wire [         ROW_W-1:0] tag_wr_row;

  // Data array
  wire [               1:0] dc_rd_en;
  wire [         SET_W-1:0] dc_rd_set;
  wire [         WAY_W-1:0] dc_rd_way;
  wire [    BANK_SET_W-1:0] dc_rd_bank_set;
  wire [    BANK_WAY_W-1:0] dc_rd_bank_way;
  wire [             255:0] dc_rd_data0;
  wire [             255:0] dc_rd_data1;
  wire [               1:0] dc_wr_en;
  wire [         SET_W-1:0] dc_wr_set;
  wire [         WAY_W-1:0] dc_wr_way;
  wire [             511:0] dc_wr_data;
  wire                      dc_wb_push_valid;
  wire [         SET_W-1:0] dc_wb_push_set;
  wire [         WAY_W-1:0] dc_wb_push_way;
  wire                      dc_wb_push_beat;
  wire [             255:0] dc_wb_push_data;
  wire                      dc_wb_hold;
  wire                      dc_wb_kill_valid;
  wire [         SET_W-1:0] dc_wb_kill_set;
  wire [         WAY_W-1:0] dc_wb_kill_way;

  // Core interface
  wire                      core_creq_valid;
  wire [               3:0] core_creq_op;
  wire [               5:0] core_creq_id;
  wire [   PADDR_WIDTH-1:0] core_creq_addr;
  wire [               2:0] core_creq_size;
  wire [             255:0] core_creq_wdata;
  wire [              31:0] core_creq_wstrb;
  wire [               3:0] core_creq_amo;
  wire                      core_creq_next_valid;
  wire [               3:0] core_creq_next_op;
  wire [               5:0] core_creq_next_id;
  wire [   PADDR_WIDTH-1:0] core_creq_next_addr;
  wire [               2:0] core_creq_next_size;
  wire [             255:0] core_creq_next_wdata;
  wire [              31:0] core_creq_next_wstrb;
  wire [               3:0] core_creq_next_amo;
  wire                      core_creq_grant;
  wire [               4:1] core_rsp_free;
  wire [               1:0] core_rsp_reserve;
  wire [               1:0] core_rsp_release;
  wire                      core_rsp_valid;
  wire [               5:0] core_rsp_id;
  wire [               1:0] core_rsp_status;
  wire [             255:0] core_rsp_data;
  wire                      core_rsp_beat;
  wire                      core_rsp_last;
  wire                      core_rsp2_valid;
  wire [             255:0] core_rsp2_data;
  wire                      core_rsp2_beat;
  wire                      core_inv_valid;
  wire [        LINE_W-1:0] core_inv_line;
  wire                      iq_mark;
  wire                      fence_wait;
  wire                      iq_marked_pending;
  wire [               5:0] core_outstanding;

  // MSHR file
  wire [         MSHRS-1:0] mshr_free_vec;
  wire [        LINE_W-1:0] mshr_lk_line;
  wire                      mshr_lk_hit;
  wire [        MSHR_W-1:0] mshr_lk_idx;
  wire                      mshr_lk_drain;
  wire [         SET_W-1:0] mshr_rsv_set;
  wire [          WAYS-1:0] mshr_rsv_ways;
  wire                      mshr_alloc_valid;
  wire [        MSHR_W-1:0] mshr_alloc_idx;
  wire [        LINE_W-1:0] mshr_alloc_line;
  wire [               2:0] mshr_alloc_kind;
  wire [         WAY_W-1:0] mshr_alloc_way;
  wire [               2:0] mshr_alloc_state;
  wire [         VIC_W-1:0] mshr_alloc_vic;
  wire                      mshr_alloc_prim_valid;
  wire [               3:0] mshr_alloc_prim_op;
  wire [               5:0] mshr_alloc_prim_id;
  wire                      mshr_alloc_prim_beat;
  wire                      mshr_alloc_prim_size64;
  wire                      mshr_tgt_park_valid;
  wire [        MSHR_W-1:0] mshr_tgt_park_idx;
  wire                      mshr_tgt_park_write;
  wire                      mshr_tgt_park_join;
  wire                      mshr_tgt_done_valid;
  wire [        MSHR_W-1:0] mshr_tgt_done_idx;
  wire                      mshr_line_lost_valid;
  wire [        MSHR_W-1:0] mshr_line_lost_idx;
  wire                      mshr_lr_release;
  wire                      mshr_inst_valid;
  wire [        MSHR_W-1:0] mshr_inst_idx;
  wire [               1:0] mshr_inst_kind;
  wire [        LINE_W-1:0] mshr_inst_line;
  wire [         WAY_W-1:0] mshr_inst_way;
  wire [               2:0] mshr_inst_state;
  wire                      mshr_inst_aged;
  wire [         VIC_W-1:0] mshr_inst_vic;
  wire                      mshr_inst_prim_valid;
  wire [               3:0] mshr_inst_prim_op;
  wire [               5:0] mshr_inst_prim_id;
  wire                      mshr_inst_prim_beat;
  wire                      mshr_inst_prim_size64;
  wire                      mshr_inst_grant;
  wire                      mshr_fill_rd_en;
  wire [        MSHR_W-1:0] mshr_fill_rd_idx;
  wire [             511:0] mshr_fill_rd_data;
  wire                      mshr_inst_done_valid;
  wire [        MSHR_W-1:0] mshr_inst_done_idx;
  wire [         MSHRS-1:0] mshr_drain_vec;
  wire                      mshr_retire_valid;
  wire [        MSHR_W-1:0] mshr_retire_idx;
  wire                      mshr_req_valid;
  wire [               2:0] mshr_req_op;
  wire [               5:0] mshr_req_txn;
  wire [        LINE_W-1:0] mshr_req_line;
  wire                      mshr_req_retain;
  wire                      mshr_req_sent;
  wire                      mshr_req_blocked;
  wire                      mshr_req_queued;
  wire                      mshr_ack_valid;
  wire [               5:0] mshr_ack_txn;
  wire [        LINE_W-1:0] mshr_ack_line;
  wire                      mshr_ack_sent;
  wire                      mshr_ack_blocked;
  wire                      mshr_ack_queued;
  wire                      mshr_dat_valid;
  wire [               5:0] mshr_dat_txn;
  wire [        LINE_W-1:0] mshr_dat_line;
  wire [               2:0] mshr_dat_state;
  wire                      mshr_dat_beat;
  wire [             255:0] mshr_dat_data;
  wire                      mshr_rsp_valid;
  wire                      mshr_rsp_op;
  wire [               5:0] mshr_rsp_txn;
  wire [        LINE_W-1:0] mshr_rsp_line;
  wire [               2:0] mshr_rsp_state;
  wire [               1:0] mshr_dat_crd_return;
  wire                      mshr_err_valid;
  wire [               3:0] mshr_err_type;
  wire [        LINE_W-1:0] mshr_err_line;
  wire [               5:0] mshr_busy_count;

  // Victim buffer
  wire [       VICTIMS-1:0] vb_free_vec;
  wire [       VICTIMS-1:0] vb_valid_vec;
  wire [VICTIMS*LINE_W-1:0] vb_line_flat;
  wire [     VICTIMS*3-1:0] vb_state_flat;
  wire [       VICTIMS-1:0] vb_data_vld_vec;
  wire                      vb_alloc_valid;
  wire [         VIC_W-1:0] vb_alloc_idx;
  wire [               1:0] vb_alloc_kind;
  wire [        LINE_W-1:0] vb_alloc_line;
  wire [               2:0] vb_alloc_state;
  wire [               5:0] vb_alloc_txn;
  wire                      vb_data_valid;
  wire [         VIC_W-1:0] vb_data_idx;
  wire [             511:0] vb_data;
  wire                      vb_free_valid;
  wire [         VIC_W-1:0] vb_free_idx;
  wire                      vb_snp_valid;
  wire [         VIC_W-1:0] vb_snp_idx;
  wire                      vb_snp_op;
  wire [             511:0] vb_snp_data;
  wire                      vb_req_valid;
  wire [               2:0] vb_req_op;
  wire [               5:0] vb_req_txn;
  wire [        LINE_W-1:0] vb_req_line;
  wire                      vb_req_sent;
  wire                      vb_req_blocked;
  wire                      vb_dat_valid;
  wire [               5:0] vb_dat_txn;
  wire [        LINE_W-1:0] vb_dat_line;
  wire [               2:0] vb_dat_state;
  wire                      vb_dat_beat;
  wire [             255:0] vb_dat_data;
  wire                      vb_dat_sent;
  wire                      vb_rsp_valid;
  wire                      vb_rsp_op;
  wire [               5:0] vb_rsp_txn;
  wire [        LINE_W-1:0] vb_rsp_line;
  wire                      vb_err_valid;
  wire [               3:0] vb_err_type;
  wire [        LINE_W-1:0] vb_err_line;
  wire [               3:0] vb_busy_count;

  // Snoop engine
  wire                      snp_in_valid;
  wire                      snp_in_op;
  wire [               7:0] snp_in_txn;
  wire [        LINE_W-1:0] snp_in_line;
  wire                      snp_op_valid;
  wire [        LINE_W-1:0] snp_op_line;
  wire                      snp_op_kind;
  wire [          SQ_W-1:0] snp_op_entry;
  wire                      snp_op_grant;
  wire                      snp_done_valid;
  wire [          SQ_W-1:0] snp_done_entry;
  wire [               2:0] snp_done_state;
  wire                      snp_done_data;
  wire                      snp_done_dirty;
  wire                      snp_done_redo;
  wire                      snp_data_valid;
  wire [          SQ_W-1:0] snp_data_entry;
  wire [             511:0] snp_data;
  wire                      snp_rsp_valid;
  wire [               7:0] snp_rsp_txn;
  wire [        LINE_W-1:0] snp_rsp_line;
  wire [               2:0] snp_rsp_state;
  wire                      snp_rsp_data;
  wire                      snp_rsp_dirty;
  wire                      snp_rsp_sent;
  wire                      snp_dat_valid;
  wire [               7:0] snp_dat_txn;
  wire [        LINE_W-1:0] snp_dat_line;
  wire [               2:0] snp_dat_state;
  wire                      snp_dat_beat;
  wire [             255:0] snp_dat_data;
  wire                      snp_dat_sent;
  wire [               1:0] snp_crd_return;
  wire [               3:0] snp_busy_count;

  // Invalidation queue
  wire                      iq_push_valid;
  wire [        LINE_W-1:0] iq_push_line;
  wire                      iq_full;
  wire                      iq_apply_valid;
  wire [          IQ_W-1:0] iq_apply_idx;
  wire [        LINE_W-1:0] iq_apply_line;
  wire                      iq_apply_urgent;
  wire                      iq_apply_grant;
  wire                      iq_apply_done_valid;
  wire [          IQ_W-1:0] iq_apply_done_idx;
  wire                      iq_drop_valid;
  wire [        LINE_W-1:0] iq_drop_line;
  wire [           IQD-1:0] iq_valid_vec;
  wire [    IQD*LINE_W-1:0] iq_line_flat;
  wire                      iq_msg_wait;
  wire [               3:0] iq_count;

  // Fabric errors
  wire                      fabric_err_valid;
  wire [               3:0] fabric_err_type;
  wire [        LINE_W-1:0] fabric_err_line;

  // ==========================================================================
  // Core interface
  // ==========================================================================
  jl2_core_if #(
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_core_if (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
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
      .creq_valid       (core_creq_valid),
      .creq_op          (core_creq_op),
      .creq_id          (core_creq_id),
      .creq_addr        (core_creq_addr),
      .creq_size        (core_creq_size),
      .creq_wdata       (core_creq_wdata),
      .creq_wstrb       (core_creq_wstrb),
      .creq_amo         (core_creq_amo),
      .creq_next_valid  (core_creq_next_valid),
      .creq_next_op     (core_creq_next_op),
      .creq_next_id     (core_creq_next_id),
      .creq_next_addr   (core_creq_next_addr),
      .creq_next_size   (core_creq_next_size),
      .creq_next_wdata  (core_creq_next_wdata),
      .creq_next_wstrb  (core_creq_next_wstrb),
      .creq_next_amo    (core_creq_next_amo),
      .creq_grant       (core_creq_grant),
      .rsp_free         (core_rsp_free),
      .rsp_reserve      (core_rsp_reserve),
      .rsp_release      (core_rsp_release),
      .rsp_valid        (core_rsp_valid),
      .rsp_id           (core_rsp_id),
      .rsp_status       (core_rsp_status),
      .rsp_data         (core_rsp_data),
      .rsp_beat         (core_rsp_beat),
      .rsp_last         (core_rsp_last),
      .rsp2_valid       (core_rsp2_valid),
      .rsp2_data        (core_rsp2_data),
      .rsp2_beat        (core_rsp2_beat),
      .inv_valid        (core_inv_valid),
      .inv_line         (core_inv_line),
      .iq_mark          (iq_mark),
      .fence_wait       (fence_wait),
      .iq_marked_pending(iq_marked_pending),
      .outstanding      (core_outstanding)
  );

  // ==========================================================================
  // Request pipeline
  // ==========================================================================
  jl2_req_pipe #(
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .MSHRS      (MSHRS),
      .IQ_DEPTH   (IQ_DEPTH),
      .VICTIMS    (VICTIMS),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_req_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tag_core_rd_en        (tag_core_rd_en),
      .tag_core_rd_set       (tag_core_rd_set),
      .tag_core_rd_row       (tag_core_rd_row),
      .tag_wr_en             (tag_wr_en),
      .tag_wr_set            (tag_wr_set),
      .tag_wr_row            (tag_wr_row),
      .dc_rd_en              (dc_rd_en),
      .dc_rd_set             (dc_rd_set),
      .dc_rd_way             (dc_rd_way),
      .dc_rd_bank_set        (dc_rd_bank_set),
      .dc_rd_bank_way        (dc_rd_bank_way),
      .dc_rd_data0           (dc_rd_data0),
      .dc_rd_data1           (dc_rd_data1),
      .dc_wr_en              (dc_wr_en),
      .dc_wr_set             (dc_wr_set),
      .dc_wr_way             (dc_wr_way),
      .dc_wr_data            (dc_wr_data),
      .dc_wb_push_valid      (dc_wb_push_valid),
      .dc_wb_push_set        (dc_wb_push_set),
      .dc_wb_push_way        (dc_wb_push_way),
      .dc_wb_push_beat       (dc_wb_push_beat),
      .dc_wb_push_data       (dc_wb_push_data),
      .dc_wb_hold            (dc_wb_hold),
      .dc_wb_kill_valid      (dc_wb_kill_valid),
      .dc_wb_kill_set        (dc_wb_kill_set),
      .dc_wb_kill_way        (dc_wb_kill_way),
      .core_creq_valid       (core_creq_valid),
      .core_creq_op          (core_creq_op),
      .core_creq_id          (core_creq_id),
      .core_creq_addr        (core_creq_addr),
      .core_creq_size        (core_creq_size),
      .core_creq_wdata       (core_creq_wdata),
      .core_creq_wstrb       (core_creq_wstrb),
      .core_creq_amo         (core_creq_amo),
      .core_creq_next_valid  (core_creq_next_valid),
      .core_creq_next_op     (core_creq_next_op),
      .core_creq_next_id     (core_creq_next_id),
      .core_creq_next_addr   (core_creq_next_addr),
      .core_creq_next_size   (core_creq_next_size),
      .core_creq_next_wdata  (core_creq_next_wdata),
      .core_creq_next_wstrb  (core_creq_next_wstrb),
      .core_creq_next_amo    (core_creq_next_amo),
      .core_creq_grant       (core_creq_grant),
      .core_rsp_free         (core_rsp_free),
      .core_rsp_reserve      (core_rsp_reserve),
      .core_rsp_release      (core_rsp_release),
      .core_rsp_valid        (core_rsp_valid),
      .core_rsp_id           (core_rsp_id),
      .core_rsp_status       (core_rsp_status),
      .core_rsp_data         (core_rsp_data),
      .core_rsp_beat         (core_rsp_beat),
      .core_rsp_last         (core_rsp_last),
      .core_rsp2_valid       (core_rsp2_valid),
      .core_rsp2_data        (core_rsp2_data),
      .core_rsp2_beat        (core_rsp2_beat),
      .core_inv_valid        (core_inv_valid),
      .core_inv_line         (core_inv_line),
      .mshr_free_vec         (mshr_free_vec),
      .mshr_lk_line          (mshr_lk_line),
      .mshr_lk_hit           (mshr_lk_hit),
      .mshr_lk_idx           (mshr_lk_idx),
      .mshr_lk_drain         (mshr_lk_drain),
      .mshr_rsv_set          (mshr_rsv_set),
      .mshr_rsv_ways         (mshr_rsv_ways),
      .mshr_alloc_valid      (mshr_alloc_valid),
      .mshr_alloc_idx        (mshr_alloc_idx),
      .mshr_alloc_line       (mshr_alloc_line),
      .mshr_alloc_kind       (mshr_alloc_kind),
      .mshr_alloc_way        (mshr_alloc_way),
      .mshr_alloc_state      (mshr_alloc_state),
      .mshr_alloc_vic        (mshr_alloc_vic),
      .mshr_alloc_prim_valid (mshr_alloc_prim_valid),
      .mshr_alloc_prim_op    (mshr_alloc_prim_op),
      .mshr_alloc_prim_id    (mshr_alloc_prim_id),
      .mshr_alloc_prim_beat  (mshr_alloc_prim_beat),
      .mshr_alloc_prim_size64(mshr_alloc_prim_size64),
      .mshr_tgt_park_valid   (mshr_tgt_park_valid),
      .mshr_tgt_park_idx     (mshr_tgt_park_idx),
      .mshr_tgt_park_write   (mshr_tgt_park_write),
      .mshr_tgt_park_join    (mshr_tgt_park_join),
      .mshr_tgt_done_valid   (mshr_tgt_done_valid),
      .mshr_tgt_done_idx     (mshr_tgt_done_idx),
      .mshr_line_lost_valid  (mshr_line_lost_valid),
      .mshr_line_lost_idx    (mshr_line_lost_idx),
      .mshr_lr_release       (mshr_lr_release),
      .mshr_inst_valid       (mshr_inst_valid),
      .mshr_inst_idx         (mshr_inst_idx),
      .mshr_inst_kind        (mshr_inst_kind),
      .mshr_inst_line        (mshr_inst_line),
      .mshr_inst_way         (mshr_inst_way),
      .mshr_inst_state       (mshr_inst_state),
      .mshr_inst_aged        (mshr_inst_aged),
      .mshr_inst_vic         (mshr_inst_vic),
      .mshr_inst_prim_valid  (mshr_inst_prim_valid),
      .mshr_inst_prim_op     (mshr_inst_prim_op),
      .mshr_inst_prim_id     (mshr_inst_prim_id),
      .mshr_inst_prim_beat   (mshr_inst_prim_beat),
      .mshr_inst_prim_size64 (mshr_inst_prim_size64),
      .mshr_inst_grant       (mshr_inst_grant),
      .mshr_fill_rd_en       (mshr_fill_rd_en),
      .mshr_fill_rd_idx      (mshr_fill_rd_idx),
      .mshr_fill_rd_data     (mshr_fill_rd_data),
      .mshr_inst_done_valid  (mshr_inst_done_valid),
      .mshr_inst_done_idx    (mshr_inst_done_idx),
      .mshr_drain_vec        (mshr_drain_vec),
      .mshr_retire_valid     (mshr_retire_valid),
      .mshr_retire_idx       (mshr_retire_idx),
      .vb_free_vec           (vb_free_vec),
      .vb_valid_vec          (vb_valid_vec),
      .vb_line_flat          (vb_line_flat),
      .vb_alloc_valid        (vb_alloc_valid),
      .vb_alloc_idx          (vb_alloc_idx),
      .vb_alloc_kind         (vb_alloc_kind),
      .vb_alloc_line         (vb_alloc_line),
      .vb_alloc_state        (vb_alloc_state),
      .vb_alloc_txn          (vb_alloc_txn),
      .vb_data_valid         (vb_data_valid),
      .vb_data_idx           (vb_data_idx),
      .vb_data               (vb_data),
      .vb_free_valid         (vb_free_valid),
      .vb_free_idx           (vb_free_idx),
      .snp_op_valid          (snp_op_valid),
      .snp_op_line           (snp_op_line),
      .snp_op_kind           (snp_op_kind),
      .snp_op_entry          (snp_op_entry),
      .snp_op_grant          (snp_op_grant),
      .snp_done_valid        (snp_done_valid),
      .snp_done_entry        (snp_done_entry),
      .snp_done_state        (snp_done_state),
      .snp_done_data         (snp_done_data),
      .snp_done_dirty        (snp_done_dirty),
      .snp_done_redo         (snp_done_redo),
      .snp_data_valid        (snp_data_valid),
      .snp_data_entry        (snp_data_entry),
      .snp_data              (snp_data),
      .iq_apply_valid        (iq_apply_valid),
      .iq_apply_idx          (iq_apply_idx),
      .iq_apply_line         (iq_apply_line),
      .iq_apply_urgent       (iq_apply_urgent),
      .iq_apply_grant        (iq_apply_grant),
      .iq_apply_done_valid   (iq_apply_done_valid),
      .iq_apply_done_idx     (iq_apply_done_idx),
      .iq_drop_valid         (iq_drop_valid),
      .iq_drop_line          (iq_drop_line),
      .iq_valid_vec          (iq_valid_vec),
      .iq_line_flat          (iq_line_flat)
  );

  // ==========================================================================
  // Tag and data arrays
  // ==========================================================================
  jl2_tag_array #(
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_tag_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .core_rd_en (tag_core_rd_en),
      .core_rd_set(tag_core_rd_set),
      .core_rd_row(tag_core_rd_row),
      .snp_rd_en  (tag_snp_rd_en),
      .snp_rd_set (tag_snp_rd_set),
      .snp_rd_row (tag_snp_rd_row),
      .wr_en      (tag_wr_en),
      .wr_set     (tag_wr_set),
      .wr_row     (tag_wr_row)
  );

  jl2_data_ctrl #(
      .CAPACITY(CAPACITY),
      .WAYS    (WAYS)
  ) u_data_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_en        (dc_rd_en),
      .rd_set       (dc_rd_set),
      .rd_way       (dc_rd_way),
      .rd_bank_set  (dc_rd_bank_set),
      .rd_bank_way  (dc_rd_bank_way),
      .rd_data0     (dc_rd_data0),
      .rd_data1     (dc_rd_data1),
      .wr_en        (dc_wr_en),
      .wr_set       (dc_wr_set),
      .wr_way       (dc_wr_way),
      .wr_data      (dc_wr_data),
      .wb_push_valid(dc_wb_push_valid),
      .wb_push_set  (dc_wb_push_set),
      .wb_push_way  (dc_wb_push_way),
      .wb_push_beat (dc_wb_push_beat),
      .wb_push_data (dc_wb_push_data),
      .wb_hold      (dc_wb_hold),
      .wb_kill_valid(dc_wb_kill_valid),
      .wb_kill_set  (dc_wb_kill_set),
      .wb_kill_way  (dc_wb_kill_way)
  );

  // ==========================================================================
  // MSHR file and victim buffer
  // ==========================================================================
  jl2_mshr #(
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .MSHRS      (MSHRS),
      .VICTIMS    (VICTIMS),
      .IQ_DEPTH   (IQ_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .free_vec         (mshr_free_vec),
      .lk_line          (mshr_lk_line),
      .lk_hit           (mshr_lk_hit),
      .lk_idx           (mshr_lk_idx),
      .lk_drain         (mshr_lk_drain),
      .rsv_set          (mshr_rsv_set),
      .rsv_ways         (mshr_rsv_ways),
      .alloc_valid      (mshr_alloc_valid),
      .alloc_idx        (mshr_alloc_idx),
      .alloc_line       (mshr_alloc_line),
      .alloc_kind       (mshr_alloc_kind),
      .alloc_way        (mshr_alloc_way),
      .alloc_state      (mshr_alloc_state),
      .alloc_vic        (mshr_alloc_vic),
      .alloc_prim_valid (mshr_alloc_prim_valid),
      .alloc_prim_op    (mshr_alloc_prim_op),
      .alloc_prim_id    (mshr_alloc_prim_id),
      .alloc_prim_beat  (mshr_alloc_prim_beat),
      .alloc_prim_size64(mshr_alloc_prim_size64),
      .tgt_park_valid   (mshr_tgt_park_valid),
      .tgt_park_idx     (mshr_tgt_park_idx),
      .tgt_park_write   (mshr_tgt_park_write),
      .tgt_park_join    (mshr_tgt_park_join),
      .tgt_done_valid   (mshr_tgt_done_valid),
      .tgt_done_idx     (mshr_tgt_done_idx),
      .line_lost_valid  (mshr_line_lost_valid),
      .line_lost_idx    (mshr_line_lost_idx),
      .lr_release       (mshr_lr_release),
      .inst_valid       (mshr_inst_valid),
      .inst_idx         (mshr_inst_idx),
      .inst_kind        (mshr_inst_kind),
      .inst_line        (mshr_inst_line),
      .inst_way         (mshr_inst_way),
      .inst_state       (mshr_inst_state),
      .inst_aged        (mshr_inst_aged),
      .inst_vic         (mshr_inst_vic),
      .inst_prim_valid  (mshr_inst_prim_valid),
      .inst_prim_op     (mshr_inst_prim_op),
      .inst_prim_id     (mshr_inst_prim_id),
      .inst_prim_beat   (mshr_inst_prim_beat),
      .inst_prim_size64 (mshr_inst_prim_size64),
      .inst_grant       (mshr_inst_grant),
      .fill_rd_en       (mshr_fill_rd_en),
      .fill_rd_idx      (mshr_fill_rd_idx),
      .fill_rd_data     (mshr_fill_rd_data),
      .inst_done_valid  (mshr_inst_done_valid),
      .inst_done_idx    (mshr_inst_done_idx),
      .drain_vec        (mshr_drain_vec),
      .retire_valid     (mshr_retire_valid),
      .retire_idx       (mshr_retire_idx),
      .vic_free_valid   (vb_free_valid),
      .vic_free_idx     (vb_free_idx),
      .req_valid        (mshr_req_valid),
      .req_op           (mshr_req_op),
      .req_txn          (mshr_req_txn),
      .req_line         (mshr_req_line),
      .req_retain       (mshr_req_retain),
      .req_sent         (mshr_req_sent),
      .req_blocked      (mshr_req_blocked),
      .ack_valid        (mshr_ack_valid),
      .ack_txn          (mshr_ack_txn),
      .ack_line         (mshr_ack_line),
      .ack_sent         (mshr_ack_sent),
      .ack_blocked      (mshr_ack_blocked),
      .iq_valid_vec     (iq_valid_vec),
      .iq_line_flat     (iq_line_flat),
      .iq_push_valid    (iq_push_valid),
      .iq_push_line     (iq_push_line),
      .req_queued       (mshr_req_queued),
      .ack_queued       (mshr_ack_queued),
      .dat_valid        (mshr_dat_valid),
      .dat_txn          (mshr_dat_txn),
      .dat_line         (mshr_dat_line),
      .dat_state        (mshr_dat_state),
      .dat_beat         (mshr_dat_beat),
      .dat_data         (mshr_dat_data),
      .rsp_valid        (mshr_rsp_valid),
      .rsp_op           (mshr_rsp_op),
      .rsp_txn          (mshr_rsp_txn),
      .rsp_line         (mshr_rsp_line),
      .rsp_state        (mshr_rsp_state),
      .dat_crd_return   (mshr_dat_crd_return),
      .err_valid        (mshr_err_valid),
      .err_type         (mshr_err_type),
      .err_line         (mshr_err_line),
      .busy_count       (mshr_busy_count)
  );

  jl2_victim_buf #(
      .VICTIMS    (VICTIMS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_victim_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .free_vec    (vb_free_vec),
      .valid_vec   (vb_valid_vec),
      .line_flat   (vb_line_flat),
      .state_flat  (vb_state_flat),
      .data_vld_vec(vb_data_vld_vec),
      .alloc_valid (vb_alloc_valid),
      .alloc_idx   (vb_alloc_idx),
      .alloc_kind  (vb_alloc_kind),
      .alloc_line  (vb_alloc_line),
      .alloc_state (vb_alloc_state),
      .alloc_txn   (vb_alloc_txn),
      .data_valid  (vb_data_valid),
      .data_idx    (vb_data_idx),
      .data        (vb_data),
      .free_valid  (vb_free_valid),
      .free_idx    (vb_free_idx),
      .snp_valid   (vb_snp_valid),
      .snp_idx     (vb_snp_idx),
      .snp_op      (vb_snp_op),
      .snp_data    (vb_snp_data),
      .req_valid   (vb_req_valid),
      .req_op      (vb_req_op),
      .req_txn     (vb_req_txn),
      .req_line    (vb_req_line),
      .req_sent    (vb_req_sent),
      .req_blocked (vb_req_blocked),
      .dat_valid   (vb_dat_valid),
      .dat_txn     (vb_dat_txn),
      .dat_line    (vb_dat_line),
      .dat_state   (vb_dat_state),
      .dat_beat    (vb_dat_beat),
      .dat_data    (vb_dat_data),
      .dat_sent    (vb_dat_sent),
      .rsp_valid   (vb_rsp_valid),
      .rsp_op      (vb_rsp_op),
      .rsp_txn     (vb_rsp_txn),
      .rsp_line    (vb_rsp_line),
      .err_valid   (vb_err_valid),
      .err_type    (vb_err_type),
      .err_line    (vb_err_line),
      .busy_count  (vb_busy_count)
  );

  // ==========================================================================
  // Snoop engine and invalidation queue
  // ==========================================================================
  jl2_snoop #(
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .IQ_DEPTH   (IQ_DEPTH),
      .VICTIMS    (VICTIMS),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_snoop (
      .clk            (clk),
      .rst_n          (rst_n),
      .snp_in_valid   (snp_in_valid),
      .snp_in_op      (snp_in_op),
      .snp_in_txn     (snp_in_txn),
      .snp_in_line    (snp_in_line),
      .tag_snp_rd_en  (tag_snp_rd_en),
      .tag_snp_rd_set (tag_snp_rd_set),
      .tag_snp_rd_row (tag_snp_rd_row),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_row     (tag_wr_row),
      .vb_valid_vec   (vb_valid_vec),
      .vb_line_flat   (vb_line_flat),
      .vb_state_flat  (vb_state_flat),
      .vb_data_vld_vec(vb_data_vld_vec),
      .vb_snp_valid   (vb_snp_valid),
      .vb_snp_idx     (vb_snp_idx),
      .vb_snp_op      (vb_snp_op),
      .vb_snp_data    (vb_snp_data),
      .iq_valid_vec   (iq_valid_vec),
      .iq_line_flat   (iq_line_flat),
      .iq_full        (iq_full),
      .iq_push_valid  (iq_push_valid),
      .iq_push_line   (iq_push_line),
      .snp_op_valid   (snp_op_valid),
      .snp_op_line    (snp_op_line),
      .snp_op_kind    (snp_op_kind),
      .snp_op_entry   (snp_op_entry),
      .snp_op_grant   (snp_op_grant),
      .snp_done_valid (snp_done_valid),
      .snp_done_entry (snp_done_entry),
      .snp_done_state (snp_done_state),
      .snp_done_data  (snp_done_data),
      .snp_done_dirty (snp_done_dirty),
      .snp_done_redo  (snp_done_redo),
      .snp_data_valid (snp_data_valid),
      .snp_data_entry (snp_data_entry),
      .snp_data       (snp_data),
      .snp_rsp_valid  (snp_rsp_valid),
      .snp_rsp_txn    (snp_rsp_txn),
      .snp_rsp_line   (snp_rsp_line),
      .snp_rsp_state  (snp_rsp_state),
      .snp_rsp_data   (snp_rsp_data),
      .snp_rsp_dirty  (snp_rsp_dirty),
      .snp_rsp_sent   (snp_rsp_sent),
      .snp_dat_valid  (snp_dat_valid),
      .snp_dat_txn    (snp_dat_txn),
      .snp_dat_line   (snp_dat_line),
      .snp_dat_state  (snp_dat_state),
      .snp_dat_beat   (snp_dat_beat),
      .snp_dat_data   (snp_dat_data),
      .snp_dat_sent   (snp_dat_sent),
      .snp_crd_return (snp_crd_return),
      .snp_busy_count (snp_busy_count)
  );

  jl2_inv_queue #(
      .IQ_DEPTH   (IQ_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_inv_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .iq_push_valid      (iq_push_valid),
      .iq_push_line       (iq_push_line),
      .iq_full            (iq_full),
      .iq_apply_valid     (iq_apply_valid),
      .iq_apply_idx       (iq_apply_idx),
      .iq_apply_line      (iq_apply_line),
      .iq_apply_urgent    (iq_apply_urgent),
      .iq_apply_grant     (iq_apply_grant),
      .iq_apply_done_valid(iq_apply_done_valid),
      .iq_apply_done_idx  (iq_apply_done_idx),
      .iq_drop_valid      (iq_drop_valid),
      .iq_drop_line       (iq_drop_line),
      .iq_valid_vec       (iq_valid_vec),
      .iq_line_flat       (iq_line_flat),
      .iq_mark            (iq_mark),
      .fence_wait         (fence_wait),
      .iq_marked_pending  (iq_marked_pending),
      .msg_wait           (iq_msg_wait),
      .count              (iq_count)
  );

  // ==========================================================================
  // Fabric interface
  // ==========================================================================
  jl2_fabric_if #(
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .VICTIMS    (VICTIMS),
      .MSHRS      (MSHRS),
      .IQ_DEPTH   (IQ_DEPTH),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_fabric_if (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_node_id        (cfg_node_id),
      .init_done          (init_done),
      .m_req_valid        (m_req_valid),
      .m_req_crd          (m_req_crd),
      .m_req_op           (m_req_op),
      .m_req_txn          (m_req_txn),
      .m_req_line         (m_req_line),
      .m_req_src          (m_req_src),
      .m_req_retain       (m_req_retain),
      .s_snp_valid        (s_snp_valid),
      .s_snp_crd          (s_snp_crd),
      .s_snp_op           (s_snp_op),
      .s_snp_txn          (s_snp_txn),
      .s_snp_line         (s_snp_line),
      .m_rsp_valid        (m_rsp_valid),
      .m_rsp_crd          (m_rsp_crd),
      .m_rsp_op           (m_rsp_op),
      .m_rsp_txn          (m_rsp_txn),
      .m_rsp_line         (m_rsp_line),
      .m_rsp_src          (m_rsp_src),
      .m_rsp_state        (m_rsp_state),
      .m_rsp_data         (m_rsp_data),
      .m_rsp_dirty        (m_rsp_dirty),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_crd          (s_rsp_crd),
      .s_rsp_op           (s_rsp_op),
      .s_rsp_txn          (s_rsp_txn),
      .s_rsp_line         (s_rsp_line),
      .s_rsp_state        (s_rsp_state),
      .m_dat_valid        (m_dat_valid),
      .m_dat_crd          (m_dat_crd),
      .m_dat_kind         (m_dat_kind),
      .m_dat_txn          (m_dat_txn),
      .m_dat_line         (m_dat_line),
      .m_dat_src          (m_dat_src),
      .m_dat_state        (m_dat_state),
      .m_dat_beat         (m_dat_beat),
      .m_dat_data         (m_dat_data),
      .s_dat_valid        (s_dat_valid),
      .s_dat_crd          (s_dat_crd),
      .s_dat_txn          (s_dat_txn),
      .s_dat_line         (s_dat_line),
      .s_dat_state        (s_dat_state),
      .s_dat_beat         (s_dat_beat),
      .s_dat_data         (s_dat_data),
      .mshr_req_valid     (mshr_req_valid),
      .mshr_req_op        (mshr_req_op),
      .mshr_req_txn       (mshr_req_txn),
      .mshr_req_line      (mshr_req_line),
      .mshr_req_retain    (mshr_req_retain),
      .mshr_req_queued    (mshr_req_queued),
      .mshr_req_sent      (mshr_req_sent),
      .mshr_req_blocked   (mshr_req_blocked),
      .mshr_ack_valid     (mshr_ack_valid),
      .mshr_ack_txn       (mshr_ack_txn),
      .mshr_ack_line      (mshr_ack_line),
      .mshr_ack_queued    (mshr_ack_queued),
      .mshr_ack_sent      (mshr_ack_sent),
      .mshr_ack_blocked   (mshr_ack_blocked),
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
      .vb_req_valid       (vb_req_valid),
      .vb_req_op          (vb_req_op),
      .vb_req_txn         (vb_req_txn),
      .vb_req_line        (vb_req_line),
      .vb_req_sent        (vb_req_sent),
      .vb_req_blocked     (vb_req_blocked),
      .vb_dat_valid       (vb_dat_valid),
      .vb_dat_txn         (vb_dat_txn),
      .vb_dat_line        (vb_dat_line),
      .vb_dat_state       (vb_dat_state),
      .vb_dat_beat        (vb_dat_beat),
      .vb_dat_data        (vb_dat_data),
      .vb_dat_sent        (vb_dat_sent),
      .vb_rsp_valid       (vb_rsp_valid),
      .vb_rsp_op          (vb_rsp_op),
      .vb_rsp_txn         (vb_rsp_txn),
      .vb_rsp_line        (vb_rsp_line),
      .snp_in_valid       (snp_in_valid),
      .snp_in_op          (snp_in_op),
      .snp_in_txn         (snp_in_txn),
      .snp_in_line        (snp_in_line),
      .snp_rsp_valid      (snp_rsp_valid),
      .snp_rsp_txn        (snp_rsp_txn),
      .snp_rsp_line       (snp_rsp_line),
      .snp_rsp_state      (snp_rsp_state),
      .snp_rsp_data       (snp_rsp_data),
      .snp_rsp_dirty      (snp_rsp_dirty),
      .snp_rsp_sent       (snp_rsp_sent),
      .snp_dat_valid      (snp_dat_valid),
      .snp_dat_txn        (snp_dat_txn),
      .snp_dat_line       (snp_dat_line),
      .snp_dat_state      (snp_dat_state),
      .snp_dat_beat       (snp_dat_beat),
      .snp_dat_data       (snp_dat_data),
      .snp_dat_sent       (snp_dat_sent),
      .snp_crd_return     (snp_crd_return),
      .iq_valid_vec       (iq_valid_vec),
      .iq_line_flat       (iq_line_flat),
      .iq_msg_wait        (iq_msg_wait),
      .err_valid          (fabric_err_valid),
      .err_type           (fabric_err_type),
      .err_line           (fabric_err_line)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  jl2_regs #(
      .CAPACITY   (CAPACITY),
      .WAYS       (WAYS),
      .MSHRS      (MSHRS),
      .IQ_DEPTH   (IQ_DEPTH),
      .VICTIMS    (VICTIMS),
      .SNOOP_DEPTH(SNOOP_DEPTH),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_node_id     (cfg_node_id),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .init_done       (init_done),
      .mshr_busy       (mshr_busy_count),
      .victim_busy     (vb_busy_count),
      .snoop_busy      (snp_busy_count),
      .iq_count        (iq_count),
      .outstanding     (core_outstanding),
      .fabric_err_valid(fabric_err_valid),
      .fabric_err_type (fabric_err_type),
      .fabric_err_line (fabric_err_line),
      .mshr_err_valid  (mshr_err_valid),
      .mshr_err_type   (mshr_err_type),
      .mshr_err_line   (mshr_err_line),
      .victim_err_valid(vb_err_valid),
      .victim_err_type (vb_err_type),
      .victim_err_line (vb_err_line)
  );

endmodule
