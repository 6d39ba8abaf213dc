// Hitless switch registers, arm checks and the taken and cancelled handshake
//
// Each stream keeps its pending values, the frame of its latest arm and the
// armed flag. An arm write is held for the longest access, and its frame and
// window checks run in a pipeline over those wait states before they meet the
// configuration and budget checks from bby_csr_enable_check. The flag clears
// on a take or a stop and then stays low for at least ARM_LOW_CYCLES, so the
// radio side's synchronizer sees every fall.
`include "bby_assert.svh"

module bby_csr_switch
  import bby_pkg::*;
#(
    parameter int unsigned OFFSET_W = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Access, stable from the decode cycle to the commit
    input  stream_t                        stream_i,
    input  logic         [   OFFSET_W-1:0] offset_i,
    input  logic         [ APB_DATA_W-1:0] data_i,
    input  logic                           write_i,
    output logic                           refuse_o,
    output logic                           arm_access_o,
    output logic                           arm_refuse_o,
    output logic                           late_refuse_o,
    output logic         [ APB_DATA_W-1:0] read_word_o,
    output logic         [  COEF_SETS-1:0] set_armed_o,
    // Stream state
    input  stream_cfg_t  [NUM_STREAMS-1:0] stream_cfg_i,
    input  logic         [NUM_STREAMS-1:0] enable_i,
    input  logic         [NUM_STREAMS-1:0] stop_i,
    input  logic         [NUM_STREAMS-1:0] stop_event_i,
    input  logic                           arm_ok_i,
    input  epoch_t                         epoch_i,
    input  time_t                          time_now_i,
    input  radio_event_t [NUM_STREAMS-1:0] radio_event_i,
    // Switch state
    output logic         [NUM_STREAMS-1:0] armed_o,
    output logic         [NUM_STREAMS-1:0] counted_o,
    output logic         [NUM_STREAMS-1:0] arm_write_o,
    output switch_cfg_t  [NUM_STREAMS-1:0] switch_cfg_o,
    output frame_t       [NUM_STREAMS-1:0] switch_frame_o,
    output logic         [NUM_STREAMS-1:0] take_o,
    output logic         [NUM_STREAMS-1:0] cancel_o
);

  localparam logic [OFFSET_W-1:0] SWREG_PENDING_CFG = 0;
  localparam logic [OFFSET_W-1:0] SWREG_PENDING_GAIN = 1;
  localparam logic [OFFSET_W-1:0] SWREG_SWITCH = 2;

  // Fields of PENDING_CFG and SWITCH
  localparam int unsigned CFG_RATE_LSB = 0;
  localparam int unsigned CFG_INTERP_LSB = 4;
  localparam int unsigned CFG_DECIM_LSB = 8;
  localparam int unsigned CFG_COEF_SET_LSB = 12;
  localparam int unsigned CFG_PHASE_LSB = 24;
  localparam int unsigned RATE_W = $bits(rate_e);
  localparam int unsigned ARM_BIT = 31;

  localparam int unsigned ARM_LOW_CYCLES = 8;
  localparam int unsigned LOW_COUNT_W = $clog2(ARM_LOW_CYCLES);
  localparam logic [LOW_COUNT_W-1:0] LOW_SETTLED = LOW_COUNT_W'(ARM_LOW_CYCLES - 1);

  // Window bound, one row per distance bit and three more
  localparam int unsigned DISTANCE_W = FRAME_W - 1;
  localparam int unsigned ROWS = DISTANCE_W + 3;
  localparam int unsigned ROW_ADVANCE = DISTANCE_W;
  localparam int unsigned ROW_EARLY = DISTANCE_W + 1;
  localparam int unsigned ROW_ELAPSED = DISTANCE_W + 2;
  localparam int unsigned WIDE_W = TIME_W + 2;
  localparam int unsigned LOW_W = WIDE_W / 2;
  localparam int unsigned HIGH_W = WIDE_W - LOW_W;
  localparam int unsigned TIME_LOW_W = TIME_W / 2;
  localparam int unsigned TIME_HIGH_W = TIME_W - TIME_LOW_W;

  typedef logic [WIDE_W-1:0] wide_t;

  typedef struct packed {
    wide_t sum;
    wide_t carry;
  } csa_t;

  function automatic csa_t compress(wide_t a, wide_t b, wide_t c);
    csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  switch_cfg_t [NUM_STREAMS-1:0] pending_q;
  frame_t [NUM_STREAMS-1:0] frame_q;
  logic [NUM_STREAMS-1:0] armed_q;
  logic [NUM_STREAMS-1:0][LOW_COUNT_W-1:0] low_count_q;
  logic [NUM_STREAMS-1:0] taken_event_q;
  logic [NUM_STREAMS-1:0] started_q;

  // The time base is registered where it enters, because it comes from flops
  // of the crossing with a wide fan-out and the time subtractor right behind
  // the port missed the packet clock in one build. The arm checks, the start
  // flag included, all see the same copy one cycle late.
  time_t time_now_q;
  epoch_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_now_q <= '0;
      epoch_q    <= '0;
    end else begin
      time_now_q <= time_now_i;
      epoch_q    <= epoch_i;
    end
  end

  // Take, cancel and arm of each stream
  logic [NUM_STREAMS-1:0] take;
  logic [NUM_STREAMS-1:0] cancel;
  logic [NUM_STREAMS-1:0] arm_write;
  logic [NUM_STREAMS-1:0] pending_write;
  logic [NUM_STREAMS-1:0] settled;

  // A take in the cycle of a stop still counts. The stop write is decoded
  // late in the cycle, and keeping it out of the take keeps the copy into
  // CFG and the window's boundary push on registered inputs.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      take[s] = taken_event_q[s] && armed_q[s];
      cancel[s] = armed_q[s] && stop_i[s] && !taken_event_q[s];
      arm_write[s] = write_i && (stream_i == stream_t'(s)) && (offset_i == SWREG_SWITCH);
      pending_write[s] = write_i && (stream_i == stream_t'(s)) && (offset_i != SWREG_SWITCH);
      settled[s] = (low_count_q[s] == LOW_SETTLED);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= '0;
      frame_q       <= '0;
      low_count_q   <= {NUM_STREAMS{LOW_SETTLED}};
      taken_event_q <= '0;
      started_q     <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (take[s] || cancel[s]) begin
          armed_q[s] <= 1'b0;
        end else if (arm_write[s]) begin
          armed_q[s] <= 1'b1;
        end
        if (arm_write[s]) begin
          frame_q[s] <= data_i[FRAME_W-1:0];
        end
        if (armed_q[s]) begin
          low_count_q[s] <= '0;
        end else if (!settled[s]) begin
          low_count_q[s] <= low_count_q[s] + 1'b1;
        end
        taken_event_q[s] <= radio_event_i[s].switch_taken;
        started_q[s] <= enable_i[s]
            && (started_q[s] || (epoch_q.frame == stream_cfg_i[s].arm_frame));
      end
    end
  end

  // Pending values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        pending_q[s] <= '{
            rate: RATE_122M88,
            interp: ratio_t'(1),
            decim: ratio_t'(1),
            coef_set: '0,
            phase: '0,
            gain: GAIN_UNITY
        };
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (pending_write[s] && (offset_i == SWREG_PENDING_CFG)) begin
          pending_q[s].rate     <= rate_e'(data_i[CFG_RATE_LSB+:RATE_W]);
          pending_q[s].interp   <= data_i[CFG_INTERP_LSB+:RATIO_W];
          pending_q[s].decim    <= data_i[CFG_DECIM_LSB+:RATIO_W];
          pending_q[s].coef_set <= data_i[CFG_COEF_SET_LSB+:COEF_SET_W];
          pending_q[s].phase    <= data_i[CFG_PHASE_LSB+:PHASE_W];
        end
        if (pending_write[s] && (offset_i == SWREG_PENDING_GAIN)) begin
          pending_q[s].gain <= data_i[GAIN_W-1:0];
        end
      end
    end
  end

  // Refusals known at the check and in the commit cycle. The late ones follow
  // the registers in the commit cycle itself, so a write there meets a take as
  // if the switch were still armed.
  assign refuse_o = (offset_i == SWREG_SWITCH) && !data_i[ARM_BIT];
  assign arm_access_o = (offset_i == SWREG_SWITCH) && data_i[ARM_BIT];

  // An arm also waits out the low time of the stream's last switch. Every arm
  // is the longest access, so this refuses exactly an arm whose switch was
  // still armed in its first access cycle. An arm meets only the stops that
  // events start, because the write that clears ENABLE is an access of its own.
  //
  // The late refusal is only read in the commit cycle, at least two cycles
  // after the address was captured, so it selects its stream and register
  // with flops of its own instead of the shared address decode.
  logic [NUM_STREAMS-1:0] late_stream_q;
  logic late_switch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_stream_q <= NUM_STREAMS'(1);
      late_switch_q <= 1'b0;
    end else begin
      late_stream_q <= NUM_STREAMS'(1) << stream_i;
      late_switch_q <= offset_i == SWREG_SWITCH;
    end
  end

  always_comb begin
    late_refuse_o = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (late_stream_q[s]) begin
        if (late_switch_q) begin
          late_refuse_o |= armed_q[s] || !settled[s] || !enable_i[s] || stop_event_i[s];
        end else begin
          late_refuse_o |= armed_q[s];
        end
      end
    end
  end

  always_comb begin
    set_armed_o = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (armed_q[s]) begin
        set_armed_o[pending_q[s].coef_set] = 1'b1;
      end
    end
  end

  // Arm stage 1: frame distances, low half of the time since the latest
  // epoch, the stream's timing advance and early limit
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t pick_cfg;
  // verilator lint_on UNUSEDSIGNAL
  frame_t distance_q;
  frame_t arm_distance_q;
  logic started_now_q;
  logic [TIME_LOW_W-1:0] elapsed_low_q;
  logic elapsed_borrow_q;
  logic [TIME_HIGH_W-1:0] time_high_q;
  logic [TIME_HIGH_W-1:0] epoch_high_q;
  logic [TA_W-1:0] advance_q;
  logic [LIMIT_W-1:0] early_q;
  period_t period_q;

  logic [TIME_LOW_W:0] elapsed_low;

  assign pick_cfg = stream_cfg_i[stream_i];
  assign elapsed_low = {1'b0, time_now_q[TIME_LOW_W-1:0]} - {1'b0, epoch_q.epoch[TIME_LOW_W-1:0]};

  // The written frame and the stream's arm frame are registered here a cycle
  // ahead, which keeps the write data's fan-out and the stream decode off the
  // subtractors. CFG cannot change while the stream runs, and the access holds
  // its address and data for longer than the pipeline takes to settle.
  frame_t switch_frame_q;
  frame_t arm_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_frame_q <= '0;
      arm_frame_q    <= '0;
    end else begin
      switch_frame_q <= data_i[FRAME_W-1:0];
      arm_frame_q    <= pick_cfg.arm_frame;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      distance_q       <= '0;
      arm_distance_q   <= '0;
      started_now_q    <= 1'b0;
      elapsed_low_q    <= '0;
      elapsed_borrow_q <= 1'b0;
      time_high_q      <= '0;
      epoch_high_q     <= '0;
      advance_q        <= '0;
      early_q          <= '0;
      period_q         <= '0;
    end else begin
      distance_q <= switch_frame_q - epoch_q.frame;
      arm_distance_q <= arm_frame_q - epoch_q.frame;
      started_now_q <= started_q[stream_i] || (epoch_q.frame == arm_frame_q);
      elapsed_low_q <= elapsed_low[TIME_LOW_W-1:0];
      elapsed_borrow_q <= elapsed_low[TIME_LOW_W];
      time_high_q <= time_now_q[TIME_W-1:TIME_LOW_W];
      epoch_high_q <= epoch_q.epoch[TIME_W-1:TIME_LOW_W];
      advance_q <= pick_cfg.timing_advance;
      early_q <= pick_cfg.early_limit;
      period_q <= epoch_q.period;
    end
  end

  // Arm stage 2: high half of the time since the epoch. The 40-bit subtract
  // missed the packet clock in one cycle, and a carry-select split of it was
  // merged back by synthesis, so the low half's borrow is registered instead.
  // The rest of the pipeline follows a cycle later, which the arm write's
  // wait states leave room for.
  time_t elapsed_q;
  logic [DISTANCE_W-1:0] window_distance_q;
  period_t window_period_q;
  logic range_ok_q;
  logic frame_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q         <= '0;
      window_distance_q <= '0;
      window_period_q   <= '0;
      range_ok_q        <= 1'b0;
      frame_ok_q        <= 1'b0;
    end else begin
      elapsed_q <= {time_high_q - epoch_high_q - TIME_HIGH_W'(elapsed_borrow_q), elapsed_low_q};
      window_distance_q <= distance_q[DISTANCE_W-1:0];
      window_period_q <= period_q;
      range_ok_q <= !distance_q[FRAME_W-1] && (distance_q >= frame_t'(ARM_LEAD_FRAMES));
      frame_ok_q <= started_now_q || ($signed(distance_q) > $signed(arm_distance_q));
    end
  end

  // Arm stage 3: d(S) x P + TA - EARLY_LIMIT - elapsed - 1 in carry-save
  // form, which is negative exactly when the window of sample 0 of frame S
  // has opened. The product enters as one shifted copy of the period per
  // distance bit, so no carry chain runs in this stage. The early limit is
  // subtracted as its complement, and its plus one fills the free low bit of
  // the first carry row.
  wide_t [ROWS-1:0] row;
  wide_t first_carry;
  csa_t level1[6];
  csa_t level2[4];
  csa_t level3[2];
  csa_t level4[2];
  csa_t level5;
  csa_t level6;
  wide_t window_sum_q;
  wide_t window_carry_q;
  logic frame_rules_ok_q;

  always_comb begin
    for (int i = 0; i < DISTANCE_W; i++) begin
      row[i] = window_distance_q[i] ? wide_t'(window_period_q) << i : '0;
    end
    row[ROW_ADVANCE] = wide_t'(advance_q);
    row[ROW_EARLY]   = ~wide_t'(early_q);
    row[ROW_ELAPSED] = ~{{(WIDE_W - TIME_W) {elapsed_q[TIME_W-1]}}, elapsed_q};
  end

  for (genvar i = 0; i < 6; i++) begin : g_level1
    assign level1[i] = compress(row[3*i], row[3*i+1], row[3*i+2]);
  end

  assign first_carry = level1[0].carry | wide_t'(1);
  assign level2[0] = compress(level1[0].sum, first_carry, level1[1].sum);
  assign level2[1] = compress(level1[1].carry, level1[2].sum, level1[2].carry);
  assign level2[2] = compress(level1[3].sum, level1[3].carry, level1[4].sum);
  assign level2[3] = compress(level1[4].carry, level1[5].sum, level1[5].carry);
  assign level3[0] = compress(level2[0].sum, level2[0].carry, level2[1].sum);
  assign level3[1] = compress(level2[1].carry, level2[2].sum, level2[2].carry);
  assign level4[0] = compress(level3[0].sum, level3[0].carry, level3[1].sum);
  assign level4[1] = compress(level3[1].carry, level2[3].sum, level2[3].carry);
  assign level5 = compress(level4[0].sum, level4[0].carry, level4[1].sum);
  assign level6 = compress(level5.sum, level5.carry, level4[1].carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sum_q     <= '0;
      window_carry_q   <= '0;
      frame_rules_ok_q <= 1'b0;
    end else begin
      window_sum_q     <= level6.sum;
      window_carry_q   <= level6.carry;
      frame_rules_ok_q <= range_ok_q && frame_ok_q;
    end
  end

  // Arm stage 4: low half
  logic [LOW_W:0] low_sum;
  logic low_carry_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;
  logic rules_ok_q;

  assign low_sum = {1'b0, window_sum_q[LOW_W-1:0]} + {1'b0, window_carry_q[LOW_W-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_carry_q  <= 1'b0;
      high_sum_q   <= '0;
      high_carry_q <= '0;
      rules_ok_q   <= 1'b0;
    end else begin
      low_carry_q  <= low_sum[LOW_W];
      high_sum_q   <= window_sum_q[WIDE_W-1:LOW_W];
      high_carry_q <= window_carry_q[WIDE_W-1:LOW_W];
      rules_ok_q   <= frame_rules_ok_q;
    end
  end

  // Arm stage 5: high half, whose sign tells whether the window has opened.
  // The result is first seen in the last wait state, where the configuration
  // and budget flag from bby_csr_enable_check joins it.
  logic [HIGH_W-1:0] high_sum;
  logic arm_refuse_q;

  assign high_sum = high_sum_q + high_carry_q + HIGH_W'(low_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_refuse_q <= 1'b1;
    end else begin
      arm_refuse_q <= !rules_ok_q || high_sum[HIGH_W-1];
    end
  end

  assign arm_refuse_o = arm_refuse_q || !arm_ok_i;

  // Read stage 1, the stream
  typedef struct packed {
    switch_cfg_t pending;
    frame_t      frame;
    logic        armed;
  } switch_view_t;

  switch_view_t pick_q;
  logic [OFFSET_W-1:0] offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q   <= '0;
      offset_q <= '0;
    end else begin
      pick_q <= '{
          pending: pending_q[stream_i],
          frame: frame_q[stream_i],
          armed: armed_q[stream_i]
      };
      offset_q <= offset_i;
    end
  end

  // Read stage 2, the word
  logic [APB_DATA_W-1:0] word_d;
  logic [APB_DATA_W-1:0] word_q;

  always_comb begin
    word_d = '0;
    case (offset_q)
      SWREG_PENDING_CFG: begin
        word_d[CFG_RATE_LSB+:RATE_W]         = pick_q.pending.rate;
        word_d[CFG_INTERP_LSB+:RATIO_W]      = pick_q.pending.interp;
        word_d[CFG_DECIM_LSB+:RATIO_W]       = pick_q.pending.decim;
        word_d[CFG_COEF_SET_LSB+:COEF_SET_W] = pick_q.pending.coef_set;
        word_d[CFG_PHASE_LSB+:PHASE_W]       = pick_q.pending.phase;
      end
      SWREG_PENDING_GAIN: word_d = APB_DATA_W'(pick_q.pending.gain);
      default: begin
        word_d[FRAME_W-1:0] = pick_q.frame;
        word_d[ARM_BIT]     = pick_q.armed;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q <= word_d;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      counted_o[s] = armed_q[s] || !settled[s];
    end
  end

  assign read_word_o    = word_q;
  assign armed_o        = armed_q;
  assign switch_cfg_o   = pending_q;
  assign switch_frame_o = frame_q;
  assign arm_write_o    = arm_write;
  assign take_o         = take;
  assign cancel_o       = cancel;

  // verilog_format: off
  `BBY_ASSERT(a_inputs_known, !$isunknown({write_i, stop_i, stop_event_i, enable_i}))
  `BBY_ASSERT(a_event_stops_counted, (stop_event_i & ~stop_i) == '0)
  `BBY_ASSERT(a_arm_bit_set, write_i && (offset_i == SWREG_SWITCH) |-> data_i[ARM_BIT])
  `BBY_ASSERT(a_late_select,
      $stable(stream_i) && $stable(offset_i) |->
      late_stream_q == (NUM_STREAMS'(1) << stream_i) && late_switch_q == (offset_i == SWREG_SWITCH))
  `BBY_ASSERT_INIT(a_tree_shape, ROWS == 18,
      "bby_csr_switch: the window tree is wired for 18 rows")

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_assert
    `BBY_ASSERT(a_armed_values_held,
        armed_q[s] |=> $stable(pending_q[s]) && $stable(frame_q[s]))
    `BBY_ASSERT(a_arm_only_running,
        arm_write[s] |-> enable_i[s] && !stop_i[s] && !armed_q[s] && settled[s])
    `BBY_ASSERT(a_low_before_rise, $rose(armed_q[s]) |-> $past(settled[s]))
    `BBY_ASSERT(a_take_once, take[s] |=> !armed_q[s] && !take[s])
    `BBY_ASSERT(a_not_armed_while_stopped, armed_q[s] |-> enable_i[s])
    `BBY_COVER(c_take_meets_stop, taken_event_q[s] && armed_q[s] && stop_i[s])
    `BBY_COVER(c_taken_after_cancel, taken_event_q[s] && !armed_q[s])
  end
`endif
  // verilog_format: on

endmodule
