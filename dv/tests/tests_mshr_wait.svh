// ============================================================================
// tests_mshr_wait.svh : hits beside a full MSHR file, LOAD behind an LR
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

// ============================================================================
// Constants
// ============================================================================
localparam int MW_HIT_LINES   = 16;    // resident lines, two sets apart
localparam int MW_HITS        = 64;    // load hits in the stream
localparam int MW_SKIP        = 8;     // stream start left out of the rate
localparam int MW_HIT_LIMIT   = 5;     // cycles from acceptance to the first beat
localparam int MW_FAR_LATENCY = 1000;  // home latency that keeps every grant out of the stream
localparam int MW_UPG_LATENCY = 200;   // home latency that keeps an Upgrade open
localparam int MW_SNP_HOLD    = 30;    // cycles a SnpInv waits at the home

// ============================================================================
// hit_mshr_full
// ============================================================================
// Every MSHR holds a miss and one more miss waits for a free MSHR. A stream
// of 32-byte load hits must still be accepted one per cycle, each with its
// first beat within 5 cycles of acceptance.
task automatic t_hit_mshr_full();
  line_t        hits[$];
  int           misses[$];
  int           tickets[$];
  longint       acc[$];
  line_data_t   d;
  bit   [  2:0] st;
  bit   [ 31:0] status;
  bit           err;
  int           t;
  int           worst;
  int           busy;
  int           open;
  longint       span;
  real          rate;
  core_result_t r;

  cfg.rsp_stall_pct = 0;
  cfg.req_gap_pct   = 0;
  for (int i = 0; i < MW_HIT_LINES; i++) begin
    hits.push_back(line_at(5, 2 * i));
    load(0, addr_of(hits[i]), 1, d, st);
  end
  wait_quiet();

  // Every MSHR busy, one more miss parked
  cfg.home_random  = 0;
  cfg.home_latency = MW_FAR_LATENCY;
  for (int i = 0; i <= MSHRS; i++) begin
    nb_load(0, addr_of(line_at(9, 2 * i + 1)), 1, t);
    misses.push_back(t);
  end
  wait_cycles(60);
  apb_read(0, `JL2_REG_STATUS, status, err);
  busy = int'(status[7:2]);
  open = int'(status[21:16]);
  check(busy == MSHRS && open == MSHRS + 1, $sformatf(
        "hit_mshr_full: %0d MSHRs busy and %0d requests open, expected %0d and %0d", busy, open,
        MSHRS, MSHRS + 1));

  // Hit stream
  for (int i = 0; i < MW_HITS; i++) begin
    nb_load(0, addr_of(hits[i%MW_HIT_LINES], 0), 0, t);
    tickets.push_back(t);
  end
  worst = 0;
  foreach (tickets[i]) begin
    wait_ticket(tickets[i], r);
    expect_ok(r.status, "hit_mshr_full: load hit");
    acc.push_back(r.accept_cycle);
    if (int'(r.first_cycle - r.accept_cycle) > worst) worst = int'(r.first_cycle - r.accept_cycle);
  end
  check(!result_ready(misses[MSHRS]), "hit_mshr_full: the parked miss was answered during the stream");
  span = acc[MW_HITS-1] - acc[MW_SKIP];
  rate = real'(MW_HITS - 1 - MW_SKIP) / real'(span);
  $display(
      "hit_mshr_full: %0d MSHRs busy, %0d requests open; %0d hits at %0.3f per cycle (%0d in %0d cycles), first beat at most %0d cycles after acceptance",
      busy, open, MW_HITS, rate, MW_HITS - 1 - MW_SKIP, span, worst);
  check(span <= longint'(MW_HITS - 1 - MW_SKIP), $sformatf(
        "hit_mshr_full: %0.3f hits per cycle, target 1", rate));
  check(worst <= MW_HIT_LIMIT, $sformatf(
        "hit_mshr_full: first beat %0d cycles after acceptance, limit %0d", worst, MW_HIT_LIMIT));

  foreach (misses[i]) begin
    wait_ticket(misses[i], r);
    expect_ok(r.status, "hit_mshr_full: miss");
  end
  cfg.home_latency = 80;
  review_model_ok("hit_mshr_full");
endtask
`JL2_TEST(hit_mshr_full)

// ============================================================================
// lr_load_order
// ============================================================================
// Cache 0 holds a line in S. An LR sends an Upgrade that the home keeps
// open, and a LOAD of the same line follows a few cycles later. The LOAD
// must be answered after the LR. In the second part cache 1 stores to the
// line first, so the LR gets the line with data, and the LOAD must return
// the stored bytes like the LR.
task automatic mw_share(line_t line, string what);
  line_data_t d;
  bit [2:0] st;
  load(0, addr_of(line), 1, d, st);
  expect_ok(st, {what, ": load of cache 0"});
  load(1, addr_of(line), 1, d, st);
  expect_ok(st, {what, ": load of cache 1"});
  check(mt_state(0, line) == `JL2_ST_S, $sformatf(
        "%s: cache 0 holds the line in %s, expected S", what, mt_state_str(0, line)));
endtask

task automatic mw_order_round(int k);
  string        what;
  line_t        line;
  addr_t        a;
  int           offset;
  int           t_lr;
  int           t_ld;
  core_result_t r_lr;
  core_result_t r_ld;
  bit   [63:0]  lr_value;
  bit   [63:0]  ld_value;
  longint       since;

  offset = 2 + k;
  what   = $sformatf("lr_load_order %0d", k);
  line   = line_at(3, 100 + k);
  a      = addr_of(line) + 8;
  mw_share(line, what);

  since            = cycle;
  cfg.home_random  = 0;
  cfg.home_latency = MW_UPG_LATENCY;
  nb_lr(0, a, 1, t_lr);
  wait_cycles(offset);
  nb_load(0, addr_of(line), 0, t_ld);
  wait_ticket(t_lr, r_lr);
  wait_ticket(t_ld, r_ld);
  expect_ok(r_lr.status, {what, ": LR"});
  expect_ok(r_ld.status, {what, ": LOAD"});
  lr_value = 64'(beat_of(r_lr.data, a) >> (8 * a[4:0]));
  ld_value = r_ld.data[127:64];
  $display(
      "%s: LOAD accepted %0d cycles after the LR, LR answered at %0d, LOAD at %0d, %0d Upgrade",
      what, r_ld.accept_cycle - r_lr.accept_cycle, r_lr.first_cycle, r_ld.first_cycle,
      count_msgs(0, CH_REQ, `JL2_REQ_UPG, line, since));
  check(r_ld.first_cycle > r_lr.first_cycle, $sformatf(
        "%s: LOAD answered at %0d, before the earlier LR at %0d", what, r_ld.first_cycle,
        r_lr.first_cycle));
  check(ld_value == lr_value, $sformatf(
        "%s: LOAD read 0x%0h, the earlier LR 0x%0h", what, ld_value, lr_value));
  cfg.home_latency = 80;
  wait_quiet();
endtask

task automatic mw_value_round(int k);
  string        what;
  line_t        line;
  addr_t        a;
  bit   [63:0]  value;
  int           t_st;
  int           t_lr;
  int           t_ld;
  int           waited;
  core_result_t r_st;
  core_result_t r_lr;
  core_result_t r_ld;
  bit   [63:0]  lr_value;
  bit   [63:0]  ld_value;
  longint       since;

  what  = $sformatf("lr_load_order store %0d", k);
  line  = line_at(3, 120 + k);
  a     = addr_of(line) + 8;
  value = {$urandom, $urandom};
  mw_share(line, what);

  // Store of cache 1 reaches the home first, its SnpInv to cache 0 held
  since              = cycle;
  cfg.home_random    = 0;
  cfg.home_latency   = MW_UPG_LATENCY;
  cfg.snp_hold_line  = line;
  cfg.snp_hold_cache = 0;
  cfg.snp_hold       = 1;
  nb_store(1, addr_of(line), beat_t'(value) << 64, 32'h0000_ff00, t_st);
  waited = 0;
  while (count_msgs(1, CH_REQ, -1, line, since) == 0 && waited < 200) begin
    wait_cycles(1);
    waited++;
  end
  nb_lr(0, a, 1, t_lr);
  wait_cycles(2 + k);
  nb_load(0, addr_of(line), 0, t_ld);
  wait_cycles(MW_SNP_HOLD);
  cfg.snp_hold       = 0;
  cfg.snp_hold_cache = -1;

  wait_ticket(t_st, r_st);
  wait_ticket(t_lr, r_lr);
  wait_ticket(t_ld, r_ld);
  expect_ok(r_st.status, {what, ": STORE of cache 1"});
  expect_ok(r_lr.status, {what, ": LR"});
  expect_ok(r_ld.status, {what, ": LOAD"});
  lr_value = 64'(beat_of(r_lr.data, a) >> (8 * a[4:0]));
  ld_value = r_ld.data[127:64];
  $display(
      "%s: %0d Upgrade and %0d ReadUnique from cache 0, LR read 0x%0h at %0d, LOAD read 0x%0h at %0d, stored 0x%0h",
      what, count_msgs(0, CH_REQ, `JL2_REQ_UPG, line, since), count_msgs(0, CH_REQ, `JL2_REQ_RU,
                                                                          line, since), lr_value,
      r_lr.first_cycle, ld_value, r_ld.first_cycle, value);
  check(lr_value == value, $sformatf(
        "%s: LR read 0x%0h, expected the stored 0x%0h", what, lr_value, value));
  check(ld_value == value, $sformatf(
        "%s: LOAD accepted after the LR read 0x%0h, expected the stored 0x%0h", what, ld_value,
        value));
  check(r_ld.first_cycle > r_lr.first_cycle, $sformatf(
        "%s: LOAD answered at %0d, before the earlier LR at %0d", what, r_ld.first_cycle,
        r_lr.first_cycle));
  cfg.home_latency = 80;
  wait_quiet();
endtask

task automatic t_lr_load_order();
  bit ok;
  review_need_caches(2, "lr_load_order", ok);
  if (!ok) return;
  for (int k = 0; k < 9; k++) mw_order_round(k);
  for (int k = 0; k < 3; k++) mw_value_round(k);
  review_model_ok("lr_load_order");
endtask
`JL2_TEST(lr_load_order)

// verilator lint_on UNUSEDSIGNAL
