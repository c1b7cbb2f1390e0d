// ============================================================================
// tests_hit.svh : hits and merged requests around misses
// ============================================================================

localparam int HIT_LIMIT = 5;

// ============================================================================
// Helpers
// ============================================================================
// Load hits to resident lines one after another; the latency is from
// acceptance to the first beat
task automatic hit_series(input line_t lines[$], input int count, output int worst,
                          output int done);
  worst = 0;
  done  = 0;
  for (int k = 0; k < count; k++) begin
    int t;
    core_result_t r;
    line_t l;
    l = lines[k%lines.size()];
    nb_load(0, addr_of(l, k % 2), k % 3 == 0, t);
    wait_ticket(t, r);
    expect_ok(r.status, "load hit beside a miss");
    if (int'(r.first_cycle - r.accept_cycle) > worst) worst = int'(r.first_cycle - r.accept_cycle);
    done++;
    wait_cycles(1);
  end
endtask

// Wait until both grant beats of a line have arrived since a cycle
task automatic hit_wait_grant(line_t line, longint since);
  while (count_msgs(0, CH_HDAT, -1, line, since) < 2) wait_cycles(1);
endtask

// ============================================================================
// hit_beside_miss
// ============================================================================
// Hits to other lines while one line is in its LR CompAck hold, while a
// CLEAN waits for its WbAck, and while a miss drains its targets. The first
// two leave P0 idle, so every hit must meet the load-hit limit. In the drain
// the targets go first at P0, so a hit may lose one cycle to each of them.
task automatic t_hit_beside_miss();
  line_t hits[$];
  line_t held, pinned, drained;
  int t, tt[8];
  int worst, done, limit;
  bit [2:0] st;
  core_result_t r;
  longint t0;
  bit compack_held;

  for (int k = 0; k < 4; k++) begin
    line_t l;
    l = line_at(700 + k, 60 + k);
    load_check(0, l, mem_read(l), "hit line fill");
    hits.push_back(l);
  end

  // LR miss, hits during the CompAck hold
  held = line_at(710, 70);
  t0   = cycle;
  nb_lr(0, addr_of(held, 0) + 8, 1, t);
  hit_wait_grant(held, t0);
  wait_cycles(4);
  hit_series(hits, 8, worst, done);
  compack_held = count_msgs(0, CH_CRSP, `JL2_MRSP_COMPACK, held, t0) == 0;
  $display("hit_beside_miss: LR hold, %0d hits, worst %0d cycles, CompAck still held %0d", done,
           worst, compack_held);
  check(compack_held, "CompAck of the LR line sent before the hits ended");
  check(worst <= HIT_LIMIT, $sformatf(
        "hit during an LR hold: %0d cycles, limit %0d", worst, HIT_LIMIT));
  wait_ticket(t, r);
  expect_ok(r.status, "LR of the held line");
  sc(0, addr_of(held, 0) + 8, 1, 64'h0123_4567_89AB_CDEF, st);
  expect_ok(st, "SC after the hold");

  // CLEAN of an M line with its Writeback held at the home
  pinned = line_at(720, 71);
  store_line(0, pinned, {rand_beat(), rand_beat()});
  cfg.home_hold_wb = 1;
  t0 = cycle;
  nb_simple(0, `JL2_OP_CLEAN, addr_of(pinned, 0), t);
  while (count_msgs(0, CH_REQ, `JL2_REQ_WB, pinned, t0) == 0) wait_cycles(1);
  hit_series(hits, 8, worst, done);
  $display("hit_beside_miss: CLEAN pending, %0d hits, worst %0d cycles", done, worst);
  check(worst <= HIT_LIMIT, $sformatf(
        "hit during a pending CLEAN: %0d cycles, limit %0d", worst, HIT_LIMIT));
  cfg.home_hold_wb = 0;
  wait_ticket(t, r);
  expect_ok(r.status, "CLEAN with the Writeback held");

  // Miss with eight targets, hits as the grant arrives
  drained = line_at(730, 72);
  t0 = cycle;
  nb_load(0, addr_of(drained, 0), 1'b0, t);
  for (int k = 0; k < 8; k++) nb_load(0, addr_of(drained, k % 2), 1'b0, tt[k]);
  hit_wait_grant(drained, t0);
  hit_series(hits, 8, worst, done);
  limit = HIT_LIMIT + 9;
  $display("hit_beside_miss: drain of 8 targets, %0d hits, worst %0d cycles, limit %0d", done,
           worst, limit);
  check(worst <= limit, $sformatf("hit during a drain: %0d cycles, limit %0d", worst, limit));
  wait_ticket(t, r);
  expect_ok(r.status, "primary load of the drained line");
  for (int k = 0; k < 8; k++) begin
    wait_ticket(tt[k], r);
    expect_ok(r.status, "target of the drained line");
  end
endtask

`JL2_TEST(hit_beside_miss)

// ============================================================================
// compack_targets
// ============================================================================
// Stores and loads accepted while a load miss waits for its grant must be
// performed before the CompAck. The probe is queued at the home during the
// miss and starts as soon as the CompAck closes the transaction, so its
// snoop data must already hold every store.
task automatic t_compack_targets();
  for (int round = 0; round < 4; round++) begin
    line_t line;
    line_data_t expected;
    int primary, waiting[$];
    int probe_ticket;
    longint t0, compack;
    hcmd_result_t p;
    core_result_t r;

    line = line_at(750 + round, 90 + round);
    expected = mem_read(line);
    t0 = cycle;
    nb_load(0, addr_of(line, 0), 1'b0, primary);
    while (count_msgs(0, CH_REQ, `JL2_REQ_RS, line, t0) == 0) wait_cycles(1);

    // Requests waiting on the miss, each store on its own words
    for (int k = 0; k < 6; k++) begin
      int t;
      beat_t data;
      bit [31:0] strb;
      bit beat;
      data = rand_beat();
      strb = 32'hF << (4 * ((k + round) % 8));
      beat = k % 2;
      nb_store(0, addr_of(line, beat), data, strb, t);
      waiting.push_back(t);
      expected =
          put_beat(expected, beat, merge(beat_of(expected, addr_of(line, beat)), data, strb));
      if (k % 3 == 2) begin
        nb_load(0, addr_of(line, k % 2), 1'b1, t);
        waiting.push_back(t);
      end
    end
    nb_probe(0, `JL2_SNP_SHARED, line, probe_ticket);

    wait_ticket(primary, r);
    expect_ok(r.status, "primary load");
    foreach (waiting[i]) begin
      wait_ticket(waiting[i], r);
      expect_ok(r.status, "request waiting on the miss");
    end
    home_wait(probe_ticket, p);
    compack = 0;
    foreach (fab_log[i])
    if (fab_log[i].cyc >= t0 && fab_log[i].cache == 0 && fab_log[i].chan == CH_CRSP &&
        fab_log[i].op == int'(`JL2_MRSP_COMPACK) && fab_log[i].line == line && compack == 0)
      compack = fab_log[i].cyc;
    $display("compack_targets round %0d: %0d waiting requests, CompAck at %0d, snoop answered %0d",
             round, waiting.size(), compack, p.rsp_cycle);
    check(compack != 0 && p.rsp_cycle > compack, "probe answered before the CompAck");
    check_eq(p.state, `JL2_ST_O, "SnpShared after the stores, final state");
    check(p.data && p.dirty, "SnpShared after the stores gave no dirty data");
    check_line(p.snoop_data, expected, "snoop data after the CompAck");
  end
endtask

`JL2_TEST(compack_targets)
