// Crossing with the radio time base and both reset synchronizers in front
module tb_cdc
  import bby_pkg::*;
(
    input  logic                                                 clk_pkt_i,
    input  logic                                                 rst_pkt_ni,
    input  logic                                                 clk_radio_i,
    input  logic                                                 rst_radio_ni,
    input  logic                                                 fifo_wr_valid_i,
    input  stream_t                                              fifo_wr_stream_i,
    input  logic    [                  $bits(sample_word_t)-1:0] fifo_wr_word_i,
    output logic    [NUM_STREAMS*($clog2(CDC_FIFO_WORDS)+1)-1:0] fifo_free_o,
    output logic    [                           NUM_STREAMS-1:0] fifo_rd_valid_o,
    output logic    [      NUM_STREAMS*$bits(sample_word_t)-1:0] fifo_rd_word_o,
    input  logic    [                           NUM_STREAMS-1:0] fifo_rd_ready_i,
    input  logic    [                           NUM_STREAMS-1:0] fifo_flush_i,
    input  logic    [                           NUM_STREAMS-1:0] run_pkt_i,
    output logic    [                           NUM_STREAMS-1:0] run_ack_pkt_o,
    output logic    [                           NUM_STREAMS-1:0] run_radio_o,
    input  logic    [                           NUM_STREAMS-1:0] run_ack_radio_i,
    input  logic    [                           NUM_STREAMS-1:0] switch_arm_pkt_i,
    output logic    [                           NUM_STREAMS-1:0] switch_arm_radio_o,
    input  logic                                                 frame_pulse_i,
    input  logic    [                             TOD_SEC_W-1:0] tod_sec_i,
    input  logic    [                            TOD_NSEC_W-1:0] tod_nsec_i,
    output time_t                                                time_now_o,
    output logic    [                        $bits(epoch_t)-1:0] epoch_o,
    output logic    [                             TOD_SEC_W-1:0] tod_sec_o,
    output logic    [                            TOD_NSEC_W-1:0] tod_nsec_o,
    input  period_t                                              period_value_i,
    input  logic                                                 period_update_i,
    input  frame_t                                               frame_load_value_i,
    input  logic                                                 frame_load_update_i,
    output logic                                                 update_busy_o,
    input  logic    [              NUM_STREAMS*RADIO_EVENTS-1:0] radio_event_i,
    output logic    [              NUM_STREAMS*RADIO_EVENTS-1:0] radio_event_o,
    output logic                                                 radio_in_reset_o,
    output logic                                                 pkt_in_reset_o,
    output time_t                                                radio_cycle_o,
    output frame_t                                               radio_frame_o,
    output period_t                                              radio_period_o
);

  logic rst_pkt_n;
  logic rst_radio_n;
  logic frame_start;
  period_t period_radio;
  logic period_radio_valid;
  frame_t frame_load_radio;
  logic frame_load_radio_valid;

  bby_sync_reset u_sync_reset_pkt (
      .clk_i (clk_pkt_i),
      .rst_ni(rst_pkt_ni),
      .rst_no(rst_pkt_n)
  );

  bby_sync_reset u_sync_reset_radio (
      .clk_i (clk_radio_i),
      .rst_ni(rst_radio_ni),
      .rst_no(rst_radio_n)
  );

  bby_timebase u_timebase (
      .clk_i             (clk_radio_i),
      .rst_ni            (rst_radio_n),
      .frame_pulse_i     (frame_pulse_i),
      .period_i          (period_radio),
      .period_valid_i    (period_radio_valid),
      .frame_load_i      (frame_load_radio),
      .frame_load_valid_i(frame_load_radio_valid),
      .cycle_o           (radio_cycle_o),
      .frame_o           (radio_frame_o),
      .period_o          (radio_period_o),
      .frame_start_o     (frame_start)
  );

  bby_cdc u_cdc (
      .clk_pkt_i               (clk_pkt_i),
      .rst_pkt_ni              (rst_pkt_n),
      .clk_radio_i             (clk_radio_i),
      .rst_radio_ni            (rst_radio_n),
      .fifo_wr_valid_i         (fifo_wr_valid_i),
      .fifo_wr_stream_i        (fifo_wr_stream_i),
      .fifo_wr_word_i          (fifo_wr_word_i),
      .fifo_free_o             (fifo_free_o),
      .fifo_rd_valid_o         (fifo_rd_valid_o),
      .fifo_rd_word_o          (fifo_rd_word_o),
      .fifo_rd_ready_i         (fifo_rd_ready_i),
      .fifo_flush_i            (fifo_flush_i),
      .run_pkt_i               (run_pkt_i),
      .run_ack_pkt_o           (run_ack_pkt_o),
      .run_radio_o             (run_radio_o),
      .run_ack_radio_i         (run_ack_radio_i),
      .switch_arm_pkt_i        (switch_arm_pkt_i),
      .switch_arm_radio_o      (switch_arm_radio_o),
      .radio_cycle_i           (radio_cycle_o),
      .radio_frame_i           (radio_frame_o),
      .radio_period_i          (radio_period_o),
      .radio_frame_start_i     (frame_start),
      .tod_sec_i               (tod_sec_i),
      .tod_nsec_i              (tod_nsec_i),
      .time_now_o              (time_now_o),
      .epoch_o                 (epoch_o),
      .tod_sec_o               (tod_sec_o),
      .tod_nsec_o              (tod_nsec_o),
      .period_value_i          (period_value_i),
      .period_update_i         (period_update_i),
      .frame_load_value_i      (frame_load_value_i),
      .frame_load_update_i     (frame_load_update_i),
      .update_busy_o           (update_busy_o),
      .radio_event_i           (radio_event_i),
      .radio_event_o           (radio_event_o),
      .radio_in_reset_o        (radio_in_reset_o),
      .pkt_in_reset_o          (pkt_in_reset_o),
      .period_radio_o          (period_radio),
      .period_radio_valid_o    (period_radio_valid),
      .frame_load_radio_o      (frame_load_radio),
      .frame_load_radio_valid_o(frame_load_radio_valid)
  );

`ifndef SYNTHESIS
  // Assertions
  a_period_pulse :
  assert property (@(posedge clk_radio_i) disable iff (!rst_radio_n) period_radio_valid |=> !period_radio_valid)
  else $error("tb_cdc: period valid longer than one cycle");
`endif

endmodule
