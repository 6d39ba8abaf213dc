// Error injection of the parser
//
// An armed injection binds to the frame whose first beat comes next, and the
// beats of that frame carry a bound flag and a tag down the token pipeline.
// Its cell writes are counted as they pass the encode stage, and the write
// with the named number leaves that stage with the named bits inverted. The
// frame's end token closes a bound injection that found no such write.

`include "bby_assert.svh"

module bby_rx_parse_inject
  import bby_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input  ecc_inject_t                              inject_i,
    // verilator lint_on UNUSEDSIGNAL
    // Binding at the first beat
    input  logic                                     first_beat_i,
    output logic                                     bind_o,
    output logic                                     bind_tag_o,
    // Token and write at the pack stage
    input  logic                                     token_valid_i,
    input  logic                                     token_end_i,
    input  logic                                     token_bound_i,
    input  logic                                     token_tag_i,
    input  logic                                     write_valid_i,
    // Encode stage
    input  logic                                     stage_valid_i,
    output logic        [CELL_WORDS-1:0][CODE_W-1:0] flip_o,
    // Outcome
    output logic                                     taken_o,
    output logic                                     done_o,
    output logic                                     missed_o
);

  logic bound_q, tag_q, stage_own_q, stage_end_q;
  logic [CELL_INDEX_W-1:0] written_q;
  logic taken_q, done_q, missed_q;

  logic [CELL_INDEX_W-1:0] cell_q;
  logic [WORD_INDEX_W-1:0] word_q;
  logic double_q;
  logic [CODE_BIT_W-1:0] bit_a_q, bit_b_q;

  // Binding
  // The tag flips with every bind. Tokens of an earlier bound frame can still
  // be on their way after its flip was made, and they must not count for the
  // next injection.
  assign bind_o = first_beat_i && inject_i.arm && !bound_q;
  assign bind_tag_o = !tag_q;

  // Writes of the bound frame
  // The pack stage only marks its tokens, and the count and the verdict
  // follow a cycle later beside the encode stage, which keeps them off the
  // path of the write valid. Both need bound_q again there, because a token
  // marked in the cycle of a hit belongs to a frame that is already done.
  logic own_token, own_write, hit, miss;

  assign own_token = bound_q && token_valid_i && token_bound_i && token_tag_i == tag_q;
  assign own_write = stage_valid_i && stage_own_q && bound_q;
  assign hit = own_write && written_q == cell_q;
  assign miss = stage_end_q && bound_q && !hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q     <= 1'b0;
      tag_q       <= 1'b0;
      stage_own_q <= 1'b0;
      stage_end_q <= 1'b0;
      written_q   <= '0;
      taken_q     <= 1'b0;
      done_q      <= 1'b0;
      missed_q    <= 1'b0;
    end else begin
      stage_own_q <= own_token && write_valid_i;
      stage_end_q <= own_token && token_end_i;
      taken_q     <= bind_o;
      done_q      <= hit;
      missed_q    <= miss;
      if (bind_o) begin
        bound_q <= 1'b1;
        tag_q   <= !tag_q;
      end else if (hit || miss) begin
        bound_q <= 1'b0;
      end
      if (!bound_q) begin
        written_q <= '0;
      end else if (own_write) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  // The count and the fields follow the offer while nothing is bound, so
  // they hold the bound values without an enable from the MAC's tvalid.
  always_ff @(posedge clk_i) begin
    if (!bound_q) begin
      cell_q   <= inject_i.cell_index;
      word_q   <= inject_i.word;
      double_q <= inject_i.double_flip;
      bit_a_q  <= inject_i.bit_a;
      bit_b_q  <= inject_i.bit_b;
    end
  end

  // Flip mask of the hit write
  always_comb begin
    flip_o = '0;
    for (int unsigned word = 0; word < CELL_WORDS; word++) begin
      for (int unsigned position = 0; position < CODE_W; position++) begin
        flip_o[word][position] = hit && word_q == WORD_INDEX_W'(word)
            && (bit_a_q == CODE_BIT_W'(position) || (double_q && bit_b_q == CODE_BIT_W'(position)));
      end
    end
  end

  assign taken_o  = taken_q;
  assign done_o   = done_q;
  assign missed_o = missed_q;

  // verilog_format: off
  // Injection open between its bind and its outcome
`ifndef SYNTHESIS
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (taken_o) begin
      open_q <= 1'b1;
    end else if (done_o || missed_o) begin
      open_q <= 1'b0;
    end
  end
`endif

  `BBY_ASSERT(a_bind_when_closed, taken_o |-> !open_q && !done_o && !missed_o)
  `BBY_ASSERT(a_outcome_when_open, done_o || missed_o |-> open_q)
  `BBY_ASSERT(a_one_outcome, !(done_o && missed_o))
  `BBY_ASSERT(a_closed_by_end, own_token && token_end_i |=> ##1 !bound_q)
  `BBY_ASSERT(a_written_bounded, written_q <= CELL_INDEX_W'(MAX_FRAME_CELLS))

  `BBY_COVER(c_inject_done, done_o)
  `BBY_COVER(c_inject_missed, missed_o)
  `BBY_COVER(c_inject_double, hit && double_q)
  `BBY_COVER(c_inject_check_bit, hit && bit_a_q >= CODE_BIT_W'(BANK_DATA_W))
  `BBY_COVER(c_inject_at_end, hit && stage_end_q)
  `BBY_COVER(c_inject_later_cell, hit && written_q != '0)
  // verilog_format: on

endmodule
