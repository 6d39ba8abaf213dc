// Length check of a completed reassembly entry
//
// A completed entry's descriptor is registered in stage 3 and checked on the
// way into stage 4, where 12 x bytes must equal 48, 28 or 37 x count by
// packing. The result leaves from a flop. Five times the count comes in with
// the entry, so that BFP12 needs no extra term.
`include "bby_assert.svh"

module bby_reassembly_length
  import bby_pkg::*;
#(
    parameter int unsigned BLOCK_W  = 1,
    parameter int unsigned LENGTH_W = 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Decision stage
    input  logic                                    check_i,
    input  logic                                    alone_i,
    input  stream_t                                 stream_i,
    input  logic      [     PORT_W-1:0]             port_i,
    input  logic      [    BLOCK_W-1:0]             block_i,
    input  msg_desc_t                               desc_i,
    input  logic      [MSG_BYTES_W-1:0]             bytes_i,
    input  logic      [   LENGTH_W-1:0]             five_count_i,
    // Stages 3 and 4
    output logic      [            1:0]             complete_o,
    output logic      [            1:0][PORT_W-1:0] port_o,
    // Result
    output logic                                    alone_o,
    output stream_t                                 stream_o,
    output logic      [    BLOCK_W-1:0]             block_o,
    output msg_desc_t                               desc_o,
    output logic                                    length_ok_o,
    output logic                                    pass_o
);

  // Stage 3
  logic s3_complete_q;
  logic s3_alone_q;
  stream_t s3_stream_q;
  logic [PORT_W-1:0] s3_port_q;
  logic [BLOCK_W-1:0] s3_block_q;
  msg_desc_t s3_desc_q;
  logic [MSG_BYTES_W-1:0] s3_bytes_q;
  logic [LENGTH_W-1:0] s3_five_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_complete_q <= 1'b0;
      s3_alone_q <= 1'b0;
      s3_stream_q <= '0;
      s3_port_q <= '0;
      s3_block_q <= '0;
      s3_desc_q <= '0;
      s3_bytes_q <= '0;
      s3_five_count_q <= '0;
    end else begin
      s3_complete_q <= check_i;
      s3_alone_q <= alone_i;
      s3_stream_q <= stream_i;
      s3_port_q <= port_i;
      if (check_i) begin
        s3_block_q <= block_i;
        s3_desc_q <= desc_i;
        s3_bytes_q <= bytes_i;
        s3_five_count_q <= five_count_i;
      end
    end
  end

  // Stage 4
  //
  // The check is 12 x bytes - K x count == 0 with K of 48, 28 or 37. We
  // reduce the four terms to a sum and a carry word in two carry-save steps
  // and test that these add to zero bit by bit, so no carry ripples through
  // the stage. Both sides stay below 2^20, so equal modulo 2^LENGTH_W is
  // equal. Each subtracted term is added inverted, and its +1 goes into a
  // free low bit of the carry words.
  logic [LENGTH_W-1:0] count_wide;
  logic [LENGTH_W-1:0] bytes_wide;
  logic [LENGTH_W-1:0] term_eight;
  logic [LENGTH_W-1:0] term_four;
  logic [LENGTH_W-1:0] term_count;
  logic [LENGTH_W-1:0] term_packing;
  logic second_inverted;
  logic [LENGTH_W-1:0] first_sum;
  logic [LENGTH_W-2:0] first_major;
  logic [LENGTH_W-1:0] first_carry;
  logic [LENGTH_W-2:0] zero_major;
  logic [LENGTH_W-1:0] zero_sum;
  logic [LENGTH_W-1:0] zero_carry;
  logic [LENGTH_W-1:0] carry_in;
  logic [LENGTH_W-2:0] carry_out;
  logic s4_complete_q;
  logic [PORT_W-1:0] s4_port_q;
  logic s4_length_ok_q;

  assign count_wide = LENGTH_W'(s3_desc_q.body.count);
  assign bytes_wide = LENGTH_W'(s3_bytes_q);
  assign term_eight = bytes_wide << 3;
  assign term_four  = bytes_wide << 2;
  assign term_count = ~(count_wide << 5);

  // 48 = 32 + 16, 28 = 32 - 4, 37 = 32 + 5
  always_comb begin
    case (s3_desc_q.body.packing)
      PACK_BFP9: begin
        term_packing = count_wide << 2;
        second_inverted = 1'b0;
      end
      PACK_BFP12: begin
        term_packing = ~s3_five_count_q;
        second_inverted = 1'b1;
      end
      default: begin
        term_packing = ~(count_wide << 4);
        second_inverted = 1'b1;
      end
    endcase
  end

  assign first_sum = term_eight ^ term_four ^ term_count;
  assign first_major = term_eight[LENGTH_W-2:0] & term_four[LENGTH_W-2:0] |
      term_eight[LENGTH_W-2:0] & term_count[LENGTH_W-2:0] |
      term_four[LENGTH_W-2:0] & term_count[LENGTH_W-2:0];
  assign first_carry = {first_major, 1'b1};
  assign zero_sum = first_sum ^ first_carry ^ term_packing;
  assign zero_major = first_sum[LENGTH_W-2:0] & first_carry[LENGTH_W-2:0] |
      first_sum[LENGTH_W-2:0] & term_packing[LENGTH_W-2:0] |
      first_carry[LENGTH_W-2:0] & term_packing[LENGTH_W-2:0];
  assign zero_carry = {zero_major, second_inverted};

  // Sum and carry add to zero when every bit's carry in is what the bit
  // below carries out
  assign carry_in = zero_sum ^ zero_carry;
  assign carry_out = zero_sum[LENGTH_W-2:0] | zero_carry[LENGTH_W-2:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_complete_q <= 1'b0;
      s4_port_q <= '0;
      alone_o <= 1'b0;
      stream_o <= '0;
      block_o <= '0;
      desc_o <= '0;
      s4_length_ok_q <= 1'b0;
    end else begin
      s4_complete_q <= s3_complete_q;
      s4_port_q <= s3_port_q;
      alone_o <= s3_alone_q;
      stream_o <= s3_stream_q;
      block_o <= s3_block_q;
      desc_o <= s3_desc_q;
      s4_length_ok_q <= carry_in == {carry_out, 1'b0};
    end
  end

  assign complete_o = {s4_complete_q, s3_complete_q};
  assign port_o = {s4_port_q, s3_port_q};
  assign length_ok_o = s4_length_ok_q;
  assign pass_o = s4_complete_q && length_ok_o;

  // Assertions
  `BBY_ASSERT(a_five_count, s3_complete_q |-> s3_five_count_q == 5 * count_wide)

`ifndef SYNTHESIS
  logic [LENGTH_W-1:0] rule_total;
  logic [LENGTH_W-1:0] rule_expected;

  assign rule_total = LENGTH_W'(12 * bytes_wide);
  assign rule_expected = s3_desc_q.body.packing == PACK_BFP9 ? LENGTH_W'(28 * count_wide) :
      s3_desc_q.body.packing == PACK_BFP12 ? LENGTH_W'(37 * count_wide) :
      LENGTH_W'(48 * count_wide);

  `BBY_ASSERT(a_length_rule, s3_complete_q |=> length_ok_o == $past(rule_total == rule_expected))
`endif

endmodule
