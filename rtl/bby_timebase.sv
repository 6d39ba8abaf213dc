// Radio cycle and frame counters
//
// The cycle counter runs freely from 0 after reset. On the cycle after a frame
// pulse, frame_start_o pulses and the frame number and period take their new
// values: a pending load or the next frame, and a pending period if one came.

`include "bby_assert.svh"

module bby_timebase
  import bby_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    frame_pulse_i,
    input  period_t period_i,
    input  logic    period_valid_i,
    input  frame_t  frame_load_i,
    input  logic    frame_load_valid_i,
    output time_t   cycle_o,
    output frame_t  frame_o,
    output period_t period_o,
    output logic    frame_start_o
);

  localparam period_t PERIOD_RESET = period_t'(4_915_200);
  localparam frame_t FRAME_RESET = '1;

  time_t cycle_q;
  frame_t frame_d, frame_q;
  period_t period_d, period_q;
  period_t period_pending_d, period_pending_q;
  logic period_pending_valid_d, period_pending_valid_q;
  frame_t load_pending_d, load_pending_q;
  logic load_pending_valid_d, load_pending_valid_q;
  logic frame_start_q;

  // Pending updates and the frame step
  always_comb begin
    period_pending_d       = period_pending_q;
    period_pending_valid_d = period_pending_valid_q;
    load_pending_d         = load_pending_q;
    load_pending_valid_d   = load_pending_valid_q;
    frame_d                = frame_q;
    period_d               = period_q;

    if (period_valid_i) begin
      period_pending_d       = period_i;
      period_pending_valid_d = 1'b1;
    end
    if (frame_load_valid_i) begin
      load_pending_d       = frame_load_i;
      load_pending_valid_d = 1'b1;
    end

    if (frame_pulse_i) begin
      frame_d = load_pending_valid_d ? load_pending_d : frame_q + frame_t'(1);
      if (period_pending_valid_d) begin
        period_d = period_pending_d;
      end
      period_pending_valid_d = 1'b0;
      load_pending_valid_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q                <= '0;
      frame_q                <= FRAME_RESET;
      period_q               <= PERIOD_RESET;
      period_pending_q       <= PERIOD_RESET;
      period_pending_valid_q <= 1'b0;
      load_pending_q         <= '0;
      load_pending_valid_q   <= 1'b0;
      frame_start_q          <= 1'b0;
    end else begin
      cycle_q                <= cycle_q + time_t'(1);
      frame_q                <= frame_d;
      period_q               <= period_d;
      period_pending_q       <= period_pending_d;
      period_pending_valid_q <= period_pending_valid_d;
      load_pending_q         <= load_pending_d;
      load_pending_valid_q   <= load_pending_valid_d;
      frame_start_q          <= frame_pulse_i;
    end
  end

  assign cycle_o       = cycle_q;
  assign frame_o       = frame_q;
  assign period_o      = period_q;
  assign frame_start_o = frame_start_q;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_pulse_known, !$isunknown(frame_pulse_i), "timebase: frame pulse unknown")

  `BBY_ASSERT_MESSAGE(a_start_follows_pulse, frame_pulse_i |=> frame_start_o,
      "timebase: frame start missing after pulse")

  `BBY_ASSERT_MESSAGE(a_frame_moves_on_start, !frame_start_q |-> $stable(frame_q),
      "timebase: frame number moved without a frame start")

  `BBY_ASSERT_MESSAGE(a_period_moves_on_start, !frame_start_q |-> $stable(period_q),
      "timebase: period moved without a frame start")
  // verilog_format: on

endmodule
