// eCPRI parser of one MAC port
//
// Each registered beat feeds the header unit and a realigner that joins it
// with the previous beat into a payload word starting at sample byte 0, for
// a message or fragment 0 and for a later fragment alike. Words and one
// closing token per frame pass two more stages, by which time the header
// verdict is ready, and the pack unit turns them into cell writes, a
// descriptor or a dropped chain. Each cell write gets its check bits in a
// stage of its own before it is queued. The MAC is never held off.

`include "bby_assert.svh"

module bby_rx_parse
  import bby_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // MAC stream
    input  logic        [       AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic        [       AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                                 s_axis_tlast_i,
    input  logic                                 s_axis_tuser_i,
    input  logic                                 s_axis_tvalid_i,
    output logic                                 s_axis_tready_o,
    // Configuration and time
    input  eaxc_entry_t [EAXC_TABLE_ENTRIES-1:0] eaxc_table_i,
    input  stream_cfg_t [       NUM_STREAMS-1:0] stream_cfg_i,
    input  time_t                                time_now_i,
    input  logic                                 reassembly_i,
    // Free cells
    input  logic                                 alloc_valid_i,
    input  cell_t                                alloc_cell_i,
    output logic                                 alloc_ready_o,
    // Cell writes
    output logic                                 cell_wr_valid_o,
    output cell_write_t                          cell_wr_o,
    input  logic                                 cell_wr_ready_i,
    // Dropped chains
    output logic                                 drop_valid_o,
    output chain_t                               drop_chain_o,
    input  logic                                 drop_ready_i,
    // Descriptors
    output logic                                 desc_valid_o,
    output frag_desc_t                           desc_o,
    input  logic                                 desc_ready_i,
    // Outcome per frame
    output logic                                 outcome_valid_o,
    output rx_outcome_e                          outcome_o,
    // Error injection
    input  ecc_inject_t                          inject_i,
    output logic                                 inject_taken_o,
    output logic                                 inject_done_o,
    output logic                                 inject_missed_o
);

  localparam int unsigned BEAT_W = 11;
  localparam int unsigned LENGTH_W = BEAT_W + 3;
  localparam int unsigned BYTES_W = 11;
  localparam int unsigned END_W = 17;
  localparam int unsigned WRITE_DEPTH = 2;
  localparam int unsigned WRITE_COUNT_W = 2;
  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned DROP_DEPTH = 2;
  localparam int unsigned UNTAGGED_HEADER = 14;
  localparam int unsigned TAGGED_HEADER = 18;
  localparam int unsigned ECPRI_BLOCK = 24;
  localparam int unsigned LATER_BLOCK = 8;
  localparam int unsigned MIN_FRAME = 60;
  localparam logic [BEAT_W-1:0] BEAT_MAX = '1;
  localparam logic [BEAT_W-1:0] UNTAGGED_FIRST_WORD = BEAT_W'(5);
  localparam logic [BEAT_W-1:0] TAGGED_FIRST_WORD = BEAT_W'(6);
  localparam logic [BEAT_W-1:0] LATER_EARLIER = BEAT_W'(2);
  localparam int unsigned UNTAGGED_LANE = 6;
  localparam int unsigned TAGGED_LANE = 2;

  // Input register
  logic tready_q, accept;
  logic [BEAT_W-1:0] beat_count_q;
  logic beat_valid_q;
  logic [AXIS_DATA_W-1:0] beat_data_q;
  logic [AXIS_DATA_W-1:8*TAGGED_LANE] previous_data_q;
  logic [AXIS_KEEP_W-1:0] beat_keep_q;
  logic beat_last_q, beat_user_q;
  logic [BEAT_W-1:0] beat_index_q;
  time_t beat_time_q;
  logic first_ready, first_beat, inject_bind, inject_tag, beat_bound_q, beat_tag_q;
  logic beat_two_q, beat_three_q;

  assign accept = s_axis_tvalid_i && tready_q;
  assign s_axis_tready_o = tready_q;
  assign first_ready = tready_q && beat_count_q == '0;
  assign first_beat = s_axis_tvalid_i && first_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q     <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_count_q <= '0;
      beat_bound_q <= 1'b0;
      beat_tag_q   <= 1'b0;
      beat_two_q   <= 1'b0;
      beat_three_q <= 1'b0;
    end else begin
      tready_q     <= 1'b1;
      beat_valid_q <= accept;
      beat_two_q   <= accept && beat_count_q == BEAT_W'(2);
      beat_three_q <= accept && beat_count_q == BEAT_W'(3);
      if (first_beat) begin
        beat_bound_q <= inject_bind;
        beat_tag_q   <= inject_tag;
      end
      if (accept) begin
        if (s_axis_tlast_i) begin
          beat_count_q <= '0;
        end else if (beat_count_q != BEAT_MAX) begin
          beat_count_q <= beat_count_q + 1'b1;
        end
      end
    end
  end

  // The beat is loaded in every cycle, which keeps tvalid off the enables of
  // these wide registers. Everything below reads them only with beat_valid_q.
  always_ff @(posedge clk_i) begin
    beat_data_q  <= s_axis_tdata_i;
    beat_keep_q  <= s_axis_tkeep_i;
    beat_last_q  <= s_axis_tlast_i;
    beat_user_q  <= s_axis_tuser_i;
    beat_index_q <= beat_count_q;
    beat_time_q  <= time_now_i;
    if (beat_valid_q) begin
      previous_data_q <= beat_data_q[AXIS_DATA_W-1:8*TAGGED_LANE];
    end
  end

  // Header fields
  logic vlan, later, outer_ecpri, inner_ecpri;
  logic [END_W-1:0] message_end;
  logic hdr_store_ok, hdr_malformed, hdr_fragmented, hdr_hit;
  logic hdr_frag, hdr_frag_last;
  logic [SUBSEQ_W-1:0] hdr_frag_subseq;
  stream_t hdr_stream;
  seq_t hdr_seq;
  frame_t hdr_frame;
  index_t hdr_index;
  count_t hdr_count;
  packing_e hdr_packing;
  logic [BYTES_W-1:0] hdr_bytes;

  bby_rx_parse_header #(
      .BEAT_W (BEAT_W),
      .BYTES_W(BYTES_W),
      .END_W  (END_W)
  ) u_header (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_valid_i (beat_valid_q),
      .beat_index_i (beat_index_q),
      .beat_data_i  (beat_data_q),
      .beat_two_i   (beat_two_q),
      .beat_three_i (beat_three_q),
      .eaxc_table_i (eaxc_table_i),
      .stream_cfg_i (stream_cfg_i),
      .reassembly_i (reassembly_i),
      .vlan_o       (vlan),
      .later_o      (later),
      .outer_ecpri_o(outer_ecpri),
      .inner_ecpri_o(inner_ecpri),
      .message_end_o(message_end),
      .store_ok_o   (hdr_store_ok),
      .malformed_o  (hdr_malformed),
      .fragmented_o (hdr_fragmented),
      .hit_o        (hdr_hit),
      .frag_o       (hdr_frag),
      .frag_last_o  (hdr_frag_last),
      .frag_subseq_o(hdr_frag_subseq),
      .stream_o     (hdr_stream),
      .seq_o        (hdr_seq),
      .frame_o      (hdr_frame),
      .index_o      (hdr_index),
      .count_o      (hdr_count),
      .packing_o    (hdr_packing),
      .bytes_o      (hdr_bytes)
  );

  // Payload realignment
  // The sample bytes of a later fragment start 16 bytes early, on the same
  // byte lane, so only the first word beat moves. Before that beat the later
  // flag may still be the previous frame's, which is harmless because no word
  // is due yet with either value.
  logic [BEAT_W-1:0] message_first_word, first_word_beat;
  logic beat_word;
  logic [AXIS_DATA_W-1:0] realigned;

  assign message_first_word = vlan ? TAGGED_FIRST_WORD : UNTAGGED_FIRST_WORD;
  assign first_word_beat = later ? message_first_word - LATER_EARLIER : message_first_word;
  assign beat_word = beat_valid_q && beat_index_q >= first_word_beat;
  assign realigned = vlan
      ? {beat_data_q[8*TAGGED_LANE-1:0], previous_data_q[AXIS_DATA_W-1:8*TAGGED_LANE]}
      : {beat_data_q[8*UNTAGGED_LANE-1:0], previous_data_q[AXIS_DATA_W-1:8*UNTAGGED_LANE]};

  // Frame end, one cycle after the last beat so the last fields are in
  // A frame can end in the beat that brings its subsequence, so the residual
  // word is worked out for both layouts here and chosen at the end stage.
  logic [3:0] keep_bytes;
  logic [LENGTH_W-1:0] last_length;
  logic last_residual, last_residual_later, lane_residual;
  logic end_valid_q, end_fcs_q, end_first_q, end_bound_q, end_tag_q;
  logic end_residual_q, end_residual_later_q, end_residual;
  logic [LENGTH_W-1:0] end_length_q;
  time_t end_time_q;

  always_comb begin
    keep_bytes = '0;
    for (int unsigned lane = 0; lane < AXIS_KEEP_W; lane++) begin
      if (beat_keep_q[lane]) begin
        keep_bytes = 4'(lane + 1);
      end
    end
  end

  assign last_length = {beat_index_q, 3'b000} + LENGTH_W'(keep_bytes);
  assign lane_residual = vlan ? keep_bytes > 4'(TAGGED_LANE) : keep_bytes > 4'(UNTAGGED_LANE);
  assign last_residual = lane_residual && beat_index_q >= message_first_word - 1'b1;
  assign last_residual_later = lane_residual
      && beat_index_q >= message_first_word - LATER_EARLIER - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= beat_valid_q && beat_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_last_q) begin
      end_fcs_q            <= beat_user_q;
      end_residual_q       <= last_residual;
      end_residual_later_q <= last_residual_later;
      end_first_q          <= beat_index_q < first_word_beat;
      end_bound_q          <= beat_bound_q;
      end_tag_q            <= beat_tag_q;
      end_length_q         <= last_length;
      end_time_q           <= beat_time_q;
    end
  end

  logic [LENGTH_W-1:0] header_bytes;
  logic end_not_ecpri, end_short, end_length_ok;

  assign header_bytes = vlan ? LENGTH_W'(TAGGED_HEADER) : LENGTH_W'(UNTAGGED_HEADER);
  assign end_not_ecpri = end_length_q < LENGTH_W'(UNTAGGED_HEADER)
      || !(vlan ? end_length_q >= LENGTH_W'(TAGGED_HEADER) && inner_ecpri : outer_ecpri);
  assign end_short = end_length_q
      < header_bytes + (later ? LENGTH_W'(LATER_BLOCK) : LENGTH_W'(ECPRI_BLOCK));
  assign end_residual = later ? end_residual_later_q : end_residual_q;
  assign end_length_ok = END_W'(end_length_q) == message_end
      || (end_length_q == LENGTH_W'(MIN_FRAME) && message_end < END_W'(MIN_FRAME));

  // Token stages
  // A first token meets the header verdict of its frame in stage b. The margin
  // stage between a and b leaves one spare cycle after the verdict of an
  // untagged frame is ready, and the next frame's fields still need three more
  // cycles to reach the verdict registers.
  logic a_valid_q, a_end_q, a_word_q, a_first_q, a_fcs_q, a_not_ecpri_q, a_length_bad_q;
  logic margin_valid_q, margin_end_q, margin_word_q, margin_first_q, margin_fcs_q;
  logic margin_not_ecpri_q, margin_length_bad_q;
  logic b_valid_q, b_end_q, b_word_q, b_first_q, b_fcs_q, b_not_ecpri_q, b_length_bad_q;
  logic a_bound_q, margin_bound_q, b_bound_q, a_tag_q, margin_tag_q, b_tag_q;
  logic [AXIS_DATA_W-1:0] a_data_q, margin_data_q, b_data_q;
  time_t a_time_q, margin_time_q, b_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q      <= 1'b0;
      margin_valid_q <= 1'b0;
      b_valid_q      <= 1'b0;
    end else begin
      a_valid_q      <= end_valid_q || beat_word;
      margin_valid_q <= a_valid_q;
      b_valid_q      <= margin_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    a_end_q             <= end_valid_q;
    a_word_q            <= end_valid_q ? end_residual : 1'b1;
    a_first_q           <= end_valid_q ? end_first_q : beat_index_q == first_word_beat;
    a_fcs_q             <= end_fcs_q;
    a_not_ecpri_q       <= end_not_ecpri;
    a_length_bad_q      <= end_short || !end_length_ok;
    a_data_q            <= realigned;
    a_time_q            <= end_time_q;
    a_bound_q           <= end_valid_q ? end_bound_q : beat_bound_q;
    a_tag_q             <= end_valid_q ? end_tag_q : beat_tag_q;

    margin_end_q        <= a_end_q;
    margin_word_q       <= a_word_q;
    margin_first_q      <= a_first_q;
    margin_fcs_q        <= a_fcs_q;
    margin_not_ecpri_q  <= a_not_ecpri_q;
    margin_length_bad_q <= a_length_bad_q;
    margin_data_q       <= a_data_q;
    margin_time_q       <= a_time_q;
    margin_bound_q      <= a_bound_q;
    margin_tag_q        <= a_tag_q;

    b_end_q             <= margin_end_q;
    b_word_q            <= margin_word_q;
    b_first_q           <= margin_first_q;
    b_fcs_q             <= margin_fcs_q;
    b_not_ecpri_q       <= margin_not_ecpri_q;
    b_length_bad_q      <= margin_length_bad_q;
    b_data_q            <= margin_data_q;
    b_time_q            <= margin_time_q;
    b_bound_q           <= margin_bound_q;
    b_tag_q             <= margin_tag_q;
  end

  // Packing and verdict
  logic pack_write_valid, pack_has_next, end_valid;
  cell_t pack_cell, pack_next;
  logic [CELL_DATA_W-1:0] pack_data;
  rx_outcome_e end_outcome;
  frag_desc_t end_desc;

  bby_rx_parse_pack #(
      .BYTES_W(BYTES_W)
  ) u_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .token_valid_i     (b_valid_q),
      .token_end_i       (b_end_q),
      .token_word_valid_i(b_word_q),
      .token_first_i     (b_first_q),
      .ahead_valid_i     (margin_valid_q),
      .ahead_word_valid_i(margin_word_q),
      .ahead_first_i     (margin_first_q),
      .token_word_i      (b_data_q),
      .token_bad_fcs_i   (b_fcs_q),
      .token_not_ecpri_i (b_not_ecpri_q),
      .token_length_bad_i(b_length_bad_q),
      .token_arrival_i   (b_time_q),
      .hdr_store_ok_i    (hdr_store_ok),
      .hdr_malformed_i   (hdr_malformed),
      .hdr_fragmented_i  (hdr_fragmented),
      .hdr_hit_i         (hdr_hit),
      .hdr_frag_i        (hdr_frag),
      .hdr_frag_last_i   (hdr_frag_last),
      .hdr_frag_subseq_i (hdr_frag_subseq),
      .hdr_stream_i      (hdr_stream),
      .hdr_seq_i         (hdr_seq),
      .hdr_frame_i       (hdr_frame),
      .hdr_index_i       (hdr_index),
      .hdr_count_i       (hdr_count),
      .hdr_packing_i     (hdr_packing),
      .hdr_bytes_i       (hdr_bytes),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_cell_i      (alloc_cell_i),
      .alloc_ready_o     (alloc_ready_o),
      .write_valid_o     (pack_write_valid),
      .write_cell_o      (pack_cell),
      .write_has_next_o  (pack_has_next),
      .write_next_o      (pack_next),
      .write_data_o      (pack_data),
      .end_valid_o       (end_valid),
      .end_outcome_o     (end_outcome),
      .end_desc_o        (end_desc)
  );

  // Error injection
  logic stage_valid_q;
  logic [CELL_WORDS-1:0][CODE_W-1:0] inject_flip;

  bby_rx_parse_inject u_inject (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inject_i     (inject_i),
      .first_beat_i (first_beat),
      .bind_o       (inject_bind),
      .bind_tag_o   (inject_tag),
      .token_valid_i(b_valid_q),
      .token_end_i  (b_end_q),
      .token_bound_i(b_bound_q),
      .token_tag_i  (b_tag_q),
      .write_valid_i(pack_write_valid),
      .stage_valid_i(stage_valid_q),
      .flip_o       (inject_flip),
      .taken_o      (inject_taken_o),
      .done_o       (inject_done_o),
      .missed_o     (inject_missed_o)
  );

  // Encode stage
  // The check bits are computed from a register of their own, because the
  // merge of the last word into the cell already fills the cycle before it.
  logic stage_has_next_q;
  cell_t stage_cell_q, stage_next_q;
  logic [CELL_WORDS-1:0][BANK_DATA_W-1:0] stage_data_q;
  logic [CELL_WORDS-1:0][CODE_W-1:0] stage_code;
  cell_write_t stage_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= pack_write_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_write_valid) begin
      stage_cell_q     <= pack_cell;
      stage_has_next_q <= pack_has_next;
      stage_next_q     <= pack_next;
      stage_data_q     <= pack_data;
    end
  end

  for (genvar word = 0; word < CELL_WORDS; word++) begin : g_encode
    bby_ecc_encode u_encode (
        .data_i(stage_data_q[word]),
        .code_o(stage_code[word])
    );
  end

  assign stage_write.cell_id = stage_cell_q;
  assign stage_write.has_next = stage_has_next_q;
  assign stage_write.next = stage_next_q;
  assign stage_write.code = stage_code ^ inject_flip;

  // Cell write queue
  // Two entries are enough. Writes come 8 words apart, except that the last
  // cell of a frame can follow a full one on the next cycle, and the next
  // frame's first write is at least 5 cycles later. With one write taken in
  // every 4 cycles the queue holds at most 2.
  cell_write_t [WRITE_DEPTH-1:0] write_data_q;
  logic write_read_q, write_write_q;
  logic [WRITE_COUNT_W-1:0] write_count_q, write_count_next;
  logic write_pop;

  assign cell_wr_valid_o = write_count_q != '0;
  assign cell_wr_o = write_data_q[write_read_q];
  assign write_pop = cell_wr_valid_o && cell_wr_ready_i;
  assign write_count_next = write_count_q + WRITE_COUNT_W'(stage_valid_q)
      - WRITE_COUNT_W'(write_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_read_q  <= 1'b0;
      write_write_q <= 1'b0;
      write_count_q <= '0;
    end else begin
      if (stage_valid_q) begin
        write_write_q <= !write_write_q;
      end
      if (write_pop) begin
        write_read_q <= !write_read_q;
      end
      write_count_q <= write_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      write_data_q[write_write_q] <= stage_write;
    end
  end

  // Frame end, registered before it reaches the queues and the outcome port
  logic outcome_valid_q;
  rx_outcome_e outcome_q;
  frag_desc_t outcome_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_valid_q <= 1'b0;
      outcome_q       <= RX_ACCEPTED;
    end else begin
      outcome_valid_q <= end_valid;
      if (end_valid) begin
        outcome_q <= end_outcome;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_valid) begin
      outcome_desc_q <= end_desc;
    end
  end

  assign outcome_valid_o = outcome_valid_q;
  assign outcome_o       = outcome_q;

  // Descriptors and dropped chains wait for their writes
  // The next frame's first write comes at least three cycles after an end
  // token (a later fragment), so the writes still staged or queued a cycle
  // later all belong to this frame or an earlier one.
  logic desc_push, drop_push, desc_full, drop_full;
  logic [WRITE_COUNT_W-1:0] writes_ahead;

  assign desc_push = outcome_valid_q && outcome_q == RX_ACCEPTED;
  assign drop_push = outcome_valid_q && outcome_q != RX_ACCEPTED &&
      outcome_desc_q.msg.body.chain.length != '0;
  assign writes_ahead = write_count_q + WRITE_COUNT_W'(stage_valid_q) - WRITE_COUNT_W'(write_pop);

  bby_rx_parse_release #(
      .DEPTH (DESC_DEPTH),
      .WIDTH ($bits(frag_desc_t)),
      .WAIT_W(WRITE_COUNT_W)
  ) u_desc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (desc_push),
      .push_data_i (outcome_desc_q),
      .push_wait_i (writes_ahead),
      .write_done_i(write_pop),
      .full_o      (desc_full),
      .valid_o     (desc_valid_o),
      .data_o      (desc_o),
      .ready_i     (desc_ready_i)
  );

  bby_rx_parse_release #(
      .DEPTH (DROP_DEPTH),
      .WIDTH ($bits(chain_t)),
      .WAIT_W(WRITE_COUNT_W)
  ) u_drop_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (drop_push),
      .push_data_i (outcome_desc_q.msg.body.chain),
      .push_wait_i (writes_ahead),
      .write_done_i(write_pop),
      .full_o      (drop_full),
      .valid_o     (drop_valid_o),
      .data_o      (drop_chain_o),
      .ready_i     (drop_ready_i)
  );

  // verilog_format: off
  // Writes still staged or queued for a cell
`ifndef SYNTHESIS
  logic [FRAG_BYTES_W:0] desc_cells;
  assign desc_cells = ({1'b0, desc_o.bytes} + (FRAG_BYTES_W + 1)'(CELL_BYTES - 1)) >> $clog2(
      CELL_BYTES
  );

  function automatic logic write_queued(cell_t target, logic link);
    logic queued;
    queued = stage_valid_q && (link ? stage_has_next_q && stage_next_q == target
                                    : stage_cell_q == target);
    for (int unsigned count = 0; count < WRITE_DEPTH; count++) begin
      if (count < int'(write_count_q)) begin
        if (link ? write_data_q[write_read_q^1'(count)].has_next
                   && write_data_q[write_read_q^1'(count)].next == target
                 : write_data_q[write_read_q^1'(count)].cell_id == target) begin
          queued = 1'b1;
        end
      end
    end
    return queued;
  endfunction
`endif

  // The reset leaves on a clock edge, so we look one cycle back before
  // expecting tready.
  `BBY_ASSERT(a_tready_out_of_reset, $past(rst_ni) |-> s_axis_tready_o)
  `BBY_ASSERT(a_write_no_overflow,
      stage_valid_q |-> write_count_q < WRITE_COUNT_W'(WRITE_DEPTH) || write_pop)
  `BBY_ASSERT(a_flip_with_write, inject_flip != '0 |-> stage_valid_q)
  `BBY_ASSERT(a_desc_no_overflow, desc_push |-> !desc_full)
  `BBY_ASSERT(a_drop_no_overflow, drop_push |-> !drop_full)
  `BBY_ASSERT(a_no_write_after_end, outcome_valid_q |-> !pack_write_valid)
  `BBY_ASSERT(a_token_single, !(end_valid_q && beat_word))
  `BBY_ASSERT(a_desc_after_writes,
      desc_valid_o |-> !write_queued(desc_o.msg.body.chain.tail, 1'b0)
      && !write_queued(desc_o.msg.body.chain.tail, 1'b1))
  `BBY_ASSERT(a_drop_after_writes,
      drop_valid_o |-> !write_queued(drop_chain_o.tail, 1'b0)
      && !write_queued(drop_chain_o.tail, 1'b1))
  `BBY_ASSERT(a_chain_length,
      (desc_valid_o |-> desc_o.msg.body.chain.length inside {[1 : MAX_FRAME_CELLS]})
      and (drop_valid_o |-> drop_chain_o.length inside {[1 : MAX_FRAME_CELLS]}))
  `BBY_ASSERT(a_write_stable,
      cell_wr_valid_o && !cell_wr_ready_i |=> cell_wr_valid_o && $stable(cell_wr_o))
  `BBY_ASSERT(a_desc_stable, desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(desc_o))
  `BBY_ASSERT(a_drop_stable,
      drop_valid_o && !drop_ready_i |=> drop_valid_o && $stable(drop_chain_o))
  `BBY_ASSERT(a_outcome_known, outcome_valid_o |-> !$isunknown(outcome_o))
  `BBY_ASSERT(a_desc_cells_hold_bytes,
      desc_valid_o |-> (FRAG_BYTES_W + 1)'(desc_o.msg.body.chain.length) == desc_cells)
  `BBY_ASSERT(a_desc_whole_first,
      desc_valid_o && !desc_o.fragment |-> desc_o.last && desc_o.subseq == '0)

  // Tagged frames and drop outcomes
  `BBY_COVER(c_vlan_frame, end_valid_q && vlan)
  `BBY_COVER(c_outcome_bad_fcs, outcome_valid_o && outcome_o == RX_BAD_FCS)
  `BBY_COVER(c_outcome_malformed, outcome_valid_o && outcome_o == RX_MALFORMED)
  `BBY_COVER(c_outcome_unknown_eaxc, outcome_valid_o && outcome_o == RX_UNKNOWN_EAXC)
  `BBY_COVER(c_outcome_fragmented, outcome_valid_o && outcome_o == RX_FRAGMENTED)
  `BBY_COVER(c_outcome_no_cell, outcome_valid_o && outcome_o == RX_NO_CELL)
  `BBY_COVER(c_outcome_not_ecpri, outcome_valid_o && outcome_o == RX_NOT_ECPRI)
  `BBY_COVER(c_fragment_first, desc_valid_o && desc_o.fragment && desc_o.subseq == '0)
  `BBY_COVER(c_fragment_later, desc_valid_o && desc_o.fragment && desc_o.subseq != '0)
  `BBY_COVER(c_fragment_residual_only, end_valid_q && later && end_first_q && end_residual)
  // verilog_format: on

endmodule
