// ============================================================================
// jl2_tests.sv : test program, core and register access tasks
// ============================================================================
`include "jl2_defs.vh"

module jl2_tests #(
    parameter int NCACHES     = 1,
    parameter int CAPACITY    = 262144,
    parameter int WAYS        = 8,
    parameter int MSHRS       = 16,
    parameter int IQ_DEPTH    = 8,
    parameter int VICTIMS     = 8,
    parameter int SNOOP_DEPTH = 8,
    parameter int PADDR_WIDTH = 48
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        apb_psel   [jl2_tb_pkg::MAX_CACHES],
    output logic        apb_penable[jl2_tb_pkg::MAX_CACHES],
    output logic        apb_pwrite [jl2_tb_pkg::MAX_CACHES],
    output logic [11:0] apb_paddr  [jl2_tb_pkg::MAX_CACHES],
    output logic [31:0] apb_pwdata [jl2_tb_pkg::MAX_CACHES],
    input  logic [31:0] apb_prdata [jl2_tb_pkg::MAX_CACHES],
    input  logic        apb_pready [jl2_tb_pkg::MAX_CACHES],
    input  logic        apb_pslverr[jl2_tb_pkg::MAX_CACHES],
    input  logic        irq        [jl2_tb_pkg::MAX_CACHES]
);
  import jl2_tb_pkg::*;

  localparam int SETS = CAPACITY / (64 * WAYS);

  string test_name;
  int    seed;
  int    stress;

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check(bit ok, string msg);
    if (!ok) tb_error(msg);
  endfunction

  function automatic void check_eq(longint unsigned seen, longint unsigned expected, string what);
    if (seen != expected) tb_error($sformatf("%s: 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function automatic void check_line(line_data_t seen, line_data_t expected, string what);
    if (seen != expected)
      tb_error($sformatf("%s: data differs\n  seen     %h\n  expected %h", what, seen, expected));
  endfunction

  // ==========================================================================
  // Address helpers
  // ==========================================================================
  function automatic line_t line_at(int tag, int set);
    return line_t'(longint'(tag) * longint'(SETS) + longint'(set % SETS));
  endfunction

  function automatic addr_t addr_of(line_t line, int beat = 0);
    return {line, 6'(beat * 32)};
  endfunction

  // ==========================================================================
  // Core requests
  // ==========================================================================
  task automatic issue(input int c, input bit [3:0] op, input addr_t addr, input bit [2:0] size,
                       input beat_t wdata, input bit [31:0] wstrb, input bit [3:0] amo,
                       input bit keep, output int ticket);
    if (c >= NCACHES) begin
      tb_error($sformatf("request to cache %0d of %0d", c, NCACHES));
      ticket = 0;
      return;
    end
    api::issue(c, op, addr, size, wdata, wstrb, amo, keep, ticket);
  endtask

  task automatic wait_ticket(input int ticket, output core_result_t res);
    api::wait_ticket(ticket, res);
  endtask

  // Non-blocking forms
  task automatic nb_load(input int c, input addr_t addr, input bit line64, output int t);
    issue(c, `JL2_OP_LOAD, addr, line64 ? `JL2_SIZE_64 : `JL2_SIZE_32, '0, '0, '0, 1, t);
  endtask

  task automatic nb_store(input int c, input addr_t addr, input beat_t data, input bit [31:0] strb,
                          output int t);
    issue(c, `JL2_OP_STORE, addr, `JL2_SIZE_32, data, strb, '0, 1, t);
  endtask

  task automatic nb_amo(input int c, input addr_t addr, input bit dword, input bit [3:0] func,
                        input bit [63:0] operand, output int t);
    beat_t w;
    w = beat_t'(operand) << (8 * addr[4:0]);
    issue(c, `JL2_OP_AMO, addr, dword ? `JL2_SIZE_8 : `JL2_SIZE_4, w, '0, func, 1, t);
  endtask

  task automatic nb_lr(input int c, input addr_t addr, input bit dword, output int t);
    issue(c, `JL2_OP_LR, addr, dword ? `JL2_SIZE_8 : `JL2_SIZE_4, '0, '0, '0, 1, t);
  endtask

  task automatic nb_sc(input int c, input addr_t addr, input bit dword, input bit [63:0] value,
                       output int t);
    beat_t w;
    w = beat_t'(value) << (8 * addr[4:0]);
    issue(c, `JL2_OP_SC, addr, dword ? `JL2_SIZE_8 : `JL2_SIZE_4, w, '0, '0, 1, t);
  endtask

  task automatic nb_simple(input int c, input bit [3:0] op, input addr_t addr, output int t);
    issue(c, op, addr, `JL2_SIZE_64, '0, '0, '0, 1, t);
  endtask

  // Blocking forms
  task automatic load(input int c, input addr_t addr, input bit line64, output line_data_t data,
                      output bit [2:0] status);
    core_result_t r;
    api::request(c, `JL2_OP_LOAD, addr, line64 ? `JL2_SIZE_64 : `JL2_SIZE_32, '0, '0, '0, r);
    data   = r.data;
    status = r.status;
  endtask

  task automatic store(input int c, input addr_t addr, input beat_t data, input bit [31:0] strb,
                       output bit [2:0] status);
    core_result_t r;
    api::request(c, `JL2_OP_STORE, addr, `JL2_SIZE_32, data, strb, '0, r);
    status = r.status;
  endtask

  // Returns the naturally aligned old value
  task automatic amo(input int c, input addr_t addr, input bit dword, input bit [3:0] func,
                     input bit [63:0] operand, output bit [63:0] old, output bit [2:0] status);
    core_result_t r;
    api::request(c, `JL2_OP_AMO, addr, dword ? `JL2_SIZE_8 : `JL2_SIZE_4,
                 beat_t'(operand) << (8 * addr[4:0]), '0, func, r);
    old = 64'(beat_of(r.data, addr) >> (8 * addr[4:0]));
    if (!dword) old = {32'h0, old[31:0]};
    status = r.status;
  endtask

  task automatic lr(input int c, input addr_t addr, input bit dword, output bit [63:0] value,
                    output bit [2:0] status);
    core_result_t r;
    api::request(c, `JL2_OP_LR, addr, dword ? `JL2_SIZE_8 : `JL2_SIZE_4, '0, '0, '0, r);
    value = 64'(beat_of(r.data, addr) >> (8 * addr[4:0]));
    if (!dword) value = {32'h0, value[31:0]};
    status = r.status;
  endtask

  task automatic sc(input int c, input addr_t addr, input bit dword, input bit [63:0] value,
                    output bit [2:0] status);
    core_result_t r;
    api::request(c, `JL2_OP_SC, addr, dword ? `JL2_SIZE_8 : `JL2_SIZE_4,
                 beat_t'(value) << (8 * addr[4:0]), '0, '0, r);
    status = r.status;
  endtask

  task automatic simple_op(input int c, input bit [3:0] op, input addr_t addr,
                           output bit [2:0] status);
    core_result_t r;
    api::request(c, op, addr, `JL2_SIZE_64, '0, '0, '0, r);
    status = r.status;
  endtask

  task automatic prefetch_w(input int c, input addr_t addr, output bit [2:0] status);
    simple_op(c, `JL2_OP_PREFETCH_W, addr, status);
  endtask

  task automatic fence(input int c, output bit [2:0] status);
    simple_op(c, `JL2_OP_FENCE, '0, status);
  endtask

  task automatic clean(input int c, input addr_t addr, output bit [2:0] status);
    simple_op(c, `JL2_OP_CLEAN, addr, status);
  endtask

  task automatic inval(input int c, input addr_t addr, output bit [2:0] status);
    simple_op(c, `JL2_OP_INVAL, addr, status);
  endtask

  function automatic beat_t beat_of(line_data_t d, addr_t addr);
    return addr[5] ? d[511:256] : d[255:0];
  endfunction

  // ==========================================================================
  // Waiting
  // ==========================================================================
  task automatic wait_cycles(int n);
    api::wait_cycles(n);
  endtask

  task automatic wait_ready();
    while (!rst_n) @(posedge clk);
    for (int c = 0; c < NCACHES; c++) begin
      bit [31:0] st;
      bit err;
      do begin
        apb_read(c, `JL2_REG_STATUS, st, err);
      end while (!st[0]);
    end
  endtask

  // Every request answered and the home idle for a while
  task automatic wait_quiet(int settle = 40);
    api::wait_quiet(settle);
  endtask

  // ==========================================================================
  // Reset of every cache and the home
  // ==========================================================================
  task automatic reset_system(int cycles = 4);
    api::reset_system(cycles);
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================
  task automatic apb_xfer(input int c, input bit write, input bit [11:0] addr,
                          input bit [31:0] wdata, output bit [31:0] rdata, output bit slverr);
    int waits;
    @(posedge clk);
    apb_psel[c]    <= 1'b1;
    apb_penable[c] <= 1'b0;
    apb_pwrite[c]  <= write;
    apb_paddr[c]   <= addr;
    apb_pwdata[c]  <= wdata;
    @(posedge clk);
    apb_penable[c] <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (!apb_pready[c] && waits < 64);
    check(apb_pready[c], $sformatf("cache %0d APB transfer at 0x%0h never ready", c, addr));
    rdata  = apb_prdata[c];
    slverr = apb_pslverr[c];
    apb_psel[c]    <= 1'b0;
    apb_penable[c] <= 1'b0;
  endtask

  task automatic apb_read(input int c, input bit [11:0] addr, output bit [31:0] data,
                          output bit slverr);
    apb_xfer(c, 1'b0, addr, '0, data, slverr);
  endtask

  task automatic apb_write(input int c, input bit [11:0] addr, input bit [31:0] data,
                           output bit slverr);
    bit [31:0] unused;
    apb_xfer(c, 1'b1, addr, data, unused, slverr);
  endtask

  // ==========================================================================
  // Home access
  // ==========================================================================
  task automatic home_cmd(input hcmd_t cmd, output int ticket);
    ticket = home_cmd_push(cmd);
  endtask

  task automatic home_wait(input int ticket, output hcmd_result_t res);
    api::home_wait(ticket, res);
  endtask

  // Snoop a cache for a line outside the directory protocol
  task automatic nb_probe(input int c, input bit op, input line_t line, output int ticket);
    hcmd_t cmd;
    cmd = '{default: 0};
    cmd.kind = HCMD_PROBE;
    cmd.cache = c;
    cmd.op = op;
    cmd.line = line;
    home_cmd(cmd, ticket);
  endtask

  task automatic probe(input int c, input bit op, input line_t line, output hcmd_result_t res);
    hcmd_t cmd;
    cmd = '{default: 0};
    cmd.kind = HCMD_PROBE;
    cmd.cache = c;
    cmd.op = op;
    cmd.line = line;
    api::home_request(cmd, res);
  endtask

  task automatic home_send_rsp(input int c, input bit op, input int txn, input line_t line,
                               input bit [2:0] state);
    hcmd_t cmd;
    hcmd_result_t res;
    cmd = '{default: 0};
    cmd.kind = HCMD_RSP;
    cmd.cache = c;
    cmd.op = op;
    cmd.txn = txn;
    cmd.line = line;
    cmd.state = state;
    api::home_request(cmd, res);
  endtask

  task automatic home_send_dat(input int c, input int txn, input line_t line, input bit [2:0] state,
                               input bit beat, input beat_t data);
    hcmd_t cmd;
    hcmd_result_t res;
    cmd = '{default: 0};
    cmd.kind = HCMD_DAT;
    cmd.cache = c;
    cmd.txn = txn;
    cmd.line = line;
    cmd.state = state;
    cmd.beat = beat;
    cmd.data = data;
    api::home_request(cmd, res);
  endtask

  // One extra credit on a cache's outbound link: 0 request, 1 response, 2 data
  task automatic home_give_credit(input int c, input int link);
    hcmd_t cmd;
    hcmd_result_t res;
    cmd = '{default: 0};
    cmd.kind = HCMD_CREDIT;
    cmd.cache = c;
    cmd.txn = link;
    api::home_request(cmd, res);
  endtask

  // Messages in the fabric log since a cycle; op -1 matches any
  function automatic int count_msgs(int c, chan_t ch, int op, line_t line, longint since = 0);
    int n;
    n = 0;
    // The log is in cycle order, so the search stops at the first older entry
    for (int i = fab_log.size() - 1; i >= 0 && fab_log[i].cyc >= since; i--)
    if (fab_log[i].cache == c && fab_log[i].chan == ch && (op < 0 || fab_log[i].op == op) &&
        fab_log[i].line == line)
      n++;
    return n;
  endfunction

  // Line-loss notices since a cycle
  function automatic int count_inv(int c, line_t line, longint since = 0);
    int n;
    n = 0;
    foreach (inv_log[c][i]) if (inv_log[c][i].cyc >= since && inv_log[c][i].line == line) n++;
    return n;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Every test runs from its own initial block, so each becomes a separate
  // coroutine and the generated code stays quick to compile.
  bit test_start;
  bit test_found;
  bit test_done;

  `define JL2_TEST(name) \
  initial begin : run_``name \
    wait (test_start); \
    if (test_name == `"name`") begin \
      test_found = 1; \
      t_``name(); \
      test_done = 1; \
    end \
  end

  `include "tests_directed.svh"
`ifndef JL2_NO_SYSTEM_TESTS
  `include "tests_system.svh"
  `include "tests_fence.svh"
`endif
  `include "tests_review.svh"
  `include "tests_model.svh"
  `include "tests_param.svh"
  // The maintenance, pin, owner, MSHR wait and tile tests steer or read the
  // home model directly, so the build over the RTL home node leaves them out
`ifndef JL2_HN_SYSTEM
  `include "tests_maint.svh"
`endif
  `include "tests_reset.svh"
  `include "tests_hit.svh"
`ifndef JL2_HN_SYSTEM
  `include "tests_pin.svh"
  `include "tests_review_owner.svh"
  `include "tests_mshr_wait.svh"
  `include "tests_tiles.svh"
`endif

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    bit found;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("STRESS=%d", stress)) cfg_stress(stress);
    void'($urandom(seed));
    $display("TEST %s seed %0d stress %0d caches %0d capacity %0d ways %0d mshrs %0d iq %0d",
             test_name, seed, stress, NCACHES, CAPACITY, WAYS, MSHRS, IQ_DEPTH);
    for (int c = 0; c < MAX_CACHES; c++) begin
      apb_psel[c]    <= 1'b0;
      apb_penable[c] <= 1'b0;
      apb_pwrite[c]  <= 1'b0;
      apb_paddr[c]   <= '0;
      apb_pwdata[c]  <= '0;
    end
    found = 0;
    wait_ready();
    test_start = 1;
    wait_cycles(1);
    if (test_found) wait (test_done);
`ifndef JL2_NO_SYSTEM_TESTS
    if (!test_found) run_system_test(test_name, found);
`endif
    if (!test_found && !found) run_review_test(test_name, found);
    if (!test_found && !found) run_model_test(test_name, found);
    if (!test_found && !found) tb_error($sformatf("no test named '%s'", test_name));
    wait_quiet();
    test_ending = 1;
    wait_cycles(4);
    $display("cycles %0d, watchdog %0d", cycle, cfg.timeout_cycles);
    if (tb_errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, tb_errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(cfg.timeout_cycles)) begin
      $display("[%0d] TB ERROR: watchdog after %0d cycles", cycle, cfg.timeout_cycles);
      for (int c = 0; c < NCACHES; c++)
      $display("  cache %0d: %0d requests open, %0d queued", c, in_flight[c], req_q[c].size());
      $display("  home: %0d items open", home_open);
      $display("FAIL %s (watchdog)", test_name);
      $finish;
    end
  end

endmodule
