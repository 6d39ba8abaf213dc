// Time base, resampler and aligner together, fed from the FIFO side
module tb_radio
  import bby_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           pkt_in_reset_i,
    input  logic                                           frame_pulse_i,
    input  period_t                                        period_i,
    input  logic                                           period_valid_i,
    input  logic    [ NUM_STREAMS*$bits(stream_cfg_t)-1:0] stream_cfg_i,
    input  logic    [                     NUM_STREAMS-1:0] run_i,
    output logic    [                     NUM_STREAMS-1:0] run_ack_o,
    input  logic    [                     NUM_STREAMS-1:0] switch_arm_i,
    input  logic    [ NUM_STREAMS*$bits(switch_cfg_t)-1:0] switch_cfg_i,
    input  logic    [             NUM_STREAMS*FRAME_W-1:0] switch_frame_i,
    output logic    [                     NUM_STREAMS-1:0] switch_armed_o,
    output logic    [                     NUM_STREAMS-1:0] grant_switched_o,
    input  logic    [                     NUM_STREAMS-1:0] fifo_valid_i,
    input  logic    [NUM_STREAMS*$bits(sample_word_t)-1:0] fifo_word_i,
    output logic    [                     NUM_STREAMS-1:0] fifo_ready_o,
    output logic    [                     NUM_STREAMS-1:0] fifo_flush_o,
    input  logic    [       COEF_SETS*TAPS_MAX*COEF_W-1:0] coef_i,
    input  logic    [             COEF_SETS*(TAP_W+1)-1:0] tap_count_i,
    output logic    [                     NUM_STREAMS-1:0] src_run_o,
    output logic    [                     NUM_STREAMS-1:0] src_clear_o,
    output logic    [                     NUM_STREAMS-1:0] skip_req_o,
    output logic    [                     NUM_STREAMS-1:0] skip_short_o,
    output logic    [                     NUM_STREAMS-1:0] skip_done_o,
    output logic    [                     NUM_STREAMS-1:0] duc_valid_o,
    output logic    [            NUM_STREAMS*SAMPLE_W-1:0] duc_i_o,
    output logic    [            NUM_STREAMS*SAMPLE_W-1:0] duc_q_o,
    output logic    [        NUM_STREAMS*RADIO_EVENTS-1:0] event_o,
    output logic    [ NUM_STREAMS*$bits(stream_cfg_t)-1:0] shadow_cfg_o,
    output time_t                                          cycle_o,
    output frame_t                                         frame_o
);

  logic frame_start;
  period_t period;
  stream_cfg_t [NUM_STREAMS-1:0] shadow_cfg;
  logic block_valid;
  block_out_t block;
  logic [NUM_STREAMS-1:0][RATIO_W-1:0] obuf_release;
  logic [NUM_STREAMS-1:0] grant_notice;
  switch_cfg_t [NUM_STREAMS-1:0] src_switch_cfg;

  bby_timebase u_timebase (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_pulse_i     (frame_pulse_i),
      .period_i          (period_i),
      .period_valid_i    (period_valid_i),
      .frame_load_i      ('0),
      .frame_load_valid_i(1'b0),
      .cycle_o           (cycle_o),
      .frame_o           (frame_o),
      .period_o          (period),
      .frame_start_o     (frame_start)
  );

  bby_src u_src (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fifo_valid_i    (fifo_valid_i),
      .fifo_word_i     (fifo_word_i),
      .fifo_ready_o    (fifo_ready_o),
      .stream_cfg_i    (shadow_cfg),
      .stream_run_i    (src_run_o),
      .stream_clear_i  (src_clear_o),
      .switch_cfg_i    (src_switch_cfg),
      .switch_armed_i  (switch_armed_o),
      .coef_i          (coef_i),
      .tap_count_i     (tap_count_i),
      .block_valid_o   (block_valid),
      .block_o         (block),
      .obuf_release_i  (obuf_release),
      .skip_req_i      (skip_req_o),
      .skip_short_i    (skip_short_o),
      .skip_done_o     (skip_done_o),
      .grant_notice_o  (grant_notice),
      .grant_switched_o(grant_switched_o)
  );

  bby_align u_align (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pkt_in_reset_i  (pkt_in_reset_i),
      .stream_cfg_i    (stream_cfg_i),
      .run_i           (run_i),
      .run_ack_o       (run_ack_o),
      .shadow_cfg_o    (shadow_cfg),
      .switch_arm_i    (switch_arm_i),
      .switch_cfg_i    (switch_cfg_i),
      .switch_frame_i  (switch_frame_i),
      .switch_cfg_o    (src_switch_cfg),
      .switch_armed_o  (switch_armed_o),
      .src_run_o       (src_run_o),
      .src_clear_o     (src_clear_o),
      .fifo_flush_o    (fifo_flush_o),
      .frame_start_i   (frame_start),
      .frame_i         (frame_o),
      .period_i        (period),
      .block_valid_i   (block_valid),
      .block_i         (block),
      .obuf_release_o  (obuf_release),
      .skip_req_o      (skip_req_o),
      .skip_short_o    (skip_short_o),
      .skip_done_i     (skip_done_o),
      .grant_notice_i  (grant_notice),
      .grant_switched_i(grant_switched_o),
      .duc_valid_o     (duc_valid_o),
      .duc_i_o         (duc_i_o),
      .duc_q_o         (duc_q_o),
      .event_o         (event_o)
  );

  assign shadow_cfg_o = shadow_cfg;

`ifndef SYNTHESIS
  // Assertions
  a_release_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(obuf_release))
  else $error("tb_radio: release count unknown");
`endif

endmodule
