// ============================================================================
// jl2_hn_tracker_snp.v : two-stage snoop pick, one snoop per cycle
// ============================================================================

module jl2_hn_tracker_snp #(
    parameter NCACHES = 64,
    parameter ENTRIES = 40,
    parameter NODE_W  = 6,
    parameter EW      = 6
) (
    input clk,
    input rst_n,

    input [ENTRIES*NCACHES-1:0] todo_flat,
    input [        ENTRIES-1:0] has_snp,

    output                   snp_valid,
    input                    snp_ready,
    output     [     EW-1:0] snp_entry,
    output reg [ NODE_W-1:0] snp_node,
    output     [NCACHES-1:0] snp_sent
);

  // ==========================================================================
  // Stage 2: first cache in the held entry's list
  // ==========================================================================
  reg                sel_valid_reg;
  reg  [     EW-1:0] sel_idx_reg;
  reg  [NCACHES-1:0] first;
  wire [NCACHES-1:0] cur_todo = todo_flat[sel_idx_reg*NCACHES+:NCACHES];

  // Lowest cache left, found by a parallel prefix of log2(NCACHES) levels
  function [NCACHES-1:0] any_below;
    input [NCACHES-1:0] vector;
    integer step;
    begin
      any_below = vector << 1;
      for (step = 1; step < NCACHES; step = step * 2) begin
        any_below = any_below | (any_below << step);
      end
    end
  endfunction

  always @(*) begin : p_first
    integer i;
    first    = cur_todo & ~any_below(cur_todo);
    snp_node = {NODE_W{1'b0}};
    for (i = 0; i < NCACHES; i = i + 1) begin
      if (first[i]) begin
        snp_node = snp_node | i[NODE_W-1:0];
      end
    end
  end

  wire transfer = snp_valid && snp_ready;
  wire last = ((cur_todo & ~first) == {NCACHES{1'b0}});

  assign snp_valid = sel_valid_reg && (|cur_todo);
  assign snp_entry = sel_idx_reg;
  assign snp_sent  = transfer ? first : {NCACHES{1'b0}};

  // ==========================================================================
  // Stage 1: round robin over entries with snoops to send
  // ==========================================================================
  // The held entry is left out of the pick, because its own flag still shows
  // the snoop that leaves this cycle.
  reg [ENTRIES-1:0] sel_mask;
  always @(*) begin : p_mask
    integer i;
    sel_mask = {ENTRIES{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (sel_valid_reg && (sel_idx_reg == i[EW-1:0])) begin
        sel_mask[i] = 1'b1;
      end
    end
  end

  wire               reload = !sel_valid_reg || !(|cur_todo) || (transfer && last);
  wire               pick_valid;
  wire [ENTRIES-1:0] pick_onehot;
  wire [     EW-1:0] pick_idx;

  jl2_hn_tracker_rr #(
      .N (ENTRIES),
      .IW(EW)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (has_snp & ~sel_mask),
      .advance    (reload),
      .pick_valid (pick_valid),
      .pick_onehot(pick_onehot),
      .pick_idx   (pick_idx)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg <= 1'b0;
      sel_idx_reg   <= {EW{1'b0}};
    end else if (reload) begin
      sel_valid_reg <= pick_valid;
      sel_idx_reg   <= pick_idx;
    end
  end

  wire unused_pick = ^pick_onehot;

endmodule
