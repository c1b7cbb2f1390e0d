// ============================================================================
// jl2_home.sv : directory home node model with memory
// ============================================================================
`include "jl2_defs.vh"

module jl2_home (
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

  bit trace;
  initial trace = $test$plusargs("TRACE");

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct {
    int       cache;
    req_msg_t msg;
    longint   arrival;
  } qreq_t;

  typedef enum int {
    T_GRANT,
    T_WB,
    T_PROBE
  } tkind_t;

  typedef struct {
    int          kind;          // tkind_t
    int          cache;
    req_msg_t    req;
    bit          as_unique;     // ReadUnique, or an Upgrade served as one
    bit          dataless;      // Upgrade from a holder
    bit          was_owner;     // requester owned the line at start
    longint      arrival;
    longint      ready_at;
    bit [NC-1:0] to_snoop;
    bit          snp_op;
    int          snoops_open;
    bit          dirty_seen;
    bit          have_data;
    line_data_t  data;
    bit          granted;
    int          beats_got;
    bit [2:0]    wb_state;
    bit          wb_owner;
    int          probe_ticket;
  } txn_t;

  typedef struct {
    line_t      line;
    int         cache;
    bit         op;
    bit         target_owner;  // target owned the line when snooped
    bit         rsp_got;
    bit [2:0]   state;
    bit         data;
    bit         dirty;
    int         beats;
    bit [1:0]   beat_mask;
    line_data_t sdata;
  } snp_t;

  // ==========================================================================
  // State
  // ==========================================================================
  qreq_t     reqq          [     $];
  hcmd_t     probeq        [     $];
  txn_t      act           [line_t];
  snp_t      snps          [int];
  int        snp_next;

  snp_msg_t  snp_outq      [    NC] [$];
  hrsp_msg_t hrsp_outq     [    NC] [$];
  hdat_msg_t hdat_outq     [    NC] [$];
  int        snp_credit    [    NC];
  int        hrsp_credit   [    NC];
  int        hdat_credit   [    NC];

  // Credits this home owes or has lent, per cache link
  int        req_due       [    NC];
  int        crsp_due      [    NC];
  int        cdat_due      [    NC];
  int        req_lent      [    NC];
  int        crsp_lent     [    NC];
  int        cdat_lent     [    NC];

  // Grant batches set by tests: grants that could be sent wait until
  // grant_batch of them are ready or grant_release is set, then all leave at
  // once, in descending line order when grant_reverse is set
  int        grant_batch;
  bit        grant_release;
  bit        grant_reverse;
  int        grant_ready;
  int        grant_batches;
  bit        grant_go;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void herr(string msg);
    if (expect_proto_err != 0) $display("[%0d] home: expected violation: %s", cycle, msg);
    else tb_error($sformatf("home: %s", msg));
  endfunction

  function automatic void log_evt(int c, chan_t ch, int op, int txn, line_t line, bit [2:0] state,
                                  bit flag);
    fab_evt_t e;
    if (trace)
      $display(
          "[%0d] fabric c%0d %s op %0d txn %0d line 0x%0h state %0d flag %0d",
          cycle,
          c,
          ch.name(),
          op,
          txn,
          line,
          state,
          flag
      );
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

  function automatic dir_t dir_get(line_t line);
    dir_t d;
    if (dir.exists(line)) return dir[line];
    d.owner = -1;
    d.owner_state = `JL2_ST_I;
    d.sharers = '0;
    return d;
  endfunction

  function automatic void dir_put(line_t line, dir_t d);
    if (d.owner < 0 && d.sharers == '0) begin
      if (dir.exists(line)) dir.delete(line);
    end else dir[line] = d;
  endfunction

  function automatic bit [NC-1:0] holders(dir_t d);
    bit [NC-1:0] h;
    h = d.sharers;
    if (d.owner >= 0) h[d.owner] = 1'b1;
    return h;
  endfunction

  function automatic longint draw_ready(longint arrival);
    if (cfg.home_random) begin
      int span;
      span = cfg.home_lat_max - cfg.home_lat_min + 1;
      if (span < 1) span = 1;
      return cycle + longint'(cfg.home_lat_min) + longint'($urandom % span);
    end
    return arrival + longint'(cfg.home_latency);
  endfunction

  function automatic string lstr(line_t line);
    return $sformatf("line 0x%0h", line);
  endfunction

  function automatic void send_snoop(line_t line, int c, bit op, bit target_owner);
    snp_t s;
    snp_msg_t m;
    while (snps.exists(snp_next)) snp_next = (snp_next + 1) % 256;
    s = '{default: 0};
    s.line = line;
    s.cache = c;
    s.op = op;
    s.target_owner = target_owner;
    snps[snp_next] = s;
    m.op = op;
    m.txn = 8'(snp_next);
    m.line = line;
    snp_outq[c].push_back(m);
    snp_next = (snp_next + 1) % 256;
  endfunction

  function automatic void send_grant_data(int c, txn_t t, bit [2:0] state);
    hdat_msg_t m;
    bit first;
    first = (cfg.beat_swap_pct > 0 && ($urandom % 100) < cfg.beat_swap_pct);
    for (int b = 0; b < 2; b++) begin
      m.txn   = t.req.txn;
      m.line  = t.req.line;
      m.state = state;
      m.beat  = (b == 0) ? first : !first;
      m.data  = m.beat ? t.data[511:256] : t.data[255:0];
      hdat_outq[c].push_back(m);
    end
  endfunction

  function automatic void send_hrsp(int c, bit op, int txn, line_t line, bit [2:0] state);
    hrsp_msg_t m;
    m.op = op;
    m.txn = 6'(txn);
    m.line = line;
    m.state = state;
    hrsp_outq[c].push_back(m);
  endfunction

  // ==========================================================================
  // Request arrival
  // ==========================================================================
  function automatic void req_arrive(int c, req_msg_t m);
    qreq_t q;
    log_evt(c, CH_REQ, int'(m.op), int'(m.txn), m.line, 3'd0, m.retain);
    if (req_lent[c] <= 0) herr($sformatf("cache %0d request without credit", c));
    else req_lent[c]--;
    if (m.op > `JL2_REQ_EVC) herr($sformatf("cache %0d unknown request op %0d", c, m.op));
    if (m.src != 7'(c)) herr($sformatf("cache %0d request with source %0d", c, m.src));

    // A second transaction for one line before the first could have ended
    if (m.op != `JL2_REQ_EVC) begin
      foreach (reqq[i])
      if (reqq[i].cache == c && reqq[i].msg.line == m.line && reqq[i].msg.op != `JL2_REQ_EVC)
        herr($sformatf(
             "cache %0d op %0d for %s while op %0d waits", c, m.op, lstr(m.line), reqq[i].msg.op));
      if (act.exists(
              m.line
          ) && act[m.line].cache == c && act[m.line].kind != T_PROBE && !act[m.line].granted)
        herr($sformatf(
             "cache %0d op %0d for %s before its open transaction was answered",
             c,
             m.op,
             lstr(
                 m.line
             )
             ));
    end

    q.cache = c;
    q.msg = m;
    q.arrival = cycle;
    reqq.push_back(q);
  endfunction

  // ==========================================================================
  // Transaction start
  // ==========================================================================
  function automatic void start_req(qreq_t q);
    txn_t t;
    dir_t d;
    int c;
    bit [NC-1:0] others;
    c = q.cache;
    d = dir_get(q.msg.line);
    t = '{default: 0};
    t.cache = c;
    t.req = q.msg;
    t.arrival = q.arrival;
    t.ready_at = draw_ready(q.arrival);
    others = holders(d) & ~(NC'(1) << c);

    case (q.msg.op)
      `JL2_REQ_EVC: begin
        if (d.owner == c) begin
          if (d.owner_state != `JL2_ST_E)
            herr($sformatf("cache %0d EvictClean of %s held dirty", c, lstr(q.msg.line)));
          d.owner = -1;
        end
        d.sharers[c] = 1'b0;
        dir_put(q.msg.line, d);
        return;
      end

      `JL2_REQ_WB: begin
        t.kind = T_WB;
        t.wb_owner = (d.owner == c);
        if (!cfg.home_random) t.ready_at = cycle;
        act[q.msg.line] = t;
        return;
      end

      `JL2_REQ_RS: begin
        t.kind = T_GRANT;
        if (holders(d) [c])
          herr($sformatf("cache %0d ReadShared of %s it holds", c, lstr(q.msg.line)));
        if (d.owner >= 0 && d.owner != c) begin
          t.to_snoop[d.owner] = 1'b1;
          t.snp_op = `JL2_SNP_SHARED;
        end
      end

      `JL2_REQ_RU: begin
        t.kind = T_GRANT;
        t.as_unique = 1;
        if (holders(d) [c])
          herr($sformatf("cache %0d ReadUnique of %s it holds", c, lstr(q.msg.line)));
        t.to_snoop = others;
        t.snp_op   = `JL2_SNP_INV;
      end

      `JL2_REQ_UPG: begin
        t.kind = T_GRANT;
        t.as_unique = !holders(d) [c];
        t.dataless = holders(d) [c];
        t.was_owner = (d.owner == c);
        if (t.was_owner && d.owner_state != `JL2_ST_O)
          herr($sformatf(
               "cache %0d Upgrade of %s it owns in state %0d", c, lstr(q.msg.line), d.owner_state));
        t.to_snoop = others;
        t.snp_op   = `JL2_SNP_INV;
      end

      default: return;
    endcase
    act[q.msg.line] = t;
  endfunction

  function automatic void start_probe(hcmd_t p);
    txn_t t;
    dir_t d;
    d = dir_get(p.line);
    t = '{default: 0};
    t.kind = T_PROBE;
    t.cache = p.cache;
    t.req.line = p.line;
    t.probe_ticket = p.ticket;
    t.to_snoop[p.cache] = 1'b1;
    t.snp_op = p.op;
    act[p.line] = t;
    hcmd_results[p.ticket].sent_cycle = cycle;
  endfunction

  // ==========================================================================
  // Snoop completion
  // ==========================================================================
  function automatic void snoop_done(int id);
    snp_t s;
    txn_t t;
    dir_t d;
    s = snps[id];
    snps.delete(id);
    if (!act.exists(s.line)) begin
      herr($sformatf("snoop %0d answered with no transaction for %s", id, lstr(s.line)));
      return;
    end
    t = act[s.line];
    d = dir_get(s.line);

    if (s.data && !s.target_owner)
      herr($sformatf("cache %0d gave snoop data for %s it does not own", s.cache, lstr(s.line)));
    if (s.data && !s.dirty && s.target_owner && d.owner_state != `JL2_ST_E)
      herr($sformatf("cache %0d gave clean data for dirty %s", s.cache, lstr(s.line)));
    if (!s.data && s.target_owner && d.owner_state inside {`JL2_ST_O, `JL2_ST_M})
      herr($sformatf("cache %0d lost dirty %s on a snoop", s.cache, lstr(s.line)));

    if (s.op == `JL2_SNP_INV) begin
      if (s.state != `JL2_ST_I)
        herr($sformatf(
             "cache %0d answered SnpInv of %s with state %0d", s.cache, lstr(s.line), s.state));
      if (d.owner == s.cache) d.owner = -1;
      d.sharers[s.cache] = 1'b0;
    end else begin
      case (s.state)
        `JL2_ST_I: begin
          if (d.owner == s.cache) d.owner = -1;
          d.sharers[s.cache] = 1'b0;
        end
        `JL2_ST_S: begin
          if (s.dirty)
            herr($sformatf("cache %0d kept S after giving dirty data of %s", s.cache, lstr(s.line)
                 ));
          if (!holders(d) [s.cache])
            herr($sformatf("cache %0d answered S for %s it does not hold", s.cache, lstr(s.line)));
          if (d.owner == s.cache) d.owner = -1;
          d.sharers[s.cache] = 1'b1;
        end
        `JL2_ST_O: begin
          if (d.owner != s.cache)
            herr($sformatf("cache %0d answered O for %s it does not own", s.cache, lstr(s.line)));
          if (!s.data || !s.dirty)
            herr($sformatf("cache %0d answered O for %s without dirty data", s.cache, lstr(s.line)
                 ));
          d.owner = s.cache;
          d.owner_state = `JL2_ST_O;
        end
        default:
        herr($sformatf(
             "cache %0d answered SnpShared of %s with state %0d", s.cache, lstr(s.line), s.state));
      endcase
    end

    // Data with no owner left goes to memory
    if (s.data) begin
      t.have_data = 1;
      t.data = s.sdata;
      if (s.dirty) t.dirty_seen = 1;
      if (s.state == `JL2_ST_I && (t.kind == T_PROBE || !t.as_unique) && s.dirty)
        mem[s.line] = s.sdata;
    end

    if (t.kind == T_PROBE) begin
      hcmd_results[t.probe_ticket].state = s.state;
      hcmd_results[t.probe_ticket].data = s.data;
      hcmd_results[t.probe_ticket].dirty = s.dirty;
      hcmd_results[t.probe_ticket].snoop_data = s.sdata;
      hcmd_results[t.probe_ticket].rsp_cycle = cycle;
      hcmd_results[t.probe_ticket].done = 1;
    end

    t.snoops_open--;
    dir_put(s.line, d);
    act[s.line] = t;
    if (t.kind == T_PROBE && t.snoops_open == 0 && t.to_snoop == '0) act.delete(s.line);
  endfunction

  function automatic void snoop_check(int id);
    if (snps[id].rsp_got && (!snps[id].data || snps[id].beats == 2)) snoop_done(id);
  endfunction

  // ==========================================================================
  // Responses and data from the caches
  // ==========================================================================
  function automatic void crsp_arrive(int c, crsp_msg_t m);
    int id;
    log_evt(c, CH_CRSP, int'(m.op), int'(m.txn), m.line, m.state, m.data);
    if (crsp_lent[c] <= 0) herr($sformatf("cache %0d response without credit", c));
    else crsp_lent[c]--;
    crsp_due[c]++;
    if (m.src != 7'(c)) herr($sformatf("cache %0d response with source %0d", c, m.src));

    if (m.op == `JL2_MRSP_SNPRESP) begin
      id = int'(m.txn);
      if (!snps.exists(
              id
          ) || snps[id].cache != c || snps[id].line != m.line || snps[id].rsp_got) begin
        herr($sformatf("cache %0d SnpResp %0d for %s matches no snoop", c, id, lstr(m.line)));
        return;
      end
      if (snps[id].beats > 0 && !m.data)
        herr($sformatf("cache %0d snoop data for %0d without data-follows", c, id));
      snps[id].rsp_got = 1;
      snps[id].state = m.state;
      snps[id].data = m.data;
      snps[id].dirty = m.dirty;
      snoop_check(id);
    end else begin
      if (!act.exists(
              m.line
          ) || act[m.line].kind != T_GRANT || act[m.line].cache != c || !act[m.line].granted ||
              int'(act[m.line].req.txn) != int'(m.txn)) begin
        herr($sformatf("cache %0d CompAck %0d for %s matches no grant", c, m.txn, lstr(m.line)));
        return;
      end
      act.delete(m.line);
    end
  endfunction

  function automatic void cdat_arrive(int c, cdat_msg_t m);
    int   id;
    txn_t t;
    log_evt(c, CH_CDAT, int'(m.kind), int'(m.txn), m.line, m.state, m.beat);
    if (cdat_lent[c] <= 0) herr($sformatf("cache %0d data without credit", c));
    else cdat_lent[c]--;
    cdat_due[c]++;
    if (m.src != 7'(c)) herr($sformatf("cache %0d data with source %0d", c, m.src));

    if (m.kind == `JL2_MDAT_SNP) begin
      id = int'(m.txn);
      if (!snps.exists(
              id
          ) || snps[id].cache != c || snps[id].line != m.line || snps[id].beat_mask[m.beat] ||
              (snps[id].rsp_got && !snps[id].data)) begin
        herr(
            $sformatf(
            "cache %0d snoop data %0d beat %0d for %s matches no snoop", c, id, m.beat, lstr(m.line)
            ));
        return;
      end
      snps[id].beat_mask[m.beat] = 1'b1;
      snps[id].beats++;
      if (m.beat) snps[id].sdata[511:256] = m.data;
      else snps[id].sdata[255:0] = m.data;
      snoop_check(id);
      return;
    end

    // Writeback data
    if (!act.exists(
            m.line
        ) || act[m.line].kind != T_WB || act[m.line].cache != c || !act[m.line].granted ||
            int'(act[m.line].req.txn) != int'(m.txn)) begin
      herr($sformatf(
           "cache %0d Writeback data %0d for %s matches no Writeback", c, m.txn, lstr(m.line)));
      return;
    end
    t = act[m.line];
    if (t.beats_got > 0 && m.state != t.wb_state)
      herr($sformatf("cache %0d Writeback beats of %s disagree on state", c, lstr(m.line)));
    if (m.beat) t.data[511:256] = m.data;
    else t.data[255:0] = m.data;
    t.wb_state = m.state;
    t.beats_got++;
    act[m.line] = t;
    if (t.beats_got == 2) wb_done(m.line);
  endfunction

  function automatic void wb_done(line_t line);
    txn_t t;
    dir_t d;
    t = act[line];
    act.delete(line);
    d = dir_get(line);
    if (t.wb_state == `JL2_ST_I) begin
      if (t.wb_owner && d.owner == t.cache)
        herr($sformatf("cache %0d owner of %s wrote back no data", t.cache, lstr(line)));
      return;
    end
    if (!t.wb_owner || d.owner != t.cache) begin
      herr($sformatf(
           "cache %0d wrote back %s in state %0d without owning it", t.cache, lstr(line), t.wb_state
           ));
      return;
    end
    if (!(t.wb_state inside {`JL2_ST_M, `JL2_ST_O}))
      herr($sformatf("cache %0d wrote back %s in state %0d", t.cache, lstr(line), t.wb_state));
    mem[line] = t.data;
    if (t.req.retain) begin
      if (t.wb_state == `JL2_ST_O) begin
        d.owner = -1;
        d.sharers[t.cache] = 1'b1;
      end else d.owner_state = `JL2_ST_E;
    end else d.owner = -1;
    dir_put(line, d);
  endfunction

  // ==========================================================================
  // Transaction progress
  // ==========================================================================
  function automatic void advance(line_t line);
    txn_t t;
    dir_t d;
    bit [2:0] state;
    t = act[line];

    for (int c = 0; c < NC; c++) begin
      if (t.to_snoop[c] && !(cfg.snp_hold && cfg.snp_hold_line == line &&
                             (cfg.snp_hold_cache < 0 || cfg.snp_hold_cache == c))) begin
        d = dir_get(line);
        send_snoop(line, c, t.snp_op, d.owner == c);
        t.to_snoop[c] = 1'b0;
        t.snoops_open++;
      end
    end
    if (t.to_snoop != '0 || t.snoops_open > 0 || t.granted || cycle < t.ready_at) begin
      act[line] = t;
      return;
    end

    d = dir_get(line);
    case (t.kind)
      T_WB: begin
        send_hrsp(t.cache, `JL2_SRSP_WBACK, int'(t.req.txn), line, 3'd0);
        t.granted = 1;
      end

      T_GRANT: begin
        if (grant_batch > 0 && !grant_go) begin
          act[line] = t;
          return;
        end
        // A test can ask for one grant in S to a request that needs E or M,
        // which the cache must refuse. The directory is left as it was.
        if (bad_grant && bad_grant_line == line && (t.dataless || t.as_unique)) begin
          if (t.dataless) send_hrsp(t.cache, `JL2_SRSP_UPGGRANT, int'(t.req.txn), line, `JL2_ST_S);
          else begin
            if (!t.have_data) t.data = mem_read(line);
            send_grant_data(t.cache, t, `JL2_ST_S);
          end
          bad_grants++;
          bad_grant = 0;
          t.granted = 1;
          act[line] = t;
          return;
        end
        // A test can also ask for one UpgradeGrant to an Upgrade that must be
        // answered with data, because its sender was invalidated meanwhile.
        // The cache refuses it, so nobody is left holding the line.
        if (lost_grant && lost_grant_line == line && t.as_unique && t.req.op == `JL2_REQ_UPG) begin
          send_hrsp(t.cache, `JL2_SRSP_UPGGRANT, int'(t.req.txn), line, `JL2_ST_E);
          d.owner   = -1;
          d.sharers = '0;
          dir_put(line, d);
          lost_grants++;
          lost_grant = 0;
          t.granted  = 1;
          act[line]  = t;
          return;
        end
        if (t.dataless) begin
          state = (t.was_owner || t.dirty_seen) ? `JL2_ST_M : `JL2_ST_E;
          send_hrsp(t.cache, `JL2_SRSP_UPGGRANT, int'(t.req.txn), line, state);
        end else begin
          if (!t.have_data) t.data = mem_read(line);
          if (t.as_unique) state = t.dirty_seen ? `JL2_ST_M : `JL2_ST_E;
          else state = (holders(d) & ~(NC'(1) << t.cache)) != '0 ? `JL2_ST_S : `JL2_ST_E;
          send_grant_data(t.cache, t, state);
        end
        if (state == `JL2_ST_S) d.sharers[t.cache] = 1'b1;
        else begin
          d.owner = t.cache;
          d.owner_state = state;
          d.sharers = '0;
        end
        dir_put(line, d);
        t.granted = 1;
      end

      default: begin
        act.delete(line);
        return;
      end
    endcase
    act[line] = t;
  endfunction

  // ==========================================================================
  // Clocked behaviour
  // ==========================================================================
  always @(posedge clk) begin
    line_t keys[$];
    bit blocked[bit [LINE_BITS+1:0]];
    bit [LINE_BITS+1:0] key;
    hcmd_t cmd;

    if (!rst_n) begin
      grant_go = 1'b0;
      reqq.delete();
      act.delete();
      snps.delete();
      dir.delete();
      snp_next = 0;
      foreach (probeq[i]) hcmd_results[probeq[i].ticket].done = 1;
      probeq.delete();
      foreach (hcmd_results[k]) hcmd_results[k].done = 1;
      for (int c = 0; c < NC; c++) begin
        snp_outq[c].delete();
        hrsp_outq[c].delete();
        hdat_outq[c].delete();
        snp_credit[c] = 0;
        hrsp_credit[c] = 0;
        hdat_credit[c] = 0;
        req_due[c] = (c < num_caches) ? cfg.req_credits : 0;
        crsp_due[c] = (c < num_caches) ? cfg.rsp_credits : 0;
        cdat_due[c] = (c < num_caches) ? cfg.dat_credits : 0;
        req_lent[c] = 0;
        crsp_lent[c] = 0;
        cdat_lent[c] = 0;
        req_crd[c] <= 1'b0;
        crsp_crd[c] <= 1'b0;
        cdat_crd[c] <= 1'b0;
        snp_valid[c] <= 1'b0;
        hrsp_valid[c] <= 1'b0;
        hdat_valid[c] <= 1'b0;
        snp_msg[c] <= '0;
        hrsp_msg[c] <= '0;
        hdat_msg[c] <= '0;
      end
    end else begin
      // Credits from the caches
      for (int c = 0; c < NC; c++) begin
        if (snp_crd[c]) snp_credit[c]++;
        if (hrsp_crd[c]) hrsp_credit[c]++;
        if (hdat_crd[c]) hdat_credit[c]++;
      end

      // Arrivals
      for (int c = 0; c < NC; c++) begin
        if (req_valid[c]) req_arrive(c, req_msg[c]);
        if (crsp_valid[c]) crsp_arrive(c, crsp_msg[c]);
        if (cdat_valid[c]) cdat_arrive(c, cdat_msg[c]);
      end

      // Commands from the test
      while (hcmd_q.size() > 0) begin
        cmd = hcmd_q.pop_front();
        case (cmd.kind)
          HCMD_PROBE: probeq.push_back(cmd);
          HCMD_RSP: begin
            send_hrsp(cmd.cache, cmd.op, cmd.txn, cmd.line, cmd.state);
            hcmd_results[cmd.ticket].done = 1;
          end
          HCMD_DAT: begin
            hdat_msg_t m;
            m.txn   = 6'(cmd.txn);
            m.line  = cmd.line;
            m.state = cmd.state;
            m.beat  = cmd.beat;
            m.data  = cmd.data;
            hdat_outq[cmd.cache].push_back(m);
            hcmd_results[cmd.ticket].done = 1;
          end
          HCMD_LEND: begin
            case (cmd.txn)
              0: snp_credit[cmd.cache]++;
              1: hrsp_credit[cmd.cache]++;
              default: hdat_credit[cmd.cache]++;
            endcase
            hcmd_results[cmd.ticket].done = 1;
          end
          default: begin
            case (cmd.txn)
              0: req_due[cmd.cache]++;
              1: crsp_due[cmd.cache]++;
              default: cdat_due[cmd.cache]++;
            endcase
            hcmd_results[cmd.ticket].done = 1;
          end
        endcase
      end

      // Probes start on idle lines
      for (int i = 0; i < probeq.size(); i++) begin
        if (!act.exists(probeq[i].line)) begin
          start_probe(probeq[i]);
          probeq.delete(i);
          i--;
        end
      end

      // Requests start in arrival order per cache and line
      blocked.delete();
      for (int i = 0; i < reqq.size(); i++) begin
        key = {2'(reqq[i].cache), reqq[i].msg.line};
        if (blocked.exists(
                key
            ) || act.exists(
                reqq[i].msg.line
            ) || (cfg.home_hold_wb && reqq[i].msg.op == `JL2_REQ_WB) ||
                (cfg.home_reorder_pct > 0 && ($urandom % 100) < cfg.home_reorder_pct)) begin
          blocked[key] = 1;
          continue;
        end
        start_req(reqq[i]);
        req_due[reqq[i].cache]++;
        reqq.delete(i);
        i--;
      end

      // Grant batch release
      grant_ready = 0;
      foreach (act[l])
      if (act[l].kind == T_GRANT && !act[l].granted && act[l].to_snoop == '0 &&
          act[l].snoops_open == 0 && cycle >= act[l].ready_at)
        grant_ready++;
      grant_go = grant_batch > 0 && grant_ready > 0 &&
          (grant_release || grant_ready >= grant_batch);
      if (grant_go) begin
        grant_batches++;
        grant_release = 1'b0;
      end

      // Open transactions
      keys.delete();
      foreach (act[l]) keys.push_back(l);
      if (grant_reverse) keys.reverse();
      foreach (keys[i]) if (act.exists(keys[i])) advance(keys[i]);
      grant_go = 1'b0;

      // Outbound messages, one per link and cycle
      for (int c = 0; c < NC; c++) begin
        snp_valid[c]  <= 1'b0;
        hrsp_valid[c] <= 1'b0;
        hdat_valid[c] <= 1'b0;
        if (snp_outq[c].size() > 0 && snp_credit[c] > 0) begin
          snp_msg_t m;
          m = snp_outq[c].pop_front();
          snp_credit[c]--;
          snp_valid[c] <= 1'b1;
          snp_msg[c]   <= m;
          log_evt(c, CH_SNP, int'(m.op), int'(m.txn), m.line, 3'd0, 1'b0);
        end
        if (hrsp_outq[c].size() > 0 && hrsp_credit[c] > 0) begin
          hrsp_msg_t m;
          m = hrsp_outq[c].pop_front();
          hrsp_credit[c]--;
          hrsp_valid[c] <= 1'b1;
          hrsp_msg[c]   <= m;
          log_evt(c, CH_HRSP, int'(m.op), int'(m.txn), m.line, m.state, 1'b0);
        end
        if (hdat_outq[c].size() > 0 && hdat_credit[c] > 0) begin
          hdat_msg_t m;
          m = hdat_outq[c].pop_front();
          hdat_credit[c]--;
          hdat_valid[c] <= 1'b1;
          hdat_msg[c]   <= m;
          log_evt(c, CH_HDAT, 0, int'(m.txn), m.line, m.state, m.beat);
        end
      end

      // Credit returns, some held back at random
      for (int c = 0; c < NC; c++) begin
        req_crd[c]  <= 1'b0;
        crsp_crd[c] <= 1'b0;
        cdat_crd[c] <= 1'b0;
        if (req_due[c] > 0 && !hold() && !cfg.req_crd_hold[c]) begin
          req_due[c]--;
          req_lent[c]++;
          req_crd[c] <= 1'b1;
        end
        if (crsp_due[c] > 0 && !hold()) begin
          crsp_due[c]--;
          crsp_lent[c]++;
          crsp_crd[c] <= 1'b1;
        end
        if (cdat_due[c] > 0 && !hold()) begin
          cdat_due[c]--;
          cdat_lent[c]++;
          cdat_crd[c] <= 1'b1;
        end
      end
    end
  end

  function automatic bit hold();
    return cfg.crd_hold_pct > 0 && ($urandom % 100) < cfg.crd_hold_pct;
  endfunction

  // No request, transaction or probe of the line left at the home
  function automatic bit line_idle(line_t line);
    if (act.exists(line)) return 1'b0;
    foreach (reqq[i]) if (reqq[i].msg.line == line) return 1'b0;
    foreach (probeq[i]) if (probeq[i].line == line) return 1'b0;
    return 1'b1;
  endfunction

  // Work still open, for tests waiting on quiescence
  always @(posedge clk) begin
    int n;
    n = reqq.size() + probeq.size() + act.size() + snps.size() + hcmd_q.size();
    for (int c = 0; c < NC; c++)
    n += snp_outq[c].size() + hrsp_outq[c].size() + hdat_outq[c].size();
    home_open <= n;
  end

endmodule
