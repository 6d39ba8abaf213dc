// Gate check of a stream's cursor
//
// The cursor position goes through the air-time pipeline with the stream's
// gate offset, then its distance to radio time is taken in two halves over
// two cycles. The result says whether the gate has passed and how many
// positions time allows, clipped to what is left of the frame and to the
// longest zero run.
`include "bby_assert.svh"

module bby_playout_gate
  import bby_pkg::*;
#(
    parameter int unsigned OFFSET_W = TA_W + 2,
    parameter int unsigned RUN_W = $clog2(ZERO_RUN_MAX) + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  stream_t                    stream_i,
    input  frame_t                     frame_i,
    input  index_t                     index_i,
    input  rate_e                      rate_i,
    input  logic signed [OFFSET_W-1:0] offset_i,
    input  index_t                     remaining_i,
    input  epoch_t                     epoch_i,
    input  time_t                      time_now_i,
    output logic                       valid_o,
    output stream_t                    stream_o,
    output logic                       open_o,
    output logic        [   RUN_W-1:0] ready_count_o
);

  localparam int unsigned LOW_W = TIME_W / 2;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;

  // Values carried alongside the air-time pipeline
  typedef struct packed {
    stream_t            stream;
    rate_e              rate;
    logic [INDEX_W-1:0] remaining;
  } gate_side_t;

  // Air time shifted to the gate
  gate_side_t side_in;
  gate_side_t [AIRTIME_LATENCY-1:0] side_q;
  logic air_valid;
  time_t gate_time;

  assign side_in.stream = stream_i;
  assign side_in.rate = rate_i;
  assign side_in.remaining = remaining_i;

  bby_airtime #(
      .OFFSET_W(OFFSET_W)
  ) u_airtime (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .frame_i   (frame_i),
      .index_i   (index_i),
      .rate_i    (rate_i),
      .offset_i  (offset_i),
      .epoch_i   (epoch_i),
      .valid_o   (air_valid),
      .air_time_o(gate_time)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q <= {side_q[AIRTIME_LATENCY-2:0], side_in};
    end
  end

  // Distance to now, low half first
  logic distance_low_valid_q;
  gate_side_t distance_low_side_q;
  logic [LOW_W:0] distance_low_q;
  logic [HIGH_W-1:0] now_high_q;
  logic [HIGH_W-1:0] gate_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_low_valid_q <= 1'b0;
      distance_low_side_q  <= '0;
      distance_low_q       <= '0;
      now_high_q           <= '0;
      gate_high_q          <= '0;
    end else begin
      distance_low_valid_q <= air_valid;
      if (air_valid) begin
        distance_low_side_q <= side_q[AIRTIME_LATENCY-1];
        distance_low_q      <= {1'b0, time_now_i[LOW_W-1:0]} - {1'b0, gate_time[LOW_W-1:0]};
        now_high_q          <= time_now_i[TIME_W-1:LOW_W];
        gate_high_q         <= gate_time[TIME_W-1:LOW_W];
      end
    end
  end

  // High half, and the run that time allows from the low half
  logic distance_valid_q;
  stream_t distance_stream_q;
  logic [HIGH_W-1:0] distance_high_q;
  logic [RUN_W-1:0] run_low_q;
  logic [RUN_W-1:0] remaining_clip_q;
  logic [LOW_W-1:0] samples_low;

  assign samples_low = distance_low_q[LOW_W-1:0] >> rate_shift(distance_low_side_q.rate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_valid_q  <= 1'b0;
      distance_stream_q <= '0;
      distance_high_q   <= '0;
      run_low_q         <= '0;
      remaining_clip_q  <= '0;
    end else begin
      distance_valid_q <= distance_low_valid_q;
      if (distance_low_valid_q) begin
        distance_stream_q <= distance_low_side_q.stream;
        distance_high_q   <= now_high_q - gate_high_q - HIGH_W'(distance_low_q[LOW_W]);
        if (samples_low >= LOW_W'(ZERO_RUN_MAX - 1)) begin
          run_low_q <= RUN_W'(ZERO_RUN_MAX);
        end else begin
          run_low_q <= RUN_W'(samples_low) + RUN_W'(1);
        end
        if (distance_low_side_q.remaining > INDEX_W'(ZERO_RUN_MAX)) begin
          remaining_clip_q <= RUN_W'(ZERO_RUN_MAX);
        end else begin
          remaining_clip_q <= RUN_W'(distance_low_side_q.remaining);
        end
      end
    end
  end

  // Ready count
  logic [RUN_W-1:0] run_by_time;

  // A distance of 2^20 cycles or more is past any run's limit
  assign run_by_time = distance_high_q != '0 ? RUN_W'(ZERO_RUN_MAX) : run_low_q;

  assign valid_o = distance_valid_q;
  assign stream_o = distance_stream_q;
  assign open_o = !distance_high_q[HIGH_W-1];
  assign ready_count_o = remaining_clip_q < run_by_time ? remaining_clip_q : run_by_time;

  // verilog_format: off
  `BBY_ASSERT(a_side_aligned,
      valid_i |-> ##(AIRTIME_LATENCY + 2) valid_o
      && stream_o == $past(stream_i, AIRTIME_LATENCY + 2))
  `BBY_ASSERT(a_known, !$isunknown(valid_o))
  // verilog_format: on

endmodule
