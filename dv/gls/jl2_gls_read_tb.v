// ============================================================================
// jl2_gls_read_tb.v : gate-level read misses, store hits, read hits
// ============================================================================
`timescale 1ns / 1ps

module jl2_gls_read_tb;

  localparam PADDR_WIDTH = 48;
  localparam LINE_W = PADDR_WIDTH - 6;
  localparam [6:0] NODE_ID = 7'd5;
  localparam RESET_CYCLES = 8;
  localparam WAIT_CYCLES = 1000;
  localparam LINES = 8;
  localparam WORDS = 8;

  // Lines 0 to 3 share a set with every index bit one, lines 4 to 7 one with
  // every index bit zero, at any capacity and way count. Four lines per set
  // fill every way of the layout build.
  localparam [PADDR_WIDTH-1:0] TAG_BASE = 48'h0000_1234_8000;
  localparam [PADDR_WIDTH-1:0] TAG_STEP = 48'h0000_0010_0000;
  localparam [PADDR_WIDTH-1:0] SET_ONES = 48'h0000_0000_7fc0;

  localparam [3:0] OP_LOAD = 4'd0;
  localparam [3:0] OP_STORE = 4'd1;
  localparam [2:0] SIZE_8 = 3'd3;
  localparam [2:0] SIZE_64 = 3'd6;
  localparam [1:0] RSP_OKAY = 2'd0;
  localparam [2:0] REQ_READ_SHARED = 3'd0;
  localparam MRSP_COMPACK = 1'b1;
  localparam [2:0] STATE_E = 3'd2;

  `include "jl2_gls_dut.vh"

  // --------------------------------------------------------------------------
  // Line addresses and data
  // --------------------------------------------------------------------------
  function [PADDR_WIDTH-1:0] line_addr;
    input integer line;
    begin
      line_addr = TAG_BASE + (line % 4) * TAG_STEP + ((line < 4) ? SET_ONES : 48'd0);
    end
  endfunction

  // Every word of every beat differs, and every bit position takes both values
  function [255:0] grant_data;
    input integer line;
    input integer beat;
    integer word;
    begin
      for (word = 0; word < WORDS; word = word + 1) begin
        grant_data[32*word+:32] = 32'h9e37_79b9 * (16 * line + 8 * beat + word + 1);
      end
    end
  endfunction

  // Store of line n: beat n % 2, bytes 8 * ((n / 2) % 4) onward
  function [31:0] store_strobe;
    input integer line;
    begin
      store_strobe = 32'h0000_00ff << (8 * ((line / 2) % 4));
    end
  endfunction

  function [255:0] store_data;
    input integer line;
    begin
      store_data = ~grant_data(line, line % 2);
    end
  endfunction

  function [255:0] merged_data;
    input integer line;
    input integer beat;
    integer byte_index;
    reg [31:0] strobe;
    reg [255:0] old_beat;
    reg [255:0] new_beat;
    begin
      strobe   = (beat == line % 2) ? store_strobe(line) : 32'd0;
      old_beat = grant_data(line, beat);
      new_beat = store_data(line);
      for (byte_index = 0; byte_index < 32; byte_index = byte_index + 1) begin
        merged_data[8*byte_index+:8] = strobe[byte_index] ? new_beat[8*byte_index+:8]
                                                          : old_beat[8*byte_index+:8];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  integer errors;
  integer cycle;
  integer read_requests;
  integer comp_acks;
  integer inbound_data_credits;
  integer unknown_cycles;
  integer beats_compared;
  reg     monitor_on;

  // Inputs change 0.5 ns after the rising edge, outputs are sampled at the
  // falling edge, so gate delays and flop updates never race the testbench.
  always @(negedge clk) begin
    if (monitor_on) begin
      if (^controls === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) $display("cycle %0d: unknown control %b", cycle, controls);
      end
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
      s_core_req_valid = 1'b1;
      s_core_req_op    = op;
      s_core_req_id    = id;
      s_core_req_addr  = addr;
      s_core_req_size  = size;
      s_core_req_wdata = wdata;
      s_core_req_wstrb = wstrb;
      waited           = 0;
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
      #0.5 s_core_req_valid = 1'b0;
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
        if (check_data) beats_compared = beats_compared + 1;
        if (s_core_rsp_id !== id || s_core_rsp_status !== RSP_OKAY || s_core_rsp_last !== last
            || (check_data && (s_core_rsp_beat !== beat || s_core_rsp_data !== data))) begin
          errors = errors + 1;
          $display("cycle %0d: response id %0d status %0d beat %b last %b", cycle, s_core_rsp_id,
                   s_core_rsp_status, s_core_rsp_beat, s_core_rsp_last);
          $display("  expected id %0d beat %b last %b", id, beat, last);
          if (check_data) $display("  data     %h\n  expected %h", s_core_rsp_data, data);
        end
        @(posedge clk);
      end
    end
  endtask

  // Sends one grant beat in E
  task grant_beat;
    input [5:0] txn;
    input integer line;
    input integer beat;
    begin
      @(posedge clk);
      #0.5 s_dat_valid = 1'b1;
      s_dat_txn   = txn;
      s_dat_line  = line_addr(line) >> 6;
      s_dat_state = STATE_E;
      s_dat_beat  = beat;
      s_dat_data  = grant_data(line, beat);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  reg     [       5:0] grant_txn;
  reg     [LINE_W-1:0] expected_line;
  reg     [     255:0] expected_data;
  reg     [       5:0] line_base;
  integer              line;
  integer              first_beat;
  integer              waited;

  initial begin
    drive_idle;
    errors = 0;
    cycle = 0;
    read_requests = 0;
    comp_acks = 0;
    inbound_data_credits = 0;
    unknown_cycles = 0;
    beats_compared = 0;
    monitor_on = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    monitor_on = 1'b1;

    // One request and one response credit per line
    repeat (LINES) begin
      @(posedge clk);
      #0.5 m_req_crd = 1'b1;
      m_rsp_crd = 1'b1;
    end
    @(posedge clk);
    #0.5 m_req_crd = 1'b0;
    m_rsp_crd = 1'b0;

    // Read misses, granted in E, odd lines with beat 1 first
    for (line = 0; line < LINES; line = line + 1) begin
      send_request(OP_LOAD, line, line_addr(line), SIZE_64, 256'd0, 32'd0);
      expected_line = line_addr(line) >> 6;
      waited = 0;
      @(negedge clk);
      while (m_req_valid !== 1'b1 && waited < WAIT_CYCLES) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (waited == WAIT_CYCLES || m_req_op !== REQ_READ_SHARED || m_req_line !== expected_line
          || m_req_src !== NODE_ID) begin
        errors = errors + 1;
        $display("cycle %0d: request valid %b op %0d line %h src %0d, expected ReadShared of %h",
                 cycle, m_req_valid, m_req_op, m_req_line, m_req_src, expected_line);
      end
      grant_txn  = m_req_txn;

      first_beat = line % 2;
      grant_beat(grant_txn, line, first_beat);
      grant_beat(grant_txn, line, 1 - first_beat);
      @(posedge clk);
      #0.5 s_dat_valid = 1'b0;

      expect_response(line, 1'b0, 1'b0, 1'b1, grant_data(line, 0));
      expect_response(line, 1'b1, 1'b1, 1'b1, grant_data(line, 1));
    end

    // Store hits on the E lines
    line_base = LINES;
    for (line = 0; line < LINES; line = line + 1) begin
      send_request(OP_STORE, line_base + line, line_addr(line) + 32 * (line % 2), SIZE_8,
                   store_data(line), store_strobe(line));
      expect_response(line_base + line, 1'b0, 1'b1, 1'b0, 256'd0);
    end

    // Read hits return the merged lines, addressed beat first
    line_base = 2 * LINES;
    for (line = 0; line < LINES; line = line + 1) begin
      first_beat = (line / 2) % 2;
      send_request(OP_LOAD, line_base + line, line_addr(line) + 32 * first_beat, SIZE_64, 256'd0,
                   32'd0);
      expect_response(line_base + line, first_beat, 1'b0, 1'b1, merged_data(line, first_beat));
      expected_data = merged_data(line, 1 - first_beat);
      expect_response(line_base + line, 1 - first_beat, 1'b1, 1'b1, expected_data);
    end

    repeat (200) @(posedge clk);

    if (read_requests != LINES || comp_acks != LINES || beats_compared != 4 * LINES
        || unknown_cycles != 0) begin
      errors = errors + 1;
    end
    $display("gls read: fabric requests %0d (expected %0d), CompAck %0d (expected %0d)",
             read_requests, LINES, comp_acks, LINES);
    $display("gls read: data beats compared %0d (expected %0d)", beats_compared, 4 * LINES);
    $display("gls read: cycles with an unknown control %0d", unknown_cycles);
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
