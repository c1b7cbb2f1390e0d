// ============================================================================
// jl2_core_drv.sv : core request driver and response checker
// ============================================================================
`include "jl2_defs.vh"

module jl2_core_drv #(
    parameter int PADDR_WIDTH = 48,
    parameter int CACHE       = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // core request
    output logic                   s_core_req_valid,
    input  logic                   s_core_req_ready,
    output logic [            3:0] s_core_req_op,
    output logic [            5:0] s_core_req_id,
    output logic [PADDR_WIDTH-1:0] s_core_req_addr,
    output logic [            2:0] s_core_req_size,
    output logic [          255:0] s_core_req_wdata,
    output logic [           31:0] s_core_req_wstrb,
    output logic [            3:0] s_core_req_amo,
    // core response
    input  logic                   s_core_rsp_valid,
    output logic                   s_core_rsp_ready,
    input  logic [            5:0] s_core_rsp_id,
    input  logic [            1:0] s_core_rsp_status,
    input  logic [          255:0] s_core_rsp_data,
    input  logic                   s_core_rsp_beat,
    input  logic                   s_core_rsp_last,
    // line-loss notice
    input  logic                   m_core_inv_valid,
    input  logic [PADDR_WIDTH-7:0] m_core_inv_line
);
  import jl2_tb_pkg::*;

  // ==========================================================================
  // State
  // ==========================================================================
  core_req_t          cur;
  bit                 cur_valid;
  int                 gap;
  core_req_t          outstanding [NUM_IDS];
  bit                 busy        [NUM_IDS];
  core_result_t       partial     [NUM_IDS];
  bit                 ready_seen;

  // Held response for the stability check
  bit                 rsp_wait;
  bit           [5:0] held_id;
  bit           [1:0] held_status;
  beat_t              held_data;
  bit                 held_beat;
  bit                 held_last;

  bit                 trace;
  initial trace = $test$plusargs("TRACE");

  function automatic string who();
    return $sformatf("cache %0d", CACHE);
  endfunction

  function automatic bit op_has_data(bit [3:0] op);
    return op == `JL2_OP_LOAD || op == `JL2_OP_LR || op == `JL2_OP_AMO;
  endfunction

  // Retire a request as lost to reset
  function automatic void lose(core_req_t r);
    core_result_t res;
    res = '{default: 0};
    res.done = 1;
    res.status = STATUS_LOST;
    if (r.keep) results[r.ticket] = res;
    id_busy[CACHE][r.id] = 0;
    in_flight[CACHE]--;
  endfunction

  // ==========================================================================
  // Request side
  // ==========================================================================
  task automatic drive_idle();
    s_core_req_valid <= 1'b0;
    s_core_req_op    <= 4'($urandom);
    s_core_req_id    <= 6'($urandom);
    s_core_req_addr  <= PADDR_WIDTH'({$urandom, $urandom});
    s_core_req_size  <= 3'($urandom);
    s_core_req_wdata <= {8{$urandom}};
    s_core_req_wstrb <= $urandom;
    s_core_req_amo   <= 4'($urandom);
  endtask

  task automatic drive_req(core_req_t r);
    s_core_req_valid <= 1'b1;
    s_core_req_op    <= r.op;
    s_core_req_id    <= r.id;
    s_core_req_addr  <= r.addr[PADDR_WIDTH-1:0];
    s_core_req_size  <= r.size;
    s_core_req_wdata <= r.wdata;
    s_core_req_wstrb <= r.wstrb;
    s_core_req_amo   <= r.amo;
  endtask

  function automatic int draw_gap();
    if (cfg.req_gap_pct > 0 && ($urandom % 100) < cfg.req_gap_pct)
      return 1 + int'($urandom % ((cfg.req_gap_max > 0) ? cfg.req_gap_max : 1));
    return 0;
  endfunction

  // ==========================================================================
  // Response side
  // ==========================================================================
  function automatic void take_beat();
    core_req_t r;
    bit [5:0] id;
    bit expect_beat;
    id = s_core_rsp_id;
    if (trace)
      $display(
          "[%0d] core c%0d response id %0d status %0d beat %0d last %0d data %h",
          cycle,
          CACHE,
          id,
          s_core_rsp_status,
          s_core_rsp_beat,
          s_core_rsp_last,
          s_core_rsp_data
      );
    if (!busy[id]) begin
      tb_error($sformatf("%s: response for id %0d with no request outstanding", who(), id));
      return;
    end
    r = outstanding[id];
    if (partial[id].beats == 0) begin
      partial[id].first_cycle = cycle;
      partial[id].status = {1'b0, s_core_rsp_status};
      partial[id].first_beat = s_core_rsp_beat;
    end else if ({1'b0, s_core_rsp_status} != partial[id].status) begin
      tb_error($sformatf("%s: id %0d status changed between beats", who(), id));
    end
    partial[id].beats++;
    partial[id].last_cycle = cycle;
    if (s_core_rsp_beat) partial[id].data[511:256] = s_core_rsp_data;
    else partial[id].data[255:0] = s_core_rsp_data;

    // Beat order and last flag
    if (s_core_rsp_status == `JL2_RSP_SC_FAIL && r.op != `JL2_OP_SC)
      tb_error($sformatf("%s: id %0d op %0d answered SC_FAIL", who(), id, r.op));
    if (s_core_rsp_status == `JL2_RSP_ERROR) begin
      if (partial[id].beats > 2)
        tb_error($sformatf("%s: id %0d error response too long", who(), id));
    end else if (r.op == `JL2_OP_LOAD && r.size == `JL2_SIZE_64) begin
      expect_beat = (partial[id].beats == 1) ? r.addr[5] : !r.addr[5];
      if (s_core_rsp_beat != expect_beat)
        tb_error($sformatf(
                 "%s: id %0d 64-byte load beat %0d arrived as beat %0d",
                 who(),
                 id,
                 expect_beat,
                 s_core_rsp_beat
                 ));
      if (s_core_rsp_last != (partial[id].beats == 2))
        tb_error($sformatf(
                 "%s: id %0d 64-byte load last flag %0d on beat %0d",
                 who(),
                 id,
                 s_core_rsp_last,
                 partial[id].beats
                 ));
    end else begin
      if (op_has_data(r.op) && s_core_rsp_beat != r.addr[5])
        tb_error(
            $sformatf(
            "%s: id %0d data beat %0d for address beat %0d", who(), id, s_core_rsp_beat, r.addr[5]
            ));
      if (!s_core_rsp_last)
        tb_error($sformatf("%s: id %0d op %0d response without last", who(), id, r.op));
    end

    // Completion
    if (s_core_rsp_last || partial[id].beats >= 2) begin
      if (r.keep) results[r.ticket] = partial[id];
      busy[id] = 0;
      id_busy[CACHE][id] = 0;
      in_flight[CACHE]--;
    end
  endfunction

  // ==========================================================================
  // Clocked behaviour
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      if (cur_valid) lose(cur);
      cur_valid = 0;
      for (int i = 0; i < NUM_IDS; i++) begin
        if (busy[i]) lose(outstanding[i]);
        busy[i] = 0;
      end
      ready_seen = 0;
      rsp_wait = 0;
      gap = 0;
      drive_idle();
      s_core_rsp_ready <= 1'b0;
    end else begin
      // No transfer while the cache is still in reset
      if (s_core_req_ready) begin
        if (!ready_seen) ready_cycle[CACHE] = cycle;
        ready_seen = 1;
      end

      // Acceptance
      if (cur_valid && s_core_req_valid && s_core_req_ready) begin
        if (trace)
          $display(
              "[%0d] core c%0d accept id %0d op %0d addr 0x%0h size %0d amo %0d strb %h",
              cycle,
              CACHE,
              cur.id,
              cur.op,
              cur.addr,
              cur.size,
              cur.amo,
              cur.wstrb
          );
        if (busy[cur.id])
          tb_error($sformatf("%s: id %0d reused before its response", who(), cur.id));
        outstanding[cur.id] = cur;
        busy[cur.id] = 1;
        partial[cur.id] = '{default: 0};
        partial[cur.id].done = 1;
        partial[cur.id].accept_cycle = cycle;
        cur_valid = 0;
        gap = draw_gap();
      end

      // Response stability while stalled
      if (rsp_wait) begin
        if (!s_core_rsp_valid || s_core_rsp_id != held_id || s_core_rsp_status != held_status ||
            s_core_rsp_data != held_data || s_core_rsp_beat != held_beat ||
            s_core_rsp_last != held_last)
          tb_error($sformatf("%s: response changed while stalled (id %0d)", who(), held_id));
      end
      rsp_wait = s_core_rsp_valid && !s_core_rsp_ready;
      held_id = s_core_rsp_id;
      held_status = s_core_rsp_status;
      held_data = s_core_rsp_data;
      held_beat = s_core_rsp_beat;
      held_last = s_core_rsp_last;

      if (s_core_rsp_valid && s_core_rsp_ready) take_beat();

      // Line-loss notices
      if (m_core_inv_valid) inv_log[CACHE].push_back('{cycle, line_t'(m_core_inv_line)});

      // Next request
      if (!cur_valid && gap > 0) gap--;
      else if (!cur_valid && req_q[CACHE].size() > 0) begin
        cur = req_q[CACHE].pop_front();
        cur_valid = 1;
      end
      if (cur_valid) drive_req(cur);
      else drive_idle();

      s_core_rsp_ready <= !(cfg.rsp_stall_pct > 0 && ($urandom % 100) < cfg.rsp_stall_pct);
    end
  end

  // Ready stays low through reset
  bit rst_prev;
  always @(posedge clk) begin
    rst_prev <= rst_n;
    if (!rst_n && !rst_prev && s_core_req_ready)
      tb_error($sformatf("%s: s_core_req_ready high during reset", who()));
  end

endmodule
