// ============================================================================
// jl2_gls_read_tb.v : gate-level read miss, store hit, read hit
// ============================================================================
`timescale 1ns / 1ps

module jl2_gls_read_tb;

  localparam PADDR_WIDTH = 48;
  localparam LINE_W = PADDR_WIDTH - 6;
  localparam NODE_ID = 7'd5;
  localparam RESET_CYCLES = 8;
  localparam WAIT_CYCLES = 1000;

  localparam [PADDR_WIDTH-1:0] LINE_ADDR = 48'h0000_1234_5640;
  localparam [255:0] BEAT0 = {8{32'h0123_4567}} ^ {32{8'ha5}};
  localparam [255:0] BEAT1 = {8{32'h89ab_cdef}} ^ {32{8'h3c}};
  localparam [255:0] STORE_DATA = {32{8'h77}};
  localparam [31:0] STORE_STROBE = 32'h0000_ff00;

  localparam [3:0] OP_LOAD = 4'd0;
  localparam [3:0] OP_STORE = 4'd1;
  localparam [2:0] SIZE_8 = 3'd3;
  localparam [2:0] SIZE_64 = 3'd6;
  localparam [2:0] REQ_READ_SHARED = 3'd0;
  localparam MRSP_COMPACK = 1'b1;
  localparam [2:0] STATE_E = 3'd2;

  reg clk;
  reg rst_n;

  // --------------------------------------------------------------------------
  // Driven inputs
  // --------------------------------------------------------------------------
  reg                    core_req_valid;
  reg  [            3:0] core_req_op;
  reg  [            5:0] core_req_id;
  reg  [PADDR_WIDTH-1:0] core_req_addr;
  reg  [            2:0] core_req_size;
  reg  [          255:0] core_req_wdata;
  reg  [           31:0] core_req_wstrb;
  reg                    req_crd;
  reg                    rsp_crd;
  reg                    dat_valid;
  reg  [            5:0] dat_txn;
  reg  [     LINE_W-1:0] dat_line;
  reg                    dat_beat;
  reg  [          255:0] dat_data;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire                   s_core_req_ready;
  wire                   s_core_rsp_valid;
  wire [            5:0] s_core_rsp_id;
  wire [            1:0] s_core_rsp_status;
  wire [          255:0] s_core_rsp_data;
  wire                   s_core_rsp_beat;
  wire                   s_core_rsp_last;
  wire                   m_core_inv_valid;
  wire [     LINE_W-1:0] m_core_inv_line;
  wire                   m_req_valid;
  wire [            2:0] m_req_op;
  wire [            5:0] m_req_txn;
  wire [     LINE_W-1:0] m_req_line;
  wire [            6:0] m_req_src;
  wire                   m_req_retain;
  wire                   s_snp_crd;
  wire                   m_rsp_valid;
  wire                   m_rsp_op;
  wire [            7:0] m_rsp_txn;
  wire [     LINE_W-1:0] m_rsp_line;
  wire [            6:0] m_rsp_src;
  wire [            2:0] m_rsp_state;
  wire                   m_rsp_data;
  wire                   m_rsp_dirty;
  wire                   s_rsp_crd;
  wire                   m_dat_valid;
  wire                   m_dat_kind;
  wire [            7:0] m_dat_txn;
  wire [     LINE_W-1:0] m_dat_line;
  wire [            6:0] m_dat_src;
  wire [            2:0] m_dat_state;
  wire                   m_dat_beat;
  wire [          255:0] m_dat_data;
  wire                   s_dat_crd;
  wire [           31:0] s_apb_prdata;
  wire                   s_apb_pready;
  wire                   s_apb_pslverr;
  wire                   irq;

  // --------------------------------------------------------------------------
  // Netlist under test
  // --------------------------------------------------------------------------
  jl2_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_node_id      (NODE_ID),
      .s_core_req_valid (core_req_valid),
      .s_core_req_ready (s_core_req_ready),
      .s_core_req_op    (core_req_op),
      .s_core_req_id    (core_req_id),
      .s_core_req_addr  (core_req_addr),
      .s_core_req_size  (core_req_size),
      .s_core_req_wdata (core_req_wdata),
      .s_core_req_wstrb (core_req_wstrb),
      .s_core_req_amo   (4'd0),
      .s_core_rsp_valid (s_core_rsp_valid),
      .s_core_rsp_ready (1'b1),
      .s_core_rsp_id    (s_core_rsp_id),
      .s_core_rsp_status(s_core_rsp_status),
      .s_core_rsp_data  (s_core_rsp_data),
      .s_core_rsp_beat  (s_core_rsp_beat),
      .s_core_rsp_last  (s_core_rsp_last),
      .m_core_inv_valid (m_core_inv_valid),
      .m_core_inv_line  (m_core_inv_line),
      .m_req_valid      (m_req_valid),
      .m_req_crd        (req_crd),
      .m_req_op         (m_req_op),
      .m_req_txn        (m_req_txn),
      .m_req_line       (m_req_line),
      .m_req_src        (m_req_src),
      .m_req_retain     (m_req_retain),
      .s_snp_valid      (1'b0),
      .s_snp_crd        (s_snp_crd),
      .s_snp_op         (1'b0),
      .s_snp_txn        (8'd0),
      .s_snp_line       ({LINE_W{1'b0}}),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_crd        (rsp_crd),
      .m_rsp_op         (m_rsp_op),
      .m_rsp_txn        (m_rsp_txn),
      .m_rsp_line       (m_rsp_line),
      .m_rsp_src        (m_rsp_src),
      .m_rsp_state      (m_rsp_state),
      .m_rsp_data       (m_rsp_data),
      .m_rsp_dirty      (m_rsp_dirty),
      .s_rsp_valid      (1'b0),
      .s_rsp_crd        (s_rsp_crd),
      .s_rsp_op         (1'b0),
      .s_rsp_txn        (6'd0),
      .s_rsp_line       ({LINE_W{1'b0}}),
      .s_rsp_state      (3'd0),
      .m_dat_valid      (m_dat_valid),
      .m_dat_crd        (1'b0),
      .m_dat_kind       (m_dat_kind),
      .m_dat_txn        (m_dat_txn),
      .m_dat_line       (m_dat_line),
      .m_dat_src        (m_dat_src),
      .m_dat_state      (m_dat_state),
      .m_dat_beat       (m_dat_beat),
      .m_dat_data       (m_dat_data),
      .s_dat_valid      (dat_valid),
      .s_dat_crd        (s_dat_crd),
      .s_dat_txn        (dat_txn),
      .s_dat_line       (dat_line),
      .s_dat_state      (STATE_E),
      .s_dat_beat       (dat_beat),
      .s_dat_data       (dat_data),
      .s_apb_psel       (1'b0),
      .s_apb_penable    (1'b0),
      .s_apb_pwrite     (1'b0),
      .s_apb_paddr      (12'd0),
      .s_apb_pwdata     (32'd0),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq)
  );

  // --------------------------------------------------------------------------
  // Clock and monitors
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.389 clk = ~clk;
  end

  integer errors;
  integer cycle;
  integer read_requests;
  integer comp_acks;
  integer inbound_data_credits;
  reg     monitor_on;

  // Inputs change 0.5 ns after the rising edge, outputs are sampled at the
  // falling edge, so gate delays and flop updates never race the testbench.
  always @(negedge clk) begin
    if (monitor_on) begin
      if (m_req_valid === 1'b1) read_requests = read_requests + 1;
      if (m_rsp_valid === 1'b1 && m_rsp_op === MRSP_COMPACK) comp_acks = comp_acks + 1;
      if (s_dat_crd === 1'b1) inbound_data_credits = inbound_data_credits + 1;
      if (m_dat_valid !== 1'b0 || m_core_inv_valid !== 1'b0 || irq !== 1'b0) begin
        errors = errors + 1;
        $display("cycle %0d: unexpected m_dat_valid %b m_core_inv_valid %b irq %b", cycle,
                 m_dat_valid, m_core_inv_valid, irq);
      end
    end
  end

  always @(posedge clk) cycle = cycle + 1;

  // --------------------------------------------------------------------------
  // Core request and response tasks
  // --------------------------------------------------------------------------
  task send_request;
    input [3:0] op;
    input [5:0] id;
    input [PADDR_WIDTH-1:0] addr;
    input [2:0] size;
    input [255:0] wdata;
    input [31:0] wstrb;
    integer waited;
    begin
      #0.5;
      core_req_valid = 1'b1;
      core_req_op    = op;
      core_req_id    = id;
      core_req_addr  = addr;
      core_req_size  = size;
      core_req_wdata = wdata;
      core_req_wstrb = wstrb;
      waited         = 0;
      @(negedge clk);
      while (s_core_req_ready !== 1'b1 && waited < WAIT_CYCLES) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (waited == WAIT_CYCLES) begin
        errors = errors + 1;
        $display("cycle %0d: request %0d never accepted", cycle, id);
      end
      @(posedge clk);
      #0.5 core_req_valid = 1'b0;
    end
  endtask

  // Waits for one response transfer and checks its fields
  task expect_response;
    input [5:0] id;
    input beat;
    input last;
    input check_data;
    input [255:0] data;
    integer waited;
    begin
      waited = 0;
      @(negedge clk);
      while (s_core_rsp_valid !== 1'b1 && waited < WAIT_CYCLES) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (waited == WAIT_CYCLES) begin
        errors = errors + 1;
        $display("cycle %0d: no response for id %0d", cycle, id);
      end else begin
        if (s_core_rsp_id !== id || s_core_rsp_status !== 2'd0 || s_core_rsp_last !== last
            || (check_data && (s_core_rsp_beat !== beat || s_core_rsp_data !== data))) begin
          errors = errors + 1;
          $display("cycle %0d: response id %0d status %0d beat %b last %b, expected id %0d beat %b last %b",
                   cycle, s_core_rsp_id, s_core_rsp_status, s_core_rsp_beat, s_core_rsp_last, id,
                   beat, last);
          if (check_data) $display("  data %h\n  expected %h", s_core_rsp_data, data);
        end
        @(posedge clk);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  reg     [255:0] stored_beat0;
  reg     [  5:0] grant_txn;
  integer         waited;
  integer         byte_index;

  initial begin
    errors = 0;
    cycle = 0;
    read_requests = 0;
    comp_acks = 0;
    inbound_data_credits = 0;
    monitor_on = 1'b0;
    rst_n = 1'b0;
    core_req_valid = 1'b0;
    core_req_op = OP_LOAD;
    core_req_id = 6'd0;
    core_req_addr = {PADDR_WIDTH{1'b0}};
    core_req_size = 3'd0;
    core_req_wdata = 256'd0;
    core_req_wstrb = 32'd0;
    req_crd = 1'b0;
    rsp_crd = 1'b0;
    dat_valid = 1'b0;
    dat_txn = 6'd0;
    dat_line = {LINE_W{1'b0}};
    dat_beat = 1'b0;
    dat_data = 256'd0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    monitor_on = 1'b1;

    // One credit each on the request and response links
    @(posedge clk);
    #0.5 req_crd = 1'b1;
    rsp_crd = 1'b1;
    @(posedge clk);
    #0.5 req_crd = 1'b0;
    rsp_crd = 1'b0;

    // Read miss
    send_request(OP_LOAD, 6'd5, LINE_ADDR, SIZE_64, 256'd0, 32'd0);
    waited = 0;
    @(negedge clk);
    while (m_req_valid !== 1'b1 && waited < WAIT_CYCLES) begin
      waited = waited + 1;
      @(negedge clk);
    end
    if (waited == WAIT_CYCLES || m_req_op !== REQ_READ_SHARED
        || m_req_line !== LINE_ADDR[PADDR_WIDTH-1:6] || m_req_src !== NODE_ID) begin
      errors = errors + 1;
      $display("cycle %0d: request valid %b op %0d line %h src %0d, expected ReadShared of %h", cycle,
               m_req_valid, m_req_op, m_req_line, m_req_src, LINE_ADDR[PADDR_WIDTH-1:6]);
    end
    grant_txn = m_req_txn;

    // Grant in E, two beats
    @(posedge clk);
    #0.5 dat_valid = 1'b1;
    dat_txn = grant_txn;
    dat_line = LINE_ADDR[PADDR_WIDTH-1:6];
    dat_beat = 1'b0;
    dat_data = BEAT0;
    @(posedge clk);
    #0.5 dat_beat = 1'b1;
    dat_data = BEAT1;
    @(posedge clk);
    #0.5 dat_valid = 1'b0;

    expect_response(6'd5, 1'b0, 1'b0, 1'b1, BEAT0);
    expect_response(6'd5, 1'b1, 1'b1, 1'b1, BEAT1);

    // Store hit on the E line, bytes 8 to 15 of beat 0
    send_request(OP_STORE, 6'd6, LINE_ADDR, SIZE_8, STORE_DATA, STORE_STROBE);
    expect_response(6'd6, 1'b0, 1'b1, 1'b0, 256'd0);

    // Read hit returns the merged line
    for (byte_index = 0; byte_index < 32; byte_index = byte_index + 1) begin
      stored_beat0[8*byte_index+:8] = STORE_STROBE[byte_index] ? STORE_DATA[8*byte_index+:8]
                                                                : BEAT0[8*byte_index+:8];
    end
    send_request(OP_LOAD, 6'd7, LINE_ADDR, SIZE_64, 256'd0, 32'd0);
    expect_response(6'd7, 1'b0, 1'b0, 1'b1, stored_beat0);
    expect_response(6'd7, 1'b1, 1'b1, 1'b1, BEAT1);

    repeat (200) @(posedge clk);

    if (read_requests != 1 || comp_acks != 1) errors = errors + 1;
    $display("gls read: fabric requests %0d (expected 1), CompAck %0d (expected 1)", read_requests,
             comp_acks);
    $display("gls read: cycles returning a data credit %0d", inbound_data_credits);
    $display("gls read: errors %0d", errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
