// Gain, cadence and alignment of the eight radio streams
//
// Each block from the resampler is scaled by its stream's gain, rounded once
// and saturated in a shared pipeline, then handed to the stream's own output
// buffer and cadence. Skip notices of the resampler are delayed to stay in
// order with its blocks, and its grant notices let each stream count the
// outputs still in flight. Every stream also captures its configuration at
// run rise, controls its FIFO and resampler state, and keeps the radio side's
// state of a hitless switch.

`include "bby_assert.svh"

module bby_align
  import bby_pkg::*;
#(
    // Cycles from a resampler grant to its block, equal to the engine latency
    parameter int unsigned ENGINE_LATENCY = SRC_LATENCY
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         pkt_in_reset_i,
    // Control
    input  stream_cfg_t  [NUM_STREAMS-1:0]               stream_cfg_i,
    input  logic         [NUM_STREAMS-1:0]               run_i,
    output logic         [NUM_STREAMS-1:0]               run_ack_o,
    output stream_cfg_t  [NUM_STREAMS-1:0]               shadow_cfg_o,
    // Hitless switch
    input  logic         [NUM_STREAMS-1:0]               switch_arm_i,
    input  switch_cfg_t  [NUM_STREAMS-1:0]               switch_cfg_i,
    input  frame_t       [NUM_STREAMS-1:0]               switch_frame_i,
    output switch_cfg_t  [NUM_STREAMS-1:0]               switch_cfg_o,
    output logic         [NUM_STREAMS-1:0]               switch_armed_o,
    output logic         [NUM_STREAMS-1:0]               src_run_o,
    output logic         [NUM_STREAMS-1:0]               src_clear_o,
    output logic         [NUM_STREAMS-1:0]               fifo_flush_o,
    // Time base
    input  logic                                         frame_start_i,
    input  frame_t                                       frame_i,
    input  period_t                                      period_i,
    // Resampler
    input  logic                                         block_valid_i,
    input  block_out_t                                   block_i,
    output logic         [NUM_STREAMS-1:0][ RATIO_W-1:0] obuf_release_o,
    output logic         [NUM_STREAMS-1:0]               skip_req_o,
    output logic         [NUM_STREAMS-1:0]               skip_short_o,
    input  logic         [NUM_STREAMS-1:0]               skip_done_i,
    input  logic         [NUM_STREAMS-1:0]               grant_notice_i,
    input  logic         [NUM_STREAMS-1:0]               grant_switched_i,
    // Up-converter
    output logic         [NUM_STREAMS-1:0]               duc_valid_o,
    output logic         [NUM_STREAMS-1:0][SAMPLE_W-1:0] duc_i_o,
    output logic         [NUM_STREAMS-1:0][SAMPLE_W-1:0] duc_q_o,
    output radio_event_t [NUM_STREAMS-1:0]               event_o
);

  // The gain pipeline registers its own inputs
  localparam int unsigned PIPE_DEPTH = ALIGN_GAIN_LATENCY;
  localparam int unsigned SKIP_DELAY = ENGINE_LATENCY + PIPE_DEPTH;

  logic [GAIN_W-1:0] gain;
  logic [RATIO_MAX-1:0] lane_used;
  logic [RATIO_MAX-1:0] lane_free;

  // A block computed with the switch configuration takes the switch gain,
  // which the shadow only holds once the switch is taken
  assign gain = block_i.switched ? switch_cfg_o[block_i.stream].gain
      : shadow_cfg_o[block_i.stream].gain;

  // A gain instance loads its inputs only for a block that uses its output.
  // The Q instances also load between blocks, which does no harm and keeps
  // synthesis from merging their gain copies with those of the I instances.
  for (genvar o = 0; o < RATIO_MAX; o++) begin : g_lane
    assign lane_used[o] = block_valid_i && (block_i.count > ratio_t'(o));
    assign lane_free[o] = !block_valid_i || (block_i.count > ratio_t'(o));
  end

  // Gain of every output of the block
  sample_t [RATIO_MAX-1:0] out_i;
  sample_t [RATIO_MAX-1:0] out_q;
  logic [RATIO_MAX-1:0] sat_i;
  logic [RATIO_MAX-1:0] sat_q;

  for (genvar o = 0; o < RATIO_MAX; o++) begin : g_gain
    bby_align_gain u_gain_i (
        .clk_i      (clk_i),
        .load_i     (lane_used[o]),
        .sum_i      (block_i.i_sum[o]),
        .gain_i     (gain),
        .sample_o   (out_i[o]),
        .saturated_o(sat_i[o])
    );

    bby_align_gain u_gain_q (
        .clk_i      (clk_i),
        .load_i     (lane_free[o]),
        .sum_i      (block_i.q_sum[o]),
        .gain_i     (gain),
        .sample_o   (out_q[o]),
        .saturated_o(sat_q[o])
    );
  end

  // Block fields alongside the gain pipeline
  logic [PIPE_DEPTH-2:0] pipe_valid_q;
  stream_t [PIPE_DEPTH-2:0] pipe_stream_q;
  ratio_t [PIPE_DEPTH-1:0] pipe_count_q;
  logic [PIPE_DEPTH-1:0] pipe_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_DEPTH-3:0], block_valid_i};
    end
  end

  // The last stage's stream is decoded a cycle early
  logic [NUM_STREAMS-1:0] block_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_hit_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        block_hit_q[s] <= pipe_valid_q[PIPE_DEPTH-2]
            && (pipe_stream_q[PIPE_DEPTH-2] == stream_t'(s));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_stream_q <= {pipe_stream_q[PIPE_DEPTH-3:0], block_i.stream};
    pipe_count_q  <= {pipe_count_q[PIPE_DEPTH-2:0], block_i.count};
    pipe_tag_q    <= {pipe_tag_q[PIPE_DEPTH-2:0], block_i.start_of_frame};
  end

  // Skip notices delayed to the block they replace. Whether a skip used the
  // switch configuration is read two stages before it lands.
  localparam int unsigned SWITCHED_DELAY = SKIP_DELAY - 2;
  logic [SKIP_DELAY-1:0][NUM_STREAMS-1:0] skip_pipe_q;
  logic [SWITCHED_DELAY-1:0][NUM_STREAMS-1:0] skip_switched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_pipe_q     <= '0;
      skip_switched_q <= '0;
    end else begin
      skip_pipe_q     <= {skip_pipe_q[SKIP_DELAY-2:0], skip_done_i};
      skip_switched_q <= {skip_switched_q[SWITCHED_DELAY-2:0], skip_done_i & grant_switched_i};
    end
  end

  // Streams
  logic [NUM_STREAMS-1:0] stream_valid;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    logic   active;
    logic   window_start;
    logic   switch_window;
    logic   switch_take;
    rate_e  cadence_rate;
    ratio_t cadence_interp;
    ratio_t cadence_decim;
    ratio_t block_interp;
    ratio_t skip_interp;
    ratio_t skip_interp_next;

    bby_align_switch #(
        .GRANT_LATENCY(SKIP_DELAY)
    ) u_switch (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .active_i             (active),
        .shadow_rate_i        (shadow_cfg_o[s].rate),
        .shadow_interp_i      (shadow_cfg_o[s].interp),
        .shadow_decim_i       (shadow_cfg_o[s].decim),
        .arm_i                (switch_arm_i[s]),
        .cfg_i                (switch_cfg_i[s]),
        .frame_i              (switch_frame_i[s]),
        .frame_start_i        (frame_start_i),
        .frame_now_i          (frame_i),
        .window_start_i       (window_start),
        .window_switch_o      (switch_window),
        .cadence_rate_o       (cadence_rate),
        .cadence_interp_o     (cadence_interp),
        .cadence_decim_o      (cadence_decim),
        .notice_i             (grant_notice_i[s]),
        .notice_switched_i    (grant_switched_i[s]),
        .skip_later_switched_i(skip_switched_q[SWITCHED_DELAY-1][s]),
        .block_interp_o       (block_interp),
        .skip_interp_o        (skip_interp),
        .skip_interp_next_o   (skip_interp_next),
        .cfg_o                (switch_cfg_o[s]),
        .armed_o              (switch_armed_o[s]),
        .take_o               (switch_take)
    );

    bby_align_stream #(
        .GRANT_LATENCY(SKIP_DELAY)
    ) u_stream (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .clear_i          (pkt_in_reset_i),
        .cfg_i            (stream_cfg_i[s]),
        .run_i            (run_i[s]),
        .run_ack_o        (run_ack_o[s]),
        .shadow_cfg_o     (shadow_cfg_o[s]),
        .active_o         (active),
        .window_start_o   (window_start),
        .src_run_o        (src_run_o[s]),
        .src_clear_o      (src_clear_o[s]),
        .fifo_flush_o     (fifo_flush_o[s]),
        .switch_cfg_i     (switch_cfg_o[s]),
        .switch_window_i  (switch_window),
        .switch_take_i    (switch_take),
        .cadence_rate_i   (cadence_rate),
        .cadence_interp_i (cadence_interp),
        .cadence_decim_i  (cadence_decim),
        .block_interp_i   (block_interp),
        .skip_interp_i    (skip_interp),
        .upcoming_interp_i(skip_interp_next),
        .frame_start_i    (frame_start_i),
        .frame_i          (frame_i),
        .period_i         (period_i),
        .block_valid_i    (block_hit_q[s]),
        .block_count_i    (pipe_count_q[PIPE_DEPTH-1]),
        .block_tag_i      (pipe_tag_q[PIPE_DEPTH-1]),
        .block_i_i        (out_i),
        .block_q_i        (out_q),
        .block_saturated_i(sat_i | sat_q),
        .skip_i           (skip_pipe_q[SKIP_DELAY-1][s]),
        .skip_issue_i     (skip_done_i[s]),
        .grant_notice_i   (grant_notice_i[s]),
        .grant_switched_i (grant_switched_i[s]),
        .skip_req_o       (skip_req_o[s]),
        .skip_short_o     (skip_short_o[s]),
        .release_o        (obuf_release_o[s]),
        .valid_o          (stream_valid[s]),
        .i_o              (duc_i_o[s]),
        .q_o              (duc_q_o[s]),
        .event_o          (event_o[s])
    );
  end

  // The strobes are also gated by the reset itself, so they are low from the
  // moment the reset asserts even where no flop has seen a reset edge yet.
  assign duc_valid_o = stream_valid & {NUM_STREAMS{rst_ni}};

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_block_known, !$isunknown(block_valid_i), "align: block valid unknown")

  `BBY_ASSERT_MESSAGE(a_block_count,
      block_valid_i |-> block_i.count != '0 && block_i.count <= ratio_t'(RATIO_MAX),
      "align: block count out of range")

  `BBY_ASSERT_MESSAGE(a_strobes_in_reset, pkt_in_reset_i |-> duc_valid_o == '0,
      "align: strobe while the packet side is in reset")

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_check
    `BBY_ASSERT_MESSAGE(a_skip_known, !$isunknown(skip_done_i[s]), "align: skip done unknown")

    `BBY_ASSERT_MESSAGE(a_switched_notice_known,
        grant_notice_i[s] |-> !$isunknown(grant_switched_i[s]),
        "align: grant notice without a known configuration bit")
  end
`endif
  // verilog_format: on

endmodule
