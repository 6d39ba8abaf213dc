// Playout decisions and stream stop
//
// Each running stream has a cursor that only time moves. We send the cursor of
// one stream per cycle through the shared air-time pipeline, and once time has
// passed its gate we ask reorder what fills the positions whose gate has
// passed, with at most one decide per stream in flight. Releases and zero runs
// go to unpack as run commands and discarded chains go back to the cell
// manager. Clearing ENABLE walks the stream through draining, flushing and the
// radio stop before it shows stopped again.

// verilator lint_off SYNCASYNCNET
// The reset also disables the assertions, which looks synchronous to lint.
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
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned RETURN_DEPTH = NUM_STREAMS;
  localparam int unsigned RETURN_PTR_W = $clog2(RETURN_DEPTH);
  localparam int unsigned RETURN_COUNT_W = RETURN_PTR_W + 1;
  localparam int unsigned RUN_W = $clog2(ZERO_RUN_MAX) + 1;

  typedef enum logic [2:0] {
    STATE_STOPPED    = 3'd0,
    STATE_RUNNING    = 3'd1,
    STATE_DRAINING   = 3'd2,
    STATE_FLUSHING   = 3'd3,
    STATE_RADIO_STOP = 3'd4
  } stream_state_e;

  // Values carried alongside the air-time pipeline
  typedef struct packed {
    stream_t            stream;
    rate_e              rate;
    logic [INDEX_W-1:0] remaining;
  } gate_side_t;

  function automatic logic [STREAM_W:0] round_robin(logic [NUM_STREAMS-1:0] request, stream_t last);
    logic    [STREAM_W:0] result;
    stream_t              candidate;
    result = '0;
    for (int step = NUM_STREAMS; step >= 1; step--) begin
      candidate = stream_t'(last + stream_t'(step));
      if (request[candidate]) begin
        result = {1'b1, candidate};
      end
    end
    return result;
  endfunction

  stream_state_e [NUM_STREAMS-1:0] state_d, state_q;
  frame_t [NUM_STREAMS-1:0] cursor_frame_d, cursor_frame_q;
  index_t [NUM_STREAMS-1:0] cursor_index_d, cursor_index_q;
  logic [NUM_STREAMS-1:0] busy_d, busy_q;
  logic [NUM_STREAMS-1:0] pending_d, pending_q;
  logic [NUM_STREAMS-1:0] pending_stopping_d, pending_stopping_q;
  logic [NUM_STREAMS-1:0][RUN_W-1:0] pending_count_d, pending_count_q;
  index_t [NUM_STREAMS-1:0] frame_length;
  logic   [NUM_STREAMS-1:0] flush_done;

  // Samples per frame
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_frame_length
    assign frame_length[s] = index_t'(epoch_i.period >> rate_shift(stream_cfg_i[s].rate));
  end

  // Return queue
  chain_t [RETURN_DEPTH-1:0] return_entry_q;
  logic [RETURN_PTR_W-1:0] return_head_q, return_tail_q;
  logic [RETURN_COUNT_W-1:0] return_count_q;
  logic [RETURN_COUNT_W-1:0] return_reserved_d, return_reserved_q;
  logic return_push;
  chain_t return_push_chain;
  logic return_pop;

  // Issue
  logic [NUM_STREAMS-1:0] issue_request;
  logic [STREAM_W:0] issue_pick;
  logic issue_fire;
  stream_t issue_stream;
  stream_t issue_last_q;
  logic issue_flush;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      issue_request[s] = !busy_q[s] && cmd_room_i[s] &&
          (state_q[s] == STATE_RUNNING || state_q[s] == STATE_FLUSHING);
    end
    if (return_reserved_q >= RETURN_COUNT_W'(RETURN_DEPTH)) begin
      issue_request = '0;
    end
  end

  assign issue_pick   = round_robin(issue_request, issue_last_q);
  assign issue_fire   = issue_pick[STREAM_W];
  assign issue_stream = issue_pick[STREAM_W-1:0];
  assign issue_flush  = issue_fire && state_q[issue_stream] == STATE_FLUSHING;

  logic gate_issue_q;
  stream_t gate_stream_q;
  frame_t gate_frame_q;
  index_t gate_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_last_q  <= '0;
      gate_issue_q  <= 1'b0;
      gate_stream_q <= '0;
      gate_frame_q  <= '0;
      gate_index_q  <= '0;
    end else begin
      gate_issue_q <= issue_fire && !issue_flush;
      if (issue_fire) begin
        issue_last_q  <= issue_stream;
        gate_stream_q <= issue_stream;
        gate_frame_q  <= cursor_frame_q[issue_stream];
        gate_index_q  <= cursor_index_q[issue_stream];
      end
    end
  end

  // Gate: air time
  rate_e gate_rate;
  gate_side_t side_in;
  gate_side_t [AIRTIME_LATENCY-1:0] side_q;
  time_t [AIRTIME_LATENCY-1:0] offset_q;
  logic air_valid;
  time_t air_time;

  assign gate_rate = stream_cfg_i[gate_stream_q].rate;
  assign side_in.stream = gate_stream_q;
  assign side_in.rate = gate_rate;
  assign side_in.remaining = frame_length[gate_stream_q] - gate_index_q;

  bby_airtime u_airtime (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (gate_issue_q),
      .frame_i         (gate_frame_q),
      .index_i         (gate_index_q),
      .rate_i          (gate_rate),
      .timing_advance_i(stream_cfg_i[gate_stream_q].timing_advance),
      .epoch_i         (epoch_i),
      .valid_o         (air_valid),
      .air_time_o      (air_time)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q   <= '0;
      offset_q <= '0;
    end else begin
      side_q <= {side_q[AIRTIME_LATENCY-2:0], side_in};
      offset_q <= {
        offset_q[AIRTIME_LATENCY-2:0],
        time_t'(ZERO_FILL_GUARD) - time_t'(stream_cfg_i[gate_stream_q].late_limit)
      };
    end
  end

  // Gate: threshold
  logic threshold_valid_q;
  gate_side_t threshold_side_q;
  time_t threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_valid_q <= 1'b0;
      threshold_side_q  <= '0;
      threshold_q       <= '0;
    end else begin
      threshold_valid_q <= air_valid;
      if (air_valid) begin
        threshold_side_q <= side_q[AIRTIME_LATENCY-1];
        threshold_q      <= air_time + offset_q[AIRTIME_LATENCY-1];
      end
    end
  end

  // Gate: distance to now
  logic distance_valid_q;
  gate_side_t distance_side_q;
  time_t distance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_valid_q <= 1'b0;
      distance_side_q  <= '0;
      distance_q       <= '0;
    end else begin
      distance_valid_q <= threshold_valid_q;
      if (threshold_valid_q) begin
        distance_side_q <= threshold_side_q;
        distance_q      <= time_now_i - threshold_q;
      end
    end
  end

  // Gate: ready count
  time_t distance_samples;
  logic gate_open;
  logic gate_reject;
  logic [RUN_W-1:0] run_by_time;
  logic [RUN_W-1:0] ready_count;

  assign distance_samples = distance_q >> rate_shift(distance_side_q.rate);
  assign gate_open = !distance_q[TIME_W-1];
  assign gate_reject = distance_valid_q && !(gate_open &&
      state_q[distance_side_q.stream] == STATE_RUNNING);

  always_comb begin
    if (distance_samples >= time_t'(ZERO_RUN_MAX) - time_t'(1)) begin
      run_by_time = RUN_W'(ZERO_RUN_MAX);
    end else begin
      run_by_time = RUN_W'(distance_samples) + RUN_W'(1);
    end
    if (distance_side_q.remaining < INDEX_W'(run_by_time)) begin
      ready_count = RUN_W'(distance_side_q.remaining);
    end else begin
      ready_count = run_by_time;
    end
  end

  // Decide request
  logic [STREAM_W:0] send_pick;
  logic send_load;
  stream_t send_stream;
  stream_t send_last_q;
  logic dec_valid_q;
  decide_req_t dec_q;

  assign send_pick   = round_robin(pending_q, send_last_q);
  assign send_load   = send_pick[STREAM_W] && (!dec_valid_q || dec_ready_i);
  assign send_stream = send_pick[STREAM_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_q       <= '0;
      send_last_q <= '0;
    end else begin
      if (send_load) begin
        dec_valid_q       <= 1'b1;
        send_last_q       <= send_stream;
        dec_q.stream      <= send_stream;
        dec_q.frame       <= cursor_frame_q[send_stream];
        dec_q.index       <= cursor_index_q[send_stream];
        dec_q.ready_count <= INDEX_W'(pending_count_q[send_stream]);
        dec_q.stopping    <= pending_stopping_q[send_stream];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_valid_q <= 1'b0;
      response_q       <= '0;
    end else begin
      response_valid_q <= dec_rsp_valid_i;
      if (dec_rsp_valid_i) begin
        response_q <= dec_rsp_i;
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
  index_t advance_count;
  logic start_of_frame;

  assign response_stream = response_q.stream;
  assign response_running = state_q[response_stream] == STATE_RUNNING;
  assign response_flushing = state_q[response_stream] == STATE_FLUSHING;
  assign start_of_frame = cursor_index_q[response_stream] == '0;
  assign push_data = response_valid_q && response_running && response_q.outcome == DECIDE_RELEASE;
  assign push_zero = response_valid_q && response_running && response_q.outcome == DECIDE_ZERO;
  assign push_return = response_valid_q && (response_q.outcome == DECIDE_DISCARD ||
      (response_q.outcome == DECIDE_RELEASE && !response_running));
  assign advance = push_data || push_zero;
  assign advance_count = push_data ? index_t'(response_q.body.count) : response_q.zero_count;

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
        advance_index_q      <= cursor_index_q[response_stream] + advance_count;
      end
    end
  end

  assign cmd_valid_o       = cmd_valid_q;
  assign cmd_stream_o      = cmd_stream_q;
  assign cmd_o             = cmd_q;
  assign zero_valid_o      = zero_valid_q;
  assign zero_stream_o     = done_stream_q;
  assign zero_count_o      = zero_count_q;
  assign discard_valid_o   = discard_valid_q;
  assign discard_stream_o  = done_stream_q;

  // Return queue
  assign return_push       = push_return;
  assign return_push_chain = response_q.body.chain;
  assign return_pop        = return_count_q != '0 && ret_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_entry_q <= '0;
      return_head_q  <= '0;
      return_tail_q  <= '0;
      return_count_q <= '0;
    end else begin
      if (return_push) begin
        return_entry_q[return_tail_q] <= return_push_chain;
        return_tail_q <= return_tail_q + RETURN_PTR_W'(1);
      end
      if (return_pop) begin
        return_head_q <= return_head_q + RETURN_PTR_W'(1);
      end
      return_count_q <= return_count_q + RETURN_COUNT_W'(return_push) - RETURN_COUNT_W'(return_pop);
    end
  end

  assign ret_valid_o = return_count_q != '0;
  assign ret_chain_o = return_entry_q[return_head_q];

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
    if (issue_flush) begin
      pending_d[issue_stream]          = 1'b1;
      pending_stopping_d[issue_stream] = 1'b1;
      pending_count_d[issue_stream]    = RUN_W'(1);
    end

    if (distance_valid_q) begin
      if (gate_reject) begin
        busy_d[distance_side_q.stream] = 1'b0;
      end else begin
        pending_d[distance_side_q.stream]          = 1'b1;
        pending_stopping_d[distance_side_q.stream] = 1'b0;
        pending_count_d[distance_side_q.stream]    = ready_count;
      end
    end

    if (send_load) begin
      pending_d[send_stream] = 1'b0;
    end

    if (advance_valid_q) begin
      if (advance_index_q >= frame_length[done_stream_q]) begin
        cursor_frame_d[done_stream_q] = cursor_frame_q[done_stream_q] + frame_t'(1);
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
          if (stream_enable_i[s]) begin
            state_d[s]        = STATE_RUNNING;
            cursor_frame_d[s] = stream_cfg_i[s].arm_frame;
            cursor_index_d[s] = '0;
          end
        end
        STATE_RUNNING: begin
          if (!stream_enable_i[s]) begin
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
          if (unpack_idle_i[s] && !radio_run_ack_i[s] && !busy_q[s] && return_count_q == '0) begin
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
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      stream_active_o[s] = state_q[s] == STATE_RUNNING;
      stream_stopped_o[s] = state_q[s] == STATE_STOPPED;
      radio_run_o[s]      = state_q[s] == STATE_RUNNING || state_q[s] == STATE_DRAINING ||
          state_q[s] == STATE_FLUSHING;
      unpack_drop_o[s]    = state_q[s] == STATE_DRAINING || state_q[s] == STATE_FLUSHING ||
          state_q[s] == STATE_RADIO_STOP;
    end
  end

`ifndef SYNTHESIS
  // Decides in flight per stream, counted from request to response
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
    a_one_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q[s] <= 2'd1);
    a_response_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        dec_rsp_valid_i && dec_rsp_i.stream == stream_t'(s) |-> outstanding_q[s] == 2'd1);
    a_pending_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[s] |-> busy_q[s]);
    a_stopped_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stream_stopped_o[s] |-> !busy_q[s] && !radio_run_o[s] && !unpack_drop_o[s]);
    a_cursor_in_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[s] == STATE_RUNNING |-> cursor_index_q[s] < frame_length[s]);
  end

  a_advance_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_valid_q |-> advance_index_q <= frame_length[done_stream_q]);
  a_return_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_push |-> return_count_q < RETURN_COUNT_W'(RETURN_DEPTH) || return_pop);
  a_return_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_reserved_q <= RETURN_COUNT_W'(RETURN_DEPTH) && return_count_q <= return_reserved_q);
  a_ready_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_o |-> dec_o.ready_count != '0 && dec_o.ready_count <= INDEX_W'(ZERO_RUN_MAX));
  a_dec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(
      dec_o
  ));
  a_ret_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(
      ret_chain_o
  ));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dec_valid_o, cmd_valid_o, ret_valid_o, zero_valid_o, discard_valid_o}
  ));

  // Decide outcomes and the stop sequence
  c_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_data);
  c_zero_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_zero);
  c_zero_run_behind_stored :
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_zero && !response_q.empty);
  c_discard :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    push_return && response_q.outcome == DECIDE_DISCARD);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_cover
    c_stop_sequence :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[s] == STATE_RADIO_STOP ##1 state_q[s] == STATE_STOPPED);
  end
`endif

endmodule
