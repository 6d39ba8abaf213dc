// Rate of a message's own frame across hitless switches
//
// Each stream keeps the frames of its last two taken switches, each with the
// rate in force before it. When the window accepts a descriptor we copy its
// stream's switch state and boundaries into a register, and in the next cycle
// we place its frame against the armed switch frame and the boundaries, as
// frame distances from FRAME_NOW, to choose the rate of that frame. The
// boundaries' side of that placement is worked out a cycle ahead.
`include "bby_assert.svh"

module bby_window_rate
  import bby_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg_i,
    input  logic        [NUM_STREAMS-1:0] stream_active_i,
    input  logic        [NUM_STREAMS-1:0] switch_armed_i,
    input  switch_cfg_t [NUM_STREAMS-1:0] switch_cfg_i,
    input  frame_t      [NUM_STREAMS-1:0] switch_frame_i,
    input  logic        [NUM_STREAMS-1:0] switch_taken_i,
    input  frame_t                        frame_now_i,
    input  frame_t                        frame_next_i,
    input  logic                          pick_i,
    input  stream_t                       pick_stream_i,
    input  frame_t                        frame_i,
    output rate_e                         rate_o
);

  localparam int unsigned KEPT = 2;
  localparam frame_t HALF_RANGE = frame_t'(1) << (FRAME_W - 1);
  localparam frame_t QUARTER_RANGE = frame_t'(1) << (FRAME_W - 2);

  typedef struct packed {
    logic   valid;
    frame_t frame;
    rate_e  rate_before;
  } boundary_t;

  function automatic logic expired(frame_t boundary, frame_t now);
    frame_t behind;
    behind = now - boundary;
    return behind >= QUARTER_RANGE && behind < HALF_RANGE;
  endfunction

  // at_or_after with each frame's half of the range around FRAME_NOW given
  function automatic logic at_or_after_halves(frame_t frame, frame_t mark, logic frame_high,
                                              logic mark_high);
    if (frame_high == mark_high) begin
      return frame >= mark;
    end
    return !frame_high;
  endfunction

  // Kept boundaries, entry 0 the older
  //
  // Each boundary carries a flag that it has not expired against FRAME_NOW.
  // The flag is worked out against frame_next_i a cycle ahead and moves with
  // its boundary, because the window loads its epoch from the same wires in
  // the same cycle. That keeps the subtract off the epoch register's paths
  // to the kept boundaries and to the air time's rate.
  boundary_t [NUM_STREAMS-1:0][KEPT-1:0] kept_d, kept_q;
  logic [NUM_STREAMS-1:0][KEPT-1:0] alive_d, alive_q;
  logic [NUM_STREAMS-1:0][KEPT-1:0] kept_alive_next;
  logic [NUM_STREAMS-1:0] taken_alive_next;
  boundary_t [NUM_STREAMS-1:0] taken;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      taken_alive_next[s] = !expired(switch_frame_i[s], frame_next_i);
      for (int k = 0; k < KEPT; k++) begin
        kept_alive_next[s][k] = !expired(kept_q[s][k].frame, frame_next_i);
      end
    end
  end

  always_comb begin
    kept_d  = kept_q;
    alive_d = kept_alive_next;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      taken[s].valid = 1'b1;
      taken[s].frame = switch_frame_i[s];
      taken[s].rate_before = stream_cfg_i[s].rate;

      for (int k = 0; k < KEPT; k++) begin
        if (!alive_q[s][k]) begin
          kept_d[s][k].valid = 1'b0;
        end
      end
      if (!kept_d[s][0].valid) begin
        kept_d[s][0] = kept_d[s][1];
        alive_d[s][0] = alive_d[s][1];
        kept_d[s][1].valid = 1'b0;
      end

      if (switch_taken_i[s]) begin
        if (kept_d[s][0].valid) begin
          if (kept_d[s][1].valid) begin
            kept_d[s][0]  = kept_d[s][1];
            alive_d[s][0] = alive_d[s][1];
          end
          kept_d[s][1]  = taken[s];
          alive_d[s][1] = taken_alive_next[s];
        end else begin
          kept_d[s][0]  = taken[s];
          alive_d[s][0] = taken_alive_next[s];
        end
      end

      if (!stream_active_i[s]) begin
        kept_d[s]  = '0;
        alive_d[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q  <= '0;
      alive_q <= '0;
    end else begin
      kept_q  <= kept_d;
      alive_q <= alive_d;
    end
  end

  // Boundaries against the next FRAME_NOW
  //
  // The same holds for the flags of the rate choice. We place every stream's
  // switch frame and boundaries against frame_next_i here, which takes the
  // half compares off the path to the air time's rate.
  frame_t cut_next;
  logic [NUM_STREAMS-1:0] switch_high_q;
  logic [NUM_STREAMS-1:0][KEPT-1:0] kept_high_q;
  logic [NUM_STREAMS-1:0][KEPT-1:0] kept_live_q;

  assign cut_next = frame_next_i ^ HALF_RANGE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_high_q <= '0;
      kept_high_q   <= '0;
      kept_live_q   <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        switch_high_q[s] <= switch_frame_i[s] >= cut_next;
        for (int k = 0; k < KEPT; k++) begin
          kept_high_q[s][k] <= kept_q[s][k].frame >= cut_next;
          kept_live_q[s][k] <= kept_q[s][k].valid && kept_alive_next[s][k];
        end
      end
    end
  end

  // Switch state of the accepted descriptor's stream
  logic pick_q;
  stream_t pick_stream_q;
  logic pick_armed_q;
  frame_t pick_switch_frame_q;
  rate_e pick_switch_rate_q;
  rate_e pick_cfg_rate_q;
  boundary_t [KEPT-1:0] pick_kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b0;
    end else begin
      pick_q <= pick_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_stream_q       <= '0;
      pick_armed_q        <= 1'b0;
      pick_switch_frame_q <= '0;
      pick_switch_rate_q  <= RATE_122M88;
      pick_cfg_rate_q     <= RATE_122M88;
      pick_kept_q         <= '0;
    end else if (pick_i) begin
      pick_stream_q       <= pick_stream_i;
      pick_armed_q        <= switch_armed_i[pick_stream_i];
      pick_switch_frame_q <= switch_frame_i[pick_stream_i];
      pick_switch_rate_q  <= switch_cfg_i[pick_stream_i].rate;
      pick_cfg_rate_q     <= stream_cfg_i[pick_stream_i].rate;
      pick_kept_q         <= kept_q[pick_stream_i];
    end
  end

  // Rate of the frame
  //
  // A boundary that expires between the pick and now no longer counts, so
  // the choice follows FRAME_NOW of this cycle like the air time does. The
  // flags of the picked stream were loaded in the pick cycle, against this
  // cycle's FRAME_NOW and the same state that the pick registers took.
  logic frame_high;
  logic pick_switch_high;
  logic [KEPT-1:0] pick_kept_high;
  logic [KEPT-1:0] pick_kept_live;
  logic switch_applies;
  logic [KEPT-1:0] before_kept;

  assign frame_high = frame_i >= (frame_now_i ^ HALF_RANGE);
  assign pick_switch_high = switch_high_q[pick_stream_q];
  assign pick_kept_high = kept_high_q[pick_stream_q];
  assign pick_kept_live = kept_live_q[pick_stream_q];

  assign switch_applies = pick_armed_q && at_or_after_halves(
      frame_i, pick_switch_frame_q, frame_high, pick_switch_high
  );

  always_comb begin
    for (int k = 0; k < KEPT; k++) begin
      before_kept[k] = pick_kept_live[k] &&
          !at_or_after_halves(frame_i, pick_kept_q[k].frame, frame_high, pick_kept_high[k]);
    end
  end

  always_comb begin
    if (switch_applies) begin
      rate_o = pick_switch_rate_q;
    end else if (before_kept[0]) begin
      rate_o = pick_kept_q[0].rate_before;
    end else if (before_kept[1]) begin
      rate_o = pick_kept_q[1].rate_before;
    end else begin
      rate_o = pick_cfg_rate_q;
    end
  end

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  // The same choice from signed distances, formed the plain way
  function automatic logic signed [FRAME_W-1:0] distance(frame_t frame, frame_t now);
    return $signed(frame - now);
  endfunction

  rate_e plain_rate;

  always_comb begin
    plain_rate = pick_cfg_rate_q;
    for (int k = KEPT - 1; k >= 0; k--) begin
      if (pick_kept_q[k].valid && distance(frame_now_i, pick_kept_q[k].frame) < 16'sd16384
          && distance(frame_i, frame_now_i) < distance(pick_kept_q[k].frame, frame_now_i)) begin
        plain_rate = pick_kept_q[k].rate_before;
      end
    end
    if (pick_armed_q && distance(frame_i, frame_now_i) >= distance(pick_switch_frame_q, frame_now_i))
    begin
      plain_rate = pick_switch_rate_q;
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    `BBY_ASSERT(a_kept_packed, kept_q[s][1].valid |-> kept_q[s][0].valid)
    `BBY_ASSERT(a_kept_in_order, kept_q[s][1].valid |->
        distance(kept_q[s][0].frame, frame_now_i) < distance(kept_q[s][1].frame, frame_now_i))
    `BBY_ASSERT(a_taken_while_armed, switch_taken_i[s] |-> switch_armed_i[s])
    for (genvar k = 0; k < KEPT; k++) begin : g_kept_checks
      `BBY_ASSERT(a_alive_exact,
          kept_q[s][k].valid |-> alive_q[s][k] == !expired(kept_q[s][k].frame, frame_now_i))
    end
    `BBY_COVER(c_third_switch, switch_taken_i[s] && kept_q[s][1].valid)
  end
`endif

  `BBY_ASSERT(a_next_frame, pick_q |-> frame_now_i == $past(frame_next_i))

  `BBY_ASSERT(a_rate_plain, pick_q |-> rate_o == plain_rate)

  `BBY_COVER(c_rate_switch, switch_applies)
  `BBY_COVER(c_rate_older, !switch_applies && before_kept[0])
  `BBY_COVER(c_rate_newer, !switch_applies && !before_kept[0] && before_kept[1])
  // verilog_format: on

endmodule
