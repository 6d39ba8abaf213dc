// eCPRI header fields and verdict of the parser
//
// Fields are taken from the beats that carry them, in the layout that the
// VLAN tag in beat 1 selects. Two register stages look up the eAxC table and
// judge the header, so the verdict trails the fields by two cycles. A later
// fragment has no section header, and whatever its sample bytes leave in
// those fields is masked out of the verdict. Nothing is cleared between
// frames because the parser checks the frame length.

`include "bby_assert.svh"

module bby_rx_parse_header
  import bby_pkg::*;
#(
    parameter int unsigned BEAT_W  = 11,
    parameter int unsigned BYTES_W = 11,
    parameter int unsigned END_W   = 17
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Beat stage
    input  logic                                 beat_valid_i,
    input  logic        [            BEAT_W-1:0] beat_index_i,
    input  logic        [       AXIS_DATA_W-1:0] beat_data_i,
    input  logic                                 beat_two_i,
    input  logic                                 beat_three_i,
    // Configuration
    input  eaxc_entry_t [EAXC_TABLE_ENTRIES-1:0] eaxc_table_i,
    input  stream_cfg_t [       NUM_STREAMS-1:0] stream_cfg_i,
    input  logic                                 reassembly_i,
    // Ethernet fields, valid once their beat has passed
    output logic                                 vlan_o,
    output logic                                 later_o,
    output logic                                 outer_ecpri_o,
    output logic                                 inner_ecpri_o,
    output logic        [             END_W-1:0] message_end_o,
    // Header verdict, two cycles behind the fields
    output logic                                 store_ok_o,
    output logic                                 malformed_o,
    output logic                                 fragmented_o,
    output logic                                 hit_o,
    output logic                                 frag_o,
    output logic                                 frag_last_o,
    output logic        [          SUBSEQ_W-1:0] frag_subseq_o,
    output stream_t                              stream_o,
    output seq_t                                 seq_o,
    output frame_t                               frame_o,
    output index_t                               index_o,
    output count_t                               count_o,
    output packing_e                             packing_o,
    output logic        [           BYTES_W-1:0] bytes_o
);

  localparam int unsigned PAYLOAD_SIZE_W = 16;
  localparam int unsigned SAMPLE_INDEX_W = 32;
  localparam int unsigned SAMPLE_COUNT_W = 16;
  localparam int unsigned PRODUCT_W = 22;
  localparam logic [PAYLOAD_SIZE_W-1:0] SIZE_OVERHEAD = 16'd20;
  localparam logic [PAYLOAD_SIZE_W-1:0] LATER_OVERHEAD = 16'd4;
  localparam logic [PAYLOAD_SIZE_W-1:0] SIZE_MAX = 16'(ETH_MTU_BYTES - 4);
  localparam logic [END_W-1:0] UNTAGGED_START = END_W'(14 + 4);
  localparam logic [END_W-1:0] TAGGED_START = END_W'(18 + 4);
  localparam logic [3:0] ECPRI_REVISION = 4'd1;

  // Byte k of the beat
  function automatic logic [7:0] beat_byte(logic [AXIS_DATA_W-1:0] data, int unsigned k);
    return data[8*k+:8];
  endfunction

  // Sum of two residues modulo 3
  function automatic logic [1:0] add3(logic [1:0] left, logic [1:0] right);
    logic [2:0] wide;
    wide = {1'b0, left} + {1'b0, right};
    return (wide >= 3'd3) ? 2'(wide - 3'd3) : wide[1:0];
  endfunction

  // Residue modulo 3 of the base-4 digits, summed as a tree because 4 is 1
  // modulo 3. A digit of 3 counts as 0.
  localparam int unsigned DIGITS = (SAMPLE_COUNT_W - 2) / 2;

  function automatic logic [1:0] residue3(logic [SAMPLE_COUNT_W-3:0] value);
    logic [DIGITS-1:0][1:0] level;
    for (int unsigned digit = 0; digit < DIGITS; digit++) begin
      level[digit] = (value[2*digit+:2] == 2'd3) ? 2'd0 : value[2*digit+:2];
    end
    for (int unsigned step = 1; step < DIGITS; step = step * 2) begin
      for (int unsigned digit = 0; digit + step < DIGITS; digit = digit + 2 * step) begin
        level[digit] = add3(level[digit], level[digit+step]);
      end
    end
    return level[0];
  endfunction

  // Field capture
  logic vlan_q, reassembly_q;
  logic [15:0] outer_type_q, inner_type_q;
  logic [3:0] revision_q;
  logic revision_c_q;
  logic [7:0] message_type_q;
  logic [PAYLOAD_SIZE_W-1:0] payload_size_q;
  logic [EAXC_W-1:0] pc_id_q;
  seq_t seq_q;
  logic [7:0] subsequence_q;
  frame_t frame_q;
  logic [SAMPLE_INDEX_W-1:0] index_q;
  logic [SAMPLE_COUNT_W-1:0] count_q;
  logic [7:0] packing_q;
  logic [END_W-1:0] message_end_q;
  logic beat_tag;

  assign beat_tag = {beat_byte(beat_data_i, 4), beat_byte(beat_data_i, 5)} == ETHERTYPE_VLAN;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vlan_q       <= 1'b0;
      reassembly_q <= 1'b0;
    end else if (beat_valid_i && beat_index_i == BEAT_W'(1)) begin
      vlan_q       <= beat_tag;
      reassembly_q <= reassembly_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      unique case (beat_index_i)
        BEAT_W'(1): begin
          outer_type_q <= {beat_byte(beat_data_i, 4), beat_byte(beat_data_i, 5)};
          if (!beat_tag) begin
            revision_q     <= beat_data_i[8*6+4+:4];
            revision_c_q   <= beat_data_i[8*6];
            message_type_q <= beat_byte(beat_data_i, 7);
          end
        end
        BEAT_W'(2): begin
          if (vlan_q) begin
            inner_type_q <= {beat_byte(beat_data_i, 0), beat_byte(beat_data_i, 1)};
            revision_q <= beat_data_i[8*2+4+:4];
            revision_c_q <= beat_data_i[8*2];
            message_type_q <= beat_byte(beat_data_i, 3);
            payload_size_q <= {beat_byte(beat_data_i, 4), beat_byte(beat_data_i, 5)};
            message_end_q <= TAGGED_START + END_W'({beat_byte(
                beat_data_i, 4
            ), beat_byte(
                beat_data_i, 5
            )});
            pc_id_q <= {beat_byte(beat_data_i, 6), beat_byte(beat_data_i, 7)};
          end else begin
            payload_size_q <= {beat_byte(beat_data_i, 0), beat_byte(beat_data_i, 1)};
            message_end_q <= UNTAGGED_START + END_W'({beat_byte(
                beat_data_i, 0
            ), beat_byte(
                beat_data_i, 1
            )});
            pc_id_q <= {beat_byte(beat_data_i, 2), beat_byte(beat_data_i, 3)};
          end
        end
        BEAT_W'(3): begin
          if (vlan_q) begin
            index_q[31:16] <= {beat_byte(beat_data_i, 6), beat_byte(beat_data_i, 7)};
          end else begin
            index_q <= {
              beat_byte(beat_data_i, 2),
              beat_byte(beat_data_i, 3),
              beat_byte(beat_data_i, 4),
              beat_byte(beat_data_i, 5)
            };
            count_q <= {beat_byte(beat_data_i, 6), beat_byte(beat_data_i, 7)};
          end
        end
        BEAT_W'(4): begin
          if (vlan_q) begin
            index_q[15:0] <= {beat_byte(beat_data_i, 0), beat_byte(beat_data_i, 1)};
            count_q       <= {beat_byte(beat_data_i, 2), beat_byte(beat_data_i, 3)};
            packing_q     <= beat_byte(beat_data_i, 4);
          end else begin
            packing_q <= beat_byte(beat_data_i, 0);
          end
        end
        default: ;
      endcase
    end
  end

  // The sequence number, subsequence and frame load on the beat marks, which
  // are flops of their own, and not on the decode of the beat index that
  // drives every other field register.
  always_ff @(posedge clk_i) begin
    if (beat_two_i && !vlan_q) begin
      seq_q         <= beat_byte(beat_data_i, 4);
      subsequence_q <= beat_byte(beat_data_i, 5);
      frame_q       <= {beat_byte(beat_data_i, 6), beat_byte(beat_data_i, 7)};
    end else if (beat_three_i && vlan_q) begin
      seq_q         <= beat_byte(beat_data_i, 0);
      subsequence_q <= beat_byte(beat_data_i, 1);
      frame_q       <= {beat_byte(beat_data_i, 2), beat_byte(beat_data_i, 3)};
    end
  end

  // A later fragment carries its sample bytes from offset 8, so the words
  // start two beats early. The flag holds from the beat after the subsequence.
  // It is reset because the realigner looks at it before the first frame's
  // subsequence has come. Beats 2 and 3 are marked by flops of their own,
  // because the shared decode of the beat index drives every field register.
  logic later_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      later_q <= 1'b0;
    end else if (beat_two_i && !vlan_q) begin
      later_q <= beat_data_i[8*5+:7] != 7'd0;
    end else if (beat_three_i && vlan_q) begin
      later_q <= beat_data_i[8*1+:7] != 7'd0;
    end
  end

  assign vlan_o        = vlan_q;
  assign later_o       = later_q;
  assign outer_ecpri_o = outer_type_q == ETHERTYPE_ECPRI;
  assign inner_ecpri_o = inner_type_q == ETHERTYPE_ECPRI;
  assign message_end_o = message_end_q;

  // Stage 1: table lookup, field rules and size products
  logic lookup_hit;
  stream_t lookup_stream;

  always_comb begin
    lookup_hit    = 1'b0;
    lookup_stream = '0;
    for (int entry = EAXC_TABLE_ENTRIES - 1; entry >= 0; entry--) begin
      if (eaxc_table_i[entry].valid && eaxc_table_i[entry].eaxc == pc_id_q) begin
        lookup_hit    = 1'b1;
        lookup_stream = eaxc_table_i[entry].stream;
      end
    end
  end

  logic check_ecpri_q, check_common_bad_q, check_section_bad_q, check_multiple_q;
  logic check_hit_q, check_fragment_q, check_later_q, check_last_q, check_reassembly_q;
  logic [SUBSEQ_W-1:0] check_subseq_q;
  stream_t check_stream_q;
  logic [1:0] check_packing_q;
  logic [PRODUCT_W-1:0] size_16bit_q, size_payload3_q, size_count7_q;
  logic [PRODUCT_W-1:0] size_payload12_q, size_count37_q;
  logic [PAYLOAD_SIZE_W-1:0] check_payload_size_q;
  seq_t check_seq_q;
  frame_t check_frame_q;
  index_t check_index_q;
  count_t check_count_q;
  logic [BYTES_W-1:0] check_bytes_q;
  logic [PRODUCT_W-1:0] count_wide, payload_wide;

  assign count_wide   = PRODUCT_W'(count_q);
  assign payload_wide = PRODUCT_W'(payload_size_q);

  // A payload size above the MTU less the common header only comes with a frame
  // that is too long or of the wrong length. Refusing it here also keeps every
  // stored chain within MAX_FRAME_CELLS. A payload size that leaves no sample
  // byte is refused here too, which for a whole message the size rule would
  // also catch.
  logic [PAYLOAD_SIZE_W-1:0] overhead;

  assign overhead = later_q ? LATER_OVERHEAD : SIZE_OVERHEAD;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_ecpri_q       <= 1'b0;
      check_common_bad_q  <= 1'b0;
      check_section_bad_q <= 1'b0;
      check_fragment_q    <= 1'b0;
      check_later_q       <= 1'b0;
      check_last_q        <= 1'b0;
      check_subseq_q      <= '0;
      check_reassembly_q  <= 1'b0;
      check_multiple_q    <= 1'b0;
      check_hit_q         <= 1'b0;
      check_stream_q      <= '0;
      check_packing_q     <= '0;
    end else begin
      check_ecpri_q <= vlan_q ? inner_type_q == ETHERTYPE_ECPRI : outer_type_q == ETHERTYPE_ECPRI;
      check_common_bad_q <= revision_q != ECPRI_REVISION
          || revision_c_q
          || message_type_q != 8'd0
          || subsequence_q[6:0] >= 7'(MAX_FRAGMENTS)
          || payload_size_q > SIZE_MAX
          || payload_size_q <= overhead;
      check_section_bad_q <= index_q[31:24] != 8'd0
          || count_q == '0
          || count_q > SAMPLE_COUNT_W'(MAX_MSG_SAMPLES)
          || packing_q > 8'(PACK_BFP12);
      check_fragment_q <= !subsequence_q[7] || later_q;
      check_later_q <= later_q;
      check_last_q <= subsequence_q[7];
      check_subseq_q <= subsequence_q[SUBSEQ_W-1:0];
      check_reassembly_q <= reassembly_q;
      check_multiple_q <= count_q[1:0] == 2'd0 && residue3(count_q[SAMPLE_COUNT_W-1:2]) == 2'd0;
      check_hit_q <= lookup_hit;
      check_stream_q <= lookup_stream;
      check_packing_q <= packing_q[1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    size_16bit_q <= (count_wide << 2) + PRODUCT_W'(SIZE_OVERHEAD);
    size_payload3_q <= (payload_wide << 1) + payload_wide;
    size_count7_q <= (count_wide << 3) - count_wide + PRODUCT_W'(3 * SIZE_OVERHEAD);
    size_payload12_q <= (payload_wide << 3) + (payload_wide << 2);
    size_count37_q       <= (count_wide << 5) + (count_wide << 2) + count_wide
        + PRODUCT_W'(12 * SIZE_OVERHEAD);
    check_payload_size_q <= payload_size_q;
    check_seq_q <= seq_q;
    check_frame_q <= frame_q;
    check_index_q <= index_q[INDEX_W-1:0];
    check_count_q <= count_q[COUNT_W-1:0];
    check_bytes_q <= BYTES_W'(payload_size_q - overhead);
  end

  // Stage 2: verdict
  // A fragment skips the size rule, and a later fragment every section
  // header rule, because those bytes are samples there.
  logic size_bad, packing_bad, block_float, section_bad, malformed;

  always_comb begin
    unique case (check_packing_q)
      2'(PACK_16BIT): size_bad = size_16bit_q != PRODUCT_W'(check_payload_size_q);
      2'(PACK_BFP9): size_bad = size_payload3_q != size_count7_q;
      2'(PACK_BFP12): size_bad = size_payload12_q != size_count37_q;
      default: size_bad = 1'b1;
    endcase
  end

  assign block_float = check_packing_q == 2'(PACK_BFP9) || check_packing_q == 2'(PACK_BFP12);
  assign packing_bad = check_hit_q && check_packing_q != 2'(stream_cfg_i[check_stream_q].packing);
  assign section_bad = check_section_bad_q || packing_bad || (block_float && !check_multiple_q);
  assign malformed = check_common_bad_q || (!check_later_q && section_bad)
      || (!check_fragment_q && size_bad);

  logic verdict_malformed_q, verdict_fragmented_q, verdict_hit_q, verdict_store_ok_q;
  logic verdict_fragment_q, verdict_later_q, verdict_last_q;
  logic [SUBSEQ_W-1:0] verdict_subseq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_malformed_q  <= 1'b0;
      verdict_fragmented_q <= 1'b0;
      verdict_hit_q        <= 1'b0;
      verdict_store_ok_q   <= 1'b0;
      verdict_fragment_q   <= 1'b0;
      verdict_later_q      <= 1'b0;
      verdict_last_q       <= 1'b0;
      verdict_subseq_q     <= '0;
    end else begin
      verdict_malformed_q <= malformed;
      verdict_fragmented_q <= check_fragment_q && !check_reassembly_q;
      verdict_hit_q <= check_hit_q;
      verdict_store_ok_q <= check_ecpri_q && check_hit_q && !malformed
          && (!check_fragment_q || check_reassembly_q);
      verdict_fragment_q <= check_fragment_q;
      verdict_later_q <= check_later_q;
      verdict_last_q <= check_last_q;
      verdict_subseq_q <= check_subseq_q;
    end
  end

  // A later fragment's first word reaches the pack unit before its packing
  // byte has passed these stages, so its section fields leave as zeros and
  // its packing as 16-bit. That also keeps the pack unit from checking shifts
  // in it.
  always_ff @(posedge clk_i) begin
    stream_o  <= check_stream_q;
    seq_o     <= check_seq_q;
    frame_o   <= check_later_q ? '0 : check_frame_q;
    index_o   <= check_later_q ? '0 : check_index_q;
    count_o   <= check_later_q ? '0 : check_count_q;
    packing_o <= check_later_q ? PACK_16BIT : packing_e'(check_packing_q);
    bytes_o   <= check_bytes_q;
  end

  assign malformed_o   = verdict_malformed_q;
  assign fragmented_o  = verdict_fragmented_q;
  assign hit_o         = verdict_hit_q;
  assign store_ok_o    = verdict_store_ok_q;
  assign frag_o        = verdict_fragment_q;
  assign frag_last_o   = verdict_last_q;
  assign frag_subseq_o = verdict_subseq_q;

  // verilog_format: off
  `BBY_ASSERT(a_index_known, beat_valid_i |-> !$isunknown(beat_index_i))
  `BBY_ASSERT(a_beat_marks, beat_two_i == (beat_valid_i && beat_index_i == BEAT_W'(2))
      && beat_three_i == (beat_valid_i && beat_index_i == BEAT_W'(3)))
  `BBY_ASSERT(a_store_needs_fit,
      verdict_store_ok_q |-> !verdict_malformed_q && verdict_hit_q && !verdict_fragmented_q)
  `BBY_ASSERT(a_fragmented_is_fragment, verdict_fragmented_q |-> verdict_fragment_q)
  `BBY_ASSERT(a_later_is_fragment, verdict_later_q |-> verdict_fragment_q)
  `BBY_ASSERT(a_whole_is_first,
      verdict_store_ok_q && !verdict_fragment_q |-> verdict_last_q && verdict_subseq_q == '0)
  `BBY_ASSERT(a_later_flag, beat_valid_i && beat_index_i > BEAT_W'(3)
      |-> later_q == (subsequence_q[6:0] != 7'd0))
  `BBY_ASSERT(a_stored_bytes,
      verdict_store_ok_q |-> bytes_o != '0 && bytes_o <= BYTES_W'(verdict_later_q
          ? ETH_MTU_BYTES - 8 : ETH_MTU_BYTES - 24))
  `BBY_ASSERT(a_stored_count,
      verdict_store_ok_q && !verdict_later_q |-> count_o != '0)
  // verilog_format: on

endmodule
