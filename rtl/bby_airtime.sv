// Air time of a sample position from the latest frame epoch
//
// The frame distance to the latest epoch is clamped to a signed 12-bit
// range, so any position further away still lands far outside every window.
// The caller's offset is added in, so a caller gets the air time shifted by a
// per-stream constant at no cost. All operands meet in one carry-save tree
// and the result is resolved in two 20-bit halves, which gives a fixed
// latency of AIRTIME_LATENCY cycles with one request per cycle and no stall.
`include "bby_assert.svh"

module bby_airtime
  import bby_pkg::*;
#(
    parameter int unsigned OFFSET_W = TA_W + 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  frame_t                     frame_i,
    input  index_t                     index_i,
    input  rate_e                      rate_i,
    input  logic signed [OFFSET_W-1:0] offset_i,
    input  epoch_t                     epoch_i,
    output logic                       valid_o,
    output time_t                      air_time_o
);

  localparam int unsigned ROWS = FRAME_DELTA_W + 3;
  localparam int unsigned FIRST_LEVEL = ROWS / 3;
  localparam int unsigned LOW_W = TIME_W / 2;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;
  localparam logic signed [FRAME_DELTA_W-1:0] DELTA_MAX = {1'b0, {(FRAME_DELTA_W - 1) {1'b1}}};
  localparam logic signed [FRAME_DELTA_W-1:0] DELTA_MIN = {1'b1, {(FRAME_DELTA_W - 1) {1'b0}}};
  localparam int unsigned LOWER_W = FRAME_DELTA_W - 1;
  localparam int unsigned UPPER_W = FRAME_W - LOWER_W;

  // One row of full adders, three operands in and two out
  typedef struct packed {
    time_t sum;
    time_t carry;
  } csa_t;

  function automatic csa_t compress(time_t a, time_t b, time_t c);
    csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  logic [AIRTIME_LATENCY-1:0] valid_q;

  // Stage 1: frame distance and operands
  //
  // The rate often comes late, from the caller's choice of a frame's rate, so
  // it is only registered here and the sample index is shifted in stage 2,
  // where the index row enters the tree beside the partial products.
  logic [LOWER_W:0] lower;
  logic [1:0][UPPER_W-1:0] upper;
  logic [1:0] upper_fits;
  logic borrow;
  logic signed [FRAME_DELTA_W-1:0] delta_d, delta_q;
  index_t  index_q;
  rate_e   rate_q;
  time_t   epoch_q;
  time_t   offset_q;
  period_t period_q;

  // The distance fits the short range when its bits from the short sign bit
  // up are all equal. We subtract the upper bits for either borrow from the
  // lower ones and let the borrow pick, so the clamp waits on an 11-bit
  // subtractor instead of the full 16 bits, which missed the packet clock.
  assign lower  = {1'b0, frame_i[LOWER_W-1:0]} - {1'b0, epoch_i.frame[LOWER_W-1:0]};
  assign borrow = lower[LOWER_W];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      upper[b] = frame_i[FRAME_W-1:LOWER_W] - epoch_i.frame[FRAME_W-1:LOWER_W] - UPPER_W'(b);
      upper_fits[b] = (upper[b] == '0) || (upper[b] == '1);
    end

    if (upper_fits[borrow]) begin
      delta_d = {upper[borrow][0], lower[LOWER_W-1:0]};
    end else if (upper[borrow][UPPER_W-1]) begin
      delta_d = DELTA_MIN;
    end else begin
      delta_d = DELTA_MAX;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q  <= '0;
      index_q  <= '0;
      rate_q   <= RATE_122M88;
      epoch_q  <= '0;
      offset_q <= '0;
      period_q <= '0;
    end else if (valid_i) begin
      delta_q  <= delta_d;
      index_q  <= index_i;
      rate_q   <= rate_i;
      epoch_q  <= epoch_i.epoch;
      offset_q <= time_t'(offset_i);
      period_q <= epoch_i.period;
    end
  end

  // Stage 2: sample time, partial products and operands compressed to two rows
  //
  // The frame product is formed as shifted copies of the period, one per bit
  // of the frame distance, and the sign bit's row is subtracted as its
  // complement plus one. Adding all rows in carry-save form keeps every carry
  // chain out of this stage.
  time_t [ROWS-1:0] row;
  csa_t level1[FIRST_LEVEL];
  csa_t level2[3];
  csa_t level3[2];
  csa_t level4;
  csa_t level5;
  csa_t level6;
  time_t first_carry;
  time_t sum_q;
  time_t carry_q;

  always_comb begin
    for (int i = 0; i < FRAME_DELTA_W - 1; i++) begin
      row[i] = delta_q[i] ? time_t'(period_q) << i : '0;
    end
    row[FRAME_DELTA_W-1] = delta_q[FRAME_DELTA_W-1] ?
        ~(time_t'(period_q) << (FRAME_DELTA_W - 1)) : '0;
    row[FRAME_DELTA_W] = epoch_q;
    row[FRAME_DELTA_W+1] = offset_q;
    row[FRAME_DELTA_W+2] = time_t'(index_q) << rate_shift(rate_q);
  end

  for (genvar i = 0; i < FIRST_LEVEL; i++) begin : g_level1
    assign level1[i] = compress(row[3*i], row[3*i+1], row[3*i+2]);
  end

  // The sign row's plus one fills the free low bit of a carry row
  assign first_carry = level1[0].carry | time_t'(delta_q[FRAME_DELTA_W-1]);
  assign level2[0] = compress(level1[0].sum, first_carry, level1[1].sum);
  assign level2[1] = compress(level1[1].carry, level1[2].sum, level1[2].carry);
  assign level2[2] = compress(level1[3].sum, level1[3].carry, level1[4].sum);
  assign level3[0] = compress(level2[0].sum, level2[0].carry, level2[1].sum);
  assign level3[1] = compress(level2[1].carry, level2[2].sum, level2[2].carry);
  assign level4 = compress(level3[0].sum, level3[0].carry, level3[1].sum);
  assign level5 = compress(level4.sum, level4.carry, level3[1].carry);
  assign level6 = compress(level5.sum, level5.carry, level1[4].carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q   <= '0;
      carry_q <= '0;
    end else if (valid_q[0]) begin
      sum_q   <= level6.sum;
      carry_q <= level6.carry;
    end
  end

  // Stage 3: low half
  logic [LOW_W:0] low_sum;
  logic [LOW_W-1:0] low_q;
  logic low_carry_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;

  assign low_sum = {1'b0, sum_q[LOW_W-1:0]} + {1'b0, carry_q[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q        <= '0;
      low_carry_q  <= 1'b0;
      high_sum_q   <= '0;
      high_carry_q <= '0;
    end else if (valid_q[1]) begin
      low_q        <= low_sum[LOW_W-1:0];
      low_carry_q  <= low_sum[LOW_W];
      high_sum_q   <= sum_q[TIME_W-1:LOW_W];
      high_carry_q <= carry_q[TIME_W-1:LOW_W];
    end
  end

  // Stage 4: high half
  time_t air_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_time_q <= '0;
    end else if (valid_q[2]) begin
      air_time_q <= {high_sum_q + high_carry_q + HIGH_W'(low_carry_q), low_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[AIRTIME_LATENCY-2:0], valid_i};
    end
  end

  assign valid_o    = valid_q[AIRTIME_LATENCY-1];
  assign air_time_o = air_time_q;

  // verilog_format: off
  `BBY_ASSERT_INIT(a_tree_shape, AIRTIME_LATENCY == 4 && ROWS == 15,
      "bby_airtime: the tree is wired for 15 rows and four stages")

  // The same sum with a plain multiply, carried beside the pipeline
`ifndef SYNTHESIS
  logic signed [FRAME_W-1:0] plain_distance;
  logic signed [FRAME_DELTA_W-1:0] plain_delta;
  logic signed [FRAME_DELTA_W+PERIOD_W:0] plain_product;
  time_t plain_index_time;
  time_t plain_air_time;
  time_t [AIRTIME_LATENCY-1:0] plain_q;

  assign plain_distance = $signed(frame_i - epoch_i.frame);
  assign plain_delta = (plain_distance > $signed(FRAME_W'(DELTA_MAX))) ? DELTA_MAX
      : (plain_distance < $signed({{(FRAME_W - FRAME_DELTA_W) {1'b1}}, DELTA_MIN})) ? DELTA_MIN
      : plain_distance[FRAME_DELTA_W-1:0];
  assign plain_product = plain_delta * $signed({1'b0, epoch_i.period});
  assign plain_index_time = time_t'(index_i) << rate_shift(rate_i);
  assign plain_air_time = epoch_i.epoch + time_t'(offset_i) + plain_index_time +
      time_t'(plain_product);

  always_ff @(posedge clk_i) begin
    plain_q <= {plain_q[AIRTIME_LATENCY-2:0], plain_air_time};
  end
`endif

  `BBY_ASSERT(a_valid_known, !$isunknown(valid_i))

  `BBY_ASSERT(a_air_time_exact, valid_o |-> air_time_o == plain_q[AIRTIME_LATENCY-1])
  // verilog_format: on

endmodule
