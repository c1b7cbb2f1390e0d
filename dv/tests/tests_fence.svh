// ============================================================================
// tests_fence.svh : message passing and loaded invalidation queues
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

// ============================================================================
// Constants
// ============================================================================
localparam int FENCE_ITERS       = 1000;  // iterations of each writer-reader pair
localparam int FENCE_PAIRS       = 2;     // cache p writes, cache 1 - p reads
localparam int FENCE_B_TAG       = 300;   // first tag of the b lines, 1000 tags per pair
localparam int FENCE_B_SET       = 24;    // first set of the b lines
localparam int FENCE_B_SETS      = (SETS - FENCE_B_SET < 96) ? SETS - FENCE_B_SET : 96;
localparam int FENCE_SKEW        = 2;     // snoop of b released after its store, 0 to this
localparam int FENCE_SPREAD      = 40;    // delay of an early load b, 0 to this
localparam int FENCE_EARLY_PCT   = 25;    // fence_mp iterations with load b before the FENCE
localparam int FENCE_HITS_OPEN   = 10;    // hits outstanding on the reader
localparam int FENCE_FILLS_MAX   = 8;     // lines queued ahead of a (+FILLS), none by default
localparam int FENCE_FILL_SET    = 8;     // first set of those lines
localparam int FENCE_SYNC_LIMIT  = 20 * `JL2_IQ_AGE_LIMIT;  // cycles to see the current a

localparam int IQLOAD_LINES      = 16;    // pool of the loaded-queue mode
localparam int IQLOAD_HITS_OPEN  = 8;     // hits outstanding per cache

// ============================================================================
// Queue mirror at the core ports
// ============================================================================
// Acceptances are sampled at the clock edge and looked up in the queue mirror
// of the ownership check at the falling edge, when every bound monitor has
// reported that edge, so both describe the same cycle.
line_t  fence_watch     [MAX_CACHES];   // line a read by each cache
bit     fence_watch_on  [MAX_CACHES];
bit     fence_queued_acc[MAX_CACHES][longint];  // accept cycles of loads of a while queued
bit     fence_queued_facc[MAX_CACHES][longint]; // accept cycles of FENCEs while a was queued
int     fence_queued_fences[MAX_CACHES];        // FENCEs accepted while a was queued
int     fence_queue_takes[MAX_CACHES];          // times a entered the queue
int     fence_depth_seen[MAX_CACHES][9];        // queue occupancy at FENCE acceptance

for (genvar g = 0; g < MAX_CACHES; g++) begin : g_fence_mon
  if (g < NCACHES) begin : g_on
    bit     pend_load;
    bit     pend_fence;
    longint pend_cycle;

    always @(posedge clk) begin
      pend_load  <= 1'b0;
      pend_fence <= 1'b0;
      if (rst_n && fence_watch_on[g] && jl2_tb_top.g_cache[g].g_on.s_core_req_valid &&
          jl2_tb_top.g_cache[g].g_on.s_core_req_ready) begin
        pend_cycle <= cycle;
        pend_load  <= jl2_tb_top.g_cache[g].g_on.s_core_req_op == `JL2_OP_LOAD &&
            line_t'(jl2_tb_top.g_cache[g].g_on.s_core_req_addr >> 6) == fence_watch[g];
        pend_fence <= jl2_tb_top.g_cache[g].g_on.s_core_req_op == `JL2_OP_FENCE;
      end
    end

    bit     held;

    always @(negedge clk) begin
      bit holds;
      holds = fence_watch_on[g] &&
          jl2_ref_pkg::jl2_coh_iq_holds(g, longint'(fence_watch[g])) == 1;
      if (holds && !held) fence_queue_takes[g]++;
      held = holds;
      if (holds && pend_load) fence_queued_acc[g][pend_cycle] = 1'b1;
      if (pend_fence) begin
        int count;
        count = jl2_ref_pkg::jl2_coh_iq_count(g);
        if (count >= 0 && count <= 8) fence_depth_seen[g][count]++;
      end
      if (holds && pend_fence) begin
        fence_queued_facc[g][pend_cycle] = 1'b1;
        fence_queued_fences[g]++;
      end
    end
  end
end

// ============================================================================
// Helpers
// ============================================================================
string fence_tag;
int fence_skew;                  // writer delay before the b snoop goes out
int fence_hits_open;
int fence_fills;                 // lines the writer stores just before a
int fence_ready  [FENCE_PAIRS];  // reader holds the current a, iteration
int fence_written[FENCE_PAIRS];  // writer done with b and owns the next, iteration
bit fence_stop   [FENCE_PAIRS];

typedef struct {
  int iters;
  int new_b;        // loads of b that returned the new value
  int early;        // iterations with load b issued before the FENCE
  int queued;       // loads of a accepted while a sat in the queue
  int stale;        // of those, loads that returned the old a
  int reorder;      // new b, then an older a
} fence_stats_t;

fence_stats_t fence_stats[FENCE_PAIRS];

function automatic line_t fence_a(int p);
  return line_at(11 + p, 5 + 2 * p);
endfunction

function automatic line_t fence_fill(int p, int k);
  return line_at(21 + p, FENCE_FILL_SET + k);
endfunction

function automatic line_t fence_hit(int p, int k);
  return line_at(13 + k, 17 + 2 * p);
endfunction

function automatic line_t fence_b(int p, int i);
  return line_at(FENCE_B_TAG + 1000 * p + i / FENCE_B_SETS, FENCE_B_SET + i % FENCE_B_SETS);
endfunction

function automatic bit [31:0] fence_word(line_data_t d);
  return d[31:0];
endfunction

// Reader loads a until it returns the value stored last, so its copy is
// current and in S when the writer stores again
task automatic fence_sync_a(int r, line_t a, int value);
  line_data_t d;
  bit [2:0] st;
  longint start;
  start = cycle;
  do begin
    load(r, addr_of(a), 0, d, st);
    if (fence_word(d) == 32'(value)) return;
    wait_cycles(2);
  end while (cycle - start < FENCE_SYNC_LIMIT);
  tb_error($sformatf("%s: cache %0d never read a = %0d, last read %0d", fence_tag, r, value,
                     fence_word(d)));
endtask

// Reader takes every fill line back in S, so the next stores of the writer
// queue their invalidations ahead of that of a
task automatic fence_sync_fills(int p, int r);
  int open_q[$];
  core_result_t res;
  for (int k = 0; k < fence_fills; k++) begin
    int t;
    nb_load(r, addr_of(fence_fill(p, k)), 0, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) wait_ticket(open_q.pop_front(), res);
endtask

// FENCE of the reader. When a was queued at its acceptance, the notice of a
// must come before its response, because a FENCE closes every stale window
// open at its acceptance.
task automatic fence_reader_fence(int r, line_t a);
  int t;
  core_result_t res;
  longint notice;
  nb_simple(r, `JL2_OP_FENCE, '0, t);
  wait_ticket(t, res);
  if (!fence_queued_facc[r].exists(res.accept_cycle)) return;
  fence_queued_facc[r].delete();
  notice = -1;
  foreach (inv_log[r][k])
  if (inv_log[r][k].line == a && inv_log[r][k].cyc >= res.accept_cycle && notice < 0)
    notice = inv_log[r][k].cyc;
  check(notice >= 0 && notice < res.first_cycle, $sformatf(
        "%s: cache %0d FENCE accepted at %0d with a queued answered at %0d, notice of a at %0d",
        fence_tag, r, res.accept_cycle, res.first_cycle, notice));
endtask

// ============================================================================
// One writer-reader pair
// ============================================================================
task automatic fence_writer(int p, bit fences, int iters);
  int w;
  bit [2:0] st;
  w = p;
  for (int i = 1; i <= iters; i++) begin
    while (fence_ready[p] < i && !fence_stop[p]) wait_cycles(1);
    if (fence_stop[p]) return;

    // Fill lines and a at once, so their invalidations reach the reader
    // together. With fill lines queued, the reader applies a before its load
    // far more often, so none are stored by default.
    begin
      int open_q[$];
      core_result_t res;
      int t;
      for (int k = 0; k < fence_fills; k++) begin
        nb_store(w, addr_of(fence_fill(p, k)), beat_t'(i), 32'h0000_000f, t);
        open_q.push_back(t);
      end
      nb_store(w, addr_of(fence_a(p)), beat_t'(i), 32'h0000_000f, t);
      open_q.push_back(t);
      while (open_q.size() != 0) wait_ticket(open_q.pop_front(), res);
    end
    if (fences) fence(w, st);
    store(w, addr_of(fence_b(p, i)), beat_t'(i), 32'h0000_000f, st);
    wait_cycles($urandom % (fence_skew + 1));
    cfg.snp_hold = 0;

    // Own the next b in M, so its store is a hit
    if (i < iters) store(w, addr_of(fence_b(p, i + 1)), '0, 32'h0000_000f, st);
    fence_written[p] = i;
  end
endtask

task automatic fence_reader(int p, bit fences, int iters);
  int r;
  line_t a;
  r = 1 - p;
  a = fence_a(p);
  for (int i = 1; i <= iters; i++) begin
    line_t b;
    bit early;
    int tb, ta;
    core_result_t rb, ra;
    bit [31:0] vb, va;
    bit [2:0] st;
    bit queued;

    while (fence_written[p] < i - 1) wait_cycles(1);
    fence_sync_a(r, a, i - 1);
    fence_sync_fills(p, r);
    b = fence_b(p, i);
    early = fences && ($urandom % 100) < FENCE_EARLY_PCT;

    // Load b, then a. Normally the miss on b is sent at once and the home
    // holds its snoop of the writer until b is stored, which shortens the
    // way from the queued SnpInv of a to the load of a. Load a waits for
    // the b data, behind a FENCE in fence_mp. Some fence_mp iterations
    // instead race load b against the writer and leave it open across
    // the FENCE.
    if (early) begin
      fence_ready[p] = i;
      wait_cycles($urandom % (FENCE_SPREAD + 1));
      nb_load(r, addr_of(b), 0, tb);
      fence_reader_fence(r, a);
      nb_load(r, addr_of(a), 0, ta);
      wait_ticket(tb, rb);
      fence_stats[p].early++;
    end else begin
      cfg.snp_hold_line  = b;
      cfg.snp_hold_cache = p;
      cfg.snp_hold = 1;
      fence_ready[p] = i;
      nb_load(r, addr_of(b), 0, tb);
      wait_ticket(tb, rb);
      if (fences) fence_reader_fence(r, a);
      nb_load(r, addr_of(a), 0, ta);
    end
    wait_ticket(ta, ra);
    vb = fence_word(rb.data);
    va = fence_word(ra.data);

    queued = fence_queued_acc[r].exists(ra.accept_cycle);
    fence_queued_acc[r].delete();
    if (queued) fence_stats[p].queued++;
    if (queued && va < 32'(i)) fence_stats[p].stale++;
    check(va == 32'(i) || va == 32'(i - 1), $sformatf(
          "%s: iteration %0d of pair %0d read a = %0d", fence_tag, i, p, va));
    if (vb == 32'(i)) begin
      fence_stats[p].new_b++;
      if (va < 32'(i)) begin
        fence_stats[p].reorder++;
        if (fences)
          tb_error($sformatf(
                   "%s: cache %0d read b = %0d, then a = %0d after its FENCE (iteration %0d)",
                   fence_tag, r, vb, va, i));
      end
    end
    fence_stats[p].iters++;
  end
  fence_stop[p] = 1;
endtask

// Hits keep the reader's pipeline busy, so queued entries are not applied in
// idle slots
task automatic fence_hits(int p);
  int r;
  int open_q[$];
  line_data_t d;
  bit [2:0] st;
  core_result_t res;
  r = 1 - p;
  for (int k = 0; k < 2; k++) load(r, addr_of(fence_hit(p, k)), 0, d, st);
  while (!fence_stop[p]) begin
    int t;
    if (open_q.size() >= fence_hits_open) wait_ticket(open_q.pop_front(), res);
    nb_load(r, addr_of(fence_hit(p, open_q.size() % 2), open_q.size() / 2 % 2), 0, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) wait_ticket(open_q.pop_front(), res);
endtask

// ============================================================================
// fence_mp and fence_mp_nofence
// ============================================================================
// Writer: a = i, FENCE, b = i, with b a line the reader has never held.
// Reader: b, FENCE, a. When the store of a finds the reader's copy in S, its
// SnpInv is queued there. The load of b misses and fetches the new value, so
// without the FENCE the reader can return the old a after the new b.
task automatic fence_mp(bit fences);
  string tag;
  int iters;
  bit ok;
  bit [2:0] st;
  line_t lines[$];
  fence_stats_t total;
  int takes;
  int fences_found;

  tag = fences ? "fence_mp" : "fence_mp_nofence";
  fence_tag = tag;
  fence_skew = FENCE_SKEW;
  fence_hits_open = FENCE_HITS_OPEN;
  void'($value$plusargs("SKEW=%d", fence_skew));
  void'($value$plusargs("HITS_OPEN=%d", fence_hits_open));

  // A full queue promotes its applies, so one entry is kept free
  fence_fills = 0;
  void'($value$plusargs("FILLS=%d", fence_fills));
  if (fence_fills > FENCE_FILLS_MAX) fence_fills = FENCE_FILLS_MAX;
  if (fence_fills > IQ_DEPTH - 2) fence_fills = (IQ_DEPTH > 2) ? IQ_DEPTH - 2 : 0;
  sys_need_caches(2, tag, ok);
  if (!ok) return;
  if (SETS < 2 * FENCE_B_SET || FENCE_FILL_SET + FENCE_FILLS_MAX > FENCE_B_SET) begin
    tb_error($sformatf("%s needs %0d sets, build has %0d", tag, 2 * FENCE_B_SET, SETS));
    return;
  end
  iters = FENCE_ITERS;
  void'($value$plusargs("ITERS=%d", iters));

  // Response stalls, credit holds and short link delays. Long delays would
  // let every queued entry age out before the reader sees the new b.
  cfg_stress(1);
  cfg.req_gap_pct      = 0;
  cfg.rsp_stall_pct    = 5;
  cfg.crd_hold_pct     = 10;
  cfg.noc_delay_max    = 1;
  cfg.noc_stall_pct    = 5;
  cfg.home_random      = 0;
  cfg.home_latency     = 2;
  cfg.home_reorder_pct = 0;
  void'($value$plusargs("RSP_STALL=%d", cfg.rsp_stall_pct));
  void'($value$plusargs("CRD_HOLD=%d", cfg.crd_hold_pct));
  void'($value$plusargs("NOC_DELAY=%d", cfg.noc_delay_max));
  void'($value$plusargs("NOC_STALL=%d", cfg.noc_stall_pct));
  void'($value$plusargs("HOME_LATENCY=%d", cfg.home_latency));
  void'($value$plusargs("REQ_GAP=%d", cfg.req_gap_pct));
  cfg.timeout_cycles   = 1000 * iters + 200_000;

  // a current and shared
  for (int p = 0; p < FENCE_PAIRS; p++) begin
    line_data_t d;
    store(p, addr_of(fence_a(p)), '0, 32'h0000_000f, st);
    load(1 - p, addr_of(fence_a(p)), 0, d, st);
    fence_ready[p] = 0;
    fence_written[p] = 0;
    fence_stop[p] = 0;
    fence_stats[p] = '{default: 0};
    fence_watch[1-p] = fence_a(p);
    fence_watch_on[1-p] = 1;
    fence_queued_fences[1-p] = 0;
    fence_queue_takes[1-p] = 0;
    foreach (fence_depth_seen[1-p][n]) fence_depth_seen[1-p][n] = 0;
  end
  wait_quiet();
  jl2_ref_pkg::jl2_coh_iq_clear();

  // The home holds the snoops of one line at a time, so the pairs take turns
  for (int p = 0; p < FENCE_PAIRS; p++) begin
    // The first b is taken in M just before its pair starts. Taken at the
    // beginning, it was evicted by the b lines of the other pair, and the
    // store of the writer then missed.
    store(p, addr_of(fence_b(p, 1)), '0, 32'h0000_000f, st);
    wait_quiet();
    fork
      fence_writer(p, fences, iters);
      fence_reader(p, fences, iters);
      fence_hits(p);
    join
    wait_quiet();
  end
  for (int p = 0; p < FENCE_PAIRS; p++) fence_watch_on[1-p] = 0;

  // Figures
  total = '{default: 0};
  takes = 0;
  fences_found = 0;
  for (int p = 0; p < FENCE_PAIRS; p++) begin
    $display("%s: cache %0d reads: %0d iterations, %0d new b (%0d early), a queued %0d times, %0d FENCEs and %0d reads of a found it queued (%0d stale), %0d reorderings",
             tag, 1 - p, fence_stats[p].iters, fence_stats[p].new_b, fence_stats[p].early,
             fence_queue_takes[1-p], fence_queued_fences[1-p], fence_stats[p].queued,
             fence_stats[p].stale, fence_stats[p].reorder);
    begin
      string counts;
      counts = "";
      for (int n = 0; n <= IQ_DEPTH && n < 9; n++)
        counts = {counts, $sformatf(" %0d:%0d", n, fence_depth_seen[1-p][n])};
      $display("%s: cache %0d queue peak %0d of %0d, entries at its FENCE acceptances (entries:FENCEs)%s",
               tag, 1 - p, jl2_ref_pkg::jl2_coh_iq_peak(1 - p), IQ_DEPTH, counts);
    end
    total.iters += fence_stats[p].iters;
    total.new_b += fence_stats[p].new_b;
    total.queued += fence_stats[p].queued;
    total.reorder += fence_stats[p].reorder;
    takes += fence_queue_takes[1-p];
    fences_found += fence_queued_fences[1-p];
  end
  $display("%s: IQ_DEPTH %0d, %0d lines queued ahead of a, %0d iterations, %0d reads found a queued invalidation, %0d reorderings",
           tag, IQ_DEPTH, fence_fills, total.iters, total.queued, total.reorder);

  // Verdict
  check(total.iters == FENCE_PAIRS * iters, $sformatf("%s: %0d of %0d iterations ran", tag,
        total.iters, FENCE_PAIRS * iters));
  check(total.new_b > 0, $sformatf("%s: no load of b returned the new value", tag));
  if (IQ_DEPTH == 0) begin
    $display("%s: IQ_DEPTH 0 answers a SnpInv after the apply, so no reordering may occur", tag);
    check(takes == 0 && total.reorder == 0, $sformatf(
          "%s: a queued %0d times and %0d reorderings with no queue", tag, takes, total.reorder));
  end else if (IQ_DEPTH == 1) begin
    $display("%s: at IQ_DEPTH 1 every entry fills the queue and moves above core requests, so reads of a are not expected to find it",
             tag);
  end
  if (IQ_DEPTH > 0)
    check(takes > 0, $sformatf("%s: the queue never took the SnpInv of a", tag));
  if (IQ_DEPTH > 0 && fences)
    check(fences_found > 0, $sformatf("%s: no FENCE found a queued invalidation to wait for", tag));
  if (IQ_DEPTH > 1 && !fences)
    check(total.reorder > 0, $sformatf(
          "%s: reordering never observed, the queue did not hold an invalidation the test could see",
          tag));

  // Memory
  lines.push_back(fence_a(0));
  lines.push_back(fence_a(1));
  sys_check_memory(lines, tag);
  sys_model_ok(tag);
endtask

task automatic t_fence_mp();
  fence_mp(1);
endtask

task automatic t_fence_mp_nofence();
  fence_mp(0);
endtask

`JL2_TEST(fence_mp)
`JL2_TEST(fence_mp_nofence)

// ============================================================================
// fence_snoop: FENCE across a stream of snoop ops
// ============================================================================
// The reader holds a in S and a pool of lines in E. Once the store of a = i
// by the writer has responded, the home snoops every pool line of the reader
// with SnpInv, and the reader issues a FENCE and then loads a. Each E line
// needs a snoop op, and snoop ops and the earlier hits outrank the queue's
// applies at P0, so the young entry of a is rarely applied in an idle slot
// before the FENCE promotes it. A FENCE that does not wait for it answers
// before the notice of a, and the load of a then finds a still queued.
localparam int FSNOOP_ITERS     = 200;
localparam int FSNOOP_LINES_MAX = 32;   // pool lines the reader holds in E
localparam int FSNOOP_LINES     = 16;
localparam int FSNOOP_SET       = 40;   // first set of the pool, one line per set
localparam int FSNOOP_LEAD      = 12;   // cycles from the snoops to the FENCE, 0 to this
localparam int FSNOOP_HITS_MIN  = 8;    // hits outstanding on the reader, drawn per iteration
localparam int FSNOOP_HITS_MAX  = 12;

bit fsnoop_pause;
bit fsnoop_stop;
int fsnoop_hits_open;

function automatic line_t fsnoop_a();
  return line_at(33, 3);
endfunction

function automatic line_t fsnoop_hit(int k);
  return line_at(34 + k, 4 + 2 * k);
endfunction

function automatic line_t fsnoop_pool(int k);
  return line_at(36, FSNOOP_SET + k);
endfunction

// Hits of the reader until its FENCE
task automatic fsnoop_hits(int r);
  int open_q[$];
  core_result_t res;
  while (!fsnoop_stop) begin
    int t;
    if (fsnoop_pause) begin
      while (open_q.size() != 0) wait_ticket(open_q.pop_front(), res);
      wait_cycles(1);
      continue;
    end
    if (open_q.size() >= fsnoop_hits_open) wait_ticket(open_q.pop_front(), res);
    nb_load(r, addr_of(fsnoop_hit(open_q.size() % 2), open_q.size() / 2 % 2), 0, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) wait_ticket(open_q.pop_front(), res);
endtask

task automatic t_fence_snoop();
  string tag;
  int w, r;
  int iters, lines, lead, hits_min, hits_max;
  bit ok;
  bit [2:0] st;
  line_t a;
  line_t check_lines[$];
  line_data_t d;
  bit trace;
  int fences_found, late, loads_queued, stale, new_a;
  longint stale_start;

  tag = "fence_snoop";
  fence_tag = tag;
  sys_need_caches(2, tag, ok);
  if (!ok) return;
  if (SETS < FSNOOP_SET + FSNOOP_LINES_MAX) begin
    tb_error($sformatf("%s needs %0d sets, build has %0d", tag, FSNOOP_SET + FSNOOP_LINES_MAX,
                       SETS));
    return;
  end
  iters = FSNOOP_ITERS;
  lines = FSNOOP_LINES;
  lead = FSNOOP_LEAD;
  hits_min = FSNOOP_HITS_MIN;
  hits_max = FSNOOP_HITS_MAX;
  void'($value$plusargs("ITERS=%d", iters));
  void'($value$plusargs("LINES=%d", lines));
  void'($value$plusargs("LEAD=%d", lead));
  void'($value$plusargs("HITS_MIN=%d", hits_min));
  void'($value$plusargs("HITS_MAX=%d", hits_max));
  if (hits_max < hits_min) hits_max = hits_min;
  if (lines > FSNOOP_LINES_MAX) lines = FSNOOP_LINES_MAX;
  trace = $test$plusargs("FENCE_TRACE") != 0;

  // Quiet links and a fast home, so the snoops reach the reader back to back
  cfg.home_random      = 0;
  cfg.home_latency     = 2;
  cfg.home_reorder_pct = 0;
  void'($value$plusargs("RSP_STALL=%d", cfg.rsp_stall_pct));
  void'($value$plusargs("CRD_HOLD=%d", cfg.crd_hold_pct));
  void'($value$plusargs("NOC_DELAY=%d", cfg.noc_delay_max));
  void'($value$plusargs("NOC_STALL=%d", cfg.noc_stall_pct));
  cfg.timeout_cycles = 2000 * iters + 100_000;

  w = 0;
  r = 1;
  a = fsnoop_a();
  store(w, addr_of(a), '0, 32'h0000_000f, st);
  load(r, addr_of(a), 0, d, st);
  for (int k = 0; k < 2; k++) load(r, addr_of(fsnoop_hit(k)), 0, d, st);
  wait_quiet();
  jl2_ref_pkg::jl2_coh_iq_clear();
  fence_watch[r] = a;
  fence_watch_on[r] = 1;
  fence_queued_fences[r] = 0;
  fence_queue_takes[r] = 0;
  foreach (fence_depth_seen[r][n]) fence_depth_seen[r][n] = 0;
  fence_queued_acc[r].delete();
  fence_queued_facc[r].delete();
  fences_found = 0;
  late = 0;
  loads_queued = 0;
  stale = 0;
  new_a = 0;
  stale_start = jl2_ref_pkg::jl2_ref_stat(jl2_ref_pkg::StatStale);
  fsnoop_stop = 0;
  fsnoop_pause = 1;

  fork
    fsnoop_hits(r);
    begin
      for (int i = 1; i <= iters; i++) begin
        int tw, tf, ta;
        int probes[$];
        core_result_t rw, rf, ra;
        hcmd_result_t pr;
        bit [31:0] va;
        bit found;

        // a current and shared, every pool line in E
        fence_sync_a(r, a, i - 1);
        begin
          int open_q[$];
          core_result_t res;
          for (int k = 0; k < lines; k++) begin
            int t;
            nb_load(r, addr_of(fsnoop_pool(k)), 0, t);
            open_q.push_back(t);
          end
          while (open_q.size() != 0) wait_ticket(open_q.pop_front(), res);
        end
        fsnoop_hits_open = hits_min + $urandom % (hits_max - hits_min + 1);
        fsnoop_pause = 0;
        wait_cycles(4);

        // Store a = i, then the snoops, the FENCE and the load of a
        nb_store(w, addr_of(a), beat_t'(i), 32'h0000_000f, tw);
        wait_ticket(tw, rw);
        for (int k = 0; k < lines; k++) begin
          int t;
          nb_probe(r, `JL2_SNP_INV, fsnoop_pool(k), t);
          probes.push_back(t);
        end
        wait_cycles($urandom % (lead + 1));
        fsnoop_pause = 1;
        nb_simple(r, `JL2_OP_FENCE, '0, tf);
        nb_load(r, addr_of(a), 0, ta);
        wait_ticket(tf, rf);
        wait_ticket(ta, ra);
        begin
          longint first_sent, last_rsp, notice;
          first_sent = -1;
          last_rsp = -1;
          while (probes.size() != 0) begin
            home_wait(probes.pop_front(), pr);
            if (first_sent < 0) first_sent = pr.sent_cycle;
            last_rsp = pr.rsp_cycle;
          end
          notice = -1;
          foreach (inv_log[r][k])
          if (inv_log[r][k].line == a && inv_log[r][k].cyc >= rw.accept_cycle && notice < 0)
            notice = inv_log[r][k].cyc;
          if (trace)
            $display("%s: iteration %0d store a %0d-%0d, snoops %0d-%0d, FENCE %0d-%0d, load a %0d-%0d, notice of a %0d",
                     tag, i, rw.accept_cycle, rw.first_cycle, first_sent, last_rsp,
                     rf.accept_cycle, rf.first_cycle, ra.accept_cycle, ra.first_cycle, notice);
        end

        // A FENCE accepted with a queued must see its notice before it responds
        found = fence_queued_facc[r].exists(rf.accept_cycle);
        fence_queued_facc[r].delete();
        if (found) begin
          longint notice;
          fences_found++;
          notice = -1;
          foreach (inv_log[r][k])
          if (inv_log[r][k].line == a && inv_log[r][k].cyc >= rf.accept_cycle && notice < 0)
            notice = inv_log[r][k].cyc;
          if (notice < 0 || notice >= rf.first_cycle) begin
            late++;
            tb_error($sformatf(
                     "%s: iteration %0d FENCE accepted at %0d with a queued answered at %0d, notice of a at %0d",
                     tag, i, rf.accept_cycle, rf.first_cycle, notice));
          end
        end

        // The load after the FENCE finds a applied and returns a = i
        va = fence_word(ra.data);
        if (found && fence_queued_acc[r].exists(ra.accept_cycle)) begin
          loads_queued++;
          tb_error($sformatf("%s: iteration %0d load of a accepted at %0d with a still queued",
                             tag, i, ra.accept_cycle));
        end
        fence_queued_acc[r].delete();
        check(ra.accept_cycle >= rf.first_cycle, $sformatf(
              "%s: iteration %0d load of a accepted at %0d, FENCE answered at %0d", tag, i,
              ra.accept_cycle, rf.first_cycle));
        if (va == 32'(i)) new_a++;
        else begin
          stale++;
          tb_error($sformatf("%s: iteration %0d read a = %0d after its FENCE, a = %0d was stored before",
                             tag, i, va, i));
        end
      end
      fsnoop_stop = 1;
    end
  join
  wait_quiet();
  fence_watch_on[r] = 0;

  // Figures
  begin
    string counts;
    counts = "";
    for (int n = 0; n <= IQ_DEPTH && n < 9; n++)
      counts = {counts, $sformatf(" %0d:%0d", n, fence_depth_seen[r][n])};
    $display("%s: cache %0d queue peak %0d of %0d, entries at its FENCE acceptances (entries:FENCEs)%s",
             tag, r, jl2_ref_pkg::jl2_coh_iq_peak(r), IQ_DEPTH, counts);
  end
  $display("%s: IQ_DEPTH %0d, %0d pool lines, %0d iterations, a queued %0d times, %0d FENCEs found a queued, %0d of them answered before its notice, %0d loads of a after them found it queued, %0d loads read the new a, %0d stale (model: %0d stale reads)",
           tag, IQ_DEPTH, lines, iters, fence_queue_takes[r], fences_found, late, loads_queued,
           new_a, stale, jl2_ref_pkg::jl2_ref_stat(jl2_ref_pkg::StatStale) - stale_start);

  // Verdict
  check(new_a + stale == iters, $sformatf("%s: %0d of %0d iterations ran", tag, new_a + stale,
        iters));
  if (IQ_DEPTH == 0)
    check(fence_queue_takes[r] == 0, $sformatf(
          "%s: a queued %0d times with no queue", tag, fence_queue_takes[r]));
  else if (IQ_DEPTH == 1)
    $display("%s: at IQ_DEPTH 1 the entry of a fills the queue and moves above the hits, so FENCEs are not expected to find it",
             tag);
  else
    check(fences_found > 0, $sformatf("%s: no FENCE found a queued invalidation to wait for", tag));

  check_lines.push_back(a);
  sys_check_memory(check_lines, tag);
  sys_model_ok(tag);
endtask

`JL2_TEST(fence_snoop)

// ============================================================================
// Loaded-queue mode of the random tests (+IQ_LOAD)
// ============================================================================
// Every cache streams hits on a line of its own, which keeps its pipeline
// free of idle slots, and reloads the shared pool now and then to hold it
// in S. A burst stores to the whole pool at once, so the SnpInvs of every
// pool line reach the other caches within a few cycles and pile up in their
// queues. The tags keep every queued line until its apply, so a queue can
// fill only up to the pool lines a cache can hold beside its own hit line.
bit iqload_stop[MAX_CACHES];
int iqload_bursts[MAX_CACHES];

function automatic bit iqload_on();
  return $test$plusargs("IQ_LOAD") != 0;
endfunction

function automatic int iqload_lines();
  return (IQLOAD_LINES < SETS * WAYS - 1) ? IQLOAD_LINES : SETS * WAYS - 1;
endfunction

function automatic int iqload_target();
  return (IQ_DEPTH < iqload_lines()) ? IQ_DEPTH : iqload_lines();
endfunction

// Set 0 holds the hit line of every cache, so the pool starts at slot 1
function automatic line_t iqload_hit_line(int c);
  return line_at(90 + c, 0);
endfunction

task automatic iqload_setup(output line_t pool[$]);
  pool.delete();
  for (int k = 1; k <= iqload_lines(); k++) pool.push_back(line_at(50 + k / SETS, k % SETS));

  // Request gaps and response stalls leave idle slots, which drain the
  // queues, so both are off. A short fixed home latency brings the SnpInvs
  // of one burst to the other caches within a few cycles.
  cfg_stress(1);
  cfg.req_gap_pct      = 0;
  cfg.rsp_stall_pct    = 0;
  cfg.home_random      = 0;
  cfg.home_latency     = 2;
  cfg.home_reorder_pct = 0;
  cfg.noc_delay_max    = 1;
  cfg.noc_stall_pct    = 5;
  for (int c = 0; c < NCACHES; c++) iqload_bursts[c] = 0;
  jl2_ref_pkg::jl2_coh_iq_clear();
endtask

task automatic iqload_ops(int c, int ops, line_t pool[$]);
  int open_q[$];
  core_result_t r;
  for (int n = 0; n < ops; n++) begin
    int pick;
    int t;
    addr_t a;
    pick = $urandom % 100;
    a = addr_of(pool[$urandom%pool.size()], $urandom % 2);
    while (open_q.size() >= 6) begin
      wait_ticket(open_q.pop_front(), r);
      if (r.status == STATUS_LOST) sys_ops_lost[c]++;
      sys_ops_done[c]++;
    end
    if (pick < 8) begin
      // Sweep of the whole pool, so this cache holds it in S for the next burst
      foreach (pool[k]) begin
        nb_load(c, addr_of(pool[k], $urandom % 2), 0, t);
        if (k + 1 < pool.size()) open_q.push_back(t);
      end
    end else if (pick < 35) begin
      nb_load(c, a, 0, t);
    end else if (pick < 45) begin
      nb_load(c, a, 1, t);
    end else if (pick < 55) begin
      // Burst to the whole pool
      foreach (pool[k]) begin
        nb_store(c, addr_of(pool[k], $urandom % 2), sys_beat_values(c), 32'hffff_ffff, t);
        if (k + 1 < pool.size()) open_q.push_back(t);
      end
      iqload_bursts[c]++;
    end else if (pick < 70) begin
      nb_store(c, a, sys_beat_values(c), 32'hffff_ffff, t);
    end else if (pick < 78) begin
      nb_store(c, a, sys_beat_values(c), sys_word_strobe(), t);
    end else if (pick < 85) begin
      bit dword;
      dword  = 1'($urandom % 2);
      a[4:0] = dword ? 5'(($urandom % 4) * 8) : 5'(($urandom % 8) * 4);
      nb_amo(c, a, dword, 4'($urandom % 9), {$urandom, $urandom}, t);
    end else if (pick < 90) begin
      nb_simple(c, `JL2_OP_FENCE, '0, t);
    end else if (pick < 95) begin
      nb_simple(c, `JL2_OP_PREFETCH_W, a, t);
    end else begin
      // Pause, so the other caches reload the pool before the next burst
      wait_cycles(20 + $urandom % 40);
      nb_load(c, a, 0, t);
    end
    open_q.push_back(t);
  end
  while (open_q.size() != 0) begin
    wait_ticket(open_q.pop_front(), r);
    if (r.status == STATUS_LOST) sys_ops_lost[c]++;
    sys_ops_done[c]++;
  end
  iqload_stop[c] = 1;
endtask

// One load in three goes to the pool, the rest hit the cache's own line
task automatic iqload_hits(int c, line_t pool[$]);
  int open_q[$];
  core_result_t r;
  while (!iqload_stop[c]) begin
    int t;
    if (open_q.size() >= IQLOAD_HITS_OPEN) wait_ticket(open_q.pop_front(), r);
    if ($urandom % 3 == 0) nb_load(c, addr_of(pool[$urandom%pool.size()], $urandom % 2), 0, t);
    else nb_load(c, addr_of(iqload_hit_line(c), $urandom % 2), 0, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) wait_ticket(open_q.pop_front(), r);
endtask

function automatic int iqload_total_bursts();
  int total;
  total = 0;
  for (int c = 0; c < NCACHES; c++) total += iqload_bursts[c];
  return total;
endfunction

// Peak occupancy from the queue mirror of the ownership check
task automatic iqload_report(string tag);
  int best;
  longint stale;
  best = 0;
  stale = jl2_ref_pkg::jl2_ref_stat(jl2_ref_pkg::StatStale);
  for (int c = 0; c < NCACHES; c++) begin
    int peak;
    peak = jl2_ref_pkg::jl2_coh_iq_peak(c);
    $display("%s: cache %0d invalidation queue peak %0d of %0d, full %0d times", tag, c, peak,
             IQ_DEPTH, jl2_ref_pkg::jl2_coh_iq_fills(c));
    check(peak >= 0, $sformatf("%s: cache %0d has no queue monitor", tag, c));
    if (peak > best) best = peak;
  end
  $display("%s: %0d pool lines, %0d bursts, %0d stale reads, queue peak %0d, fill target %0d",
           tag, iqload_lines(), iqload_total_bursts(), stale, best, iqload_target());
  if (IQ_DEPTH == 0) begin
    check(best == 0 && stale == 0, $sformatf(
          "%s: IQ_DEPTH 0 but queue peak %0d and %0d stale reads", tag, best, stale));
  end else begin
    check(best >= iqload_target(), $sformatf(
          "%s: no invalidation queue filled (peak %0d, target %0d)", tag, best, iqload_target()));
  end
endtask

// verilator lint_on UNUSEDSIGNAL
