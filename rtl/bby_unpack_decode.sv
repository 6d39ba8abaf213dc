// Four samples of one packing from a byte window, registered

// verilator lint_off SYNCASYNCNET
// The reset also disables the assertions, which looks synchronous to lint.
module bby_unpack_decode
  import bby_pkg::*;
#(
    parameter int unsigned WINDOW_BYTES = 100,
    parameter int unsigned OFFSET_W = 7
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic     [WINDOW_BYTES*8-1:0] window_i,
    input  packing_e                      packing_i,
    input  logic     [      OFFSET_W-1:0] offset_i,
    input  logic     [      OFFSET_W-1:0] exponent_offset_i,
    output sample_t  [         LANES-1:0] i_sample_o,
    output sample_t  [         LANES-1:0] q_sample_o
);
  // verilator lint_on SYNCASYNCNET

  localparam int unsigned CHUNK_BYTES = 16;
  localparam int unsigned CHUNK_W = CHUNK_BYTES * 8;
  localparam int unsigned MANTISSAS = 2 * LANES;
  localparam int unsigned BFP9_W = 9;
  localparam int unsigned BFP12_W = 12;
  localparam int unsigned SHIFT_W = 4;

  logic [CHUNK_BYTES-1:0][7:0] chunk;
  logic [CHUNK_W-1:0] bits;
  logic [SHIFT_W-1:0] exponent;

  assign chunk = CHUNK_W'(window_i >> (offset_i * 8));
  assign exponent = SHIFT_W'(window_i >> (exponent_offset_i * 8));

  // Byte 0 of the chunk goes first on the wire, so it becomes the top byte
  always_comb begin
    for (int b = 0; b < CHUNK_BYTES; b++) begin
      bits[CHUNK_W-1-8*b-:8] = chunk[b];
    end
  end

  // Mantissas in the order I0, Q0, I1, Q1 and so on
  sample_t [MANTISSAS-1:0] plain;
  sample_t [MANTISSAS-1:0] bfp9;
  sample_t [MANTISSAS-1:0] bfp12;

  always_comb begin
    for (int m = 0; m < MANTISSAS; m++) begin
      plain[m] = bits[CHUNK_W-1-SAMPLE_W*m-:SAMPLE_W];
      bfp9[m]  = sample_t'($signed(bits[CHUNK_W-1-BFP9_W*m-:BFP9_W])) <<< exponent;
      bfp12[m] = sample_t'($signed(bits[CHUNK_W-1-BFP12_W*m-:BFP12_W])) <<< exponent;
    end
  end

  sample_t [LANES-1:0] i_sample_d, i_sample_q;
  sample_t [LANES-1:0] q_sample_d, q_sample_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (packing_i)
        PACK_BFP9: begin
          i_sample_d[lane] = bfp9[2*lane];
          q_sample_d[lane] = bfp9[2*lane+1];
        end
        PACK_BFP12: begin
          i_sample_d[lane] = bfp12[2*lane];
          q_sample_d[lane] = bfp12[2*lane+1];
        end
        default: begin
          i_sample_d[lane] = plain[2*lane];
          q_sample_d[lane] = plain[2*lane+1];
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_sample_q <= '0;
      q_sample_q <= '0;
    end else if (valid_i) begin
      i_sample_q <= i_sample_d;
      q_sample_q <= q_sample_d;
    end
  end

  assign i_sample_o = i_sample_q;
  assign q_sample_o = q_sample_q;

`ifndef SYNTHESIS
  a_offset_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> offset_i < OFFSET_W'(WINDOW_BYTES) &&
      (packing_i == PACK_16BIT || exponent_offset_i < offset_i));
  a_packing_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> packing_i != 2'd3);
`endif

endmodule
