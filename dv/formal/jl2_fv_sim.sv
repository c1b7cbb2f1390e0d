// ============================================================================
// jl2_fv_sim.sv : random run of the formal harness in Verilator
// ============================================================================
module jl2_fv_sim;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic [1:0]       core_valid, core_line, core_take;
  logic [1:0][ 3:0] core_op, core_amo;
  logic [1:0][ 1:0] core_id, core_data;
  logic [1:0][ 5:0] core_offset;
  logic [1:0][ 2:0] core_size;
  logic [1:0][31:0] core_wstrb;
  logic             line_choice;
  logic [1:0][ 1:0] grant_data;
  logic [1:0][ 2:0] give_credit, take_message;
  logic [1:0]       send_message, first_beat, grant_shared;
  logic [1:0]       probe_start, probe_target, probe_op;
  logic [3:0]       pick;

  jl2_fv_top u_top (.*);

  // ==========================================================================
  // Free choices
  // ==========================================================================
  // Valid codes and aligned sizes are drawn most of the time, so that most
  // requests reach the fabric.
  int cycle = 0;

  always @(negedge clk) begin
    cycle++;
    core_valid   = 2'($urandom);
    core_line    = 2'($urandom);
    core_take    = 2'($urandom);
    line_choice  = 1'($urandom);
    send_message = 2'($urandom);
    first_beat   = 2'($urandom);
    grant_shared = 2'($urandom);
    probe_start  = ($urandom % 8 == 0) ? 2'($urandom) : 2'b00;
    probe_target = 2'($urandom);
    probe_op     = 2'($urandom);
    pick         = 4'($urandom);
    for (int c = 0; c < 2; c++) begin
      core_op[c]      = ($urandom % 4 == 0) ? 4'($urandom) : 4'($urandom % 9);
      core_amo[c]     = 4'($urandom % 9);
      core_id[c]      = 2'($urandom);
      core_data[c]    = 2'($urandom);
      core_offset[c]  = ($urandom % 2) ? 6'd0 : 6'd32;
      core_size[c]    = ($urandom % 2) ? 3'd5 : 3'd3;
      core_wstrb[c]   = $urandom | 32'd1;
      grant_data[c]   = 2'($urandom);
      give_credit[c]  = 3'($urandom);
      take_message[c] = 3'($urandom);
    end
    if (cycle > CYCLES) $finish;
  end

  // ==========================================================================
  // Property watch
  // ==========================================================================
  int requests = 0;
  int grants = 0;
  int writes = 0;
  int failures = 0;
  int longest_wait = 0;

  for (genvar c = 0; c < 2; c++) begin : g_wait
    for (genvar m = 0; m < 2; m++) begin : g_mshr
      always @(posedge clk)
        if (int'(u_top.g_cache[c].u_l2.u_jl2_retire_chk.g_entry[m].wait_reg) > longest_wait)
          longest_wait = int'(u_top.g_cache[c].u_l2.u_jl2_retire_chk.g_entry[m].wait_reg);
    end
  end

  always @(posedge clk) begin
    requests += int'(u_top.m_req_valid[0]) + int'(u_top.m_req_valid[1]);
    grants += int'(u_top.s_dat_valid[0]) + int'(u_top.s_dat_valid[1]);
    writes += int'(|u_top.memory_write);
    if (u_top.rst_n && u_top.walked) begin
      if (!u_top.single_owner) begin
        failures++;
        $display("cycle %0d: single ownership broken", cycle);
      end
      if (!u_top.dirty_once) begin
        failures++;
        $display("cycle %0d: dirty data dropped or kept twice", cycle);
      end
      if (!u_top.queued_silent) begin
        failures++;
        $display("cycle %0d: message for a queued line", cycle);
      end
      if (!u_top.invariants) begin
        failures++;
        $display("cycle %0d: invariant broken (directory %b, copies %b, dirty %b, stale %b)",
                 cycle, u_top.inv_directory, u_top.inv_copy_listed, u_top.inv_dirty_listed,
                 u_top.inv_stale_held);
        $display("cycle %0d: strengthening invariants %b, %s", cycle, u_top.strength_bits,
                 u_top.STRENGTH_NAMES);
      end
      if (u_top.home_error || |u_top.line_stray) begin
        failures++;
        $display("cycle %0d: home rule broken", cycle);
      end
    end
  end

  final begin
    $display("requests %0d grant beats %0d memory writes %0d longest retire wait %0d failures %0d",
             requests, grants, writes, longest_wait, failures);
    if (failures == 0 && requests > 0 && writes > 0) $display("PASS jl2_fv_sim");
    else $display("FAIL jl2_fv_sim");
  end

endmodule
