// ============================================================================
// jl2_amo_alu.v : RISC-V atomic memory operation ALU on one beat
// ============================================================================
`include "jl2_defs.vh"

module jl2_amo_alu (
    input  [ `JL2_BEAT_BITS-1:0] old_beat,
    input  [ `JL2_BEAT_BITS-1:0] operand_beat,
    input  [                2:0] word_index,
    input  [    `JL2_SIZE_W-1:0] size,
    input  [     `JL2_AMO_W-1:0] func,
    output [ `JL2_BEAT_BITS-1:0] new_data,
    output [`JL2_BEAT_BYTES-1:0] new_strobe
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
  // One Kogge-Stone adder serves the add and, with the operand inverted, the
  // compares, because the ALU follows the bank read in the same cycle.
  function automatic [WORD_BITS:0] prefix_add;
    input [WORD_BITS-1:0] x;
    input [WORD_BITS-1:0] y;
    input carry_in;
    reg [WORD_BITS-1:0] half_sum;
    reg [WORD_BITS-1:0] gen;
    reg [WORD_BITS-1:0] prop;
    reg [WORD_BITS-1:0] gen_next;
    reg [WORD_BITS-1:0] prop_next;
    integer span;
    integer i;
    begin
      half_sum = x ^ y;
      gen      = x & y;
      prop     = half_sum;
      gen[0]   = gen[0] | (prop[0] & carry_in);
      for (span = 1; span < WORD_BITS; span = span * 2) begin
        gen_next  = gen;
        prop_next = prop;
        for (i = span; i < WORD_BITS; i = i + 1) begin
          gen_next[i]  = gen[i] | (prop[i] & gen[i-span]);
          prop_next[i] = prop[i] & prop[i-span];
        end
        gen  = gen_next;
        prop = prop_next;
      end
      prefix_add = {gen[WORD_BITS-1], half_sum ^ {gen[WORD_BITS-2:0], carry_in}};
    end
  endfunction

  wire subtract = (func == `JL2_AMO_MIN) || (func == `JL2_AMO_MAX) || (func == `JL2_AMO_MINU) ||
      (func == `JL2_AMO_MAXU);
  wire [WORD_BITS:0] sum_full = prefix_add(a, b ^ {WORD_BITS{subtract}}, subtract);
  wire [WORD_BITS-1:0] sum = sum_full[WORD_BITS-1:0];

  // a - b carries out exactly when a >= b. With equal signs the difference
  // cannot overflow, so its sign bit decides the signed compare.
  wire less_unsigned = !sum_full[WORD_BITS];
  wire less_signed = (a[WORD_BITS-1] != b[WORD_BITS-1]) ? a[WORD_BITS-1] : sum_full[WORD_BITS-1];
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
  // The result goes to every lane, and the strobe marks the bytes it replaces.
  wire [`JL2_BEAT_BYTES-1:0] lane_strobe = {{(`JL2_BEAT_BYTES - 8) {1'b0}}, 8'hff} << (lane * 8);
  wire [`JL2_BEAT_BYTES-1:0] half_strobe = {(`JL2_BEAT_BYTES / 8) {high_half ? 8'hf0 : 8'h0f}};

  assign new_data   = is_word ? {(`JL2_BEAT_BITS / HALF_BITS) {result[HALF_BITS-1:0]}} :
      {(`JL2_BEAT_BITS / WORD_BITS) {result}};
  assign new_strobe = is_word ? (lane_strobe & half_strobe) : lane_strobe;

endmodule
