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

`JL2_TEST(reset_busy)
`JL2_TEST(reset_status)
