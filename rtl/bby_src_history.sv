// Input staging, sample history and block configuration of one resampler stream
//
// A FIFO word is unpacked one sample per cycle into a shift line whose entry 0
// is the newest sample. Shifting stops once M samples have entered since the
// last block, so a ready block always finds its first input at entry M-1 and
// the older history behind it. A block takes its L, M, coefficient set and
// phase as its first input enters, from the switch values once the stream has met an
// armed switch flag and from the stream's own values before.

`include "bby_assert.svh"

module bby_src_history
  import bby_pkg::*;
#(
    parameter int unsigned WINDOW = TAPS_MAX + RATIO_MAX - 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                run_i,
    input  logic                                clear_i,
    // Configurations a block can take
    input  ratio_t                              stream_interp_i,
    input  ratio_t                              stream_decim_i,
    input  logic         [      COEF_SET_W-1:0] stream_set_i,
    input  logic         [         PHASE_W-1:0] stream_phase_i,
    input  logic                                switch_armed_i,
    input  ratio_t                              switch_interp_i,
    input  ratio_t                              switch_decim_i,
    input  logic         [      COEF_SET_W-1:0] switch_set_i,
    input  logic         [         PHASE_W-1:0] switch_phase_i,
    // Samples in
    input  logic                                fifo_valid_i,
    input  sample_word_t                        fifo_word_i,
    output logic                                fifo_ready_o,
    // Ready block
    input  logic                                skip_req_i,
    output logic                                skip_done_o,
    output logic                                request_o,
    output logic                                start_tag_o,
    input  logic                                grant_i,
    output ratio_t                              block_interp_o,
    output ratio_t                              block_decim_o,
    output logic         [      COEF_SET_W-1:0] block_set_o,
    output logic         [         PHASE_W-1:0] block_phase_o,
    output logic                                block_switched_o,
    output ratio_t                              next_interp_o,
    output sample_t      [          WINDOW-1:0] window_i_o,
    output sample_t      [          WINDOW-1:0] window_q_o,
    output logic         [$clog2(WINDOW+1)-1:0] fill_o
);

  localparam int unsigned HELD_W = LANE_W + 1;
  localparam int unsigned FILL_W = $clog2(WINDOW + 1);

  // Word staging
  sample_word_t word_d, word_q;
  logic [HELD_W-1:0] held_d, held_q;
  logic [LANE_W-1:0] lane;
  logic shift;
  logic pop;

  // Block state
  logic [RATIO_W-1:0] count_d, count_q;
  logic tagged_d, tagged_q;
  logic flagged_d, flagged_q;
  logic switched_d, switched_q;
  logic first;
  logic use_switch;
  logic ready;
  logic skip;

  // Block configuration
  ratio_t interp_d, interp_q;
  ratio_t decim_d, decim_q;
  logic [COEF_SET_W-1:0] set_d, set_q;
  logic [PHASE_W-1:0] phase_d, phase_q;

  // Shift line
  sample_t [WINDOW-1:0] line_i_q, line_q_q;
  logic [FILL_W-1:0] fill_d, fill_q;

  // The block count is zero until the first input of a block has entered, so
  // the first shift does not depend on the M that this input chooses.
  assign lane = LANE_W'(LANES - held_q);
  assign ready = (count_q == decim_q) && (count_q != '0);
  assign shift = run_i && (held_q != '0) && ((count_q == '0) || (count_q < decim_q));
  assign first = shift && (count_q == '0);
  assign pop = run_i && ((held_q == '0) || ((held_q == HELD_W'(1)) && shift));
  assign fifo_ready_o = pop && !clear_i;
  assign skip = run_i && ready && skip_req_i && !tagged_q && !clear_i;
  assign skip_done_o = skip;
  assign request_o = run_i && ready && !clear_i && !(skip_req_i && !tagged_q);
  assign start_tag_o = tagged_q;

  // Staging
  always_comb begin
    word_d = word_q;
    held_d = held_q;
    if (shift) begin
      held_d = held_q - HELD_W'(1);
    end
    if (pop && fifo_valid_i) begin
      word_d = fifo_word_i;
      held_d = HELD_W'(LANES);
    end
    if (clear_i) begin
      held_d = '0;
    end
  end

  // Block count and tags of its first input
  always_comb begin
    count_d   = count_q;
    tagged_d  = tagged_q;
    flagged_d = flagged_q;
    if (grant_i || skip) begin
      count_d   = '0;
      tagged_d  = 1'b0;
      flagged_d = 1'b0;
    end else if (shift) begin
      count_d = count_q + RATIO_W'(1);
      if (count_q == '0) begin
        tagged_d  = word_q.start_of_frame[lane];
        flagged_d = word_q.switch_flag[lane] && switch_armed_i;
      end
    end
    if (clear_i) begin
      count_d   = '0;
      tagged_d  = 1'b0;
      flagged_d = 1'b0;
    end
  end

  // Switched stream
  //
  // Set by the grant or skip of the flagged block, so every later block takes
  // the switch values as well. It falls with switch_armed_i when the switch is
  // taken, because from then on the stream's own values are the new ones.
  assign switched_d = switch_armed_i && !clear_i && (switched_q || ((grant_i || skip) && flagged_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q     <= '0;
      held_q     <= '0;
      count_q    <= '0;
      tagged_q   <= 1'b0;
      flagged_q  <= 1'b0;
      switched_q <= 1'b0;
    end else begin
      word_q     <= word_d;
      held_q     <= held_d;
      count_q    <= count_d;
      tagged_q   <= tagged_d;
      flagged_q  <= flagged_d;
      switched_q <= switched_d;
    end
  end

  // Block configuration at its first input
  assign use_switch = switched_q || (switch_armed_i && word_q.switch_flag[lane]);

  always_comb begin
    interp_d = interp_q;
    decim_d  = decim_q;
    set_d    = set_q;
    phase_d  = phase_q;
    if (first) begin
      interp_d = use_switch ? switch_interp_i : stream_interp_i;
      decim_d  = use_switch ? switch_decim_i : stream_decim_i;
      set_d    = use_switch ? switch_set_i : stream_set_i;
      phase_d  = use_switch ? switch_phase_i : stream_phase_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_q <= '0;
      decim_q  <= '0;
      set_q    <= '0;
      phase_q  <= '0;
    end else begin
      interp_q <= interp_d;
      decim_q  <= decim_d;
      set_q    <= set_d;
      phase_q  <= phase_d;
    end
  end

  // The scheduler decides room a cycle ahead, so it also gets the L of the
  // next cycle's block. A block reports the switch values only while the
  // switch is armed, for the reason given above.
  assign block_interp_o   = interp_q;
  assign block_decim_o    = decim_q;
  assign block_set_o      = set_q;
  assign block_phase_o    = phase_q;
  assign block_switched_o = (switched_q && switch_armed_i) || flagged_q;
  assign next_interp_o    = interp_d;

  // Entries past the fill count read as zero in the engine, because samples
  // before the arm frame count as zero. This saves a reset and a clear on
  // every bit of the line.
  always_comb begin
    fill_d = fill_q;
    if (shift && fill_q != FILL_W'(WINDOW)) begin
      fill_d = fill_q + FILL_W'(1);
    end
    if (clear_i) begin
      fill_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift) begin
      line_i_q <= {line_i_q[WINDOW-2:0], word_q.i_sample[lane]};
      line_q_q <= {line_q_q[WINDOW-2:0], word_q.q_sample[lane]};
    end
  end

  assign window_i_o = line_i_q;
  assign window_q_o = line_q_q;
  assign fill_o     = fill_q;

  // Assertions
  // verilog_format: off
  `BBY_ASSERT_MESSAGE(a_count_bound, count_q <= decim_q || count_q == '0,
      "history: block count above M")

  `BBY_ASSERT_MESSAGE(a_fill_bound, fill_q <= FILL_W'(WINDOW),
      "history: fill count beyond the line")

  `BBY_ASSERT_MESSAGE(a_held_bound, held_q <= HELD_W'(LANES),
      "history: staging holds more than one word")

  `BBY_ASSERT_MESSAGE(a_tag_on_boundary, shift && word_q.start_of_frame[lane] |-> count_q == '0,
      "history: start of frame is not the first input of a block")

  `BBY_ASSERT_MESSAGE(a_flag_on_boundary, shift && word_q.switch_flag[lane] |-> count_q == '0,
      "history: switch flag is not the first input of a block")

  `BBY_ASSERT_MESSAGE(a_flag_armed,
      run_i && !clear_i && fifo_valid_i && (fifo_word_i.switch_flag != '0) |-> switch_armed_i,
      "history: switch flag at the FIFO head with no switch armed")

  `BBY_ASSERT_MESSAGE(a_grant_ready, grant_i |-> request_o, "history: grant without a ready block")

  // The flagged block granted, skipped and waiting for the engine or for room
  `BBY_COVER(c_switch_granted, grant_i && flagged_q)
  `BBY_COVER(c_switch_skipped, skip && flagged_q)
  `BBY_COVER(c_switch_waits, request_o && flagged_q && !grant_i)

  // A flagged block that takes another phase than the block before it
  `BBY_COVER(c_switch_phase, first && use_switch && !switched_q && switch_phase_i != phase_q)
  // verilog_format: on

endmodule
