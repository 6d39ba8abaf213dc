// Enable and arm checks of every stream, evaluated all the time
//
// Each stream gets a flag that its configuration, the frame period, its arm
// frame and the block-rate budget would all allow an enable now, at most three
// cycles after its inputs. The same rules run once more on the pending view of
// the stream of the current access, its pending rate, L, M, coefficient set and
// phase with its other fields from CFG, which together with the budget in
// bby_csr_budget gives the arm flag. Divisibility of the period by 3, 5 and 7 uses digit
// sums in base 4, 16 and 8, each of which is 1 modulo its divisor, so no
// divider is needed. The late limit must leave room for the delay drop,
// L x (late - LATE_MIN) >= K x M x cps, and we cap the excess over LATE_MIN at
// the largest right side to keep the product small.
`include "bby_assert.svh"

module bby_csr_enable_check
  import bby_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  stream_cfg_t [NUM_STREAMS-1:0]            stream_cfg_i,
    input  logic        [  COEF_SETS-1:0][TAP_W-1:0] tap_count_i,
    input  period_t                                  period_i,
    input  frame_t                                   frame_now_i,
    input  logic        [NUM_STREAMS-1:0]            running_i,
    input  switch_cfg_t [NUM_STREAMS-1:0]            pending_i,
    input  logic        [NUM_STREAMS-1:0]            counted_i,
    input  stream_t                                  stream_i,
    input  logic        [NUM_STREAMS-1:0]            capture_i,
    output logic        [NUM_STREAMS-1:0]            enable_ok_o,
    output logic                                     arm_ok_o
);

  // One check per stream and one for the pending view
  localparam int unsigned CHECKS = NUM_STREAMS + 1;
  localparam int unsigned ARM_CHECK = NUM_STREAMS;

  // Delay drop room, K x M x cps at most 63 x 8 x 16
  localparam int unsigned CPS_SHIFT_MAX = 4;
  localparam int unsigned NEED_MAX = ((1 << K_W) - 1) * RATIO_MAX * (1 << CPS_SHIFT_MAX);
  localparam int unsigned NEED_W = $clog2(NEED_MAX + 1);
  localparam int unsigned EXCESS_W = NEED_W;
  localparam int unsigned COVER_W = EXCESS_W + RATIO_W;

  // Coprime pairs, bit (L - 1) * 8 + (M - 1)
  function automatic logic [RATIO_MAX*RATIO_MAX-1:0] coprime_table();
    logic [RATIO_MAX*RATIO_MAX-1:0] table_bits;
    int unsigned a;
    int unsigned b;
    table_bits = '0;
    for (int unsigned l = 1; l <= RATIO_MAX; l++) begin
      for (int unsigned m = 1; m <= RATIO_MAX; m++) begin
        a = l;
        b = m;
        while (a != b) begin
          if (a > b) begin
            a = a - b;
          end else begin
            b = b - a;
          end
        end
        table_bits[(l-1)*RATIO_MAX+(m-1)] = (a == 1);
      end
    end
    return table_bits;
  endfunction

  localparam logic [RATIO_MAX*RATIO_MAX-1:0] COPRIME = coprime_table();

  function automatic logic ratio_in_range(ratio_t value);
    return (value != '0) && (value <= ratio_t'(RATIO_MAX));
  endfunction

  // Power of two in cps x M, as a count of low zero bits
  function automatic logic [3:0] block_twos(rate_e rate, ratio_t decim);
    logic [3:0] twos;
    case (decim)
      4'd2, 4'd6: twos = 4'd1;
      4'd4: twos = 4'd2;
      4'd8: twos = 4'd3;
      default: twos = 4'd0;
    endcase
    return twos + 4'(rate_shift(rate));
  endfunction

  function automatic logic divisible_by_3(period_t value);
    logic [5:0] digits;
    logic [3:0] folded;
    digits = '0;
    for (int i = 0; i < PERIOD_W / 2; i++) begin
      digits = digits + 6'(value[2*i+:2]);
    end
    folded = 4'(digits[5:4]) + 4'(digits[3:2]) + 4'(digits[1:0]);
    return (folded == 4'd0) || (folded == 4'd3) || (folded == 4'd6);
  endfunction

  function automatic logic divisible_by_5(period_t value);
    logic [6:0] digits;
    logic [4:0] folded;
    digits = '0;
    for (int i = 0; i < PERIOD_W / 4; i++) begin
      digits = digits + 7'(value[4*i+:4]);
    end
    folded = 5'(digits[6:4]) + 5'(digits[3:0]);
    return (folded == 5'd0) || (folded == 5'd5) || (folded == 5'd10) || (folded == 5'd15);
  endfunction

  function automatic logic divisible_by_7(period_t value);
    logic [5:0] digits;
    logic [3:0] folded;
    digits = '0;
    for (int i = 0; i < PERIOD_W / 3; i++) begin
      digits = digits + 6'(value[3*i+:3]);
    end
    folded = 4'(digits[5:3]) + 4'(digits[2:0]);
    return (folded == 4'd0) || (folded == 4'd7);
  endfunction

  // The pending view is picked into a register of its own, which the arm
  // check's wait states leave time for.
  stream_cfg_t [CHECKS-1:0] view_cfg;
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t arm_view_d, arm_view_q;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    arm_view_d = stream_cfg_i[stream_i];
    arm_view_d.rate = pending_i[stream_i].rate;
    arm_view_d.interp = pending_i[stream_i].interp;
    arm_view_d.decim = pending_i[stream_i].decim;
    arm_view_d.coef_set = pending_i[stream_i].coef_set;
    arm_view_d.phase = pending_i[stream_i].phase;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      view_cfg[s] = stream_cfg_i[s];
    end
    view_cfg[ARM_CHECK] = arm_view_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_view_q <= '0;
    end else begin
      arm_view_q <= arm_view_d;
    end
  end

  // Stage 1: period residues, frame, delay drop terms, advance
  period_t period_now_q;
  logic period_div3_q;
  logic period_div5_q;
  logic period_div7_q;
  frame_t frame_now_q;
  logic [CHECKS-1:0][RATIO_W-1:0][COVER_W-1:0] cover_term_d, cover_term_q;
  logic [CHECKS-1:0][NEED_W-1:0] need_d, need_q;
  logic [CHECKS-1:0][PERIOD_W:0] advance_d, advance_q;

  // L x excess leaves here as its four masked terms, summed in stage 2,
  // because the clamp and a first add do not fit one cycle after synthesis.
  always_comb begin
    for (int c = 0; c < CHECKS; c++) begin
      logic [LIMIT_W-1:0] late;
      logic [EXCESS_W-1:0] low_excess;
      logic [COVER_W-1:0] excess;
      ratio_t interp;
      late = view_cfg[c].late_limit;
      interp = view_cfg[c].interp;
      low_excess = late[EXCESS_W-1:0] - EXCESS_W'(LATE_MIN);
      if (late < LIMIT_W'(LATE_MIN)) begin
        excess = '0;
      end else if (late > LIMIT_W'(LATE_MIN + NEED_MAX)) begin
        excess = COVER_W'(NEED_MAX);
      end else begin
        excess = COVER_W'(low_excess);
      end
      for (int bit_index = 0; bit_index < RATIO_W; bit_index++) begin
        cover_term_d[c][bit_index] = (excess << bit_index) & {COVER_W{interp[bit_index]}};
      end
      need_d[c] = NEED_W'((NEED_W'(view_cfg[c].delay_drop) * NEED_W'(view_cfg[c].decim))
          << rate_shift(view_cfg[c].rate));
      advance_d[c] = (PERIOD_W + 1)'(view_cfg[c].timing_advance) + (PERIOD_W + 1)'(D_ALIGN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_now_q  <= '0;
      period_div3_q <= 1'b0;
      period_div5_q <= 1'b0;
      period_div7_q <= 1'b0;
      frame_now_q   <= '0;
      cover_term_q  <= '0;
      need_q        <= '0;
      advance_q     <= '0;
    end else begin
      period_now_q  <= period_i;
      period_div3_q <= divisible_by_3(period_i);
      period_div5_q <= divisible_by_5(period_i);
      period_div7_q <= divisible_by_7(period_i);
      frame_now_q   <= frame_now_i;
      cover_term_q  <= cover_term_d;
      need_q        <= need_d;
      advance_q     <= advance_d;
    end
  end

  // Stage 2: configuration rules, arm frame distance
  logic [CHECKS-1:0] static_ok_d, static_ok_q;
  frame_t [NUM_STREAMS-1:0] ahead_d, ahead_q;

  always_comb begin
    for (int c = 0; c < CHECKS; c++) begin
      // verilator lint_off UNUSEDSIGNAL
      stream_cfg_t cfg;
      // verilator lint_on UNUSEDSIGNAL
      logic [TAP_W-1:0] taps;
      logic [7:0] low_mask;
      logic odd_ok;
      logic ratio_ok;
      logic codes_ok;
      logic taps_ok;
      logic phase_ok;
      logic output_rate_ok;
      logic period_ok;
      logic limits_ok;
      logic advance_ok;

      cfg = view_cfg[c];
      taps = tap_count_i[cfg.coef_set];

      ratio_ok = ratio_in_range(cfg.interp) && ratio_in_range(cfg.decim) &&
          COPRIME[{3'(cfg.interp-4'd1), 3'(cfg.decim-4'd1)}];
      codes_ok = (cfg.rate inside {RATE_122M88, RATE_61M44, RATE_30M72})
          && (cfg.packing inside {PACK_16BIT, PACK_BFP9, PACK_BFP12});
      taps_ok = (taps != '0) && (taps <= TAP_W'(TAPS_MAX) - TAP_W'(cfg.phase));
      phase_ok = ratio_t'(cfg.phase) < cfg.decim;
      output_rate_ok = (8'(cfg.interp) <= (8'(cfg.decim) << rate_shift(cfg.rate)));

      low_mask = 8'((9'd1 << block_twos(cfg.rate, cfg.decim)) - 9'd1);
      case (cfg.decim)
        4'd3, 4'd6: odd_ok = period_div3_q;
        4'd5: odd_ok = period_div5_q;
        4'd7: odd_ok = period_div7_q;
        default: odd_ok = 1'b1;
      endcase
      period_ok = ((period_now_q[7:0] & low_mask) == '0) && odd_ok;

      limits_ok = (cfg.late_limit >= LIMIT_W'(LATE_MIN)) && (cfg.early_limit > cfg.late_limit);
      advance_ok = advance_q[c] < (PERIOD_W + 1)'(period_now_q);

      static_ok_d[c] = ratio_ok && codes_ok && taps_ok && phase_ok && output_rate_ok
          && period_ok && limits_ok && advance_ok;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      ahead_d[s] = stream_cfg_i[s].arm_frame - frame_now_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      static_ok_q <= '0;
      ahead_q     <= '0;
    end else begin
      static_ok_q <= static_ok_d;
      ahead_q     <= ahead_d;
    end
  end

  // Stage 2: room the late limit leaves, scaled by L
  logic [CHECKS-1:0][COVER_W-1:0] cover_q;
  logic [CHECKS-1:0][ NEED_W-1:0] need_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_q     <= '0;
      need_late_q <= '0;
    end else begin
      for (int c = 0; c < CHECKS; c++) begin
        cover_q[c] <= (cover_term_q[c][0] + cover_term_q[c][1])
            + (cover_term_q[c][2] + cover_term_q[c][3]);
      end
      need_late_q <= need_q;
    end
  end

  // Stage 3: delay drop room, arm frame
  logic [CHECKS-1:0] drop_ok_q;
  logic [NUM_STREAMS-1:0] ahead_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_ok_q  <= '0;
      ahead_ok_q <= '0;
    end else begin
      for (int c = 0; c < CHECKS; c++) begin
        drop_ok_q[c] <= cover_q[c] >= COVER_W'(need_late_q[c]);
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        ahead_ok_q[s] <= !ahead_q[s][FRAME_W-1] && (ahead_q[s] >= frame_t'(ARM_LEAD_FRAMES));
      end
    end
  end

  // Budget, in stages of its own
  logic [NUM_STREAMS-1:0] budget_enable_ok;
  logic budget_arm_ok;

  bby_csr_budget u_budget (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stream_cfg_i(stream_cfg_i),
      .pending_i   (pending_i),
      .running_i   (running_i),
      .counted_i   (counted_i),
      .stream_i    (stream_i),
      .capture_i   (capture_i),
      .enable_ok_o (budget_enable_ok),
      .arm_ok_o    (budget_arm_ok)
  );

  assign enable_ok_o = static_ok_q[NUM_STREAMS-1:0] & drop_ok_q[NUM_STREAMS-1:0] & ahead_ok_q
      & budget_enable_ok;
  assign arm_ok_o = static_ok_q[ARM_CHECK] && drop_ok_q[ARM_CHECK] && budget_arm_ok;

  // verilog_format: off
  `BBY_ASSERT(a_running_known, !$isunknown({running_i, counted_i}))
  // verilog_format: on

endmodule
