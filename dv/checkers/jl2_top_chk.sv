// ============================================================================
// jl2_top_chk.sv : port-level protocol assertions on jl2_top
// ============================================================================
`include "jl2_defs.vh"

module jl2_top_chk #(
    parameter int MSHRS        = 16,
    parameter int SNOOP_DEPTH  = 8,
    parameter int PADDR_WIDTH  = 48,
    // Cycles from the last fill beat to CompAck, not counting stalls below:
    // 6 + drain (3 + replay depth) + install wait under a snoop flood
    // (9 * MSHRS) + target wait (replay depth), plus the two link registers
    // and the response buffer refill after backpressure.
    parameter int RETIRE_BOUND = 6 + 3 + 2 * `JL2_REPLAY_DEPTH + 9 * MSHRS + 2 + `JL2_RSPQ_DEPTH,
    parameter int WATCHDOG     = 20000,
    // A reset under traffic clears the records before the watchdog can
    // fire, so anything open at a reset must be younger than this. Passing
    // runs reach 165 cycles here (363 for the snoop err_ovf drops), and a
    // message lost in the first 1,000 cycles of the random tests is older
    // than 2,000 at their reset.
    parameter int RESET_WAIT   = 2000
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            6:0] cfg_node_id,
    input logic                   s_core_req_valid,
    input logic                   s_core_req_ready,
    input logic [            3:0] s_core_req_op,
    input logic [            5:0] s_core_req_id,
    input logic [PADDR_WIDTH-1:0] s_core_req_addr,
    input logic [            2:0] s_core_req_size,
    input logic [          255:0] s_core_req_wdata,
    input logic [           31:0] s_core_req_wstrb,
    input logic [            3:0] s_core_req_amo,
    input logic                   s_core_rsp_valid,
    input logic                   s_core_rsp_ready,
    input logic [            5:0] s_core_rsp_id,
    input logic [            1:0] s_core_rsp_status,
    input logic [          255:0] s_core_rsp_data,
    input logic                   s_core_rsp_beat,
    input logic                   s_core_rsp_last,
    input logic                   m_core_inv_valid,
    input logic                   m_req_valid,
    input logic                   m_req_crd,
    input logic [            2:0] m_req_op,
    input logic [            5:0] m_req_txn,
    input logic [PADDR_WIDTH-7:0] m_req_line,
    input logic                   m_req_retain,
    input logic                   s_snp_valid,
    input logic                   s_snp_crd,
    input logic [            7:0] s_snp_txn,
    input logic                   m_rsp_valid,
    input logic                   m_rsp_crd,
    input logic                   m_rsp_op,
    input logic [            7:0] m_rsp_txn,
    input logic [PADDR_WIDTH-7:0] m_rsp_line,
    input logic [            2:0] m_rsp_state,
    input logic                   m_rsp_data,
    input logic                   m_rsp_dirty,
    input logic                   s_rsp_valid,
    input logic                   s_rsp_crd,
    input logic                   s_rsp_op,
    input logic [            5:0] s_rsp_txn,
    input logic [PADDR_WIDTH-7:0] s_rsp_line,
    input logic [            2:0] s_rsp_state,
    input logic                   m_dat_valid,
    input logic                   m_dat_crd,
    input logic                   m_dat_kind,
    input logic [            7:0] m_dat_txn,
    input logic [PADDR_WIDTH-7:0] m_dat_line,
    input logic [            2:0] m_dat_state,
    input logic                   s_dat_valid,
    input logic                   s_dat_crd,
    input logic [            5:0] s_dat_txn,
    input logic [PADDR_WIDTH-7:0] s_dat_line,
    input logic [            2:0] s_dat_state,
    input logic                   s_apb_pready,
    input logic                   irq
);

  localparam int LINE_W = PADDR_WIDTH - 6;
  localparam int SNP_CREDITS = SNOOP_DEPTH;
  localparam int RSP_CREDITS = `JL2_SRSP_DEPTH;
  localparam int DAT_CREDITS = 2 * MSHRS;
  localparam int TXNS = 64;

  longint cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Valid/ready stability
  // ==========================================================================
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_core_req_valid && !s_core_req_ready |=> s_core_req_valid &&
      $stable(
      {s_core_req_op, s_core_req_id, s_core_req_addr, s_core_req_size,
               s_core_req_wdata, s_core_req_wstrb, s_core_req_amo}
  ))
  else $error("%m cycle %0d: core request changed while stalled", cycle);

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_core_rsp_valid && !s_core_rsp_ready |=> s_core_rsp_valid &&
      $stable(
      {s_core_rsp_id, s_core_rsp_status, s_core_rsp_data, s_core_rsp_beat, s_core_rsp_last}
  ))
  else
    $error(
        "%m cycle %0d: core response id %0d changed or dropped while stalled",
        cycle,
        $past(
            s_core_rsp_id
        )
    );

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_core_rsp_valid |-> !$isunknown(
      {s_core_rsp_id, s_core_rsp_status, s_core_rsp_beat, s_core_rsp_last}
  ))
  else $error("%m cycle %0d: unknown core response fields", cycle);

  a_links_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_req_valid,
        m_rsp_valid,
        m_dat_valid,
        s_snp_crd,
        s_rsp_crd,
        s_dat_crd,
        s_core_req_ready,
        s_core_rsp_valid
      }
  ))
  else $error("%m cycle %0d: unknown valid or credit output", cycle);

  // ==========================================================================
  // Outbound credits
  // ==========================================================================
  // A message may use only credits returned in earlier cycles.
  int req_credit_reg;
  int rsp_credit_reg;
  int dat_credit_reg;

  function automatic int credit_next(input int count, input logic crd, input logic valid);
    int next;
    next = count + int'(crd) - int'(valid);
    return (next > `JL2_CRD_MAX) ? `JL2_CRD_MAX : next;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_credit_reg <= 0;
      rsp_credit_reg <= 0;
      dat_credit_reg <= 0;
    end else begin
      req_credit_reg <= credit_next(req_credit_reg, m_req_crd, m_req_valid);
      rsp_credit_reg <= credit_next(rsp_credit_reg, m_rsp_crd, m_rsp_valid);
      dat_credit_reg <= credit_next(dat_credit_reg, m_dat_crd, m_dat_valid);
    end
  end

  a_req_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> req_credit_reg > 0)
  else $error("%m cycle %0d: request sent with no credit", cycle);

  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> rsp_credit_reg > 0)
  else $error("%m cycle %0d: response sent with no credit", cycle);

  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_dat_valid |-> dat_credit_reg > 0)
  else $error("%m cycle %0d: data beat sent with no credit", cycle);

  // ==========================================================================
  // Inbound credits
  // ==========================================================================
  // Credits held by the home never exceed the buffer behind the link.
  int snp_held_reg;
  int rsp_held_reg;
  int dat_held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_held_reg <= 0;
      rsp_held_reg <= 0;
      dat_held_reg <= 0;
    end else begin
      snp_held_reg <= snp_held_reg + int'(s_snp_crd) - int'(s_snp_valid);
      rsp_held_reg <= rsp_held_reg + int'(s_rsp_crd) - int'(s_rsp_valid);
      dat_held_reg <= dat_held_reg + int'(s_dat_crd) - int'(s_dat_valid);
    end
  end

  a_snp_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) snp_held_reg <= SNP_CREDITS)
  else
    $error(
        "%m cycle %0d: %0d snoop credits out, buffer holds %0d", cycle, snp_held_reg, SNP_CREDITS
    );

  a_rsp_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_held_reg <= RSP_CREDITS)
  else
    $error(
        "%m cycle %0d: %0d response credits out, buffer holds %0d", cycle, rsp_held_reg, RSP_CREDITS
    );

  a_dat_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dat_held_reg <= DAT_CREDITS)
  else
    $error(
        "%m cycle %0d: %0d data credits out, buffer holds %0d", cycle, dat_held_reg, DAT_CREDITS
    );

  // ==========================================================================
  // One response per request ID
  // ==========================================================================
  logic   [      63:0] id_open_reg;
  longint              id_since                                        [64];
  logic   [       3:0] id_op                                           [64];
  logic   [LINE_W-1:0] id_line                                         [64];

  wire                 req_fire = s_core_req_valid && s_core_req_ready;
  wire                 rsp_fire = s_core_rsp_valid && s_core_rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_open_reg <= '0;
    end else begin
      if (rsp_fire && s_core_rsp_last) id_open_reg[s_core_rsp_id] <= 1'b0;
      if (req_fire) begin
        id_open_reg[s_core_req_id] <= 1'b1;
        id_since[s_core_req_id] <= cycle;
        id_op[s_core_req_id] <= s_core_req_op;
        id_line[s_core_req_id] <= s_core_req_addr[PADDR_WIDTH-1:6];
      end
    end
  end

  a_rsp_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> id_open_reg[s_core_rsp_id])
  else $error("%m cycle %0d: response for id %0d with no request open", cycle, s_core_rsp_id);

  a_id_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_fire |-> !id_open_reg[s_core_req_id] ||
      (rsp_fire && s_core_rsp_last && s_core_rsp_id == s_core_req_id))
  else $error("%m cycle %0d: id %0d reused before its response", cycle, s_core_req_id);

  // ==========================================================================
  // Fabric transactions
  // ==========================================================================
  typedef enum logic [2:0] {
    TXN_IDLE,
    TXN_WAIT_GRANT,  // ReadShared, ReadUnique or Upgrade sent
    TXN_WAIT_ACK,    // grant in, CompAck due
    TXN_WAIT_WBACK,  // Writeback sent
    TXN_WB_DATA      // WbAck in, two beats due
  } txn_phase_e;

  txn_phase_e txn_phase[TXNS];
  logic [LINE_W-1:0] txn_line[TXNS];
  logic txn_retain[TXNS];
  logic [1:0] txn_beats[TXNS];
  longint txn_since[TXNS];
  int txn_retire[TXNS];
  int txn_allow[TXNS];

  // Line ownership seen at the ports
  bit own_token[longint];
  bit own_dirty[longint];
  longint own_since[longint];

  // Snoops in progress
  bit snp_open[256];
  bit snp_answered[256];
  bit snp_data[256];
  int snp_beats[256];
  longint snp_since[256];

  int retire_max;
  int fails;

  // Stall cycles that the retire bound does not count
  wire retire_stall = (s_core_rsp_valid && !s_core_rsp_ready) || (rsp_credit_reg == 0) ||
      (m_rsp_valid && m_rsp_op == `JL2_MRSP_SNPRESP);

  // Tests that inject fabric protocol errors make the port bookkeeping
  // unreliable, so its checks are suspended while they run.
  function automatic void fail(input string msg);
    if (jl2_tb_pkg::expect_proto_err > 0) return;
    fails++;
    $error("%m cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit lr_open(input logic [LINE_W-1:0] line);
    for (int i = 0; i < 64; i++)
    if (id_open_reg[i] && id_op[i] == `JL2_OP_LR && id_line[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void take_token(input longint line, input bit dirty);
    own_token[line] = 1'b1;
    own_dirty[line] = dirty;
    own_since[line] = cycle;
  endfunction

  function automatic void drop_token(input longint line);
    own_token.delete(line);
    own_dirty.delete(line);
  endfunction

  // Waits cut short by a reset
  bit     rst_n_prev;
  int     reset_opens;
  longint reset_oldest[3];

  function automatic void note_reset_wait(int kind, longint since, string what);
    longint age;
    age = cycle - since;
    reset_opens++;
    if (age > reset_oldest[kind]) reset_oldest[kind] = age;
    if (age > longint'(RESET_WAIT))
      fail($sformatf("reset with %s open for %0d cycles, bound %0d", what, age, RESET_WAIT));
  endfunction

  function automatic void check_reset_waits();
    reset_opens  = 0;
    reset_oldest = '{0, 0, 0};

    for (int i = 0; i < 64; i++)
    if (id_open_reg[i])
      note_reset_wait(0, id_since[i], $sformatf(
                      "core request id %0d op %0d line 0x%0h", i, id_op[i], id_line[i]));

    for (int t = 0; t < TXNS; t++)
    if (txn_phase[t] != TXN_IDLE)
      note_reset_wait(1, txn_since[t], $sformatf("fabric txn %0d line 0x%0h", t, txn_line[t]));

    for (int s = 0; s < 256; s++)
    if (snp_open[s]) note_reset_wait(2, snp_since[s], $sformatf("snoop id %0d", s));

    if (reset_opens > 0)
      $display("%m cycle %0d: reset with %0d open, oldest request %0d, txn %0d, snoop %0d cycles",
               cycle, reset_opens, reset_oldest[0], reset_oldest[1], reset_oldest[2]);
  endfunction

  initial begin
    retire_max = 0;
    fails = 0;
    rst_n_prev = 1'b0;
  end

  // verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      if (rst_n_prev) check_reset_waits();
      for (int t = 0; t < TXNS; t++) txn_phase[t] = TXN_IDLE;
      for (int s = 0; s < 256; s++) snp_open[s] = 1'b0;
      own_token.delete();
      own_dirty.delete();
      own_since.delete();
    end else begin
      // ----------------------------------------------------------------------
      // Inbound grants and acknowledgements
      // ----------------------------------------------------------------------
      if (s_dat_valid && !s_dat_txn[`JL2_TXN_VICTIM_BIT] &&
          txn_phase[s_dat_txn] == TXN_WAIT_GRANT && txn_line[s_dat_txn] == s_dat_line) begin
        txn_beats[s_dat_txn] = txn_beats[s_dat_txn] + 1;
        if (txn_beats[s_dat_txn] == 2) begin
          txn_phase[s_dat_txn]  = TXN_WAIT_ACK;
          txn_retire[s_dat_txn] = 0;
          txn_allow[s_dat_txn]  = RETIRE_BOUND + (lr_open(s_dat_line) ? `JL2_LR_HOLD_LIMIT : 0);
          if (s_dat_state == `JL2_ST_E || s_dat_state == `JL2_ST_M)
            take_token(longint'(s_dat_line), s_dat_state == `JL2_ST_M);
          else drop_token(longint'(s_dat_line));
        end
      end

      if (s_rsp_valid && s_rsp_op == `JL2_SRSP_UPGGRANT && !s_rsp_txn[`JL2_TXN_VICTIM_BIT] &&
          txn_phase[s_rsp_txn] == TXN_WAIT_GRANT && txn_line[s_rsp_txn] == s_rsp_line &&
          txn_beats[s_rsp_txn] == 0) begin
        txn_phase[s_rsp_txn]  = TXN_WAIT_ACK;
        txn_retire[s_rsp_txn] = 0;
        txn_allow[s_rsp_txn]  = RETIRE_BOUND + (lr_open(s_rsp_line) ? `JL2_LR_HOLD_LIMIT : 0);
        take_token(longint'(s_rsp_line), s_rsp_state == `JL2_ST_M || (own_dirty.exists(
                   longint'(s_rsp_line)) && own_dirty[longint'(s_rsp_line)]));
      end

      if (s_rsp_valid && s_rsp_op == `JL2_SRSP_WBACK && txn_phase[s_rsp_txn] == TXN_WAIT_WBACK &&
          txn_line[s_rsp_txn] == s_rsp_line) begin
        txn_phase[s_rsp_txn] = TXN_WB_DATA;
        txn_beats[s_rsp_txn] = 0;
      end

      if (s_snp_valid) begin
        if (snp_open[s_snp_txn] && !snp_answered[s_snp_txn])
          fail($sformatf("snoop id %0d arrived while still unanswered", s_snp_txn));
        snp_open[s_snp_txn] = 1'b1;
        snp_answered[s_snp_txn] = 1'b0;
        snp_data[s_snp_txn] = 1'b0;
        snp_beats[s_snp_txn] = 0;
        snp_since[s_snp_txn] = cycle;
      end

      // ----------------------------------------------------------------------
      // Outbound requests
      // ----------------------------------------------------------------------
      if (m_req_valid) begin
        if (txn_phase[m_req_txn] != TXN_IDLE)
          fail($sformatf("request txn %0d sent while that txn is still open", m_req_txn));
        for (int t = 0; t < TXNS; t++)
        if (txn_phase[t] != TXN_IDLE && txn_line[t] == m_req_line && t != int'(m_req_txn))
          fail($sformatf(
               "request op %0d txn %0d for line 0x%0h while txn %0d of the line is open",
               m_req_op,
               m_req_txn,
               m_req_line,
               t
               ));
        txn_line[m_req_txn]   = m_req_line;
        txn_retain[m_req_txn] = m_req_retain;
        txn_beats[m_req_txn]  = 0;
        txn_since[m_req_txn]  = cycle;
        case (m_req_op)
          `JL2_REQ_RS, `JL2_REQ_RU, `JL2_REQ_UPG: begin
            if (m_req_txn[`JL2_TXN_VICTIM_BIT])
              fail($sformatf("read or upgrade with victim txn %0d", m_req_txn));
            txn_phase[m_req_txn] = TXN_WAIT_GRANT;
          end
          `JL2_REQ_WB: txn_phase[m_req_txn] = TXN_WAIT_WBACK;
          `JL2_REQ_EVC: begin
            if (own_token.exists(longint'(m_req_line)) && own_dirty[longint'(m_req_line)])
              fail($sformatf("EvictClean of line 0x%0h that holds dirty data", m_req_line));
            drop_token(longint'(m_req_line));
            txn_phase[m_req_txn] = TXN_IDLE;
          end
          default: fail($sformatf("request with unknown op %0d", m_req_op));
        endcase
      end

      // ----------------------------------------------------------------------
      // Outbound responses
      // ----------------------------------------------------------------------
      if (m_rsp_valid && m_rsp_op == `JL2_MRSP_COMPACK) begin
        if (m_rsp_txn[7:6] != 2'b00 || txn_phase[m_rsp_txn[5:0]] != TXN_WAIT_ACK ||
            txn_line[m_rsp_txn[5:0]] != m_rsp_line)
          fail($sformatf("CompAck txn %0d line 0x%0h with no grant waiting", m_rsp_txn, m_rsp_line
               ));
        else txn_phase[m_rsp_txn[5:0]] = TXN_IDLE;
      end

      if (m_rsp_valid && m_rsp_op == `JL2_MRSP_SNPRESP) begin
        longint line;
        bit     owner;
        line  = longint'(m_rsp_line);
        owner = own_token.exists(line);
        if (!snp_open[m_rsp_txn] || snp_answered[m_rsp_txn])
          fail($sformatf("SnpResp id %0d with no snoop waiting", m_rsp_txn));
        snp_answered[m_rsp_txn] = 1'b1;
        snp_data[m_rsp_txn] = m_rsp_data;
        if (m_rsp_dirty != m_rsp_data)
          fail($sformatf(
               "SnpResp id %0d data %0d dirty %0d, snoop data is always dirty",
               m_rsp_txn,
               m_rsp_data,
               m_rsp_dirty
               ));
        if (m_rsp_dirty && !owner)
          fail($sformatf(
               "dirty snoop data for line 0x%0h from a cache that does not own it", m_rsp_line));
        if (m_rsp_state == `JL2_ST_O) begin
          if (!owner) fail($sformatf("SnpResp O for line 0x%0h without ownership", m_rsp_line));
          else own_dirty[line] = 1'b1;
        end else begin
          if (m_rsp_state != `JL2_ST_I && m_rsp_state != `JL2_ST_S)
            fail($sformatf("SnpResp final state %0d", m_rsp_state));
          if (owner && own_dirty[line] && !(m_rsp_data && m_rsp_dirty))
            fail($sformatf(
                 "snoop dropped dirty line 0x%0h (final state %0d, no dirty data)",
                 m_rsp_line,
                 m_rsp_state
                 ));
          drop_token(line);
        end
      end

      // ----------------------------------------------------------------------
      // Outbound data
      // ----------------------------------------------------------------------
      if (m_dat_valid && m_dat_kind == `JL2_MDAT_SNP) begin
        if (!snp_open[m_dat_txn] || snp_beats[m_dat_txn] >= 2 ||
            (snp_answered[m_dat_txn] && !snp_data[m_dat_txn]))
          fail($sformatf("snoop data id %0d not announced or beyond two beats", m_dat_txn));
        else snp_beats[m_dat_txn] = snp_beats[m_dat_txn] + 1;
      end

      if (m_dat_valid && m_dat_kind == `JL2_MDAT_WB) begin
        logic   [5:0] txn;
        longint       line;
        txn  = m_dat_txn[5:0];
        line = longint'(m_dat_line);
        if (m_dat_txn[7:6] != 2'b00 || txn_phase[txn] != TXN_WB_DATA || txn_line[txn] != m_dat_line)
          fail($sformatf("Writeback data txn %0d line 0x%0h without a WbAck", m_dat_txn, m_dat_line
               ));
        else begin
          if (m_dat_state == `JL2_ST_M || m_dat_state == `JL2_ST_O) begin
            if (!own_token.exists(line))
              fail($sformatf(
                   "dirty Writeback data for line 0x%0h from a cache that gave it away", m_dat_line
                   ));
          end else if (m_dat_state == `JL2_ST_I) begin
            if (own_token.exists(line) && own_dirty[line])
              fail($sformatf("Writeback of dirty line 0x%0h carries state I", m_dat_line));
          end else fail($sformatf("Writeback data with state %0d", m_dat_state));
          txn_beats[txn] = txn_beats[txn] + 1;
          if (txn_beats[txn] == 2) begin
            txn_phase[txn] = TXN_IDLE;
            if (txn_retain[txn] && m_dat_state == `JL2_ST_M) own_dirty[line] = 1'b0;
            else drop_token(line);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Stores performed under ownership make the line dirty
      // ----------------------------------------------------------------------
      if (rsp_fire && s_core_rsp_status == `JL2_RSP_OKAY && id_open_reg[s_core_rsp_id] &&
          (id_op[s_core_rsp_id] == `JL2_OP_STORE || id_op[s_core_rsp_id] == `JL2_OP_AMO ||
           id_op[s_core_rsp_id] == `JL2_OP_SC)) begin
        longint line;
        line = longint'(id_line[s_core_rsp_id]);
        if (own_token.exists(line) && own_since[line] < id_since[s_core_rsp_id])
          own_dirty[line] = 1'b1;
      end

      // ----------------------------------------------------------------------
      // Snoops finished
      // ----------------------------------------------------------------------
      for (int s = 0; s < 256; s++)
      if (snp_open[s] && snp_answered[s] && (!snp_data[s] || snp_beats[s] == 2)) snp_open[s] = 1'b0;

      // ----------------------------------------------------------------------
      // Retire bound and watchdog
      // ----------------------------------------------------------------------
      for (int t = 0; t < TXNS; t++) begin
        if (txn_phase[t] == TXN_WAIT_ACK) begin
          if (!retire_stall) txn_retire[t] = txn_retire[t] + 1;
          if (txn_retire[t] > retire_max) retire_max = txn_retire[t];
          if (txn_retire[t] == txn_allow[t] + 1)
            fail($sformatf(
                 "txn %0d line 0x%0h: no CompAck %0d cycles after its grant",
                 t,
                 txn_line[t],
                 txn_allow[t]
                 ));
        end
        if (txn_phase[t] != TXN_IDLE && cycle - txn_since[t] == longint'(WATCHDOG))
          fail($sformatf("fabric txn %0d line 0x%0h open for %0d cycles", t, txn_line[t], WATCHDOG
               ));
      end
      for (int s = 0; s < 256; s++)
      if (snp_open[s] && cycle - snp_since[s] == longint'(WATCHDOG))
        fail($sformatf("snoop id %0d unanswered for %0d cycles", s, WATCHDOG));
      for (int i = 0; i < 64; i++)
      if (id_open_reg[i] && cycle - id_since[i] == longint'(WATCHDOG))
        fail($sformatf("core request id %0d without response for %0d cycles", i, WATCHDOG));
    end
    rst_n_prev = rst_n;
  end
  // verilator lint_on BLKSEQ

  // ==========================================================================
  // Outputs in reset
  // ==========================================================================
  // Every valid, ready and credit output, s_apb_pready and irq are sampled in
  // each cycle with rst_n low, from power-up and from the first cycle of each
  // reset. The record goes to jl2_tb_pkg, and reset_outputs_low fails on it.
  localparam int QUIET_OUTPUTS = 11;

  logic [QUIET_OUTPUTS-1:0] quiet_out;
  bit   [QUIET_OUTPUTS-1:0] quiet_last;
  bit                       quiet_rst_last;
  int                       quiet_age;

  assign quiet_out = {
    s_core_req_ready,
    s_core_rsp_valid,
    m_core_inv_valid,
    m_req_valid,
    s_snp_crd,
    m_rsp_valid,
    s_rsp_crd,
    m_dat_valid,
    s_dat_crd,
    s_apb_pready,
    irq
  };

  function automatic string quiet_name(int i);
    case (i)
      10:      return "s_core_req_ready";
      9:       return "s_core_rsp_valid";
      8:       return "m_core_inv_valid";
      7:       return "m_req_valid";
      6:       return "s_snp_crd";
      5:       return "m_rsp_valid";
      4:       return "s_rsp_crd";
      3:       return "m_dat_valid";
      2:       return "s_dat_crd";
      1:       return "s_apb_pready";
      default: return "irq";
    endcase
  endfunction

  initial begin
    quiet_rst_last = 1'b1;
    quiet_last     = '0;
    quiet_age      = 0;
  end

  // verilator lint_off BLKSEQ  // monitor state is read back within the same cycle
  always @(posedge clk) begin
    int node;
    string high;
    node = int'(cfg_node_id);
    if (rst_n !== 1'b1 && node < jl2_tb_pkg::MAX_CACHES) begin
      quiet_age = quiet_rst_last ? 1 : quiet_age + 1;
      jl2_tb_pkg::reset_out_cycles[node]++;
      if (quiet_rst_last) begin
        jl2_tb_pkg::reset_out_firsts[node]++;
        for (int i = 0; i < QUIET_OUTPUTS; i++)
        if (quiet_last[i]) begin
          if (jl2_tb_pkg::reset_out_before.exists(quiet_name(i)))
            jl2_tb_pkg::reset_out_before[quiet_name(i)]++;
          else jl2_tb_pkg::reset_out_before[quiet_name(i)] = 1;
        end
      end
      high = "";
      for (int i = QUIET_OUTPUTS - 1; i >= 0; i--)
      if (quiet_out[i] !== 1'b0) begin
        jl2_tb_pkg::reset_out_faults++;
        high = {high, " ", quiet_name(i), "=", quiet_out[i] === 1'b1 ? "1" : "x"};
      end
      if (high != "" && jl2_tb_pkg::reset_out_log.size() < 32)
        jl2_tb_pkg::reset_out_log.push_back($sformatf(
            "cache %0d cycle %0d, cycle %0d of the reset:%s", node, jl2_tb_pkg::cycle, quiet_age,
            high));
    end
    for (int i = 0; i < QUIET_OUTPUTS; i++) quiet_last[i] = quiet_out[i] === 1'b1;
    quiet_rst_last = rst_n === 1'b1;
  end
  // verilator lint_on BLKSEQ

  // Checked in every test, the first cycle of each reset included
  a_reset_quiet :
  assert property (@(posedge clk) rst_n !== 1'b1 |-> quiet_out == '0)
  else $error("%m cycle %0d: output high in reset (%b)", cycle, quiet_out);

endmodule

bind jl2_top jl2_top_chk #(
    .MSHRS      (MSHRS),
    .SNOOP_DEPTH(SNOOP_DEPTH),
    .PADDR_WIDTH(PADDR_WIDTH)
) u_jl2_top_chk (.*);
