// ============================================================================
// jl2_hn_env_pkg.sv : testbench environment stepped once per cycle
// ============================================================================
package jl2_hn_env_pkg;
  import jl2_hn_tb_pkg::*;
  import jl2_hn_ref_pkg::*;

  // Home inputs
  typedef struct {
    bit    req_valid;
    msg_t  req;
    bit    rsp_valid;
    msg_t  rsp;
    bit    dat_valid;
    msg_t  dat;
    bit    snp_crd;
    bit    rsp_crd;
    bit    dat_crd;
    bit    arready;
    bit    rvalid;
    int    rid;
    beat_t rdata;
    int    rresp;
    bit    rlast;
    bit    awready;
    bit    wready;
    bit    bvalid;
    int    bid;
    int    bresp;
  } drive_t;

  // Home outputs
  typedef struct {
    bit              req_crd;
    bit              rsp_crd;
    bit              dat_crd;
    bit              snp_valid;
    msg_t            snp;
    bit              rsp_valid;
    msg_t            rsp;
    bit              dat_valid;
    msg_t            dat;
    bit              arvalid;
    int              arid;
    longint unsigned araddr;
    int              arlen;
    int              arsize;
    int              arburst;
    bit              rready;
    bit              awvalid;
    int              awid;
    longint unsigned awaddr;
    int              awlen;
    int              awsize;
    int              awburst;
    bit              wvalid;
    beat_t           wdata;
    bit [31:0]       wstrb;
    bit              wlast;
    bit              bready;
  } sample_t;

  // Home outputs that must be low in reset, in the order of reset_output_name
  localparam int RESET_OUTPUTS = 13;

  function automatic string reset_output_name(int i);
    case (i)
      12:      return "s_req_crd";
      11:      return "s_rsp_crd";
      10:      return "s_dat_crd";
      9:       return "m_snp_valid";
      8:       return "m_rsp_valid";
      7:       return "m_dat_valid";
      6:       return "m_axi_arvalid";
      5:       return "m_axi_rready";
      4:       return "m_axi_awvalid";
      3:       return "m_axi_wvalid";
      2:       return "m_axi_bready";
      1:       return "s_apb_pready";
      default: return "irq";
    endcase
  endfunction

  class jl2_hn_env;
    int ncaches;
    int nagents;
    int slice_bits;
    int cfg_slice;
    int req_depth;

    jl2_hn_agent agents[$];
    jl2_hn_mesh mesh;
    jl2_hn_axi_mem mem;
    jl2_hn_ref model;

    drive_t drv;
    sample_t prev;
    bit rst_n;
    bit in_reset;

    // Register port and interrupt
    bit apb_psel;
    bit apb_penable;
    bit apb_pwrite;
    bit [11:0] apb_paddr;
    bit [31:0] apb_pwdata;
    bit [31:0] apb_prdata;
    bit apb_pready;
    bit apb_pslverr;
    bit irq;

    // Figures
    longint ar_count;
    longint snoop_count;
    longint snoop_run;
    longint snoop_run_max;
    longint ar_run;
    longint ar_run_max;
    longint grant_beats;
    longint last_ar_cycle;
    longint last_snoop_cycle;
    longint req_in_count;

    // Outputs in reset, sampled by the testbench top in every cycle and once
    // before the first clock edge
    longint reset_cycles;  // samples with rst_n low
    int reset_firsts;  // first cycles of a reset, power-up included
    int reset_faults;  // outputs seen not low
    string reset_log[$];  // the first of them
    int reset_before[string];  // resets that found an output high in the cycle before
    bit reset_rst_last = 1;
    bit [RESET_OUTPUTS-1:0] reset_out_last;
    int reset_age;

    function new(int ncaches, int trackers, int binv_entries, int slice_bits, int cfg_slice,
                 int req_depth);
      this.ncaches = ncaches;
      this.slice_bits = slice_bits;
      this.cfg_slice = cfg_slice;
      this.req_depth = req_depth;
      nagents = ncaches < MAX_NODES ? ncaches + 1 : MAX_NODES;
      mesh = new();
      mem = new();
      model = new();
      model.ncaches = ncaches;
      model.trackers = trackers;
      model.binv_entries = binv_entries;
      model.slice_bits = slice_bits;
      model.cfg_slice = cfg_slice;
      for (int n = 0; n < nagents; n++) begin
        jl2_hn_agent a = new(n, mesh);
        agents.push_back(a);
        model.agents.push_back(a);
      end
      mem.reset();
    endfunction

    // Line of this slice
    function line_t line_at(longint unsigned index);
      if (slice_bits == 0) return line_t'(index);
      return line_t'((index << slice_bits) | longint'(cfg_slice));
    endfunction

    // Reset, memory kept
    function void reset_all();
      foreach (agents[i]) agents[i].reset();
      mesh.reset();
      mem.reset();
      model.reset();
      model.mem = mem.store;
      truth = mem.store;
      drv = '{default: 0};
      prev = '{default: 0};
    endfunction

    function bit idle();
      foreach (agents[i]) if (!agents[i].idle()) return 0;
      return mesh.empty() && mem.idle() && model.idle();
    endfunction

    // ------------------------------------------------------------------------
    // Start of a cycle
    // ------------------------------------------------------------------------
    function void begin_cycle();
      msg_t delivered[$];
      drv = '{default: 0};
      if (in_reset) return;
      mesh.deliver(delivered);
      foreach (delivered[i])
      if (delivered[i].node < nagents) agents[delivered[i].node].receive(delivered[i]);
      else fail($sformatf("home sent to node %0d, which is not on the mesh", delivered[i].node));
      foreach (agents[i]) agents[i].step();

      drv.req_valid = mesh.next_in(L_REQ, drv.req);
      drv.rsp_valid = mesh.next_in(L_CRSP, drv.rsp);
      drv.dat_valid = mesh.next_in(L_CDAT, drv.dat);
      drv.snp_crd   = mesh.credit_pulse(0);
      drv.rsp_crd   = mesh.credit_pulse(1);
      drv.dat_crd   = mesh.credit_pulse(2);

      mem.drive();
      drv.arready = mem.arready;
      drv.rvalid = mem.rvalid;
      drv.rid = mem.rid;
      drv.rdata = mem.rdata;
      drv.rresp = mem.rresp;
      drv.rlast = mem.rlast;
      drv.awready = mem.awready;
      drv.wready = mem.wready;
      drv.bvalid = mem.bvalid;
      drv.bid = mem.bid;
      drv.bresp = mem.bresp;
    endfunction

    // ------------------------------------------------------------------------
    // End of a cycle
    // ------------------------------------------------------------------------
    function void end_cycle(sample_t s);
      int beat;
      if (in_reset) return;

      // Home outputs first, as they were caused by earlier inputs
      if (s.snp_valid) begin
        model.on_snoop(s.snp);
        mesh.receive(s.snp);
        snoop_count++;
        snoop_run = last_snoop_cycle == cycle - 1 ? snoop_run + 1 : 1;
        if (snoop_run > snoop_run_max) snoop_run_max = snoop_run;
        last_snoop_cycle = cycle;
      end
      if (s.rsp_valid) begin
        if (s.rsp.op == HRSP_WBACK || s.rsp.op == HRSP_UPGGRANT) model.on_home_rsp(s.rsp);
        mesh.receive(s.rsp);
      end
      if (s.dat_valid) begin
        model.on_grant_beat(s.dat);
        mesh.receive(s.dat);
        grant_beats++;
      end
      axi_rules(s);
      if (s.arvalid && drv.arready) begin
        note($sformatf("AR id %0h line %0h", s.arid, s.araddr >> 6));
        model.on_ar(s.arid, s.araddr >> 6);
        mem.on_ar(s.arid, s.araddr, s.arlen, s.arsize, s.arburst);
        ar_run = last_ar_cycle == cycle - 1 ? ar_run + 1 : 1;
        if (ar_run > ar_run_max) ar_run_max = ar_run;
        last_ar_cycle = cycle;
        ar_count++;
      end
      if (s.awvalid && drv.awready) begin
        note($sformatf("AW id %0h line %0h", s.awid, s.awaddr >> 6));
        model.on_aw(s.awid, s.awaddr >> 6);
        mem.on_aw(s.awid, s.awaddr, s.awlen, s.awsize, s.awburst);
      end

      // Then the inputs the home takes at the next edge. A message sent on
      // purpose without a credit is dropped by the home.
      if (drv.req_valid && drv.req.no_credit)
        model.expect_error(ERR_IN_OVF, drv.req.line, drv.req.node);
      else if (drv.req_valid) begin
        model.on_req(drv.req);
        req_in_count++;
      end
      if (drv.rsp_valid && drv.rsp.no_credit)
        model.expect_error(ERR_IN_OVF, drv.rsp.line, drv.rsp.node);
      else if (drv.rsp_valid) begin
        if (drv.rsp.op == CRSP_COMPACK) model.on_compack(drv.rsp);
        else model.on_snoop_resp(drv.rsp);
      end
      if (drv.dat_valid && drv.dat.no_credit)
        model.expect_error(ERR_IN_OVF, drv.dat.line, drv.dat.node);
      else if (drv.dat_valid) model.on_data(drv.dat);
      if (drv.rvalid && s.rready) begin
        beat = mem.reads[mem.current].beat;
        model.on_r(drv.rid, beat[0], drv.rdata, drv.rresp);
        mem.on_r();
      end
      if (s.wvalid && drv.wready) begin
        note($sformatf("W last %0d", s.wlast));
        model.on_w_beat(s.wdata);
        mem.on_w(s.wdata, s.wstrb, s.wlast);
      end
      if (drv.bvalid && s.bready) begin
        note($sformatf("B id %0h", drv.bid));
        model.on_b(drv.bid, drv.bresp);
        mem.on_b();
      end

      // Credits returned by the home
      if (s.req_crd) mesh.take_credit(L_REQ);
      if (s.rsp_crd) mesh.take_credit(L_CRSP);
      if (s.dat_crd) mesh.take_credit(L_CDAT);
      prev = s;
    endfunction

    // AXI valid stability
    function void axi_rules(sample_t s);
      if (prev.arvalid && !drv_prev_arready && (!s.arvalid || s.arid != prev.arid ||
                                                  s.araddr != prev.araddr))
        fail("ARVALID dropped or AR changed before ARREADY");
      if (prev.awvalid && !drv_prev_awready && (!s.awvalid || s.awid != prev.awid ||
                                                  s.awaddr != prev.awaddr))
        fail("AWVALID dropped or AW changed before AWREADY");
      if (prev.wvalid && !drv_prev_wready && (!s.wvalid || s.wdata != prev.wdata ||
                                                s.wlast != prev.wlast))
        fail("WVALID dropped or W changed before WREADY");
      drv_prev_arready = drv.arready;
      drv_prev_awready = drv.awready;
      drv_prev_wready  = drv.wready;
    endfunction

    bit drv_prev_arready;
    bit drv_prev_awready;
    bit drv_prev_wready;

    // ------------------------------------------------------------------------
    // Outputs in reset
    // ------------------------------------------------------------------------
    function void watch_reset(logic rst_n_now, logic [RESET_OUTPUTS-1:0] outputs);
      string high = "";
      if (rst_n_now !== 1'b1) begin
        reset_age = reset_rst_last ? 1 : reset_age + 1;
        reset_cycles++;
        if (reset_rst_last) begin
          reset_firsts++;
          for (int i = 0; i < RESET_OUTPUTS; i++)
          if (reset_out_last[i]) begin
            if (reset_before.exists(reset_output_name(i))) reset_before[reset_output_name(i)]++;
            else reset_before[reset_output_name(i)] = 1;
          end
        end
        for (int i = RESET_OUTPUTS - 1; i >= 0; i--)
        if (outputs[i] !== 1'b0) begin
          reset_faults++;
          high = {high, " ", reset_output_name(i), "=", outputs[i] === 1'b1 ? "1" : "x"};
        end
        if (high != "" && reset_log.size() < 32)
          reset_log.push_back($sformatf("cycle %0d, cycle %0d of the reset:%s", cycle, reset_age,
                                        high));
      end
      for (int i = 0; i < RESET_OUTPUTS; i++) reset_out_last[i] = outputs[i] === 1'b1;
      reset_rst_last = rst_n_now === 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Test helpers
    // ------------------------------------------------------------------------
    function void backpressure(int percent, int delay);
      for (int l = 0; l < 3; l++) begin
        mesh.in_stall[l] = percent;
        mesh.out_stall[l] = percent;
        mesh.in_delay_max[l] = delay;
        mesh.out_delay_max[l] = delay;
      end
      mem.ar_stall = percent;
      mem.r_stall = percent;
      mem.aw_stall = percent;
      mem.w_stall = percent;
      mem.b_stall = percent;
      mem.interleave = percent > 0;
    endfunction

    function void quiet_links();
      for (int l = 0; l < 3; l++) begin
        mesh.in_stall[l] = 0;
        mesh.out_stall[l] = 0;
        mesh.in_delay_min[l] = 0;
        mesh.in_delay_max[l] = 0;
        mesh.out_delay_min[l] = 0;
        mesh.out_delay_max[l] = 0;
      end
      mem.ar_stall = 0;
      mem.r_stall = 0;
      mem.aw_stall = 0;
      mem.w_stall = 0;
      mem.b_stall = 0;
      mem.interleave = 0;
      foreach (agents[i]) begin
        agents[i].ack_delay_min   = 0;
        agents[i].ack_delay_max   = 0;
        agents[i].snoop_delay_min = 0;
        agents[i].snoop_delay_max = 0;
      end
    endfunction

    // Credits at rest
    function void check_credits();
      if (mesh.credits[L_REQ] != req_depth)
        fail($sformatf("request link holds %0d credits at rest, REQ_DEPTH is %0d",
                       mesh.credits[L_REQ], req_depth));
      if (mesh.credits[L_CRSP] != 8)
        fail($sformatf("response link holds %0d credits at rest, not 8", mesh.credits[L_CRSP]));
      if (mesh.credits[L_CDAT] != 8)
        fail($sformatf("data link holds %0d credits at rest, not 8", mesh.credits[L_CDAT]));
      for (int l = 0; l < 3; l++)
      if (mesh.held[l] + mesh.to_return[l] != mesh.buffer[l])
        fail($sformatf("outbound link %0d: %0d credits held and %0d to return, buffer %0d", l,
                       mesh.held[l], mesh.to_return[l], mesh.buffer[l]));
    endfunction

    function void final_check(bit with_memory);
      model.final_check();
      check_credits();
      foreach (agents[i]) begin
        ldata_t value;
        foreach (agents[i].state[line])
        if (agents[i].data[line] != truth_of(line))
          fail($sformatf("cache %0d holds line %0h with a stale value at the end", i, line));
      end
      foreach (truth[line]) begin
        ldata_t value;
        bit dirty = 0;
        foreach (agents[i]) if (agents[i].dirty_copy(line, value)) dirty = 1;
        if (with_memory && !dirty && mem.value(line) != truth[line])
          fail($sformatf("memory of line %0h is stale and no cache holds it dirty",
                         line));
      end
    endfunction
  endclass

endpackage
