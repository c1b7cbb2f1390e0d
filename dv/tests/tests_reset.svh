// ============================================================================
// tests_reset.svh : reset while every queue is busy
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
localparam bit [31:0] RESET_IDLE_STATUS = 32'h3;  // READY and IDLE, every count 0

function automatic bit [31:0] reset_status_counts(bit [31:0] status);
  return status & 32'h003F_FFFC;
endfunction

// Misses of every kind, response slots held full and CLEANs pinned at the
// home, so that MSHRs, victim slots, replay slots and response slots are in
// use when reset comes
task automatic reset_load_up(int round, line_t dirty[$], ref line_t used[$]);
  int t;
  int set;
  set  = 90 + 2 * round;
  used = dirty;
  for (int k = 0; k < WAYS + 4; k++) used.push_back(line_at(800 + k, set));
  used.push_back(line_at(820, set + 1));
  used.push_back(line_at(821, set + 1));
  cfg.rsp_stall_pct = 80;
  cfg.home_hold_wb  = 1;
  foreach (dirty[i]) issue(0, `JL2_OP_CLEAN, addr_of(dirty[i], 0), `JL2_SIZE_64, '0, '0, '0, 0, t);
  for (int k = 0; k < WAYS + 4; k++)
    issue(0, `JL2_OP_LOAD, addr_of(line_at(800 + k, set), k % 2), `JL2_SIZE_64, '0, '0, '0, 0, t);
  for (int k = 0; k < 4; k++)
    issue(0, `JL2_OP_LOAD, addr_of(line_at(800, set), k % 2), `JL2_SIZE_32, '0, '0, '0, 0, t);
  issue(0, `JL2_OP_LR, addr_of(line_at(820, set + 1), 0), `JL2_SIZE_8, '0, '0, '0, 0, t);
  issue(0, `JL2_OP_STORE, addr_of(line_at(821, set + 1), 1), `JL2_SIZE_32, rand_beat(), $urandom,
        '0, 0, t);
endtask

// ============================================================================
// reset_busy
// ============================================================================
// Reset comes while MSHRs, CLEAN pins, parked requests and response slots
// are in use. Requests waiting at the port during reset are taken from the
// first ready cycle on, a set is overfilled so that requests park, and a
// CLEAN runs on a line stored after reset. Every answer is checked by the
// reference model, and the fabric requests and STATUS must show an empty
// cache after reset.
task automatic t_reset_busy();
  int rounds;
  rounds = 4;
  for (int round = 0; round < rounds; round++) begin
    line_t dirty[$];
    line_t used[$];
    line_t fresh[$];
    line_t stored;
    int tickets[$];
    int set;
    int cycles;
    bit [31:0] status;
    bit err;
    longint t_reset;
    core_result_t r;

    // Dirty lines for the CLEANs before reset
    cfg.rsp_stall_pct = 0;
    for (int k = 0; k < 3; k++) begin
      line_t l;
      l = line_at(840 + 4 * round + k, 95 + round);
      store_line(0, l, {rand_beat(), rand_beat()});
      dirty.push_back(l);
    end

    // Busy, then reset
    reset_load_up(round, dirty, used);
    wait_cycles(20 + int'($urandom % 100));
    apb_read(0, `JL2_REG_STATUS, status, err);
    $display("reset_busy round %0d: STATUS 0x%0h before reset (MSHRs %0d, victims %0d, open %0d)",
             round, status, status[7:2], status[15:12], status[21:16]);
    cfg.home_hold_wb = 0;
    cycles = 1 + int'($urandom % 6);
    request_reset(cycles);
    while (rst_n) wait_cycles(1);
    t_reset = cycle;

    // Requests queued during reset, presented in the first cycle after it
    cfg.rsp_stall_pct = 50;
    set = 110 + round;
    for (int k = 0; k < 4; k++) begin
      int t;
      line_t l;
      l = line_at(860 + k, set + 1);
      nb_load(0, addr_of(l, k % 2), 1'b1, t);
      tickets.push_back(t);
      fresh.push_back(l);
    end
    for (int k = 0; k < WAYS + 3; k++) begin
      int t;
      line_t l;
      l = line_at(870 + k, set);
      nb_load(0, addr_of(l, 0), 1'b0, t);
      tickets.push_back(t);
      fresh.push_back(l);
    end
    stored = line_at(890, set + 2);
    begin
      int t;
      nb_store(0, addr_of(stored, 0), rand_beat(), ALL_BYTES, t);
      tickets.push_back(t);
      nb_simple(0, `JL2_OP_CLEAN, addr_of(stored, 0), t);
      tickets.push_back(t);
    end

    while (!rst_n) wait_cycles(1);
    foreach (tickets[i]) begin
      wait_ticket(tickets[i], r);
      expect_ok(r.status, $sformatf("request %0d after reset", i));
      if (i == 0)
        check_eq(r.accept_cycle, ready_cycle[0], "first request taken in the first ready cycle");
    end
    cfg.rsp_stall_pct = 0;
    wait_quiet();

    // Nothing for the lines of before reset, one request per line since
    // reset, one Writeback with retain for the CLEAN. Messages sent just
    // before reset can still reach the home in its first cycles.
    foreach (used[i])
    check_eq(count_reqs(0, used[i], t_reset + 16), 0, $sformatf(
             "requests after reset for line 0x%0h of before it", used[i]));
    foreach (fresh[i])
    check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RS, fresh[i], t_reset), 1, $sformatf(
             "ReadShared of line 0x%0h after reset", fresh[i]));
    check_eq(count_msgs(0, CH_REQ, `JL2_REQ_RU, stored, t_reset), 1,
             "ReadUnique of the stored line");
    check_eq(count_retain(0, stored, 1'b1, t_reset), 1, "Writeback with retain of the CLEAN");
    check_eq(count_retain(0, stored, 1'b0, t_reset), 0, "Writeback without retain of the CLEAN");
    apb_read(0, `JL2_REG_STATUS, status, err);
    check_eq(status, RESET_IDLE_STATUS, "STATUS once quiet after reset");
    $display("reset_busy round %0d: %0d-cycle reset, %0d requests after it, first taken at %0d",
             round, cycles, tickets.size(), ready_cycle[0]);

    // Lines stored before reset read the home memory again
    foreach (dirty[i]) load_check(0, dirty[i], mem_read(dirty[i]), "dirty line after reset");
  end
endtask

// ============================================================================
// reset_status
// ============================================================================
// STATUS during and right after the tag-clearing walk of a reset that came
// with misses open and response slots full
task automatic t_reset_status();
  for (int round = 0; round < 3; round++) begin
    line_t dirty[$];
    line_t used[$];
    bit [31:0] status;
    bit err;
    int reads;
    dirty.push_back(line_at(900 + round, 120));
    store_line(0, dirty[0], {rand_beat(), rand_beat()});
    reset_load_up(round, dirty, used);
    wait_cycles(30 + int'($urandom % 60));
    cfg.home_hold_wb = 0;
    request_reset(2 + round);
    while (rst_n) wait_cycles(1);
    while (!rst_n) wait_cycles(1);
    cfg.rsp_stall_pct = 0;

    // No count survives reset, READY rises when the walk ends
    reads = 0;
    do begin
      apb_read(0, `JL2_REG_STATUS, status, err);
      check_eq(reset_status_counts(status), 0, "STATUS counts during the walk");
      reads++;
    end while (!status[0] && reads < SETS + 8);
    check(status[0], "STATUS.READY after the walk");
    check_eq(status, RESET_IDLE_STATUS, "STATUS as the walk ends");
    $display("reset_status round %0d: %0d STATUS reads until READY", round, reads);
    load_check(0, dirty[0], mem_read(dirty[0]), "dirty line after reset");
  end
endtask

// ============================================================================
// reset_outputs_low
// ============================================================================
// Every cache is reset at many points of random traffic with backpressure,
// and jl2_top_chk samples every valid, ready and credit output, s_apb_pready
// and irq in each cycle of each reset, the first one and power-up included.
localparam int RESET_AT_WALK   = 0;  // during the tag-clearing walk, or right after reset
localparam int RESET_AT_CREDIT = 1;  // while the inbound credits are returned
localparam int RESET_AT_RAMP   = 2;  // while the requests of the walk are taken
localparam int RESET_AT_BUSY   = 3;  // under traffic
localparam int RESET_AT_IRQ    = 4;  // with irq high

bit reset_traffic_on;
bit reset_poll_on;
int reset_polls_open;
int reset_ops_done[MAX_CACHES];
int reset_ops_lost[MAX_CACHES];

function automatic string reset_phase_name(int phase);
  case (phase)
    RESET_AT_WALK:   return "walk";
    RESET_AT_CREDIT: return "credit return";
    RESET_AT_RAMP:   return "ramp";
    RESET_AT_BUSY:   return "busy";
    default:         return "irq";
  endcase
endfunction

// Random requests, at most six open, until reset_traffic_on is cleared
task automatic reset_traffic(int c, line_t pool[$]);
  int open_q[$];
  core_result_t r;
  while (reset_traffic_on || open_q.size() != 0) begin
    int t;
    int pick;
    line_t line;
    addr_t a;
    if (open_q.size() >= 6 || (!reset_traffic_on && open_q.size() != 0)) begin
      wait_ticket(open_q.pop_front(), r);
      reset_ops_done[c]++;
      if (r.status == STATUS_LOST) reset_ops_lost[c]++;
      continue;
    end
    pick = $urandom % 100;
    line = pool[$urandom%pool.size()];
    a    = addr_of(line, $urandom % 2);
    if (pick < 30) begin
      nb_load(c, a, 1'($urandom % 2), t);
    end else if (pick < 50) begin
      nb_store(c, a, rand_beat(), $urandom | 32'h1, t);
    end else if (pick < 62) begin
      bit dword;
      dword  = 1'($urandom % 2);
      a[4:0] = dword ? 5'(($urandom % 4) * 8) : 5'(($urandom % 8) * 4);
      nb_amo(c, a, dword, 4'($urandom % 9), {$urandom, $urandom}, t);
    end else if (pick < 70) begin
      a[4:0] = 5'(($urandom % 4) * 8);
      nb_lr(c, a, 1'b1, t);
      open_q.push_back(t);
      nb_sc(c, a, 1'b1, {$urandom, $urandom}, t);
    end else if (pick < 78) begin
      nb_simple(c, `JL2_OP_CLEAN, a, t);
    end else if (pick < 85) begin
      nb_simple(c, `JL2_OP_INVAL, a, t);
    end else if (pick < 92) begin
      nb_simple(c, `JL2_OP_PREFETCH_W, a, t);
    end else begin
      nb_simple(c, `JL2_OP_FENCE, '0, t);
    end
    open_q.push_back(t);
  end
endtask

// STATUS reads back to back, so that s_apb_pready is often high
task automatic reset_poll(int c);
  bit [31:0] v;
  bit err;
  reset_polls_open++;
  while (reset_poll_on) apb_read(c, `JL2_REG_STATUS, v, err);
  reset_polls_open--;
endtask

task automatic reset_polls_start();
  reset_poll_on = 1;
  for (int c = 0; c < NCACHES; c++) begin
    automatic int cc = c;
    fork
      reset_poll(cc);
    join_none
  end
endtask

task automatic reset_polls_stop();
  reset_poll_on = 0;
  while (reset_polls_open > 0) wait_cycles(1);
endtask

// Until every cache has raised s_core_req_ready since a cycle
task automatic reset_wait_walk(longint since);
  bit done;
  do begin
    done = 1;
    for (int c = 0; c < NCACHES; c++) if (ready_cycle[c] < since) done = 0;
    if (!done) wait_cycles(1);
  end while (!done);
endtask

task automatic t_reset_outputs_low();
  line_t pool[$];
  int phases[$];
  int runs[5];
  int cycles_at_start[MAX_CACHES];
  int firsts_at_start[MAX_CACHES];
  int resets_at_start;
  int reset_cycles;
  int irq_resets;
  int open_sum;
  int open_max;
  longint rise;
  bit back_to_back;

  cfg_stress(2);
  cfg.timeout_cycles = 200_000;
  for (int t = 0; t < WAYS + 2; t++) pool.push_back(line_at(t, 40));
  for (int t = 0; t < 3; t++) pool.push_back(line_at(t, 41));
  for (int t = 0; t < 2; t++) pool.push_back(line_at(t + 1, 42));

  // Phases: traffic first, then each phase three times in random order
  for (int k = 0; k < 3; k++) for (int p = 0; p < 5; p++) phases.push_back(p);
  phases.shuffle();
  phases.push_front(RESET_AT_BUSY);

  for (int c = 0; c < MAX_CACHES; c++) begin
    cycles_at_start[c] = reset_out_cycles[c];
    firsts_at_start[c] = reset_out_firsts[c];
  end
  resets_at_start = reset_count;
  reset_cycles = 0;
  irq_resets = 0;
  open_sum = 0;
  open_max = 0;
  back_to_back = 0;

  reset_traffic_on = 1;
  for (int c = 0; c < NCACHES; c++) begin
    automatic int cc = c;
    fork
      reset_traffic(cc, pool);
    join_none
  end
  reset_polls_start();

  rise = 0;
  foreach (phases[r]) begin
    int len;
    int open;
    int wait_for;
    wait_for = 0;
    case (phases[r])
      RESET_AT_WALK: begin
        // The first one comes in the first cycle after the last reset
        wait_for = back_to_back ? 1 + int'($urandom % (SETS - 1)) : 0;
        back_to_back = 1;
        wait_cycles(wait_for);
      end
      RESET_AT_CREDIT: begin
        reset_wait_walk(rise);
        wait_for = int'($urandom % (2 * MSHRS));
        wait_cycles(wait_for);
      end
      RESET_AT_RAMP: begin
        reset_wait_walk(rise);
        wait_for = 1 + int'($urandom % 64);
        wait_cycles(wait_for);
      end
      RESET_AT_BUSY: begin
        reset_wait_walk(rise);
        wait_for = 200 + int'($urandom % 1300);
        wait_cycles(wait_for);
      end
      default: begin
        // Credits beyond the counter's 15 on the request link of one cache
        // during the walk, where it cannot spend them, make CRD_OVF
        int c;
        bit err;
        c = int'($urandom % NCACHES);
        reset_polls_stop();
        expect_proto_err++;
        apb_write(c, `JL2_REG_IRQ_ENABLE, 32'h3F, err);
        for (int k = 0; k < 16; k++) home_give_credit(c, 0);
        for (int k = 0; k < 200 && !irq[c]; k++) wait_cycles(1);
        check(irq[c], $sformatf("cache %0d: no irq after 16 extra request credits", c));
        wait_for = int'($urandom % 5);
        wait_cycles(wait_for);
        irq_resets++;
      end
    endcase

    open = 0;
    for (int c = 0; c < NCACHES; c++) open += in_flight[c];
    open_sum += open;
    if (open > open_max) open_max = open;
    len = 1 + int'($urandom % 8);
    request_reset(len);
    while (rst_n) wait_cycles(1);
    while (!rst_n) wait_cycles(1);
    $display("reset_outputs_low round %0d: %s phase after %0d cycles, %0d-cycle reset at %0d, %0d requests open",
             r, reset_phase_name(phases[r]), wait_for, len, cycle - len, open);
    rise = cycle;
    reset_cycles += len;
    runs[phases[r]]++;
    if (phases[r] == RESET_AT_IRQ) begin
      expect_proto_err--;
      reset_polls_start();
    end
  end

  reset_traffic_on = 0;
  reset_poll_on = 0;
  wait fork;
  wait_quiet();

  // Figures
  for (int c = 0; c < NCACHES; c++)
    $display("reset_outputs_low: cache %0d %0d reset cycles checked, %0d of them first, %0d ops, %0d lost to reset",
             c, reset_out_cycles[c], reset_out_firsts[c], reset_ops_done[c], reset_ops_lost[c]);
  for (int p = 0; p < 5; p++)
    $display("reset_outputs_low: %0d resets in the %s phase", runs[p], reset_phase_name(p));
  foreach (reset_out_before[name])
    $display("reset_outputs_low: %0d cache resets found %s high in the cycle before",
             reset_out_before[name], name);
  $display("reset_outputs_low: %0d resets, %0d requests open at them, at most %0d", reset_count -
           resets_at_start, open_sum, open_max);

  // Checks
  check_eq(reset_count - resets_at_start, phases.size(), "resets applied");
  check(phases.size() >= 12, "fewer than 12 resets");
  for (int c = 0; c < NCACHES; c++) begin
    check(firsts_at_start[c] == 1 && cycles_at_start[c] > 0, $sformatf(
          "cache %0d: power-up reset not sampled", c));
    check_eq(reset_out_firsts[c] - firsts_at_start[c], phases.size(), $sformatf(
             "cache %0d first reset cycles sampled", c));
    check_eq(reset_out_cycles[c] - cycles_at_start[c], reset_cycles, $sformatf(
             "cache %0d reset cycles sampled", c));
  end
  check(reset_out_before.exists("irq") && reset_out_before["irq"] >= irq_resets,
        "irq was not high before every irq-phase reset");
  foreach (reset_out_log[i]) tb_error($sformatf("output not low in reset: %s", reset_out_log[i]));
  check(reset_out_faults == 0, $sformatf("%0d outputs seen not low in reset", reset_out_faults));
endtask

`JL2_TEST(reset_busy)
`JL2_TEST(reset_status)
`JL2_TEST(reset_outputs_low)
