// ============================================================================
// tests_system.svh : multi-cache random, performance and corner tests
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

// ============================================================================
// Port monitor of cache 0
// ============================================================================
// Snoop service time is taken at the ports of cache 0: from the cycle s_snp
// delivers a snoop to the cycle m_rsp carries its SnpResp, less the cycles in
// between in which m_rsp had no credit.
`define JL2_SYS_C0 jl2_tb_top.g_cache[0].g_on

int     sys_rsp_credit;
longint sys_snp_start  [256];
int     sys_snp_blocked[256];
bit     sys_snp_open   [256];
int     sys_snp_max;
int     sys_snp_count;
int     sys_fill_beats;
int     sys_inst_run;
int     sys_inst_max;
bit     sys_mon_on;
longint sys_fill_at;
longint sys_snp_at;
longint sys_ack_at;

// verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
always @(posedge clk) begin
  if (!rst_n) begin
    sys_rsp_credit = 0;
    sys_inst_run   = 0;
    for (int s = 0; s < 256; s++) sys_snp_open[s] = 1'b0;
  end else begin
    for (int s = 0; s < 256; s++) if (sys_snp_open[s] && sys_rsp_credit == 0) sys_snp_blocked[s]++;
    if (`JL2_SYS_C0.s_snp_valid) begin
      sys_snp_at = cycle;
      sys_snp_open[`JL2_SYS_C0.s_snp_txn] = 1'b1;
      sys_snp_start[`JL2_SYS_C0.s_snp_txn] = cycle;
      sys_snp_blocked[`JL2_SYS_C0.s_snp_txn] = 0;
    end
    if (`JL2_SYS_C0.m_rsp_valid && `JL2_SYS_C0.m_rsp_op == `JL2_MRSP_SNPRESP &&
        sys_snp_open[`JL2_SYS_C0.m_rsp_txn]) begin
      int lat;
      lat = int'(cycle - sys_snp_start[`JL2_SYS_C0.m_rsp_txn]) -
          sys_snp_blocked[`JL2_SYS_C0.m_rsp_txn];
      sys_snp_open[`JL2_SYS_C0.m_rsp_txn] = 1'b0;
      if (sys_mon_on) begin
        sys_snp_count++;
        if (lat > sys_snp_max) sys_snp_max = lat;
      end
    end
    if (`JL2_SYS_C0.m_rsp_valid && `JL2_SYS_C0.m_rsp_op == `JL2_MRSP_COMPACK) sys_ack_at = cycle;
    if (`JL2_SYS_C0.s_dat_valid) begin
      sys_fill_beats++;
      sys_fill_at = cycle;
    end
    if (`JL2_SYS_C0.u_dut.u_req_pipe.mshr_inst_grant) sys_inst_run++;
    else sys_inst_run = 0;
    if (sys_mon_on && sys_inst_run > sys_inst_max) sys_inst_max = sys_inst_run;
    sys_rsp_credit = sys_rsp_credit + int'(`JL2_SYS_C0.m_rsp_crd) - int'(`JL2_SYS_C0.m_rsp_valid);
    if (sys_rsp_credit > `JL2_CRD_MAX) sys_rsp_credit = `JL2_CRD_MAX;
  end
end
// verilator lint_on BLKSEQ

// ============================================================================
// Helpers
// ============================================================================
int sys_uniq = 1;

// A write value no other write of the run produces
function automatic bit [31:0] sys_value(int c);
  sys_uniq++;
  return {4'hA, 2'(c), 26'(sys_uniq)};
endfunction

function automatic beat_t sys_beat_values(int c);
  beat_t b;
  for (int w = 0; w < 8; w++) b[w*32+:32] = sys_value(c);
  return b;
endfunction

// Word-granular strobe with at least one word
function automatic bit [31:0] sys_word_strobe();
  bit [31:0] s;
  s = '0;
  while (s == 0) for (int w = 0; w < 8; w++) if ($urandom % 2 != 0) s[w*4+:4] = 4'hf;
  return s;
endfunction

// Byte strobe: one byte, a halfword, a half beat, scattered bytes or words
function automatic bit [31:0] sys_byte_strobe();
  bit [31:0] s;
  case ($urandom % 5)
    0: s = 32'h1 << ($urandom % 32);
    1: s = 32'h3 << (($urandom % 16) * 2);
    2: s = $urandom % 2 != 0 ? 32'hffff_0000 : 32'h0000_ffff;
    3: s = $urandom;
    default: s = sys_word_strobe();
  endcase
  return s == 0 ? 32'h1 : s;
endfunction

// Memory after every line of the list was taken by INVAL from cache 0
task automatic sys_check_memory(line_t lines[$], string tag);
  int errs;
  bit [2:0] st;
  errs = 0;
  foreach (lines[i]) begin
    inval(0, addr_of(lines[i]), st);
    check(st == 3'(`JL2_RSP_OKAY), $sformatf(
          "%s: INVAL of line 0x%0h answered %0d", tag, lines[i], st));
  end
  wait_quiet();
  foreach (lines[i])
    errs += jl2_ref_pkg::jl2_ref_check_mem(longint'(lines[i]), mem_read(lines[i]), cycle);
  check(errs == 0, $sformatf("%s: %0d memory words differ from the model", tag, errs));
  $display("%s: memory of %0d lines checked against the model", tag, lines.size());
endtask

`ifdef JL2_HN_SYSTEM
// ============================================================================
// RTL home node traffic
// ============================================================================
`define JL2_SYS_HOME jl2_tb_top.u_home

function automatic void sys_home_report(string tag);
  $display("%s: home sent %0d SnpShared, %0d SnpInv (%0d back-invalidation), %0d UpgradeGrant, %0d WbAck",
           tag, `JL2_SYS_HOME.snoops_shared, `JL2_SYS_HOME.snoops_inv, `JL2_SYS_HOME.snoops_binv,
           `JL2_SYS_HOME.upgrade_grants, `JL2_SYS_HOME.wb_acks);
  $display("%s: home granted data in S %0d, E %0d, M %0d", tag, `JL2_SYS_HOME.grants_s,
           `JL2_SYS_HOME.grants_e, `JL2_SYS_HOME.grants_m);
endfunction
`endif

function automatic void sys_model_ok(string tag);
  int errs;
  errs = jl2_ref_pkg::jl2_ref_finish(cycle);
  check(errs == 0, $sformatf("%s: reference model reports %0d errors", tag, errs));
  jl2_ref_pkg::print_stats(tag);
`ifdef JL2_HN_SYSTEM
  sys_home_report(tag);
`endif
endfunction

task automatic sys_need_caches(int n, string tag, output bit ok);
  ok = NCACHES >= n;
  if (!ok) tb_error($sformatf("%s needs %0d caches, build has %0d", tag, n, NCACHES));
endtask

// Fill WAYS other lines of a set so that the line at tag 0 of the set is evicted
task automatic sys_evict(int c, int set, int first_tag);
  line_data_t d;
  bit [2:0] st;
  for (int t = 0; t < WAYS + 1; t++) load(c, addr_of(line_at(first_tag + t, set)), 1, d, st);
endtask

// ============================================================================
// rand_4c
// ============================================================================
int sys_ops_done[MAX_CACHES];
int sys_ops_lost[MAX_CACHES];

task automatic sys_rand_worker(int c, int ops, line_t pool[$]);
  int open_q[$];
  core_result_t r;
  int t;
  for (int n = 0; n < ops; n++) begin
    int pick;
    line_t line;
    addr_t a;
    pick = $urandom % 100;
    line = pool[$urandom%pool.size()];
    a = addr_of(line, $urandom % 2);

    if (open_q.size() >= 6) begin
      wait_ticket(open_q.pop_front(), r);
      if (r.status == STATUS_LOST) sys_ops_lost[c]++;
      sys_ops_done[c]++;
    end

    if (pick < 25) begin
      nb_load(c, a, 1'($urandom % 2), t);
    end else if (pick < 37) begin
      nb_store(c, a, sys_beat_values(c), 32'hffff_ffff, t);
    end else if (pick < 50) begin
      nb_store(c, a, {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom},
               sys_byte_strobe(), t);
    end else if (pick < 64) begin
      bit dword;
      dword  = 1'($urandom % 2);
      a[4:0] = dword ? 5'(($urandom % 4) * 8) : 5'(($urandom % 8) * 4);
      nb_amo(c, a, dword, 4'($urandom % 9), {$urandom, $urandom}, t);
    end else if (pick < 72) begin
      // LR, a few other ops, SC to the same word
      core_result_t lr_res;
      int lt;
      bit dword;
      while (open_q.size() != 0) begin
        wait_ticket(open_q.pop_front(), r);
        sys_ops_done[c]++;
      end
      dword  = 1'($urandom % 2);
      a[4:0] = dword ? 5'(($urandom % 4) * 8) : 5'(($urandom % 8) * 4);
      nb_lr(c, a, dword, lt);
      wait_ticket(lt, lr_res);
      if ($urandom % 2 != 0) begin
        nb_load(c, addr_of(pool[$urandom%pool.size()]), 0, lt);
        wait_ticket(lt, lr_res);
      end
      nb_sc(c, a, dword, {sys_value(c), sys_value(c)}, t);
    end else if (pick < 78) begin
      nb_simple(c, `JL2_OP_PREFETCH_W, addr_of(line), t);
    end else if (pick < 86) begin
      nb_simple(c, `JL2_OP_FENCE, '0, t);
    end else if (pick < 93) begin
      nb_simple(c, `JL2_OP_CLEAN, addr_of(line), t);
    end else begin
      nb_simple(c, `JL2_OP_INVAL, addr_of(line), t);
    end
    open_q.push_back(t);
  end
  while (open_q.size() != 0) begin
    wait_ticket(open_q.pop_front(), r);
    if (r.status == STATUS_LOST) sys_ops_lost[c]++;
    sys_ops_done[c]++;
  end
endtask

// Figures of the model over the whole run
function automatic void sys_rand_report(string tag);
  longint partial[5];
  longint loads;
  longint stale;
  for (int s = 0; s < 5; s++) partial[s] = jl2_ref_pkg::jl2_ref_stat(jl2_ref_pkg::StatPartialI + s);
  loads = jl2_ref_pkg::jl2_ref_stat(jl2_ref_pkg::StatLoads);
  stale = jl2_ref_pkg::jl2_ref_stat(jl2_ref_pkg::StatStale);
  $display("%s: %0d loads checked", tag, loads);
  $display("%s: partial stores on shared lines by writer state: I %0d, S %0d, E %0d, O %0d, M %0d",
           tag, partial[0], partial[1], partial[2], partial[3], partial[4]);
  $display("%s: %0d stale reads allowed in %0d queued windows", tag, stale,
           jl2_ref_pkg::jl2_ref_stat(jl2_ref_pkg::StatWindows));
  if (!iqload_on()) begin
    check(loads > 0, $sformatf("%s: no load was checked", tag));
    check(partial[1] + partial[3] + partial[4] > 0, $sformatf(
          "%s: no partial store to a shared line held in S, O or M", tag));
  end
endfunction

task automatic test_rand(int need, string tag);
  line_t pool[$];
  longint start;
  int ops;
  bit ok;
  sys_need_caches(need, tag, ok);
  if (!ok) return;
  cfg_stress(2);
  cfg.timeout_cycles = 4_000_000;
  ops = 1500;
  void'($value$plusargs("OPS=%d", ops));

  // Set 0 overflows its ways, sets 1 and 2 hold a few lines
  for (int t = 0; t < WAYS + 2; t++) pool.push_back(line_at(t, 0));
  for (int t = 0; t < 3; t++) pool.push_back(line_at(t, 1));
  for (int t = 0; t < 2; t++) pool.push_back(line_at(t + 1, 2));
`ifdef JL2_HN_SYSTEM
  // Set 0 splits over two snoop filter sets, so the caches evict its lines
  // themselves. Set 3 gets one more line than a snoop filter set holds, so
  // the home back-invalidates.
  if (!iqload_on()) begin
    int step;
    step = (`JL2_SYS_HOME.sf_sets() > SETS) ? `JL2_SYS_HOME.sf_sets() / SETS : 1;
    for (int t = 0; t <= `JL2_SYS_HOME.sf_ways(); t++) pool.push_back(line_at(step * t, 3));
  end
`endif
  if (iqload_on()) iqload_setup(pool);

  start = cycle;
  for (int phase = 0; phase < 2; phase++) begin
    for (int c = 0; c < NCACHES; c++) begin
      automatic int cc = c;
      iqload_stop[cc] = 0;
      fork
        if (iqload_on()) iqload_ops(cc, ops / 2, pool);
        else sys_rand_worker(cc, ops / 2, pool);
      join_none
      if (iqload_on()) begin
        fork
          iqload_hits(cc, pool);
        join_none
      end
    end
    // Reset everything in the middle of the first half
    if (phase == 0) begin
      wait_cycles(3000 + $urandom % 2000);
      $display("%s: reset under traffic at cycle %0d", tag, cycle);
      reset_system(4 + $urandom % 8);
    end
    wait fork;
  end
  wait_quiet();
  sys_check_memory(pool, tag);
  sys_model_ok(tag);
  for (int c = 0; c < NCACHES; c++)
    $display("%s: cache %0d %0d ops, %0d lost to reset", tag, c, sys_ops_done[c], sys_ops_lost[c]);
  $display("%s: %0d lines, %0d cycles, %0d resets", tag, pool.size(), cycle - start, reset_count);
  sys_rand_report(tag);
  if (iqload_on()) iqload_report(tag);
  check(sys_ops_done[0] > 0, $sformatf("%s: no operation completed", tag));
  check(reset_count > 0, $sformatf("%s: no reset under traffic", tag));
`ifdef JL2_HN_SYSTEM
  if (!iqload_on()) begin
    check(`JL2_SYS_HOME.snoops_shared > 0 && `JL2_SYS_HOME.snoops_inv > 0, $sformatf(
          "%s: the home sent no SnpShared or no SnpInv", tag));
    check(`JL2_SYS_HOME.snoops_binv > 0, $sformatf("%s: the home never back-invalidated", tag));
    check(`JL2_SYS_HOME.upgrade_grants > 0, $sformatf("%s: no Upgrade was granted", tag));
    check(`JL2_SYS_HOME.wb_acks > 0, $sformatf("%s: no Writeback was acknowledged", tag));
  end
`endif
endtask

// ============================================================================
// load_hit_latency
// ============================================================================
task automatic test_load_hit_latency();
  line_data_t d;
  bit [2:0] st;
  int worst;
  line_t line;
  line = line_at(3, 7);
  load(0, addr_of(line), 1, d, st);
  worst = 0;
  for (int i = 0; i < 32; i++) begin
    int t;
    core_result_t r;
    nb_load(0, addr_of(line, i % 2), i % 3 == 0, t);
    wait_ticket(t, r);
    check(r.status == 3'(`JL2_RSP_OKAY), "load_hit_latency: load not OKAY");
    if (int'(r.first_cycle - r.accept_cycle) > worst) worst = int'(r.first_cycle - r.accept_cycle);
    wait_cycles(2);
  end
  $display("load hit latency %0d cycles", worst);
  check(worst <= 5, $sformatf("load_hit_latency: %0d cycles, limit 5", worst));
  sys_model_ok("load_hit_latency");
endtask

// ============================================================================
// miss_bw
// ============================================================================
// Bytes per cycle between the response of line 32 and that of the last line,
// so the first home round trip is not counted.
task automatic test_miss_bw();
  int n;
  int tickets[$];
  longint done_at[$];
  real bw;
  cfg.home_random   = 0;
  cfg.home_latency  = 80;
  cfg.req_credits   = 15;
  cfg.rsp_credits   = 15;
  cfg.dat_credits   = 15;
  cfg.rsp_stall_pct = 0;
  cfg.req_gap_pct   = 0;
  reset_system(4);
  wait_ready();
  n = 768;
  for (int i = 0; i < n; i++) begin
    int t;
    nb_load(0, addr_of(line_t'(64'h4000 + 64'(i))), 1, t);
    tickets.push_back(t);
  end
  foreach (tickets[i]) begin
    core_result_t r;
    wait_ticket(tickets[i], r);
    check(r.status == 3'(`JL2_RSP_OKAY), "miss_bw: load not OKAY");
    done_at.push_back(r.last_cycle);
  end
  bw = real'((n - 32) * 64) / real'(done_at[n-1] - done_at[31]);
  $display("miss bandwidth %0.2f bytes per cycle (%0d lines, %0d cycles)", bw, n - 32,
           done_at[n-1] - done_at[31]);
  check(bw >= 11.0, $sformatf("miss_bw: %0.2f bytes per cycle, target 11", bw));
  sys_model_ok("miss_bw");
endtask

// ============================================================================
// hit_rate
// ============================================================================
// Accesses per cycle between the acceptance of the ninth and of the last
// request of a back-to-back stream of hits.
task automatic sys_stream(string what, int kind, line_t lines[$], int n);
  int tickets[$];
  longint acc[$];
  real rate;
  for (int i = 0; i < n; i++) begin
    int t;
    addr_t a;
    a = addr_of(lines[i%lines.size()], 0);
    case (kind)
      0: nb_load(0, a, 0, t);
      1: nb_store(0, a, sys_beat_values(0), 32'hffff_ffff, t);
      default: nb_store(0, a, sys_beat_values(0), 32'hff << (8 * (i % 4)), t);
    endcase
    tickets.push_back(t);
  end
  foreach (tickets[i]) begin
    core_result_t r;
    wait_ticket(tickets[i], r);
    check(r.status == 3'(`JL2_RSP_OKAY), $sformatf("hit_rate %s: status %0d", what, r.status));
    acc.push_back(r.accept_cycle);
  end
  rate = real'(n - 9) / real'(acc[n-1] - acc[8]);
  $display("hit rate %s: %0.3f accesses per cycle (%0d in %0d cycles)", what, rate, n - 9,
           acc[n-1] - acc[8]);
  check(acc[n-1] - acc[8] <= longint'(n) - 9, $sformatf(
        "hit_rate %s: %0.3f per cycle, target 1", what, rate));
endtask

task automatic test_hit_rate();
  line_t lines[$];
  line_data_t d;
  bit [2:0] st;
  cfg.rsp_stall_pct = 0;
  cfg.req_gap_pct   = 0;
  // Lines two sets apart share the bank of their beat 0
  for (int i = 0; i < 48; i++) lines.push_back(line_at(5, 2 * i));
  foreach (lines[i]) load(0, addr_of(lines[i]), 1, d, st);
  wait_quiet();
  sys_stream("store to E", 1, lines, lines.size());
  sys_stream("load", 0, lines, 256);
  sys_stream("full store", 1, lines, 256);
  sys_stream("8-byte store", 2, lines, 256);
  sys_model_ok("hit_rate");
endtask

// ============================================================================
// snoop_bound
// ============================================================================
// With +FILL_STORM the home holds grants until every MSHR has one ready and
// then sends them back to back, while a burst of snoops to E lines is held
// at the snoop credit limit, so installs and snoop ops meet at P0 in every
// cycle of the storm. The mutant runner names the mode as a test suffix.
// MSHR occupancy from STATUS until stopped
task automatic sys_busy_watch(ref bit stop, ref int busy_max);
  while (!stop) begin
    bit [31:0] s;
    bit err;
    apb_read(0, `JL2_REG_STATUS, s, err);
    if (int'(s[7:2]) > busy_max) busy_max = int'(s[7:2]);
  end
endtask

`ifndef JL2_HN_SYSTEM
task automatic test_snoop_bound();
  line_t targets[$];
  line_t hits[$];
  line_data_t d;
  bit [2:0] st;
  bit stop;
  int busy_max;
  int probes;
  bit storm;
  int storms;
  int burst;
  storm = $test$plusargs("FILL_STORM") || test_name == "snoop_bound+FILL_STORM";
  if ($test$plusargs("UPGRADE_STORM") || test_name == "snoop_bound+UPGRADE_STORM") begin
    snoop_bound_upgrade_storm();
    return;
  end
  cfg.home_random = 0;
  cfg.home_latency = 120;
  cfg.req_credits = 15;
  cfg.rsp_credits = 15;
  cfg.dat_credits = 15;
  cfg.timeout_cycles = 2_000_000;

  // Snoop targets held in E, hit lines, all in odd sets
  burst = 2 * MSHRS + 16;
  if (storm) begin
    int open_q[$];
    for (int i = 0; i < 4 * burst; i++) targets.push_back(line_at(30 + i / 64, 2 * (i % 64) + 1));
    foreach (targets[i]) begin
      int t;
      core_result_t r;
      if (open_q.size() >= MSHRS) wait_ticket(open_q.pop_front(), r);
      nb_load(0, addr_of(targets[i]), 1, t);
      open_q.push_back(t);
    end
    while (open_q.size() != 0) begin
      core_result_t r;
      wait_ticket(open_q.pop_front(), r);
    end
  end else begin
    for (int i = 0; i < 96; i++) targets.push_back(line_at(6 + i / 64, 2 * (i % 64) + 1));
    foreach (targets[i]) load(0, addr_of(targets[i]), 1, d, st);
  end
  for (int i = 0; i < 4; i++) hits.push_back(line_at(9, 2 * i + 1));
  foreach (hits[i]) load(0, addr_of(hits[i]), 1, d, st);
  wait_quiet();

  stop = 0;
  busy_max = 0;
  probes = 0;
  storms = 0;
  sys_snp_max = 0;
  sys_snp_count = 0;
  if (storm) jl2_tb_top.u_home.grant_batch = 1 << 20;
  fork
    // Misses to even sets keep every MSHR busy and fill one set parity
    begin
      int open_q[$];
      int i;
      i = 0;
      while (!stop) begin
        int t;
        core_result_t r;
        // In a storm the oldest load can park behind a held grant, so the
        // stream goes on as soon as any of its loads is answered.
        if (storm && open_q.size() >= MSHRS + 8) begin
          int done_at;
          done_at = -1;
          while (done_at < 0) begin
            foreach (open_q[j]) if (done_at < 0 && result_ready(open_q[j])) done_at = j;
            if (done_at < 0) wait_cycles(1);
          end
          wait_ticket(open_q[done_at], r);
          open_q.delete(done_at);
        end else if (open_q.size() >= MSHRS + 8) begin
          wait_ticket(open_q.pop_front(), r);
        end
        nb_load(0, addr_of(line_at(20 + i / 64, 2 * (i % 64))), 1, t);
        open_q.push_back(t);
        i++;
      end
      while (open_q.size() != 0) begin
        core_result_t r;
        wait_ticket(open_q.pop_front(), r);
      end
    end
    // Hits streaming
    begin
      int open_q[$];
      int i;
      i = 0;
      while (!stop) begin
        int t;
        core_result_t r;
        if (open_q.size() >= 8) wait_ticket(open_q.pop_front(), r);
        nb_load(0, addr_of(hits[i%hits.size()], i % 2), 0, t);
        open_q.push_back(t);
        i++;
      end
      while (open_q.size() != 0) begin
        core_result_t r;
        wait_ticket(open_q.pop_front(), r);
      end
    end
    // Snoop flood once the MSHRs are full
    if (storm) begin
      wait_cycles(300);
      sys_mon_on = 1;
      for (int round = 0; round < 4; round++) begin
        int open_q[$];
        while (jl2_tb_top.u_home.grant_ready < MSHRS) wait_cycles(1);
        for (int i = 0; i < burst; i++) begin
          int t;
          nb_probe(0, (i % 3 == 2) ? `JL2_SNP_INV : `JL2_SNP_SHARED, targets[round*burst+i], t);
          open_q.push_back(t);
          probes++;
        end
        wait_cycles(SNOOP_DEPTH + 4);
        jl2_tb_top.u_home.grant_release = 1'b1;
        storms++;
        while (open_q.size() != 0) begin
          hcmd_result_t res;
          home_wait(open_q.pop_front(), res);
        end
      end
      sys_mon_on = 0;
      jl2_tb_top.u_home.grant_batch = 0;
      stop = 1;
    end else begin
      int open_q[$];
      wait_cycles(300);
      sys_mon_on = 1;
      foreach (targets[i]) begin
        int t;
        hcmd_result_t res;
        if (open_q.size() >= SNOOP_DEPTH) home_wait(open_q.pop_front(), res);
        nb_probe(0, (i % 3 == 2) ? `JL2_SNP_INV : `JL2_SNP_SHARED, targets[i], t);
        open_q.push_back(t);
        probes++;
      end
      while (open_q.size() != 0) begin
        hcmd_result_t res;
        home_wait(open_q.pop_front(), res);
      end
      sys_mon_on = 0;
      stop = 1;
    end
    sys_busy_watch(stop, busy_max);
  join
  wait_quiet();
  if (storm)
    $display(
        "snoop_bound fill storm: %0d storms of %0d fills, %0d snoops sent in bursts of %0d",
        storms,
        MSHRS,
        probes,
        burst
    );
  $display("snoop service max %0d cycles over %0d snoops (%0d probes), MSHRs busy up to %0d",
           sys_snp_max, sys_snp_count, probes, busy_max);
  check(sys_snp_count > 0, "snoop_bound: no snoop measured");
  check(!storm || storms == 4, "snoop_bound: fill storms missing");
  check(busy_max == MSHRS, $sformatf("snoop_bound: only %0d of %0d MSHRs busy", busy_max, MSHRS));
  check(sys_snp_max <= 20, $sformatf("snoop_bound: %0d cycles, limit 20", sys_snp_max));
  sys_model_ok("snoop_bound");
endtask

// With +UPGRADE_STORM half of the MSHRs hold Upgrades of S lines and half
// hold read misses. The home holds every grant and then releases them all
// while a snoop burst waits at the credit limit. UpgradeGrants come one per
// cycle on the response link and fills one per two cycles on the data link,
// so installs become ready faster than P0 can take them.
task automatic snoop_bound_upgrade_storm();
  line_t targets[$];
  line_t shared[$];
  line_t misses[$];
  line_data_t d;
  bit [2:0] st;
  bit stop;
  int busy_max;
  int probes;
  int storms;
  int burst;
  int half;
  int upgrades;
  int fills;
  int installs;
  int passed;
  cfg.home_random = 0;
  cfg.home_latency = 20;
  cfg.req_credits = 15;
  cfg.rsp_credits = 15;
  cfg.dat_credits = 15;
  cfg.timeout_cycles = 2_000_000;
  burst = 2 * MSHRS + 16;
  half = MSHRS / 2;

  // Snoop targets in E, odd sets
  for (int i = 0; i < 4 * burst; i++) targets.push_back(line_at(30 + i / 64, 2 * (i % 64) + 1));
  foreach (targets[i]) load(0, addr_of(targets[i]), 1, d, st);

  // Upgrade lines taken to S by a SnpShared, miss lines untouched, even sets
  for (int i = 0; i < 4 * half; i++) begin
    shared.push_back(line_at(40 + i / 64, 2 * (i % 64)));
    misses.push_back(line_at(50 + i / 64, 2 * (i % 64)));
  end
  foreach (shared[i]) begin
    hcmd_result_t res;
    load(0, addr_of(shared[i]), 1, d, st);
    probe(0, `JL2_SNP_SHARED, shared[i], res);
    check(res.state == `JL2_ST_S, $sformatf("snoop_bound: line %0d left in state %0d", i, res.state
          ));
  end
  wait_quiet();

  stop = 0;
  busy_max = 0;
  probes = 0;
  storms = 0;
  upgrades = 0;
  fills = 0;
  sys_snp_max = 0;
  sys_snp_count = 0;
  sys_inst_max = 0;
  installs = arb_installs[0];
  passed = arb_aged_installs[0];
  sys_mon_on = 1;
  jl2_tb_top.u_home.grant_batch = 1 << 20;
  fork
    begin
      for (int round = 0; round < 4; round++) begin
        int open_q[$];
        int snoop_q[$];
        longint since;
        for (int i = 0; i < half; i++) begin
          int t;
          nb_simple(0, `JL2_OP_PREFETCH_W, addr_of(shared[round*half+i]), t);
          open_q.push_back(t);
          nb_load(0, addr_of(misses[round*half+i]), 0, t);
          open_q.push_back(t);
        end
        while (jl2_tb_top.u_home.grant_ready < MSHRS) wait_cycles(1);
        for (int i = 0; i < burst; i++) begin
          int t;
          nb_probe(0, (i % 3 == 2) ? `JL2_SNP_INV : `JL2_SNP_SHARED, targets[round*burst+i], t);
          snoop_q.push_back(t);
          probes++;
        end
        wait_cycles(SNOOP_DEPTH + 4);
        since = cycle;
        jl2_tb_top.u_home.grant_release = 1'b1;
        storms++;
        foreach (open_q[i]) begin
          core_result_t r;
          wait_ticket(open_q[i], r);
          check(r.status == `JL2_RSP_OKAY, "snoop_bound: storm request not OKAY");
        end
        while (snoop_q.size() != 0) begin
          hcmd_result_t res;
          home_wait(snoop_q.pop_front(), res);
        end
        for (int i = 0; i < half; i++) begin
          upgrades += count_msgs(0, CH_HRSP, `JL2_SRSP_UPGGRANT, shared[round*half+i], since);
          fills += count_msgs(0, CH_HDAT, -1, misses[round*half+i], since) / 2;
        end
      end
      jl2_tb_top.u_home.grant_batch = 0;
      stop = 1;
    end
    sys_busy_watch(stop, busy_max);
  join
  sys_mon_on = 0;
  wait_quiet();
  installs = arb_installs[0] - installs;
  passed   = arb_aged_installs[0] - passed;
  $display("snoop_bound upgrade storm: %0d storms, %0d UpgradeGrants and %0d fills, %0d snoops",
           storms, upgrades, fills, probes);
  $display("snoop_bound upgrade storm: %0d installs, %0d past a waiting snoop, longest run %0d",
           installs, passed, sys_inst_max);
  $display("snoop service max %0d cycles over %0d snoops (%0d probes), MSHRs busy up to %0d",
           sys_snp_max, sys_snp_count, probes, busy_max);
  check(sys_snp_count > 0, "snoop_bound: no snoop measured");
  check(storms == 4, "snoop_bound: upgrade storms missing");
  check(upgrades == 4 * half && fills == 4 * half, "snoop_bound: storms not of upgrades and fills");
  check(busy_max == MSHRS, $sformatf("snoop_bound: only %0d of %0d MSHRs busy", busy_max, MSHRS));
  check(sys_snp_max <= 20, $sformatf("snoop_bound: %0d cycles, limit 20", sys_snp_max));
  sys_model_ok("snoop_bound");
endtask
`else
// The storms hold grants at the home model, which the RTL home node has not
task automatic test_snoop_bound();
  tb_error("snoop_bound steers the home model and does not run over the RTL home node");
endtask
`endif

// ============================================================================
// Directed corner cases
// ============================================================================
// Two S holders store at once; the loser's Upgrade is answered with data
task automatic test_sys_upgrade_race();
  line_t line;
  line_data_t d;
  bit [2:0] st;
  longint since;
  int t0, t1;
  core_result_t r0, r1;
  int upg, data;
  bit ok;
  sys_need_caches(2, "sys_upgrade_race", ok);
  if (!ok) return;
  for (int k = 0; k < 8; k++) begin
    line = line_at(30 + k, 4);
    load(0, addr_of(line), 0, d, st);
    load(1, addr_of(line), 0, d, st);
    wait_quiet();
    since = cycle;
    fork
      nb_store(0, addr_of(line), sys_beat_values(0), 32'hffff_ffff, t0);
      begin
        wait_cycles(k % 3);
        nb_store(1, addr_of(line), sys_beat_values(1), 32'hffff_ffff, t1);
      end
    join
    wait_ticket(t0, r0);
    wait_ticket(t1, r1);
    check(r0.status == 3'(`JL2_RSP_OKAY) && r1.status == 3'(`JL2_RSP_OKAY),
          "sys_upgrade_race: store failed");
    upg = count_msgs(0, CH_REQ, int'(`JL2_REQ_UPG), line, since) +
        count_msgs(1, CH_REQ, int'(`JL2_REQ_UPG), line, since);
    data = count_msgs(0, CH_HDAT, -1, line, since) + count_msgs(1, CH_HDAT, -1, line, since);
    $display("sys_upgrade_race %0d: %0d Upgrades, %0d grant data beats", k, upg, data);
    check(upg == 2 ? data == 2 : 1'b1, "sys_upgrade_race: losing Upgrade not answered with data");
  end
  begin
    line_t lines[$];
    for (int k = 0; k < 8; k++) lines.push_back(line_at(30 + k, 4));
    sys_check_memory(lines, "sys_upgrade_race");
  end
  sys_model_ok("sys_upgrade_race");
endtask

// A snoop hits a Modified line held in the victim buffer
task automatic test_sys_snoop_victim();
  line_t line;
  line_data_t d;
  bit [2:0] st;
  bit ok;
  int t;
  core_result_t r;
  longint since;
  sys_need_caches(2, "sys_snoop_victim", ok);
  if (!ok) return;
  line = line_at(0, 6);
  store(0, addr_of(line), sys_beat_values(0), 32'hffff_ffff, st);
  cfg.home_hold_wb = 1;
  since = cycle;
  sys_evict(0, 6, 1);
  nb_load(1, addr_of(line), 1, t);
  wait_cycles(200);
  cfg.home_hold_wb = 0;
  wait_ticket(t, r);
  check(r.status == 3'(`JL2_RSP_OKAY), "sys_snoop_victim: load failed");
  $display("sys_snoop_victim: %0d SnpResp and %0d Writebacks from cache 0", count_msgs(
           0, CH_CRSP, int'(`JL2_MRSP_SNPRESP), line, since), count_msgs(
           0, CH_REQ, int'(`JL2_REQ_WB), line, since));
  check(count_msgs(0, CH_REQ, int'(`JL2_REQ_WB), line, since) == 1,
        "sys_snoop_victim: no Writeback");
  wait_quiet();
  begin
    line_t lines[$];
    lines.push_back(line);
    sys_check_memory(lines, "sys_snoop_victim");
  end
  sys_model_ok("sys_snoop_victim");
endtask

// A snoop for a line of the same set arrives between a fill's data and its
// install
`ifndef JL2_HN_SYSTEM
task automatic test_sys_snoop_fill_window();
  cfg.home_random  = 0;
  cfg.home_latency = 40;
  for (int k = 0; k < 16; k++) begin
    line_t victim;
    line_data_t d;
    bit [2:0] st;
    int t;
    int beats;
    int p;
    core_result_t r;
    hcmd_result_t res;
    int set;
    set = 20 + k;
    victim = line_at(200, set);
    store(0, addr_of(victim), sys_beat_values(0), 32'hffff_ffff, st);
    for (int w = 1; w < 3; w++) load(0, addr_of(line_at(200 + w, set)), 1, d, st);
    wait_quiet();
    beats = sys_fill_beats;
    nb_load(0, addr_of(line_at(210, set)), 1, t);
    while (sys_fill_beats < beats + 2) @(posedge clk);
    wait_cycles(k % 4);
    nb_probe(0, ((k / 4) % 2 != 0) ? `JL2_SNP_INV : `JL2_SNP_SHARED, victim, p);
    wait_ticket(t, r);
    home_wait(p, res);
    check(r.status == 3'(`JL2_RSP_OKAY), "sys_snoop_fill_window: load failed");
    $display("sys_snoop_fill_window %0d: snoop answered state %0d data %0d", k, res.state,
             res.data);
  end
  wait_quiet();
  sys_model_ok("sys_snoop_fill_window");
endtask
`else
// The RTL home snoops only through its directory, so cache 1 reads the line
// (SnpShared) or writes it (SnpInv). Its request leads or trails the load of
// cache 0 so that the snoop reaches cache 0 up to three cycles after the
// second fill beat. The lead is corrected after every round from the arrival
// cycles seen at cache 0.
task automatic test_sys_snoop_fill_window();
  int lead;
  int hits;
  bit ok;
  sys_need_caches(2, "sys_snoop_fill_window", ok);
  if (!ok) return;
  cfg.home_random  = 0;
  cfg.home_latency = 40;
  lead = 45;
  hits = 0;
  for (int k = 0; k < 16; k++) begin
    line_t victim;
    line_data_t d;
    bit [2:0] st;
    int t0, t1;
    core_result_t r;
    int set;
    bit inv;
    longint round;
    longint start;
    int fill, snoop, ack;
    set = 20 + k;
    inv = (k / 4) % 2 != 0;
    victim = line_at(200, set);
    store(0, addr_of(victim), sys_beat_values(0), 32'hffff_ffff, st);
    for (int w = 1; w < 3; w++) load(0, addr_of(line_at(200 + w, set)), 1, d, st);
    wait_quiet();

    // Miss of cache 0 and request of cache 1
    round = cycle;
    start = cycle;
    if (lead < 0) begin
      if (inv) nb_store(1, addr_of(victim), sys_beat_values(1), 32'h0000_ffff, t1);
      else nb_load(1, addr_of(victim), 1, t1);
      wait_cycles(-lead);
      start = cycle;
      nb_load(0, addr_of(line_at(210, set)), 1, t0);
    end else begin
      nb_load(0, addr_of(line_at(210, set)), 1, t0);
      wait_cycles(lead);
      if (inv) nb_store(1, addr_of(victim), sys_beat_values(1), 32'h0000_ffff, t1);
      else nb_load(1, addr_of(victim), 1, t1);
    end
    wait_ticket(t0, r);
    check(r.status == 3'(`JL2_RSP_OKAY), "sys_snoop_fill_window: load failed");
    wait_ticket(t1, r);
    check(r.status == 3'(`JL2_RSP_OKAY), "sys_snoop_fill_window: request of cache 1 failed");
    wait_quiet();

    // Arrivals at cache 0, from its load
    fill  = int'(sys_fill_at - start);
    snoop = int'(sys_snp_at - start);
    ack   = int'(sys_ack_at - start);
    check(sys_snp_at >= round, $sformatf("sys_snoop_fill_window %0d: cache 0 was not snooped", k));
    if (sys_snp_at >= round && snoop >= fill && snoop <= ack) hits++;
    $display("sys_snoop_fill_window %0d: %s at %0d, fill data at %0d, CompAck at %0d", k,
             inv ? "SnpInv" : "SnpShared", snoop, fill, ack);
    if (sys_snp_at >= round) lead += fill + (k + 1) % 4 - snoop;
  end
  $display("sys_snoop_fill_window: %0d of 16 snoops reached cache 0 between its fill data and CompAck",
           hits);
  check(hits > 0, "sys_snoop_fill_window: no snoop met a fill before its install");
  sys_model_ok("sys_snoop_fill_window");
endtask
`endif

// A snoop breaks an LR reservation
task automatic test_sys_lr_break();
  addr_t a;
  bit [63:0] v;
  bit [2:0] st;
  bit ok;
  sys_need_caches(2, "sys_lr_break", ok);
  if (!ok) return;
  a = addr_of(line_at(60, 10)) + 8;
  lr(0, a, 0, v, st);
  store(1, addr_of(line_at(60, 10)), sys_beat_values(1), 32'h0000_0f00, st);
  sc(0, a, 0, 64'(sys_value(0)), st);
  check(st == 3'(`JL2_RSP_SC_FAIL), $sformatf("sys_lr_break: SC answered %0d after a snoop", st));
  lr(0, a, 0, v, st);
  sc(0, a, 0, 64'(sys_value(0)), st);
  $display("sys_lr_break: SC after an undisturbed LR answered %0d", st);
  sys_model_ok("sys_lr_break");
endtask

// A store merges into a pending ReadShared miss
task automatic test_sys_store_merge_rs();
  line_t line;
  line_data_t d;
  bit [2:0] st;
  int tl, ts, tl2;
  core_result_t r;
  longint since;
  bit ok;
  sys_need_caches(2, "sys_store_merge_rs", ok);
  if (!ok) return;
  line = line_at(70, 11);
  load(1, addr_of(line), 0, d, st);
  since = cycle;
  nb_load(0, addr_of(line), 1, tl);
  nb_store(0, addr_of(line, 1), sys_beat_values(0), 32'h00ff_ff00, ts);
  nb_load(0, addr_of(line, 1), 0, tl2);
  wait_ticket(tl, r);
  wait_ticket(ts, r);
  check(r.status == 3'(`JL2_RSP_OKAY), "sys_store_merge_rs: store failed");
  wait_ticket(tl2, r);
  $display("sys_store_merge_rs: cache 0 sent %0d ReadShared, %0d Upgrade, %0d ReadUnique",
           count_msgs(0, CH_REQ, int'(`JL2_REQ_RS), line, since), count_msgs(
           0, CH_REQ, int'(`JL2_REQ_UPG), line, since), count_msgs(0, CH_REQ, int'(`JL2_REQ_RU),
                                                                   line, since));
  sys_model_ok("sys_store_merge_rs");
endtask

// CLEAN of an M line crossed by a SnpInv (inv = 1) or a SnpShared
task automatic sys_clean_cross(bit inv, string tag);
  line_t lines[$];
  bit ok;
  sys_need_caches(2, tag, ok);
  if (!ok) return;
  for (int k = 0; k < 12; k++) begin
    line_t line;
    bit [2:0] st;
    int tc, to;
    core_result_t r;
    line = line_at(80 + k, 12);
    lines.push_back(line);
    store(0, addr_of(line), sys_beat_values(0), 32'hffff_ffff, st);
    wait_quiet();
    nb_simple(0, `JL2_OP_CLEAN, addr_of(line), tc);
    wait_cycles(k);
    if (inv) nb_store(1, addr_of(line), sys_beat_values(1), 32'h0000_ffff, to);
    else nb_load(1, addr_of(line), 1, to);
    wait_ticket(tc, r);
    check(r.status == 3'(`JL2_RSP_OKAY), $sformatf("%s: CLEAN answered %0d", tag, r.status));
    wait_ticket(to, r);
  end
  wait_quiet();
  sys_check_memory(lines, tag);
  sys_model_ok(tag);
endtask

// A miss with three targets (AMO, LOAD, AMO) under core response
// backpressure; the SnpInv of another cache's store waits at the home
task automatic test_sys_three_targets();
  bit ok;
  sys_need_caches(2, "sys_three_targets", ok);
  if (!ok) return;
  for (int k = 0; k < 6; k++) begin
    line_t line;
    addr_t a;
    int t0, t1, t2, t3;
    core_result_t r;
    line = line_at(90 + k, 13);
    a = addr_of(line) + 16;
    cfg.rsp_stall_pct = 85;
    cfg.snp_hold_line = line;
    cfg.snp_hold = 1;
    nb_amo(0, a, 0, `JL2_AMO_ADD, 64'd5, t0);
    nb_load(0, addr_of(line), 0, t1);
    nb_amo(0, a, 1, `JL2_AMO_MAXU, {32'h0, sys_value(0)}, t2);
    wait_cycles(k * 3);
    nb_store(1, addr_of(line), sys_beat_values(1), 32'h000f_0000, t3);
    wait_cycles(150);
    cfg.snp_hold = 0;
    wait_ticket(t0, r);
    wait_ticket(t1, r);
    wait_ticket(t2, r);
    wait_ticket(t3, r);
    cfg.rsp_stall_pct = 0;
  end
  wait_quiet();
  begin
    line_t lines[$];
    for (int k = 0; k < 6; k++) lines.push_back(line_at(90 + k, 13));
    sys_check_memory(lines, "sys_three_targets");
  end
  sys_model_ok("sys_three_targets");
endtask

// Upgrade answered M after the owner gave dirty data, then an eviction
task automatic test_sys_upgrade_dirty_evict();
  line_t line;
  line_data_t d;
  bit [2:0] st;
  longint since;
  bit ok;
  sys_need_caches(2, "sys_upgrade_dirty_evict", ok);
  if (!ok) return;
  line = line_at(0, 14);
  store(1, addr_of(line), sys_beat_values(1), 32'hffff_ffff, st);
  load(0, addr_of(line), 1, d, st);
  since = cycle;
  store(0, addr_of(line, 1), sys_beat_values(0), 32'h0f0f_0f0f, st);
  $display("sys_upgrade_dirty_evict: cache 0 sent %0d Upgrade, %0d ReadUnique", count_msgs(
           0, CH_REQ, int'(`JL2_REQ_UPG), line, since), count_msgs(0, CH_REQ, int'(`JL2_REQ_RU),
                                                                   line, since));
  sys_evict(0, 14, 1);
  wait_quiet();
  check(count_msgs(0, CH_REQ, int'(`JL2_REQ_WB), line, since) == 1,
        "sys_upgrade_dirty_evict: the upgraded line was not written back");
  check(jl2_ref_pkg::jl2_ref_check_mem(longint'(line), mem_read(line), cycle) == 0,
        "sys_upgrade_dirty_evict: memory lost the data");
  sys_model_ok("sys_upgrade_dirty_evict");
endtask

// A polling load on a queued line sees the new value in bounded time
localparam int SYS_POLL_LIMIT = 4 * `JL2_IQ_AGE_LIMIT;

task automatic test_sys_poll_queued();
  int worst;
  bit ok;
  sys_need_caches(2, "sys_poll_queued", ok);
  if (!ok) return;
  worst = 0;
  for (int k = 0; k < 8; k++) begin
    line_t line;
    line_data_t d;
    bit [2:0] st;
    bit [31:0] v;
    int t;
    core_result_t r;
    longint done_at;
    line = line_at(100 + k, 15);
    load(1, addr_of(line), 0, d, st);
    v = sys_value(0);
    nb_store(0, addr_of(line), beat_t'(v), 32'h0000_000f, t);
    wait_ticket(t, r);
    done_at = r.last_cycle;
    do begin
      load(1, addr_of(line), 0, d, st);
    end while (d[31:0] != v && cycle - done_at < 20 * SYS_POLL_LIMIT);
    if (int'(cycle - done_at) > worst) worst = int'(cycle - done_at);
  end
  $display("sys_poll_queued: new value seen at most %0d cycles after the store", worst);
  check(worst <= SYS_POLL_LIMIT, $sformatf(
        "sys_poll_queued: %0d cycles, limit %0d", worst, SYS_POLL_LIMIT));
  sys_model_ok("sys_poll_queued");
endtask

// SC without a reservation on I, S and O lines sends nothing
task automatic test_sys_sc_no_resv();
  line_t li, ls, lo;
  line_data_t d;
  bit [2:0] st;
  longint since;
  bit ok;
  sys_need_caches(2, "sys_sc_no_resv", ok);
  if (!ok) return;
  li = line_at(110, 16);
  ls = line_at(111, 16);
  lo = line_at(112, 16);
  load(0, addr_of(ls), 0, d, st);
  load(1, addr_of(ls), 0, d, st);
  store(0, addr_of(lo), sys_beat_values(0), 32'hffff_ffff, st);
  load(1, addr_of(lo), 0, d, st);
  wait_quiet();
  since = cycle;
  for (int i = 0; i < 3; i++) begin
    line_t l;
    l = (i == 0) ? li : (i == 1) ? ls : lo;
    sc(0, addr_of(l) + 4, 0, 64'(sys_value(0)), st);
    check(st == 3'(`JL2_RSP_SC_FAIL), $sformatf("sys_sc_no_resv: SC on line %0d answered %0d", i, st
          ));
    wait_cycles(40);
    check(count_msgs(0, CH_REQ, -1, l, since) == 0, $sformatf(
          "sys_sc_no_resv: SC without reservation sent a request (line %0d)", i));
  end
  $display("sys_sc_no_resv: %0d requests after the SCs", count_msgs(0, CH_REQ, -1, li, since
           ) + count_msgs(0, CH_REQ, -1, ls, since) + count_msgs(0, CH_REQ, -1, lo, since));
  sys_model_ok("sys_sc_no_resv");
endtask

// ============================================================================
// Dispatch
// ============================================================================
// Every test runs in its own process, so the simulator compiles each one as a
// separate routine instead of one routine holding every test.
int sys_request = -1;
bit sys_finished = 1'b0;

// Index of a system test, -1 when the name is not one
function automatic int sys_index(string name);
  case (name)
    "rand_4c": return 0;
    "rand_2c": return 1;
    "load_hit_latency": return 2;
    "miss_bw": return 3;
    "hit_rate": return 4;
    "snoop_bound": return 5;
    "snoop_bound+FILL_STORM": return 5;
    "snoop_bound+UPGRADE_STORM": return 5;
    "sys_upgrade_race": return 8;
    "sys_snoop_victim": return 9;
    "sys_snoop_fill_window": return 10;
    "sys_lr_break": return 11;
    "sys_store_merge_rs": return 12;
    "sys_clean_cross_inv": return 13;
    "sys_clean_cross_shared": return 14;
    "sys_three_targets": return 15;
    "sys_upgrade_dirty_evict": return 16;
    "sys_poll_queued": return 17;
    "sys_sc_no_resv": return 18;
    default: return -1;
  endcase
endfunction

task automatic run_system_test(input string name, output bit found);
  found = sys_index(name) >= 0;
  if (!found) return;
  sys_finished = 1'b0;
  sys_request  = sys_index(name);
  wait (sys_finished);
endtask

// rand_4c
initial begin
  wait (sys_request == 0);
  test_rand(4, "rand_4c");
  sys_finished = 1'b1;
end

// rand_2c
initial begin
  wait (sys_request == 1);
  test_rand(2, "rand_2c");
  sys_finished = 1'b1;
end

// load_hit_latency
initial begin
  wait (sys_request == 2);
  test_load_hit_latency();
  sys_finished = 1'b1;
end

// miss_bw
initial begin
  wait (sys_request == 3);
  test_miss_bw();
  sys_finished = 1'b1;
end

// hit_rate
initial begin
  wait (sys_request == 4);
  test_hit_rate();
  sys_finished = 1'b1;
end

// snoop_bound
initial begin
  wait (sys_request == 5);
  test_snoop_bound();
  sys_finished = 1'b1;
end

// sys_upgrade_race
initial begin
  wait (sys_request == 8);
  test_sys_upgrade_race();
  sys_finished = 1'b1;
end

// sys_snoop_victim
initial begin
  wait (sys_request == 9);
  test_sys_snoop_victim();
  sys_finished = 1'b1;
end

// sys_snoop_fill_window
initial begin
  wait (sys_request == 10);
  test_sys_snoop_fill_window();
  sys_finished = 1'b1;
end

// sys_lr_break
initial begin
  wait (sys_request == 11);
  test_sys_lr_break();
  sys_finished = 1'b1;
end

// sys_store_merge_rs
initial begin
  wait (sys_request == 12);
  test_sys_store_merge_rs();
  sys_finished = 1'b1;
end

// sys_clean_cross_inv
initial begin
  wait (sys_request == 13);
  sys_clean_cross(1, "sys_clean_cross_inv");
  sys_finished = 1'b1;
end

// sys_clean_cross_shared
initial begin
  wait (sys_request == 14);
  sys_clean_cross(0, "sys_clean_cross_shared");
  sys_finished = 1'b1;
end

// sys_three_targets
initial begin
  wait (sys_request == 15);
  test_sys_three_targets();
  sys_finished = 1'b1;
end

// sys_upgrade_dirty_evict
initial begin
  wait (sys_request == 16);
  test_sys_upgrade_dirty_evict();
  sys_finished = 1'b1;
end

// sys_poll_queued
initial begin
  wait (sys_request == 17);
  test_sys_poll_queued();
  sys_finished = 1'b1;
end

// sys_sc_no_resv
initial begin
  wait (sys_request == 18);
  test_sys_sc_no_resv();
  sys_finished = 1'b1;
end

`undef JL2_SYS_C0
`ifdef JL2_HN_SYSTEM
`undef JL2_SYS_HOME
`endif
// verilator lint_on UNUSEDSIGNAL
