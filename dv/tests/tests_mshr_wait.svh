// ============================================================================
// tests_mshr_wait.svh : requests waiting on MSHRs and parked ops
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

// ============================================================================
// park_reissue_order
// ============================================================================
// Both caches hold a line in S. Cache 0 fills its MSHRs with misses to
// lines of the other set, the first with a merged LOAD, and sends a STORE to
// the shared line, which finds no free MSHR and parks. The install of the
// first miss wakes the STORE early, and because the merged LOAD still holds
// the MSHR, the STORE parks again at P3. A LOAD of the shared line, followed
// by hits to another line, is sent at a swept delay, so that in some round
// it parks behind the waiting STORE and reissues at P0 in the cycle in which
// the STORE parks again, with only other lines at P1 and P2. The LOAD must
// return the stored bytes. The monitor counts the cycles in which a
// reissued op of the line is at P0 while an older op of it parks at P3, and
// those with no op of the line at P1 or P2.
localparam int PR_DELAY_MIN = 70;  // cycles from the first miss to the LOAD
localparam int PR_DELAY_MAX = 100;
localparam int PR_HITS = 3;  // hits sent behind the LOAD

`define JL2_PR_PIPE jl2_tb_top.g_cache[0].g_on.u_dut.u_req_pipe

line_t pr_line;
int    pr_meets;  // reissues of pr_line at P0 while an older op of it parks at P3
int    pr_alone;  // the same, with no op of pr_line at P1 or P2

always @(posedge clk) begin
  if (rst_n && `JL2_PR_PIPE.p3_parks && `JL2_PR_PIPE.sel_rq &&
      line_t'(`JL2_PR_PIPE.p3_line) == pr_line &&
      line_t'(`JL2_PR_PIPE.rq_iss_addr[PADDR_WIDTH-1:6]) == pr_line &&
      `JL2_PR_PIPE.rq_p3_younger[`JL2_PR_PIPE.rq_iss_idx]) begin
    pr_meets++;
    if (!(`JL2_PR_PIPE.p1_valid_reg && line_t'(`JL2_PR_PIPE.p1_line) == pr_line) &&
        !(`JL2_PR_PIPE.p2_valid_reg && line_t'(`JL2_PR_PIPE.p2_line) == pr_line))
      pr_alone++;
  end
end

task automatic pr_round(int round, int delay, ref int rounds_met, ref int rounds_alone);
  string        what;
  line_t        line;
  line_t        hit_line;
  line_t        other;
  line_data_t   d;
  line_data_t   hit_data;
  line_data_t   want;
  beat_t        w;
  bit           beat;
  bit   [  2:0] st;
  int           t_miss[$];
  int           t_hit [$];
  int           t_st;
  int           t_ld;
  int           t;
  core_result_t r;
  core_result_t r_ld;
  longint       start;
  longint       since;

  what = $sformatf("park_reissue_order LOAD %0d cycles after the first miss", delay);
  line = line_at(300 + 2 * round, 0);
  hit_line = line_at(301 + 2 * round, 0);
  load(1, addr_of(line), 1, d, st);
  expect_ok(st, {what, ": load of cache 1"});
  load(0, addr_of(line), 1, d, st);
  expect_ok(st, {what, ": load of cache 0"});
  load(0, addr_of(hit_line), 1, hit_data, st);
  expect_ok(st, {what, ": load of the hit line"});
  wait_quiet();

  // Every MSHR busy, the first with a merged LOAD, then the STORE
  cfg.home_random = 0;
  cfg.home_latency = 80;
  start = cycle;
  for (int m = 0; m < MSHRS; m++) begin
    other = line_at(400 + round * MSHRS + m, 1);
    nb_load(0, addr_of(other), 1, t);
    t_miss.push_back(t);
    if (m == 0) begin
      nb_load(0, addr_of(other, 1), 1, t);
      t_miss.push_back(t);
    end
  end
  beat = 1'(round % 2);
  w = rand_beat();
  want = put_beat(d, beat, w);
  pr_line = line;
  pr_meets = 0;
  pr_alone = 0;
  since = cycle;
  nb_store(0, addr_of(line, beat), w, ALL_BYTES, t_st);

  // LOAD of the line, hits of another line behind it
  if (cycle < start + delay) wait_cycles(int'(start + delay - cycle));
  nb_load(0, addr_of(line, 1 - beat), 1, t_ld);
  for (int n = 0; n < PR_HITS; n++) begin
    nb_load(0, addr_of(hit_line, n % 2), 1, t);
    t_hit.push_back(t);
  end

  foreach (t_miss[n]) begin
    wait_ticket(t_miss[n], r);
    expect_ok(r.status, $sformatf("%s: miss %0d", what, n));
  end
  wait_ticket(t_st, r);
  expect_ok(r.status, {what, ": STORE"});
  wait_ticket(t_ld, r_ld);
  expect_ok(r_ld.status, {what, ": LOAD behind the STORE"});
  check_line(r_ld.data, want, {what, ": LOAD behind the STORE"});
  foreach (t_hit[n]) begin
    wait_ticket(t_hit[n], r);
    expect_ok(r.status, $sformatf("%s: hit %0d", what, n));
    check_line(r.data, hit_data, $sformatf("%s: hit %0d", what, n));
  end
  wait_quiet();

  $display("%s: LOAD accepted %0d cycles after the STORE, %0d Upgrade, %0d reissues at P0 beside a parking op, %0d of them alone",
           what, r_ld.accept_cycle - since, count_msgs(0, CH_REQ, `JL2_REQ_UPG, line, since),
           pr_meets, pr_alone);
  if (pr_meets > 0) rounds_met++;
  if (pr_alone > 0) rounds_alone++;
  pr_line = '0;
endtask

task automatic t_park_reissue_order();
  bit ok;
  int rounds_met;
  int rounds_alone;
  review_need_caches(2, "park_reissue_order", ok);
  if (!ok) return;
  rounds_met = 0;
  rounds_alone = 0;
  for (int delay = PR_DELAY_MIN; delay <= PR_DELAY_MAX; delay++)
    pr_round(delay - PR_DELAY_MIN, delay, rounds_met, rounds_alone);
  $display(
      "park_reissue_order: %0d of %0d rounds brought a reissue to P0 beside a parking op, %0d with no op of the line at P1 or P2",
      rounds_met, PR_DELAY_MAX - PR_DELAY_MIN + 1, rounds_alone);
  check(rounds_alone > 0, "park_reissue_order: no reissue met a parking op of its line alone");
  review_model_ok("park_reissue_order");
endtask
`JL2_TEST(park_reissue_order)

`undef JL2_PR_PIPE

// verilator lint_on UNUSEDSIGNAL
