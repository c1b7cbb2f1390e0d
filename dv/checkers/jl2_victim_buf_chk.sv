// ============================================================================
// jl2_victim_buf_chk.sv : handshake and invariant checks for jl2_victim_buf
// ============================================================================
`include "jl2_defs.vh"

module jl2_victim_buf_chk #(
    parameter int VICTIMS = 8,
    parameter int LINE_W  = 42,
    parameter int VIC_W   = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [VICTIMS-1:0] free_vec,
    input logic [VICTIMS-1:0] valid_vec,
    input logic [VICTIMS*LINE_W-1:0] line_flat,
    input logic [VICTIMS-1:0] data_vld_vec,
    input logic [3:0] busy_count,

    input logic alloc_valid,
    input logic [VIC_W-1:0] alloc_idx,
    input logic [1:0] alloc_kind,
    input logic [5:0] alloc_txn,
    input logic data_valid,
    input logic [VIC_W-1:0] data_idx,
    input logic free_valid,
    input logic [VIC_W-1:0] free_idx,
    input logic snp_valid,
    input logic [VIC_W-1:0] snp_idx,
    input logic snp_op,

    input logic req_valid,
    input logic [2:0] req_op,
    input logic [5:0] req_txn,
    input logic [LINE_W-1:0] req_line,
    input logic req_sent,
    input logic req_blocked,
    input logic dat_valid,
    input logic [5:0] dat_txn,
    input logic dat_beat,
    input logic dat_sent,
    input logic rsp_take,
    input logic [VIC_W-1:0] rsp_idx,
    input logic err_valid,
    input logic [3:0] err_type,

    input logic [511:0] data,
    input logic [511:0] snp_data,
    input logic [255:0] dat_data,
    input logic [VIC_W-1:0] dat_cand_reg,
    input logic copy_rd,
    input logic pull_rd,
    input logic pull_want,
    input logic [VIC_W-1:0] tile_rd_idx
);

  localparam logic [1:0] KIND_RESERVE = 2'd1;
  localparam logic [1:0] KIND_CLEANDATA = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Slot life seen from the ports
  // --------------------------------------------------------------------------
  logic [VICTIMS-1:0] reserved;
  logic [VICTIMS-1:0] acked;
  logic [VICTIMS-1:0] clean_owed;
  logic [5:0] clean_txn[VICTIMS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved   <= '0;
      acked      <= '0;
      clean_owed <= '0;
    end else begin
      for (int v = 0; v < VICTIMS; v++) begin
        if (dat_valid && dat_sent && dat_beat && (dat_txn == clean_txn[v])) clean_owed[v] <= 1'b0;
      end
      if (alloc_valid) begin
        reserved[alloc_idx]   <= (alloc_kind == KIND_RESERVE);
        acked[alloc_idx]      <= 1'b0;
        clean_owed[alloc_idx] <= (alloc_kind == KIND_CLEANDATA);
        clean_txn[alloc_idx]  <= alloc_txn;
      end
      if (rsp_take) acked[rsp_idx] <= 1'b1;
    end
  end

  // No request for a line whose CLEAN Writeback still owes data
  for (genvar v = 0; v < VICTIMS; v++) begin : g_clean_order
    a_clean_first :
    assert property (!(req_valid && clean_owed[v] && (req_line == line_flat[v*LINE_W+:LINE_W])));
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_alloc_slot :
  assert property (alloc_valid |-> free_vec[alloc_idx] ||
                   ((alloc_kind == KIND_CLEANDATA) && reserved[alloc_idx]));
  a_data_busy :
  assert property (data_valid |-> !free_vec[data_idx]);
  a_snoop_ready :
  assert property (snp_valid |-> valid_vec[snp_idx] && data_vld_vec[snp_idx]);
  a_req_sent :
  assert property ((req_sent || req_blocked) |-> req_valid);
  a_dat_sent :
  assert property (dat_sent |-> dat_valid);
  a_free_pulse :
  assert property (free_valid |-> free_vec[free_idx]);

  // A request stays offered unless a SnpInv takes its line first
  a_req_hold :
  assert property (req_valid && !req_sent && !req_blocked &&
                   !(snp_valid && (snp_op == `JL2_SNP_INV)) |=>
                   req_valid && $stable(
      req_txn
  ) && $stable(
      req_line
  ));

  // Beat 1 follows beat 0 of the same message
  a_beat_pair :
  assert property (dat_valid && dat_sent && !dat_beat |=> dat_valid && dat_beat && $stable(
      dat_txn
  ));

  // Data leaves only after WbAck, or for a clean-data slot
  a_data_after_ack :
  assert property (dat_valid |-> acked[dat_txn[VIC_W-1:0]] || !dat_txn[`JL2_TXN_VICTIM_BIT]);

  // Only Writeback and EvictClean leave the victim buffer
  a_req_op :
  assert property (req_valid |-> (req_op == `JL2_REQ_WB) || (req_op == `JL2_REQ_EVC));

  // --------------------------------------------------------------------------
  // Line data tiles
  // --------------------------------------------------------------------------
  // Lines as written, kept here to check both readers of the tiles
  logic [511:0] line_data[VICTIMS];
  logic [VIC_W-1:0] copy_idx_d1;
  logic [VIC_W-1:0] copy_idx_d2;
  logic copy_d1;
  logic copy_d2;
  logic data_valid_d1;
  longint cover_copy_pull = 0;
  longint cover_write_pair = 0;

  always_ff @(posedge clk) begin
    if (data_valid) line_data[data_idx] <= data;
    if (!rst_n) begin
      copy_d1 <= 1'b0;
      copy_d2 <= 1'b0;
    end else begin
      copy_d1 <= copy_rd;
      copy_d2 <= copy_d1;
    end
    copy_idx_d1 <= snp_idx;
    copy_idx_d2 <= copy_idx_d1;
  end

  // A row is read only after its line was written, and never in its write cycle
  a_read_written :
  assert property ((copy_rd || pull_rd) |-> data_vld_vec[tile_rd_idx] &&
                   !(data_valid && (data_idx == tile_rd_idx)));

  // The copy owns the port in the cycle its snoop is applied
  a_copy_port :
  assert property (copy_rd |-> !pull_rd && (tile_rd_idx == snp_idx));

  // The copy is on snp_data two cycles after the snoop
  a_copy_line :
  assert property (copy_d2 |-> snp_data == line_data[copy_idx_d2]);

  // Writeback beats come from the candidate's line
  a_pull_line :
  assert property (dat_valid |-> dat_data == (dat_beat ? line_data[dat_cand_reg][511:256] :
                                                         line_data[dat_cand_reg][255:0]));

  // A pull that lost the port is asked again
  a_pull_retry :
  assert property (pull_want && copy_rd |=> pull_want || dat_valid);

  // Design review T3 cases met
  always @(posedge clk) begin
    data_valid_d1 <= rst_n && data_valid;
    if (rst_n && copy_rd && pull_want) cover_copy_pull <= cover_copy_pull + 1;
    if (rst_n && data_valid && data_valid_d1) cover_write_pair <= cover_write_pair + 1;
  end

  final begin
    $display("cover T3 victim copy and pull same cycle: %0d", cover_copy_pull);
    $display("cover T3 victim writes consecutive cycles: %0d", cover_write_pair);
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  a_visible_busy :
  assert property ((valid_vec & free_vec) == '0);
  a_busy_count :
  assert property (busy_count == 4'($countones(~free_vec)));
  a_err_type :
  assert property (err_valid |-> err_type == `JL2_ERR_RSP_NOMATCH);

  for (genvar i = 0; i < VICTIMS; i++) begin : g_pair_i
    for (genvar j = i + 1; j < VICTIMS; j++) begin : g_pair_j
      a_one_line :
      assert property (!(valid_vec[i] && valid_vec[j] &&
                         (line_flat[i*LINE_W+:LINE_W] == line_flat[j*LINE_W+:LINE_W])));
    end
  end

endmodule

bind jl2_victim_buf jl2_victim_buf_chk #(
    .VICTIMS(VICTIMS),
    .LINE_W (LINE_W),
    .VIC_W  (VIC_W)
) u_jl2_victim_buf_chk (.*);
