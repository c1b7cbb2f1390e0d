// ============================================================================
// tests_maint.svh : CLEAN, INVAL and rarely reached paths
// ============================================================================
// verilator lint_off UNUSEDSIGNAL  // results of blocking core tasks are often not needed

`define JL2_MT_C0 jl2_tb_top.g_cache[0].g_on

// ============================================================================
// State export
// ============================================================================
localparam int MT_IN_TAGS = 8;
localparam int MT_IN_VICTIM = 16;
localparam int MT_QUEUED = 32;

function automatic int mt_code(int c, line_t line);
  return jl2_ref_pkg::jl2_coh_line_state(c, longint'(line));
endfunction

// State as the home must see it: a queued line counts as I
function automatic bit [2:0] mt_state(int c, line_t line);
  int code;
  code = mt_code(c, line);
  if (code < 0 || (code & MT_QUEUED) != 0 || (code & (MT_IN_TAGS | MT_IN_VICTIM)) == 0)
    return `JL2_ST_I;
  return 3'(code & 7);
endfunction

function automatic string mt_state_str(int c, line_t line);
  int code;
  string s;
  code = mt_code(c, line);
  if (code < 0) return "?";
  case (code & 7)
    0: s = "I";
    1: s = "S";
    2: s = "E";
    3: s = "O";
    4: s = "M";
    default: s = "?";
  endcase
  if ((code & MT_IN_VICTIM) != 0) s = {s, "(victim)"};
  if ((code & MT_QUEUED) != 0) s = {s, "(queued)"};
  return s;
endfunction

function automatic dir_t mt_dir(line_t line);
  dir_t d;
  if (dir.exists(line)) return dir[line];
  d.owner = -1;
  d.owner_state = `JL2_ST_I;
  d.sharers = '0;
  return d;
endfunction

// Empty when the state of cache c agrees with the home directory
function automatic string mt_disagree(int c, line_t line);
  dir_t d;
  bit [2:0] st;
  bit ok;
  if (mt_code(c, line) < 0) return $sformatf("cache %0d has no state export", c);
  d  = mt_dir(line);
  st = mt_state(c, line);
  case (st)
    `JL2_ST_E, `JL2_ST_O, `JL2_ST_M: ok = d.owner == c;
    `JL2_ST_S: ok = d.sharers[c] && d.owner != c;
    default: ok = d.owner != c && !d.sharers[c];
  endcase
  if (ok) return "";
  return $sformatf("cache %0d holds line 0x%0h as %s, directory owner %0d sharers %b", c, line,
                   mt_state_str(c, line), d.owner, d.sharers);
endfunction

function automatic int mt_check_directory(line_t line, string tag);
  int bad;
  bad = 0;
  for (int c = 0; c < NCACHES; c++) begin
    string why;
    why = mt_disagree(c, line);
    if (why != "") begin
      tb_error($sformatf("%s: %s", tag, why));
      bad++;
    end
  end
  return bad;
endfunction

// ============================================================================
// Fabric message counts per cache and line
// ============================================================================
// Counted from the home's message log as it grows, so a wait on a message
// costs a lookup and not a scan of the whole log.
int mt_log_pos;
int mt_reqs     [longint];
int mt_wbs      [longint];
int mt_evcs     [longint];
int mt_wb_beats [longint];
int mt_wb_dirty [longint];
int mt_compacks [longint];
int mt_gains    [longint];
int mt_wbs_gain [longint];
int mt_evcs_gain[longint];

function automatic longint mt_key(int c, line_t line);
  return (longint'(c) << 48) | longint'(line);
endfunction

localparam int MT_REQS = 0;
localparam int MT_WBS = 1;
localparam int MT_EVCS = 2;
localparam int MT_BEATS = 3;
localparam int MT_DIRTY = 4;
localparam int MT_COMPACKS = 5;
localparam int MT_GAINS = 6;

function automatic int mt_count(int which, int c, line_t line);
  longint k;
  k = mt_key(c, line);
  case (which)
    MT_REQS: return mt_reqs.exists(k) ? mt_reqs[k] : 0;
    MT_WBS: return mt_wbs.exists(k) ? mt_wbs[k] : 0;
    MT_EVCS: return mt_evcs.exists(k) ? mt_evcs[k] : 0;
    MT_BEATS: return mt_wb_beats.exists(k) ? mt_wb_beats[k] : 0;
    MT_DIRTY: return mt_wb_dirty.exists(k) ? mt_wb_dirty[k] : 0;
    MT_GAINS: return mt_gains.exists(k) ? mt_gains[k] : 0;
    default: return mt_compacks.exists(k) ? mt_compacks[k] : 0;
  endcase
endfunction

always @(posedge clk) begin
  while (mt_log_pos < fab_log.size()) begin
    fab_evt_t e;
    longint   k;
    e = fab_log[mt_log_pos];
    mt_log_pos++;
    k = mt_key(e.cache, e.line);
    case (e.chan)
      CH_REQ: begin
        mt_reqs[k] = (mt_reqs.exists(k) ? mt_reqs[k] : 0) + 1;
        if (e.op == int'(`JL2_REQ_WB)) mt_wbs[k] = (mt_wbs.exists(k) ? mt_wbs[k] : 0) + 1;
        if (e.op == int'(`JL2_REQ_EVC)) mt_evcs[k] = (mt_evcs.exists(k) ? mt_evcs[k] : 0) + 1;

        // Eviction messages counted up to the latest ReadUnique or Upgrade
        if (e.op == int'(`JL2_REQ_RU) || e.op == int'(`JL2_REQ_UPG)) begin
          mt_gains[k] = (mt_gains.exists(k) ? mt_gains[k] : 0) + 1;
          mt_wbs_gain[k] = mt_wbs.exists(k) ? mt_wbs[k] : 0;
          mt_evcs_gain[k] = mt_evcs.exists(k) ? mt_evcs[k] : 0;
        end
      end
      CH_CDAT: begin
        if (e.op == int'(`JL2_MDAT_WB)) begin
          mt_wb_beats[k] = (mt_wb_beats.exists(k) ? mt_wb_beats[k] : 0) + 1;
          if (e.state == `JL2_ST_M || e.state == `JL2_ST_O)
            mt_wb_dirty[k] = (mt_wb_dirty.exists(k) ? mt_wb_dirty[k] : 0) + 1;
        end
      end
      CH_CRSP: begin
        if (e.op == int'(`JL2_MRSP_COMPACK))
          mt_compacks[k] = (mt_compacks.exists(k) ? mt_compacks[k] : 0) + 1;
      end
      default: ;
    endcase
  end
end

typedef struct {
  int reqs;
  int wbs;
  int evcs;
  int beats;
  int dirty;
  int gains;
} mt_snap_t;

function automatic mt_snap_t mt_snap(int c, line_t line);
  mt_snap_t s;
  s.reqs  = mt_count(MT_REQS, c, line);
  s.wbs   = mt_count(MT_WBS, c, line);
  s.evcs  = mt_count(MT_EVCS, c, line);
  s.beats = mt_count(MT_BEATS, c, line);
  s.dirty = mt_count(MT_DIRTY, c, line);
  s.gains = mt_count(MT_GAINS, c, line);
  return s;
endfunction

function automatic mt_snap_t mt_since(int c, line_t line, mt_snap_t prior);
  mt_snap_t s;
  s = mt_snap(c, line);
  s.reqs -= prior.reqs;
  s.wbs -= prior.wbs;
  s.evcs -= prior.evcs;
  s.beats -= prior.beats;
  s.dirty -= prior.dirty;
  s.gains -= prior.gains;
  return s;
endfunction

// Writebacks and EvictCleans of the op itself. A CLEAN or INVAL that finds
// the line gone sends ReadUnique or Upgrade first, and an eviction of the
// line by the same cache can come before that request, so only the messages
// after the op's last gain request are its own.
function automatic void mt_own(int c, line_t line, mt_snap_t prior, output int wbs,
                               output int evcs);
  mt_snap_t m;
  longint   k;
  m = mt_since(c, line, prior);
  k = mt_key(c, line);
  wbs  = m.wbs;
  evcs = m.evcs;
  if (m.gains > 0) begin
    wbs  = mt_count(MT_WBS, c, line) - mt_wbs_gain[k];
    evcs = mt_count(MT_EVCS, c, line) - mt_evcs_gain[k];
  end
endfunction

// ============================================================================
// Line activity for the random test
// ============================================================================
// A maintenance op is checked only when its line was quiet: no request of any
// cache open on the line when it was issued, and none issued from then until
// the check. The claim of a worker keeps the other workers off a line.
int mt_epoch [line_t];
int mt_issuing[line_t];
int mt_claim [line_t];
int mt_tickets[line_t][$];
int mt_uniq = 1;

function automatic int mt_open(line_t line);
  int n;
  n = mt_issuing.exists(line) ? mt_issuing[line] : 0;
  if (mt_tickets.exists(line)) begin
    for (int i = 0; i < mt_tickets[line].size(); i++) begin
      int t;
      t = mt_tickets[line][i];
      if (results.exists(t) && !results[t].done) n++;
      else begin
        mt_tickets[line].delete(i);
        i--;
      end
    end
  end
  return n;
endfunction

function automatic bit mt_claimed_by_other(int c, line_t line);
  return mt_claim.exists(line) && mt_claim[line] != c;
endfunction

function automatic bit [31:0] mt_value(int c);
  mt_uniq++;
  return {4'hB, 2'(c), 26'(mt_uniq)};
endfunction

function automatic beat_t mt_beat_values(int c);
  beat_t b;
  for (int w = 0; w < 8; w++) b[w*32+:32] = mt_value(c);
  return b;
endfunction

function automatic bit [31:0] mt_word_strobe();
  bit [31:0] s;
  s = '0;
  while (s == 0) for (int w = 0; w < 8; w++) if ($urandom % 2 != 0) s[w*4+:4] = 4'hf;
  return s;
endfunction

// Issue a request on behalf of cache c; ticket 0 when another worker holds
// the line
task automatic mt_issue(input int c, input bit [3:0] op, input addr_t a, input bit [2:0] size,
                        input beat_t wdata, input bit [31:0] wstrb, input bit [3:0] amo,
                        input int claimant, output int t);
  line_t line;
  line = a[ADDR_BITS-1:6];
  t = 0;
  if (mt_claimed_by_other(claimant, line)) return;
  mt_epoch[line] = (mt_epoch.exists(line) ? mt_epoch[line] : 0) + 1;
  mt_issuing[line] = (mt_issuing.exists(line) ? mt_issuing[line] : 0) + 1;
  issue(c, op, a, size, wdata, wstrb, amo, 1'b1, t);
  mt_issuing[line]--;
  mt_tickets[line].push_back(t);
endtask

// No request, transaction or victim entry for the line anywhere
function automatic bit mt_line_settled(line_t line);
  if (!jl2_tb_top.u_home.line_idle(line)) return 1'b0;
  for (int c = 0; c < NCACHES; c++) if ((mt_code(c, line) & MT_IN_VICTIM) != 0) return 1'b0;
  return 1'b1;
endfunction

// ============================================================================
// Check after a maintenance response
// ============================================================================
int mt_checked [2];
int mt_skipped [2];
int mt_dirty_checks;
int mt_evicted;
int mt_evicted_first;
int mt_check_fail;
int mt_inflight[MAX_CACHES];

// Waits for the response, then for the op's messages to reach the home and
// the line to settle. The checks hold at that point when the line stayed
// quiet. A strict check also knows that cache c issued nothing else meanwhile,
// so a CLEAN must leave the line in E.
task automatic mt_check_op(int c, bit [3:0] op, line_t line, int ticket, mt_snap_t prior,
                           int epoch, bit quiet, bit strict, string tag);
  core_result_t r;
  mt_snap_t     m;
  int           waited;
  int           kind;
  bit [2:0]     st;
  int           code;
  dir_t         d;
  string        what;
  int           own_wbs;
  int           own_evcs;
  kind = (op == `JL2_OP_CLEAN) ? 0 : 1;
  what = (kind == 0) ? "CLEAN" : "INVAL";
  wait_ticket(ticket, r);
  if (r.status == STATUS_LOST) return;
  check(r.status == 3'(`JL2_RSP_OKAY), $sformatf(
        "%s: cache %0d %s of line 0x%0h answered %0d", tag, c, what, line, r.status));
  if (!quiet) begin
    mt_skipped[kind]++;
    return;
  end

  // Messages in, home and victim buffers done with the line
  waited = 0;
  forever begin
    if (mt_epoch[line] != epoch) begin
      mt_skipped[kind]++;
      return;
    end
    m = mt_since(c, line, prior);
    mt_own(c, line, prior, own_wbs, own_evcs);
    if (mt_line_settled(line) && m.beats >= 2 * m.wbs && (kind == 0 || own_wbs + own_evcs > 0) &&
        (kind == 1 || (mt_code(c, line) & MT_IN_TAGS) != 0 || m.evcs > 0))
      break;
    if (waited > 20000) begin
      tb_error($sformatf("%s: cache %0d %s of line 0x%0h never settled (%0d Writebacks, %0d beats)",
                         tag, c, what, line, m.wbs, m.beats));
      mt_check_fail++;
      return;
    end
    wait_cycles(1);
    waited++;
  end
  wait_cycles(1);
  if (mt_epoch[line] != epoch) begin
    mt_skipped[kind]++;
    return;
  end
  mt_checked[kind]++;
  if (m.dirty > 0) mt_dirty_checks++;

  // Requesting cache
  code = mt_code(c, line);
  st = mt_state(c, line);
  if (kind == 0) begin
    if ((code & MT_IN_TAGS) == 0 && !strict) mt_evicted++;
    else if (st != `JL2_ST_E) begin
      tb_error($sformatf("%s: cache %0d holds line 0x%0h as %s after CLEAN, expected E", tag, c,
                         line, mt_state_str(c, line)));
      mt_check_fail++;
    end
  end else if (st != `JL2_ST_I || (code & MT_IN_VICTIM) != 0) begin
    tb_error($sformatf("%s: cache %0d holds line 0x%0h as %s after INVAL", tag, c, line,
                       mt_state_str(c, line)));
    mt_check_fail++;
  end
  mt_own(c, line, prior, own_wbs, own_evcs);
  if (m.gains > 0 && own_wbs + own_evcs != m.wbs + m.evcs) mt_evicted_first++;
  if ((kind == 1 && own_wbs + own_evcs != 1) || own_wbs > 1) begin
    tb_error($sformatf("%s: %s of line 0x%0h sent %0d Writebacks and %0d EvictCleans", tag,
                       what, line, own_wbs, own_evcs));
    mt_check_fail++;
  end

  // Every other cache gave the line up
  for (int k = 0; k < NCACHES; k++) begin
    if (k == c) continue;
    if (mt_state(k, line) != `JL2_ST_I) begin
      tb_error($sformatf("%s: cache %0d holds line 0x%0h as %s after %s of cache %0d", tag, k,
                         line, mt_state_str(k, line), what, c));
      mt_check_fail++;
    end
  end

  // Directory and memory
  mt_check_fail += mt_check_directory(line, $sformatf("%s after %s", tag, what));
  d = mt_dir(line);
  if (kind == 1 && (d.owner >= 0 || d.sharers != 0)) begin
    tb_error($sformatf("%s: directory still lists line 0x%0h after INVAL (owner %0d sharers %b)",
                       tag, line, d.owner, d.sharers));
    mt_check_fail++;
  end
  if (jl2_ref_pkg::jl2_ref_check_mem_line(longint'(line), mem_read(line), cycle) != 0) begin
    tb_error($sformatf("%s: memory of line 0x%0h is not the last write after %s", tag, line, what)
             );
    mt_check_fail++;
  end
endtask

// ============================================================================
// maint_rand
// ============================================================================
int mt_ops_done[MAX_CACHES];
int mt_claimed_ops;
int mt_setups[4];

function automatic line_t mt_pick(line_t pool[$], int c);
  line_t line;
  for (int tries = 0; tries < 32; tries++) begin
    line = pool[$urandom%pool.size()];
    if (!mt_claim.exists(line)) return line;
  end
  foreach (pool[i]) if (!mt_claim.exists(pool[i])) return pool[i];
  return pool[0];
endfunction

task automatic mt_retire(int t, int c);
  core_result_t r;
  if (t == 0) return;
  wait_ticket(t, r);
  mt_ops_done[c]++;
endtask

// A maintenance op on a claimed line, after a random setup of the line
task automatic mt_claimed_op(int c, line_t pool[$], string tag);
  line_t line;
  int t;
  int k;
  int setup;
  int waited;
  bit [3:0] op;
  mt_snap_t prior;
  core_result_t r;
  line = mt_pick(pool, c);
  if (mt_claim.exists(line)) return;
  mt_claim[line] = c;
  waited = 0;
  while (mt_open(line) != 0) begin
    wait_cycles(1);
    waited++;
    if (waited > 50000) begin
      tb_error($sformatf("%s: line 0x%0h never free for a claimed check", tag, line));
      mt_claim.delete(line);
      return;
    end
  end

  // Setup: nothing, own store, another cache's store, another cache's load
  k = (c + 1 + int'($urandom % (NCACHES - 1))) % NCACHES;
  setup = $urandom % 4;
  mt_setups[setup]++;
  case (setup)
    1: mt_issue(c, `JL2_OP_STORE, addr_of(line, $urandom % 2), `JL2_SIZE_32, mt_beat_values(c),
                32'hffff_ffff, '0, c, t);
    2: mt_issue(k, `JL2_OP_STORE, addr_of(line, $urandom % 2), `JL2_SIZE_32, mt_beat_values(k),
                mt_word_strobe(), '0, c, t);
    3: mt_issue(k, `JL2_OP_LOAD, addr_of(line), `JL2_SIZE_64, '0, '0, '0, c, t);
    default: t = 0;
  endcase
  if (t != 0) wait_ticket(t, r);

  // The op, checked strictly
  op = ($urandom % 2 != 0) ? `JL2_OP_CLEAN : `JL2_OP_INVAL;
  prior = mt_snap(c, line);
  mt_issue(c, op, addr_of(line), `JL2_SIZE_64, '0, '0, '0, c, t);
  mt_claimed_ops++;
  mt_check_op(c, op, line, t, prior, mt_epoch[line], 1'b1, 1'b1, tag);

  // After CLEAN the line is still here with its data, and it hits
  if (op == `JL2_OP_CLEAN) begin
    mt_snap_t ld;
    prior = mt_snap(c, line);
    mt_issue(c, `JL2_OP_LOAD, addr_of(line), `JL2_SIZE_64, '0, '0, '0, c, t);
    wait_ticket(t, r);
    ld = mt_since(c, line, prior);
    check(r.status == 3'(`JL2_RSP_OKAY), $sformatf("%s: load after CLEAN answered %0d", tag,
                                                   r.status));
    if (r.data != mem_read(line)) begin
      tb_error($sformatf("%s: cache %0d line 0x%0h after CLEAN differs from memory", tag, c, line));
      mt_check_fail++;
    end
    if (ld.reqs != 0) begin
      tb_error($sformatf("%s: load after CLEAN of line 0x%0h sent %0d requests", tag, line,
                         ld.reqs));
      mt_check_fail++;
    end
  end
  mt_claim.delete(line);
endtask

task automatic mt_worker(int c, int ops, line_t pool[$], string tag);
  int open_q[$];
  for (int n = 0; n < ops; n++) begin
    int pick;
    int t;
    line_t line;
    addr_t a;
    pick = $urandom % 100;
    while (open_q.size() + mt_inflight[c] >= 6) begin
      if (open_q.size() != 0) mt_retire(open_q.pop_front(), c);
      else wait_cycles(1);
    end

    if (pick < 10) begin
      while (open_q.size() != 0) mt_retire(open_q.pop_front(), c);
      while (mt_inflight[c] != 0) wait_cycles(1);
      mt_claimed_op(c, pool, tag);
      mt_ops_done[c]++;
      continue;
    end

    line = mt_pick(pool, c);
    a = addr_of(line, $urandom % 2);
    t = 0;
    if (pick < 30) begin
      mt_issue(c, `JL2_OP_LOAD, a, ($urandom % 2 != 0) ? `JL2_SIZE_64 : `JL2_SIZE_32, '0, '0, '0,
               c, t);
    end else if (pick < 44) begin
      mt_issue(c, `JL2_OP_STORE, a, `JL2_SIZE_32, mt_beat_values(c), mt_word_strobe(), '0, c, t);
    end else if (pick < 54) begin
      bit dword;
      dword  = 1'($urandom % 2);
      a[4:0] = dword ? 5'(($urandom % 4) * 8) : 5'(($urandom % 8) * 4);
      mt_issue(c, `JL2_OP_AMO, a, dword ? `JL2_SIZE_8 : `JL2_SIZE_4,
               beat_t'({mt_value(c), mt_value(c)}) << (8 * a[4:0]), '0, 4'($urandom % 9), c, t);
    end else if (pick < 60) begin
      // LR, maybe a load elsewhere, SC to the same word
      core_result_t r;
      int lt;
      bit dword;
      while (open_q.size() != 0) mt_retire(open_q.pop_front(), c);
      dword  = 1'($urandom % 2);
      a[4:0] = dword ? 5'(($urandom % 4) * 8) : 5'(($urandom % 8) * 4);
      mt_issue(c, `JL2_OP_LR, a, dword ? `JL2_SIZE_8 : `JL2_SIZE_4, '0, '0, '0, c, lt);
      if (lt != 0) wait_ticket(lt, r);
      if ($urandom % 2 != 0) begin
        mt_issue(c, `JL2_OP_LOAD, addr_of(mt_pick(pool, c)), `JL2_SIZE_32, '0, '0, '0, c, lt);
        if (lt != 0) wait_ticket(lt, r);
      end
      mt_issue(c, `JL2_OP_SC, a, dword ? `JL2_SIZE_8 : `JL2_SIZE_4,
               beat_t'({mt_value(c), mt_value(c)}) << (8 * a[4:0]), '0, '0, c, t);
    end else if (pick < 64) begin
      mt_issue(c, `JL2_OP_PREFETCH_W, addr_of(line), `JL2_SIZE_64, '0, '0, '0, c, t);
    end else if (pick < 68) begin
      issue(c, `JL2_OP_FENCE, '0, `JL2_SIZE_64, '0, '0, '0, 1'b1, t);
    end else begin
      // CLEAN or INVAL among the traffic, checked when the line stays quiet
      bit [3:0] op;
      bit quiet;
      mt_snap_t prior;
      op = (pick < 84) ? `JL2_OP_CLEAN : `JL2_OP_INVAL;
      quiet = mt_open(line) == 0;
      prior = mt_snap(c, line);
      mt_issue(c, op, addr_of(line), `JL2_SIZE_64, '0, '0, '0, c, t);
      if (t != 0) begin
        automatic int       cc = c;
        automatic bit [3:0] oo = op;
        automatic line_t    ll = line;
        automatic int       tt = t;
        automatic mt_snap_t bb = prior;
        automatic int       ee = mt_epoch[line];
        automatic bit       qq = quiet;
        mt_inflight[c]++;
        fork
          begin
            mt_check_op(cc, oo, ll, tt, bb, ee, qq, 1'b0, tag);
            mt_inflight[cc]--;
            mt_ops_done[cc]++;
          end
        join_none
      end
      continue;
    end
    if (t != 0) open_q.push_back(t);
  end
  while (open_q.size() != 0) mt_retire(open_q.pop_front(), c);
  while (mt_inflight[c] != 0) wait_cycles(1);
endtask

// Wait until no cache has an MSHR, victim, snoop or queue entry busy
task automatic mt_wait_idle(string tag);
  for (int c = 0; c < NCACHES; c++) begin
    bit [31:0] st;
    bit err;
    int tries;
    tries = 0;
    do begin
      apb_read(c, `JL2_REG_STATUS, st, err);
      tries++;
    end while (!st[1] && tries < 2000);
    check(st[1] == 1'b1, $sformatf("%s: cache %0d never idle (STATUS 0x%0h)", tag, c, st));
  end
endtask

task automatic t_maint_rand();
  string tag;
  line_t pool[$];
  int ops;
  int bad;
  longint start;
  tag = "maint_rand";
  if (NCACHES < 2) begin
    tb_error($sformatf("%s needs two caches or more", tag));
    return;
  end
  cfg_stress(2);
  cfg.timeout_cycles = 4_000_000;
  ops = 600;
  void'($value$plusargs("OPS=%d", ops));

  // One set overflows its ways, another holds three lines
  for (int t = 0; t < WAYS + 2; t++) pool.push_back(line_at(300 + t, 9));
  for (int t = 0; t < 3; t++) pool.push_back(line_at(320 + t, 10));

  start = cycle;
  for (int c = 0; c < NCACHES; c++) begin
    automatic int cc = c;
    fork
      mt_worker(cc, ops, pool, tag);
    join_none
  end
  wait fork;
  wait_quiet();
  mt_wait_idle(tag);
  wait_quiet();

  // Every cache against the directory, then memory against the model
  bad = 0;
  foreach (pool[i]) bad += mt_check_directory(pool[i], $sformatf("%s at the end", tag));
  foreach (pool[i]) begin
    bit [2:0] st;
    inval(0, addr_of(pool[i]), st);
    check(st == 3'(`JL2_RSP_OKAY), $sformatf("%s: final INVAL answered %0d", tag, st));
  end
  wait_quiet();
  mt_wait_idle(tag);
  foreach (pool[i]) begin
    bad += jl2_ref_pkg::jl2_ref_check_mem(longint'(pool[i]), mem_read(pool[i]), cycle);
    for (int c = 0; c < NCACHES; c++)
    if (mt_state(c, pool[i]) != `JL2_ST_I) begin
      tb_error($sformatf("%s: cache %0d holds line 0x%0h as %s after the final INVAL", tag, c,
                         pool[i], mt_state_str(c, pool[i])));
      bad++;
    end
    bad += mt_check_directory(pool[i], $sformatf("%s after the final INVAL", tag));
  end
  check(bad == 0, $sformatf("%s: %0d differences at the end", tag, bad));
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, $sformatf("%s: reference model errors", tag));
  jl2_ref_pkg::print_stats(tag);

  for (int c = 0; c < NCACHES; c++) $display("%s: cache %0d %0d ops", tag, c, mt_ops_done[c]);
  $display("%s: %0d lines, %0d cycles, %0d claimed ops (setups none %0d, own store %0d, other store %0d, other load %0d)",
           tag, pool.size(), cycle - start, mt_claimed_ops, mt_setups[0], mt_setups[1],
           mt_setups[2], mt_setups[3]);
  $display("%s: checked %0d CLEAN and %0d INVAL, %0d with dirty data, %0d CLEAN lines evicted before the check, skipped %0d CLEAN and %0d INVAL on busy lines, %0d check failures",
           tag, mt_checked[0], mt_checked[1], mt_dirty_checks, mt_evicted, mt_skipped[0],
           mt_skipped[1], mt_check_fail);
  $display("%s: %0d checked ops met an eviction of their line before their own request",
           tag, mt_evicted_first);
  check(mt_checked[0] > 0 && mt_checked[1] > 0, $sformatf("%s: no CLEAN or no INVAL checked", tag
        ));
  check(mt_dirty_checks > 0, $sformatf("%s: no check met dirty data", tag));
endtask
`JL2_TEST(maint_rand)

// ============================================================================
// Directed maintenance cases
// ============================================================================
function automatic string mt_op_name(bit [3:0] op);
  return (op == `JL2_OP_CLEAN) ? "CLEAN" : "INVAL";
endfunction

// Final state of the requesting cache with nothing crossing: E after CLEAN,
// I after INVAL
task automatic mt_expect_final(int c, bit [3:0] op, line_t line, string what);
  bit [2:0] want;
  want = (op == `JL2_OP_CLEAN) ? `JL2_ST_E : `JL2_ST_I;
  if (mt_state(c, line) != want)
    tb_error($sformatf("%s: cache %0d holds line 0x%0h as %s, expected %s", what, c, line,
                       mt_state_str(c, line), (op == `JL2_OP_CLEAN) ? "E" : "I"));
  void'(mt_check_directory(line, what));
endtask

task automatic mt_settle(line_t line, string what);
  int waited;
  waited = 0;
  while (!mt_line_settled(line) && waited < 20000) begin
    wait_cycles(1);
    waited++;
  end
  check(mt_line_settled(line), $sformatf("%s: line 0x%0h never settled", what, line));
  wait_cycles(2);
endtask

// A dirty line sits in the victim buffer, its Writeback held at the home
task automatic t_maint_victim();
  for (int k = 0; k < 4; k++) begin
    bit [3:0] op;
    line_t l;
    line_data_t d, x;
    bit [2:0] st;
    int t;
    core_result_t r;
    mt_snap_t prior;
    int code;
    string what;
    op = (k % 2 == 0) ? `JL2_OP_CLEAN : `JL2_OP_INVAL;
    what = $sformatf("maint_victim %s %0d", mt_op_name(op), k);
    l = line_at(400 + 20 * k, 20 + k);
    d = {rand_beat(), rand_beat()};
    store_line(0, l, d);
    cfg.home_hold_wb = 1;
    for (int w = 1; w <= 2 * WAYS && (mt_code(0, l) & MT_IN_VICTIM) == 0; w++)
      load(0, addr_of(line_at(400 + 20 * k + w, 20 + k)), 1, x, st);
    code = mt_code(0, l);
    check((code & MT_IN_VICTIM) != 0 && (code & 7) == `JL2_ST_M, $sformatf(
          "%s: line not a dirty victim (%s)", what, mt_state_str(0, l)));

    prior = mt_snap(0, l);
    nb_simple(0, op, addr_of(l), t);
    wait_cycles(150);
    check(!result_ready(t), $sformatf("%s: answered while the victim entry waits", what));
    check(mt_since(0, l, prior).reqs == 0, $sformatf(
          "%s: request sent while the victim entry waits", what));
    cfg.home_hold_wb = 0;
    wait_ticket(t, r);
    expect_ok(r.status, what);
    mt_settle(l, what);
    $display("%s: victim Writeback then %0d requests, %0d Writebacks, final %s", what, mt_since(
             0, l, prior).reqs, mt_since(0, l, prior).wbs, mt_state_str(0, l));
    mt_expect_final(0, op, l, what);
    check_line(mem_read(l), d, $sformatf("%s: memory", what));
    if (op == `JL2_OP_CLEAN) load_check(0, l, d, what);
  end
endtask
`JL2_TEST(maint_victim)

// The op waits behind an open miss of the same line
task automatic t_maint_mshr();
  cfg.home_random  = 0;
  cfg.home_latency = 150;
  for (int k = 0; k < 8; k++) begin
    bit [3:0] op;
    line_t l;
    line_data_t d;
    int tm, tx, ty;
    core_result_t rm, rx, ry;
    mt_snap_t prior;
    beat_t b;
    string what;
    op = (k % 2 == 0) ? `JL2_OP_CLEAN : `JL2_OP_INVAL;
    what = $sformatf("maint_mshr %s %0d", mt_op_name(op), k);
    l = line_at(500 + k, 30 + k);
    d = mem_read(l);
    b = rand_beat();
    prior = mt_snap(0, l);

    // Miss (load, store or AMO), the op, then a load behind it
    case (k / 2 % 3)
      0: nb_load(0, addr_of(l), 1, tm);
      1: begin
        nb_store(0, addr_of(l, 1), b, ALL_BYTES, tm);
        d = put_beat(d, 1, b);
      end
      default: begin
        nb_amo(0, addr_of(l) + 8, 1, `JL2_AMO_SWAP, 64'h1234_5678_9abc_def0, tm);
        d[127:64] = 64'h1234_5678_9abc_def0;
      end
    endcase
    nb_simple(0, op, addr_of(l), tx);
    nb_load(0, addr_of(l), 1, ty);
    wait_ticket(tm, rm);
    wait_ticket(tx, rx);
    wait_ticket(ty, ry);
    expect_ok(rm.status, {what, " miss"});
    expect_ok(rx.status, what);
    expect_ok(ry.status, {what, " load after"});
    check_line(ry.data, d, {what, " load after"});
    mt_settle(l, what);

    // One miss for the first request and the op, then the op's own message
    // and a new miss for the load after an INVAL
    begin
      mt_snap_t m;
      int want;
      m = mt_since(0, l, prior);
      if (op == `JL2_OP_INVAL) want = 3;
      else want = (k / 2 % 3 != 0) ? 2 : 1;
      check_eq(m.reqs, want, {what, ": requests"});
      check_eq(m.wbs, (k / 2 % 3 != 0) ? 1 : 0, {what, ": Writebacks"});
    end
    check_line(mem_read(l), d, {what, " memory"});
    void'(mt_check_directory(l, what));
    $display("%s: %0d requests, %0d Writebacks, %0d EvictCleans, final %s", what, mt_since(
             0, l, prior).reqs, mt_since(0, l, prior).wbs, mt_since(0, l, prior).evcs,
             mt_state_str(0, l));
  end
endtask
`JL2_TEST(maint_mshr)

// Cache 1 holds the line with its SnpInv queued when the op arrives
task automatic t_maint_queued();
  int queued_seen[2];
  if (NCACHES < 2 || IQ_DEPTH == 0) begin
    tb_error("maint_queued needs two caches and an invalidation queue");
    return;
  end
  for (int k = 0; k < 16; k++) begin
    bit [3:0] op;
    line_t l, busy;
    line_data_t d, x;
    beat_t b;
    bit [2:0] st;
    int t, ts;
    core_result_t r;
    bit stop, queued;
    mt_snap_t prior;
    string what;
    op = (k % 2 == 0) ? `JL2_OP_CLEAN : `JL2_OP_INVAL;
    what = $sformatf("maint_queued %s %0d", mt_op_name(op), k);
    l = line_at(600 + k, 40 + k);
    busy = line_at(700, 41 + k);
    load(1, addr_of(l), 1, x, st);
    load(0, addr_of(l), 1, x, st);
    load(1, addr_of(busy), 1, x, st);
    wait_quiet();
    b = rand_beat();
    d = put_beat(mem_read(l), 0, b);
    stop = 0;
    queued = 0;
    fork
      // Hits keep cache 1's pipeline from applying the entry at once
      begin
        int open_q[$];
        while (!stop) begin
          int th;
          core_result_t rh;
          if (open_q.size() >= 4) wait_ticket(open_q.pop_front(), rh);
          nb_load(1, addr_of(busy, open_q.size() % 2), 0, th);
          open_q.push_back(th);
        end
        while (open_q.size() != 0) begin
          core_result_t rh;
          wait_ticket(open_q.pop_front(), rh);
        end
      end
      begin
        int waited;
        nb_store(0, addr_of(l), b, ALL_BYTES, ts);
        waited = 0;
        while ((mt_code(1, l) & MT_QUEUED) == 0 && waited < 400) begin
          wait_cycles(1);
          waited++;
        end
        queued = (mt_code(1, l) & MT_QUEUED) != 0;
        prior = mt_snap(1, l);
        nb_simple(1, op, addr_of(l), t);
        wait_ticket(t, r);
        wait_ticket(ts, r);
        stop = 1;
      end
    join
    if (queued) queued_seen[k%2]++;
    expect_ok(r.status, what);
    mt_settle(l, what);
    mt_expect_final(1, op, l, what);
    check(mt_state(0, l) == `JL2_ST_I, $sformatf("%s: cache 0 kept the line", what));
    check_line(mem_read(l), d, {what, " memory"});
    if (queued)
      check(mt_count(MT_REQS, 1, l) - prior.reqs >= 1 &&
            count_msgs(1, CH_REQ, `JL2_REQ_UPG, l, 0) == 0, $sformatf(
            "%s: a queued line must be regained by ReadUnique", what));
    $display("%s: entry %s queued when the op was issued, cache 1 final %s", what,
             queued ? "was" : "was not", mt_state_str(1, l));
  end
  $display("maint_queued: op met a queued entry %0d times for CLEAN, %0d for INVAL",
           queued_seen[0], queued_seen[1]);
  check(queued_seen[0] > 0 && queued_seen[1] > 0, "maint_queued: no op met a queued entry");
endtask
`JL2_TEST(maint_queued)

// The line is pinned by an earlier CLEAN whose data cannot leave
task automatic t_maint_pinned();
  cfg.timeout_cycles = 60000;
  cfg.dat_credits = 0;
  for (int k = 0; k < 4; k++) begin
    bit [3:0] op;
    line_t l;
    line_data_t d;
    beat_t b;
    int t1, t2, t3;
    core_result_t r;
    bit [2:0] st;
    mt_snap_t prior;
    longint since;
    string what;
    op = (k % 2 == 0) ? `JL2_OP_CLEAN : `JL2_OP_INVAL;
    what = $sformatf("maint_pinned %s %0d", mt_op_name(op), k);
    l = line_at(800 + k, 50 + k);
    d = {rand_beat(), rand_beat()};

    // The home returns the credits of the data it takes, so every round starts
    // from a reset with no data credit
    reset_system();
    wait_ready();
    store_line(0, l, d);
    prior = mt_snap(0, l);
    since = cycle;
    nb_simple(0, `JL2_OP_CLEAN, addr_of(l), t1);

    // From round 2 on a store lands between, so the second op writes back again
    b = rand_beat();
    if (k >= 2) begin
      nb_store(0, addr_of(l, 1), b, ALL_BYTES, t3);
      d = put_beat(d, 1, b);
    end
    nb_simple(0, op, addr_of(l), t2);
    wait_cycles(200);
    check(mt_since(0, l, prior).reqs == 1, $sformatf(
          "%s: %0d requests while the CLEAN data is pinned", what, mt_since(0, l, prior).reqs));
    check(mt_since(0, l, prior).beats == 0, $sformatf("%s: data left without a credit", what));
    for (int i = 0; i < 2; i++) home_give_credit(0, 2);
    wait_ticket(t1, r);
    expect_ok(r.status, {what, " first CLEAN"});
    if (k >= 2) begin
      wait_ticket(t3, r);
      expect_ok(r.status, {what, " store"});
    end
    wait_ticket(t2, r);
    expect_ok(r.status, what);
    if (k >= 2) begin
      wait_cycles(50);
      for (int i = 0; i < 2; i++) home_give_credit(0, 2);
    end
    mt_settle(l, what);

    // The second message leaves only after the pinned data
    begin
      longint pinned_done, next_req;
      int beats, reqs;
      pinned_done = 0;
      next_req = 0;
      beats = 0;
      reqs = 0;
      foreach (fab_log[i]) begin
        if (fab_log[i].cache != 0 || fab_log[i].line != l || fab_log[i].cyc < since) continue;
        if (fab_log[i].chan == CH_CDAT && fab_log[i].op == int'(`JL2_MDAT_WB)) begin
          beats++;
          if (beats == 2) pinned_done = fab_log[i].cyc;
        end
        if (fab_log[i].chan == CH_REQ) begin
          reqs++;
          if (reqs == 2) next_req = fab_log[i].cyc;
        end
      end
      $display("%s: pinned data done at %0d, next request at %0d, %0d requests, final %s", what,
               pinned_done, next_req, reqs, mt_state_str(0, l));
      if (next_req != 0)
        check(next_req > pinned_done, $sformatf("%s: request before the pinned data left", what));
      check_eq(reqs, (op == `JL2_OP_INVAL || k >= 2) ? 2 : 1, {what, ": requests"});
    end
    mt_expect_final(0, op, l, what);
    check_line(mem_read(l), d, {what, " memory"});
  end
endtask
`JL2_TEST(maint_pinned)

// A snoop from another cache's request crosses the op. With the Writebacks
// held at the home the snoop always meets the line before the WbAck.
task automatic t_maint_cross();
  int wb_states[8];
  if (NCACHES < 2) begin
    tb_error("maint_cross needs two caches");
    return;
  end
  for (int k = 0; k < 48; k++) begin
    bit [3:0] op;
    bit inv, held;
    line_t l;
    line_data_t d, old_mem;
    int t0, t1;
    core_result_t r0, r1;
    bit [2:0] st;
    int wb_state;
    mt_snap_t prior;
    string what;
    op = (k % 2 == 0) ? `JL2_OP_CLEAN : `JL2_OP_INVAL;
    inv = (k / 2) % 2 != 0;
    held = k < 16;
    what = $sformatf("maint_cross %s by %s %0d%s", mt_op_name(op), inv ? "SnpInv" : "SnpShared",
                     k, held ? " held" : "");
    l = line_at(900 + k, 60 + k % 8);
    d = {mt_beat_values(0), mt_beat_values(0)};
    store_line(0, l, d);
    wait_quiet();
    old_mem = mem_read(l);
    prior = mt_snap(0, l);
    cfg.home_hold_wb = held;
    nb_simple(0, op, addr_of(l), t0);
    if (held) wait_cycles(30);
    else wait_cycles(k % 12);
    if (inv) nb_store(1, addr_of(l, 1), mt_beat_values(1), ALL_BYTES, t1);
    else nb_load(1, addr_of(l), 1, t1);
    if (held) begin
      wait_ticket(t1, r1);
      cfg.home_hold_wb = 0;
    end
    wait_ticket(t0, r0);
    if (!held) wait_ticket(t1, r1);
    expect_ok(r0.status, what);
    expect_ok(r1.status, {what, " other cache"});
    mt_settle(l, what);
    void'(mt_check_directory(l, what));

    wb_state = -1;
    foreach (fab_log[i])
    if (fab_log[i].cyc >= r0.accept_cycle && fab_log[i].cache == 0 && fab_log[i].line == l &&
          fab_log[i].chan == CH_CDAT && fab_log[i].op == int'(`JL2_MDAT_WB) && fab_log[i].flag == 0) begin
      wb_states[fab_log[i].state]++;
      wb_state = int'(fab_log[i].state);
    end
    check(wb_state >= 0, $sformatf("%s: no Writeback data from cache 0", what));

    // After a SnpShared memory holds the Writeback data. After a SnpInv the
    // dirty data went to the other cache with the snoop, so memory changes
    // only when the Writeback data left before the snoop (state M).
    if (!inv) begin
      if (jl2_ref_pkg::jl2_ref_check_mem_line(longint'(l), mem_read(l), cycle) != 0)
        tb_error($sformatf("%s: memory is not the last write", what));
    end else if (wb_state == int'(`JL2_ST_I)) begin
      check_line(mem_read(l), old_mem, {what, ": memory after Writeback data I"});
    end else begin
      check_eq(wb_state, `JL2_ST_M, {what, ": Writeback data state"});
      check_line(mem_read(l), d, {what, ": memory after Writeback data M"});
    end
    if (held) begin
      bit [2:0] want0, want1;
      if (op == `JL2_OP_CLEAN && !inv) want0 = `JL2_ST_S;
      else want0 = `JL2_ST_I;
      want1 = inv ? `JL2_ST_M : `JL2_ST_S;
      check(mt_state(0, l) == want0 && mt_state(1, l) == want1, $sformatf(
            "%s: final states %s and %s", what, mt_state_str(0, l), mt_state_str(1, l)));
    end
    $display("%s: final %s / %s, %0d Writebacks, data state %0d", what, mt_state_str(0, l),
             mt_state_str(1, l), mt_since(0, l, prior).wbs, wb_state);

    // The other cache's INVAL leaves every copy gone and memory as the model
    inval(1, addr_of(l), st);
    expect_ok(st, {what, " INVAL of the other cache"});
    mt_settle(l, {what, " INVAL of the other cache"});
    check(mt_state(0, l) == `JL2_ST_I && mt_state(1, l) == `JL2_ST_I, $sformatf(
          "%s: final INVAL left %s and %s", what, mt_state_str(0, l), mt_state_str(1, l)));
    void'(mt_check_directory(l, {what, " after the final INVAL"}));
    if (jl2_ref_pkg::jl2_ref_check_mem_line(longint'(l), mem_read(l), cycle) != 0)
      tb_error($sformatf("%s: memory is not the last write after the final INVAL", what));
  end
  cfg.home_hold_wb = 0;
  $display("maint_cross: Writeback data states M %0d, O %0d, I %0d (beat 0)", wb_states[4],
           wb_states[3], wb_states[0]);
  check(wb_states[0] > 0 && wb_states[3] > 0,
        "maint_cross: no crossing gave Writeback data O and I");
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, "maint_cross: reference model errors");
endtask
`JL2_TEST(maint_cross)

// A request of cache 0 meets its own CLEAN while the Writeback waits at the
// home. The other cache's request crosses first, so cache 0 no longer holds
// the line (SnpInv) or holds it in S (SnpShared), and only the open CLEAN
// keeps the new request from opening a second transaction on the line.
task automatic t_maint_pinned_miss();
  int crossed[2];
  if (NCACHES < 2) begin
    tb_error("maint_pinned_miss needs two caches");
    return;
  end
  for (int k = 0; k < 8; k++) begin
    bit inv, store;
    line_t l;
    line_data_t d, want;
    beat_t b0, b1;
    int tc, t1, t2;
    core_result_t rc, r1, r2;
    bit [2:0] st;
    mt_snap_t prior;
    longint since, wb_done, next_req;
    int beats, reqs;
    string what;
    store = k % 2 != 0;
    inv = (k / 2) % 2 != 0;
    what = $sformatf("maint_pinned_miss %s after %s %0d", store ? "STORE" : "LOAD",
                     inv ? "SnpInv" : "SnpShared", k);
    l = line_at(1700 + k, 70 + k);
    d = {mt_beat_values(0), mt_beat_values(0)};
    store_line(0, l, d);
    wait_quiet();

    // CLEAN with its Writeback held, then the other cache's request
    cfg.home_hold_wb = 1;
    since = cycle;
    prior = mt_snap(0, l);
    nb_simple(0, `JL2_OP_CLEAN, addr_of(l), tc);
    wait_cycles(30);
    b1 = mt_beat_values(1);
    want = d;
    if (inv) begin
      nb_store(1, addr_of(l, 1), b1, ALL_BYTES, t1);
      want = put_beat(want, 1, b1);
    end else begin
      nb_load(1, addr_of(l), 1, t1);
    end
    wait_ticket(t1, r1);
    expect_ok(r1.status, {what, " other cache"});
    if (mt_state(0, l) == (inv ? `JL2_ST_I : `JL2_ST_O)) crossed[inv]++;
    else
      tb_error($sformatf("%s: cache 0 holds the line as %s after the crossing", what,
                         mt_state_str(0, l)));

    // Cache 0 misses, or reads or needs E on its O copy, while the CLEAN is
    // open
    b0 = mt_beat_values(0);
    if (store) begin
      nb_store(0, addr_of(l), b0, ALL_BYTES, t2);
      want = put_beat(want, 0, b0);
    end else begin
      nb_load(0, addr_of(l), 1, t2);
    end
    wait_cycles(100);
    check_eq(mt_since(0, l, prior).reqs, 1, {what, ": requests while the CLEAN is open"});
    check(!result_ready(tc), $sformatf("%s: CLEAN answered before its WbAck", what));
    cfg.home_hold_wb = 0;
    wait_ticket(tc, rc);
    wait_ticket(t2, r2);
    expect_ok(rc.status, {what, " CLEAN"});
    expect_ok(r2.status, {what, " request after the CLEAN"});
    if (!store) check_line(r2.data, want, {what, " load after the CLEAN"});
    mt_settle(l, what);

    // The new request leaves only after the last Writeback beat
    wb_done = 0;
    next_req = 0;
    beats = 0;
    reqs = 0;
    foreach (fab_log[i]) begin
      if (fab_log[i].cache != 0 || fab_log[i].line != l || fab_log[i].cyc < since) continue;
      if (fab_log[i].chan == CH_CDAT && fab_log[i].op == int'(`JL2_MDAT_WB)) begin
        beats++;
        if (beats == 2) wb_done = fab_log[i].cyc;
      end
      if (fab_log[i].chan == CH_REQ) begin
        reqs++;
        if (reqs == 2) next_req = fab_log[i].cyc;
      end
    end
    $display("%s: Writeback data done at %0d, next request at %0d, CLEAN answered at %0d, request at %0d, final %s / %s",
             what, wb_done, next_req, rc.last_cycle, r2.last_cycle, mt_state_str(0, l),
             mt_state_str(1, l));
    check_eq(reqs, (inv || store) ? 2 : 1, {what, ": requests"});
    check(wb_done != 0 && (next_req == 0 || next_req > wb_done), $sformatf(
          "%s: request at %0d before the Writeback data was done at %0d", what, next_req, wb_done));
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
  $display("maint_pinned_miss: CLEAN crossed by SnpShared %0d times, by SnpInv %0d times",
           crossed[0], crossed[1]);
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, "maint_pinned_miss: reference model errors");
endtask
`JL2_TEST(maint_pinned_miss)

// ============================================================================
// Register reads
// ============================================================================
function automatic bit [31:0] mt_bit(int err_type);
  return 32'h1 << (err_type - 1);
endfunction

task automatic mt_expect_err(int status, int info, addr_t addr, bit irq_on, string what,
                             int c = 0);
  bit [31:0] v;
  bit err;
  apb_read(c, `JL2_REG_ERR_STATUS, v, err);
  check_eq(v, 32'(status), {what, ": ERR_STATUS"});
  apb_read(c, `JL2_REG_ERR_INFO, v, err);
  check_eq(v, 32'(info), {what, ": ERR_INFO"});
  apb_read(c, `JL2_REG_ERR_ADDR, v, err);
  check_eq(v, addr[31:0], {what, ": ERR_ADDR"});
  apb_read(c, `JL2_REG_ERR_ADDR_HI, v, err);
  check_eq(v, 32'(addr >> 32), {what, ": ERR_ADDR_HI"});
  check(irq[c] == irq_on, $sformatf("%s: irq %0d, expected %0d", what, irq[c], irq_on));
endtask

// ============================================================================
// err_ovf: CRD_OVF and IN_OVF capture
// ============================================================================
task automatic t_err_ovf();
  bit err;
  bit [31:0] v;
  line_t probe_lines[$];
  int tickets[$];
  int lend_ticket;
  line_t over_line;
  string links[3];
  links[0] = "m_req";
  links[1] = "m_rsp";
  links[2] = "m_dat";
  expect_proto_err++;
  wait_quiet();

  // A credit beyond 15 on each outbound link. The cache holds all its credits
  // when idle, so 16 more overflow it.
  for (int link = 0; link < 3; link++) begin
    string what;
    what = $sformatf("CRD_OVF on %s", links[link]);
    apb_write(0, `JL2_REG_IRQ_ENABLE, 32'h0, err);
    for (int k = 0; k < 16; k++) home_give_credit(0, link);
    wait_cycles(60);
    mt_expect_err(mt_bit(`JL2_ERR_CRD_OVF), `JL2_ERR_CRD_OVF, '0, 1'b0, what);
    apb_write(0, `JL2_REG_IRQ_ENABLE, mt_bit(`JL2_ERR_CRD_OVF), err);
    wait_cycles(2);
    check(irq[0], $sformatf("%s: irq not raised once enabled", what));
    apb_write(0, `JL2_REG_ERR_STATUS, 32'h3F, err);
    wait_cycles(2);
    check(!irq[0], $sformatf("%s: irq after W1C", what));
    apb_read(0, `JL2_REG_ERR_INFO, v, err);
    check_eq(v, `JL2_ERR_CRD_OVF, {what, ": ERR_INFO kept after W1C"});
  end
  apb_write(0, `JL2_REG_IRQ_ENABLE, mt_bit(`JL2_ERR_IN_OVF), err);

  // A snoop without credit. With no response credit coming back the cache
  // answers at most 15 snoops, its snoop queue fills and returns no credit,
  // and the home then sends one more snoop on a credit it was never given.
  cfg.crd_hold_pct = 100;
  for (int k = 0; k < `JL2_CRD_MAX + SNOOP_DEPTH + 2; k++) begin
    int t;
    probe_lines.push_back(line_at(1000 + k, 70));
    nb_probe(0, `JL2_SNP_SHARED, probe_lines[k], t);
    tickets.push_back(t);
  end
  wait_cycles(200);
  check(!irq[0], "IN_OVF: irq before the overflow");
  begin
    hcmd_t cmd;
    hcmd_result_t res;
    cmd = '{default: 0};
    cmd.kind = HCMD_LEND;
    cmd.cache = 0;
    cmd.txn = 0;
    api::home_request(cmd, res);
  end
  wait_cycles(60);
  foreach (fab_log[i]) if (fab_log[i].cache == 0 && fab_log[i].chan == CH_SNP) over_line = fab_log[i].line;
  mt_expect_err(mt_bit(`JL2_ERR_IN_OVF), `JL2_ERR_IN_OVF, addr_of(over_line), 1'b1,
                "IN_OVF on s_snp");

  // A later error sets its bit but keeps the capture
  cfg.crd_hold_pct = 0;
  wait_cycles(200);
  for (int k = 0; k < 16; k++) home_give_credit(0, 0);
  wait_cycles(60);
  mt_expect_err(mt_bit(`JL2_ERR_IN_OVF) | mt_bit(`JL2_ERR_CRD_OVF), `JL2_ERR_IN_OVF, addr_of(
                over_line), 1'b1, "CRD_OVF after IN_OVF");
  foreach (tickets[i]) begin
    hcmd_result_t res;
    if (probe_lines[i] != over_line) home_wait(tickets[i], res);
  end
  apb_write(0, `JL2_REG_ERR_STATUS, 32'h3F, err);
  wait_cycles(2);
  check(!irq[0], "irq after clearing every bit");
  $display("err_ovf: CRD_OVF on 3 links, IN_OVF on s_snp line 0x%0h, %0d probes answered",
           over_line, tickets.size());

  // The dropped snoop leaves an open probe at the home
  expect_proto_err--;
  reset_system();
  wait_ready();
  load_check(0, probe_lines[0], mem_read(probe_lines[0]), "load after the overflow");
endtask
`JL2_TEST(err_ovf)

// ============================================================================
// err_mshr_targets: an MSHR in error answers every merged target ERROR
// ============================================================================
// A store opens the miss, the rest merge behind it
task automatic mt_error_targets(line_t l, bit upgrade, ref int tk[$]);
  int t;
  nb_store(0, addr_of(l), rand_beat(), ALL_BYTES, t);
  tk.push_back(t);
  nb_amo(0, addr_of(l, 1) + 8, 1, `JL2_AMO_ADD, 64'd7, t);
  tk.push_back(t);
  nb_store(0, addr_of(l, 1), rand_beat(), 32'h0000_ff00, t);
  tk.push_back(t);
  nb_amo(0, addr_of(l) + 4, 0, `JL2_AMO_SWAP, 64'd3, t);
  tk.push_back(t);
  if (!upgrade) begin
    nb_load(0, addr_of(l), 1, t);
    tk.push_back(t);
  end
endtask

task automatic t_err_mshr_targets();
  bit err;
  cfg.home_random  = 0;
  cfg.home_latency = 120;
  jl2_ref_pkg::sb_enable = 0;
  expect_proto_err++;
  apb_write(0, `JL2_REG_IRQ_ENABLE, mt_bit(`JL2_ERR_BAD_STATE), err);
  for (int k = 0; k < 4; k++) begin
    line_t l;
    line_data_t d, x;
    int tk[$];
    longint t0;
    bit upgrade;
    int errors_seen;
    bit [2:0] st;
    string what;
    upgrade = k % 2 != 0;
    what = $sformatf("err_mshr_targets %s %0d", upgrade ? "Upgrade" : "ReadUnique", k);

    // The same requests with a correct home merge into one miss
    l = line_at(1250 + k, 80 + k);
    if (upgrade) make_shared(0, l);
    t0 = cycle;
    mt_error_targets(l, upgrade, tk);
    foreach (tk[i]) begin
      core_result_t r;
      wait_ticket(tk[i], r);
      expect_ok(r.status, {what, " without error"});
    end
    tk.delete();
    wait_quiet();
    $display("%s: without error %0d requests for %0d targets", what, count_reqs(0, l, t0),
             upgrade ? 4 : 5);
    check_eq(count_reqs(0, l, t0), 1, {what, ": requests without error (targets merged)"});

    l = line_at(1200 + k, 80 + k);
    if (upgrade) make_shared(0, l);
    d = mem_read(l);
    bad_grant_line = l;
    bad_grant = 1;
    t0 = cycle;

    mt_error_targets(l, upgrade, tk);
    errors_seen = 0;
    foreach (tk[i]) begin
      core_result_t r;
      wait_ticket(tk[i], r);
      if (r.status == 3'(`JL2_RSP_ERROR)) errors_seen++;
      else tb_error($sformatf("%s: target %0d answered %0d, expected ERROR", what, i, r.status));
    end
    bad_grant = 0;
    wait_quiet();
    $display("%s: %0d targets answered ERROR, %0d requests, %0d CompAcks, bad grants %0d", what,
             errors_seen, count_reqs(0, l, t0), count_msgs(0, CH_CRSP, `JL2_MRSP_COMPACK, l, t0),
             bad_grants);
    check_eq(count_reqs(0, l, t0), 1, {what, ": requests (every target merged)"});
    check_eq(count_msgs(0, CH_CRSP, `JL2_MRSP_COMPACK, l, t0), 1, {what, ": CompAck"});
    mt_expect_err(mt_bit(`JL2_ERR_BAD_STATE), `JL2_ERR_BAD_STATE, addr_of(l), 1'b1, what);
    apb_write(0, `JL2_REG_ERR_STATUS, 32'h3F, err);
    wait_cycles(2);
    check(!irq[0], {what, ": irq after W1C"});

    // Nothing was installed, and the line works again
    check(mt_state(0, l) == (upgrade ? `JL2_ST_S : `JL2_ST_I), $sformatf(
          "%s: line left as %s", what, mt_state_str(0, l)));
    load_check(0, l, d, {what, " load after"});
    x = {rand_beat(), rand_beat()};
    store_line(0, l, x);
    load_check(0, l, x, {what, " store after"});
  end
  apb_write(0, `JL2_REG_IRQ_ENABLE, 32'h0, err);
  expect_proto_err--;
endtask
`JL2_TEST(err_mshr_targets)

// ============================================================================
// err_upg_lost: UpgradeGrant for an Upgrade whose line was invalidated
// ============================================================================
// Both sharers INVAL the line at once, so both send Upgrade. The home serves
// one and invalidates the other, and then grants the loser's Upgrade without
// data, which the loser must refuse.
task automatic t_err_upg_lost();
  bit err;
  int lost_seen[2];
  if (NCACHES < 2) begin
    tb_error("err_upg_lost needs two caches");
    return;
  end
  cfg.home_random  = 0;
  cfg.home_latency = 60;
  jl2_ref_pkg::sb_enable = 0;
  expect_proto_err++;
  for (int c = 0; c < 2; c++) apb_write(c, `JL2_REG_IRQ_ENABLE, mt_bit(`JL2_ERR_UPG_LOST), err);
  for (int k = 0; k < 4; k++) begin
    line_t l;
    line_data_t d, x;
    bit [2:0] st;
    int t[2];
    core_result_t r[2];
    int loser, winner;
    longint t0;
    string what;
    what = $sformatf("err_upg_lost %0d", k);
    l = line_at(1800 + k, 120 + k);
    load(0, addr_of(l), 1, x, st);
    load(1, addr_of(l), 1, x, st);
    wait_quiet();
    check(mt_state(0, l) == `JL2_ST_S && mt_state(1, l) == `JL2_ST_S, $sformatf(
          "%s: line not shared (%s, %s)", what, mt_state_str(0, l), mt_state_str(1, l)));
    d = mem_read(l);

    lost_grant_line = l;
    lost_grant = 1;
    t0 = cycle;
    nb_simple(0, `JL2_OP_INVAL, addr_of(l), t[0]);
    nb_simple(1, `JL2_OP_INVAL, addr_of(l), t[1]);
    wait_ticket(t[0], r[0]);
    wait_ticket(t[1], r[1]);
    wait_quiet();
    check(!lost_grant, $sformatf("%s: no Upgrade was served as a ReadUnique", what));
    lost_grant = 0;
    loser = (r[1].status == 3'(`JL2_RSP_ERROR)) ? 1 : 0;
    winner = 1 - loser;
    lost_seen[loser]++;
    $display("%s: INVAL answered %0d by cache 0 and %0d by cache 1, cache %0d lost, %0d requests and %0d CompAcks from it",
             what, r[0].status, r[1].status, loser, count_reqs(loser, l, t0), count_msgs(
             loser, CH_CRSP, `JL2_MRSP_COMPACK, l, t0));

    // The loser answers ERROR, sends its CompAck and keeps nothing
    check_eq(r[loser].status, `JL2_RSP_ERROR, {what, ": INVAL of the cache that lost"});
    check_eq(r[winner].status, `JL2_RSP_OKAY, {what, ": INVAL of the cache that won"});
    check_eq(count_msgs(loser, CH_REQ, `JL2_REQ_UPG, l, t0), 1, {what, ": Upgrades of the loser"});
    check_eq(count_reqs(loser, l, t0), 1, {what, ": requests of the loser"});
    check_eq(count_msgs(loser, CH_CRSP, `JL2_MRSP_COMPACK, l, t0), 1, {what, ": CompAck"});
    mt_expect_err(mt_bit(`JL2_ERR_UPG_LOST), `JL2_ERR_UPG_LOST, addr_of(l), 1'b1, what, loser);
    mt_expect_err(0, 0, '0, 1'b0, {what, " winner"}, winner);
    check(mt_state(0, l) == `JL2_ST_I && mt_state(1, l) == `JL2_ST_I, $sformatf(
          "%s: final states %s and %s", what, mt_state_str(0, l), mt_state_str(1, l)));
    check_line(mem_read(l), d, {what, " memory"});
    apb_write(loser, `JL2_REG_ERR_STATUS, 32'h3F, err);
    wait_cycles(2);
    check(!irq[loser], {what, ": irq after W1C"});

    // The line works again from a new miss
    load_check(loser, l, d, {what, " load after"});
    x = {rand_beat(), rand_beat()};
    store_line(loser, l, x);
    load_check(loser, l, x, {what, " store after"});
  end
  for (int c = 0; c < 2; c++) apb_write(c, `JL2_REG_IRQ_ENABLE, 32'h0, err);
  expect_proto_err--;
  $display("err_upg_lost: cache 0 lost %0d times, cache 1 %0d times", lost_seen[0],
           lost_seen[1]);
endtask
`JL2_TEST(err_upg_lost)

// ============================================================================
// lr_hold_expire: CompAck held after an LR grant, then released at 64 cycles
// ============================================================================
longint mt_c0_fill_last;  // cycle of the second grant beat at cache 0's port
longint mt_c0_compack;  // cycle of the last CompAck at cache 0's port
longint mt_c0_upg_grant;  // cycle of the last UpgradeGrant at cache 0's port
int     mt_c0_fill_beats;
line_t  mt_c0_compack_line;

always @(posedge clk) begin
  if (rst_n) begin
    if (`JL2_MT_C0.s_dat_valid) begin
      mt_c0_fill_beats++;
      if (mt_c0_fill_beats % 2 == 0) mt_c0_fill_last = cycle;
    end
    if (`JL2_MT_C0.s_rsp_valid && `JL2_MT_C0.s_rsp_op == `JL2_SRSP_UPGGRANT)
      mt_c0_upg_grant = cycle;
    if (`JL2_MT_C0.m_rsp_valid && `JL2_MT_C0.m_rsp_op == `JL2_MRSP_COMPACK) begin
      mt_c0_compack = cycle;
      mt_c0_compack_line = line_t'(`JL2_MT_C0.m_rsp_line);
    end
  end
end

// An LR on an S line opens an Upgrade. Its CompAck must come 64 to 88 cycles
// after the UpgradeGrant, and another cache's store must wait for it.
task automatic mt_lr_on_shared(line_t l, bit other, string what);
  int tl, t1;
  core_result_t r, r1;
  longint grant, ack;
  int delta;
  make_shared(0, l);
  wait_quiet();
  mt_c0_compack = 0;
  mt_c0_upg_grant = 0;
  nb_lr(0, addr_of(l) + 8, 1, tl);
  wait_ticket(tl, r);
  expect_ok(r.status, what);
  if (other) nb_store(1, addr_of(l), rand_beat(), ALL_BYTES, t1);
  grant = mt_c0_upg_grant;
  check(grant != 0, $sformatf("%s: no UpgradeGrant seen", what));
  while (mt_c0_compack == 0 && cycle - grant < 400) wait_cycles(1);
  ack = mt_c0_compack;
  delta = int'(ack - grant);
  if (other) begin
    wait_ticket(t1, r1);
    check(r1.last_cycle > ack, $sformatf("%s: other cache's store done before the CompAck",
                                         what));
  end
  $display("%s: CompAck %0d cycles after the UpgradeGrant", what, delta);
  check(mt_c0_compack_line == l, $sformatf("%s: CompAck for another line", what));
  check(delta >= `JL2_LR_HOLD_LIMIT && delta <= `JL2_LR_HOLD_LIMIT + 24, $sformatf(
        "%s: CompAck %0d cycles after the UpgradeGrant, expected %0d to %0d", what, delta,
        `JL2_LR_HOLD_LIMIT, `JL2_LR_HOLD_LIMIT + 24));
  wait_quiet();
endtask

task automatic t_lr_hold_expire();
  int lo, hi;
  int plain_max;
  lo = 1 << 30;
  hi = 0;
  plain_max = 0;
  cfg.home_random = 0;
  cfg.home_latency = 40;
  for (int k = 0; k < 6; k++) begin
    line_t l;
    bit [63:0] v;
    bit [2:0] st;
    int t1;
    core_result_t r1;
    longint fill, ack, rsp;
    int delta;
    string what;
    what = $sformatf("lr_hold_expire %0d", k);
    l = line_at(1300 + k, 90 + k);
    mt_c0_compack = 0;
    lr(0, addr_of(l) + 8, 1, v, st);
    expect_ok(st, what);
    fill = mt_c0_fill_last;
    rsp = cycle;

    // Another cache's store must wait for the CompAck
    if (NCACHES > 1 && k % 2 == 1) nb_store(1, addr_of(l), rand_beat(), ALL_BYTES, t1);
    while (mt_c0_compack == 0 && cycle - fill < 400) wait_cycles(1);
    ack = mt_c0_compack;
    delta = int'(ack - fill);
    if (NCACHES > 1 && k % 2 == 1) begin
      wait_ticket(t1, r1);
      check(r1.last_cycle > ack, $sformatf("%s: other cache's store done before the CompAck",
                                           what));
    end
    $display("%s: LR answered %0d cycles after the fill, CompAck %0d cycles after it", what, int'(
             rsp - fill), delta);
    if (delta < lo) lo = delta;
    if (delta > hi) hi = delta;
    check(mt_c0_compack_line == l, $sformatf("%s: CompAck for another line", what));
    check(delta >= `JL2_LR_HOLD_LIMIT && delta <= `JL2_LR_HOLD_LIMIT + 24, $sformatf(
          "%s: CompAck %0d cycles after the fill, expected %0d to %0d", what, delta,
          `JL2_LR_HOLD_LIMIT, `JL2_LR_HOLD_LIMIT + 24));
    wait_quiet();
  end

  // A prompt SC releases the CompAck, and a plain miss never holds it
  for (int k = 0; k < 4; k++) begin
    line_t l;
    bit [63:0] v;
    bit [2:0] st;
    longint fill;
    int delta;
    l = line_at(1400 + k, 100 + k);
    mt_c0_compack = 0;
    if (k % 2 == 0) begin
      lr(0, addr_of(l), 0, v, st);
      fill = mt_c0_fill_last;
      sc(0, addr_of(l), 0, 64'(mt_value(0)), st);
      expect_ok(st, "SC after LR");
    end else begin
      line_data_t d;
      load(0, addr_of(l), 1, d, st);
      fill = mt_c0_fill_last;
    end
    while (mt_c0_compack == 0 && cycle - fill < 400) wait_cycles(1);
    delta = int'(mt_c0_compack - fill);
    $display("lr_hold_expire: %s, CompAck %0d cycles after the fill", (k % 2 == 0) ?
             "LR then SC" : "plain load", delta);
    check(delta < `JL2_LR_HOLD_LIMIT, $sformatf("lr_hold_expire: CompAck held %0d cycles without an open LR",
                                                 delta));
    if (delta > plain_max) plain_max = delta;
  end
  $display("lr_hold_expire: held CompAck %0d to %0d cycles after the fill, released ones within %0d",
           lo, hi, plain_max);

  // The same hold after the UpgradeGrant of an LR on an S line
  for (int k = 0; k < 4; k++) begin
    string what;
    what = $sformatf("lr_hold_expire LR on S %0d", k);
    mt_lr_on_shared(line_at(1450 + k, 110 + k), NCACHES > 1 && k % 2 == 1, what);
  end
endtask
`JL2_TEST(lr_hold_expire)

// An LR merged behind a store or load miss of its line is served by that
// grant without a CompAck hold. A prompt SC must still succeed when no other
// cache touches the line.
task automatic t_lr_hold_merged();
  int sc_done[2];
  int longest;
  cfg.home_random = 0;
  cfg.home_latency = 40;
  longest = 0;
  for (int k = 0; k < 8; k++) begin
    line_t l;
    bit store, other;
    int ts, tl, t1;
    core_result_t r, r1;
    bit [2:0] st;
    longint fill;
    int delta;
    string what;
    store = k % 2 == 0;
    other = NCACHES > 1 && k >= 4;
    what = $sformatf("lr_hold_merged LR behind a %s miss %0d%s", store ? "store" : "load", k,
                     other ? ", other cache stores" : "");
    l = line_at(1460 + k, 115 + k);
    mt_c0_compack = 0;
    mt_c0_fill_last = 0;
    if (store) nb_store(0, addr_of(l, 1), rand_beat(), ALL_BYTES, ts);
    else nb_load(0, addr_of(l), 1, ts);
    nb_lr(0, addr_of(l) + 8, 1, tl);
    wait_ticket(ts, r);
    expect_ok(r.status, {what, " miss"});
    wait_ticket(tl, r);
    expect_ok(r.status, {what, " LR"});
    fill = mt_c0_fill_last;
    if (other) nb_store(1, addr_of(l), rand_beat(), ALL_BYTES, t1);
    sc(0, addr_of(l) + 8, 1, 64'(mt_value(0)), st);
    if (!other) expect_ok(st, {what, " SC"});
    else
      check(st == 3'(`JL2_RSP_OKAY) || st == 3'(`JL2_RSP_SC_FAIL), $sformatf(
            "%s: SC answered %0d", what, st));
    sc_done[st == 3'(`JL2_RSP_OKAY)]++;
    while (mt_c0_compack == 0 && cycle - fill < 400) wait_cycles(1);
    delta = int'(mt_c0_compack - fill);
    if (delta > longest) longest = delta;
    $display("%s: SC answered %0d, CompAck %0d cycles after the grant", what, st, delta);
    check(mt_c0_compack != 0 && mt_c0_compack_line == l, $sformatf(
          "%s: no CompAck for the line", what));
    check(delta < `JL2_LR_HOLD_LIMIT, $sformatf("%s: CompAck held %0d cycles for a merged LR",
                                                what, delta));
    if (other) begin
      wait_ticket(t1, r1);
      expect_ok(r1.status, {what, " other cache's store"});
    end

    // Memory as the model once cache 0 gives the line up
    wait_quiet();
    inval(0, addr_of(l), st);
    expect_ok(st, {what, " INVAL"});
    mt_settle(l, what);
    if (jl2_ref_pkg::jl2_ref_check_mem_line(longint'(l), mem_read(l), cycle) != 0)
      tb_error($sformatf("%s: memory is not the last write", what));
  end
  $display("lr_hold_merged: %0d SCs succeeded, %0d failed, CompAck at most %0d cycles after the grant",
           sc_done[1], sc_done[0], longest);
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, "lr_hold_merged: reference model errors");
endtask
`JL2_TEST(lr_hold_merged)

// ============================================================================
// install_age: an install beats a continuous stream of snoop ops
// ============================================================================
int     mt_snp_rsp_credit;
longint mt_snp_start [256];
int     mt_snp_blocked[256];
bit     mt_snp_open  [256];
int     mt_snp_max;
int     mt_snp_count;

always @(posedge clk) begin
  if (!rst_n) begin
    mt_snp_rsp_credit = 0;
    for (int s = 0; s < 256; s++) mt_snp_open[s] = 1'b0;
  end else begin
    for (int s = 0; s < 256; s++) if (mt_snp_open[s] && mt_snp_rsp_credit == 0) mt_snp_blocked[s]++;
    if (`JL2_MT_C0.s_snp_valid) begin
      mt_snp_open[`JL2_MT_C0.s_snp_txn] = 1'b1;
      mt_snp_start[`JL2_MT_C0.s_snp_txn] = cycle;
      mt_snp_blocked[`JL2_MT_C0.s_snp_txn] = 0;
    end
    if (`JL2_MT_C0.m_rsp_valid && `JL2_MT_C0.m_rsp_op == `JL2_MRSP_SNPRESP &&
        mt_snp_open[`JL2_MT_C0.m_rsp_txn]) begin
      int lat;
      lat = int'(cycle - mt_snp_start[`JL2_MT_C0.m_rsp_txn]) -
          mt_snp_blocked[`JL2_MT_C0.m_rsp_txn];
      mt_snp_open[`JL2_MT_C0.m_rsp_txn] = 1'b0;
      mt_snp_count++;
      if (lat > mt_snp_max) mt_snp_max = lat;
    end
    mt_snp_rsp_credit = mt_snp_rsp_credit + int'(`JL2_MT_C0.m_rsp_crd) -
        int'(`JL2_MT_C0.m_rsp_valid);
    if (mt_snp_rsp_credit > `JL2_CRD_MAX) mt_snp_rsp_credit = `JL2_CRD_MAX;
  end
end

task automatic t_install_age();
  line_t targets[$];
  line_data_t d;
  bit [2:0] st;
  bit stop;
  int aged0, installs0, snoops0, waits0;
  longint flood_start, flood_end;
  int misses;
  int open_q[$];
  cfg.home_random = 0;
  cfg.home_latency = 30;
  cfg.req_credits = 15;
  cfg.rsp_credits = 15;
  cfg.dat_credits = 15;
  cfg.timeout_cycles = 2_000_000;

  // E lines in odd sets. Each SnpShared turns one to S by a snoop op with no
  // data, so the stream is not limited by the data link.
  for (int i = 0; i < 3 * SETS / 2; i++) targets.push_back(line_at(1500 + i % 3, 2 * (i / 3) + 1));
  foreach (targets[i]) begin
    int t;
    core_result_t r;
    if (open_q.size() >= 32) wait_ticket(open_q.pop_front(), r);
    nb_load(0, addr_of(targets[i]), 1, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) begin
    core_result_t r;
    wait_ticket(open_q.pop_front(), r);
  end
  wait_quiet();

  aged0 = arb_aged_installs[0];
  installs0 = arb_installs[0];
  snoops0 = arb_snoop_ops[0];
  waits0 = arb_snoop_waits[0];
  mt_snp_max = 0;
  mt_snp_count = 0;
  stop = 0;
  misses = 0;
  flood_start = cycle;
  flood_end = cycle;
  fork
    begin
      int probes[$];
      foreach (targets[i]) begin
        int t;
        hcmd_result_t res;
        if (probes.size() >= 4 * SNOOP_DEPTH) home_wait(probes.pop_front(), res);
        nb_probe(0, `JL2_SNP_SHARED, targets[i], t);
        probes.push_back(t);
      end
      while (probes.size() != 0) begin
        hcmd_result_t res;
        home_wait(probes.pop_front(), res);
      end
      flood_end = cycle;
      stop = 1;
    end
    // Bursts of misses and hits with the core response port stalled, so
    // installs wait for response slots and age while snoop ops stream
    begin
      line_t hit;
      hit = line_at(1599, 0);
      load(0, addr_of(hit), 1, d, st);
      cfg.rsp_stall_pct = 80;
      wait_cycles(50);
      while (!stop) begin
        int burst[$];
        for (int k = 0; k < 4; k++) begin
          int t;
          nb_load(0, addr_of(line_at(1600 + misses / (SETS / 2), 2 * (misses % (SETS / 2)))), 1, t);
          burst.push_back(t);
          misses++;
          nb_load(0, addr_of(hit, k % 2), 1, t);
          burst.push_back(t);
          nb_load(0, addr_of(hit, (k + 1) % 2), 1, t);
          burst.push_back(t);
        end
        foreach (burst[i]) begin
          core_result_t r;
          wait_ticket(burst[i], r);
          expect_ok(r.status, "install_age load");
        end
      end
      cfg.rsp_stall_pct = 0;
    end
  join
  wait_quiet();
  $display("install_age: %0d snoop ops in %0d cycles, a snoop op waiting in %0d of them",
           arb_snoop_ops[0] - snoops0, flood_end - flood_start, arb_snoop_waits[0] - waits0);
  $display("install_age: %0d installs, %0d won against a waiting snoop op, %0d misses",
           arb_installs[0] - installs0, arb_aged_installs[0] - aged0, misses);
  $display("install_age: snoop service max %0d cycles over %0d snoops", mt_snp_max, mt_snp_count);
  check(arb_aged_installs[0] - aged0 > 0, "install_age: no install won against a snoop op");
  check(mt_snp_count > 0, "install_age: no snoop measured");
  check(mt_snp_max <= 20, $sformatf("install_age: snoop service %0d cycles, limit 20", mt_snp_max));
endtask
`JL2_TEST(install_age)

// ============================================================================
// apb_first_cycle: APB access right after reset
// ============================================================================
// Samples of the APB port of cache 0 per cycle, as the cache sees them
bit     mt_apb_log_on;
longint mt_rst_rise;

always @(posedge clk) begin
  if (!rst_n) mt_rst_rise = -1;
  else if (mt_rst_rise < 0) mt_rst_rise = cycle;
end

task automatic t_apb_first_cycle();
  bit err;
  bit [31:0] v;
  for (int round = 0; round < 4; round++) begin
    bit access_first;
    bit write;
    bit ready;
    bit slverr;
    bit [31:0] rdata;
    bit [11:0] addr;
    bit [31:0] wdata;
    int n;
    longint access_cycle;
    string what;
    access_first = round % 2 != 0;
    write = round >= 2;
    addr = write ? `JL2_REG_IRQ_ENABLE : `JL2_REG_ID;
    wdata = 32'h0000_0015;
    what = $sformatf("apb_first_cycle %s, %s in the first cycle", write ? "write" : "read",
                     access_first ? "access phase" : "setup phase");
    n = 3 + round;
    reset_request = n;

    // The tick in which reset is seen low for the first time is one cycle
    // after the request was taken, so rst_n rises n - 1 ticks later.
    @(posedge clk);
    while (rst_n) @(posedge clk);
    repeat (n - 1 - (access_first ? 1 : 0)) @(posedge clk);
    apb_psel[0]    <= 1'b1;
    apb_penable[0] <= 1'b0;
    apb_pwrite[0]  <= write;
    apb_paddr[0]   <= addr;
    apb_pwdata[0]  <= wdata;
    @(posedge clk);
    apb_penable[0] <= 1'b1;
    @(posedge clk);
    access_cycle = cycle;
    ready  = apb_pready[0];
    rdata  = apb_prdata[0];
    slverr = apb_pslverr[0];
    apb_psel[0]    <= 1'b0;
    apb_penable[0] <= 1'b0;
    @(posedge clk);
    check(rst_n, $sformatf("%s: access phase not after reset", what));
    $display("%s: reset rose at %0d, access phase sampled at %0d, pready %0d prdata 0x%0h", what,
             mt_rst_rise, access_cycle, ready, rdata);
    check_eq(access_cycle - mt_rst_rise, access_first ? 0 : 1, {what, ": access phase cycle"});
    check(ready, $sformatf("%s: PREADY low in the access phase", what));
    check(!slverr, $sformatf("%s: PSLVERR", what));
    if (!write) check_eq(rdata, `JL2_ID_VALUE, {what, ": ID"});
    else begin
      apb_read(0, `JL2_REG_IRQ_ENABLE, v, err);
      check_eq(v, wdata, {what, ": IRQ_ENABLE written"});
      apb_write(0, `JL2_REG_IRQ_ENABLE, 32'h0, err);
    end
    wait_ready();
  end
endtask
`JL2_TEST(apb_first_cycle)

// ============================================================================
// ram_tiles: every set and way written and read back
// ============================================================================
function automatic beat_t mt_tile_beat(line_t line, int beat);
  beat_t b;
  for (int w = 0; w < 8; w++) b[w*32+:32] = {4'hC, 1'(beat), 3'(w), 24'(line)};
  return b;
endfunction

task automatic t_ram_tiles();
  int lines;
  int bad;
  int open_q[$];
  longint t0;
  int misses;
  lines = SETS * WAYS;
  cfg.req_credits = 15;
  cfg.rsp_credits = 15;
  cfg.dat_credits = 15;
  cfg.home_random = 0;
  cfg.home_latency = 20;
  cfg.timeout_cycles = 4_000_000;
  $display("ram_tiles: %0d sets, %0d ways, %0d MSHRs: tag copy %0d rows, data bank %0d rows",
           SETS, WAYS, MSHRS, SETS, SETS / 2 * WAYS);

  // Every fill buffer row: one load miss per MSHR, all open at once at a slow
  // home, then the lines are dropped again so the sets start empty
  begin
    line_t fills[$];
    bit [31:0] status;
    bit err;
    int busy;
    bit [2:0] st;
    cfg.home_latency = 400;
    for (int i = 0; i < MSHRS; i++) begin
      int t;
      fills.push_back(line_at(WAYS + 1 + i / SETS, i % SETS));
      nb_load(0, addr_of(fills[i], i % 2), 1, t);
      open_q.push_back(t);
    end
    wait_cycles(100);
    apb_read(0, `JL2_REG_STATUS, status, err);
    busy = int'(status[7:2]);
    foreach (fills[i]) begin
      core_result_t r;
      wait_ticket(open_q.pop_front(), r);
      expect_ok(r.status, "ram_tiles fill");
      check_line(r.data, mem_read(fills[i]), $sformatf("ram_tiles fill of line 0x%0h", fills[i]));
    end
    foreach (fills[i]) begin
      inval(0, addr_of(fills[i]), st);
      expect_ok(st, "ram_tiles INVAL after the fills");
    end
    wait_quiet();
    cfg.home_latency = 20;
    $display("ram_tiles: %0d load misses, STATUS.MSHRS_BUSY %0d of %0d", fills.size(), busy,
             MSHRS);
    check_eq(busy, MSHRS, "ram_tiles: MSHRs busy during the fills");
  end

  // Both beats of every line, the second merging into the first one's miss
  for (int i = 0; i < lines; i++) begin
    line_t l;
    int t;
    core_result_t r;
    l = line_at(i / SETS + 1, i % SETS);
    if (open_q.size() >= 4 * MSHRS) begin
      wait_ticket(open_q.pop_front(), r);
      expect_ok(r.status, "ram_tiles store");
    end
    nb_store(0, addr_of(l, 0), mt_tile_beat(l, 0), ALL_BYTES, t);
    open_q.push_back(t);
    nb_store(0, addr_of(l, 1), mt_tile_beat(l, 1), ALL_BYTES, t);
    open_q.push_back(t);
  end
  while (open_q.size() != 0) begin
    core_result_t r;
    wait_ticket(open_q.pop_front(), r);
    expect_ok(r.status, "ram_tiles store");
  end
  wait_quiet();

  // Read back: every line hits with its own data
  t0 = cycle;
  bad = 0;
  for (int i = 0; i < lines; i++) begin
    line_t l;
    int t;
    core_result_t r;
    l = line_at(i / SETS + 1, i % SETS);
    nb_load(0, addr_of(l, i % 2), 1, t);
    open_q.push_back(t);
    if (open_q.size() >= 16) begin
      int tt;
      tt = open_q.pop_front();
      wait_ticket(tt, r);
    end
  end
  while (open_q.size() != 0) begin
    core_result_t r;
    wait_ticket(open_q.pop_front(), r);
  end
  for (int i = 0; i < lines; i++) begin
    line_t l;
    line_data_t d;
    bit [2:0] st;
    l = line_at(i / SETS + 1, i % SETS);
    if (i % 7 == 0 || i < 2 * WAYS) begin
      load(0, addr_of(l, 0), 1, d, st);
      if (d != {mt_tile_beat(l, 1), mt_tile_beat(l, 0)}) begin
        if (bad < 8) tb_error($sformatf("ram_tiles: line 0x%0h read back wrong", l));
        bad++;
      end
    end
  end
  misses = 0;
  foreach (fab_log[i]) if (fab_log[i].cyc >= t0 && fab_log[i].chan == CH_REQ) misses++;
  $display("ram_tiles: %0d lines written and read back, %0d wrong, %0d requests during the read-back",
           lines, bad, misses);
  check(misses == 0, "ram_tiles: read-back missed, so not every way held its line");
  check(jl2_ref_pkg::jl2_ref_finish(cycle) == 0, "ram_tiles: reference model errors");
endtask
`JL2_TEST(ram_tiles)

`undef JL2_MT_C0
// verilator lint_on UNUSEDSIGNAL
