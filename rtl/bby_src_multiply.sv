// Multiplier array of the resampler engine, one I and one Q product per slot
//
// Every product is formed as partial products of an 8-bit sample piece and
// three radix-4 digits of the coefficient, which leave in registers, and the
// reduction tree adds them with their weights. The digits come recoded from
// the routing registers, so each partial product is a short sum of selected
// sample copies with no recoding logic ahead of it.

`include "bby_assert.svh"

module bby_src_multiply
  import bby_pkg::*;
  import bby_src_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Block valid, for the checks only
    input  logic                           valid_i,
    input  sample_t [SLOTS-1:0]            operand_i_i,
    input  sample_t [SLOTS-1:0]            operand_q_i,
    input  digits_t [SLOTS-1:0]            digit_neg_i,
    input  digits_t [SLOTS-1:0]            digit_one_i,
    input  digits_t [SLOTS-1:0]            digit_two_i,
    output part_t   [SLOTS-1:0][PARTS-1:0] part_i_o,
    output part_t   [SLOTS-1:0][PARTS-1:0] part_q_o
);

  typedef logic signed [SAMPLE_PIECE_W:0] sample_piece_t;
  typedef logic [PIECE_DIGITS-1:0] piece_digits_t;

  // Pieces below the top one are unsigned and get a zero sign bit
  function automatic sample_piece_t sample_piece(sample_t sample, int piece);
    logic [SAMPLE_PIECE_W-1:0] bits;
    bits = sample[piece*SAMPLE_PIECE_W+:SAMPLE_PIECE_W];
    if (piece == SAMPLE_PIECES - 1) begin
      return {bits[SAMPLE_PIECE_W-1], bits};
    end
    return {1'b0, bits};
  endfunction

  // A negative digit adds the complement of its multiple and a one at its weight
  function automatic part_t piece_product(sample_piece_t sample, piece_digits_t neg,
                                          piece_digits_t one, piece_digits_t two);
    part_t product;
    product = '0;
    for (int k = 0; k < PIECE_DIGITS; k++) begin
      part_t multiple;
      multiple = (one[k] ? PART_W'(sample) : '0) | (two[k] ? PART_W'(sample) <<< 1 : '0);
      product += (neg[k] ? ~multiple : multiple) <<< (2 * k);
      product += PART_W'(neg[k]) <<< (2 * k);
    end
    return product;
  endfunction

  part_t [SLOTS-1:0][PARTS-1:0] part_i_d;
  part_t [SLOTS-1:0][PARTS-1:0] part_q_d;
  part_t [SLOTS-1:0][PARTS-1:0] part_i_q;
  part_t [SLOTS-1:0][PARTS-1:0] part_q_q;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int c = 0; c < COEF_PIECES; c++) begin
        piece_digits_t neg;
        piece_digits_t one;
        piece_digits_t two;
        neg = digit_neg_i[s][c*PIECE_DIGITS+:PIECE_DIGITS];
        one = digit_one_i[s][c*PIECE_DIGITS+:PIECE_DIGITS];
        two = digit_two_i[s][c*PIECE_DIGITS+:PIECE_DIGITS];
        for (int x = 0; x < SAMPLE_PIECES; x++) begin
          part_i_d[s][c*SAMPLE_PIECES+x] =
              piece_product(sample_piece(operand_i_i[s], x), neg, one, two);
          part_q_d[s][c*SAMPLE_PIECES+x] =
              piece_product(sample_piece(operand_q_i[s], x), neg, one, two);
        end
      end
    end
  end

  // Partial products, without reset
  always_ff @(posedge clk_i) begin
    part_i_q <= part_i_d;
    part_q_q <= part_q_d;
  end

  assign part_i_o = part_i_q;
  assign part_q_o = part_q_q;

  // Assertions
  // verilog_format: off
  `BBY_ASSERT_MESSAGE(a_parts_known, valid_i |=> !$isunknown(part_i_q) && !$isunknown(part_q_q),
      "multiply: unknown partial product for a valid block")

  // A digit is never both one and two
  `BBY_ASSERT_MESSAGE(a_digits, valid_i |-> (digit_one_i & digit_two_i) == '0,
      "multiply: coefficient digit both one and two")
  // verilog_format: on

endmodule
