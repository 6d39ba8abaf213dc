// Playout's handling of reorder's answers
//
// Each answer is registered and turned into a run command for unpack, a zero
// run count, a discarded chain or nothing, according to its outcome and to
// whether the stream still runs. Discarded chains wait in a small queue for
// the cell manager. Every decide holds a slot of that queue from its issue
// until it retires, so a burst of discards never finds the queue full.

`include "bby_assert.svh"

module bby_playout_result
  import bby_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [NUM_STREAMS-1:0] running_i,
    input  logic        [NUM_STREAMS-1:0] flushing_i,
    input  logic                          reserve_i,
    input  logic                          unreserve_i,
    output logic                          return_full_o,
    output logic                          return_empty_o,
    input  logic                          dec_rsp_valid_i,
    input  decide_rsp_t                   dec_rsp_i,
    input  logic                          start_of_frame_i,
    input  logic                          switch_flag_i,
    output logic                          run_valid_o,
    output logic                          decision_o,
    output stream_t                       response_stream_o,
    output logic        [NUM_STREAMS-1:0] flush_done_o,
    output logic                          done_valid_o,
    output stream_t                       done_stream_o,
    output logic                          cmd_valid_o,
    output stream_t                       cmd_stream_o,
    output run_cmd_t                      cmd_o,
    output logic                          zero_valid_o,
    output stream_t                       zero_stream_o,
    output logic        [    INDEX_W-1:0] zero_count_o,
    output logic                          discard_valid_o,
    output stream_t                       discard_stream_o,
    output logic                          ret_valid_o,
    output chain_t                        ret_chain_o,
    input  logic                          ret_ready_i
);

  localparam int unsigned RETURN_DEPTH = NUM_STREAMS;
  localparam int unsigned RETURN_COUNT_W = $clog2(RETURN_DEPTH + 1);

  // Answer register
  logic response_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The empty flag and the message position are reorder's own and are not
  // needed here.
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

  // Outcome
  //
  // A release that lands after the stop began goes back to the cell manager
  // as a discard, since unpack is already dropping the stream.
  stream_t response_stream;
  logic response_running;
  logic push_data;
  logic push_zero;
  logic push_return;

  assign response_stream = response_q.stream;
  assign response_running = running_i[response_stream];
  assign push_data = response_valid_q && response_running && response_q.outcome == DECIDE_RELEASE;
  assign push_zero = response_valid_q && response_running && response_q.outcome == DECIDE_ZERO;
  assign push_return = response_valid_q && (response_q.outcome == DECIDE_DISCARD ||
      (response_q.outcome == DECIDE_RELEASE && !response_running));

  assign run_valid_o = push_data || push_zero;
  assign decision_o = response_valid_q && response_running && response_q.outcome != DECIDE_NONE;
  assign response_stream_o = response_stream;

  always_comb begin
    flush_done_o = '0;
    if (response_valid_q && flushing_i[response_stream] && response_q.outcome == DECIDE_NONE) begin
      flush_done_o[response_stream] = 1'b1;
    end
  end

  // Run command, zero count and discard
  logic cmd_valid_q;
  run_cmd_t cmd_q;
  logic zero_valid_q;
  logic [INDEX_W-1:0] zero_count_q;
  logic discard_valid_q;
  logic done_valid_q;
  stream_t done_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q     <= 1'b0;
      cmd_q           <= '0;
      zero_valid_q    <= 1'b0;
      zero_count_q    <= '0;
      discard_valid_q <= 1'b0;
      done_valid_q    <= 1'b0;
      done_stream_q   <= '0;
    end else begin
      cmd_valid_q     <= push_data || push_zero;
      zero_valid_q    <= push_zero;
      discard_valid_q <= push_return;
      done_valid_q    <= response_valid_q;
      if (response_valid_q) begin
        done_stream_q        <= response_stream;
        cmd_q.kind           <= push_zero ? RUN_ZERO : RUN_DATA;
        cmd_q.start_of_frame <= start_of_frame_i;
        cmd_q.switch_flag    <= switch_flag_i;
        cmd_q.count          <= push_zero ? count_t'(response_q.zero_count) : response_q.body.count;
        cmd_q.packing        <= response_q.body.packing;
        cmd_q.chain          <= push_zero ? '0 : response_q.body.chain;
        zero_count_q         <= response_q.zero_count;
      end
    end
  end

  assign done_valid_o     = done_valid_q;
  assign done_stream_o    = done_stream_q;
  assign cmd_valid_o      = cmd_valid_q;
  assign cmd_stream_o     = done_stream_q;
  assign cmd_o            = cmd_q;
  assign zero_valid_o     = zero_valid_q;
  assign zero_stream_o    = done_stream_q;
  assign zero_count_o     = zero_count_q;
  assign discard_valid_o  = discard_valid_q;
  assign discard_stream_o = done_stream_q;

  // Return queue
  logic return_empty;
  logic return_pop;
  logic [RETURN_COUNT_W-1:0] return_level;

  bby_fifo #(
      .WIDTH($bits(chain_t)),
      .DEPTH(RETURN_DEPTH)
  ) u_return (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_return),
      .push_data_i (response_q.body.chain),
      .pop_i       (return_pop),
      .head_o      (ret_chain_o),
      .empty_o     (return_empty),
      .full_o      (),
      .level_o     (return_level),
      .entry_o     (),
      .read_index_o()
  );

  assign return_pop = !return_empty && ret_ready_i;
  assign ret_valid_o = !return_empty;
  assign return_empty_o = return_empty;

  // Slot reservation
  logic [RETURN_COUNT_W-1:0] return_reserved_d, return_reserved_q;

  always_comb begin
    return_reserved_d = return_reserved_q;
    if (reserve_i) begin
      return_reserved_d = return_reserved_d + RETURN_COUNT_W'(1);
    end
    if (unreserve_i) begin
      return_reserved_d = return_reserved_d - RETURN_COUNT_W'(1);
    end
    if (response_valid_q && !push_return) begin
      return_reserved_d = return_reserved_d - RETURN_COUNT_W'(1);
    end
    if (return_pop) begin
      return_reserved_d = return_reserved_d - RETURN_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_reserved_q <= '0;
    end else begin
      return_reserved_q <= return_reserved_d;
    end
  end

  assign return_full_o = return_reserved_q >= RETURN_COUNT_W'(RETURN_DEPTH);

  // Assertions
  // verilog_format: off
  `BBY_ASSERT(a_return_reserved,
      return_reserved_q <= RETURN_COUNT_W'(RETURN_DEPTH) && return_level <= return_reserved_q)
  `BBY_ASSERT(a_reserve_room, reserve_i |-> !return_full_o)
  `BBY_ASSERT(a_ret_stable, ret_valid_o && !ret_ready_i |=> ret_valid_o && $stable(ret_chain_o))
  `BBY_ASSERT(a_one_result,
      $onehot0({push_data, push_zero, push_return, response_valid_q && response_q.outcome == DECIDE_NONE}))
  `BBY_ASSERT(a_known, !$isunknown({cmd_valid_o, ret_valid_o, zero_valid_o, discard_valid_o}))

  // Decide outcomes
  `BBY_COVER(c_release, push_data)
  `BBY_COVER(c_zero_run, push_zero)
  `BBY_COVER(c_zero_run_behind_stored, push_zero && !response_q.empty)
  `BBY_COVER(c_discard, push_return && response_q.outcome == DECIDE_DISCARD)
  // verilog_format: on

endmodule
