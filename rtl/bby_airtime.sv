// Air time of a sample position from the latest frame epoch
//
// The frame distance to the latest epoch is clamped to a signed 12-bit
// range, so any position further away still lands far outside every window.
// Fixed latency of AIRTIME_LATENCY cycles, one request per cycle, no stall.
module bby_airtime
  import bby_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  frame_t               frame_i,
    input  index_t               index_i,
    input  rate_e                rate_i,
    input  logic    [  TA_W-1:0] timing_advance_i,
    input  epoch_t               epoch_i,
    output logic                 valid_o,
    output time_t                air_time_o
);

  localparam int unsigned PRODUCT_W = FRAME_DELTA_W + PERIOD_W;
  localparam logic signed [FRAME_DELTA_W-1:0] DELTA_MAX = {1'b0, {(FRAME_DELTA_W - 1) {1'b1}}};
  localparam logic signed [FRAME_DELTA_W-1:0] DELTA_MIN = {1'b1, {(FRAME_DELTA_W - 1) {1'b0}}};

  // Stage 1: frame distance, sample offset, base
  logic signed [FRAME_W-1:0] delta_full;
  logic signed [FRAME_DELTA_W-1:0] delta_d, delta_q;
  time_t offset_d, offset_q;
  time_t base_d, base_q;
  period_t period_q;
  logic [AIRTIME_LATENCY-1:0] valid_q;

  assign delta_full = $signed(frame_i - epoch_i.frame);

  always_comb begin
    if (delta_full > $signed({{(FRAME_W - FRAME_DELTA_W) {1'b0}}, DELTA_MAX})) begin
      delta_d = DELTA_MAX;
    end else if (delta_full < $signed({{(FRAME_W - FRAME_DELTA_W) {1'b1}}, DELTA_MIN})) begin
      delta_d = DELTA_MIN;
    end else begin
      delta_d = delta_full[FRAME_DELTA_W-1:0];
    end
  end

  assign offset_d = time_t'(index_i) << rate_shift(rate_i);
  assign base_d   = epoch_i.epoch + time_t'(timing_advance_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q  <= '0;
      offset_q <= '0;
      base_q   <= '0;
      period_q <= '0;
    end else if (valid_i) begin
      delta_q  <= delta_d;
      offset_q <= offset_d;
      base_q   <= base_d;
      period_q <= epoch_i.period;
    end
  end

  // Stage 2: frame product
  logic signed [PRODUCT_W-1:0] product_q;
  time_t partial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      partial_q <= '0;
    end else if (valid_q[0]) begin
      product_q <= delta_q * $signed({1'b0, period_q});
      partial_q <= base_q + offset_q;
    end
  end

  // Stage 3: register the product once more for the multiplier's depth
  logic signed [PRODUCT_W-1:0] product_late_q;
  time_t partial_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_late_q <= '0;
      partial_late_q <= '0;
    end else if (valid_q[1]) begin
      product_late_q <= product_q;
      partial_late_q <= partial_q;
    end
  end

  // Stage 4: sum
  time_t air_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_time_q <= '0;
    end else if (valid_q[2]) begin
      air_time_q <= partial_late_q + time_t'(product_late_q);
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

`ifndef SYNTHESIS
  a_valid_known : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));
`endif

endmodule
