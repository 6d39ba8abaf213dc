// Hitless switch state of one stream on the radio side
//
// A rising edge of the synchronized arm captures the switch values and the
// switch frame S. The cadence changes ratio at the first strobe of the first
// frame from S on, and the first grant notice of a block with the switch
// configuration starts a wait of one grant latency. Once both have happened
// the switch is taken: the shadow takes the new fields and the event pulses.

`include "bby_assert.svh"

module bby_align_switch
  import bby_pkg::*;
#(
    // Cycles from a grant notice to its block or skip at the buffer
    parameter int unsigned GRANT_LATENCY = SRC_LATENCY + ALIGN_GAIN_LATENCY
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        active_i,
    // Ratio in the shadow
    input  rate_e       shadow_rate_i,
    input  ratio_t      shadow_interp_i,
    input  ratio_t      shadow_decim_i,
    // Packet side, sampled on the rising edge of the arm
    input  logic        arm_i,
    input  switch_cfg_t cfg_i,
    input  frame_t      frame_i,
    // Time base and cadence
    input  logic        frame_start_i,
    input  frame_t      frame_now_i,
    input  logic        window_start_i,
    output logic        window_switch_o,
    output rate_e       cadence_rate_o,
    output ratio_t      cadence_interp_o,
    output ratio_t      cadence_decim_o,
    // Resampler notices
    input  logic        notice_i,
    input  logic        notice_switched_i,
    input  logic        skip_later_switched_i,
    output ratio_t      block_interp_o,
    output ratio_t      skip_interp_o,
    output ratio_t      skip_interp_next_o,
    // Switch
    output switch_cfg_t cfg_o,
    output logic        armed_o,
    output logic        take_o
);

  localparam int unsigned LAND_W = $clog2(GRANT_LATENCY);

  logic arm_q;
  logic capture;
  logic cancel;
  logic take;
  logic landed;
  logic armed_d, armed_q;
  switch_cfg_t cfg_d, cfg_q;
  frame_t frame_d, frame_q;
  logic reached_d, reached_q;
  logic switched_d, switched_q;
  logic notified_d, notified_q;
  logic [LAND_W-1:0] land_count_d, land_count_q;
  frame_t frame_distance;
  logic   cadence_switched;
  ratio_t skip_interp_next_q;
  ratio_t skip_interp_q;

  assign capture = arm_i && !arm_q && active_i;
  assign cancel = armed_q && !arm_i;
  assign landed = notified_q && (land_count_q == '0);
  assign take = armed_q && arm_i && active_i && switched_q && landed;
  assign frame_distance = frame_now_i - frame_q;

  // Blocks and skips granted before the flagged block read the shadow when
  // they reach the gain and the buffer. The switch waits until the last of
  // them has landed, so they never see the new shadow.
  always_comb begin
    armed_d      = armed_q;
    cfg_d        = cfg_q;
    frame_d      = frame_q;
    reached_d    = reached_q;
    switched_d   = switched_q;
    notified_d   = notified_q;
    land_count_d = land_count_q;

    if (frame_start_i) begin
      reached_d = !frame_distance[FRAME_W-1];
    end
    if (window_start_i && armed_q && reached_q) begin
      switched_d = 1'b1;
    end
    if (notified_q && (land_count_q != '0)) begin
      land_count_d = land_count_q - LAND_W'(1);
    end
    if (notice_i && notice_switched_i && armed_q && !notified_q) begin
      notified_d   = 1'b1;
      land_count_d = LAND_W'(GRANT_LATENCY - 1);
    end

    if (capture) begin
      armed_d    = 1'b1;
      cfg_d      = cfg_i;
      frame_d    = frame_i;
      reached_d  = 1'b0;
      switched_d = 1'b0;
      notified_d = 1'b0;
    end else if (take || cancel || !active_i) begin
      armed_d    = 1'b0;
      switched_d = 1'b0;
      notified_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q        <= 1'b0;
      armed_q      <= 1'b0;
      cfg_q        <= '0;
      frame_q      <= '0;
      reached_q    <= 1'b0;
      switched_q   <= 1'b0;
      notified_q   <= 1'b0;
      land_count_q <= '0;
    end else begin
      arm_q        <= arm_i;
      armed_q      <= armed_d;
      cfg_q        <= cfg_d;
      frame_q      <= frame_d;
      reached_q    <= reached_d;
      switched_q   <= switched_d;
      notified_q   <= notified_d;
      land_count_q <= land_count_d;
    end
  end

  // Skips land in resampler order, so the L of a skip is resolved from its
  // notice bit two cycles before it lands. The buffer's payment search then
  // reads the L of next cycle's skip from a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_interp_next_q <= ratio_t'(1);
      skip_interp_q      <= ratio_t'(1);
    end else begin
      skip_interp_next_q <= skip_later_switched_i ? cfg_q.interp : shadow_interp_i;
      skip_interp_q      <= skip_interp_next_q;
    end
  end

  // Ratio of the cadence in force, and L of the blocks granted from now on
  assign cadence_switched   = armed_q && switched_q;
  assign window_switch_o    = armed_q && reached_q;
  assign cadence_rate_o     = cadence_switched ? cfg_q.rate : shadow_rate_i;
  assign cadence_interp_o   = cadence_switched ? cfg_q.interp : shadow_interp_i;
  assign cadence_decim_o    = cadence_switched ? cfg_q.decim : shadow_decim_i;
  assign block_interp_o     = (armed_q && notified_q) ? cfg_q.interp : shadow_interp_i;
  assign skip_interp_o      = skip_interp_q;
  assign skip_interp_next_o = skip_interp_next_q;
  assign cfg_o              = cfg_q;
  assign armed_o            = armed_q;
  assign take_o             = take;

  // verilog_format: off
  // Assertions
  `BBY_ASSERT_MESSAGE(a_flags_need_arm, !armed_q |-> !switched_q && !notified_q,
      "align_switch: switch progress without an armed switch")

  `BBY_ASSERT_MESSAGE(a_taken_once, take |=> !armed_q && !take_o,
      "align_switch: switch taken twice")

  `BBY_ASSERT_MESSAGE(a_armed_only_active, armed_q |-> $past(active_i),
      "align_switch: switch armed on a stopped stream")

  `BBY_ASSERT_MESSAGE(a_switch_ratio_known,
      armed_q |-> (cfg_q.interp != '0) && (cfg_q.decim != '0)
      && (cfg_q.rate inside {RATE_122M88, RATE_61M44, RATE_30M72}),
      "align_switch: switch captured with a ratio or rate the arm checks refuse")

  `BBY_ASSERT_INIT(a_land_width, GRANT_LATENCY >= 2 && GRANT_LATENCY <= (1 << LAND_W),
      "align_switch: grant latency does not fit the landing count")

  `BBY_COVER(c_switch_taken, take)
  `BBY_COVER(c_switch_cancelled, cancel)
  `BBY_COVER(c_flagged_after_window, take && $past(!landed) && $past(switched_q))
  // verilog_format: on

endmodule
