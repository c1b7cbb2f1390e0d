// ============================================================================
// jl2_data_ctrl.v : data banks and coalescing write buffer
// ============================================================================
`include "jl2_defs.vh"

module jl2_data_ctrl #(
    parameter CAPACITY = 262144,
    parameter WAYS     = 8,
    parameter SETS     = CAPACITY / (64 * WAYS),
    parameter SET_W    = (SETS > 1) ? $clog2(SETS) : 1,
    parameter WAY_W    = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input clk,
    input rst_n,

    // P3 read, data at P4
    input  [                      1:0] rd_en,
    input  [                SET_W-1:0] rd_set,
    input  [                WAY_W-1:0] rd_way,
    input  [`JL2_DATA_BANKS*SET_W-1:0] rd_bank_set,
    input  [`JL2_DATA_BANKS*WAY_W-1:0] rd_bank_way,
    output [       `JL2_BEAT_BITS-1:0] rd_data0,
    output [       `JL2_BEAT_BITS-1:0] rd_data1,

    // P3 install write
    input [               1:0] wr_en,
    input [         SET_W-1:0] wr_set,
    input [         WAY_W-1:0] wr_way,
    input [`JL2_LINE_BITS-1:0] wr_data,

    // Write buffer
    input                       wb_push_valid,
    input  [         SET_W-1:0] wb_push_set,
    input  [         WAY_W-1:0] wb_push_way,
    input                       wb_push_beat,
    input  [`JL2_BEAT_BITS-1:0] wb_push_data,
    output                      wb_hold,
    input                       wb_kill_valid,
    input  [         SET_W-1:0] wb_kill_set,
    input  [         WAY_W-1:0] wb_kill_way
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam DROW_W = (SET_W > 1) ? (SET_W - 1 + WAY_W) : WAY_W;
  localparam BANK_ROWS = (SETS / 2) * WAYS;
  localparam BANKS = `JL2_DATA_BANKS;
  localparam BEAT_W = `JL2_BEAT_BITS;
  localparam KEY_W = SET_W + WAY_W + 1;
  localparam WB_ENTRIES = 8;
  localparam WB_HOLD_FREE = 5;
  localparam COUNT_W = 4;

  // ==========================================================================
  // Write buffer
  // ==========================================================================
  reg  [WB_ENTRIES-1:0] wb_valid_reg;
  reg  [WB_ENTRIES-1:0] wb_valid_next;
  reg  [     KEY_W-1:0] wb_key_reg                                          [0:WB_ENTRIES-1];
  reg  [    BEAT_W-1:0] wb_data_reg                                         [0:WB_ENTRIES-1];
  reg                   wb_hold_reg;

  wire [     KEY_W-1:0] push_key = {wb_push_set, wb_push_way, wb_push_beat};
  wire [     KEY_W-2:0] kill_line = {wb_kill_set, wb_kill_way};

  reg  [WB_ENTRIES-1:0] push_match;
  reg  [WB_ENTRIES-1:0] kill_match;
  reg  [WB_ENTRIES-1:0] alloc_onehot;
  reg  [WB_ENTRIES-1:0] push_write;
  reg  [WB_ENTRIES-1:0] drained;
  reg                   free_found;
  reg  [   COUNT_W-1:0] free_count_next;

  // Match, kill and allocate
  always @(*) begin : match
    integer entry;
    free_found = 1'b0;
    for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
      push_match[entry] = wb_valid_reg[entry] & (wb_key_reg[entry] == push_key);
      kill_match[entry] = wb_kill_valid & wb_valid_reg[entry] &
          (wb_key_reg[entry][KEY_W-1:1] == kill_line);
      alloc_onehot[entry] = ~wb_valid_reg[entry] & ~free_found;
      if (~wb_valid_reg[entry]) begin
        free_found = 1'b1;
      end
    end
  end

  // A push to a line killed in the same cycle is dropped, because the kill
  // comes from a younger op that already took the data by forwarding.
  wire push_killed = wb_kill_valid & (push_key[KEY_W-1:1] == kill_line);

  always @(*) begin : push_select
    integer entry;
    for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
      push_write[entry] = wb_push_valid & ~push_killed &
          ((|push_match) ? push_match[entry] : alloc_onehot[entry]);
    end
  end

  // Key layout {set, way, beat}, bank = {set[0], beat}, row = {set >> 1, way}
  wire [DROW_W-1:0] entry_row [0:WB_ENTRIES-1];
  wire [       1:0] entry_bank[0:WB_ENTRIES-1];

  genvar key_index;
  generate
    for (key_index = 0; key_index < WB_ENTRIES; key_index = key_index + 1) begin : g_key
      wire [SET_W-1:0] key_set = wb_key_reg[key_index][KEY_W-1:WAY_W+1];
      wire [WAY_W-1:0] key_way = wb_key_reg[key_index][WAY_W:1];

      assign entry_bank[key_index] = {key_set[0], wb_key_reg[key_index][0]};
      if (SET_W > 1) begin : g_row
        assign entry_row[key_index] = {key_set[SET_W-1:1], key_way};
      end else begin : g_way_row
        assign entry_row[key_index] = key_way;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Drain selection, one entry per bank without an install write
  // --------------------------------------------------------------------------
  reg [     BANKS-1:0] install_bank;
  reg [     BANKS-1:0] drain_en;
  reg [WB_ENTRIES-1:0] drain_pick      [     0:BANKS-1];
  reg [    DROW_W-1:0] drain_row       [     0:BANKS-1];
  reg [    BEAT_W-1:0] drain_data      [     0:BANKS-1];

  // Each bank drains its oldest entry, so a stream of pushes to one bank
  // cannot starve an earlier entry.
  reg [WB_ENTRIES-1:0] older_reg       [0:WB_ENTRIES-1];
  reg [WB_ENTRIES-1:0] bank_candidates;

  always @(*) begin : drain_select
    integer entry;
    integer bank;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      install_bank[bank] = wr_en[bank%2] & (wr_set[0] == bank[1]);
      for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
        bank_candidates[entry] = wb_valid_reg[entry] & (entry_bank[entry] == bank[1:0]);
      end
      drain_pick[bank] = {WB_ENTRIES{1'b0}};
      drain_row[bank]  = {DROW_W{1'b0}};
      drain_data[bank] = {BEAT_W{1'b0}};
      for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
        if (bank_candidates[entry] && ((older_reg[entry] & bank_candidates) == {WB_ENTRIES{1'b0}})) begin
          drain_pick[bank][entry] = 1'b1;
          drain_row[bank]         = drain_row[bank] | entry_row[entry];
          drain_data[bank]        = drain_data[bank] | wb_data_reg[entry];
        end
      end
      drain_en[bank] = (|drain_pick[bank]) & ~install_bank[bank];
    end
  end

  always @(*) begin : drain_merge
    integer bank;
    drained = {WB_ENTRIES{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (drain_en[bank]) begin
        drained = drained | drain_pick[bank];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry update
  // --------------------------------------------------------------------------
  // A push onto an entry that drains in the same cycle keeps the entry, so
  // the bank gets the old beat now and the new one on a later drain.
  always @(*) begin : entry_update
    integer entry;
    free_count_next = {COUNT_W{1'b0}};
    for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
      wb_valid_next[entry] = push_write[entry] |
          (wb_valid_reg[entry] & ~drained[entry] & ~kill_match[entry]);
      free_count_next = free_count_next + {{(COUNT_W - 1) {1'b0}}, ~wb_valid_next[entry]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= {WB_ENTRIES{1'b0}};
      wb_hold_reg  <= 1'b0;
    end else begin
      wb_valid_reg <= wb_valid_next;
      wb_hold_reg  <= (free_count_next <= WB_HOLD_FREE);
    end
  end

  always @(posedge clk) begin : entry_write
    integer entry;
    for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
      if (push_write[entry]) begin
        wb_key_reg[entry]  <= push_key;
        wb_data_reg[entry] <= wb_push_data;
      end
    end
  end

  // Age order: a new entry is younger than every entry that stays
  always @(posedge clk) begin : age_update
    integer entry;
    integer other;
    if (!rst_n) begin
      for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
        older_reg[entry] <= {WB_ENTRIES{1'b0}};
      end
    end else if (|(push_write & ~push_match)) begin
      for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
        if (push_write[entry] && !push_match[entry]) begin
          older_reg[entry] <= wb_valid_reg & ~drained & ~kill_match;
        end else begin
          for (other = 0; other < WB_ENTRIES; other = other + 1) begin
            if (push_write[other] && !push_match[other]) begin
              older_reg[entry][other] <= 1'b0;
            end
          end
        end
      end
    end
  end

  assign wb_hold = wb_hold_reg;

  // ==========================================================================
  // Read forwarding from the write buffer
  // ==========================================================================
  reg [       1:0] fwd_hit_next;
  reg [       1:0] fwd_hit_reg;
  reg [BEAT_W-1:0] fwd_data_next [0:1];
  reg [BEAT_W-1:0] fwd_data_reg  [0:1];
  reg [ KEY_W-1:0] rd_key;
  reg              rd_parity_reg;

  // The same-cycle push is the newest copy of its beat.
  always @(*) begin : forward
    integer entry;
    integer beat;
    for (beat = 0; beat < 2; beat = beat + 1) begin
      rd_key              = {rd_set, rd_way, beat[0]};
      fwd_hit_next[beat]  = 1'b0;
      fwd_data_next[beat] = {BEAT_W{1'b0}};
      for (entry = 0; entry < WB_ENTRIES; entry = entry + 1) begin
        if (wb_valid_reg[entry] && (wb_key_reg[entry] == rd_key)) begin
          fwd_hit_next[beat]  = 1'b1;
          fwd_data_next[beat] = wb_data_reg[entry];
        end
      end
      if (wb_push_valid && (push_key == rd_key)) begin
        fwd_hit_next[beat]  = 1'b1;
        fwd_data_next[beat] = wb_push_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_hit_reg <= 2'b00;
    end else begin
      fwd_hit_reg <= fwd_hit_next & rd_en;
    end
  end

  always @(posedge clk) begin : forward_write
    integer beat;
    for (beat = 0; beat < 2; beat = beat + 1) begin
      if (rd_en[beat]) begin
        fwd_data_reg[beat] <= fwd_data_next[beat];
      end
    end
    if (|rd_en) begin
      rd_parity_reg <= rd_set[0];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [DROW_W-1:0] wr_row;

  generate
    if (SET_W > 1) begin : g_set_row
      assign wr_row = {wr_set[SET_W-1:1], wr_way};
    end else begin : g_way_row
      assign wr_row = wr_way;
    end
  endgenerate
  wire [BEAT_W-1:0] bank_rd_data[0:BANKS-1];

  genvar bank_index;
  generate
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin : g_bank
      localparam BANK_BEAT = bank_index % 2;
      localparam BANK_PARITY = bank_index / 2;

      wire bank_rd_en = rd_en[BANK_BEAT] & (rd_set[0] == BANK_PARITY[0]);
      /* verilator lint_off UNUSEDSIGNAL */  // set bit 0 picks the bank and comes from rd_set
      wire [SET_W-1:0] bank_rd_set = rd_bank_set[bank_index*SET_W+:SET_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WAY_W-1:0] bank_rd_way = rd_bank_way[bank_index*WAY_W+:WAY_W];
      wire [DROW_W-1:0] bank_rd_row;

      // The bank takes its read row from its own address copy
      if (SET_W > 1) begin : g_set_row
        assign bank_rd_row = {bank_rd_set[SET_W-1:1], bank_rd_way};
      end else begin : g_way_row
        assign bank_rd_row = bank_rd_way;
      end

      wire bank_wr_en = install_bank[bank_index] | drain_en[bank_index];
      wire [DROW_W-1:0] bank_wr_row = install_bank[bank_index] ? wr_row : drain_row[bank_index];
      wire [BEAT_W-1:0] bank_wr_data = install_bank[bank_index] ?
          wr_data[BANK_BEAT*BEAT_W+:BEAT_W] : drain_data[bank_index];

      jl2_sram_1r1w #(
          .DEPTH(BANK_ROWS),
          .WIDTH(BEAT_W)
      ) u_bank (
          .clk    (clk),
          .rd_en  (bank_rd_en),
          .rd_addr(bank_rd_row),
          .rd_data(bank_rd_data[bank_index]),
          .wr_en  (bank_wr_en),
          .wr_addr(bank_wr_row),
          .wr_data(bank_wr_data)
      );
    end
  endgenerate

  // P4 select
  wire [BEAT_W-1:0] bank_beat0 = rd_parity_reg ? bank_rd_data[2] : bank_rd_data[0];
  wire [BEAT_W-1:0] bank_beat1 = rd_parity_reg ? bank_rd_data[3] : bank_rd_data[1];

  assign rd_data0 = fwd_hit_reg[0] ? fwd_data_reg[0] : bank_beat0;
  assign rd_data1 = fwd_hit_reg[1] ? fwd_data_reg[1] : bank_beat1;

endmodule
