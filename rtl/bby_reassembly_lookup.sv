// Lookup stage of the reassembly table
//
// The descriptor taken at the intake is compared with every slot, and the
// matching slot, a free slot and the earliest slot that can be evicted are
// registered for the decision stage. Whether the descriptor moves its
// stream's newest sequence number is settled here too, with the number that
// the decision in flight is about to write, so the decision stage only
// applies a registered flag.
`include "bby_assert.svh"

module bby_reassembly_lookup
  import bby_pkg::*;
#(
    parameter  int unsigned SLOT_BITS = 1,
    parameter  int unsigned LENGTH_W  = 1,
    localparam int unsigned SLOTS     = REASM_ENTRIES
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic       [  NUM_STREAMS-1:0]                    stream_active_i,
    // Descriptor taken
    input  logic                                              valid_i,
    input  frag_desc_t                                        desc_i,
    input  logic       [       PORT_W-1:0]                    port_i,
    input  logic       [  NUM_STREAMS-1:0]                    stream_i,
    input  logic       [MAX_FRAGMENTS-1:0]                    bit_i,
    input  logic       [MAX_FRAGMENTS-1:0]                    above_i,
    input  logic       [MAX_FRAGMENTS-1:0]                    below_i,
    // Table
    input  logic       [        SLOTS-1:0]                    live_i,
    input  logic       [        SLOTS-1:0][    SLOT_BITS-1:0] slot_i,
    input  stream_t    [        SLOTS-1:0]                    slot_stream_i,
    input  seq_t       [        SLOTS-1:0]                    slot_seq_i,
    input  logic       [        SLOTS-1:0]                    slot_half_i,
    input  logic       [        SLOTS-1:0][MAX_FRAGMENTS-1:0] slot_mask_i,
    input  logic       [        SLOTS-1:0]                    slot_last_known_i,
    input  logic       [        SLOTS-1:0][     SUBSEQ_W-1:0] slot_last_i,
    input  logic       [        SLOTS-1:0][       SUBSEQ_W:0] slot_held_i,
    input  logic       [        SLOTS-1:0][        SLOTS-1:0] older_i,
    input  logic       [      2*SLOTS-1:0]                    block_idle_i,
    input  logic       [  NUM_STREAMS-1:0]                    newest_valid_i,
    input  seq_t       [  NUM_STREAMS-1:0]                    newest_i,
    output logic       [        SLOTS-1:0]                    look_hit_o,
    // Lookup results
    output logic                                              valid_o,
    output frag_desc_t                                        desc_o,
    output logic       [       PORT_W-1:0]                    port_o,
    output logic                                              first_o,
    output logic       [     LENGTH_W-1:0]                    five_count_o,
    output logic       [MAX_FRAGMENTS-1:0]                    bit_o,
    output logic       [MAX_FRAGMENTS-1:0]                    above_o,
    output logic                                              stale_o,
    output logic                                              running_o,
    output logic                                              newer_o,
    output logic                                              duplicate_o,
    output logic                                              malformed_o,
    output logic                                              complete_o,
    output logic       [        SLOTS-1:0]                    hit_o,
    output logic       [REASM_ENTRY_W-1:0]                    hit_index_o,
    output logic       [    SLOT_BITS-1:0]                    slot_o,
    output logic                                              free_any_o,
    output logic       [        SLOTS-1:0]                    free_o,
    output logic       [REASM_ENTRY_W-1:0]                    free_index_o,
    output logic                                              free_half_o,
    output logic                                              victim_any_o,
    output logic       [        SLOTS-1:0]                    victim_o,
    output logic       [REASM_ENTRY_W-1:0]                    victim_index_o,
    output logic                                              victim_half_o
);

  // Newest sequence number of the stream. The decision in flight may move
  // it, so we compare with every stream's entry of the table and with that
  // decision's number, and pick a result by stream and bypass only at the
  // end. This keeps the forwarding compare and the stream select off the
  // subtracts. The stream comes one-hot from the intake's own register,
  // because the select from the encoded stream went through a large fan-out.
  stream_t look_stream;
  seq_t look_seq;
  logic bypass;
  logic [NUM_STREAMS-1:0] table_newer;
  logic [NUM_STREAMS-1:0] table_stale;
  seq_t bypass_ahead;
  seq_t bypass_behind;
  logic bypass_newer;
  logic bypass_stale;

  function automatic logic is_ahead(seq_t ahead);
    return ahead != '0 && !ahead[SEQ_W-1];
  endfunction

  function automatic logic is_stale(seq_t behind);
    return behind >= SEQ_W'(REASM_STALE_DISTANCE) && behind <= SEQ_W'(2 * REASM_STALE_DISTANCE);
  endfunction

  assign look_stream = desc_i.msg.stream;
  assign look_seq = desc_i.msg.seq;
  assign bypass = valid_o && newer_o && desc_o.msg.stream == look_stream;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      table_newer[s] = !newest_valid_i[s] || is_ahead(look_seq - newest_i[s]);
      table_stale[s] = newest_valid_i[s] && is_stale(newest_i[s] - look_seq);
    end
  end

  assign bypass_ahead  = look_seq - desc_o.msg.seq;
  assign bypass_behind = desc_o.msg.seq - look_seq;
  assign bypass_newer  = is_ahead(bypass_ahead);
  assign bypass_stale  = is_stale(bypass_behind);

  // Match
  logic [SLOT_BITS-1:0] hit_slot;
  logic [REASM_ENTRY_W-1:0] hit_index;
  logic look_any;

  always_comb begin
    hit_slot  = '0;
    hit_index = '0;
    for (int i = 0; i < SLOTS; i++) begin
      look_hit_o[i] = live_i[i] && slot_stream_i[i] == look_stream && slot_seq_i[i] == look_seq;
      if (look_hit_o[i]) begin
        hit_slot  = hit_slot | slot_i[i];
        hit_index = hit_index | REASM_ENTRY_W'(i);
      end
    end
  end

  assign look_any = look_hit_o != '0;

  // Checks against the matched entry. They are made here to keep them out of
  // the table writes. A fragment's lookup never runs beside a decision, so
  // the entry cannot change before its decision, and a stop or a timeout
  // that drops it shows in the live bit there.
  //
  // Every slot is checked beside the match, from the subsequence decoded at
  // the intake, and the hit only picks a result at the end.
  logic [SLOTS-1:0] slot_duplicate;
  logic [SLOTS-1:0] slot_malformed;
  logic [SLOTS-1:0] slot_complete;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_duplicate[i] = (slot_mask_i[i] & bit_i) != '0;
      slot_malformed[i] = (desc_i.last && slot_last_known_i[i]) ||
          (desc_i.last && (slot_mask_i[i] & above_i) != '0) ||
          (slot_last_known_i[i] && below_i[slot_last_i[i]]);
      if (desc_i.last) begin
        slot_complete[i] = slot_held_i[i] == {1'b0, desc_i.subseq};
      end else begin
        slot_complete[i] = slot_last_known_i[i] && slot_held_i[i] == {1'b0, slot_last_i[i]};
      end
    end
  end

  // Free slot, the highest one wins
  logic [SLOTS-1:0] free;
  logic free_any;
  logic [REASM_ENTRY_W-1:0] free_index;

  always_comb begin
    free = '0;
    free_any = 1'b0;
    free_index = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (!live_i[i] && (block_idle_i[2*i] || block_idle_i[2*i+1])) begin
        free = '0;
        free[i] = 1'b1;
        free_any = 1'b1;
        free_index = REASM_ENTRY_W'(i);
      end
    end
  end

  // Oldest slot that can be evicted. A live slot qualifies only while its
  // other block is idle, because the new message needs that block at once.
  logic [SLOTS-1:0] can_evict;
  logic [SLOTS-1:0] victim;
  logic victim_any;
  logic [REASM_ENTRY_W-1:0] victim_index;

  function automatic logic [SLOTS-1:0] older_column(logic [REASM_ENTRY_W-1:0] i);
    logic [SLOTS-1:0] column;
    for (int j = 0; j < SLOTS; j++) begin
      column[j] = older_i[j][i];
    end
    return column;
  endfunction

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      can_evict[i] = live_i[i] && block_idle_i[2*i+int'(!slot_half_i[i])];
    end
    victim = '0;
    victim_any = 1'b0;
    victim_index = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (can_evict[i] && (can_evict & older_column(REASM_ENTRY_W'(i))) == '0) begin
        victim = '0;
        victim[i] = 1'b1;
        victim_any = 1'b1;
        victim_index = REASM_ENTRY_W'(i);
      end
    end
  end

  // Half of the free and the victim slot, picked one-hot to keep the
  // encoded index off the path
  logic [SLOTS-1:0] even_idle;
  logic free_half;
  logic victim_half;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      even_idle[i] = block_idle_i[2*i];
    end
  end

  assign free_half   = (free & ~even_idle) != '0;
  assign victim_half = (victim & ~slot_half_i) != '0;

  // Results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      desc_o <= '0;
      port_o <= '0;
      first_o <= 1'b0;
      five_count_o <= '0;
      bit_o <= '0;
      above_o <= '0;
      stale_o <= 1'b0;
      running_o <= 1'b0;
      newer_o <= 1'b0;
      duplicate_o <= 1'b0;
      malformed_o <= 1'b0;
      complete_o <= 1'b0;
      hit_o <= '0;
      hit_index_o <= '0;
      slot_o <= '0;
      free_any_o <= 1'b0;
      free_o <= '0;
      free_index_o <= '0;
      free_half_o <= 1'b0;
      victim_any_o <= 1'b0;
      victim_o <= '0;
      victim_index_o <= '0;
      victim_half_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
      if (valid_i) begin
        desc_o <= desc_i;
        port_o <= port_i;
        first_o <= desc_i.subseq == '0;
        five_count_o <= (LENGTH_W'(desc_i.msg.body.count) << 2) + LENGTH_W'(desc_i.msg.body.count);
        bit_o <= bit_i;
        above_o <= above_i;
        duplicate_o <= (look_hit_o & slot_duplicate) != '0;
        malformed_o <= (look_hit_o & slot_malformed) != '0;
        // A lone fragment that is also the last completes without an entry
        complete_o <= look_any ? (look_hit_o & slot_complete) != '0 :
            desc_i.last && desc_i.subseq == '0;
        stale_o <= bypass ? bypass_stale : (table_stale & stream_i) != '0;
        running_o <= stream_active_i[look_stream];
        newer_o <= stream_active_i[look_stream] && (bypass ? bypass_newer : (table_newer & stream_i) != '0);
        hit_o <= look_hit_o;
        hit_index_o <= hit_index;
        slot_o <= hit_slot;
        free_any_o <= free_any;
        free_o <= free;
        free_index_o <= free_index;
        free_half_o <= free_half;
        victim_any_o <= victim_any;
        victim_o <= victim;
        victim_index_o <= victim_index;
        victim_half_o <= victim_half;
      end
    end
  end

  // Assertions
  `BBY_ASSERT(a_one_hit, $onehot0(look_hit_o))

endmodule
