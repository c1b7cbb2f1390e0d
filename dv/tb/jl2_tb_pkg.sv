// ============================================================================
// jl2_tb_pkg.sv : testbench types, knobs and shared state
// ============================================================================
`include "jl2_defs.vh"

package jl2_tb_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int MAX_CACHES = 4;
  localparam int ADDR_BITS = 52;
  localparam int LINE_BITS = ADDR_BITS - 6;
  localparam int NUM_IDS = 64;

  typedef bit [ADDR_BITS-1:0] addr_t;
  typedef bit [LINE_BITS-1:0] line_t;
  typedef bit [255:0] beat_t;
  typedef bit [511:0] line_data_t;

  // Pseudo status of a request dropped by a reset
  localparam bit [2:0] STATUS_LOST = 3'd4;

  // ==========================================================================
  // Fabric messages, widest form
  // ==========================================================================
  typedef struct packed {
    bit [2:0] op;
    bit [5:0] txn;
    line_t    line;
    bit [6:0] src;
    bit       retain;
  } req_msg_t;

  typedef struct packed {
    bit       op;
    bit [7:0] txn;
    line_t    line;
  } snp_msg_t;

  // Cache to home: SnpResp or CompAck
  typedef struct packed {
    bit       op;
    bit [7:0] txn;
    line_t    line;
    bit [6:0] src;
    bit [2:0] state;
    bit       data;
    bit       dirty;
  } crsp_msg_t;

  // Home to cache: UpgradeGrant or WbAck
  typedef struct packed {
    bit       op;
    bit [5:0] txn;
    line_t    line;
    bit [2:0] state;
  } hrsp_msg_t;

  // Cache to home: Writeback data or snoop data
  typedef struct packed {
    bit       kind;
    bit [7:0] txn;
    line_t    line;
    bit [6:0] src;
    bit [2:0] state;
    bit       beat;
    beat_t    data;
  } cdat_msg_t;

  // Home to cache: grant data
  typedef struct packed {
    bit [5:0] txn;
    line_t    line;
    bit [2:0] state;
    bit       beat;
    beat_t    data;
  } hdat_msg_t;

  // ==========================================================================
  // Knobs
  // ==========================================================================
  typedef struct {
    int    req_gap_pct;       // chance of an idle cycle before each core request
    int    req_gap_max;       // longest idle gap, cycles
    int    rsp_stall_pct;     // chance that s_core_rsp_ready is low in a cycle
    int    home_latency;      // fixed mode: grant data this many cycles after arrival
    bit    home_random;       // random latency mode
    int    home_lat_min;
    int    home_lat_max;
    int    home_reorder_pct;  // chance that a ready request of another line goes first
    int    crd_hold_pct;      // chance that a due credit return is held for a cycle
    int    req_credits;       // credits given per cache after reset, 1 to 15
    int    rsp_credits;
    int    dat_credits;
    int    noc_delay_max;     // extra delay per message, 0 to this many cycles
    int    noc_stall_pct;     // chance that a link holds its head for a cycle
    int    beat_swap_pct;     // chance that grant data sends beat 1 first
    bit    home_hold_wb;      // Writebacks wait at the home while set
    bit    snp_hold;          // snoops of snp_hold_line wait at the home while set
    line_t snp_hold_line;
    int    snp_hold_cache;    // cache whose snoops are held, -1 for every cache
    bit [MAX_CACHES-1:0] req_crd_hold;  // request credits of these caches not returned while set
    bit    log_enable;        // keep the fabric message log
    int    timeout_cycles;    // watchdog of one test
  } tb_cfg_t;

  tb_cfg_t cfg = '{
      req_gap_pct: 0,
      req_gap_max: 0,
      rsp_stall_pct: 0,
      home_latency: 80,
      home_random: 0,
      home_lat_min: 4,
      home_lat_max: 120,
      home_reorder_pct: 0,
      crd_hold_pct: 0,
      req_credits: 8,
      rsp_credits: 8,
      dat_credits: 8,
      noc_delay_max: 0,
      noc_stall_pct: 0,
      beat_swap_pct: 0,
      home_hold_wb: 0,
      snp_hold: 0,
      snp_hold_line: 0,
      snp_hold_cache: -1,
      req_crd_hold: '0,
      log_enable: 1,
      timeout_cycles: 200000
  };

  // Busy-link profile used by the random and reset tests
  function automatic void cfg_stress(int level);
    cfg.req_gap_pct = 20 * level;
    cfg.req_gap_max = 4;
    cfg.rsp_stall_pct = 15 * level;
    cfg.home_random = 1;
    cfg.home_lat_min = 2;
    cfg.home_lat_max = 60;
    cfg.home_reorder_pct = 30;
    cfg.crd_hold_pct = 20 * level;
    cfg.req_credits = (level > 1) ? 2 : 4;
    cfg.rsp_credits = (level > 1) ? 1 : 4;
    cfg.dat_credits = (level > 1) ? 2 : 4;
    cfg.noc_delay_max = 6;
    cfg.noc_stall_pct = 10 * level;
    cfg.beat_swap_pct = 50;
  endfunction

  // ==========================================================================
  // Time and reset
  // ==========================================================================
  longint cycle;  // clock edges since time zero
  int num_caches;  // caches in this build
  int reset_count;  // resets applied since time zero
  int reset_request;  // cycles of reset asked for by a test, 0 when none
  bit test_ending;  // set when the test body is done, before the final checks
  longint ready_cycle[MAX_CACHES];  // first cycle with s_core_req_ready after the last reset

  // ==========================================================================
  // Core requests and results
  // ==========================================================================
  typedef struct {
    int        ticket;
    bit [3:0]  op;
    bit [5:0]  id;
    addr_t     addr;
    bit [2:0]  size;
    beat_t     wdata;
    bit [31:0] wstrb;
    bit [3:0]  amo;
    bit        keep;    // store the result for the test
  } core_req_t;

  typedef struct {
    bit         done;
    bit [2:0]   status;        // OKAY, SC_FAIL, ERROR or STATUS_LOST
    line_data_t data;          // beat 0 in [255:0], beat 1 in [511:256]
    int         beats;
    bit         first_beat;
    longint     accept_cycle;
    longint     first_cycle;
    longint     last_cycle;
  } core_result_t;

  core_req_t req_q[MAX_CACHES][$];
  core_result_t results[int];
  bit id_busy[MAX_CACHES][NUM_IDS];
  int id_next[MAX_CACHES];
  int next_ticket = 1;
  int in_flight[MAX_CACHES];  // queued or outstanding requests

  // Line-loss notices seen on m_core_inv
  typedef struct {
    longint cyc;
    line_t  line;
  } inv_evt_t;
  inv_evt_t inv_log[MAX_CACHES][$];

  // ==========================================================================
  // Home memory and directory
  // ==========================================================================
  line_data_t mem[line_t];

  // Contents of a line never written since time zero
  function automatic line_data_t mem_init(line_t line);
    line_data_t d;
    bit [63:0] x;
    for (int w = 0; w < 8; w++) begin
      x = {18'h0, line} * 64'h9E37_79B9_7F4A_7C15 + 64'(w) * 64'hBF58_476D_1CE4_E5B9;
      x = x ^ (x >> 29);
      d[w*64+:64] = x;
    end
    return d;
  endfunction

  function automatic line_data_t mem_read(line_t line);
    if (mem.exists(line)) return mem[line];
    return mem_init(line);
  endfunction

  // Directory entry; owner -1 means none
  typedef struct {
    int                  owner;
    bit [2:0]            owner_state;  // E, O or M as granted or learned
    bit [MAX_CACHES-1:0] sharers;
  } dir_t;
  dir_t dir[line_t];
  int home_open;  // requests, transactions and messages the home still holds

  // ==========================================================================
  // Fabric message log
  // ==========================================================================
  typedef enum int {
    CH_REQ,
    CH_SNP,
    CH_CRSP,
    CH_HRSP,
    CH_CDAT,
    CH_HDAT
  } chan_t;

  typedef struct {
    longint   cyc;
    int       cache;
    chan_t    chan;
    int       op;
    int       txn;
    line_t    line;
    bit [2:0] state;
    bit       flag;   // retain, data-follows or beat
  } fab_evt_t;
  fab_evt_t fab_log[$];

  // ==========================================================================
  // Home commands from tests
  // ==========================================================================
  typedef enum int {
    HCMD_PROBE,  // send a snoop outside the directory protocol and wait for its answer
    HCMD_RSP,    // send a raw UpgradeGrant or WbAck
    HCMD_DAT,    // send a raw grant data beat
    HCMD_CREDIT,  // send one extra credit on a cache's outbound link (0 req, 1 rsp, 2 dat)
    HCMD_LEND     // count one inbound credit (0 snp, 1 rsp, 2 dat) the cache never returned
  } hcmd_kind_t;

  typedef struct {
    int       ticket;
    int       kind;    // hcmd_kind_t
    int       cache;
    bit       op;
    line_t    line;
    int       txn;
    bit [2:0] state;
    bit       beat;
    beat_t    data;
  } hcmd_t;

  typedef struct {
    bit         done;
    bit [2:0]   state;
    bit         data;
    bit         dirty;
    line_data_t snoop_data;
    longint     sent_cycle;
    longint     rsp_cycle;
  } hcmd_result_t;

  hcmd_t hcmd_q[$];
  hcmd_result_t hcmd_results[int];

  // P0 grants counted by jl2_arb_cnt_chk, per cache
  int arb_installs[MAX_CACHES];
  int arb_aged_installs[MAX_CACHES];
  int arb_snoop_ops[MAX_CACHES];
  int arb_snoop_waits[MAX_CACHES];

  // Cache outputs in reset, recorded by jl2_top_chk from time zero
  int    reset_out_cycles[MAX_CACHES];  // cycles with rst_n low
  int    reset_out_firsts[MAX_CACHES];  // first cycles of a reset, power-up included
  int    reset_out_faults;  // outputs seen not low, every cache
  string reset_out_log[$];  // the first of them
  int    reset_out_before[string];  // resets that found an output high in the cycle before

  // One grant in S to a ReadUnique or Upgrade of a line, once set
  bit bad_grant;
  line_t bad_grant_line;
  int bad_grants;

  // One UpgradeGrant to an Upgrade of a line whose sender was invalidated
  // first, once set
  bit lost_grant;
  line_t lost_grant_line;
  int lost_grants;

  // ==========================================================================
  // Error accounting
  // ==========================================================================
  int tb_errors;  // testbench and home checks that failed
  int expect_proto_err;  // nonzero while a test injects fabric protocol errors

  // ==========================================================================
  // Accessors for the test tasks, which may not touch package state directly
  // ==========================================================================
  // Queue a core request; returns its ticket, or 0 when no ID is free
  function automatic int core_issue(int c, bit [3:0] op, addr_t addr, bit [2:0] size, beat_t wdata,
                                    bit [31:0] wstrb, bit [3:0] amo, bit keep);
    core_req_t r;
    int id;
    id = -1;
    for (int k = 0; k < NUM_IDS; k++) begin
      int cand;
      cand = (id_next[c] + k) % NUM_IDS;
      if (!id_busy[c][cand]) begin
        id = cand;
        break;
      end
    end
    if (id < 0) return 0;
    id_next[c] = (id + 1) % NUM_IDS;
    id_busy[c][id] = 1;
    in_flight[c]++;
    r.ticket = next_ticket++;
    r.op = op;
    r.id = 6'(id);
    r.addr = addr;
    r.size = size;
    r.wdata = wdata;
    r.wstrb = wstrb;
    r.amo = amo;
    r.keep = keep;
    if (keep) results[r.ticket] = '{default: 0};
    req_q[c].push_back(r);
    return r.ticket;
  endfunction

  function automatic bit result_ready(int ticket);
    return results.exists(ticket) && results[ticket].done;
  endfunction

  function automatic core_result_t result_take(int ticket);
    core_result_t r;
    r = results[ticket];
    results.delete(ticket);
    return r;
  endfunction

  function automatic int home_cmd_push(hcmd_t cmd);
    cmd.ticket = next_ticket++;
    hcmd_results[cmd.ticket] = '{default: 0};
    hcmd_q.push_back(cmd);
    return cmd.ticket;
  endfunction

  function automatic bit home_cmd_ready(int ticket);
    return hcmd_results.exists(ticket) && hcmd_results[ticket].done;
  endfunction

  function automatic hcmd_result_t home_cmd_take(int ticket);
    hcmd_result_t r;
    r = hcmd_results[ticket];
    hcmd_results.delete(ticket);
    return r;
  endfunction

  // Anything still queued, outstanding or open at the home
  function automatic bit system_busy();
    if (home_open != 0 || hcmd_q.size() != 0) return 1;
    for (int c = 0; c < num_caches; c++) if (in_flight[c] != 0 || req_q[c].size() != 0) return 1;
    return 0;
  endfunction

  // Drop every queued core request and ask for a reset
  function automatic void request_reset(int cycles);
    for (int c = 0; c < MAX_CACHES; c++) begin
      foreach (req_q[c][i]) begin
        if (req_q[c][i].keep) begin
          results[req_q[c][i].ticket].done   = 1;
          results[req_q[c][i].ticket].status = STATUS_LOST;
        end
        id_busy[c][req_q[c][i].id] = 0;
        in_flight[c]--;
      end
      req_q[c].delete();
    end
    reset_request = (cycles > 0) ? cycles : 1;
  endfunction

  function automatic bit reset_pending();
    return reset_request != 0;
  endfunction

  function automatic longint now();
    return cycle;
  endfunction

  function automatic void tb_error(string msg);
    tb_errors++;
    $display("[%0d] TB ERROR: %s", cycle, msg);
  endfunction

  // ==========================================================================
  // Waiting tasks
  // ==========================================================================
  // The tests call these through thin wrappers. Class tasks are never inlined,
  // which keeps the generated test program small.
  event tick;  // every rising clock edge
  bit rst_n_now;  // reset input of the caches

  class api;
    static task automatic wait_cycles(int n);
      repeat (n) @(tick);
    endtask

    static task automatic issue(int c, bit [3:0] op, addr_t addr, bit [2:0] size, beat_t wdata,
                                bit [31:0] wstrb, bit [3:0] amo, bit keep, output int ticket);
      ticket = core_issue(c, op, addr, size, wdata, wstrb, amo, keep);
      while (ticket == 0) begin
        @(tick);
        ticket = core_issue(c, op, addr, size, wdata, wstrb, amo, keep);
      end
    endtask

    static task automatic wait_ticket(int ticket, output core_result_t res);
      while (!result_ready(ticket)) @(tick);
      res = result_take(ticket);
    endtask

    static task automatic request(int c, bit [3:0] op, addr_t addr, bit [2:0] size, beat_t wdata,
                                  bit [31:0] wstrb, bit [3:0] amo, output core_result_t res);
      int ticket;
      issue(c, op, addr, size, wdata, wstrb, amo, 1'b1, ticket);
      wait_ticket(ticket, res);
    endtask

    static task automatic wait_quiet(int settle);
      int calm;
      calm = 0;
      while (calm < settle) begin
        @(tick);
        calm = system_busy() ? 0 : calm + 1;
      end
    endtask

    static task automatic reset_system(int cycles);
      request_reset(cycles);
      @(tick);
      while (reset_pending()) @(tick);
      @(tick);
      while (!rst_n_now) @(tick);
    endtask

    static task automatic home_wait(int ticket, output hcmd_result_t res);
      while (!home_cmd_ready(ticket)) @(tick);
      res = home_cmd_take(ticket);
    endtask

    static task automatic home_request(hcmd_t cmd, output hcmd_result_t res);
      home_wait(home_cmd_push(cmd), res);
    endtask
  endclass

endpackage
