// ============================================================================
// tests_pin.svh : requests racing the install of a crossed CLEAN
// ============================================================================

`define JL2_PIN_C0 jl2_tb_top.g_cache[0].g_on

// ============================================================================
// Port monitor of cache 0
// ============================================================================
line_t  pin_line;
longint pin_wback;  // WbAck of pin_line
longint pin_wb_last;  // second Writeback data beat of pin_line
int     pin_wb_beats;
longint pin_req_cycle                                          [$];  // requests of pin_line
int     pin_req_op                                             [$];

always @(posedge clk) begin
  if (rst_n) begin
    if (`JL2_PIN_C0.s_rsp_valid && `JL2_PIN_C0.s_rsp_op == `JL2_SRSP_WBACK &&
        line_t'(`JL2_PIN_C0.s_rsp_line) == pin_line)
      pin_wback = cycle;
    if (`JL2_PIN_C0.m_dat_valid && `JL2_PIN_C0.m_dat_kind == `JL2_MDAT_WB &&
        line_t'(`JL2_PIN_C0.m_dat_line) == pin_line) begin
      pin_wb_beats++;
      if (pin_wb_beats == 2) pin_wb_last = cycle;
    end
    if (`JL2_PIN_C0.m_req_valid && line_t'(`JL2_PIN_C0.m_req_line) == pin_line) begin
      pin_req_cycle.push_back(cycle);
      pin_req_op.push_back(int'(`JL2_PIN_C0.m_req_op));
    end
  end
end

// ============================================================================
// maint_pinned_install
// ============================================================================
// A SnpInv crosses a CLEAN whose Writeback waits at the home, so cache 0
// holds the line in I. The WbAck is then released, and a LOAD or STORE of
// cache 0 is issued from PIN_LEAD cycles before the WbAck reaches the cache
// to PIN_SWEEP - PIN_LEAD - 1 cycles after it, so that some requests are
// accepted in each of the cycles just before the CLEAN is answered. The new
// miss must leave only after the last Writeback data beat. The first round
// measures the delay from the release to the WbAck.
localparam int PIN_SWEEP = 24;
localparam int PIN_LEAD = 6;
localparam int PIN_WINDOW = 8;

task automatic t_maint_pinned_install();
  int before_okay [PIN_WINDOW + 1];
  int early;
  int wback_delay;
  if (NCACHES < 2) begin
    tb_error("maint_pinned_install needs two caches");
    return;
  end
  early = 0;
  wback_delay = 0;
  for (int k = 0; k < 2 * PIN_SWEEP; k++) begin
    bit store;
    int delay;
    longint released;
    line_t l;
    line_data_t d, want;
    beat_t b0, b1;
    int tc, t1, t2;
    core_result_t rc, r1, r2;
    bit [2:0] st;
    int waited;
    int gap;
    string what;
    store = k % 2 != 0;
    delay = (k < 2) ? 0 : k / 2 - PIN_LEAD - 1;
    what = $sformatf("maint_pinned_install %s %0d cycles from the WbAck", store ? "STORE" : "LOAD",
                     delay);
    l = line_at(1900 + k, 100 + k);
    d = {mt_beat_values(0), mt_beat_values(0)};
    store_line(0, l, d);
    wait_quiet();

    // CLEAN with its Writeback held, crossed by a store of cache 1
    pin_line = l;
    pin_wback = 0;
    pin_wb_last = 0;
    pin_wb_beats = 0;
    pin_req_cycle.delete();
    pin_req_op.delete();
    cfg.home_hold_wb = 1;
    nb_simple(0, `JL2_OP_CLEAN, addr_of(l), tc);
    wait_cycles(30);
    b1 = mt_beat_values(1);
    nb_store(1, addr_of(l, 1), b1, ALL_BYTES, t1);
    want = put_beat(d, 1, b1);
    wait_ticket(t1, r1);
    expect_ok(r1.status, {what, " other cache"});
    check(mt_state(0, l) == `JL2_ST_I, $sformatf(
          "%s: cache 0 holds the line as %s after the SnpInv", what, mt_state_str(0, l)));

    // Release the WbAck, and issue the request around its arrival
    cfg.home_hold_wb = 0;
    released = cycle;
    if (k < 2) begin
      waited = 0;
      while (pin_wback == 0 && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      check(pin_wback != 0, $sformatf("%s: no WbAck reached cache 0", what));
      wback_delay = int'(pin_wback - released);
    end else if (wback_delay + delay > 0) begin
      wait_cycles(wback_delay + delay);
    end
    b0 = mt_beat_values(0);
    if (store) begin
      nb_store(0, addr_of(l), b0, ALL_BYTES, t2);
      want = put_beat(want, 0, b0);
    end else begin
      nb_load(0, addr_of(l), 1, t2);
    end
    wait_ticket(tc, rc);
    wait_ticket(t2, r2);
    expect_ok(rc.status, {what, " CLEAN"});
    expect_ok(r2.status, {what, " request after the CLEAN"});
    if (!store) check_line(r2.data, want, {what, " load after the CLEAN"});
    mt_settle(l, what);

    // Cycles from the request's acceptance to the CLEAN's OKAY
    gap = int'(rc.last_cycle - r2.accept_cycle);
    if (gap >= 1 && gap <= PIN_WINDOW) before_okay[gap]++;
    if (gap >= 1) early++;

    // Writeback, then exactly one miss, after the last Writeback beat
    $display(
        "%s: WbAck at %0d, request accepted at %0d, Writeback data done at %0d, requests %p at %p, CLEAN OKAY %0d cycles after the request, final %s / %s",
        what, pin_wback, r2.accept_cycle, pin_wb_last, pin_req_op, pin_req_cycle, gap,
        mt_state_str(0, l), mt_state_str(1, l));
    check(pin_wback != 0, $sformatf("%s: no WbAck reached cache 0", what));
    check_eq(pin_req_cycle.size(), 2, {what, ": requests of cache 0"});
    if (pin_req_cycle.size() == 2) begin
      check_eq(pin_req_op[0], `JL2_REQ_WB, {what, ": first request"});
      check_eq(pin_req_op[1], store ? `JL2_REQ_RU : `JL2_REQ_RS, {what, ": second request"});
      check(pin_wb_last != 0 && pin_req_cycle[1] > pin_wb_last, $sformatf(
            "%s: request at %0d before the Writeback data was done at %0d",
            what,
            pin_req_cycle[1],
            pin_wb_last
            ));
    end
    check(mt_state(0, l) == (store ? `JL2_ST_M : `JL2_ST_S), $sformatf(
          "%s: cache 0 final %s", what, mt_state_str(0, l)));
    void'(mt_check_directory(l, what));

    // Memory as the model once cache 0 gives the line up
    inval(0, addr_of(l), st);
    expect_ok(st, {what, " final INVAL"});
    mt_settle(l, {what, " final INVAL"});
    check_line(mem_read(l), want, {what, ": memory after the final INVAL"});
    if (jl2_ref_pkg::jl2_ref_check_mem_line(longint'(l), mem_read(l), cycle) != 0)
      tb_error($sformatf("%s: memory is not the last write after the final INVAL", what));
  end
  pin_line = '0;

  // The sweep must place requests in every cycle of the window before the
  // CLEAN's OKAY, or the race was not exercised
  $display(
      "maint_pinned_install: %0d of %0d requests accepted before the CLEAN's OKAY, %p by cycles before it (1 to %0d)",
      early, 2 * PIN_SWEEP, before_okay, PIN_WINDOW);
  for (int g = 1; g <= PIN_WINDOW; g++)
    check(before_okay[g] > 0, $sformatf(
          "maint_pinned_install: no request accepted %0d cycles before the CLEAN's OKAY", g));
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, "maint_pinned_install: reference model errors");
endtask
`JL2_TEST(maint_pinned_install)

`undef JL2_PIN_C0
