// ============================================================================
// jl2_hn_data_buf_chk.sv : line buffer assertions and shadow copy
// ============================================================================
`include "jl2_hn_defs.vh"

module jl2_hn_data_buf_chk #(
    parameter int ENTRIES = 40,
    parameter int EW      = 6
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_wr_valid,
    input logic [               EW-1:0] in_wr_entry,
    input logic                         in_wr_beat,
    input logic [`JL2_HN_BEAT_BITS-1:0] in_wr_data,
    input logic                         mem_wr_valid,
    input logic                         mem_wr_ready,
    input logic [               EW-1:0] mem_wr_entry,
    input logic                         mem_wr_beat,
    input logic [`JL2_HN_BEAT_BITS-1:0] mem_wr_data,
    input logic                         gnt_rd_valid,
    input logic [               EW-1:0] gnt_rd_entry,
    input logic                         gnt_rd_beat,
    input logic [`JL2_HN_BEAT_BITS-1:0] gnt_rd_data,
    input logic                         w_rd_valid,
    input logic                         w_rd_ready,
    input logic [               EW-1:0] w_rd_entry,
    input logic                         w_rd_beat,
    input logic [`JL2_HN_BEAT_BITS-1:0] w_rd_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  a_in_entry :
  assert property (in_wr_valid |-> int'(in_wr_entry) < ENTRIES);
  a_mem_entry :
  assert property (mem_wr_valid |-> int'(mem_wr_entry) < ENTRIES);
  a_gnt_entry :
  assert property (gnt_rd_valid |-> int'(gnt_rd_entry) < ENTRIES);
  a_w_entry :
  assert property (w_rd_valid |-> int'(w_rd_entry) < ENTRIES);

  // Memory beats wait only for a mesh beat of the same bank
  a_mem_hold_cause :
  assert property (!mem_wr_ready |-> in_wr_valid && in_wr_entry[1:0] == mem_wr_entry[1:0]);
  a_w_hold_cause :
  assert property (w_rd_valid && !w_rd_ready |-> gnt_rd_valid &&
                   gnt_rd_entry[1:0] == w_rd_entry[1:0]);

  // Two writers or two readers never share a bank in one cycle
  a_write_banks :
  assert property (in_wr_valid && mem_wr_valid && mem_wr_ready |->
                   in_wr_entry[1:0] != mem_wr_entry[1:0]);
  a_read_banks :
  assert property (gnt_rd_valid && w_rd_valid && w_rd_ready |->
                   gnt_rd_entry[1:0] != w_rd_entry[1:0]);

  // --------------------------------------------------------------------------
  // Shadow copy: every read returns the last beat written to its row
  // --------------------------------------------------------------------------
  logic [`JL2_HN_BEAT_BITS-1:0] shadow  [2*ENTRIES];
  logic                         written [2*ENTRIES];
  logic [`JL2_HN_BEAT_BITS-1:0] gnt_exp;
  logic [`JL2_HN_BEAT_BITS-1:0] w_exp;
  logic                         gnt_chk;
  logic                         w_chk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 2 * ENTRIES; i++) written[i] <= 1'b0;
      gnt_chk <= 1'b0;
      w_chk   <= 1'b0;
    end else begin
      gnt_chk <= gnt_rd_valid && written[2*int'(gnt_rd_entry)+int'(gnt_rd_beat)];
      gnt_exp <= shadow[2*int'(gnt_rd_entry)+int'(gnt_rd_beat)];
      w_chk   <= w_rd_valid && w_rd_ready && written[2*int'(w_rd_entry)+int'(w_rd_beat)];
      w_exp   <= shadow[2*int'(w_rd_entry)+int'(w_rd_beat)];
      if (in_wr_valid) begin
        shadow[2*int'(in_wr_entry)+int'(in_wr_beat)]  <= in_wr_data;
        written[2*int'(in_wr_entry)+int'(in_wr_beat)] <= 1'b1;
      end
      if (mem_wr_valid && mem_wr_ready) begin
        shadow[2*int'(mem_wr_entry)+int'(mem_wr_beat)]  <= mem_wr_data;
        written[2*int'(mem_wr_entry)+int'(mem_wr_beat)] <= 1'b1;
      end
    end
  end

  a_gnt_data :
  assert property (gnt_chk |-> gnt_rd_data == gnt_exp);
  a_w_data :
  assert property (w_chk |-> w_rd_data == w_exp);

  // Memory write data is read only from rows already written
  a_w_written :
  assert property (w_rd_valid && w_rd_ready |-> written[2*int'(w_rd_entry)+int'(w_rd_beat)]);

endmodule

bind jl2_hn_data_buf jl2_hn_data_buf_chk #(
    .ENTRIES(ENTRIES),
    .EW     (EW)
) u_data_buf_chk (.*);
