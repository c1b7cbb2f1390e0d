// ============================================================================
// jl2_req_decide.v : P2 hit, state and resource decision
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_decide #(
    parameter WAYS        = 8,
    parameter SET_W       = 9,
    parameter MSHRS       = 16,
    parameter VICTIMS     = 8,
    parameter PADDR_WIDTH = 48,
    // Derived widths, never overridden
    parameter WAY_W       = (WAYS > 1) ? $clog2(WAYS) : 1,
    parameter LINE_W      = PADDR_WIDTH - 6,
    parameter TAG_W       = LINE_W - SET_W,
    parameter ENTRY_W     = TAG_W + 3,
    parameter ROW_W       = WAYS * ENTRY_W,
    parameter MSHR_W      = (MSHRS > 1) ? $clog2(MSHRS) : 1,
    parameter VIC_W       = (VICTIMS > 1) ? $clog2(VICTIMS) : 1,
    parameter WIDX_W      = (MSHR_W > VIC_W) ? MSHR_W : VIC_W
) (
    // op at P2
    input              op_valid,
    input [       1:0] op_class,
    input [       3:0] op_code,
    input [LINE_W-1:0] op_line,
    input              op_beat,
    input [       2:0] op_size,
    input              op_target_valid,
    input [MSHR_W-1:0] op_target_idx,
    input              op_behind,
    input              op_error,
    input              op_snoop_kind,
    input [MSHR_W-1:0] inst_idx,
    input [       1:0] inst_kind,
    input [ WAY_W-1:0] inst_way,
    input [       2:0] inst_state,
    input [ VIC_W-1:0] inst_vic,
    input              inst_prim_valid,
    input [       3:0] inst_prim_op,
    input              inst_prim_size64,

    // lookups, already forwarded
    input [  ROW_W-1:0] row,
    input               lk_hit,
    input [ MSHR_W-1:0] lk_idx,
    input               lk_drain,
    input               lk_clean,
    input               lk_error,
    input               lk_retiring,
    input [   WAYS-1:0] rsv_ways,
    input [  MSHRS-1:0] mshr_free,
    input [VICTIMS-1:0] vic_free,
    input               vb_hit,
    input [  VIC_W-1:0] vb_idx,
    input               vb_moving,
    input               iq_hit,
    input               apply_live,
    input               lr_valid,
    input [ LINE_W-1:0] lr_line,

    // victim choice from the pseudo-LRU
    output     [ WAYS-1:0] plru_eligible,
    output     [ WAYS-1:0] plru_invalid,
    input                  plru_found,
    input                  plru_invalid_found,
    input      [WAY_W-1:0] plru_way,
    output reg             plru_touch,
    output reg [WAY_W-1:0] plru_touch_way,

    // decision for P3
    output reg              tag_write,
    output reg [ ROW_W-1:0] tag_row,
    output reg [       1:0] read_beats,
    output reg [ WAY_W-1:0] read_way,
    output reg              fill_write,
    output reg              kill,
    output reg [ WAY_W-1:0] kill_way,
    output reg              alloc,
    output reg [MSHR_W-1:0] alloc_idx,
    output reg [       2:0] alloc_kind,
    output reg [ WAY_W-1:0] alloc_way,
    output reg [       2:0] alloc_state,
    output reg [ VIC_W-1:0] alloc_vic,
    output reg              alloc_prim,
    output reg              tgt_park,
    output reg [MSHR_W-1:0] tgt_park_idx,
    output reg              tgt_park_write,
    output reg              tgt_join,
    output reg              tgt_done,
    output reg [MSHR_W-1:0] tgt_done_idx,
    output reg              line_lost,
    output reg              inst_done,
    output reg              mark_error,
    output reg              vb_alloc,
    output reg [ VIC_W-1:0] vb_alloc_idx,
    output reg [       1:0] vb_alloc_kind,
    output reg [LINE_W-1:0] vb_alloc_line,
    output reg [       2:0] vb_alloc_state,
    output reg [       5:0] vb_alloc_txn,
    output reg              evict,
    output reg              vb_data,
    output reg              snp_done,
    output reg [       2:0] snp_state,
    output reg              snp_data,
    output reg              snp_dirty,
    output reg              snp_redo,
    output reg              apply_done,
    output reg              iq_drop,
    output reg              inv_notice,
    output reg              rsp,
    output reg [       1:0] rsp_status,
    output reg [       1:0] rsp_source,
    output reg              rsp_two,
    output reg [       1:0] rsp_used,
    output reg              merge,
    output reg              amo,
    output reg              lr_set,
    output reg              lr_hold,
    output reg              lr_clear,
    output reg              park,
    output reg [       2:0] park_kind,
    output reg [WIDX_W-1:0] park_widx,
    output reg              park_ready,
    output reg              park_armed,
    output reg              park_tgt_valid,
    output reg [MSHR_W-1:0] park_tgt_idx
);


  // Op classes
  localparam [1:0] CLASS_CORE = 2'd0;
  localparam [1:0] CLASS_INST = 2'd1;
  localparam [1:0] CLASS_SNOOP = 2'd2;
  localparam [1:0] CLASS_APPLY = 2'd3;

  // Wait kinds
  localparam [2:0] WAIT_NONE = 3'd0;
  localparam [2:0] WAIT_DRAIN = 3'd1;
  localparam [2:0] WAIT_RETIRE = 3'd2;
  localparam [2:0] WAIT_MSHR_FREE = 3'd3;
  localparam [2:0] WAIT_SET_FREE = 3'd4;
  localparam [2:0] WAIT_VICTIM = 3'd5;
  localparam [2:0] WAIT_VICTIM_FREE = 3'd6;
  localparam [2:0] WAIT_IQ = 3'd7;

  // Response data sources
  localparam [1:0] SOURCE_NONE = 2'd0;
  localparam [1:0] SOURCE_BANK = 2'd1;
  localparam [1:0] SOURCE_FILL = 2'd2;

  // Victim buffer allocation kinds
  localparam [1:0] VB_EVICT = 2'd0;
  localparam [1:0] VB_RESERVE = 2'd1;
  localparam [1:0] VB_CLEANDATA = 2'd2;

  // --------------------------------------------------------------------------
  // Tag compare
  // --------------------------------------------------------------------------
  wire [TAG_W-1:0] op_tag = op_line[LINE_W-1:SET_W];
  wire [SET_W-1:0] op_set = op_line[SET_W-1:0];
  wire [ WAYS-1:0] way_hit;
  wire [ WAYS-1:0] way_invalid;
  wire [      2:0] way_state                        [0:WAYS-1];
  wire [TAG_W-1:0] way_tag                          [0:WAYS-1];

  genvar g;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_way
      assign way_state[g] = row[g*ENTRY_W+:3];
      assign way_tag[g] = row[g*ENTRY_W+3+:TAG_W];
      assign way_invalid[g] = (way_state[g] == `JL2_ST_I);
      assign way_hit[g] = !way_invalid[g] && (way_tag[g] == op_tag);
    end
  endgenerate

  // A line sits in at most one way, so the hit vector is one-hot and an OR
  // of the selected fields replaces a priority chain.
  reg     [WAY_W-1:0] hit_way;
  reg     [      2:0] hit_state;
  integer             w;

  always @(*) begin
    hit_way   = {WAY_W{1'b0}};
    hit_state = `JL2_ST_I;
    for (w = 0; w < WAYS; w = w + 1) begin
      hit_way   = hit_way | ({WAY_W{way_hit[w]}} & w[WAY_W-1:0]);
      hit_state = hit_state | ({3{way_hit[w]}} & way_state[w]);
    end
  end

  wire hit = |way_hit;

  // --------------------------------------------------------------------------
  // Resources
  // --------------------------------------------------------------------------
  assign plru_eligible = ~rsv_ways;
  assign plru_invalid  = way_invalid;

  // The PLRU takes an invalid eligible way first, so the victim holds a line
  // exactly when none was found. This keeps the state mux off the decision.
  wire [ TAG_W-1:0] victim_tag = way_tag[plru_way];
  wire [       2:0] victim_state = way_state[plru_way];
  wire              victim_valid = !plru_invalid_found;
  wire [LINE_W-1:0] victim_line = {victim_tag, op_set};

  // Reservation compare per way, ahead of the victim choice
  wire [  WAYS-1:0] lr_way_match;
  generate
    for (g = 0; g < WAYS; g = g + 1) begin : g_lr
      assign lr_way_match[g] = (way_tag[g] == lr_line[LINE_W-1:SET_W]);
    end
  endgenerate
  wire lr_victim = lr_valid && (lr_line[SET_W-1:0] == op_set) && lr_way_match[plru_way];

  // Free entries, lowest index first
  wire any_mshr;
  wire any_vic;
  wire [MSHR_W-1:0] free_mshr;
  wire [VIC_W-1:0] free_vic;

  jl2_low_pick #(
      .N(MSHRS)
  ) u_free_mshr_pick (
      .pool(mshr_free),
      .any (any_mshr),
      .idx (free_mshr)
  );

  jl2_low_pick #(
      .N(VICTIMS)
  ) u_free_vic_pick (
      .pool(vic_free),
      .any (any_vic),
      .idx (free_vic)
  );

  // --------------------------------------------------------------------------
  // Op decode
  // --------------------------------------------------------------------------
  wire is_load = (op_code == `JL2_OP_LOAD);
  wire is_store = (op_code == `JL2_OP_STORE);
  wire is_amo = (op_code == `JL2_OP_AMO);
  wire is_lr = (op_code == `JL2_OP_LR);
  wire is_sc = (op_code == `JL2_OP_SC);
  wire is_pfw = (op_code == `JL2_OP_PREFETCH_W);
  wire is_clean = (op_code == `JL2_OP_CLEAN);
  wire is_inval = (op_code == `JL2_OP_INVAL);
  wire needs_write = !is_load;
  wire two_beats = is_load && (op_size == `JL2_SIZE_64);
  wire beat = op_beat;
  wire is_target = op_target_valid && lk_hit && (op_target_idx == lk_idx);
  wire reserved = lr_valid && (lr_line == op_line);
  wire [1:0] beat_mask = two_beats ? 2'b11 : (beat ? 2'b10 : 2'b01);

  wire state_m = hit && (hit_state == `JL2_ST_M);
  wire state_e = hit && (hit_state == `JL2_ST_E);
  wire state_shared = hit && ((hit_state == `JL2_ST_S) || (hit_state == `JL2_ST_O));
  wire writable = state_m || state_e;

  // --------------------------------------------------------------------------
  // Index widening
  // --------------------------------------------------------------------------
  function automatic [WIDX_W-1:0] widen_mshr;
    input [MSHR_W-1:0] idx;
    begin
      widen_mshr = {WIDX_W{1'b0}};
      widen_mshr[MSHR_W-1:0] = idx;
    end
  endfunction

  function automatic [WIDX_W-1:0] widen_vic;
    input [VIC_W-1:0] idx;
    begin
      widen_vic = {WIDX_W{1'b0}};
      widen_vic[VIC_W-1:0] = idx;
    end
  endfunction

  function automatic [5:0] mshr_txn;
    input [MSHR_W-1:0] idx;
    begin
      mshr_txn = 6'd0;
      mshr_txn[MSHR_W-1:0] = idx;
    end
  endfunction

  function automatic [5:0] victim_txn;
    input [VIC_W-1:0] idx;
    begin
      victim_txn = 6'd0;
      victim_txn[`JL2_TXN_VICTIM_BIT] = 1'b1;
      victim_txn[VIC_W-1:0] = idx;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Row edits
  // --------------------------------------------------------------------------
  // Each op writes at most one entry of the row, so the branches below give
  // only its way and state, and one edit of the row follows the decision.
  reg [WAY_W-1:0] edit_way;
  reg [      2:0] edit_state;
  reg             edit_keep_tag;

  task automatic write_entry;
    input [WAY_W-1:0] way;
    input [2:0] state;
    begin
      edit_way      = way;
      edit_state    = state;
      edit_keep_tag = 1'b0;
    end
  endtask

  task automatic clear_entry;
    input [WAY_W-1:0] way;
    begin
      edit_way      = way;
      edit_state    = `JL2_ST_I;
      edit_keep_tag = 1'b1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  reg perform_state;

  task automatic do_park;
    input [2:0] kind;
    input [WIDX_W-1:0] widx;
    begin
      park       = 1'b1;
      park_kind  = kind;
      park_widx  = widx;
      park_ready = (kind == WAIT_NONE);
      rsp        = 1'b0;
    end
  endtask

  task automatic do_okay;
    begin
      rsp        = 1'b1;
      rsp_status = `JL2_RSP_OKAY;
      rsp_source = SOURCE_NONE;
      rsp_used   = 2'd1;
    end
  endtask

  // Evicts the chosen way for a new reservation
  task automatic do_evict_victim;
    begin
      if (victim_valid) begin
        clear_entry(plru_way);
        tag_write      = 1'b1;
        read_beats     = 2'b11;
        read_way       = plru_way;
        kill           = 1'b1;
        kill_way       = plru_way;
        vb_alloc       = 1'b1;
        vb_alloc_idx   = free_vic;
        vb_alloc_kind  = VB_EVICT;
        vb_alloc_line  = victim_line;
        vb_alloc_state = victim_state;
        vb_alloc_txn   = victim_txn(free_vic);
        evict          = 1'b1;
        vb_data        = 1'b1;
        inv_notice     = 1'b1;
        lr_clear       = lr_victim;
      end
    end
  endtask

  // Gains E or M: upgrade in place or read unique into a fresh way
  task automatic do_gain;
    input with_prim;
    begin
      if (state_shared && iq_hit) begin
        if (is_pfw) do_okay();
        else do_park(WAIT_IQ, {WIDX_W{1'b0}});
      end else if (!any_mshr) begin
        if (is_pfw) do_okay();
        else do_park(WAIT_MSHR_FREE, {WIDX_W{1'b0}});
      end else if (!state_shared && !plru_found) begin
        if (is_pfw) do_okay();
        else do_park(WAIT_SET_FREE, {WIDX_W{1'b0}});
      end else if (!state_shared && victim_valid && !any_vic) begin
        if (is_pfw) do_okay();
        else do_park(WAIT_VICTIM_FREE, {WIDX_W{1'b0}});
      end else begin
        alloc     = 1'b1;
        alloc_idx = free_mshr;
        if (state_shared) begin
          alloc_kind  = `JL2_MSHR_UPG;
          alloc_way   = hit_way;
          alloc_state = hit_state;
        end else begin
          alloc_kind  = is_load ? `JL2_MSHR_RS : `JL2_MSHR_RU;
          alloc_way   = plru_way;
          alloc_state = `JL2_ST_I;
          do_evict_victim();
        end
        if (with_prim) begin
          alloc_prim = 1'b1;
          rsp        = 1'b0;
        end else begin
          tgt_park       = 1'b1;
          tgt_park_idx   = free_mshr;
          tgt_park_write = 1'b1;
          tgt_join       = 1'b1;
          do_park(WAIT_DRAIN, widen_mshr(free_mshr));
          park_armed     = 1'b1;
          park_tgt_valid = 1'b1;
          park_tgt_idx   = free_mshr;
        end
      end
    end
  endtask

  always @(*) begin
    plru_touch     = 1'b0;
    plru_touch_way = hit_way;
    tag_write      = 1'b0;
    edit_way       = hit_way;
    edit_state     = `JL2_ST_I;
    edit_keep_tag  = 1'b0;
    read_beats     = 2'b00;
    read_way       = hit_way;
    fill_write     = 1'b0;
    kill           = 1'b0;
    kill_way       = hit_way;
    alloc          = 1'b0;
    alloc_idx      = free_mshr;
    alloc_kind     = `JL2_MSHR_RS;
    alloc_way      = plru_way;
    alloc_state    = `JL2_ST_I;
    alloc_vic      = free_vic;
    alloc_prim     = 1'b0;
    tgt_park       = 1'b0;
    tgt_park_idx   = lk_idx;
    tgt_park_write = needs_write;
    tgt_join       = 1'b0;
    tgt_done       = 1'b0;
    tgt_done_idx   = lk_idx;
    line_lost      = 1'b0;
    inst_done      = 1'b0;
    mark_error     = 1'b0;
    vb_alloc       = 1'b0;
    vb_alloc_idx   = free_vic;
    vb_alloc_kind  = VB_EVICT;
    vb_alloc_line  = op_line;
    vb_alloc_state = hit_state;
    vb_alloc_txn   = victim_txn(free_vic);
    evict          = 1'b0;
    vb_data        = 1'b0;
    snp_done       = 1'b0;
    snp_state      = `JL2_ST_I;
    snp_data       = 1'b0;
    snp_dirty      = 1'b0;
    snp_redo       = 1'b0;
    apply_done     = 1'b0;
    iq_drop        = 1'b0;
    inv_notice     = 1'b0;
    rsp            = 1'b0;
    rsp_status     = `JL2_RSP_OKAY;
    rsp_source     = SOURCE_NONE;
    rsp_two        = 1'b0;
    rsp_used       = 2'd0;
    merge          = 1'b0;
    amo            = 1'b0;
    lr_set         = 1'b0;
    lr_hold        = 1'b0;
    lr_clear       = 1'b0;
    park           = 1'b0;
    park_kind      = WAIT_NONE;
    park_widx      = {WIDX_W{1'b0}};
    park_ready     = 1'b0;
    park_armed     = 1'b0;
    park_tgt_valid = op_target_valid;
    park_tgt_idx   = op_target_idx;
    perform_state  = 1'b0;

    if (op_valid) begin
      case (op_class)

        // ====================================================================
        // Core requests and replays
        // ====================================================================
        CLASS_CORE: begin
          if (op_behind) begin
            // Parks behind an older op of the line with no side effect. A
            // target reissued by a drain still reports once and then waits
            // for the next drain, so that its MSHR does not wait for it.
            if (is_target) begin
              do_park(WAIT_DRAIN, widen_mshr(lk_idx));
              park_armed = !lk_drain;
              tgt_park   = lk_drain;
            end else begin
              do_park(WAIT_NONE, {WIDX_W{1'b0}});
              park_tgt_valid = 1'b0;
            end
          end else if (op_error || (lk_hit && lk_error && is_target)) begin
            // A request waiting on an MSHR in error was marked while parked,
            // or it is a target issued just before the mark.
            rsp            = 1'b1;
            rsp_status     = `JL2_RSP_ERROR;
            rsp_used       = 2'd1;
            tgt_done       = is_target;
            park_tgt_valid = 1'b0;
          end else if (lk_hit && lk_clean) begin
            do_park(WAIT_RETIRE, widen_mshr(lk_idx));
          end else if (lk_hit && lk_error) begin
            do_park(WAIT_RETIRE, widen_mshr(lk_idx));
          end else if (lk_hit && !lk_drain) begin
            if (is_pfw) begin
              do_okay();
            end else if (lk_retiring && !is_target) begin
              do_park(WAIT_NONE, {WIDX_W{1'b0}});
            end else begin
              do_park(WAIT_DRAIN, widen_mshr(lk_idx));
              park_armed     = 1'b1;
              tgt_park       = 1'b1;
              tgt_join       = !is_target;
              park_tgt_valid = 1'b1;
              park_tgt_idx   = lk_idx;
            end
          end else if (is_sc && !reserved) begin
            // Tested after the MSHR branches, so that the SC waits behind an
            // open miss of its line, which may be the miss of its LR.
            rsp            = 1'b1;
            rsp_status     = `JL2_RSP_SC_FAIL;
            rsp_used       = 2'd1;
            lr_clear       = lr_valid;
            tgt_done       = is_target;
            park_tgt_valid = 1'b0;
          end else if (!lk_hit && vb_moving) begin
            do_park(WAIT_NONE, {WIDX_W{1'b0}});
          end else if (!lk_hit && vb_hit) begin
            if (is_pfw) do_okay();
            else do_park(WAIT_VICTIM, widen_vic(vb_idx));
          end else begin
            perform_state = 1'b1;
          end

          // ------------------------------------------------------------------
          // State table
          // ------------------------------------------------------------------
          if (perform_state) begin
            if (is_load && hit) begin
              rsp        = 1'b1;
              rsp_status = `JL2_RSP_OKAY;
              rsp_source = SOURCE_BANK;
              rsp_two    = two_beats;
              rsp_used   = two_beats ? 2'd2 : 2'd1;
              read_beats = beat_mask;
              plru_touch = 1'b1;
            end else if ((is_store || is_amo || is_sc || is_lr || is_pfw) && writable) begin
              rsp        = 1'b1;
              rsp_status = `JL2_RSP_OKAY;
              rsp_source = (is_amo || is_lr) ? SOURCE_BANK : SOURCE_NONE;
              rsp_used   = 2'd1;
              read_beats = (is_pfw || is_sc || is_store) ? 2'b00 : beat_mask;
              plru_touch = 1'b1;
              if (is_store || is_amo || is_sc) begin
                read_beats = beat_mask;
                merge      = 1'b1;
                amo        = is_amo;
              end
              if (state_e && (is_store || is_amo || is_sc)) begin
                tag_write = 1'b1;
                write_entry(hit_way, `JL2_ST_M);
              end
              lr_set   = is_lr;
              lr_clear = is_sc;
            end else if (is_sc) begin
              rsp        = 1'b1;
              rsp_status = `JL2_RSP_SC_FAIL;
              rsp_used   = 2'd1;
              lr_clear   = 1'b1;
            end else if (is_clean && state_e) begin
              do_okay();
            end else if ((is_clean && state_m) || (is_inval && writable)) begin
              if (lk_hit) begin
                // The open transaction must end before the line moves on
                do_park(WAIT_RETIRE, widen_mshr(lk_idx));
                park_tgt_valid = 1'b0;
              end else if (is_clean && !(any_mshr && any_vic)) begin
                do_park(any_mshr ? WAIT_VICTIM_FREE : WAIT_MSHR_FREE, {WIDX_W{1'b0}});
              end else if (is_inval && !any_vic) begin
                do_park(WAIT_VICTIM_FREE, {WIDX_W{1'b0}});
              end else if (is_clean) begin
                alloc         = 1'b1;
                alloc_kind    = `JL2_MSHR_CLEAN;
                alloc_way     = hit_way;
                alloc_state   = hit_state;
                alloc_prim    = 1'b1;
                vb_alloc      = 1'b1;
                vb_alloc_kind = VB_RESERVE;
              end else begin
                do_okay();
                write_entry(hit_way, `JL2_ST_I);
                tag_write      = 1'b1;
                read_beats     = 2'b11;
                kill           = 1'b1;
                vb_alloc       = 1'b1;
                vb_alloc_kind  = VB_EVICT;
                vb_alloc_state = hit_state;
                vb_data        = 1'b1;
                inv_notice     = 1'b1;
                lr_clear       = reserved;
              end
            end else if (lk_hit && is_pfw) begin
              do_okay();
            end else if (lk_hit) begin
              // Installed but not enough: rejoin for the next grant
              do_park(WAIT_DRAIN, widen_mshr(lk_idx));
              park_armed     = 1'b0;
              tgt_park       = 1'b1;
              tgt_join       = !is_target;
              park_tgt_valid = 1'b1;
              park_tgt_idx   = lk_idx;
              if (lk_retiring && !is_target) begin
                do_park(WAIT_NONE, {WIDX_W{1'b0}});
                tgt_park       = 1'b0;
                park_tgt_valid = 1'b0;
              end
            end else begin
              do_gain(is_load || is_lr || is_pfw);
            end

            // A target that performed reports to its MSHR
            if (is_target && !park) begin
              tgt_done       = 1'b1;
              park_tgt_valid = 1'b0;
            end
            if (is_target && park && park_kind == WAIT_RETIRE) begin
              tgt_done = 1'b1;
            end
          end
        end

        // ====================================================================
        // Install and clean-data ops
        // ====================================================================
        CLASS_INST: begin
          inst_done      = 1'b1;
          rsp            = inst_prim_valid;
          rsp_used       = inst_prim_valid ? 2'd1 : 2'd0;
          plru_touch_way = inst_way;
          read_way       = inst_way;
          kill_way       = inst_way;
          case (inst_kind)
            `JL2_INST_FILL: begin
              write_entry(inst_way, inst_state);
              tag_write  = 1'b1;
              fill_write = 1'b1;
              kill       = 1'b1;
              iq_drop    = 1'b1;
              inv_notice = iq_hit;
              plru_touch = 1'b1;
              if (inst_prim_op == `JL2_OP_LOAD || inst_prim_op == `JL2_OP_LR) begin
                rsp_source = SOURCE_FILL;
                rsp_two    = inst_prim_valid && (inst_prim_op == `JL2_OP_LOAD) && inst_prim_size64;
                rsp_used   = rsp_two ? 2'd2 : {1'b0, inst_prim_valid};
              end
              lr_set  = inst_prim_valid && (inst_prim_op == `JL2_OP_LR);
              lr_hold = 1'b1;
            end
            `JL2_INST_UPGRADE: begin
              // An owner keeps its dirty data, so O always upgrades to M
              tag_write = 1'b1;
              write_entry(inst_way, (way_state[inst_way] == `JL2_ST_O) ? `JL2_ST_M : inst_state);
              iq_drop = 1'b1;
              inv_notice = iq_hit;
              plru_touch = 1'b1;
              if (inst_prim_op == `JL2_OP_LR) begin
                rsp_source = SOURCE_BANK;
                read_beats = op_beat ? 2'b10 : 2'b01;
              end
              lr_set  = inst_prim_valid && (inst_prim_op == `JL2_OP_LR);
              lr_hold = 1'b1;
            end
            `JL2_INST_CLEAN: begin
              vb_alloc      = 1'b1;
              vb_alloc_idx  = inst_vic;
              vb_alloc_kind = VB_CLEANDATA;
              vb_alloc_txn  = mshr_txn(inst_idx);
              vb_data       = 1'b1;
              read_beats    = 2'b11;
              if (way_hit[inst_way] &&
                  (way_state[inst_way] == `JL2_ST_M || way_state[inst_way] == `JL2_ST_O)) begin
                vb_alloc_state = way_state[inst_way];
                tag_write = 1'b1;
                write_entry(inst_way, (way_state[inst_way] == `JL2_ST_M) ? `JL2_ST_E : `JL2_ST_S);
              end else begin
                vb_alloc_state = `JL2_ST_I;
              end
            end
            default: begin
              rsp_status = `JL2_RSP_ERROR;
              mark_error = 1'b1;
            end
          endcase
        end

        // ====================================================================
        // Snoop ops
        // ====================================================================
        CLASS_SNOOP: begin
          snp_done = 1'b1;
          if (!hit) begin
            snp_redo = 1'b1;
          end else begin
            if (op_snoop_kind == `JL2_SNP_INV) begin
              snp_state = `JL2_ST_I;
              snp_data  = (hit_state == `JL2_ST_O) || (hit_state == `JL2_ST_M);
              snp_dirty = snp_data;
            end else begin
              snp_state = (hit_state == `JL2_ST_O || hit_state == `JL2_ST_M) ? `JL2_ST_O :
                  `JL2_ST_S;
              snp_data = (hit_state == `JL2_ST_O) || (hit_state == `JL2_ST_M);
              snp_dirty = snp_data;
            end
            write_entry(hit_way, snp_state);
            read_beats = snp_data ? 2'b11 : 2'b00;
            tag_write  = (snp_state != hit_state);
            lr_clear   = reserved;
            if (snp_state == `JL2_ST_I) begin
              kill       = 1'b1;
              inv_notice = 1'b1;
              line_lost  = lk_hit;
            end
          end
        end

        // ====================================================================
        // Invalidation queue applies
        // ====================================================================
        CLASS_APPLY: begin
          apply_done = 1'b1;
          if (hit && apply_live) begin
            write_entry(hit_way, `JL2_ST_I);
            tag_write  = 1'b1;
            kill       = 1'b1;
            inv_notice = 1'b1;
            line_lost  = lk_hit;
            lr_clear   = reserved;
          end
        end
      endcase
    end

    // A parked or silent op hands every reserved response slot back
    if (!rsp) begin
      rsp_used = 2'd0;
      rsp_two  = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Row edit
  // --------------------------------------------------------------------------
  // A snoop that keeps its state writes its own entry back unchanged, so the
  // row differs from the one read only where the tag write is set.
  integer e;
  always @(*) begin
    tag_row = row;
    for (e = 0; e < WAYS; e = e + 1) begin
      if (tag_write && (edit_way == e[WAY_W-1:0])) begin
        tag_row[e*ENTRY_W+:3] = edit_state;
        if (!edit_keep_tag) begin
          tag_row[e*ENTRY_W+3+:TAG_W] = op_tag;
        end
      end
    end
  end

endmodule
