// ============================================================================
// tests_review.svh : write-buffer refill, line-loss notice, LR/SC progress
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

// ============================================================================
// Constants
// ============================================================================
localparam int REVIEW_ROUNDS      = 4;        // review_wb_refill rounds per beat
localparam int REVIEW_HIT_LINES   = 6;        // resident lines in other even sets
localparam int REVIEW_HITS_AFTER  = 16;       // hits issued behind the last fill
localparam int REVIEW_STREAM_OPEN = 12;       // hits outstanding in a background stream
localparam int REVIEW_LRSC_TARGET = 50;       // successful SCs each cache must reach
localparam int REVIEW_LRSC_LIMIT  = 60_000;   // cycles allowed for both to reach it
localparam int REVIEW_LRSC_WORD   = 16;       // byte offset of the counter in its line

// ============================================================================
// Helpers
// ============================================================================
// Expected contents of every line a review test touches
line_data_t review_expect[line_t];

// First use snapshots the home memory, so call it before the test writes the line
function automatic line_data_t review_expected(line_t line);
  if (!review_expect.exists(line)) review_expect[line] = mem_read(line);
  return review_expect[line];
endfunction

function automatic void review_write(line_t line, bit beat, beat_t data, bit [31:0] strb);
  line_data_t old;
  old = review_expected(line);
  review_expect[line] = put_beat(old, beat, merge(beat ? old[511:256] : old[255:0], data, strb));
endfunction

task automatic review_need_caches(int n, string tag, output bit ok);
  ok = NCACHES >= n;
  if (!ok) tb_error($sformatf("%s needs %0d caches, build has %0d", tag, n, NCACHES));
endtask

task automatic review_load_check(int c, line_t line, string what);
  line_data_t d;
  bit [2:0] st;
  load(c, addr_of(line, 0), 1, d, st);
  expect_ok(st, what);
  check_line(d, review_expected(line), what);
endtask

// First line-loss notice of a line on a cache since a cycle, -1 when none
function automatic longint review_notice(int c, line_t line, longint since);
  foreach (inv_log[c][i]) if (inv_log[c][i].cyc >= since && inv_log[c][i].line == line)
    return inv_log[c][i].cyc;
  return -1;
endfunction

// First fabric message of a kind since a cycle, -1 when none
function automatic longint review_msg(int c, chan_t ch, int op, line_t line, longint since);
  foreach (fab_log[i])
  if (fab_log[i].cyc >= since && fab_log[i].cache == c && fab_log[i].chan == ch &&
        fab_log[i].op == op && fab_log[i].line == line)
    return fab_log[i].cyc;
  return -1;
endfunction

// ============================================================================
// Background hit stream
// ============================================================================
// Hits keep the request pipeline busy, so queued invalidations and buffered
// writes are not drained in idle slots. Tickets are kept for later checks.
bit review_streaming;
int review_stream_tickets[$];

task automatic review_stream(int c, line_t line);
  int t;
  int n;
  n = 0;
  while (review_streaming) begin
    if (in_flight[c] < REVIEW_STREAM_OPEN) begin
      nb_load(c, addr_of(line, n % 2), 0, t);
      review_stream_tickets.push_back(t);
      n++;
    end
    wait_cycles(1);
  end
endtask

// Answers of the stream, taken once and checked against several losses
core_result_t review_stream_results[$];

task automatic review_stream_collect(string what);
  core_result_t r;
  review_stream_results.delete();
  while (review_stream_tickets.size() != 0) begin
    wait_ticket(review_stream_tickets.pop_front(), r);
    expect_ok(r.status, {what, " streamed load"});
    review_stream_results.push_back(r);
  end
endtask

// Every streamed load accepted after a loss must answer after its notice
function automatic void review_stream_check(line_t lost, longint loss, longint notice, string what);
  int late;
  int after;
  late  = 0;
  after = 0;
  foreach (review_stream_results[i]) begin
    core_result_t r;
    r = review_stream_results[i];
    if (r.accept_cycle <= loss) continue;
    after++;
    if (notice < 0 || r.first_cycle <= notice) begin
      if (late == 0)
        tb_error($sformatf(
                 "%s: load accepted at %0d, after the loss of line 0x%0h at %0d, answered at %0d, notice at %0d",
                 what, r.accept_cycle, lost, loss, r.first_cycle, notice));
      late++;
    end
  end
  if (late > 1) tb_error($sformatf("%s: %0d loads answered before the notice", what, late));
  $display("%s: %0d streamed loads accepted after the loss", what, after);
endfunction

function automatic void review_model_ok(string tag);
  int errs;
  errs = jl2_ref_pkg::jl2_ref_finish(cycle);
  check(errs == 0, $sformatf("%s: reference model reports %0d errors", tag, errs));
endfunction

// ============================================================================
// review_wb_refill
// ============================================================================
// X is taken in M and hit by an 8-byte store, hits to the same beat of other
// even sets follow back to back, then WAYS misses into the set of X. Each
// miss reserves its own way, so X must leave and a fill lands in its way.
task automatic review_refill_round(int beat, int index, int gap);
  line_t x;
  line_t hits[$];
  line_t fills[$];
  int set;
  int tag;
  int tickets[$];
  line_t ticket_line[$];
  bit ticket_full[$];
  core_result_t r;
  line_data_t dx;
  beat_t data;
  bit [31:0] strb;
  int t;
  longint t0;
  longint wb;
  int filled;
  string tag_s;
  tag_s = $sformatf("review_wb_refill beat %0d round %0d", beat, index);

  // Lines: every round has its own sets and tags
  set = (2 * ((seed * 7 + index * (REVIEW_HIT_LINES + 1)) % (SETS / 2))) % SETS;
  tag = 100 + 40 * index;
  x = line_at(tag, set);
  for (int k = 0; k < REVIEW_HIT_LINES; k++)
    hits.push_back(line_at(tag + 1 + k, set + 2 * (k + 1)));
  for (int m = 0; m < 2 * WAYS; m++) fills.push_back(line_at(tag + 1 + REVIEW_HIT_LINES + m, set));
  void'(review_expected(x));
  foreach (hits[k]) void'(review_expected(hits[k]));
  foreach (fills[m]) void'(review_expected(fills[m]));

  // Resident hit lines, X in M
  foreach (hits[k]) review_load_check(0, hits[k], {tag_s, " hit line preload"});
  dx = {rand_beat(), rand_beat()};
  store_line(0, x, dx);
  review_expect[x] = dx;

  // Store, hits, fills with a hit beside each, more hits
  t0   = cycle;
  data = rand_beat();
  strb = 32'hFF << (8 * ($urandom % 4));
  nb_store(0, addr_of(x, beat), data, strb, t);
  review_write(x, 1'(beat), data, strb);
  tickets.push_back(t);
  ticket_line.push_back(x);
  ticket_full.push_back(0);
  for (int g = 0; g < gap; g++) begin
    nb_load(0, addr_of(hits[g%REVIEW_HIT_LINES], beat), 0, t);
    tickets.push_back(t);
    ticket_line.push_back(hits[g%REVIEW_HIT_LINES]);
    ticket_full.push_back(0);
  end
  for (int m = 0; m < WAYS; m++) begin
    nb_load(0, addr_of(fills[m], beat), 1, t);
    tickets.push_back(t);
    ticket_line.push_back(fills[m]);
    ticket_full.push_back(1);
    nb_load(0, addr_of(hits[m%REVIEW_HIT_LINES], beat), 0, t);
    tickets.push_back(t);
    ticket_line.push_back(hits[m%REVIEW_HIT_LINES]);
    ticket_full.push_back(0);
  end
  for (int h = 0; h < REVIEW_HITS_AFTER; h++) begin
    nb_load(0, addr_of(hits[h%REVIEW_HIT_LINES], beat), 0, t);
    tickets.push_back(t);
    ticket_line.push_back(hits[h%REVIEW_HIT_LINES]);
    ticket_full.push_back(0);
  end

  // Answers of the burst; the store is the first ticket
  foreach (tickets[i]) begin
    wait_ticket(tickets[i], r);
    expect_ok(r.status, $sformatf("%s op %0d", tag_s, i));
    if (i == 0) continue;
    if (ticket_full[i])
      check_line(r.data, review_expected(ticket_line[i]), $sformatf(
                 "%s fill of line 0x%0h", tag_s, ticket_line[i]));
    else
      check(beat_of(r.data, addr_of(ticket_line[i], beat)) ==
              beat_of(review_expected(ticket_line[i]), addr_of(ticket_line[i], beat)),
            $sformatf("%s hit on line 0x%0h returned other data", tag_s, ticket_line[i]));
  end

  // X must have left; more fills only if the misses did not overlap
  wait_quiet();
  wb = review_msg(0, CH_REQ, `JL2_REQ_WB, x, t0);
  filled = WAYS;
  while (filled < 2 * WAYS && wb < 0) begin
    review_load_check(0, fills[filled], {tag_s, " extra fill"});
    filled++;
    wait_quiet();
    wb = review_msg(0, CH_REQ, `JL2_REQ_WB, x, t0);
  end
  check(wb >= 0, $sformatf("%s: line 0x%0h never written back", tag_s, x));
  $display("%s: store accepted %0d, Writeback of X %0d, %0d fills", tag_s, t0, wb, filled);
  check_line(mem_read(x), review_expected(x), {tag_s, " home memory of X after its Writeback"});

  // Every line of the set and the hit lines, newest fill first
  for (int m = filled - 1; m >= 0; m--)
    review_load_check(0, fills[m], $sformatf("%s reread of fill %0d", tag_s, m));
  foreach (hits[k]) review_load_check(0, hits[k], {tag_s, " reread of a hit line"});

  // X from the second cache, then from its own
  review_load_check(1, x, {tag_s, " X read by cache 1"});
  review_load_check(0, x, {tag_s, " X read by cache 0"});
  wait_quiet();
endtask

task automatic t_review_wb_refill();
  bit ok;
  review_need_caches(2, "review_wb_refill", ok);
  if (!ok) return;
  for (int beat = 0; beat < 2; beat++)
    for (int round = 0; round < REVIEW_ROUNDS; round++)
      review_refill_round(beat, beat * REVIEW_ROUNDS + round, (round == 0) ? 0 : (1 << round));
  review_model_ok("review_wb_refill");
endtask

// ============================================================================
// review_inv_notice
// ============================================================================
// (a) Cache 0 holds X in S, cache 1 stores to X, cache 0 fences. The
// invalidation is queued at cache 0, and its notice must precede the FENCE
// response.
task automatic review_notice_fence(int index, bit stream);
  line_t x;
  line_t hot;
  beat_t data;
  bit [2:0] st;
  int tf;
  int ts;
  core_result_t rf;
  core_result_t rs;
  longint t0;
  longint snp_rsp;
  longint notice;
  line_data_t d;
  string tag_s;
  tag_s = $sformatf("review_inv_notice fence %0d stream %0d", index, stream);
  x   = line_at(200 + index, 2 * index + 1);
  hot = line_at(210 + index, 2 * index + 41);

  // X shared by both caches
  review_load_check(0, hot, {tag_s, " hot line"});
  review_load_check(0, x, {tag_s, " X into cache 0"});
  t0 = cycle;
  review_load_check(1, x, {tag_s, " X into cache 1"});
  check_eq(count_msgs(0, CH_SNP, `JL2_SNP_SHARED, x, t0), 1, {tag_s, " SnpShared to cache 0"});

  // Cache 1 writes X while cache 0 streams hits
  review_stream_tickets.delete();
  review_streaming = stream;
  fork
    if (stream) review_stream(0, hot);
  join_none
  t0   = cycle;
  data = rand_beat();
  nb_store(1, addr_of(x, 0), data, ALL_BYTES, ts);
  review_write(x, 0, data, ALL_BYTES);

  // FENCE on cache 0 as soon as it has answered the SnpInv
  snp_rsp = -1;
  for (int w = 0; w < 2000 && snp_rsp < 0; w++) begin
    wait_cycles(1);
    snp_rsp = review_msg(0, CH_CRSP, `JL2_MRSP_SNPRESP, x, t0);
  end
  check(snp_rsp >= 0, {tag_s, ": cache 0 never answered a snoop for X"});
  nb_simple(0, `JL2_OP_FENCE, '0, tf);
  review_streaming = 0;
  wait fork;
  wait_ticket(tf, rf);
  expect_ok(rf.status, {tag_s, " FENCE"});
  wait_ticket(ts, rs);
  expect_ok(rs.status, {tag_s, " store by cache 1"});
  check(rf.accept_cycle > snp_rsp, {tag_s, ": FENCE accepted before the SnpResp"});
  notice = review_notice(0, x, t0);
  check(notice >= 0 && notice < rf.first_cycle, $sformatf(
        "%s: SnpResp at %0d, FENCE accepted at %0d answered at %0d, notice for X at %0d",
        tag_s, snp_rsp, rf.accept_cycle, rf.first_cycle, notice));
  review_stream_collect(tag_s);
  $display("%s: SnpResp %0d, FENCE accepted %0d answered %0d, notice %0d", tag_s, snp_rsp,
           rf.accept_cycle, rf.first_cycle, notice);

  // A second FENCE, accepted after the store answered, orders the load behind it
  fence(0, st);
  expect_ok(st, {tag_s, " second FENCE"});

  // The load after the FENCE sees the write of cache 1
  review_load_check(0, x, {tag_s, " X after the FENCE"});
  wait_quiet();
endtask

// (b) Capacity evictions of a clean and of a dirty line
task automatic review_notice_evict(int index);
  line_t clean_line;
  line_t dirty_line;
  line_t hot;
  line_t fills[$];
  line_data_t d;
  int set;
  int t;
  int tickets[$];
  core_result_t r;
  longint t0;
  longint loss_clean;
  longint loss_dirty;
  longint notice_clean;
  longint notice_dirty;
  int filled;
  string tag_s;
  tag_s = $sformatf("review_inv_notice evict %0d", index);
  set = 2 * index + 81;
  clean_line = line_at(1000 + 100 * index, set);
  dirty_line = line_at(1001 + 100 * index, set);
  hot = line_at(1002 + 100 * index, 2 * index + 101);
  for (int m = 0; m < 2 * WAYS; m++) fills.push_back(line_at(1010 + 100 * index + m, set));
  void'(review_expected(dirty_line));
  foreach (fills[m]) void'(review_expected(fills[m]));

  // One clean and one dirty line in the set
  review_load_check(0, hot, {tag_s, " hot line"});
  review_load_check(0, clean_line, {tag_s, " clean line"});
  d = {rand_beat(), rand_beat()};
  store_line(0, dirty_line, d);
  review_expect[dirty_line] = d;

  // WAYS overlapping misses force both out, hits stream beside them
  t0 = cycle;
  review_stream_tickets.delete();
  review_streaming = 1;
  fork
    review_stream(0, hot);
  join_none
  for (int m = 0; m < WAYS; m++) begin
    nb_load(0, addr_of(fills[m]), 1, t);
    tickets.push_back(t);
  end
  foreach (tickets[i]) begin
    wait_ticket(tickets[i], r);
    expect_ok(r.status, {tag_s, " fill"});
    check_line(r.data, review_expected(fills[i]), {tag_s, " fill data"});
  end
  wait_cycles(40);
  review_streaming = 0;
  wait fork;
  review_stream_collect(tag_s);

  // More fills only if the misses did not overlap
  wait_quiet();
  filled = WAYS;
  while (filled < 2 * WAYS && (review_msg(0, CH_REQ, `JL2_REQ_EVC, clean_line, t0) < 0 ||
                               review_msg(0, CH_REQ, `JL2_REQ_WB, dirty_line, t0) < 0)) begin
    review_load_check(0, fills[filled], {tag_s, " extra fill"});
    filled++;
    wait_quiet();
  end
  loss_clean = review_msg(0, CH_REQ, `JL2_REQ_EVC, clean_line, t0);
  loss_dirty = review_msg(0, CH_REQ, `JL2_REQ_WB, dirty_line, t0);
  check(loss_clean >= 0, {tag_s, ": the clean line sent no EvictClean"});
  check(loss_dirty >= 0, {tag_s, ": the dirty line sent no Writeback"});
  notice_clean = review_notice(0, clean_line, t0);
  notice_dirty = review_notice(0, dirty_line, t0);
  check(notice_clean >= 0, {tag_s, ": no notice for the clean line"});
  check(notice_dirty >= 0, {tag_s, ": no notice for the dirty line"});
  $display("%s: clean EvictClean %0d notice %0d, dirty Writeback %0d notice %0d", tag_s,
           loss_clean, notice_clean, loss_dirty, notice_dirty);

  // Streamed hits accepted after each message answer after its notice
  if (loss_clean >= 0) review_stream_check(clean_line, loss_clean, notice_clean, {tag_s, " clean"});
  if (loss_dirty >= 0) review_stream_check(dirty_line, loss_dirty, notice_dirty, {tag_s, " dirty"});
  wait_quiet();
  check_line(mem_read(dirty_line), d, {tag_s, " home memory after the dirty eviction"});
endtask

// (c) INVAL of an E, an M and an S line
task automatic review_notice_inval(int index);
  line_t l;
  line_data_t d;
  int t;
  core_result_t r;
  longint t0;
  longint notice;
  string tag_s;
  for (int kind = 0; kind < 3; kind++) begin
    tag_s = $sformatf("review_inv_notice inval %0d %s", index, kind == 0 ? "E" : kind == 1 ? "M" : "S");
    l = line_at(260 + 4 * index + kind, 2 * index + 121);
    void'(review_expected(l));
    case (kind)
      0: review_load_check(0, l, {tag_s, " load"});
      1: begin
        d = {rand_beat(), rand_beat()};
        store_line(0, l, d);
        review_expect[l] = d;
      end
      default: make_shared(0, l);
    endcase
    t0 = cycle;
    nb_simple(0, `JL2_OP_INVAL, addr_of(l), t);
    wait_ticket(t, r);
    expect_ok(r.status, {tag_s, " INVAL"});
    notice = review_notice(0, l, t0);
    check(notice >= 0 && notice < r.first_cycle, $sformatf(
          "%s: INVAL accepted at %0d answered at %0d, notice at %0d", tag_s, r.accept_cycle,
          r.first_cycle, notice));
    wait_quiet();
    check_line(mem_read(l), review_expected(l), {tag_s, " home memory after INVAL"});
  end
endtask

// (d) SnpInv taking an E, an M and an O line
task automatic review_notice_snoop(int index);
  line_t l;
  line_t hot;
  line_data_t d;
  hcmd_result_t p;
  int tl;
  int tf;
  core_result_t rl;
  core_result_t rf;
  longint t0;
  longint notice;
  string tag_s;
  hot = line_at(290 + index, 2 * index + 201);
  review_load_check(0, hot, "review_inv_notice snoop hot line");
  for (int kind = 0; kind < 3; kind++) begin
    tag_s = $sformatf("review_inv_notice snoop %0d %s", index, kind == 0 ? "E" : kind == 1 ? "M" : "O");
    l = line_at(300 + 4 * index + kind, 2 * index + 161);
    void'(review_expected(l));
    if (kind == 0) begin
      review_load_check(0, l, {tag_s, " load"});
    end else begin
      d = {rand_beat(), rand_beat()};
      store_line(0, l, d);
      review_expect[l] = d;
    end
    if (kind == 2) begin
      probe(0, `JL2_SNP_SHARED, l, p);
      check_eq(p.state, `JL2_ST_O, {tag_s, " SnpShared of an M line, final state"});
    end

    // Hits stream while the snoop takes the line
    t0 = cycle;
    review_stream_tickets.delete();
    review_streaming = 1;
    fork
      review_stream(0, hot);
    join_none
    probe(0, `JL2_SNP_INV, l, p);
    check_eq(p.state, `JL2_ST_I, {tag_s, " SnpInv final state"});
    check(p.data == (kind != 0), {tag_s, " SnpInv data flag"});
    nb_load(0, addr_of(hot), 0, tl);
    nb_simple(0, `JL2_OP_FENCE, '0, tf);
    wait_cycles(20);
    review_streaming = 0;
    wait fork;
    wait_ticket(tl, rl);
    wait_ticket(tf, rf);
    expect_ok(rl.status, {tag_s, " load after the snoop"});
    expect_ok(rf.status, {tag_s, " FENCE after the snoop"});
    notice = review_notice(0, l, t0);
    check(notice >= 0, $sformatf("%s: no notice after SnpInv answered at %0d", tag_s, p.rsp_cycle));
    check(notice < rl.first_cycle && notice < rf.first_cycle, $sformatf(
          "%s: SnpInv answered at %0d, load answered at %0d, FENCE answered at %0d, notice at %0d",
          tag_s, p.rsp_cycle, rl.first_cycle, rf.first_cycle, notice));
    review_stream_collect(tag_s);
    review_stream_check(l, p.rsp_cycle, notice, tag_s);
    wait_quiet();
    review_load_check(0, l, {tag_s, " reload"});
  end
endtask

task automatic t_review_inv_notice();
  bit ok;
  review_need_caches(2, "review_inv_notice", ok);
  if (!ok) return;
  for (int i = 0; i < 2; i++) begin
    review_notice_fence(2 * i, 0);
    review_notice_fence(2 * i + 1, 1);
  end
  for (int i = 0; i < 2; i++) review_notice_evict(i);
  for (int i = 0; i < 2; i++) review_notice_inval(i);
  for (int i = 0; i < 2; i++) review_notice_snoop(i);
  review_model_ok("review_inv_notice");
endtask

// ============================================================================
// review_lr_sc_progress
// ============================================================================
// Both caches run the same LR.D, add, SC.D loop on one word with no gaps or
// stalls, so they stay in step. Each keeps going until both have reached
// the target, so neither runs alone at the end.
int     review_success[2];
int     review_fail[2];
int     review_values[$];
longint review_last_success;
longint review_longest_gap;

task automatic review_lr_sc_loop(int c, addr_t a, longint deadline);
  bit [63:0] v;
  bit [2:0] st;
  while ((review_success[0] < REVIEW_LRSC_TARGET || review_success[1] < REVIEW_LRSC_TARGET) &&
         cycle < deadline) begin
    lr(c, a, 1, v, st);
    if (st != `JL2_RSP_OKAY) begin
      tb_error($sformatf("review_lr_sc_progress: cache %0d LR answered %0d", c, st));
      return;
    end
    sc(c, a, 1, v + 1, st);
    if (st == `JL2_RSP_OKAY) begin
      review_success[c]++;
      review_values.push_back(int'(v));
      if (cycle - review_last_success > review_longest_gap)
        review_longest_gap = cycle - review_last_success;
      review_last_success = cycle;
    end else if (st == `JL2_RSP_SC_FAIL) begin
      review_fail[c]++;
    end else begin
      tb_error($sformatf("review_lr_sc_progress: cache %0d SC answered %0d", c, st));
      return;
    end
  end
endtask

task automatic t_review_lr_sc_progress();
  line_t l;
  addr_t a;
  bit [2:0] st;
  line_data_t d;
  longint start;
  longint deadline;
  int total;
  bit ok;
  review_need_caches(2, "review_lr_sc_progress", ok);
  if (!ok) return;

  // No gaps, stalls or random latency
  cfg.req_gap_pct   = 0;
  cfg.rsp_stall_pct = 0;
  cfg.home_random   = 0;
  cfg.timeout_cycles = int'(cycle) + 4 * REVIEW_LRSC_LIMIT;
  l = line_at(400, 57);
  a = addr_of(l, 0) + REVIEW_LRSC_WORD;

  // Counter to zero
  store(0, addr_of(l, 0), '0, 32'hFF << REVIEW_LRSC_WORD, st);
  expect_ok(st, "review_lr_sc_progress clear");
  wait_quiet();

  // Both loops from the same cycle
  review_success = '{0, 0};
  review_fail = '{0, 0};
  start = cycle;
  review_last_success = start;
  review_longest_gap = 0;
  deadline = start + REVIEW_LRSC_LIMIT;
  fork
    review_lr_sc_loop(0, a, deadline);
    review_lr_sc_loop(1, a, deadline);
  join
  total = review_success[0] + review_success[1];
  $display("review_lr_sc_progress: %0d cycles, cache 0 %0d SC ok %0d failed, cache 1 %0d ok %0d failed, longest gap %0d",
           cycle - start, review_success[0], review_fail[0], review_success[1], review_fail[1],
           review_longest_gap);

  // Progress of each side within the limit
  for (int c = 0; c < 2; c++)
    check(review_success[c] >= REVIEW_LRSC_TARGET, $sformatf(
          "review_lr_sc_progress: cache %0d reached %0d of %0d increments in %0d cycles (cache %0d reached %0d)",
          c, review_success[c], REVIEW_LRSC_TARGET, REVIEW_LRSC_LIMIT, 1 - c, review_success[1-c]));

  // Successful SCs read every count from 0 up exactly once
  review_values.sort();
  foreach (review_values[i])
    if (review_values[i] != i) begin
      tb_error($sformatf("review_lr_sc_progress: successful SC number %0d followed an LR of %0d",
                         i, review_values[i]));
      break;
    end

  // Final value by plain loads of both caches
  wait_quiet();
  for (int c = 0; c < 2; c++) begin
    load(c, addr_of(l, 0), 0, d, st);
    expect_ok(st, "review_lr_sc_progress final load");
    check_eq(d[8*REVIEW_LRSC_WORD+:64], longint'(total), $sformatf(
             "review_lr_sc_progress: counter read by cache %0d after %0d successful SCs", c, total));
  end
  review_model_ok("review_lr_sc_progress");
endtask

// ============================================================================
// Dispatch
// ============================================================================
int review_request = -1;
bit review_finished = 1'b0;

function automatic int review_index(string name);
  case (name)
    "review_wb_refill": return 0;
    "review_inv_notice": return 1;
    "review_lr_sc_progress": return 2;
    default: return -1;
  endcase
endfunction

task automatic run_review_test(input string name, output bit found);
  found = review_index(name) >= 0;
  if (!found) return;
  review_finished = 1'b0;
  review_request  = review_index(name);
  wait (review_finished);
endtask

// review_wb_refill
initial begin
  wait (review_request == 0);
  t_review_wb_refill();
  review_finished = 1'b1;
end

// review_inv_notice
initial begin
  wait (review_request == 1);
  t_review_inv_notice();
  review_finished = 1'b1;
end

// review_lr_sc_progress
initial begin
  wait (review_request == 2);
  t_review_lr_sc_progress();
  review_finished = 1'b1;
end

// verilator lint_on UNUSEDSIGNAL
