// Aligner with the radio time base in front, so pulses set the cadence
module tb_align
  import bby_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          pkt_in_reset_i,
    input  logic                                          frame_pulse_i,
    input  period_t                                       period_i,
    input  logic                                          period_valid_i,
    input  logic    [NUM_STREAMS*$bits(stream_cfg_t)-1:0] stream_cfg_i,
    input  logic    [                    NUM_STREAMS-1:0] run_i,
    output logic    [                    NUM_STREAMS-1:0] run_ack_o,
    output logic    [NUM_STREAMS*$bits(stream_cfg_t)-1:0] shadow_cfg_o,
    input  logic    [                    NUM_STREAMS-1:0] switch_arm_i,
    input  logic    [NUM_STREAMS*$bits(switch_cfg_t)-1:0] switch_cfg_i,
    input  logic    [            NUM_STREAMS*FRAME_W-1:0] switch_frame_i,
    output logic    [NUM_STREAMS*$bits(switch_cfg_t)-1:0] switch_cfg_o,
    output logic    [                    NUM_STREAMS-1:0] switch_armed_o,
    output logic    [                    NUM_STREAMS-1:0] src_run_o,
    output logic    [                    NUM_STREAMS-1:0] src_clear_o,
    output logic    [                    NUM_STREAMS-1:0] fifo_flush_o,
    input  logic                                          block_valid_i,
    input  logic    [             $bits(block_out_t)-1:0] block_i,
    output logic    [            NUM_STREAMS*RATIO_W-1:0] obuf_release_o,
    output logic    [                    NUM_STREAMS-1:0] skip_req_o,
    output logic    [                    NUM_STREAMS-1:0] skip_short_o,
    input  logic    [                    NUM_STREAMS-1:0] skip_done_i,
    input  logic    [                    NUM_STREAMS-1:0] grant_notice_i,
    input  logic    [                    NUM_STREAMS-1:0] grant_switched_i,
    output logic    [                    NUM_STREAMS-1:0] duc_valid_o,
    output logic    [           NUM_STREAMS*SAMPLE_W-1:0] duc_i_o,
    output logic    [           NUM_STREAMS*SAMPLE_W-1:0] duc_q_o,
    output logic    [       NUM_STREAMS*RADIO_EVENTS-1:0] event_o,
    output time_t                                         cycle_o,
    output frame_t                                        frame_o,
    output logic    [                                7:0] src_latency_o
);

  // The resampler stand-in holds each block this long after its grant
  assign src_latency_o = 8'(SRC_LATENCY);

  logic frame_start;
  period_t period;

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

  bby_align u_align (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pkt_in_reset_i  (pkt_in_reset_i),
      .stream_cfg_i    (stream_cfg_i),
      .run_i           (run_i),
      .run_ack_o       (run_ack_o),
      .shadow_cfg_o    (shadow_cfg_o),
      .switch_arm_i    (switch_arm_i),
      .switch_cfg_i    (switch_cfg_i),
      .switch_frame_i  (switch_frame_i),
      .switch_cfg_o    (switch_cfg_o),
      .switch_armed_o  (switch_armed_o),
      .src_run_o       (src_run_o),
      .src_clear_o     (src_clear_o),
      .fifo_flush_o    (fifo_flush_o),
      .frame_start_i   (frame_start),
      .frame_i         (frame_o),
      .period_i        (period),
      .block_valid_i   (block_valid_i),
      .block_i         (block_i),
      .obuf_release_o  (obuf_release_o),
      .skip_req_o      (skip_req_o),
      .skip_short_o    (skip_short_o),
      .skip_done_i     (skip_done_i),
      .grant_notice_i  (grant_notice_i),
      .grant_switched_i(grant_switched_i),
      .duc_valid_o     (duc_valid_o),
      .duc_i_o         (duc_i_o),
      .duc_q_o         (duc_q_o),
      .event_o         (event_o)
  );

`ifndef SYNTHESIS
  // Assertions
  a_shadow_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(run_ack_o))
  else $error("tb_align: run acknowledge unknown");
`endif

endmodule
