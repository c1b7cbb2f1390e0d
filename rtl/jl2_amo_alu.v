// ============================================================================
// jl2_amo_alu.v : RISC-V atomic memory operation ALU on one beat
// ============================================================================
`include "jl2_defs.vh"

module jl2_amo_alu (
    input  [`JL2_BEAT_BITS-1:0] old_beat,
    input  [`JL2_BEAT_BITS-1:0] operand_beat,
    input  [               2:0] word_index,
    input  [   `JL2_SIZE_W-1:0] size,
    input  [    `JL2_AMO_W-1:0] func,
    output [`JL2_BEAT_BITS-1:0] new_beat
);

  localparam WORD_BITS = 64;
  localparam HALF_BITS = 32;

  // --------------------------------------------------------------------------
  // Operand extract
  // --------------------------------------------------------------------------
  wire [1:0] lane = word_index[2:1];
  wire high_half = word_index[0];
  wire is_word = (size == `JL2_SIZE_4);
  wire is_signed = (func == `JL2_AMO_MIN) || (func == `JL2_AMO_MAX);

  wire [WORD_BITS-1:0] old_word = old_beat[lane*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] operand_word = operand_beat[lane*WORD_BITS+:WORD_BITS];
  wire [HALF_BITS-1:0] old_half = high_half ? old_word[63:32] : old_word[31:0];
  wire [HALF_BITS-1:0] operand_half = high_half ? operand_word[63:32] : operand_word[31:0];

  // Words are widened so one 64-bit compare serves both sizes
  wire [WORD_BITS-1:0] a = is_word ? {{HALF_BITS{is_signed & old_half[31]}}, old_half} : old_word;
  wire [WORD_BITS-1:0] b = is_word ? {{HALF_BITS{is_signed & operand_half[31]}}, operand_half} :
      operand_word;

  // --------------------------------------------------------------------------
  // Compute
  // --------------------------------------------------------------------------
  wire [WORD_BITS-1:0] sum = a + b;
  wire less_signed = $signed(a) < $signed(b);
  wire less_unsigned = a < b;
  reg [WORD_BITS-1:0] result;

  always @(*) begin
    case (func)
      `JL2_AMO_ADD:  result = sum;
      `JL2_AMO_SWAP: result = b;
      `JL2_AMO_XOR:  result = a ^ b;
      `JL2_AMO_OR:   result = a | b;
      `JL2_AMO_AND:  result = a & b;
      `JL2_AMO_MIN:  result = less_signed ? a : b;
      `JL2_AMO_MAX:  result = less_signed ? b : a;
      `JL2_AMO_MINU: result = less_unsigned ? a : b;
      `JL2_AMO_MAXU: result = less_unsigned ? b : a;
      default:       result = a;
    endcase
  end

  // --------------------------------------------------------------------------
  // Insert
  // --------------------------------------------------------------------------
  reg [`JL2_BEAT_BITS-1:0] merged;
  reg [     WORD_BITS-1:0] new_word;

  always @(*) begin
    new_word = old_word;
    if (!is_word) begin
      new_word = result;
    end else if (high_half) begin
      new_word[63:32] = result[31:0];
    end else begin
      new_word[31:0] = result[31:0];
    end
    merged = old_beat;
    merged[lane*WORD_BITS+:WORD_BITS] = new_word;
  end

  assign new_beat = merged;

endmodule
