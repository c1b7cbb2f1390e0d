// ============================================================================
// jl2_dirty_chk.sv : dirty line data handed off exactly once
// ============================================================================
`include "jl2_defs.vh"

module jl2_dirty_chk #(
    parameter int SET_W   = 1,
    parameter int WAYS    = 2,
    parameter int LINE_W  = 42,
    parameter int ROW_W   = 90,
    parameter int VICTIMS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             tag_wr_en,
    input logic [SET_W-1:0] tag_wr_set,
    input logic [ROW_W-1:0] tag_wr_row,

    input logic [       VICTIMS-1:0] vb_valid_vec,
    input logic [VICTIMS*LINE_W-1:0] vb_line_flat,
    input logic [     VICTIMS*3-1:0] vb_state_flat,

    input logic              m_rsp_valid,
    input logic              m_rsp_crd,
    input logic              m_rsp_op,
    input logic [LINE_W-1:0] m_rsp_line,
    input logic [       2:0] m_rsp_state,
    input logic              m_rsp_dirty,
    input logic              m_dat_valid,
    input logic              m_dat_crd,
    input logic              m_dat_kind,
    input logic [LINE_W-1:0] m_dat_line,
    input logic [       2:0] m_dat_state
);

  localparam int ENTRY_W = ROW_W / WAYS;
  localparam int TAG_W = ENTRY_W - 3;

  // A handoff may wait for a WbAck and for credits, so the limit counts only
  // cycles in which both outbound links hold a credit.
  localparam int HANDOFF_LIMIT = 4096;

  // A line evicted from the tags reaches its victim entry a cycle later.
  localparam int MOVE_GAP = 2;

  typedef logic [LINE_W-1:0] line_t;

  // ==========================================================================
  // Books
  // ==========================================================================
  // held: an M or O copy in the tags or a victim entry. owed: the copy held
  // since the last rise still has to be handed off. A drop waits in pending
  // for its handoff.
  logic  [         ROW_W-1:0] shadow        [int];
  bit                         held          [line_t];
  bit                         owed          [line_t];
  int                         pending       [line_t];
  int                         dropped       [line_t];
  int                         wb_beats      [line_t];

  line_t                      touched       [     $];
  logic  [       VICTIMS-1:0] vb_valid_last;
  logic  [VICTIMS*LINE_W-1:0] vb_line_last;
  logic  [     VICTIMS*3-1:0] vb_state_last;
  int                         rsp_credits;
  int                         dat_credits;

  logic                       lost_reg;
  logic                       twice_reg;
  line_t                      bad_line_reg;

  function automatic bit is_dirty(input logic [2:0] state);
    return state == `JL2_ST_M || state == `JL2_ST_O;
  endfunction

  function automatic line_t entry_line(input logic [ENTRY_W-1:0] entry, input int set);
    return line_t'({entry[3+:TAG_W], SET_W'(set)});
  endfunction

  function automatic bit held_now(input line_t line);
    int set;
    logic [ROW_W-1:0] row;
    set = int'(line[SET_W-1:0]);
    if (shadow.exists(set)) begin
      row = shadow[set];
      for (int w = 0; w < WAYS; w++)
      if (is_dirty(row[w*ENTRY_W+:3]) && row[w*ENTRY_W+3+:TAG_W] == line[LINE_W-1:SET_W])
        return 1'b1;
    end
    for (int v = 0; v < VICTIMS; v++)
    if (vb_valid_vec[v] && vb_line_flat[v*LINE_W+:LINE_W] == line && is_dirty(
            vb_state_flat[v*3+:3]
        ))
      return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Tracking
  // ==========================================================================
  // Signals are sampled in the cycle they describe. The tag shadow takes the
  // write at the end of the step, so it matches the victim books sampled here.
  int cycle;

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    line_t line;
    bit handoff;
    bit now;

    cycle = cycle + 1;
    lost_reg  <= 1'b0;
    twice_reg <= 1'b0;

    if (!rst_n) begin
      shadow.delete();
      held.delete();
      owed.delete();
      pending.delete();
      dropped.delete();
      wb_beats.delete();
      touched.delete();
      vb_valid_last = '0;
      vb_line_last  = '0;
      vb_state_last = '0;
      rsp_credits   = 0;
      dat_credits   = 0;
    end else begin
      // Handoffs: SnpResp I with data, or the second beat of Writeback data
      // in M or O
      for (int kind = 0; kind < 2; kind++) begin
        handoff = 1'b0;
        if (kind == 0 && m_rsp_valid && m_rsp_op == `JL2_MRSP_SNPRESP && m_rsp_dirty &&
            m_rsp_state == `JL2_ST_I) begin
          handoff = 1'b1;
          line = m_rsp_line;
        end
        if (kind == 1 && m_dat_valid && m_dat_kind == `JL2_MDAT_WB) begin
          line = m_dat_line;
          wb_beats[line] = wb_beats.exists(line) ? wb_beats[line] + 1 : 1;
          if (wb_beats[line] == 2) begin
            wb_beats.delete(line);
            handoff = is_dirty(m_dat_state);
          end
        end
        if (handoff) begin
          if (pending.exists(line)) begin
            pending.delete(line);
            dropped.delete(line);
          end else if (owed.exists(line) && owed[line]) begin
            owed[line] = 1'b0;
          end else begin
            twice_reg    <= 1'b1;
            bad_line_reg <= line;
          end
        end
      end

      // Lines whose copies may have changed since the last cycle
      for (int v = 0; v < VICTIMS; v++) begin
        if (vb_valid_vec[v] != vb_valid_last[v] ||
            vb_line_flat[v*LINE_W+:LINE_W] != vb_line_last[v*LINE_W+:LINE_W] ||
            vb_state_flat[v*3+:3] != vb_state_last[v*3+:3]) begin
          if (vb_valid_last[v]) touched.push_back(vb_line_last[v*LINE_W+:LINE_W]);
          if (vb_valid_vec[v]) touched.push_back(vb_line_flat[v*LINE_W+:LINE_W]);
        end
      end

      foreach (touched[i]) begin
        line = touched[i];
        now  = held_now(line);
        if (now && !(held.exists(line) && held[line])) begin
          // Rise: a drop only just made is the same copy moving to a victim
          if (pending.exists(line) && cycle - dropped[line] <= MOVE_GAP) begin
            pending.delete(line);
            dropped.delete(line);
          end else begin
            if (pending.exists(line)) begin
              lost_reg     <= 1'b1;
              bad_line_reg <= line;
              pending.delete(line);
              dropped.delete(line);
            end
            owed[line] = 1'b1;
          end
        end else if (!now && held.exists(line) && held[line]) begin
          // Fall: a copy not yet handed off waits for its handoff
          if (owed.exists(line) && owed[line]) begin
            pending[line] = 0;
            dropped[line] = cycle;
          end
          owed.delete(line);
        end
        if (now) held[line] = 1'b1;
        else held.delete(line);
      end
      touched.delete();

      // Waits count only cycles with credit on both outbound links
      if (rsp_credits > 0 && dat_credits > 0) begin
        foreach (pending[l]) begin
          pending[l] = pending[l] + 1;
          if (pending[l] > HANDOFF_LIMIT) touched.push_back(l);
        end
        foreach (touched[i]) begin
          lost_reg     <= 1'b1;
          bad_line_reg <= touched[i];
          pending.delete(touched[i]);
          dropped.delete(touched[i]);
        end
        touched.delete();
      end
      rsp_credits = rsp_credits + int'(m_rsp_crd) - int'(m_rsp_valid);
      dat_credits = dat_credits + int'(m_dat_crd) - int'(m_dat_valid);

      // Tag write lands at this edge
      if (tag_wr_en) begin
        logic [ROW_W-1:0] old_row;
        int set;
        set = int'(tag_wr_set);
        old_row = shadow.exists(set) ? shadow[set] : '0;
        for (int w = 0; w < WAYS; w++) begin
          if (old_row[w*ENTRY_W+:ENTRY_W] != tag_wr_row[w*ENTRY_W+:ENTRY_W]) begin
            if (is_dirty(old_row[w*ENTRY_W+:3]))
              touched.push_back(entry_line(old_row[w*ENTRY_W+:ENTRY_W], set));
            if (is_dirty(tag_wr_row[w*ENTRY_W+:3]))
              touched.push_back(entry_line(tag_wr_row[w*ENTRY_W+:ENTRY_W], set));
          end
        end
        shadow[set] = tag_wr_row;
      end
      vb_valid_last = vb_valid_vec;
      vb_line_last  = vb_line_flat;
      vb_state_last = vb_state_flat;
    end
  end
  // verilator lint_on BLKSEQ

  // ==========================================================================
  // Checks
  // ==========================================================================
  a_dirty_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !lost_reg)
  else $error("%m: dirty data of line %h left the cache without a handoff", bad_line_reg);

  a_dirty_once :
  assert property (@(posedge clk) disable iff (!rst_n) !twice_reg)
  else $error("%m: dirty data of line %h handed off twice", bad_line_reg);

endmodule

bind jl2_top jl2_dirty_chk #(
    .SET_W  (SET_W),
    .WAYS   (WAYS),
    .LINE_W (LINE_W),
    .ROW_W  (ROW_W),
    .VICTIMS(VICTIMS)
) u_jl2_dirty_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tag_wr_en    (tag_wr_en),
    .tag_wr_set   (tag_wr_set),
    .tag_wr_row   (tag_wr_row),
    .vb_valid_vec (vb_valid_vec),
    .vb_line_flat (vb_line_flat),
    .vb_state_flat(vb_state_flat),
    .m_rsp_valid  (m_rsp_valid),
    .m_rsp_crd    (m_rsp_crd),
    .m_rsp_op     (m_rsp_op),
    .m_rsp_line   (m_rsp_line),
    .m_rsp_state  (m_rsp_state),
    .m_rsp_dirty  (m_rsp_dirty),
    .m_dat_valid  (m_dat_valid),
    .m_dat_crd    (m_dat_crd),
    .m_dat_kind   (m_dat_kind),
    .m_dat_line   (m_dat_line),
    .m_dat_state  (m_dat_state)
);
