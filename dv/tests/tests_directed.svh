// ============================================================================
// tests_directed.svh : directed tests of one cache at its ports
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
localparam bit [31:0] ALL_BYTES = 32'hFFFF_FFFF;

function automatic beat_t rand_beat();
  beat_t b;
  for (int i = 0; i < 8; i++) b[i*32+:32] = $urandom;
  return b;
endfunction

// Byte merge of a strobed beat
function automatic beat_t merge(beat_t old, beat_t data, bit [31:0] strb);
  beat_t r;
  r = old;
  for (int i = 0; i < 32; i++) if (strb[i]) r[i*8+:8] = data[i*8+:8];
  return r;
endfunction

function automatic line_data_t put_beat(line_data_t line, bit beat, beat_t data);
  line_data_t r;
  r = line;
  if (beat) r[511:256] = data;
  else r[255:0] = data;
  return r;
endfunction

// RISC-V AMO result from the old value and the operand
function automatic bit [63:0] amo_calc(bit [3:0] func, bit dword, bit [63:0] old,
                                       bit [63:0] operand);
  bit [63:0] a, b, r;
  bit a_lt_b_s, a_lt_b_u;
  a = dword ? old : {{32{old[31]}}, old[31:0]};
  b = dword ? operand : {{32{operand[31]}}, operand[31:0]};
  a_lt_b_s = $signed(a) < $signed(b);
  a_lt_b_u = dword ? (old < operand) : (old[31:0] < operand[31:0]);
  case (func)
    `JL2_AMO_ADD:  r = a + b;
    `JL2_AMO_SWAP: r = b;
    `JL2_AMO_XOR:  r = a ^ b;
    `JL2_AMO_OR:   r = a | b;
    `JL2_AMO_AND:  r = a & b;
    `JL2_AMO_MIN:  r = a_lt_b_s ? a : b;
    `JL2_AMO_MAX:  r = a_lt_b_s ? b : a;
    `JL2_AMO_MINU: r = a_lt_b_u ? old : operand;
    `JL2_AMO_MAXU: r = a_lt_b_u ? operand : old;
    default:       r = a;
  endcase
  return dword ? r : {32'h0, r[31:0]};
endfunction

// Granted state of the newest grant to a cache for a line, I when none
function automatic bit [2:0] grant_state(int c, line_t line, longint since = 0);
  bit [2:0] s;
  s = `JL2_ST_I;
  foreach (fab_log[i])
  if (fab_log[i].cyc >= since && fab_log[i].cache == c && fab_log[i].line == line &&
        (fab_log[i].chan == CH_HDAT ||
         (fab_log[i].chan == CH_HRSP && fab_log[i].op == int'(`JL2_SRSP_UPGGRANT))))
    s = fab_log[i].state;
  return s;
endfunction

function automatic int count_retain(int c, line_t line, bit retain, longint since);
  int n;
  n = 0;
  foreach (fab_log[i])
  if (fab_log[i].cyc >= since && fab_log[i].cache == c && fab_log[i].chan == CH_REQ &&
        fab_log[i].op == int'(`JL2_REQ_WB) && fab_log[i].line == line &&
        fab_log[i].flag == retain)
    n++;
  return n;
endfunction

// Requests of any kind from a cache for a line
function automatic int count_reqs(int c, line_t line, longint since);
  return count_msgs(c, CH_REQ, -1, line, since);
endfunction

task automatic expect_ok(bit [2:0] status, string what);
  check_eq(status, `JL2_RSP_OKAY, $sformatf("%s status", what));
endtask

task automatic load_check(int c, line_t line, line_data_t expected, string what);
  line_data_t d;
  bit [2:0] st;
  load(c, addr_of(line, 0), 1, d, st);
  expect_ok(st, what);
  check_line(d, expected, what);
endtask

task automatic store_line(int c, line_t line, line_data_t data);
  bit [2:0] st;
  store(c, addr_of(line, 0), data[255:0], ALL_BYTES, st);
  expect_ok(st, "store beat 0");
  store(c, addr_of(line, 1), data[511:256], ALL_BYTES, st);
  expect_ok(st, "store beat 1");
endtask

// Bring a line into S: load it (E when alone), then let the home share it
task automatic make_shared(int c, line_t line);
  line_data_t d;
  bit [2:0] st;
  hcmd_result_t p;
  load(c, addr_of(line, 0), 1, d, st);
  expect_ok(st, "load before share");
  probe(c, `JL2_SNP_SHARED, line, p);
  check_eq(p.state, `JL2_ST_S, "SnpShared of an E line, final state");
  check(!p.data, "SnpShared of an E line gave data");
endtask

// ============================================================================
// Loads
// ============================================================================
task automatic t_load_miss();
  line_t l0, l1, l2;
  line_data_t d;
  bit [2:0] st;
  longint t0;
  l0 = line_at(1, 3);
  l1 = line_at(2, 3);
  l2 = line_at(3, 4);
  t0 = cycle;

  // 32-byte load, both beats
  load(0, addr_of(l0, 0), 0, d, st);
  expect_ok(st, "load 32 beat 0");
  check(d[255:0] == mem_read(l0) [255:0], "load 32 beat 0 data");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l0, t0), 1, "ReadShared for a load miss");
  check_eq(grant_state(0, l0, t0), `JL2_ST_E, "grant to a lone reader");

  load(0, addr_of(l2, 1), 0, d, st);
  expect_ok(st, "load 32 beat 1");
  check(d[511:256] == mem_read(l2) [511:256], "load 32 beat 1 data");

  // 64-byte load starting at beat 1
  load(0, addr_of(l1, 1), 1, d, st);
  expect_ok(st, "load 64");
  check_line(d, mem_read(l1), "load 64 from beat 1");
endtask

task automatic t_load_hit();
  line_t l;
  line_data_t d;
  int t;
  core_result_t r;
  longint t0;
  l = line_at(5, 7);
  load_check(0, l, mem_read(l), "first load");
  t0 = cycle;

  for (int k = 0; k < 4; k++) begin
    nb_load(0, addr_of(l, k % 2), k >= 2, t);
    wait_ticket(t, r);
    expect_ok(r.status, "load hit");
    if (k >= 2) check_line(r.data, mem_read(l), "64-byte load hit");
    else
      check(beat_of(r.data, addr_of(l, k)) == beat_of(mem_read(l), addr_of(l, k)), "load hit data");
    check(cfg.rsp_stall_pct > 0 || r.first_cycle - r.accept_cycle <= 5, $sformatf(
          "load hit %0d: first beat %0d cycles after acceptance (accepted at %0d)",
          k,
          r.first_cycle - r.accept_cycle,
          r.accept_cycle
          ));
  end
  check_eq(count_reqs(0, l, t0), 0, "fabric requests for load hits");

  // Back-to-back hits
  begin
    int ts[8];
    for (int k = 0; k < 8; k++) nb_load(0, addr_of(l, k % 2), 0, ts[k]);
    for (int k = 0; k < 8; k++) begin
      wait_ticket(ts[k], r);
      expect_ok(r.status, "streamed load hit");
      check(beat_of(r.data, addr_of(l, k % 2)) == beat_of(mem_read(l), addr_of(l, k % 2)),
            "streamed load hit data");
    end
  end
endtask

// ============================================================================
// Stores
// ============================================================================
task automatic t_store_hit();
  line_t l;
  line_data_t exp;
  beat_t b;
  bit [2:0] st;
  longint t0;
  l   = line_at(9, 11);
  exp = mem_read(l);
  load_check(0, l, exp, "load before store");
  t0 = cycle;

  b  = rand_beat();
  store(0, addr_of(l, 0), b, ALL_BYTES, st);
  expect_ok(st, "store hit");
  exp = put_beat(exp, 0, b);
  load_check(0, l, exp, "load after store hit");
  check_eq(count_reqs(0, l, t0), 0, "fabric requests for a store to E");

  b = rand_beat();
  store(0, addr_of(l, 1), b, ALL_BYTES, st);
  expect_ok(st, "store hit M");
  exp = put_beat(exp, 1, b);
  load_check(0, l, exp, "load after store to M");
  check_eq(count_reqs(0, l, t0), 0, "fabric requests for stores to E and M");
endtask

task automatic t_store_miss();
  line_t l;
  line_data_t exp;
  beat_t b;
  bit [2:0] st;
  longint t0;
  l   = line_at(12, 13);
  exp = mem_read(l);
  t0  = cycle;
  b   = rand_beat();
  store(0, addr_of(l, 1), b, ALL_BYTES, st);
  expect_ok(st, "store miss");
  exp = put_beat(exp, 1, b);
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, l, t0), 1, "ReadUnique for a store miss");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l, t0), 0, "ReadShared for a store miss");
  load_check(0, l, exp, "load after store miss");
endtask

task automatic t_partial_store();
  line_t l;
  line_data_t exp;
  beat_t b;
  bit [31:0] strb;
  bit [2:0] st;
  int ts[16];
  core_result_t r;
  l   = line_at(14, 17);
  exp = mem_read(l);

  // Blocking partial stores, miss then hits
  for (int k = 0; k < 6; k++) begin
    b = rand_beat();
    strb = $urandom;
    if (strb == 0) strb = 32'h1;
    store(0, addr_of(l, k % 2), b, strb, st);
    expect_ok(st, "partial store");
    exp = put_beat(exp, k % 2, merge(k % 2 ? exp[511:256] : exp[255:0], b, strb));
  end
  load_check(0, l, exp, "after partial stores");

  // Streamed partial stores to one beat and both beats
  for (int k = 0; k < 16; k++) begin
    bit beat;
    beat = (k < 8) ? 1'b0 : 1'(k);
    b = rand_beat();
    strb = (32'hFF << (4 * (k % 7))) ^ $urandom;
    if (strb == 0) strb = 32'h8000_0000;
    nb_store(0, addr_of(l, beat), b, strb, ts[k]);
    exp = put_beat(exp, beat, merge(beat ? exp[511:256] : exp[255:0], b, strb));
  end
  for (int k = 0; k < 16; k++) begin
    wait_ticket(ts[k], r);
    expect_ok(r.status, "streamed partial store");
  end
  load_check(0, l, exp, "after streamed partial stores");

  // Store then load in flight together
  b = rand_beat();
  nb_store(0, addr_of(l, 0), b, 32'h0F0F_F0F0, ts[0]);
  nb_load(0, addr_of(l, 0), 1, ts[1]);
  exp = put_beat(exp, 0, merge(exp[255:0], b, 32'h0F0F_F0F0));
  wait_ticket(ts[0], r);
  expect_ok(r.status, "store before load");
  wait_ticket(ts[1], r);
  check_line(r.data, exp, "load after an in-flight store");
endtask

// ============================================================================
// Evictions
// ============================================================================
task automatic t_evict_clean();
  line_t l[$];
  int set;
  longint t0;
  int evc, wb;
  line_t victim;
  set = 21;
  t0  = cycle;
  for (int k = 0; k <= WAYS; k++) begin
    l.push_back(line_at(k + 1, set));
    load_check(0, l[k], mem_read(l[k]), "fill load");
  end
  wait_quiet();
  evc = 0;
  wb  = 0;
  foreach (l[k]) begin
    int n;
    n = count_msgs(0, CH_REQ, `JL2_REQ_EVC, l[k], t0);
    if (n > 0) victim = l[k];
    evc += n;
    wb += count_msgs(0, CH_REQ, `JL2_REQ_WB, l[k], t0);
  end
  check_eq(evc, 1, "EvictClean messages for one set overflow");
  check_eq(wb, 0, "Writebacks of clean lines");
  if (evc == 1) begin
    check(count_inv(0, victim, t0) >= 1, "line-loss notice for the evicted line");
    t0 = cycle;
    load_check(0, victim, mem_read(victim), "reload of the evicted line");
    check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, victim, t0), 1, "reload goes to the home");
  end
endtask

task automatic t_evict_dirty();
  line_t l[$];
  line_data_t data[$];
  int set;
  longint t0;
  int wb, evc;
  line_t victim;
  int vk;
  set = 22;
  t0  = cycle;
  for (int k = 0; k <= WAYS; k++) begin
    line_data_t d;
    l.push_back(line_at(k + 1, set));
    d = {rand_beat(), rand_beat()};
    data.push_back(d);
    store_line(0, l[k], d);
  end
  wait_quiet();
  wb  = 0;
  evc = 0;
  vk  = -1;
  foreach (l[k]) begin
    int n;
    n = count_msgs(0, CH_REQ, `JL2_REQ_WB, l[k], t0);
    if (n > 0) vk = k;
    wb += n;
    evc += count_msgs(0, CH_REQ, `JL2_REQ_EVC, l[k], t0);
  end
  check_eq(wb, 1, "Writebacks for one set overflow");
  check_eq(evc, 0, "EvictClean of dirty lines");
  if (vk >= 0) begin
    victim = l[vk];
    check_eq(count_retain(0, victim, 1'b1, t0), 0, "Writeback of an eviction with retain");
    check_line(mem_read(victim), data[vk], "memory after the dirty eviction");
    check(count_inv(0, victim, t0) >= 1, "line-loss notice for the evicted line");
  end
  foreach (l[k]) load_check(0, l[k], data[k], "reload after dirty eviction");
endtask

// ============================================================================
// Snoops, one per lookup result
// ============================================================================
task automatic t_snp_not_present();
  line_t l;
  hcmd_result_t p;
  l = line_at(30, 31);
  probe(0, `JL2_SNP_SHARED, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpShared of an absent line");
  check(!p.data, "SnpShared of an absent line gave data");
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of an absent line");
  check(!p.data, "SnpInv of an absent line gave data");
  load_check(0, l, mem_read(l), "load after snoops of an absent line");
endtask

task automatic t_snp_s_shared();
  line_t l;
  hcmd_result_t p;
  longint t0;
  l = line_at(32, 33);
  make_shared(0, l);
  probe(0, `JL2_SNP_SHARED, l, p);
  check_eq(p.state, `JL2_ST_S, "SnpShared of an S line");
  check(!p.data, "SnpShared of an S line gave data");
  t0 = cycle;
  load_check(0, l, mem_read(l), "load of the S line");
  check_eq(count_reqs(0, l, t0), 0, "requests for a load of an S line");
endtask

// SnpInv of an S line with room in the queue: answered at once, applied later
task automatic t_snp_s_inv_queued();
  line_t l;
  hcmd_result_t p;
  longint t0;
  int waited;
  l = line_at(34, 35);
  make_shared(0, l);
  t0 = cycle;
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of an S line");
  check(!p.data, "SnpInv of an S line gave data");
  check(IQ_DEPTH > 0 || count_inv(0, l, t0) == 1, "line-loss notice before SnpResp with no queue");

  // The queued entry is applied and the L1 told
  waited = 0;
  while (count_inv(
      0, l, t0
  ) == 0 && waited < `JL2_IQ_AGE_LIMIT + 200) begin
    @(posedge clk);
    waited++;
  end
  check(count_inv(0, l, t0) == 1, "line-loss notice after the queued invalidation");
  t0 = cycle;
  load_check(0, l, mem_read(l), "load after the apply");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l, t0), 1, "load after the apply misses");
endtask

// SnpInv floods: more than the queue holds, with hits streaming meanwhile
task automatic t_snp_s_inv_full();
  line_t l[$];
  line_t hot;
  int n;
  int pt[$];
  int lt[$];
  hcmd_result_t p;
  core_result_t r;
  longint t0;
  n = IQ_DEPTH + 3;
  for (int k = 0; k < n; k++) begin
    l.push_back(line_at(40 + k, 36 + k));
    make_shared(0, l[k]);
  end
  hot = line_at(60, 5);
  load_check(0, hot, mem_read(hot), "hot line");

  t0 = cycle;
  for (int k = 0; k < n; k++) begin
    int t;
    nb_probe(0, `JL2_SNP_INV, l[k], t);
    pt.push_back(t);
  end
  for (int k = 0; k < 24; k++) begin
    int t;
    nb_load(0, addr_of(hot, k % 2), 0, t);
    lt.push_back(t);
  end
  foreach (pt[k]) begin
    home_wait(pt[k], p);
    check_eq(p.state, `JL2_ST_I, "SnpInv of an S line in a flood");
    check(!p.data, "SnpInv of an S line gave data");
    check(p.rsp_cycle - p.sent_cycle < 200, "SnpInv answer time");
  end
  foreach (lt[k]) begin
    wait_ticket(lt[k], r);
    expect_ok(r.status, "hit during the flood");
  end
  wait_quiet();

  // Every line is gone once a FENCE has passed
  begin
    bit [2:0] st;
    fence(0, st);
    expect_ok(st, "fence after the flood");
  end
  t0 = cycle;
  foreach (l[k]) load_check(0, l[k], mem_read(l[k]), "reload after the flood");
  foreach (l[k])
    check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l[k], t0), 1, "reload after SnpInv misses");
endtask

task automatic t_snp_e();
  line_t l;
  line_data_t d;
  bit [2:0] st;
  hcmd_result_t p;
  beat_t b;
  longint t0;
  l = line_at(70, 71);
  make_shared(0, l);

  // A store to the shared line needs an Upgrade
  t0 = cycle;
  b  = rand_beat();
  store(0, addr_of(l, 0), b, ALL_BYTES, st);
  expect_ok(st, "store to S");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_UPG, l, t0), 1, "Upgrade for a store to S");
  check_eq(grant_state(0, l, t0), `JL2_ST_E, "UpgradeGrant state with no owner");
  d = put_beat(mem_read(l), 0, b);
  load_check(0, l, d, "load after the Upgrade");

  // E line and SnpInv
  l = line_at(72, 71);
  load_check(0, l, mem_read(l), "load to E");
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of an E line");
  check(!p.data, "SnpInv of an E line gave data");
  t0 = cycle;
  load_check(0, l, mem_read(l), "reload after SnpInv of E");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l, t0), 1, "reload after SnpInv of E misses");
endtask

// M and O lines through the pipe
task automatic t_snp_m_o();
  line_t l;
  line_data_t d;
  hcmd_result_t p;
  bit [2:0] st;
  beat_t b;
  longint t0;
  l = line_at(73, 74);
  d = {rand_beat(), rand_beat()};
  store_line(0, l, d);

  // M and SnpShared: O, dirty data, memory untouched
  probe(0, `JL2_SNP_SHARED, l, p);
  check_eq(p.state, `JL2_ST_O, "SnpShared of an M line");
  check(p.data && p.dirty, "SnpShared of an M line gives dirty data");
  check_line(p.snoop_data, d, "snoop data of the M line");
  check_line(mem_read(l), mem_init(l), "memory after SnpShared of M");

  // O stays readable and answers SnpShared again
  t0 = cycle;
  load_check(0, l, d, "load of the O line");
  check_eq(count_reqs(0, l, t0), 0, "requests for a load of an O line");
  probe(0, `JL2_SNP_SHARED, l, p);
  check_eq(p.state, `JL2_ST_O, "SnpShared of an O line");
  check(p.data && p.dirty, "SnpShared of an O line gives dirty data");
  check_line(p.snoop_data, d, "snoop data of the O line");

  // Store to O: Upgrade granted M
  t0 = cycle;
  b  = rand_beat();
  store(0, addr_of(l, 1), b, ALL_BYTES, st);
  expect_ok(st, "store to O");
  d = put_beat(d, 1, b);
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_UPG, l, t0), 1, "Upgrade for a store to O");
  check_eq(grant_state(0, l, t0), `JL2_ST_M, "UpgradeGrant state for an owner");

  // M and SnpInv: I with dirty data
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of an M line");
  check(p.data && p.dirty, "SnpInv of an M line gives dirty data");
  check_line(p.snoop_data, d, "snoop data of SnpInv");
  t0 = cycle;
  load_check(0, l, d, "reload after SnpInv of M");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l, t0), 1, "reload after SnpInv of M misses");

  // O and SnpInv
  store_line(0, l, ~d);
  probe(0, `JL2_SNP_SHARED, l, p);
  check_eq(p.state, `JL2_ST_O, "SnpShared before SnpInv of O");
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of an O line");
  check(p.data && p.dirty, "SnpInv of an O line gives dirty data");
  check_line(p.snoop_data, ~d, "snoop data of SnpInv of O");
  load_check(0, l, ~d, "reload after SnpInv of O");
endtask

// A dirty line waiting in the victim buffer answers snoops
task automatic t_snp_victim();
  line_t l, other;
  line_data_t d;
  hcmd_result_t p;
  longint t0;
  int k;
  l = line_at(1, 80);
  d = {rand_beat(), rand_beat()};
  store_line(0, l, d);
  t0 = cycle;
  cfg.home_hold_wb = 1;

  // Touch other lines of the set until the dirty line leaves
  k = 2;
  while (count_msgs(
      0, CH_REQ, `JL2_REQ_WB, l, t0
  ) == 0 && k < 4 * WAYS + 4) begin
    other = line_at(k, 80);
    load_check(0, other, mem_read(other), "set filler");
    k++;
  end
  wait_cycles(20);
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_WB, l, t0), 1, "Writeback of the dirty line");

  probe(0, `JL2_SNP_SHARED, l, p);
  check_eq(p.state, `JL2_ST_O, "SnpShared of an M victim");
  check(p.data && p.dirty, "SnpShared of an M victim gives dirty data");
  check_line(p.snoop_data, d, "victim snoop data");
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of an O victim");
  check(p.data && p.dirty, "SnpInv of an O victim gives dirty data");
  check_line(p.snoop_data, d, "victim snoop data after SnpInv");
  check_line(mem_read(l), d, "memory after SnpInv of the victim");

  // The Writeback then carries no data
  cfg.home_hold_wb = 0;
  wait_quiet();
  foreach (fab_log[i])
    if (fab_log[i].cyc >= t0 && fab_log[i].chan == CH_CDAT && fab_log[i].line == l &&
        fab_log[i].op == int'(`JL2_MDAT_WB))
      check_eq(fab_log[i].state, `JL2_ST_I, "Writeback data state after SnpInv");
  check_line(mem_read(l), d, "memory after the emptied Writeback");
  load_check(0, l, d, "reload of the snooped victim");
endtask

// ============================================================================
// Invalidation queue
// ============================================================================
// A store to a queued line waits for the apply and then reads the line again
task automatic t_iq_store();
  line_t l;
  line_data_t d;
  hcmd_result_t p;
  bit [2:0] st;
  beat_t b;
  longint t0;
  l = line_at(90, 91);
  make_shared(0, l);
  t0 = cycle;
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of the S line");
  b = rand_beat();
  store(0, addr_of(l, 0), b, 32'h00FF_FF00, st);
  expect_ok(st, "store to a queued line");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_UPG, l, t0), 0, "Upgrade for a queued line");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, l, t0), 1, "ReadUnique for a queued line");
  check(count_inv(0, l, t0) == 1, "line-loss notice of the queued line");
  d = mem_read(l);
  d = put_beat(d, 0, merge(d[255:0], b, 32'h00FF_FF00));
  load_check(0, l, d, "load after the store");
endtask

// ============================================================================
// Maintenance and ordering
// ============================================================================
task automatic t_fence();
  line_t l, m;
  hcmd_result_t p;
  bit [2:0] st;
  int tl, tf, tn;
  core_result_t rl, rf, rn;
  longint t0;

  // FENCE waits for an earlier miss and holds later requests
  l = line_at(100, 101);
  m = line_at(102, 103);
  nb_load(0, addr_of(l, 0), 1, tl);
  nb_simple(0, `JL2_OP_FENCE, '0, tf);
  nb_load(0, addr_of(m, 0), 1, tn);
  wait_ticket(tl, rl);
  wait_ticket(tf, rf);
  wait_ticket(tn, rn);
  expect_ok(rf.status, "fence");
  check(rf.first_cycle > rl.last_cycle, "FENCE answered before the earlier load");
  check(rn.accept_cycle > rl.last_cycle, "load after FENCE accepted before the earlier load ended");
  check_line(rn.data, mem_read(m), "load after fence");

  // Queued invalidations are applied before FENCE completes
  make_shared(0, l);
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv before fence");
  fence(0, st);
  expect_ok(st, "fence with a queued invalidation");
  t0 = cycle;
  load_check(0, l, mem_read(l), "load after fence");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l, t0), 1, "load after FENCE sees the invalidation");
endtask

task automatic t_clean();
  line_t l;
  line_data_t d;
  bit [2:0] st;
  beat_t b;
  longint t0;

  // M: Writeback with retain, the line stays as E
  l = line_at(110, 111);
  d = {rand_beat(), rand_beat()};
  store_line(0, l, d);
  t0 = cycle;
  clean(0, addr_of(l, 0) + 7, st);
  expect_ok(st, "clean of M");
  wait_quiet();
  check_eq(count_retain(0, l, 1'b1, t0), 1, "Writeback with retain for CLEAN");
  check_eq(count_reqs(0, l, t0), 1, "requests for CLEAN of M");
  check_line(mem_read(l), d, "memory after CLEAN");
  t0 = cycle;
  load_check(0, l, d, "load after CLEAN");
  b = rand_beat();
  store(0, addr_of(l, 1), b, ALL_BYTES, st);
  expect_ok(st, "store after CLEAN");
  check_eq(count_reqs(0, l, t0), 0, "requests for a load and store after CLEAN");
  d = put_beat(d, 1, b);
  load_check(0, l, d, "load after the store");

  // E: nothing to write
  l = line_at(112, 111);
  load_check(0, l, mem_read(l), "load before CLEAN of E");
  t0 = cycle;
  clean(0, addr_of(l, 0), st);
  expect_ok(st, "clean of E");
  check_eq(count_reqs(0, l, t0), 0, "requests for CLEAN of E");

  // I: gains E first
  l  = line_at(113, 111);
  t0 = cycle;
  clean(0, addr_of(l, 0), st);
  expect_ok(st, "clean of I");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, l, t0), 1, "ReadUnique for CLEAN of I");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_WB, l, t0), 0, "Writeback for CLEAN of a clean line");

  // S: gains E by Upgrade
  l = line_at(114, 111);
  make_shared(0, l);
  t0 = cycle;
  clean(0, addr_of(l, 0), st);
  expect_ok(st, "clean of S");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_UPG, l, t0), 1, "Upgrade for CLEAN of S");
  load_check(0, l, mem_read(l), "load after CLEAN of S");
endtask

task automatic t_inval();
  line_t l;
  line_data_t d;
  bit [2:0] st;
  longint t0;

  // M: Writeback, then gone
  l = line_at(120, 121);
  d = {rand_beat(), rand_beat()};
  store_line(0, l, d);
  t0 = cycle;
  inval(0, addr_of(l, 1), st);
  expect_ok(st, "inval of M");
  wait_quiet();
  check_eq(count_retain(0, l, 1'b0, t0), 1, "Writeback for INVAL of M");
  check(count_inv(0, l, t0) >= 1, "line-loss notice for INVAL");
  check_line(mem_read(l), d, "memory after INVAL");
  t0 = cycle;
  load_check(0, l, d, "load after INVAL");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l, t0), 1, "load after INVAL misses");

  // E: EvictClean
  l = line_at(122, 121);
  load_check(0, l, mem_read(l), "load before INVAL of E");
  t0 = cycle;
  inval(0, addr_of(l, 0), st);
  expect_ok(st, "inval of E");
  wait_quiet();
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_EVC, l, t0), 1, "EvictClean for INVAL of E");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_WB, l, t0), 0, "Writeback for INVAL of E");
  t0 = cycle;
  load_check(0, l, mem_read(l), "load after INVAL of E");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, l, t0), 1, "load after INVAL of E misses");

  // I: gains E, then leaves
  l  = line_at(123, 121);
  t0 = cycle;
  inval(0, addr_of(l, 0), st);
  expect_ok(st, "inval of I");
  wait_quiet();
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, l, t0), 1, "ReadUnique for INVAL of I");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_EVC, l, t0), 1, "EvictClean for INVAL of I");
endtask

task automatic t_prefetch_w();
  line_t l;
  line_data_t d;
  bit [2:0] st;
  beat_t b;
  longint t0;
  l  = line_at(130, 131);
  t0 = cycle;
  prefetch_w(0, addr_of(l, 0), st);
  expect_ok(st, "prefetch_w");
  wait_quiet();
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, l, t0), 1, "ReadUnique for PREFETCH_W");
  t0 = cycle;
  b  = rand_beat();
  store(0, addr_of(l, 0), b, ALL_BYTES, st);
  expect_ok(st, "store after prefetch_w");
  check_eq(count_reqs(0, l, t0), 0, "requests for a store after PREFETCH_W");
  d = put_beat(mem_read(l), 0, b);
  load_check(0, l, d, "load after the prefetched store");
endtask

// ============================================================================
// AMO, LR and SC
// ============================================================================
task automatic t_amo();
  line_t l;
  line_data_t exp;
  bit [2:0] st;
  bit [63:0] old, operand, value;
  addr_t a;
  for (int dword = 0; dword < 2; dword++) begin
    for (int f = 0; f <= 8; f++) begin
      l   = line_at(140 + f, 141 + dword);
      exp = mem_read(l);
      for (int k = 0; k < 3; k++) begin
        int off;
        off = dword ? 8 * int'($urandom % 8) : 4 * int'($urandom % 16);
        a = addr_of(l, 0) + addr_t'(off);
        value = exp[off*8+:64];
        if (!dword) value = {32'h0, value[31:0]};
        operand = {$urandom, $urandom};
        if (k == 1) operand = {operand[63:32] | 32'h8000_0000, operand[31:0] | 32'h8000_0000};
        if (!dword) operand = {32'h0, operand[31:0]};
        amo(0, a, dword[0], 4'(f), operand, old, st);
        expect_ok(st, $sformatf("amo func %0d size %0d", f, dword ? 8 : 4));
        check_eq(old, value, $sformatf("amo func %0d size %0d old value", f, dword ? 8 : 4));
        value = amo_calc(4'(f), dword[0], value, operand);
        if (dword) exp[off*8+:64] = value;
        else exp[off*8+:32] = value[31:0];
      end
      load_check(0, l, exp, $sformatf("line after amo func %0d", f));
    end
  end
endtask

task automatic t_lr_sc();
  line_t l;
  bit [2:0] st;
  bit [63:0] v;
  line_data_t exp;
  hcmd_result_t p;
  longint t0;

  // LR then SC succeeds
  l   = line_at(150, 151);
  exp = mem_read(l);
  lr(0, addr_of(l, 1) + 8, 1, v, st);
  expect_ok(st, "lr.d");
  check_eq(v, exp[256+64+:64], "lr.d value");
  sc(0, addr_of(l, 1) + 8, 1, 64'h1234_5678_9ABC_DEF0, st);
  check_eq(st, `JL2_RSP_OKAY, "sc.d after lr.d");
  exp[256+64+:64] = 64'h1234_5678_9ABC_DEF0;
  load_check(0, l, exp, "line after sc.d");

  // A second SC has no reservation
  sc(0, addr_of(l, 1) + 8, 1, 64'h1, st);
  check_eq(st, `JL2_RSP_SC_FAIL, "second sc.d");
  load_check(0, l, exp, "line after the failed sc.d");

  // SC with no reservation on an absent line sends nothing
  l  = line_at(152, 151);
  t0 = cycle;
  sc(0, addr_of(l, 0) + 4, 0, 64'h55, st);
  check_eq(st, `JL2_RSP_SC_FAIL, "sc.w with no reservation");
  wait_cycles(20);
  check_eq(count_reqs(0, l, t0), 0, "requests for a failing SC");

  // A snoop breaks the reservation
  l   = line_at(153, 151);
  exp = mem_read(l);
  lr(0, addr_of(l, 0) + 4, 0, v, st);
  expect_ok(st, "lr.w");
  check_eq(v, {32'h0, exp[32+:32]}, "lr.w value");
  probe(0, `JL2_SNP_INV, l, p);
  sc(0, addr_of(l, 0) + 4, 0, 64'hABCD, st);
  check_eq(st, `JL2_RSP_SC_FAIL, "sc.w after a snoop took the line");
  load_check(0, l, exp, "line after the failed sc.w");
endtask

// ============================================================================
// LR miss followed closely by an SC
// ============================================================================
`define JL2_DIR_C0 jl2_tb_top.g_cache[0].g_on

localparam int LR_SC_PLAIN       = 0;  // nothing else for the line
localparam int LR_SC_SNOOP_GRANT = 1;  // SnpInv asked for at the LR's first grant beat
localparam int LR_SC_SNOOP_FIRST = 2;  // SC after the LR response and a SnpInv

int lr_sc_ok;
int lr_sc_fail;

// Snoops sent by the home and line-loss notices given by a cache for a line
// between two cycles
function automatic int lr_sc_losses(int c, line_t line, longint from, longint to);
  int n;
  n = 0;
  foreach (fab_log[i])
  if (fab_log[i].cache == c && fab_log[i].chan == CH_SNP && fab_log[i].line == line &&
        fab_log[i].cyc >= from && fab_log[i].cyc <= to)
    n++;
  foreach (inv_log[c][i])
  if (inv_log[c][i].line == line && inv_log[c][i].cyc >= from && inv_log[c][i].cyc <= to) n++;
  return n;
endfunction

// An LR of a line that no cache holds and an SC to the same address, the
// SC taken gap cycles after the LR. Section 8 of the specification: the SC
// must succeed unless a snoop or a notice for the line falls between the
// LR's acceptance and the SC's response.
task automatic lr_sc_pair(line_t l, int offset, bit dword, int gap, int mode);
  int bytes;
  int t_lr;
  int t_sc;
  int t_probe;
  int losses;
  bit [63:0] value;
  bit [63:0] seen;
  line_data_t old;
  line_data_t exp;
  core_result_t r_lr;
  core_result_t r_sc;
  hcmd_result_t p;
  addr_t a;
  longint t0;
  string what;
  string outcome;

  bytes = dword ? 8 : 4;
  a     = addr_of(l, offset / 32) + addr_t'(offset % 32);
  old   = mem_read(l);
  value = {$urandom, $urandom};
  if (!dword) value[63:32] = '0;
  what = $sformatf("%0d-byte LR/SC at 0x%0h", bytes, a);
  t0   = cycle;

  // LR, then the SC at its cycle
  nb_lr(0, a, dword, t_lr);
  if (mode == LR_SC_SNOOP_FIRST) begin
    wait_ticket(t_lr, r_lr);
    probe(0, `JL2_SNP_INV, l, p);
    nb_sc(0, a, dword, value, t_sc);
  end else if (gap == 1) begin
    nb_sc(0, a, dword, value, t_sc);
  end else begin
    // Pushed in mid-cycle after edge E, the SC is presented from E + 1 and
    // taken at E + 2
    do @(posedge clk);
    while (!(`JL2_DIR_C0.s_core_req_valid && `JL2_DIR_C0.s_core_req_ready &&
             `JL2_DIR_C0.s_core_req_op == `JL2_OP_LR));
    repeat (gap - 2) @(posedge clk);
    @(negedge clk);
    nb_sc(0, a, dword, value, t_sc);
  end
  if (mode == LR_SC_SNOOP_GRANT) begin
    while (count_msgs(0, CH_HDAT, -1, l, t0) == 0) wait_cycles(1);
    nb_probe(0, `JL2_SNP_INV, l, t_probe);
  end
  if (mode != LR_SC_SNOOP_FIRST) wait_ticket(t_lr, r_lr);
  wait_ticket(t_sc, r_sc);
  if (mode == LR_SC_SNOOP_GRANT) home_wait(t_probe, p);

  // LR: OKAY with the memory value
  expect_ok(r_lr.status, $sformatf("%s: LR", what));
  seen = 64'(beat_of(r_lr.data, a) >> (8 * a[4:0]));
  if (!dword) seen[63:32] = '0;
  check_eq(seen, dword ? old[8*offset+:64] : {32'h0, old[8*offset+:32]}, $sformatf(
           "%s: LR value", what));
  if (mode != LR_SC_SNOOP_FIRST)
    check_eq(r_sc.accept_cycle - r_lr.accept_cycle, gap, $sformatf(
             "%s: cycles from the LR's acceptance to the SC's", what));

  // SC: OKAY unless the line was snooped or lost in between
  losses = lr_sc_losses(0, l, r_lr.accept_cycle, r_sc.last_cycle);
  check(r_sc.status == `JL2_RSP_OKAY || r_sc.status == `JL2_RSP_SC_FAIL, $sformatf(
        "%s: SC answered %0d", what, r_sc.status));
  if (losses == 0) check_eq(r_sc.status, `JL2_RSP_OKAY, $sformatf("%s: SC status", what));
  if (r_sc.status == `JL2_RSP_OKAY) lr_sc_ok++;
  else lr_sc_fail++;

  // The line as the SC left it, in the cache and in memory
  exp = old;
  if (r_sc.status == `JL2_RSP_OKAY) begin
    if (dword) exp[8*offset+:64] = value;
    else exp[8*offset+:32] = value[31:0];
  end
  load_check(0, l, exp, $sformatf("%s: line after the SC", what));
  begin
    bit [2:0] st;
    inval(0, addr_of(l), st);
    expect_ok(st, $sformatf("%s: INVAL", what));
  end
  wait_quiet();
  check_line(mem_read(l), exp, $sformatf("%s: memory after INVAL", what));
  check_eq(jl2_ref_pkg::jl2_ref_check_mem_line(longint'(l), mem_read(l), cycle), 0, $sformatf(
           "%s: memory words differing from the model", what));
  outcome = r_sc.status == `JL2_RSP_OKAY ? "OKAY" : "SC_FAIL";
  $display("lr_sc_miss: %s, SC taken at LR + %0d answered %s, %0d snoops or notices between, %0d ReadUnique",
           what, r_sc.accept_cycle - r_lr.accept_cycle, outcome, losses,
           count_msgs(0, CH_REQ, `JL2_REQ_RU, l, t0));
endtask

// Pairs: bytes, cycles from LR to SC, mode. Each takes a new line and a
// random aligned offset in it.
task automatic t_lr_sc_miss();
  int pairs[7][3] = '{
      '{8, 1, LR_SC_PLAIN},
      '{8, 2, LR_SC_PLAIN},
      '{8, 5, LR_SC_PLAIN},
      '{4, 1, LR_SC_PLAIN},
      '{4, 2, LR_SC_PLAIN},
      '{8, 1, LR_SC_SNOOP_GRANT},
      '{8, 0, LR_SC_SNOOP_FIRST}
  };
  lr_sc_ok   = 0;
  lr_sc_fail = 0;
  foreach (pairs[k]) begin
    int bytes;
    bytes = pairs[k][0];
    lr_sc_pair(line_at(300 + 2 * k, 301 + seed % 16), bytes * int'($urandom % (64 / bytes)),
               bytes == 8, pairs[k][1], pairs[k][2]);
  end
  $display("lr_sc_miss: %0d SC succeeded, %0d failed", lr_sc_ok, lr_sc_fail);
  check_eq(lr_sc_ok + lr_sc_fail, 7, "LR/SC pairs run");
endtask

// ============================================================================
// Decode errors
// ============================================================================
task automatic t_decode_err();
  line_t l;
  bit [2:0] st;
  int t;
  core_result_t r;
  longint t0;
  l  = line_at(160, 161);
  t0 = cycle;

  // Unknown ops
  for (int op = 9; op < 16; op++) begin
    issue(0, 4'(op), addr_of(l, 0), `JL2_SIZE_32, rand_beat(), ALL_BYTES, '0, 1, t);
    wait_ticket(t, r);
    check_eq(r.status, `JL2_RSP_ERROR, $sformatf("unknown op %0d", op));
  end

  // Misaligned or badly sized accesses
  issue(0, `JL2_OP_LOAD, addr_of(l, 0) + 8, `JL2_SIZE_32, '0, '0, '0, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "misaligned load");
  issue(0, `JL2_OP_LOAD, addr_of(l, 0), `JL2_SIZE_8, '0, '0, '0, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "load of 8 bytes");
  issue(0, `JL2_OP_STORE, addr_of(l, 0) + 4, `JL2_SIZE_32, rand_beat(), ALL_BYTES, '0, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "misaligned store");
  issue(0, `JL2_OP_STORE, addr_of(l, 0), `JL2_SIZE_32, rand_beat(), 32'h0, '0, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "store with no strobe");
  issue(0, `JL2_OP_AMO, addr_of(l, 0) + 2, `JL2_SIZE_4, rand_beat(), '0, `JL2_AMO_ADD, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "misaligned amo.w");
  issue(0, `JL2_OP_AMO, addr_of(l, 0) + 4, `JL2_SIZE_8, rand_beat(), '0, `JL2_AMO_ADD, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "misaligned amo.d");
  issue(0, `JL2_OP_AMO, addr_of(l, 0), `JL2_SIZE_32, rand_beat(), '0, `JL2_AMO_ADD, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "amo of 32 bytes");
  issue(0, `JL2_OP_LR, addr_of(l, 0) + 1, `JL2_SIZE_4, '0, '0, '0, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "misaligned lr.w");
  issue(0, `JL2_OP_SC, addr_of(l, 0) + 12, `JL2_SIZE_8, rand_beat(), '0, '0, 1, t);
  wait_ticket(t, r);
  check_eq(r.status, `JL2_RSP_ERROR, "misaligned sc.d");

  // No side effect
  wait_cycles(20);
  check_eq(count_reqs(0, l, t0), 0, "fabric requests for rejected requests");
  load_check(0, l, mem_read(l), "line after rejected requests");
endtask

// ============================================================================
// Registers
// ============================================================================
task automatic t_apb_regs();
  bit [31:0] v, cfg0, cfg1;
  bit err;
  int t;
  core_result_t r;
  line_t l;

  apb_read(0, `JL2_REG_ID, v, err);
  check_eq(v, `JL2_ID_VALUE, "ID");
  check(!err, "PSLVERR on ID");
  cfg0 = 32'($clog2(CAPACITY)) | (32'(WAYS) << 5) | (32'(MSHRS) << 10) | (32'(IQ_DEPTH) << 16) |
      (32'(VICTIMS) << 20) | (32'(SNOOP_DEPTH) << 24);
  apb_read(0, `JL2_REG_CONFIG, v, err);
  check_eq(v, cfg0, "CONFIG");
  cfg1 = 32'(PADDR_WIDTH);
  apb_read(0, `JL2_REG_CONFIG1, v, err);
  check_eq(v, cfg1, "CONFIG1 of node 0");
  if (NCACHES > 1) begin
    apb_read(NCACHES - 1, `JL2_REG_CONFIG1, v, err);
    check_eq(v, cfg1 | (32'(NCACHES - 1) << 8), "CONFIG1 of the last node");
  end

  // Idle status
  apb_read(0, `JL2_REG_STATUS, v, err);
  check_eq(v, 32'h3, "STATUS when idle");
  apb_read(0, `JL2_REG_ERR_STATUS, v, err);
  check_eq(v, 0, "ERR_STATUS after reset");
  apb_read(0, `JL2_REG_ERR_INFO, v, err);
  check_eq(v, 0, "ERR_INFO after reset");
  apb_read(0, `JL2_REG_IRQ_ENABLE, v, err);
  check_eq(v, 0, "IRQ_ENABLE after reset");

  // Read-only registers ignore writes
  apb_write(0, `JL2_REG_ID, 32'h0, err);
  apb_read(0, `JL2_REG_ID, v, err);
  check_eq(v, `JL2_ID_VALUE, "ID after a write");

  // IRQ_ENABLE keeps its six bits
  apb_write(0, `JL2_REG_IRQ_ENABLE, 32'hFFFF_FFFF, err);
  check(!err, "PSLVERR on IRQ_ENABLE");
  apb_read(0, `JL2_REG_IRQ_ENABLE, v, err);
  check_eq(v, 32'h3F, "IRQ_ENABLE read back");
  check(!irq[0], "irq with no error");
  apb_write(0, `JL2_REG_IRQ_ENABLE, 32'h0, err);

  // Unmapped offsets
  for (int i = 0; i < 3; i++) begin
    bit [11:0] off;
    off = (i == 0) ? 12'h024 : (i == 1) ? 12'h100 : 12'hFFC;
    apb_read(0, off, v, err);
    check(err, $sformatf("PSLVERR on unmapped offset 0x%0h", off));
    check_eq(v, 0, $sformatf("read data of unmapped offset 0x%0h", off));
    apb_write(0, off, 32'hFFFF_FFFF, err);
    check(err, $sformatf("PSLVERR on a write to unmapped offset 0x%0h", off));
  end

  // Busy status during a miss
  l = line_at(170, 171);
  nb_load(0, addr_of(l, 0), 1, t);
  wait_cycles(20);
  apb_read(0, `JL2_REG_STATUS, v, err);
  check(v[0], "STATUS.READY during a miss");
  check(!v[1], "STATUS.IDLE during a miss");
  check_eq(v[7:2], 1, "STATUS MSHRs busy during a miss");
  check_eq(v[21:16], 1, "STATUS requests outstanding during a miss");
  wait_ticket(t, r);
  wait_quiet();
  apb_read(0, `JL2_REG_STATUS, v, err);
  check_eq(v, 32'h3, "STATUS after the miss");
endtask

// Protocol errors injected by the home
task automatic t_apb_err();
  bit [31:0] v;
  bit err;
  line_t l1, l2, l3;
  addr_t a;
  l1 = line_at(180, 181);
  l2 = line_at(182, 183);
  l3 = line_at(184, 185);
  expect_proto_err++;

  // WbAck nobody asked for
  home_send_rsp(0, `JL2_SRSP_WBACK, 32, l1, 3'd0);
  wait_cycles(30);
  apb_read(0, `JL2_REG_ERR_STATUS, v, err);
  check_eq(v, 32'h1 << (`JL2_ERR_RSP_NOMATCH - 1), "ERR_STATUS after a stray WbAck");
  apb_read(0, `JL2_REG_ERR_INFO, v, err);
  check_eq(v, `JL2_ERR_RSP_NOMATCH, "ERR_INFO after a stray WbAck");
  a = addr_of(l1, 0);
  apb_read(0, `JL2_REG_ERR_ADDR, v, err);
  check_eq(v, a[31:0], "ERR_ADDR after a stray WbAck");
  apb_read(0, `JL2_REG_ERR_ADDR_HI, v, err);
  check_eq(v, 32'(a >> 32), "ERR_ADDR_HI after a stray WbAck");
  check(!irq[0], "irq while disabled");

  // Enable, then clear
  apb_write(0, `JL2_REG_IRQ_ENABLE, 32'h1 << (`JL2_ERR_RSP_NOMATCH - 1), err);
  wait_cycles(2);
  check(irq[0], "irq when enabled");
  apb_write(0, `JL2_REG_ERR_STATUS, 32'h1 << (`JL2_ERR_RSP_NOMATCH - 1), err);
  wait_cycles(2);
  apb_read(0, `JL2_REG_ERR_STATUS, v, err);
  check_eq(v, 0, "ERR_STATUS after W1C");
  check(!irq[0], "irq after W1C");

  // Stray grant data, then a second error keeps the first capture. The
  // scoreboard is off while made-up data is on the link.
  jl2_ref_pkg::sb_enable = 0;
  home_send_dat(0, 5, l2, `JL2_ST_E, 1'b0, rand_beat());
  wait_cycles(30);
  home_send_rsp(0, `JL2_SRSP_WBACK, 33, l3, 3'd0);
  wait_cycles(30);
  jl2_ref_pkg::sb_enable = 1;
  apb_read(0, `JL2_REG_ERR_STATUS, v, err);
  check_eq(v, (32'h1 << (`JL2_ERR_DAT_NOMATCH - 1)) | (32'h1 << (`JL2_ERR_RSP_NOMATCH - 1)),
           "ERR_STATUS after two errors");
  apb_read(0, `JL2_REG_ERR_INFO, v, err);
  check_eq(v, `JL2_ERR_DAT_NOMATCH, "ERR_INFO keeps the first error");
  a = addr_of(l2, 0);
  apb_read(0, `JL2_REG_ERR_ADDR, v, err);
  check_eq(v, a[31:0], "ERR_ADDR keeps the first error");
  check(irq[0], "irq with an enabled error pending");
  apb_write(0, `JL2_REG_ERR_STATUS, 32'h3F, err);
  wait_cycles(2);
  check(!irq[0], "irq after clearing every bit");

  // Credit overflow on the request link
  for (int k = 0; k < 16; k++) home_give_credit(0, 0);
  wait_cycles(60);
  apb_read(0, `JL2_REG_ERR_STATUS, v, err);
  check(v[`JL2_ERR_CRD_OVF-1], "ERR_STATUS after a credit overflow");
  apb_write(0, `JL2_REG_ERR_STATUS, 32'h3F, err);
  apb_write(0, `JL2_REG_IRQ_ENABLE, 32'h0, err);
  expect_proto_err--;

  // Still working
  load_check(0, l1, mem_read(l1), "load after protocol errors");
  store_line(0, l2, {rand_beat(), rand_beat()});
endtask

// ============================================================================
// Reset
// ============================================================================
// Random traffic on a few lines, reset at a random cycle, then the home memory decides
task automatic t_reset_mid();
  line_t lines[16];
  for (int k = 0; k < 16; k++) lines[k] = line_at(200 + k % 4, 3 + k / 4);
  for (int round = 0; round < 4; round++) begin
    int n;
    n = 20 + int'($urandom % 60);
    for (int k = 0; k < n; k++) begin
      int t;
      line_t l;
      l = lines[$urandom%16];
      case ($urandom % 6)
        0, 1: issue(0, `JL2_OP_LOAD, addr_of(l, $urandom % 2), `JL2_SIZE_64, '0, '0, '0, 0, t);
        2, 3:
        issue(0, `JL2_OP_STORE, addr_of(l, $urandom % 2), `JL2_SIZE_32, rand_beat(), $urandom, '0,
              0, t);
        4:
        issue(0, `JL2_OP_AMO, addr_of(l, 0) + 8, `JL2_SIZE_8, rand_beat(), '0, `JL2_AMO_ADD, 0, t);
        default: issue(0, `JL2_OP_CLEAN, addr_of(l, 0), `JL2_SIZE_64, '0, '0, '0, 0, t);
      endcase
    end
    wait_cycles(10 + int'($urandom % 300));
    reset_system(1 + int'($urandom % 8));

    // Caches are empty, so every line reads the home memory
    for (int k = 0; k < 16; k++) begin
      if ($urandom % 2) load_check(0, lines[k], mem_read(lines[k]), "load after reset");
    end
    store_line(0, lines[round], {rand_beat(), rand_beat()});
  end
endtask

// A request waiting at the port during reset is taken in the first ready cycle
task automatic t_reset_first();
  line_t l;
  int t;
  core_result_t r;
  hcmd_result_t p;
  l = line_at(210, 211);
  store_line(0, l, {rand_beat(), rand_beat()});
  for (int round = 0; round < 3; round++) begin
    reset_request = 2 + round * 3;
    @(posedge clk);
    while (rst_n) @(posedge clk);
    nb_load(0, addr_of(l, round % 2), 1, t);
    wait_ticket(t, r);
    expect_ok(r.status, "load issued during reset");
    check_eq(r.accept_cycle, ready_cycle[0], "load taken in the first ready cycle");
    check_line(r.data, mem_read(l), "load after reset");
  end

  // A snoop right after reset finds nothing
  reset_request = 3;
  @(posedge clk);
  while (rst_n) @(posedge clk);
  probe(0, `JL2_SNP_INV, l, p);
  check_eq(p.state, `JL2_ST_I, "snoop after reset");
  check(!p.data, "snoop after reset gave data");
endtask

// ============================================================================
// Registration
// ============================================================================
`JL2_TEST(load_miss)
`JL2_TEST(load_hit)
`JL2_TEST(store_hit)
`JL2_TEST(store_miss)
`JL2_TEST(partial_store)
`JL2_TEST(evict_clean)
`JL2_TEST(evict_dirty)
`JL2_TEST(snp_not_present)
`JL2_TEST(snp_s_shared)
`JL2_TEST(snp_s_inv_queued)
`JL2_TEST(snp_s_inv_full)
`JL2_TEST(snp_e)
`JL2_TEST(snp_m_o)
`JL2_TEST(snp_victim)
`JL2_TEST(iq_store)
`JL2_TEST(fence)
`JL2_TEST(clean)
`JL2_TEST(inval)
`JL2_TEST(prefetch_w)
`JL2_TEST(amo)
`JL2_TEST(lr_sc)
`JL2_TEST(lr_sc_miss)
`JL2_TEST(decode_err)
`JL2_TEST(apb_regs)
`JL2_TEST(apb_err)
`JL2_TEST(reset_mid)
`JL2_TEST(reset_first)

// CLEAN every way of one set with data credits held back, then a miss to the
// set: the miss must complete once the Writeback data can leave
task automatic t_clean_pin_set();
  line_t d;
  int tc[16];
  int td;
  core_result_t r;
  cfg.timeout_cycles = 30000;
  cfg.dat_credits = 0;
  reset_system();
  wait_ready();
  d = line_at(WAYS + 1, 0);
  for (int w = 0; w < WAYS; w++) store_line(0, line_at(w + 1, 0), {rand_beat(), rand_beat()});
  for (int w = 0; w < WAYS; w++) nb_simple(0, `JL2_OP_CLEAN, addr_of(line_at(w + 1, 0), 0), tc[w]);
  nb_load(0, addr_of(d, 0), 1'b0, td);
  for (int w = 0; w < WAYS; w++) begin
    wait_ticket(tc[w], r);
    expect_ok(r.status, "clean");
  end
  wait_cycles(50);
  for (int k = 0; k < 8; k++) home_give_credit(0, 2);
  wait_ticket(td, r);
  expect_ok(r.status, "load after the pinned set");
endtask
`JL2_TEST(clean_pin_set)

// CLEANs pin PINS ways of one set while the data link has no credit, so the
// Writeback data of every pin waits and its way stays pinned. PINS is one less
// than the ways, the victim slots and the MSHRs, so one victim slot and one
// MSHR stay free. The other ways hold clean lines, loaded after the CLEANs
// were answered, so the last one is the most recently used. A LOAD then
// misses in the set. It may take only an unpinned way, so it must complete
// before any data credit is given, with an EvictClean of an unpinned line,
// and no pinned line may see a request until its Writeback data has left.
// Messages of a channel for any of a list of lines since a cycle
function automatic int count_msgs_of(int c, chan_t ch, int op, line_t lines[$], longint since);
  int n;
  n = 0;
  foreach (lines[k]) n += count_msgs(c, ch, op, lines[k], since);
  return n;
endfunction

task automatic t_clean_pin_victim();
  int pins;
  int tc[$];
  int td;
  int evc_free;
  int req_pinned;
  int wb_beats;
  longint t0;
  line_t d;
  line_t pinned[$];
  line_t unpinned[$];
  line_data_t ld;
  bit [2:0] st;
  core_result_t r;
  pins = WAYS - 1;
  if (VICTIMS - 1 < pins) pins = VICTIMS - 1;
  if (MSHRS - 1 < pins) pins = MSHRS - 1;
  if (pins < 1) begin
    tb_error("clean_pin_victim needs two ways, two victim slots and two MSHRs");
    return;
  end
  cfg.timeout_cycles = 30000;
  cfg.dat_credits = 0;
  reset_system();
  wait_ready();
  for (int w = 0; w < WAYS; w++) begin
    if (w < pins) pinned.push_back(line_at(w + 1, 0));
    else unpinned.push_back(line_at(w + 1, 0));
  end
  d = line_at(WAYS + 1, 0);

  // Dirty lines to pin, answered CLEANs, then the clean lines, last one last
  foreach (pinned[k]) store_line(0, pinned[k], {rand_beat(), rand_beat()});
  foreach (pinned[k]) begin
    int t;
    nb_simple(0, `JL2_OP_CLEAN, addr_of(pinned[k], 0), t);
    tc.push_back(t);
  end
  foreach (tc[k]) begin
    wait_ticket(tc[k], r);
    expect_ok(r.status, "clean_pin_victim CLEAN");
  end
  foreach (unpinned[k]) begin
    load(0, addr_of(unpinned[k], 0), 1, ld, st);
    expect_ok(st, "clean_pin_victim load of an unpinned line");
  end

  // The miss, with every pin still held
  t0 = cycle;
  nb_load(0, addr_of(d, 0), 1'b1, td);
  wait_cycles(400);
  check(result_ready(td), $sformatf(
        "clean_pin_victim: LOAD miss not answered 400 cycles after issue with %0d of %0d ways pinned",
        pins,
        WAYS
        ));
  wait_ticket(td, r);
  expect_ok(r.status, "clean_pin_victim LOAD miss");
  check_line(r.data, mem_read(d), "clean_pin_victim LOAD miss");
  evc_free   = count_msgs_of(0, CH_REQ, `JL2_REQ_EVC, unpinned, t0);
  req_pinned = count_msgs_of(0, CH_REQ, -1, pinned, t0);
  wb_beats   = count_msgs_of(0, CH_CDAT, `JL2_MDAT_WB, pinned, 0);
  $display(
      "clean_pin_victim: %0d of %0d ways pinned, %0d Writeback beats out, miss answered %0d cycles after issue, EvictClean of unpinned lines %0d, requests of pinned lines %0d",
      pins, WAYS, wb_beats, r.last_cycle - t0, evc_free, req_pinned);
  check_eq(wb_beats, 0, "clean_pin_victim: Writeback beats before any data credit");
  check_eq(evc_free, 1, "clean_pin_victim: EvictClean of unpinned lines for the miss");
  check_eq(req_pinned, 0, "clean_pin_victim: requests of pinned lines while pinned");

  // The pins leave once the data link has credits, and the lines stay
  for (int k = 0; k < 2 * pins; k++) home_give_credit(0, 2);
  wait_quiet();
  wb_beats = count_msgs_of(0, CH_CDAT, `JL2_MDAT_WB, pinned, 0);
  check_eq(wb_beats, 2 * pins, "clean_pin_victim: Writeback beats after the data credits");
  foreach (pinned[k]) begin
    longint since;
    since = cycle;
    load_check(0, pinned[k], mem_read(pinned[k]),
               "clean_pin_victim load of a formerly pinned line");
    check_eq(count_reqs(0, pinned[k], since), 0, $sformatf(
             "clean_pin_victim: requests of pinned line %0d when loaded after its CLEAN", k));
  end
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, "clean_pin_victim: reference model errors");
endtask
`JL2_TEST(clean_pin_victim)
