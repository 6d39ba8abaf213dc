// Faulty pack beside the parser's own, on its token stream. FAULT_SHIFT_BAD
// picks shift_bad_q as the faulty register, ctx_malformed_q otherwise.

module rx_parse_pack_miter
  import bby_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic        [       AXIS_DATA_W-1:0] s_axis_tdata_i,
    input logic        [       AXIS_KEEP_W-1:0] s_axis_tkeep_i,
    input logic                                 s_axis_tlast_i,
    input logic                                 s_axis_tuser_i,
    input logic                                 s_axis_tvalid_i,
    input eaxc_entry_t [EAXC_TABLE_ENTRIES-1:0] eaxc_table_i,
    input stream_cfg_t [       NUM_STREAMS-1:0] stream_cfg_i,
    input time_t                                time_now_i,
    input logic                                 reassembly_i,
    input logic                                 alloc_valid_i,
    input cell_t                                alloc_cell_i,
    input logic                                 cell_wr_ready_i,
    input logic                                 drop_ready_i,
    input logic                                 desc_ready_i,
    input ecc_inject_t                          inject_i
);
  bby_rx_parse u_gold (
      .clk_i,
      .rst_ni,
      .s_axis_tdata_i,
      .s_axis_tkeep_i,
      .s_axis_tlast_i,
      .s_axis_tuser_i,
      .s_axis_tvalid_i,
      .s_axis_tready_o(),
      .eaxc_table_i,
      .stream_cfg_i,
      .time_now_i,
      .reassembly_i,
      .alloc_valid_i,
      .alloc_cell_i,
      .alloc_ready_o  (),
      .cell_wr_valid_o(),
      .cell_wr_o      (),
      .cell_wr_ready_i,
      .drop_valid_o   (),
      .drop_chain_o   (),
      .drop_ready_i,
      .desc_valid_o   (),
      .desc_o         (),
      .desc_ready_i,
      .outcome_valid_o(),
      .outcome_o      (),
      .inject_i,
      .inject_taken_o (),
      .inject_done_o  (),
      .inject_missed_o()
  );

  // Faulty pack on the same token stream and header verdict
  logic gate_end_valid;
  logic [2:0] gate_end_outcome;
  logic gate_malformed, gate_fragmented, gate_hit, gate_storing, gate_no_cell, gate_shift_bad;
  logic [1:0] gate_packing;
  logic [10:0] gate_bytes, gate_remaining;
  logic [2:0] gate_slot;
  logic [5:0] gate_group;
  logic [CHAIN_LEN_W-1:0] gate_length;

  gate_pack u_gate (
      .clk_i,
      .rst_ni,
      .token_valid_i     (u_gold.b_valid_q),
      .token_end_i       (u_gold.b_end_q),
      .token_word_valid_i(u_gold.b_word_q),
      .token_first_i     (u_gold.b_first_q),
      .ahead_valid_i     (u_gold.margin_valid_q),
      .ahead_word_valid_i(u_gold.margin_word_q),
      .ahead_first_i     (u_gold.margin_first_q),
      .token_word_i      (u_gold.b_data_q),
      .token_bad_fcs_i   (u_gold.b_fcs_q),
      .token_not_ecpri_i (u_gold.b_not_ecpri_q),
      .token_length_bad_i(u_gold.b_length_bad_q),
      .token_arrival_i   (u_gold.b_time_q),
      .hdr_store_ok_i    (u_gold.hdr_store_ok),
      .hdr_malformed_i   (u_gold.hdr_malformed),
      .hdr_fragmented_i  (u_gold.hdr_fragmented),
      .hdr_hit_i         (u_gold.hdr_hit),
      .hdr_frag_i        (u_gold.hdr_frag),
      .hdr_frag_last_i   (u_gold.hdr_frag_last),
      .hdr_frag_subseq_i (u_gold.hdr_frag_subseq),
      .hdr_stream_i      (u_gold.hdr_stream),
      .hdr_seq_i         (u_gold.hdr_seq),
      .hdr_frame_i       (u_gold.hdr_frame),
      .hdr_index_i       (u_gold.hdr_index),
      .hdr_count_i       (u_gold.hdr_count),
      .hdr_packing_i     (u_gold.hdr_packing),
      .hdr_bytes_i       (u_gold.hdr_bytes),
      .alloc_valid_i,
      .alloc_cell_i,
      .alloc_ready_o     (),
      .write_valid_o     (),
      .write_cell_o      (),
      .write_has_next_o  (),
      .write_next_o      (),
      .write_data_o      (),
      .end_valid_o       (gate_end_valid),
      .end_outcome_o     (gate_end_outcome),
      .end_desc_o        (),
      .ctx_malformed_q   (gate_malformed),
      .ctx_fragmented_q  (gate_fragmented),
      .ctx_hit_q         (gate_hit),
      .ctx_packing_q     (gate_packing),
      .ctx_bytes_q       (gate_bytes),
      .storing_q         (gate_storing),
      .no_cell_q         (gate_no_cell),
      .shift_bad_q       (gate_shift_bad),
      .remaining_q       (gate_remaining),
      .slot_q            (gate_slot),
      .group_q           (gate_group),
      .length_q          (gate_length)
  );

  // Reset in the first cycle
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  // First token seen by the pack since reset
  logic seen_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_first_q <= 1'b0;
    else if (u_gold.u_pack.first) seen_first_q <= 1'b1;
  end

  logic first_ahead;
  assign first_ahead = (u_gold.a_valid_q && u_gold.a_first_q) || (u_gold.margin_valid_q && u_gold.margin_first_q)
      || (u_gold.b_valid_q && u_gold.b_first_q);

  // Faulty register and the rest of the state that decides an outcome
  logic gold_fault, gate_fault;
  logic [47:0] gold_rest, gate_rest;

`ifdef FAULT_SHIFT_BAD
  assign gold_fault = u_gold.u_pack.shift_bad_q;
  assign gate_fault = gate_shift_bad;
  assign gold_rest = {u_gold.u_pack.ctx_malformed_q, u_gold.u_pack.ctx_fragmented_q,
                      u_gold.u_pack.ctx_hit_q, u_gold.u_pack.ctx_packing_q,
                      u_gold.u_pack.ctx_bytes_q, u_gold.u_pack.storing_q, u_gold.u_pack.no_cell_q,
                      u_gold.u_pack.remaining_q, u_gold.u_pack.slot_q, u_gold.u_pack.group_q,
                      u_gold.u_pack.length_q};
  assign gate_rest = {gate_malformed, gate_fragmented, gate_hit, gate_packing, gate_bytes,
                      gate_storing, gate_no_cell, gate_remaining, gate_slot, gate_group, gate_length};
`else
  assign gold_fault = u_gold.u_pack.ctx_malformed_q;
  assign gate_fault = gate_malformed;
  assign gold_rest = {u_gold.u_pack.shift_bad_q, u_gold.u_pack.ctx_fragmented_q,
                      u_gold.u_pack.ctx_hit_q, u_gold.u_pack.ctx_packing_q,
                      u_gold.u_pack.ctx_bytes_q, u_gold.u_pack.storing_q, u_gold.u_pack.no_cell_q,
                      u_gold.u_pack.remaining_q, u_gold.u_pack.slot_q, u_gold.u_pack.group_q,
                      u_gold.u_pack.length_q};
  assign gate_rest = {gate_shift_bad, gate_fragmented, gate_hit, gate_packing, gate_bytes,
                      gate_storing, gate_no_cell, gate_remaining, gate_slot, gate_group, gate_length};
`endif

  always_comb begin
    if (rst_ni && !start_q) begin
      assert (gate_rest == gold_rest);

      // Until the first first token the two registers hold their reset values
      assert (seen_first_q ? gate_fault == gold_fault : !gold_fault && gate_fault);

      // Beat marks of the header
      assert (u_gold.beat_two_q == (u_gold.beat_valid_q && u_gold.beat_index_q == 11'd2));
      assert (u_gold.beat_three_q == (u_gold.beat_valid_q && u_gold.beat_index_q == 11'd3));

      // Before that, every token on its way is a first one or has one ahead of it
      if (!seen_first_q) begin
        assert (!u_gold.b_valid_q || u_gold.b_first_q);
        assert (!u_gold.margin_valid_q || u_gold.margin_first_q || (u_gold.b_valid_q && u_gold.b_first_q));
        assert (!u_gold.a_valid_q || u_gold.a_first_q || (u_gold.margin_valid_q && u_gold.margin_first_q)
                || (u_gold.b_valid_q && u_gold.b_first_q));
        assert (!(u_gold.end_valid_q && !u_gold.end_first_q) || first_ahead);
        assert (!(u_gold.beat_valid_q && u_gold.beat_index_q > u_gold.first_word_beat) || first_ahead);
        assert (!(u_gold.beat_count_q > u_gold.first_word_beat) || first_ahead
                || (u_gold.beat_valid_q && u_gold.beat_index_q == u_gold.first_word_beat));
      end
    end
  end

  // Same outcome at every frame end
  always_comb begin
    if (start_q) assume (!rst_ni);
    if (!start_q && u_gold.end_valid)
      assert (gate_end_valid && gate_end_outcome == 3'(u_gold.end_outcome));
  end
endmodule
