// ============================================================================
// jl2_plru_walk_fv.sv : PLRU array and its mutant copy, same victims
// ============================================================================
module jl2_plru_walk_fv #(
    parameter SETS  = 4,
    parameter WAYS  = 4,
    parameter SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    parameter WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input             clk,
    input             rst_n,
    input             rd_en,
    input [SET_W-1:0] rd_set,
    input [ WAYS-1:0] eligible,
    input [ WAYS-1:0] invalid,
    input             touch_req,
    input [WAY_W-1:0] touch_way
);

  // No op reaches P1 until the reset walk of the unchanged copy has ended
  localparam QUIET = SETS + 2;
  localparam COUNT_W = $clog2(QUIET + 1);

  // --------------------------------------------------------------------------
  // Pipeline and install record
  // --------------------------------------------------------------------------
  reg                  first_reg = 1'b1;
  reg  [  COUNT_W-1:0] since_reset_reg;
  reg                  p2_valid_reg;
  reg  [    SET_W-1:0] p2_set_reg;
  reg  [SETS*WAYS-1:0] installed_reg;

  wire                 touch_en = p2_valid_reg && touch_req;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) begin
      since_reset_reg <= {COUNT_W{1'b0}};
      p2_valid_reg    <= 1'b0;
      installed_reg   <= {(SETS * WAYS) {1'b0}};
    end else begin
      if (since_reset_reg != QUIET[COUNT_W-1:0]) since_reset_reg <= since_reset_reg + 1'b1;
      p2_valid_reg <= rd_en;
      if (touch_en) installed_reg[p2_set_reg*WAYS+touch_way] <= 1'b1;
    end
    p2_set_reg <= rd_set;
  end

  // --------------------------------------------------------------------------
  // Both copies
  // --------------------------------------------------------------------------
  wire             gold_found;
  wire             gold_invalid;
  wire [WAY_W-1:0] gold_way;
  wire             gate_found;
  wire             gate_invalid;
  wire [WAY_W-1:0] gate_way;

  jl2_plru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_en         (rd_en),
      .rd_set        (rd_set),
      .cur_set       (p2_set_reg),
      .eligible      (eligible),
      .invalid       (invalid),
      .victim_found  (gold_found),
      .victim_invalid(gold_invalid),
      .victim_way    (gold_way),
      .touch_en      (touch_en),
      .touch_way     (touch_way)
  );

  jl2_plru_gate #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_en         (rd_en),
      .rd_set        (rd_set),
      .cur_set       (p2_set_reg),
      .eligible      (eligible),
      .invalid       (invalid),
      .victim_found  (gate_found),
      .victim_invalid(gate_invalid),
      .victim_way    (gate_way),
      .touch_en      (touch_en),
      .touch_way     (touch_way)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // A way that holds a line has been installed since reset, and every
  // install touches its way. The control job drops this rule and must fail.
  integer way;

  always @(*) begin
    if (first_reg) assume (!rst_n);
    if (since_reset_reg != QUIET[COUNT_W-1:0]) assume (!rd_en);
`ifndef FV_FREE_WAYS
    if (p2_valid_reg) begin
      for (way = 0; way < WAYS; way = way + 1) begin
        if (eligible[way] && !invalid[way]) assume (installed_reg[p2_set_reg*WAYS+way]);
      end
    end
`endif
  end

  // --------------------------------------------------------------------------
  // Same victim
  // --------------------------------------------------------------------------
  // The way is read only when some way is eligible
  always @(*) begin
    if (!first_reg && rst_n && p2_valid_reg) begin
      assert (gold_found == gate_found);
      assert (gold_invalid == gate_invalid);
      if (gold_found) assert (gold_way == gate_way);
    end
  end

endmodule
