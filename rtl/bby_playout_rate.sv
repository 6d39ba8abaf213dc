// Rate and length of each stream's cursor frame
//
// While a switch is armed, the cursor's frame takes the pending rate from
// frame S on and CFG's rate before it. We register that choice in the cycle
// the cursor moves, from the frame it moves to, so a cursor that enters frame
// S already gates and counts with the new rate in its first cycle there.
`include "bby_assert.svh"

module bby_playout_rate
  import bby_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg_i,
    input  logic        [NUM_STREAMS-1:0] switch_armed_i,
    input  switch_cfg_t [NUM_STREAMS-1:0] switch_cfg_i,
    input  frame_t      [NUM_STREAMS-1:0] switch_frame_i,
    input  period_t                       period_i,
    input  frame_t                        frame_now_i,
    input  logic        [NUM_STREAMS-1:0] cursor_start_i,
    input  logic        [NUM_STREAMS-1:0] cursor_wrap_i,
    input  frame_t                        next_frame_i,
    input  frame_t      [NUM_STREAMS-1:0] cursor_frame_i,
    output rate_e       [NUM_STREAMS-1:0] rate_o,
    output index_t      [NUM_STREAMS-1:0] frame_length_o,
    output logic        [NUM_STREAMS-1:0] at_switch_o
);

  // Border registers
  rate_e  [NUM_STREAMS-1:0] cfg_rate_q;
  rate_e  [NUM_STREAMS-1:0] switch_rate_q;
  frame_t [NUM_STREAMS-1:0] switch_frame_q;
  logic   [NUM_STREAMS-1:0] armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rate_q     <= {NUM_STREAMS{RATE_122M88}};
      switch_rate_q  <= {NUM_STREAMS{RATE_122M88}};
      switch_frame_q <= '0;
      armed_q        <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        cfg_rate_q[s]     <= stream_cfg_i[s].rate;
        switch_rate_q[s]  <= switch_cfg_i[s].rate;
        switch_frame_q[s] <= switch_frame_i[s];
      end
      armed_q <= switch_armed_i;
    end
  end

  // Cursor frame at or after S, and its length
  //
  // We compare the frame a cursor wraps to beside the frame it holds and let
  // the load pick, which keeps the compare off the cursor's own select. A
  // starting cursor counts as before S, as an armed switch always lies after
  // the arm frame.
  logic [NUM_STREAMS-1:0] after_switch_d, after_switch_q;
  index_t [NUM_STREAMS-1:0] frame_length_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (cursor_start_i[s]) begin
        after_switch_d[s] = 1'b0;
      end else if (cursor_wrap_i[s]) begin
        after_switch_d[s] = at_or_after(next_frame_i, switch_frame_q[s], frame_now_i);
      end else begin
        after_switch_d[s] = at_or_after(cursor_frame_i[s], switch_frame_q[s], frame_now_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_switch_q <= '0;
      frame_length_q <= '0;
    end else begin
      after_switch_q <= after_switch_d;
      // Length and rate take one cycle's arm flag and CFG, so a taken switch,
      // which lowers the arm as CFG takes the new rate, changes neither.
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (armed_q[s] && after_switch_d[s]) begin
          frame_length_q[s] <= index_t'(period_i >> rate_shift(switch_rate_q[s]));
        end else begin
          frame_length_q[s] <= index_t'(period_i >> rate_shift(cfg_rate_q[s]));
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rate_o[s] = armed_q[s] && after_switch_q[s] ? switch_rate_q[s] : cfg_rate_q[s];
      at_switch_o[s] = armed_q[s] && cursor_frame_i[s] == switch_frame_q[s];
    end
  end

  assign frame_length_o = frame_length_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    `BBY_ASSERT(a_after_switch_plain,
        $past(rst_ni) && !$past(cursor_start_i[s]) && !$past(cursor_wrap_i[s]) |->
        after_switch_q[s] == ($signed(frame_t'($past(cursor_frame_i[s]) - $past(frame_now_i)))
        >= $signed(frame_t'($past(switch_frame_q[s]) - $past(frame_now_i)))))
    `BBY_ASSERT(a_after_switch_wrap, $past(rst_ni) && $past(cursor_wrap_i[s]) |->
        after_switch_q[s] == ($signed(frame_t'(cursor_frame_i[s] - $past(frame_now_i)))
        >= $signed(frame_t'($past(switch_frame_q[s]) - $past(frame_now_i)))))
    `BBY_ASSERT(a_start_before_switch, $past(rst_ni) && $past(cursor_start_i[s]) && armed_q[s]
        |-> $signed(frame_t'(cursor_frame_i[s] - frame_now_i))
        < $signed(frame_t'(switch_frame_q[s] - frame_now_i)))
    `BBY_ASSERT(a_length_of_rate, $past(rst_ni) && $stable(period_i) && $stable(armed_q[s])
        && $stable(cfg_rate_q[s]) && $stable(switch_rate_q[s])
        |-> frame_length_o[s] == index_t'(period_i >> rate_shift(rate_o[s])))
    `BBY_COVER(c_cursor_after_switch, armed_q[s] && after_switch_q[s])
  end
`endif
  // verilog_format: on

endmodule
