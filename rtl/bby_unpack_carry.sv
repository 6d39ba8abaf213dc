// Per-stream carry of a sample or BFP group that straddles cells, with a
// poison mark per byte

`include "bby_assert.svh"

module bby_unpack_carry
  import bby_pkg::*;
#(
    parameter int unsigned CARRY_BYTES = 36,
    parameter int unsigned WINDOW_BYTES = 100,
    parameter int unsigned OFFSET_W = 7
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  stream_t                                    read_stream_i,
    output logic    [ CARRY_BYTES*8-1:0]               read_bytes_o,
    output logic    [   CARRY_BYTES-1:0]               read_poison_o,
    output logic    [      OFFSET_W-1:0]               read_length_o,
    output logic    [   NUM_STREAMS-1:0][OFFSET_W-1:0] lengths_o,
    input  logic                                       write_i,
    input  stream_t                                    write_stream_i,
    input  logic    [WINDOW_BYTES*8-1:0]               window_i,
    input  logic    [  WINDOW_BYTES-1:0]               window_poison_i,
    input  logic    [      OFFSET_W-1:0]               shift_i,
    input  logic    [      OFFSET_W-1:0]               length_i,
    input  logic    [   NUM_STREAMS-1:0]               clear_i
);

  localparam int unsigned CARRY_W = CARRY_BYTES * 8;

  logic [NUM_STREAMS-1:0][CARRY_W-1:0] carry_q;
  logic [NUM_STREAMS-1:0][CARRY_BYTES-1:0] poison_q;
  logic [NUM_STREAMS-1:0][OFFSET_W-1:0] length_q;

  // The bytes past the carry's length must be zero, because the next cell is
  // ORed in right behind them. A short cell leaves stale bytes behind its
  // count in the window, so the kept bytes are masked by the length.
  logic [CARRY_BYTES-1:0] keep;
  logic [CARRY_W-1:0] keep_bits;

  always_comb begin
    for (int b = 0; b < CARRY_BYTES; b++) begin
      keep[b] = OFFSET_W'(b) < length_i;
      keep_bits[8*b+:8] = {8{keep[b]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q  <= '0;
      poison_q <= '0;
      length_q <= '0;
    end else begin
      if (write_i) begin
        length_q[write_stream_i] <= length_i;
        carry_q[write_stream_i]  <= CARRY_W'(window_i >> (shift_i * 8)) & keep_bits;
        poison_q[write_stream_i] <= CARRY_BYTES'(window_poison_i >> shift_i) & keep;
      end

      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (clear_i[s]) begin
          carry_q[s]  <= '0;
          poison_q[s] <= '0;
          length_q[s] <= '0;
        end
      end
    end
  end

  assign read_bytes_o  = carry_q[read_stream_i];
  assign read_poison_o = poison_q[read_stream_i];
  assign read_length_o = length_q[read_stream_i];
  assign lengths_o     = length_q;

  // verilog_format: off
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_assert
    `BBY_ASSERT(a_carry_bound, length_q[s] <= OFFSET_W'(CARRY_BYTES))
    `BBY_ASSERT(a_bytes_in_carry, (carry_q[s] >> (length_q[s] * 8)) == '0)
    `BBY_ASSERT(a_poison_in_carry, (poison_q[s] >> length_q[s]) == '0)
  end
`endif

  `BBY_ASSERT(a_write_fits, write_i |-> length_i <= OFFSET_W'(CARRY_BYTES))
  // verilog_format: on

endmodule
