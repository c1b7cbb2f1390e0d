// ============================================================================
// tests_model.svh : directed tests from the pipeline model counterexamples
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

// ============================================================================
// Constants
// ============================================================================
localparam int MODEL_RACE_SPAN   = 10;    // SnpInv offsets -SPAN to +SPAN cycles around the miss
localparam int MODEL_RACE_SETTLE = 40;    // cycles watched after the snoop and the miss answer
localparam int MODEL_IQ_MARGIN   = 3;     // cycles from EvictClean to a sample that must be empty
localparam int MODEL_IDLE_LIMIT  = `JL2_IQ_AGE_LIMIT + 400;  // cycles allowed to reach STATUS.IDLE
localparam int MODEL_C2_LIMIT    = 2000;  // cycles from the first request to the last response
localparam int MODEL_C2_MAX_LOAD = 2;     // loads issued ahead of the store, at most

localparam int MODEL_STATUS_IDLE = 1;     // STATUS bit
localparam int MODEL_STATUS_IQ   = 8;     // STATUS.IQ_ENTRIES, 4 bits from here
localparam int MODEL_STATUS_VB   = 12;    // STATUS.VICTIMS_BUSY, 4 bits from here

// ============================================================================
// Port monitor of cache 0
// ============================================================================
`define JL2_MODEL_C0 jl2_tb_top.g_cache[0].g_on

typedef enum int {
  MODEL_REQ,     // m_req
  MODEL_RSP,     // m_rsp
  MODEL_SNP,     // s_snp
  MODEL_NOTICE,  // m_core_inv
  MODEL_GRANT    // s_dat
} model_port_t;

typedef struct {
  longint      cyc;
  model_port_t port;
  int          op;
  line_t       line;
  bit [2:0]    state;
} model_evt_t;

model_evt_t model_log[$];
bit         model_mon_on;

always @(posedge clk) begin
  if (model_mon_on && rst_n) begin
    if (`JL2_MODEL_C0.m_req_valid)
      model_log.push_back('{cycle, MODEL_REQ, int'(`JL2_MODEL_C0.m_req_op),
                            line_t'(`JL2_MODEL_C0.m_req_line), 3'(`JL2_ST_I)});
    if (`JL2_MODEL_C0.m_rsp_valid)
      model_log.push_back('{cycle, MODEL_RSP, int'(`JL2_MODEL_C0.m_rsp_op),
                            line_t'(`JL2_MODEL_C0.m_rsp_line), `JL2_MODEL_C0.m_rsp_state});
    if (`JL2_MODEL_C0.s_snp_valid)
      model_log.push_back('{cycle, MODEL_SNP, int'(`JL2_MODEL_C0.s_snp_op),
                            line_t'(`JL2_MODEL_C0.s_snp_line), 3'(`JL2_ST_I)});
    if (`JL2_MODEL_C0.m_core_inv_valid)
      model_log.push_back('{cycle, MODEL_NOTICE, 0, line_t'(`JL2_MODEL_C0.m_core_inv_line),
                            3'(`JL2_ST_I)});
    if (`JL2_MODEL_C0.s_dat_valid)
      model_log.push_back('{cycle, MODEL_GRANT, 0, line_t'(`JL2_MODEL_C0.s_dat_line),
                            `JL2_MODEL_C0.s_dat_state});
  end
end

// First event of a kind since a cycle, -1 when none; op -1 matches any
function automatic longint model_first(model_port_t port, int op, line_t line, longint since);
  foreach (model_log[i])
  if (model_log[i].cyc >= since && model_log[i].port == port && model_log[i].line == line &&
        (op < 0 || model_log[i].op == op))
    return model_log[i].cyc;
  return -1;
endfunction

function automatic int model_count(model_port_t port, int op, line_t line, longint since);
  int n;
  n = 0;
  foreach (model_log[i])
  if (model_log[i].cyc >= since && model_log[i].port == port && model_log[i].line == line &&
        (op < 0 || model_log[i].op == op))
    n++;
  return n;
endfunction

// State of the first grant beat of a line since a cycle
function automatic bit [2:0] model_grant_state(line_t line, longint since);
  foreach (model_log[i])
  if (model_log[i].cyc >= since && model_log[i].port == MODEL_GRANT && model_log[i].line == line)
    return model_log[i].state;
  return `JL2_ST_I;
endfunction

// ============================================================================
// Expected contents
// ============================================================================
line_data_t model_expect[line_t];

// First use snapshots the home memory, so call it before the line is written
function automatic line_data_t model_expected(line_t line);
  if (!model_expect.exists(line)) model_expect[line] = mem_read(line);
  return model_expect[line];
endfunction

function automatic void model_write(line_t line, bit beat, beat_t data, bit [31:0] strb);
  line_data_t old;
  old = model_expected(line);
  model_expect[line] = put_beat(old, beat, merge(beat ? old[511:256] : old[255:0], data, strb));
endfunction

// ============================================================================
// Helpers
// ============================================================================
task automatic model_need(int caches, int ways, string tag, output bit ok);
  ok = NCACHES >= caches && (ways == 0 || WAYS == ways);
  if (!ok)
    tb_error($sformatf("%s needs %0d caches%s, build has %0d caches and %0d ways", tag, caches,
                       (ways == 0) ? "" : $sformatf(" of %0d ways", ways), NCACHES, WAYS));
endtask

// Cache idle with an empty queue within the limit, and no error bit
task automatic model_check_idle(int c, string tag);
  bit [31:0] st;
  bit [31:0] err;
  bit slverr;
  int waited;
  waited = 0;
  do begin
    apb_read(c, `JL2_REG_STATUS, st, slverr);
    waited += 3;
  end while ((!st[MODEL_STATUS_IDLE] || st[MODEL_STATUS_IQ+:4] != 0) && waited < MODEL_IDLE_LIMIT);
  check(st[MODEL_STATUS_IDLE], $sformatf("%s: cache %0d not idle after %0d cycles (STATUS 0x%0h)",
                                         tag, c, waited, st));
  check_eq(st[MODEL_STATUS_IQ+:4], 0, $sformatf("%s: cache %0d STATUS.IQ_ENTRIES", tag, c));
  apb_read(c, `JL2_REG_ERR_STATUS, err, slverr);
  check_eq(err, 0, $sformatf("%s: cache %0d ERR_STATUS", tag, c));
endtask

// Wait for a ticket until a cycle; returns 0 when it is still open
task automatic model_wait(int ticket, longint deadline, output core_result_t r, output bit done);
  while (!result_ready(ticket) && cycle < deadline) wait_cycles(1);
  done = result_ready(ticket);
  if (done) wait_ticket(ticket, r);
endtask

// Hand every line home through INVAL at cache 0 and compare memory
task automatic model_check_home(line_t lines[$], string tag);
  bit [2:0] st;
  foreach (lines[i]) begin
    inval(0, addr_of(lines[i]), st);
    expect_ok(st, $sformatf("%s: INVAL of line 0x%0h", tag, lines[i]));
  end
  wait_quiet();
  foreach (lines[i])
    check_line(mem_read(lines[i]), model_expected(lines[i]), $sformatf(
               "%s: home memory of line 0x%0h", tag, lines[i]));
endtask

// ============================================================================
// model_iq_victim_race
// ============================================================================
// Line A is S at cache 0 behind an O owner at cache 1, and the least recently
// used way of its set, so a LOAD of line B evicts it. SnpInv A is injected at
// every offset of the window. The eviction moves one cycle per offset while
// the snoop stays put, so the offsets where the order of SnpResp and eviction
// notice flips bracket the cycle in which the miss moves A to the victim
// buffer, and one of those two runs holds the race.
longint model_iq_cyc[$];
int     model_iq_count[$];
int     model_vb_count[$];
bit     model_polling;

task automatic model_poll_status();
  bit [31:0] st;
  bit slverr;
  while (model_polling) begin
    apb_read(0, `JL2_REG_STATUS, st, slverr);
    model_iq_cyc.push_back(cycle);
    model_iq_count.push_back(int'(st[MODEL_STATUS_IQ+:4]));
    model_vb_count.push_back(int'(st[MODEL_STATUS_VB+:4]));
  end
endtask

task automatic t_model_iq_victim_race();
  line_t lines[$];
  int runs;
  bit snoop_first[2*MODEL_RACE_SPAN+1];
  longint evict_delay[2*MODEL_RACE_SPAN+1];
  int brackets;
  bit ok;
  model_need(2, 2, "model_iq_victim_race", ok);
  if (!ok) return;
  model_mon_on = 1;
  cfg.home_random = 0;
  runs = 2 * MODEL_RACE_SPAN + 1;

  for (int k = -MODEL_RACE_SPAN; k <= MODEL_RACE_SPAN; k++) begin
    int run;
    int set;
    line_t a, b, filler;
    line_data_t d;
    bit [2:0] st;
    beat_t w;
    bit [31:0] strb;
    int pt, lt;
    hcmd_result_t p;
    core_result_t r;
    longint since, rsp_at, evc_at, notice_at, snp_at;
    int evc, iq_max, vb_max;
    string tag;
    run = k + MODEL_RACE_SPAN;
    set = run % SETS;
    a = line_at(100 + 3 * run, set);
    filler = line_at(101 + 3 * run, set);
    b = line_at(102 + 3 * run, set);
    lines.push_back(a);
    lines.push_back(filler);
    lines.push_back(b);
    tag = $sformatf("model_iq_victim_race offset %0d", k);

    // A dirty at cache 1, then S at cache 0
    w = rand_beat();
    strb = 32'h0F0F_F0F0;
    model_write(a, run % 2, w, strb);
    store(1, addr_of(a, run % 2), w, strb, st);
    expect_ok(st, {tag, ": store of A at cache 1"});
    since = cycle;
    load(0, addr_of(a, 0), 1, d, st);
    expect_ok(st, {tag, ": load of A"});
    check_line(d, model_expected(a), {tag, ": load of A"});
    check_eq(model_grant_state(a, since), `JL2_ST_S, {tag, ": grant of A at cache 0"});

    // The filler becomes the most recent way
    w = rand_beat();
    model_write(filler, 0, w, ALL_BYTES);
    store(0, addr_of(filler, 0), w, ALL_BYTES, st);
    expect_ok(st, {tag, ": store of the filler"});
    wait_quiet();

    // SnpInv A against the miss of B, STATUS sampled meanwhile
    since = cycle;
    model_iq_cyc.delete();
    model_iq_count.delete();
    model_vb_count.delete();
    model_polling = 1;
    fork
      model_poll_status();
      begin
        fork
          begin
            wait_cycles((k > 0) ? k : 0);
            nb_probe(0, `JL2_SNP_INV, a, pt);
          end
          begin
            wait_cycles((k < 0) ? -k : 0);
            nb_load(0, addr_of(b, 0), 1, lt);
          end
        join
        home_wait(pt, p);
        wait_ticket(lt, r);
        wait_cycles(MODEL_RACE_SETTLE);
        model_polling = 0;
      end
    join
    wait_quiet();

    // Snoop answer and the miss
    check_eq(p.state, `JL2_ST_I, {tag, ": SnpResp state of the SnpInv"});
    check(!p.data, {tag, ": SnpInv of an S line gave data"});
    expect_ok(r.status, {tag, ": load of B"});
    check_line(r.data, model_expected(b), {tag, ": load of B"});

    // EvictClean only after the queued invalidation is gone
    snp_at = model_first(MODEL_SNP, int'(`JL2_SNP_INV), a, since);
    rsp_at = model_first(MODEL_RSP, int'(`JL2_MRSP_SNPRESP), a, since);
    notice_at = model_first(MODEL_NOTICE, -1, a, since);
    evc = model_count(MODEL_REQ, int'(`JL2_REQ_EVC), a, since);
    evc_at = model_first(MODEL_REQ, int'(`JL2_REQ_EVC), a, since);
    iq_max = 0;
    vb_max = 0;
    foreach (model_iq_count[i]) if (model_iq_count[i] > iq_max) iq_max = model_iq_count[i];
    foreach (model_vb_count[i]) if (model_vb_count[i] > vb_max) vb_max = model_vb_count[i];
    $display("%s: SnpInv %0d, SnpResp %0d, notice %0d, EvictClean %0d, IQ %0d, victims %0d",
             tag, snp_at - since, rsp_at - since, (notice_at < 0) ? -1 : notice_at - since,
             (evc_at < 0) ? -1 : evc_at - since, iq_max, vb_max);
    check(rsp_at >= 0, {tag, ": no SnpResp for A seen at the port"});
    check(notice_at >= 0, {tag, ": no line-loss notice for A"});
    check(evc <= 1, $sformatf("%s: %0d EvictClean messages for A", tag, evc));
    if (evc_at >= 0) begin
      foreach (model_iq_cyc[i])
      if (model_iq_cyc[i] >= evc_at + MODEL_IQ_MARGIN && model_iq_count[i] != 0)
        tb_error($sformatf(
                 "%s: EvictClean of A at cycle %0d, STATUS at cycle %0d shows %0d queued entries",
                 tag, evc_at, model_iq_cyc[i], model_iq_count[i]));
    end
    snoop_first[run] = rsp_at >= 0 && notice_at >= 0 && rsp_at <= notice_at;
    evict_delay[run] = notice_at - snp_at;

    // Idle, queue empty, no error
    model_check_idle(0, tag);
  end

  // The sweep crossed the eviction cycle in steps of one cycle
  brackets = 0;
  for (int run = 0; run + 1 < runs; run++)
  if (snoop_first[run] && !snoop_first[run+1] && evict_delay[run] - evict_delay[run+1] <= 1) begin
    $display("model_iq_victim_race: the eviction cycle lies between offsets %0d and %0d",
             run - MODEL_RACE_SPAN, run + 1 - MODEL_RACE_SPAN);
    brackets++;
  end
  check(brackets > 0, "model_iq_victim_race: no pair of offsets brackets the eviction cycle");

  // Every line read back, then memory
  foreach (lines[i])
    load_check(0, lines[i], model_expected(lines[i]), $sformatf(
               "model_iq_victim_race: read back of line 0x%0h", lines[i]));
  model_check_home(lines, "model_iq_victim_race");
  model_check_idle(0, "model_iq_victim_race end");
  model_check_idle(1, "model_iq_victim_race end");
  model_mon_on = 0;
endtask

// ============================================================================
// model_store_between_loads
// ============================================================================
// LOADs, a STORE and a LOAD of one line are accepted while the ReadShared of
// the first LOAD is open, and the home grants S. CompAck must go out once the
// loads ahead of the store are served, and the store's Upgrade after it.
task automatic model_c2_round(int round, int loads, bit dirty_owner, ref line_t lines[$]);
  line_t a;
  line_data_t d, data_ahead, data_stored;
  bit [2:0] st;
  beat_t w;
  bit [31:0] strb;
  bit beat;
  int tl[MODEL_C2_MAX_LOAD];
  int ts, ta;
  core_result_t r;
  core_result_t rl[MODEL_C2_MAX_LOAD];
  core_result_t rs, ra;
  bit done;
  longint since, deadline, grant_at, ack_at, upg_at, last_at;
  string tag;
  a = line_at(200 + round, round % SETS);
  lines.push_back(a);
  tag = $sformatf("model_store_between_loads round %0d (%0d loads, owner %s)", round, loads,
                  dirty_owner ? "dirty" : "clean");

  // Cache 1 holds the line, so the ReadShared is granted S
  if (dirty_owner) begin
    w = rand_beat();
    model_write(a, 1, w, 32'hF0F0_F0F0);
    store(1, addr_of(a, 1), w, 32'hF0F0_F0F0, st);
    expect_ok(st, {tag, ": store at cache 1"});
  end else begin
    load(1, addr_of(a, 0), 1, d, st);
    expect_ok(st, {tag, ": load at cache 1"});
    check_line(d, model_expected(a), {tag, ": load at cache 1"});
  end
  wait_quiet();

  // Loads, the store and the load behind it, back to back
  data_ahead = model_expected(a);
  beat = 1'(round % 2);
  w = rand_beat();
  strb = 32'h00FF_FF0F;
  model_write(a, beat, w, strb);
  data_stored = model_expected(a);
  since = cycle;
  for (int n = 0; n < loads; n++) nb_load(0, addr_of(a, n % 2), 1, tl[n]);
  nb_store(0, addr_of(a, beat), w, strb, ts);
  nb_load(0, addr_of(a, 0), 1, ta);

  // Every answer within the limit
  deadline = since + MODEL_C2_LIMIT;
  last_at = since;
  for (int n = 0; n < loads; n++) begin
    model_wait(tl[n], deadline, rl[n], done);
    if (!done) begin
      tb_error($sformatf("%s: load %0d unanswered after %0d cycles", tag, n, MODEL_C2_LIMIT));
      cfg.timeout_cycles = int'(cycle) + 2000;
      return;
    end
    expect_ok(rl[n].status, $sformatf("%s: load %0d", tag, n));
    check_line(rl[n].data, data_ahead, $sformatf("%s: load %0d ahead of the store", tag, n));
    if (rl[n].last_cycle > last_at) last_at = rl[n].last_cycle;
  end
  model_wait(ts, deadline, rs, done);
  if (!done) begin
    tb_error($sformatf("%s: store unanswered after %0d cycles", tag, MODEL_C2_LIMIT));
    cfg.timeout_cycles = int'(cycle) + 2000;
    return;
  end
  expect_ok(rs.status, {tag, ": store"});
  if (rs.last_cycle > last_at) last_at = rs.last_cycle;
  model_wait(ta, deadline, ra, done);
  if (!done) begin
    tb_error($sformatf("%s: load behind the store unanswered after %0d cycles", tag,
                       MODEL_C2_LIMIT));
    cfg.timeout_cycles = int'(cycle) + 2000;
    return;
  end
  expect_ok(ra.status, {tag, ": load behind the store"});
  check_line(ra.data, data_stored, {tag, ": load behind the store returns the stored bytes"});
  if (ra.last_cycle > last_at) last_at = ra.last_cycle;
  wait_quiet();

  // The store and the last load waited on the open miss
  grant_at = model_first(MODEL_GRANT, -1, a, since);
  check(grant_at >= 0, {tag, ": no grant data seen"});
  check_eq(model_grant_state(a, since), `JL2_ST_S, {tag, ": granted state of the ReadShared"});
  check(rs.accept_cycle < grant_at && ra.accept_cycle < grant_at,
        $sformatf("%s: store accepted at %0d and load at %0d, grant at %0d", tag,
                  rs.accept_cycle, ra.accept_cycle, grant_at));

  // CompAck ahead of the Upgrade
  ack_at = model_first(MODEL_RSP, int'(`JL2_MRSP_COMPACK), a, since);
  upg_at = model_first(MODEL_REQ, int'(`JL2_REQ_UPG), a, since);
  $display("%s: accepted %0d..%0d, grant at %0d, CompAck at %0d, Upgrade at %0d, done at %0d",
           tag, (loads > 0) ? rl[0].accept_cycle - since : rs.accept_cycle - since,
           ra.accept_cycle - since, grant_at - since, ack_at - since, upg_at - since,
           last_at - since);
  check_eq(model_count(MODEL_REQ, int'(`JL2_REQ_RS), a, since), 1, {tag, ": ReadShared count"});
  check_eq(model_count(MODEL_REQ, int'(`JL2_REQ_UPG), a, since), 1, {tag, ": Upgrade count"});
  check_eq(model_count(MODEL_REQ, int'(`JL2_REQ_RU), a, since), 0, {tag, ": ReadUnique count"});
  check(ack_at >= 0, {tag, ": no CompAck"});
  check(ack_at >= 0 && upg_at >= 0 && ack_at < upg_at,
        $sformatf("%s: CompAck at %0d, Upgrade at %0d", tag, ack_at, upg_at));
  check(last_at - since <= MODEL_C2_LIMIT, $sformatf(
        "%s: last answer after %0d cycles, limit %0d", tag, last_at - since, MODEL_C2_LIMIT));

  model_check_idle(0, tag);
  model_check_idle(1, tag);
endtask

task automatic t_model_store_between_loads();
  line_t lines[$];
  int round;
  bit ok;
  model_need(2, 0, "model_store_between_loads", ok);
  if (!ok) return;
  model_mon_on = 1;
  cfg.home_random = 0;
  round = 0;
  for (int loads = 1; loads <= MODEL_C2_MAX_LOAD; loads++)
  for (int dirty = 0; dirty < 2; dirty++) begin
    model_c2_round(round, loads, 1'(dirty), lines);
    round++;
  end

  // Home memory holds every store
  foreach (lines[i])
    load_check(0, lines[i], model_expected(lines[i]), $sformatf(
               "model_store_between_loads: read back of line 0x%0h", lines[i]));
  model_check_home(lines, "model_store_between_loads");
  model_mon_on = 0;
endtask

// ============================================================================
// Dispatch
// ============================================================================
int model_request = -1;
bit model_finished = 1'b0;

function automatic int model_index(string name);
  case (name)
    "model_iq_victim_race": return 0;
    "model_store_between_loads": return 1;
    default: return -1;
  endcase
endfunction

task automatic run_model_test(input string name, output bit found);
  found = model_index(name) >= 0;
  if (!found) return;
  model_finished = 1'b0;
  model_request  = model_index(name);
  wait (model_finished);
endtask

// model_iq_victim_race
initial begin
  wait (model_request == 0);
  t_model_iq_victim_race();
  model_finished = 1'b1;
end

// model_store_between_loads
initial begin
  wait (model_request == 1);
  t_model_store_between_loads();
  model_finished = 1'b1;
end

// verilator lint_on UNUSEDSIGNAL
