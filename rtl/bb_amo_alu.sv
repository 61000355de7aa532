// Atomic memory operation ALU

module bb_amo_alu
  import bb_fabric_pkg::*;
(
    input  amo_fn_e amo_fn_i,
    input  strb_t   strb_i,
    input  data_t   old_i,
    input  data_t   operand_i,
    output data_t   new_o
);

  localparam int unsigned WORD_W = DATA_W / 2;

  typedef logic [WORD_W-1:0] word_t;

  logic             word_op;
  logic             upper_word;
  logic             signed_op;
  word_t            old_word;
  word_t            operand_word;
  data_t            old_value;
  data_t            operand_value;
  logic  [DATA_W:0] difference;
  logic             less;
  data_t            result;
  data_t            result_lanes;
  data_t            byte_mask;

  // Pick the word of a 32-bit AMO
  assign word_op = strb_i != '1;
  assign upper_word = strb_i[STRB_W/2];
  assign old_word = upper_word ? old_i[DATA_W-1-:WORD_W] : old_i[WORD_W-1:0];
  assign operand_word = upper_word ? operand_i[DATA_W-1-:WORD_W] : operand_i[WORD_W-1:0];

  // Align a word to the top of the dword
  // A 32-bit operation then runs on the 64-bit datapath with the low half
  // zero, so the sum wraps and both compares see bit 31 as the sign.
  assign old_value = word_op ? {old_word, word_t'(0)} : old_i;
  assign operand_value = word_op ? {operand_word, word_t'(0)} : operand_i;

  // Compare with one extended subtraction
  assign signed_op = (amo_fn_i == AMO_MIN) || (amo_fn_i == AMO_MAX);
  assign difference = {signed_op && old_value[DATA_W-1], old_value}
                    - {signed_op && operand_value[DATA_W-1], operand_value};
  assign less = difference[DATA_W];

  // Compute the new value
  always_comb begin
    case (amo_fn_i)
      AMO_SWAP: result = operand_value;
      AMO_ADD: result = old_value + operand_value;
      AMO_AND: result = old_value & operand_value;
      AMO_OR: result = old_value | operand_value;
      AMO_XOR: result = old_value ^ operand_value;
      AMO_MIN, AMO_MINU: result = less ? old_value : operand_value;
      AMO_MAX, AMO_MAXU: result = less ? operand_value : old_value;
      default: result = old_value;
    endcase
  end

  // Return the word to both halves and keep bytes outside the strobes
  assign result_lanes = word_op ? {2{result[DATA_W-1-:WORD_W]}} : result;

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      byte_mask[8*b+:8] = {8{strb_i[b]}};
    end
  end

  assign new_o = (result_lanes & byte_mask) | (old_i & ~byte_mask);

endmodule
