// Chunks merged with each stream's residual into FIFO words, with the count of
// poisoned samples in each word

`include "bby_assert.svh"

module bby_unpack_merge
  import bby_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           chunk_valid_i,
    input  stream_t                        chunk_stream_i,
    input  logic         [       LANE_W:0] chunk_count_i,
    input  logic                           chunk_sof_i,
    input  logic                           chunk_switch_i,
    input  logic                           chunk_last_i,
    input  sample_t      [      LANES-1:0] chunk_i_sample_i,
    input  sample_t      [      LANES-1:0] chunk_q_sample_i,
    input  logic         [      LANES-1:0] chunk_poison_i,
    input  logic                           ahead_valid_i,
    input  stream_t                        ahead_stream_i,
    input  logic         [       LANE_W:0] ahead_count_i,
    input  logic                           ahead_zero_i,
    input  logic         [NUM_STREAMS-1:0] drop_i,
    input  logic         [NUM_STREAMS-1:0] clear_i,
    output logic         [NUM_STREAMS-1:0] residual_empty_o,
    output logic                           word_formed_o,
    output logic                           fifo_wr_valid_o,
    output stream_t                        fifo_wr_stream_o,
    output sample_word_t                   fifo_wr_word_o,
    output logic                           zeroed_valid_o,
    output logic         [       LANE_W:0] zeroed_count_o,
    output logic                           step_done_o,
    output stream_t                        step_done_stream_o
);

  localparam int unsigned RESIDUAL_W = LANE_W;
  localparam int unsigned RESIDUAL_LANES = LANES - 1;
  localparam int unsigned TOTAL_W = LANE_W + 1;

  sample_word_t [NUM_STREAMS-1:0] residual_q;
  logic [NUM_STREAMS-1:0][LANES-1:0] residual_poison_q;
  logic [NUM_STREAMS-1:0][RESIDUAL_W-1:0] residual_count_q;

  // Every lane select below is registered a cycle ahead, from the tags the
  // decoder will present next. The stream index would otherwise fan out to
  // all residual bits through the count and the write decision. Each select
  // carries its own lane or source condition, so no two are equal and
  // synthesis keeps them apart with about 33 loads each.
  logic [RESIDUAL_W-1:0] residual_ahead_q;
  logic write_q;
  logic [NUM_STREAMS-1:0] count_update_q;
  logic [LANES-1:0][NUM_STREAMS-1:0] lane_update_q;
  logic [LANES-1:0][NUM_STREAMS-1:0] lane_wipe_q;
  logic [RESIDUAL_LANES-1:0][NUM_STREAMS-1:0] word_residual_q;
  logic [RESIDUAL_LANES-1:0][NUM_STREAMS-1:0] rest_residual_q;
  logic [LANES-1:0][LANES-1:0] word_take_q;
  logic [RESIDUAL_LANES-1:0][LANES-1:0] rest_take_q;
  logic [LANES-1:0] word_sof_q;
  logic [RESIDUAL_LANES-1:0] rest_sof_q;

  // This chunk's total and the residual it leaves
  logic [TOTAL_W-1:0] total;
  logic write;
  logic [RESIDUAL_W-1:0] residual_next;

  assign total = TOTAL_W'(residual_ahead_q) + chunk_count_i;
  assign write = write_q;
  assign residual_next = write ? RESIDUAL_W'(total - TOTAL_W'(LANES)) : RESIDUAL_W'(total);

  // Next chunk's residual, bypassed from this chunk on the same stream
  logic [NUM_STREAMS-1:0] ahead_select;
  logic [RESIDUAL_W-1:0] residual_ahead;
  logic write_ahead;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      ahead_select[s] = ahead_stream_i == stream_t'(s);
    end
    residual_ahead = residual_count_q[ahead_stream_i];
    if (chunk_valid_i && chunk_stream_i == ahead_stream_i) begin
      residual_ahead = residual_next;
    end
    if (clear_i[ahead_stream_i]) begin
      residual_ahead = '0;
    end
  end

  // Selects for the next chunk
  logic [NUM_STREAMS-1:0] count_update_d;
  logic [LANES-1:0][NUM_STREAMS-1:0] lane_update_d;
  logic [LANES-1:0][NUM_STREAMS-1:0] lane_wipe_d;
  logic [RESIDUAL_LANES-1:0][NUM_STREAMS-1:0] word_residual_d;
  logic [RESIDUAL_LANES-1:0][NUM_STREAMS-1:0] rest_residual_d;
  logic [LANES-1:0][LANES-1:0] word_take_d;
  logic [RESIDUAL_LANES-1:0][LANES-1:0] rest_take_d;
  logic [LANES-1:0] word_sof_d;
  logic [RESIDUAL_LANES-1:0] rest_sof_d;

  // The selects are formed for every residual the next chunk can meet, from
  // its count alone, and the residual then picks one set. This keeps the
  // residual bypass, which arrives late, off the lane arithmetic.
  localparam int unsigned LEVELS = 1 << RESIDUAL_W;

  logic [LEVELS-1:0] level_write;
  logic [LEVELS-1:0][LANES-1:0][LANES-1:0] level_word_take;
  logic [LEVELS-1:0][RESIDUAL_LANES-1:0][LANES-1:0] level_rest_take;
  logic [LEVELS-1:0][LANES-1:0] level_word_sof;
  logic [LEVELS-1:0][RESIDUAL_LANES-1:0] level_rest_sof;
  logic [LEVELS-1:0][LANES-1:0] level_held;

  always_comb begin
    logic [TOTAL_W-1:0] position;
    logic chunk_lane;
    level_held = '0;
    for (int level = 0; level < LEVELS; level++) begin
      level_write[level] = TOTAL_W'(level) + ahead_count_i >= TOTAL_W'(LANES);

      // Word lanes past the residual take the chunk from its first sample
      for (int lane = 0; lane < LANES; lane++) begin
        position   = TOTAL_W'(lane) - TOTAL_W'(level);
        chunk_lane = lane >= level && position < ahead_count_i;
        for (int source = 0; source < LANES; source++) begin
          level_word_take[level][lane][source] = chunk_lane && !ahead_zero_i &&
              position[LANE_W-1:0] == LANE_W'(source);
        end
        level_word_sof[level][lane] = chunk_lane && position == '0;
      end

      // Rest lanes, past a full word when one is written
      for (int lane = 0; lane < RESIDUAL_LANES; lane++) begin
        if (level_write[level]) begin
          position   = TOTAL_W'(lane + LANES) - TOTAL_W'(level);
          chunk_lane = position < ahead_count_i;
        end else begin
          position   = TOTAL_W'(lane) - TOTAL_W'(level);
          chunk_lane = lane >= level && position < ahead_count_i;
        end
        for (int source = 0; source < LANES; source++) begin
          level_rest_take[level][lane][source] = chunk_lane && !ahead_zero_i &&
              position[LANE_W-1:0] == LANE_W'(source);
        end
        level_rest_sof[level][lane] = chunk_lane && position == '0;

        // A lane whose rest has no source is zero, so it is cleared by its
        // own select instead of loaded
        level_held[level][lane] = (lane < level && !level_write[level]) ||
            level_rest_take[level][lane] != '0 || level_rest_sof[level][lane];
      end
    end
  end

  // Set of the residual
  logic [LEVELS-1:0] level_select;
  logic [ LANES-1:0] held;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      level_select[level] = residual_ahead == RESIDUAL_W'(level);
    end
    write_ahead = 1'b0;
    word_take_d = '0;
    rest_take_d = '0;
    word_sof_d  = '0;
    rest_sof_d  = '0;
    held        = '0;
    for (int level = 0; level < LEVELS; level++) begin
      if (level_select[level]) begin
        write_ahead |= level_write[level];
        word_take_d |= level_word_take[level];
        rest_take_d |= level_rest_take[level];
        word_sof_d |= level_word_sof[level];
        rest_sof_d |= level_rest_sof[level];
        held |= level_held[level];
      end
    end

    for (int lane = 0; lane < RESIDUAL_LANES; lane++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        word_residual_d[lane][s] = ahead_select[s] && lane < int'(residual_ahead);
        rest_residual_d[lane][s] = ahead_select[s] && lane < int'(residual_ahead) && !write_ahead;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        lane_update_d[lane][s] = ahead_valid_i && ahead_select[s] && held[lane];
        lane_wipe_d[lane][s]   = ahead_valid_i && ahead_select[s] && !held[lane];
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      count_update_d[s] = ahead_valid_i && ahead_select[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residual_ahead_q <= '0;
      write_q          <= 1'b0;
      count_update_q   <= '0;
      lane_update_q    <= '0;
      lane_wipe_q      <= '0;
      word_residual_q  <= '0;
      rest_residual_q  <= '0;
      word_take_q      <= '0;
      rest_take_q      <= '0;
      word_sof_q       <= '0;
      rest_sof_q       <= '0;
    end else begin
      residual_ahead_q <= residual_ahead;
      write_q          <= ahead_valid_i && write_ahead;
      count_update_q   <= count_update_d;
      lane_update_q    <= lane_update_d;
      lane_wipe_q      <= lane_wipe_d;
      word_residual_q  <= word_residual_d;
      rest_residual_q  <= rest_residual_d;
      word_take_q      <= word_take_d;
      rest_take_q      <= rest_take_d;
      word_sof_q       <= word_sof_d;
      rest_sof_q       <= rest_sof_d;
    end
  end

  // Word and rest as AND-OR of the residual lanes and the chunk lanes
  sample_word_t word;
  sample_word_t rest;
  logic [LANES-1:0] word_poison;
  logic [LANES-1:0] rest_poison;

  always_comb begin
    word = '0;
    rest = '0;
    word_poison = '0;
    rest_poison = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      word.start_of_frame[lane] = chunk_sof_i && word_sof_q[lane];
      word.switch_flag[lane] = chunk_switch_i && word_sof_q[lane];
      word_poison[lane] = (chunk_poison_i & word_take_q[lane]) != '0;
      for (int source = 0; source < LANES; source++) begin
        word.i_sample[lane] |= chunk_i_sample_i[source] & {SAMPLE_W{word_take_q[lane][source]}};
        word.q_sample[lane] |= chunk_q_sample_i[source] & {SAMPLE_W{word_take_q[lane][source]}};
      end
    end
    for (int lane = 0; lane < RESIDUAL_LANES; lane++) begin
      rest.start_of_frame[lane] = chunk_sof_i && rest_sof_q[lane];
      rest.switch_flag[lane] = chunk_switch_i && rest_sof_q[lane];
      rest_poison[lane] = (chunk_poison_i & rest_take_q[lane]) != '0;
      for (int source = 0; source < LANES; source++) begin
        rest.i_sample[lane] |= chunk_i_sample_i[source] & {SAMPLE_W{rest_take_q[lane][source]}};
        rest.q_sample[lane] |= chunk_q_sample_i[source] & {SAMPLE_W{rest_take_q[lane][source]}};
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        word.start_of_frame[lane] |= residual_q[s].start_of_frame[lane] && word_residual_q[lane][s];
        word.switch_flag[lane] |= residual_q[s].switch_flag[lane] && word_residual_q[lane][s];
        word_poison[lane] |= residual_poison_q[s][lane] && word_residual_q[lane][s];
        word.i_sample[lane] |= residual_q[s].i_sample[lane] & {SAMPLE_W{word_residual_q[lane][s]}};
        word.q_sample[lane] |= residual_q[s].q_sample[lane] & {SAMPLE_W{word_residual_q[lane][s]}};
        rest.start_of_frame[lane] |= residual_q[s].start_of_frame[lane] && rest_residual_q[lane][s];
        rest.switch_flag[lane] |= residual_q[s].switch_flag[lane] && rest_residual_q[lane][s];
        rest_poison[lane] |= residual_poison_q[s][lane] && rest_residual_q[lane][s];
        rest.i_sample[lane] |= residual_q[s].i_sample[lane] & {SAMPLE_W{rest_residual_q[lane][s]}};
        rest.q_sample[lane] |= residual_q[s].q_sample[lane] & {SAMPLE_W{rest_residual_q[lane][s]}};
      end
    end
  end

  // Residual per stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residual_q        <= '0;
      residual_poison_q <= '0;
      residual_count_q  <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (count_update_q[s]) begin
          residual_count_q[s] <= residual_next;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_wipe_q[lane][s]) begin
            residual_q[s].start_of_frame[lane] <= 1'b0;
            residual_q[s].switch_flag[lane]    <= 1'b0;
            residual_q[s].i_sample[lane]       <= '0;
            residual_q[s].q_sample[lane]       <= '0;
            residual_poison_q[s][lane]         <= 1'b0;
          end else if (lane_update_q[lane][s]) begin
            residual_q[s].start_of_frame[lane] <= rest.start_of_frame[lane];
            residual_q[s].switch_flag[lane]    <= rest.switch_flag[lane];
            residual_q[s].i_sample[lane]       <= rest.i_sample[lane];
            residual_q[s].q_sample[lane]       <= rest.q_sample[lane];
            residual_poison_q[s][lane]         <= rest_poison[lane];
          end
        end
        if (clear_i[s]) begin
          residual_q[s]        <= '0;
          residual_poison_q[s] <= '0;
          residual_count_q[s]  <= '0;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_empty
    assign residual_empty_o[s] = residual_count_q[s] == '0;
  end

  // Poisoned samples of the word
  logic [TOTAL_W-1:0] zeroed_count;

  always_comb begin
    zeroed_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      zeroed_count += TOTAL_W'(word_poison[lane]);
    end
  end

  // FIFO write
  logic word_formed_q;
  logic fifo_wr_valid_q;
  stream_t fifo_wr_stream_q;
  sample_word_t fifo_wr_word_q;
  logic zeroed_valid_q;
  logic [TOTAL_W-1:0] zeroed_count_q;
  logic step_done_q;
  stream_t step_done_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_formed_q      <= 1'b0;
      fifo_wr_valid_q    <= 1'b0;
      fifo_wr_stream_q   <= '0;
      fifo_wr_word_q     <= '0;
      zeroed_valid_q     <= 1'b0;
      zeroed_count_q     <= '0;
      step_done_q        <= 1'b0;
      step_done_stream_q <= '0;
    end else begin
      word_formed_q   <= write;
      fifo_wr_valid_q <= write && !drop_i[chunk_stream_i];
      zeroed_valid_q  <= write && !drop_i[chunk_stream_i] && word_poison != '0;
      step_done_q     <= chunk_valid_i && chunk_last_i;
      if (chunk_valid_i) begin
        fifo_wr_stream_q   <= chunk_stream_i;
        fifo_wr_word_q     <= word;
        zeroed_count_q     <= zeroed_count;
        step_done_stream_q <= chunk_stream_i;
      end
    end
  end

  assign word_formed_o      = word_formed_q;
  assign fifo_wr_valid_o    = fifo_wr_valid_q;
  assign fifo_wr_stream_o   = fifo_wr_stream_q;
  assign fifo_wr_word_o     = fifo_wr_word_q;
  assign zeroed_valid_o     = zeroed_valid_q;
  assign zeroed_count_o     = zeroed_count_q;
  assign step_done_o        = step_done_q;
  assign step_done_stream_o = step_done_stream_q;

  // verilog_format: off
  `BBY_ASSERT(a_residual_ahead, residual_ahead_q == residual_count_q[chunk_stream_i])

  // Samples taken in minus samples written, per stream
  // verilator lint_off BLKSEQ
  // The scoreboard is simulation only and counts with blocking updates.
`ifndef SYNTHESIS
  int samples_pending[NUM_STREAMS];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_pending = '{default: 0};
    end else begin
      if (chunk_valid_i) begin
        samples_pending[chunk_stream_i] += int'(chunk_count_i) - (write ? LANES : 0);
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (clear_i[s]) begin
          samples_pending[s] = 0;
        end
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Lanes counted as zeroed hold zero and match the count
  logic [LANES-1:0] zeroed_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroed_lanes_q <= '0;
    end else if (chunk_valid_i) begin
      zeroed_lanes_q <= word_poison;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_zeroed
    `BBY_ASSERT(a_zeroed_lane, fifo_wr_valid_o && zeroed_lanes_q[lane] |->
        fifo_wr_word_o.i_sample[lane] == '0 && fifo_wr_word_o.q_sample[lane] == '0)
  end

  `BBY_ASSERT(a_zeroed_count, fifo_wr_valid_o |->
      zeroed_valid_o == (zeroed_lanes_q != '0) && zeroed_count_o == TOTAL_W'($countones(zeroed_lanes_q)))

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    `BBY_ASSERT(a_residual_bound,
        samples_pending[s] == int'(residual_count_q[s]) && samples_pending[s] < LANES)
    `BBY_ASSERT(a_clear_idle, clear_i[s] |-> !(chunk_valid_i && chunk_stream_i == stream_t'(s)))
  end
`endif

  `BBY_ASSERT(a_zeroed_written, zeroed_valid_o |-> fifo_wr_valid_o && zeroed_count_o != '0)
  `BBY_ASSERT(a_switch_on_frame_start,
      fifo_wr_valid_o |-> (fifo_wr_word_o.switch_flag & ~fifo_wr_word_o.start_of_frame) == '0)
  `BBY_ASSERT(a_chunk_size,
      chunk_valid_i |-> chunk_count_i >= 1 && chunk_count_i <= TOTAL_W'(LANES))
  // verilog_format: on

endmodule
