// Slots of the reassembly table, their drops and each stream's newest number
//
// The decision stage names the slot it adds to or creates, and the slots that
// a malformed fragment or an eviction drops. Here those writes are applied
// with the drops of stopped streams, stale entries and timeouts, and the age
// order of the slots is kept for the next eviction.
`include "bby_assert.svh"

module bby_reassembly_table
  import bby_pkg::*;
#(
    parameter  int unsigned SLOT_BITS = 1,
    localparam int unsigned SLOTS     = REASM_ENTRIES
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic    [  NUM_STREAMS-1:0]                stream_active_i,
    // Decision
    input  logic                                       decision_valid_i,
    input  logic                                       newer_i,
    input  stream_t                                    stream_i,
    input  seq_t                                       seq_i,
    input  logic    [        SLOTS-1:0]                add_i,
    input  logic    [        SLOTS-1:0]                create_i,
    input  logic                                       complete_i,
    input  logic    [    SLOT_BITS-1:0]                added_i,
    input  logic    [    SLOT_BITS-1:0]                created_i,
    input  logic    [        SLOTS-1:0]                malformed_i,
    input  logic    [        SLOTS-1:0]                evict_i,
    // Timeout
    input  logic                                       expired_i,
    input  logic    [REASM_ENTRY_W-1:0]                expired_index_i,
    input  logic    [        SLOTS-1:0]                spare_i,
    // Table
    input  stream_t [        SLOTS-1:0]                slot_stream_i,
    input  seq_t    [        SLOTS-1:0]                slot_seq_i,
    output logic    [        SLOTS-1:0][SLOT_BITS-1:0] slot_o,
    output logic    [        SLOTS-1:0]                live_o,
    output logic    [        SLOTS-1:0][    SLOTS-1:0] older_o,
    output logic    [  NUM_STREAMS-1:0]                newest_valid_o,
    output seq_t    [  NUM_STREAMS-1:0]                newest_o,
    output logic    [        SLOTS-1:0]                drop_o,
    output logic    [        SLOTS-1:0]                drop_stale_o,
    output logic    [        SLOTS-1:0]                drop_expired_o
);

  logic [SLOTS-1:0][SLOT_BITS-1:0] slot_d;
  logic [SLOTS-1:0] live_d;
  logic [SLOTS-1:0][SLOTS-1:0] older_d;
  logic [NUM_STREAMS-1:0] newest_valid_d;
  seq_t [NUM_STREAMS-1:0] newest_d;

  // Drops. The stream's run state is sampled at the lookup, because the stop
  // input arrives late. A slot that this decision writes is therefore kept
  // past a stop until the next cycle, and past its timeout until the next
  // scan round, as is a slot that the lookup has just matched.
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      seq_t distance;
      distance = seq_i - slot_seq_i[i];
      drop_o[i] = 1'b0;
      drop_stale_o[i] = 1'b0;
      drop_expired_o[i] = 1'b0;
      if (live_o[i]) begin
        if (!stream_active_i[slot_stream_i[i]] && !add_i[i] && !create_i[i]) begin
          drop_o[i] = 1'b1;
        end
        if (decision_valid_i && newer_i && slot_stream_i[i] == stream_i &&
            distance >= SEQ_W'(REASM_STALE_DISTANCE) && !create_i[i]) begin
          drop_o[i] = 1'b1;
          drop_stale_o[i] = 1'b1;
        end
        if (expired_i && expired_index_i == REASM_ENTRY_W'(i) && !add_i[i] && !create_i[i] &&
            !spare_i[i]) begin
          drop_o[i] = 1'b1;
          drop_expired_o[i] = 1'b1;
        end
        if (malformed_i[i] || evict_i[i]) begin
          drop_o[i] = 1'b1;
        end
      end
    end
  end

  // Writes
  always_comb begin
    slot_d = slot_o;
    live_d = live_o & ~drop_o;
    older_d = older_o;
    newest_valid_d = newest_valid_o;
    newest_d = newest_o;

    if (decision_valid_i && newer_i) begin
      newest_valid_d[stream_i] = 1'b1;
      newest_d[stream_i] = seq_i;
    end
    newest_valid_d = newest_valid_d & stream_active_i;

    for (int i = 0; i < SLOTS; i++) begin
      if (add_i[i]) begin
        slot_d[i] = added_i;
        if (complete_i) begin
          live_d[i] = 1'b0;
        end
      end
      if (create_i[i]) begin
        slot_d[i] = created_i;
        live_d[i] = 1'b1;
      end
      for (int j = 0; j < SLOTS; j++) begin
        if (create_i[i]) begin
          older_d[i][j] = 1'b0;
        end
        if (create_i[j]) begin
          older_d[i][j] = i != j;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_o <= '0;
      slot_o <= '0;
      older_o <= '0;
      newest_valid_o <= '0;
      newest_o <= '0;
    end else begin
      live_o <= live_d;
      slot_o <= slot_d;
      older_o <= older_d;
      newest_valid_o <= newest_valid_d;
      newest_o <= newest_d;
    end
  end

  // Assertions
  `BBY_ASSERT(a_one_write, $onehot0(add_i | create_i))

endmodule
