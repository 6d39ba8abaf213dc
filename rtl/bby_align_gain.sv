// Gain, single rounding and saturation of one exact resampler sum
//
// The 40-bit sum is cut in three slices and the gain in three pieces, so the
// first stage only multiplies 13 x 6 bits. The partial products are then
// added back in short adds over five stages, with the low bits of the product
// folded into a sticky bit as soon as they are known. The full product is
// rounded once, half to even, at bit 34 and only then saturated to 16 bits.
`include "bby_assert.svh"

module bby_align_gain
  import bby_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 load_i,
    input  acc_t                 sum_i,
    input  logic    [GAIN_W-1:0] gain_i,
    output sample_t              sample_o,
    output logic                 saturated_o
);

  localparam int unsigned SLICE_W = 13;
  localparam int unsigned TOP_W = ACC_W - 2 * SLICE_W;
  localparam int unsigned PIECES = 3;
  localparam int unsigned PIECE_W = GAIN_W / PIECES;
  localparam int unsigned PIECE_PRODUCT_W = SLICE_W + PIECE_W;
  localparam int unsigned TOP_PIECE_PRODUCT_W = TOP_W + PIECE_W + 1;
  localparam int unsigned PAIR_W = SLICE_W + 2 * PIECE_W;
  localparam int unsigned TOP_PAIR_W = TOP_W + 2 * PIECE_W + 1;
  localparam int unsigned PART_W = SLICE_W + GAIN_W;
  localparam int unsigned TOP_PART_W = TOP_W + GAIN_W + 1;
  localparam int unsigned PRODUCT_W = ACC_W + GAIN_W + 1;
  localparam int unsigned SHIFT = 34;
  localparam int unsigned ROUNDED_W = PRODUCT_W - SHIFT;
  // Product bits below 2 x SLICE_W are final after the low and middle add
  localparam int unsigned LOWER_W = PART_W + SLICE_W + 1;
  localparam int unsigned UPPER_W = PRODUCT_W - 2 * SLICE_W;
  localparam logic signed [ROUNDED_W-1:0] OUT_MAX = ROUNDED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] OUT_MIN = -ROUNDED_W'(1 << (SAMPLE_W - 1));
  localparam logic signed [ROUNDED_W-1:0] BELOW_MIN = OUT_MIN - ROUNDED_W'(1);

  // Inputs, loaded only for a block that uses this output. Every output
  // keeps its own copy of the gain, which would otherwise drive the partial
  // products of all sixteen instances, and the differing loads keep
  // synthesis from merging the copies back into one.
  acc_t sum_q;
  logic [GAIN_W-1:0] gain_q;
  logic [GAIN_W-1:0] gain_inverse_q;

  // The middle slice reads a complemented copy of the gain, which halves the
  // load on each gain bit and cannot be merged with the true copy.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sum_q          <= sum_i;
      gain_q         <= gain_i;
      gain_inverse_q <= ~gain_i;
    end
  end

  // The top slice has a spare stage before the upper add, so it starts a
  // cycle late from copies of its own. Its products then load neither the
  // gain nor the sum registers of the other slices.
  logic signed [TOP_W-1:0] top_sum_q;
  logic [GAIN_W-1:0] top_gain_q;

  always_ff @(posedge clk_i) begin
    top_sum_q  <= sum_q[ACC_W-1:2*SLICE_W];
    top_gain_q <= gain_q;
  end

  // Products as sums of shifted rows. Written with the multiply operator,
  // synthesis recoded the gain for all three slices, and the load on the gain
  // copy missed the cycle by about 100 ps.
  function automatic logic [PIECE_PRODUCT_W-1:0] rows(logic [SLICE_W-1:0] slice,
                                                      logic [PIECE_W-1:0] piece);
    rows = '0;
    for (int b = 0; b < PIECE_W; b++) begin
      rows = rows + (piece[b] ? PIECE_PRODUCT_W'(slice) << b : '0);
    end
  endfunction

  // The top slice is signed, and its rows are sign extended
  function automatic logic [TOP_PIECE_PRODUCT_W-1:0] signed_rows(logic signed [TOP_W-1:0] slice,
                                                                 logic [PIECE_W-1:0] piece);
    signed_rows = '0;
    for (int b = 0; b < PIECE_W; b++) begin
      signed_rows = signed_rows + (piece[b] ? TOP_PIECE_PRODUCT_W'(slice) << b : '0);
    end
  endfunction

  // Slice by piece products
  logic [PIECES-1:0][PIECE_PRODUCT_W-1:0] low_piece_q;
  logic [PIECES-1:0][PIECE_PRODUCT_W-1:0] mid_piece_q;
  logic [PIECES-1:0][TOP_PIECE_PRODUCT_W-1:0] top_piece_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < PIECES; g++) begin
      low_piece_q[g] <= rows(SLICE_W'(sum_q[SLICE_W-1:0]), gain_q[g*PIECE_W+:PIECE_W]);
      mid_piece_q[g] <= rows(
          SLICE_W'(sum_q[2*SLICE_W-1:SLICE_W]), ~gain_inverse_q[g*PIECE_W+:PIECE_W]
      );
      top_piece_q[g] <= signed_rows(top_sum_q, top_gain_q[g*PIECE_W+:PIECE_W]);
    end
  end

  // First two pieces of each slice
  logic [PAIR_W-1:0] low_pair_q;
  logic [PAIR_W-1:0] mid_pair_q;
  logic signed [TOP_PAIR_W-1:0] top_pair_q;
  logic [PIECE_PRODUCT_W-1:0] low_third_q;
  logic [PIECE_PRODUCT_W-1:0] mid_third_q;
  logic signed [TOP_PIECE_PRODUCT_W-1:0] top_third_q;

  always_ff @(posedge clk_i) begin
    low_pair_q <= PAIR_W'(low_piece_q[0]) + (PAIR_W'(low_piece_q[1]) << PIECE_W);
    mid_pair_q <= PAIR_W'(mid_piece_q[0]) + (PAIR_W'(mid_piece_q[1]) << PIECE_W);
    top_pair_q <= TOP_PAIR_W'($signed(
        top_piece_q[0]
    )) + (TOP_PAIR_W'($signed(
        top_piece_q[1]
    )) <<< PIECE_W);
    low_third_q <= low_piece_q[2];
    mid_third_q <= mid_piece_q[2];
    top_third_q <= top_piece_q[2];
  end

  // Slice products
  logic [PART_W-1:0] low_q;
  logic [PART_W-1:0] mid_q;
  logic signed [TOP_PART_W-1:0] top_q;

  always_ff @(posedge clk_i) begin
    low_q <= PART_W'(low_pair_q) + (PART_W'(low_third_q) << (2 * PIECE_W));
    mid_q <= PART_W'(mid_pair_q) + (PART_W'(mid_third_q) << (2 * PIECE_W));
    top_q <= TOP_PART_W'(top_pair_q) + (TOP_PART_W'(top_third_q) <<< (2 * PIECE_W));
  end

  // Low and middle slices together. The carry out of the final bits is kept
  // apart and added in the next stage, so no add here runs the full width.
  localparam int unsigned FINAL_W = 2 * SLICE_W;
  logic [FINAL_W:0] lower_final;
  logic [LOWER_W-1:0] lower_q;
  logic lower_carry_q;

  assign lower_final = (FINAL_W + 1)'(low_q[FINAL_W-1:0])
      + ((FINAL_W + 1)'(mid_q[SLICE_W-1:0]) << SLICE_W);

  always_ff @(posedge clk_i) begin
    lower_q[FINAL_W-1:0] <= lower_final[FINAL_W-1:0];
    lower_q[LOWER_W-1:FINAL_W] <= (LOWER_W - FINAL_W)'(low_q[PART_W-1:FINAL_W])
        + (LOWER_W - FINAL_W)'(mid_q[PART_W-1:SLICE_W]);
    lower_carry_q <= lower_final[FINAL_W];
  end

  // Upper product bits in two adds, with a sticky bit for the final bits
  // below the tie
  localparam int unsigned SPLIT_W = UPPER_W / 2;
  localparam int unsigned HIGH_W = UPPER_W - SPLIT_W;
  logic [SPLIT_W:0] upper_low_q;
  logic signed [HIGH_W-1:0] top_high_q;
  logic [LOWER_W-2*SLICE_W-SPLIT_W-1:0] lower_high_q;
  logic sticky_low_q;

  always_ff @(posedge clk_i) begin
    upper_low_q  <= (SPLIT_W + 1)'(top_q[SPLIT_W-1:0])
        + (SPLIT_W + 1)'(lower_q[2*SLICE_W+SPLIT_W-1:2*SLICE_W]) + (SPLIT_W + 1)'(lower_carry_q);
    top_high_q <= top_q[UPPER_W-1:SPLIT_W];
    lower_high_q <= lower_q[LOWER_W-1:2*SLICE_W+SPLIT_W];
    sticky_low_q <= lower_q[2*SLICE_W-1:0] != '0;
  end

  logic signed [UPPER_W-1:0] upper_q;
  logic sticky_q;

  always_ff @(posedge clk_i) begin
    upper_q[SPLIT_W-1:0] <= upper_low_q[SPLIT_W-1:0];
    upper_q[UPPER_W-1:SPLIT_W] <= top_high_q + HIGH_W'(lower_high_q)
        + HIGH_W'(upper_low_q[SPLIT_W]);
    sticky_q <= sticky_low_q;
  end

  // Round half to even, then saturate. Rounding only ever adds one, so the
  // bounds are checked on the truncated value and the round-up bit in
  // parallel with the increment. Note that a value just below -32,768 rounds
  // up into range.
  localparam int unsigned TIE = SHIFT - 2 * SLICE_W - 1;
  logic signed [ROUNDED_W-1:0] truncated;
  logic round_up;
  logic above;
  logic below;
  sample_t sample_q;
  logic saturated_q;

  assign truncated = upper_q[UPPER_W-1:SHIFT-2*SLICE_W];
  assign round_up = upper_q[TIE] && (upper_q[TIE+1] || (upper_q[TIE-1:0] != '0) || sticky_q);
  assign above = (truncated > OUT_MAX) || ((truncated == OUT_MAX) && round_up);
  assign below = (truncated < BELOW_MIN) || ((truncated == BELOW_MIN) && !round_up);

  always_ff @(posedge clk_i) begin
    if (above) begin
      sample_q    <= sample_t'(OUT_MAX);
      saturated_q <= 1'b1;
    end else if (below) begin
      sample_q    <= sample_t'(OUT_MIN);
      saturated_q <= 1'b1;
    end else begin
      sample_q    <= sample_t'(truncated) + sample_t'(round_up);
      saturated_q <= 1'b0;
    end
  end

  assign sample_o    = sample_q;
  assign saturated_o = saturated_q;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_latency,
      load_i && !$isunknown(sum_i) && !$isunknown(gain_i)
      |-> ##ALIGN_GAIN_LATENCY !$isunknown(sample_q),
      "align_gain: known inputs gave an unknown sample", clk_i, 1'b1)
  // verilog_format: on

endmodule
