// ============================================================================
// tests_param.svh : tests of the parameter ends
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

`define JL2_PARAM_C0 jl2_tb_top.g_cache[0].g_on

// ============================================================================
// Port monitor of cache 0
// ============================================================================
// Misses open per MSHR ID, from the request to the CompAck
bit     param_miss_open     [64];
int     param_miss_count;
int     param_miss_peak;
longint param_first_grant;

// Snoop queue use: snoops delivered, credits returned, snoops finished
int     param_snp_delivered;
int     param_snp_credits;
int     param_snp_finished;
int     param_snp_peak;
bit     param_snp_resp_done [256];
int     param_snp_beats     [256];
bit     param_snp_wants_data[256];

// Invalidation queue seen at the ports: a SnpInv answered I before the
// line-loss notice of its line leaves the line queued
bit     param_iq_watch      [line_t];
line_t  param_iq_snoop_line [256];
bit     param_iq_snoop_open [256];
bit     param_iq_noticed    [line_t];
bit     param_iq_queued     [line_t];
int     param_iq_peak;
int     param_iq_answers;

int     param_errors_at_ports;
bit     param_mon_on;

// A snoop is finished once its SnpResp and any data beats have been sent
function automatic void param_snoop_finish(int txn);
  if (param_snp_resp_done[txn] && (!param_snp_wants_data[txn] || param_snp_beats[txn] == 2)) begin
    param_snp_resp_done[txn] = 1'b0;
    param_snp_beats[txn] = 0;
    param_snp_finished++;
  end
endfunction

// verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
always @(posedge clk) begin
  if (!rst_n) begin
    for (int i = 0; i < 64; i++) param_miss_open[i] = 1'b0;
    for (int i = 0; i < 256; i++) begin
      param_snp_resp_done[i] = 1'b0;
      param_snp_beats[i] = 0;
      param_iq_snoop_open[i] = 1'b0;
    end
    param_miss_count = 0;
    param_snp_delivered = 0;
    param_snp_credits = 0;
    param_snp_finished = 0;
    param_iq_noticed.delete();
    param_iq_queued.delete();
  end else if (param_mon_on) begin
    // Misses
    if (`JL2_PARAM_C0.m_req_valid && !`JL2_PARAM_C0.m_req_txn[`JL2_TXN_VICTIM_BIT] &&
        (`JL2_PARAM_C0.m_req_op == `JL2_REQ_RS || `JL2_PARAM_C0.m_req_op == `JL2_REQ_RU ||
         `JL2_PARAM_C0.m_req_op == `JL2_REQ_UPG)) begin
      int txn;
      txn = int'(`JL2_PARAM_C0.m_req_txn);
      if (txn >= MSHRS) tb_error($sformatf("request with MSHR ID %0d, MSHRS %0d", txn, MSHRS));
      if (param_miss_open[txn]) tb_error($sformatf("MSHR ID %0d reused while open", txn));
      param_miss_open[txn] = 1'b1;
      param_miss_count++;
      if (param_miss_count > param_miss_peak) param_miss_peak = param_miss_count;
    end
    if (`JL2_PARAM_C0.m_rsp_valid && `JL2_PARAM_C0.m_rsp_op == `JL2_MRSP_COMPACK &&
        param_miss_open[`JL2_PARAM_C0.m_rsp_txn[5:0]]) begin
      param_miss_open[`JL2_PARAM_C0.m_rsp_txn[5:0]] = 1'b0;
      param_miss_count--;
    end
    if (`JL2_PARAM_C0.s_dat_valid && param_first_grant == 0) param_first_grant = cycle;

    // Snoop queue
    if (`JL2_PARAM_C0.s_snp_crd) param_snp_credits++;
    if (`JL2_PARAM_C0.s_snp_valid) begin
      param_snp_delivered++;
      param_snp_resp_done[`JL2_PARAM_C0.s_snp_txn] = 1'b0;
      param_snp_beats[`JL2_PARAM_C0.s_snp_txn] = 0;
      param_snp_wants_data[`JL2_PARAM_C0.s_snp_txn] = 1'b0;
    end
    if (`JL2_PARAM_C0.m_rsp_valid && `JL2_PARAM_C0.m_rsp_op == `JL2_MRSP_SNPRESP) begin
      param_snp_resp_done[`JL2_PARAM_C0.m_rsp_txn] = 1'b1;
      param_snp_wants_data[`JL2_PARAM_C0.m_rsp_txn] = `JL2_PARAM_C0.m_rsp_data;
      param_snoop_finish(int'(`JL2_PARAM_C0.m_rsp_txn));
    end
    if (`JL2_PARAM_C0.m_dat_valid && `JL2_PARAM_C0.m_dat_kind == `JL2_MDAT_SNP) begin
      param_snp_beats[`JL2_PARAM_C0.m_dat_txn]++;
      param_snoop_finish(int'(`JL2_PARAM_C0.m_dat_txn));
    end
    if (param_snp_delivered - param_snp_finished > param_snp_peak)
      param_snp_peak = param_snp_delivered - param_snp_finished;

    // Invalidation queue, notices before answers of the same cycle
    if (`JL2_PARAM_C0.m_core_inv_valid) begin
      line_t line;
      line = line_t'(`JL2_PARAM_C0.m_core_inv_line);
      if (param_iq_watch.exists(line)) begin
        param_iq_noticed[line] = 1'b1;
        if (param_iq_queued.exists(line)) param_iq_queued.delete(line);
      end
    end
    if (`JL2_PARAM_C0.s_snp_valid && `JL2_PARAM_C0.s_snp_op == `JL2_SNP_INV &&
        param_iq_watch.exists(line_t'(`JL2_PARAM_C0.s_snp_line))) begin
      param_iq_snoop_line[`JL2_PARAM_C0.s_snp_txn] = line_t'(`JL2_PARAM_C0.s_snp_line);
      param_iq_snoop_open[`JL2_PARAM_C0.s_snp_txn] = 1'b1;
      param_iq_noticed[line_t'(`JL2_PARAM_C0.s_snp_line)] = 1'b0;
    end
    if (`JL2_PARAM_C0.m_rsp_valid && `JL2_PARAM_C0.m_rsp_op == `JL2_MRSP_SNPRESP &&
        param_iq_snoop_open[`JL2_PARAM_C0.m_rsp_txn]) begin
      line_t line;
      line = param_iq_snoop_line[`JL2_PARAM_C0.m_rsp_txn];
      param_iq_snoop_open[`JL2_PARAM_C0.m_rsp_txn] = 1'b0;
      param_iq_answers++;
      if (!param_iq_noticed[line]) param_iq_queued[line] = 1'b1;
      if (param_iq_queued.num() > param_iq_peak) param_iq_peak = param_iq_queued.num();
      if (param_iq_queued.num() > IQ_DEPTH) begin
        param_errors_at_ports++;
        tb_error($sformatf(
                 "SnpResp for line 0x%0h before its notice leaves %0d lines queued, IQ_DEPTH %0d",
                 line, param_iq_queued.num(), IQ_DEPTH));
      end
    end
  end
end
// verilator lint_on BLKSEQ

// ============================================================================
// Helpers
// ============================================================================
// Distinct lines in access order, newest last
function automatic void param_touch(ref line_t recent[$], input line_t line);
  foreach (recent[i])
  if (recent[i] == line) begin
    recent.delete(i);
    break;
  end
  recent.push_back(line);
endfunction

function automatic int param_count_victim_wb(longint since);
  int n;
  n = 0;
  foreach (fab_log[i])
  if (fab_log[i].cyc >= since && fab_log[i].cache == 0 && fab_log[i].chan == CH_REQ &&
        fab_log[i].op == int'(`JL2_REQ_WB) && fab_log[i].txn >= 32)
    n++;
  return n;
endfunction

task automatic param_status(output bit [31:0] value);
  bit err;
  apb_read(0, `JL2_REG_STATUS, value, err);
endtask

// ============================================================================
// way_plru
// ============================================================================
// Random hits between misses to one set. The victim of every miss must be a
// resident line and none of the log2(WAYS) lines used last, which no
// tree pseudo-LRU evicts.
task automatic t_way_plru();
  line_t resident[$];
  line_t recent[$];
  int set;
  int protect;
  int misses;
  int true_lru;
  param_mon_on = 1;
  set = 9 % SETS;
  protect = $clog2(WAYS);
  misses = 6 * WAYS;
  true_lru = 0;
  for (int w = 0; w < WAYS; w++) begin
    line_t line;
    line = line_at(300 + w, set);
    load_check(0, line, mem_read(line), "way_plru fill");
    resident.push_back(line);
    param_touch(recent, line);
  end
  wait_quiet();
  for (int w = 0; w < WAYS; w++)
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_EVC, resident[w], 0), 0, "EvictClean while filling");

  for (int n = 0; n < misses; n++) begin
    line_t line;
    line_t victim;
    int found;
    longint since;

    // Hits
    repeat ($urandom % (WAYS + 1)) begin
      line = resident[$urandom%resident.size()];
      since = cycle;
      load_check(0, line, mem_read(line), "way_plru hit");
      check_eq(count_reqs(0, line, since), 0, "requests for a hit in a full set");
      param_touch(recent, line);
    end

    // Miss and its victim
    line = line_at(400 + n, set);
    since = cycle;
    load_check(0, line, mem_read(line), "way_plru miss");
    wait_quiet();
    found = 0;
    foreach (resident[i])
    if (count_msgs(0, CH_REQ, `JL2_REQ_EVC, resident[i], since) != 0) begin
      victim = resident[i];
      found++;
    end
    check_eq(found, 1, $sformatf("way_plru miss %0d: resident lines evicted", n));
    if (found != 1) return;
    for (int i = recent.size() - protect; i < recent.size(); i++)
    if (recent[i] == victim)
      tb_error($sformatf(
               "way_plru miss %0d: victim 0x%0h was used %0d accesses before the miss",
               n,
               victim,
               recent.size() - i
               ));
    if (recent[0] == victim) true_lru++;
    foreach (resident[i])
    if (resident[i] == victim) begin
      resident.delete(i);
      break;
    end
    foreach (recent[i])
    if (recent[i] == victim) begin
      recent.delete(i);
      break;
    end
    resident.push_back(line);
    param_touch(recent, line);
  end

  // Every resident line still hits
  foreach (resident[i]) begin
    longint since;
    since = cycle;
    load_check(0, resident[i], mem_read(resident[i]), "way_plru final");
    check_eq(count_reqs(0, resident[i], since), 0, "requests for a resident line");
  end
  $display("way_plru: %0d ways, %0d misses, victim outside the last %0d used every time, %0d %s",
           WAYS, misses, protect, true_lru, "times the least recently used line");
endtask

// ============================================================================
// mshr_full
// ============================================================================
// More misses than MSHRs to empty sets at a slow home. The port may show no
// more misses open than MSHRS, every MSHR must be used, and a hit must pass
// the waiting misses.
task automatic t_mshr_full();
  line_t hot;
  line_t lines[$];
  int tickets[$];
  int hit;
  core_result_t r;
  core_result_t hit_result;
  bit [31:0] status;
  int busy;
  param_mon_on = 1;
  cfg.home_random = 0;
  cfg.home_latency = 400;
  cfg.timeout_cycles = 400000;
  hot = line_at(5, 11 % SETS);
  load_check(0, hot, mem_read(hot), "mshr_full hot line");
  wait_quiet();

  param_miss_peak = 0;
  param_first_grant = 0;
  for (int i = 0; i < MSHRS + 4; i++) lines.push_back(line_at(600 + (20 + i) / SETS, (20 + i) % SETS));
  foreach (lines[i]) begin
    int t;
    nb_load(0, addr_of(lines[i], i % 2), 1, t);
    tickets.push_back(t);
  end
  nb_load(0, addr_of(hot, 1), 0, hit);
  wait_ticket(hit, hit_result);
  wait_cycles(100);
  param_status(status);
  busy = int'(status[7:2]);

  foreach (tickets[i]) begin
    wait_ticket(tickets[i], r);
    expect_ok(r.status, "mshr_full miss");
    check_line(r.data, mem_read(lines[i]), "mshr_full miss data");
  end
  wait_quiet();
  $display("mshr_full: %0d misses, at most %0d open at the port, STATUS.MSHRS_BUSY %0d of %0d",
           lines.size(), param_miss_peak, busy, MSHRS);
  $display("mshr_full: hit answered at cycle %0d, first grant data at cycle %0d",
           hit_result.last_cycle, param_first_grant);
  check_eq(param_miss_peak, MSHRS, "misses open at once");
  check_eq(busy, MSHRS, "STATUS.MSHRS_BUSY with every MSHR in use");
  expect_ok(hit_result.status, "hit behind full MSHRs");
  check(hit_result.last_cycle < param_first_grant, "hit waited for a miss to be granted");
endtask

// ============================================================================
// victim_full
// ============================================================================
// Dirty sets and more misses than victim entries while the home holds every
// Writeback. Exactly VICTIMS misses may go out, the rest wait for a free
// entry, and memory must hold every evicted line once the Writebacks run.
task automatic t_victim_full();
  int nsets;
  line_t misses[$];
  int tickets[$];
  line_data_t expected[line_t];
  longint since;
  int sent;
  int answered;
  int writebacks;
  bit [31:0] status;
  param_mon_on = 1;
  nsets = VICTIMS + 3;
  cfg.timeout_cycles = 400000;

  // A held Writeback keeps its request credit, so the misses need spare ones
  cfg.req_credits = 15;
  reset_system();
  wait_ready();

  for (int k = 0; k < nsets; k++) begin
    int set;
    set = (30 + k) % SETS;
    for (int w = 0; w < WAYS; w++) begin
      line_t line;
      beat_t b;
      bit [2:0] st;
      line = line_at(500 + w, set);
      b = rand_beat();
      store(0, addr_of(line, 0), b, ALL_BYTES, st);
      expect_ok(st, "victim_full store");
      expected[line] = put_beat(mem_read(line), 0, b);
    end
    misses.push_back(line_at(520, set));
  end
  wait_quiet();

  cfg.home_hold_wb = 1;
  since = cycle;
  foreach (misses[i]) begin
    int t;
    nb_load(0, addr_of(misses[i]), 1, t);
    tickets.push_back(t);
  end
  wait_cycles(600);
  sent = 0;
  foreach (misses[i]) sent += count_msgs(0, CH_REQ, `JL2_REQ_RS, misses[i], since);
  answered = 0;
  foreach (tickets[i]) if (result_ready(tickets[i])) answered++;
  writebacks = param_count_victim_wb(since);
  param_status(status);
  $display("victim_full: Writebacks held, %0d misses sent, %0d answered, %0d Writebacks, %s %0d",
           sent, answered, writebacks, "STATUS.VICTIMS_BUSY", status[15:12]);
  check_eq(sent, VICTIMS, "misses sent while every victim entry waits");
  check_eq(answered, VICTIMS, "misses answered while every victim entry waits");
  check_eq(writebacks, VICTIMS, "victim Writebacks while held");
  check_eq(status[15:12], VICTIMS, "STATUS.VICTIMS_BUSY with every entry waiting");
  foreach (fab_log[i])
  if (fab_log[i].cyc >= since && fab_log[i].cache == 0 && fab_log[i].chan == CH_REQ &&
        fab_log[i].op == int'(`JL2_REQ_WB))
    check(fab_log[i].txn >= 32 && fab_log[i].txn < 32 + VICTIMS, $sformatf(
          "Writeback with ID %0d, VICTIMS %0d", fab_log[i].txn, VICTIMS));

  cfg.home_hold_wb = 0;
  foreach (tickets[i]) begin
    core_result_t r;
    wait_ticket(tickets[i], r);
    expect_ok(r.status, "victim_full miss");
    check_line(r.data, mem_read(misses[i]), "victim_full miss data");
  end
  wait_quiet();
  writebacks = param_count_victim_wb(since);
  check_eq(writebacks, nsets, "victim Writebacks in all");
  foreach (expected[line])
  if (count_msgs(0, CH_REQ, `JL2_REQ_WB, line, since) != 0)
    check_line(mem_read(line), expected[line], "memory after a held Writeback");
endtask

// ============================================================================
// snoop_full
// ============================================================================
// Snoops to M lines while no data credit is given, so no snoop can finish.
// The cache must offer exactly SNOOP_DEPTH snoop credits and return one only
// after a snoop has sent its SnpResp and both data beats.
task automatic t_snoop_full();
  line_t lines[$];
  line_data_t data[$];
  int tickets[$];
  int initial_credits;
  int waited;
  param_mon_on = 1;
  cfg.dat_credits = 0;
  cfg.timeout_cycles = 200000;
  reset_system();
  wait_ready();
  wait_cycles(SNOOP_DEPTH + 20);
  initial_credits = param_snp_credits;

  for (int k = 0; k < SNOOP_DEPTH + 3; k++) begin
    line_data_t d;
    lines.push_back(line_at(700 + k, (40 + k) % SETS));
    d = {rand_beat(), rand_beat()};
    store_line(0, lines[k], d);
    data.push_back(d);
  end
  wait_quiet();

  param_snp_peak = 0;
  foreach (lines[k]) begin
    int t;
    nb_probe(0, `JL2_SNP_SHARED, lines[k], t);
    tickets.push_back(t);
  end
  wait_cycles(300);
  check_eq(param_snp_delivered, SNOOP_DEPTH, "snoops delivered with no data credit");
  check_eq(param_snp_credits, initial_credits, "snoop credits returned with no data credit");

  // The home hands data credits back as beats arrive, so two are enough
  home_give_credit(0, 2);
  home_give_credit(0, 2);
  waited = 0;
  while (param_snp_finished < lines.size() && waited < 2000) begin
    wait_cycles(1);
    waited++;
    check(param_snp_credits - initial_credits <= param_snp_finished, $sformatf(
          "%0d snoop credits returned for %0d finished snoops",
          param_snp_credits - initial_credits, param_snp_finished));
    check(param_snp_delivered - param_snp_finished <= SNOOP_DEPTH, $sformatf(
          "%0d snoops in the cache, SNOOP_DEPTH %0d", param_snp_delivered - param_snp_finished,
          SNOOP_DEPTH));
  end
  foreach (tickets[k]) begin
    hcmd_result_t p;
    home_wait(tickets[k], p);
    check_eq(p.state, `JL2_ST_O, "SnpShared of an M line, final state");
    check(p.data, "SnpShared of an M line gave no data");
    check_line(p.snoop_data, data[k], "snoop data");
  end
  wait_quiet();
  $display("snoop_full: %0d initial snoop credits, at most %0d snoops held, %0d finished",
           initial_credits, param_snp_peak, param_snp_finished);
  check_eq(initial_credits, SNOOP_DEPTH, "snoop credits after reset");
  check_eq(param_snp_peak, SNOOP_DEPTH, "snoops held at once");
  check_eq(param_snp_finished, lines.size(), "snoops finished");
endtask

// ============================================================================
// iq_full
// ============================================================================
// SnpInv floods on S lines with hits streaming. At no time may more lines be
// answered and not yet given up than IQ_DEPTH, so with the queue full, or with
// IQ_DEPTH 0, the notice of a line comes before its SnpResp.
task automatic t_iq_full();
  line_t hot;
  int rounds;
  int status_peak;
  param_mon_on = 1;
  rounds = 4;
  hot = line_at(60, 5 % SETS);
  load_check(0, hot, mem_read(hot), "iq_full hot line");
  param_iq_peak = 0;
  param_iq_answers = 0;
  param_errors_at_ports = 0;
  status_peak = 0;

  for (int round = 0; round < rounds; round++) begin
    line_t lines[$];
    int probes[$];
    int loads[$];
    bit stop;
    for (int k = 0; k < IQ_DEPTH + 3; k++) begin
      line_t line;
      line = line_at(800 + 16 * round + k, (50 + k) % SETS);
      lines.push_back(line);
      param_iq_watch[line] = 1'b1;
      make_shared(0, line);
    end
    wait_quiet();

    stop = 0;
    fork
      begin
        for (int k = 0; k < 48; k++) begin
          int t;
          nb_load(0, addr_of(hot, k % 2), 0, t);
          loads.push_back(t);
        end
      end
      begin
        wait_cycles(round);
        foreach (lines[k]) begin
          int t;
          nb_probe(0, `JL2_SNP_INV, lines[k], t);
          probes.push_back(t);
          if (round % 2 != 0) wait_cycles(3);
        end
      end
      begin
        while (!stop) begin
          bit [31:0] s;
          param_status(s);
          if (int'(s[11:8]) > status_peak) status_peak = int'(s[11:8]);
        end
      end
      begin
        while (probes.size() < lines.size() || loads.size() < 48) wait_cycles(1);
        foreach (probes[k]) begin
          hcmd_result_t p;
          home_wait(probes[k], p);
          check_eq(p.state, `JL2_ST_I, "SnpInv of an S line");
          check(!p.data, "SnpInv of an S line gave data");
        end
        foreach (loads[k]) begin
          core_result_t r;
          wait_ticket(loads[k], r);
          expect_ok(r.status, "hit during the flood");
        end
        stop = 1;
      end
    join

    // Every line is gone after a FENCE
    begin
      bit [2:0] st;
      fence(0, st);
      expect_ok(st, "fence after the flood");
    end
    foreach (lines[k]) begin
      longint since;
      since = cycle;
      load_check(0, lines[k], mem_read(lines[k]), "load after the flood");
      check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, lines[k], since), 1, "load after the flood misses");
    end
  end
  wait_quiet();
  $display("iq_full: %0d SnpInv answers, at most %0d lines queued at the ports, %s %0d, IQ_DEPTH %0d",
           param_iq_answers, param_iq_peak, "STATUS.IQ_ENTRIES up to", status_peak, IQ_DEPTH);
  check_eq(param_iq_answers, rounds * (IQ_DEPTH + 3), "SnpInv answers seen");
  check_eq(param_iq_peak, IQ_DEPTH, "lines queued at once");
  check(status_peak <= IQ_DEPTH, $sformatf("STATUS.IQ_ENTRIES %0d, IQ_DEPTH %0d", status_peak,
                                           IQ_DEPTH));
endtask

// ============================================================================
// addr_top
// ============================================================================
// Lines that differ only in the top address bit, and the highest line, held
// together in one set, snooped, evicted and written back.
task automatic t_addr_top();
  line_t top;
  line_t low;
  line_t high;
  line_t last;
  line_data_t low_data;
  line_data_t high_data;
  line_data_t last_data;
  hcmd_result_t p;
  longint since;
  bit [2:0] st;
  int set;
  param_mon_on = 1;
  top = line_t'(1) << (PADDR_WIDTH - 7);
  set = 17 % SETS;
  low = line_at(900, set);
  high = low | top;
  last = (top << 1) - 1;
  check_eq(high % SETS, set, "set of the high line");

  since = cycle;
  low_data = {rand_beat(), rand_beat()};
  high_data = {rand_beat(), rand_beat()};
  last_data = {rand_beat(), rand_beat()};
  store_line(0, high, high_data);
  store_line(0, low, low_data);
  store_line(0, last, last_data);
  load_check(0, high, high_data, "high line");
  load_check(0, low, low_data, "low line");
  load_check(0, last, last_data, "last line");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, high, since), 1, "ReadUnique naming the high line");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, low, since), 1, "ReadUnique naming the low line");
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, last, since), 1, "ReadUnique naming the last line");

  // Snoops tell the two lines apart
  probe(0, `JL2_SNP_SHARED, high, p);
  check_eq(p.state, `JL2_ST_O, "SnpShared of the high line");
  check(p.data, "SnpShared of the high line gave no data");
  check_line(p.snoop_data, high_data, "snoop data of the high line");
  probe(0, `JL2_SNP_INV, low, p);
  check_eq(p.state, `JL2_ST_I, "SnpInv of the low line");
  check_line(p.snoop_data, low_data, "snoop data of the low line");
  load_check(0, high, high_data, "high line after snoops");
  probe(0, `JL2_SNP_SHARED, low | (top >> 1), p);
  check_eq(p.state, `JL2_ST_I, "SnpShared of a line never held");

  // Fill the set until the high line leaves, then take the last line with INVAL
  since = cycle;
  for (int k = 0; k < 4 * WAYS && count_msgs(0, CH_REQ, `JL2_REQ_WB, high, since) == 0; k++) begin
    load_check(0, line_at(910 + k, set), mem_read(line_at(910 + k, set)), "fill of the set");
    wait_quiet();
  end
  check_eq(count_msgs(0, CH_REQ, `JL2_REQ_WB, high, since), 1, "Writeback naming the high line");
  inval(0, addr_of(last), st);
  expect_ok(st, "INVAL of the last line");
  wait_quiet();
  check_line(mem_read(high), high_data, "memory of the high line");
  check_line(mem_read(low), low_data, "memory of the low line");
  check_line(mem_read(last), last_data, "memory of the last line");
  $display("addr_top: lines 0x%0h, 0x%0h and 0x%0h kept apart at PADDR_WIDTH %0d", low, high, last,
           PADDR_WIDTH);
endtask

`JL2_TEST(way_plru)
`JL2_TEST(mshr_full)
`JL2_TEST(victim_full)
`JL2_TEST(snoop_full)
`JL2_TEST(iq_full)
`JL2_TEST(addr_top)

`undef JL2_PARAM_C0
// verilator lint_on UNUSEDSIGNAL
