// Input staging and sample history of one resampler stream
//
// A FIFO word is unpacked one sample per cycle into a shift line whose entry 0
// is the newest sample. Shifting stops once M samples have entered since the
// last block, so a ready block always finds its first input at entry M-1 and
// the older history behind it. The block then goes to the engine or, on a
// skip request, is dropped here in a single cycle. The line itself has no reset
// or clear, and a fill count tells the engine how many entries hold samples.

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
    input  ratio_t                              decim_i,
    input  logic                                fifo_valid_i,
    input  sample_word_t                        fifo_word_i,
    output logic                                fifo_ready_o,
    input  logic                                skip_req_i,
    output logic                                skip_done_o,
    output logic                                request_o,
    output logic                                start_tag_o,
    input  logic                                grant_i,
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
  logic ready;
  logic skip;

  // Shift line
  sample_t [WINDOW-1:0] line_i_q, line_q_q;
  logic [FILL_W-1:0] fill_d, fill_q;

  assign lane = LANE_W'(LANES - held_q);
  assign ready = (count_q == decim_i);
  assign shift = run_i && (held_q != '0) && (count_q < decim_i);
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

  // Block count and tag of its first input
  always_comb begin
    count_d  = count_q;
    tagged_d = tagged_q;
    if (grant_i || skip) begin
      count_d  = '0;
      tagged_d = 1'b0;
    end else if (shift) begin
      count_d = count_q + RATIO_W'(1);
      if (count_q == '0) begin
        tagged_d = word_q.start_of_frame[lane];
      end
    end
    if (clear_i) begin
      count_d  = '0;
      tagged_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q   <= '0;
      held_q   <= '0;
      count_q  <= '0;
      tagged_q <= 1'b0;
    end else begin
      word_q   <= word_d;
      held_q   <= held_d;
      count_q  <= count_d;
      tagged_q <= tagged_d;
    end
  end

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
  `BBY_ASSERT_MESSAGE(a_count_bound, count_q <= decim_i || !run_i, "history: block count above M")

  `BBY_ASSERT_MESSAGE(a_fill_bound, fill_q <= FILL_W'(WINDOW),
      "history: fill count beyond the line")

  `BBY_ASSERT_MESSAGE(a_held_bound, held_q <= HELD_W'(LANES),
      "history: staging holds more than one word")

  `BBY_ASSERT_MESSAGE(a_tag_on_boundary, shift && word_q.start_of_frame[lane] |-> count_q == '0,
      "history: start of frame is not the first input of a block")

  `BBY_ASSERT_MESSAGE(a_grant_ready, grant_i |-> request_o, "history: grant without a ready block")
  // verilog_format: on

endmodule
