// ============================================================================
// tests_review_owner.svh : clean victims under SnpShared, Upgrade from O
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

// ============================================================================
// Constants
// ============================================================================
localparam int RO_ROUNDS      = 4;    // lines per test
localparam int RO_DRAIN_LIMIT = 32;   // misses allowed to use up the request credits
localparam int RO_VICTIM_WAIT = 200;  // cycles allowed for the line to reach the victim buffer
localparam int RO_SNOOP_WAIT  = 400;  // cycles allowed for the SnpResp of the victim
localparam int RO_HOLD_AFTER  = 100;  // cycles the victim keeps waiting after its snoop

// ============================================================================
// Helpers
// ============================================================================
// Request credits a cache holds, lent by the home and not yet used
function automatic int ro_req_credits(int c);
  return jl2_tb_top.u_home.req_lent[c];
endfunction

function automatic string ro_state_name(bit [2:0] st);
  case (st)
    `JL2_ST_I: return "I";
    `JL2_ST_S: return "S";
    `JL2_ST_E: return "E";
    `JL2_ST_O: return "O";
    `JL2_ST_M: return "M";
    default:   return "?";
  endcase
endfunction

function automatic string ro_states(bit [7:0] seen);
  string s;
  s = "";
  for (int st = 0; st < 8; st++)
  if (seen[st]) s = {s, (s == "") ? "" : " ", ro_state_name(3'(st))};
  return (s == "") ? "none" : s;
endfunction

// Last SnpResp of a cache for a line since a cycle; returns how many were sent
function automatic int ro_snp_resp(int c, line_t line, longint since, output bit [2:0] state,
                                   output bit data);
  int n;
  n = 0;
  state = `JL2_ST_I;
  data = 1'b0;
  foreach (fab_log[i])
  if (fab_log[i].cyc >= since && fab_log[i].cache == c && fab_log[i].chan == CH_CRSP &&
        fab_log[i].op == int'(`JL2_MRSP_SNPRESP) && fab_log[i].line == line) begin
    state = fab_log[i].state;
    data  = fab_log[i].flag;
    n++;
  end
  return n;
endfunction

// Data states of the Writeback beats of a cache for a line since a cycle
function automatic bit [7:0] ro_wb_data_states(int c, line_t line, longint since);
  bit [7:0] seen;
  seen = '0;
  foreach (fab_log[i])
  if (fab_log[i].cyc >= since && fab_log[i].cache == c && fab_log[i].chan == CH_CDAT &&
        fab_log[i].op == int'(`JL2_MDAT_WB) && fab_log[i].line == line)
    seen[fab_log[i].state] = 1'b1;
  return seen;
endfunction

// States of a line seen in the victim buffer of a cache, sampled every
// cycle, as a set and in order of change
bit       ro_sampling;
bit [7:0] ro_victim_seen;
string    ro_victim_order;

task automatic ro_sample_victim(int c, line_t line);
  int last;
  ro_victim_seen  = '0;
  ro_victim_order = "";
  last = -1;
  while (ro_sampling) begin
    int code;
    code = mt_code(c, line);
    if (code >= 0 && (code & MT_IN_VICTIM) != 0 && (code & MT_IN_TAGS) == 0) begin
      ro_victim_seen[code&7] = 1'b1;
      if ((code & 7) != last)
        ro_victim_order = {ro_victim_order, (last < 0) ? "" : " ", ro_state_name(3'(code & 7))};
      last = code & 7;
    end
    wait_cycles(1);
  end
endtask

// ============================================================================
// review_victim_snp_shared
// ============================================================================
// A clean line of cache 0 (E, or S beside cache 1) leaves for the victim
// buffer while cache 0 has no request credit, so its EvictClean waits. A
// SnpShared then finds the line there: from the ReadShared of cache 1 for
// the E line, from a home probe for the S line. The victim must answer
// SnpResp S without data, stay clean, and leave by EvictClean once the
// credit returns.
task automatic ro_victim_round(int k, bit shared_first);
  string        what;
  line_t        line;
  line_t        miss;
  int           set;
  int           drained;
  int           waited;
  int           t_miss;
  int           t_read;
  core_result_t r;
  hcmd_result_t p;
  longint       since;
  bit [2:0]     start_state;
  bit [2:0]     rsp_state;
  bit           rsp_data;
  int           rsps;
  int           evcs;
  int           wbs;
  int           beats;
  bit [2:0]     st;
  line_data_t   d;

  what = $sformatf("review_victim_snp_shared %s %0d", shared_first ? "S" : "E", k);
  set  = 40 + 3 * k;
  line = line_at(1, set);

  // Line into E, or into S beside cache 1
  load_check(0, line, mem_read(line), {what, ": first load"});
  if (shared_first) load_check(1, line, mem_read(line), {what, ": load of cache 1"});
  start_state = shared_first ? `JL2_ST_S : `JL2_ST_E;
  check(mt_state(0, line) == start_state, $sformatf(
        "%s: line is %s before the eviction, expected %s", what, mt_state_str(0, line),
        ro_state_name(start_state)));

  // Set full, the line first in PLRU order
  for (int w = 2; w <= WAYS; w++) load(0, addr_of(line_at(w, set)), 1, d, st);
  wait_quiet();

  // Request credits of cache 0 used up by misses to empty sets
  cfg.req_crd_hold[0] = 1'b1;
  wait_cycles(8);
  drained = 0;
  while (ro_req_credits(0) > 0 && drained < RO_DRAIN_LIMIT) begin
    load(0, addr_of(line_at(7, 256 + 40 * k + drained)), 1, d, st);
    drained++;
  end
  check(ro_req_credits(0) == 0, $sformatf(
        "%s: cache 0 still holds %0d request credits", what, ro_req_credits(0)));

  // The miss that evicts the line waits for credit, and so does the EvictClean
  since = cycle;
  ro_sampling = 1'b1;
  fork
    ro_sample_victim(0, line);
  join_none
  miss = line_at(WAYS + 1, set);
  nb_load(0, addr_of(miss), 1, t_miss);
  waited = 0;
  while ((mt_code(0, line) & MT_IN_VICTIM) == 0 && waited < RO_VICTIM_WAIT) begin
    wait_cycles(1);
    waited++;
  end
  check((mt_code(0, line) & MT_IN_VICTIM) != 0 && (mt_code(0, line) & MT_IN_TAGS) == 0,
        $sformatf("%s: line is %s, not in the victim buffer", what, mt_state_str(0, line)));
  check(mt_state(0, line) == start_state, $sformatf(
        "%s: victim is %s, expected %s", what, mt_state_str(0, line), ro_state_name(start_state)));

  // SnpShared on the victim
  t_read = 0;
  if (shared_first) begin
    probe(0, `JL2_SNP_SHARED, line, p);
    check(p.state == `JL2_ST_S && !p.data, $sformatf(
          "%s: probe answered %s, data %0d, expected S without data", what, ro_state_name(
          p.state), p.data));
  end else begin
    nb_load(1, addr_of(line), 1, t_read);
    waited = 0;
    while (ro_snp_resp(0, line, since, rsp_state, rsp_data) == 0 && waited < RO_SNOOP_WAIT) begin
      wait_cycles(1);
      waited++;
    end
  end
  wait_cycles(RO_HOLD_AFTER);
  check(count_msgs(0, CH_REQ, `JL2_REQ_EVC, line, since) == 0 &&
        (mt_code(0, line) & MT_IN_VICTIM) != 0, $sformatf(
        "%s: victim left before the credit returned (%s)", what, mt_state_str(0, line)));
  check(mt_state(0, line) == `JL2_ST_S, $sformatf(
        "%s: victim is %s after SnpShared, expected S", what, mt_state_str(0, line)));

  // Credit back: the miss and the EvictClean leave
  cfg.req_crd_hold[0] = 1'b0;
  wait_ticket(t_miss, r);
  expect_ok(r.status, {what, ": evicting miss"});
  if (!shared_first) begin
    wait_ticket(t_read, r);
    expect_ok(r.status, {what, ": load of cache 1"});
    check_line(r.data, mem_read(line), {what, ": load of cache 1"});
  end
  wait_quiet();
  ro_sampling = 1'b0;
  wait_cycles(2);

  // Answer and messages by the state table
  rsps  = ro_snp_resp(0, line, since, rsp_state, rsp_data);
  evcs  = count_msgs(0, CH_REQ, `JL2_REQ_EVC, line, since);
  wbs   = count_msgs(0, CH_REQ, `JL2_REQ_WB, line, since);
  beats = count_msgs(0, CH_CDAT, -1, line, since);
  check(rsps == 1, $sformatf("%s: %0d SnpResp from cache 0, expected 1", what, rsps));
  check(rsp_state == `JL2_ST_S && !rsp_data, $sformatf(
        "%s: SnpResp %s with data %0d, expected S without data", what, ro_state_name(rsp_state),
        rsp_data));
  check(beats == 0, $sformatf("%s: %0d data beats from a clean victim", what, beats));
  check(evcs == 1 && wbs == 0, $sformatf(
        "%s: victim left by %0d EvictClean and %0d Writeback, expected one EvictClean", what, evcs,
        wbs));
  check((ro_victim_seen & ~(8'(1) << `JL2_ST_E | 8'(1) << `JL2_ST_S)) == 0, $sformatf(
        "%s: victim states %s, expected only E and S", what, ro_states(ro_victim_seen)));
  check(ro_victim_seen[`JL2_ST_S], $sformatf(
        "%s: victim never seen in S (states %s)", what, ro_states(ro_victim_seen)));

  // Final states, directory and memory
  check(mt_state(0, line) == `JL2_ST_I && mt_state(1, line) == `JL2_ST_S, $sformatf(
        "%s: final states %s and %s, expected I and S", what, mt_state_str(0, line),
        mt_state_str(1, line)));
  void'(mt_check_directory(line, what));
  check(jl2_ref_pkg::jl2_ref_check_mem(longint'(line), mem_read(line), cycle) == 0,
        {what, ": home memory differs from the model"});
  $display(
      "%s: %0d misses drained the credits, victim states %s, SnpResp %s data %0d, %0d EvictClean, %0d Writeback, %0d data beats, final %s and %s",
      what, drained, ro_victim_order, ro_state_name(rsp_state), rsp_data, evcs, wbs,
      beats, mt_state_str(0, line), mt_state_str(1, line));
endtask

task automatic t_review_victim_snp_shared();
  bit ok;
  review_need_caches(2, "review_victim_snp_shared", ok);
  if (!ok) return;
  for (int k = 0; k < RO_ROUNDS; k++) ro_victim_round(k, k % 2 == 1);
  review_model_ok("review_victim_snp_shared");
endtask
`JL2_TEST(review_victim_snp_shared)

// ============================================================================
// review_upgrade_owner_evict
// ============================================================================
// Cache 0 holds a dirty line in O beside a sharer in cache 1. PREFETCH_W
// sends an Upgrade, which the home grants M because the requester held O.
// The line is then evicted, and its dirty data must reach the home memory.
task automatic ro_upgrade_round(int k);
  string      what;
  line_t      line;
  int         set;
  line_data_t data;
  line_data_t d;
  bit [2:0]   st;
  bit [2:0]   start_state;
  bit [2:0]   granted;
  bit [2:0]   after;
  bit [2:0]   sharer_after;
  longint     since;
  longint     evict_since;
  int         upgs;
  int         rus;
  int         wbs;
  int         evcs;
  int         fills;
  bit [7:0]   wb_states;

  what = $sformatf("review_upgrade_owner_evict %0d", k);
  set  = 60 + 3 * k;
  line = line_at(1, set);
  data = {rand_beat(), rand_beat()};

  // Dirty line in cache 0, shared by cache 1
  store_line(0, line, data);
  load_check(1, line, data, {what, ": load of cache 1"});
  start_state = mt_state(0, line);
  check(start_state == `JL2_ST_O && mt_state(1, line) == `JL2_ST_S, $sformatf(
        "%s: states %s and %s before PREFETCH_W, expected O and S", what, mt_state_str(0, line),
        mt_state_str(1, line)));

  // Upgrade from O
  since = cycle;
  prefetch_w(0, addr_of(line), st);
  expect_ok(st, {what, ": PREFETCH_W"});
  wait_quiet();
  upgs         = count_msgs(0, CH_REQ, `JL2_REQ_UPG, line, since);
  rus          = count_msgs(0, CH_REQ, `JL2_REQ_RU, line, since);
  granted      = grant_state(0, line, since);
  after        = mt_state(0, line);
  sharer_after = mt_state(1, line);
  check(upgs == 1 && rus == 0, $sformatf(
        "%s: PREFETCH_W on O sent %0d Upgrade and %0d ReadUnique, expected one Upgrade", what,
        upgs, rus));
  check(granted == `JL2_ST_M, $sformatf(
        "%s: UpgradeGrant in %s, expected M for a requester in O", what, ro_state_name(granted)));
  check(after == `JL2_ST_M && sharer_after == `JL2_ST_I, $sformatf(
        "%s: states %s and %s after the UpgradeGrant, expected M and I", what, mt_state_str(
        0, line), mt_state_str(1, line)));

  // Eviction by other lines of the set
  evict_since = cycle;
  fills = 0;
  for (int w = 2; w <= 2 * WAYS + 2 && (mt_code(0, line) & (MT_IN_TAGS | MT_IN_VICTIM)) != 0;
       w++) begin
    load(0, addr_of(line_at(w, set)), 1, d, st);
    fills++;
  end
  wait_quiet();
  wbs       = count_msgs(0, CH_REQ, `JL2_REQ_WB, line, evict_since);
  evcs      = count_msgs(0, CH_REQ, `JL2_REQ_EVC, line, evict_since);
  wb_states = ro_wb_data_states(0, line, evict_since);
  check(mt_state(0, line) == `JL2_ST_I, $sformatf(
        "%s: line still %s after %0d fills", what, mt_state_str(0, line), fills));
  check(wbs == 1 && evcs == 0, $sformatf(
        "%s: eviction sent %0d Writeback and %0d EvictClean, expected one Writeback", what, wbs,
        evcs));
  check(wb_states == (8'(1) << `JL2_ST_M), $sformatf(
        "%s: Writeback data states %s, expected M", what, ro_states(wb_states)));

  // Dirty data in the home memory
  check_line(mem_read(line), data, {what, ": home memory after the eviction"});
  check(jl2_ref_pkg::jl2_ref_check_mem(longint'(line), mem_read(line), cycle) == 0,
        {what, ": home memory differs from the model"});
  void'(mt_check_directory(line, what));
  load_check(1, line, data, {what, ": reload by cache 1"});
  $display(
      "%s: cache 0 %s beside cache 1 S, PREFETCH_W sent %0d Upgrade, UpgradeGrant %s, then %s and %s; %0d fills sent %0d Writeback (data %s) and %0d EvictClean; memory %s",
      what, ro_state_name(start_state), upgs, ro_state_name(granted), ro_state_name(after),
      ro_state_name(sharer_after), fills, wbs, ro_states(wb_states), evcs,
      (mem_read(line) == data) ? "holds the dirty data" : "lost the dirty data");
endtask

task automatic t_review_upgrade_owner_evict();
  bit ok;
  review_need_caches(2, "review_upgrade_owner_evict", ok);
  if (!ok) return;
  for (int k = 0; k < RO_ROUNDS; k++) ro_upgrade_round(k);
  review_model_ok("review_upgrade_owner_evict");
endtask
`JL2_TEST(review_upgrade_owner_evict)

// verilator lint_on UNUSEDSIGNAL
