// ============================================================================
// jl2_data_ctrl_chk.sv : data array write buffer assertions
// ============================================================================
module jl2_data_ctrl_chk #(
    parameter int SET_W = 9,
    parameter int WAY_W = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          1:0] wr_en,
    input logic                 wb_push_valid,
    input logic [    SET_W-1:0] wb_push_set,
    input logic [    WAY_W-1:0] wb_push_way,
    input logic                 wb_hold,
    input logic                 wb_kill_valid,
    input logic [    SET_W-1:0] wb_kill_set,
    input logic [    WAY_W-1:0] wb_kill_way,
    input logic [          7:0] wb_valid_reg,
    input logic [          7:0] push_match,
    input logic [          7:0] drained,
    input logic [          1:0] rd_en,
    input logic [    SET_W-1:0] rd_set,
    input logic [    WAY_W-1:0] rd_way,
    input logic [SET_W+WAY_W:0] wb_key_reg   [8],
    input logic [          3:0] drain_en
);

  localparam int WB_ENTRIES = 8;

  // Oldest entry age, to bound drain latency
  localparam int DRAIN_LIMIT = 64;
  int age[WB_ENTRIES];

  always_ff @(posedge clk) begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (!rst_n || !wb_valid_reg[e] || drained[e]) age[e] <= 0;
      else age[e] <= age[e] + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  // A push that neither coalesces nor finds a free entry would be lost.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_push_valid |-> (|push_match) || !(&wb_valid_reg) ||
      (wb_kill_valid && {wb_kill_set, wb_kill_way} == {wb_push_set, wb_push_way}));

  a_hold_level :
  assert property (@(posedge clk) disable iff (!rst_n) wb_hold == ($countones(~wb_valid_reg) <= 5));

  a_coalesce_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(push_match) <= 1);

  for (genvar g = 0; g < WB_ENTRIES; g++) begin : g_age
    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n) age[g] < DRAIN_LIMIT);
  end

  // --------------------------------------------------------------------------
  // Buffer reads of one cycle
  // --------------------------------------------------------------------------
  // A two-beat read that finds both beats in the buffer reads two entries in
  // the cycle, beside the bank drains.
  logic [1:0] beat_found;

  always_comb begin
    beat_found = 2'b00;
    for (int b = 0; b < 2; b++) begin
      for (int e = 0; e < WB_ENTRIES; e++) begin
        if (wb_valid_reg[e] && wb_key_reg[e] == {rd_set, rd_way, b[0]}) beat_found[b] = 1'b1;
      end
    end
  end

  wire both_beats_read = (rd_en == 2'b11) && (beat_found == 2'b11);

  // Review T2 count, printed at the end of the run
  int  both_beats_count = 0;

  always_ff @(posedge clk) begin
    if (rst_n && both_beats_read) both_beats_count <= both_beats_count + 1;
  end

  final begin
    $display("cover T2 write buffer both beats read same cycle: %0d", both_beats_count);
  end

  c_both_beats_drain :
  cover property (@(posedge clk) disable iff (!rst_n) both_beats_read && drain_en != '0);
  c_both_beats_merge :
  cover property (@(posedge clk) disable iff (!rst_n)
      both_beats_read && wb_push_valid && |(push_match & drained));

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) wb_hold);
  c_coalesce :
  cover property (@(posedge clk) disable iff (!rst_n) wb_push_valid && |push_match);
  c_install_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en != 2'b00 && wb_valid_reg != '0);

endmodule

bind jl2_data_ctrl jl2_data_ctrl_chk #(
    .SET_W(SET_W),
    .WAY_W(WAY_W)
) u_data_ctrl_chk (.*);
