// Length check of a completed reassembly entry
//
// A completed entry's descriptor is registered in stage 3 and checked in
// stage 4, where 12 x bytes must equal 48, 28 or 37 x count by packing. Both
// products are registered ahead of the compare. Five times the count comes in
// with the entry, so that every product is a single add.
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
  logic [LENGTH_W-1:0] count_wide;
  logic s4_complete_q;
  logic [PORT_W-1:0] s4_port_q;
  logic [LENGTH_W-1:0] s4_total_q;
  logic [LENGTH_W-1:0] s4_expected_q;

  assign count_wide = LENGTH_W'(s3_desc_q.body.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_complete_q <= 1'b0;
      s4_port_q <= '0;
      alone_o <= 1'b0;
      stream_o <= '0;
      block_o <= '0;
      desc_o <= '0;
      s4_total_q <= '0;
      s4_expected_q <= '0;
    end else begin
      s4_complete_q <= s3_complete_q;
      s4_port_q <= s3_port_q;
      alone_o <= s3_alone_q;
      stream_o <= s3_stream_q;
      block_o <= s3_block_q;
      desc_o <= s3_desc_q;
      s4_total_q <= (LENGTH_W'(s3_bytes_q) << 3) + (LENGTH_W'(s3_bytes_q) << 2);
      case (s3_desc_q.body.packing)
        PACK_BFP9: s4_expected_q <= (count_wide << 5) - (count_wide << 2);
        PACK_BFP12: s4_expected_q <= (count_wide << 5) + s3_five_count_q;
        default: s4_expected_q <= (count_wide << 5) + (count_wide << 4);
      endcase
    end
  end

  assign complete_o = {s4_complete_q, s3_complete_q};
  assign port_o = {s4_port_q, s3_port_q};
  assign length_ok_o = s4_total_q == s4_expected_q;
  assign pass_o = s4_complete_q && length_ok_o;

  // Assertions
  `BBY_ASSERT(a_five_count, s3_complete_q |-> s3_five_count_q == 5 * count_wide)

endmodule
