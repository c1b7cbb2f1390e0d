// ============================================================================
// jl2_hn_tracker_entry.v : one tracker or back-invalidation entry
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_tracker_entry #(
    parameter       NCACHES = 64,
    parameter       LINE_W  = 42,
    parameter       NODE_W  = 6,
    parameter       SET_W   = 10,
    parameter       WAY_W   = 3,
    parameter [6:0] HID     = 7'd0
) (
    input clk,
    input rst_n,

    // Allocation
    input               load_valid,
    input [        2:0] load_kind,
    input [ LINE_W-1:0] load_line,
    input [        6:0] load_src,
    input [        5:0] load_txn,
    input [NCACHES-1:0] load_snp_list,
    input               load_snp_op,
    input               load_mem_rd,
    input               load_mem_rd_nodata,
    input [        2:0] load_state,
    input [        2:0] load_state_dirty,
    input               load_owner_upd,
    input [ NODE_W-1:0] load_owner,
    input               load_retain,
    input               load_way_valid,
    input [  SET_W-1:0] load_set,
    input [  WAY_W-1:0] load_way,

    // Inbound response, broadcast
    input               rsp_in_valid,
    input               rsp_in_op,
    input [        7:0] rsp_in_txn,
    input [ LINE_W-1:0] rsp_in_line,
    input [        6:0] rsp_in_src,
    input [        2:0] rsp_in_state,
    input               rsp_in_data,
    input               rsp_in_dirty,
    input [NCACHES-1:0] rsp_src_onehot,

    // Inbound data beat, broadcast
    input               dat_in_valid,
    input               dat_in_kind,
    input [        7:0] dat_in_txn,
    input [ LINE_W-1:0] dat_in_line,
    input [        6:0] dat_in_src,
    input [        2:0] dat_in_state,
    input               dat_in_beat,
    input [NCACHES-1:0] dat_src_onehot,

    // Memory events for this entry
    input rd_beat_valid,
    input rd_beat_last,
    input rd_beat_err,
    input wr_resp_valid,

    // Outbound messages taken
    input [NCACHES-1:0] snp_sent,
    input               rsp_sent,
    input               gnt_sent,
    input               ar_sent,
    input               aw_sent,
    input               upd_sent,
    input               upd_done,
    input               free,

    // State
    output reg               busy_reg,
    output reg [ LINE_W-1:0] line_reg,
    output reg               way_valid_reg,
    output reg [  SET_W-1:0] set_reg,
    output reg [  WAY_W-1:0] way_reg,
    output reg [        6:0] src_reg,
    output reg [        5:0] txn_reg,
    output reg               snp_op_reg,
    output reg [NCACHES-1:0] todo_reg,
    output reg               has_snp_reg,

    // Requests
    output                  rsp_want,
    output                  rsp_op,
    output     [       2:0] rsp_state,
    output                  gnt_want,
    output                  gnt_beat,
    output     [       2:0] gnt_state,
    output                  ar_want,
    output                  aw_want,
    output                  upd_want,
    output reg [NODE_W-1:0] upd_node,
    output reg              upd_clear,
    output reg              upd_remove,
    output                  done,

    // Matches of this cycle
    output rsp_hit,
    output dat_hit
);

  // ==========================================================================
  // Kinds
  // ==========================================================================
  localparam KIND_GRANT = 3'd0;
  localparam KIND_UPGRADE = 3'd1;
  localparam KIND_WB_KEEP = 3'd2;
  localparam KIND_WB_DROP = 3'd3;
  localparam KIND_BAD_GRANT = 3'd4;
  localparam KIND_BAD_UPGRADE = 3'd5;
  localparam KIND_BINV = 3'd6;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [2:0] kind_reg;
  reg [NCACHES-1:0] wait_reg;
  reg snp_open_reg;
  reg data_exp_reg;
  reg data_lock_reg;
  reg [NODE_W-1:0] data_src_reg;
  reg dirty_reg;
  reg [1:0] beats_reg;
  reg rd_need_reg;
  reg rd_nodata_reg;
  reg rd_issued_reg;
  reg [1:0] mem_beats_reg;
  reg rd_err_reg;
  reg [NODE_W-1:0] owner_reg;
  reg owner_upd_reg;
  reg [2:0] state_reg;
  reg [2:0] state_dirty_reg;
  reg retain_reg;
  reg [1:0] gnt_beats_reg;
  reg sent_reg;
  reg ack_reg;
  reg wb_inv_reg;
  reg wb_owned_reg;
  reg wr_issued_reg;
  reg wr_open_reg;
  reg own_pend_reg;
  reg own_remove_reg;
  reg req_pend_reg;
  reg req_clear_reg;
  reg req_remove_reg;
  reg upd_open_reg;

  // ==========================================================================
  // Kind decode
  // ==========================================================================
  wire is_grant = (kind_reg == KIND_GRANT) || (kind_reg == KIND_BAD_GRANT);
  wire is_upgrade = (kind_reg == KIND_UPGRADE) || (kind_reg == KIND_BAD_UPGRADE);
  wire is_wb = (kind_reg == KIND_WB_KEEP) || (kind_reg == KIND_WB_DROP);
  wire is_binv = (kind_reg == KIND_BINV);
  wire is_bad = (kind_reg == KIND_BAD_GRANT) || (kind_reg == KIND_BAD_UPGRADE);

  // ==========================================================================
  // Inbound matches
  // ==========================================================================
  wire rsp_id_hit = (rsp_in_txn == {1'b0, HID});
  wire dat_id_hit = (dat_in_txn == {1'b0, HID});
  wire rsp_line_hit = (rsp_in_line == line_reg);
  wire dat_line_hit = (dat_in_line == line_reg);
  wire [NODE_W-1:0] rsp_node = rsp_in_src[NODE_W-1:0];
  wire [NODE_W-1:0] dat_node = dat_in_src[NODE_W-1:0];
  wire rsp_awaited = |(wait_reg & rsp_src_onehot);
  wire dat_awaited = |(wait_reg & dat_src_onehot);
  wire dat_from_lock = (data_src_reg == dat_node) && (|dat_src_onehot);

  // SnpResp by snoop ID, only from a cache whose answer is awaited
  wire snp_resp_hit = rsp_in_valid && (rsp_in_op == `JL2_HN_SRSP_SNPRESP) && busy_reg &&
      rsp_id_hit && rsp_line_hit && rsp_awaited;

  // CompAck by line, from the requester with its ID, after the grant has left
  wire comp_ack_hit = rsp_in_valid && (rsp_in_op == `JL2_HN_SRSP_COMPACK) && busy_reg &&
      (is_grant || is_upgrade) && sent_reg && !ack_reg && rsp_line_hit &&
      (rsp_in_src == src_reg) && (rsp_in_txn == {2'b00, txn_reg});

  // Snoop data by snoop ID: before the SnpResp from any awaited cache while
  // no other cache has sent data, after it only when the SnpResp announced it
  wire snp_data_hit = dat_in_valid && (dat_in_kind == `JL2_HN_SDAT_SNP) && busy_reg &&
      dat_id_hit && dat_line_hit && !beats_reg[dat_in_beat] &&
      ((dat_awaited && (!data_lock_reg || dat_from_lock)) || (data_exp_reg && dat_from_lock));

  // Writeback data by line, from the requester with its ID, after the WbAck
  wire wb_data_hit = dat_in_valid && (dat_in_kind == `JL2_HN_SDAT_WB) && busy_reg && is_wb &&
      sent_reg && dat_line_hit && (dat_in_src == src_reg) && (dat_in_txn == {2'b00, txn_reg}) &&
      !beats_reg[dat_in_beat];

  assign rsp_hit = snp_resp_hit || comp_ack_hit;
  assign dat_hit = snp_data_hit || wb_data_hit;

  wire [1:0] beat_onehot = dat_in_beat ? 2'b10 : 2'b01;
  wire [1:0] beats_after = beats_reg | beat_onehot;
  wire owner_answer = snp_resp_hit && (rsp_node == owner_reg);
  wire wb_last = wb_data_hit && (beats_after == 2'b11);
  wire wb_inv_any = wb_inv_reg || (dat_in_state == `JL2_HN_ST_I);
  wire wb_owned_any = wb_owned_reg || (dat_in_state == `JL2_HN_ST_O);

  // ==========================================================================
  // Derived state
  // ==========================================================================
  wire snp_data_open = data_exp_reg && (beats_reg != 2'b11);
  wire rd_open = rd_issued_reg && (mem_beats_reg != 2'b11);
  wire line_from_snoop = data_exp_reg && (beats_reg == 2'b11);
  wire line_from_memory = !data_exp_reg && rd_issued_reg && (mem_beats_reg == 2'b11);
  wire grant_error = (kind_reg == KIND_BAD_GRANT) || (kind_reg == KIND_BAD_UPGRADE) ||
      (!data_exp_reg && rd_err_reg);
  wire [2:0] grant_state = grant_error ? `JL2_HN_ST_I : dirty_reg ? state_dirty_reg : state_reg;
  wire wr_ready = (kind_reg == KIND_WB_KEEP) ? ((beats_reg == 2'b11) && !wb_inv_reg) :
      is_binv ? line_from_snoop : 1'b0;
  wire upd_busy = own_pend_reg || req_pend_reg || upd_open_reg;

  // ==========================================================================
  // Requests
  // ==========================================================================
  assign rsp_want = busy_reg && !sent_reg && (is_wb || (is_upgrade && !snp_open_reg));
  assign rsp_op = is_wb ? `JL2_HN_MRSP_WBACK : `JL2_HN_MRSP_UPGGRANT;
  assign rsp_state = is_wb ? `JL2_HN_ST_I : grant_state;

  assign gnt_want = busy_reg && is_grant && !sent_reg &&
      ((kind_reg == KIND_BAD_GRANT) ||
       (!snp_open_reg && (line_from_snoop || line_from_memory)));
  assign gnt_beat = gnt_beats_reg[0];
  assign gnt_state = grant_state;

  assign ar_want = busy_reg && rd_need_reg && !rd_issued_reg;
  assign aw_want = busy_reg && wr_ready && !wr_issued_reg;
  assign upd_want = busy_reg && (own_pend_reg || req_pend_reg) && !upd_open_reg;

  always @(*) begin
    if (own_pend_reg) begin
      upd_node   = owner_reg;
      upd_clear  = 1'b1;
      upd_remove = own_remove_reg;
    end else begin
      upd_node   = src_reg[NODE_W-1:0];
      upd_clear  = req_clear_reg;
      upd_remove = req_remove_reg;
    end
  end

  // Every answer, beat, memory response and update pass is in
  wire inputs_done = !snp_open_reg && !snp_data_open && !rd_need_reg && !rd_open &&
      !(rd_nodata_reg && !data_exp_reg) &&
      !(wr_ready && !wr_issued_reg) && !wr_open_reg && !upd_busy;
  assign done = busy_reg && inputs_done &&
      ((is_grant || is_upgrade) ? ack_reg : is_wb ? (beats_reg == 2'b11) : 1'b1);

  // ==========================================================================
  // Next state
  // ==========================================================================
  wire [NCACHES-1:0] todo_next = load_valid ? load_snp_list : (todo_reg & ~snp_sent);
  wire [NCACHES-1:0] wait_next = load_valid ? {NCACHES{1'b0}} :
      ((wait_reg | snp_sent) & ~(snp_resp_hit ? rsp_src_onehot : {NCACHES{1'b0}}));

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= 1'b0;
      todo_reg     <= {NCACHES{1'b0}};
      wait_reg     <= {NCACHES{1'b0}};
      has_snp_reg  <= 1'b0;
      snp_open_reg <= 1'b0;
    end else begin
      if (load_valid) begin
        busy_reg <= 1'b1;
      end else if (free) begin
        busy_reg <= 1'b0;
      end
      todo_reg     <= todo_next;
      wait_reg     <= wait_next;
      has_snp_reg  <= |todo_next;
      snp_open_reg <= |(todo_next | wait_next);
    end
  end

  // Fields fixed for the life of the entry
  always @(posedge clk) begin
    if (load_valid) begin
      kind_reg        <= load_kind;
      line_reg        <= load_line;
      src_reg         <= load_src;
      txn_reg         <= load_txn;
      snp_op_reg      <= load_snp_op;
      owner_reg       <= load_owner;
      owner_upd_reg   <= load_owner_upd;
      state_reg       <= load_state;
      state_dirty_reg <= load_state_dirty;
      retain_reg      <= load_retain;
      way_valid_reg   <= load_way_valid;
      set_reg         <= load_set;
      way_reg         <= load_way;
    end
  end

  // Snoop answers and data
  always @(posedge clk) begin
    if (!rst_n) begin
      data_exp_reg  <= 1'b0;
      data_lock_reg <= 1'b0;
      dirty_reg     <= 1'b0;
      beats_reg     <= 2'b00;
    end else if (load_valid) begin
      data_exp_reg  <= 1'b0;
      data_lock_reg <= 1'b0;
      dirty_reg     <= 1'b0;
      beats_reg     <= 2'b00;
    end else begin
      if (snp_resp_hit && rsp_in_data && (!data_lock_reg || (data_src_reg == rsp_node))) begin
        data_exp_reg  <= 1'b1;
        data_lock_reg <= 1'b1;
        data_src_reg  <= rsp_node;
        dirty_reg     <= rsp_in_dirty;
      end
      if (snp_data_hit) begin
        data_lock_reg <= 1'b1;
        data_src_reg  <= dat_node;
      end
      if (snp_data_hit || wb_data_hit) begin
        beats_reg <= beats_after;
      end
    end
  end

  // Memory read
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_need_reg   <= 1'b0;
      rd_nodata_reg <= 1'b0;
      rd_issued_reg <= 1'b0;
      mem_beats_reg <= 2'b00;
      rd_err_reg    <= 1'b0;
    end else if (load_valid) begin
      rd_need_reg   <= load_mem_rd;
      rd_nodata_reg <= load_mem_rd_nodata;
      rd_issued_reg <= 1'b0;
      mem_beats_reg <= 2'b00;
      rd_err_reg    <= 1'b0;
    end else begin
      // A read that waits on the owner also starts once every answer is in
      // without data, in case the owner field names no snooped cache.
      if (rd_nodata_reg && ((owner_answer && !rsp_in_data) ||
                            (!snp_open_reg && !data_exp_reg))) begin
        rd_need_reg   <= 1'b1;
        rd_nodata_reg <= 1'b0;
      end
      if (ar_sent) begin
        rd_need_reg   <= 1'b0;
        rd_issued_reg <= 1'b1;
      end
      if (rd_beat_valid) begin
        mem_beats_reg <= mem_beats_reg | (rd_beat_last ? 2'b10 : 2'b01);
        if (rd_beat_err) begin
          rd_err_reg <= 1'b1;
        end
      end
    end
  end

  // Grant, WbAck and UpgradeGrant
  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_beats_reg <= 2'b00;
      sent_reg      <= 1'b0;
      ack_reg       <= 1'b0;
    end else if (load_valid) begin
      gnt_beats_reg <= 2'b00;
      sent_reg      <= 1'b0;
      ack_reg       <= 1'b0;
    end else begin
      if (gnt_sent) begin
        gnt_beats_reg <= gnt_beats_reg | (gnt_beat ? 2'b10 : 2'b01);
        if (gnt_beats_reg != 2'b00) begin
          sent_reg <= 1'b1;
        end
      end
      if (rsp_sent) begin
        sent_reg <= 1'b1;
      end
      if (comp_ack_hit) begin
        ack_reg <= 1'b1;
      end
    end
  end

  // Writeback data state and memory write
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_inv_reg    <= 1'b0;
      wb_owned_reg  <= 1'b0;
      wr_issued_reg <= 1'b0;
      wr_open_reg   <= 1'b0;
    end else if (load_valid) begin
      wb_inv_reg    <= 1'b0;
      wb_owned_reg  <= 1'b0;
      wr_issued_reg <= 1'b0;
      wr_open_reg   <= 1'b0;
    end else begin
      if (wb_data_hit) begin
        wb_inv_reg   <= wb_inv_any;
        wb_owned_reg <= wb_owned_any;
      end
      if (aw_sent) begin
        wr_issued_reg <= 1'b1;
        wr_open_reg   <= 1'b1;
      end else if (wr_resp_valid) begin
        wr_open_reg <= 1'b0;
      end
    end
  end

  // Update passes: the owner's first, then the requester's
  always @(posedge clk) begin
    if (!rst_n) begin
      own_pend_reg <= 1'b0;
      req_pend_reg <= 1'b0;
      upd_open_reg <= 1'b0;
    end else if (load_valid) begin
      own_pend_reg <= 1'b0;
      req_pend_reg <= 1'b0;
      upd_open_reg <= 1'b0;
    end else begin
      if (owner_answer && owner_upd_reg &&
          ((rsp_in_state == `JL2_HN_ST_S) || (rsp_in_state == `JL2_HN_ST_I))) begin
        own_pend_reg   <= 1'b1;
        own_remove_reg <= (rsp_in_state == `JL2_HN_ST_I);
      end
      if (rd_beat_valid && rd_beat_err && !rd_err_reg && !is_bad) begin
        req_pend_reg   <= 1'b1;
        req_clear_reg  <= (state_reg != `JL2_HN_ST_S);
        req_remove_reg <= 1'b1;
      end
      if (wb_last && retain_reg && (kind_reg == KIND_WB_KEEP) && wb_owned_any && !wb_inv_any) begin
        req_pend_reg   <= 1'b1;
        req_clear_reg  <= 1'b1;
        req_remove_reg <= 1'b0;
      end
      if (upd_sent) begin
        upd_open_reg <= 1'b1;
        if (own_pend_reg) begin
          own_pend_reg <= 1'b0;
        end else begin
          req_pend_reg <= 1'b0;
        end
      end
      if (upd_done) begin
        upd_open_reg <= 1'b0;
      end
    end
  end

endmodule
