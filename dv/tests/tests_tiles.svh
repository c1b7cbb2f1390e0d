// ============================================================================
// tests_tiles.svh : buffer tile races and first victims after reset
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

`define JL2_TL_C0 jl2_tb_top.g_cache[0].g_on
`define JL2_TL_HOME jl2_tb_top.u_home

// ============================================================================
// Port monitor of cache 0
// ============================================================================
int     tl_pairs;
int     tl_pairs_stalled;
int     tl_wb_pairs;
int     tl_rs_pairs;
bit     tl_load64_prev;
bit     tl_wb_prev;
bit     tl_rs_prev;
line_t  tl_watch         [2];
longint tl_snp_at        [2];
longint tl_wback_at;

// verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
always @(posedge clk) begin
  if (!rst_n) begin
    tl_load64_prev = 1'b0;
    tl_wb_prev = 1'b0;
    tl_rs_prev = 1'b0;
  end else begin
    bit load64;
    bit wb;
    bit rs;
    load64 = `JL2_TL_C0.s_core_req_valid && `JL2_TL_C0.s_core_req_ready &&
        `JL2_TL_C0.s_core_req_op == `JL2_OP_LOAD && `JL2_TL_C0.s_core_req_size == `JL2_SIZE_64;
    if (load64 && tl_load64_prev) begin
      tl_pairs++;
      if (`JL2_TL_C0.s_core_rsp_valid && !`JL2_TL_C0.s_core_rsp_ready) tl_pairs_stalled++;
    end
    tl_load64_prev = load64;

    wb = `JL2_TL_C0.m_req_valid && `JL2_TL_C0.m_req_op == `JL2_REQ_WB;
    rs = `JL2_TL_C0.m_req_valid && `JL2_TL_C0.m_req_op == `JL2_REQ_RS;
    if (wb && tl_wb_prev) tl_wb_pairs++;
    if (rs && tl_rs_prev) tl_rs_pairs++;
    tl_wb_prev = wb;
    tl_rs_prev = rs;

    // First snoop of each watched line, first WbAck of the second one
    for (int k = 0; k < 2; k++)
    if (`JL2_TL_C0.s_snp_valid && line_t'(`JL2_TL_C0.s_snp_line) == tl_watch[k] && tl_snp_at[k] < 0)
      tl_snp_at[k] = cycle;
    if (`JL2_TL_C0.s_rsp_valid && `JL2_TL_C0.s_rsp_op == `JL2_SRSP_WBACK &&
        line_t'(`JL2_TL_C0.s_rsp_line) == tl_watch[1] && tl_wback_at < 0)
      tl_wback_at = cycle;
  end
end
// verilator lint_on BLKSEQ

// ============================================================================
// Helpers
// ============================================================================
function automatic bit [31:0] tl_strobe();
  bit [31:0] s;
  s = '0;
  while (s == 0 || s == ALL_BYTES) s = $urandom;
  return s;
endfunction

function automatic beat_t tl_beat(line_t line, int beat);
  beat_t b;
  for (int w = 0; w < 8; w++) b[w*32+:32] = {4'h7, 1'(beat), 3'(w), 24'(line)};
  return b;
endfunction

function automatic void tl_watch_lines(line_t first, line_t second);
  tl_watch[0] = first;
  tl_watch[1] = second;
  tl_snp_at   = '{-1, -1};
  tl_wback_at = -1;
endfunction

function automatic void tl_model_ok(string tag);
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, $sformatf("%s: reference model errors", tag));
  jl2_ref_pkg::print_stats(tag);
endfunction

function automatic int tl_evictions(line_t line, longint since);
  return count_msgs(0, CH_REQ, `JL2_REQ_WB, line, since) +
      count_msgs(0, CH_REQ, `JL2_REQ_EVC, line, since);
endfunction

task automatic tl_links_open();
  cfg.req_credits   = 15;
  cfg.rsp_credits   = 15;
  cfg.dat_credits   = 15;
  cfg.home_random   = 0;
  cfg.home_latency  = 20;
  cfg.req_gap_pct   = 0;
  cfg.rsp_stall_pct = 0;
endtask

// Load every other line of a set after the given one, so that it leaves
task automatic tl_push_out(line_t line, int first_tag);
  line_data_t d;
  bit [2:0] st;
  for (int t = 0; t < WAYS; t++) begin
    load(0, addr_of(line_at(first_tag + t, int'(line % SETS))), 1, d, st);
    expect_ok(st, "load that pushes a line out");
  end
endtask

// Review case counts of the bound checkers of cache 0
function automatic longint tl_both_beats_count();
  return longint'(`JL2_TL_C0.u_dut.u_data_ctrl.u_data_ctrl_chk.both_beats_count);
endfunction

function automatic longint tl_slot_pair_count();
  return `JL2_TL_C0.u_dut.u_snoop.u_snoop_chk.cover_two_writes;
endfunction

// Hold every grant at the home until the test lets them go
task automatic tl_hold_grants();
  `JL2_TL_HOME.grant_reverse = 1'b0;
  `JL2_TL_HOME.grant_batch   = 1 << 20;
endtask

task automatic tl_free_grants();
  `JL2_TL_HOME.grant_batch = 0;
endtask

// One 64-byte load miss whose grant waits at the home
task automatic tl_hold_fill(line_t line, output int ticket);
  tl_hold_grants();
  nb_load(0, addr_of(line), 1'b1, ticket);
  while (`JL2_TL_HOME.grant_ready < 1) wait_cycles(1);
endtask

// ============================================================================
// tile_hit_pairs
// ============================================================================
// Back-to-back 64-byte load hits against random response stalls, so that
// one cycle hands two beats to a response queue that is not empty.
task automatic t_tile_hit_pairs();
  line_t lines[$];
  line_data_t values[$];
  int open_q[$];
  int kind_q[$];
  int n;
  int compared;
  int stall_pct[6] = '{10, 20, 30, 50, 85, 0};
  int loads_of[6] = '{192, 192, 192, 128, 96, 64};

  tl_links_open();
  for (int i = 0; i < 24; i++) begin
    line_t l;
    line_data_t v;
    l = line_at(40 + i / 8, 3 * i + 1);
    v = {rand_beat(), rand_beat()};
    store_line(0, l, v);
    lines.push_back(l);
    values.push_back(v);
  end
  wait_quiet();

  tl_pairs = 0;
  tl_pairs_stalled = 0;
  compared = 0;
  n = 0;
  for (int phase = 0; phase < 6; phase++) begin
    cfg.rsp_stall_pct = stall_pct[phase];
    for (int k = 0; k < loads_of[phase]; k++) begin
      int t;
      int pick;
      pick = n % lines.size();
      if (open_q.size() >= 40) begin
        core_result_t r;
        int p;
        p = kind_q.pop_front();
        wait_ticket(open_q.pop_front(), r);
        expect_ok(r.status, "tile_hit_pairs load");
        if (p >= 0) check_line(r.data, values[p], $sformatf("tile_hit_pairs line 0x%0h", lines[p]));
        compared++;
      end
      if (n % 5 == 4) begin
        nb_load(0, addr_of(lines[pick], n % 2), 1'b0, t);
        kind_q.push_back(-1);
      end else begin
        nb_load(0, addr_of(lines[pick], (n / 3) % 2), 1'b1, t);
        kind_q.push_back(pick);
      end
      open_q.push_back(t);
      n++;
    end
  end
  while (open_q.size() != 0) begin
    core_result_t r;
    int p;
    p = kind_q.pop_front();
    wait_ticket(open_q.pop_front(), r);
    expect_ok(r.status, "tile_hit_pairs load");
    if (p >= 0) check_line(r.data, values[p], $sformatf("tile_hit_pairs line 0x%0h", lines[p]));
    compared++;
  end
  cfg.rsp_stall_pct = 0;
  wait_quiet();
  $display(
      "tile_hit_pairs: %0d loads, %0d responses compared, %0d back-to-back 64-byte pairs, %0d of them with the response port stalled",
      n, compared, tl_pairs, tl_pairs_stalled);
  check(tl_pairs_stalled > 0, "tile_hit_pairs: no back-to-back pair met a stalled response port");
  tl_model_ok("tile_hit_pairs");
endtask

// ============================================================================
// tile_wb_both_beats
// ============================================================================
// Partial stores to both beats of a line, a one-beat hit, and then a reader
// of the whole line: a 64-byte load, a miss that can only evict the line, or
// a snoop. A fill to a set of the same parity is let go just before, so that
// its install reaches P0 between the hit and the reader. The install takes
// the bank write ports in the cycle in which the first store would drain,
// and the reader finds both beats in the write buffer. The release is swept
// over four cycles.
task automatic t_tile_wb_both_beats();
  int rounds;
  int loads_compared;
  int load_reached;
  int evicted;
  int kept;
  int not_reached;
  int evict_reached;
  int snoops_data;
  int snoop_reached;
  longint load_count;
  longint evict_count;
  longint snoop_count;
  int base;

  tl_links_open();
  rounds = 0;
  loads_compared = 0;
  load_reached = 0;
  evicted = 0;
  kept = 0;
  not_reached = 0;
  evict_reached = 0;
  snoops_data = 0;
  snoop_reached = 0;
  load_count = 0;
  evict_count = 0;
  snoop_count = 0;

  // 64-byte load
  for (int rep = 0; rep < 4; rep++) begin
    for (int lead = 0; lead < 4; lead++) begin
      line_t l, hit;
      line_data_t expected, d;
      bit [2:0] st;
      int set, first, fill, t0, t1, th, tl;
      longint start_count;
      core_result_t r;
      beat_t data0, data1;
      bit [31:0] strb0, strb1;
      set   = 4 * (4 * rep + lead) + rep % 2;
      first = (rep / 2 + lead) % 2;
      l     = line_at(60, set);
      hit   = line_at(61, set + 2);
      load(0, addr_of(l), 1, expected, st);
      load(0, addr_of(hit), 1, d, st);
      data0 = rand_beat();
      data1 = rand_beat();
      strb0 = tl_strobe();
      strb1 = tl_strobe();
      expected =
          put_beat(expected, first, merge(beat_of(expected, addr_of(l, first)), data0, strb0));
      expected = put_beat(expected, 1 - first,
                          merge(beat_of(expected, addr_of(l, 1 - first)), data1, strb1));
      tl_hold_fill(line_at(900 + rounds, set + SETS / 2), fill);

      start_count = tl_both_beats_count();
      `JL2_TL_HOME.grant_release = 1'b1;
      wait_cycles(lead);
      nb_store(0, addr_of(l, first), data0, strb0, t0);
      nb_store(0, addr_of(l, 1 - first), data1, strb1, t1);
      nb_load(0, addr_of(hit, rep % 2), 1'b0, th);
      nb_load(0, addr_of(l, lead % 2), 1'b1, tl);
      wait_ticket(tl, r);
      expect_ok(r.status, "tile_wb_both_beats load");
      check_line(r.data, expected, $sformatf(
                 "tile_wb_both_beats load of line 0x%0h, release %0d cycles ahead", l, lead));
      loads_compared++;
      if (tl_both_beats_count() != start_count) load_reached++;
      load_count += tl_both_beats_count() - start_count;
      wait_ticket(t0, r);
      expect_ok(r.status, "tile_wb_both_beats store");
      wait_ticket(t1, r);
      expect_ok(r.status, "tile_wb_both_beats store");
      wait_ticket(th, r);
      wait_ticket(fill, r);
      expect_ok(r.status, "tile_wb_both_beats fill");
      tl_free_grants();
      rounds++;
    end
  end
  wait_quiet();

  // Eviction: every other way reserved by misses held at the home, so the
  // miss behind the stores must take the stored line. The held fills go to
  // the same set and block the drains.
  base = 200;
  for (int rep = 0; rep < 2; rep++) begin
    for (int lead = 0; lead < 4; lead++) begin
      line_t l, hit;
      line_data_t expected, d;
      bit [2:0] st;
      int set, first, t0, t1, th, tm;
      int held[$];
      longint since, start_count;
      core_result_t r;
      beat_t data0, data1;
      bit [31:0] strb0, strb1;
      start_count = 0;
      set         = 100 + 4 * (4 * rep + lead) + rep;
      first       = (rep + lead) % 2;
      l           = line_at(base, set);
      hit         = line_at(base, set + 2);
      for (int t = 1; t < WAYS; t++) load(0, addr_of(line_at(base + t, set)), 1, d, st);
      load(0, addr_of(hit), 1, d, st);
      load(0, addr_of(l), 1, expected, st);
      wait_quiet();
      since = cycle;
      tl_hold_grants();
      for (int t = 0; t < WAYS - 1; t++) begin
        int h;
        nb_load(0, addr_of(line_at(base + WAYS + t, set)), 1'b1, h);
        held.push_back(h);
      end
      while (`JL2_TL_HOME.grant_ready < WAYS - 1) wait_cycles(1);

      // Clean victims leave before the miss needs a victim slot
      wait_cycles(2 * cfg.home_latency);
      if (tl_evictions(l, since) != 0) begin
        not_reached++;
        tl_free_grants();
      end else begin
        data0 = rand_beat();
        data1 = rand_beat();
        strb0 = tl_strobe();
        strb1 = tl_strobe();
        expected =
            put_beat(expected, first, merge(beat_of(expected, addr_of(l, first)), data0, strb0));
        expected = put_beat(expected, 1 - first,
                            merge(beat_of(expected, addr_of(l, 1 - first)), data1, strb1));
        start_count = tl_both_beats_count();
        `JL2_TL_HOME.grant_release = 1'b1;
        wait_cycles(lead);
        nb_store(0, addr_of(l, first), data0, strb0, t0);
        nb_store(0, addr_of(l, 1 - first), data1, strb1, t1);
        nb_load(0, addr_of(hit, rep), 1'b0, th);
        nb_load(0, addr_of(line_at(base + 2 * WAYS - 1, set)), 1'b1, tm);
        held.push_back(tm);
        wait_ticket(t0, r);
        expect_ok(r.status, "tile_wb_both_beats store");
        wait_ticket(t1, r);
        expect_ok(r.status, "tile_wb_both_beats store");
        wait_ticket(th, r);
        wait_cycles(20);
        tl_free_grants();
      end
      foreach (held[i]) begin
        wait_ticket(held[i], r);
        expect_ok(r.status, "tile_wb_both_beats held miss");
      end
      wait_quiet();
      if (held.size() == WAYS) begin
        if (tl_both_beats_count() != start_count) evict_reached++;
        evict_count += tl_both_beats_count() - start_count;
        if (count_msgs(0, CH_REQ, `JL2_REQ_WB, l, since) != 0) begin
          evicted++;
          check_line(
              mem_read(l), expected, $sformatf(
              "tile_wb_both_beats Writeback data of line 0x%0h, release %0d cycles ahead", l, lead
              ));
        end else begin
          // The miss came after a held fill had retired and took its way
          kept++;
          load(0, addr_of(l), 1, d, st);
          expect_ok(st, "tile_wb_both_beats load of a stored line not evicted");
          check_line(d, expected, $sformatf(
                     "tile_wb_both_beats stored line 0x%0h kept, release %0d cycles ahead", l, lead
                     ));
        end
      end
      base += 3 * WAYS;
      rounds++;
    end
  end

  // Snoop op, sent with the stores
  for (int rep = 0; rep < 2; rep++) begin
    for (int lead = 0; lead < 4; lead++) begin
      line_t l, hit;
      line_data_t old, half, expected, d;
      bit [2:0] st;
      int set, first, fill, t0, t1, th0, th1, pt;
      longint start_count;
      core_result_t r;
      hcmd_result_t p;
      beat_t data0, data1;
      bit [31:0] strb0, strb1;
      bit reached;
      set   = 300 + 4 * (4 * rep + lead) + rep;
      first = (rep + lead + 1) % 2;
      l     = line_at(80, set);
      hit   = line_at(81, set + 2);
      load(0, addr_of(l), 1, old, st);
      load(0, addr_of(hit), 1, d, st);
      data0 = rand_beat();
      data1 = rand_beat();
      strb0 = tl_strobe();
      strb1 = tl_strobe();
      half = put_beat(old, first, merge(beat_of(old, addr_of(l, first)), data0, strb0));
      expected =
          put_beat(half, 1 - first, merge(beat_of(half, addr_of(l, 1 - first)), data1, strb1));
      tl_hold_fill(line_at(950 + rounds, set + SETS / 2), fill);

      start_count = tl_both_beats_count();
      `JL2_TL_HOME.grant_release = 1'b1;
      wait_cycles(lead);
      nb_store(0, addr_of(l, first), data0, strb0, t0);
      nb_store(0, addr_of(l, 1 - first), data1, strb1, t1);
      nb_load(0, addr_of(hit, 0), 1'b0, th0);
      nb_load(0, addr_of(hit, 1), 1'b0, th1);
      nb_probe(0, rep ? `JL2_SNP_INV : `JL2_SNP_SHARED, l, pt);
      home_wait(pt, p);
      tl_free_grants();
      wait_ticket(t0, r);
      expect_ok(r.status, "tile_wb_both_beats store");
      wait_ticket(t1, r);
      expect_ok(r.status, "tile_wb_both_beats store");
      wait_ticket(th0, r);
      wait_ticket(th1, r);
      wait_ticket(fill, r);
      reached = tl_both_beats_count() != start_count;
      if (reached) snoop_reached++;
      snoop_count += tl_both_beats_count() - start_count;

      // A snoop that read both beats from the buffer must hold both stores
      check(p.data, $sformatf("tile_wb_both_beats: snoop of stored line 0x%0h gave no data", l));
      if (p.data) begin
        snoops_data++;
        if (reached)
          check_line(
              p.snoop_data, expected, $sformatf(
              "tile_wb_both_beats snoop data of line 0x%0h, release %0d cycles ahead", l, lead));
        else
          check(p.snoop_data == expected || p.snoop_data == half || p.snoop_data == old, $sformatf(
                "tile_wb_both_beats snoop data of line 0x%0h is no state of the stores", l));
      end
      wait_quiet();
      load(0, addr_of(l), 1, d, st);
      expect_ok(st, "tile_wb_both_beats load after the snoop");
      check_line(d, expected, $sformatf("tile_wb_both_beats line 0x%0h after the snoop", l));
      rounds++;
    end
  end
  wait_quiet();

  $display(
      "tile_wb_both_beats: %0d rounds, %0d loads compared, %0d stored lines written back and compared, %0d kept and compared (%0d rounds not reached), %0d snoops with data",
      rounds, loads_compared, evicted, kept, not_reached, snoops_data);
  $display(
      "tile_wb_both_beats: cover T2 %0d (64-byte load %0d in %0d rounds, eviction %0d in %0d rounds, snoop %0d in %0d rounds)",
      load_count + evict_count + snoop_count, load_count, load_reached, evict_count, evict_reached,
      snoop_count, snoop_reached);
  check(load_reached > 0,
        "tile_wb_both_beats: no 64-byte load found both beats in the write buffer");
  check(evicted > 0, "tile_wb_both_beats: no stored line was evicted");
  check(evict_reached > 0, "tile_wb_both_beats: no eviction found both beats in the write buffer");
  check(snoop_reached > 0, "tile_wb_both_beats: no snoop found both beats in the write buffer");
  tl_model_ok("tile_wb_both_beats");
endtask

// ============================================================================
// tile_victim_stream
// ============================================================================
// Every way of every set dirty, then sequential 64-byte load misses over the
// whole cache, so that dirty victims leave in consecutive cycles.
task automatic t_tile_victim_stream();
  int open_q[$];
  int lines;
  int bad;
  int checked;
  core_result_t r;

  tl_links_open();
  cfg.timeout_cycles = 2_000_000;
  lines = SETS * WAYS;
  for (int i = 0; i < lines; i++) begin
    line_t l;
    int t;
    l = line_at(1 + i / SETS, i % SETS);
    if (open_q.size() >= 48) begin
      wait_ticket(open_q.pop_front(), r);
      expect_ok(r.status, "tile_victim_stream store");
    end
    nb_store(0, addr_of(l, i % 2), tl_beat(l, i % 2), ALL_BYTES, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) begin
    wait_ticket(open_q.pop_front(), r);
    expect_ok(r.status, "tile_victim_stream store");
  end
  wait_quiet();

  tl_wb_pairs = 0;
  tl_rs_pairs = 0;
  for (int i = 0; i < lines; i++) begin
    int t;
    if (open_q.size() >= 48) begin
      wait_ticket(open_q.pop_front(), r);
      expect_ok(r.status, "tile_victim_stream load miss");
    end
    nb_load(0, addr_of(line_at(1 + WAYS + i / SETS, i % SETS), 0), 1'b1, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) begin
    wait_ticket(open_q.pop_front(), r);
    expect_ok(r.status, "tile_victim_stream load miss");
  end
  wait_quiet();

  bad = 0;
  checked = 0;
  for (int i = 0; i < lines; i++) begin
    line_t l;
    line_data_t expected;
    l = line_at(1 + i / SETS, i % SETS);
    expected = put_beat(mem_init(l), i % 2, tl_beat(l, i % 2));
    if (mem_read(l) != expected) begin
      if (bad < 8) tb_error($sformatf("tile_victim_stream: memory of line 0x%0h differs", l));
      bad++;
    end
    checked++;
  end
  $display(
      "tile_victim_stream: %0d dirty lines evicted and compared, %0d wrong, ReadShared in consecutive cycles %0d times, Writeback %0d times",
      checked, bad, tl_rs_pairs, tl_wb_pairs);
  check(tl_wb_pairs > 0, "tile_victim_stream: no two Writebacks in consecutive cycles");
  tl_model_ok("tile_victim_stream");
endtask

// ============================================================================
// tile_victim_pull
// ============================================================================
// Two dirty victims wait for their WbAck. A snoop of the first and the
// Writeback of the second are let go at offsets swept across each other, so
// that one offset meets the snoop copy with the data pull.
task automatic t_tile_victim_pull();
  int rounds;
  int snoops_data;
  int compared;
  int gap_min;
  int gap_max;
  int base;

  tl_links_open();
  rounds = 0;
  snoops_data = 0;
  compared = 0;
  gap_min = 1 << 30;
  gap_max = -(1 << 30);
  base = 400;
  for (int offset = -6; offset <= 8; offset++) begin
    line_t x, y;
    line_data_t vx, vy;
    int pt;
    hcmd_result_t p;
    longint since;
    int gap;
    x  = line_at(base, 2 * (offset + 6) + 1);
    y  = line_at(base + 1, 2 * (offset + 6) + 64);
    vx = {rand_beat(), rand_beat()};
    vy = {rand_beat(), rand_beat()};
    store_line(0, x, vx);
    store_line(0, y, vy);
    tl_watch_lines(x, y);
    since = cycle;
    cfg.home_hold_wb = 1;
    tl_push_out(x, base + 2);
    tl_push_out(y, base + 2);
    wait_cycles(10);
    check(count_msgs(0, CH_REQ, `JL2_REQ_WB, x, since) == 1 && count_msgs(
          0, CH_REQ, `JL2_REQ_WB, y, since) == 1,
          "tile_victim_pull: both stored lines must be waiting for WbAck");

    // The probe opens at the home with its snoop held
    cfg.snp_hold_line = x;
    cfg.snp_hold_cache = 0;
    cfg.snp_hold = 1;
    nb_probe(0, (offset % 2 != 0) ? `JL2_SNP_INV : `JL2_SNP_SHARED, x, pt);
    wait_cycles(4);
    if (offset >= 0) begin
      cfg.snp_hold = 0;
      wait_cycles(offset);
      cfg.home_hold_wb = 0;
    end else begin
      cfg.home_hold_wb = 0;
      wait_cycles(-offset);
      cfg.snp_hold = 0;
    end
    home_wait(pt, p);
    wait_quiet();
    cfg.snp_hold_cache = -1;

    gap = int'(tl_snp_at[0] - tl_wback_at);
    if (tl_snp_at[0] >= 0 && tl_wback_at >= 0) begin
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
    end
    check(p.data && p.dirty, $sformatf(
          "tile_victim_pull: snoop of dirty victim 0x%0h gave no data", x));
    if (p.data) begin
      snoops_data++;
      check_line(p.snoop_data, vx, $sformatf("tile_victim_pull snoop data, offset %0d", offset));
    end
    check_line(mem_read(x), vx, $sformatf(
               "tile_victim_pull memory of the snooped victim, offset %0d", offset));
    check_line(mem_read(y), vy, $sformatf("tile_victim_pull Writeback data, offset %0d", offset));
    compared += 2;
    base += WAYS + 4;
    rounds++;
  end
  $display(
      "tile_victim_pull: %0d offsets swept, snoop arrival %0d to %0d cycles after the WbAck of the other victim, %0d snoops with data, %0d lines compared",
      rounds, gap_min, gap_max, snoops_data, compared);
  check(gap_min <= 0 && gap_max >= 0, "tile_victim_pull: the sweep did not cross the WbAck");
  tl_model_ok("tile_victim_pull");
endtask

// ============================================================================
// tile_snoop_slots
// ============================================================================
// A snoop op on an M line and a snoop of a dirty victim, sent at offsets
// swept across each other, so that one offset writes both snoop data slots
// in the same cycle. The offsets near the crossing are run again with the
// snoop kinds swapped.
task automatic t_tile_snoop_slots();
  int rounds;
  int snoops_data;
  int compared;
  int base;
  int gap_min;
  int gap_max;
  longint slot_pairs;
  string met[2];

  tl_links_open();
  rounds = 0;
  snoops_data = 0;
  compared = 0;
  gap_min = 1 << 30;
  gap_max = -(1 << 30);
  slot_pairs = 0;
  met = '{"", ""};
  base = 600;
  for (int pass = 0; pass < 2; pass++)
    for (int offset = pass ? 1 : -4; offset <= (pass ? 5 : 10); offset++) begin
      line_t a, v;
      line_data_t va, vv;
      line_data_t d;
      bit [2:0] st;
      bit kind_a, kind_v;
      int pa, pv;
      hcmd_result_t ra, rv;
      longint since, start_count;
      a = line_at(base, 2 * (offset + 4) + 128 * pass + 1);
      v = line_at(base + 1, 2 * (offset + 4) + 128 * pass + 65);
      kind_a = (offset % 2 != 0) ^ pass[0];
      kind_v = (offset % 3 != 0) ^ pass[0];
      va = {rand_beat(), rand_beat()};
      vv = {rand_beat(), rand_beat()};
      store_line(0, a, va);
      store_line(0, v, vv);
      tl_watch_lines(a, v);
      since = cycle;
      cfg.home_hold_wb = 1;
      tl_push_out(v, base + 2);
      wait_cycles(10);
      check(count_msgs(0, CH_REQ, `JL2_REQ_WB, v, since) == 1,
            "tile_snoop_slots: the victim must be waiting for WbAck");

      start_count = tl_slot_pair_count();
      if (offset >= 0) begin
        nb_probe(0, kind_a ? `JL2_SNP_INV : `JL2_SNP_SHARED, a, pa);
        wait_cycles(offset);
        nb_probe(0, kind_v ? `JL2_SNP_INV : `JL2_SNP_SHARED, v, pv);
      end else begin
        nb_probe(0, kind_v ? `JL2_SNP_INV : `JL2_SNP_SHARED, v, pv);
        wait_cycles(-offset);
        nb_probe(0, kind_a ? `JL2_SNP_INV : `JL2_SNP_SHARED, a, pa);
      end
      home_wait(pa, ra);
      home_wait(pv, rv);
      cfg.home_hold_wb = 0;
      wait_quiet();
      if (tl_slot_pair_count() != start_count) met[pass] = {met[pass], $sformatf(" %0d", offset)};
      slot_pairs += tl_slot_pair_count() - start_count;
      if (tl_snp_at[0] >= 0 && tl_snp_at[1] >= 0) begin
        if (int'(tl_snp_at[1] - tl_snp_at[0]) < gap_min)
          gap_min = int'(tl_snp_at[1] - tl_snp_at[0]);
        if (int'(tl_snp_at[1] - tl_snp_at[0]) > gap_max)
          gap_max = int'(tl_snp_at[1] - tl_snp_at[0]);
      end

      check(ra.data && rv.data, $sformatf("tile_snoop_slots: snoop without data, offset %0d", offset
            ));
      if (ra.data) begin
        snoops_data++;
        check_line(ra.snoop_data, va, $sformatf("tile_snoop_slots snoop op data, offset %0d", offset
                   ));
      end
      if (rv.data) begin
        snoops_data++;
        check_line(rv.snoop_data, vv, $sformatf(
                   "tile_snoop_slots victim snoop data, offset %0d", offset));
      end
      check_line(mem_read(v), vv, $sformatf(
                 "tile_snoop_slots memory of the victim, offset %0d", offset));
      load(0, addr_of(a), 1, d, st);
      expect_ok(st, "tile_snoop_slots load after the snoop");
      check_line(d, va, $sformatf("tile_snoop_slots line after the snoop op, offset %0d", offset));
      compared += 3;
      base += WAYS + 4;
      rounds++;
    end
  $display(
      "tile_snoop_slots: %0d offsets swept, victim snoop %0d to %0d cycles after the snoop of the M line, %0d snoops with data, %0d lines compared",
      rounds, gap_min, gap_max, snoops_data, compared);
  $display("tile_snoop_slots: cover T4 %0d, at offsets%s of the first sweep and%s of the second",
           slot_pairs, met[0], met[1]);
  check(gap_min < 0 && gap_max > 0, "tile_snoop_slots: the sweep did not cross the two snoops");
  check(slot_pairs > 0, "tile_snoop_slots: no cycle wrote both snoop data slots");
  tl_model_ok("tile_snoop_slots");
endtask

// ============================================================================
// plru_reset_victim
// ============================================================================
// The PLRU array is cleared after reset, so every set starts alike, and the
// same accesses in each set must pick the same victims. Half of the ways are
// installed one at a time and the other half reserved by misses held at the
// home. The first victim is then chosen by the PLRU among valid ways while
// part of the tree has seen no install. The held fills are installed in
// descending line order, and one more miss gives the second victim.
task automatic t_plru_reset_victim();
  int first0;
  int first1;
  int differ;
  int done;
  int early;
  bit [2:0] st;
  line_data_t d;

  tl_links_open();
  cfg.timeout_cycles = 2_000_000;
  if (MSHRS < WAYS + 2) begin
    tb_error($sformatf("plru_reset_victim needs %0d MSHRs, build has %0d", WAYS + 2, MSHRS));
    return;
  end
  differ = 0;
  done   = 0;
  early  = 0;
  first0 = -1;
  first1 = -1;
  for (int pair = 0; pair < SETS / 2; pair++) begin
    int sets[2];
    int held[$];
    int victim[2][2];
    longint since;
    longint t0;
    sets  = '{2 * pair, 2 * pair + 1};
    since = cycle;
    foreach (sets[k])
    for (int t = 0; t < WAYS / 2; t++) load(0, addr_of(line_at(t, sets[k])), 1, d, st);

    // Free ways reserved, then a miss that must evict
    tl_hold_grants();
    foreach (sets[k]) begin
      for (int t = WAYS / 2; t < WAYS; t++) begin
        int h;
        nb_load(0, addr_of(line_at(t, sets[k])), 1'b1, h);
        held.push_back(h);
      end
    end
    while (`JL2_TL_HOME.grant_ready < WAYS) wait_cycles(1);
    foreach (sets[k])
    for (int t = 0; t < WAYS; t++) early += tl_evictions(line_at(t, sets[k]), since);
    t0 = cycle;
    foreach (sets[k]) begin
      int h;
      nb_load(0, addr_of(line_at(WAYS, sets[k])), 1'b1, h);
      held.push_back(h);
    end
    while (`JL2_TL_HOME.grant_ready < WAYS + 2) wait_cycles(1);
    wait_cycles(4);
    foreach (sets[k]) begin
      victim[k][0] = -1;
      for (int t = 0; t < WAYS / 2; t++)
      if (tl_evictions(line_at(t, sets[k]), t0) != 0) victim[k][0] = t;
    end

    // Held fills installed in descending line order
    `JL2_TL_HOME.grant_reverse = 1'b1;
    `JL2_TL_HOME.grant_release = 1'b1;
    foreach (held[i]) begin
      core_result_t r;
      wait_ticket(held[i], r);
      expect_ok(r.status, "plru_reset_victim fill");
    end
    tl_free_grants();
    `JL2_TL_HOME.grant_reverse = 1'b0;

    // Second victim
    foreach (sets[k]) begin
      t0 = cycle;
      load(0, addr_of(line_at(WAYS + 1, sets[k])), 1, d, st);
      expect_ok(st, "plru_reset_victim miss");
      wait_cycles(4);
      victim[k][1] = -1;
      for (int t = 0; t <= WAYS; t++)
      if (tl_evictions(line_at(t, sets[k]), t0) != 0) victim[k][1] = t;
    end

    foreach (sets[k]) begin
      check(
          victim[k][0] >= 0 && victim[k][1] >= 0 && victim[k][0] != victim[k][1], $sformatf(
          "plru_reset_victim: set %0d evicted tags %0d and %0d", sets[k], victim[k][0], victim[k][1]
          ));
      if (first0 < 0) begin
        first0 = victim[k][0];
        first1 = victim[k][1];
        $display("plru_reset_victim: set %0d evicts tag %0d, then tag %0d", sets[k], first0,
                 first1);
      end else if (victim[k][0] != first0 || victim[k][1] != first1) begin
        if (differ < 8)
          tb_error($sformatf(
                   "plru_reset_victim: set %0d evicts tags %0d, %0d, set 0 evicts %0d, %0d",
                   sets[k],
                   victim[k][0],
                   victim[k][1],
                   first0,
                   first1
                   ));
        differ++;
      end
      done++;
    end
    wait_quiet(4);
  end
  $display(
      "plru_reset_victim: %0d sets checked, %0d differ from set 0, %0d evictions before a set was full",
      done, differ, early);
  check(done == SETS, "plru_reset_victim: not every set checked");
  check(early == 0, "plru_reset_victim: line evicted from a set with a free way");
  tl_model_ok("plru_reset_victim");
endtask

`JL2_TEST(tile_hit_pairs)
`JL2_TEST(tile_wb_both_beats)
`JL2_TEST(tile_victim_stream)
`JL2_TEST(tile_victim_pull)
`JL2_TEST(tile_snoop_slots)
`JL2_TEST(plru_reset_victim)

`undef JL2_TL_C0
`undef JL2_TL_HOME
// verilator lint_on UNUSEDSIGNAL
