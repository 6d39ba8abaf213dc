// Rational polyphase resampler of the eight radio-side streams
//
// Every stream stages its FIFO words into a sample history of its own. Once M
// new samples have entered, the stream asks for an engine cycle, and a
// round-robin scheduler grants one stream per cycle while its output buffer
// has room for L more outputs. The engine returns the block of L exact sums
// SRC_LATENCY cycles after the grant, and every grant of a block or a skip is
// also told to the aligner. Across a hitless switch every block carries its own
// L, M, coefficient set and phase from its first input on.

`include "bby_assert.svh"

module bby_src
  import bby_pkg::*;
  import bby_src_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic         [NUM_STREAMS-1:0]               fifo_valid_i,
    input  sample_word_t [NUM_STREAMS-1:0]               fifo_word_i,
    output logic         [NUM_STREAMS-1:0]               fifo_ready_o,
    input  stream_cfg_t  [NUM_STREAMS-1:0]               stream_cfg_i,
    input  logic         [NUM_STREAMS-1:0]               stream_run_i,
    input  logic         [NUM_STREAMS-1:0]               stream_clear_i,
    input  switch_cfg_t  [NUM_STREAMS-1:0]               switch_cfg_i,
    input  logic         [NUM_STREAMS-1:0]               switch_armed_i,
    input  coef_t        [  COEF_SETS-1:0][TAPS_MAX-1:0] coef_i,
    input  logic         [  COEF_SETS-1:0][     TAP_W:0] tap_count_i,
    output logic                                         block_valid_o,
    output block_out_t                                   block_o,
    input  logic         [NUM_STREAMS-1:0][ RATIO_W-1:0] obuf_release_i,
    input  logic         [NUM_STREAMS-1:0]               skip_req_i,
    input  logic         [NUM_STREAMS-1:0]               skip_short_i,
    output logic         [NUM_STREAMS-1:0]               skip_done_o,
    output logic         [NUM_STREAMS-1:0]               grant_notice_o,
    output logic         [NUM_STREAMS-1:0]               grant_switched_o
);

  // Cycles of back-to-back grants or skips that make the engine full
  localparam int unsigned FULL_CYCLES = 8;

  ratio_t [NUM_STREAMS-1:0] interp;
  ratio_t [NUM_STREAMS-1:0] next_interp;
  ratio_t [NUM_STREAMS-1:0] decim;
  logic [NUM_STREAMS-1:0][COEF_SET_W-1:0] coef_set;
  logic [NUM_STREAMS-1:0][PHASE_W-1:0] phase;
  logic [NUM_STREAMS-1:0] switched;
  logic [NUM_STREAMS-1:0] request;
  logic [NUM_STREAMS-1:0] start_tag;
  logic [NUM_STREAMS-1:0] grant;
  logic grant_valid;
  stream_t grant_stream;
  sample_t [NUM_STREAMS-1:0][WINDOW-1:0] window_i;
  sample_t [NUM_STREAMS-1:0][WINDOW-1:0] window_q;
  logic [NUM_STREAMS-1:0][FILL_W-1:0] fill;
  logic [NUM_STREAMS-1:0] waited_d, waited_q;
  logic [FULL_CYCLES-2:0] granted_q;
  logic engine_full_q;
  logic engine_busy;
  logic [NUM_STREAMS-1:0] skip_take;

  // A skip is taken only for a block that has waited for the engine since
  // the stream's last grant. A stream that the engine serves as soon as it is
  // ready pays its debt by dropping computed samples and never skips.
  always_comb begin
    waited_d = (waited_q | (request & ~grant)) & ~grant;
    waited_d &= ~stream_clear_i;
  end

  // The full flag is registered from the eight cycles before the current
  // one, so the skip decision sees only flops. A skip counts like a grant,
  // because a stream that catches up on a full engine leaves the engine idle
  // in the cycle of its skip, and its next short skip must not wait for that.
  assign engine_busy = grant_valid || (skip_done_o != '0);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q      <= '0;
      granted_q     <= '0;
      engine_full_q <= 1'b0;
    end else begin
      waited_q      <= waited_d;
      granted_q     <= {granted_q[FULL_CYCLES-3:0], engine_busy};
      engine_full_q <= engine_busy && (&granted_q);
    end
  end

  // Short skips wait for a full engine
  assign skip_take = skip_req_i & waited_q & (~skip_short_i | {NUM_STREAMS{engine_full_q}});
  assign grant_notice_o = grant | skip_done_o;
  assign grant_switched_o = grant_notice_o & switched;

  // Staging, history and block configuration
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    bby_src_history #(
        .WINDOW(WINDOW)
    ) u_history (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .run_i           (stream_run_i[s]),
        .clear_i         (stream_clear_i[s]),
        .stream_interp_i (stream_cfg_i[s].interp),
        .stream_decim_i  (stream_cfg_i[s].decim),
        .stream_set_i    (stream_cfg_i[s].coef_set),
        .stream_phase_i  (stream_cfg_i[s].phase),
        .switch_armed_i  (switch_armed_i[s]),
        .switch_interp_i (switch_cfg_i[s].interp),
        .switch_decim_i  (switch_cfg_i[s].decim),
        .switch_set_i    (switch_cfg_i[s].coef_set),
        .switch_phase_i  (switch_cfg_i[s].phase),
        .fifo_valid_i    (fifo_valid_i[s]),
        .fifo_word_i     (fifo_word_i[s]),
        .fifo_ready_o    (fifo_ready_o[s]),
        .skip_req_i      (skip_take[s]),
        .skip_done_o     (skip_done_o[s]),
        .request_o       (request[s]),
        .start_tag_o     (start_tag[s]),
        .grant_i         (grant[s]),
        .block_interp_o  (interp[s]),
        .block_decim_o   (decim[s]),
        .block_set_o     (coef_set[s]),
        .block_phase_o   (phase[s]),
        .block_switched_o(switched[s]),
        .next_interp_o   (next_interp[s]),
        .window_i_o      (window_i[s]),
        .window_q_o      (window_q[s]),
        .fill_o          (fill[s])
    );
  end

  // Scheduler
  bby_src_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .request_i     (request),
      .interp_i      (interp),
      .next_interp_i (next_interp),
      .clear_i       (stream_clear_i),
      .release_i     (obuf_release_i),
      .grant_o       (grant),
      .grant_valid_o (grant_valid),
      .grant_stream_o(grant_stream)
  );

  // Engine control
  logic   multiply_valid;
  logic   reduce_valid;
  ratio_t reduce_interp;
  ratio_t reduce_decim;

  bby_src_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grant_i         (grant),
      .grant_stream_i  (grant_stream),
      .start_tag_i     (start_tag),
      .switched_i      (switched),
      .interp_i        (interp),
      .decim_i         (decim),
      .clear_i         (stream_clear_i),
      .multiply_valid_o(multiply_valid),
      .reduce_valid_o  (reduce_valid),
      .reduce_interp_o (reduce_interp),
      .reduce_decim_o  (reduce_decim),
      .block_valid_o   (block_valid_o),
      .block_stream_o  (block_o.stream),
      .block_count_o   (block_o.count),
      .block_tag_o     (block_o.start_of_frame),
      .block_switched_o(block_o.switched)
  );

  // Routing, multipliers and reduction tree
  sample_t [SLOTS-1:0] operand_i;
  sample_t [SLOTS-1:0] operand_q;
  digits_t [SLOTS-1:0] digit_neg;
  digits_t [SLOTS-1:0] digit_one;
  digits_t [SLOTS-1:0] digit_two;
  part_t [SLOTS-1:0][PARTS-1:0] part_i;
  part_t [SLOTS-1:0][PARTS-1:0] part_q;

  // The history of a granted stream shifts again two cycles after its grant at
  // the earliest, so the window is read from the registered grant.
  bby_src_route u_route (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .grant_i    (grant),
      .interp_i   (interp),
      .decim_i    (decim),
      .coef_set_i (coef_set),
      .phase_i    (phase),
      .clear_i    (stream_clear_i),
      .window_i_i (window_i),
      .window_q_i (window_q),
      .fill_i     (fill),
      .coef_i     (coef_i),
      .tap_count_i(tap_count_i),
      .operand_i_o(operand_i),
      .operand_q_o(operand_q),
      .digit_neg_o(digit_neg),
      .digit_one_o(digit_one),
      .digit_two_o(digit_two)
  );

  bby_src_multiply u_multiply (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (multiply_valid),
      .operand_i_i(operand_i),
      .operand_q_i(operand_q),
      .digit_neg_i(digit_neg),
      .digit_one_i(digit_one),
      .digit_two_i(digit_two),
      .part_i_o   (part_i),
      .part_q_o   (part_q)
  );

  bby_src_reduce u_reduce_i (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (reduce_valid),
      .interp_i(reduce_interp),
      .decim_i (reduce_decim),
      .part_i  (part_i),
      .sum_o   (block_o.i_sum)
  );

  bby_src_reduce u_reduce_q (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (reduce_valid),
      .interp_i(reduce_interp),
      .decim_i (reduce_decim),
      .part_i  (part_q),
      .sum_o   (block_o.q_sum)
  );

  // Assertions
  // verilog_format: off
  `BBY_ASSERT_MESSAGE(a_grant_matches,
      grant_valid == (grant != '0) && (!grant_valid || grant[grant_stream]),
      "src: grant vector and granted stream disagree")

`ifndef SYNTHESIS
  // Own count of consecutive cycles with a grant or a skip, saturating
  localparam int unsigned BUSY_COUNT_W = $clog2(FULL_CYCLES + 1);
  logic [BUSY_COUNT_W-1:0] busy_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_count <= '0;
    end else if ((grant == '0) && (skip_done_o == '0)) begin
      busy_count <= '0;
    end else if (busy_count != BUSY_COUNT_W'(FULL_CYCLES)) begin
      busy_count <= busy_count + BUSY_COUNT_W'(1);
    end
  end

  `BBY_ASSERT_MESSAGE(a_short_skip_full,
      (skip_done_o & skip_short_i) != '0 |-> busy_count >= BUSY_COUNT_W'(FULL_CYCLES),
      "src: short skip taken without a grant or skip on each of the last eight cycles")
`endif

  `BBY_ASSERT_MESSAGE(a_skip_no_grant, (skip_done_o & grant) == '0,
      "src: block both skipped and granted")

  `BBY_ASSERT_MESSAGE(a_block_count,
      block_valid_o |-> block_o.count >= ratio_t'(1) && block_o.count <= ratio_t'(RATIO_MAX),
      $sformatf("src: block with an output count outside 1 to %0d", RATIO_MAX))

  // Skips, tags and the 3/5 example
  `BBY_COVER(c_skip, skip_done_o != '0)
  `BBY_COVER(c_short_skip, (skip_done_o & skip_short_i) != '0)
  `BBY_COVER(c_short_skip_held, (skip_req_i & skip_short_i & waited_q & request) != '0 && !engine_full_q)
  `BBY_COVER(c_tagged_block, block_valid_o && block_o.start_of_frame)
  `BBY_COVER(c_ratio_3_5_taps_15,
      grant_valid && interp[grant_stream] == ratio_t'(3) && decim[grant_stream] == ratio_t'(5)
      && tap_count_i[coef_set[grant_stream]] == (TAP_W + 1)'(15))
  `BBY_COVER(c_phase_granted, grant_valid && phase[grant_stream] != '0)
  // verilog_format: on

endmodule
