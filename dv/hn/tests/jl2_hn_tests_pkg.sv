// ============================================================================
// jl2_hn_tests_pkg.sv : directed, error, random and budget tests
// ============================================================================
package jl2_hn_tests_pkg;
  import jl2_hn_tb_pkg::*;
  import jl2_hn_ref_pkg::*;
  import jl2_hn_env_pkg::*;

  // Request of the reservation test
  class contest_req;
    line_t  line;
    int     node;
    ref_req req;
  endclass

  class jl2_hn_tests;
    // ==========================================================================
    // Reset, registers and waiting
    // ==========================================================================
    localparam bit [11:0] REG_ID = 12'h000;
    localparam bit [11:0] REG_CONFIG = 12'h004;
    localparam bit [11:0] REG_CONFIG1 = 12'h008;
    localparam bit [11:0] REG_STATUS = 12'h00C;
    localparam bit [11:0] REG_ERR_STATUS = 12'h010;
    localparam bit [11:0] REG_ERR_INFO = 12'h014;
    localparam bit [11:0] REG_ERR_ADDR = 12'h018;
    localparam bit [11:0] REG_ERR_ADDR_HI = 12'h01C;
    localparam bit [11:0] REG_IRQ_ENABLE = 12'h020;

    jl2_hn_env env;
    int NCACHES;
    int TRACKERS;
    int BINV;
    int REQ_DEPTH;
    int SF_ENTRIES;
    int SF_WAYS;
    int SF_SETS;
    int SLICE_BITS;
    int PADDR_WIDTH;
    int NODE_ID;
    int slice_value;
    string test_name;
    bit check_memory = 1;
    bit check_errors = 1;
    int resets;

    task automatic wait_cycles(int n);
      repeat (n) @(tick);
    endtask

    // Reset of everything
    task automatic reset_home(int cycles);
      @(tick);
      env.in_reset = 1;
      env.rst_n = 0;
      repeat (cycles) @(tick);
      env.reset_all();
      env.rst_n = 1;
      env.in_reset = 0;
    endtask

    task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] value,
                              output bit slverr);
      @(tick);
      env.apb_psel = 1;
      env.apb_penable = 0;
      env.apb_pwrite = write;
      env.apb_paddr = addr;
      env.apb_pwdata = wdata;
      @(tick);
      env.apb_penable = 1;
      do @(tick); while (!env.apb_pready);
      value = env.apb_prdata;
      slverr = env.apb_pslverr;
      env.apb_psel = 0;
      env.apb_penable = 0;
      env.apb_pwrite = 0;
    endtask

    task automatic apb_read(bit [11:0] addr, output bit [31:0] value, output bit slverr);
      apb_access(0, addr, 0, value, slverr);
    endtask

    task automatic apb_write(bit [11:0] addr, bit [31:0] value);
      bit [31:0] unused;
      bit slverr;
      apb_access(1, addr, value, unused, slverr);
    endtask

    // Wait for idle
    task automatic settle(int limit = 20000);
      longint start = cycle;
      int quiet = 0;
      while (quiet < 4) begin
        @(tick);
        quiet = env.idle() ? quiet + 1 : 0;
        if (cycle - start > limit) begin
          fail($sformatf("not idle after %0d cycles", limit));
          dump_open();
          break;
        end
      end
    endtask

    function void dump_open();
      foreach (env.agents[i])
      if (!env.agents[i].idle())
        $display("  cache %0d busy: %0d commands, %0d snoops", i, env.agents[i].cmds.size(),
                 env.agents[i].snoops.size());
      foreach (env.model.lines[line]) begin
        if (env.model.lines[line].active != null && !env.model.lines[line].active.ended)
          $display("  open: %s", env.model.who(env.model.lines[line].active));
        if (env.model.lines[line].binv != null && !env.model.lines[line].binv.ended)
          $display("  open: back-invalidation of line %0h", line);
        if (env.model.lines[line].fifo.size() > 0)
          $display("  line %0h: %0d requests waiting", line, env.model.lines[line].fifo.size());
      end
    endfunction

    // Wait for credits
    task automatic wait_ready(int limit = 20000);
      longint start = cycle;
      while (env.mesh.credits[L_REQ] < REQ_DEPTH) begin
        @(tick);
        if (cycle - start > limit) begin
          fail($sformatf("no request credits %0d cycles after reset", limit));
          break;
        end
      end
    endtask

    // Error registers
    task automatic check_error_regs();
      bit [31:0] status, info, addr_lo, addr_hi, enable;
      bit slverr;
      longint unsigned addr;
      apb_read(REG_ERR_STATUS, status, slverr);
      if (status != 32'(env.model.error_mask))
        fail($sformatf("ERR_STATUS %0h, model %0h", status, env.model.error_mask));
      apb_read(REG_IRQ_ENABLE, enable, slverr);
      if (env.irq != ((status & enable) != 0))
        fail($sformatf("irq %0d with ERR_STATUS %0h and IRQ_ENABLE %0h", env.irq, status, enable));

      // irq follows ERR_STATUS AND IRQ_ENABLE
      apb_write(REG_IRQ_ENABLE, 32'h1FF);
      wait_cycles(2);
      if (env.irq != (status != 0))
        fail($sformatf("irq %0d with ERR_STATUS %0h and every interrupt enabled", env.irq, status));
      apb_write(REG_IRQ_ENABLE, enable);
      if (env.model.error_mask == 0) return;
      apb_read(REG_ERR_INFO, info, slverr);
      apb_read(REG_ERR_ADDR, addr_lo, slverr);
      apb_read(REG_ERR_ADDR_HI, addr_hi, slverr);
      addr = {addr_hi, addr_lo};
      $display("ERR_STATUS %0h, ERR_INFO type %0d node %0d, ERR_ADDR %0h", status, info[3:0],
               info[14:8], addr);
      if ($countones(env.model.error_mask) > 1) return;
      if (info[3:0] != 4'(env.model.first_error_type))
        fail($sformatf("ERR_INFO.TYPE %0d, model %0d", info[3:0], env.model.first_error_type));
      if (info[14:8] != 7'(env.model.first_error_node))
        fail($sformatf("ERR_INFO.NODE %0d, model %0d", info[14:8], env.model.first_error_node));
      if (addr != 64'(env.model.first_error_line) << 6)
        fail($sformatf("ERR_ADDR %0h, model line %0h", addr, env.model.first_error_line));
    endtask

    // Error clear
    task automatic clear_error_regs();
      bit [31:0] status;
      bit slverr;
      apb_write(REG_IRQ_ENABLE, 32'h1FF);
      apb_write(REG_ERR_STATUS, 32'(env.model.error_mask));
      apb_read(REG_ERR_STATUS, status, slverr);
      wait_cycles(2);
      if (status != 0 || env.irq)
        fail($sformatf("ERR_STATUS %0h, irq %0d after clearing", status, env.irq));
      apb_write(REG_IRQ_ENABLE, 0);
    endtask

    task automatic finish_test();
      settle();
      env.final_check(check_memory);
      if (check_errors) check_error_regs();
      if (check_errors && env.model.error_mask != 0) clear_error_regs();
      $display("cycles %0d, transactions %0d, back-invalidations %0d, snoops %0d, grant beats %0d",
               cycle, env.model.txns_done, env.model.binvs_done, env.snoop_count, env.grant_beats);
      print_kinds();
    endtask


    // ============================================================================
    // Helpers
    // ============================================================================
    function automatic line_t ln(longint unsigned index);
      return env.line_at(index);
    endfunction

    // Line of a snoop filter set
    function automatic line_t set_line(int set, int tag);
      return env.line_at(longint'(tag) * SF_SETS + set);
    endfunction

    // Line of another slice
    function automatic line_t bad_line(longint unsigned index);
      return ln(index) ^ 1;
    endfunction

    function automatic jl2_hn_agent cache(int c);
      return env.agents[c];
    endfunction

    task automatic expect_state(int c, line_t line, int state);
      if (cache(c).st(line) != state)
        fail($sformatf("cache %0d holds line %0h in %s, expected %s", c, line,
                       state_name(cache(c).st(line)), state_name(state)));
    endtask

    task automatic expect_count(string what, longint seen, longint wanted);
      if (seen != wanted) fail($sformatf("%s: %0d, expected %0d", what, seen, wanted));
    endtask

    task automatic expect_at_least(string what, longint seen, longint wanted);
      if (seen < wanted) fail($sformatf("%s: %0d, expected at least %0d", what, seen, wanted));
    endtask

    task automatic expect_at_most(string what, longint seen, longint wanted);
      if (seen > wanted) fail($sformatf("%s: %0d, expected at most %0d", what, seen, wanted));
    endtask

    // Raw messages
    task automatic raw_req(int node, int op, int txn, line_t line, bit no_credit = 0);
      msg_t m;
      m.link = L_REQ;
      m.node = node;
      m.op = op;
      m.txn = txn;
      m.line = line;
      m.no_credit = no_credit;
      env.mesh.send(m);
    endtask

    task automatic raw_rsp(int node, bit op, int txn, line_t line, int state, bit with_data,
                           bit no_credit = 0);
      msg_t m;
      m.link = L_CRSP;
      m.node = node;
      m.op = op;
      m.txn = txn;
      m.line = line;
      m.state = state;
      m.data = with_data;
      m.dirty = with_data;
      m.no_credit = no_credit;
      env.mesh.send(m);
    endtask

    task automatic raw_beat(int node, bit kind, int txn, line_t line, int state, bit beat,
                            bit no_credit = 0);
      msg_t m;
      m.link = L_CDAT;
      m.node = node;
      m.kind = kind;
      m.txn = txn;
      m.line = line;
      m.state = state;
      m.beat = beat;
      m.payload = {8{$urandom()}};
      m.no_credit = no_credit;
      env.mesh.send(m);
    endtask

    // Wait for a snoop
    task automatic wait_snooped(line_t line, output int hid);
      longint start = cycle;
      hid = -1;
      while (hid < 0 && cycle - start < 2000) begin
        @(tick);
        hid = env.model.snooped_handle(line);
      end
      if (hid < 0) fail($sformatf("line %0h was never snooped", line));
    endtask

    // Lines of one set
    task automatic fill_set(int set, int first_tag, int count, int c, bit dirty);
      for (int t = 0; t < count; t++) begin
        if (dirty) cache(c).store(set_line(set, first_tag + t));
        else cache(c).load(set_line(set, first_tag + t));
      end
      settle();
    endtask

    function automatic void print_kinds();
      $display("cases: grant %0d, T5 %0d, T6 %0d, T7 %0d, T8 %0d, T10 %0d/%0d, back-invalidations %0d",
               env.model.kind_count[K_GRANT], env.model.kind_count[K_UPG],
               env.model.upgrades_as_unique, env.model.kind_count[K_WB_KEEP],
               env.model.kind_count[K_WB_DROP], env.model.kind_count[K_BAD_GRANT],
               env.model.kind_count[K_BAD_UPG], env.model.kind_count[K_BINV]);
    endfunction

    // ============================================================================
    // Transaction table
    // ============================================================================
    task automatic txn_t1_rs_alone();
      line_t x = ln(1);
      cache(0).load(x);
      settle();
      expect_state(0, x, ST_E);
      expect_count("snoops", env.snoop_count, 0);
      expect_count("memory reads", env.ar_count, 1);
      expect_count("owner listed", env.model.owner_of(x), 0);
    endtask

    task automatic txn_t2_rs_sharers();
      line_t  x = ln(2);
      longint snoops;
      cache(0).load(x);
      settle();
      cache(1).load(x);
      settle();
      snoops = env.snoop_count;
      cache(2).load(x);
      settle();
      expect_state(2, x, ST_S);
      expect_count("snoops for T2", env.snoop_count - snoops, 0);
      expect_count("holders listed", env.model.listed(x), 3);
      expect_count("owner", env.model.owner_of(x), -1);
    endtask

    task automatic txn_t3_rs_owner();
      line_t  x = ln(3);
      line_t  y = ln(4);
      longint writes;
      longint snoops;

      // Owner in E
      cache(0).load(x);
      settle();
      cache(1).load(x);
      settle();
      expect_state(0, x, ST_S);
      expect_state(1, x, ST_S);
      expect_count("owner after U1", env.model.owner_of(x), -1);

      // Third reader after U1, T2 with no snoop
      snoops = env.snoop_count;
      cache(2).load(x);
      settle();
      expect_state(2, x, ST_S);
      expect_count("snoops for the ReadShared after U1", env.snoop_count - snoops, 0);

      // Owner in M, then O
      cache(0).store(y);
      settle();
      writes = env.mem.writes_done;
      cache(1).load(y);
      settle();
      cache(2).load(y);
      settle();
      expect_state(0, y, ST_O);
      expect_state(1, y, ST_S);
      expect_state(2, y, ST_S);
      expect_count("memory writes for T3", env.mem.writes_done - writes, 0);
      expect_count("snoops to the owner", cache(0).snoops_seen, 3);
    endtask

    // Owner's EvictClean crosses the SnpShared (U2)
    task automatic txn_t3_owner_gone();
      line_t x = ln(5);
      cache(0).load(x);
      settle();
      cache(1).load(x);
      wait_cycles(2);
      cache(0).evict(x);
      settle();
      expect_state(1, x, ST_S);
      expect_count("holders after U2", env.model.listed(x), 1);
      expect_count("owner after U2", env.model.owner_of(x), -1);
    endtask

    task automatic txn_t4_ru();
      line_t  x = ln(6);
      line_t  y = ln(7);
      longint writes;

      // None, sharers, dirty owner
      cache(0).store(x);
      settle();
      expect_state(0, x, ST_M);
      cache(1).load(y);
      cache(2).load(y);
      settle();
      cache(3 % env.nagents).store(y);
      settle();
      expect_state(1, y, ST_I);
      expect_state(2, y, ST_I);
      writes = env.mem.writes_done;
      cache(1).store(x);
      settle();
      expect_state(0, x, ST_I);
      expect_state(1, x, ST_M);
      expect_count("memory writes for T4 with dirty data", env.mem.writes_done - writes, 0);
    endtask

    task automatic txn_t5_upgrade();
      line_t x = ln(8);
      cache(0).load(x);
      settle();
      cache(1).load(x);
      settle();
      cache(0).store(x);
      settle();
      expect_state(0, x, ST_M);
      expect_state(1, x, ST_I);

      // Owner in O
      cache(1).load(x);
      settle();
      expect_state(0, x, ST_O);
      cache(0).store(x);
      settle();
      expect_state(0, x, ST_M);
      expect_count("T5 transactions", env.model.kind_count[K_UPG], 2);
    endtask

    task automatic two_upgrades();
      line_t x = ln(9);
      cache(0).load(x);
      settle();
      cache(1).load(x);
      settle();
      cache(0).store(x);
      cache(1).store(x);
      settle();
      expect_count("T5 transactions", env.model.kind_count[K_UPG], 1);
      expect_count("T6 transactions", env.model.upgrades_as_unique, 1);
    endtask

    task automatic txn_t7_wb();
      line_t  x = ln(10);
      line_t  y = ln(11);
      line_t  z = ln(12);
      longint writes = env.mem.writes_done;

      // Writeback and CLEAN
      cache(0).store(x);
      settle();
      cache(0).evict(x);
      settle();
      expect_count("holders after T7", env.model.listed(x), 0);
      cache(0).store(y);
      settle();
      cache(0).clean(y);
      settle();
      expect_state(0, y, ST_E);
      expect_count("owner after CLEAN", env.model.owner_of(y), 0);

      // CLEAN after SnpShared (U3)
      cache(0).store(z);
      settle();
      cache(1).load(z);
      wait_cycles(1);
      cache(0).clean(z);
      settle();
      expect_state(0, z, ST_S);
      expect_count("owner after U3", env.model.owner_of(z), -1);
      expect_count("memory writes", env.mem.writes_done - writes, 3);
      expect_count("T7 transactions", env.model.kind_count[K_WB_KEEP], 3);
    endtask

    // Writeback crossing a ReadUnique
    task automatic txn_t8_wb_other();
      line_t  x = ln(13);
      longint writes;
      cache(0).store(x);
      settle();
      writes = env.mem.writes_done;
      cache(1).store(x);
      wait_cycles(2);
      cache(0).evict(x);
      settle();
      expect_state(1, x, ST_M);
      expect_count("T8 transactions", env.model.kind_count[K_WB_DROP], 1);
      expect_count("memory writes", env.mem.writes_done - writes, 0);
    endtask

    task automatic txn_t9_evict();
      line_t  x = ln(14);
      longint snoops;
      cache(0).load(x);
      cache(1).load(x);
      settle();
      cache(0).evict(x);
      settle();
      snoops = cache(0).snoops_seen;
      cache(2).store(x);
      settle();
      expect_count("snoops to the evicted cache", cache(0).snoops_seen - snoops, 0);

      // Unlisted EvictClean
      raw_req(3 % env.nagents, OP_EVC, 0, x);
      settle();
      expect_count("holders", env.model.listed(x), 1);
    endtask

    // Every way of one set listed, then one more line of the set. Clean lines
    // have two sharers each, so the victim takes two snoops.
    task automatic txn_binv(bit dirty);
      int set = 3;
      longint writes;
      longint snoops;
      line_t y = set_line(set, SF_WAYS);
      if (dirty) fill_set(set, 0, SF_WAYS, 0, 1);
      else begin
        for (int t = 0; t < SF_WAYS; t++) begin
          cache(0).load(set_line(set, t));
          cache(1).load(set_line(set, t));
        end
        settle();
      end
      writes = env.mem.writes_done;
      snoops = env.snoop_count;
      cache(2).load(y);
      settle();
      expect_count("back-invalidations", env.model.kind_count[K_BINV], 1);
      expect_count("back-invalidation snoops", env.snoop_count - snoops, dirty ? 1 : 2);
      expect_count("memory writes", env.mem.writes_done - writes, dirty ? 1 : 0);
      expect_count("lines listed in the set", listed_in_set(set), SF_WAYS);
    endtask

    function automatic int listed_in_set(int set);
      int n = 0;
      for (int t = 0; t <= 2 * SF_WAYS; t++) if (env.model.listed(set_line(set, t)) > 0) n++;
      return n;
    endfunction

    // ============================================================================
    // Review rows
    // ============================================================================
    // Victim line requested one cycle behind
    task automatic review_h1();
      int set = 5;
      line_t y;
      for (int round = 0; round < 2; round++) begin
        fill_set(set, round * 2 * SF_WAYS, SF_WAYS, 0, 1);
        y = set_line(set, round * 2 * SF_WAYS + SF_WAYS);
        cache(1).load(y);
        @(tick);
        for (int t = 0; t < SF_WAYS; t++) begin
          if (round == 0) cache(0).evict(set_line(set, round * 2 * SF_WAYS + t));
          else cache(1).load(set_line(set, round * 2 * SF_WAYS + t));
        end
        settle();
      end
      expect_at_least("back-invalidations", env.model.kind_count[K_BINV], 2);
    endtask

    // EvictClean then ReadShared behind a busy line
    task automatic review_h2();
      line_t x = ln(20);
      line_t y = ln(21);
      cache(0).load(x);
      cache(1).load(x);
      settle();
      cache(2).set_ack_delay(100, 100);
      cache(2).load(x);
      wait_cycles(20);
      cache(0).evict(x);
      cache(0).load(x);
      settle(2000);
      expect_state(0, x, ST_S);

      // Older request with a tracker
      cache(0).store(y);
      settle();
      cache(2).load(y);
      wait_cycles(20);
      cache(0).evict(y);
      wait_cycles(1);
      cache(3).load(y);
      settle(2000);
      expect_state(3, y, ST_S);
    endtask

    task automatic review_h4();
      line_t x = ln(22);
      line_t z = ln(23);
      cache(0).load(x);
      cache(1).load(x);
      settle();
      env.mem.read_errors[x] = 1;
      cache(2).expect_errors();
      cache(2).load(x);
      settle();
      expect_state(2, x, ST_I);
      expect_count("holders after the read error", env.model.listed(x), 2);
      cache(3 % env.nagents).store(x);
      settle();
      expect_state(0, x, ST_I);
      expect_state(1, x, ST_I);

      // ReadUnique with a read error
      env.mem.read_errors[z] = 1;
      cache(2).store(z);
      settle();
      expect_state(2, z, ST_I);
      cache(0).store(z);
      settle();
      expect_state(0, z, ST_M);
      expect_count("BAD_STATE answers", cache(2).seen("BAD_STATE"), 2);
    endtask

    // Stray answers on an open line, before its grant and inside its fill window
    task automatic review_h5();
      line_t x = ln(24);
      int hid;
      int txn;
      cache(0).load(x);
      settle();
      cache(1).set_ack_delay(60, 60);
      cache(0).set_snoop_delay(20, 20);
      cache(1).store(x);
      wait_snooped(x, hid);
      txn = cache(1).mshr_of(x);
      raw_rsp(0, CRSP_COMPACK, txn, x, ST_I, 0);
      raw_rsp(2, CRSP_SNPRESP, hid, x, ST_I, 0);
      raw_beat(0, CDAT_WB, 32, x, ST_M, 0);
      while (cache(1).ack_cycle(x) < 0) @(tick);
      raw_rsp(0, CRSP_COMPACK, txn, x, ST_I, 0);
      wait_cycles(5);
      cache(2).load(x);
      settle();
      expect_count("snoops inside the fill window", cache(1).seen("FILL_WINDOW"), 0);
      expect_state(1, x, ST_O);
      expect_state(2, x, ST_S);
    endtask

    // Unservable requests
    task automatic unservable(bit slices, bit sources);
      line_t x = ln(30);
      line_t b = bad_line(30);
      int outsider = env.nagents - 1;
      if (slices && SLICE_BITS > 0) begin
        cache(0).expect_errors();
        cache(0).load(b);
        settle();
        cache(0).force_line(b, ST_S);
        cache(0).store(b);
        settle();
        cache(0).force_line(b, ST_M);
        cache(0).evict(b);
        raw_req(0, OP_EVC, 0, b);
        settle();
        cache(0).load(x);
        settle();
        expect_state(0, x, ST_E);
        expect_count("BAD_STATE answers", cache(0).seen("BAD_STATE"), 2);
        cache(0).force_line(b, ST_I);
      end
      if (sources && outsider >= NCACHES) begin
        cache(outsider).expect_errors();
        cache(outsider).load(x);
        settle();
        cache(outsider).force_line(x, ST_M);
        cache(outsider).evict(x);
        settle();
        cache(1).store(x);
        settle();
        expect_state(1, x, ST_M);
        expect_count("BAD_STATE answers from outside", cache(outsider).seen("BAD_STATE"), 1);
      end
    endtask

    task automatic review_h7();
      line_t x = ln(31);
      cache(0).load(x);
      settle();
      cache(1).load(x);
      settle();
      cache(0).store(x);
      settle();
      expect_count("T5 transactions", env.model.kind_count[K_UPG], 1);
      $display("UpgradeGrant after E, ReadShared, Upgrade: checked E by the model");
    endtask

    // One set, back to back
    task automatic review_h8();
      int n = NCACHES < 8 ? NCACHES : 8;
      for (int c = 0; c < n; c++) cache(c).load(set_line(6, c));
      settle();
      for (int c = 0; c < n; c++) cache((c + 1) % n).store(set_line(6, c));
      settle();
      request_rate(0);
    endtask

    // Slow sharer
    task automatic review_h11();
      line_t x = ln(40);
      int n = NCACHES - 1 < 4 ? NCACHES - 1 : 4;
      env.quiet_links();
      for (int c = 0; c < n; c++) cache(c).load(x);
      settle();
      cache(0).set_snoop_delay(60, 60);
      env.model.grant_latency_max = 0;
      cache(n).store(x);
      settle();
      $display("grant latency after the slow sharer's SnpResp: %0d cycles",
               env.model.grant_latency_last);
      expect_at_most("grant latency", env.model.grant_latency_max, 3);
    endtask

    // Full request buffer
    task automatic review_h12();
      line_t x = ln(41);
      cache(0).set_ack_delay(200, 200);
      cache(0).load(x);
      wait_cycles(10);
      for (int c = 1; c < env.nagents && c <= 20; c++) cache(c).load(x);
      for (int c = 1; c < env.nagents && c <= 20; c++) cache(c).load(ln(42 + c));
      settle(5000);
      $display("request credits: peak %0d, at rest %0d, REQ_DEPTH %0d",
               env.mesh.credits_peak[L_REQ], env.mesh.credits[L_REQ], REQ_DEPTH);
      expect_count("request credit peak", env.mesh.credits_peak[L_REQ], REQ_DEPTH);
      expect_at_most("response credit peak", env.mesh.credits_peak[L_CRSP], 15);
      expect_at_most("data credit peak", env.mesh.credits_peak[L_CDAT], 15);
    endtask

    // ============================================================================
    // Reservation
    // ============================================================================
    // A waiting request must send its first message within HOLD_BOUND cycles of
    // the CompAck that frees what it needs. That is two cycles to the free
    // broadcast, the pipeline model's HOLD_LIMIT of 16 to its H3, and three
    // from H3 to its first snoop.
    localparam int HOLD_BOUND = 21;
    localparam int ROUND_CYCLES = 40;
    localparam int RELEASE_AT = 8;

    contest_req pending[$];
    contest_req held[$];
    contest_req holder;
    longint released_at;
    int allowance;
    longint contest_index;
    int served_in_order;
    int worst_wait;

    // Load whose CompAck is held until its release
    function automatic void contest_send(int node, line_t line);
      contest_req r = new();
      if (cache(node).st(line) != ST_I) return;
      r.line = line;
      r.node = node;
      cache(node).hold_ack(line);
      cache(node).load(line);
      pending.push_back(r);
    endfunction

    function automatic bit line_busy(line_t line);
      line_rec l;
      if (!env.model.lines.exists(line)) return 0;
      l = env.model.lines[line];
      return (l.active != null && !l.active.ended) || (l.binv != null && !l.binv.ended);
    endfunction

    // Oldest waiting request that is free to allocate
    function automatic contest_req oldest_pending();
      contest_req best;
      foreach (pending[i]) begin
        if (pending[i].req == null || line_busy(pending[i].line)) continue;
        if (best == null || pending[i].req.arrival < best.req.arrival) best = pending[i];
      end
      return best;
    endfunction

    // Allocation order, once per cycle
    function automatic void contest_watch();
      line_rec l;
      foreach (pending[i])
      if (pending[i].req == null && env.model.lines.exists(pending[i].line)) begin
        l = env.model.lines[pending[i].line];
        foreach (l.fifo[j]) if (l.fifo[j].src == pending[i].node) pending[i].req = l.fifo[j];
      end

      for (int i = 0; i < pending.size();) begin
        contest_req p = pending[i];
        ref_txn t = p.req == null ? null : env.model.lines[p.line].active;
        if (t == null || t.req != p.req) begin
          i++;
          continue;
        end
        if (allowance == 0)
          fail($sformatf("cache %0d line %0h allocated while nothing it needs was free", p.node,
                         p.line));
        else if (holder != null && p != holder && p.req.arrival > holder.req.arrival)
          fail($sformatf("cache %0d line %0h, arrived in cycle %0d, allocated while cache %0d line %0h, arrived in cycle %0d, held the reservation",
                         p.node, p.line, p.req.arrival, holder.node, holder.line,
                         holder.req.arrival));
        if (allowance > 0) allowance--;
        if (p == holder) begin
          served_in_order++;
          if (cycle - released_at > worst_wait) worst_wait = int'(cycle - released_at);
          holder = null;
        end
        held.push_back(p);
        pending.delete(i);
      end

      if (holder != null && cycle - released_at > HOLD_BOUND) begin
        fail($sformatf("cache %0d line %0h still waits %0d cycles after the CompAck that freed what it needs",
                       holder.node, holder.line, HOLD_BOUND));
        holder = null;
      end
    endfunction

    // One resource freed per round, by the oldest held CompAck
    function automatic void release_contest();
      contest_req h = held.pop_front();
      holder = oldest_pending();
      released_at = cycle;
      allowance = 1;
      cache(h.node).release_ack(h.line);
    endfunction

    function automatic line_t next_contest_line(bit one_set, int set);
      contest_index++;
      return one_set ? set_line(set, 300 + int'(contest_index)) : ln(20000 + contest_index);
    endfunction

    // Every tracker, or every way of one set, held by a transaction whose
    // CompAck is held back. Then rounds of one release each, with younger
    // requests arriving from four cycles before the CompAck to three after.
    task automatic contest(string name, bit one_set, int set, int rounds);
      int n = NCACHES < 8 ? NCACHES : 8;
      int fill = one_set ? SF_WAYS : TRACKERS;
      int pool = REQ_DEPTH - 2 < 3 ? REQ_DEPTH - 2 : 3;
      longint start;

      pending.delete();
      held.delete();
      holder = null;
      served_in_order = 0;
      worst_wait = 0;

      // Fill
      allowance = fill;
      for (int j = 0; j < fill; j++) begin
        contest_send(j % n, one_set ? set_line(set, 200 + j) : ln(10000 + j));
        @(tick);
        contest_watch();
      end
      start = cycle;
      while (pending.size() > 0 && cycle - start < 2000) begin
        @(tick);
        contest_watch();
      end
      expect_count($sformatf("%s: transactions of the fill", name), held.size(), fill);
      allowance = 0;

      // Requests that lose
      for (int j = 0; j < pool; j++) begin
        contest_send(j % n, next_contest_line(one_set, set));
        repeat (6) begin
          @(tick);
          contest_watch();
        end
      end
      repeat (20) begin
        @(tick);
        contest_watch();
      end

      for (int k = 0; k < rounds; k++) begin
        int offset = k % 8 - 4;
        for (int t = 0; t < ROUND_CYCLES; t++) begin
          @(tick);
          contest_watch();

          // Younger hit on the line about to be freed
          if (one_set && t == 0 && k % 2 == 0 && pending.size() + 2 < REQ_DEPTH)
            contest_send((held[0].node + 1) % n, held[0].line);

          // Younger request arriving around the CompAck
          if (t == RELEASE_AT + offset && pending.size() + 1 < REQ_DEPTH)
            contest_send((k + 1) % n, next_contest_line(one_set, set));

          if (t == RELEASE_AT) begin
            if (pending.size() == 0) fail($sformatf("%s round %0d: no request waits", name, k));
            release_contest();
          end
        end
      end

      // Drain
      foreach (held[i]) cache(held[i].node).release_ack(held[i].line);
      foreach (pending[i]) cache(pending[i].node).release_ack(pending[i].line);
      holder = null;
      settle(20000);
      $display("%s: %0d rounds, %0d served oldest first, worst %0d cycles from CompAck to first message",
               name, rounds, served_in_order, worst_wait);
      expect_count($sformatf("%s: rounds served oldest first", name), served_in_order, rounds);
    endtask

    task automatic review_h3();
      env.quiet_links();
      contest("trackers", 0, 0, 24);
      contest("ways", 1, 40, 24);
    endtask

    // ============================================================================
    // The L2's directed cases, home side
    // ============================================================================
    task automatic hn_snoop_victim_m();
      line_t  x = ln(50);
      line_t  y = ln(51);
      longint writes;

      // SnpInv to the victim buffer
      cache(0).store(x);
      settle();
      cache(0).set_snoop_delay(0, 0);
      cache(1).store(x);
      wait_cycles(1);
      cache(0).evict(x);
      settle();
      expect_state(1, x, ST_M);
      expect_count("T8 after the crossing", env.model.kind_count[K_WB_DROP], 1);
      expect_count("SnpInv answered from the victim buffer", cache(0).victim_snoops, 1);

      // Back-invalidation meets the victim buffer
      fill_set(7, 0, SF_WAYS, 0, 1);
      writes = env.mem.writes_done;
      cache(1).load(set_line(7, SF_WAYS));
      @(tick);
      for (int t = 0; t < SF_WAYS; t++) cache(0).evict(set_line(7, t));
      settle();
      expect_count("memory writes", env.mem.writes_done - writes, SF_WAYS);
      expect_count("back-invalidations", env.model.kind_count[K_BINV], 1);
      expect_count("back-invalidation answered from the victim buffer", cache(0).victim_snoops, 2);
    endtask

    task automatic hn_snoop_fill_window();
      line_t  x = ln(52);
      longint acked;
      cache(0).set_ack_delay(50, 50);
      cache(0).load(x);
      wait_cycles(12);
      cache(1).store(x);
      settle();
      expect_count("snoops inside the fill window", cache(0).seen("FILL_WINDOW"), 0);
      expect_count("snoops to the reader after its CompAck", cache(0).snoops_seen, 1);
      expect_state(0, x, ST_I);
      expect_state(1, x, ST_M);
    endtask

    task automatic hn_store_merge();
      line_t x = ln(53);
      cache(1).load(x);
      settle();
      cache(0).load(x);
      cache(0).store(x);
      settle();
      expect_state(0, x, ST_M);
      expect_state(1, x, ST_I);
      expect_count("T5 transactions", env.model.kind_count[K_UPG], 1);
    endtask

    // ============================================================================
    // Errors
    // ============================================================================
    task automatic err_compack_repeat();
      line_t x = ln(60);
      cache(0).load(x);
      settle();
      cache(1).set_ack_delay(40, 40);
      cache(1).store(x);
      wait_cycles(20);
      raw_rsp(0, CRSP_COMPACK, 0, x, ST_I, 0);
      wait_cycles(5);
      cache(2).load(x);
      settle();
      expect_count("snoops inside the fill window", cache(1).seen("FILL_WINDOW"), 0);
    endtask

    task automatic err_wb_beat_stray();
      line_t x = ln(61);
      cache(1).set_ack_delay(40, 40);
      cache(1).store(x);
      wait_cycles(6);
      raw_beat(0, CDAT_WB, 32, x, ST_M, 0);
      raw_beat(0, CDAT_WB, 32, x, ST_M, 1);
      settle();
      expect_state(1, x, ST_M);
    endtask

    task automatic err_snpresp_unsnooped();
      line_t x = ln(62);
      int hid;
      cache(0).load(x);
      settle();
      cache(0).set_snoop_delay(30, 30);
      cache(1).load(x);
      wait_snooped(x, hid);
      raw_rsp(2, CRSP_SNPRESP, hid, x, ST_I, 0);
      settle();
      expect_state(1, x, ST_S);
    endtask

    task automatic err_bad_op();
      line_t x = ln(63);
      raw_req(0, 5, 1, x);
      raw_req(0, 7, 2, x);
      settle();
      cache(0).load(x);
      settle();
      expect_state(0, x, ST_E);
    endtask

    // Request, response and beat before any credit, one cycle apart
    task automatic err_no_credit();
      line_t x = ln(64);
      reset_home(4);
      raw_req(0, OP_RS, 3, x, 1);
      @(tick);
      raw_rsp(1, CRSP_COMPACK, 3, x, ST_I, 0, 1);
      @(tick);
      raw_beat(1, CDAT_WB, 3, x, ST_M, 0, 1);
      wait_ready();
      settle();
      cache(0).load(x);
      settle();
      expect_state(0, x, ST_E);
    endtask

    task automatic err_credit_overflow();
      line_t x = ln(65);
      while (env.mesh.to_return[0] > 0) @(tick);
      wait_cycles(2);
      env.mesh.extra_credit[0] = 1;
      env.model.expect_error(ERR_CRD_OVF, 0, 0);
      wait_cycles(4);
      env.mesh.held[0]--;
      cache(0).load(x);
      settle();
      cache(1).store(x);
      settle();
      expect_state(1, x, ST_M);
    endtask

    task automatic err_mem_read();
      line_t x = ln(66);
      env.mem.read_errors[x] = 1;
      cache(0).expect_errors();
      cache(0).load(x);
      settle();
      expect_state(0, x, ST_I);
      cache(0).load(x);
      settle();
      expect_state(0, x, ST_E);
      expect_count("BAD_STATE answers", cache(0).seen("BAD_STATE"), 1);
    endtask

    task automatic err_mem_write();
      line_t x = ln(67);
      cache(0).store(x);
      settle();
      env.mem.write_errors[x] = 1;
      cache(0).evict(x);
      settle();
      check_memory = 0;
    endtask

    // ============================================================================
    // Registers
    // ============================================================================
    task automatic regs_reset();
      bit [31:0] value;
      bit slverr;
      longint start;
      int log2_entries = $clog2(SF_ENTRIES);
      reset_home(4);
      start = cycle;
      apb_read(REG_ID, value, slverr);
      expect_count("ID", value, 32'h4A480100);
      apb_read(12'h004, value, slverr);
      expect_count("CONFIG.NCACHES", value[6:0], NCACHES % 128);
      expect_count("CONFIG.TRACKERS", value[13:7], TRACKERS % 128);
      expect_count("CONFIG.BINV", value[18:14], BINV);
      expect_count("CONFIG.REQ_DEPTH", value[22:19], REQ_DEPTH);
      expect_count("CONFIG.LOG2_SF_ENTRIES", value[26:23], log2_entries);
      expect_count("CONFIG.LOG2_SF_WAYS", value[29:27], $clog2(SF_WAYS));
      apb_read(12'h008, value, slverr);
      expect_count("CONFIG1.PADDR_WIDTH", value[5:0], PADDR_WIDTH);
      expect_count("CONFIG1.NODE_ID", value[14:8], NODE_ID);
      expect_count("CONFIG1.SLICE_BITS", value[18:16], SLICE_BITS);
      expect_count("CONFIG1.SLICE", value[29:24], slice_value);
      do begin
        apb_read(REG_STATUS, value, slverr);
      end while (!value[0] && cycle - start < SF_SETS / 4 + 40);
      $display("STATUS.READY read 1 %0d cycles after reset", cycle - start);
      expect_at_most("cycles to READY", cycle - start, SF_SETS / 4 + 8 + 4);
      settle();
      wait_cycles(4);
      apb_read(REG_STATUS, value, slverr);
      expect_count("STATUS.IDLE", value[1], 1);
      apb_read(12'h024, value, slverr);
      expect_count("PSLVERR of an unlisted offset", slverr, 1);
      expect_count("read data of an unlisted offset", value, 0);
      apb_read(12'h002, value, slverr);
      expect_count("PSLVERR of an unaligned offset", slverr, 1);
      apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      apb_read(REG_IRQ_ENABLE, value, slverr);
      expect_count("IRQ_ENABLE", value, 32'h1FF);
      apb_write(REG_IRQ_ENABLE, 0);
    endtask

    // ============================================================================
    // Random traffic
    // ============================================================================
    // Few lines in few sets, so that back-invalidations and crossings are common
    task automatic random_setup(int sets, int lines_per_set, int active, int capacity);
      line_t pool[$];
      for (int s = 0; s < sets; s++)
        for (int t = 0; t < lines_per_set; t++) pool.push_back(set_line(s * 5 % SF_SETS, t));
      for (int c = 0; c < active; c++) begin
        cache(c).start_random(pool, 10 + int'($urandom_range(30)));
        cache(c).set_capacity(capacity);
        cache(c).set_ack_delay(0, 8);
        cache(c).set_snoop_delay(0, 6);
      end
    endtask

    task automatic random_stop();
      foreach (env.agents[c]) env.agents[c].random_on = 0;
    endtask

    task automatic random_run(longint cycles, bit with_reset);
      longint start = cycle;
      longint next_reset = cycle + 2000 + $urandom_range(2000);
      int active = env.nagents - 1 < 8 ? env.nagents - 1 : 8;
      if (active < 2) active = 2;
      env.backpressure(20, 6);
      env.model.age_limit = 6000;
      random_setup(3, SF_WAYS + 2, active, 4);
      while (cycle - start < cycles) begin
        wait_cycles(64);
        env.model.age_check();
        if (with_reset && cycle > next_reset) begin
          reset_home(3);
          random_setup(3, SF_WAYS + 2, active, 4);

          // Access in the first cycle after reset
          cache(0).load(set_line(0, 0));
          next_reset = cycle + 2000 + $urandom_range(3000);
          resets++;
        end
      end
      random_stop();
      settle(50000);
      $display("random: %0d requests, oldest request age %0d cycles, %0d resets", env.req_in_count,
               env.model.oldest_age, resets);
      print_kinds();
      expect_at_least("transactions", env.model.txns_done, cycles / 40);
    endtask

    // ============================================================================
    // Outputs in reset
    // ============================================================================
    // The testbench top samples every valid, ready and credit output,
    // s_apb_pready and irq in each cycle of each reset, the first one and
    // power-up included. The home is reset at many points of random traffic.
    localparam int RESET_AT_WALK   = 0;  // during the snoop filter walk, or right after reset
    localparam int RESET_AT_CREDIT = 1;  // while the inbound credits are returned
    localparam int RESET_AT_BUSY   = 2;  // under traffic
    localparam int RESET_AT_MEMORY = 3;  // with a memory burst open
    localparam int RESET_AT_IRQ    = 4;  // with irq high

    bit reset_poll_on;
    int reset_polls_open;

    function automatic string reset_phase_name(int phase);
      case (phase)
        RESET_AT_WALK:   return "walk";
        RESET_AT_CREDIT: return "credit return";
        RESET_AT_BUSY:   return "busy";
        RESET_AT_MEMORY: return "memory";
        default:         return "irq";
      endcase
    endfunction

    // STATUS reads back to back, so that s_apb_pready is often high
    task automatic reset_poll();
      bit [31:0] value;
      bit slverr;
      reset_polls_open++;
      while (reset_poll_on) apb_read(REG_STATUS, value, slverr);
      reset_polls_open--;
    endtask

    task automatic reset_poll_start();
      reset_poll_on = 1;
      fork
        reset_poll();
      join_none
    endtask

    task automatic reset_poll_stop();
      reset_poll_on = 0;
      while (reset_polls_open > 0) @(tick);
    endtask

    task automatic reset_outputs_low();
      int phases[$];
      int runs[5];
      int active = env.nagents - 1 < 8 ? env.nagents - 1 : 8;
      longint cycles_at_start = env.reset_cycles;
      int firsts_at_start = env.reset_firsts;
      longint reset_cycles = 0;
      int irq_resets = 0;
      int bursts_sum = 0;
      int bursts_max = 0;
      int open_sum = 0;
      bit back_to_back = 0;

      // READY rises at most SF_SETS / 4 + 8 cycles after reset, and the
      // inbound credits follow one per cycle
      int walk = SF_SETS / 4 + 8 + REQ_DEPTH;
      if (active < 2) active = 2;
      env.backpressure(20, 6);
      env.model.age_limit = 6000;
      random_setup(3, SF_WAYS + 2, active, 4);
      reset_poll_start();

      // Phases: traffic first, then each phase three times in random order
      for (int k = 0; k < 3; k++) for (int p = 0; p < 5; p++) phases.push_back(p);
      phases.shuffle();
      phases.push_front(RESET_AT_BUSY);

      // Resets last 1 to 6 cycles
      foreach (phases[r]) begin
        int len = 1 + int'($urandom_range(5));
        int wait_for = 0;
        int bursts;
        int open;
        case (phases[r])
          RESET_AT_WALK: begin
            // The first one comes in the first cycle after the last reset
            wait_for = back_to_back ? 1 + int'($urandom_range(SF_SETS / 4 - 2)) : 0;
            back_to_back = 1;
            wait_cycles(wait_for);
          end
          RESET_AT_CREDIT: begin
            int extra = int'($urandom_range(REQ_DEPTH - 1));
            while (env.mesh.credits[L_REQ] == 0 && wait_for < SF_SETS / 4 + 40) begin
              @(tick);
              wait_for++;
            end
            if (env.mesh.credits[L_REQ] == 0) fail("reset_outputs_low: no request credit after reset");
            wait_cycles(extra);
            wait_for += extra;
          end
          RESET_AT_BUSY: begin
            wait_for = walk + 300 + int'($urandom_range(1200));
            wait_cycles(wait_for);
          end
          RESET_AT_MEMORY: begin
            wait_cycles(walk + 100);
            while (env.mem.idle() && wait_for < 5000) begin
              @(tick);
              wait_for++;
            end
            if (env.mem.idle()) fail("reset_outputs_low: no memory burst under traffic");
          end
          default: begin
            // A request with a reserved opcode makes BAD_OP
            reset_poll_stop();
            apb_write(REG_IRQ_ENABLE, 32'h1FF);
            raw_req(0, 5, 1, ln(7000 + r));
            while (!env.irq && wait_for < SF_SETS / 4 + 200) begin
              @(tick);
              wait_for++;
            end
            if (!env.irq) fail("reset_outputs_low: no irq after BAD_OP");
            wait_cycles(int'($urandom_range(4)));
            irq_resets++;
          end
        endcase

        bursts = env.mem.reads.size() + env.mem.writes.size();
        bursts_sum += bursts;
        if (bursts > bursts_max) bursts_max = bursts;
        open = 0;
        foreach (env.agents[i]) open += env.agents[i].cmds.size();
        open_sum += open;
        reset_home(len);
        resets++;
        reset_cycles += len;
        runs[phases[r]]++;
        $display("reset_outputs_low round %0d: %s phase after %0d cycles, %0d-cycle reset at %0d, %0d memory bursts and %0d cache commands open",
                 r, reset_phase_name(phases[r]), wait_for, len, cycle - len, bursts, open);
        if (phases[r] == RESET_AT_IRQ) reset_poll_start();
        random_setup(3, SF_WAYS + 2, active, 4);
      end

      random_stop();
      reset_poll_stop();
      wait_cycles(walk);
      settle(50000);

      // Figures
      $display("reset_outputs_low: %0d resets, %0d reset cycles checked, %0d of them first",
               resets, env.reset_cycles, env.reset_firsts);
      for (int p = 0; p < 5; p++)
        $display("reset_outputs_low: %0d resets in the %s phase", runs[p], reset_phase_name(p));
      foreach (env.reset_before[name])
        $display("reset_outputs_low: %0d resets found %s high in the cycle before", env.reset_before[name],
                 name);
      $display("reset_outputs_low: %0d memory bursts open at the resets, at most %0d, %0d cache commands open, %0d requests served",
               bursts_sum, bursts_max, open_sum, env.req_in_count);

      // Checks
      expect_at_least("resets", resets, 12);
      if (cycles_at_start == 0 || firsts_at_start != 1) fail("power-up reset not sampled");
      expect_count("first reset cycles sampled", env.reset_firsts - firsts_at_start, phases.size());
      expect_count("reset cycles sampled", env.reset_cycles - cycles_at_start, reset_cycles);
      expect_at_least("resets with irq high the cycle before",
                      env.reset_before.exists("irq") ? env.reset_before["irq"] : 0, irq_resets);
      foreach (env.reset_log[i]) fail($sformatf("output not low in reset: %s", env.reset_log[i]));
      expect_count("outputs seen not low in reset", env.reset_faults, 0);
    endtask

    // ============================================================================
    // Budgets
    // ============================================================================
    // Request rate
    task automatic request_rate(bit strict);
      int n = TRACKERS;
      int callers = env.nagents - 1 < 4 ? env.nagents - 1 : 4;
      longint ar0 = env.ar_count;
      longint start = cycle;
      longint first;
      longint last;
      env.quiet_links();
      env.mem.latency_min = 200;
      env.mem.latency_max = 200;
      if (callers < 1) callers = 1;
      for (int i = 0; i < n; i++) cache(i % callers).load(ln(1_000_000 + i));
      while (env.ar_count - ar0 < n && cycle - start < 5000) begin
        @(tick);
        if (env.ar_count - ar0 == 1) first = env.last_ar_cycle;
      end
      if (env.ar_count - ar0 < n)
        fail($sformatf("%0d of %0d ARs in 5000 cycles", env.ar_count - ar0, n));
      last = env.last_ar_cycle;
      $display("request rate: %0d ARs in %0d cycles, longest back-to-back run %0d", n,
               last - first + 1, env.ar_run_max);
      if (strict) expect_count("cycles for TRACKERS back-to-back ARs", last - first + 1, n);
      env.mem.latency_min = 4;
      env.mem.latency_max = 12;
      settle();
    endtask

    task automatic budget_ar_latency();
      env.quiet_links();
      env.model.ar_latency_max = 0;
      for (int i = 0; i < 8; i++) begin
        cache(i % 2).load(ln(2000 + i));
        settle();
        $display("AR latency of an idle ReadShared: %0d cycles", env.model.ar_latency_last);
      end
      expect_count("idle reads measured", env.model.ar_latency_count, 8);
      expect_at_most("AR latency", env.model.ar_latency_max, 6);
    endtask

    task automatic budget_grant_latency();
      line_t x = ln(2100);
      line_t y = ln(2101);
      line_t z = ln(2102);
      env.quiet_links();
      env.model.grant_latency_max = 0;
      cache(0).load(x);
      settle();
      $display("grant latency, memory data: %0d", env.model.grant_latency_last);
      cache(1).store(y);
      settle();
      cache(2).load(y);
      settle();
      $display("grant latency, snoop data: %0d", env.model.grant_latency_last);
      cache(1).load(z);
      cache(2).load(z);
      settle();
      cache(2).set_snoop_delay(30, 30);
      cache(3 % env.nagents).store(z);
      settle();
      $display("grant latency, last SnpResp after the memory data: %0d",
               env.model.grant_latency_last);
      $display("grant latency: %0d grants, maximum %0d cycles", env.model.grant_latency_count,
               env.model.grant_latency_max);
      expect_at_most("grant latency", env.model.grant_latency_max, 3);
    endtask

    task automatic budget_snoop_rate();
      line_t x = ln(2200);
      int n = env.nagents - 1;
      longint start;
      env.quiet_links();
      for (int c = 0; c < n - 1; c++) cache(c).load(x);
      settle(50000);
      env.snoop_run_max = 0;
      start = env.snoop_count;
      cache(n - 1).store(x);
      settle();
      $display("snoop rate, one ReadUnique: %0d snoops, longest run %0d cycles",
               env.snoop_count - start, env.snoop_run_max);
      expect_count("snoops", env.snoop_count - start, n - 1);
      expect_count("longest run of snoops", env.snoop_run_max, n - 1);

      // Eight trackers with snoops
      for (int l = 0; l < 8; l++)
        for (int c = 0; c < 8; c++) cache(8 * (l % 4) + c).load(ln(2300 + l));
      settle(50000);
      env.snoop_run_max = 0;
      start = env.snoop_count;
      for (int l = 0; l < 8; l++) cache(n - 1 - l).store(ln(2300 + l));
      settle();
      $display("snoop rate, eight ReadUniques: %0d snoops, longest run %0d cycles",
               env.snoop_count - start, env.snoop_run_max);
      expect_at_least("longest run of snoops", env.snoop_run_max, 48);
    endtask

    // Read bandwidth
    task automatic read_bandwidth(int reads_per_phase);
      longint next[4];
      longint beats0;
      longint cycle0;
      longint binv0;
      real rate[2];
      real binv_per_read;
      env.quiet_links();
      for (int l = 0; l < 3; l++) begin
        env.mesh.in_delay_min[l]  = 2;
        env.mesh.in_delay_max[l]  = 2;
        env.mesh.out_delay_min[l] = 1;
        env.mesh.out_delay_max[l] = 1;
      end
      env.mem.latency_min = 80;
      env.mem.latency_max = 80;
      for (int c = 0; c < 4; c++) begin
        cache(c).set_ack_delay(5, 5);
        cache(c).set_capacity(256);
        next[c] = 0;
      end
      for (int phase = 0; phase < 2; phase++) begin
        longint target = phase == 0 ? reads_per_phase : 2 * reads_per_phase + SF_ENTRIES / 4;
        longint window = phase == 0 ? reads_per_phase / 2 : reads_per_phase;
        bit measuring = 0;
        if (phase == 1) for (int c = 0; c < 4; c++) cache(c).set_capacity(1 << 20);
        while (1) begin
          @(tick);
          for (int c = 0; c < 4; c++)
            while (cache(c).queued() < 4 && next[c] < target) begin
              cache(c).load(ln(longint'(c) * 64'h10_0000 + 10000 + next[c]));
              next[c]++;
            end
          if (!measuring && next[0] >= target - window) begin
            measuring = 1;
            beats0 = env.grant_beats;
            cycle0 = cycle;
            binv0 = env.model.kind_count[K_BINV];
          end
          if (next[0] >= target && next[1] >= target && next[2] >= target && next[3] >= target)
            break;
        end
        rate[phase] = real'(env.grant_beats - beats0) * 32.0 / real'(cycle - cycle0);
        binv_per_read = real'(env.model.kind_count[K_BINV] - binv0) * 2.0 /
          real'(env.grant_beats - beats0 + 1);
        if (phase == 0) $write("read bandwidth before the snoop filter fills: ");
        else $write("read bandwidth with the snoop filter full: ");
        $display("%0.2f bytes per cycle over %0d cycles, %0.2f back-invalidations per read",
                 rate[phase], cycle - cycle0, binv_per_read);
        if (phase == 1)
          expect_at_least("back-invalidations per 100 reads", longint'(binv_per_read * 100), 95);
      end
      settle(50000);
      if (rate[0] < 18.0 || rate[1] < 18.0)
        fail($sformatf("read bandwidth %0.2f and %0.2f bytes per cycle, target 18", rate[0], rate[1]
             ));
    endtask

    // ============================================================================
    // Murphi counterexamples
    // ============================================================================
    // Arrival as the older request leaves or the tracker frees
    task automatic model_p1();
      line_t x;
      int k;
      env.quiet_links();
      for (k = 0; k <= 6; k++) begin
        x = ln(3000 + k);
        cache(0).load(x);
        settle();
        cache(0).evict(x);
        wait_cycles(k);
        cache(1).load(x);
        settle(2000);
        if (cache(1).st(x) == ST_I) fail($sformatf("cache 1 was not granted line %0h", x));
      end
      for (k = 0; k <= 6; k++) begin
        x = ln(3100 + k);
        cache(0).load(x);
        wait_cycles(k);
        cache(1).load(x);
        settle(2000);
        expect_state(1, x, ST_S);
      end

      // Arrival around the tracker's free
      cache(0).set_ack_delay(20, 20);
      for (k = 0; k <= 4; k++) begin
        longint ack_at;
        x = ln(3200 + k);
        cache(0).load(x);
        do begin
          @(tick);
          ack_at = cache(0).ack_cycle(x);
        end while (ack_at < 0);
        while (cycle < ack_at + k) @(tick);
        cache(1).load(x);
        settle(2000);
        expect_state(1, x, ST_S);
      end
    endtask

    // A request for a victim line at H3 in the cycle its back-invalidation
    // frees. Every other way of the set is held by a long transaction, so the
    // victim is known.
    task automatic model_p2();
      env.quiet_links();
      for (int delay = 0; delay <= 8; delay++) begin
        int set = 16 + delay;
        line_t v = set_line(set, 0);
        line_t w = set_line(set, SF_WAYS);
        longint writes;
        for (int t = 0; t < SF_WAYS; t++)
        if (delay % 2 == 1) cache(2).store(set_line(set, t));
        else cache(2).load(set_line(set, t));
        settle();
        cache(3).set_ack_delay(150, 150);
        for (int t = 1; t < SF_WAYS; t++) cache(3).load(set_line(set, t));
        wait_cycles(30);
        cache(2).set_snoop_delay(delay, delay);
        writes = env.mem.writes_done;
        cache(0).load(w);
        wait_cycles(4);
        cache(1).load(v);
        settle(3000);
        expect_state(1, v, ST_E);
        expect_at_least("back-invalidations so far", env.model.kind_count[K_BINV], delay + 1);
        if (delay % 2 == 1) expect_count("memory writes", env.mem.writes_done - writes, 1);
      end
    endtask

    // Reservation under younger hits
    task automatic model_p3();
      int set = 2;
      line_t x = set_line(set, SF_WAYS);
      line_t y = set_line(set, 0);
      env.model.age_limit = 3000;
      for (int t = 0; t < SF_WAYS; t++) cache(0).load(set_line(set, t));
      settle();
      cache(1).set_ack_delay(100, 100);
      for (int t = 0; t < TRACKERS; t++) cache(1).load(ln(5000 + t));
      wait_cycles(20);
      cache(1).load(x);
      cache(1).store(y);
      for (int round = 0; round < 20; round++) begin
        for (int t = 1; t < SF_WAYS; t++) cache(1).load(set_line(set, t));
        wait_cycles(10);
        env.model.age_check();
        for (int t = 1; t < SF_WAYS; t++) cache(1).evict(set_line(set, t));
      end
      settle(5000);
      env.model.age_check();
      expect_state(1, y, ST_M);
      $display("reservation: oldest request age %0d cycles", env.model.oldest_age);
    endtask

    // Writeback of a line whose way no other tracker holds, with its data held
    // back, while a request to its set needs a way
    task automatic model_p4();
      int set = 9;
      line_t y = set_line(set, 0);
      line_t x = set_line(set, SF_WAYS);
      env.quiet_links();
      cache(0).store(y);
      for (int t = 1; t < SF_WAYS; t++) cache(1).load(set_line(set, t));
      settle();
      cache(0).set_ack_delay(200, 200);
      for (int t = 1; t < SF_WAYS; t++) cache(0).load(set_line(set, t));
      wait_cycles(30);
      cache(0).set_writeback_hold(100);
      cache(0).evict(y);
      wait_cycles(20);
      cache(1).load(x);
      settle(3000);
      expect_state(1, x, ST_E);
      expect_count("T7 transactions", env.model.kind_count[K_WB_KEEP], 1);
    endtask

    // ============================================================================
    // Dispatcher
    // ============================================================================
    task automatic run_test(string name);
      if (name != "regs_reset" && name != "err_no_credit") wait_ready();
      case (name)
        "txn_t1_rs_alone": txn_t1_rs_alone();
        "txn_t2_rs_sharers": txn_t2_rs_sharers();
        "txn_t3_rs_owner": txn_t3_rs_owner();
        "txn_t3_owner_gone": txn_t3_owner_gone();
        "txn_t4_ru": txn_t4_ru();
        "txn_t5_upgrade": txn_t5_upgrade();
        "txn_t7_wb": txn_t7_wb();
        "txn_t8_wb_other": txn_t8_wb_other();
        "txn_t9_evict": txn_t9_evict();
        "txn_binv": txn_binv(0);
        "txn_binv_dirty": txn_binv(1);
        "review_h1": review_h1();
        "review_h2": review_h2();
        "review_h3": review_h3();
        "review_h4": review_h4();
        "review_h5": review_h5();
        "review_h6": unservable(1, 1);
        "review_h7": review_h7();
        "review_h8": review_h8();
        "review_h9": read_bandwidth(400);
        "review_h10": begin
          budget_ar_latency();
          budget_grant_latency();
        end
        "review_h11": review_h11();
        "review_h12": review_h12();
        "hn_two_upgrades": two_upgrades();
        "hn_snoop_victim_m": hn_snoop_victim_m();
        "hn_snoop_fill_window": hn_snoop_fill_window();
        "hn_store_merge": hn_store_merge();
        "err_compack_repeat": err_compack_repeat();
        "err_wb_beat_stray": err_wb_beat_stray();
        "err_snpresp_unsnooped": err_snpresp_unsnooped();
        "err_bad_slice": unservable(1, 0);
        "err_bad_src": unservable(0, 1);
        "err_bad_op": err_bad_op();
        "err_no_credit": err_no_credit();
        "err_credit_overflow": err_credit_overflow();
        "err_mem_read": err_mem_read();
        "err_mem_write": err_mem_write();
        "regs_reset": regs_reset();
        "rand_traffic": random_run(30000, 0);
        "rand_reset": random_run(30000, 1);
        "reset_outputs_low": reset_outputs_low();
        "budget_req_rate": request_rate(1);
        "budget_ar_latency": budget_ar_latency();
        "budget_grant_latency": budget_grant_latency();
        "budget_snoop_rate": budget_snoop_rate();
        "budget_read_bw": read_bandwidth(1000);
        "model_p1": model_p1();
        "model_p2": model_p2();
        "model_p3": model_p3();
        "model_p4": model_p4();
        default: fail($sformatf("no test named %s", name));
      endcase
    endtask

  endclass

endpackage
