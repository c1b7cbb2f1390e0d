// ============================================================================
// jl2_req_data.v : P4 read data, merge and AMO, P5 push
// ============================================================================
`include "jl2_defs.vh"

module jl2_req_data #(
    parameter SET_W = 9,
    parameter WAY_W = 3,
    parameter VIC_W = 3,
    parameter SQ_W  = 3
) (
    input clk,
    input rst_n,

    // op at P3
    input [SET_W-1:0] p3_set,
    input [WAY_W-1:0] p3_way,
    input             p3_beat,
    input [      2:0] p3_word,
    input [      2:0] p3_size,
    input [      3:0] p3_amo_func,
    input             p3_merge,
    input             p3_amo,
    input             p3_rsp,
    input [      5:0] p3_rsp_id,
    input [      1:0] p3_rsp_status,
    input [      1:0] p3_rsp_source,
    input             p3_rsp_two,
    input [    511:0] p3_fill_data,
    input             p3_vb_data,
    input [VIC_W-1:0] p3_vb_idx,
    input             p3_snp_data,
    input [ SQ_W-1:0] p3_snp_entry,
    input             p3_kill,
    input [WAY_W-1:0] p3_kill_way,

    // bank and store data at P4
    input [255:0] bank_data0,
    input [255:0] bank_data1,
    input [255:0] store_data,
    input [ 31:0] store_strobe,

    // core response
    output         rsp_valid,
    output [  5:0] rsp_id,
    output [  1:0] rsp_status,
    output [255:0] rsp_data,
    output         rsp_beat,
    output         rsp_last,
    output         rsp2_valid,
    output [255:0] rsp2_data,
    output         rsp2_beat,

    // victim and snoop data
    output             vb_valid,
    output [VIC_W-1:0] vb_idx,
    output [    511:0] vb_line,
    output             snp_valid,
    output [ SQ_W-1:0] snp_entry,
    output [    511:0] snp_line,

    // write buffer push at P5
    output             push_valid,
    output [SET_W-1:0] push_set,
    output [WAY_W-1:0] push_way,
    output             push_beat,
    output [    255:0] push_data
);

  localparam [1:0] SOURCE_BANK = 2'd1;
  localparam [1:0] SOURCE_FILL = 2'd2;

  // --------------------------------------------------------------------------
  // P4 registers
  // --------------------------------------------------------------------------
  reg p4_merge_reg;
  reg p4_rsp_reg;
  reg p4_vb_reg;
  reg p4_snp_reg;
  reg [SET_W-1:0] p4_set_reg;
  reg [WAY_W-1:0] p4_way_reg;
  reg p4_beat_reg;
  reg [2:0] p4_word_reg;
  reg [2:0] p4_size_reg;
  reg [3:0] p4_amo_func_reg;
  reg p4_amo_reg;
  reg [5:0] p4_rsp_id_reg;
  reg [1:0] p4_rsp_status_reg;
  reg [1:0] p4_rsp_source_reg;
  reg p4_rsp_two_reg;
  reg [511:0] p4_fill_reg;
  reg [VIC_W-1:0] p4_vb_idx_reg;
  reg [SQ_W-1:0] p4_snp_entry_reg;

  // --------------------------------------------------------------------------
  // P5 and forwarding registers
  // --------------------------------------------------------------------------
  reg p5_valid_reg;
  reg p5_killed_reg;
  reg [SET_W-1:0] p5_set_reg;
  reg [WAY_W-1:0] p5_way_reg;
  reg p5_beat_reg;
  reg [255:0] p5_data_reg;
  reg p6_valid_reg;
  reg [SET_W-1:0] p6_set_reg;
  reg [WAY_W-1:0] p6_way_reg;
  reg p6_beat_reg;
  reg [255:0] p6_data_reg;

  // --------------------------------------------------------------------------
  // P4 forwarding
  // --------------------------------------------------------------------------
  // Merges still at P5 and the one pushed last cycle are newer than the banks.
  // A fill takes the beats from its own data. It never merges and never sends
  // victim or snoop data, so those users see no difference.
  wire from_fill = (p4_rsp_source_reg == SOURCE_FILL);
  wire has_data = (p4_rsp_source_reg == SOURCE_BANK) || from_fill;
  wire p5_same = p5_valid_reg && (p5_set_reg == p4_set_reg) && (p5_way_reg == p4_way_reg);
  wire p6_same = p6_valid_reg && (p6_set_reg == p4_set_reg) && (p6_way_reg == p4_way_reg);
  wire [255:0] beat0 = from_fill ? p4_fill_reg[255:0] :
      (p5_same && !p5_beat_reg) ? p5_data_reg :
      (p6_same && !p6_beat_reg) ? p6_data_reg : bank_data0;
  wire [255:0] beat1 = from_fill ? p4_fill_reg[511:256] :
      (p5_same && p5_beat_reg) ? p5_data_reg :
      (p6_same && p6_beat_reg) ? p6_data_reg : bank_data1;
  wire [255:0] own_beat = p4_beat_reg ? beat1 : beat0;
  wire [511:0] line_data = {beat1, beat0};

  // --------------------------------------------------------------------------
  // Byte merge and AMO
  // --------------------------------------------------------------------------
  // The ALU works at P4 on the forwarded beat and its result is registered,
  // so neither the merge forwarding nor the response sees an ALU output. Its
  // result bytes go through the same byte merge as store data.
  wire [255:0] amo_data;
  wire [31:0] amo_strobe;

  jl2_amo_alu u_amo (
      .old_beat    (own_beat),
      .operand_beat(store_data),
      .word_index  (p4_word_reg),
      .size        (p4_size_reg),
      .func        (p4_amo_func_reg),
      .new_data    (amo_data),
      .new_strobe  (amo_strobe)
  );

  wire    [255:0] merge_data = p4_amo_reg ? amo_data : store_data;
  wire    [ 31:0] merge_strobe = p4_amo_reg ? amo_strobe : store_strobe;
  reg     [255:0] merged;
  integer         b;

  always @(*) begin
    merged = own_beat;
    for (b = 0; b < 32; b = b + 1) begin
      if (merge_strobe[b]) begin
        merged[b*8+:8] = merge_data[b*8+:8];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  assign rsp_valid  = p4_rsp_reg;
  assign rsp_id     = p4_rsp_id_reg;
  assign rsp_status = p4_rsp_status_reg;
  assign rsp_data   = has_data ? own_beat : 256'd0;
  assign rsp_beat   = p4_beat_reg;
  assign rsp_last   = !p4_rsp_two_reg;
  assign rsp2_valid = p4_rsp_reg && p4_rsp_two_reg;
  assign rsp2_data  = p4_beat_reg ? beat0 : beat1;
  assign rsp2_beat  = !p4_beat_reg;

  assign vb_valid   = p4_vb_reg;
  assign vb_idx     = p4_vb_idx_reg;
  assign vb_line    = line_data;
  assign snp_valid  = p4_snp_reg;
  assign snp_entry  = p4_snp_entry_reg;
  assign snp_line   = line_data;

  // --------------------------------------------------------------------------
  // Push
  // --------------------------------------------------------------------------
  // A line that leaves its way this cycle takes the merges for it along.
  wire kill_p5 = p3_kill && (p3_set == p5_set_reg) && (p3_kill_way == p5_way_reg);
  wire kill_p4_way = p3_kill && (p3_set == p4_set_reg) && (p3_kill_way == p4_way_reg);

  assign push_valid = p5_valid_reg && !p5_killed_reg && !kill_p5;
  assign push_set   = p5_set_reg;
  assign push_way   = p5_way_reg;
  assign push_beat  = p5_beat_reg;
  assign push_data  = p5_data_reg;

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      p4_merge_reg  <= 1'b0;
      p4_rsp_reg    <= 1'b0;
      p4_vb_reg     <= 1'b0;
      p4_snp_reg    <= 1'b0;
      p5_valid_reg  <= 1'b0;
      p5_killed_reg <= 1'b0;
      p6_valid_reg  <= 1'b0;
    end else begin
      p4_merge_reg  <= p3_merge;
      p4_rsp_reg    <= p3_rsp;
      p4_vb_reg     <= p3_vb_data;
      p4_snp_reg    <= p3_snp_data;
      p5_valid_reg  <= p4_merge_reg;
      p5_killed_reg <= kill_p4_way;
      p6_valid_reg  <= p5_valid_reg;
    end
  end

  always @(posedge clk) begin
    p4_set_reg        <= p3_set;
    p4_way_reg        <= p3_way;
    p4_beat_reg       <= p3_beat;
    p4_word_reg       <= p3_word;
    p4_size_reg       <= p3_size;
    p4_amo_func_reg   <= p3_amo_func;
    p4_amo_reg        <= p3_amo;
    p4_rsp_id_reg     <= p3_rsp_id;
    p4_rsp_status_reg <= p3_rsp_status;
    p4_rsp_source_reg <= p3_rsp_source;
    p4_rsp_two_reg    <= p3_rsp_two;
    p4_fill_reg       <= p3_fill_data;
    p4_vb_idx_reg     <= p3_vb_idx;
    p4_snp_entry_reg  <= p3_snp_entry;
    p5_set_reg        <= p4_set_reg;
    p5_way_reg        <= p4_way_reg;
    p5_beat_reg       <= p4_beat_reg;
    p5_data_reg       <= merged;
    p6_set_reg        <= p5_set_reg;
    p6_way_reg        <= p5_way_reg;
    p6_beat_reg       <= p5_beat_reg;
    p6_data_reg       <= p5_data_reg;
  end

endmodule
