// Chunks merged with each stream's residual into FIFO words

// The reset also disables the assertions, which looks synchronous to lint.
module bby_unpack_merge
  import bby_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           chunk_valid_i,
    input  stream_t                        chunk_stream_i,
    input  logic         [       LANE_W:0] chunk_count_i,
    input  logic                           chunk_zero_i,
    input  logic                           chunk_sof_i,
    input  logic                           chunk_last_i,
    input  sample_t      [      LANES-1:0] chunk_i_sample_i,
    input  sample_t      [      LANES-1:0] chunk_q_sample_i,
    input  logic         [NUM_STREAMS-1:0] drop_i,
    input  logic         [NUM_STREAMS-1:0] clear_i,
    output logic         [NUM_STREAMS-1:0] residual_empty_o,
    output logic                           fifo_wr_valid_o,
    output stream_t                        fifo_wr_stream_o,
    output sample_word_t                   fifo_wr_word_o,
    output logic                           step_done_o,
    output stream_t                        step_done_stream_o
);

  localparam int unsigned RESIDUAL_W = LANE_W;
  localparam int unsigned RESIDUAL_LANES = LANES - 1;
  localparam int unsigned MERGE_LANES = RESIDUAL_LANES + LANES;
  localparam int unsigned TOTAL_W = LANE_W + 1;

  sample_word_t [NUM_STREAMS-1:0] residual_q;
  logic [NUM_STREAMS-1:0][RESIDUAL_W-1:0] residual_count_q;

  // Residual lanes first, then the chunk
  logic [RESIDUAL_W-1:0] residual;
  logic [TOTAL_W-1:0] total;
  logic write;
  logic [MERGE_LANES-1:0] merge_sof;
  sample_t [MERGE_LANES-1:0] merge_i;
  sample_t [MERGE_LANES-1:0] merge_q;
  sample_word_t word;
  sample_word_t rest;

  assign residual = residual_count_q[chunk_stream_i];
  assign total = TOTAL_W'(residual) + chunk_count_i;
  assign write = chunk_valid_i && total >= TOTAL_W'(LANES);

  always_comb begin
    logic [TOTAL_W-1:0] source;
    merge_sof = '0;
    merge_i   = '0;
    merge_q   = '0;
    for (int lane = 0; lane < MERGE_LANES; lane++) begin
      source = TOTAL_W'(lane) - TOTAL_W'(residual);
      if (lane < int'(residual)) begin
        merge_sof[lane] = residual_q[chunk_stream_i].start_of_frame[lane];
        merge_i[lane]   = residual_q[chunk_stream_i].i_sample[lane];
        merge_q[lane]   = residual_q[chunk_stream_i].q_sample[lane];
      end else if (source < chunk_count_i) begin
        merge_sof[lane] = chunk_sof_i && source == '0;
        if (!chunk_zero_i) begin
          merge_i[lane] = chunk_i_sample_i[source[LANE_W-1:0]];
          merge_q[lane] = chunk_q_sample_i[source[LANE_W-1:0]];
        end
      end
    end

    word = '0;
    rest = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      word.start_of_frame[lane] = merge_sof[lane];
      word.i_sample[lane]       = merge_i[lane];
      word.q_sample[lane]       = merge_q[lane];
    end
    for (int lane = 0; lane < RESIDUAL_LANES; lane++) begin
      if (write) begin
        rest.start_of_frame[lane] = merge_sof[lane+LANES];
        rest.i_sample[lane]       = merge_i[lane+LANES];
        rest.q_sample[lane]       = merge_q[lane+LANES];
      end else begin
        rest.start_of_frame[lane] = merge_sof[lane];
        rest.i_sample[lane]       = merge_i[lane];
        rest.q_sample[lane]       = merge_q[lane];
      end
    end
  end

  // Residual per stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residual_q       <= '0;
      residual_count_q <= '0;
    end else begin
      if (chunk_valid_i) begin
        residual_q[chunk_stream_i] <= rest;
        residual_count_q[chunk_stream_i] <= write ? RESIDUAL_W'(total - TOTAL_W'(LANES)) :
            RESIDUAL_W'(total);
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (clear_i[s]) begin
          residual_q[s]       <= '0;
          residual_count_q[s] <= '0;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_empty
    assign residual_empty_o[s] = residual_count_q[s] == '0;
  end

  // FIFO write
  logic fifo_wr_valid_q;
  stream_t fifo_wr_stream_q;
  sample_word_t fifo_wr_word_q;
  logic step_done_q;
  stream_t step_done_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_wr_valid_q    <= 1'b0;
      fifo_wr_stream_q   <= '0;
      fifo_wr_word_q     <= '0;
      step_done_q        <= 1'b0;
      step_done_stream_q <= '0;
    end else begin
      fifo_wr_valid_q <= write && !drop_i[chunk_stream_i];
      step_done_q     <= chunk_valid_i && chunk_last_i;
      if (chunk_valid_i) begin
        fifo_wr_stream_q   <= chunk_stream_i;
        fifo_wr_word_q     <= word;
        step_done_stream_q <= chunk_stream_i;
      end
    end
  end

  assign fifo_wr_valid_o    = fifo_wr_valid_q;
  assign fifo_wr_stream_o   = fifo_wr_stream_q;
  assign fifo_wr_word_o     = fifo_wr_word_q;
  assign step_done_o        = step_done_q;
  assign step_done_stream_o = step_done_stream_q;

`ifndef SYNTHESIS
  // Samples taken in minus samples written, per stream
  // verilator lint_off BLKSEQ
  // The scoreboard is simulation only and counts with blocking updates.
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

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    a_residual_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        samples_pending[s] == int'(residual_count_q[s]) && samples_pending[s] < LANES);
    a_clear_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_i[s] |-> !(chunk_valid_i && chunk_stream_i == stream_t'(s)));
  end

  a_chunk_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chunk_valid_i |-> chunk_count_i >= 1 && chunk_count_i <= TOTAL_W'(LANES));
`endif

endmodule
