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

  localparam int unsigned RETURN_DEPTH = NUM_STREAMS;
  localparam int unsigned RETURN_COUNT_W = $clog2(RETURN_DEPTH) + 1;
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
  logic [NUM_STREAMS-1:0] pending_d, pending_q;
  logic [NUM_STREAMS-1:0] pending_stopping_d, pending_stopping_q;
  logic [NUM_STREAMS-1:0][RUN_W-1:0] pending_count_d, pending_count_q;
  logic [NUM_STREAMS-1:0] flush_done;

  // Border registers
  rate_e [NUM_STREAMS-1:0] rate_q;
  frame_t [NUM_STREAMS-1:0] arm_frame_q;
  logic [NUM_STREAMS-1:0][TA_W-1:0] timing_advance_q;
  logic [NUM_STREAMS-1:0][LIMIT_W-1:0] late_limit_q;
  logic [NUM_STREAMS-1:0] enable_q;
  epoch_t epoch_q;
  time_t time_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q           <= {NUM_STREAMS{RATE_122M88}};
      arm_frame_q      <= '0;
      timing_advance_q <= '0;
      late_limit_q     <= '0;
      enable_q         <= '0;
      epoch_q          <= '0;
      time_now_q       <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        rate_q[s]           <= stream_cfg_i[s].rate;
        arm_frame_q[s]      <= stream_cfg_i[s].arm_frame;
        timing_advance_q[s] <= stream_cfg_i[s].timing_advance;
        late_limit_q[s]     <= stream_cfg_i[s].late_limit;
      end
      enable_q   <= stream_enable_i;
      epoch_q    <= epoch_i;
      time_now_q <= time_now_i;
    end
  end

  // Gate offset and samples per frame of each stream
  //
  // The gate of a position is its air time plus TA - late limit + G, and we
  // hand that whole offset to the air-time pipeline.
  gate_offset_t [NUM_STREAMS-1:0] gate_offset_q;
  index_t [NUM_STREAMS-1:0] frame_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_offset_q  <= '0;
      frame_length_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        gate_offset_q[s] <= GATE_OFFSET_W'(timing_advance_q[s]) - GATE_OFFSET_W'(late_limit_q[s])
            + GATE_OFFSET_W'(ZERO_FILL_GUARD);
        frame_length_q[s] <= index_t'(epoch_i.period >> rate_shift(rate_q[s]));
      end
    end
  end

  // Return queue
  logic [RETURN_COUNT_W-1:0] return_count;
  logic [RETURN_COUNT_W-1:0] return_reserved_d, return_reserved_q;
  logic return_pop;

  // Issue
  logic [NUM_STREAMS-1:0] issue_request;
  logic issue_fire;
  stream_t issue_stream;
  stream_t issue_last_q;
  logic issue_flush;
  logic [NUM_STREAMS-1:0] issue_after_q;
  logic [NUM_STREAMS-1:0] issue_after;
  logic [NUM_STREAMS-1:0] issue_eligible;
  logic [NUM_STREAMS-1:0] issue_grant;
  frame_t issue_frame;
  index_t issue_index;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      issue_request[s] = !busy_q[s] && cmd_room_i[s] &&
          (state_q[s] == STATE_RUNNING || state_q[s] == STATE_FLUSHING);
    end
    if (return_reserved_q >= RETURN_COUNT_W'(RETURN_DEPTH)) begin
      issue_request = '0;
    end
  end

  // Round-robin from a registered mask of the streams after the last one
  // issued, as for the decide request below
  always_comb begin
    logic [NUM_STREAMS-1:0] earlier;
    issue_eligible = (issue_request & issue_after_q) != '0 ? issue_request & issue_after_q :
        issue_request;
    earlier = '0;
    for (int s = 1; s < NUM_STREAMS; s++) begin
      earlier[s] = earlier[s-1] || issue_eligible[s-1];
    end
    issue_grant  = issue_eligible & ~earlier;
    issue_stream = '0;
    issue_frame  = '0;
    issue_index  = '0;
    issue_flush  = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (issue_grant[s]) begin
        issue_stream |= stream_t'(s);
        issue_frame |= cursor_frame_q[s];
        issue_index |= cursor_index_q[s];
        issue_flush |= state_q[s] == STATE_FLUSHING;
      end
    end
  end

  assign issue_fire = issue_request != '0;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (issue_fire) begin
        issue_after[s] = (issue_grant & ((NUM_STREAMS'(1) << s) - NUM_STREAMS'(1))) != '0;
      end else begin
        issue_after[s] = stream_t'(s) > issue_last_q;
      end
    end
  end

  // A flush decide skips the gate and waits one cycle to be queued
  logic flush_q;
  stream_t flush_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q        <= 1'b0;
      flush_stream_q <= '0;
    end else begin
      flush_q        <= issue_flush;
      flush_stream_q <= issue_stream;
    end
  end

  logic gate_issue_q;
  stream_t gate_stream_q;
  frame_t gate_frame_q;
  index_t gate_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_last_q  <= '0;
      issue_after_q <= {{(NUM_STREAMS - 1) {1'b1}}, 1'b0};
      gate_issue_q  <= 1'b0;
      gate_stream_q <= '0;
      gate_frame_q  <= '0;
      gate_index_q  <= '0;
    end else begin
      issue_after_q <= issue_after;
      gate_issue_q  <= issue_fire && !issue_flush;
      if (issue_fire) begin
        issue_last_q  <= issue_stream;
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
        remaining_q[s] <= add_select(frame_length_q[s], ~cursor_index_q[s], 1'b1);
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
      .rate_i       (rate_q[gate_stream_q]),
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
  //
  // The round-robin keeps a registered mask of the streams after the last one
  // sent, and the one-hot grant selects the request fields by AND-OR. The
  // mask is reloaded from the last stream whenever nothing is sent, so it
  // never drifts from it.
  logic [NUM_STREAMS-1:0] send_after_q;
  logic [NUM_STREAMS-1:0] send_after;
  logic [NUM_STREAMS-1:0] send_request;
  logic [NUM_STREAMS-1:0] send_grant;
  logic send_load;
  stream_t send_stream;
  stream_t send_last_q;
  logic dec_valid_q;
  decide_req_t dec_q;
  decide_req_t send_fields;

  always_comb begin
    logic [NUM_STREAMS-1:0] earlier;
    send_request = (pending_q & send_after_q) != '0 ? pending_q & send_after_q : pending_q;
    earlier = '0;
    for (int s = 1; s < NUM_STREAMS; s++) begin
      earlier[s] = earlier[s-1] || send_request[s-1];
    end
    send_grant  = send_request & ~earlier;
    send_stream = '0;
    send_fields = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (send_grant[s]) begin
        send_stream |= stream_t'(s);
        send_fields.frame |= cursor_frame_q[s];
        send_fields.index |= cursor_index_q[s];
        send_fields.ready_count |= INDEX_W'(pending_count_q[s]);
        send_fields.stopping |= pending_stopping_q[s];
      end
    end
    send_fields.stream = send_stream;
  end

  // The request register is loaded only when empty, which keeps reorder's
  // ready out of its enables at the cost of one idle cycle per decide.
  assign send_load = pending_q != '0 && !dec_valid_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (send_load) begin
        send_after[s] = (send_grant & ((NUM_STREAMS'(1) << s) - NUM_STREAMS'(1))) != '0;
      end else begin
        send_after[s] = stream_t'(s) > send_last_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q  <= 1'b0;
      dec_q        <= '0;
      send_last_q  <= '0;
      send_after_q <= {{(NUM_STREAMS - 1) {1'b1}}, 1'b0};
    end else begin
      send_after_q <= send_after;
      if (send_load) begin
        dec_valid_q <= 1'b1;
        send_last_q <= send_stream;
        dec_q       <= send_fields;
      end else if (dec_ready_i) begin
        dec_valid_q <= 1'b0;
      end
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign dec_o       = dec_q;

  // Decide response
  logic response_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The empty flag is reorder's own and playout does not need it.
  decide_rsp_t response_q;
  // verilator lint_on UNUSEDSIGNAL

  index_t response_cursor_q;
  index_t response_count_q;
  index_t response_remaining_q;
  frame_t response_next_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q      <= 1'b0;
      response_q            <= '0;
      response_cursor_q     <= '0;
      response_count_q      <= '0;
      response_remaining_q  <= '0;
      response_next_frame_q <= '0;
    end else begin
      response_valid_q <= dec_rsp_valid_i;
      if (dec_rsp_valid_i) begin
        response_q <= dec_rsp_i;
        response_cursor_q <= cursor_index_q[dec_rsp_i.stream];
        response_count_q <= dec_rsp_i.outcome == DECIDE_RELEASE ? index_t'(dec_rsp_i.body.count) :
            dec_rsp_i.zero_count;
        response_remaining_q <= remaining_q[dec_rsp_i.stream];
        response_next_frame_q <= cursor_frame_q[dec_rsp_i.stream] + frame_t'(1);
      end
    end
  end

  // Response outcome
  //
  // A release that lands after the stop began goes back to the cell manager
  // as a discard, since unpack is already dropping the stream.
  stream_t response_stream;
  logic response_running;
  logic response_flushing;
  logic push_data;
  logic push_zero;
  logic push_return;
  logic advance;
  logic start_of_frame;

  assign response_stream = response_q.stream;
  assign response_running = state_q[response_stream] == STATE_RUNNING;
  assign response_flushing = state_q[response_stream] == STATE_FLUSHING;
  assign start_of_frame = response_cursor_q == '0;
  assign push_data = response_valid_q && response_running && response_q.outcome == DECIDE_RELEASE;
  assign push_zero = response_valid_q && response_running && response_q.outcome == DECIDE_ZERO;
  assign push_return = response_valid_q && (response_q.outcome == DECIDE_DISCARD ||
      (response_q.outcome == DECIDE_RELEASE && !response_running));
  assign advance = push_data || push_zero;

  always_comb begin
    flush_done = '0;
    if (response_valid_q && response_flushing && response_q.outcome == DECIDE_NONE) begin
      flush_done[response_stream] = 1'b1;
    end
  end

  logic cmd_valid_q;
  stream_t cmd_stream_q;
  run_cmd_t cmd_q;
  logic zero_valid_q;
  logic [INDEX_W-1:0] zero_count_q;
  logic discard_valid_q;
  logic done_valid_q;
  stream_t done_stream_q;
  logic advance_valid_q;
  index_t advance_index_q;
  logic advance_wrap_q;
  frame_t advance_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q     <= 1'b0;
      cmd_stream_q    <= '0;
      cmd_q           <= '0;
      zero_valid_q    <= 1'b0;
      zero_count_q    <= '0;
      discard_valid_q <= 1'b0;
      done_valid_q    <= 1'b0;
      done_stream_q   <= '0;
      advance_valid_q <= 1'b0;
      advance_index_q <= '0;
      advance_wrap_q  <= 1'b0;
      advance_frame_q <= '0;
    end else begin
      cmd_valid_q     <= push_data || push_zero;
      zero_valid_q    <= push_zero;
      discard_valid_q <= push_return;
      done_valid_q    <= response_valid_q;
      advance_valid_q <= advance;
      if (response_valid_q) begin
        cmd_stream_q         <= response_stream;
        done_stream_q        <= response_stream;
        cmd_q.kind           <= push_zero ? RUN_ZERO : RUN_DATA;
        cmd_q.start_of_frame <= start_of_frame;
        cmd_q.count          <= push_zero ? count_t'(response_q.zero_count) : response_q.body.count;
        cmd_q.packing        <= response_q.body.packing;
        cmd_q.chain          <= push_zero ? '0 : response_q.body.chain;
        zero_count_q         <= response_q.zero_count;
        advance_index_q      <= add_select(response_cursor_q, response_count_q, 1'b0);
        // A run never passes the frame end, so it reaches it exactly when it
        // covers all samples left
        advance_wrap_q       <= response_count_q == response_remaining_q;
        advance_frame_q      <= response_next_frame_q;
      end
    end
  end

  assign cmd_valid_o      = cmd_valid_q;
  assign cmd_stream_o     = cmd_stream_q;
  assign cmd_o            = cmd_q;
  assign zero_valid_o     = zero_valid_q;
  assign zero_stream_o    = done_stream_q;
  assign zero_count_o     = zero_count_q;
  assign discard_valid_o  = discard_valid_q;
  assign discard_stream_o = done_stream_q;

  // Return queue
  bby_playout_return #(
      .DEPTH (RETURN_DEPTH),
      .FILL_W(RETURN_COUNT_W)
  ) u_return (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_return),
      .push_chain_i(response_q.body.chain),
      .pop_o       (return_pop),
      .count_o     (return_count),
      .ret_valid_o (ret_valid_o),
      .ret_chain_o (ret_chain_o),
      .ret_ready_i (ret_ready_i)
  );

  // Every decide holds a return slot until it retires, so a burst of discards
  // never finds the queue full.
  always_comb begin
    return_reserved_d = return_reserved_q;
    if (issue_fire) begin
      return_reserved_d = return_reserved_d + RETURN_COUNT_W'(1);
    end
    if (gate_reject) begin
      return_reserved_d = return_reserved_d - RETURN_COUNT_W'(1);
    end
    if (response_valid_q && !push_return) begin
      return_reserved_d = return_reserved_d - RETURN_COUNT_W'(1);
    end
    if (return_pop) begin
      return_reserved_d = return_reserved_d - RETURN_COUNT_W'(1);
    end
  end

  // Per-stream state, cursor and decide tracking
  always_comb begin
    state_d            = state_q;
    cursor_frame_d     = cursor_frame_q;
    cursor_index_d     = cursor_index_q;
    busy_d             = busy_q;
    pending_d          = pending_q;
    pending_stopping_d = pending_stopping_q;
    pending_count_d    = pending_count_q;

    if (issue_fire) begin
      busy_d[issue_stream] = 1'b1;
    end
    if (flush_q) begin
      pending_d[flush_stream_q]          = 1'b1;
      pending_stopping_d[flush_stream_q] = 1'b1;
      pending_count_d[flush_stream_q]    = RUN_W'(1);
    end

    if (distance_valid) begin
      if (gate_reject) begin
        busy_d[distance_stream] = 1'b0;
      end else begin
        pending_d[distance_stream]          = 1'b1;
        pending_stopping_d[distance_stream] = 1'b0;
        pending_count_d[distance_stream]    = ready_count;
      end
    end

    if (send_load) begin
      pending_d &= ~send_grant;
    end

    if (advance_valid_q) begin
      if (advance_wrap_q) begin
        cursor_frame_d[done_stream_q] = advance_frame_q;
        cursor_index_d[done_stream_q] = '0;
      end else begin
        cursor_index_d[done_stream_q] = advance_index_q;
      end
    end
    if (done_valid_q) begin
      busy_d[done_stream_q] = 1'b0;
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
          if (unpack_idle_i[s] && !radio_run_ack_i[s] && !busy_q[s] && return_count == '0) begin
            state_d[s] = STATE_STOPPED;
          end
        end
        default: state_d[s] = STATE_STOPPED;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= {NUM_STREAMS{STATE_STOPPED}};
      cursor_frame_q     <= '0;
      cursor_index_q     <= '0;
      busy_q             <= '0;
      pending_q          <= '0;
      pending_stopping_q <= '0;
      pending_count_q    <= '0;
      return_reserved_q  <= '0;
    end else begin
      state_q            <= state_d;
      cursor_frame_q     <= cursor_frame_d;
      cursor_index_q     <= cursor_index_d;
      busy_q             <= busy_d;
      pending_q          <= pending_d;
      pending_stopping_q <= pending_stopping_d;
      pending_count_q    <= pending_count_d;
      return_reserved_q  <= return_reserved_d;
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

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_active_o[s] = state_q[s] == STATE_RUNNING;
      stream_stopped_o[s] = state_q[s] == STATE_STOPPED;
      unpack_drop_o[s]    = state_q[s] == STATE_DRAINING || state_q[s] == STATE_FLUSHING ||
          state_q[s] == STATE_RADIO_STOP;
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
    `BBY_ASSERT(a_pending_busy, pending_q[s] |-> busy_q[s])
    `BBY_ASSERT(a_stopped_quiet,
        stream_stopped_o[s] |-> !busy_q[s] && !radio_run_o[s] && !unpack_drop_o[s])
    `BBY_ASSERT(a_run_with_state, radio_run_o[s] == (state_q[s] == STATE_RUNNING))
    `BBY_ASSERT(a_cursor_in_frame,
        state_q[s] == STATE_RUNNING |-> cursor_index_q[s] < frame_length_q[s])
  end
`endif

  `BBY_ASSERT(a_advance_in_frame,
      advance_valid_q |-> advance_index_q <= frame_length_q[done_stream_q])
  `BBY_ASSERT(a_advance_wrap,
      advance_valid_q |-> advance_wrap_q == (advance_index_q >= frame_length_q[done_stream_q]))
  `BBY_ASSERT(a_return_reserved,
      return_reserved_q <= RETURN_COUNT_W'(RETURN_DEPTH) && return_count <= return_reserved_q)
  `BBY_ASSERT(a_ready_count,
      dec_valid_o |-> dec_o.ready_count != '0 && dec_o.ready_count <= INDEX_W'(ZERO_RUN_MAX))
  `BBY_ASSERT(a_dec_stable, dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(dec_o))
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
  logic decision;

  assign decision = response_valid_q && response_running && response_q.outcome != DECIDE_NONE;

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
          if (state_q[s] == STATE_RUNNING && !busy_q[s] && (!cmd_room_i[s] ||
              return_reserved_q >= RETURN_COUNT_W'(RETURN_DEPTH))) begin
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

  // Decide outcomes and the stop sequence
  `BBY_COVER(c_release, push_data)
  `BBY_COVER(c_zero_run, push_zero)
  `BBY_COVER(c_zero_run_behind_stored, push_zero && !response_q.empty)
  `BBY_COVER(c_discard, push_return && response_q.outcome == DECIDE_DISCARD)
  `BBY_COVER(c_decided_by_gate,
      decision && !held_q[response_stream] && closed_seen_q[response_stream])

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_cover
    `BBY_COVER(c_stop_sequence, state_q[s] == STATE_RADIO_STOP ##1 state_q[s] == STATE_STOPPED)
  end
`endif
  // verilog_format: on

endmodule
