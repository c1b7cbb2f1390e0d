// ============================================================================
// jl2_hn_req_q_tb.sv : request queue unit test against a model
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_req_q_tb #(
    parameter int TRACKERS    = 4,
    parameter int BINV        = 2,
    parameter int REQ_DEPTH   = 15,
    parameter int SLICE_BITS  = 2,
    parameter int PADDR_WIDTH = 32
);

  localparam int LINE_W = PADDR_WIDTH - 6;
  localparam int BINV_W = (BINV > 1) ? $clog2(BINV) : 1;
  localparam int SLOT_W = $clog2(REQ_DEPTH);
  localparam int HIDS = 128;
  localparam int BINV_BASE = 64;

  // Traffic
  localparam int POOL = 8;
  localparam int PCT_ARRIVE = 60;
  localparam int PCT_TAKE = 70;
  localparam int PCT_FREE = 25;
  localparam int PCT_SHORT = 10;
  localparam int PCT_BINV = 30;
  localparam int PCT_BAD = 5;
  localparam int PCT_BANK_NOISE = 15;

  // Watchdogs, in cycles
  localparam int AGE_LIMIT = 5000;
  localparam int QUIET_LIMIT = 2000;
  localparam int CYCLE_LIMIT = 2000000;

  localparam logic [1:0] RESULT_ALLOC = 2'd0;
  localparam logic [1:0] RESULT_NONE = 2'd1;
  localparam logic [1:0] RESULT_BUSY = 2'd2;
  localparam logic [1:0] RESULT_SHORT = 2'd3;

  // ==========================================================================
  // Clock, reset and random numbers
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned rng_state;
  longint cycle = 0;
  int unsigned seed;
  int unsigned requests;
  bit trace;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction

  function automatic bit chance(int pct);
    return (rand32() % 100) < pct;
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                       req_in_valid;
  logic [                2:0] req_in_op;
  logic [                5:0] req_in_txn;
  logic [         LINE_W-1:0] req_in_line;
  logic [                6:0] req_in_src;
  logic                       req_in_retain;
  logic                       req_in_bad;
  logic                       req_slot_free;
  logic [       TRACKERS-1:0] trk_busy;
  logic [TRACKERS*LINE_W-1:0] trk_line;
  logic [           BINV-1:0] binv_busy;
  logic [    BINV*LINE_W-1:0] binv_line;
  logic                       binv_alloc_valid;
  logic [         BINV_W-1:0] binv_alloc_idx;
  logic [         LINE_W-1:0] binv_alloc_line;
  logic                       free_valid;
  logic [                6:0] free_hid;
  logic [                3:0] bank_busy;
  logic                       offer_valid;
  logic                       offer_ready;
  logic [         SLOT_W-1:0] offer_slot;
  logic [                2:0] offer_op;
  logic [                5:0] offer_txn;
  logic [         LINE_W-1:0] offer_line;
  logic [                6:0] offer_src;
  logic                       offer_retain;
  logic                       offer_bad;
  logic                       h3_valid;
  logic [         SLOT_W-1:0] h3_slot;
  logic [                1:0] h3_result;
  logic [                6:0] h3_hid;
  logic [      REQ_DEPTH-1:0] reserve_younger;
  logic [         LINE_W-1:0] reserve_line;
  logic [                3:0] req_count;

  jl2_hn_req_q #(
      .TRACKERS   (TRACKERS),
      .BINV       (BINV),
      .REQ_DEPTH  (REQ_DEPTH),
      .SLICE_BITS (SLICE_BITS),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_in_valid    (req_in_valid),
      .req_in_op       (req_in_op),
      .req_in_txn      (req_in_txn),
      .req_in_line     (req_in_line),
      .req_in_src      (req_in_src),
      .req_in_retain   (req_in_retain),
      .req_in_bad      (req_in_bad),
      .req_slot_free   (req_slot_free),
      .trk_busy        (trk_busy),
      .trk_line        (trk_line),
      .binv_busy       (binv_busy),
      .binv_line       (binv_line),
      .binv_alloc_valid(binv_alloc_valid),
      .binv_alloc_idx  (binv_alloc_idx),
      .binv_alloc_line (binv_alloc_line),
      .free_valid      (free_valid),
      .free_hid        (free_hid),
      .bank_busy       (bank_busy),
      .offer_valid     (offer_valid),
      .offer_ready     (offer_ready),
      .offer_slot      (offer_slot),
      .offer_op        (offer_op),
      .offer_txn       (offer_txn),
      .offer_line      (offer_line),
      .offer_src       (offer_src),
      .offer_retain    (offer_retain),
      .offer_bad       (offer_bad),
      .h3_valid        (h3_valid),
      .h3_slot         (h3_slot),
      .h3_result       (h3_result),
      .h3_hid          (h3_hid),
      .reserve_younger (reserve_younger),
      .reserve_line    (reserve_line),
      .req_count       (req_count)
  );

  // ==========================================================================
  // Model of the queue
  // ==========================================================================
  typedef enum int {
    ST_READY,
    ST_ISSUED,
    ST_WAIT_REQ,
    ST_WAIT_HID,
    ST_WAIT_FREE
  } state_e;

  typedef struct {
    int unsigned       id;
    logic [LINE_W-1:0] line;
    logic [2:0]        op;
    logic [5:0]        txn;
    logic [6:0]        src;
    logic              retain;
    logic              bad;
    state_e            state;
    int unsigned       wait_id;
    int                wait_hid;
    int                slot;
    longint            born;
    logic [HIDS-1:0]   must;
    bit                lost;
  } request_t;

  // Requests in arrival order, oldest first
  request_t queue[$];
  int unsigned next_id = 0;
  int unsigned sent = 0;
  int unsigned done = 0;
  int credits;
  bit free_last = 1'b0;

  // Paths reached, printed at the end
  int unsigned seen_wait_req;
  int unsigned seen_wait_hid;
  int unsigned seen_ahead_alloc;
  int unsigned seen_ahead_none;
  int unsigned seen_victim_arrival;
  int unsigned seen_moved;
  int unsigned seen_busy;
  int unsigned seen_short;
  int unsigned seen_short_guard;
  int unsigned seen_holder_change;
  int unsigned seen_bank_skip;
  int prev_holder_id = -1;
  longint last_leave = 0;

  // A handle is busy from the cycle after its allocation. Its busy bit
  // drops in the cycle of its free pulse or in the cycle after, at random.
  logic [HIDS-1:0] hid_busy;
  logic [LINE_W-1:0] hid_line[HIDS];
  logic [HIDS-1:0] drop_next;

  // Pipe stages H1 to H3, holding request IDs
  bit stage_valid[1:3];
  int unsigned stage_id[1:3];
  logic [LINE_W-1:0] stage_line[1:3];

  logic [LINE_W-1:0] pool[POOL];

  function automatic int find(int unsigned id);
    foreach (queue[i]) if (queue[i].id == id) return i;
    return -1;
  endfunction

  function automatic int find_by_tag(logic [6:0] src, logic [5:0] txn);
    foreach (queue[i]) if (queue[i].src == src && queue[i].txn == txn) return i;
    return -1;
  endfunction

  function automatic logic [1:0] bank_of(logic [LINE_W-1:0] line);
    return line[SLICE_BITS+:2];
  endfunction

  function automatic logic [6:0] hid_of_binv(int b);
    return 7'(BINV_BASE + b);
  endfunction

  // Oldest loser that has not allocated
  function automatic int holder();
    foreach (queue[i]) if (queue[i].lost) return i;
    return -1;
  endfunction

  task automatic fail(string what);
    $display("FAIL jl2_hn_req_q_tb cycle %0d seed %0d: %s", cycle, seed, what);
    $fatal(1, what);
  endtask

  // Events of the cycle and the model state, with +TRACE
  task automatic print_cycle();
    string line_text = "";
    if (req_in_valid)
      line_text = {
        line_text,
        $sformatf(" in[%0h op%0d %0d/%0d]", req_in_line, req_in_op, req_in_src, req_in_txn)
      };
    if (offer_valid)
      line_text = {
        line_text,
        $sformatf(
            " offer[s%0d %0d/%0d %s]",
            offer_slot,
            offer_src,
            offer_txn,
            offer_ready ? "taken" : "left"
        )
      };
    if (h3_valid)
      line_text = {line_text, $sformatf(" h3[s%0d r%0d hid%0d]", h3_slot, h3_result, h3_hid)};
    if (free_valid) line_text = {line_text, $sformatf(" free[%0d]", free_hid)};
    line_text = {line_text, $sformatf(" banks %b busy %h", bank_busy, hid_busy)};
    $display("%0d:%s", cycle, line_text);
    foreach (queue[i])
      $display(
          "    id %0d %0d/%0d line %0h slot %0d state %s wait_id %0d wait_hid %0d",
          queue[i].id,
          queue[i].src,
          queue[i].txn,
          queue[i].line,
          queue[i].slot,
          queue[i].state.name(),
          queue[i].wait_id,
          queue[i].wait_hid
      );
  endtask

  // ==========================================================================
  // Checks of cycle c, at the falling edge
  // ==========================================================================
  task automatic check_outputs();
    int expect_index = -1;
    int h;

    // Oldest ready request whose bank is free
    foreach (queue[i]) begin
      if (queue[i].state == ST_READY && bank_busy[bank_of(queue[i].line)] && expect_index < 0)
        seen_bank_skip++;
      if (queue[i].state == ST_READY && !bank_busy[bank_of(queue[i].line)]) begin
        expect_index = i;
        break;
      end
    end

    if (offer_valid !== (expect_index >= 0))
      fail($sformatf("offer_valid %0b, model expects %0b", offer_valid, expect_index >= 0));

    if (expect_index >= 0) begin
      int got = find_by_tag(offer_src, offer_txn);
      if (got != expect_index)
        fail($sformatf(
             "offer of src %0d txn %0d, model expects id %0d",
             offer_src,
             offer_txn,
             queue[expect_index].id
             ));
      if (offer_line !== queue[got].line || offer_op !== queue[got].op ||
          offer_retain !== queue[got].retain || offer_bad !== queue[got].bad)
        fail("offer fields differ from the arrival");

      // Per-line order and busy lines, independent of the wait states
      for (int j = 0; j < got; j++) begin
        if (queue[j].line == queue[got].line)
          fail($sformatf(
               "id %0d offered ahead of older id %0d of its line", queue[got].id, queue[j].id));
      end
      if (queue[got].must != '0)
        fail($sformatf(
             "id %0d offered while its line is held by a handle it must wait for", queue[got].id));

      // Slot stays with the request while it is in the buffer
      if (queue[got].slot >= 0 && queue[got].slot != int'(offer_slot)) fail("offer slot changed");
      foreach (queue[k]) begin
        if (k != got && queue[k].slot == int'(offer_slot))
          fail($sformatf(
               "slot %0d offered for id %0d is held by id %0d",
               offer_slot,
               queue[got].id,
               queue[k].id
               ));
      end
    end

    if (req_count !== 4'(queue.size()))
      fail($sformatf("req_count %0d, model %0d", req_count, queue.size()));

    h = holder();
    if (h >= 0 && int'(queue[h].id) != prev_holder_id) begin
      seen_holder_change++;
      prev_holder_id = int'(queue[h].id);
    end
    if (h < 0) begin
      if (reserve_younger !== '0) fail("requests held back with no reservation");
    end else begin
      if ($countones(reserve_younger) != queue.size() - 1 - h)
        fail($sformatf(
             "%0d requests held back, model %0d behind the holder",
             $countones(
                 reserve_younger
             ),
             queue.size() - 1 - h
             ));
      foreach (queue[k]) begin
        if (queue[k].slot >= 0 && reserve_younger[queue[k].slot] !== (k > h))
          fail($sformatf(
               "id %0d held back %0b, model %0b", queue[k].id, reserve_younger[queue[k].slot], k > h
               ));
      end
      if (reserve_line !== queue[h].line) fail("reservation line is not the holder's");
    end

    if (req_slot_free !== (h3_valid && (h3_result == RESULT_ALLOC || h3_result == RESULT_NONE)))
      fail("req_slot_free does not follow the departures");
  endtask

  // ==========================================================================
  // Model step from cycle c to c+1, on the inputs of cycle c
  // ==========================================================================
  task automatic step_model();
    int taken = -1;
    int result_index = -1;
    int unsigned result_id = 0;
    logic [HIDS-1:0] busy_now = hid_busy;
    request_t incoming;

    if (offer_valid && offer_ready) taken = find_by_tag(offer_src, offer_txn);
    if (h3_valid) begin
      foreach (queue[i])
      if (queue[i].slot == int'(h3_slot) && queue[i].state == ST_ISSUED) result_index = i;
      if (result_index < 0) fail("H3 outcome for a slot with no request in the pipe");
      result_id = queue[result_index].id;
    end

    // Arrival, compared with the state of this cycle
    if (req_in_valid) begin
      int ahead = -1;
      incoming = '{state: ST_READY, default: '0};
      incoming.id = next_id++;
      incoming.line = req_in_line;
      incoming.op = req_in_op;
      incoming.txn = req_in_txn;
      incoming.src = req_in_src;
      incoming.retain = req_in_retain;
      incoming.bad = req_in_bad;
      incoming.slot = -1;
      incoming.born = cycle;
      incoming.state = ST_READY;
      for (int i = queue.size() - 1; i >= 0; i--) begin
        if (queue[i].line == req_in_line) begin
          ahead = i;
          break;
        end
      end
      for (int hh = 0; hh < HIDS; hh++) begin
        if (busy_now[hh] && hid_line[hh] == req_in_line) incoming.must[hh] = 1'b1;
      end
      for (int b = 0; b < BINV; b++) begin
        if (binv_alloc_valid && binv_alloc_idx == BINV_W'(b) && binv_alloc_line == req_in_line)
          incoming.must[BINV_BASE+b] = 1'b1;
      end
      for (int b = 0; b < BINV; b++)
      if (incoming.must[BINV_BASE+b] && binv_alloc_valid && binv_alloc_line == req_in_line)
        seen_victim_arrival++;
      if (ahead >= 0 && ahead == result_index && h3_result == RESULT_NONE) seen_ahead_none++;
      if (ahead >= 0 && ahead == result_index && h3_result == RESULT_ALLOC) begin
        seen_ahead_alloc++;
        incoming.state = ST_WAIT_HID;
        incoming.wait_hid = int'(h3_hid);
        incoming.must[h3_hid] = 1'b1;
      end else if (ahead >= 0 && !(ahead == result_index && h3_result == RESULT_NONE)) begin
        seen_wait_req++;
        incoming.state   = ST_WAIT_REQ;
        incoming.wait_id = queue[ahead].id;
      end else if (incoming.must != '0) begin
        seen_wait_hid++;
        incoming.state = ST_WAIT_HID;
        for (int hh = 0; hh < HIDS; hh++) if (incoming.must[hh]) incoming.wait_hid = hh;
      end
    end

    // Existing requests
    foreach (queue[i]) begin
      if (i == result_index) begin
        case (h3_result)
          RESULT_BUSY: begin
            seen_busy++;
            queue[i].state = ST_WAIT_HID;
            queue[i].wait_hid = int'(h3_hid);
          end
          RESULT_SHORT: begin
            queue[i].state = (free_valid || free_last) ? ST_READY : ST_WAIT_FREE;
            seen_short++;
            if (free_valid || free_last) seen_short_guard++;
            queue[i].lost = 1'b1;
          end
          default: ;
        endcase
      end else begin
        case (queue[i].state)
          ST_READY: if (i == taken) queue[i].state = ST_ISSUED;
          ST_WAIT_REQ: begin
            if (h3_valid && queue[i].wait_id == result_id) begin
              if (h3_result == RESULT_ALLOC) begin
                seen_moved++;
                queue[i].state = ST_WAIT_HID;
                queue[i].wait_hid = int'(h3_hid);
              end else if (h3_result == RESULT_NONE) begin
                queue[i].state = ST_READY;
              end
            end
          end
          ST_WAIT_HID: begin
            if ((free_valid && int'(free_hid) == queue[i].wait_hid) || !busy_now[queue[i].wait_hid])
              queue[i].state = ST_READY;
          end
          ST_WAIT_FREE: if (free_valid) queue[i].state = ST_READY;
          default: ;
        endcase
      end
      if (i == taken) begin
        if (queue[i].slot < 0) queue[i].slot = int'(offer_slot);
      end
    end

    // Handles that later requests of the line must let finish
    if (free_valid) begin
      foreach (queue[i]) queue[i].must[free_hid] = 1'b0;
      incoming.must[free_hid] = 1'b0;
    end
    if (h3_valid && h3_result == RESULT_ALLOC) begin
      for (int i = result_index + 1; i < queue.size(); i++)
      if (queue[i].line == queue[result_index].line) queue[i].must[h3_hid] = 1'b1;
    end

    // Departures, checked for per-line order
    if (h3_valid && (h3_result == RESULT_ALLOC || h3_result == RESULT_NONE)) begin
      for (int j = 0; j < result_index; j++)
      if (queue[j].line == queue[result_index].line)
        fail($sformatf("id %0d left ahead of older id %0d of its line", result_id, queue[j].id));
      queue.delete(result_index);
      done++;
      last_leave = cycle;
    end

    if (req_in_valid) queue.push_back(incoming);
    free_last = free_valid;
  endtask

  // ==========================================================================
  // Stimulus for cycle c+1
  // ==========================================================================
  logic                     next_req_in_valid;
  logic        [       2:0] next_req_in_op;
  logic        [       5:0] next_req_in_txn;
  logic        [LINE_W-1:0] next_req_in_line;
  logic        [       6:0] next_req_in_src;
  logic                     next_req_in_retain;
  logic                     next_req_in_bad;
  logic                     next_binv_alloc_valid;
  logic        [BINV_W-1:0] next_binv_alloc_idx;
  logic        [LINE_W-1:0] next_binv_alloc_line;
  logic                     next_free_valid;
  logic        [       6:0] next_free_hid;
  logic        [       3:0] next_bank_busy;
  logic                     next_offer_ready;
  logic                     next_h3_valid;
  logic        [SLOT_W-1:0] next_h3_slot;
  logic        [       1:0] next_h3_result;
  logic        [       6:0] next_h3_hid;
  int unsigned              tag_counter = 0;

  function automatic bit handle_usable(int hh);
    return !hid_busy[hh] && !drop_next[hh];
  endfunction

  task automatic plan_next();
    logic [HIDS-1:0] was_busy = hid_busy;
    int free_count = 0;
    int pick;
    int candidates[$];

    // Allocations of this cycle become busy, late drops take effect
    if (h3_valid && h3_result == RESULT_ALLOC) begin
      hid_busy[h3_hid] = 1'b1;
      hid_line[h3_hid] = stage_line[3];
    end
    if (binv_alloc_valid) begin
      hid_busy[BINV_BASE+int'(binv_alloc_idx)] = 1'b1;
      hid_line[BINV_BASE+int'(binv_alloc_idx)] = binv_alloc_line;
    end
    hid_busy &= ~drop_next;
    drop_next = '0;

    // At most one free per cycle, busy dropping now or one cycle later
    next_free_valid = 1'b0;
    next_free_hid = 7'd0;
    if (chance(PCT_FREE)) begin
      candidates.delete();
      for (int hh = 0; hh < HIDS; hh++) if (hid_busy[hh] && was_busy[hh]) candidates.push_back(hh);
      if (candidates.size() > 0) begin
        pick = candidates[rand32()%candidates.size()];
        next_free_valid = 1'b1;
        next_free_hid = 7'(pick);
        if (chance(50)) hid_busy[pick] = 1'b0;
        else drop_next[pick] = 1'b1;
      end
    end

    // Pipe stages move on
    for (int s = 3; s > 1; s--) begin
      stage_valid[s] = stage_valid[s-1];
      stage_id[s] = stage_id[s-1];
      stage_line[s] = stage_line[s-1];
    end
    stage_valid[1] = 1'b0;
    if (offer_valid && offer_ready) begin
      int i = find_by_tag(offer_src, offer_txn);
      if (i < 0) fail("taken offer is not in the model");
      stage_valid[1] = 1'b1;
      stage_id[1] = queue[i].id;
      stage_line[1] = queue[i].line;
    end

    // Outcome at H3
    next_h3_valid = 1'b0;
    next_h3_slot = '0;
    next_h3_result = RESULT_NONE;
    next_h3_hid = 7'd0;
    next_binv_alloc_valid = 1'b0;
    next_binv_alloc_idx = '0;
    next_binv_alloc_line = '0;
    if (stage_valid[3]) begin
      int i = find(stage_id[3]);
      int busy_hid = -1;
      int h = holder();
      bit any_live = 1'b0;
      int free_trk[$];
      bit random_short;
      if (i < 0) fail("request in the pipe left the model");
      next_h3_valid = 1'b1;
      next_h3_slot  = SLOT_W'(queue[i].slot);
      for (int hh = 0; hh < HIDS; hh++) begin
        if (hid_busy[hh] && hid_line[hh] == queue[i].line) busy_hid = hh;
        if (hid_busy[hh] && !drop_next[hh] && !(next_free_valid && int'(next_free_hid) == hh))
          any_live = 1'b1;
      end
      for (int t = 0; t < TRACKERS; t++) begin
        if (handle_usable(t) && !(next_free_valid && int'(next_free_hid) == t))
          free_trk.push_back(t);
      end
      free_count   = free_trk.size();
      random_short = (h != i) && any_live && chance(PCT_SHORT);
      if (busy_hid >= 0) begin
        next_h3_result = RESULT_BUSY;
        next_h3_hid = 7'(busy_hid);
      end else if (queue[i].op == `JL2_HN_REQ_EVC) begin
        next_h3_result = RESULT_NONE;
      end else if (free_count == 0 || (h >= 0 && i > h && free_count < 2) || random_short) begin
        // Requests behind the holder leave it a tracker
        next_h3_result = RESULT_SHORT;
      end else begin
        next_h3_result = RESULT_ALLOC;
        next_h3_hid = 7'(free_trk[rand32()%free_count]);
        if (chance(PCT_BINV)) begin
          int free_binv[$];
          int victims  [$];
          for (int b = 0; b < BINV; b++) begin
            if (handle_usable(
                    BINV_BASE + b
                ) && !(next_free_valid && int'(next_free_hid) == BINV_BASE + b))
              free_binv.push_back(b);
          end
          for (int p = 0; p < POOL; p++) begin
            bit busy_line = (pool[p] == queue[i].line);
            for (int hh = 0; hh < HIDS; hh++)
            if (hid_busy[hh] && hid_line[hh] == pool[p]) busy_line = 1'b1;
            if (!busy_line) victims.push_back(p);
          end
          if (free_binv.size() > 0 && victims.size() > 0) begin
            next_binv_alloc_valid = 1'b1;
            next_binv_alloc_idx   = BINV_W'(free_binv[rand32()%free_binv.size()]);
            next_binv_alloc_line  = pool[victims[rand32()%victims.size()]];
          end
        end
      end
    end

    // Banks held by H1 to H3, and some noise
    next_bank_busy = '0;
    for (int s = 1; s <= 3; s++) begin
      if (stage_valid[s]) next_bank_busy[bank_of(stage_line[s])] = 1'b1;
    end
    if (chance(PCT_BANK_NOISE)) next_bank_busy |= 4'(rand32());
    next_offer_ready = chance(PCT_TAKE);

    // Arrival, within the credits
    credits = credits - (req_in_valid ? 1 : 0) + (req_slot_free ? 1 : 0);
    next_req_in_valid = 1'b0;
    if (credits > 0 && sent < requests && chance(PCT_ARRIVE)) begin
      int r = int'(rand32() % 100);
      next_req_in_valid = 1'b1;
      next_req_in_op = (r < 30) ? `JL2_HN_REQ_RS : (r < 50) ? `JL2_HN_REQ_RU :
          (r < 65) ? `JL2_HN_REQ_UPG : (r < 80) ? `JL2_HN_REQ_WB : `JL2_HN_REQ_EVC;
      next_req_in_txn = tag_counter[5:0];
      next_req_in_src = tag_counter[12:6];
      tag_counter = tag_counter + 1;
      next_req_in_line = pool[rand32()%POOL];
      next_req_in_retain = chance(50);
      next_req_in_bad = chance(PCT_BAD);
      sent++;
    end
  endtask

  // ==========================================================================
  // Drive the inputs of the next cycle
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      req_in_valid     <= 1'b0;
      binv_alloc_valid <= 1'b0;
      free_valid       <= 1'b0;
      h3_valid         <= 1'b0;
      bank_busy        <= '0;
      offer_ready      <= 1'b0;
    end else begin
      req_in_valid     <= next_req_in_valid;
      req_in_op        <= next_req_in_op;
      req_in_txn       <= next_req_in_txn;
      req_in_line      <= next_req_in_line;
      req_in_src       <= next_req_in_src;
      req_in_retain    <= next_req_in_retain;
      req_in_bad       <= next_req_in_bad;
      binv_alloc_valid <= next_binv_alloc_valid;
      binv_alloc_idx   <= next_binv_alloc_idx;
      binv_alloc_line  <= next_binv_alloc_line;
      free_valid       <= next_free_valid;
      free_hid         <= next_free_hid;
      bank_busy        <= next_bank_busy;
      offer_ready      <= next_offer_ready;
      h3_valid         <= next_h3_valid;
      h3_slot          <= next_h3_slot;
      h3_result        <= next_h3_result;
      h3_hid           <= next_h3_hid;
    end
  end

  // Handle vectors of the next cycle, planned at the falling edge
  always @(posedge clk) begin
    for (int t = 0; t < TRACKERS; t++) begin
      trk_busy[t] <= hid_busy[t];
      trk_line[t*LINE_W+:LINE_W] <= hid_line[t];
    end
    for (int b = 0; b < BINV; b++) begin
      binv_busy[b] <= hid_busy[BINV_BASE+b];
      binv_line[b*LINE_W+:LINE_W] <= hid_line[BINV_BASE+b];
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (trace) print_cycle();
      check_outputs();
      step_model();
      plan_next();

      foreach (queue[i]) begin
        if (cycle - queue[i].born > AGE_LIMIT)
          fail($sformatf("id %0d older than %0d cycles", queue[i].id, AGE_LIMIT));
      end
      if (queue.size() > 0 && cycle - last_leave > QUIET_LIMIT)
        fail($sformatf("no request left in %0d cycles", QUIET_LIMIT));
      if (cycle > CYCLE_LIMIT) fail("cycle limit reached");

      if (sent == requests && queue.size() == 0 && !stage_valid[1] && !stage_valid[2] &&
          !stage_valid[3] && !h3_valid && !req_in_valid) begin
        if (done != requests) fail($sformatf("%0d requests left, %0d sent", done, requests));
        $display(
            "paths: wait_req %0d wait_hid %0d ahead_alloc %0d ahead_none %0d victim %0d moved %0d",
            seen_wait_req, seen_wait_hid, seen_ahead_alloc, seen_ahead_none, seen_victim_arrival,
            seen_moved);
        $display("paths: busy %0d short %0d short_guard %0d holders %0d bank_skip %0d", seen_busy,
                 seen_short, seen_short_guard, seen_holder_change, seen_bank_skip);
        $display("PASS jl2_hn_req_q_tb seed %0d: %0d requests, %0d cycles", seed, done, cycle);
        $finish;
      end
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("REQS=%d", requests)) requests = 20000;
    trace = $test$plusargs("TRACE");
    rng_state = 64'h9E3779B97F4A7C15 ^ {32'd0, seed};
    void'(rand32());
    for (int p = 0; p < POOL; p++) pool[p] = LINE_W'({rand32(), rand32()});
    hid_busy  = '0;
    drop_next = '0;
    foreach (hid_line[hh]) hid_line[hh] = '0;
    stage_valid = '{default: 1'b0};
    credits = REQ_DEPTH;
    next_req_in_valid = 1'b0;
    next_binv_alloc_valid = 1'b0;
    next_free_valid = 1'b0;
    next_h3_valid = 1'b0;
    next_bank_busy = '0;
    next_offer_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

endmodule
