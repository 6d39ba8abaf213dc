// Cell packing and frame outcome of the parser
//
// Payload words are gathered into a 64-byte cell that is written whole when
// it fills or takes the last sample byte. A cell is taken for the first word
// and again whenever a full cell has bytes to follow, so every written cell
// but the last already links to its successor. The end token of a frame
// settles the outcome and hands over the chain with a fragment descriptor.

`include "bby_assert.svh"

module bby_rx_parse_pack
  import bby_pkg::*;
#(
    parameter int unsigned BYTES_W = 11
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Token stream
    input  logic                          token_valid_i,
    input  logic                          token_end_i,
    input  logic                          token_word_valid_i,
    input  logic                          token_first_i,
    input  logic        [AXIS_DATA_W-1:0] token_word_i,
    input  logic                          token_bad_fcs_i,
    input  logic                          token_not_ecpri_i,
    input  logic                          token_length_bad_i,
    input  time_t                         token_arrival_i,
    // Token flags of the next cycle
    input  logic                          ahead_valid_i,
    input  logic                          ahead_word_valid_i,
    input  logic                          ahead_first_i,
    // Header verdict of the frame whose first token is here
    input  logic                          hdr_store_ok_i,
    input  logic                          hdr_malformed_i,
    input  logic                          hdr_fragmented_i,
    input  logic                          hdr_hit_i,
    input  logic                          hdr_frag_i,
    input  logic                          hdr_frag_last_i,
    input  logic        [   SUBSEQ_W-1:0] hdr_frag_subseq_i,
    input  stream_t                       hdr_stream_i,
    input  seq_t                          hdr_seq_i,
    input  frame_t                        hdr_frame_i,
    input  index_t                        hdr_index_i,
    input  count_t                        hdr_count_i,
    input  packing_e                      hdr_packing_i,
    input  logic        [    BYTES_W-1:0] hdr_bytes_i,
    // Free cells
    input  logic                          alloc_valid_i,
    input  cell_t                         alloc_cell_i,
    output logic                          alloc_ready_o,
    // Cell write, check bits still to come
    output logic                          write_valid_o,
    output cell_t                         write_cell_o,
    output logic                          write_has_next_o,
    output cell_t                         write_next_o,
    output logic        [CELL_DATA_W-1:0] write_data_o,
    // Frame end
    output logic                          end_valid_o,
    output rx_outcome_e                   end_outcome_o,
    output frag_desc_t                    end_desc_o
);

  localparam int unsigned WORDS_PER_CELL = CELL_BYTES / AXIS_KEEP_W;
  localparam int unsigned CELL_SLOT_W = $clog2(WORDS_PER_CELL);
  localparam int unsigned GROUP_W = 6;
  localparam logic [GROUP_W-1:0] WORD_BYTES = GROUP_W'(AXIS_KEEP_W);
  localparam logic [GROUP_W-1:0] BFP9_GROUP_BYTES = 6'd28;
  localparam logic [GROUP_W-1:0] BFP12_GROUP_BYTES = 6'd37;
  localparam logic [3:0] BFP9_SHIFT_MAX = 4'd7;
  localparam logic [3:0] BFP12_SHIFT_MAX = 4'd4;

  // Frame context, taken with the first token
  // The header verdict is read live on the first token of a frame and kept
  // here. It still belongs to this frame then: the next frame's fields need
  // at least two more cycles to reach the verdict registers.
  logic ctx_malformed_q, ctx_fragmented_q, ctx_hit_q;
  logic ctx_frag_q, ctx_frag_last_q;
  logic [SUBSEQ_W-1:0] ctx_frag_subseq_q;
  stream_t ctx_stream_q;
  seq_t ctx_seq_q;
  frame_t ctx_frame_q;
  index_t ctx_index_q;
  count_t ctx_count_q;
  packing_e ctx_packing_q;
  logic [BYTES_W-1:0] ctx_bytes_q;

  logic storing_q, no_cell_q, shift_bad_q;
  logic [BYTES_W-1:0] remaining_q;
  logic [CELL_SLOT_W-1:0] slot_q;
  logic [WORDS_PER_CELL-1:0] slot_select_q, filled_q;
  logic [GROUP_W-1:0] group_q;
  cell_t head_q, tail_q;
  logic [CHAIN_LEN_W-1:0] length_q;
  logic [WORDS_PER_CELL-1:0][AXIS_DATA_W-1:0] cell_data_q;

  logic first;
  logic malformed_now, fragmented_now, hit_now, storing_now, no_cell_now, shift_bad_now;
  packing_e packing_now;
  logic [BYTES_W-1:0] remaining_now, bytes_now;
  logic [CELL_SLOT_W-1:0] slot_now;
  logic [WORDS_PER_CELL-1:0] slot_select_now, filled_now;
  logic [GROUP_W-1:0] group_now;
  logic [CHAIN_LEN_W-1:0] length_now;

  assign first           = token_valid_i && token_first_i;
  assign malformed_now   = first ? hdr_malformed_i : ctx_malformed_q;
  assign fragmented_now  = first ? hdr_fragmented_i : ctx_fragmented_q;
  assign hit_now         = first ? hdr_hit_i : ctx_hit_q;
  assign packing_now     = first ? hdr_packing_i : ctx_packing_q;
  assign bytes_now       = first ? hdr_bytes_i : ctx_bytes_q;
  assign storing_now     = first ? hdr_store_ok_i : storing_q;
  assign remaining_now   = first ? hdr_bytes_i : remaining_q;
  assign no_cell_now     = first ? 1'b0 : no_cell_q;
  assign shift_bad_now   = first ? 1'b0 : shift_bad_q;
  assign slot_now        = first ? '0 : slot_q;
  assign slot_select_now = first ? WORDS_PER_CELL'(1) : slot_select_q;
  assign filled_now      = first ? '0 : filled_q;
  assign group_now       = first ? '0 : group_q;
  assign length_now      = first ? '0 : length_q;

  // Block floating point shifts
  logic word, in_message, bfp9, bfp12, group_here, shift_bad_word;
  logic [3:0] shift_value;
  logic [GROUP_W-1:0] group_next;

  assign word = token_valid_i && token_word_valid_i;
  assign in_message = remaining_now != '0;
  assign bfp9 = packing_now == PACK_BFP9;
  assign bfp12 = packing_now == PACK_BFP12;
  assign group_here = group_now < WORD_BYTES && BYTES_W'(group_now) < remaining_now;
  assign shift_value = token_word_i[8*group_now[2:0]+:4];
  assign shift_bad_word = word && in_message && group_here
      && ((bfp9 && shift_value > BFP9_SHIFT_MAX) || (bfp12 && shift_value > BFP12_SHIFT_MAX));

  always_comb begin
    group_next = group_now;
    if (word && in_message) begin
      if (group_now < WORD_BYTES) begin
        group_next = group_now + (bfp9 ? BFP9_GROUP_BYTES : BFP12_GROUP_BYTES) - WORD_BYTES;
      end else begin
        group_next = group_now - WORD_BYTES;
      end
    end
  end

  // Cell taking and writes
  logic store_word, last_word, cell_full, need_first, need_next, took;
  cell_t current_cell;
  logic [AXIS_KEEP_W-1:0] message_bytes;
  logic [AXIS_DATA_W-1:0] message_word;
  logic [WORDS_PER_CELL-1:0][AXIS_DATA_W-1:0] cell_merged;

  assign store_word = word && storing_now;
  assign last_word = remaining_now <= BYTES_W'(AXIS_KEEP_W);
  assign cell_full = slot_now == CELL_SLOT_W'(WORDS_PER_CELL - 1);
  assign need_first = store_word && length_now == '0;
  assign need_next = store_word && cell_full && !last_word;
  assign alloc_ready_o = need_first || need_next;
  assign took = alloc_ready_o && alloc_valid_i;
  assign current_cell = need_first ? alloc_cell_i : tail_q;

  // Cell image
  // Bytes past the message are written as zeros, in the last word and in the
  // slots above it. Those slots may hold an earlier frame's words or nothing
  // loaded since reset, and a cell must be fully defined for its check bits.
  always_comb begin
    for (int unsigned lane = 0; lane < AXIS_KEEP_W; lane++) begin
      message_bytes[lane] = remaining_now > BYTES_W'(lane);
    end
    for (int unsigned lane = 0; lane < AXIS_KEEP_W; lane++) begin
      message_word[8*lane+:8] = message_bytes[lane] ? token_word_i[8*lane+:8] : 8'd0;
    end
    for (int unsigned slot = 0; slot < WORDS_PER_CELL; slot++) begin
      cell_merged[slot] = slot_select_now[slot] ? message_word
          : filled_now[slot] ? cell_data_q[slot] : '0;
    end
  end

  assign write_valid_o = store_word && (last_word || cell_full) &&
      !(alloc_ready_o && !alloc_valid_i);
  assign write_cell_o = current_cell;
  assign write_has_next_o = need_next;
  assign write_next_o = alloc_cell_i;
  assign write_data_o = cell_merged;

  // Next state
  logic storing_next, no_cell_next, shift_bad_next;
  cell_t head_next, tail_next;
  logic [CHAIN_LEN_W-1:0] length_next;
  logic [BYTES_W-1:0] remaining_next;

  always_comb begin
    storing_next   = storing_now;
    no_cell_next   = no_cell_now;
    head_next      = head_q;
    tail_next      = tail_q;
    length_next    = length_now;
    remaining_next = remaining_now;
    shift_bad_next = shift_bad_now || shift_bad_word;

    if (store_word) begin
      if (alloc_ready_o && !alloc_valid_i) begin
        storing_next = 1'b0;
        no_cell_next = 1'b1;
      end else if (last_word) begin
        storing_next = 1'b0;
      end
      if (took) begin
        tail_next   = alloc_cell_i;
        length_next = length_now + 1'b1;
      end
      if (need_first && took) begin
        head_next = alloc_cell_i;
      end
    end

    if (word && in_message) begin
      remaining_next = last_word ? '0 : remaining_now - BYTES_W'(AXIS_KEEP_W);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      storing_q   <= 1'b0;
      no_cell_q   <= 1'b0;
      shift_bad_q <= 1'b0;
      remaining_q <= '0;
      slot_q      <= '0;
      group_q     <= '0;
      length_q    <= '0;
      head_q      <= '0;
      tail_q      <= '0;
    end else if (token_valid_i) begin
      storing_q   <= storing_next;
      no_cell_q   <= no_cell_next;
      shift_bad_q <= shift_bad_next;
      remaining_q <= remaining_next;
      group_q     <= group_next;
      length_q    <= length_next;
      head_q      <= head_next;
      tail_q      <= tail_next;
      if (store_word) begin
        slot_q <= slot_now + 1'b1;
      end else begin
        slot_q <= slot_now;
      end
    end
  end

  // Every word of a frame is written, stored or not, which keeps the store
  // decision off the wide slot enable. A word that is not stored goes to a
  // slot that the next stored words overwrite in order, or to one past the
  // end of a message, which the cell image leaves out. The slot is
  // kept one-hot, and each slot's write enable is worked out a cycle ahead
  // from the next token's flags, so the enables of the 64 flops of a slot
  // start at a register.
  logic [WORDS_PER_CELL-1:0] slot_select_d, filled_d;
  logic [WORDS_PER_CELL-1:0] write_select_d;
  logic [WORDS_PER_CELL-1:0] write_enable_q;

  always_comb begin
    slot_select_d = slot_select_q;
    filled_d = filled_q;
    if (token_valid_i) begin
      slot_select_d = store_word ?
          {slot_select_now[WORDS_PER_CELL-2:0], slot_select_now[WORDS_PER_CELL-1]} :
          slot_select_now;
      if (!store_word) begin
        filled_d = filled_now;
      end else if (cell_full) begin
        filled_d = '0;
      end else begin
        filled_d = filled_now | slot_select_now;
      end
    end
    write_select_d = (ahead_valid_i && ahead_first_i) ? WORDS_PER_CELL'(1) : slot_select_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_select_q  <= WORDS_PER_CELL'(1);
      filled_q       <= '0;
      write_enable_q <= '0;
    end else begin
      slot_select_q  <= slot_select_d;
      filled_q       <= filled_d;
      write_enable_q <= {WORDS_PER_CELL{ahead_valid_i && ahead_word_valid_i}} & write_select_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < WORDS_PER_CELL; slot++) begin
      if (write_enable_q[slot]) begin
        cell_data_q[slot] <= token_word_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_malformed_q  <= 1'b0;
      ctx_fragmented_q <= 1'b0;
      ctx_hit_q        <= 1'b0;
      ctx_packing_q    <= PACK_16BIT;
      ctx_bytes_q      <= '0;
    end else if (first) begin
      ctx_malformed_q  <= hdr_malformed_i;
      ctx_fragmented_q <= hdr_fragmented_i;
      ctx_hit_q        <= hdr_hit_i;
      ctx_packing_q    <= hdr_packing_i;
      ctx_bytes_q      <= hdr_bytes_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first) begin
      ctx_stream_q      <= hdr_stream_i;
      ctx_seq_q         <= hdr_seq_i;
      ctx_frame_q       <= hdr_frame_i;
      ctx_index_q       <= hdr_index_i;
      ctx_count_q       <= hdr_count_i;
      ctx_frag_q        <= hdr_frag_i;
      ctx_frag_last_q   <= hdr_frag_last_i;
      ctx_frag_subseq_q <= hdr_frag_subseq_i;
    end
  end

  // Outcome in order of precedence
  assign end_valid_o = token_valid_i && token_end_i;

  always_comb begin
    if (token_bad_fcs_i) begin
      end_outcome_o = RX_BAD_FCS;
    end else if (token_not_ecpri_i) begin
      end_outcome_o = RX_NOT_ECPRI;
    end else if (token_length_bad_i || malformed_now || shift_bad_next) begin
      end_outcome_o = RX_MALFORMED;
    end else if (fragmented_now) begin
      end_outcome_o = RX_FRAGMENTED;
    end else if (!hit_now) begin
      end_outcome_o = RX_UNKNOWN_EAXC;
    end else if (no_cell_next) begin
      end_outcome_o = RX_NO_CELL;
    end else begin
      end_outcome_o = RX_ACCEPTED;
    end
  end

  assign end_desc_o.fragment = first ? hdr_frag_i : ctx_frag_q;
  assign end_desc_o.last = first ? hdr_frag_last_i : ctx_frag_last_q;
  assign end_desc_o.subseq = first ? hdr_frag_subseq_i : ctx_frag_subseq_q;
  assign end_desc_o.bytes = FRAG_BYTES_W'(bytes_now);
  assign end_desc_o.msg.stream = first ? hdr_stream_i : ctx_stream_q;
  assign end_desc_o.msg.seq = first ? hdr_seq_i : ctx_seq_q;
  assign end_desc_o.msg.arrival = token_arrival_i;
  assign end_desc_o.msg.body.frame = first ? hdr_frame_i : ctx_frame_q;
  assign end_desc_o.msg.body.index = first ? hdr_index_i : ctx_index_q;
  assign end_desc_o.msg.body.count = first ? hdr_count_i : ctx_count_q;
  assign end_desc_o.msg.body.packing = packing_now;
  assign end_desc_o.msg.body.chain.head = head_next;
  assign end_desc_o.msg.body.chain.tail = tail_next;
  assign end_desc_o.msg.body.chain.length = length_next;

  // verilog_format: off
`ifndef SYNTHESIS
  logic [BYTES_W:0] expected_cells;
  assign expected_cells = ({1'b0, bytes_now} + (BYTES_W + 1)'(CELL_BYTES - 1)) >> $clog2(
      CELL_BYTES
  );
`endif

  `BBY_ASSERT(a_accept_complete,
      end_valid_o && end_outcome_o == RX_ACCEPTED
      |-> !storing_next && (BYTES_W + 1)'(length_next) == expected_cells)
  `BBY_ASSERT(a_chain_bounded, token_valid_i |-> length_next <= CHAIN_LEN_W'(MAX_FRAME_CELLS))
  `BBY_ASSERT(a_chain_grows_by_take,
      token_valid_i |-> length_next == length_now + CHAIN_LEN_W'(took))
  `BBY_ASSERT(a_one_take_per_token, !(need_first && need_next))
  `BBY_ASSERT(a_store_in_message, store_word |-> in_message)
  `BBY_ASSERT(a_slot_select, slot_select_q == WORDS_PER_CELL'(1) << slot_q)
  `BBY_ASSERT(a_filled_below_slot, filled_q == (WORDS_PER_CELL'(1) << slot_q) - 1'b1)
  `BBY_ASSERT(a_write_known, write_valid_o |-> !$isunknown(write_data_o))
  `BBY_ASSERT(a_write_enable, write_enable_q == ({WORDS_PER_CELL{word}} & slot_select_now))
  // verilog_format: on

endmodule
