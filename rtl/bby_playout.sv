// Playout decisions and stream stop
//
// Each running stream has a cursor that only time moves. We send the cursor of
// one stream per cycle through the shared air-time pipeline, and once time has
// passed its gate we ask reorder what fills the positions whose gate has
// passed, with at most one decide per stream in flight. Releases and zero runs
// go to unpack as run commands and discarded chains go back to the cell
// manager. Clearing ENABLE walks the stream through draining, flushing and the
// radio stop before it shows stopped again. Configuration, enables, epoch and
// radio time are registered where they enter.

`include "bby_assert.svh"

module bby_playout
  import bby_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg_i,
    input  logic        [NUM_STREAMS-1:0] stream_enable_i,
    input  logic        [NUM_STREAMS-1:0] switch_armed_i,
    input  switch_cfg_t [NUM_STREAMS-1:0] switch_cfg_i,
    input  frame_t      [NUM_STREAMS-1:0] switch_frame_i,
    input  epoch_t                        epoch_i,
    input  time_t                         time_now_i,
    output logic                          dec_valid_o,
    output decide_req_t                   dec_o,
    input  logic                          dec_ready_i,
    input  logic                          dec_rsp_valid_i,
    input  decide_rsp_t                   dec_rsp_i,
    output logic                          cmd_valid_o,
    output stream_t                       cmd_stream_o,
    output run_cmd_t                      cmd_o,
    input  logic        [NUM_STREAMS-1:0] cmd_room_i,
    output logic                          ret_valid_o,
    output chain_t                        ret_chain_o,
    input  logic                          ret_ready_i,
    output logic                          zero_valid_o,
    output stream_t                       zero_stream_o,
    output logic        [    INDEX_W-1:0] zero_count_o,
    output logic                          discard_valid_o,
    output stream_t                       discard_stream_o,
    output logic        [NUM_STREAMS-1:0] unpack_drop_o,
    input  logic        [NUM_STREAMS-1:0] unpack_idle_i,
    input  logic        [NUM_STREAMS-1:0] window_busy_i,
    output logic        [NUM_STREAMS-1:0] radio_run_o,
    input  logic        [NUM_STREAMS-1:0] radio_run_ack_i,
    output logic        [NUM_STREAMS-1:0] stream_active_o,
    output logic        [NUM_STREAMS-1:0] stream_stopped_o
);

  localparam int unsigned RUN_W = $clog2(ZERO_RUN_MAX) + 1;
  localparam int unsigned GATE_OFFSET_W = TA_W + 2;
  localparam int unsigned INDEX_HALF_W = INDEX_W / 2;

  typedef enum logic [2:0] {
    STATE_STOPPED    = 3'd0,
    STATE_RUNNING    = 3'd1,
    STATE_DRAINING   = 3'd2,
    STATE_FLUSHING   = 3'd3,
    STATE_RADIO_STOP = 3'd4
  } stream_state_e;

  typedef logic signed [GATE_OFFSET_W-1:0] gate_offset_t;

  // Index sum as two 12-bit halves with the high half picked by the low
  // carry. A 24-bit ripple carry takes most of a cycle at the slow corner.
  function automatic index_t add_select(index_t a, index_t b, logic carry_in);
    logic [INDEX_HALF_W:0] low;
    logic [INDEX_W-INDEX_HALF_W-1:0] high;
    logic [INDEX_W-INDEX_HALF_W-1:0] high_carry;
    low = {1'b0, a[INDEX_HALF_W-1:0]} + {1'b0, b[INDEX_HALF_W-1:0]} + (INDEX_HALF_W + 1)'(carry_in);
    high = a[INDEX_W-1:INDEX_HALF_W] + b[INDEX_W-1:INDEX_HALF_W];
    high_carry = a[INDEX_W-1:INDEX_HALF_W] + b[INDEX_W-1:INDEX_HALF_W] + 1'b1;
    return {low[INDEX_HALF_W] ? high_carry : high, low[INDEX_HALF_W-1:0]};
  endfunction

  stream_state_e [NUM_STREAMS-1:0] state_d, state_q;
  frame_t [NUM_STREAMS-1:0] cursor_frame_d, cursor_frame_q;
  index_t [NUM_STREAMS-1:0] cursor_index_d, cursor_index_q;
  logic [NUM_STREAMS-1:0] busy_d, busy_q;
  logic [NUM_STREAMS-1:0] pending;
  logic [NUM_STREAMS-1:0] flush_done;

  // Border registers
  frame_t [NUM_STREAMS-1:0] arm_frame_q;
  logic [NUM_STREAMS-1:0][TA_W-1:0] timing_advance_q;
  logic [NUM_STREAMS-1:0][LIMIT_W-1:0] late_limit_q;
  logic [NUM_STREAMS-1:0] enable_q;
  epoch_t epoch_q;
  time_t time_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_frame_q      <= '0;
      timing_advance_q <= '0;
      late_limit_q     <= '0;
      enable_q         <= '0;
      epoch_q          <= '0;
      time_now_q       <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        arm_frame_q[s]      <= stream_cfg_i[s].arm_frame;
        timing_advance_q[s] <= stream_cfg_i[s].timing_advance;
        late_limit_q[s]     <= stream_cfg_i[s].late_limit;
      end
      enable_q   <= stream_enable_i;
      epoch_q    <= epoch_i;
      time_now_q <= time_now_i;
    end
  end

  // Gate offset of each stream
  //
  // The gate of a position is its air time plus TA - late limit + G, and we
  // hand that whole offset to the air-time pipeline.
  gate_offset_t [NUM_STREAMS-1:0] gate_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_offset_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        gate_offset_q[s] <= GATE_OFFSET_W'(timing_advance_q[s]) - GATE_OFFSET_W'(late_limit_q[s])
            + GATE_OFFSET_W'(ZERO_FILL_GUARD);
      end
    end
  end

  // Rate and samples of each cursor's frame
  rate_e [NUM_STREAMS-1:0] frame_rate;
  index_t [NUM_STREAMS-1:0] frame_length;
  logic [NUM_STREAMS-1:0] at_switch;

  // Return queue room
  logic return_full;
  logic return_empty;

  // Issue
  logic [NUM_STREAMS-1:0] issue_request;
  logic [NUM_STREAMS-1:0] issue_grant;
  logic issue_fire;
  stream_t issue_stream;
  logic issue_flush;
  frame_t issue_frame;
  index_t issue_index;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      issue_request[s] = !busy_q[s] && cmd_room_i[s] &&
          (state_q[s] == STATE_RUNNING || state_q[s] == STATE_FLUSHING);
    end
    if (return_full) begin
      issue_request = '0;
    end
  end

  bby_arbiter #(
      .REQUESTERS(NUM_STREAMS)
  ) u_issue_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (issue_request),
      .advance_i    (1'b1),
      .grant_o      (issue_grant),
      .grant_valid_o(issue_fire),
      .grant_index_o(issue_stream)
  );

  // Cursor of the issued stream
  always_comb begin
    issue_frame = '0;
    issue_index = '0;
    issue_flush = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (issue_grant[s]) begin
        issue_frame |= cursor_frame_q[s];
        issue_index |= cursor_index_q[s];
        issue_flush |= state_q[s] == STATE_FLUSHING;
      end
    end
  end

  logic gate_issue_q;
  stream_t gate_stream_q;
  frame_t gate_frame_q;
  index_t gate_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_issue_q  <= 1'b0;
      gate_stream_q <= '0;
      gate_frame_q  <= '0;
      gate_index_q  <= '0;
    end else begin
      gate_issue_q <= issue_fire && !issue_flush;
      if (issue_fire) begin
        gate_stream_q <= issue_stream;
        gate_frame_q  <= issue_frame;
        gate_index_q  <= issue_index;
      end
    end
  end

  // Samples left in the cursor's frame, a cycle behind the cursor. A stream
  // is issued no earlier than the cycle its cursor moves, so the gate stage
  // one cycle later already sees the new value.
  index_t [NUM_STREAMS-1:0] remaining_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        remaining_q[s] <= add_select(frame_length[s], ~cursor_index_q[s], 1'b1);
      end
    end
  end

  // Gate
  logic distance_valid;
  stream_t distance_stream;
  logic gate_open;
  logic gate_reject;
  logic [RUN_W-1:0] ready_count;

  bby_playout_gate #(
      .OFFSET_W(GATE_OFFSET_W),
      .RUN_W   (RUN_W)
  ) u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (gate_issue_q),
      .stream_i     (gate_stream_q),
      .frame_i      (gate_frame_q),
      .index_i      (gate_index_q),
      .rate_i       (frame_rate[gate_stream_q]),
      .offset_i     (gate_offset_q[gate_stream_q]),
      .remaining_i  (remaining_q[gate_stream_q]),
      .epoch_i      (epoch_q),
      .time_now_i   (time_now_q),
      .valid_o      (distance_valid),
      .stream_o     (distance_stream),
      .open_o       (gate_open),
      .ready_count_o(ready_count)
  );

  assign gate_reject = distance_valid && !(gate_open && state_q[distance_stream] == STATE_RUNNING);

  // Decide request
  logic gate_pass;

  assign gate_pass = distance_valid && !gate_reject;

  bby_playout_decide #(
      .RUN_W(RUN_W)
  ) u_decide (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cursor_frame_i(cursor_frame_q),
      .cursor_index_i(cursor_index_q),
      .flush_i       (issue_flush),
      .flush_stream_i(issue_stream),
      .ready_i       (gate_pass),
      .ready_stream_i(distance_stream),
      .ready_count_i (ready_count),
      .pending_o     (pending),
      .dec_valid_o   (dec_valid_o),
      .dec_o         (dec_o),
      .dec_ready_i   (dec_ready_i)
  );

  // Cursor of the answered stream
  index_t response_cursor_q;
  index_t response_count_q;
  index_t response_remaining_q;
  frame_t response_next_frame_q;
  logic   response_at_switch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_cursor_q     <= '0;
      response_count_q      <= '0;
      response_remaining_q  <= '0;
      response_next_frame_q <= '0;
      response_at_switch_q  <= 1'b0;
    end else begin
      if (dec_rsp_valid_i) begin
        response_cursor_q <= cursor_index_q[dec_rsp_i.stream];
        response_at_switch_q <= at_switch[dec_rsp_i.stream];
        response_count_q <= dec_rsp_i.outcome == DECIDE_RELEASE ? index_t'(dec_rsp_i.body.count) :
            dec_rsp_i.zero_count;
        response_remaining_q <= remaining_q[dec_rsp_i.stream];
        response_next_frame_q <= cursor_frame_q[dec_rsp_i.stream] + frame_t'(1);
      end
    end
  end

  // Decide response
  logic [NUM_STREAMS-1:0] running;
  logic [NUM_STREAMS-1:0] flushing;
  logic start_of_frame;
  logic switch_flag;
  logic advance;
  logic decision;
  stream_t response_stream;
  logic done_valid;
  stream_t done_stream;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      running[s]  = state_q[s] == STATE_RUNNING;
      flushing[s] = state_q[s] == STATE_FLUSHING;
    end
  end

  assign start_of_frame = response_cursor_q == '0;
  assign switch_flag = start_of_frame && response_at_switch_q;

  bby_playout_result u_result (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .running_i        (running),
      .flushing_i       (flushing),
      .reserve_i        (issue_fire),
      .unreserve_i      (gate_reject),
      .return_full_o    (return_full),
      .return_empty_o   (return_empty),
      .dec_rsp_valid_i  (dec_rsp_valid_i),
      .dec_rsp_i        (dec_rsp_i),
      .start_of_frame_i (start_of_frame),
      .switch_flag_i    (switch_flag),
      .run_valid_o      (advance),
      .decision_o       (decision),
      .response_stream_o(response_stream),
      .flush_done_o     (flush_done),
      .done_valid_o     (done_valid),
      .done_stream_o    (done_stream),
      .cmd_valid_o      (cmd_valid_o),
      .cmd_stream_o     (cmd_stream_o),
      .cmd_o            (cmd_o),
      .zero_valid_o     (zero_valid_o),
      .zero_stream_o    (zero_stream_o),
      .zero_count_o     (zero_count_o),
      .discard_valid_o  (discard_valid_o),
      .discard_stream_o (discard_stream_o),
      .ret_valid_o      (ret_valid_o),
      .ret_chain_o      (ret_chain_o),
      .ret_ready_i      (ret_ready_i)
  );

  // Cursor move, a cycle after the run
  logic   advance_valid_q;
  index_t advance_index_q;
  logic   advance_wrap_q;
  frame_t advance_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_valid_q <= 1'b0;
      advance_index_q <= '0;
      advance_wrap_q  <= 1'b0;
      advance_frame_q <= '0;
    end else begin
      // The sums follow the answer register, which holds still between
      // answers, so they need no enable.
      advance_valid_q <= advance;
      advance_index_q <= add_select(response_cursor_q, response_count_q, 1'b0);
      // A run never passes the frame end, so it reaches it exactly when it
      // covers all samples left
      advance_wrap_q  <= response_count_q == response_remaining_q;
      advance_frame_q <= response_next_frame_q;
    end
  end

  // Cursor frame loads, for the rate of the cursor's frame
  logic [NUM_STREAMS-1:0] cursor_start;
  logic [NUM_STREAMS-1:0] cursor_wrap;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      cursor_start[s] = state_q[s] == STATE_STOPPED && enable_q[s];
      cursor_wrap[s]  = advance_valid_q && advance_wrap_q && done_stream == stream_t'(s);
    end
  end

  bby_playout_rate u_rate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stream_cfg_i  (stream_cfg_i),
      .switch_armed_i(switch_armed_i),
      .switch_cfg_i  (switch_cfg_i),
      .switch_frame_i(switch_frame_i),
      .period_i      (epoch_i.period),
      .frame_now_i   (epoch_q.frame),
      .cursor_start_i(cursor_start),
      .cursor_wrap_i (cursor_wrap),
      .next_frame_i  (advance_frame_q),
      .cursor_frame_i(cursor_frame_q),
      .rate_o        (frame_rate),
      .frame_length_o(frame_length),
      .at_switch_o   (at_switch)
  );

  // Per-stream state, cursor and decide tracking
  always_comb begin
    state_d        = state_q;
    cursor_frame_d = cursor_frame_q;
    cursor_index_d = cursor_index_q;
    busy_d         = busy_q;

    if (issue_fire) begin
      busy_d[issue_stream] = 1'b1;
    end
    if (gate_reject) begin
      busy_d[distance_stream] = 1'b0;
    end

    if (advance_valid_q) begin
      if (advance_wrap_q) begin
        cursor_frame_d[done_stream] = advance_frame_q;
        cursor_index_d[done_stream] = '0;
      end else begin
        cursor_index_d[done_stream] = advance_index_q;
      end
    end
    if (done_valid) begin
      busy_d[done_stream] = 1'b0;
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      unique case (state_q[s])
        STATE_STOPPED: begin
          if (enable_q[s]) begin
            state_d[s]        = STATE_RUNNING;
            cursor_frame_d[s] = arm_frame_q[s];
            cursor_index_d[s] = '0;
          end
        end
        STATE_RUNNING: begin
          if (!enable_q[s]) begin
            state_d[s] = STATE_DRAINING;
          end
        end
        STATE_DRAINING: begin
          if (!window_busy_i[s] && !busy_q[s]) begin
            state_d[s] = STATE_FLUSHING;
          end
        end
        STATE_FLUSHING: begin
          if (flush_done[s]) begin
            state_d[s] = STATE_RADIO_STOP;
          end
        end
        STATE_RADIO_STOP: begin
          if (unpack_idle_i[s] && !radio_run_ack_i[s] && !busy_q[s] && return_empty) begin
            state_d[s] = STATE_STOPPED;
          end
        end
        default: state_d[s] = STATE_STOPPED;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {NUM_STREAMS{STATE_STOPPED}};
      cursor_frame_q <= '0;
      cursor_index_q <= '0;
      busy_q         <= '0;
    end else begin
      state_q        <= state_d;
      cursor_frame_q <= cursor_frame_d;
      cursor_index_q <= cursor_index_d;
      busy_q         <= busy_d;
    end
  end

  // Stream control outputs
  //
  // The radio side's run level falls as the stop starts, while the FIFO still
  // holds samples for every strobe until the clear arrives. It crosses to the
  // radio clock, so it comes straight from a register.
  logic [NUM_STREAMS-1:0] radio_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      radio_run_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        radio_run_q[s] <= state_d[s] == STATE_RUNNING;
      end
    end
  end

  assign radio_run_o = radio_run_q;

  // The drop to unpack leaves from a flop of its own, decoded from the next
  // state, because unpack's drop return path is long.
  logic [NUM_STREAMS-1:0] unpack_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpack_drop_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        unpack_drop_q[s] <= state_d[s] == STATE_DRAINING || state_d[s] == STATE_FLUSHING ||
            state_d[s] == STATE_RADIO_STOP;
      end
    end
  end

  assign unpack_drop_o = unpack_drop_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_active_o[s] = state_q[s] == STATE_RUNNING;
      stream_stopped_o[s] = state_q[s] == STATE_STOPPED;
    end
  end

  // verilog_format: off
  // Decides in flight per stream, counted from request to response
`ifndef SYNTHESIS
  logic [NUM_STREAMS-1:0][1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        outstanding_q[s] <= outstanding_q[s] +
            2'(dec_valid_o && dec_ready_i && dec_o.stream == stream_t'(s)) -
            2'(dec_rsp_valid_i && dec_rsp_i.stream == stream_t'(s));
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    `BBY_ASSERT(a_one_in_flight, outstanding_q[s] <= 2'd1)
    `BBY_ASSERT(a_response_expected,
        dec_rsp_valid_i && dec_rsp_i.stream == stream_t'(s) |-> outstanding_q[s] == 2'd1)
    `BBY_ASSERT(a_pending_busy, pending[s] |-> busy_q[s])
    `BBY_ASSERT(a_stopped_quiet,
        stream_stopped_o[s] |-> !busy_q[s] && !radio_run_o[s] && !unpack_drop_o[s])
    `BBY_ASSERT(a_run_with_state, radio_run_o[s] == (state_q[s] == STATE_RUNNING))
    `BBY_ASSERT(a_drop_with_state,
        unpack_drop_o[s] == (state_q[s] inside {STATE_DRAINING, STATE_FLUSHING, STATE_RADIO_STOP}))
    `BBY_ASSERT(a_cursor_loads,
        cursor_frame_d[s] != cursor_frame_q[s] |-> cursor_start[s] || cursor_wrap[s])
    `BBY_ASSERT(a_cursor_in_frame,
        state_q[s] == STATE_RUNNING |-> cursor_index_q[s] < frame_length[s])
  end
`endif

  `BBY_ASSERT(a_advance_in_frame,
      advance_valid_q |-> advance_index_q <= frame_length[done_stream])
  `BBY_ASSERT(a_advance_wrap,
      advance_valid_q |-> advance_wrap_q == (advance_index_q >= frame_length[done_stream]))
  `BBY_ASSERT(a_known,
      !$isunknown({dec_valid_o, cmd_valid_o, ret_valid_o, zero_valid_o, discard_valid_o}))

  // Decision time
  //
  // Each decision of a stream that is not held back must come within
  // max(gate + 64, previous decision + 56) radio cycles. We count packet
  // cycles from the previous decision's response or from the last poll that
  // still found the gate closed, and that poll sees radio time at most nine
  // cycles late. 56 packet cycles plus six for the counters are 51 radio
  // cycles. Waits that reorder adds beyond its nominal timing (a request held
  // more than three cycles, an answer later than seven) extend the bound.
`ifndef SYNTHESIS
  localparam int unsigned NEXT_DECISION_CYCLES = 56;
  localparam int unsigned GATE_DECISION_CYCLES = 56;
  localparam int unsigned DEC_HOLD_NOMINAL = 3;
  localparam int unsigned DEC_ANSWER_NOMINAL = 7;

  int unsigned cycle_q;
  int unsigned dec_hold_q;
  int unsigned answer_age_q[NUM_STREAMS];
  int unsigned extra_q[NUM_STREAMS];
  int unsigned last_decision_q[NUM_STREAMS];
  int unsigned last_closed_q[NUM_STREAMS];
  logic [NUM_STREAMS-1:0] closed_seen_q;
  logic [NUM_STREAMS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q         <= 0;
      dec_hold_q      <= 0;
      answer_age_q    <= '{default: 0};
      extra_q         <= '{default: 0};
      last_decision_q <= '{default: 0};
      last_closed_q   <= '{default: 0};
      closed_seen_q   <= '0;
      held_q          <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      dec_hold_q <= (dec_valid_o && !dec_ready_i) ? dec_hold_q + 1 : 0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (outstanding_q[s] != '0 || (dec_valid_o && dec_ready_i && dec_o.stream == stream_t'(s)))
        begin
          answer_age_q[s] <= answer_age_q[s] + 1;
        end else begin
          answer_age_q[s] <= 0;
        end
        if (state_q[s] == STATE_STOPPED || (decision && response_stream == stream_t'(s))) begin
          extra_q[s]         <= 0;
          last_decision_q[s] <= cycle_q;
          closed_seen_q[s]   <= 1'b0;
          held_q[s]          <= 1'b0;
        end else begin
          extra_q[s] <= extra_q[s] + int'(dec_valid_o && !dec_ready_i
              && dec_hold_q >= DEC_HOLD_NOMINAL) + int'(answer_age_q[s] > DEC_ANSWER_NOMINAL);
          if (distance_valid && gate_reject && distance_stream == stream_t'(s)) begin
            last_closed_q[s] <= cycle_q - 2;
            closed_seen_q[s] <= 1'b1;
          end
          if (state_q[s] == STATE_RUNNING && !busy_q[s] && (!cmd_room_i[s] || return_full))
          begin
            held_q[s] <= 1'b1;
          end
        end
      end
    end
  end
`endif

  `BBY_ASSERT(a_decided_in_time,
      decision && !held_q[response_stream] |->
      cycle_q - last_decision_q[response_stream]
          <= NEXT_DECISION_CYCLES + extra_q[response_stream]
      || (closed_seen_q[response_stream] && cycle_q - last_closed_q[response_stream]
          <= GATE_DECISION_CYCLES + extra_q[response_stream]))

  // Decisions by the gate and the stop sequence
  `BBY_COVER(c_decided_by_gate,
      decision && !held_q[response_stream] && closed_seen_q[response_stream])

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_cover
    `BBY_COVER(c_stop_sequence, state_q[s] == STATE_RADIO_STOP ##1 state_q[s] == STATE_STOPPED)
  end
`endif
  // verilog_format: on

endmodule
