// Block control of the resampler engine, one block of L outputs per grant
//
// A grant starts a block down the engine pipeline: routing, multipliers and
// the reduction trees, each a module of its own. This module carries the block's
// stream, ratio, frame tag and switch bit alongside the data and drops every
// block of a stream that is cleared. The block leaves exactly LATENCY cycles
// after its grant.

`include "bby_assert.svh"

module bby_src_engine
  import bby_pkg::*;
  import bby_src_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic    [NUM_STREAMS-1:0] grant_i,
    input  stream_t                   grant_stream_i,
    input  logic    [NUM_STREAMS-1:0] start_tag_i,
    input  logic    [NUM_STREAMS-1:0] switched_i,
    input  ratio_t  [NUM_STREAMS-1:0] interp_i,
    input  ratio_t  [NUM_STREAMS-1:0] decim_i,
    input  logic    [NUM_STREAMS-1:0] clear_i,
    // Multipliers and reduction tree
    output logic                      multiply_valid_o,
    output logic                      reduce_valid_o,
    output ratio_t                    reduce_interp_o,
    output ratio_t                    reduce_decim_o,
    // Block out
    output logic                      block_valid_o,
    output stream_t                   block_stream_o,
    output ratio_t                    block_count_o,
    output logic                      block_tag_o,
    output logic                      block_switched_o
);

  // Grant to block_valid_o, in cycles
  localparam int unsigned LATENCY = SRC_LATENCY;

  // Register stages after the grant
  localparam int unsigned STAGE_OPERANDS = 2;
  localparam int unsigned STAGE_PARTS = 3;
  localparam int unsigned STAGE_SUMS = STAGE_PARTS + REDUCE_STAGES;

  // Granted stream's block, from the one-hot grant
  logic   granted;
  ratio_t granted_interp;
  ratio_t granted_decim;
  logic   granted_tag;
  logic   granted_switched;

  always_comb begin
    granted          = 1'b0;
    granted_interp   = '0;
    granted_decim    = '0;
    granted_tag      = 1'b0;
    granted_switched = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (grant_i[s]) begin
        granted |= !clear_i[s];
        granted_interp |= interp_i[s];
        granted_decim |= decim_i[s];
        granted_tag |= start_tag_i[s];
        granted_switched |= switched_i[s];
      end
    end
  end

  // Block control along the pipeline, stage k registered k cycles after the grant
  logic [LATENCY:1] valid_q;
  stream_t [LATENCY:1] stream_q;
  ratio_t [LATENCY:1] interp_q;
  ratio_t [STAGE_PARTS:1] decim_q;
  logic [LATENCY:1] start_q;
  logic [LATENCY:1] switched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      stream_q <= '0;
      interp_q <= '0;
      decim_q <= '0;
      start_q <= '0;
      switched_q <= '0;
    end else begin
      valid_q[1] <= granted;
      stream_q[1] <= grant_stream_i;
      interp_q[1] <= granted_interp;
      decim_q[1] <= granted_decim;
      start_q[1] <= granted_tag;
      switched_q[1] <= granted_switched;
      for (int k = 2; k <= LATENCY; k++) begin
        valid_q[k] <= valid_q[k-1] && !clear_i[stream_q[k-1]];
        stream_q[k] <= stream_q[k-1];
        interp_q[k] <= interp_q[k-1];
        start_q[k] <= start_q[k-1];
        switched_q[k] <= switched_q[k-1];
      end
      for (int k = 2; k <= STAGE_PARTS; k++) begin
        decim_q[k] <= decim_q[k-1];
      end
    end
  end

  assign multiply_valid_o = valid_q[STAGE_OPERANDS];
  assign reduce_valid_o   = valid_q[STAGE_PARTS];
  assign reduce_interp_o  = interp_q[STAGE_PARTS];
  assign reduce_decim_o   = decim_q[STAGE_PARTS];

  // A clear in the output cycle itself still drops the block
  assign block_valid_o    = valid_q[LATENCY] && !clear_i[stream_q[LATENCY]];
  assign block_stream_o   = stream_q[LATENCY];
  assign block_count_o    = interp_q[LATENCY];
  assign block_tag_o      = start_q[LATENCY];
  assign block_switched_o = switched_q[LATENCY];

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  if (LATENCY != STAGE_SUMS) begin : g_latency_check
    $error("engine: SRC_LATENCY is %0d, the pipeline has %0d stages", LATENCY, STAGE_SUMS);
  end
`endif

  `BBY_ASSERT_MESSAGE(a_ratio_valid,
      valid_q[1] |-> interp_q[1] >= ratio_t'(1) && interp_q[1] <= ratio_t'(RATIO_MAX) &&
                     decim_q[1] >= ratio_t'(1) && decim_q[1] <= ratio_t'(RATIO_MAX),
      $sformatf("engine: block granted with L or M outside 1 to %0d", RATIO_MAX))

  // A clear that meets a block in its output cycle
  `BBY_COVER(c_clear_on_output, valid_q[LATENCY] && clear_i[stream_q[LATENCY]])
  // verilog_format: on

endmodule
