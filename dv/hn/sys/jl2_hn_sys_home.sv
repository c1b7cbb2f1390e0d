// ============================================================================
// jl2_hn_sys_home.sv : RTL home node, mesh and memory for the system test
// ============================================================================
`include "jl2_defs.vh"

module jl2_hn_sys_home #(
    parameter int PADDR_WIDTH = 48,
    parameter int TRACKERS    = 16,
    parameter int BINV        = 4,
    // 1024 sets, twice the sets of a cache, so the lines of one cache set
    // spread over two snoop filter sets and the caches evict before the home
    // back-invalidates
    parameter int SF_ENTRIES  = 8192,
    parameter int SF_WAYS     = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  req_valid [jl2_tb_pkg::MAX_CACHES],
    input  jl2_tb_pkg::req_msg_t  req_msg   [jl2_tb_pkg::MAX_CACHES],
    output logic                  req_crd   [jl2_tb_pkg::MAX_CACHES],
    output logic                  snp_valid [jl2_tb_pkg::MAX_CACHES],
    output jl2_tb_pkg::snp_msg_t  snp_msg   [jl2_tb_pkg::MAX_CACHES],
    input  logic                  snp_crd   [jl2_tb_pkg::MAX_CACHES],
    input  logic                  crsp_valid[jl2_tb_pkg::MAX_CACHES],
    input  jl2_tb_pkg::crsp_msg_t crsp_msg  [jl2_tb_pkg::MAX_CACHES],
    output logic                  crsp_crd  [jl2_tb_pkg::MAX_CACHES],
    output logic                  hrsp_valid[jl2_tb_pkg::MAX_CACHES],
    output jl2_tb_pkg::hrsp_msg_t hrsp_msg  [jl2_tb_pkg::MAX_CACHES],
    input  logic                  hrsp_crd  [jl2_tb_pkg::MAX_CACHES],
    input  logic                  cdat_valid[jl2_tb_pkg::MAX_CACHES],
    input  jl2_tb_pkg::cdat_msg_t cdat_msg  [jl2_tb_pkg::MAX_CACHES],
    output logic                  cdat_crd  [jl2_tb_pkg::MAX_CACHES],
    output logic                  hdat_valid[jl2_tb_pkg::MAX_CACHES],
    output jl2_tb_pkg::hdat_msg_t hdat_msg  [jl2_tb_pkg::MAX_CACHES],
    input  logic                  hdat_crd  [jl2_tb_pkg::MAX_CACHES]
);
  import jl2_tb_pkg::*;

  localparam int NC = MAX_CACHES;
  localparam int LW = PADDR_WIDTH - 6;
  localparam bit [6:0] HOME_NODE = 7'd64;
  localparam int HOME_CREDITS = 15;

  bit trace;
  initial trace = $test$plusargs("TRACE");

  // Home traffic since time zero, for the figures of the tests
  int snoops_shared;
  int snoops_inv;
  int snoops_binv;
  int upgrade_grants;
  int grants_s;
  int grants_e;
  int grants_m;
  int wb_acks;

  function automatic int sf_sets();
    return SF_ENTRIES / SF_WAYS;
  endfunction

  function automatic int sf_ways();
    return SF_WAYS;
  endfunction

  // ==========================================================================
  // Home node ports
  // ==========================================================================
  logic                   s_req_valid;
  logic                   s_req_crd;
  logic [            2:0] s_req_op;
  logic [            5:0] s_req_txn;
  logic [         LW-1:0] s_req_line;
  logic [            6:0] s_req_src;
  logic                   s_req_retain;
  logic                   m_snp_valid;
  logic                   m_snp_crd;
  logic                   m_snp_op;
  logic [            7:0] m_snp_txn;
  logic [         LW-1:0] m_snp_line;
  logic [            6:0] m_snp_dst;
  logic                   s_rsp_valid;
  logic                   s_rsp_crd;
  logic                   s_rsp_op;
  logic [            7:0] s_rsp_txn;
  logic [         LW-1:0] s_rsp_line;
  logic [            6:0] s_rsp_src;
  logic [            2:0] s_rsp_state;
  logic                   s_rsp_data;
  logic                   s_rsp_dirty;
  logic                   m_rsp_valid;
  logic                   m_rsp_crd;
  logic                   m_rsp_op;
  logic [            5:0] m_rsp_txn;
  logic [         LW-1:0] m_rsp_line;
  logic [            2:0] m_rsp_state;
  logic [            6:0] m_rsp_dst;
  logic                   s_dat_valid;
  logic                   s_dat_crd;
  logic                   s_dat_kind;
  logic [            7:0] s_dat_txn;
  logic [         LW-1:0] s_dat_line;
  logic [            6:0] s_dat_src;
  logic [            2:0] s_dat_state;
  logic                   s_dat_beat;
  logic [          255:0] s_dat_data;
  logic                   m_dat_valid;
  logic                   m_dat_crd;
  logic [            5:0] m_dat_txn;
  logic [         LW-1:0] m_dat_line;
  logic [            2:0] m_dat_state;
  logic                   m_dat_beat;
  logic [          255:0] m_dat_data;
  logic [            6:0] m_dat_dst;
  logic                   arvalid;
  logic                   arready;
  logic [            6:0] arid;
  logic [PADDR_WIDTH-1:0] araddr;
  logic [            7:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic                   rvalid;
  logic                   rready;
  logic [            6:0] rid;
  logic [          255:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;
  logic                   awvalid;
  logic                   awready;
  logic [            6:0] awid;
  logic [PADDR_WIDTH-1:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic                   wvalid;
  logic                   wready;
  logic [          255:0] wdata;
  logic [           31:0] wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [            6:0] bid;
  logic [            1:0] bresp;
  logic [           31:0] apb_prdata;
  logic                   apb_pready;
  logic                   apb_pslverr;
  logic                   irq;

  jl2_hn_top #(
      .NCACHES    (NC),
      .TRACKERS   (TRACKERS),
      .BINV       (BINV),
      .REQ_DEPTH  (15),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .SLICE_BITS (0),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_hn (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_node_id  (HOME_NODE),
      .cfg_slice    (1'b0),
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
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (12'h0),
      .s_apb_pwdata (32'h0),
      .s_apb_prdata (apb_prdata),
      .s_apb_pready (apb_pready),
      .s_apb_pslverr(apb_pslverr),
      .irq          (irq)
  );

  // ==========================================================================
  // Mesh state
  // ==========================================================================
  // Inbound messages wait per cache, so each cache's request order is kept,
  // and are merged by round robin under the home's credits. Outbound
  // messages wait per destination under that cache's credits, and their
  // credit goes back to the home when they leave.
  req_msg_t  req_wait  [NC][$];
  crsp_msg_t crsp_wait [NC][$];
  cdat_msg_t cdat_wait [NC][$];
  snp_msg_t  snp_wait  [NC][$];
  hrsp_msg_t hrsp_wait [NC][$];
  hdat_msg_t hdat_wait [NC][$];
  int        req_due   [NC];
  int        crsp_due  [NC];
  int        cdat_due  [NC];
  int        snp_credit [NC];
  int        hrsp_credit[NC];
  int        hdat_credit[NC];
  int        home_req_credit;
  int        home_rsp_credit;
  int        home_dat_credit;
  int        home_snp_due;
  int        home_rsp_due;
  int        home_dat_due;
  int        req_turn;
  int        crsp_turn;
  int        cdat_turn;

  // Work open at the home as seen from its ports: grants until their
  // CompAck, Writebacks until both beats, EvictClean until delivered, and
  // snoops until their answer and data
  int        open_grants[line_t];
  int        open_wbs   [line_t];
  int        open_snoops;
  int        open_snoop_beats;

  // ==========================================================================
  // Memory
  // ==========================================================================
  typedef struct {
    bit [6:0] id;
    line_t    line;
    longint   due;
    int       beat;
  } axi_rd_t;

  typedef struct {
    bit [6:0] id;
    line_t    line;
  } axi_aw_t;

  typedef struct {
    bit [6:0] id;
    longint   due;
  } axi_b_t;

  axi_rd_t rd_wait[$];
  axi_aw_t aw_wait[$];
  beat_t   w_wait [$];
  axi_b_t  b_wait [$];

  function automatic bit stall();
    return cfg.noc_stall_pct > 0 && ($urandom % 100) < cfg.noc_stall_pct;
  endfunction

  function automatic bit hold();
    return cfg.crd_hold_pct > 0 && ($urandom % 100) < cfg.crd_hold_pct;
  endfunction

  function automatic longint mem_delay();
    if (cfg.home_random)
      return longint'(cfg.home_lat_min + $urandom % (cfg.home_lat_max - cfg.home_lat_min + 1));
    return longint'(cfg.home_latency);
  endfunction

  // Snoops of the held line to the held cache wait in the mesh
  function automatic bit snoop_held(int c, snp_msg_t m);
    return cfg.snp_hold && m.line == cfg.snp_hold_line &&
        (cfg.snp_hold_cache < 0 || cfg.snp_hold_cache == c);
  endfunction

  // First request of a cache that may enter the home, -1 for none. A held
  // Writeback stays in the mesh and so do the later requests of its line,
  // which keeps one cache's order per line.
  function automatic int next_request(int c);
    line_t held[$];
    foreach (req_wait[c][i]) begin
      bit blocked;
      blocked = 1'b0;
      foreach (held[h]) if (held[h] == req_wait[c][i].line) blocked = 1'b1;
      if (blocked) continue;
      if (cfg.home_hold_wb && req_wait[c][i].op == `JL2_REQ_WB) begin
        held.push_back(req_wait[c][i].line);
        continue;
      end
      return i;
    end
    return -1;
  endfunction

  function automatic line_t line_of(logic [LW-1:0] line);
    return line_t'(line);
  endfunction

  function automatic void log_evt(int c, chan_t ch, int op, int txn, line_t line, bit [2:0] state,
                                  bit flag);
    fab_evt_t e;
    if (trace)
      $display("[%0d] mesh c%0d %s op %0d txn %0d line 0x%0h state %0d flag %0d", cycle, c,
               ch.name(), op, txn, line, state, flag);
    if (!cfg.log_enable) return;
    e.cyc = cycle;
    e.cache = c;
    e.chan = ch;
    e.op = op;
    e.txn = txn;
    e.line = line;
    e.state = state;
    e.flag = flag;
    fab_log.push_back(e);
  endfunction

  function automatic void grant_closed(line_t line);
    if (!open_grants.exists(line)) return;
    open_grants[line]--;
    if (open_grants[line] <= 0) open_grants.delete(line);
  endfunction

  function automatic void wb_closed(line_t line);
    if (!open_wbs.exists(line)) return;
    open_wbs[line]--;
    if (open_wbs[line] <= 0) open_wbs.delete(line);
  endfunction

  // ==========================================================================
  // Clocked behaviour
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        req_wait[c].delete();
        crsp_wait[c].delete();
        cdat_wait[c].delete();
        snp_wait[c].delete();
        hrsp_wait[c].delete();
        hdat_wait[c].delete();
        req_due[c]     = (c < num_caches) ? cfg.req_credits : 0;
        crsp_due[c]    = (c < num_caches) ? cfg.rsp_credits : 0;
        cdat_due[c]    = (c < num_caches) ? cfg.dat_credits : 0;
        snp_credit[c]  = 0;
        hrsp_credit[c] = 0;
        hdat_credit[c] = 0;
        req_crd[c]    <= 1'b0;
        crsp_crd[c]   <= 1'b0;
        cdat_crd[c]   <= 1'b0;
        snp_valid[c]  <= 1'b0;
        hrsp_valid[c] <= 1'b0;
        hdat_valid[c] <= 1'b0;
        snp_msg[c]    <= '0;
        hrsp_msg[c]   <= '0;
        hdat_msg[c]   <= '0;
      end
      home_req_credit = 0;
      home_rsp_credit = 0;
      home_dat_credit = 0;
      home_snp_due = HOME_CREDITS;
      home_rsp_due = HOME_CREDITS;
      home_dat_due = HOME_CREDITS;
      req_turn = 0;
      crsp_turn = 0;
      cdat_turn = 0;
      open_grants.delete();
      open_wbs.delete();
      open_snoops = 0;
      open_snoop_beats = 0;
      rd_wait.delete();
      aw_wait.delete();
      w_wait.delete();
      b_wait.delete();
      s_req_valid <= 1'b0;
      s_rsp_valid <= 1'b0;
      s_dat_valid <= 1'b0;
      m_snp_crd   <= 1'b0;
      m_rsp_crd   <= 1'b0;
      m_dat_crd   <= 1'b0;
      arready     <= 1'b0;
      awready     <= 1'b0;
      wready      <= 1'b0;
      rvalid      <= 1'b0;
      bvalid      <= 1'b0;
    end else begin
      // ----------------------------------------------------------------------
      // Arrivals from the caches
      // ----------------------------------------------------------------------
      for (int c = 0; c < NC; c++) begin
        if (snp_crd[c]) snp_credit[c]++;
        if (hrsp_crd[c]) hrsp_credit[c]++;
        if (hdat_crd[c]) hdat_credit[c]++;
        if (req_valid[c]) begin
          req_wait[c].push_back(req_msg[c]);
          log_evt(c, CH_REQ, int'(req_msg[c].op), int'(req_msg[c].txn), req_msg[c].line, 3'd0,
                  req_msg[c].retain);
          if (req_msg[c].op == `JL2_REQ_WB) open_wbs[req_msg[c].line] += 2;
          else if (req_msg[c].op != `JL2_REQ_EVC) open_grants[req_msg[c].line]++;
        end
        if (crsp_valid[c]) begin
          crsp_wait[c].push_back(crsp_msg[c]);
          log_evt(c, CH_CRSP, int'(crsp_msg[c].op), int'(crsp_msg[c].txn), crsp_msg[c].line,
                  crsp_msg[c].state, crsp_msg[c].data);
          if (crsp_msg[c].op == `JL2_MRSP_COMPACK) grant_closed(crsp_msg[c].line);
          else begin
            open_snoops--;
            if (crsp_msg[c].data) open_snoop_beats += 2;
          end
        end
        if (cdat_valid[c]) begin
          cdat_wait[c].push_back(cdat_msg[c]);
          log_evt(c, CH_CDAT, int'(cdat_msg[c].kind), int'(cdat_msg[c].txn), cdat_msg[c].line,
                  cdat_msg[c].state, cdat_msg[c].beat);
          if (cdat_msg[c].kind == `JL2_MDAT_SNP) open_snoop_beats--;
          else wb_closed(cdat_msg[c].line);
        end
      end

      // ----------------------------------------------------------------------
      // Merge into the home
      // ----------------------------------------------------------------------
      if (s_req_crd) home_req_credit++;
      if (s_rsp_crd) home_rsp_credit++;
      if (s_dat_crd) home_dat_credit++;

      s_req_valid <= 1'b0;
      if (home_req_credit > 0 && !stall()) begin
        for (int k = 0; k < NC; k++) begin
          int c;
          int i;
          c = (req_turn + k) % NC;
          i = next_request(c);
          if (i >= 0) begin
            req_msg_t m;
            m = req_wait[c][i];
            req_wait[c].delete(i);
            home_req_credit--;
            req_due[c]++;
            req_turn = c + 1;
            s_req_valid  <= 1'b1;
            s_req_op     <= m.op;
            s_req_txn    <= m.txn;
            s_req_line   <= LW'(m.line);
            s_req_src    <= m.src;
            s_req_retain <= m.retain;
            break;
          end
        end
      end

      s_rsp_valid <= 1'b0;
      if (home_rsp_credit > 0) begin
        for (int k = 0; k < NC; k++) begin
          int c;
          c = (crsp_turn + k) % NC;
          if (crsp_wait[c].size() > 0) begin
            crsp_msg_t m;
            m = crsp_wait[c].pop_front();
            home_rsp_credit--;
            crsp_due[c]++;
            crsp_turn = c + 1;
            s_rsp_valid <= 1'b1;
            s_rsp_op    <= m.op;
            s_rsp_txn   <= m.txn;
            s_rsp_line  <= LW'(m.line);
            s_rsp_src   <= m.src;
            s_rsp_state <= m.state;
            s_rsp_data  <= m.data;
            s_rsp_dirty <= m.dirty;
            break;
          end
        end
      end

      s_dat_valid <= 1'b0;
      if (home_dat_credit > 0) begin
        for (int k = 0; k < NC; k++) begin
          int c;
          c = (cdat_turn + k) % NC;
          if (cdat_wait[c].size() > 0) begin
            cdat_msg_t m;
            m = cdat_wait[c].pop_front();
            home_dat_credit--;
            cdat_due[c]++;
            cdat_turn = c + 1;
            s_dat_valid <= 1'b1;
            s_dat_kind  <= m.kind;
            s_dat_txn   <= m.txn;
            s_dat_line  <= LW'(m.line);
            s_dat_src   <= m.src;
            s_dat_state <= m.state;
            s_dat_beat  <= m.beat;
            s_dat_data  <= m.data;
            break;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Home messages to the caches
      // ----------------------------------------------------------------------
      if (m_snp_valid) begin
        snp_msg_t m;
        m.op   = m_snp_op;
        m.txn  = m_snp_txn;
        m.line = line_of(m_snp_line);
        if (m_snp_op == `JL2_SNP_INV) snoops_inv++;
        else snoops_shared++;
        if (m_snp_txn[6]) snoops_binv++;
        if (int'(m_snp_dst) >= num_caches) tb_error($sformatf("home snoop to node %0d", m_snp_dst));
        else snp_wait[m_snp_dst].push_back(m);
        open_snoops++;
      end
      if (m_rsp_valid) begin
        hrsp_msg_t m;
        m.op    = m_rsp_op;
        m.txn   = m_rsp_txn;
        m.line  = line_of(m_rsp_line);
        m.state = m_rsp_state;
        if (m_rsp_op == `JL2_SRSP_UPGGRANT) upgrade_grants++;
        else wb_acks++;
        if (int'(m_rsp_dst) >= num_caches)
          tb_error($sformatf("home response to node %0d", m_rsp_dst));
        else hrsp_wait[m_rsp_dst].push_back(m);
      end
      if (m_dat_valid) begin
        hdat_msg_t m;
        m.txn   = m_dat_txn;
        m.line  = line_of(m_dat_line);
        m.state = m_dat_state;
        m.beat  = m_dat_beat;
        m.data  = m_dat_data;
        if (!m_dat_beat)
          case (m_dat_state)
            `JL2_ST_S: grants_s++;
            `JL2_ST_E: grants_e++;
            `JL2_ST_M: grants_m++;
            default: ;
          endcase
        if (int'(m_dat_dst) >= num_caches) tb_error($sformatf("home data to node %0d", m_dat_dst));
        else hdat_wait[m_dat_dst].push_back(m);
      end

      for (int c = 0; c < NC; c++) begin
        snp_valid[c]  <= 1'b0;
        hrsp_valid[c] <= 1'b0;
        hdat_valid[c] <= 1'b0;
        // A held snoop lets the snoops of other lines pass, because the
        // home has at most one transaction open per line
        if (snp_credit[c] > 0 && !stall()) begin
          int i;
          i = -1;
          foreach (snp_wait[c][k]) if (i < 0 && !snoop_held(c, snp_wait[c][k])) i = k;
          if (i >= 0) begin
            snp_msg_t m;
            m = snp_wait[c][i];
            snp_wait[c].delete(i);
            snp_credit[c]--;
            home_snp_due++;
            snp_valid[c] <= 1'b1;
            snp_msg[c]   <= m;
            log_evt(c, CH_SNP, int'(m.op), int'(m.txn), m.line, 3'd0, 1'b0);
          end
        end
        if (hrsp_wait[c].size() > 0 && hrsp_credit[c] > 0 && !stall()) begin
          hrsp_msg_t m;
          m = hrsp_wait[c].pop_front();
          hrsp_credit[c]--;
          home_rsp_due++;
          hrsp_valid[c] <= 1'b1;
          hrsp_msg[c]   <= m;
          log_evt(c, CH_HRSP, int'(m.op), int'(m.txn), m.line, m.state, 1'b0);
        end
        if (hdat_wait[c].size() > 0 && hdat_credit[c] > 0 && !stall()) begin
          hdat_msg_t m;
          m = hdat_wait[c].pop_front();
          hdat_credit[c]--;
          home_dat_due++;
          hdat_valid[c] <= 1'b1;
          hdat_msg[c]   <= m;
          log_evt(c, CH_HDAT, 0, int'(m.txn), m.line, m.state, m.beat);
        end
      end

      // ----------------------------------------------------------------------
      // Credits
      // ----------------------------------------------------------------------
      m_snp_crd <= 1'b0;
      m_rsp_crd <= 1'b0;
      m_dat_crd <= 1'b0;
      if (home_snp_due > 0) begin
        home_snp_due--;
        m_snp_crd <= 1'b1;
      end
      if (home_rsp_due > 0) begin
        home_rsp_due--;
        m_rsp_crd <= 1'b1;
      end
      if (home_dat_due > 0) begin
        home_dat_due--;
        m_dat_crd <= 1'b1;
      end

      for (int c = 0; c < NC; c++) begin
        req_crd[c]  <= 1'b0;
        crsp_crd[c] <= 1'b0;
        cdat_crd[c] <= 1'b0;
        if (req_due[c] > 0 && !hold() && !cfg.req_crd_hold[c]) begin
          req_due[c]--;
          req_crd[c] <= 1'b1;
        end
        if (crsp_due[c] > 0 && !hold()) begin
          crsp_due[c]--;
          crsp_crd[c] <= 1'b1;
        end
        if (cdat_due[c] > 0 && !hold()) begin
          cdat_due[c]--;
          cdat_crd[c] <= 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // AXI memory
      // ----------------------------------------------------------------------
      if (arvalid && arready) begin
        axi_rd_t r;
        if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01 || araddr[5:0] != 6'd0)
          tb_error($sformatf("home AR of id %0d is not one aligned line", arid));
        r.id   = arid;
        r.line = line_t'(araddr[PADDR_WIDTH-1:6]);
        r.due  = cycle + mem_delay();
        r.beat = 0;
        rd_wait.push_back(r);
      end
      if (rvalid && rready) begin
        rd_wait[0].beat++;
        if (rd_wait[0].beat == 2) void'(rd_wait.pop_front());
      end
      // A beat once offered stays until it is taken
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (rd_wait.size() > 0 && rd_wait[0].due <= cycle && !stall()) begin
          line_data_t d;
          d = mem_read(rd_wait[0].line);
          rvalid <= 1'b1;
          rid    <= rd_wait[0].id;
          rdata  <= rd_wait[0].beat != 0 ? d[511:256] : d[255:0];
          rresp  <= 2'b00;
          rlast  <= rd_wait[0].beat != 0;
        end
      end
      arready <= !stall();

      if (awvalid && awready) begin
        axi_aw_t a;
        if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awaddr[5:0] != 6'd0)
          tb_error($sformatf("home AW of id %0d is not one aligned line", awid));
        a.id   = awid;
        a.line = line_t'(awaddr[PADDR_WIDTH-1:6]);
        aw_wait.push_back(a);
      end
      if (wvalid && wready) begin
        if (wstrb != 32'hffff_ffff) tb_error("home W beat with a partial strobe");
        w_wait.push_back(wdata);
      end
      if (aw_wait.size() > 0 && w_wait.size() >= 2) begin
        axi_aw_t a;
        axi_b_t b;
        line_data_t d;
        a = aw_wait.pop_front();
        d[255:0] = w_wait.pop_front();
        d[511:256] = w_wait.pop_front();
        mem[a.line] = d;
        b.id  = a.id;
        b.due = cycle + 2 + (cfg.home_random ? $urandom % 8 : 0);
        b_wait.push_back(b);
      end
      awready <= !stall();
      wready  <= !stall();
      if (bvalid && bready) void'(b_wait.pop_front());
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (b_wait.size() > 0 && b_wait[0].due <= cycle && !stall()) begin
          bvalid <= 1'b1;
          bid    <= b_wait[0].id;
          bresp  <= 2'b00;
        end
      end
    end
  end

  // ==========================================================================
  // Work still open, for tests waiting on quiescence
  // ==========================================================================
  always @(posedge clk) begin
    int n;
    n = open_grants.size() + open_wbs.size() + open_snoops + open_snoop_beats + rd_wait.size() +
        aw_wait.size() + w_wait.size() + b_wait.size();
    for (int c = 0; c < NC; c++)
    n += req_wait[c].size() + crsp_wait[c].size() + cdat_wait[c].size() + snp_wait[c].size() +
        hrsp_wait[c].size() + hdat_wait[c].size();
    home_open <= n;
  end

endmodule
