// ============================================================================
// jl2_gls_reset_tb.v : gate-level reset check from unknown state
// ============================================================================
`timescale 1ns / 1ps

module jl2_gls_reset_tb;

  localparam PADDR_WIDTH = 48;
  localparam LINE_W = PADDR_WIDTH - 6;
  localparam [6:0] NODE_ID = 7'd5;
  localparam RESET_CYCLES = 8;
  localparam RUN_CYCLES = 2000;
  localparam WAIT_CYCLES = 1000;

  localparam [PADDR_WIDTH-1:0] LOAD_ADDR = 48'h0000_0abc_d140;
  localparam [LINE_W-1:0] SNOOP_LINE = 42'h000_0000_1357;
  localparam [7:0] SNOOP_TXN = 8'h9c;

  localparam [3:0] OP_LOAD = 4'd0;
  localparam [2:0] SIZE_64 = 3'd6;
  localparam [2:0] REQ_READ_SHARED = 3'd0;
  localparam MRSP_SNPRESP = 1'b0;
  localparam MRSP_COMPACK = 1'b1;
  localparam SNP_SHARED = 1'b0;
  localparam [2:0] STATE_E = 3'd2;

  // Registers with a fixed reset value, STATUS with READY and IDLE set
  localparam REGISTERS = 7;
  localparam [12*REGISTERS-1:0] REG_OFFSETS = {
    12'h020, 12'h01c, 12'h018, 12'h014, 12'h010, 12'h00c, 12'h000
  };
  localparam [32*REGISTERS-1:0] REG_RESET = {
    32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'h0000_0003, 32'h4a4c_0200
  };

  // Inputs start at their idle values, the netlist and macro state at X
  `include "jl2_gls_dut.vh"

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  integer cycle;
  integer unknown_cycles;
  integer low_in_reset_errors;
  integer ready_cycle;
  integer credit_count;
  integer read_requests;
  integer comp_acks;
  integer snoop_responses;
  integer core_responses;
  integer register_reads;
  integer register_errors;
  integer errors;
  reg     in_reset;
  reg     monitor_on;

  // Outputs are sampled at the falling edge, so the half cycle after the
  // release of rst_n is checked before any flop has loaded a new value.
  always @(negedge clk) begin
    if (in_reset && cycle > 0 && {controls[11:2], controls[0]} !== 11'd0) begin
      low_in_reset_errors = low_in_reset_errors + 1;
      $display("reset cycle %0d: controls %b", cycle, controls);
    end
    if (monitor_on) begin
      if (^controls === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10) $display("cycle %0d: unknown control %b", cycle, controls);
      end
      if (ready_cycle < 0 && s_core_req_ready === 1'b1) ready_cycle = cycle;
      if (s_snp_crd === 1'b1 || s_rsp_crd === 1'b1 || s_dat_crd === 1'b1) begin
        credit_count = credit_count + 1;
      end
      if (m_req_valid === 1'b1) read_requests = read_requests + 1;
      if (m_rsp_valid === 1'b1 && m_rsp_op === MRSP_COMPACK) comp_acks = comp_acks + 1;
      if (m_rsp_valid === 1'b1 && m_rsp_op === MRSP_SNPRESP) snoop_responses = snoop_responses + 1;
      if (s_core_rsp_valid === 1'b1) core_responses = core_responses + 1;
    end
  end

  always @(posedge clk) cycle = cycle + 1;

  // --------------------------------------------------------------------------
  // Register reads
  // --------------------------------------------------------------------------
  // A parameter register (any_known) must only be known, because its value
  // depends on the build
  task apb_read_check;
    input [11:0] offset;
    input [31:0] expected;
    input any_known;
    begin
      @(posedge clk);
      #0.5 s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b0;
      s_apb_paddr   = offset;
      @(posedge clk);
      #0.5 s_apb_penable = 1'b1;
      @(negedge clk);
      register_reads = register_reads + 1;
      if (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0 ||
          (any_known ? ^s_apb_prdata === 1'bx : s_apb_prdata !== expected)) begin
        register_errors = register_errors + 1;
        if (any_known)
          $display("cycle %0d: register 0x%h read %h pready %b pslverr %b, expected a known value",
                   cycle, offset, s_apb_prdata, s_apb_pready, s_apb_pslverr);
        else
          $display("cycle %0d: register 0x%h read %h pready %b pslverr %b, expected %h", cycle,
                   offset, s_apb_prdata, s_apb_pready, s_apb_pslverr, expected);
      end
      @(posedge clk);
      #0.5 s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  task read_registers;
    integer index;
    begin
      for (index = 0; index < REGISTERS; index = index + 1) begin
        apb_read_check(REG_OFFSETS[12*index+:12], REG_RESET[32*index+:32], 1'b0);
      end
      apb_read_check(12'h004, 32'd0, 1'b1);
      apb_read_check(12'h008, 32'd0, 1'b1);
    end
  endtask

  // Counts of the monitor after the first access
  task check_count;
    input integer count_now;
    input integer count_wanted;
    input [8*24-1:0] name;
    begin
      if (count_now < count_wanted) begin
        errors = errors + 1;
        $display("cycle %0d: %0s seen %0d times, expected %0d", cycle, name, count_now,
                 count_wanted);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  integer waited;

  initial begin
    drive_idle;
    cycle = 0;
    unknown_cycles = 0;
    low_in_reset_errors = 0;
    ready_cycle = -1;
    credit_count = 0;
    read_requests = 0;
    comp_acks = 0;
    snoop_responses = 0;
    core_responses = 0;
    register_reads = 0;
    register_errors = 0;
    errors = 0;
    in_reset = 1'b1;
    monitor_on = 1'b0;

    // Reset held, every control but s_apb_pslverr must settle low
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    in_reset   = 1'b0;
    monitor_on = 1'b1;
    cycle      = 0;

    // Idle out of reset, every control known each cycle
    repeat (RUN_CYCLES) @(posedge clk);
    read_registers;

    // First access: a read miss granted in E, then a snoop of an absent line
    @(posedge clk);
    #0.5 m_req_crd = 1'b1;
    m_rsp_crd = 1'b1;
    @(posedge clk);
    #0.5 m_req_crd = 1'b0;
    @(posedge clk);
    #0.5 m_rsp_crd = 1'b0;
    s_core_req_valid = 1'b1;
    s_core_req_op    = OP_LOAD;
    s_core_req_id    = 6'd9;
    s_core_req_addr  = LOAD_ADDR;
    s_core_req_size  = SIZE_64;
    @(negedge clk);
    waited = 0;
    while (s_core_req_ready !== 1'b1 && waited < WAIT_CYCLES) begin
      waited = waited + 1;
      @(negedge clk);
    end
    @(posedge clk);
    #0.5 s_core_req_valid = 1'b0;

    waited = 0;
    @(negedge clk);
    while (m_req_valid !== 1'b1 && waited < WAIT_CYCLES) begin
      waited = waited + 1;
      @(negedge clk);
    end
    if (m_req_valid !== 1'b1 || m_req_op !== REQ_READ_SHARED
        || m_req_line !== LOAD_ADDR[PADDR_WIDTH-1:6]) begin
      errors = errors + 1;
      $display("cycle %0d: request valid %b op %0d line %h, expected ReadShared of %h", cycle,
               m_req_valid, m_req_op, m_req_line, LOAD_ADDR[PADDR_WIDTH-1:6]);
    end
    @(posedge clk);
    #0.5 s_dat_valid = 1'b1;
    s_dat_txn   = m_req_txn;
    s_dat_line  = LOAD_ADDR[PADDR_WIDTH-1:6];
    s_dat_state = STATE_E;
    s_dat_beat  = 1'b0;
    s_dat_data  = {8{32'h5a5a_0f0f}};
    @(posedge clk);
    #0.5 s_dat_beat = 1'b1;
    @(posedge clk);
    #0.5 s_dat_valid = 1'b0;
    s_snp_valid = 1'b1;
    s_snp_op    = SNP_SHARED;
    s_snp_txn   = SNOOP_TXN;
    s_snp_line  = SNOOP_LINE;
    @(posedge clk);
    #0.5 s_snp_valid = 1'b0;

    repeat (200) @(posedge clk);
    check_count(read_requests, 1, "ReadShared");
    check_count(core_responses, 2, "core response");
    check_count(comp_acks, 1, "CompAck");
    check_count(snoop_responses, 1, "SnpResp");
    read_registers;

    $display("gls reset: reset cycles with a control high or unknown %0d", low_in_reset_errors);
    $display("gls reset: cycles with an unknown control %0d of %0d", unknown_cycles, cycle);
    $display("gls reset: s_core_req_ready first high at cycle %0d", ready_cycle);
    $display("gls reset: cycles returning an inbound credit %0d", credit_count);
    $display("gls reset: registers read %0d, wrong or unknown %0d", register_reads,
             register_errors);
    $display("gls reset: first access ReadShared %0d, core responses %0d, CompAck %0d, SnpResp %0d",
             read_requests, core_responses, comp_acks, snoop_responses);
    if (low_in_reset_errors == 0 && unknown_cycles == 0 && ready_cycle >= 0 && credit_count > 0
        && register_errors == 0 && errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
