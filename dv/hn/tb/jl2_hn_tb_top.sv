// ============================================================================
// jl2_hn_tb_top.sv : home node testbench top
// ============================================================================

module jl2_hn_tb_top #(
    parameter int NCACHES     = 64,
    parameter int TRACKERS    = 32,
    parameter int BINV        = 8,
    parameter int REQ_DEPTH   = 15,
    parameter int SF_ENTRIES  = 8192,
    parameter int SF_WAYS     = 8,
    parameter int SLICE_BITS  = 6,
    parameter int PADDR_WIDTH = 48
);
  import jl2_hn_tb_pkg::*;
  import jl2_hn_ref_pkg::*;
  import jl2_hn_env_pkg::*;
  import jl2_hn_tests_pkg::*;

  localparam int LW = PADDR_WIDTH - 6;
  localparam int SW = SLICE_BITS > 0 ? SLICE_BITS : 1;
  localparam int SF_SETS = SF_ENTRIES / SF_WAYS;
  localparam int NODE_ID = 100;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Home under test
  // ==========================================================================
  logic [6:0] cfg_node_id;
  logic [SW-1:0] cfg_slice;

  logic s_req_valid, s_req_crd, s_req_retain;
  logic [2:0] s_req_op;
  logic [5:0] s_req_txn;
  logic [LW-1:0] s_req_line;
  logic [6:0] s_req_src;

  logic m_snp_valid, m_snp_crd, m_snp_op;
  logic [7:0] m_snp_txn;
  logic [LW-1:0] m_snp_line;
  logic [6:0] m_snp_dst;

  logic s_rsp_valid, s_rsp_crd, s_rsp_op, s_rsp_data, s_rsp_dirty;
  logic [7:0] s_rsp_txn;
  logic [LW-1:0] s_rsp_line;
  logic [6:0] s_rsp_src;
  logic [2:0] s_rsp_state;

  logic m_rsp_valid, m_rsp_crd, m_rsp_op;
  logic [5:0] m_rsp_txn;
  logic [LW-1:0] m_rsp_line;
  logic [2:0] m_rsp_state;
  logic [6:0] m_rsp_dst;

  logic s_dat_valid, s_dat_crd, s_dat_kind, s_dat_beat;
  logic [7:0] s_dat_txn;
  logic [LW-1:0] s_dat_line;
  logic [6:0] s_dat_src;
  logic [2:0] s_dat_state;
  logic [255:0] s_dat_data;

  logic m_dat_valid, m_dat_crd, m_dat_beat;
  logic [5:0] m_dat_txn;
  logic [LW-1:0] m_dat_line;
  logic [2:0] m_dat_state;
  logic [255:0] m_dat_data;
  logic [6:0] m_dat_dst;

  logic m_axi_arvalid, m_axi_arready, m_axi_rvalid, m_axi_rready, m_axi_rlast;
  logic [6:0] m_axi_arid, m_axi_rid;
  logic [PADDR_WIDTH-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst, m_axi_rresp;
  logic [255:0] m_axi_rdata;

  logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [6:0] m_axi_awid, m_axi_bid;
  logic [PADDR_WIDTH-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst, m_axi_bresp;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready, s_apb_pslverr, irq;

  jl2_hn_top #(
      .NCACHES    (NCACHES),
      .TRACKERS   (TRACKERS),
      .BINV       (BINV),
      .REQ_DEPTH  (REQ_DEPTH),
      .SF_ENTRIES (SF_ENTRIES),
      .SF_WAYS    (SF_WAYS),
      .SLICE_BITS (SLICE_BITS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_node_id  (cfg_node_id),
      .cfg_slice    (cfg_slice),
      .s_req_valid  (s_req_valid),
      .s_req_crd    (s_req_crd),
      .s_req_op     (s_req_op),
      .s_req_txn    (s_req_txn),
      .s_req_line   (s_req_line),
      .s_req_src    (s_req_src),
      .s_req_retain (s_req_retain),
      .m_snp_valid  (m_snp_valid),
      .m_snp_crd    (m_snp_crd),
      .m_snp_op     (m_snp_op),
      .m_snp_txn    (m_snp_txn),
      .m_snp_line   (m_snp_line),
      .m_snp_dst    (m_snp_dst),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_crd    (s_rsp_crd),
      .s_rsp_op     (s_rsp_op),
      .s_rsp_txn    (s_rsp_txn),
      .s_rsp_line   (s_rsp_line),
      .s_rsp_src    (s_rsp_src),
      .s_rsp_state  (s_rsp_state),
      .s_rsp_data   (s_rsp_data),
      .s_rsp_dirty  (s_rsp_dirty),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_crd    (m_rsp_crd),
      .m_rsp_op     (m_rsp_op),
      .m_rsp_txn    (m_rsp_txn),
      .m_rsp_line   (m_rsp_line),
      .m_rsp_state  (m_rsp_state),
      .m_rsp_dst    (m_rsp_dst),
      .s_dat_valid  (s_dat_valid),
      .s_dat_crd    (s_dat_crd),
      .s_dat_kind   (s_dat_kind),
      .s_dat_txn    (s_dat_txn),
      .s_dat_line   (s_dat_line),
      .s_dat_src    (s_dat_src),
      .s_dat_state  (s_dat_state),
      .s_dat_beat   (s_dat_beat),
      .s_dat_data   (s_dat_data),
      .m_dat_valid  (m_dat_valid),
      .m_dat_crd    (m_dat_crd),
      .m_dat_txn    (m_dat_txn),
      .m_dat_line   (m_dat_line),
      .m_dat_state  (m_dat_state),
      .m_dat_beat   (m_dat_beat),
      .m_dat_data   (m_dat_data),
      .m_dat_dst    (m_dat_dst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // Outputs that must be low in reset, in the order of reset_output_name
  logic [RESET_OUTPUTS-1:0] reset_outputs;
  assign reset_outputs = {
    s_req_crd,
    s_rsp_crd,
    s_dat_crd,
    m_snp_valid,
    m_rsp_valid,
    m_dat_valid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    s_apb_pready,
    irq
  };

  // ==========================================================================
  // Environment
  // ==========================================================================
  jl2_hn_env env;
  jl2_hn_tests tests;
  int slice_value;
  longint cycle_limit;

  initial begin
    slice_value = SLICE_BITS > 0 ? (5 % (1 << SLICE_BITS)) : 0;
    cfg_node_id = 7'(NODE_ID);
    cfg_slice = SW'(slice_value);
    env = new(NCACHES, TRACKERS, BINV, SLICE_BITS, slice_value, REQ_DEPTH);

    // Power-up, before the first clock edge
    #2;
    env.watch_reset(rst_n, reset_outputs);
  end

  // Inputs change one time unit after the edge, outputs are read mid-cycle
  always begin
    sample_t s;
    @(posedge clk);
    cycle++;
    ->tick;
    #1;
    env.begin_cycle();
    drive_inputs();
    #4;
    env.apb_prdata = s_apb_prdata;
    env.apb_pready = s_apb_pready === 1'b1;
    env.apb_pslverr = s_apb_pslverr === 1'b1;
    env.irq = irq === 1'b1;
    env.watch_reset(rst_n, reset_outputs);
    s = '{default: 0};
    s.req_crd = s_req_crd === 1'b1;
    s.rsp_crd = s_rsp_crd === 1'b1;
    s.dat_crd = s_dat_crd === 1'b1;
    s.snp_valid = m_snp_valid === 1'b1;
    s.snp.link = L_SNP;
    s.snp.node = int'(m_snp_dst);
    s.snp.op = int'(m_snp_op);
    s.snp.txn = int'(m_snp_txn);
    s.snp.line = line_t'(m_snp_line);
    s.rsp_valid = m_rsp_valid === 1'b1;
    s.rsp.link = L_HRSP;
    s.rsp.node = int'(m_rsp_dst);
    s.rsp.op = int'(m_rsp_op);
    s.rsp.txn = int'(m_rsp_txn);
    s.rsp.line = line_t'(m_rsp_line);
    s.rsp.state = int'(m_rsp_state);
    s.dat_valid = m_dat_valid === 1'b1;
    s.dat.link = L_HDAT;
    s.dat.node = int'(m_dat_dst);
    s.dat.txn = int'(m_dat_txn);
    s.dat.line = line_t'(m_dat_line);
    s.dat.state = int'(m_dat_state);
    s.dat.beat = m_dat_beat;
    s.dat.payload = m_dat_data;
    s.arvalid = m_axi_arvalid === 1'b1;
    s.arid = int'(m_axi_arid);
    s.araddr = 64'(m_axi_araddr);
    s.arlen = int'(m_axi_arlen);
    s.arsize = int'(m_axi_arsize);
    s.arburst = int'(m_axi_arburst);
    s.rready = m_axi_rready === 1'b1;
    s.awvalid = m_axi_awvalid === 1'b1;
    s.awid = int'(m_axi_awid);
    s.awaddr = 64'(m_axi_awaddr);
    s.awlen = int'(m_axi_awlen);
    s.awsize = int'(m_axi_awsize);
    s.awburst = int'(m_axi_awburst);
    s.wvalid = m_axi_wvalid === 1'b1;
    s.wdata = m_axi_wdata;
    s.wstrb = m_axi_wstrb;
    s.wlast = m_axi_wlast;
    s.bready = m_axi_bready === 1'b1;
    if (trace && !rst_n)
      $display("%0d: in reset crd %b%b%b valid %b%b%b ar %b rready %b aw %b w %b bready %b irq %b",
               cycle, s_req_crd, s_rsp_crd, s_dat_crd, m_snp_valid, m_rsp_valid, m_dat_valid,
               m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq);
    env.end_cycle(s);
    if (cycle_limit > 0 && cycle > cycle_limit) begin
      fail($sformatf("cycle watchdog: %0d cycles", cycle_limit));
      tests.dump_open();
      finish();
    end
  end

  task automatic drive_inputs();
    drive_t d = env.drv;
    rst_n = env.rst_n;
    s_apb_psel = env.apb_psel;
    s_apb_penable = env.apb_penable;
    s_apb_pwrite = env.apb_pwrite;
    s_apb_paddr = env.apb_paddr;
    s_apb_pwdata = env.apb_pwdata;
    s_req_valid = d.req_valid;
    s_req_op = 3'(d.req.op);
    s_req_txn = 6'(d.req.txn);
    s_req_line = LW'(d.req.line);
    s_req_src = 7'(d.req.node);
    s_req_retain = d.req.retain;
    s_rsp_valid = d.rsp_valid;
    s_rsp_op = d.rsp.op[0];
    s_rsp_txn = 8'(d.rsp.txn);
    s_rsp_line = LW'(d.rsp.line);
    s_rsp_src = 7'(d.rsp.node);
    s_rsp_state = 3'(d.rsp.state);
    s_rsp_data = d.rsp.data;
    s_rsp_dirty = d.rsp.dirty;
    s_dat_valid = d.dat_valid;
    s_dat_kind = d.dat.kind;
    s_dat_txn = 8'(d.dat.txn);
    s_dat_line = LW'(d.dat.line);
    s_dat_src = 7'(d.dat.node);
    s_dat_state = 3'(d.dat.state);
    s_dat_beat = d.dat.beat;
    s_dat_data = d.dat.payload;
    m_snp_crd = d.snp_crd;
    m_rsp_crd = d.rsp_crd;
    m_dat_crd = d.dat_crd;
    m_axi_arready = d.arready;
    m_axi_rvalid = d.rvalid;
    m_axi_rid = 7'(d.rid);
    m_axi_rdata = d.rdata;
    m_axi_rresp = 2'(d.rresp);
    m_axi_rlast = d.rlast;
    m_axi_awready = d.awready;
    m_axi_wready = d.wready;
    m_axi_bvalid = d.bvalid;
    m_axi_bid = 7'(d.bid);
    m_axi_bresp = 2'(d.bresp);
  endtask

  initial begin
    int seed = 1;
    tests = new();
    tests.env = env;
    tests.NCACHES = NCACHES;
    tests.TRACKERS = TRACKERS;
    tests.BINV = BINV;
    tests.REQ_DEPTH = REQ_DEPTH;
    tests.SF_ENTRIES = SF_ENTRIES;
    tests.SF_WAYS = SF_WAYS;
    tests.SF_SETS = SF_SETS;
    tests.SLICE_BITS = SLICE_BITS;
    tests.PADDR_WIDTH = PADDR_WIDTH;
    tests.NODE_ID = NODE_ID;
    tests.slice_value = slice_value;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("TEST=%s", tests.test_name));
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    cycle_limit = 400000;
    void'($value$plusargs("CYCLES=%d", cycle_limit));
    $display("test %s seed %0d", tests.test_name, seed);
    $display("NCACHES %0d TRACKERS %0d BINV %0d REQ_DEPTH %0d SF %0d x %0d SLICE_BITS %0d", NCACHES,
             TRACKERS, BINV, REQ_DEPTH, SF_SETS, SF_WAYS, SLICE_BITS);
    tests.reset_home(8);
    tests.run_test(tests.test_name);
    tests.finish_test();
    finish();
  end

  function automatic void finish();
    if (errors == 0) $display("PASS %s", tests.test_name);
    else $display("FAIL %s: %0d errors", tests.test_name, errors);
    $finish;
  endfunction

endmodule
