// ============================================================================
// jl2_plru.v : tree pseudo-LRU array and victim choice
// ============================================================================
`include "jl2_defs.vh"

module jl2_plru #(
    parameter SETS  = 512,
    parameter WAYS  = 8,
    // Derived widths, never overridden
    parameter SET_W = (SETS > 1) ? $clog2(SETS) : 1,
    parameter WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input clk,
    input rst_n,

    // P1 read
    input             rd_en,
    input [SET_W-1:0] rd_set,

    // P2 choice and update
    input  [SET_W-1:0] cur_set,
    input  [ WAYS-1:0] eligible,
    input  [ WAYS-1:0] invalid,
    output             victim_found,
    output             victim_invalid,
    output [WAY_W-1:0] victim_way,
    input              touch_en,
    input  [WAY_W-1:0] touch_way
);

  localparam NODES = (WAYS > 1) ? WAYS - 1 : 1;
  localparam LEVELS = WAY_W;

  // --------------------------------------------------------------------------
  // Clearing walk
  // --------------------------------------------------------------------------
  reg  [SET_W-1:0] walk_set_reg;
  reg              walk_done_reg;
  wire             walk_last = (walk_set_reg == SETS[SET_W-1:0] - 1'b1) || (SETS == 1);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_set_reg  <= {SET_W{1'b0}};
      walk_done_reg <= 1'b0;
    end else if (!walk_done_reg) begin
      walk_set_reg  <= walk_set_reg + 1'b1;
      walk_done_reg <= walk_last;
    end
  end

  // --------------------------------------------------------------------------
  // Array and forwarding
  // --------------------------------------------------------------------------
  reg              wr_en_reg;
  reg  [SET_W-1:0] wr_set_reg;
  reg  [NODES-1:0] wr_bits_reg;
  reg              last_wr_en_reg;
  reg  [SET_W-1:0] last_wr_set_reg;
  reg  [NODES-1:0] last_wr_bits_reg;
  wire [NODES-1:0] ram_bits;
  wire             ram_wr_en = wr_en_reg | ~walk_done_reg;
  wire [SET_W-1:0] ram_wr_set = walk_done_reg ? wr_set_reg : walk_set_reg;
  wire [NODES-1:0] ram_wr_bits = walk_done_reg ? wr_bits_reg : {NODES{1'b0}};

  jl2_sram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(NODES)
  ) u_array (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_set),
      .rd_data(ram_bits),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_set),
      .wr_data(ram_wr_bits)
  );

  // The array returns the old bits on a same-cycle write, so the write made
  // during the read cycle and the write of the current cycle are forwarded.
  wire [NODES-1:0] bits = (wr_en_reg && wr_set_reg == cur_set) ? wr_bits_reg :
      (last_wr_en_reg && last_wr_set_reg == cur_set) ? last_wr_bits_reg : ram_bits;

  // --------------------------------------------------------------------------
  // Victim walk
  // --------------------------------------------------------------------------
  reg [WAY_W-1:0] walk_way;
  reg [WAY_W-1:0] invalid_way;
  reg invalid_found;
  reg any_left;
  reg any_right;
  reg go_right;
  integer level;
  integer way;
  /* verilator lint_off UNUSEDSIGNAL */  // index arithmetic, low bits used
  integer walk_pos;
  integer node;
  integer span;
  integer touch_pos;
  integer touch_node;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    invalid_found = 1'b0;
    invalid_way   = {WAY_W{1'b0}};
    for (way = WAYS - 1; way >= 0; way = way - 1) begin
      if (eligible[way] && invalid[way]) begin
        invalid_found = 1'b1;
        invalid_way   = way[WAY_W-1:0];
      end
    end

    walk_pos = 0;
    for (level = 0; level < LEVELS; level = level + 1) begin
      node = (1 << level) - 1 + (walk_pos >> (LEVELS - level));
      span = WAYS >> (level + 1);
      any_left = 1'b0;
      any_right = 1'b0;
      for (way = 0; way < WAYS; way = way + 1) begin
        if ((way >> (LEVELS - level)) == (walk_pos >> (LEVELS - level))) begin
          if (((way >> (LEVELS - level - 1)) & 1) == 0) begin
            any_left = any_left | eligible[way];
          end else begin
            any_right = any_right | eligible[way];
          end
        end
      end
      go_right = (WAYS > 1) ? bits[node] : 1'b0;
      if (go_right && !any_right) begin
        go_right = 1'b0;
      end else if (!go_right && !any_left) begin
        go_right = 1'b1;
      end
      if (go_right) begin
        walk_pos = walk_pos + span;
      end
    end
    walk_way = walk_pos[WAY_W-1:0];
  end

  assign victim_found = |eligible;
  assign victim_invalid = invalid_found;
  assign victim_way = invalid_found ? invalid_way : walk_way;

  // --------------------------------------------------------------------------
  // Touch
  // --------------------------------------------------------------------------
  // Each node on the path points away from the touched way.
  reg [NODES-1:0] touched_bits;
  integer touch_level;

  always @(*) begin
    touched_bits = bits;
    touch_pos = 0;
    touch_pos[WAY_W-1:0] = touch_way;
    for (touch_level = 0; touch_level < LEVELS; touch_level = touch_level + 1) begin
      touch_node = (1 << touch_level) - 1 + (touch_pos >> (LEVELS - touch_level));
      touched_bits[touch_node] = ~touch_way[LEVELS-1-touch_level];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg      <= 1'b0;
      last_wr_en_reg <= 1'b0;
    end else begin
      wr_en_reg      <= touch_en;
      last_wr_en_reg <= wr_en_reg;
    end
  end

  always @(posedge clk) begin
    wr_set_reg       <= cur_set;
    wr_bits_reg      <= touched_bits;
    last_wr_set_reg  <= wr_set_reg;
    last_wr_bits_reg <= wr_bits_reg;
  end

endmodule
