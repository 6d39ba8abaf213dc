// Four samples of one packing from a byte window, in two register stages,
// with the chunk's tags carried alongside and poisoned samples zeroed

`include "bby_assert.svh"

module bby_unpack_decode
  import bby_pkg::*;
#(
    parameter int unsigned WINDOW_BYTES = 100,
    parameter int unsigned OFFSET_W = 7,
    parameter int unsigned EXPONENT_W = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  stream_t                       stream_i,
    input  logic     [               2:0] count_i,
    input  logic                          zero_i,
    input  logic                          sof_i,
    input  logic                          switch_i,
    input  logic                          last_i,
    input  logic     [WINDOW_BYTES*8-1:0] window_i,
    input  logic     [  WINDOW_BYTES-1:0] window_poison_i,
    input  packing_e                      packing_i,
    input  logic     [      OFFSET_W-1:0] offset_i,
    input  logic     [    EXPONENT_W-1:0] exponent_i,
    input  logic                          exponent_poison_i,
    output logic                          valid_o,
    output stream_t                       stream_o,
    output logic     [               2:0] count_o,
    output logic                          sof_o,
    output logic                          switch_o,
    output logic                          last_o,
    output logic                          ahead_valid_o,
    output stream_t                       ahead_stream_o,
    output logic     [               2:0] ahead_count_o,
    output logic                          ahead_zero_o,
    output sample_t  [         LANES-1:0] i_sample_o,
    output sample_t  [         LANES-1:0] q_sample_o,
    output logic     [         LANES-1:0] poison_o
);

  localparam int unsigned CHUNK_BYTES = 16;
  localparam int unsigned CHUNK_W = CHUNK_BYTES * 8;
  localparam int unsigned MANTISSAS = 2 * LANES;
  localparam int unsigned BFP9_W = 9;
  localparam int unsigned BFP12_W = 12;

  // Chunk bytes that hold a bit of the pair in one lane, for a mantissa width
  function automatic logic [CHUNK_BYTES-1:0] pair_bytes(int unsigned width, int unsigned lane);
    logic [CHUNK_BYTES-1:0] mask;
    mask = '0;
    for (int unsigned b = 2 * width * lane; b < 2 * width * (lane + 1); b++) begin
      mask[b/8] = 1'b1;
    end
    return mask;
  endfunction

  logic [CHUNK_BYTES-1:0][7:0] chunk;
  logic [CHUNK_BYTES-1:0] chunk_poison;
  logic [CHUNK_W-1:0] bits;

  assign chunk = CHUNK_W'(window_i >> (offset_i * 8));
  assign chunk_poison = CHUNK_BYTES'(window_poison_i >> offset_i);

  // Byte 0 of the chunk goes first on the wire, so it becomes the top byte
  always_comb begin
    for (int b = 0; b < CHUNK_BYTES; b++) begin
      bits[CHUNK_W-1-8*b-:8] = chunk[b];
    end
  end

  // Stage 1: the chunk, its shift, its packing and its tags. Each lane gets
  // its own one-hot copy of the packing, because a single pair of flops
  // driving all 128 sample bits does not fit the cycle.
  logic valid_q;
  stream_t stream_q;
  logic [2:0] count_q;
  logic zero_q;
  logic sof_q;
  logic switch_q;
  logic last_q;
  logic [CHUNK_W-1:0] bits_q;
  logic [EXPONENT_W-1:0] exponent_q;
  logic [CHUNK_BYTES-1:0] chunk_poison_q;
  logic exponent_poison_q;
  logic [LANES-1:0] lane_plain_q;
  logic [LANES-1:0] lane_bfp9_q;
  logic [LANES-1:0] lane_bfp12_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q           <= 1'b0;
      stream_q          <= '0;
      count_q           <= '0;
      zero_q            <= 1'b0;
      sof_q             <= 1'b0;
      switch_q          <= 1'b0;
      last_q            <= 1'b0;
      bits_q            <= '0;
      exponent_q        <= '0;
      chunk_poison_q    <= '0;
      exponent_poison_q <= 1'b0;
      lane_plain_q      <= '1;
      lane_bfp9_q       <= '0;
      lane_bfp12_q      <= '0;
    end else begin
      valid_q <= valid_i;
      if (valid_i) begin
        stream_q <= stream_i;
        count_q  <= count_i;
        zero_q   <= zero_i;
        sof_q    <= sof_i;
        switch_q <= switch_i;
        last_q   <= last_i;
      end
      if (valid_i && !zero_i) begin
        bits_q            <= bits;
        exponent_q        <= exponent_i;
        chunk_poison_q    <= chunk_poison;
        exponent_poison_q <= exponent_poison_i;
        lane_plain_q      <= {LANES{!(packing_i inside {PACK_BFP9, PACK_BFP12})}};
        lane_bfp9_q       <= {LANES{packing_i == PACK_BFP9}};
        lane_bfp12_q      <= {LANES{packing_i == PACK_BFP12}};
      end
    end
  end

  // Stage 2: mantissas in the order I0, Q0, I1, Q1 and so on
  sample_t [MANTISSAS-1:0] plain;
  sample_t [MANTISSAS-1:0] bfp9;
  sample_t [MANTISSAS-1:0] bfp12;

  always_comb begin
    for (int m = 0; m < MANTISSAS; m++) begin
      plain[m] = bits_q[CHUNK_W-1-SAMPLE_W*m-:SAMPLE_W];
      bfp9[m]  = sample_t'($signed(bits_q[CHUNK_W-1-BFP9_W*m-:BFP9_W])) <<< exponent_q;
      bfp12[m] = sample_t'($signed(bits_q[CHUNK_W-1-BFP12_W*m-:BFP12_W])) <<< exponent_q;
    end
  end

  // A lane is poisoned by any byte of its pair, and with BFP by the shift byte
  logic [LANES-1:0] lane_poison;

  always_comb begin
    logic plain_hit;
    logic bfp9_hit;
    logic bfp12_hit;
    for (int lane = 0; lane < LANES; lane++) begin
      plain_hit = (chunk_poison_q & pair_bytes(SAMPLE_W, lane)) != '0;
      bfp9_hit = exponent_poison_q || (chunk_poison_q & pair_bytes(BFP9_W, lane)) != '0;
      bfp12_hit = exponent_poison_q || (chunk_poison_q & pair_bytes(BFP12_W, lane)) != '0;
      lane_poison[lane] = (lane_plain_q[lane] && plain_hit) || (lane_bfp9_q[lane] && bfp9_hit)
          || (lane_bfp12_q[lane] && bfp12_hit);
    end
  end

  sample_t [LANES-1:0] i_sample_d, i_sample_q;
  sample_t [LANES-1:0] q_sample_d, q_sample_q;
  logic [LANES-1:0] poison_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      i_sample_d[lane] = ((plain[2*lane] & {SAMPLE_W{lane_plain_q[lane]}})
          | (bfp9[2*lane] & {SAMPLE_W{lane_bfp9_q[lane]}})
          | (bfp12[2*lane] & {SAMPLE_W{lane_bfp12_q[lane]}}))
          & {SAMPLE_W{!lane_poison[lane]}};
      q_sample_d[lane] = ((plain[2*lane+1] & {SAMPLE_W{lane_plain_q[lane]}})
          | (bfp9[2*lane+1] & {SAMPLE_W{lane_bfp9_q[lane]}})
          | (bfp12[2*lane+1] & {SAMPLE_W{lane_bfp12_q[lane]}}))
          & {SAMPLE_W{!lane_poison[lane]}};
    end
  end

  // Stage 2: samples and tags
  logic out_valid_q;
  stream_t out_stream_q;
  logic [2:0] out_count_q;
  logic out_zero_q;
  logic out_sof_q;
  logic out_switch_q;
  logic out_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_stream_q <= '0;
      out_count_q  <= '0;
      out_zero_q   <= 1'b0;
      out_sof_q    <= 1'b0;
      out_switch_q <= 1'b0;
      out_last_q   <= 1'b0;
      i_sample_q   <= '0;
      q_sample_q   <= '0;
      poison_q     <= '0;
    end else begin
      out_valid_q <= valid_q;
      if (valid_q) begin
        out_stream_q <= stream_q;
        out_count_q  <= count_q;
        out_zero_q   <= zero_q;
        out_sof_q    <= sof_q;
        out_switch_q <= switch_q;
        out_last_q   <= last_q;
      end
      if (valid_q && !zero_q) begin
        i_sample_q <= i_sample_d;
        q_sample_q <= q_sample_d;
        poison_q   <= lane_poison;
      end
    end
  end

  assign valid_o        = out_valid_q;
  assign stream_o       = out_stream_q;
  assign count_o        = out_count_q;
  assign sof_o          = out_sof_q;
  assign switch_o       = out_switch_q;
  assign last_o         = out_last_q;
  assign i_sample_o     = i_sample_q;
  assign q_sample_o     = q_sample_q;
  assign poison_o       = poison_q;

  // Tags the outputs will hold next cycle
  assign ahead_valid_o  = valid_q;
  assign ahead_stream_o = valid_q ? stream_q : out_stream_q;
  assign ahead_count_o  = valid_q ? count_q : out_count_q;
  assign ahead_zero_o   = valid_q ? zero_q : out_zero_q;

  // verilog_format: off
  `BBY_ASSERT(a_offset_in_window, valid_i && !zero_i |-> offset_i < OFFSET_W'(WINDOW_BYTES))
  `BBY_ASSERT(a_packing_known,
      valid_i && !zero_i |-> packing_i inside {PACK_16BIT, PACK_BFP9, PACK_BFP12})
  `BBY_ASSERT(a_count_known, valid_i |-> count_i != '0 && count_i <= 3'(LANES))
  `BBY_ASSERT(a_switch_on_frame_start, valid_i && switch_i |-> sof_i)
  // verilog_format: on

endmodule
