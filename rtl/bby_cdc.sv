// Crossing between the packet and radio clocks
//
// Samples cross in one Gray-pointer FIFO per stream, radio time as a Gray
// count, epochs and timing updates by handshakes that hold their value, and
// radio events as Gray running counts. A side whose peer is in reset, or that
// has just left its own reset, blocks FIFO access and returns its half of
// every crossing to idle on its own clock. Each side announces its reset for
// SETTLE_STAGES cycles beyond the reset itself, so the peer always sees it.

`include "bby_assert.svh"

module bby_cdc
  import bby_pkg::*;
#(
    parameter int unsigned SETTLE_STAGES = 8,
    parameter int unsigned SYNC_STAGES   = 3
) (
    input  logic                                                     clk_pkt_i,
    input  logic                                                     rst_pkt_ni,
    input  logic                                                     clk_radio_i,
    input  logic                                                     rst_radio_ni,
    // Sample FIFOs, write side
    input  logic                                                     fifo_wr_valid_i,
    input  stream_t                                                  fifo_wr_stream_i,
    input  sample_word_t                                             fifo_wr_word_i,
    output logic         [NUM_STREAMS-1:0][$clog2(CDC_FIFO_WORDS):0] fifo_free_o,
    // Sample FIFOs, read side
    output logic         [NUM_STREAMS-1:0]                           fifo_rd_valid_o,
    output sample_word_t [NUM_STREAMS-1:0]                           fifo_rd_word_o,
    input  logic         [NUM_STREAMS-1:0]                           fifo_rd_ready_i,
    input  logic         [NUM_STREAMS-1:0]                           fifo_flush_i,
    // Stream run levels
    input  logic         [NUM_STREAMS-1:0]                           run_pkt_i,
    output logic         [NUM_STREAMS-1:0]                           run_ack_pkt_o,
    output logic         [NUM_STREAMS-1:0]                           run_radio_o,
    input  logic         [NUM_STREAMS-1:0]                           run_ack_radio_i,
    // Switch arm levels
    input  logic         [NUM_STREAMS-1:0]                           switch_arm_pkt_i,
    output logic         [NUM_STREAMS-1:0]                           switch_arm_radio_o,
    // Radio time
    input  time_t                                                    radio_cycle_i,
    input  frame_t                                                   radio_frame_i,
    input  period_t                                                  radio_period_i,
    input  logic                                                     radio_frame_start_i,
    input  logic         [  TOD_SEC_W-1:0]                           tod_sec_i,
    input  logic         [ TOD_NSEC_W-1:0]                           tod_nsec_i,
    output time_t                                                    time_now_o,
    output epoch_t                                                   epoch_o,
    output logic         [  TOD_SEC_W-1:0]                           tod_sec_o,
    output logic         [ TOD_NSEC_W-1:0]                           tod_nsec_o,
    // Timing updates
    input  period_t                                                  period_value_i,
    input  logic                                                     period_update_i,
    input  frame_t                                                   frame_load_value_i,
    input  logic                                                     frame_load_update_i,
    output logic                                                     update_busy_o,
    // Radio events
    input  radio_event_t [NUM_STREAMS-1:0]                           radio_event_i,
    output radio_event_t [NUM_STREAMS-1:0]                           radio_event_o,
    // Peer resets
    output logic                                                     radio_in_reset_o,
    output logic                                                     pkt_in_reset_o,
    // Updates on the radio side
    output period_t                                                  period_radio_o,
    output logic                                                     period_radio_valid_o,
    output frame_t                                                   frame_load_radio_o,
    output logic                                                     frame_load_radio_valid_o
);

  localparam int unsigned TOD_W = TOD_SEC_W + TOD_NSEC_W;
  localparam int unsigned EPOCH_W = $bits(epoch_t) + TOD_W;
  localparam int unsigned EVENT_BITS = NUM_STREAMS * RADIO_EVENTS;
  localparam int unsigned PEER_RESET_STAGES = SYNC_STAGES - 1;
  localparam int unsigned LEVEL_STAGES = 2;
  localparam period_t PERIOD_RESET = period_t'(4_915_200);
  localparam epoch_t EPOCH_RESET = '{frame: '1, epoch: '0, period: PERIOD_RESET};

  // Reset announcement
  logic pkt_ready;
  logic radio_ready;
  logic pkt_block;
  logic radio_block;

  bby_sync_reset #(
      .STAGES(SETTLE_STAGES)
  ) u_settle_pkt (
      .clk_i (clk_pkt_i),
      .rst_ni(rst_pkt_ni),
      .rst_no(pkt_ready)
  );

  bby_sync_reset #(
      .STAGES(SETTLE_STAGES)
  ) u_settle_radio (
      .clk_i (clk_radio_i),
      .rst_ni(rst_radio_ni),
      .rst_no(radio_ready)
  );

  // Peer resets use one stage fewer than the data, so a side always
  // learns of the reset no later than it sees the first disturbed value.
  // While a side is in reset it takes the peer to be in reset too, so a
  // reset of both domains together raises no peer-reset event afterwards.
  // The ready levels enter the synchronizers straight from their flops and
  // are inverted only on the receiving side.
  logic radio_ready_sync;
  logic pkt_ready_sync;

  bby_sync_bit #(
      .STAGES     (PEER_RESET_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_radio_reset (
      .clk_i  (clk_pkt_i),
      .rst_ni (rst_pkt_ni),
      .async_i(radio_ready),
      .sync_o (radio_ready_sync)
  );

  bby_sync_bit #(
      .STAGES     (PEER_RESET_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_pkt_reset (
      .clk_i  (clk_radio_i),
      .rst_ni (rst_radio_ni),
      .async_i(pkt_ready),
      .sync_o (pkt_ready_sync)
  );

  assign radio_in_reset_o = !radio_ready_sync;
  assign pkt_in_reset_o   = !pkt_ready_sync;
  assign pkt_block        = radio_in_reset_o || !pkt_ready;
  assign radio_block      = pkt_in_reset_o || !radio_ready;

  // Sample FIFOs
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_fifo
    bby_cdc_fifo #(
        .DEPTH (CDC_FIFO_WORDS),
        .STAGES(SYNC_STAGES)
    ) u_fifo (
        .clk_wr_i  (clk_pkt_i),
        .rst_wr_ni (rst_pkt_ni),
        .wr_block_i(pkt_block),
        .wr_valid_i(fifo_wr_valid_i && (fifo_wr_stream_i == stream_t'(s))),
        .wr_word_i (fifo_wr_word_i),
        .free_o    (fifo_free_o[s]),
        .clk_rd_i  (clk_radio_i),
        .rst_rd_ni (rst_radio_ni),
        .rd_block_i(radio_block),
        .flush_i   (fifo_flush_i[s]),
        .rd_valid_o(fifo_rd_valid_o[s]),
        .rd_word_o (fifo_rd_word_o[s]),
        .rd_ready_i(fifo_rd_ready_i[s])
    );
  end

  // Run levels
  logic [NUM_STREAMS-1:0] run_sync;
  logic [NUM_STREAMS-1:0] run_ack_sync;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_run
    bby_sync_bit #(
        .STAGES(LEVEL_STAGES)
    ) u_sync_run (
        .clk_i  (clk_radio_i),
        .rst_ni (rst_radio_ni),
        .async_i(run_pkt_i[s]),
        .sync_o (run_sync[s])
    );

    bby_sync_bit #(
        .STAGES(LEVEL_STAGES)
    ) u_sync_run_ack (
        .clk_i  (clk_pkt_i),
        .rst_ni (rst_pkt_ni),
        .async_i(run_ack_radio_i[s]),
        .sync_o (run_ack_sync[s])
    );
  end

  assign run_radio_o   = radio_block ? '0 : run_sync;
  assign run_ack_pkt_o = pkt_block ? '0 : run_ack_sync;

  // Switch arm levels, cleared like the run levels. The aligner takes the
  // switch values when the synchronized level rises, and the registers hold
  // them unchanged while the level is high.
  logic [NUM_STREAMS-1:0] switch_arm_sync;
  logic [NUM_STREAMS-1:0] switch_arm_low_seen_q;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_switch_arm
    bby_sync_bit #(
        .STAGES(LEVEL_STAGES)
    ) u_sync_switch_arm (
        .clk_i  (clk_radio_i),
        .rst_ni (rst_radio_ni),
        .async_i(switch_arm_pkt_i[s]),
        .sync_o (switch_arm_sync[s])
    );
  end

  // After a block we pass the arm on only once it has been seen low. The stop
  // that a radio reset causes cancels the arm on the packet side, but that fall
  // can reach us after the block has ended, and the aligner would then take the
  // stale level as a fresh rising edge.
  always_ff @(posedge clk_radio_i or negedge rst_radio_ni) begin
    if (!rst_radio_ni) begin
      switch_arm_low_seen_q <= '0;
    end else if (radio_block) begin
      switch_arm_low_seen_q <= '0;
    end else begin
      switch_arm_low_seen_q <= switch_arm_low_seen_q | ~switch_arm_sync;
    end
  end

  assign switch_arm_radio_o = radio_block ? '0 : switch_arm_sync & switch_arm_low_seen_q;

  // Radio time as a Gray count
  time_t cycle_gray_q;
  time_t cycle_sync;
  time_t time_now_q;

  always_ff @(posedge clk_radio_i or negedge rst_radio_ni) begin
    if (!rst_radio_ni) begin
      cycle_gray_q <= '0;
    end else begin
      cycle_gray_q <= radio_cycle_i ^ (radio_cycle_i >> 1);
    end
  end

  bby_cdc_gray #(
      .WIDTH (TIME_W),
      .STAGES(SYNC_STAGES)
  ) u_sync_cycle (
      .clk_i (clk_pkt_i),
      .rst_ni(rst_pkt_ni),
      .gray_i(cycle_gray_q),
      .bin_o (cycle_sync)
  );

  // Hold the last time while the radio side is away
  always_ff @(posedge clk_pkt_i or negedge rst_pkt_ni) begin
    if (!rst_pkt_ni) begin
      time_now_q <= '0;
    end else if (!pkt_block) begin
      time_now_q <= cycle_sync;
    end
  end

  assign time_now_o = time_now_q;

  // Frame epoch with ToD
  time_t cycle_last_q;
  logic [TOD_W-1:0] tod_last_q;
  epoch_t epoch_capture;
  logic [EPOCH_W-1:0] epoch_held;
  // Busy and valid of the epoch are unused, a newer frame simply replaces the
  // older one that has not crossed yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic epoch_busy;
  logic epoch_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // The epoch is the pulse cycle, one before frame start, and ToD is only
  // stable on the pulse cycle, so both are taken from one cycle back.
  always_ff @(posedge clk_radio_i or negedge rst_radio_ni) begin
    if (!rst_radio_ni) begin
      cycle_last_q <= '0;
      tod_last_q   <= '0;
    end else begin
      cycle_last_q <= radio_cycle_i;
      tod_last_q   <= {tod_sec_i, tod_nsec_i};
    end
  end

  assign epoch_capture = '{frame: radio_frame_i, epoch: cycle_last_q, period: radio_period_i};

  bby_cdc_hold #(
      .WIDTH     (EPOCH_W),
      .RESET_DATA({EPOCH_RESET, {TOD_W{1'b0}}}),
      .STAGES    (SYNC_STAGES)
  ) u_epoch (
      .clk_src_i  (clk_radio_i),
      .rst_src_ni (rst_radio_ni),
      .src_clear_i(radio_block),
      .load_i     (radio_frame_start_i && !radio_block),
      .data_i     ({epoch_capture, tod_last_q}),
      .busy_o     (epoch_busy),
      .clk_dst_i  (clk_pkt_i),
      .rst_dst_ni (rst_pkt_ni),
      .dst_clear_i(pkt_block),
      .valid_o    (epoch_valid),
      .data_o     (epoch_held)
  );

  assign {epoch_o, tod_sec_o, tod_nsec_o} = epoch_held;

  // Period and frame load, with the period sent again whenever the link
  // comes back after either reset
  logic link_up_q;
  logic resend;
  logic period_busy;
  logic load_busy;

  always_ff @(posedge clk_pkt_i or negedge rst_pkt_ni) begin
    if (!rst_pkt_ni) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= !pkt_block;
    end
  end

  assign resend = !pkt_block && !link_up_q;

  bby_cdc_hold #(
      .WIDTH     (PERIOD_W),
      .RESET_DATA(PERIOD_RESET),
      .STAGES    (SYNC_STAGES)
  ) u_period (
      .clk_src_i  (clk_pkt_i),
      .rst_src_ni (rst_pkt_ni),
      .src_clear_i(pkt_block),
      .load_i     ((period_update_i || resend) && !pkt_block),
      .data_i     (period_value_i),
      .busy_o     (period_busy),
      .clk_dst_i  (clk_radio_i),
      .rst_dst_ni (rst_radio_ni),
      .dst_clear_i(radio_block),
      .valid_o    (period_radio_valid_o),
      .data_o     (period_radio_o)
  );

  bby_cdc_hold #(
      .WIDTH     (FRAME_W),
      .RESET_DATA('0),
      .STAGES    (SYNC_STAGES)
  ) u_frame_load (
      .clk_src_i  (clk_pkt_i),
      .rst_src_ni (rst_pkt_ni),
      .src_clear_i(pkt_block),
      .load_i     (frame_load_update_i && !pkt_block),
      .data_i     (frame_load_value_i),
      .busy_o     (load_busy),
      .clk_dst_i  (clk_radio_i),
      .rst_dst_ni (rst_radio_ni),
      .dst_clear_i(radio_block),
      .valid_o    (frame_load_radio_valid_o),
      .data_o     (frame_load_radio_o)
  );

  assign update_busy_o = period_busy || load_busy;

  // Radio events
  logic [EVENT_BITS-1:0] event_radio;
  logic [EVENT_BITS-1:0] event_pkt;

  assign event_radio = radio_event_i;

  bby_cdc_event #(
      .EVENTS (EVENT_BITS),
      .COUNT_W(3),
      .STAGES (SYNC_STAGES)
  ) u_event (
      .clk_radio_i  (clk_radio_i),
      .rst_radio_ni (rst_radio_ni),
      .radio_clear_i(radio_block),
      .event_i      (event_radio),
      .clk_pkt_i    (clk_pkt_i),
      .rst_pkt_ni   (rst_pkt_ni),
      .pkt_clear_i  (pkt_block),
      .event_o      (event_pkt)
  );

  assign radio_event_o = event_pkt;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_write_stream_known, fifo_wr_valid_i |-> !$isunknown(fifo_wr_stream_i),
      "cdc: write to an unknown stream", clk_pkt_i, rst_pkt_ni)

  `BBY_ASSERT_MESSAGE(a_update_held, period_update_i |-> !$isunknown(period_value_i),
      "cdc: period update with an unknown value", clk_pkt_i, rst_pkt_ni)

  `BBY_ASSERT_MESSAGE(a_time_gray_step, $countones(cycle_gray_q ^ $past(cycle_gray_q)) <= 1,
      "cdc: radio time Gray code moved by more than one bit", clk_radio_i, rst_radio_ni)

  `BBY_ASSERT_MESSAGE(a_valid_after_reset, pkt_in_reset_o |-> run_radio_o == '0,
      "cdc: run level crossed while the packet side is in reset", clk_radio_i, rst_radio_ni)

  `BBY_ASSERT_MESSAGE(a_switch_arm_after_reset, pkt_in_reset_o |-> switch_arm_radio_o == '0,
      "cdc: switch arm crossed while the packet side is in reset", clk_radio_i, rst_radio_ni)

  // Packet cycles the arm spends low between two arms, saturating
`ifndef SYNTHESIS
  localparam int unsigned ARM_LOW_MIN = 8;
  localparam int unsigned ARM_LOW_W = 4;
  logic [NUM_STREAMS-1:0][ARM_LOW_W-1:0] arm_low_q;

  always_ff @(posedge clk_pkt_i or negedge rst_pkt_ni) begin
    if (!rst_pkt_ni) begin
      arm_low_q <= '1;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (switch_arm_pkt_i[s]) begin
          arm_low_q[s] <= '0;
        end else if (arm_low_q[s] != '1) begin
          arm_low_q[s] <= arm_low_q[s] + ARM_LOW_W'(1);
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_arm_check
    `BBY_ASSERT_MESSAGE(a_switch_arm_low_time,
        switch_arm_pkt_i[s] |-> arm_low_q[s] == '0 || arm_low_q[s] >= ARM_LOW_W'(ARM_LOW_MIN),
        "cdc: switch arm low too briefly for the radio side to see the fall", clk_pkt_i,
        rst_pkt_ni)
  end
`endif

  `BBY_ASSERT_MESSAGE(a_epoch_moves_on_valid, !epoch_valid |-> $stable(epoch_held),
      "cdc: epoch changed without a transfer", clk_pkt_i, rst_pkt_ni)
  // verilog_format: on

endmodule
