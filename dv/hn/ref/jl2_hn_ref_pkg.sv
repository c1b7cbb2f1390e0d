// ============================================================================
// jl2_hn_ref_pkg.sv : transaction-level reference model of the home
// ============================================================================
package jl2_hn_ref_pkg;
  import jl2_hn_tb_pkg::*;

  // ==========================================================================
  // Transaction kinds
  // ==========================================================================
  localparam int K_GRANT = 0;
  localparam int K_UPG = 1;
  localparam int K_WB_KEEP = 2;
  localparam int K_WB_DROP = 3;
  localparam int K_BAD_GRANT = 4;
  localparam int K_BAD_UPG = 5;
  localparam int K_BINV = 6;

  localparam int MAX_CACHES = 64;

  class ref_req;
    int     src;
    int     op;
    int     txn;
    bit     retain;
    bit     bad;
    longint arrival;
  endclass

  class ref_txn;
    int kind;
    ref_req req;
    line_t line;
    int hid = -1;
    longint start;

    // Snoops
    bit snoop_op;
    bit [MAX_CACHES-1:0] must;
    bit [MAX_CACHES-1:0] tolerated;
    bit [MAX_CACHES-1:0] sent;
    bit [MAX_CACHES-1:0] answered;
    bit [MAX_CACHES-1:0] with_data;
    bit [1:0] snoop_beats[MAX_CACHES];
    ldata_t snoop_data[MAX_CACHES];
    int answer_state[MAX_CACHES];
    int owner_before = -1;
    int snooped_owner = -1;
    bit dirty_seen;
    int dirty_from = -1;
    bit requester_listed;
    bit rs_shared;

    // Memory read
    bit mem_read;
    bit ar_seen;
    bit [1:0] r_beats;
    bit r_error;

    // Grant
    bit [1:0] granted;
    bit upgrade_sent;
    bit compack;
    longint inputs_at;
    longint grant_at;

    // Writeback
    bit wback;
    bit [1:0] wb_beats;
    int wb_state;
    ldata_t wb_data;

    // Memory write
    bit mem_write;
    ldata_t write_data;
    bit aw_seen;
    bit b_seen;
    bit b_error;

    bit ended;
  endclass

  class line_rec;
    bit [MAX_CACHES-1:0] holders;
    int owner = -1;
    ref_req fifo[$];
    ref_txn active;
    ref_txn binv;
    bit used_since_binv;
  endclass

  typedef struct {
    int    id;
    line_t line;
    ref_txn t;
  } write_rec_t;

  // ==========================================================================
  // Model
  // ==========================================================================
  class jl2_hn_ref;
    int ncaches;
    int trackers;
    int binv_entries;
    int slice_bits;
    int cfg_slice;
    jl2_hn_agent agents[$];

    line_rec lines[line_t];
    ldata_t mem[line_t];
    ref_txn reads[int];
    write_rec_t writes[$];
    beat_t wbeats[$];
    int writes_with_data;
    int error_mask;
    int first_error_type;
    line_t first_error_line;
    int first_error_node;

    // Figures
    longint txns_done;
    longint binvs_done;
    longint snoops_seen;
    longint grant_latency_max;
    longint grant_latency_count;
    longint ar_latency_max;
    longint ar_latency_count;
    longint ar_latency_last;
    longint grant_latency_last;
    longint age_limit = 20000;
    longint oldest_age;
    bit age_reported;
    int kind_count[8];
    int upgrades_as_unique;

    function void reset();
      lines.delete();
      reads.delete();
      writes.delete();
      wbeats.delete();
      writes_with_data = 0;
      error_mask = 0;
      first_error_type = 0;
      first_error_line = '0;
      first_error_node = 0;
    endfunction

    function line_rec rec(line_t line);
      if (!lines.exists(line)) lines[line] = new();
      return lines[line];
    endfunction

    function ldata_t mem_value(line_t line);
      if (!mem.exists(line)) mem[line] = mem_init(line);
      return mem[line];
    endfunction

    function void expect_error(int kind, line_t line, int node = 0);
      if (error_mask == 0 && first_error_type == 0) begin
        first_error_type = kind;
        first_error_line = line;
        first_error_node = node;
      end
      error_mask |= 1 << (kind - 1);
      note($sformatf("model expects error type %0d line %0h", kind, line));
    endfunction

    function bit bad_slice(line_t line);
      if (slice_bits == 0) return 0;
      return int'(line & ((64'd1 << slice_bits) - 1)) != cfg_slice;
    endfunction

    // Valid handles
    function bit handle_ok(int id);
      if (id > 8'h7F) return 0;
      if (id[6]) return id[5:4] == 0 && id[3:0] < binv_entries;
      return id < trackers;
    endfunction

    function string snoop_name(bit op);
      if (op == SNP_INV) return "SnpInv";
      return "SnpShared";
    endfunction

    function string rsp_name(bit op);
      if (op == HRSP_WBACK) return "WbAck";
      return "UpgradeGrant";
    endfunction

    function string who(ref_txn t);
      if (t.kind == K_BINV) return $sformatf("back-invalidation of line %0h", t.line);
      return $sformatf("%s from cache %0d txn %0d line %0h", op_name(t.req.op), t.req.src,
                       t.req.txn, t.line);
    endfunction

    // ------------------------------------------------------------------------
    // Requests in
    // ------------------------------------------------------------------------
    function void on_req(msg_t m);
      ref_req r;
      if (m.op > OP_EVC) begin
        expect_error(ERR_BAD_OP, m.line, m.node);
        return;
      end
      r = new();
      r.src = m.node;
      r.op = m.op;
      r.txn = m.txn;
      r.retain = m.retain;
      r.arrival = cycle;
      r.bad = m.node >= ncaches || bad_slice(m.line);
      if (m.node >= ncaches) expect_error(ERR_BAD_SRC, m.line, m.node);
      if (bad_slice(m.line)) expect_error(ERR_BAD_SLICE, m.line, m.node);
      rec(m.line).fifo.push_back(r);
    endfunction

    function void apply_evict(line_t line, ref_req r);
      line_rec l = rec(line);
      if (!r.bad && r.src < MAX_CACHES) begin
        l.holders[r.src] = 0;
        if (l.owner == r.src) l.owner = -1;
      end
      if (r.src < agents.size()) agents[r.src].ec_settle(line);
    endfunction

    // The first message of a tracker's transaction starts the request at the
    // head of its line. EvictCleans ahead of it have passed without a message.
    function ref_txn start(line_t line, string what);
      line_rec l = rec(line);
      ref_txn t;
      ref_req r;
      int o;
      if (l.active != null && !l.active.ended) begin
        fail($sformatf("%s for line %0h while %s is open", what, line, who(l.active)));
        return null;
      end
      if (l.binv != null && !l.binv.ended) begin
        fail($sformatf("%s for line %0h while its back-invalidation is open", what, line));
        return null;
      end
      while (l.fifo.size() > 0 && l.fifo[0].op == OP_EVC) apply_evict(line, l.fifo.pop_front());
      if (l.fifo.size() == 0) begin
        fail($sformatf("%s for line %0h with no request waiting", what, line));
        return null;
      end
      r = l.fifo.pop_front();
      t = new();
      t.req = r;
      t.line = line;
      t.start = cycle;
      t.owner_before = l.owner;
      l.active = t;
      l.used_since_binv = 1;
      o = l.owner;
      t.requester_listed = r.src < MAX_CACHES && l.holders[r.src];

      if (r.bad) begin
        t.kind = r.op == OP_WB ? K_WB_DROP : (r.op == OP_UPG ? K_BAD_UPG : K_BAD_GRANT);
      end else
        case (r.op)
          OP_RS: begin
            t.kind = K_GRANT;
            if (o >= 0 && o != r.src) begin
              t.snoop_op = SNP_SHARED;
              t.must[o] = 1;
              t.snooped_owner = o;
            end else begin
              t.mem_read  = 1;
              t.rs_shared = (l.holders & ~(64'd1 << r.src)) != 0;
            end
          end
          OP_RU, OP_UPG: begin
            t.kind = (r.op == OP_UPG && t.requester_listed) ? K_UPG : K_GRANT;
            t.snoop_op = SNP_INV;
            t.must = l.holders;
            t.must[r.src] = 0;
            if (t.kind == K_GRANT) begin
              if (o >= 0 && o != r.src) t.snooped_owner = o;
              else t.mem_read = 1;
            end
          end
          OP_WB:   t.kind = (o == r.src) ? K_WB_KEEP : K_WB_DROP;
          default: fail("EvictClean started a transaction");
        endcase
      kind_count[t.kind]++;
      note($sformatf("model starts %s kind %0d snoops %0h", who(t), t.kind, t.must));
      return t;
    endfunction

    function ref_txn open_txn(line_t line);
      line_rec l = rec(line);
      if (l.active != null && !l.active.ended) return l.active;
      return null;
    endfunction

    // ------------------------------------------------------------------------
    // Snoops out
    // ------------------------------------------------------------------------
    function void on_snoop(msg_t m);
      ref_txn t;
      line_rec l = rec(m.line);
      int hid = m.txn & 8'h7F;
      snoops_seen++;
      if (!handle_ok(m.txn)) fail($sformatf("snoop ID %0h names no tracker or entry", m.txn));
      if (m.node >= ncaches) begin
        fail($sformatf("snoop to node %0d, not a cache", m.node));
        return;
      end
      if (hid[6]) t = binv_for_snoop(m, l);
      else begin
        t = open_txn(m.line);
        if (t == null) t = start(m.line, "snoop");
      end
      if (t == null) return;
      if (t.hid < 0) t.hid = hid;
      else if (t.hid != hid)
        fail($sformatf("snoop ID %0h for %s, which uses handle %0h", m.txn, who(t), t.hid));
      if (m.op != t.snoop_op || !(t.must[m.node] || t.tolerated[m.node]) || t.kind == K_WB_KEEP ||
          t.kind == K_WB_DROP || t.kind == K_BAD_GRANT || t.kind == K_BAD_UPG)
        fail($sformatf("%s to cache %0d for %s, expected %s to caches %0h", snoop_name(m.op),
                       m.node, who(t), snoop_name(t.snoop_op), t.must | t.tolerated));
      if (t.sent[m.node]) fail($sformatf("second snoop to cache %0d for %s", m.node, who(t)));
      t.sent[m.node] = 1;
    endfunction

    // A back-invalidation snoops every listed cache. A cache whose EvictClean
    // waits at the home may or may not be snooped, because the RTL can have
    // taken the EvictClean before it chose the victim.
    function ref_txn binv_for_snoop(msg_t m, line_rec l);
      ref_txn t;
      int hid = m.txn & 8'h7F;
      if (l.binv != null && l.binv.hid == hid && !l.used_since_binv &&
          (!l.binv.ended || (l.binv.tolerated[m.node] && !l.binv.sent[m.node]))) begin
        l.binv.ended = 0;
        return l.binv;
      end
      if (l.active != null && !l.active.ended) begin
        fail($sformatf("back-invalidation snoop for line %0h while %s is open", m.line,
                       who(l.active)));
        return null;
      end
      if (l.binv != null && !l.binv.ended) begin
        fail($sformatf("second back-invalidation of line %0h", m.line));
        return null;
      end
      if (!l.used_since_binv && l.binv != null)
        fail($sformatf("back-invalidation of line %0h, which no request listed since", m.line));
      t = new();
      t.kind = K_BINV;
      t.line = m.line;
      t.hid = hid;
      t.start = cycle;
      t.snoop_op = SNP_INV;
      t.must = l.holders;
      foreach (l.fifo[i])
      if (l.fifo[i].op == OP_EVC && !l.fifo[i].bad && l.fifo[i].src < MAX_CACHES &&
            l.holders[l.fifo[i].src]) begin
        t.must[l.fifo[i].src] = 0;
        t.tolerated[l.fifo[i].src] = 1;
      end
      l.binv = t;
      l.used_since_binv = 0;
      kind_count[K_BINV]++;
      note($sformatf("model starts back-invalidation of line %0h snoops %0h", m.line, t.must));
      return t;
    endfunction

    // ------------------------------------------------------------------------
    // Responses and data in
    // ------------------------------------------------------------------------
    function ref_txn snooped_by(msg_t m);
      line_rec l;
      ref_txn t;
      int hid = m.txn & 8'h7F;
      if (!lines.exists(m.line) || m.node >= MAX_CACHES || m.txn > 8'h7F) return null;
      l = lines[m.line];
      t = hid[6] ? l.binv : l.active;
      if (t == null || t.hid != hid || !t.sent[m.node]) return null;
      return t;
    endfunction

    function void on_snoop_resp(msg_t m);
      ref_txn t = snooped_by(m);
      if (t == null || t.answered[m.node]) begin
        note($sformatf("SnpResp from %0d line %0h id %0h matches nothing", m.node, m.line, m.txn));
        expect_error(ERR_RSP_NOMATCH, m.line, m.node);
        return;
      end
      t.answered[m.node] = 1;
      t.with_data[m.node] = m.data;
      t.answer_state[m.node] = m.state;
      t.inputs_at = cycle;
      if (m.data && m.dirty && !t.dirty_seen) begin
        t.dirty_seen = 1;
        t.dirty_from = m.node;
      end
      if (!m.data && t.snoop_beats[m.node] != 0)
        fail($sformatf("cache %0d sent snoop data for line %0h and SnpResp without data", m.node,
                       m.line));
      if (m.node == t.snooped_owner && !m.data) t.mem_read = 1;
      if (t.kind == K_BINV && m.data && !t.mem_write) begin
        t.mem_write  = 1;
        t.dirty_from = m.node;
        t.write_data = t.snoop_data[m.node];
      end
      try_end(t);
    endfunction

    function void on_compack(msg_t m);
      ref_txn t = open_txn(m.line);
      if (t == null || t.req.src != m.node || t.req.txn != (m.txn & 8'h3F) || m.txn > 8'h3F ||
          t.compack || !(t.granted == 2'b11 || t.upgrade_sent)) begin
        note($sformatf("CompAck from %0d line %0h txn %0d matches nothing", m.node, m.line, m.txn));
        expect_error(ERR_RSP_NOMATCH, m.line, m.node);
        return;
      end
      t.compack = 1;
      try_end(t);
    endfunction

    function void on_data(msg_t m);
      ref_txn t;
      if (m.kind == CDAT_SNP) begin
        t = snooped_by(m);
        if (t == null || t.snoop_beats[m.node][m.beat] ||
            (t.answered[m.node] && !t.with_data[m.node])) begin
          expect_error(ERR_DAT_NOMATCH, m.line, m.node);
          return;
        end
        t.snoop_beats[m.node][m.beat] = 1;
        t.snoop_data[m.node][256*m.beat+:256] = m.payload;
        t.inputs_at = cycle;
        if (t.kind == K_BINV && t.mem_write && t.dirty_from == m.node)
          t.write_data = t.snoop_data[m.node];
        try_end(t);
        return;
      end
      t = open_txn(m.line);
      if (t == null || !(t.kind == K_WB_KEEP || t.kind == K_WB_DROP) || !t.wback ||
          t.req.src != m.node || t.req.txn != (m.txn & 8'h3F) || m.txn > 8'h3F ||
          t.wb_beats[m.beat]) begin
        expect_error(ERR_DAT_NOMATCH, m.line, m.node);
        return;
      end
      if (t.wb_beats != 0 && t.wb_state != m.state)
        fail($sformatf("Writeback beats of line %0h carry two states", m.line));
      t.wb_beats[m.beat] = 1;
      t.wb_state = m.state;
      t.wb_data[256*m.beat+:256] = m.payload;
      if (t.kind == K_WB_DROP && !t.req.bad && m.state != ST_I)
        fail($sformatf("%s data of %s dropped as T8", state_name(m.state), who(t)));
      if (t.kind == K_WB_KEEP && t.wb_beats == 2'b11 && m.state != ST_I) begin
        t.mem_write  = 1;
        t.write_data = t.wb_data;
      end
      try_end(t);
    endfunction

    // ------------------------------------------------------------------------
    // Grants and responses out
    // ------------------------------------------------------------------------
    function bit answers_in(ref_txn t, bit with_beats);
      if ((t.must & ~t.answered) != 0) return 0;
      if (!with_beats) return 1;
      for (int c = 0; c < MAX_CACHES; c++)
      if (t.sent[c] && (!t.answered[c] || (t.with_data[c] && t.snoop_beats[c] != 2'b11))) return 0;
      return 1;
    endfunction

    function bit grant_inputs_in(ref_txn t);
      if (t.kind == K_BAD_GRANT) return 1;
      if (!answers_in(t, 0)) return 0;
      if (t.snooped_owner >= 0 && t.with_data[t.snooped_owner] &&
          t.snoop_beats[t.snooped_owner] != 2'b11)
        return 0;
      if (t.kind == K_GRANT && t.dirty_seen && t.snoop_beats[t.dirty_from] != 2'b11) return 0;
      if (t.mem_read && t.r_beats != 2'b11) return 0;
      return 1;
    endfunction

    function int grant_state(ref_txn t);
      if (t.kind == K_BAD_GRANT || t.kind == K_BAD_UPG || t.r_error) return ST_I;
      if (t.kind == K_UPG) return (t.owner_before == t.req.src || t.dirty_seen) ? ST_M : ST_E;
      if (t.req.op == OP_RS) begin
        if (t.snooped_owner >= 0 || t.rs_shared) return ST_S;
        return ST_E;
      end
      return t.dirty_seen && !t.mem_read ? ST_M : ST_E;
    endfunction

    function ldata_t grant_data(ref_txn t);
      if (!t.mem_read && t.snooped_owner >= 0) return t.snoop_data[t.snooped_owner];
      if (!t.mem_read && t.dirty_seen) return t.snoop_data[t.dirty_from];
      return mem_value(t.line);
    endfunction

    function void on_grant_beat(msg_t m);
      ref_txn t = open_txn(m.line);
      ldata_t expected;
      int state;
      if (t == null) t = start(m.line, "grant data");
      if (t == null) return;
      if (!(t.kind == K_GRANT || t.kind == K_BAD_GRANT) || m.node != t.req.src ||
          m.txn != t.req.txn) begin
        fail($sformatf("grant beat to %0d txn %0d for %s", m.node, m.txn, who(t)));
        return;
      end
      if (t.granted[m.beat]) fail($sformatf("grant beat %0d sent twice for %s", m.beat, who(t)));
      if (m.beat && !t.granted[0]) fail($sformatf("grant beat 1 before beat 0 for %s", who(t)));
      if (!grant_inputs_in(t)) begin
        fail($sformatf("grant beat for %s before its answers and data", who(t)));
        return;
      end
      state = grant_state(t);
      if (m.state != state)
        fail($sformatf("grant %s for %s, model %s", state_name(m.state), who(t), state_name(state)
             ));
      expected = grant_data(t);
      if (state != ST_I && m.payload != expected[256*m.beat+:256])
        fail($sformatf("grant beat %0d data for %s differs from the model", m.beat, who(t)));
      if (t.granted == 0) measure_grant(t);
      t.granted[m.beat] = 1;
    endfunction

    function void measure_grant(ref_txn t);
      longint latency = cycle - t.inputs_at;
      if (t.kind == K_BAD_GRANT || t.inputs_at == 0) return;
      grant_latency_last = latency;
      grant_latency_count++;
      if (latency > grant_latency_max) grant_latency_max = latency;
    endfunction

    function void on_home_rsp(msg_t m);
      ref_txn t = open_txn(m.line);
      int state;
      if (t == null) t = start(m.line, rsp_name(m.op));
      if (t == null) return;
      if (m.node != t.req.src || m.txn != t.req.txn) begin
        fail($sformatf("%s to %0d txn %0d for %s", rsp_name(m.op), m.node, m.txn, who(t)));
        return;
      end
      if (m.op == HRSP_WBACK) begin
        if (!(t.kind == K_WB_KEEP || t.kind == K_WB_DROP) || t.wback)
          fail($sformatf("WbAck for %s", who(t)));
        if (m.state != ST_I)
          fail($sformatf("WbAck in state %s for %s", state_name(m.state), who(t)));
        t.wback = 1;
        return;
      end
      if (!(t.kind == K_UPG || t.kind == K_BAD_UPG) || t.upgrade_sent) begin
        fail($sformatf("UpgradeGrant for %s", who(t)));
        return;
      end
      if (t.kind == K_UPG && !answers_in(t, 0)) begin
        fail($sformatf("UpgradeGrant for %s before every SnpResp", who(t)));
        return;
      end
      state = grant_state(t);
      if (m.state != state)
        fail($sformatf("UpgradeGrant %s for %s, model %s", state_name(m.state), who(t),
                       state_name(state)));
      t.upgrade_sent = 1;
    endfunction

    // ------------------------------------------------------------------------
    // Memory
    // ------------------------------------------------------------------------
    function void on_ar(int id, line_t line);
      ref_txn t = open_txn(line);
      if (t == null) begin
        t = start(line, "AR");
        if (t != null && t.mem_read) begin
          ar_latency_last = cycle - t.req.arrival;
          ar_latency_count++;
          if (ar_latency_last > ar_latency_max) ar_latency_max = ar_latency_last;
        end
      end
      if (t == null) return;
      if (id[6] || !handle_ok(id)) fail($sformatf("AR with ID %0h for %s", id, who(t)));
      if (t.hid < 0) t.hid = id;
      else if (t.hid != id) fail($sformatf("AR ID %0h for %s, which uses %0h", id, who(t), t.hid));
      if (!t.mem_read || t.ar_seen) begin
        fail($sformatf("memory read for %s, which needs none", who(t)));
        return;
      end
      t.ar_seen = 1;
      reads[id] = t;
    endfunction

    function void on_r(int id, bit beat, beat_t value, int resp);
      ref_txn t;
      ldata_t expected;
      if (!reads.exists(id)) begin
        fail($sformatf("R beat with ID %0h and no read open", id));
        return;
      end
      t = reads[id];
      expected = mem_value(t.line);
      if (resp == 0 && value != expected[256*beat+:256])
        fail($sformatf("memory returned other data than the model holds for line %0h", t.line));
      if (resp != 0 && !t.r_error) begin
        t.r_error = 1;
        expect_error(ERR_MEM_RD, t.line, t.req.src);
      end
      t.r_beats[beat] = 1;
      t.inputs_at = cycle;
      if (t.r_beats == 2'b11) reads.delete(id);
      try_end(t);
    endfunction

    function void on_aw(int id, line_t line);
      write_rec_t w;
      line_rec l = rec(line);
      ref_txn t = id[6] ? l.binv : open_txn(line);
      if (t == null || !t.mem_write || t.aw_seen) begin
        fail($sformatf("memory write of line %0h ID %0h that the model does not expect", line, id));
        return;
      end
      if (t.hid >= 0 && t.hid != id)
        fail($sformatf("AW ID %0h for %s, which uses %0h", id, who(t), t.hid));
      if (!handle_ok(id) || id[6] != (t.kind == K_BINV))
        fail($sformatf("AW ID %0h for %s", id, who(t)));
      t.hid = id;
      t.aw_seen = 1;
      w.id = id;
      w.line = line;
      w.t = t;
      writes.push_back(w);
      match_w();
    endfunction

    // W beats in AW order
    function void on_w_beat(beat_t value);
      wbeats.push_back(value);
      match_w();
    endfunction

    function void match_w();
      ldata_t expected;
      int index;
      while (wbeats.size() > 0 && writes_with_data / 2 < writes.size()) begin
        index = writes_with_data / 2;
        expected = writes[index].t.write_data;
        if (wbeats.pop_front() != expected[256*(writes_with_data%2)+:256])
          fail($sformatf("memory write beat %0d of line %0h differs from the data received",
                         writes_with_data % 2, writes[index].line));
        writes_with_data++;
      end
    endfunction

    function void on_b(int id, int resp);
      ref_txn t;
      int k = -1;
      foreach (writes[i])
      if (writes[i].id == id && i < writes_with_data / 2) begin
        k = i;
        break;
      end
      if (k < 0) begin
        fail($sformatf("B with ID %0h and no complete write", id));
        return;
      end
      t = writes[k].t;
      writes.delete(k);
      writes_with_data -= 2;
      t.b_seen = 1;
      if (resp != 0) begin
        t.b_error = 1;
        expect_error(ERR_MEM_WR, t.line, t.kind == K_BINV ? t.dirty_from : t.req.src);
      end else mem[t.line] = t.write_data;
      try_end(t);
    endfunction

    // ------------------------------------------------------------------------
    // End of a transaction
    // ------------------------------------------------------------------------
    function void remove(line_rec l, line_t line, int c);
      if (c < 0 || c >= MAX_CACHES || !l.holders[c]) return;
      l.holders[c] = 0;
      if (l.owner == c) l.owner = -1;
      if (c < agents.size()) agents[c].ec_mark_moot(line);
    endfunction

    function void try_end(ref_txn t);
      line_rec l = rec(t.line);
      int r;
      if (t.ended) return;
      case (t.kind)
        K_GRANT, K_BAD_GRANT:
        if (!t.compack || !answers_in(t, 1) || (t.ar_seen && t.r_beats != 2'b11)) return;
        K_UPG, K_BAD_UPG: if (!t.compack || !answers_in(t, 1)) return;
        K_WB_KEEP: if (t.wb_beats != 2'b11 || (t.mem_write && !t.b_seen)) return;
        K_WB_DROP: if (t.wb_beats != 2'b11) return;
        K_BINV: if (!answers_in(t, 1) || (t.mem_write && !t.b_seen)) return;
        default: ;
      endcase
      t.ended = 1;
      if (t.kind == K_BINV) binvs_done++;
      else txns_done++;
      r = t.kind == K_BINV ? -1 : t.req.src;

      case (t.kind)
        K_GRANT: begin
          if (t.req.op == OP_RS) begin
            if (t.snooped_owner >= 0)
              case (t.answer_state[t.snooped_owner])
                ST_O: ;
                ST_S: l.owner = -1;
                default: remove(l, t.line, t.snooped_owner);
              endcase
            l.holders[r] = 1;
            if (grant_state(t) == ST_E) l.owner = r;
          end else begin
            for (int c = 0; c < MAX_CACHES; c++) if (c != r) remove(l, t.line, c);
            l.holders[r] = 1;
            l.owner = r;
          end
          if (t.r_error) begin
            l.holders[r] = 0;
            if (l.owner == r) l.owner = -1;
          end
        end
        K_UPG: begin
          for (int c = 0; c < MAX_CACHES; c++) if (c != r) remove(l, t.line, c);
          l.holders[r] = 1;
          l.owner = r;
        end
        K_WB_KEEP: begin
          if (!t.req.retain) begin
            l.holders[r] = 0;
            l.owner = -1;
          end else if (t.wb_state == ST_O) l.owner = -1;
        end
        K_BINV:  for (int c = 0; c < MAX_CACHES; c++) remove(l, t.line, c);
        default: ;
      endcase
      note($sformatf("model ends %s, holders %0h owner %0d", who(t), l.holders, l.owner));
      if (t.kind == K_GRANT && t.req.op == OP_UPG) upgrades_as_unique++;
      if (t.kind == K_BINV || !t.req.bad) check_line(t.line, who(t));
    endfunction

    // Ownership check
    function void check_line(line_t line, string why);
      line_rec l = rec(line);
      int view;
      if (bad_slice(line)) return;
      for (int c = 0; c < agents.size(); c++) begin
        view = agents[c].home_view(line);
        if (c >= MAX_CACHES || c >= ncaches) begin
          if (view == 1 || view == 2)
            fail($sformatf("cache %0d, outside NCACHES, holds line %0h", c, line));
          continue;
        end
        if (l.holders[c] && view == 0)
          fail($sformatf("after %s the home lists cache %0d, which does not hold line %0h", why, c,
                         line));
        if (!l.holders[c] && (view == 1 || view == 2))
          fail($sformatf("after %s cache %0d holds line %0h in %s but is not listed", why, c, line,
                         state_name(agents[c].st(line))));
        if (l.owner == c && view == 1)
          fail($sformatf("after %s the home names cache %0d owner of line %0h, which it holds in S",
                         why, c, line));
        if (l.owner != c && view == 2)
          fail($sformatf("after %s cache %0d owns line %0h but the home names %0d", why, c, line,
                         l.owner));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Watchdog and final checks
    // ------------------------------------------------------------------------
    function void age_check();
      longint age;
      string  what;
      foreach (lines[line]) begin
        if (lines[line].fifo.size() > 0) begin
          age = cycle - lines[line].fifo[0].arrival;
          if (age > oldest_age) begin
            oldest_age = age;
            what = $sformatf("%s from cache %0d for line %0h waits",
                             op_name(lines[line].fifo[0].op), lines[line].fifo[0].src, line);
          end
        end
        if (lines[line].active != null && !lines[line].active.ended &&
            lines[line].active.kind != K_BINV) begin
          age = cycle - lines[line].active.req.arrival;
          if (age > oldest_age) begin
            oldest_age = age;
            what = $sformatf("%s is open", who(lines[line].active));
          end
        end
      end
      if (oldest_age > age_limit && !age_reported) begin
        fail($sformatf("age watchdog: %s after %0d cycles", what, oldest_age));
        age_reported = 1;
      end
    endfunction

    function bit idle();
      foreach (lines[line]) begin
        if (lines[line].active != null && !lines[line].active.ended) return 0;
        if (lines[line].binv != null && !lines[line].binv.ended) return 0;
        foreach (lines[line].fifo[i]) if (lines[line].fifo[i].op != OP_EVC) return 0;
      end
      return 1;
    endfunction

    // Queued EvictCleans at rest
    function void settle();
      foreach (lines[line])
      while (lines[line].fifo.size() > 0 && lines[line].fifo[0].op == OP_EVC)
      apply_evict(line, lines[line].fifo.pop_front());
    endfunction

    function void final_check();
      settle();
      foreach (lines[line]) begin
        if (lines[line].active != null && !lines[line].active.ended)
          fail($sformatf("%s never ended", who(lines[line].active)));
        if (lines[line].binv != null && !lines[line].binv.ended)
          fail($sformatf("back-invalidation of line %0h never ended", line));
        if (lines[line].fifo.size() > 0)
          fail($sformatf("%0d requests for line %0h never served", lines[line].fifo.size(), line));
        check_line(line, "the end of the test");
      end
      if (reads.size() > 0) fail($sformatf("%0d memory reads never finished", reads.size()));
      if (writes.size() > 0) fail($sformatf("%0d memory writes never finished", writes.size()));
    endfunction

    // Handle once snooped, else -1
    function int snooped_handle(line_t line);
      if (!lines.exists(line) || lines[line].active == null || lines[line].active.ended ||
          lines[line].active.sent == 0)
        return -1;
      return lines[line].active.hid;
    endfunction

    function int listed(line_t line);
      return lines.exists(line) ? $countones(lines[line].holders) : 0;
    endfunction

    function int owner_of(line_t line);
      return lines.exists(line) ? lines[line].owner : -1;
    endfunction

  endclass

endpackage
