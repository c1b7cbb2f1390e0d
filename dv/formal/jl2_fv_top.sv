// ============================================================================
// jl2_fv_top.sv : two caches and a two-line home for the proofs
// ============================================================================
`include "jl2_defs.vh"

module jl2_fv_top (
    input logic clk,

    // Free core choices
    input logic [1:0]       core_valid,
    input logic [1:0][ 3:0] core_op,
    input logic [1:0][ 1:0] core_id,
    input logic [1:0]       core_line,
    input logic [1:0][ 5:0] core_offset,
    input logic [1:0][ 2:0] core_size,
    input logic [1:0][ 1:0] core_data,
    input logic [1:0][31:0] core_wstrb,
    input logic [1:0][ 3:0] core_amo,
    input logic [1:0]       core_take,

    // Free home choices
    input logic            line_choice,
    input logic [1:0][1:0] grant_data,
    input logic [1:0][2:0] give_credit,
    input logic [1:0][2:0] take_message,
    input logic [1:0]      send_message,
    input logic [1:0]      first_beat,
    input logic [1:0]      grant_shared,
    input logic [1:0]      probe_start,
    input logic [1:0]      probe_target,
    input logic [1:0]      probe_op,
    input logic [3:0]      pick
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int CAPACITY    = 256;
  localparam int WAYS        = 2;
  localparam int MSHRS       = 2;
  localparam int IQ_DEPTH    = 2;
  localparam int VICTIMS     = 2;
  localparam int SNOOP_DEPTH = 2;
  localparam int PADDR_WIDTH = 32;

  localparam int SET_W   = 1;
  localparam int LINE_W  = PADDR_WIDTH - 6;
  localparam int TAG_W   = LINE_W - SET_W;
  localparam int ENTRY_W = TAG_W + 3;

  // Entry encodings of the victim buffer and the snoop engine
  localparam logic [1:0] VB_KIND_RESERVE = 2'd1;
  localparam logic [2:0] VB_PH_FREE      = 3'd4;
  localparam logic [2:0] SNOOP_FREE      = 3'd0;

  // ==========================================================================
  // Reset and the two lines
  // ==========================================================================
  logic [1:0] reset_count = 2'd0;
  wire        rst_n = reset_count == 2'd2;

  always_ff @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  // Line B shares the set of line A or takes the other set, chosen in reset
  logic same_set;

  always_ff @(posedge clk) if (!rst_n) same_set <= line_choice;

  wire [LINE_W-1:0] line_a = '0;
  wire [LINE_W-1:0] line_b = same_set ? LINE_W'(1 << SET_W) : LINE_W'(1);
  wire [1:0][LINE_W-1:0] lines = {line_b, line_a};

  // ==========================================================================
  // Caches
  // ==========================================================================
  logic [1:0]                   m_req_valid, m_req_crd, m_req_retain;
  logic [1:0][2:0]              m_req_op;
  logic [1:0][5:0]              m_req_txn;
  logic [1:0][LINE_W-1:0]       m_req_line;
  logic [1:0]                   s_snp_valid, s_snp_crd, s_snp_op;
  logic [1:0][7:0]              s_snp_txn;
  logic [1:0][LINE_W-1:0]       s_snp_line;
  logic [1:0]                   m_rsp_valid, m_rsp_crd, m_rsp_op, m_rsp_data, m_rsp_dirty;
  logic [1:0][7:0]              m_rsp_txn;
  logic [1:0][LINE_W-1:0]       m_rsp_line;
  logic [1:0][2:0]              m_rsp_state;
  logic [1:0]                   s_rsp_valid, s_rsp_crd, s_rsp_op;
  logic [1:0][5:0]              s_rsp_txn;
  logic [1:0][LINE_W-1:0]       s_rsp_line;
  logic [1:0][2:0]              s_rsp_state;
  logic [1:0]                   m_dat_valid, m_dat_crd, m_dat_kind, m_dat_beat;
  logic [1:0][7:0]              m_dat_txn;
  logic [1:0][LINE_W-1:0]       m_dat_line;
  logic [1:0][2:0]              m_dat_state;
  logic [1:0]                   s_dat_valid, s_dat_crd, s_dat_beat;
  logic [1:0][5:0]              s_dat_txn;
  logic [1:0][LINE_W-1:0]       s_dat_line;
  logic [1:0][2:0]              s_dat_state;
  logic [1:0]                   core_req_valid, core_req_ready, core_rsp_valid, core_rsp_ready;
  logic [1:0]                   core_rsp_last;
  logic [1:0][5:0]              core_rsp_id;

  for (genvar c = 0; c < 2; c++) begin : g_cache
    logic [            3:0] req_op;
    logic [            5:0] req_id;
    logic [PADDR_WIDTH-1:0] req_addr;
    logic [            2:0] req_size;
    logic [          255:0] req_wdata;
    logic [           31:0] req_wstrb;
    logic [            3:0] req_amo;

    jl2_fv_core #(
        .PADDR_WIDTH(PADDR_WIDTH)
    ) u_core (
        .clk      (clk),
        .rst_n    (rst_n),
        .line_a   (line_a),
        .line_b   (line_b),
        .req_valid(core_req_valid[c]),
        .req_ready(core_req_ready[c]),
        .req_op   (req_op),
        .req_id   (req_id),
        .req_addr (req_addr),
        .req_size (req_size),
        .req_wdata(req_wdata),
        .req_wstrb(req_wstrb),
        .req_amo  (req_amo),
        .rsp_valid(core_rsp_valid[c]),
        .rsp_ready(core_rsp_ready[c]),
        .rsp_id   (core_rsp_id[c]),
        .rsp_last (core_rsp_last[c]),
        .free_valid    (core_valid[c]),
        .free_op       (core_op[c]),
        .free_id       (core_id[c]),
        .free_line     (core_line[c]),
        .free_offset   (core_offset[c]),
        .free_size     (core_size[c]),
        .free_data     (core_data[c]),
        .free_wstrb    (core_wstrb[c]),
        .free_amo      (core_amo[c]),
        .free_rsp_ready(core_take[c])
    );

    jl2_top #(
        .CAPACITY   (CAPACITY),
        .WAYS       (WAYS),
        .MSHRS      (MSHRS),
        .IQ_DEPTH   (IQ_DEPTH),
        .VICTIMS    (VICTIMS),
        .SNOOP_DEPTH(SNOOP_DEPTH),
        .PADDR_WIDTH(PADDR_WIDTH)
    ) u_l2 (
        .clk              (clk),
        .rst_n            (rst_n),
        .cfg_node_id      (7'(c)),
        .s_core_req_valid (core_req_valid[c]),
        .s_core_req_ready (core_req_ready[c]),
        .s_core_req_op    (req_op),
        .s_core_req_id    (req_id),
        .s_core_req_addr  (req_addr),
        .s_core_req_size  (req_size),
        .s_core_req_wdata (req_wdata),
        .s_core_req_wstrb (req_wstrb),
        .s_core_req_amo   (req_amo),
        .s_core_rsp_valid (core_rsp_valid[c]),
        .s_core_rsp_ready (core_rsp_ready[c]),
        .s_core_rsp_id    (core_rsp_id[c]),
        .s_core_rsp_status(),
        .s_core_rsp_data  (),
        .s_core_rsp_beat  (),
        .s_core_rsp_last  (core_rsp_last[c]),
        .m_core_inv_valid (),
        .m_core_inv_line  (),
        .m_req_valid      (m_req_valid[c]),
        .m_req_crd        (m_req_crd[c]),
        .m_req_op         (m_req_op[c]),
        .m_req_txn        (m_req_txn[c]),
        .m_req_line       (m_req_line[c]),
        .m_req_src        (),
        .m_req_retain     (m_req_retain[c]),
        .s_snp_valid      (s_snp_valid[c]),
        .s_snp_crd        (s_snp_crd[c]),
        .s_snp_op         (s_snp_op[c]),
        .s_snp_txn        (s_snp_txn[c]),
        .s_snp_line       (s_snp_line[c]),
        .m_rsp_valid      (m_rsp_valid[c]),
        .m_rsp_crd        (m_rsp_crd[c]),
        .m_rsp_op         (m_rsp_op[c]),
        .m_rsp_txn        (m_rsp_txn[c]),
        .m_rsp_line       (m_rsp_line[c]),
        .m_rsp_src        (),
        .m_rsp_state      (m_rsp_state[c]),
        .m_rsp_data       (m_rsp_data[c]),
        .m_rsp_dirty      (m_rsp_dirty[c]),
        .s_rsp_valid      (s_rsp_valid[c]),
        .s_rsp_crd        (s_rsp_crd[c]),
        .s_rsp_op         (s_rsp_op[c]),
        .s_rsp_txn        (s_rsp_txn[c]),
        .s_rsp_line       (s_rsp_line[c]),
        .s_rsp_state      (s_rsp_state[c]),
        .m_dat_valid      (m_dat_valid[c]),
        .m_dat_crd        (m_dat_crd[c]),
        .m_dat_kind       (m_dat_kind[c]),
        .m_dat_txn        (m_dat_txn[c]),
        .m_dat_line       (m_dat_line[c]),
        .m_dat_src        (),
        .m_dat_state      (m_dat_state[c]),
        .m_dat_beat       (m_dat_beat[c]),
        .m_dat_data       (),
        .s_dat_valid      (s_dat_valid[c]),
        .s_dat_crd        (s_dat_crd[c]),
        .s_dat_txn        (s_dat_txn[c]),
        .s_dat_line       (s_dat_line[c]),
        .s_dat_state      (s_dat_state[c]),
        .s_dat_beat       (s_dat_beat[c]),
        .s_dat_data       ({128{grant_data[c]}}),
        .s_apb_psel       (1'b0),
        .s_apb_penable    (1'b0),
        .s_apb_pwrite     (1'b0),
        .s_apb_paddr      (12'd0),
        .s_apb_pwdata     (32'd0),
        .s_apb_prdata     (),
        .s_apb_pready     (),
        .s_apb_pslverr    (),
        .irq              ()
    );
  end

  // ==========================================================================
  // Home
  // ==========================================================================
  logic [1:0] req_idx, rsp_idx, dat_idx, snp_idx, hrsp_idx, hdat_idx;
  logic [1:0] line_stray;
  logic [1:0][1:0][1:0] dir_state;
  logic [1:0] line_active, memory_write, stray_write;
  logic home_error;
  logic home_bounded;

  for (genvar c = 0; c < 2; c++) begin : g_map
    assign req_idx[c] = m_req_line[c] == line_b;
    assign rsp_idx[c] = m_rsp_line[c] == line_b;
    assign dat_idx[c] = m_dat_line[c] == line_b;
    assign line_stray[c] =
        (m_req_valid[c] && m_req_line[c] != line_a && m_req_line[c] != line_b) ||
        (m_rsp_valid[c] && m_rsp_line[c] != line_a && m_rsp_line[c] != line_b) ||
        (m_dat_valid[c] && m_dat_line[c] != line_a && m_dat_line[c] != line_b);
    assign s_snp_line[c] = lines[snp_idx[c]];
    assign s_rsp_line[c] = lines[hrsp_idx[c]];
    assign s_dat_line[c] = lines[hdat_idx[c]];
  end

  jl2_fv_home #(
      .SNP_CREDITS(SNOOP_DEPTH),
      .DAT_CREDITS(2 * MSHRS)
  ) u_home (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (m_req_valid),
      .req_op      (m_req_op),
      .req_txn     (m_req_txn),
      .req_idx     (req_idx),
      .req_retain  (m_req_retain),
      .req_crd     (m_req_crd),
      .rsp_valid   (m_rsp_valid),
      .rsp_op      (m_rsp_op),
      .rsp_txn     (m_rsp_txn),
      .rsp_idx     (rsp_idx),
      .rsp_state   (m_rsp_state),
      .rsp_data    (m_rsp_data),
      .rsp_dirty   (m_rsp_dirty),
      .rsp_crd     (m_rsp_crd),
      .dat_valid   (m_dat_valid),
      .dat_kind    (m_dat_kind),
      .dat_txn     (m_dat_txn),
      .dat_idx     (dat_idx),
      .dat_state   (m_dat_state),
      .dat_crd     (m_dat_crd),
      .snp_valid   (s_snp_valid),
      .snp_op      (s_snp_op),
      .snp_txn     (s_snp_txn),
      .snp_idx     (snp_idx),
      .snp_crd     (s_snp_crd),
      .hrsp_valid  (s_rsp_valid),
      .hrsp_op     (s_rsp_op),
      .hrsp_txn    (s_rsp_txn),
      .hrsp_idx    (hrsp_idx),
      .hrsp_state  (s_rsp_state),
      .hrsp_crd    (s_rsp_crd),
      .hdat_valid  (s_dat_valid),
      .hdat_txn    (s_dat_txn),
      .hdat_idx    (hdat_idx),
      .hdat_state  (s_dat_state),
      .hdat_beat   (s_dat_beat),
      .hdat_crd    (s_dat_crd),
      .give_credit (give_credit),
      .take_message(take_message),
      .send_message(send_message),
      .first_beat  (first_beat),
      .grant_shared(grant_shared),
      .probe_start (probe_start),
      .probe_target(probe_target),
      .probe_op    (probe_op),
      .pick        (pick),
      .dir_state   (dir_state),
      .line_active (line_active),
      .memory_write(memory_write),
      .stray_write (stray_write),
      .home_error  (home_error),
      .queues_bounded(home_bounded)
  );

  // ==========================================================================
  // Line state inside each cache
  // ==========================================================================
  // tag_state is the core tag copy, victim_state the victim entries that
  // answer snoops, queued an invalidation-queue entry for the line.
  logic [1:0][1:0][2:0] tag_state;
  logic [1:0][1:0][2:0] victim_state;
  logic [1:0][1:0]      queued;
  logic [1:0][1:0]      dirty_held;
  logic [1:0][1:0]      entries_busy;
  logic [1:0][1:0]      two_ways;
  logic [1:0][1:0]      tags_and_victim;

  function automatic logic is_owner(input logic [2:0] state);
    return state == `JL2_ST_E || state == `JL2_ST_O || state == `JL2_ST_M;
  endfunction

  function automatic logic is_unique(input logic [2:0] state);
    return state == `JL2_ST_E || state == `JL2_ST_M;
  endfunction

  function automatic logic is_dirty(input logic [2:0] state);
    return state == `JL2_ST_O || state == `JL2_ST_M;
  endfunction

  for (genvar c = 0; c < 2; c++) begin : g_view
    for (genvar l = 0; l < 2; l++) begin : g_line
      wire [LINE_W-1:0] line = lines[l];
      // A row counts as empty until the reset walk of its cache has ended
      wire [ENTRY_W*WAYS-1:0] row =
          g_cache[c].u_l2.u_tag_array.init_done_reg ?
          g_cache[c].u_l2.u_tag_array.u_core_tags.g_flop.mem[line[SET_W-1:0]] : '0;
      logic [MSHRS-1:0] mshr_busy;
      logic [SNOOP_DEPTH-1:0] snoop_busy;

      always_comb begin
        tag_state[c][l] = `JL2_ST_I;
        two_ways[c][l] = 1'b0;
        for (int w = 0; w < WAYS; w++) begin
          if (row[w*ENTRY_W+3+:TAG_W] == line[LINE_W-1:SET_W] && row[w*ENTRY_W+:3] != `JL2_ST_I) begin
            if (tag_state[c][l] != `JL2_ST_I) two_ways[c][l] = 1'b1;
            tag_state[c][l] = row[w*ENTRY_W+:3];
          end
        end

        victim_state[c][l] = `JL2_ST_I;
        dirty_held[c][l] = is_dirty(tag_state[c][l]);
        entries_busy[c][l] = 1'b0;
        for (int v = 0; v < VICTIMS; v++) begin
          if (g_cache[c].u_l2.vb_valid_vec[v] &&
              g_cache[c].u_l2.vb_line_flat[v*LINE_W+:LINE_W] == line &&
              g_cache[c].u_l2.vb_state_flat[v*3+:3] != `JL2_ST_I)
            victim_state[c][l] = g_cache[c].u_l2.vb_state_flat[v*3+:3];
          if (g_cache[c].u_l2.u_victim_buf.busy_reg[v] &&
              g_cache[c].u_l2.u_victim_buf.line_reg[v] == line) begin
            entries_busy[c][l] = 1'b1;
            if (g_cache[c].u_l2.u_victim_buf.kind_reg[v] != VB_KIND_RESERVE &&
                g_cache[c].u_l2.u_victim_buf.phase_reg[v] != VB_PH_FREE &&
                is_dirty(g_cache[c].u_l2.u_victim_buf.state_reg[v]))
              dirty_held[c][l] = 1'b1;
          end
        end

        tags_and_victim[c][l] = tag_state[c][l] != `JL2_ST_I && victim_state[c][l] != `JL2_ST_I;

        queued[c][l] = 1'b0;
        for (int q = 0; q < IQ_DEPTH; q++)
        if (g_cache[c].u_l2.iq_valid_vec[q] &&
            g_cache[c].u_l2.iq_line_flat[q*LINE_W+:LINE_W] == line)
          queued[c][l] = 1'b1;

        if (|mshr_busy || |snoop_busy) entries_busy[c][l] = 1'b1;
      end

      for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
        assign mshr_busy[m] = g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.valid_reg &&
            g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.line_reg == line;
      end

      for (genvar s = 0; s < SNOOP_DEPTH; s++) begin : g_snoop
        assign snoop_busy[s] = g_cache[c].u_l2.u_snoop.ent_state_reg[s*3+:3] != SNOOP_FREE &&
            g_cache[c].u_l2.u_snoop.ent_line_reg[s*LINE_W+:LINE_W] == line;
      end
    end
  end

  // ==========================================================================
  // Helper registers
  // ==========================================================================
  // The tags hold no lines until the reset walk of both caches has ended.
  wire walked = g_cache[0].u_l2.u_tag_array.init_done_reg &&
      g_cache[1].u_l2.u_tag_array.init_done_reg;

  // Memory is stale from the first M or O copy of a line until the home
  // writes it.
  logic [1:0] stale_reg;
  logic [1:0] write_unneeded_reg;
  logic [1:0][IQ_DEPTH-1:0] iq_valid_reg;
  logic [1:0][IQ_DEPTH*LINE_W-1:0] iq_line_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !walked) begin
      stale_reg          <= '0;
      write_unneeded_reg <= '0;
      iq_valid_reg       <= '0;
      iq_line_reg        <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        stale_reg[l] <= (stale_reg[l] && !memory_write[l]) || dirty_held[0][l] ||
            dirty_held[1][l];
        write_unneeded_reg[l] <= memory_write[l] && !stale_reg[l];
      end
      iq_valid_reg <= {g_cache[1].u_l2.iq_valid_vec, g_cache[0].u_l2.iq_valid_vec};
      iq_line_reg  <= {g_cache[1].u_l2.iq_line_flat, g_cache[0].u_l2.iq_line_flat};
    end
  end

  // Quiet: no home transaction, message or busy entry names the line
  logic [1:0] quiet;
  always_comb begin
    for (int l = 0; l < 2; l++)
    quiet[l] = !line_active[l] && !entries_busy[0][l] && !entries_busy[1][l];
  end

  // ==========================================================================
  // Single ownership
  // ==========================================================================
  // A queued line counts as I, also in a victim entry. Within one cache a
  // line sits in one way, and never in the tags and a victim entry at once.
  logic [1:0][1:0][2:0] line_state;
  logic [1:0][1:0] own, excl, shared;
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int l = 0; l < 2; l++) begin
        line_state[c][l] = (tag_state[c][l] != `JL2_ST_I) ? tag_state[c][l] : victim_state[c][l];
        if (queued[c][l]) line_state[c][l] = `JL2_ST_I;
        own[c][l] = is_owner(line_state[c][l]);
        excl[c][l] = is_unique(line_state[c][l]);
        shared[c][l] = line_state[c][l] == `JL2_ST_S;
      end
    end
  end

  wire single_owner = !(own[0][0] && own[1][0]) && !(own[0][1] && own[1][1]) &&
      !(excl[0][0] && shared[1][0]) && !(excl[1][0] && shared[0][0]) &&
      !(excl[0][1] && shared[1][1]) && !(excl[1][1] && shared[0][1]) &&
      !(|two_ways) && !(|tags_and_victim);

  // ==========================================================================
  // Dirty data kept exactly once
  // ==========================================================================
  // Dropped: a quiet line with stale memory has no M or O copy left.
  // Twice: memory written when it was not stale, dirty Writeback data from a
  // cache that no longer owns the line, or two M or O copies at once.
  wire dirty_once =
      !(quiet[0] && stale_reg[0] && !dirty_held[0][0] && !dirty_held[1][0]) &&
      !(quiet[1] && stale_reg[1] && !dirty_held[0][1] && !dirty_held[1][1]) &&
      !(|write_unneeded_reg) && !(|stray_write) &&
      !(dirty_held[0][0] && dirty_held[1][0]) &&
      !(dirty_held[0][1] && dirty_held[1][1]);

  // ==========================================================================
  // No message for a queued line
  // ==========================================================================
  // Link outputs are registered, so a message in cycle t was chosen against
  // the queue of cycle t-1.
  function automatic logic was_queued(input int c, input logic [LINE_W-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int q = 0; q < IQ_DEPTH; q++)
    if (iq_valid_reg[c][q] && iq_line_reg[c][q*LINE_W+:LINE_W] == line) hit = 1'b1;
    return hit;
  endfunction

  logic [1:0] queued_message;
  always_comb begin
    for (int c = 0; c < 2; c++)
    queued_message[c] = (m_req_valid[c] && was_queued(c, m_req_line[c])) ||
        (m_rsp_valid[c] && m_rsp_op[c] == `JL2_MRSP_COMPACK && was_queued(c, m_rsp_line[c])) ||
        (m_dat_valid[c] && m_dat_kind[c] == `JL2_MDAT_WB && was_queued(c, m_dat_line[c]));
  end

  wire queued_silent = !(|queued_message);

  // ==========================================================================
  // Invariants for the inductions
  // ==========================================================================
  // The home directory bounds what each cache may hold, and memory is stale
  // only while a dirty copy exists or the home still serves the line.
  localparam logic [1:0] DIR_I = 2'd0;
  localparam logic [1:0] DIR_OWN = 2'd2;

  logic [1:0] inv_directory;
  logic [1:0][1:0] inv_copy_listed;
  logic [1:0][1:0] inv_dirty_listed;
  logic [1:0] inv_stale_held;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      inv_directory[l] = !(dir_state[l][0] == DIR_OWN && dir_state[l][1] == DIR_OWN) &&
          dir_state[l][0] != 2'd3 && dir_state[l][1] != 2'd3;
      for (int c = 0; c < 2; c++) begin
        inv_copy_listed[c][l] = (!own[c][l] || dir_state[l][c] == DIR_OWN) &&
            (!shared[c][l] || dir_state[l][c] != DIR_I) &&
            (!excl[c][l] || dir_state[l][1-c] == DIR_I);
        inv_dirty_listed[c][l] = !dirty_held[c][l] || dir_state[l][c] == DIR_OWN;
      end
      inv_stale_held[l] = !stale_reg[l] || dirty_held[0][l] || dirty_held[1][l] ||
          line_active[l];
    end
  end

  logic strengthened;
  wire invariants = home_bounded && &inv_directory && &inv_copy_listed && &inv_dirty_listed &&
      &inv_stale_held && strengthened;

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================
  // Each is a relation that a counterexample to induction broke.
  localparam logic [2:0] HOME_SNOOP = 3'd1;

  function automatic logic known_line(input logic [LINE_W-1:0] line);
    return line == line_a || line == line_b;
  endfunction

  // Home serves a snoop of line l toward cache c and has not closed it
  function automatic logic snoop_open(input int c, input logic [LINE_W-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int l = 0; l < 2; l++)
    if (line == lines[l] && u_home.phase_reg[l] == HOME_SNOOP && u_home.snp_sent_reg[l] &&
        u_home.snp_target_reg[l] == 1'(c))
      hit = 1'b1;
    return hit;
  endfunction

  logic [1:0] inv_tag_copies;
  logic [1:0] inv_tag_lines;
  logic [1:0] inv_book_lines;
  logic [1:0] inv_snoop_open;
  logic [1:0] inv_queued_clean;

  for (genvar c = 0; c < 2; c++) begin : g_inv
    localparam int SETS = 2;

    always_comb begin
      logic [ENTRY_W*WAYS-1:0] row;

      // tag copies equal
      inv_tag_copies[c] = 1'b1;
      for (int s = 0; s < SETS; s++)
      if (g_cache[c].u_l2.u_tag_array.u_core_tags.g_flop.mem[s] !=
          g_cache[c].u_l2.u_tag_array.u_snoop_tags.g_flop.mem[s])
        inv_tag_copies[c] = 1'b0;

      // tags hold the two lines only, once walked
      inv_tag_lines[c] = 1'b1;
      if (g_cache[c].u_l2.u_tag_array.init_done_reg)
      for (int s = 0; s < SETS; s++) begin
        row = g_cache[c].u_l2.u_tag_array.u_core_tags.g_flop.mem[s];
        for (int w = 0; w < WAYS; w++)
        if (row[w*ENTRY_W+:3] != `JL2_ST_I &&
            !known_line({row[w*ENTRY_W+3+:TAG_W], SET_W'(s)}))
          inv_tag_lines[c] = 1'b0;
      end

      // books name the two lines only
      inv_book_lines[c] = 1'b1;
      for (int v = 0; v < VICTIMS; v++)
      if (g_cache[c].u_l2.u_victim_buf.busy_reg[v] &&
          g_cache[c].u_l2.u_victim_buf.kind_reg[v] != VB_KIND_RESERVE &&
          !known_line(g_cache[c].u_l2.u_victim_buf.line_reg[v]))
        inv_book_lines[c] = 1'b0;
      for (int q = 0; q < IQ_DEPTH; q++)
      if (g_cache[c].u_l2.iq_valid_vec[q] &&
          !known_line(g_cache[c].u_l2.iq_line_flat[q*LINE_W+:LINE_W]))
        inv_book_lines[c] = 1'b0;

      // snoop entries only under an open home snoop
      inv_snoop_open[c] = 1'b1;
      for (int s = 0; s < SNOOP_DEPTH; s++)
      if (g_cache[c].u_l2.u_snoop.ent_state_reg[s*3+:3] != SNOOP_FREE &&
          !snoop_open(c, g_cache[c].u_l2.u_snoop.ent_line_reg[s*LINE_W+:LINE_W]))
        inv_snoop_open[c] = 1'b0;
      if (g_cache[c].u_l2.u_fabric_if.u_fabric_in.snp_in_valid_reg &&
          !snoop_open(c, g_cache[c].u_l2.u_fabric_if.u_fabric_in.snp_in_line_reg))
        inv_snoop_open[c] = 1'b0;

      // queued lines hold no dirty data
      inv_queued_clean[c] = !(queued[c][0] && is_dirty(tag_state[c][0])) &&
          !(queued[c][1] && is_dirty(tag_state[c][1]));
    end

    // MSHRs name the two lines only
    logic [MSHRS-1:0] mshr_known;
    for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
      assign mshr_known[m] = !g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.valid_reg ||
          known_line(g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.line_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Reset walk, credits, link lines, MSHR and victim phases
  // --------------------------------------------------------------------------
  localparam logic [2:0] HOME_IDLE = 3'd0;
  localparam logic [2:0] HOME_ACK = 3'd3;
  localparam logic [2:0] HOME_WBACK = 3'd4;
  localparam logic [2:0] HOME_WBDATA = 3'd5;
  localparam logic [2:0] MSHR_READY = 3'd2;
  localparam logic [2:0] MSHR_ACK = 3'd5;
  localparam logic [2:0] VB_PH_WAIT = 3'd2;
  localparam logic [2:0] VB_PH_DAT = 3'd3;

  // Home phase of the line, and whether it serves cache c
  function automatic logic home_at(input int c, input logic [LINE_W-1:0] line,
                                   input logic [2:0] phase);
    logic hit;
    hit = 1'b0;
    for (int l = 0; l < 2; l++)
    if (line == lines[l] && u_home.phase_reg[l] == phase && u_home.cache_reg[l] == 1'(c))
      hit = 1'b1;
    return hit;
  endfunction

  // A Writeback of cache c for the line on its request link or in the home queue
  function automatic logic wb_on_way(input int c, input logic [LINE_W-1:0] line);
    logic hit;
    hit = m_req_valid[c] && m_req_op[c] == `JL2_REQ_WB && m_req_line[c] == line;
    for (int i = 0; i < 2; i++)
    if (i < int'(u_home.reqq_count_reg[c]) && u_home.reqq_reg[c][i].op == `JL2_REQ_WB &&
        lines[u_home.reqq_reg[c][i].idx] == line)
      hit = 1'b1;
    return hit;
  endfunction

  logic [1:0] inv_walk;
  logic [1:0] inv_credits;
  logic [1:0] inv_link_lines;
  logic [1:0] inv_victim_home;
  logic [1:0] inv_mshr_home;

  for (genvar c = 0; c < 2; c++) begin : g_inv2
    wire [2:0] mshr_phase[MSHRS];
    wire       mshr_valid[MSHRS];
    wire [2:0] mshr_kind [MSHRS];
    wire [LINE_W-1:0] mshr_line[MSHRS];

    for (genvar m = 0; m < MSHRS; m++) begin : g_m
      assign mshr_phase[m] = g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.phase_reg;
      assign mshr_valid[m] = g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.valid_reg;
      assign mshr_kind[m]  = g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.kind_reg;
      assign mshr_line[m]  = g_cache[c].u_l2.u_mshr.g_entry[m].u_entry.line_reg;
    end

    always_comb begin
      // walk runs once, from set 0, and nothing is open before it ends
      inv_walk[c] = g_cache[c].u_l2.u_tag_array.walk_reg ==
          !g_cache[c].u_l2.u_tag_array.init_done_reg &&
          g_cache[c].u_l2.u_tag_array.init_done_reg == g_cache[1-c].u_l2.u_tag_array.init_done_reg;
      if (!g_cache[c].u_l2.u_tag_array.init_done_reg) begin
        if (g_cache[c].u_l2.u_tag_array.walk_set_reg != 1'b0 &&
            g_cache[c].u_l2.u_tag_array.u_core_tags.g_flop.mem[0] != '0)
          inv_walk[c] = 1'b0;
        if (|g_cache[c].u_l2.u_victim_buf.busy_reg || |g_cache[c].u_l2.iq_valid_vec ||
            g_cache[c].u_l2.u_snoop.ent_state_reg != '0 || m_req_valid[c] || m_rsp_valid[c] ||
            m_dat_valid[c] || u_home.phase_reg[0] != HOME_IDLE || u_home.phase_reg[1] != HOME_IDLE ||
            u_home.reqq_count_reg[c] != '0 || u_home.rspq_count_reg[c] != '0 ||
            u_home.datq_count_reg[c] != '0)
          inv_walk[c] = 1'b0;
        for (int m = 0; m < MSHRS; m++) if (mshr_valid[m]) inv_walk[c] = 1'b0;
      end

      // credits lent by the home are held by the cache or spent on the link
      inv_credits[c] =
          32'(u_home.req_lent_reg[c]) ==
          32'(g_cache[c].u_l2.u_fabric_if.req_crd_reg) + 32'(m_req_valid[c]) &&
          32'(u_home.rsp_lent_reg[c]) ==
          32'(g_cache[c].u_l2.u_fabric_if.rsp_crd_reg) + 32'(m_rsp_valid[c]) &&
          32'(u_home.dat_lent_reg[c]) ==
          32'(g_cache[c].u_l2.u_fabric_if.dat_crd_reg) + 32'(m_dat_valid[c]);

      // links carry the two lines only
      inv_link_lines[c] = (!m_req_valid[c] || known_line(m_req_line[c])) &&
          (!m_rsp_valid[c] || known_line(m_rsp_line[c])) &&
          (!m_dat_valid[c] || known_line(m_dat_line[c])) &&
          (!g_cache[c].u_l2.u_fabric_if.u_fabric_in.dat_in_valid_reg ||
           known_line(g_cache[c].u_l2.u_fabric_if.u_fabric_in.dat_in_line_reg));

      // victim data phase under the home's Writeback data phase, the wait
      // for WbAck under a Writeback on its way or served
      inv_victim_home[c] = 1'b1;
      for (int v = 0; v < VICTIMS; v++) begin
        if (g_cache[c].u_l2.u_victim_buf.busy_reg[v] &&
            g_cache[c].u_l2.u_victim_buf.kind_reg[v] != VB_KIND_RESERVE) begin
          if (g_cache[c].u_l2.u_victim_buf.phase_reg[v] == VB_PH_DAT &&
              !home_at(c, g_cache[c].u_l2.u_victim_buf.line_reg[v], HOME_WBDATA))
            inv_victim_home[c] = 1'b0;
          if (g_cache[c].u_l2.u_victim_buf.phase_reg[v] == VB_PH_WAIT &&
              !home_at(c, g_cache[c].u_l2.u_victim_buf.line_reg[v], HOME_WBACK) &&
              !home_at(c, g_cache[c].u_l2.u_victim_buf.line_reg[v], HOME_WBDATA) &&
              !wb_on_way(c, g_cache[c].u_l2.u_victim_buf.line_reg[v]))
            inv_victim_home[c] = 1'b0;
        end
      end

      // a granted MSHR holds the home in its CompAck wait (Writeback data
      // wait for a CLEAN) until its CompAck leaves
      inv_mshr_home[c] = 1'b1;
      for (int m = 0; m < MSHRS; m++) begin
        if (mshr_valid[m] && mshr_phase[m] >= MSHR_READY && mshr_phase[m] <= MSHR_ACK) begin
          if (mshr_kind[m] == `JL2_MSHR_CLEAN) begin
            if (mshr_phase[m] != MSHR_ACK && !home_at(c, mshr_line[m], HOME_WBDATA))
              inv_mshr_home[c] = 1'b0;
          end else if (!home_at(c, mshr_line[m], HOME_ACK)) begin
            inv_mshr_home[c] = 1'b0;
          end
        end
      end
    end
  end

  // Most significant bit first
`ifndef FORMAL
  localparam string STRENGTH_NAMES =
      "tag_copies tag_lines book_lines snoop_open queued_clean walk credits link_lines victim_home mshr_home";
`endif
  wire [9:0] strength_bits = {
    &inv_tag_copies,
    &inv_tag_lines,
    &inv_book_lines && &g_inv[0].mshr_known && &g_inv[1].mshr_known,
    &inv_snoop_open,
    &inv_queued_clean,
    &inv_walk,
    &inv_credits,
    &inv_link_lines,
    &inv_victim_home,
    &inv_mshr_home
  };
  assign strengthened = &strength_bits;

  // ==========================================================================
  // Checks
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // The MSHR retire bound is the bound checker jl2_retire_chk
`ifdef FV_HOME
      a_home_rules : assert (!home_error && !(|line_stray));
`endif
`ifdef FV_OWN
      a_single_owner : assert (single_owner);
`endif
`ifdef FV_DIRTY
      a_dirty_once : assert (dirty_once);
`endif
`ifdef FV_QUEUED
      a_queued_silent : assert (queued_silent);
`endif
`ifdef FV_INV
      i_home_bounded : assert (home_bounded);
      i_directory : assert (&inv_directory);
      i_copy_listed : assert (&inv_copy_listed);
      i_dirty_listed : assert (&inv_dirty_listed);
      i_stale_held : assert (&inv_stale_held);
      i_tag_copies : assert (strength_bits[9]);
      i_tag_lines : assert (strength_bits[8]);
      i_book_lines : assert (strength_bits[7]);
      i_snoop_open : assert (strength_bits[6]);
      i_queued_clean : assert (strength_bits[5]);
      i_walk : assert (strength_bits[4]);
      i_credits : assert (strength_bits[3]);
      i_link_lines : assert (strength_bits[2]);
      i_victim_home : assert (strength_bits[1]);
      i_mshr_home : assert (strength_bits[0]);
`endif
`ifdef FV_COVER
      c_ready : cover (core_req_ready[0]);
      c_accept : cover (core_req_valid[0] && core_req_ready[0]);
      c_request : cover (m_req_valid[0]);
      c_grant : cover (s_dat_valid[0]);
      c_response : cover (core_rsp_valid[0]);
      c_grant_m : cover (s_dat_valid[1] && s_dat_state[1] == `JL2_ST_M);
      c_writeback : cover (|memory_write);
      c_queued : cover (|queued);
      c_snp_dirty : cover (m_rsp_valid[0] && m_rsp_dirty[0]);
`endif
    end
  end

endmodule
