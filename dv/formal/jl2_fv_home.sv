// ============================================================================
// jl2_fv_home.sv : two-line directory home for the proofs
// ============================================================================
`include "jl2_defs.vh"

module jl2_fv_home #(
    parameter int SNP_CREDITS = 2,
    parameter int DAT_CREDITS = 4,
    parameter int QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Request link, one per cache
    input  logic [1:0]      req_valid,
    input  logic [1:0][2:0] req_op,
    input  logic [1:0][5:0] req_txn,
    input  logic [1:0]      req_idx,
    input  logic [1:0]      req_retain,
    output logic [1:0]      req_crd,

    // Response link from the caches
    input  logic [1:0]      rsp_valid,
    input  logic [1:0]      rsp_op,
    input  logic [1:0][7:0] rsp_txn,
    input  logic [1:0]      rsp_idx,
    input  logic [1:0][2:0] rsp_state,
    input  logic [1:0]      rsp_data,
    input  logic [1:0]      rsp_dirty,
    output logic [1:0]      rsp_crd,

    // Data link from the caches
    input  logic [1:0]      dat_valid,
    input  logic [1:0]      dat_kind,
    input  logic [1:0][7:0] dat_txn,
    input  logic [1:0]      dat_idx,
    input  logic [1:0][2:0] dat_state,
    output logic [1:0]      dat_crd,

    // Snoop link to the caches
    output logic [1:0]      snp_valid,
    output logic [1:0]      snp_op,
    output logic [1:0][7:0] snp_txn,
    output logic [1:0]      snp_idx,
    input  logic [1:0]      snp_crd,

    // Response link to the caches
    output logic [1:0]      hrsp_valid,
    output logic [1:0]      hrsp_op,
    output logic [1:0][5:0] hrsp_txn,
    output logic [1:0]      hrsp_idx,
    output logic [1:0][2:0] hrsp_state,
    input  logic [1:0]      hrsp_crd,

    // Data link to the caches
    output logic [1:0]      hdat_valid,
    output logic [1:0][5:0] hdat_txn,
    output logic [1:0]      hdat_idx,
    output logic [1:0][2:0] hdat_state,
    output logic [1:0]      hdat_beat,
    input  logic [1:0]      hdat_crd,

    // Free choices of timing and policy
    input logic [1:0][2:0] give_credit,
    input logic [1:0][2:0] take_message,
    input logic [1:0]      send_message,
    input logic [1:0]      first_beat,
    input logic [1:0]      grant_shared,
    input logic [1:0]      probe_start,
    input logic [1:0]      probe_target,
    input logic [1:0]      probe_op,
    input logic [3:0]      pick,

    // Bookkeeping for the checks
    output logic [1:0][1:0][1:0] dir_state,
    output logic [1:0]           line_active,
    output logic [1:0]           memory_write,
    output logic [1:0]           stray_write,
    output logic                 home_error,
    output logic                 queues_bounded
);

  // ==========================================================================
  // Encodings
  // ==========================================================================
  localparam logic [1:0] DIR_I = 2'd0;
  localparam logic [1:0] DIR_S = 2'd1;
  localparam logic [1:0] DIR_OWN = 2'd2;

  localparam logic [2:0] KIND_RS = 3'd0;
  localparam logic [2:0] KIND_RU = 3'd1;
  localparam logic [2:0] KIND_UPG = 3'd2;
  localparam logic [2:0] KIND_WB = 3'd3;
  localparam logic [2:0] KIND_PROBE = 3'd4;

  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_SNOOP = 3'd1;
  localparam logic [2:0] PH_GRANT = 3'd2;
  localparam logic [2:0] PH_ACK = 3'd3;
  localparam logic [2:0] PH_WBACK = 3'd4;
  localparam logic [2:0] PH_WBDATA = 3'd5;

  localparam int QW = $clog2(QUEUE_DEPTH + 1);

  // ==========================================================================
  // Inbound queues, one per cache and link
  // ==========================================================================
  typedef struct packed {
    logic [2:0] op;
    logic [5:0] txn;
    logic       idx;
    logic       retain;
  } req_t;

  typedef struct packed {
    logic       op;
    logic [7:0] txn;
    logic       idx;
    logic [2:0] state;
    logic       data;
    logic       dirty;
  } rsp_t;

  typedef struct packed {
    logic       kind;
    logic [7:0] txn;
    logic       idx;
    logic [2:0] state;
  } dat_t;

  req_t [1:0][QUEUE_DEPTH-1:0] reqq_reg;
  rsp_t [1:0][QUEUE_DEPTH-1:0] rspq_reg;
  dat_t [1:0][QUEUE_DEPTH-1:0] datq_reg;
  logic [1:0][QW-1:0] reqq_count_reg, rspq_count_reg, datq_count_reg;
  logic [1:0][QW-1:0] req_lent_reg, rsp_lent_reg, dat_lent_reg;

  // Credits held for the links toward each cache
  logic [1:0][3:0] snp_credit_reg, hrsp_credit_reg, hdat_credit_reg;

  // ==========================================================================
  // Line transactions and directory
  // ==========================================================================
  logic [1:0][2:0] phase_reg;
  logic [1:0][2:0] kind_reg;
  logic [1:0]      cache_reg;
  logic [1:0][5:0] txn_reg;
  logic [1:0]      retain_reg;
  logic [1:0]      snp_need_reg;
  logic [1:0]      snp_target_reg;
  logic [1:0]      snp_kind_reg;
  logic [1:0]      snp_sent_reg;
  logic [1:0]      snp_answered_reg;
  logic [1:0]      snp_data_reg;
  logic [1:0][1:0] snp_beats_reg;
  logic [1:0]      dirty_reg;
  logic [1:0]      dataless_reg;
  logic [1:0][1:0] beats_sent_reg;
  logic [1:0][2:0] grant_state_reg;
  logic [1:0][1:0] wb_beats_reg;
  logic [1:0][2:0] wb_state_reg;
  logic [1:0][1:0][1:0] dir_reg;
  logic            error_reg;
  logic [1:0]      first_beat_reg;

  // ==========================================================================
  // Next state
  // ==========================================================================
  logic [1:0][2:0] phase_next;
  logic [1:0][2:0] kind_next;
  logic [1:0]      cache_next;
  logic [1:0][5:0] txn_next;
  logic [1:0]      retain_next;
  logic [1:0]      snp_need_next;
  logic [1:0]      snp_target_next;
  logic [1:0]      snp_kind_next;
  logic [1:0]      snp_sent_next;
  logic [1:0]      snp_answered_next;
  logic [1:0]      snp_data_next;
  logic [1:0][1:0] snp_beats_next;
  logic [1:0]      dirty_next;
  logic [1:0]      dataless_next;
  logic [1:0][1:0] beats_sent_next;
  logic [1:0][2:0] grant_state_next;
  logic [1:0][1:0] wb_beats_next;
  logic [1:0][2:0] wb_state_next;
  logic [1:0][1:0][1:0] dir_next;
  logic            error_next;
  logic [1:0]      write_now;
  logic [1:0]      stray_now;

  req_t [1:0][QUEUE_DEPTH-1:0] reqq_next;
  rsp_t [1:0][QUEUE_DEPTH-1:0] rspq_next;
  dat_t [1:0][QUEUE_DEPTH-1:0] datq_next;
  logic [1:0][QW-1:0] reqq_count_next, rspq_count_next, datq_count_next;
  logic [1:0][QW-1:0] req_lent_next, rsp_lent_next, dat_lent_next;
  logic [1:0][3:0] snp_credit_next, hrsp_credit_next, hdat_credit_next;

  logic [1:0] req_pop, rsp_pop, dat_pop;
  logic [1:0] snp_want, grant_data_want, grant_rsp_want, wback_want;
  logic [1:0] snp_go, hdat_go, hrsp_go;
  logic [1:0] snp_line, hdat_line, hrsp_line;

  function automatic logic is_dirty(input logic [2:0] state);
    return (state == `JL2_ST_M) || (state == `JL2_ST_O);
  endfunction

  // Queue count less one
  function automatic logic [QW-1:0] dec(input logic [QW-1:0] value);
    return value - QW'(1);
  endfunction

  always_comb begin
    phase_next        = phase_reg;
    kind_next         = kind_reg;
    cache_next        = cache_reg;
    txn_next          = txn_reg;
    retain_next       = retain_reg;
    snp_need_next     = snp_need_reg;
    snp_target_next   = snp_target_reg;
    snp_kind_next     = snp_kind_reg;
    snp_sent_next     = snp_sent_reg;
    snp_answered_next = snp_answered_reg;
    snp_data_next     = snp_data_reg;
    snp_beats_next    = snp_beats_reg;
    dirty_next        = dirty_reg;
    dataless_next     = dataless_reg;
    beats_sent_next   = beats_sent_reg;
    grant_state_next  = grant_state_reg;
    wb_beats_next     = wb_beats_reg;
    wb_state_next     = wb_state_reg;
    dir_next          = dir_reg;
    error_next        = error_reg;
    write_now         = 2'b00;
    stray_now         = 2'b00;
    reqq_next         = reqq_reg;
    rspq_next         = rspq_reg;
    datq_next         = datq_reg;
    reqq_count_next   = reqq_count_reg;
    rspq_count_next   = rspq_count_reg;
    datq_count_next   = datq_count_reg;
    req_lent_next     = req_lent_reg;
    rsp_lent_next     = rsp_lent_reg;
    dat_lent_next     = dat_lent_reg;
    snp_credit_next   = snp_credit_reg;
    hrsp_credit_next  = hrsp_credit_reg;
    hdat_credit_next  = hdat_credit_reg;
    req_pop           = 2'b00;
    rsp_pop           = 2'b00;
    dat_pop           = 2'b00;

    // ------------------------------------------------------------------------
    // Answers from the caches
    // ------------------------------------------------------------------------
    for (int c = 0; c < 2; c++) begin
      if (rspq_count_reg[c] != 0 && take_message[c][1]) begin
        rsp_t m;
        logic l;
        m = rspq_reg[c][0];
        l = m.idx;
        rsp_pop[c] = 1'b1;
        if (m.op == `JL2_MRSP_COMPACK) begin
          if (phase_reg[l] == PH_ACK && cache_reg[l] == c && m.txn == {2'b00, txn_reg[l]})
            phase_next[l] = PH_IDLE;
          else error_next = 1'b1;
        end else begin
          if (phase_reg[l] != PH_SNOOP || !snp_sent_reg[l] || snp_answered_reg[l] ||
              snp_target_reg[l] != c || m.txn != {7'd0, l} || m.data != m.dirty)
            error_next = 1'b1;
          snp_answered_next[l] = 1'b1;
          snp_data_next[l] = m.data;
          if (m.dirty) begin
            if (m.state == `JL2_ST_I) dirty_next[l] = 1'b1;
            if (dir_reg[l][c] != DIR_OWN) error_next = 1'b1;
          end
          if (snp_kind_reg[l] == `JL2_SNP_INV && m.state != `JL2_ST_I) error_next = 1'b1;
          case (m.state)
            `JL2_ST_S: dir_next[l][c] = DIR_S;
            `JL2_ST_O: dir_next[l][c] = (m.dirty) ? DIR_OWN : DIR_S;
            default:   dir_next[l][c] = DIR_I;
          endcase
          if (m.state == `JL2_ST_O && !m.dirty) error_next = 1'b1;
        end
      end

      if (datq_count_reg[c] != 0 && take_message[c][2]) begin
        dat_t m;
        logic l;
        m = datq_reg[c][0];
        l = m.idx;
        dat_pop[c] = 1'b1;
        if (m.kind == `JL2_MDAT_SNP) begin
          if (phase_reg[l] != PH_SNOOP || !snp_sent_reg[l] || snp_target_reg[l] != c ||
              snp_beats_reg[l] == 2'd2)
            error_next = 1'b1;
          snp_beats_next[l] = snp_beats_reg[l] + 2'd1;
        end else begin
          if (phase_reg[l] != PH_WBDATA || cache_reg[l] != c || m.txn != {2'b00, txn_reg[l]})
            error_next = 1'b1;
          if (wb_beats_reg[l] == 2'd1 && wb_state_reg[l] != m.state) error_next = 1'b1;
          wb_beats_next[l] = wb_beats_reg[l] + 2'd1;
          wb_state_next[l] = m.state;
          if (wb_beats_reg[l] == 2'd1) begin
            // Memory takes dirty data from the owner only
            if (is_dirty(m.state) && dir_reg[l][c] == DIR_OWN) begin
              write_now[l] = 1'b1;
              if (retain_reg[l] && m.state == `JL2_ST_M) dir_next[l][c] = DIR_OWN;
              else if (retain_reg[l]) dir_next[l][c] = DIR_S;
              else dir_next[l][c] = DIR_I;
            end else if (is_dirty(m.state)) begin
              stray_now[l] = 1'b1;
            end
            phase_next[l] = PH_IDLE;
          end
        end
      end
    end

    // Snoop finished: memory takes dirty data that no grant carries on
    for (int l = 0; l < 2; l++) begin
      if (phase_reg[l] == PH_SNOOP &&
          (!snp_need_reg[l] ||
           (snp_answered_next[l] && (!snp_data_next[l] || snp_beats_next[l] == 2'd2)))) begin
        if (kind_reg[l] == KIND_PROBE || kind_reg[l] == KIND_RS) begin
          if (dirty_next[l]) write_now[l] = 1'b1;
          dirty_next[l] = 1'b0;
        end
        if (kind_reg[l] == KIND_PROBE) phase_next[l] = PH_IDLE;
        else phase_next[l] = PH_GRANT;
      end
    end

    // ------------------------------------------------------------------------
    // Sends toward the caches, one message per link and cycle
    // ------------------------------------------------------------------------
    for (int l = 0; l < 2; l++) begin
      snp_want[l] = phase_reg[l] == PH_SNOOP && snp_need_reg[l] && !snp_sent_reg[l] &&
          snp_credit_reg[snp_target_reg[l]] != 0;
      grant_data_want[l] = phase_reg[l] == PH_GRANT && !dataless_reg[l] &&
          hdat_credit_reg[cache_reg[l]] != 0;
      grant_rsp_want[l] = phase_reg[l] == PH_GRANT && dataless_reg[l] &&
          hrsp_credit_reg[cache_reg[l]] != 0;
      wback_want[l] = phase_reg[l] == PH_WBACK && hrsp_credit_reg[cache_reg[l]] != 0;
    end

    for (int c = 0; c < 2; c++) begin
      logic [1:0] cand;
      cand = '0;
      for (int l = 0; l < 2; l++) cand[l] = snp_want[l] && snp_target_reg[l] == c && send_message[l];
      snp_go[c] = |cand;
      snp_line[c] = cand[1] && (!cand[0] || pick[0]);

      cand = '0;
      for (int l = 0; l < 2; l++) cand[l] = grant_data_want[l] && cache_reg[l] == c && send_message[l];
      hdat_go[c] = |cand;
      hdat_line[c] = cand[1] && (!cand[0] || pick[1]);

      cand = '0;
      for (int l = 0; l < 2; l++)
      cand[l] = (grant_rsp_want[l] || wback_want[l]) && cache_reg[l] == c && send_message[l];
      hrsp_go[c] = |cand;
      hrsp_line[c] = cand[1] && (!cand[0] || pick[2]);
    end

    for (int c = 0; c < 2; c++) begin
      logic l;
      if (snp_go[c]) begin
        l = snp_line[c];
        snp_sent_next[l] = 1'b1;
        snp_credit_next[c] = snp_credit_next[c] - 4'd1;
      end

      if (hdat_go[c]) begin
        l = hdat_line[c];
        hdat_credit_next[c] = hdat_credit_next[c] - 4'd1;
        beats_sent_next[l] = beats_sent_reg[l] + 2'd1;
        if (beats_sent_reg[l] == 2'd1) begin
          phase_next[l] = PH_ACK;
          dirty_next[l] = 1'b0;
          dir_next[l][c] = (grant_state_reg[l] == `JL2_ST_S) ? DIR_S : DIR_OWN;
        end
      end

      if (hrsp_go[c]) begin
        l = hrsp_line[c];
        hrsp_credit_next[c] = hrsp_credit_next[c] - 4'd1;
        if (phase_reg[l] == PH_WBACK) begin
          phase_next[l] = PH_WBDATA;
        end else begin
          phase_next[l] = PH_ACK;
          dirty_next[l] = 1'b0;
          dir_next[l][c] = DIR_OWN;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Grant state, fixed when the snoop has finished
    // ------------------------------------------------------------------------
    for (int l = 0; l < 2; l++) begin
      if (phase_reg[l] == PH_GRANT && beats_sent_reg[l] == 2'd0) begin
        case (kind_reg[l])
          KIND_RS:
          grant_state_next[l] = (dir_reg[l][!cache_reg[l]] != DIR_I || grant_shared[l]) ?
              `JL2_ST_S : `JL2_ST_E;
          KIND_UPG:
          grant_state_next[l] = (dirty_reg[l] ||
                                 (dataless_reg[l] && dir_reg[l][cache_reg[l]] == DIR_OWN)) ?
              `JL2_ST_M : `JL2_ST_E;
          default: grant_state_next[l] = dirty_reg[l] ? `JL2_ST_M : `JL2_ST_E;
        endcase
      end
    end

    // ------------------------------------------------------------------------
    // Requests taken from the queue heads, one transaction per line
    // ------------------------------------------------------------------------
    begin
      logic [1:0] ready;
      logic       taker;
      logic       busy_line;
      for (int c = 0; c < 2; c++) begin
        ready[c] = reqq_count_reg[c] != 0 && take_message[c][0] &&
            phase_reg[reqq_reg[c][0].idx] == PH_IDLE;
      end
      // Both heads may name one idle line, then one waits
      if (ready[0] && ready[1] && reqq_reg[0][0].idx == reqq_reg[1][0].idx) begin
        ready[pick[3]] = 1'b0;
      end
      for (int c = 0; c < 2; c++) begin
        if (ready[c]) begin
          req_t m;
          logic l;
          logic other;
          m = reqq_reg[c][0];
          l = m.idx;
          other = !c;
          req_pop[c] = 1'b1;
          cache_next[l] = c;
          txn_next[l] = m.txn;
          retain_next[l] = m.retain;
          snp_target_next[l] = other;
          snp_sent_next[l] = 1'b0;
          snp_answered_next[l] = 1'b0;
          snp_data_next[l] = 1'b0;
          snp_beats_next[l] = 2'd0;
          dirty_next[l] = 1'b0;
          beats_sent_next[l] = 2'd0;
          wb_beats_next[l] = 2'd0;
          dataless_next[l] = 1'b0;
          case (m.op)
            `JL2_REQ_RS: begin
              kind_next[l] = KIND_RS;
              phase_next[l] = PH_SNOOP;
              snp_need_next[l] = dir_reg[l][other] == DIR_OWN;
              snp_kind_next[l] = `JL2_SNP_SHARED;
            end
            `JL2_REQ_RU, `JL2_REQ_UPG: begin
              kind_next[l] = (m.op == `JL2_REQ_RU) ? KIND_RU : KIND_UPG;
              phase_next[l] = PH_SNOOP;
              snp_need_next[l] = dir_reg[l][other] != DIR_I;
              snp_kind_next[l] = `JL2_SNP_INV;
              dataless_next[l] = m.op == `JL2_REQ_UPG && dir_reg[l][c] != DIR_I;
            end
            `JL2_REQ_WB: begin
              kind_next[l] = KIND_WB;
              phase_next[l] = PH_WBACK;
            end
            `JL2_REQ_EVC: begin
              if (dir_reg[l][c] != DIR_I) dir_next[l][c] = DIR_I;
            end
            default: error_next = 1'b1;
          endcase
        end
      end

      // Probe of a listed cache on an idle line
      for (int l = 0; l < 2; l++) begin
        busy_line = (ready[0] && reqq_reg[0][0].idx == l) || (ready[1] && reqq_reg[1][0].idx == l);
        if (phase_reg[l] == PH_IDLE && !busy_line && probe_start[l] &&
            dir_reg[l][probe_target[l]] != DIR_I) begin
          kind_next[l] = KIND_PROBE;
          phase_next[l] = PH_SNOOP;
          snp_need_next[l] = 1'b1;
          snp_target_next[l] = probe_target[l];
          snp_kind_next[l] = probe_op[l];
          snp_sent_next[l] = 1'b0;
          snp_answered_next[l] = 1'b0;
          snp_data_next[l] = 1'b0;
          snp_beats_next[l] = 2'd0;
          dirty_next[l] = 1'b0;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Queue bookkeeping and credits toward the caches
    // ------------------------------------------------------------------------
    for (int c = 0; c < 2; c++) begin
      if (req_pop[c]) begin
        for (int i = 0; i < QUEUE_DEPTH - 1; i++) reqq_next[c][i] = reqq_reg[c][i+1];
        reqq_count_next[c] = dec(reqq_count_reg[c]);
      end
      if (rsp_pop[c]) begin
        for (int i = 0; i < QUEUE_DEPTH - 1; i++) rspq_next[c][i] = rspq_reg[c][i+1];
        rspq_count_next[c] = dec(rspq_count_reg[c]);
      end
      if (dat_pop[c]) begin
        for (int i = 0; i < QUEUE_DEPTH - 1; i++) datq_next[c][i] = datq_reg[c][i+1];
        datq_count_next[c] = dec(datq_count_reg[c]);
      end

      if (req_valid[c]) begin
        if (req_lent_reg[c] == 0) error_next = 1'b1;
        req_lent_next[c] = req_lent_next[c] - QW'(1);
        reqq_next[c][reqq_count_next[c]] = '{op: req_op[c], txn: req_txn[c], idx: req_idx[c],
                                             retain: req_retain[c]};
        reqq_count_next[c] = reqq_count_next[c] + QW'(1);
      end
      if (rsp_valid[c]) begin
        if (rsp_lent_reg[c] == 0) error_next = 1'b1;
        rsp_lent_next[c] = rsp_lent_next[c] - QW'(1);
        rspq_next[c][rspq_count_next[c]] = '{op: rsp_op[c], txn: rsp_txn[c], idx: rsp_idx[c],
                                             state: rsp_state[c], data: rsp_data[c],
                                             dirty: rsp_dirty[c]};
        rspq_count_next[c] = rspq_count_next[c] + QW'(1);
      end
      if (dat_valid[c]) begin
        if (dat_lent_reg[c] == 0) error_next = 1'b1;
        dat_lent_next[c] = dat_lent_next[c] - QW'(1);
        datq_next[c][datq_count_next[c]] = '{kind: dat_kind[c], txn: dat_txn[c],
                                             idx: dat_idx[c], state: dat_state[c]};
        datq_count_next[c] = datq_count_next[c] + QW'(1);
      end

      // Credits are lent only against free queue slots
      req_crd[c] = give_credit[c][0] && reqq_count_next[c] + req_lent_next[c] < QUEUE_DEPTH;
      rsp_crd[c] = give_credit[c][1] && rspq_count_next[c] + rsp_lent_next[c] < QUEUE_DEPTH;
      dat_crd[c] = give_credit[c][2] && datq_count_next[c] + dat_lent_next[c] < QUEUE_DEPTH;
      if (req_crd[c]) req_lent_next[c] = req_lent_next[c] + QW'(1);
      if (rsp_crd[c]) rsp_lent_next[c] = rsp_lent_next[c] + QW'(1);
      if (dat_crd[c]) dat_lent_next[c] = dat_lent_next[c] + QW'(1);

      if (snp_crd[c]) snp_credit_next[c] = snp_credit_next[c] + 4'd1;
      if (hrsp_crd[c]) hrsp_credit_next[c] = hrsp_credit_next[c] + 4'd1;
      if (hdat_crd[c]) hdat_credit_next[c] = hdat_credit_next[c] + 4'd1;
      if (snp_credit_reg[c] > SNP_CREDITS || hrsp_credit_reg[c] > `JL2_SRSP_DEPTH ||
          hdat_credit_reg[c] > DAT_CREDITS)
        error_next = 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_reg        <= '0;
      kind_reg         <= '0;
      cache_reg        <= '0;
      txn_reg          <= '0;
      retain_reg       <= '0;
      snp_need_reg     <= '0;
      snp_target_reg   <= '0;
      snp_kind_reg     <= '0;
      snp_sent_reg     <= '0;
      snp_answered_reg <= '0;
      snp_data_reg     <= '0;
      snp_beats_reg    <= '0;
      dirty_reg        <= '0;
      dataless_reg     <= '0;
      beats_sent_reg   <= '0;
      grant_state_reg  <= '0;
      wb_beats_reg     <= '0;
      wb_state_reg     <= '0;
      dir_reg          <= '0;
      error_reg        <= 1'b0;
      reqq_reg         <= '0;
      rspq_reg         <= '0;
      datq_reg         <= '0;
      reqq_count_reg   <= '0;
      rspq_count_reg   <= '0;
      datq_count_reg   <= '0;
      req_lent_reg     <= '0;
      rsp_lent_reg     <= '0;
      dat_lent_reg     <= '0;
      snp_credit_reg   <= '0;
      hrsp_credit_reg  <= '0;
      hdat_credit_reg  <= '0;
      stray_write      <= '0;
    end else begin
      phase_reg        <= phase_next;
      kind_reg         <= kind_next;
      cache_reg        <= cache_next;
      txn_reg          <= txn_next;
      retain_reg       <= retain_next;
      snp_need_reg     <= snp_need_next;
      snp_target_reg   <= snp_target_next;
      snp_kind_reg     <= snp_kind_next;
      snp_sent_reg     <= snp_sent_next;
      snp_answered_reg <= snp_answered_next;
      snp_data_reg     <= snp_data_next;
      snp_beats_reg    <= snp_beats_next;
      dirty_reg        <= dirty_next;
      dataless_reg     <= dataless_next;
      beats_sent_reg   <= beats_sent_next;
      grant_state_reg  <= grant_state_next;
      wb_beats_reg     <= wb_beats_next;
      wb_state_reg     <= wb_state_next;
      dir_reg          <= dir_next;
      error_reg        <= error_next;
      reqq_reg         <= reqq_next;
      rspq_reg         <= rspq_next;
      datq_reg         <= datq_next;
      reqq_count_reg   <= reqq_count_next;
      rspq_count_reg   <= rspq_count_next;
      datq_count_reg   <= datq_count_next;
      req_lent_reg     <= req_lent_next;
      rsp_lent_reg     <= rsp_lent_next;
      dat_lent_reg     <= dat_lent_next;
      snp_credit_reg   <= snp_credit_next;
      hrsp_credit_reg  <= hrsp_credit_next;
      hdat_credit_reg  <= hdat_credit_next;
      stray_write      <= stray_now;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic l;
      l = snp_line[c];
      snp_valid[c] = snp_go[c];
      snp_op[c] = snp_kind_reg[l];
      snp_txn[c] = {7'd0, l};
      snp_idx[c] = l;

      l = hdat_line[c];
      hdat_valid[c] = hdat_go[c];
      hdat_txn[c] = txn_reg[l];
      hdat_idx[c] = l;
      hdat_state[c] = (beats_sent_reg[l] == 2'd0) ? grant_state_next[l] : grant_state_reg[l];
      hdat_beat[c] = (beats_sent_reg[l] == 2'd0) ? first_beat[l] : !first_beat_reg[l];

      l = hrsp_line[c];
      hrsp_valid[c] = hrsp_go[c];
      hrsp_op[c] = (phase_reg[l] == PH_WBACK) ? `JL2_SRSP_WBACK : `JL2_SRSP_UPGGRANT;
      hrsp_txn[c] = txn_reg[l];
      hrsp_idx[c] = l;
      hrsp_state[c] = grant_state_next[l];
    end
  end

  // First beat index of each grant
  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++)
    if (hdat_go[c] && beats_sent_reg[hdat_line[c]] == 2'd0)
      first_beat_reg[hdat_line[c]] <= first_beat[hdat_line[c]];
  end

  // A line is active while the home serves it or a message names it
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      line_active[l] = phase_reg[l] != PH_IDLE;
      for (int c = 0; c < 2; c++) begin
        for (int i = 0; i < QUEUE_DEPTH; i++) begin
          if (i < reqq_count_reg[c] && reqq_reg[c][i].idx == l) line_active[l] = 1'b1;
          if (i < rspq_count_reg[c] && rspq_reg[c][i].idx == l) line_active[l] = 1'b1;
          if (i < datq_count_reg[c] && datq_reg[c][i].idx == l) line_active[l] = 1'b1;
        end
      end
    end
  end

  // Queue and credit bounds, for the inductions
  always_comb begin
    queues_bounded = 1'b1;
    for (int c = 0; c < 2; c++) begin
      if (reqq_count_reg[c] + req_lent_reg[c] > QUEUE_DEPTH ||
          rspq_count_reg[c] + rsp_lent_reg[c] > QUEUE_DEPTH ||
          datq_count_reg[c] + dat_lent_reg[c] > QUEUE_DEPTH ||
          snp_credit_reg[c] > SNP_CREDITS || hrsp_credit_reg[c] > `JL2_SRSP_DEPTH ||
          hdat_credit_reg[c] > DAT_CREDITS)
        queues_bounded = 1'b0;
    end
    for (int l = 0; l < 2; l++) if (phase_reg[l] > PH_WBDATA) queues_bounded = 1'b0;
  end

  assign dir_state    = dir_reg;
  assign memory_write = write_now;
  assign home_error   = error_reg;

endmodule
