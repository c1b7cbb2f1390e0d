// ============================================================================
// jl2_hn_tracker_tb.sv : random unit test of the tracker file
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_tracker_tb #(
    // The default of 34 entries puts the line buffers in register-file tiles,
    // and its odd pool sizes leave the buffer banks uneven.
    parameter int NC         = 8,
    parameter int TRK        = 28,
    parameter int BV         = 6,
    parameter int PAW        = 32,
    parameter int SF_ENTRIES = 1024,
    parameter int SF_WAYS    = 4
);

  // ==========================================================================
  // Build
  // ==========================================================================
  localparam int ENT = TRK + BV;
  localparam int LW = PAW - 6;
  localparam int NODE_W = (NC > 2) ? $clog2(NC) : 1;
  localparam int TRK_W = (TRK > 2) ? $clog2(TRK) : 1;
  localparam int BINV_W = (BV > 2) ? $clog2(BV) : 1;
  localparam int SET_W = $clog2(SF_ENTRIES / SF_WAYS);
  localparam int WAY_W = $clog2(SF_WAYS);

  localparam int FREE_BOUND = ENT + 1;
  localparam int ALLOCS = 3000;
  localparam int WATCHDOG = 400000;
  localparam int LINES = 2 * ENT;

  localparam int K_GRANT = 0;
  localparam int K_UPGRADE = 1;
  localparam int K_WB_KEEP = 2;
  localparam int K_WB_DROP = 3;
  localparam int K_BAD_GRANT = 4;
  localparam int K_BAD_UPGRADE = 5;
  localparam int K_BINV = 6;

  localparam logic [2:0] ST_I = `JL2_HN_ST_I;
  localparam logic [2:0] ST_S = `JL2_HN_ST_S;
  localparam logic [2:0] ST_E = `JL2_HN_ST_E;
  localparam logic [2:0] ST_O = `JL2_HN_ST_O;
  localparam logic [2:0] ST_M = `JL2_HN_ST_M;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                 alloc_valid;
  logic [    TRK_W-1:0] alloc_trk;
  logic [          2:0] alloc_kind;
  logic [       LW-1:0] alloc_line;
  logic [          6:0] alloc_src;
  logic [          5:0] alloc_txn;
  logic [       NC-1:0] alloc_snp_list;
  logic                 alloc_snp_op;
  logic                 alloc_mem_rd;
  logic                 alloc_mem_rd_nodata;
  logic [          2:0] alloc_state;
  logic [          2:0] alloc_state_dirty;
  logic                 alloc_owner_upd;
  logic [   NODE_W-1:0] alloc_owner;
  logic                 alloc_retain;
  logic                 alloc_way_valid;
  logic [    SET_W-1:0] alloc_set;
  logic [    WAY_W-1:0] alloc_way;
  logic                 binv_alloc_valid;
  logic [   BINV_W-1:0] binv_alloc_idx;
  logic [       LW-1:0] binv_alloc_line;
  logic [       NC-1:0] binv_alloc_list;
  logic [      TRK-1:0] trk_busy;
  logic [       BV-1:0] binv_busy;
  logic [   TRK*LW-1:0] trk_line;
  logic [    BV*LW-1:0] binv_line;
  logic [      TRK-1:0] trk_way_valid;
  logic [TRK*SET_W-1:0] trk_set;
  logic [TRK*WAY_W-1:0] trk_way;
  logic                 upd_valid;
  logic                 upd_ready;
  logic [    TRK_W-1:0] upd_trk;
  logic [       LW-1:0] upd_line;
  logic                 upd_clear_owner;
  logic                 upd_remove;
  logic [   NODE_W-1:0] upd_node;
  logic                 upd_done_valid;
  logic [    TRK_W-1:0] upd_done_trk;
  logic                 free_valid;
  logic [          6:0] free_hid;
  logic                 rsp_in_valid;
  logic                 rsp_in_op;
  logic [          7:0] rsp_in_txn;
  logic [       LW-1:0] rsp_in_line;
  logic [          6:0] rsp_in_src;
  logic [          2:0] rsp_in_state;
  logic                 rsp_in_data;
  logic                 rsp_in_dirty;
  logic                 dat_in_valid;
  logic                 dat_in_kind;
  logic [          7:0] dat_in_txn;
  logic [       LW-1:0] dat_in_line;
  logic [          6:0] dat_in_src;
  logic [          2:0] dat_in_state;
  logic                 dat_in_beat;
  logic [        255:0] dat_in_data;
  logic                 snp_out_valid;
  logic                 snp_out_ready;
  logic                 snp_out_op;
  logic [          7:0] snp_out_txn;
  logic [       LW-1:0] snp_out_line;
  logic [          6:0] snp_out_dst;
  logic                 rsp_out_valid;
  logic                 rsp_out_ready;
  logic                 rsp_out_op;
  logic [          5:0] rsp_out_txn;
  logic [       LW-1:0] rsp_out_line;
  logic [          2:0] rsp_out_state;
  logic [          6:0] rsp_out_dst;
  logic                 dat_out_valid;
  logic                 dat_out_ready;
  logic [          5:0] dat_out_txn;
  logic [       LW-1:0] dat_out_line;
  logic [          2:0] dat_out_state;
  logic                 dat_out_beat;
  logic [          6:0] dat_out_dst;
  logic [        255:0] dat_out_data;
  logic [          8:0] trk_err_vec;
  logic [       LW-1:0] trk_err_line;
  logic [          6:0] trk_err_node;
  logic [          6:0] trk_count;
  logic [          4:0] binv_count;
  logic                 m_axi_arvalid;
  logic                 m_axi_arready;
  logic [          6:0] m_axi_arid;
  logic [      PAW-1:0] m_axi_araddr;
  logic [          7:0] m_axi_arlen;
  logic [          2:0] m_axi_arsize;
  logic [          1:0] m_axi_arburst;
  logic                 m_axi_rvalid;
  logic                 m_axi_rready;
  logic [          6:0] m_axi_rid;
  logic [        255:0] m_axi_rdata;
  logic [          1:0] m_axi_rresp;
  logic                 m_axi_rlast;
  logic                 m_axi_awvalid;
  logic                 m_axi_awready;
  logic [          6:0] m_axi_awid;
  logic [      PAW-1:0] m_axi_awaddr;
  logic [          7:0] m_axi_awlen;
  logic [          2:0] m_axi_awsize;
  logic [          1:0] m_axi_awburst;
  logic                 m_axi_wvalid;
  logic                 m_axi_wready;
  logic [        255:0] m_axi_wdata;
  logic [         31:0] m_axi_wstrb;
  logic                 m_axi_wlast;
  logic                 m_axi_bvalid;
  logic                 m_axi_bready;
  logic [          6:0] m_axi_bid;
  logic [          1:0] m_axi_bresp;

  jl2_hn_tracker #(
      .NCACHES    (NC),
      .TRACKERS   (TRK),
      .BINV       (BV),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .PADDR_WIDTH(PAW)
  ) u_dut (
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
  // Model of the entries
  // ==========================================================================
  typedef struct {
    bit                live;
    int                kind;
    logic [LW-1:0]     line;
    int                src;
    int                txn;
    bit [NC-1:0]       list;
    bit                snp_op;
    bit                mem_rd;
    bit                nodata;
    logic [2:0]        state;
    logic [2:0]        state_dirty;
    bit                owner_upd;
    int                owner;
    bit                retain;
    int                data_cache;
    int                owner_answer;
    logic [2:0]        wb_state;
    int                alloc_cycle;
    int                last_in;
    // snoops
    bit [NC-1:0]       snooped;
    bit [NC-1:0]       answered;
    bit [NC-1:0]       said_data;
    int                lock;
    bit                data_exp;
    bit                dirty;
    bit [1:0]          sbeats;
    logic [1:0][255:0] sdata;
    int                answers_cycle;
    // memory read
    bit                rd_trigger;
    int                rd_due;
    bit                ar_seen;
    bit [1:0]          rbeats;
    bit                rerr;
    logic [1:0][255:0] rdata;
    // answers to the requester
    bit [1:0]          gsent;
    bit                granted;
    bit                ack;
    int                ready_cycle;
    // Writeback data and memory write
    bit [1:0]          wbeats;
    bit                w_any_i;
    bit                w_any_o;
    logic [1:0][255:0] wdata;
    bit                aw_seen;
    bit                b_got;
    // update passes
    int                upd_count;
    logic [1:0][7:0]   upd_node;
    bit [1:0]          upd_clear;
    bit [1:0]          upd_remove;
    bit [1:0]          upd_issued;
    int                upd_open;
  } entry_t;

  entry_t ent             [ENT];
  entry_t pend            [ENT];
  bit     pend_valid      [ENT];
  int     cycle = 0;
  int     seed = 1;
  int     allocs_done = 0;

  function automatic int hid_of(int e);
    return (e < TRK) ? e : (64 + e - TRK);
  endfunction

  function automatic int entry_of(int hid);
    if (hid < 64) return (hid < TRK) ? hid : -1;
    if ((hid - 64) < BV) return TRK + hid - 64;
    return -1;
  endfunction

  bit trace = 0;

  // A window of the test allocates a tracker and an entry every cycle with
  // quick answers, so more entries finish than can be freed and the free
  // pick is loaded.
  function automatic bit burst();
    return allocs_done >= ALLOCS / 3 && allocs_done < ALLOCS / 3 + 900;
  endfunction

  function automatic int lag(int hi);
    return burst() ? delay(1, 3) : delay(1, hi);
  endfunction

  function automatic void note(string msg);
    if (trace) $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void fail(string msg);
    $display("[%0d] FAIL: %s", cycle, msg);
    $fatal(1, "jl2_hn_tracker_tb: %s", msg);
  endfunction

  function automatic bit is_grant(int e);
    return ent[e].kind == K_GRANT || ent[e].kind == K_BAD_GRANT;
  endfunction

  function automatic bit is_upgrade(int e);
    return ent[e].kind == K_UPGRADE || ent[e].kind == K_BAD_UPGRADE;
  endfunction

  function automatic bit is_wb(int e);
    return ent[e].kind == K_WB_KEEP || ent[e].kind == K_WB_DROP;
  endfunction

  function automatic bit answers_in(int e);
    return ent[e].answered == ent[e].list;
  endfunction

  // Memory read: at once, or once the owner has answered without data
  function automatic bit mem_expected(int e);
    return ent[e].kind == K_GRANT && ent[e].rd_trigger;
  endfunction

  function automatic bit mem_done(int e);
    return !mem_expected(e) || ent[e].rbeats == 2'b11;
  endfunction

  function automatic bit grant_ready(int e);
    if (ent[e].kind == K_BAD_GRANT) return 1;
    if (ent[e].kind != K_GRANT) return 0;
    if (!answers_in(e)) return 0;
    if (ent[e].data_exp) return ent[e].sbeats == 2'b11;
    return mem_expected(e) && ent[e].rbeats == 2'b11;
  endfunction

  function automatic logic [2:0] grant_state(int e);
    if (ent[e].kind == K_BAD_GRANT || ent[e].kind == K_BAD_UPGRADE) return ST_I;
    if (!ent[e].data_exp && ent[e].rerr) return ST_I;
    return ent[e].dirty ? ent[e].state_dirty : ent[e].state;
  endfunction

  function automatic bit wr_expected(int e);
    if (ent[e].kind == K_WB_KEEP) return ent[e].wbeats == 2'b11 && !ent[e].w_any_i;
    if (ent[e].kind == K_BINV) return ent[e].data_exp && ent[e].sbeats == 2'b11;
    return 0;
  endfunction

  function automatic bit upd_all_done(int e);
    for (int i = 0; i < ent[e].upd_count; i++) if (!ent[e].upd_issued[i]) return 0;
    return ent[e].upd_open == 0;
  endfunction

  // Every answer, beat and memory response is in
  function automatic bit complete(int e);
    if (!ent[e].live) return 0;
    if (ent[e].snooped != ent[e].list || !answers_in(e)) return 0;
    if (ent[e].data_exp && ent[e].sbeats != 2'b11) return 0;
    if (!mem_done(e)) return 0;
    if (wr_expected(e) && !ent[e].b_got) return 0;
    if (!upd_all_done(e)) return 0;
    if (is_grant(e) || is_upgrade(e)) return ent[e].ack;
    if (is_wb(e)) return ent[e].wbeats == 2'b11;
    return 1;
  endfunction

  function automatic void add_update(int e, int node, bit clear, bit remove);
    int n = ent[e].upd_count;
    if (n >= 2) fail($sformatf("entry %0d needs a third update pass", e));
    ent[e].upd_node[n]   = 8'(node);
    ent[e].upd_clear[n]  = clear;
    ent[e].upd_remove[n] = remove;
    ent[e].upd_issued[n] = 0;
    ent[e].upd_count     = n + 1;
  endfunction

  // ==========================================================================
  // Mesh messages toward the home
  // ==========================================================================
  typedef struct {
    int            at;
    bit            op;
    logic [7:0]    txn;
    logic [LW-1:0] line;
    logic [6:0]    src;
    logic [2:0]    state;
    bit            data;
    bit            dirty;
  } rsp_msg_t;

  typedef struct {
    int            at;
    bit            kind;
    logic [7:0]    txn;
    logic [LW-1:0] line;
    logic [6:0]    src;
    logic [2:0]    state;
    bit            beat;
    logic [255:0]  data;
  } dat_msg_t;

  rsp_msg_t rsp_q[$];
  dat_msg_t dat_q[$];

  function automatic logic [255:0] rand_beat();
    logic [255:0] v;
    for (int i = 0; i < 8; i++) v[i*32+:32] = $urandom;
    return v;
  endfunction

  function automatic int delay(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic void send_rsp(int at, bit op, int txn, logic [LW-1:0] line, int src,
                                   logic [2:0] state, bit data, bit dirty);
    rsp_msg_t m;
    m.at = at;
    m.op = op;
    m.txn = 8'(txn);
    m.line = line;
    m.src = 7'(src);
    m.state = state;
    m.data = data;
    m.dirty = dirty;
    rsp_q.push_back(m);
  endfunction

  function automatic void send_dat(int at, bit kind, int txn, logic [LW-1:0] line, int src,
                                   logic [2:0] state, bit beat, logic [255:0] data);
    dat_msg_t m;
    m.at = at;
    m.kind = kind;
    m.txn = 8'(txn);
    m.line = line;
    m.src = 7'(src);
    m.state = state;
    m.beat = beat;
    m.data = data;
    dat_q.push_back(m);
  endfunction

  // A snooped cache answers, with its data beats before or after the SnpResp
  function automatic void cache_answer(int e, int c);
    int           id = hid_of(e);
    logic [  2:0] st = ST_I;
    bit           data = 0;
    logic [255:0] b0 = rand_beat();
    logic [255:0] b1 = rand_beat();
    if (ent[e].snp_op == `JL2_HN_SNP_SHARED) begin
      case (ent[e].owner_answer)
        0: st = ST_S;
        1: st = ST_I;
        default: begin
          st   = ST_O;
          data = 1;
        end
      endcase
    end else begin
      data = (c == ent[e].data_cache);
    end
    send_rsp(cycle + lag(12), `JL2_HN_SRSP_SNPRESP, id, ent[e].line, c, st, data, data);
    if (data) begin
      send_dat(cycle + lag(14), `JL2_HN_SDAT_SNP, id, ent[e].line, c, ST_I, 0, b0);
      send_dat(cycle + lag(14), `JL2_HN_SDAT_SNP, id, ent[e].line, c, ST_I, 1, b1);
    end
  endfunction

  // ==========================================================================
  // Memory model
  // ==========================================================================
  typedef struct {
    int           at;
    int           id;
    bit           beat;
    logic [255:0] data;
    logic [1:0]   resp;
  } r_beat_t;

  r_beat_t          r_q               [    $];
  int               aw_list           [    $];
  int               w_list            [    $];
  bit               w_complete        [  ENT];
  int               b_q_at            [    $];
  int               b_q_id            [    $];
  logic    [   1:0] b_q_resp          [    $];
  int               w_beat_next = 0;
  bit               r_busy = 0;
  r_beat_t          r_cur;

  // ==========================================================================
  // Pipe side
  // ==========================================================================
  int               upd_done_q_at     [    $];
  int               upd_done_q_trk    [    $];
  logic    [LW-1:0] line_pool         [LINES];

  // ==========================================================================
  // Expected one-cycle-late outputs
  // ==========================================================================
  bit               err_exp_rsp = 0;
  bit               err_exp_dat = 0;
  bit               err_exp_rd = 0;
  bit               err_exp_wr = 0;
  logic    [LW-1:0] err_exp_line;
  logic    [   6:0] err_exp_node;
  bit               gnt_data_chk = 0;
  logic    [ 255:0] gnt_data_exp;
  bit               gnt_data_any = 0;

  // Statistics
  int               n_kind            [    7];
  int               n_snoops = 0;
  int               n_grants = 0;
  int               n_upg = 0;
  int               n_wback = 0;
  int               n_ar = 0;
  int               n_aw = 0;
  int               n_upd = 0;
  int               n_free = 0;
  int               n_stray = 0;
  int               n_err = 0;
  int               n_rd_err = 0;
  int               n_wr_err = 0;
  int               max_free_wait = 0;
  int               max_done = 0;

  function automatic bit line_in_use(logic [LW-1:0] line);
    for (int e = 0; e < ENT; e++) begin
      if (ent[e].live && ent[e].line == line) return 1;
      if (pend_valid[e] && pend[e].line == line) return 1;
    end
    return 0;
  endfunction

  function automatic int live_by_line(logic [LW-1:0] line);
    for (int e = 0; e < ENT; e++) if (ent[e].live && ent[e].line == line) return e;
    return -1;
  endfunction

  // ==========================================================================
  // Inbound messages of this cycle, judged from the rules
  // ==========================================================================
  function automatic void judge_rsp();
    int e;
    int c;
    bit hit = 0;
    if (!rsp_in_valid) return;
    c = int'(rsp_in_src);
    if (rsp_in_op == `JL2_HN_SRSP_SNPRESP) begin
      e = rsp_in_txn[7] ? -1 : entry_of(int'(rsp_in_txn[6:0]));
      if (e >= 0 && ent[e].live && ent[e].line == rsp_in_line && c < NC && ent[e].snooped[c] &&
          !ent[e].answered[c]) begin
        hit = 1;
        ent[e].answered[c] = 1;
        ent[e].last_in = cycle;
        if (rsp_in_data && (ent[e].lock < 0 || ent[e].lock == c)) begin
          ent[e].said_data[c] = 1;
          ent[e].data_exp = 1;
          ent[e].lock = c;
          ent[e].dirty = rsp_in_dirty;
        end
        if (ent[e].owner_upd && c == ent[e].owner) begin
          if (rsp_in_state == ST_S) add_update(e, c, 1, 0);
          if (rsp_in_state == ST_I) add_update(e, c, 1, 1);
        end
        if (answers_in(e)) ent[e].answers_cycle = cycle;
        // The owner field may name the requester, as the pipe does for a
        // ReadUnique, and the read then waits for every answer.
        if (ent[e].nodata && !ent[e].rd_trigger) begin
          if (c == ent[e].owner && !rsp_in_data) begin
            ent[e].rd_trigger = 1;
            ent[e].rd_due = cycle + 2;
          end else if (answers_in(e) && !ent[e].data_exp) begin
            ent[e].rd_trigger = 1;
            ent[e].rd_due = cycle + 3;
          end
        end
      end
    end else begin
      for (e = 0; e < ENT; e++) begin
        if (ent[e].live && (is_grant(
                e
            ) || is_upgrade(
                e
            )) && ent[e].granted && !ent[e].ack && ent[e].line == rsp_in_line && ent[e].src == c &&
                rsp_in_txn == 8'(ent[e].txn)) begin
          hit = 1;
          ent[e].ack = 1;
          ent[e].last_in = cycle;
          // A later copy of this CompAck is a stray
          if ($urandom_range(9) == 0) begin
            send_rsp(cycle + delay(1, 30), `JL2_HN_SRSP_COMPACK, ent[e].txn, ent[e].line, c, ST_I,
                     0, 0);
            n_stray++;
          end
          break;
        end
      end
    end
    note($sformatf(
         "rsp in op %0d txn %h line %h src %0d state %0d data %0d: %s",
         rsp_in_op,
         rsp_in_txn,
         rsp_in_line,
         rsp_in_src,
         rsp_in_state,
         rsp_in_data,
         hit ? "taken" : "dropped"
         ));
    if (!hit) begin
      err_exp_rsp  = 1;
      err_exp_line = rsp_in_line;
      err_exp_node = rsp_in_src;
    end
  endfunction

  function automatic void judge_dat();
    int e;
    int c;
    int b;
    bit hit = 0;
    if (!dat_in_valid) return;
    c = int'(dat_in_src);
    b = int'(dat_in_beat);
    if (dat_in_kind == `JL2_HN_SDAT_SNP) begin
      e = dat_in_txn[7] ? -1 : entry_of(int'(dat_in_txn[6:0]));
      if (e >= 0 && ent[e].live && ent[e].line == dat_in_line && c < NC && ent[e].snooped[c] &&
          !ent[e].sbeats[b] &&
          ((!ent[e].answered[c] && (ent[e].lock < 0 || ent[e].lock == c)) ||
           (ent[e].answered[c] && ent[e].said_data[c]))) begin
        hit = 1;
        ent[e].lock = c;
        ent[e].sbeats[b] = 1;
        ent[e].sdata[b] = dat_in_data;
        ent[e].last_in = cycle;
      end
    end else begin
      for (e = 0; e < ENT; e++) begin
        if (ent[e].live && is_wb(
                e
            ) && ent[e].granted && ent[e].line == dat_in_line && ent[e].src == c &&
                dat_in_txn == 8'(ent[e].txn) && !ent[e].wbeats[b]) begin
          hit = 1;
          ent[e].wbeats[b] = 1;
          ent[e].wdata[b] = dat_in_data;
          if (dat_in_state == ST_I) ent[e].w_any_i = 1;
          if (dat_in_state == ST_O) ent[e].w_any_o = 1;
          ent[e].last_in = cycle;
          if (ent[e].wbeats == 2'b11 && ent[e].kind == K_WB_KEEP && ent[e].retain &&
              ent[e].w_any_o && !ent[e].w_any_i)
            add_update(e, ent[e].src, 1, 0);
          break;
        end
      end
    end
    note($sformatf(
         "dat in kind %0d txn %h line %h src %0d beat %0d state %0d: %s",
         dat_in_kind,
         dat_in_txn,
         dat_in_line,
         dat_in_src,
         dat_in_beat,
         dat_in_state,
         hit ? "taken" : "dropped"
         ));
    if (!hit && !err_exp_rsp) begin
      err_exp_line = dat_in_line;
      err_exp_node = dat_in_src;
    end
    if (!hit) err_exp_dat = 1;
  endfunction

  // ==========================================================================
  // Main loop
  // ==========================================================================
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    for (int i = 0; i < LINES; i++) line_pool[i] = LW'($urandom);
    for (int e = 0; e < ENT; e++) begin
      ent[e] = '{default: 0};
      ent[e].lock = -1;
    end
    alloc_valid = 0;
    binv_alloc_valid = 0;
    rsp_in_valid = 0;
    dat_in_valid = 0;
    upd_done_valid = 0;
    m_axi_rvalid = 0;
    m_axi_bvalid = 0;
    m_axi_arready = 0;
    m_axi_awready = 0;
    m_axi_wready = 0;
    snp_out_ready = 0;
    rsp_out_ready = 0;
    dat_out_ready = 0;
    upd_ready = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      step();
    end
  end

  task automatic step();
    int e;
    int c;

    // ------------------------------------------------------------------------
    // Registered outputs of the previous cycle
    // ------------------------------------------------------------------------
    if (trk_err_vec[`JL2_HN_ERR_RSP_NOMATCH-1] != err_exp_rsp)
      fail($sformatf("RSP_NOMATCH %0b, expected %0b", trk_err_vec[2], err_exp_rsp));
    if (trk_err_vec[`JL2_HN_ERR_DAT_NOMATCH-1] != err_exp_dat)
      fail($sformatf("DAT_NOMATCH %0b, expected %0b", trk_err_vec[3], err_exp_dat));
    if (trk_err_vec[`JL2_HN_ERR_MEM_RD-1] != err_exp_rd)
      fail($sformatf("MEM_RD %0b, expected %0b", trk_err_vec[7], err_exp_rd));
    if (trk_err_vec[`JL2_HN_ERR_MEM_WR-1] != err_exp_wr)
      fail($sformatf("MEM_WR %0b, expected %0b", trk_err_vec[8], err_exp_wr));
    if ((trk_err_vec & ~9'h18c) != 0) fail("error bit of another unit");
    if ((err_exp_rsp || err_exp_dat || err_exp_rd || err_exp_wr) &&
        (trk_err_line != err_exp_line || trk_err_node != err_exp_node))
      fail($sformatf(
           "error line %h node %0d, expected %h node %0d",
           trk_err_line,
           trk_err_node,
           err_exp_line,
           err_exp_node
           ));
    if (trk_err_vec != 0) n_err++;
    err_exp_rsp = 0;
    err_exp_dat = 0;
    err_exp_rd  = 0;
    err_exp_wr  = 0;

    if (gnt_data_chk && gnt_data_any && dat_out_data !== gnt_data_exp)
      fail($sformatf("grant data %h, expected %h", dat_out_data, gnt_data_exp));
    gnt_data_chk = 0;

    // ------------------------------------------------------------------------
    // Free broadcast, before the inputs of this cycle
    // ------------------------------------------------------------------------
    if (free_valid) begin
      e = entry_of(int'(free_hid));
      if (e < 0 || !ent[e].live) fail($sformatf("free of handle %0h that is not live", free_hid));
      if (!complete(e)) fail($sformatf("entry %0d freed while it awaits input", e));
      if (ent[e].last_in > cycle - 2)
        fail($sformatf("entry %0d freed in the cycle of its last input", e));
      if (cycle - ent[e].last_in > FREE_BOUND)
        fail($sformatf(
             "entry %0d freed %0d cycles after its last input, bound %0d",
             e,
             cycle - ent[e].last_in,
             FREE_BOUND
             ));
      if (cycle - ent[e].last_in > max_free_wait) max_free_wait = cycle - ent[e].last_in;
      ent[e].live = 0;
      n_free++;
      note($sformatf("free entry %0d", e));
    end
    begin
      int n_done = 0;
      for (e = 0; e < ENT; e++) begin
        if (complete(e)) n_done++;
        if (complete(e) && cycle - ent[e].last_in > FREE_BOUND)
          fail($sformatf("entry %0d not freed %0d cycles after its last input", e, FREE_BOUND));
      end
      if (n_done > max_done) max_done = n_done;
    end

    // ------------------------------------------------------------------------
    // Live entries and counts
    // ------------------------------------------------------------------------
    begin
      int nt = 0;
      int nb = 0;
      for (e = 0; e < ENT; e++) begin
        bit b = (e < TRK) ? trk_busy[e] : binv_busy[e-TRK];
        logic [LW-1:0] l = (e < TRK) ? trk_line[e*LW+:LW] : binv_line[(e-TRK)*LW+:LW];
        if (b != ent[e].live) fail($sformatf("entry %0d busy %0b, model %0b", e, b, ent[e].live));
        if (b && l != ent[e].line)
          fail($sformatf("entry %0d line %h, model %h", e, l, ent[e].line));
        if (ent[e].live) begin
          if (e < TRK) nt++;
          else nb++;
        end
      end
      if (int'(trk_count) != nt || int'(binv_count) != nb)
        fail($sformatf("counts %0d/%0d, model %0d/%0d", trk_count, binv_count, nt, nb));
    end

    // ------------------------------------------------------------------------
    // Inputs of this cycle
    // ------------------------------------------------------------------------
    judge_rsp();
    judge_dat();

    if (m_axi_rvalid && !m_axi_rready && !dat_in_valid) fail("R held off without an inbound beat");
    if (m_axi_rvalid && m_axi_rready) begin
      e = entry_of(int'(m_axi_rid));
      if (e < 0 || !ent[e].live || !ent[e].ar_seen) fail("R beat for no open read");
      note($sformatf("R entry %0d beat %0d resp %0d", e, m_axi_rlast, m_axi_rresp));
      ent[e].rbeats[m_axi_rlast] = 1;
      ent[e].rdata[m_axi_rlast] = m_axi_rdata;
      ent[e].last_in = cycle;
      if (m_axi_rresp[1]) begin
        err_exp_rd = 1;
        if (!err_exp_rsp && !err_exp_dat) begin
          err_exp_line = ent[e].line;
          err_exp_node = 7'(ent[e].src);
        end
        if (!ent[e].rerr && ent[e].kind == K_GRANT) begin
          add_update(e, ent[e].src, ent[e].state != ST_S, 1);
        end
        ent[e].rerr = 1;
      end
      r_busy = 0;
    end

    if (m_axi_bvalid) begin
      if (!m_axi_bready) fail("BREADY low");
      e = entry_of(int'(m_axi_bid));
      if (e < 0 || !ent[e].live || !ent[e].aw_seen || ent[e].b_got) fail("B for no open write");
      ent[e].b_got = 1;
      note($sformatf("B entry %0d resp %0d", e, m_axi_bresp));
      ent[e].last_in = cycle;
      if (m_axi_bresp[1]) begin
        err_exp_wr = 1;
        if (!err_exp_rsp && !err_exp_dat && !err_exp_rd) begin
          err_exp_line = ent[e].line;
          err_exp_node = 7'(ent[e].src);
        end
      end
    end

    if (upd_done_valid) begin
      e = int'(upd_done_trk);
      if (ent[e].upd_open == 0) fail("upd_done without an open pass");
      ent[e].upd_open--;
      ent[e].last_in = cycle;
    end

    // ------------------------------------------------------------------------
    // Work left undone by the DUT
    // ------------------------------------------------------------------------
    begin
      bit want_snp = 0;
      bit want_gnt = 0;
      bit want_rsp = 0;
      bit want_ar = 0;
      for (e = 0; e < ENT; e++) begin
        if (!ent[e].live) continue;
        if (ent[e].snooped != ent[e].list && ent[e].alloc_cycle <= cycle - 2) want_snp = 1;
        if (is_grant(
                e
            ) && ent[e].gsent != 2'b11 && ent[e].ready_cycle >= 0 &&
                ent[e].ready_cycle <= cycle - 1)
          want_gnt = 1;
        if ((is_upgrade(
                e
            ) || is_wb(
                e
            )) && !ent[e].granted && ent[e].ready_cycle >= 0 && ent[e].ready_cycle <= cycle - 1)
          want_rsp = 1;
        if (mem_expected(e) && !ent[e].ar_seen && ent[e].rd_due <= cycle) want_ar = 1;
      end
      if (want_snp && !snp_out_valid) fail("snoop waiting while the snoop link is idle");
      if (want_gnt && !dat_out_valid) fail("grant data ready while the data link is idle");
      if (want_rsp && !rsp_out_valid) fail("WbAck or UpgradeGrant ready while idle");
      if (want_ar && !m_axi_arvalid) fail("memory read ready while AR is idle");
    end

    // ------------------------------------------------------------------------
    // Outputs of this cycle
    // ------------------------------------------------------------------------
    if (snp_out_valid && snp_out_ready) begin
      e = snp_out_txn[7] ? -1 : entry_of(int'(snp_out_txn[6:0]));
      c = int'(snp_out_dst);
      if (e < 0 || !ent[e].live) fail($sformatf("snoop with ID %0h of no live entry", snp_out_txn));
      if (c >= NC || !ent[e].list[c] || ent[e].snooped[c])
        fail($sformatf(
             "entry %0d snoops cache %0d, list %b, sent %b", e, c, ent[e].list, ent[e].snooped));
      if (snp_out_op != ent[e].snp_op || snp_out_line != ent[e].line)
        fail($sformatf("entry %0d snoop op or line wrong", e));
      ent[e].snooped[c] = 1;
      n_snoops++;
      note($sformatf("snoop entry %0d cache %0d", e, c));
      cache_answer(e, c);
    end

    if (rsp_out_valid && rsp_out_ready) begin
      e = live_by_line(rsp_out_line);
      if (e < 0) fail("WbAck or UpgradeGrant for no live line");
      if (ent[e].granted || int'(rsp_out_dst) != ent[e].src || int'(rsp_out_txn) != ent[e].txn)
        fail($sformatf("entry %0d answer repeated or misaddressed", e));
      note($sformatf("rsp out entry %0d op %0d state %0d", e, rsp_out_op, rsp_out_state));
      if (is_wb(e)) begin
        if (rsp_out_op != `JL2_HN_MRSP_WBACK) fail("Writeback answered without WbAck");
        ent[e].granted = 1;
        n_wback++;
        for (int b = 0; b < 2; b++) begin
          logic [2:0] st = ent[e].wb_state;
          send_dat(cycle + lag(12), `JL2_HN_SDAT_WB, ent[e].txn, ent[e].line, ent[e].src, st, b[0],
                   rand_beat());
        end
      end else if (is_upgrade(e)) begin
        if (rsp_out_op != `JL2_HN_MRSP_UPGGRANT) fail("Upgrade answered without UpgradeGrant");
        if (!answers_in(e) || ent[e].ready_cycle < 0 || ent[e].ready_cycle > cycle - 1)
          fail($sformatf("entry %0d UpgradeGrant before the answers", e));
        if (rsp_out_state != grant_state(e))
          fail($sformatf(
               "entry %0d UpgradeGrant state %0d, expected %0d", e, rsp_out_state, grant_state(e)));
        ent[e].granted = 1;
        n_upg++;
        send_rsp(cycle + lag(10), `JL2_HN_SRSP_COMPACK, ent[e].txn, ent[e].line, ent[e].src, ST_I,
                 0, 0);
      end else
        fail($sformatf("entry %0d of kind %0d answered on the response link", e, ent[e].kind));
    end

    if (dat_out_valid && dat_out_ready) begin
      int b = int'(dat_out_beat);
      e = live_by_line(dat_out_line);
      if (e < 0 || !is_grant(e)) fail("grant data for no live grant");
      if (!grant_ready(e) || ent[e].ready_cycle < 0 || ent[e].ready_cycle > cycle - 1)
        fail($sformatf("entry %0d grant data before its answers and beats", e));
      if (ent[e].gsent[b] || int'(dat_out_dst) != ent[e].src || int'(dat_out_txn) != ent[e].txn)
        fail($sformatf("entry %0d grant beat repeated or misaddressed", e));
      if (dat_out_state != grant_state(e))
        fail($sformatf("entry %0d grant state %0d, expected %0d", e, dat_out_state, grant_state(e)
             ));
      ent[e].gsent[b] = 1;
      note($sformatf("grant entry %0d beat %0d state %0d", e, b, dat_out_state));
      gnt_data_chk = 1;
      gnt_data_any = ent[e].kind != K_BAD_GRANT;
      gnt_data_exp = ent[e].data_exp ? ent[e].sdata[b] : ent[e].rdata[b];
      if (ent[e].gsent == 2'b11) begin
        ent[e].granted = 1;
        n_grants++;
        send_rsp(cycle + delay(1, 10), `JL2_HN_SRSP_COMPACK, ent[e].txn, ent[e].line, ent[e].src,
                 ST_I, 0, 0);
      end
    end

    if (m_axi_arvalid && m_axi_arready) begin
      e = entry_of(int'(m_axi_arid));
      if (e < 0 || !ent[e].live || ent[e].ar_seen || !mem_expected(e))
        fail($sformatf("AR with ID %0h not expected", m_axi_arid));
      if (m_axi_araddr != {ent[e].line, 6'b0} || m_axi_arlen != 8'd1 || m_axi_arsize != 3'd5 ||
          m_axi_arburst != 2'b01)
        fail("AR payload");
      ent[e].ar_seen = 1;
      n_ar++;
      note($sformatf("AR entry %0d", e));
      begin
        r_beat_t r;
        logic [1:0] resp = ($urandom_range(
            15
        ) == 0) ? (($urandom_range(
            1
        ) == 0) ? 2'b10 : 2'b11) : 2'b00;
        r.at   = cycle + delay(2, 24);
        r.id   = int'(m_axi_arid);
        r.beat = 0;
        r.data = rand_beat();
        r.resp = resp;
        r_q.push_back(r);
        r.beat = 1;
        r.data = rand_beat();
        r.resp = ($urandom_range(1) == 0) ? resp : 2'b00;
        r_q.push_back(r);
      end
    end

    if (m_axi_awvalid && m_axi_awready) begin
      e = entry_of(int'(m_axi_awid));
      if (e < 0 || !ent[e].live || ent[e].aw_seen || !wr_expected(e))
        fail($sformatf("AW with ID %0h not expected", m_axi_awid));
      if (m_axi_awaddr != {ent[e].line, 6'b0} || m_axi_awlen != 8'd1 || m_axi_awsize != 3'd5 ||
          m_axi_awburst != 2'b01)
        fail("AW payload");
      ent[e].aw_seen = 1;
      aw_list.push_back(e);
      n_aw++;
      write_response(e);
    end

    // W bursts follow the AW order, and one may lead its AW
    if (m_axi_wvalid && m_axi_wready) begin
      logic [255:0] exp_data;
      if (w_list.size() < aw_list.size()) e = aw_list[w_list.size()];
      else if (m_axi_awvalid && w_list.size() == aw_list.size()) e = entry_of(int'(m_axi_awid));
      else e = -1;
      if (e < 0 || !ent[e].live || !wr_expected(e)) fail("W beat of no expected write");
      exp_data = (ent[e].kind == K_BINV) ? ent[e].sdata[w_beat_next] : ent[e].wdata[w_beat_next];
      if (m_axi_wdata != exp_data || m_axi_wstrb != '1 || m_axi_wlast != (w_beat_next == 1))
        fail($sformatf("entry %0d W beat %0d data or strobe", e, w_beat_next));
      if (w_beat_next == 1) begin
        w_list.push_back(e);
        w_beat_next   = 0;
        w_complete[e] = 1;
        write_response(e);
      end else w_beat_next = 1;
    end

    if (upd_valid && upd_ready) begin
      bit found = 0;
      e = int'(upd_trk);
      if (!ent[e].live || upd_line != ent[e].line) fail("update pass for no live tracker");
      // Passes go in the order of their causes, so the owner's comes first
      for (int i = 0; i < ent[e].upd_count; i++) begin
        if (!ent[e].upd_issued[i]) begin
          found = int'(upd_node) == int'(ent[e].upd_node[i]) &&
              upd_clear_owner == ent[e].upd_clear[i] && upd_remove == ent[e].upd_remove[i];
          ent[e].upd_issued[i] = found;
          break;
        end
      end
      if (!found)
        fail($sformatf(
             "entry %0d update pass node %0d clear %0b remove %0b not expected",
             e,
             upd_node,
             upd_clear_owner,
             upd_remove
             ));
      ent[e].upd_open++;
      n_upd++;
      note(
          $sformatf(
          "update entry %0d node %0d clear %0d remove %0d", e, upd_node, upd_clear_owner, upd_remove
          ));
      upd_done_q_at.push_back(cycle + delay(1, 8));
      upd_done_q_trk.push_back(e);
    end

    // ------------------------------------------------------------------------
    // Readiness times for the idle checks
    // ------------------------------------------------------------------------
    for (e = 0; e < ENT; e++) begin
      if (!ent[e].live || ent[e].ready_cycle >= 0) continue;
      if ((is_grant(e) && grant_ready(e)) || (is_upgrade(e) && answers_in(e)))
        ent[e].ready_cycle = cycle;
      if (is_wb(e)) ent[e].ready_cycle = ent[e].alloc_cycle;
    end

    // ------------------------------------------------------------------------
    // Drives of the next cycle
    // ------------------------------------------------------------------------
    activate();
    drive_alloc();
    drive_mesh();
    drive_memory();
    drive_pipe();

    cycle++;
    if (cycle > WATCHDOG) fail("watchdog");
    if (allocs_done >= ALLOCS && rsp_q.size() == 0 && dat_q.size() == 0) begin
      bit idle = 1;
      for (e = 0; e < ENT; e++) if (ent[e].live) idle = 0;
      if (idle) finish();
    end
  endtask

  // ==========================================================================
  // Allocation, as the pipe makes it
  // ==========================================================================
  function automatic int pick_line();
    for (int tries = 0; tries < 20; tries++) begin
      logic [LW-1:0] l = line_pool[$urandom_range(LINES-1)];
      if (!line_in_use(l)) return int'(l);
    end
    return -1;
  endfunction

  function automatic bit [NC-1:0] random_others(int src);
    bit [  63:0] r = {$urandom, $urandom};
    bit [NC-1:0] v = r[NC-1:0];
    if (src < NC) v[src] = 0;
    return v;
  endfunction

  // An allocation driven last cycle is loaded at the end of this one
  function automatic void activate();
    for (int e = 0; e < ENT; e++) begin
      if (!pend_valid[e]) continue;
      ent[e] = pend[e];
      ent[e].live = 1;
      ent[e].alloc_cycle = cycle;
      ent[e].last_in = cycle;
      ent[e].answers_cycle = cycle;
      ent[e].ready_cycle = -1;
      ent[e].rd_trigger = ent[e].mem_rd;
      ent[e].rd_due = cycle + 2;
      if (ent[e].kind == K_BAD_GRANT || is_wb(e) || (is_upgrade(e) && ent[e].list == 0))
        ent[e].ready_cycle = cycle;
      pend_valid[e] = 0;
      note($sformatf(
           "alloc entry %0d kind %0d line %h src %0d txn %0d list %b data %0d",
           e,
           ent[e].kind,
           ent[e].line,
           ent[e].src,
           ent[e].txn,
           ent[e].list,
           ent[e].data_cache
           ));
    end
  endfunction

  function automatic void drive_alloc();
    int          e;
    int          t;
    int          l;
    int          kind;
    int          scen;
    bit [NC-1:0] list;
    alloc_valid      <= 0;
    binv_alloc_valid <= 0;
    if (allocs_done >= ALLOCS || (!burst() && $urandom_range(99) >= 45)) return;

    // tracker
    t = $urandom_range(TRK - 1);
    if (ent[t].live) return;
    l = pick_line();
    if (l < 0) return;
    e = t;
    ent[e] = '{default: 0};
    ent[e].line = LW'(l);
    ent[e].src = $urandom_range(NC - 1);
    ent[e].txn = $urandom_range(3);
    ent[e].lock = -1;
    ent[e].data_cache = -1;
    ent[e].owner = ent[e].src;
    ent[e].snp_op = `JL2_HN_SNP_INV;
    scen = burst() ? (($urandom_range(4) < 3) ? 7 : 9) : $urandom_range(9);
    case (scen)
      0: begin
        kind = K_GRANT;
        ent[e].mem_rd = 1;
        ent[e].state = ST_E;
        ent[e].state_dirty = ST_E;
      end
      1: begin
        kind = K_GRANT;
        ent[e].mem_rd = 1;
        ent[e].state = ST_S;
        ent[e].state_dirty = ST_S;
      end
      2: begin
        int o = $urandom_range(NC - 1);
        if (o == ent[e].src) o = (o + 1) % NC;
        kind = K_GRANT;
        ent[e].list = '0;
        ent[e].list[o] = 1;
        ent[e].snp_op = `JL2_HN_SNP_SHARED;
        ent[e].nodata = 1;
        ent[e].owner_upd = 1;
        ent[e].owner = o;
        ent[e].owner_answer = $urandom_range(2);
        ent[e].state = ST_S;
        ent[e].state_dirty = ST_S;
      end
      3: begin
        kind = K_GRANT;
        ent[e].list = random_others(ent[e].src);
        ent[e].mem_rd = 1;
        ent[e].state = ST_E;
        ent[e].state_dirty = ST_M;
      end
      4: begin
        int o = $urandom_range(NC - 1);
        if (o == ent[e].src) o = (o + 1) % NC;
        kind = K_GRANT;
        ent[e].list = random_others(ent[e].src);
        ent[e].list[o] = 1;
        ent[e].nodata = 1;
        ent[e].data_cache = ($urandom_range(9) < 6) ? o : -1;
        if ($urandom_range(1) == 0) ent[e].owner = o;
        ent[e].state = ST_E;
        ent[e].state_dirty = ST_M;
      end
      5: begin
        kind = K_UPGRADE;
        ent[e].list = random_others(ent[e].src);
        ent[e].state = ($urandom_range(1) == 0) ? ST_E : ST_M;
        ent[e].state_dirty = ST_M;
        if (ent[e].list != 0 && $urandom_range(1) == 0) begin
          int o;
          do o = $urandom_range(NC - 1); while (!ent[e].list[o]);
          ent[e].data_cache = o;
        end
      end
      6: begin
        kind = K_WB_KEEP;
        ent[e].retain = $urandom_range(1);
        case ($urandom_range(
            4
        ))
          0: ent[e].wb_state = ST_I;
          1, 2: ent[e].wb_state = ST_M;
          default: ent[e].wb_state = ST_O;
        endcase
      end
      7: begin
        kind = K_WB_DROP;
        ent[e].wb_state = ($urandom_range(1) == 0) ? ST_I : ST_M;
      end
      8: begin
        kind = K_BAD_GRANT;
        if ($urandom_range(1) == 0) ent[e].src = 64 + $urandom_range(63);
      end
      default: begin
        kind = K_BAD_UPGRADE;
        if ($urandom_range(1) == 0) ent[e].src = 64 + $urandom_range(63);
      end
    endcase
    ent[e].kind = kind;
    n_kind[kind]++;
    allocs_done++;
    pend[e] = ent[e];
    pend_valid[e] = 1;
    ent[e].live = 0;

    alloc_valid         <= 1;
    alloc_trk           <= TRK_W'(t);
    alloc_kind          <= 3'(kind);
    alloc_line          <= ent[e].line;
    alloc_src           <= 7'(ent[e].src);
    alloc_txn           <= 6'(ent[e].txn);
    alloc_snp_list      <= ent[e].list;
    alloc_snp_op        <= ent[e].snp_op;
    alloc_mem_rd        <= ent[e].mem_rd;
    alloc_mem_rd_nodata <= ent[e].nodata;
    alloc_state         <= ent[e].state;
    alloc_state_dirty   <= ent[e].state_dirty;
    alloc_owner_upd     <= ent[e].owner_upd;
    alloc_owner         <= NODE_W'(ent[e].owner);
    alloc_retain        <= ent[e].retain;
    alloc_way_valid     <= $urandom_range(1);
    alloc_set           <= SET_W'($urandom);
    alloc_way           <= WAY_W'($urandom);

    // back-invalidation in the same cycle
    if (burst() || $urandom_range(2) == 0) begin
      int b = $urandom_range(BV - 1);
      e = TRK + b;
      if (ent[e].live) return;
      l = pick_line();
      if (l < 0) return;
      ent[e] = '{default: 0};
      ent[e].kind = K_BINV;
      ent[e].line = LW'(l);
      ent[e].lock = -1;
      ent[e].data_cache = -1;
      ent[e].snp_op = `JL2_HN_SNP_INV;
      do begin
        bit [63:0] r = {$urandom, $urandom};
        list = r[NC-1:0];
      end while (list == 0);
      if (burst()) begin
        list = '0;
        list[$urandom_range(NC-1)] = 1'b1;
      end
      ent[e].list = list;
      if (!burst() && $urandom_range(1) == 0) begin
        int o;
        do o = $urandom_range(NC - 1); while (!list[o]);
        ent[e].data_cache = o;
      end
      n_kind[K_BINV]++;
      pend[e] = ent[e];
      pend_valid[e] = 1;
      binv_alloc_valid <= 1;
      binv_alloc_idx   <= BINV_W'(b);
      binv_alloc_line  <= ent[e].line;
      binv_alloc_list  <= list;
    end
  endfunction

  // ==========================================================================
  // Mesh drives, with strays when the links are quiet
  // ==========================================================================
  function automatic void drive_mesh();
    int idx = -1;
    rsp_in_valid  <= 0;
    dat_in_valid  <= 0;
    snp_out_ready <= burst() || ($urandom_range(9) < 8);
    rsp_out_ready <= burst() || ($urandom_range(9) < 8);
    dat_out_ready <= burst() || ($urandom_range(9) < 7);

    for (int i = 0; i < rsp_q.size(); i++) begin
      if (rsp_q[i].at <= cycle + 1) begin
        idx = i;
        break;
      end
    end
    if (idx >= 0 && (burst() || $urandom_range(9) < 8)) begin
      rsp_in_valid <= 1;
      rsp_in_op    <= rsp_q[idx].op;
      rsp_in_txn   <= rsp_q[idx].txn;
      rsp_in_line  <= rsp_q[idx].line;
      rsp_in_src   <= rsp_q[idx].src;
      rsp_in_state <= rsp_q[idx].state;
      rsp_in_data  <= rsp_q[idx].data;
      rsp_in_dirty <= rsp_q[idx].dirty;
      rsp_q.delete(idx);
    end else if ($urandom_range(39) == 0) begin
      stray_rsp();
    end

    idx = -1;
    for (int i = 0; i < dat_q.size(); i++) begin
      if (dat_q[i].at <= cycle + 1) begin
        idx = i;
        break;
      end
    end
    if (idx >= 0 && (burst() || $urandom_range(9) < 8)) begin
      dat_in_valid <= 1;
      dat_in_kind  <= dat_q[idx].kind;
      dat_in_txn   <= dat_q[idx].txn;
      dat_in_line  <= dat_q[idx].line;
      dat_in_src   <= dat_q[idx].src;
      dat_in_state <= dat_q[idx].state;
      dat_in_beat  <= dat_q[idx].beat;
      dat_in_data  <= dat_q[idx].data;
      dat_q.delete(idx);
    end else if ($urandom_range(39) == 0) begin
      stray_dat();
    end
  endfunction

  // Strays that no rule lets in: a SnpResp from a cache not yet snooped, and
  // a CompAck before its grant has left
  function automatic void stray_rsp();
    int e = $urandom_range(ENT - 1);
    int c = $urandom_range(NC - 1);
    n_stray++;
    if ($urandom_range(1) == 0 || !(is_grant(e) || is_upgrade(e)) || !ent[e].live) begin
      if (ent[e].snooped[c] && ent[e].live) c = NC + $urandom_range(20);
      rsp_in_valid <= 1;
      rsp_in_op    <= `JL2_HN_SRSP_SNPRESP;
      rsp_in_txn   <= 8'(hid_of(e));
      rsp_in_line  <= ent[e].line;
      rsp_in_src   <= 7'(c);
      rsp_in_state <= ST_I;
      rsp_in_data  <= 0;
      rsp_in_dirty <= 0;
    end else begin
      rsp_in_valid <= 1;
      rsp_in_op    <= `JL2_HN_SRSP_COMPACK;
      rsp_in_txn   <= 8'(ent[e].granted ? (ent[e].txn ^ 1) : ent[e].txn);
      rsp_in_line  <= ent[e].line;
      rsp_in_src   <= 7'(ent[e].src);
      rsp_in_state <= ST_I;
      rsp_in_data  <= 0;
      rsp_in_dirty <= 0;
    end
  endfunction

  // Strays of data: a repeated snoop beat, snoop data from an unsnooped cache
  // and Writeback data before its WbAck or from another cache
  function automatic void stray_dat();
    int e = $urandom_range(ENT - 1);
    int c = $urandom_range(NC - 1);
    int b = $urandom_range(1);
    n_stray++;
    dat_in_valid <= 1;
    dat_in_line  <= ent[e].line;
    dat_in_beat  <= b[0];
    dat_in_data  <= rand_beat();
    dat_in_state <= ST_M;
    if (is_wb(e) && ent[e].live) begin
      dat_in_kind <= `JL2_HN_SDAT_WB;
      dat_in_txn  <= 8'(ent[e].txn);
      dat_in_src  <= 7'(ent[e].granted ? ((ent[e].src + 1) % NC) : ent[e].src);
    end else begin
      dat_in_kind <= `JL2_HN_SDAT_SNP;
      dat_in_txn  <= 8'(hid_of(e));
      if (ent[e].live && ent[e].sbeats[b] && ent[e].lock >= 0) c = ent[e].lock;
      else if (ent[e].live && ent[e].snooped[c]) c = NC + $urandom_range(20);
      dat_in_src <= 7'(c);
    end
  endfunction

  // ==========================================================================
  // Memory drives
  // ==========================================================================
  function automatic void drive_memory();
    m_axi_arready <= ($urandom_range(3) != 0);
    m_axi_awready <= ($urandom_range(3) != 0);
    m_axi_wready  <= ($urandom_range(3) != 0);

    // An R beat stays on the channel until it is taken
    if (!r_busy) begin
      int idx = -1;
      for (int i = 0; i < r_q.size(); i++) begin
        bit first_of_id = 1;
        for (int k = 0; k < i; k++) if (r_q[k].id == r_q[i].id) first_of_id = 0;
        if (first_of_id && r_q[i].at <= cycle + 1 && (idx < 0 || $urandom_range(1) == 0)) idx = i;
      end
      if (idx >= 0) begin
        r_cur  = r_q[idx];
        r_busy = 1;
        r_q.delete(idx);
      end
    end
    m_axi_rvalid <= r_busy;
    m_axi_rid    <= 7'(r_cur.id);
    m_axi_rdata  <= r_cur.data;
    m_axi_rresp  <= r_cur.resp;
    m_axi_rlast  <= r_cur.beat;

    m_axi_bvalid <= 0;
    if (b_q_at.size() > 0 && b_q_at[0] <= cycle + 1) begin
      m_axi_bvalid <= 1;
      m_axi_bid    <= 7'(b_q_id[0]);
      m_axi_bresp  <= b_q_resp[0];
      void'(b_q_at.pop_front());
      void'(b_q_id.pop_front());
      void'(b_q_resp.pop_front());
    end
  endfunction

  // ==========================================================================
  // Pipe drives: update passes
  // ==========================================================================
  function automatic void drive_pipe();
    upd_ready      <= ($urandom_range(2) != 0);
    upd_done_valid <= 0;
    if (upd_done_q_at.size() > 0 && upd_done_q_at[0] <= cycle + 1) begin
      upd_done_valid <= 1;
      upd_done_trk   <= TRK_W'(upd_done_q_trk[0]);
      void'(upd_done_q_at.pop_front());
      void'(upd_done_q_trk.pop_front());
    end
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  // A write response follows both the AW and the last W beat of a burst
  function automatic void write_response(int e);
    if (!ent[e].aw_seen || !w_complete[e]) return;
    w_complete[e] = 0;
    b_q_at.push_back(cycle + delay(1, 10));
    b_q_id.push_back(hid_of(e));
    b_q_resp.push_back(($urandom_range(11) == 0) ? 2'b10 : 2'b00);
  endfunction

  function automatic void finish();
    if (n_snoops == 0 || n_grants == 0 || n_upg == 0 || n_wback == 0 || n_ar == 0 || n_aw == 0 ||
        n_upd == 0 || n_stray == 0 || n_err == 0 || n_free != ALLOCS + n_kind[K_BINV])
      fail("a part of the test did not run");
    $display("seed %0d: %0d cycles, %0d allocations (%0d back-invalidations)", seed, cycle,
             allocs_done, n_kind[K_BINV]);
    $display("  snoops %0d, grants %0d, UpgradeGrants %0d, WbAcks %0d, AR %0d, AW %0d", n_snoops,
             n_grants, n_upg, n_wback, n_ar, n_aw);
    $display("  update passes %0d, frees %0d, strays %0d, error cycles %0d", n_upd, n_free,
             n_stray, n_err);
    $display("  longest free wait %0d cycles, bound %0d, most entries waiting to free %0d",
             max_free_wait, FREE_BOUND, max_done);
    $display("PASS jl2_hn_tracker_tb");
    $finish;
  endfunction

endmodule
