// Operand routing of the resampler engine
//
// The granted stream's history and its coefficient set are spread over the 48
// complex MAC slots, sorted by residue as the slot layout tables give them for
// the block's L and M. Entries past the stream's fill count read as zero, and
// so do taps past the set's tap count. A block of phase p moves its set p taps
// up the slots, so the slot of tap t takes h[t - p] and the slots of taps below
// p read zero. The samples leave in registers and the coefficients as radix-4
// digits, recoded here for the multipliers.

`include "bby_assert.svh"

module bby_src_route
  import bby_pkg::*;
  import bby_src_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic    [NUM_STREAMS-1:0]                 grant_i,
    input  ratio_t  [NUM_STREAMS-1:0]                 interp_i,
    input  ratio_t  [NUM_STREAMS-1:0]                 decim_i,
    input  logic    [NUM_STREAMS-1:0][COEF_SET_W-1:0] coef_set_i,
    input  logic    [NUM_STREAMS-1:0][   PHASE_W-1:0] phase_i,
    input  logic    [NUM_STREAMS-1:0]                 clear_i,
    input  sample_t [NUM_STREAMS-1:0][    WINDOW-1:0] window_i_i,
    input  sample_t [NUM_STREAMS-1:0][    WINDOW-1:0] window_q_i,
    input  logic    [NUM_STREAMS-1:0][    FILL_W-1:0] fill_i,
    input  coef_t   [  COEF_SETS-1:0][  TAPS_MAX-1:0] coef_i,
    input  logic    [  COEF_SETS-1:0][       TAP_W:0] tap_count_i,
    output sample_t [      SLOTS-1:0]                 operand_i_o,
    output sample_t [      SLOTS-1:0]                 operand_q_o,
    output digits_t [      SLOTS-1:0]                 digit_neg_o,
    output digits_t [      SLOTS-1:0]                 digit_one_o,
    output digits_t [      SLOTS-1:0]                 digit_two_o
);

  // Coefficients past each set's tap count read as zero. Neither can change
  // while a running stream uses the set.
  localparam int unsigned TAP_GROUP = 4;
  localparam int unsigned TAP_GROUPS = TAPS_MAX / TAP_GROUP;
  localparam int unsigned PHASES = 1 << PHASE_W;

  coef_t [COEF_SETS-1:0][TAPS_MAX-1:0] used_coef;
  logic [COEF_SETS-1:0][TAP_GROUPS-1:0] group_used;
  logic [COEF_SETS-1:0][TAP_GROUPS-1:0][PHASES-1:0] shift_used;

  always_comb begin
    for (int c = 0; c < COEF_SETS; c++) begin
      for (int t = 0; t < TAPS_MAX; t++) begin
        used_coef[c][t] = ((TAP_W + 1)'(t) < tap_count_i[c]) ? coef_i[c][t] : '0;
      end
      for (int k = 0; k < TAP_GROUPS; k++) begin
        group_used[c][k] = (TAP_W + 1)'(k * TAP_GROUP) < tap_count_i[c];
        for (int p = 0; p < PHASES; p++) begin
          shift_used[c][k][p] = (k * TAP_GROUP + TAP_GROUP - 1 >= p)
              && ((TAP_W + 1)'((k * TAP_GROUP > p) ? k * TAP_GROUP - p : 0) < tap_count_i[c]);
        end
      end
    end
  end

  // Ratio and set of the granted stream, from the one-hot grant
  //
  // The grant is registered here as a one-hot select rather than taken from
  // the engine control, because it selects some 1,800 window bits and must sit
  // in the same module as the multiplexers it drives. The coefficient set is
  // registered as one select per set and group of four taps, set only where
  // the group holds a tap within the set's tap count. The selects therefore
  // differ, synthesis keeps them apart, and each drives four coefficients
  // instead of all 48. The phase is registered the same way, one select per
  // group and phase, set where the group takes a tap of the set at that shift.
  logic granted;
  ratio_t granted_interp;
  ratio_t granted_decim;
  logic [COEF_SETS-1:0] set_hit;
  logic [TAP_GROUPS-1:0][COEF_SETS-1:0] group_select_d;
  logic [PHASES-1:0] phase_hit;
  logic [TAP_GROUPS-1:0][PHASES-1:0] phase_select_d;

  always_comb begin
    granted        = 1'b0;
    granted_interp = '0;
    granted_decim  = '0;
    set_hit        = '0;
    phase_hit      = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (grant_i[s]) begin
        granted |= !clear_i[s];
        granted_interp |= interp_i[s];
        granted_decim |= decim_i[s];
      end
      for (int c = 0; c < COEF_SETS; c++) begin
        if (grant_i[s] && coef_set_i[s] == COEF_SET_W'(c)) begin
          set_hit[c] = 1'b1;
        end
      end
      for (int p = 0; p < PHASES; p++) begin
        if (grant_i[s] && phase_i[s] == PHASE_W'(p)) begin
          phase_hit[p] = 1'b1;
        end
      end
    end
    for (int k = 0; k < TAP_GROUPS; k++) begin
      for (int c = 0; c < COEF_SETS; c++) begin
        group_select_d[k][c] = set_hit[c] && group_used[c][k];
      end
      for (int p = 0; p < PHASES; p++) begin
        phase_select_d[k][p] = 1'b0;
        for (int c = 0; c < COEF_SETS; c++) begin
          phase_select_d[k][p] |= phase_hit[p] && set_hit[c] && shift_used[c][k][p];
        end
      end
    end
  end

  // Granted block
  logic valid_q;
  logic [NUM_STREAMS-1:0] select_q;
  ratio_t interp_q;
  ratio_t decim_q;
  logic [TAP_GROUPS-1:0][COEF_SETS-1:0] group_select_q;
  logic [TAP_GROUPS-1:0][PHASES-1:0] phase_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= 1'b0;
      select_q       <= '0;
      interp_q       <= '0;
      decim_q        <= '0;
      group_select_q <= '0;
      phase_select_q <= '0;
    end else begin
      valid_q        <= granted;
      select_q       <= grant_i;
      interp_q       <= granted_interp;
      decim_q        <= granted_decim;
      group_select_q <= group_select_d;
      phase_select_q <= phase_select_d;
    end
  end

  sample_t [WINDOW-1:0] window_i;
  sample_t [WINDOW-1:0] window_q;
  coef_t [TAPS_MAX-1:0] set_coef;
  coef_t [TAPS_MAX-1:0] shift_coef;
  logic [FILL_W-1:0] fill;
  pair_mask_t route_pair;
  ratio_mask_t route_ratio;
  sample_t [SLOTS-1:0] operand_i_d;
  sample_t [SLOTS-1:0] operand_q_d;
  coef_t [SLOTS-1:0] operand_coef_d;
  sample_t [SLOTS-1:0] operand_i_q;
  sample_t [SLOTS-1:0] operand_q_q;
  digits_t [SLOTS-1:0] digit_neg_d;
  digits_t [SLOTS-1:0] digit_one_d;
  digits_t [SLOTS-1:0] digit_two_d;
  digits_t [SLOTS-1:0] digit_neg_q;
  digits_t [SLOTS-1:0] digit_one_q;
  digits_t [SLOTS-1:0] digit_two_q;

  // Granted history and coefficient set
  always_comb begin
    sample_t [WINDOW-1:0] line_i;
    sample_t [WINDOW-1:0] line_q;
    fill   = '0;
    line_i = '0;
    line_q = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (select_q[s]) begin
        fill |= fill_i[s];
        line_i |= window_i_i[s];
        line_q |= window_q_i[s];
      end
    end
    for (int v = 0; v < WINDOW; v++) begin
      window_i[v] = (FILL_W'(v) < fill) ? line_i[v] : '0;
      window_q[v] = (FILL_W'(v) < fill) ? line_q[v] : '0;
    end
  end

  always_comb begin
    for (int t = 0; t < TAPS_MAX; t++) begin
      set_coef[t] = '0;
      for (int c = 0; c < COEF_SETS; c++) begin
        if (group_select_q[t/TAP_GROUP][c]) begin
          set_coef[t] |= used_coef[c][t];
        end
      end
    end
    for (int t = 0; t < TAPS_MAX; t++) begin
      shift_coef[t] = '0;
      for (int p = 0; p < PHASES && p <= t; p++) begin
        if (phase_select_q[t/TAP_GROUP][p]) begin
          shift_coef[t] |= set_coef[t-p];
        end
      end
    end
  end

  // Slot selects
  assign route_pair  = decode_pair(interp_q, decim_q);
  assign route_ratio = decode_ratio(interp_q);

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      operand_i_d[s] = '0;
      operand_q_d[s] = '0;
      operand_coef_d[s] = '0;
      for (int v = 0; v < WINDOW; v++) begin
        if ((route_pair & POSITION_PAIRS[s][v]) != '0) begin
          operand_i_d[s] |= window_i[v];
          operand_q_d[s] |= window_q[v];
        end
      end
      for (int t = 0; t < TAPS_MAX; t++) begin
        if ((route_ratio & TAP_RATIOS[s][t]) != '0) begin
          operand_coef_d[s] |= shift_coef[t];
        end
      end
    end
  end

  // Radix-4 digits of every slot's coefficient, from bit pairs and the bit below
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < DIGITS; k++) begin
        logic [2:0] bits;
        bits[2:1] = operand_coef_d[s][2*k+:2];
        bits[0] = (k == 0) ? 1'b0 : operand_coef_d[s][2*k-1];
        digit_neg_d[s][k] = bits[2] && (bits != 3'b111);
        digit_one_d[s][k] = bits[1] ^ bits[0];
        digit_two_d[s][k] = (bits == 3'b011) || (bits == 3'b100);
      end
    end
  end

  // Operands and digits, without reset
  always_ff @(posedge clk_i) begin
    operand_i_q <= operand_i_d;
    operand_q_q <= operand_q_d;
    digit_neg_q <= digit_neg_d;
    digit_one_q <= digit_one_d;
    digit_two_q <= digit_two_d;
  end

  assign operand_i_o = operand_i_q;
  assign operand_q_o = operand_q_q;
  assign digit_neg_o = digit_neg_q;
  assign digit_one_o = digit_one_q;
  assign digit_two_o = digit_two_q;

  // Assertions
  // verilog_format: off
  // The history line has no reset, so this catches an unfilled entry that
  // slipped past the fill count.
  `BBY_ASSERT_MESSAGE(a_operands_known,
      valid_q |=> !$isunknown({operand_i_q, operand_q_q, digit_neg_q, digit_one_q, digit_two_q}),
      "route: unknown operand for a granted block")

  `BBY_ASSERT_MESSAGE(a_one_stream, valid_q |-> $onehot(select_q),
      "route: granted window is not one stream")

  // Every group of taps reads one set at most, and all of them the same one
`ifndef SYNTHESIS
  logic [COEF_SETS-1:0] sets_read;

  always_comb begin
    sets_read = '0;
    for (int k = 0; k < TAP_GROUPS; k++) begin
      sets_read |= group_select_q[k];
    end
  end
`endif

  `BBY_ASSERT_MESSAGE(a_one_set, valid_q |-> $onehot0(sets_read),
      "route: taps read more than one coefficient set")

  // Likewise for the phase
`ifndef SYNTHESIS
  logic [PHASES-1:0] phases_read;

  always_comb begin
    phases_read = '0;
    for (int k = 0; k < TAP_GROUPS; k++) begin
      phases_read |= phase_select_q[k];
    end
  end
`endif

  `BBY_ASSERT_MESSAGE(a_one_phase, valid_q |-> $onehot0(phases_read),
      "route: taps read more than one phase")

  `BBY_ASSERT_MESSAGE(a_pair_coprime, valid_q |-> (route_pair & OUTPUT_PAIRS[0][0]) != '0,
      "route: L and M are not coprime")
  // verilog_format: on

endmodule
