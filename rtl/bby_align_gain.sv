// Gain, single rounding and saturation of one exact resampler sum
//
// The 40-bit sum is split in three slices so that each partial product stays
// below a 16 x 18 multiply. The full product is rounded once, half to even,
// at bit 34 and only then saturated to 16 bits. Latency is LATENCY cycles.
module bby_align_gain
  import bby_pkg::*;
(
    input  logic                 clk_i,
    input  acc_t                 sum_i,
    input  logic    [GAIN_W-1:0] gain_i,
    output sample_t              sample_o,
    output logic                 saturated_o
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned SLICE_W = 13;
  localparam int unsigned TOP_W = ACC_W - 2 * SLICE_W;
  localparam int unsigned PART_W = SLICE_W + GAIN_W;
  localparam int unsigned TOP_PART_W = TOP_W + GAIN_W + 1;
  localparam int unsigned PRODUCT_W = ACC_W + GAIN_W + 1;
  localparam int unsigned SHIFT = 34;
  localparam int unsigned ROUNDED_W = PRODUCT_W - SHIFT;
  localparam logic signed [ROUNDED_W-1:0] OUT_MAX = ROUNDED_W'(32767);
  localparam logic signed [ROUNDED_W-1:0] OUT_MIN = -ROUNDED_W'(32768);

  // Partial products
  logic [PART_W-1:0] low_q;
  logic [PART_W-1:0] mid_q;
  logic signed [TOP_PART_W-1:0] top_q;

  always_ff @(posedge clk_i) begin
    low_q <= sum_i[SLICE_W-1:0] * gain_i;
    mid_q <= sum_i[2*SLICE_W-1:SLICE_W] * gain_i;
    top_q <= $signed(sum_i[ACC_W-1:2*SLICE_W]) * $signed({1'b0, gain_i});
  end

  // Full product
  logic signed [PRODUCT_W-1:0] product_q;

  always_ff @(posedge clk_i) begin
    product_q <= (PRODUCT_W'(top_q) <<< (2 * SLICE_W)) + (PRODUCT_W'(mid_q) << SLICE_W)
        + PRODUCT_W'(low_q);
  end

  // Round half to even, then saturate
  logic signed [ROUNDED_W-1:0] truncated;
  logic signed [ROUNDED_W-1:0] rounded;
  logic round_up;
  sample_t sample_q;
  logic saturated_q;

  assign truncated = product_q[PRODUCT_W-1:SHIFT];
  assign round_up  = product_q[SHIFT-1] && (product_q[SHIFT] || (product_q[SHIFT-2:0] != '0));
  assign rounded   = truncated + ROUNDED_W'(round_up);

  always_ff @(posedge clk_i) begin
    if (rounded > OUT_MAX) begin
      sample_q    <= sample_t'(OUT_MAX);
      saturated_q <= 1'b1;
    end else if (rounded < OUT_MIN) begin
      sample_q    <= sample_t'(OUT_MIN);
      saturated_q <= 1'b1;
    end else begin
      sample_q    <= sample_t'(rounded);
      saturated_q <= 1'b0;
    end
  end

  assign sample_o    = sample_q;
  assign saturated_o = saturated_q;

`ifndef SYNTHESIS
  // Assertions
  a_latency :
  assert property (@(posedge clk_i) !$isunknown(
      sum_i
  ) && !$isunknown(
      gain_i
  ) |-> ##LATENCY !$isunknown(
      sample_q
  ))
  else $error("align_gain: known inputs gave an unknown sample");
`endif

endmodule
