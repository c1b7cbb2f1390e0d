// ============================================================================
// jl2_hn_tb_pkg.sv : messages, cache agents, mesh and AXI memory
// ============================================================================
package jl2_hn_tb_pkg;

  // ==========================================================================
  // Types and encodings
  // ==========================================================================
  typedef longint unsigned line_t;
  typedef bit [511:0] ldata_t;
  typedef bit [255:0] beat_t;

  localparam int MAX_NODES = 128;

  // Links, inbound first
  localparam int L_REQ = 0;
  localparam int L_CRSP = 1;
  localparam int L_CDAT = 2;
  localparam int L_SNP = 3;
  localparam int L_HRSP = 4;
  localparam int L_HDAT = 5;

  // Line states
  localparam int ST_I = 0;
  localparam int ST_S = 1;
  localparam int ST_E = 2;
  localparam int ST_O = 3;
  localparam int ST_M = 4;

  // Request opcodes
  localparam int OP_RS = 0;
  localparam int OP_RU = 1;
  localparam int OP_UPG = 2;
  localparam int OP_WB = 3;
  localparam int OP_EVC = 4;

  // One-bit opcodes
  localparam bit SNP_SHARED = 1'b0;
  localparam bit SNP_INV = 1'b1;
  localparam bit CRSP_SNPRESP = 1'b0;
  localparam bit CRSP_COMPACK = 1'b1;
  localparam bit HRSP_UPGGRANT = 1'b0;
  localparam bit HRSP_WBACK = 1'b1;
  localparam bit CDAT_WB = 1'b0;
  localparam bit CDAT_SNP = 1'b1;

  // Error types
  localparam int ERR_CRD_OVF = 1;
  localparam int ERR_IN_OVF = 2;
  localparam int ERR_RSP_NOMATCH = 3;
  localparam int ERR_DAT_NOMATCH = 4;
  localparam int ERR_BAD_SRC = 5;
  localparam int ERR_BAD_SLICE = 6;
  localparam int ERR_BAD_OP = 7;
  localparam int ERR_MEM_RD = 8;
  localparam int ERR_MEM_WR = 9;

  // Message of any link, node is src or dst
  typedef struct {
    int     link;
    int     node;
    int     op;
    int     txn;
    line_t  line;
    bit     retain;
    int     state;
    bit     data;
    bit     dirty;
    bit     kind;
    bit     beat;
    beat_t  payload;
    longint ready;
    bit     no_credit;
  } msg_t;

  // ==========================================================================
  // Shared run state
  // ==========================================================================
  longint cycle;
  event tick;
  int unsigned errors;
  int unsigned error_limit = 20;
  bit trace;

  // Last value written per line
  ldata_t truth[line_t];

  function automatic void fail(string text);
    errors++;
    if (errors <= error_limit) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void note(string text);
    if (trace) $display("%0d: %s", cycle, text);
  endfunction

  function automatic string state_name(int state);
    case (state)
      ST_I: return "I";
      ST_S: return "S";
      ST_E: return "E";
      ST_O: return "O";
      ST_M: return "M";
      default: return $sformatf("?%0d", state);
    endcase
  endfunction

  function automatic string op_name(int op);
    case (op)
      OP_RS:   return "ReadShared";
      OP_RU:   return "ReadUnique";
      OP_UPG:  return "Upgrade";
      OP_WB:   return "Writeback";
      OP_EVC:  return "EvictClean";
      default: return $sformatf("op%0d", op);
    endcase
  endfunction

  // Initial memory pattern
  function automatic ldata_t mem_init(line_t line);
    ldata_t value;
    longint unsigned word;
    for (int i = 0; i < 8; i++) begin
      word = line * 64'h9E37_79B9_7F4A_7C15 + longint'(i) * 64'hBF58_476D_1CE4_E5B9 + 64'h1234_5678;
      word = word ^ (word >> 29);
      value[64*i+:64] = word;
    end
    return value;
  endfunction

  function automatic ldata_t random_line_data();
    ldata_t value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  function automatic ldata_t truth_of(line_t line);
    if (!truth.exists(line)) truth[line] = mem_init(line);
    return truth[line];
  endfunction

  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return percent > 0 && int'($urandom_range(99)) < percent;
  endfunction

  class msg_fifo;
    msg_t q[$];
  endclass

  // ==========================================================================
  // Mesh: credits and delays on every link
  // ==========================================================================
  // Each source has its own FIFO per inbound link, so its messages reach the
  // home in the order sent. The mesh holds the credits of the home's inbound
  // links and gives credits for its outbound links from a buffer per link.
  class jl2_hn_mesh;
    msg_fifo inq[3][MAX_NODES];
    msg_fifo outq[3][MAX_NODES];
    int credits[3];
    int credits_peak[3];
    int credit_limit[3];
    int in_delay_min[3];
    int in_delay_max[3];
    int in_stall[3];
    int out_delay_min[3];
    int out_delay_max[3];
    int out_stall[3];
    int buffer[3];
    int held[3];
    int to_return[3];
    int extra_credit[3];
    int start_node[3];

    function new();
      for (int l = 0; l < 3; l++) begin
        for (int n = 0; n < MAX_NODES; n++) begin
          inq[l][n]  = new();
          outq[l][n] = new();
        end
        in_delay_min[l] = 0;
        in_delay_max[l] = 0;
        out_delay_min[l] = 0;
        out_delay_max[l] = 0;
        buffer[l] = 15;
        credit_limit[l] = 15;
      end
      reset();
    endfunction

    function void reset();
      for (int l = 0; l < 3; l++) begin
        for (int n = 0; n < MAX_NODES; n++) begin
          inq[l][n].q.delete();
          outq[l][n].q.delete();
        end
        credits[l] = 0;
        credits_peak[l] = 0;
        held[l] = 0;
        to_return[l] = buffer[l];
        extra_credit[l] = 0;
      end
    endfunction

    // Agent to home
    function void send(msg_t m, int hold = 0);
      msg_fifo fifo = inq[m.link][m.node];
      longint  last = fifo.q.size() > 0 ? fifo.q[$].ready : 0;
      m.ready = cycle + hold + longint'(pick(in_delay_min[m.link], in_delay_max[m.link]));
      if (m.ready < last) m.ready = last;
      fifo.q.push_back(m);
    endfunction

    // Round robin over sources
    function bit next_in(int link, output msg_t m);
      int node;
      if (chance(in_stall[link])) return 0;
      for (int k = 0; k < MAX_NODES; k++) begin
        node = (start_node[link] + k) % MAX_NODES;
        if (inq[link][node].q.size() == 0 || inq[link][node].q[0].ready > cycle) continue;
        if (credits[link] == 0 && !inq[link][node].q[0].no_credit)
          return 0;
        m = inq[link][node].q.pop_front();
        if (credits[link] > 0 && !m.no_credit) credits[link]--;
        start_node[link] = (node + 1) % MAX_NODES;
        return 1;
      end
      return 0;
    endfunction

    function void take_credit(int link);
      credits[link]++;
      if (credits[link] > credits_peak[link]) credits_peak[link] = credits[link];
      if (credits[link] > credit_limit[link])
        fail($sformatf("home returned %0d credits on inbound link %0d, limit %0d", credits[link],
                       link, credit_limit[link]));
    endfunction

    // Home to agent
    function void receive(msg_t m);
      int link = m.link - L_SNP;
      if (held[link] == 0)
        fail($sformatf("home sent on outbound link %0d without a credit (dst %0d line %0h)", m.link,
                       m.node, m.line));
      else held[link]--;
      m.ready = cycle + 1 + longint'(pick(out_delay_min[link], out_delay_max[link]));
      outq[link][m.node].q.push_back(m);
    endfunction

    function void deliver(ref msg_t out[$]);
      for (int l = 0; l < 3; l++)
      for (int n = 0; n < MAX_NODES; n++)
      while (outq[l][n].q.size() > 0 && outq[l][n].q[0].ready <= cycle) begin
        out.push_back(outq[l][n].q.pop_front());
        to_return[l]++;
      end
    endfunction

    // Outbound credit pulse
    function bit credit_pulse(int link);
      if (extra_credit[link] > 0) begin
        extra_credit[link]--;
        held[link]++;
        return 1;
      end
      if (to_return[link] == 0 || chance(out_stall[link])) return 0;
      to_return[link]--;
      held[link]++;
      return 1;
    endfunction

    function bit empty();
      for (int l = 0; l < 3; l++)
      for (int n = 0; n < MAX_NODES; n++)
      if (inq[l][n].q.size() > 0 || outq[l][n].q.size() > 0) return 0;
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // AXI4 memory
  // ==========================================================================
  typedef struct {
    int     id;
    line_t  line;
    longint ready;
    int     beat;
    bit     error;
  } read_job_t;

  typedef struct {
    int     id;
    line_t  line;
    ldata_t data;
    int     beats;
    longint ready;
    bit     error;
  } write_job_t;

  class jl2_hn_axi_mem;
    ldata_t store[line_t];
    int latency_min = 4;
    int latency_max = 12;
    int ar_stall;
    int r_stall;
    int aw_stall;
    int w_stall;
    int b_stall;
    bit interleave;
    int read_errors[line_t];
    int write_errors[line_t];
    int error_resp = 2;

    read_job_t reads[$];
    int current;
    write_job_t writes[$];
    beat_t wbeats[$];
    bit wlasts[$];
    int bjob;

    // Outputs of this cycle
    bit arready;
    bit rvalid;
    int rid;
    beat_t rdata;
    int rresp;
    bit rlast;
    bit awready;
    bit wready;
    bit bvalid;
    int bid;
    int bresp;

    // Handshake stability of the manager
    bit ar_pending;
    int ar_pending_id;
    line_t ar_pending_line;
    bit aw_pending;
    int aw_pending_id;
    line_t aw_pending_line;

    longint reads_done;
    longint writes_done;

    function void reset();
      reads.delete();
      writes.delete();
      wbeats.delete();
      wlasts.delete();
      current = -1;
      bjob = -1;
      ar_pending = 0;
      aw_pending = 0;
    endfunction

    function ldata_t value(line_t line);
      if (!store.exists(line)) store[line] = mem_init(line);
      return store[line];
    endfunction

    function bit line_open(line_t line);
      foreach (reads[i]) if (reads[i].line == line) return 1;
      foreach (writes[i]) if (writes[i].line == line) return 1;
      return 0;
    endfunction

    function bit idle();
      return reads.size() == 0 && writes.size() == 0 && wbeats.size() == 0;
    endfunction

    function void drive();
      arready = !chance(ar_stall);
      awready = !chance(aw_stall);
      wready  = !chance(w_stall);

      // Read data, held until taken
      if (current < 0 && !chance(r_stall)) begin
        foreach (reads[i])
        if (reads[i].ready <= cycle && (interleave || reads[i].beat == 0 || current < 0)) begin
          current = i;
          if (!interleave || chance(50)) break;
        end
        foreach (reads[i])
        if (reads[i].beat == 1 && !interleave) begin
          current = i;
          break;
        end
        if (current >= 0 && reads[current].ready > cycle) current = -1;
      end
      rvalid = current >= 0;
      if (rvalid) begin
        ldata_t line_value = value(reads[current].line);
        rid   = reads[current].id;
        rdata = line_value[256*reads[current].beat+:256];
        rresp = reads[current].error ? error_resp : 0;
        rlast = reads[current].beat == 1;
      end else begin
        rid   = 0;
        rdata = '0;
        rresp = 0;
        rlast = 0;
      end

      // Write response, held until taken
      if (bjob < 0 && !chance(b_stall))
        foreach (writes[i])
        if (writes[i].beats == 2 && writes[i].ready <= cycle) begin
          bjob = i;
          break;
        end
      bvalid = bjob >= 0;
      bid = bvalid ? writes[bjob].id : 0;
      bresp = bvalid && writes[bjob].error ? error_resp : 0;
    endfunction

    function bit take_read_error(line_t line);
      if (!read_errors.exists(line) || read_errors[line] == 0) return 0;
      read_errors[line]--;
      return 1;
    endfunction

    function bit take_write_error(line_t line);
      if (!write_errors.exists(line) || write_errors[line] == 0) return 0;
      write_errors[line]--;
      return 1;
    endfunction

    function void on_ar(int id, longint unsigned addr, int len, int size, int burst);
      read_job_t job;
      line_t line = addr >> 6;
      if (addr[5:0] != 0 || len != 1 || size != 5 || burst != 1)
        fail($sformatf("AR id %0d addr %0h len %0d size %0d burst %0d is not one aligned line", id,
                       addr, len, size, burst));
      if (line_open(line))
        fail($sformatf("AR for line %0h while a memory operation is open", line));
      job.id = id;
      job.line = line;
      job.ready = cycle + longint'(pick(latency_min, latency_max));
      job.beat = 0;
      job.error = take_read_error(line);
      reads.push_back(job);
    endfunction

    // Read beat taken
    function void on_r();
      reads[current].beat++;
      if (reads[current].beat == 2) begin
        reads.delete(current);
        reads_done++;
      end
      current = -1;
    endfunction

    function void on_aw(int id, longint unsigned addr, int len, int size, int burst);
      write_job_t job;
      line_t line = addr >> 6;
      if (addr[5:0] != 0 || len != 1 || size != 5 || burst != 1)
        fail($sformatf("AW id %0d addr %0h len %0d size %0d burst %0d is not one aligned line", id,
                       addr, len, size, burst));
      if (line_open(line))
        fail($sformatf("AW for line %0h while a memory operation is open", line));
      job.id = id;
      job.line = line;
      job.beats = 0;
      job.error = take_write_error(line);
      writes.push_back(job);
      match_w();
    endfunction

    function void on_w(beat_t data, bit [31:0] strb, bit last);
      if (strb != '1) fail($sformatf("W strobe %0h is not all ones", strb));
      wbeats.push_back(data);
      wlasts.push_back(last);
      match_w();
    endfunction

    // W beats in AW order
    function void match_w();
      foreach (writes[i]) begin
        if (writes[i].beats == 2) continue;
        while (wbeats.size() > 0 && writes[i].beats < 2) begin
          if (wlasts[0] != (writes[i].beats == 1))
            fail($sformatf("WLAST %0d on beat %0d of line %0h", wlasts[0], writes[i].beats,
                           writes[i].line));
          writes[i].data[256*writes[i].beats+:256] = wbeats.pop_front();
          void'(wlasts.pop_front());
          writes[i].beats++;
          if (writes[i].beats == 2)
            writes[i].ready = cycle + longint'(pick(latency_min / 2, latency_max / 2));
        end
        if (writes[i].beats < 2) break;
      end
    endfunction

    function void on_b();
      if (!writes[bjob].error) store[writes[bjob].line] = writes[bjob].data;
      writes.delete(bjob);
      writes_done++;
      bjob = -1;
    endfunction
  endclass

  // ==========================================================================
  // Cache agent
  // ==========================================================================
  typedef enum int {
    C_LOAD,
    C_STORE,
    C_EVICT,
    C_CLEAN
  } cmd_kind_t;

  typedef struct {
    cmd_kind_t kind;
    line_t     line;
  } cmd_t;

  typedef struct {
    bit       used;
    int       op;
    line_t    line;
    bit       store;
    bit       upgrade_lost;
    bit       granted;
    bit [1:0] got;
    int       state;
    ldata_t   data;
    bit       error;
    bit       done;
    longint   ack_at;
    longint   sent_at;
  } mshr_t;

  typedef struct {
    bit    used;
    line_t line;
    int    state;
    ldata_t data;
  } victim_t;

  class jl2_hn_agent;
    int node;
    jl2_hn_mesh mesh;

    // Shape of the cache
    int capacity = 1 << 30;
    int mshrs = 16;
    int victims = 8;
    int ack_delay_min = 0;
    int ack_delay_max = 2;
    int snoop_delay_min = 0;
    int snoop_delay_max = 2;
    int writeback_hold;
    bit ack_hold[line_t];

    // Tags, data and replacement order
    int state[line_t];
    ldata_t data[line_t];
    line_t order[$];
    int valid_lines;
    int pending_misses;

    mshr_t mshr[32];
    victim_t victim[8];
    int ec_live[line_t];
    int ec_moot[line_t];

    msg_t snoops[$];
    cmd_t cmds[$];

    // Random traffic
    bit random_on;
    int random_rate = 20;
    int load_weight = 50;
    int store_weight = 30;
    int evict_weight = 15;
    int clean_weight = 5;
    line_t pool[$];

    // Errors the cache would record
    int errors_seen[string];
    bit errors_expected;
    bit check_window = 1;

    longint snoops_seen;
    longint victim_snoops;

    function new(int node, jl2_hn_mesh mesh);
      this.node = node;
      this.mesh = mesh;
      reset();
    endfunction

    function void reset();
      state.delete();
      data.delete();
      order.delete();
      valid_lines = 0;
      pending_misses = 0;
      foreach (mshr[i]) mshr[i].used = 0;
      foreach (victim[i]) victim[i].used = 0;
      ec_live.delete();
      ec_moot.delete();
      ack_hold.delete();
      snoops.delete();
      cmds.delete();
      random_on = 0;
    endfunction

    function void error(string kind, string text);
      if (errors_seen.exists(kind)) errors_seen[kind]++;
      else errors_seen[kind] = 1;
      if (!errors_expected) fail($sformatf("cache %0d %s: %s", node, kind, text));
      else note($sformatf("cache %0d %s (expected): %s", node, kind, text));
    endfunction

    function int seen(string kind);
      return errors_seen.exists(kind) ? errors_seen[kind] : 0;
    endfunction

    // ------------------------------------------------------------------------
    // Settings
    // ------------------------------------------------------------------------
    function void set_ack_delay(int low, int high);
      ack_delay_min = low;
      ack_delay_max = high;
    endfunction

    function void set_snoop_delay(int low, int high);
      snoop_delay_min = low;
      snoop_delay_max = high;
    endfunction

    // Holds Writeback data back after the WbAck
    function void set_writeback_hold(int cycles);
      writeback_hold = cycles;
    endfunction

    // CompAck of a line sent only after release_ack
    function void hold_ack(line_t line);
      ack_hold[line] = 1;
    endfunction

    function void release_ack(line_t line);
      ack_hold.delete(line);
    endfunction

    function void set_capacity(int lines);
      capacity = lines;
    endfunction

    function void expect_errors();
      errors_expected = 1;
    endfunction

    function void start_random(line_t lines[$], int rate);
      pool = lines;
      random_rate = rate;
      random_on = 1;
    endfunction

    // Puts a line in the tags without a grant, for requests that cannot be
    // served and so never get one
    function void force_line(line_t line, int value);
      set_state(line, value);
      if (value != ST_I) data[line] = truth_of(line);
    endfunction

    // ------------------------------------------------------------------------
    // Line state
    // ------------------------------------------------------------------------
    function int st(line_t line);
      return state.exists(line) ? state[line] : ST_I;
    endfunction

    function void set_state(line_t line, int value);
      int old = st(line);
      if (old == ST_I && value != ST_I) begin
        valid_lines++;
        order.push_back(line);
      end
      if (old != ST_I && value == ST_I) valid_lines--;
      if (value == ST_I) state.delete(line);
      else state[line] = value;
    endfunction

    function int mshr_of(line_t line);
      foreach (mshr[i]) if (mshr[i].used && mshr[i].line == line) return i;
      return -1;
    endfunction

    function int victim_of(line_t line);
      for (int i = 0; i < victims; i++) if (victim[i].used && victim[i].line == line) return i;
      return -1;
    endfunction

    // CompAck cycle, -1 before the grant
    function longint ack_cycle(line_t line);
      int i = mshr_of(line);
      if (i < 0 || !mshr[i].done) return -1;
      return mshr[i].ack_at;
    endfunction

    function bit line_busy(line_t line);
      return mshr_of(line) >= 0 || victim_of(line) >= 0;
    endfunction

    // What the home should list for this line: 0 nothing, 1 a sharer, 2 the
    // owner, 3 either (an EvictClean on its way)
    function int home_view(line_t line);
      int v = victim_of(line);
      int s = st(line);
      if (v >= 0 && victim[v].state != ST_I) return 2;
      if (s == ST_E || s == ST_O || s == ST_M) return 2;
      if (s == ST_S) return 1;
      if (ec_live.exists(line) && ec_live[line] > 0) return 3;
      return 0;
    endfunction

    // Dirty copy
    function bit dirty_copy(line_t line, output ldata_t value);
      int v = victim_of(line);
      if (v >= 0 && (victim[v].state == ST_M || victim[v].state == ST_O)) begin
        value = victim[v].data;
        return 1;
      end
      if (st(line) == ST_M || st(line) == ST_O) begin
        value = data[line];
        return 1;
      end
      return 0;
    endfunction

    function int queued();
      return cmds.size();
    endfunction

    function bit idle();
      foreach (mshr[i]) if (mshr[i].used) return 0;
      for (int i = 0; i < victims; i++) if (victim[i].used) return 0;
      return snoops.size() == 0 && cmds.size() == 0;
    endfunction

    function void ec_mark_moot(line_t line);
      if (ec_live.exists(line) && ec_live[line] > 0) begin
        ec_live[line]--;
        ec_moot[line] = (ec_moot.exists(line) ? ec_moot[line] : 0) + 1;
      end
    endfunction

    function void ec_settle(line_t line);
      if (ec_moot.exists(line) && ec_moot[line] > 0) ec_moot[line]--;
      else if (ec_live.exists(line) && ec_live[line] > 0) ec_live[line]--;
    endfunction

    // ------------------------------------------------------------------------
    // Sending
    // ------------------------------------------------------------------------
    function void send_req(int op, int txn, line_t line, bit retain);
      msg_t m;
      m.link = L_REQ;
      m.node = node;
      m.op = op;
      m.txn = txn;
      m.line = line;
      m.retain = retain;
      mesh.send(m);
      note($sformatf("cache %0d sends %s line %0h txn %0d", node, op_name(op), line, txn));
    endfunction

    function void send_rsp(bit op, int txn, line_t line, int value, bit with_data, bit dirty);
      msg_t m;
      m.link = L_CRSP;
      m.node = node;
      m.op = op;
      m.txn = txn;
      m.line = line;
      m.state = value;
      m.data = with_data;
      m.dirty = dirty;
      mesh.send(m);
    endfunction

    function void send_data(bit kind, int txn, line_t line, int value, ldata_t line_data,
                            int hold = 0);
      msg_t m;
      bit   first = $urandom_range(1);
      m.link  = L_CDAT;
      m.node  = node;
      m.kind  = kind;
      m.txn   = txn;
      m.line  = line;
      m.state = value;
      for (int b = 0; b < 2; b++) begin
        m.beat = first ^ b[0];
        m.payload = line_data[256*m.beat+:256];
        mesh.send(m, hold);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Commands
    // ------------------------------------------------------------------------
    function void load(line_t line);
      cmd_t c;
      c.kind = C_LOAD;
      c.line = line;
      cmds.push_back(c);
    endfunction

    function void store(line_t line);
      cmd_t c;
      c.kind = C_STORE;
      c.line = line;
      cmds.push_back(c);
    endfunction

    function void evict(line_t line);
      cmd_t c;
      c.kind = C_EVICT;
      c.line = line;
      cmds.push_back(c);
    endfunction

    function void clean(line_t line);
      cmd_t c;
      c.kind = C_CLEAN;
      c.line = line;
      cmds.push_back(c);
    endfunction

    function int free_mshr();
      for (int i = 0; i < mshrs; i++) if (!mshr[i].used) return i;
      return -1;
    endfunction

    function int free_victim();
      for (int i = 0; i < victims; i++) if (!victim[i].used) return i;
      return -1;
    endfunction

    function void write_line(line_t line);
      ldata_t value = random_line_data();
      data[line]  = value;
      truth[line] = value;
    endfunction

    function void check_hit(line_t line);
      if (data[line] != truth_of(line))
        fail($sformatf("cache %0d reads line %0h in %s with a stale value", node, line,
                       state_name(st(line))));
    endfunction

    // Eviction
    function bit evict_line(line_t line);
      int s = st(line);
      int v;
      if (s == ST_S || s == ST_E) begin
        set_state(line, ST_I);
        ec_live[line] = (ec_live.exists(line) ? ec_live[line] : 0) + 1;
        send_req(OP_EVC, 0, line, 0);
        return 1;
      end
      if (s == ST_O || s == ST_M) begin
        v = free_victim();
        if (v < 0) return 0;
        victim[v].used  = 1;
        victim[v].line  = line;
        victim[v].state = s;
        victim[v].data  = data[line];
        set_state(line, ST_I);
        send_req(OP_WB, 32 + v, line, 0);
        return 1;
      end
      return 1;
    endfunction

    // Room for a miss
    function bit make_room();
      line_t line;
      int count = order.size();
      if (valid_lines + pending_misses < capacity) return 1;
      for (int k = 0; k < count; k++) begin
        line = order.pop_front();
        if (st(line) == ST_I) continue;
        if (mshr_of(line) >= 0) begin
          order.push_back(line);
          continue;
        end
        if (!evict_line(line)) begin
          order.push_front(line);
          return 0;
        end
        return valid_lines + pending_misses < capacity;
      end
      return 0;
    endfunction

    // Command done or sent
    function bit try_cmd(cmd_t c);
      int s = st(c.line);
      int i;
      if (line_busy(c.line)) return 0;
      case (c.kind)
        C_LOAD: begin
          if (s != ST_I) begin
            check_hit(c.line);
            return 1;
          end
          i = free_mshr();
          if (i < 0 || !make_room()) return 0;
          open_mshr(i, OP_RS, c.line, 0);
          return 1;
        end
        C_STORE: begin
          if (s == ST_E || s == ST_M) begin
            check_hit(c.line);
            set_state(c.line, ST_M);
            write_line(c.line);
            return 1;
          end
          i = free_mshr();
          if (i < 0) return 0;
          if (s == ST_S || s == ST_O) begin
            open_mshr(i, OP_UPG, c.line, 1);
            return 1;
          end
          if (!make_room()) return 0;
          open_mshr(i, OP_RU, c.line, 1);
          return 1;
        end
        C_EVICT: return evict_line(c.line);
        C_CLEAN: begin
          if (s != ST_M) return 1;
          i = free_mshr();
          if (i < 0) return 0;
          mshr[i] = '{default: 0};
          mshr[i].used = 1;
          mshr[i].op = OP_WB;
          mshr[i].line = c.line;
          mshr[i].sent_at = cycle;
          send_req(OP_WB, i, c.line, 1);
          return 1;
        end
        default: return 1;
      endcase
    endfunction

    function void open_mshr(int i, int op, line_t line, bit with_store);
      mshr[i] = '{default: 0};
      mshr[i].used = 1;
      mshr[i].op = op;
      mshr[i].line = line;
      mshr[i].store = with_store;
      mshr[i].sent_at = cycle;
      if (op != OP_UPG) pending_misses++;
      send_req(op, i, line, 0);
    endfunction

    // Per-line command order
    function void run_cmds();
      line_t blocked[$];
      int k = 0;
      bit skip;
      while (k < cmds.size() && k < 16) begin
        skip = 0;
        foreach (blocked[b]) if (blocked[b] == cmds[k].line) skip = 1;
        if (!skip && try_cmd(cmds[k])) cmds.delete(k);
        else begin
          blocked.push_back(cmds[k].line);
          k++;
        end
      end
    endfunction

    function void random_cmd();
      line_t line;
      int roll;
      int total = load_weight + store_weight + evict_weight + clean_weight;
      if (!random_on || pool.size() == 0 || !chance(random_rate) || cmds.size() > 4) return;
      line = pool[$urandom_range(pool.size()-1)];
      roll = $urandom_range(total - 1);

      // Half the stores go to a line held in S or O, so that Upgrades are common
      if (roll >= load_weight && roll < load_weight + store_weight && chance(50))
        foreach (state[held])
          if (state[held] == ST_S || state[held] == ST_O) begin
            line = held;
            if (chance(50)) break;
          end
      foreach (cmds[k]) if (cmds[k].line == line) return;
      if (roll < load_weight) load(line);
      else if (roll < load_weight + store_weight) store(line);
      else if (roll < load_weight + store_weight + evict_weight) begin
        if (st(line) != ST_I) evict(line);
      end else if (st(line) == ST_M) clean(line);
    endfunction

    // ------------------------------------------------------------------------
    // Messages from the home
    // ------------------------------------------------------------------------
    function void receive(msg_t m);
      int i;
      case (m.link)
        L_SNP: begin
          snoops_seen++;
          i = mshr_of(m.line);
          if (check_window && i >= 0 && mshr[i].granted)
            error("FILL_WINDOW", $sformatf("snoop for line %0h between grant and CompAck", m.line));
          m.ready = cycle + longint'(pick(snoop_delay_min, snoop_delay_max));
          snoops.push_back(m);
        end
        L_HRSP: begin
          if (m.op == HRSP_WBACK) take_wback(m);
          else take_upgrade_grant(m);
        end
        L_HDAT:  take_grant_beat(m);
        default: fail("agent got a message of an inbound link");
      endcase
    endfunction

    function void take_wback(msg_t m);
      int v;
      int i;
      if (m.txn >= 32) begin
        v = m.txn - 32;
        if (v >= victims || !victim[v].used || victim[v].line != m.line) begin
          error("RSP_NOMATCH", $sformatf("WbAck txn %0d line %0h", m.txn, m.line));
          return;
        end
        send_data(CDAT_WB, m.txn, m.line, victim[v].state, victim[v].data, writeback_hold);
        victim[v].used = 0;
        return;
      end
      i = m.txn;
      if (!mshr[i].used || mshr[i].op != OP_WB || mshr[i].line != m.line) begin
        error("RSP_NOMATCH", $sformatf("WbAck txn %0d line %0h", m.txn, m.line));
        return;
      end

      // CLEAN data, then M to E, O to S
      send_data(CDAT_WB, i, m.line, st(m.line), st(m.line) == ST_I ? '0 : data[m.line]);
      if (st(m.line) == ST_M) set_state(m.line, ST_E);
      if (st(m.line) == ST_O) set_state(m.line, ST_S);
      mshr[i].used = 0;
    endfunction

    function void take_upgrade_grant(msg_t m);
      int i = m.txn;
      if (i >= 32 || !mshr[i].used || mshr[i].line != m.line || mshr[i].op != OP_UPG ||
          mshr[i].granted) begin
        error("RSP_NOMATCH", $sformatf("UpgradeGrant txn %0d line %0h", m.txn, m.line));
        return;
      end
      mshr[i].granted = 1;
      mshr[i].state   = m.state;
      if (mshr[i].upgrade_lost) begin
        error("UPG_LOST", $sformatf("UpgradeGrant for line %0h after its SnpInv", m.line));
        mshr[i].error = 1;
      end else if (m.state != ST_E && m.state != ST_M) begin
        error("BAD_STATE", $sformatf("UpgradeGrant %s for line %0h", state_name(m.state), m.line));
        mshr[i].error = 1;
      end else begin
        set_state(m.line, m.state);
        apply_store(i);
      end
      finish_grant(i);
    endfunction

    function void take_grant_beat(msg_t m);
      int i = m.txn;
      if (i >= 32 || !mshr[i].used || mshr[i].line != m.line || mshr[i].op == OP_WB ||
          mshr[i].got[m.beat] || (mshr[i].op == OP_UPG && !mshr[i].upgrade_lost)) begin
        error("DAT_NOMATCH", $sformatf("grant beat %0d txn %0d line %0h", m.beat, m.txn, m.line));
        return;
      end
      if (mshr[i].got != 0 && mshr[i].state != m.state)
        fail($sformatf("cache %0d grant beats of line %0h carry %s and %s", node, m.line,
                       state_name(mshr[i].state), state_name(m.state)));
      mshr[i].granted = 1;
      mshr[i].got[m.beat] = 1;
      mshr[i].state = m.state;
      mshr[i].data[256*m.beat+:256] = m.payload;
      if (mshr[i].got != 2'b11) return;

      // Install, or retire in error
      if (mshr[i].op != OP_UPG || mshr[i].upgrade_lost) pending_misses--;
      if (!(mshr[i].op == OP_RS && (m.state == ST_S || m.state == ST_E)) &&
          !(mshr[i].op != OP_RS && (m.state == ST_E || m.state == ST_M))) begin
        error("BAD_STATE", $sformatf("grant %s for %s line %0h", state_name(m.state),
                                     op_name(mshr[i].op), m.line));
        mshr[i].error = 1;
      end else begin
        if (mshr[i].data != truth_of(m.line))
          fail($sformatf("cache %0d grant data of line %0h is not the last value written", node,
                         m.line));
        data[m.line] = mshr[i].data;
        set_state(m.line, m.state);
        apply_store(i);
      end
      finish_grant(i);
    endfunction

    function void apply_store(int i);
      if (!mshr[i].store) return;
      set_state(mshr[i].line, ST_M);
      write_line(mshr[i].line);
    endfunction

    function void finish_grant(int i);
      mshr[i].done   = 1;
      mshr[i].ack_at = cycle + longint'(pick(ack_delay_min, ack_delay_max));
    endfunction

    // ------------------------------------------------------------------------
    // Snoop answers
    // ------------------------------------------------------------------------
    function void answer_snoop(msg_t m);
      int v = victim_of(m.line);
      int s = st(m.line);
      int i = mshr_of(m.line);
      if (v >= 0) begin
        s = victim[v].state;
        if (s == ST_M || s == ST_O) begin
          victim_snoops++;
          send_rsp(CRSP_SNPRESP, m.txn, m.line, m.op == SNP_INV ? ST_I : ST_O, 1, 1);
          send_data(CDAT_SNP, m.txn, m.line, ST_I, victim[v].data);
          victim[v].state = m.op == SNP_INV ? ST_I : ST_O;
        end else send_rsp(CRSP_SNPRESP, m.txn, m.line, ST_I, 0, 0);
        return;
      end
      if (m.op == SNP_SHARED) begin
        case (s)
          ST_S, ST_E: begin
            send_rsp(CRSP_SNPRESP, m.txn, m.line, ST_S, 0, 0);
            set_state(m.line, ST_S);
          end
          ST_O, ST_M: begin
            send_rsp(CRSP_SNPRESP, m.txn, m.line, ST_O, 1, 1);
            send_data(CDAT_SNP, m.txn, m.line, ST_I, data[m.line]);
            set_state(m.line, ST_O);
          end
          default: send_rsp(CRSP_SNPRESP, m.txn, m.line, ST_I, 0, 0);
        endcase
        return;
      end
      if (s == ST_O || s == ST_M) begin
        send_rsp(CRSP_SNPRESP, m.txn, m.line, ST_I, 1, 1);
        send_data(CDAT_SNP, m.txn, m.line, ST_I, data[m.line]);
      end else send_rsp(CRSP_SNPRESP, m.txn, m.line, ST_I, 0, 0);
      if (s != ST_I) set_state(m.line, ST_I);

      // Lost Upgrade waits for data
      if (i >= 0 && mshr[i].op == OP_UPG && !mshr[i].granted) begin
        mshr[i].upgrade_lost = 1;
        pending_misses++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // One cycle
    // ------------------------------------------------------------------------
    function void step();
      while (snoops.size() > 0 && snoops[0].ready <= cycle) answer_snoop(snoops.pop_front());

      // CompAck after install
      foreach (mshr[i])
      if (mshr[i].used && mshr[i].done && mshr[i].ack_at <= cycle &&
          !ack_hold.exists(mshr[i].line)) begin
        send_rsp(CRSP_COMPACK, i, mshr[i].line, ST_I, 0, 0);
        mshr[i].used = 0;
      end

      random_cmd();
      run_cmds();
    endfunction
  endclass

endpackage
